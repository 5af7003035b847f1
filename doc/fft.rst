Transform pipeline
==================

``lh_fft`` runs every forward and inverse transform of the block on one radix-2^2 single-path
delay feedback pipeline of five stage pairs. It takes one complex 18-bit sample per cycle and
follows the interface specification, section Transform arithmetic, to the bit. The pipeline
is free-running. A frame of 1,024 samples has no gaps, and frames may have gaps between them.
Every sample carries a tag (valid, direction, pass id, stream position and exponent) through
the delay lines, so no stage needs a frame counter.

The unit is built from these modules:

* ``lh_fft_input`` schedules the input and feeds forward frames as ``x << 3`` with exponent -3.
* ``lh_fft_pair`` holds two butterflies, the twiddle multiply (pairs 1 to 4) and a normalizer.
* ``lh_fft_split`` holds the reorder buffer (two banks of 512 x 44), alignment and split.
* ``lh_fft_isplit`` holds the inverse split and the inverse buffer (1,024 x 52), normalized
  and with its parts swapped on read.
* ``lh_fft_delay`` is a delay line, in flops up to 2,048 bits and in ``lh_ram_2p`` above.
* The twiddles come from ``lh_cos_pkg``, the quarter-wave table that the filter uses too.

A normalizer holds its sub-block for exactly its length and registers the shift in the cycle
the first sample leaves. The stage pairs take 1,031, 263, 71, 23 and 8 cycles, so a sample
leaves the pipeline 1,397 cycles after its beat is taken. The reorder buffer keeps bins below
512 in one bank and the others in the second, so the split reads both bins of a pair in one
cycle and delivers one bin per cycle while ``lh_of`` is ready.
Twiddle products use three real products, whose sums equal the usual four exactly.

Scheduling
----------

An inverse frame starts as soon as its buffer is complete and the input is idle. A forward
frame takes its first beat only when all of these hold:

* The input is idle and no inverse frame is waiting.
* No product of the pending inverse fill has arrived, so that inverse cannot be ready within
  1,024 cycles.
* The previous forward frame has entered the split.

The split then releases the reorder buffer 372 cycles before the new frame's first bin, less
the cycles ``lh_of`` holds ``xbin_ready_i`` low. A hold of more than 372 cycles in total
while the next frame is in flight overwrites unread bins and fires ``ReorderReleased`` (one
hold of 372 cycles passes, one of 376 fails). In steady state a forward frame starts right
after the previous one enters the split, which gives 2,421 cycles per pass.

Accuracy
--------

We bound the error against a double-precision FFT by the rounding noise that the frame's own
exponents imply. Every product rounded at exponent ``e`` and every sample shifted right to
exponent ``e`` adds a variance of 4^e / 12 per part, and each later stage pair raises that
energy by 4. The error norm of ``X * 2^E_X`` (weighted as in the forward energy check, so it
equals the norm of the error in ``x``) and the rms error of ``yhat`` must stay within twice
the prediction. Noise-like frames measure 0.95 to 1.2 times the prediction.

Note that the forward input is not normalized. The first twiddle rounding happens at exponent
-3, so the error norm has a floor of about 0.7 LSB (0.015 LSB rms per sample). The forward
energy check of the specification allows only ``D = 32 * 2^E_X`` and fails on small inputs
(26 of 107 frames in a model run, all with ``E_X`` below -5). A floor such as
``D = 32 * 2^max(E_X, -6)`` removes these false alarms with a margin of 8.

Verification
------------

``make unit-fft`` runs ``tb_fft`` with stand-ins for the ring (pre-read of 130 to 260
cycles), the scheduler and ``lh_of``. The filter stand-in applies one of two filter sets,
holds the first bin until the check buffer of the pass two earlier is free, drops ready in
one cycle of sixteen and holds two passes for 160 cycles. One window arrives late, so its
pass waits for the inverse of the pass before. A reset is applied in mid-traffic and a window
beat is offered in the first cycle after it. The cases include pulses with the baseline
removed, tiny and full-scale signals, zeros, noise at several levels, and two frames that
saturate a normalizer. ``check.py`` compares every X, inverse output and exponent with an
integer model written from the specification.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Result (seed 1)
     - Value
   * - Passes compared bit for bit (4 more dropped by the reset)
     - 23 of 23
   * - First pass on an idle pipeline, command to result
     - 7,303 cycles (57.1 periods)
   * - Later passes
     - 2,421 cycles each
   * - Event of 12 passes, first command to last result
     - 33,857 cycles (264.5 periods)
   * - Largest hold in one frame, least release slack
     - 234 cycles, 138 cycles

The first pass exceeds the specification's charge of 48 sample periods. Later passes gain
139 cycles each on their charge of 20 periods, so an event that starts on an idle pipeline
with fewer than ten passes exceeds its charge, and the test fails on it.
