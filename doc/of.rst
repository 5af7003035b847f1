Optimal filter
==============

``lh_of`` multiplies every forward bin by the channel's filter, returns the pipeline copy of
``Y`` to ``lh_fft`` and keeps a wider check copy. After the inverse transform it finds the
coarse peak in the delay window, recomputes ``y`` at the peak and its two neighbours from the
check copy, and forms the amplitude and chi-square. The arithmetic is that of the interface
specification, sections "Filter product", "Peak search and refinement" and "Chi-square".

Product
-------

``lh_of_fetch`` takes passes in the order the ring accepts them, which is the order of the
forward frames. For each pass it reads words 1025 and 1026 of the channel's set, then one bin
word per bin in pair order (1024, 1, 1023, ... 512). Bin 0 is never read, so an uncorrectable
word 0 does not mark the pass. A read is requested only when the eight-word prefetch buffer has
room for it and for every read already granted. A word returned with ``cs_rerr_i`` sets
``no_coef`` in the result of its pass.

``lh_of_product`` takes one bin per cycle through five stages and forms ``Yp``, ``Yc`` and the
``SUMX`` accumulator. Its ``ybin`` output passes a six-entry buffer, and a bin is accepted only
when that buffer has room for every bin already in the pipeline, so ``xbin_ready_o`` does not
depend on ``ybin_ready_i`` in the same cycle.

Check buffers
-------------

We keep two check buffers of 1,024 64-bit words, each holding ``Yc.re``, ``Yc.im`` and a
parity bit per part. Bin ``k`` is kept at address ``k mod 1024``, so bin 1024 uses address 0,
which bin 0 never needs because ``Yc[0]`` is zero. Frames alternate between the buffers. The
first bin of a frame waits until its buffer has been read out by the refinement two passes
back. The exponents, header fields, ``SUMX`` and error flag of a frame travel with its buffer.

Peak search and refinement
--------------------------

``lh_of_peak`` maps each ``yhat`` value to a signed key made of its exponent and its magnitude
normalized to 18 bits. Equal values give equal keys whatever their exponents, so one integer
compare orders them exactly. The even index of a beat wins a tie inside the beat, and the
running best is replaced on a tie only by a lower index. ``DELAY_WIN`` is sampled with the
first beat of each frame and held for the frame.

``lh_of_refine`` reads bins 1 to 1024 once and keeps three accumulators. The phase of each
candidate advances by ``n`` per bin, modulo 2,048. ``Tc`` and ``Ts`` come from a quarter-wave
table in ``lh_cos_pkg``, shared with the transform and written by ``rtl/pkg/gen_cos.py``, which
also checks the folded table against all 2,048 points of both functions. It is split into banks
of 128 entries to keep synthesis from inferring a memory over the flow's 4,096-bit limit.

``lh_of_result`` picks ``n*``, shifts ``S(n*)`` with rounding and saturation, and forms
``AMP^2 * NORM_M`` with a shift-and-add multiplier. ``R`` is then subtracted in 32-bit chunks
from the lowest set position upwards. The chunk below the binary point gives the rounding and
sticky bits. Exponents far apart cost chunks instead of adder width, so the result stays exact
for every header value. The peak search and the result arithmetic are modules of their own,
so a second copy can be placed for the duplicated checks.

Measured
--------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Cycles
   * - Product frame at full rate
     - 1,025
   * - Refinement, peak queue to result unit
     - 1,030
   * - Result arithmetic, worst of 2,000 vectors
     - 86

Synthesis of ``lh_of`` alone with the project's flow settings (slow corner, 64 MHz, before
placement) gives 164,065 cells and 2.15 mm2 including both check-buffer macros, and a worst
setup slack of +0.71 ns. Place and route was not run.

Verification
------------

``make unit-of`` runs ``dv/unit/of`` against a Python model of the specification in exact
integers and fractions. Every ``ybin`` beat and every result of 22 passes is checked under
random grants with blackouts, backpressure and input gaps, then again at full rate after a
reset in the middle of a product. The passes cover negative peaks, ties in ``yhat`` and ``S``,
windows at both edges with wrapped neighbours, ``MIN > MAX``, saturated ``AMP``, ``CHI2`` at
both clamps, rounding halves and an uncorrectable word. A second ``lh_of_result`` takes 2,000
vectors over the whole exponent range. Five cover points (buffer, coefficient and output
waits, a queued peak, product beside refinement) must be hit.
