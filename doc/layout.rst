Layout
======

The layout of Linhares-PSD is built block by block with the stock OpenROAD flow on the IHP
SG13G2 PDK and its SRAM macros. Every block is built from ``pnr/config.mk`` and
``pnr/constraint.sdc`` as it is instantiated in Linhares-PSD-C, and a block whose logic differs
in Linhares-PSD-R is built a second time as in -R. ``make pnr`` runs the flow for each block and
then ``pnr/figures.py``, which prints the figures from the flow's reports and fails when a
report or a figure is missing or a block misses a target. ``make pnr-lh_class`` builds one
block, ``make pnr-lh_ring_r`` builds the -R ring, and ``make -j2 pnr`` builds two at a time.

Blocks
------

The synthesized -C design has about 1,000,000 cells, so it is not laid out in one piece. A unit
under about 60,000 cells is laid out whole: ``lh_front``, ``lh_ring``, ``lh_cstore``,
``lh_class`` and ``lh_out``. ``lh_sched`` (106,654 cells), ``lh_fft`` (409,971) and ``lh_of``
(361,450) are to be laid out by their submodules, each under about 60,000 cells, with every SRAM
macro of the unit placed. A block's ports are its own module ports, so the wires between blocks
are not part of any layout.

The ``Variant`` parameter changes the logic of four units:

- ``lh_ring`` has the raw readout of the ring buffers in -R only.
- ``lh_out`` has the raw record formatter and the selection registers (``RAW_SEL``,
  ``RAW_AMP_MIN`` and ``RAW_CHI2_MAX``) in -R only, and the classifier control in -C only.
- ``lh_cstore`` grants the classifier's reads and holds in -C only, and in -R its scrubber walks
  the twelve channel sets and skips the classifier set.
- ``lh_sched`` adds the raw readout to the admission charge in -R only (``lh_sched_admit``).

``lh_ring``, ``lh_out`` and ``lh_cstore`` are therefore built in both variants. The -R run is
flow variant ``r`` of the block, selected in ``pnr/config.mk``, and its make targets carry
``_r`` after the block name. ``lh_front`` is the same in both variants and ``lh_class`` exists in
-C only, so they are built once. ``lh_sched`` is not laid out in either variant yet.

Constraints
-----------

The clock ``clk_i`` has a period of 15.625 ns (64 MHz). The maximum port delays divide every
path between two blocks into shares that add up to the cycle, so blocks that meet their own
setup constraints also meet the assembled path if no wire between blocks takes more than
0.5 ns and the units without a block of their own meet the shares given for them below. A
block output must be valid 7.0 ns after the clock edge, and a block input may arrive
7.5 ns after it. The 0.5 ns between them is left to the wire, which also holds the one gate
that ``lh_top`` places on two of these wires (the pass handshake into ``lh_of`` and the OR of
two voter flags into ``lh_out``). The ports of the IP are held to the same figures. The reset
input is timed like the other inputs because it leaves the top level's synchronizer on the
clock. There is no timing exception.

Some paths pass through a block without a register:

- the store's grant, which ``lh_cstore_arb`` forms from the filter and classifier requests in
  the same cycle, and which feeds the fetch state of ``lh_class`` and ``lh_of``. The filter's
  request is itself formed from its flush input and FIFO counts.
- the flush of ``lh_sched``, which ``lh_ring`` gates into ``pass_ready_o``, ``win_valid_o``
  and ``stat_valid_o``. ``lh_fft`` then forms ``win_ready_o`` from ``win_valid_i``.
- ``rec_ready_o`` of ``lh_out``, which ``lh_class`` passes on to ``lh_sched``.
- the store's ``wr_ready_o``, which ``lh_out`` passes to ``pready_o`` and ``pslverr_o``.
- the flush inside ``lh_fft`` and ``lh_of``, into the handshakes between the two units.

An output that starts such a path must be valid 5.0 ns after the edge, and the block it passes
through is given 2.5 ns, so that block's output is valid at 8.0 ns. The store's path is longer,
and its cycle is split as follows:

- 6.5 ns for ``lh_class`` or ``lh_of`` to present its request and address,
- 0.5 ns of wire,
- 4.0 ns from request to grant in ``lh_cstore``,
- 0.5 ns of wire,
- 4.125 ns from the grant to the fetch state of ``lh_class`` or ``lh_of``.

The ports that differ from the 7.5 ns and 7.0 ns above are listed below, with the time after
the clock edge at which each is valid. An output's delay in the SDC is the cycle minus that
time.

=============  ===================================================  =========  ========
Block          Ports                                                Direction  Valid at
=============  ===================================================  =========  ========
``lh_cstore``  ``rd_req_i``, ``rd_addr_i``, ``cls_req_i``,          in         7.0 ns
               ``cls_addr_i``
``lh_cstore``  ``rd_gnt_o``, ``cls_gnt_o``                          out        11.0 ns
``lh_cstore``  ``wr_ready_o``                                       out        5.0 ns
``lh_class``   ``cs_req_o``, ``cs_addr_o``                          out        6.5 ns
``lh_class``   ``cs_gnt_i``                                         in         11.5 ns
``lh_class``   ``rec_ready_i``                                      in         5.5 ns
``lh_class``   ``rec_ready_o``                                      out        8.0 ns
``lh_ring``    ``flush_i``                                          in         5.5 ns
``lh_ring``    ``pass_ready_o``, ``win_valid_o``, ``stat_valid_o``  out        8.0 ns
``lh_ring``    ``win_ready_i``                                      in         11.5 ns
``lh_out``     ``rec_ready_o``                                      out        5.0 ns
``lh_out``     ``cs_wr_ready_i``                                    in         5.5 ns
``lh_out``     ``pready_o``, ``pslverr_o``                          out        8.0 ns
``lh_sched``   ``flush_o``                                          out        5.0 ns
``lh_sched``   ``pass_ready_i``, ``stat_valid_i``, ``rec_ready_i``  in         8.5 ns
``lh_of``      ``flush_i``                                          in         5.5 ns
``lh_of``      ``cs_req_o``, ``cs_addr_o``                          out        6.5 ns
``lh_of``      ``cs_gnt_i``                                         in         11.5 ns
``lh_of``      ``pass_valid_i``                                     in         8.5 ns
``lh_fft``     ``flush_i``                                          in         5.5 ns
``lh_fft``     ``win_valid_i``                                      in         8.5 ns
``lh_fft``     ``win_ready_o``                                      out        11.0 ns
=============  ===================================================  =========  ========

``lh_sched``, ``lh_of`` and ``lh_fft`` have no block of their own yet, so no layout checks
their rows. The filter's share of the store's path is the tightest of them, because its flush
input arrives at 5.5 ns and leaves 1.0 ns to ``cs_req_o``. The handshakes between ``lh_fft``
and ``lh_of`` are not in the table, and they take the same 2.5 ns when those units are laid
out.

Every port has a minimum delay of 0.5 ns, in and out. These do not add up across a path in
the same way, so hold between blocks is left to the assembly.

The flow times the slow corner (1.08 V, 125 C) and the fast corner (1.32 V, -40 C for the
standard cells, -55 C for the macros). The figures are taken after detailed routing, with
parasitics extracted by OpenRCX.

Flow settings
-------------

- The buffers that synthesis inserts, about half of the cells of the larger units, are removed
  at the floorplan, and the design is buffered again for its placed wires.
- The core is sized for 40% utilization, and cells are placed at a density of 0.60.
- Hold is repaired to a margin of 0.2 ns.
- The macros are placed by the flow's macro placer. Their VDD!, VDDARRAY! and VSS! pins on
  Metal4 are joined by Metal5 stripes at a 20 um pitch, because VDD! only covers the
  macro's periphery band, and the stripes meet the TopMetal1 and TopMetal2 grid.
- In ``lh_ring`` the macro placer keeps 200 um between macro rows, and cells may be placed up
  to 10 um from a macro. The 350 signal pins of a ring macro are on one edge, and 208 of them
  are tied off. With the platform's 40 um halo the macros were stacked 80 um apart with
  that edge facing the next macro, so the tie cells were placed outside the closed channels. The
  global router detoured their nets and overflowed after hold repair.
- The rows are filled with fill cells alone, because decap cells break rule M1.b of the PDK's
  KLayout deck.

A block meets its targets when every net is routed, the detailed router reports no DRC
violation, setup and hold slack are zero or more at both corners, and ``check_power_grid``
finds no cell or macro off the VDD or VSS grid.

Results
-------

Cells are the standard cells of the routed block without fill cells, and the area is the
die area with the macros. Area is in mm2 and slack in ns.

``lh_cstore`` in both variants and ``lh_class`` have finished the flow under the constraints
above and meet every target. The worst setup path of ``lh_cstore`` -C and of ``lh_class`` at
the slow corner is on the store's request and grant. In ``lh_cstore`` -C it runs from
``rd_req_i`` to ``rd_gnt_o`` and takes 2.87 ns of the store's 4.0 ns share, and in
``lh_class`` it runs from ``cs_gnt_i`` to the fetch state with 1.21 ns of slack. In
``lh_cstore`` -R it runs from the write buffer's count to ``wr_ready_o``, whose share is
5.0 ns, with 0.475 ns of slack.

The other blocks have no figures. ``lh_front`` was stopped in detailed routing after about two
and a half hours, two flow runs at a time on a machine loaded well beyond its eight cores,
under earlier constraints that gave every port 4.0 ns of input and output delay. The -R runs
of ``lh_ring`` and ``lh_out`` were made under those earlier constraints too, on two cores each
of a machine loaded to about twice its cores, and were stopped in detailed routing:

- ``lh_ring`` -R passed global routing with setup and hold repaired, after the macro spacing
  above. Its first detailed-routing pass ended with 53,119 violations, most of them Metal2
  shorts and spacing, and 80% of the second pass left 37,850.
- ``lh_out`` -R passed global routing with no overflow and with setup and hold repaired. Its
  detailed-routing passes ended with 106,669 and 74,135 violations, most of them Metal2 shorts
  and spacing, and 40% of the third pass left 72,656, so the router was not converging.

A second -R run of ``lh_ring``, under the present constraints and macro spacing and on a quiet
machine, passed global routing and was stopped early in its second detailed-routing pass, after
the first ended with 48,949 violations. The -C runs of ``lh_ring`` and ``lh_out`` were taken to
the floorplan only.

=============  =======  ============  =====  ==========  =========  ==========  =========  ===  ==========================
Block          Variant  Cells         Area   Setup slow  Hold slow  Setup fast  Hold fast  DRC  Make target
=============  =======  ============  =====  ==========  =========  ==========  =========  ===  ==========================
``lh_front``   both     stopped       \-     \-          \-         \-          \-         \-   ``make pnr-lh_front``
``lh_class``   -C       19,581        0.740  +1.206      +0.356     +2.096      +0.193     0    ``make pnr-lh_class``
``lh_cstore``  -C       17,168        8.761  +1.130      +0.212     +2.829      +0.132     0    ``make pnr-lh_cstore``
``lh_cstore``  -R       17,203        8.758  +0.475      +0.103     +2.773      +0.101     0    ``make pnr-lh_cstore_r``
``lh_ring``    -C       floorplan     \-     \-          \-         \-          \-         \-   ``make pnr-lh_ring``
``lh_ring``    -R       stopped       \-     \-          \-         \-          \-         \-   ``make pnr-lh_ring_r``
``lh_out``     -C       floorplan     \-     \-          \-         \-          \-         \-   ``make pnr-lh_out``
``lh_out``     -R       stopped       \-     \-          \-         \-          \-         \-   ``make pnr-lh_out_r``
=============  =======  ============  =====  ==========  =========  ==========  =========  ===  ==========================

The submodules of ``lh_sched``, ``lh_fft`` and ``lh_of`` have no make target yet. Two parts of
these units lie outside every submodule and need a block of their own: the result slots of
``lh_sched`` and the SRAM macro and peak queue of ``lh_of``. The five stage pairs of
``lh_fft_pipe`` differ by their ``Stage`` parameter, so each needs its own flow variant.
