Optimal filter
==============

``lh_of`` multiplies every forward bin by the channel's filter, returns the pipeline copy of
``Y`` to ``lh_fft`` and keeps a wider check copy. After the inverse transform it finds the
coarse peak in the delay window, recomputes ``y`` at the peak and at two samples on each side
of it from the check copy, and forms the amplitude and chi-square. The arithmetic is that of the interface
specification, sections "Filter product", "Peak search and refinement" and "Chi-square". Every
result carries the verdict of the checks in section "Datapath checks".

The ports added for the datapath watchdog and the checked coefficient fetch are these.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Direction
     - Use
   * - ``flush_i``
     - in
     - Synchronous flush from ``lh_sched``, high for ``FlushCycles`` cycles
   * - ``cs_rtag_i``
     - in
     - Set, word and payload parity of a filter read, valid with ``cs_rvalid_i``

Product
-------

``lh_of_fetch`` takes passes in the order the ring accepts them, which is the order of the
forward frames. For each pass it reads words 1025 and 1026 of the channel's set, then one bin
word per bin in pair order (1024, 1, 1023, ... 512). Bin 0 is never read, so an uncorrectable
word 0 does not mark the pass. A read is requested only when the eight-word prefetch buffer has
room for it and for every read already granted. A word returned with ``cs_rerr_i`` sets
``no_coef`` in the result of its pass.

Every returned word is checked against what the store says it read (``cs_rtag_i``). The fetch
counts returned words with a counter of its own and keeps its own FIFO of the passes' channels,
written from the same pass command as the request side but read only by the returns. A set or
word in the tag that differs from this expectation marks the word. The store's parity bit and
read word are written into the prefetch buffer with the data. Where the product takes the word,
the parity is checked and the word number must equal the header step (1025, then 1026) or the
bin that the word is taken for. Any of these fails the pass. So an upset of the request step,
the channel table, the order FIFO, the store's output register, a prefetch word or a prefetch
pointer is seen. The word check at the product does not depend on the fetch at all, because the
bin comes from the transform.

An upset of the request step, a prefetch pointer or the header state can leave the coefficient
stream out of step with the passes. A header step therefore takes only its own header word, and
a bin step never takes word 1025. The product stops at the first word that breaks this rule,
and the datapath watchdog flushes the unit, because otherwise every later pass would fail its
check until a reset. An upset of the return count or the channel copy only moves the
expectation, so it fails every later pass until a flush or a reset without stopping anything.

``lh_of_product`` takes one bin per cycle through five stages. It has two paths with their own
operand registers. The pipeline path forms ``Yp`` and ``SUMX``. The check path registers ``X``
and the coefficient word a second time and forms ``Yc`` and a second ``SUMX``. Its operand
registers hold the inverted values, because synthesis merges plain registers that load the same
data, and the two paths would then share every register up to the products. The header words,
the frame's second ``E_X`` and header copy, and the check path's bin, buffer and frame-end flags
are held twice in the same way, inverted. The check path also follows a valid chain of its own,
stored inverted, so a stray or lost valid moves one copy of ``Y`` and ``SUMX`` only. Both chains
are compared in every cycle, and so are the bin, frame end, buffer and weight of the beat in
stage 4. A mismatch fails the frames whose buffer either path names in the stage that differs.
The second peak search is a kept hierarchy of its own,
because its input stages would otherwise merge with the first. The ``ybin`` output passes a six-entry buffer, and a bin is accepted only
when that buffer has room for every bin already in the pipeline. That credit is registered
from the next count of held and in-flight bins, so ``xbin_ready_o`` does not depend on
``ybin_ready_i`` or on the product stages in the same cycle.

Both paths form ``|X|^2`` from three partial products per part. With ``X`` split into its
signed upper 11 bits ``Xh`` and its unsigned lower 10 bits ``Xl``, they are ``Xh^2``,
``Xh Xl`` and ``Xl^2``, and the sum stage joins the six of them. A full 21 x 21 bit square in
one stage missed timing in the placed block, and ``X`` times 11 bits was still among the
slowest paths of the unit.

Check buffers
-------------

We keep two check buffers of 1,024 64-bit words, each holding ``Yc.re``, ``Yc.im`` and a
parity bit per part. Bin ``k`` is kept at address ``k mod 1024``, so bin 1024 uses address 0,
which bin 0 never needs because ``Yc[0]`` is zero. Frames alternate between the buffers. The
first bin of a frame waits until its buffer has been read out by the refinement two passes
back. The exponents, header fields, both ``SUMX`` values and the error flags of a frame travel
with its buffer.

Peak search and refinement
--------------------------

``lh_of_peak`` maps each ``yhat`` value to a signed key made of its exponent and its magnitude
normalized to 18 bits. Equal values give equal keys whatever their exponents, so one integer
compare orders them exactly. The even index of a beat wins a tie inside the beat, and the
running best is replaced on a tie only by a lower index. ``DELAY_WIN`` is sampled with the
first beat of each frame and held for the frame. The search also delivers the key of the peak,
from which the linear check recovers ``yhat[nc]``, and the largest exponent of the frame.

``lh_of_refine`` reads bins 1 to 1024 once and keeps five accumulators, one per candidate from
``nc - 2`` to ``nc + 2``, and a sixth for the neighbour check. The phase of each candidate
advances by ``n`` per bin, modulo 2,048. ``Tc`` and ``Ts`` come from a quarter-wave table in
``lh_cos_pkg``, shared with the transform and written by ``rtl/pkg/gen_cos.py``, which also
checks the folded table against all 2,048 points of both functions. It is split into banks of
128 entries to keep synthesis from inferring a memory over the flow's 4,096-bit limit.

All five candidates share the read of a bin, so the refinement takes the same 1,030 cycles as it
did with three. Each candidate and the neighbour copy register their own copy of the read data,
which keeps the fanout of the buffer output low. Copies of one value in plain registers are
merged by synthesis, so the six copies differ in polarity and in what they load while no bin is
read. Without that, the neighbour check would compare sums built from one register. The
neighbour copy has its own valid flags, bin count and buffer select, stored inverted. They are
compared with the main ones in every cycle, and a mismatch fails the pass. The
neighbour copy adds its four cosine values, and its four sine values, in the lookup stage and
multiplies each sum once. Every product is formed as three partial products, the unsigned low
11 bits, the unsigned middle 10 bits and the signed high 10 bits of ``Yc`` times the table
value, and the difference stage joins them. This keeps each multiplier to 12 x 18 or 12 x 20
bits in one cycle. The bin weight ``w[k] = 2`` is applied as a one-bit shift of the joined
difference, not to the table value, which would add a bit to all twelve multipliers. The stages
before the accumulators load in every cycle, and only the accumulators follow the valid flags.

The table lookup takes two stages. The first reads the entry at the folded index from the four
banks, and the second applies the sign. The phases run one bin ahead of
the read to make room for this, and the fold of bin 1 is taken from the peak entry when the
candidates are loaded, so the refinement time did not change. The neighbour copy keeps its
table entries inverted, like its copy of the read data.

``lh_of_result`` picks ``n*`` in two cycles. The first compares ``nc - 2`` with ``nc - 1`` and
``nc`` with ``nc + 1``. The second takes the better of the two winners and then compares it
with ``nc + 2``. Only a strictly larger sum replaces a lower candidate, which gives the first
candidate on ties. The unit then shifts ``S(n*)`` with rounding and saturation, and forms
``AMP^2 * NORM_M`` with a shift-and-add multiplier. Both shift directions use one 128-bit left
shift. A right shift by ``r`` is done as a left shift by ``64 - r``, which leaves the quotient
in the upper half and the remainder, aligned to the top, in the lower half. ``R`` is then
subtracted in 32-bit chunks from the lowest set position upwards. Each operand is kept
unshifted in three chunks, and every chunk is shifted into place from two of them as it is
taken. The chunk below the binary point gives the rounding and sticky bits. Exponents far apart
cost chunks instead of adder width, so the result stays exact for every header value.

Checks
------

``lh_of_check`` holds the refinement's sums while two ``lh_of_result`` instances run side by
side, the first on the pipeline path's operands and the second on the second copies, and
computes the linear and neighbour checks in three free-running stages beside them. The first
instance copies its operands when it starts, and the second reads them from the held refinement
output, so the two never start from the same registers and synthesis cannot merge them. The unit
then waits for the transform's verdict of the pass and loads the first result into the output
register, so ``res_o`` comes from flops and ``res_valid_o`` from a flop gated with the
registered flush. ``check_fail`` is the OR of both
energy verdicts, every check of the interface specification, a verdict or held peak entry whose
pass id does not match, and a difference between the two results. The results are compared as
the output register loads, so only an upset of that register in the one cycle it holds a result
goes unseen.

The rule we meet is that every datapath register is covered by at least one comparison whose
two sides do not share that register. The table lists the register groups.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Register group
     - Covered by
   * - Prefetch buffer (coefficient and header words)
     - the store's parity and read word, checked as each word leaves
   * - Fetch request step, channel table, order FIFO
     - set and word of the read tag against the return count and channel copy
   * - Fetch return count and channel copy
     - the same compare, from the other side
   * - Product valids, bin, frame end, buffer and weight of both paths
     - compare of the two valid chains and of the stage-4 beat
   * - Refinement valids, bin count and buffer select
     - compare with the neighbour copy's own
   * - Operands, products, sums and ``Yp``, ``Yc`` of both paths
     - product check in every bin, since each path has its own registers from ``X`` and the
       coefficient word on
   * - Header words, pipeline copy (``H_EXP`` also sets the ``ybin`` exponent)
     - second result, and the linear check for ``H_EXP``
   * - Header words, second copy
     - second result
   * - ``Yp`` output buffer
     - parity, checked as each beat leaves
   * - Check buffers
     - parity on every read
   * - ``SUMX`` path of either copy (squares, terms, accumulator, frame context)
     - second result, whenever the upset changes CHI2 (one hidden by the clamp changes no
       record)
   * - ``E_X`` in the frame context, both copies
     - second result, and the linear check for the first copy
   * - Both peak searches (input, window, keys, running best, outputs)
     - second peak search
   * - Peak queue and the held peak entry
     - second result for ``nc``, neighbour check for the second ``nc``, linear check for the key
       and ``emax``
   * - Refinement: read data, phases, table values, products, sums of ``nc``
     - linear check
   * - Refinement: the same for ``nc - 2``, ``nc - 1``, ``nc + 1`` and ``nc + 2``, and the
       neighbour copy
     - neighbour check
   * - Refinement shared registers (bin weight, context copy)
     - neighbour check and linear check, or second result for the context
   * - Result arithmetic, all registers of either instance
     - the other instance
   * - Result output register
     - not covered in the one cycle it holds a result

These are not covered:

* The remaining control registers: the header state, the product's first-beat flag, write
  buffer, busy and full flags and output credit, the refinement's state, the check's state and
  done flags, the pointers of the ``ybin`` buffer, the peak queue and the verdict FIFO, and the
  fetch's count of reads in flight. Most of these stop the pipeline or break the order of
  passes when upset, which the datapath watchdog ends with a flush. A few (a full flag set
  early, a ``ybin`` pointer) can move a figure unseen.
* The check logic itself (linear and neighbour stages, the held peak key and ``emax``, the
  verdict FIFO). An upset there gives a false failure, or hides a failure only together with a
  second upset.

The linear check has a tolerance, so it sees only upsets whose effect at ``nc`` exceeds ``B``.
On the model's pulse frames ``B`` is 0.05% to 0.07% of ``yhat[nc]`` when the peak fills the
output mantissa, and up to 0.5% of a smaller peak (a negative pulse, whose positive maximum is
small). This limits the cover of the refinement's ``nc`` path. For
``Y`` it matters little inside ``lh_of``, because the product check and parity cover ``Yp``
and ``Yc`` exactly. For a flip of ``Yp`` after it leaves ``lh_of`` (that is, inside the inverse
transform) the linear and inverse energy checks are the only cover. ``prep.py`` measures this
on model frames, as listed below.

The cost of each check, from the RTL:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Added logic
   * - Product check copy
     - second operand, product and sum registers, four 21 x 17 multipliers, two 21 x 21
       squarers, two 21 x 17 multipliers and a 71-bit accumulator for the second ``SUMX``, two
       33-bit compares
   * - Parity
     - one bit per prefetch and output-buffer word and its trees, two trees on the check-buffer
       read (the buffers already held the bits)
   * - Second peak search
     - a second ``lh_of_peak``
   * - Neighbour check
     - four phase accumulators, eight table lookups, two 31 x 20 products (as six partial
       products), a 62-bit accumulator and a four-input 62-bit adder with a compare
   * - Second result
     - a second ``lh_of_result``
   * - Checked fetch
     - 13 bits per prefetch word (word number, parity, tag mark), an 11-bit return count, a
       four-entry channel FIFO and the compares of set and word at both ends
   * - Control compares
     - five valid flops in the product, four valid flops, an 11-bit bin count and a buffer flop
       in the refinement, and their compares
   * - Linear check
     - a 60-bit right shifter, a 19-to-64-bit shifter, a 64-bit subtract and compare
   * - Verdicts
     - a four-entry FIFO

The result arithmetic used to run twice on one instance, which left a permanent fault of that
instance unseen. It now has a second instance, and the result leaves about 70 cycles earlier.
The pair check's entries were compared by hand with generic netlists of ``lh_of_check``,
``lh_of_product`` and ``lh_of_refine``, which keep every listed register on both sides at equal
width.

Size
----

The refinement and the product are most of the unit. The refinement has twelve multipliers of
31 x 18 or 31 x 20 bits and eighteen lookups of the quarter-wave table, for five candidates and
the neighbour copy. Each path of the product has six multipliers of 21 x 17 bits and six
partial squares, and both paths are needed by the product check and the second result. We compared generic gate counts
from Yosys, with the check buffers as macros and every ``lh_of_*`` module kept:

.. code-block:: text

   read_slang -D SYNTHESIS -D LH_SRAM_MACROS --keep-hierarchy --compat=vcs --ignore-assertions
   setattr -mod -set keep_hierarchy 1 lh_of_*
   synth -flatten -top lh_of
   stat

The second column is the unit before the three changes below, which keep every result and
cycle count of ``make unit-of`` unchanged.

* The bin weight of the refinement is a shift of the joined difference, so the table operands
  of the multipliers lost a bit, and the lookup stage picks the bank, so 72-bit bank registers
  became 18-bit entry registers.
* The amplitude shift and its rounding use one left shift instead of two shifts, a mask and a
  decoder.
* The second result reads its operands from the held refinement output instead of copying
  them, and the chi-square chunks are shifted as they are taken instead of in 128-bit registers.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Module
     - Before
     - After
   * - ``lh_of_refine``
     - 87,438
     - 85,254
   * - ``lh_of_product``
     - 43,189
     - 43,189
   * - ``lh_of_result``, first instance
     - 9,365
     - 7,770
   * - ``lh_of_result``, second instance
     - 9,838
     - 7,322
   * - ``lh_of_check`` alone
     - 4,645
     - 4,645
   * - ``lh_of_fetch``
     - 2,061
     - 2,061
   * - ``lh_of_peak``, each
     - 1,631
     - 1,631
   * - ``lh_of`` with all of these
     - 160,397
     - 154,102

These changes are in the RTL that ``make synth`` ran on, and the README's unit table gives
``lh_of`` from that run. With the same changes and three candidates, a run of ``lh_of_refine``
alone gives 53,709 cells, so ``nc - 2`` and ``nc + 2`` with their share of the neighbour copy
cost about 31,500.

Flush
-----

``flush_i`` is registered once on entry (``flush_q``), and every part of the unit is flushed
by that flop alone. The unit is therefore flushed one cycle after ``flush_i``, for
``FlushCycles`` cycles, which after a watchdog expiry in cycle ``e`` are cycles ``e + 2`` to
``e + 17``. The ring's pass readers and ``lh_fft`` register the flush in the same way, so all
three are flushed in the same cycles. No path runs from ``flush_i`` to an output or to any
register but ``flush_q``.

While ``flush_q`` is high, every register that sequences the unit takes its reset value in
every cycle. These are the fetch's request step, return count, reads in flight, channel table
and FIFOs, the product's header state, valids of both paths, buffer flags, accumulators,
contexts and output buffer, both peak searches, the peak queue and held entry, the
refinement's state, phases, sums and neighbour control, and the check's state, verdict FIFO,
both result instances and output register. ``xbin_ready_o``, ``ybin_valid_o``, ``cs_req_o``
and ``res_valid_o`` are low in every cycle of the unit's flush, and ``pass_valid_i``,
``ysmp_valid_i`` and ``fchk_valid_i`` are ignored. ``res_valid_o`` is the output flop gated
with ``flush_q``, because a result loaded in the cycle before the flush would otherwise leave
in its first cycle. A request that the flush withdraws is not granted. In the cycle in which
``flush_i`` rises the unit still runs, so it can take a bin there or have a read granted. A
store read granted before the unit's flush returns inside it, because ``FlushCycles`` exceeds
``CsRdLatency`` (an elaboration check in ``lh_of_fetch`` enforces this), and its word is
dropped. The check buffers keep their contents, which later frames overwrite before they are
read. After the flush the unit behaves as after a reset.

Measured
--------

``make unit-of`` (seed 1) gives these figures.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Quantity
     - Value
   * - Product frame at full rate
     - 1,025 cycles
   * - Refinement, peak queue to held sums
     - 1,030 cycles
   * - Result arithmetic alone, worst of 2,000 vectors
     - 86 cycles
   * - Both results and the checks, after the refinement
     - 74 cycles
   * - Result after the last inverse output, at full rate
     - at most 1,183 cycles
   * - Clean model frames with the linear check firing
     - 0 of 350
   * - Largest ``|u - v| / B`` on those frames
     - 0.19
   * - ``Yp`` bit 9 flips after the product, caught by the linear check
     - 26 of 88
   * - ``Yp`` bit 10 flips after the product, caught by the linear check
     - 57 of 88
   * - Of those flips, ones moving AMP by more than 0.1%
     - none
   * - Register groups upset in the testbench, caught
     - 39 of 39
   * - Flushes in mid-traffic followed by a clean run of 8 passes
     - 6 of 6
   * - Store reads returning inside those flushes
     - 12

The model frames are windows of noise, tiny pulses (12 LSB on 1.2 LSB rms noise), pulses with
baselines of -6,000, 0 and +2,000 LSB, full-scale pulses, zeros, full-scale samples of
alternating sign, full-scale steps, and a tone that drives a forward normalizer into
saturation, with the fast and slow pulse filters of the physics tests. The flips hit
``Re Yp`` of one random bin from 21 to 1024 of each pulse frame. Most such flips move ``yhat``
but not AMP, because AMP comes from ``Yc``. Two runs of the same sweep over 2,800 frames each
(the second with the saturating tone) gave no firing and largest ratios of 0.25 and 0.31. They
caught 273 and 258 of the bit-9 flips (800 and 700 tried) and 488 and 446 of the bit-10 flips.
Of the flips that moved AMP by more than 0.1%, they caught 5 of 6 and 5 of 5 for bit 9, and 10
of 12 and 7 of 7 for bit 10. These two runs were made while the refinement had three
candidates, which does not change the linear check but can change which flips move AMP. So a flip of ``Yp`` inside the inverse transform that moves AMP
can escape the linear check, and then only the inverse energy check can see it.

On a further 2,400 frames, 300 of each kind, ``(u - v) / B`` has a standard deviation of 0.04
to 0.06 for the noise, pulse and step kinds and below 0.01 for the others. ``B`` is therefore
16 to 24 of the measured standard deviations, which is how we chose it. We did not derive a
deterministic worst case, because the roundings inside the inverse pipeline happen at block
exponents that ``lh_of`` does not see.

Verification
------------

``make unit-of`` runs ``dv/unit/of`` against a Python model of the specification in exact
integers and fractions, with the inverse transform of the project's transaction model feeding
``ysmp``. Every ``ybin`` beat and every result of 44 passes is checked under random grants with
blackouts, backpressure and input gaps, then again at full rate after a reset in the middle of
a product. The passes cover negative peaks, ties in ``yhat`` and ``S``, windows at both edges
with wrapped neighbours, ``MIN > MAX``, saturated ``AMP``, ``CHI2`` at both clamps, rounding
halves, an uncorrectable word, windows of every kind through the forward transform, and failed
forward and inverse verdicts. Eight passes are built for the five candidates. In four of them
a tone puts the largest ``S`` at ``nc - 2`` or at ``nc + 2``, each once in the middle of the
range and once across the wrap between 2,047 and 0. The other four give ties of ``S`` between
candidates two apart, at ``nc`` of 2047, 0, 1 and 2. ``prep.py`` stops if the model does not
pick the ``n*`` that a pass was built for. The expected ``check_fail`` comes from the model. It is 1 for the
three failed verdicts and for the pass whose ``yhat`` is a tie pattern instead of the inverse
of ``Yp``, and 0 for every other pass. The verdict of each pass arrives 0 to 39 cycles after its last
inverse output.

A flush is then raised at six points of random traffic: with header reads in flight, in the
middle of a product, in a refinement, in a peak search, while the result arithmetic runs and
in the cycle a result would leave. Passes, inverse outputs and verdicts stop in the cycle
``flush_i`` rises, and a bin that waits for ``xbin_ready_o`` is held for one more cycle, as
the transform holds it until its own flush. No output may be active in the unit's flush, one
cycle after ``flush_i``, and a run of eight passes starting in the first cycle after it must
match the model exactly.

Two more full-rate runs then invert one register bit in each of 31 register groups, one group
per pass, by hierarchical name from the testbench. The bits are chosen so that the upset
changes the result by far more than any tolerance, and every such pass must report
``check_fail``. Eight more groups hit the coefficient fetch (request step, channel table,
prefetch pointers and word numbers, the store's read data, the return count and channel copy).
Each gets a run that ends with its target pass, because several of them leave the coefficient
stream out of step. The store model forms the tag from the address it was asked for. A last
run skips 16 words of a set by an upset of the request step. Every result before that pass
must be exact, the product must then stop for 20,000 cycles, and a flush must bring back exact
results. A separate ``lh_of_result`` in the form without the operand copy takes 2,000 vectors
over the whole exponent range.
Five cover points (buffer, coefficient and output waits, a queued peak, product beside
refinement) must be hit.
