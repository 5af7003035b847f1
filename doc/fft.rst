Transform pipeline
==================

``lh_fft`` runs every forward and inverse transform of the block on one radix-2^2 single-path
delay feedback pipeline of five stage pairs. It takes one complex 18-bit sample per cycle and
follows the interface specification, section Transform arithmetic, to the bit. The pipeline
is free-running. A frame of 1,024 samples has no gaps, and frames may have gaps between them.
Every sample has a tag (valid, direction, pass id, stream position and exponent), so no stage
needs a frame counter. The delay lines carry only the sample parts and rebuild the tag beside
them.

The unit is built from these modules:

* ``lh_fft_input`` schedules the input and feeds forward frames as ``x << 3`` with exponent -3.
* ``lh_fft_pair`` holds two butterflies, the twiddle multiply (pairs 1 to 4) and a normalizer.
* ``lh_fft_split`` holds two reorder buffers, the alignment and the split.
* ``lh_fft_isplit`` holds the inverse split and the inverse buffer (1,024 x 52), normalized
  and with its parts swapped on read.
* ``lh_fft_delay`` is a delay line with its tag rebuild.
* The twiddles come from ``lh_cos_pkg``, the quarter-wave table that the filter uses too.

A normalizer holds its sub-block for exactly its length and registers the shift in the cycle
the first sample leaves. The stage pairs take 1,032, 264, 72, 24 and 8 cycles, so a sample
leaves the pipeline 1,401 cycles after its beat is taken. Twiddle products use three real
products, whose sums equal the usual four exactly. The twiddle angle is registered before the
table lookup, because the tag that selects it comes from the butterfly's output register.

No product wider than 18 x 18 bits is formed in one cycle. Every twiddle product, in the stage
pairs, the split and the inverse split, is registered as two partial products of the upper
and the lower half of its data operand (the lower half unsigned), and the next cycle adds them,
forms the difference and rounds. That cycle held the difference and the rounding before, so
the latencies did not change.

The two reorder buffers share two banks of 1,024 x 44 bits. Bank 0 keeps bins below 512 of
both buffers and bank 1 the others, so the split reads both bins of a pair in one cycle and
delivers one bin per cycle while ``lh_of`` is ready. The exponent of every bin is kept in its
word, because each bin leaves stage pair 5 with an exponent of its own and the frame's largest
is known only after the last bin. The bank outputs, and the inverse buffer's output, are
registered before any arithmetic, for the same reason as the delay lines below.

Delay lines
-----------

A line of 64 samples or more is a two-port macro that is written and read in every cycle, with
the read two addresses ahead of the write, and a register on its output. The macros take 5.2 to
7.4 ns from clock to output at the slow corner, so the butterfly after a line starts from that
register. A shorter line is a shift register. The two 2P 64x32 macros of a 64-sample line take
105,000 um2, less than the cells of its 2,560 flops (about 125,000 um2 at 49 um2 per flop),
while the 1,216 flops of a 32-sample line take only 60,000 um2. The tiles of a macro line are 32
bits wide, and the rest of the word goes to the narrowest macro of the same depth that holds it.

Every macro word carries a parity bit above the two parts. It is formed from the write data
and checked on the output register, beside the butterfly that reads the parts from that
register. The check's result is registered before it joins the self-check faults, so the
parity tree is neither on the macro's output path nor on the butterfly's. A word that fails
while it leaves with a valid tag fails the verdict of its sample's direction and pass id. Words
that leave with an invalid tag are not checked, because the macros are never cleared.

Only the two parts of a sample travel in a line. The rest of the tag changes rarely: the valid
bit, direction and pass id are constant over a frame, the exponent over an input sub-block of
the stage pair, and the position rises by one per sample. A line of 8 samples or more keeps
two run registers beside it. A run starts at a change of the valid bit, at position 0 and at a
change of exponent, and its register holds the tag of its first sample and the cycle at which
that sample leaves the line. Between run starts the output position counts up. The sub-blocks
of a stage pair are at least twice as long as any of its lines, so only the end of one frame
and the start of the next can be pending together. A line of 4 samples or fewer shifts the
22-bit tag along with the sample, because its run registers (about 105 flops) would be larger.
In simulation every rebuilt tag is compared with a shifted copy (``TagRebuilt``).

.. list-table::
   :header-rows: 1
   :widths: 12 12 10 10 12 30 14

   * - Pair
     - Line
     - Depth
     - Width
     - Bits
     - Implementation
     - Tag
   * - 1
     - bf1
     - 512
     - 39
     - 19,968
     - 2P 512x32 and 512x8
     - runs
   * - 1
     - bf2
     - 256
     - 41
     - 10,496
     - 2P 256x32 and 256x16
     - runs
   * - 1
     - norm
     - 256
     - 43
     - 11,008
     - 2P 256x32 and 256x16
     - runs
   * - 2
     - bf1
     - 128
     - 39
     - 4,992
     - 2P 256x32 and 256x8
     - runs
   * - 2
     - bf2
     - 64
     - 41
     - 2,624
     - two 2P 64x32
     - runs
   * - 2
     - norm
     - 64
     - 43
     - 2,752
     - two 2P 64x32
     - runs
   * - 3
     - bf1
     - 32
     - 38
     - 1,216
     - flops
     - runs
   * - 3
     - bf2, norm
     - 16
     - 40, 42
     - 640, 672
     - flops
     - runs
   * - 4
     - bf1
     - 8
     - 38
     - 304
     - flops
     - runs
   * - 4
     - bf2, norm
     - 4
     - 40, 42
     - 160, 168
     - flops
     - shifted
   * - 5
     - bf1
     - 2
     - 38
     - 76
     - flops
     - shifted
   * - 5
     - bf2, norm
     - 1
     - 40, 40
     - 40, 40
     - flops
     - shifted

The widths of the macro lines include the parity bit. The lines hold 51,840 bits in macros
(861,000 um2) and 3,316 bits in flops. Their tags take 10 sets of run registers (1,130 flops)
and 264 shifted flops, and the word checks six fault registers of 8 flops. The parity bit
moved the 256-word line of bf2 in pair 1 from a 256x8 to a 256x16 macro, and the other lines
kept their macros. The reorder buffers take two 2P 1024x32 and two 1024x16 (839,000 um2) and
the inverse buffer two 1024x32 (528,000 um2). In all the unit uses these two-port macros: four
1024x32, two 1024x16, one 512x32, one 512x8, three 256x32, two 256x16, one 256x8 and four 64x32.
The figures come from the macro outlines in the PDK and a Yosys elaboration of ``lh_fft`` with
the macro wrapper.

Scheduling
----------

An inverse frame starts as soon as its buffer is complete and the input is idle. A forward
frame takes its first beat only when all of these hold:

* The input is idle and no inverse frame is waiting.
* No product of the pending inverse fill has arrived, so that inverse cannot be ready within
  1,024 cycles.
* The previous forward frame is complete in its reorder buffer.
* Fewer than two forward frames hold a reorder buffer.

Frames fill the two buffers in turn and the split empties them in the same order. A frame holds
its buffer from its first beat until the split reads its last pair. A forward frame is
admitted only while a buffer is free, and that buffer stays free until the frame's first bin
arrives 1,401 cycles later, so a hold of ``xbin_ready_i`` of any length never lets a write meet
unread bins. A long hold only delays the next forward frame. ``ReorderReleased`` asserts that
no bin is written to a buffer the split still holds.

In steady state a forward frame starts right after the previous one is complete in its buffer,
which gives 2,425 cycles per pass (1,024 input cycles and the pipeline latency). The split of a
frame starts when the frame is complete. A hold of ``xbin_ready_i`` delays the product and so
the inverse frame, whose turn at the input ends about 350 cycles before the forward frame after
next is due. Holds that total less than about 350 cycles in one frame leave the rhythm
unchanged, and a longer hold delays every later pass by its excess. ``lh_of`` holds ready for
at most a few cycles per frame.

``win_ready_o`` is formed from flops alone and is high while these rules let a frame start,
whether or not a beat is offered. The window port and the product port are not ready in reset
and in the first cycle after it.
Their ready signals come from flops that are set one cycle after reset, because the
synchronized reset must not feed logic. A beat offered in the first cycle after reset is
taken in the second.

Flush
-----

``flush_i`` comes from the scheduler's watchdog, straight from a flop, and is high for
``FLUSH = 16`` cycles. The unit registers it once on entry (``flush_q``) and uses nothing else
inside, so for a flush high in cycles ``e + 1`` to ``e + 16`` the unit is flushed in cycles
``e + 2`` to ``e + 17``, in the same cycles as the ring's pass readers and ``lh_of``. No path
leads from ``flush_i`` to an output port.

Every register that is cleared by reset is cleared in every cycle of ``flush_q``. In the
transform these are the input state and counters, every tag and run register of the delay
lines, the normalizers' shifts, the reorder buffer ownership and slot pipe, the output FIFO and
the inverse split's beat, fill and read state. In the energy and linear checks they are the
valid bit of every stage, the first flags of the accumulators, the window beat count, the state
of the two square roots, the self-check faults and the ready bits of the pass tables. The RAMs
and the data registers are not flushed, because no valid bit or tag marks them valid
afterwards. The peak registers of the normalizers have no reset, because every sub-block
starts its peak afresh at position 0. In the checks the data registers have no reset either,
and they include the accumulators, the window samples of the linear check and the pass
tables. A pass writes its own samples before they are read, every table entry is read with
its ready bit, and a verdict that finds that bit low fails.

The registers behind the ports clear only at the first edge of the flush, so ``win_ready_o``,
``ybin_ready_o``, ``xbin_valid_o``, ``ysmp_valid_o`` and ``chk_valid_o`` are masked at the top
of the unit in every flushed cycle. The masks take a copy of ``flush_q`` of their own
(``live_n_q``), held inverted so that synthesis keeps it apart. Behind the buffer tree of the
clears they missed 64 MHz by 3.2 ns. The same copy masks ``win_valid_i``, ``ybin_valid_i`` and
``xbin_ready_i`` on their way in, so a stage takes a beat exactly when its port does. The
ready flops are cleared too, so the ports behave as after reset. A beat offered in the first
cycle after the unit's flush is taken in the second. A pass cut by a flush gets no verdict,
and a verdict still in the pipeline is dropped.

Accuracy
--------

We bound the error against a double-precision FFT by the rounding noise that the frame's own
exponents imply. Every product rounded at exponent ``e`` and every sample shifted right to
exponent ``e`` adds a variance of 4^e / 12 per part, and each later stage pair raises that
energy by 4. The error norm of ``X * 2^E_X`` (weighted as in the forward energy check, so it
equals the norm of the error in ``x``) and the rms error of ``yhat`` must stay within twice
the prediction. Noise-like frames measure 0.95 to 1.2 times the prediction.

Note that the forward input is not normalized. The first twiddle rounding happens at exponent
-3, so the error norm has a floor of about 0.7 LSB (0.015 LSB rms per sample). This is why the
forward energy check takes its ``D`` from ``max(E_X, -6)``. With ``D = 32 * 2^E_X`` alone, 26
of 107 frames in a model run failed, all with ``E_X`` below -5, and the floor removes these
false alarms with a margin of 8.

Verification
------------

``make unit-fft`` runs ``tb_fft`` with stand-ins for the ring (pre-read of 130 to 260 cycles),
the scheduler and ``lh_of``. The filter stand-in applies one of two filter sets, holds the first
bin until the check buffer of the pass two earlier is free, and drops ready in one cycle of
sixteen. It holds two passes for 160 cycles. In two further events it holds one bin of a pass
from the cycle it is offered: 5,000 cycles in mid-frame, 4,000 on the first bin, 2,000 on the
last bin, and 376, 1,500 and 9,000 cycles on three passes in a row. A hold of the first bin
keeps the pass's products from starting, so only the reorder buffer rule stops the next forward
frame. One window arrives late, so its pass waits for the inverse of the pass before. A reset is
applied in mid-traffic, and a window beat offered in the first cycle after it must be taken in
the second. The cases include pulses with the baseline removed, tiny and full-scale signals,
zeros, noise at several levels, and two frames that saturate a normalizer. ``check.py`` compares
every X, inverse output and exponent with an integer model written from the specification, and
charges every event without deliberate holds or late windows against the specification's
admission charges.

Nine further events start on an idle pipeline and are flushed once each, in mid forward frame,
in mid inverse output, three cycles after the last inverse output (while the verdict is
formed), while X leaves the split and in mid product fill. In four of them a register bit is
first inverted with the assertions off, each of which halted the pipeline in the upset
campaign: a tag bit of the first butterfly of stage pair 1, a set bit of the inverse split's
fill count ``written_q``, bit 2 of its ``beat_q``, and bit 7 of the tracking counter ``now_q``
of a stage pair 1 delay line, set while a run is due within 128 cycles. Inverted at a fixed
beat instead, that bit did not halt the pipeline with seed 3, and the parity check failed the
pass's forward verdict. No pass may leave in the 12,000 cycles that follow, and then the
flush comes. The testbench's stand-ins drop their passes one cycle after ``flush_i`` rises,
as the other units do. Every port must be quiet in the unit's flush, the window port must not
be ready in the first cycle after it and must take the waiting beat in the second, and every
later pass must be bit-exact. Five more events each upset one register that the self-checks cover, without a
flush (see Self-checks), and that pass's verdict must fail.

Eight one-pass events on an idle pipeline flip two bits each in the macro words of the delay
lines. The testbench keeps the tag of the sample in every word as it is written, so it knows
what each flip hits. In the first six events each macro line gets one flip in the forward frame
and one in the inverse frame, at 1 to depth - 2 cycles after the word was written, on bits 0,
9, 14, 18, 19, 21, 30, 37 and 41 and on the parity bit. These words are still to be read, and
the verdict of the flipped direction must fail. The last two events flip words that were
already read and wait for their next write, or that hold no valid sample, and their
passes must be exact with a clean verdict. ``check.py`` lists every flip with its verdict and
whether its pass still matches the model.

A monitor takes every verdict. Each pass whose inverse output is complete must get one within
40 cycles, in pass order, with its id and without a failure, unless a reset or flush comes
first.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Result (seed 1)
     - Value
   * - Passes compared bit for bit (35 more dropped by the reset and the flushes, 11 upset)
     - 67 of 67
   * - Verdicts as expected (1 more dropped by the flush during a verdict)
     - 77 of 77
   * - Flips of macro words still to be read that failed their verdict
     - 12 of 12
   * - Other flips of macro words with an exact, clean pass
     - 4 of 4
   * - Upsets that halted the pipeline until the flush
     - 4 of 4
   * - First pass on an idle pipeline, command to result
     - 7,314 cycles (57.1 periods)
   * - Later passes
     - 2,425 cycles each
   * - Event of 12 passes, first command to last result
     - 33,910 cycles (264.9 periods)
   * - Largest hold in one frame
     - 9,061 cycles
   * - Least time from a buffer's release to the next write into it
     - 2,567 cycles
   * - Cycles a window waited only for a reorder buffer
     - 1,590

Every charged event meets its charge, and the pass rhythm stays within the admission charges
of 60 sample periods for a first pass (7,680 cycles) and 20 for each further pass (2,560
cycles). The figures did not move when the flush, the partial products and the self-checks
were added, because no latency changed. Seeds 2 to 4 also pass, with first passes of 7,281 to
7,327 cycles and events of 12 passes of 33,881 to 33,987 cycles.

Self-checks
-----------

The energy and linear checks look only at the ports, and three registers inside the pipeline
were found to move an amplitude by 0.1 to 0.7% without failing them: the input register, a
twiddle product and a tracking counter of a delay line. Each kind now checks itself and reports
a fault for the direction and pass id of the samples it holds. The faults are registered at
their source, in each stage pair and at the top, and ``lh_fft_energy`` keeps one bit per pass
id and direction until the pass's verdict leaves, where it fails the forward or the inverse
verdict. A fault is kept there at least 12 cycles before the last inverse output of its pass.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Check
   * - Input register
     - One parity bit over both parts and one over the tag, taken from the window beat or the
       inverse buffer output beside the select and compared every cycle.
   * - Twiddle partial products
     - Residue mod 3 of each of the six partial products in every stage pair, against the
       product of the residues of its two operands, which are formed beside the multiplier
       from the same operand registers.
   * - Tag rebuild
     - One parity bit over the run registers, the head, tail and count, the tracking counter
       and the previous and current tag of every delay line of 8 samples or more, formed from
       their next values.
   * - Delay-line words
     - One parity bit in every word of the macro lines (64 samples or more), formed from the
       write data and checked on the output register for every sample with a valid tag.

In ``tb_fft`` an upset of each kind, in a forward frame and for two kinds also in an inverse
frame, fails the verdict of its pass: bit 12 of the input register, bit 5 of a partial product
of stage pair 2, and the tracking counter of a stage pair 2 delay line set one lower, which
makes a pending run leave a cycle late. With the faults disconnected from the verdicts, all
five upsets passed the energy and linear checks. The passes after them are bit-exact.

The third upset campaign found one more. Bit 14 of word 23 of the bf1 line of stage pair 1
(``g_pair[0]``) was flipped 3,729 cycles after the issue of channel 5's pass, and that
channel's amplitude moved by 0.36% with a clean verdict. We ran the shard again on the previous
RTL, with the line's output word and tag printed, and got the same result. The flip came while
the second half of that pass's forward frame passed the line, 297 cycles after the word was
written and 213 cycles before it was read. The word held the first butterfly's difference of
stream positions 227 and 739. Bit 14 is in the imaginary part, so that difference changed by
2^14 at exponent -3, which is the same as errors of +1,024 and -1,024 LSB in window samples 455
and 1,479. The linear check sees the window only at its four indices, and the change of energy
stayed within the frame's forward tolerance. The campaign reported this miss with a change of
427%, but that figure is the largest over every pass charged to the
upset in its stopped run. It came from the failed first run of a later pass (SEQ 13, channel
3), which was re-run.

Before the word parity, a macro word held one sample part between two stages with no check of
its own. Run against that RTL, the flips of ``tb_fft`` failed 2 of 12 verdicts, both on the top
bit of a part in an inverse frame (the real part in bf1 of pair 1, the imaginary part in bf1 of
pair 2), and every flipped pass differed from the model. With the word parity all 12 fail.

These registers of the transform are still not covered by a check of their own: the
operands of the twiddle products and their rounded outputs, the twiddle products of the split
and the inverse split, the data and the shifted tags of the short lines, the macro pointers
of the long lines, and the inverse split's fill count. An upward upset of the fill count ends
a fill early and leaves a few bins of the previous frame in the inverse buffer. In one trial in
``tb_fft`` that pass left with wrong outputs and a clean verdict.

Energy checks
-------------

``lh_fft_energy`` checks every pass by energy, as the interface specification defines in its
section Datapath checks. It watches the beats accepted at the four ports of ``lh_fft``, and
from inside the transform it takes only the self-check faults. Each stream has its own
three-stage path: the beat is registered, its squares are formed, and an exact accumulator
adds them (40 bits for ``Sx``, 53 for ``SX``, 57 for ``SY``). The squares of the window and of the inverse output are registered apart and
added in the next stage. The squares of ``X`` and ``Yp`` (21 and 23 bits) are registered as two
partial products each, of the upper and lower half of the part times the whole part. An inverse output is shifted by ``2 d[m]`` to units of ``4^E_Y`` before it is
added to a 70-bit accumulator that saturates. At the last beat of a frame the totals and the
exponent go into a table indexed by pass id. An entry is rewritten only by the next pass with
the same id, so four entries serve the four passes that can be in flight.

The only square roots are those of the reference energies ``Sx`` and ``Ein``. Two sequential
units compute them at one bit per cycle (20 and 33 cycles), starting at the last window beat and
the last product beat, which come thousands of cycles before the roots are needed. The forward
compare runs in four stages after the last bin of X, and its verdict waits in the table for the
inverse. The inverse compare needs only shifts, one subtraction and one comparison, so the
verdict leaves 7 cycles after the last inverse output. The output energy saturates through a
sticky carry beside its accumulator, which equals clamping every step. No divider is used. A
verdict that finds its forward verdict or its root missing reports a failure, and an assertion
fires, because the transform never delivers a pass in that order.

Linear check
~~~~~~~~~~~~

Energy is a poor detector of a wrong amplitude. A matched filter's output moves by about half
the relative change of the energy, and a flip of the sign bit of a part near ``2^16`` nearly
negates that part and leaves ``|X[k]|^2`` almost unchanged. Everything after the split sees
the same bad ``X``, so the filter's own checks cannot help. ``lh_fft_energy_lin`` therefore
also compares four one-point inverse transforms of ``X`` with the window samples they must
reproduce, as the specification's forward check defines.

The four samples ``x[n_j]`` are taken from the window beats into a table indexed by pass id.
The ``X`` stream passes through a seven-stage path, one bin per cycle:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - 0
     - The beat is registered.
   * - 1
     - The phases ``k n_j mod 2048`` are formed as products with constants, and
       ``|Re X| + |Im X|`` for ``A``.
   * - 2
     - Each phase is folded onto the quarter-wave table of ``lh_cos_pkg``, as in
       ``lh_of_refine``.
   * - 3
     - The table values are read and negated where the fold says so.
   * - 4
     - Two 21 x 18 bit products per odd checkpoint, six in all. Each is formed as two
       partial products of the upper 11 and lower 10 bits of the ``X`` part.
   * - 5
     - The partial products are joined and the difference is taken.
   * - 6
     - Exact accumulators, 50 bits for each ``P_j`` and 34 bits for ``A``. Bins 0 and 1,024
       are added once and every other bin twice.

``n_0 = 0`` needs no multiplier, because ``Tc[0] = 65536`` and ``Ts[0] = 0``, so ``P_0`` is
the weighted sum of ``Re X`` shifted by 16. Four compare stages follow the last bin. They
take ``floor(sqrt(Sx))`` from the energy check's table, form ``Tl`` and ``C_j`` with shifts,
and compare the four deviations in parallel on 72 bits. The verdict goes into its own table
by pass id and is ORed into the forward verdict when the inverse verdict leaves.

We synthesized ``lh_fft_energy`` on its own with the project's Yosys settings and timed it
before placement at 64 MHz and the slow corner. The linear check takes it from 77,864 to
163,025 cells (0.89 to 1.61 mm2). With high-fanout nets buffered the worst setup slack is
+1.37 ns (+1.11 ns before). Without buffering the fold outputs that address the table lookups
dominate, because each drives a quarter-wave table of 513 entries. The linear compare and the
energy compares read their pass tables one stage early, so the table multiplexers stay off
the tolerance paths.

The window indices come from ``dv/unit/energy/checkpoints.py``. With ``n_0 = 0`` every real
part already has weight 65,536, so the three odd indices are chosen to make the smallest, over
``k = 1 .. 1023``, of the largest ``|sin(2 pi k n_j / 2048)|`` as large as possible.
Multiplying every index by one odd number only permutes ``k``, so the search fixes
``n_1 = 1`` and tries every pair of further odd indices. The best is ``n = 1, 51, 507``, with
a smallest table value of 19,600 (0.299 of full scale, first reached at ``k = 99``). Two odd
indices reach only 0.095.

Bounds
~~~~~~

The energy difference is ``2 <z, n> + |n|^2`` for a signal ``z`` and a rounding error
``n``. We bound the standard deviation of the first term and the mean of the second with the
rounding model of Accuracy (variance ``4^e / 12`` per part, 1.5 times that for a one-bit shift
with ties to even). A stage-pair rounding at exponent ``e_s`` after pair ``s`` reaches the
output scaled by the remaining pairs, and its exponent obeys ``2^(e_s - s) <= 2^-16`` times the
signal norm, because a normalized sub-block peak cannot exceed the norm. The ports show only
``E_X``, ``E_Y`` and ``e[m]``, so the bound must take this worst case for every stage pair.

* Forward. The stage pair 1 twiddles round at the fixed exponent -3 and give at most
  ``2.3 * 2^-6 * sqrt(Sx)``. The five normalizers and the twiddles of pairs 2 to 4 give at most
  ``9.4 * 2^E_X * sqrt(Sx)``, with ``2^(e_s - s) <= 5.7 * 2^E_X``. Together this is at most
  ``11.7 * 2^Ef * sqrt(Sx)``, and the gain of 80 is 6.8 times that. The mean of
  ``|n|^2`` is at most ``46,000 * 4^Ef``, which ``2^16`` covers.
* Inverse. The rounding of ``Q`` in the inverse split gives at most ``9.3 * 2^E_Y * sqrt(Ein)``.
  The normalizer of the inverse buffer, the five stage-pair normalizers and the twiddles give
  at most ``163 * 2^emax * sqrt(Ein)``, with ``emax`` the largest ``e[m]`` and
  ``2^(e_s - s) <= 2.8 * 2^emax``. Together this is at most ``173 * 2^Ei * sqrt(Ein)`` with
  ``Ei = max(E_Y, emax)``, which is ``E_Y`` plus the specification's ``s``. The gain of 1,024
  is 5.9 times that. The mean of ``|n|^2`` is at most ``1.34e7 * 4^Ei``, which ``2^24``
  covers. The truncated terms of ``Eout`` lose less than 1,024 units in total.
* Linear. ``P_j - C_j`` is ``2^(27 - E_X)`` times the error of sample ``n_j`` of the signal
  that ``X`` stands for, plus the rounding of the table values, which is at most ``A_j / 2``.
  An error added after stage pair ``s`` returns to the time domain through the inverse of the
  first ``s`` pairs, which spreads it over ``4^s`` samples with gain ``4^-s``, so one sample
  sees at most ``4^-s`` times the variance of one rounding. Here the exponents are bounded by
  ``2^(e_s - s) <= 2^-16 * sqrt(Sx)``, which the port does show, and not through ``E_X``. Per
  sample and in LSB squared, the five normalizers give at most ``Sx * 2^-35`` each, the
  twiddles of pairs 2 to 4 ``Sx * 2^-32 / 48`` each, the stage pair 1 twiddles ``1 / 3,072``,
  and the alignment to ``E`` with the split twiddles ``5.7e-4 * 4^E_X``. Six standard
  deviations are then at most ``4.98 * 2^-16 * sqrt(Sx) + 0.108 + 0.143 * 2^E_X`` LSB. The
  three terms of ``Tl`` cover them with ``5 * (r + 1)``, ``2^(24 - E_X)`` and ``2^25``.

Real frames sit far below these worst cases, so the checks are loose by the figures below. A
tighter energy check would need the internal block exponents at the ports. The linear check
gets its tightness from ``Sx``, which for a slow pulse is far below the full-scale noise that
``E_X`` allows.

Verification
~~~~~~~~~~~~

``make unit-energy`` runs ``tb_energy``. ``prep.py`` builds the port data of every pass with
the integer model of the pipeline, and ``energy_ref.py`` decides each verdict from the
specification's formulas. The testbench drives the four streams overlapped as the transform
delivers them, with gaps in the window, X and product streams and pass ids that wrap. Every
ninth inverse is held for 5,000 cycles, which puts four passes in flight and sends the next
inverse frames back to back. A reset is applied while the bins of pass 20 leave the split,
and the passes in flight then are run again with new ids at the end. The first pass after the
reset is a full-scale impulse whose energy lies in its first beat, and that beat comes in the
first cycle after the reset. Every verdict is compared with the reference and must leave
within 40 cycles. The energy and linear parts of the forward verdict are also read inside the
checker and compared one by one, because a pass that fails one part would otherwise hide the
other.

The clean passes are 60 frames with both filter sets of the transform test: zeros, one LSB,
full-scale DC, impulse, Nyquist and square waves, the two frames that saturate a normalizer,
noise of 0.5 to 4,000 LSB rms, tiny, medium and full-scale pulses on baselines of -6,000 to
+2,000 LSB removed before the transform, and tones. The faulty passes hold single bit flips of
X, Yp and o at low and high bits, exponent upsets on one beat, values one LSB either side of
each bound found by bisection, energies exactly on each bound and one unit beyond, and frames
that break only an exponent rule. For the linear check they add flips of every bit of both
parts of X, twice each at random bins, and two passes either side of the bound of each
checkpoint for six frames. An odd checkpoint's pair is brought to within 4 units of
``2 Tl + A_j``, mostly exactly onto it, by moving bins that leave every ``P`` unchanged and
only raise ``A``. For ``n_0 = 0`` one step is ``2^18``, and the bound is met exactly when
``E_X <= -5``.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Result (seed 1)
     - Value
   * - Clean passes failing in the reference
     - 0 of 120
   * - Clean passes failing in the testbench (one frame twice)
     - 0 of 121
   * - Largest ``|SX * 2^(2 E_X - 11) - Sx|`` over the forward tolerance
     - 0.060 (a tiny pulse)
   * - Largest ``2 |P_j - C_j|`` over ``2 Tl + A_j``
     - 0.279 (a tiny pulse)
   * - Largest ``|Eout - Ein|`` over the inverse tolerance
     - 0.025 (a pulse)
   * - Faulty passes with the reference verdict
     - 216 of 216 (86 forward and 23 inverse failures)
   * - Forward parts with the reference verdict
     - 338 of 338 (39 energy and 82 linear failures)
   * - Verdict after the last inverse output
     - 7 cycles
   * - Single mantissa-bit flips of X past the energy tolerance
     - 24.4% (9,828 of 40,320)
   * - Single mantissa-bit flips of o past the tolerance
     - 2.7% (919 of 34,560)

Seeds 2 and 3 also pass. The flips of the last two rows are counted by the reference over 80
clean passes, every bit of one part of 24 random bins and 24 random outputs per pass. Energy
moves with the square of an error that is orthogonal to the signal, so a flip of o escapes
unless it hits a high bit of a large output.

The reference also counts, over 32 clean passes of noise, pulses and tones, the flips of every
bit of both parts of every bin of X that fail each forward check:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Bit of X
     - Linear rules
     - Energy check
     - Either
   * - 0 to 9
     - 0.1%
     - 0.0%
     - 0.1%
   * - 10
     - 4.8%
     - 0.0%
     - 4.8%
   * - 11
     - 39.1%
     - 0.0%
     - 39.1%
   * - 12
     - 49.4%
     - 0.1%
     - 49.4%
   * - 13
     - 63.7%
     - 0.2%
     - 63.8%
   * - 14
     - 78.4%
     - 0.5%
     - 78.4%
   * - 15
     - 91.2%
     - 31.2%
     - 91.2%
   * - 16
     - 99.7%
     - 85.9%
     - 99.7%
   * - 17 to 20
     - 100%
     - 98.7% to 100%
     - 100%
   * - All
     - 39.4%
     - 24.6%
     - 39.4%

Below bit 10 only the imaginary parts of bins 0 and 1,024 are caught, by the rule that they
are zero. A low bit of X moves the amplitude by less than the rounding of the transform, so
no check of the ports can tell it from a clean frame.

The slow pulse (rise 12.5 and fall 250 samples, 2,000 LSB peak, starting at ``n = 512``,
1.2 LSB rms of white noise, baseline removed, ``E_X = 1``) shows the gain. Its FFT output
bin 5 has an exponent two below ``E``, and a flip of the imaginary part of its mantissa
before alignment gives:

.. list-table::
   :header-rows: 1
   :widths: 16 30 30 24

   * - Bit
     - Energy, of its tolerance
     - Linear, of its bound
     - Caught
   * - 14
     - 0.63
     - 6.2
     - yes
   * - 15
     - 1.37
     - 12.3
     - yes
   * - 16
     - 1.30
     - 24.5
     - yes
   * - 17
     - 0.67
     - 49.1
     - yes

``check.py`` fails the test if any of these four flips passes the linear rules.
