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

The clock ``clk_i`` has a period of 15.625 ns (64 MHz). Every other input has an input delay of
4.0 ns maximum and 0.5 ns minimum, and every output an output delay of 4.0 ns maximum and
0.5 ns minimum, because each port faces a register of a neighbouring block. The reset input is
timed like the other inputs because it leaves the top level's synchronizer on the clock. There
is no timing exception.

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
die area with the macros. Slack is in ns.

No block has finished the flow yet, so the table holds no figure. ``lh_class`` and
``lh_front`` were stopped in detailed routing after about two and a half hours, two flow runs
at a time on a machine loaded well beyond its eight cores. The -R runs of ``lh_ring`` and
``lh_out`` were started together on two cores each, on a machine loaded to about twice its
cores, and were in detailed routing when the table was written:

- ``lh_ring`` -R passed global routing with setup and hold repaired, after the macro spacing
  above. Its first detailed-routing pass ended with 53,119 violations, most of them Metal2
  shorts and spacing, and 80% of the second pass left 37,850.
- ``lh_out`` -R passed global routing with no overflow and with setup and hold repaired. Its
  detailed-routing passes ended with 106,669 and 74,135 violations, most of them Metal2 shorts
  and spacing, and 40% of the third pass left 72,656, so the router is not converging.

The -C runs of ``lh_cstore``, ``lh_ring`` and ``lh_out`` and the -R run of ``lh_cstore`` were
not started.

=============  =======  ============  ====  ==========  =========  ==========  =========  ===  ==========================
Block          Variant  Cells         Area  Setup slow  Hold slow  Setup fast  Hold fast  DRC  Make target
=============  =======  ============  ====  ==========  =========  ==========  =========  ===  ==========================
``lh_front``   both     stopped       \-    \-          \-         \-          \-         \-   ``make pnr-lh_front``
``lh_class``   -C       stopped       \-    \-          \-         \-          \-         \-   ``make pnr-lh_class``
``lh_cstore``  -C       not run       \-    \-          \-         \-          \-         \-   ``make pnr-lh_cstore``
``lh_cstore``  -R       not run       \-    \-          \-         \-          \-         \-   ``make pnr-lh_cstore_r``
``lh_ring``    -C       not run       \-    \-          \-         \-          \-         \-   ``make pnr-lh_ring``
``lh_ring``    -R       not finished  \-    \-          \-         \-          \-         \-   ``make pnr-lh_ring_r``
``lh_out``     -C       not run       \-    \-          \-         \-          \-         \-   ``make pnr-lh_out``
``lh_out``     -R       not finished  \-    \-          \-         \-          \-         \-   ``make pnr-lh_out_r``
=============  =======  ============  ====  ==========  =========  ==========  =========  ===  ==========================

The submodules of ``lh_sched``, ``lh_fft`` and ``lh_of`` have no make target yet. Two parts of
these units lie outside every submodule and need a block of their own: the result slots of
``lh_sched`` and the SRAM macro and peak queue of ``lh_of``. The five stage pairs of
``lh_fft_pipe`` differ by their ``Stage`` parameter, so each needs its own flow variant.
