Layout
======

The layout of Linhares-PSD is built block by block with the stock OpenROAD flow on the IHP
SG13G2 PDK and its SRAM macros. Every block is built from ``pnr/config.mk`` and
``pnr/constraint.sdc`` as it is instantiated in Linhares-PSD-C, and a block whose logic differs
in Linhares-PSD-R is built a second time as in -R. ``make pnr`` runs the flow for each block and
then ``pnr/figures.py``, which prints the figures from the flow's reports and fails when a
report or a figure is missing or a block misses a target. ``make pnr-lh_class`` builds one
block, ``make pnr-lh_ring_r`` builds the -R ring, and ``make -j3 pnr`` builds three at a time.

Blocks
------

The synthesized -C design has about 1,000,000 cells, so it is not laid out in one piece. Six
units are laid out whole: ``lh_front``, ``lh_ring``, ``lh_sched``, ``lh_cstore``, ``lh_class``
and ``lh_out``. ``lh_sched`` has 108,500 cells after the flow's synthesis, and 59,515 of them
are buffers that the flow removes, so it is placed at about the size of ``lh_out``. ``lh_fft``
and ``lh_of`` are laid out by their submodules. Every cell of these two units is in exactly one
block:

- ``lh_fft_input``, ``lh_fft_split``, ``lh_fft_isplit`` and ``lh_fft_energy``.
- ``lh_fft_pair`` once per stage pair, as flow variants ``s1`` to ``s5``, because the five
  pairs of ``lh_fft_pipe`` differ by their ``Stage`` parameter.
- ``lh_of_fetch``, ``lh_of_product``, ``lh_of_refine`` and ``lh_of_check``, and
  ``lh_of_peak``, which covers both coarse peak searches.
- a glue block per unit (flow variant ``glue``), which holds the logic outside the submodules.
  In ``lh_fft`` that is the flush register and its copy for the port masks, the masks, the
  fault register and the handshake gates of the energy check, with the inverse output register
  of ``lh_fft_pipe``. In ``lh_of`` it is the flush register, the two check-buffer macros, the
  peak queue and the side register.

The glue block reads the submodules as black boxes, and ``pnr/glue.tcl`` removes their
instances so that the nets which reached them become ports. A port on a net that reaches no
glue cell is removed too, because it is only a wire between two blocks. A block's ports are its
own module ports, so the wires between blocks are not part of any layout.

The cell counts after the flow's synthesis, with the buffers that the flow removes at the
floorplan, are listed below.

==================  =======  =======  =====  ======
Block               Cells    Buffers  Flops  Macros
==================  =======  =======  =====  ======
``lh_fft_input``    442      18       85     0
``lh_fft_pair`` s1  28,205   7,478    1,363  6
``lh_fft_pair`` s2  22,287   2,900    1,337  6
``lh_fft_pair`` s3  23,449   2,805    3,618  0
``lh_fft_pair`` s4  19,764   2,539    1,702  0
``lh_fft_pair`` s5  3,593    447      511    0
``lh_fft_split``    20,010   2,685    1,418  4
``lh_fft_isplit``   21,920   3,037    1,136  2
``lh_fft_energy``   168,925  87,342   5,536  0
``lh_fft`` glue     173      7        68     0
``lh_of_fetch``     2,200    270      610    0
``lh_of_product``   106,217  54,588   2,787  0
``lh_of_peak``      2,810    369      312    0
``lh_of_refine``    191,316  97,588   3,326  0
``lh_of_check``     31,661   9,136    2,799  0
``lh_of`` glue      797      55       188    2
==================  =======  =======  =====  ======

``lh_of_refine`` (about 94,000 cells without buffers) and ``lh_fft_energy`` (about 82,000)
are the largest blocks, and ``lh_of_refine`` has no submodule to split it by. At the rate of
the ``lh_out`` -R run below, about 19,000 cells an hour on two cores, each of them needs about
five hours, and ``make pnr`` needs about eleven hours at ``-j3``. These are estimates, and
neither block has been run.

The ``Variant`` parameter changes the logic of four units:

- ``lh_ring`` has the raw readout of the ring buffers in -R only.
- ``lh_out`` has the raw record formatter and the selection registers (``RAW_SEL``,
  ``RAW_AMP_MIN`` and ``RAW_CHI2_MAX``) in -R only, and the classifier control in -C only.
- ``lh_cstore`` grants the classifier's reads and holds in -C only, and in -R its scrubber walks
  the twelve channel sets and skips the classifier set.
- ``lh_sched`` adds the raw readout to the admission charge in -R only (``lh_sched_admit``).

``lh_ring``, ``lh_out``, ``lh_cstore`` and ``lh_sched`` are therefore built in both variants.
The -R run is flow variant ``r`` of the block, selected in ``pnr/config.mk``, and its make
targets carry ``_r`` after the block name. The other units are the same in both variants or, as
``lh_class``, exist in -C only, so they are built once.

Constraints
-----------

The clock ``clk_i`` has a period of 15.625 ns (64 MHz). The maximum port delays divide every
path between two blocks into shares that add up to the cycle, so blocks that meet their own
setup constraints also meet the assembled path if no wire between blocks takes more than
0.5 ns. A block output must be valid 7.0 ns after the clock edge, and a block input may arrive
7.5 ns after it. The 0.5 ns between them is left to the wire, which also holds the one gate
that ``lh_top`` places on two of these wires (the pass handshake into ``lh_of`` and the OR of
two voter flags into ``lh_out``). The ports of the IP are held to the same figures. The reset
input is timed like the other inputs because it leaves the top level's synchronizer on the
clock. There is no timing exception.

We found the paths that pass through a block without a register by timing every input to
every output of each synthesized block. On the present RTL they are:

- the store's grant, which ``lh_cstore_arb`` forms from the filter and classifier requests in
  the same cycle, and which feeds the fetch state of ``lh_class`` and ``lh_of``.
- ``rec_ready_o`` of ``lh_out``, which ``lh_class`` passes on to ``lh_sched``.
- the store's ``wr_ready_o``, which ``lh_out`` passes to ``pready_o`` and ``pslverr_o``.
- the flush register of the ``lh_of`` glue, which ``lh_of_fetch``, ``lh_of_product``,
  ``lh_of_refine`` and ``lh_of_check`` gate into their handshakes, ``cs_req_o`` and
  ``res_valid_o`` among them.
- the handshakes between the blocks of ``lh_fft`` and ``lh_of`` listed below, and the port
  masks of the ``lh_fft`` glue, which gate every handshake of the unit and the strobes into the
  energy check.

``lh_ring`` and ``lh_sched`` have no such path in either variant, and no block of ``lh_fft``
passes its flush input on. ``lh_ring``, ``lh_fft`` and ``lh_of`` register the flush of
``lh_sched`` on entry, so ``flush_o`` and the flush inputs of the units keep the 7.0 ns and
7.5 ns above.

An output that starts such a path must be valid 5.0 ns after the edge, and the block it passes
through is given 2.5 ns, so that block's output is valid at 8.0 ns. The glue of ``lh_fft``
holds a single gate on each of its paths and is given 1.0 ns. The store's path is longer, and
its cycle is split as follows:

- 6.5 ns for ``lh_class`` or ``lh_of_fetch`` to present its request and address,
- 0.5 ns of wire,
- 4.0 ns from request to grant in ``lh_cstore``,
- 0.5 ns of wire,
- 4.125 ns from the grant to the fetch state of ``lh_class`` or ``lh_of_fetch``.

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
``lh_ring``    ``win_ready_i``                                      in         10.0 ns
``lh_out``     ``rec_ready_o``                                      out        5.0 ns
``lh_out``     ``cs_wr_ready_i``                                    in         5.5 ns
``lh_out``     ``pready_o``, ``pslverr_o``                          out        8.0 ns
``lh_sched``   ``rec_ready_i``, ``res_valid_i``                     in         8.5 ns
=============  ===================================================  =========  ========

The rows of ``lh_fft`` and ``lh_of`` are listed by block. A glue port is named after the
submodule port it reaches, with two underscores between instance and port
(``u_refine__rd_buf_o``). The ``lh_of`` glue has a single flush port (``u_check__flush_i``),
which reaches every block of the unit. The last rows hold ``lh_of`` as one design, for a timing
run of the whole unit.

==================  ==============================================  =========  ========
Block               Ports                                           Direction  Valid at
==================  ==============================================  =========  ========
``lh_fft_input``    ``inv_started_i``, ``inv_full_i``               in         5.5 ns
``lh_fft_input``    ``written_i``                                   in         8.5 ns
``lh_fft_input``    ``win_valid_i``                                 in         9.0 ns
``lh_fft_input``    ``win_ready_o``, ``inv_read_o``                 out        8.0 ns
``lh_fft_pair`` s5  ``out_tag_o``                                   out        5.0 ns
``lh_fft_split``    ``wr_tag_i``                                    in         5.5 ns
``lh_fft_split``    ``xbin_ready_i``                                in         12.0 ns
``lh_fft_split``    ``written_o``                                   out        8.0 ns
``lh_fft_isplit``   ``read_i``                                      in         8.5 ns
``lh_fft_isplit``   ``ybin_valid_i``                                in         9.0 ns
``lh_fft_isplit``   ``started_o``, ``full_o``                       out        5.0 ns
``lh_fft_energy``   ``win_valid_i``                                 in         10.0 ns
``lh_fft_energy``   ``xbin_valid_i``                                in         12.0 ns
``lh_fft_energy``   ``ybin_valid_i``                                in         9.0 ns
``lh_fft`` glue     ``u_input__win_ready_o``                        in         8.5 ns
``lh_fft`` glue     ``xbin_ready_i``                                in         10.5 ns
``lh_fft`` glue     ``u_input__win_valid_i``, ``xbin_valid_o``,     out        8.5 ns
                    ``u_isplit__ybin_valid_i``, ``ybin_ready_o``,
                    ``u_energy__ybin_valid_i``, ``chk_valid_o``
``lh_fft`` glue     ``win_ready_o``, ``u_energy__win_valid_i``      out        9.5 ns
``lh_fft`` glue     ``u_split__xbin_ready_i``,                      out        11.5 ns
                    ``u_energy__xbin_valid_i``
``lh_of_fetch``     ``flush_i``                                     in         5.5 ns
``lh_of_fetch``     ``cs_req_o``, ``cs_addr_o``                     out        6.5 ns
``lh_of_fetch``     ``cs_gnt_i``, ``coef_ready_i``                  in         11.5 ns
``lh_of_product``   ``flush_i``                                     in         5.5 ns
``lh_of_product``   ``xbin_valid_i``, ``ybin_ready_i``              in         9.0 ns
``lh_of_product``   ``coef_ready_o``                                out        11.0 ns
``lh_of_product``   ``xbin_ready_o``                                out        10.0 ns
``lh_of_refine``    ``flush_i``                                     in         5.5 ns
``lh_of_refine``    ``rd_buf_o``                                    out        5.0 ns
``lh_of_refine``    ``rd_data_i``, ``refined_ready_i``              in         8.5 ns
``lh_of_check``     ``flush_i``                                     in         5.5 ns
``lh_of_check``     ``fchk_valid_i``                                in         9.0 ns
``lh_of_check``     ``refined_ready_o``, ``res_valid_o``            out        8.0 ns
``lh_of`` glue      ``u_check__flush_i``                            out        5.0 ns
``lh_of`` glue      ``u_refine__rd_buf_o``                          in         5.5 ns
``lh_of`` glue      ``u_refine__rd_data_i``                         out        8.0 ns
``lh_of`` unit      ``cs_req_o``, ``cs_addr_o``                     out        6.5 ns
``lh_of`` unit      ``cs_gnt_i``                                    in         11.5 ns
``lh_of`` unit      ``xbin_valid_i``, ``ybin_ready_i``,             in         9.0 ns
                    ``fchk_valid_i``
``lh_of`` unit      ``xbin_ready_o``                                out        10.0 ns
``lh_of`` unit      ``res_valid_o``                                 out        8.0 ns
==================  ==============================================  =========  ========

Three chains are longer than one block:

- ``lh_fft_isplit`` presents ``started_o`` and ``full_o`` at 5.0 ns, the input block forms
  ``win_ready_o`` from them by 8.0 ns, and the glue masks it, so the ring's ``win_ready_i`` and
  the energy check's ``win_valid_i`` arrive at 10.0 ns.
- the product forms ``xbin_ready_o`` from the coefficient handshake by 10.0 ns, and the glue
  gates it into the split's ``xbin_ready_i`` and the energy check's ``xbin_valid_i``, which
  arrive at 12.0 ns.
- the split's ``xbin_valid_o`` leaves the glue at 8.5 ns, and the product forms
  ``coef_ready_o`` from it and from the coefficient word by 11.0 ns, so the fetch block's
  ``coef_ready_i`` arrives at 11.5 ns.

The tightest share is that of the filter's fetch block, because its flush input arrives at
5.5 ns and leaves 1.0 ns to ``cs_req_o``.

Every port has a minimum delay of 0.5 ns, in and out. These do not add up across a path in
the same way, so hold between blocks is left to the assembly.

The flow times the slow corner (1.08 V, 125 C) and the fast corner (1.32 V, -40 C for the
standard cells, -55 C for the macros). The figures are taken after detailed routing, with
parasitics extracted by OpenRCX.

Flow settings
-------------

- The buffers that synthesis inserts, about half of the cells of the larger units, are removed
  at the floorplan, and the design is buffered again for its placed wires.
- The core is sized for 30% utilization, 20 um inside the die, and cells are placed at a
  density of 0.40.
- Global routing derates Metal2 to Metal5 by 50%. The platform derates them by 5%, and with
  that setting and a density of 0.60 the global router found no overflow where the detailed
  router could not fit the wires.
- The pins are kept off every die edge that lies within 100 um of a macro, along the macro and
  100 um beyond its ends (``pnr/io.tcl``). The macros block Metal2 to Metal4, so such a pin is
  reached only through the strip between macro and edge.
- Hold is repaired to a margin of 0.2 ns, and to 0.4 ns in ``lh_front``. The flow does not
  repair timing after detailed routing. Repaired to 0.2 ns, the data inputs of the FIR history
  macro in ``lh_front`` ended at -0.107 ns after routing, because the macro's hold time of
  0.86 ns at the slow corner grows with the slew at its data inputs. With 0.4 ns in every
  block, ``lh_out`` -C reached the resizer's buffer limit after 8,647 hold buffers.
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
die area with the macros. Area is in mm2, slack in ns and time in hours of wall time, summed
over the flow steps. Unrouted counts the signal nets with two or more pins and no wire. Every
run used two cores of a shared machine, and the commit is the one whose tree the flow read.

Present settings
~~~~~~~~~~~~~~~~

``lh_front`` and ``lh_out`` -C met every target on the present settings. ``lh_out`` -C read
commit ``6b94aec``, whose settings and ``lh_out`` constraints are those of the present tree. It read commit ``d0ae523``, whose RTL
of ``lh_front``, settings and 0.4 ns hold margin for it are those of the present tree, and the
SDC has no case for it. Its first detailed routing ended during antenna repair without a
result, and the flow was resumed from the global-routing result of the same tree. The time
below leaves out that lost attempt. Detailed routing ended with no violation and no antenna
violation after antenna repair (19 diodes), and every cell reached the supply grid.

==============  =======  =======  ======  =====  ==========  =========  ==========  =========  ===  ========  ====
Block           Variant  Commit   Cells   Area   Setup slow  Hold slow  Setup fast  Hold fast  DRC  Unrouted  Time
==============  =======  =======  ======  =====  ==========  =========  ==========  =========  ===  ========  ====
``lh_front``    both     d0ae523  29,595  1.728  +0.672      +0.308     +5.178      +0.128     0    0         2.5
``lh_out``      -C       6b94aec  47,694  2.715  +0.472      +0.460     +1.668      +0.190     0    0         2.8
==============  =======  =======  ======  =====  ==========  =========  ==========  =========  ===  ========  ====

The following runs had not finished when this note was written:

- ``lh_out`` -R, on commit ``6b94aec``. It passed clock tree synthesis with hold repaired to
  0.2 ns (4,158 hold buffers) and global routing with no overflow and +0.595 ns of setup
  slack, and its detailed-routing passes ended with 30,874, 8,739, 7,117, 264 and 0
  violations. ``lh_out`` -C took the same path (3,771 hold buffers, passes ending with 25,760,
  7,501, 6,034, 191, 1 and 0 violations, and a second routing after antenna repair).
- ``lh_ring`` -C, on commit ``46ea555``, which was started after ``lh_front``.

``lh_ring`` -R, ``lh_sched`` in both variants, ``lh_class``, ``lh_cstore`` in both variants
and every block of ``lh_fft`` and ``lh_of`` have not been run on the present settings. The
blocks of ``lh_fft`` and ``lh_of``, ``lh_ring`` and ``lh_sched`` were synthesized by the flow
on their present RTL for the cell counts and the port shares above.

Earlier settings
~~~~~~~~~~~~~~~~

``lh_cstore`` in both variants and ``lh_class`` finished under the earlier settings (40%
utilization, density 0.60, the platform's 5% derating and 17.5 um margin, hold repaired to
0.2 ns) and met every target. Every net was routed and every cell reached the supply grid.
Their RTL has not changed since, and they have not been run on the present settings.

=============  =======  =========  =====  ==========  =========  ==========  =========  ===
Block          Variant  Cells      Area   Setup slow  Hold slow  Setup fast  Hold fast  DRC
=============  =======  =========  =====  ==========  =========  ==========  =========  ===
``lh_class``   -C       19,581     0.740  +1.206      +0.356     +2.096      +0.193     0
``lh_cstore``  -C       17,168     8.761  +1.130      +0.212     +2.829      +0.132     0
``lh_cstore``  -R       17,203     8.758  +0.475      +0.103     +2.773      +0.101     0
=============  =======  =========  =====  ==========  =========  ==========  =========  ===

The worst setup path of ``lh_cstore`` -C and of ``lh_class`` at the slow corner is on the
store's request and grant. In ``lh_cstore`` -C it runs from ``rd_req_i`` to ``rd_gnt_o`` and
takes 2.87 ns of the store's 4.0 ns share, and in ``lh_class`` it runs from ``cs_gnt_i`` to the
fetch state with 1.21 ns of slack. In ``lh_cstore`` -R it runs from the write buffer's count to
``wr_ready_o``, whose share is 5.0 ns, with 0.475 ns of slack.

The settings were chosen from the runs below.

- ``lh_out`` -R with the earlier settings passed global routing with no overflow. Its
  detailed-routing passes ended with 106,669 and 74,135 violations, most of them Metal2 shorts
  and spacing, and 40% of the third pass left 72,656.
- ``lh_out`` -R with a 30% derating and density 0.45 had 19,795 violations at 60% of its
  first pass and was stopped.
- ``lh_out`` -R with a 50% derating, density 0.40 and 30% utilization passed global routing at
  46% of the derated capacity with no overflow and a setup slack of +0.50 ns. Its passes ended
  with 30,403, 9,834, 8,173, 322, 103, 103, 101, 100 and 100 violations. The last 100 were
  Metal3 spacing between right-edge pins and the via stacks from the row rails to the supply
  ring, so it was stopped and the margin widened.
- ``lh_front`` with a 30% derating and density 0.45 failed global routing with an overflow of
  2,263, all of it at the top edge, where the pin placer had put 329 pins behind the macro.
  With the pins kept off that edge it passed, and its passes ended with 14,082, 6,516, 5,581,
  318, 5 and 0 violations in 58 minutes. With 40% utilization and hold repaired to 0.2 ns
  it ended with setup slack of +1.642 ns (slow) and +5.579 ns (fast) and hold slack of
  -0.107 ns and -0.024 ns at the data inputs of the FIR history macro, which led to the 0.4 ns
  hold margin of ``lh_front``.
- ``lh_out`` -C with hold repaired to 0.4 ns failed at clock tree synthesis. Hold repair
  reached the resizer's buffer limit after 8,647 hold buffers and could not meet the margin.
