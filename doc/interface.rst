Linhares-PSD interface specification
====================================

Linhares-PSD takes twelve 14-bit ADC channels from one time-multiplexed bus, triggers on a
decimated FIR, keeps the last 4,096 samples of every channel in protected ring buffers, and
runs a 2,048-sample frequency-domain optimal filter on every enabled channel of every event.
One record per trigger leaves on a 32-bit AXI4-Stream port. Configuration and coefficient
loads use APB4. Everything runs on one clock.

This document is what verification works from. Every number a test needs is given here once,
and where the arithmetic decides a record field it is given to the bit. The block is built in
two variants from one top, ``lh_top``. Linhares-PSD-C (``lh_psd_c``) carries the classifier.
Linhares-PSD-R (``lh_psd_r``) has no classifier and appends raw windows to selected records.

Ports
-----

Both variants have the same ports. Every input is sampled on the rising edge of ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 64 MHz clock. A sample period is 128 cycles.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset, deasserted internally through a two-flop synchronizer.
   * - ``adc_valid_i``
     - in
     - 1
     - One ADC beat in this cycle.
   * - ``adc_channel_i``
     - in
     - 4
     - Channel of the beat, 0 to 11.
   * - ``adc_sample_i``
     - in
     - 14
     - Two's complement sample.
   * - ``adc_sat_i``
     - in
     - 1
     - The ADC saturated on this sample.
   * - ``timestamp_i``
     - in
     - 48
     - Free-running time, sampled as described under Trigger.
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address. Bits 1:0 are ignored.
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 controls.
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data.
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes.
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection. Ignored.
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data, valid with ``pready_o`` in the access phase of a read.
   * - ``pready_o``
     - out
     - 1
     - Low in the first cycle of every access phase and high in the second, so every access
       has one wait state. A CS_WDATA_HI write also waits while the store's write buffer is
       full. Low outside access phases.
   * - ``pslverr_o``
     - out
     - 1
     - Error response, valid with ``pready_o``.
   * - ``m_axis_tdata_o``
     - out
     - 32
     - Record word.
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - Word valid. Once high it stays high with stable data until accepted.
   * - ``m_axis_tready_i``
     - in
     - 1
     - Sink ready. May be low for any number of cycles.
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last word of a record (the CRC word).
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, the OR of ``IRQ_STATUS & IRQ_MASK``.

Reset
-----

``rst_ni`` low resets every flop of the block asynchronously. The internal reset is released
by a two-flop synchronizer, so the logic leaves reset on the second rising edge of ``clk_i``
after ``rst_ni`` rises. We call that edge the end of reset. In the cycles between the rise of
``rst_ni`` and the end of reset the block behaves as in reset:

* ``pready_o``, ``pslverr_o``, ``m_axis_tvalid_o``, ``m_axis_tlast_o`` and ``irq_o`` are low.
  An APB transfer is held in its access phase until ``pready_o`` rises.
* ADC beats are ignored and not counted.

A reset discards a record that is partly sent, so the sink sees that packet end without
``m_axis_tlast_o``. The first cycle after the end of reset is an ordinary cycle: an ADC beat is
accepted, and an APB access phase that starts in that cycle completes after its one wait
state. An access phase already in progress at the end of reset is taken as if it started in
the first cycle after the end of reset, so ``pready_o`` rises in the second, and a write
completed this way takes effect as usual. Reset restores every register
to its reset value, discards every event in flight, and restarts sequence numbers and the
sample index at zero. RAM contents are left in place. After reset every coefficient set is
invalid until the scrubber's first walk has verified its stored CRC, or until a commit of that
set has passed. The walk visits words 0 to the CRC word of sets 0 to 12 (0 to 11 in -R) in
order, taking every store cycle that no other requester uses. On an idle store, channel set
``s`` becomes valid ``1,028 (s + 1) + 5`` cycles after the end of reset, and the classifier
set after 12,805 cycles. A set whose stored CRC does not match is marked degraded and stays
invalid. The walk's verdict on a set is discarded if the set is loading, or if a begin or
commit of that set came after the walk read its word 0. Ring contents written before reset
never reach a window because triggers are armed only after 512 fresh samples of every channel
(see Trigger).

There is one clock domain and one reset, so no port sees another domain's reset.

ADC bus
-------

Samples arrive time-multiplexed. A beat is a cycle with ``adc_valid_i`` high.

* A beat of channel 0 opens a sample period. The sample index ``sidx`` counts periods: the first
  channel-0 beat after the end of reset has ``sidx`` 0. ``sidx`` is 32 bits and wraps; every
  comparison of sample indices in this document is modulo 2^32, by the sign of the difference.
* The bus should deliver channels 0 to 11 once each per period, in any order after channel 0,
  and channel-0 beats at least 128 cycles apart. The beats of a period may fall in any cycles
  of it, and consecutive beats may be in consecutive cycles.
* A beat of a channel above 11, a second beat of channels 1 to 11 in a period, and any beat
  before the first channel-0 beat are ignored and counted in ``CNT_BUS_ERR``, which holds the
  count from the third cycle after the beat. A second channel-0 beat always opens a new period.
* A channel without a beat in a period is counted in ``CNT_BUS_ERR`` from the third cycle after
  the channel-0 beat that opens the next period. Its decimator sum adds nothing for that period
  and its ring lane keeps the value it held (the sample of that channel four periods earlier, or
  zero after reset). If the missing beat is the one of lane 3, the ring word is written in the
  fourth cycle after the channel-0 beat that opens the next period, with lane 3 keeping its value
  in the same way. One word of every channel is therefore written every four periods whatever
  beats are missing, and no window can hold a word written before the last reset.

Trigger
-------

Every channel is decimated by 8 and filtered by a 64-tap FIR whose taps are shared by all
channels. Decimated block ``m`` holds samples ``8m`` to ``8m+7``.

.. code-block:: text

   d[c][m] = sum of the samples of channel c in block m            (17-bit signed)
   S[c][m] = sum over k = 0..63 of FIR_TAP[k] * d[c][m-k]          (exact, 40-bit signed)

Channel ``c`` fires in block ``m`` when all of these hold:

* ``CTRL.RUN`` is 1 and bit ``c`` of ``CH_EN`` is 1.
* ``m >= 64`` (armed). Block 64 is the first whose FIR history holds only samples written
  since reset, and its windows start at sample 0 or later. Blocks are counted from the end of
  reset without wrapping, so the wrap of ``sidx`` does not disarm the trigger.
* ``S[c][m] >= 256 * THRESH[c]`` and ``S[c][m-1] < 256 * THRESH[c]``.
* The channel has not fired since reset, or ``m - m_last >= HOLDOFF[c]``, where ``m_last`` is
  the block of its last firing. A last firing 65,535 or more blocks back counts as none.

The firing's sample index is ``8m``. Block ``m`` is evaluated during blocks ``m+1`` and
``m+2``, and its decisions take effect in the period ``8m+16`` (the period opened by the
channel-0 beat of sample ``8m+16``), using CTRL, CH_EN, THRESH and HOLDOFF as they are in the
second cycle after the channel-0 beat that opens that period. The FIR sums use the taps as they
are while block ``m+1`` is received, so the taps should be written only while CTRL.RUN is 0, and
RUN should be set no earlier than two blocks after the last tap write. A tap write while
RUN is 1 can give one block a mix of old and new taps. STATUS.ARMED is 1 from period 512 on.

Coincidence
~~~~~~~~~~~

The first firing outside an open window opens a coincidence window at block ``m0``. The window
covers blocks ``m0`` to ``m0 + COINC.WINDOW`` and closes in period ``8(m0 + COINC.WINDOW) + 16``.
COINC.WINDOW is taken when the window opens and COINC.MULT when it closes.
A channel that fires in the window for the first time counts toward the multiplicity.

* If the number of counted channels reaches ``COINC.MULT`` (0 is taken as 1), one event is
  issued at the close with ``T = 8 * m0``, ``FIRED`` the counted channels, and the timestamp
  that ``timestamp_i`` had in the cycle of the channel-0 beat of sample ``T``.
* Otherwise every firing of the window becomes a pulse mark.
* A second firing of an already counted channel inside the window becomes a pulse mark.

Pulse marks carry the channel and sample index ``8m`` of their firing and reach the scheduler
in the period of the window's close, after the window's event if there is one.

Ring buffers
------------

Every channel has a ring of 1,024 words of four samples, 4,096 samples deep. Sample ``s`` of
a channel lives in word ``(s >> 2) mod 1024``, lane ``s mod 4``. A word holds four 14-bit
samples and one saturation bit (the OR of ``adc_sat_i`` over the beats accepted for the word)
under a (64,57) extended Hamming code. A word is written in the fourth cycle after the beat of
its lane 3 is accepted, or, when that beat is missing, as described under ADC bus.

A background scrub visits every word of every ring in address order, one visit every 32 cycles
(a walk of 393,216 cycles plus waits), and only words written since reset. A single error it
finds is written back corrected and counted in CNT_RING_COR, unless the writer rewrote the word
in the meantime. A double error is left in place and counted in CNT_RING_UNC at every visit. A
window read of a word with a pending write-back corrects it itself and counts it again.

The window of an event is samples ``T - 512`` to ``T + 1535`` of a channel, 512 words, since
``T`` is a multiple of 8. It is complete once period ``T + 1536`` has opened. Its first word is
overwritten in period ``T + 3587``, and no read of the window may happen from period
``T + 3584`` on.

Admission
---------

The scheduler gives every event a 32-bit sequence number on arrival, whether it is admitted or
refused. Sequence numbers start at zero after reset and increase by one per trigger.

Admission is one compare per arrival against a busy-until register ``B`` (a sample index). For
an event arriving in period ``now`` with ``k`` enabled channels (``CH_EN`` at arrival):

.. code-block:: text

   C       = 0                                  if k = 0
           = FIRST_PASS + (k - 1) * PASS        otherwise
   start   = max(B, T + 1537)
   finish  = start + C
   admit   = (finish + RETRY < T + 3584) and (the queue has a free entry)
   if admit: B = finish

with ``FIRST_PASS = 60``, ``PASS = 20`` and ``RETRY = FIRST_PASS + 3 * PASS = 120`` sample
periods. These are the design's worst-case times: an event started in period ``s`` with ``k``
passes and ``r`` re-runs delivers its last channel result before period
``max(s, f) + C + r * RETRY`` ends, where ``f`` is the period in which the previous event
delivered its last result. ``RETRY`` in the compare is the reserve for one re-run. A re-run
costs more than a pass because it is issued only once the failed result is known, a full pass
latency after the first run, and by then up to three further passes of its own event or the
next have been issued. In every period, before any arrival of that period is judged, ``B`` is
raised to ``now + W`` if that is later, where ``W`` is the sum of the charges of the passes not
yet issued (``FIRST_PASS`` for an event's first pass, ``PASS`` for the others) and of the
re-runs in progress (see Passes). When the pipeline keeps its worst-case times this never
changes ``B``. When the output is backpressured and the passes stall, it pushes the prediction
later, so arrivals are refused only when their deadline is really at risk.

In -R every admitted event is also charged its raw readout, because its selection is not
known at arrival. The readout uses only the ring port and the output, so it runs behind the
next event's passes and is kept in a second busy-until register ``R``, which is not added to
``B``:

.. code-block:: text

   rstart  = max(finish + RETRY, R)
   rend    = rstart + RAW
   admit   = (finish + RETRY < T + 3584) and (rend < T + 3584) and (the queue has a free entry)
   if admit: B = finish, R = rend

with ``RAW = 100`` sample periods, the design's worst case for the 12,343 words of a record
with raw windows on a sink that is always ready, passes running alongside. ``R`` is not raised
for a stalled sink the way ``B`` is raised by ``W``. An arrival is judged by period
``T + 136`` at the latest, and even 17 readouts queued from that period would end before
``T + 1837``, so such a raise could never refuse an event. A stalled sink costs raw windows
instead (see Raw windows (-R)). In a period without an admission ``R`` is kept no earlier
than ``now``. This changes no decision, because ``finish + RETRY`` is always later than
``now``, and it keeps ``R`` within the range of the modulo compares. In -C ``R`` does not
exist.

The queue has 16 entries. An admitted event takes one at arrival. A refused trigger takes no
entry: it is added to the refusal run of the last entry in the queue, which keeps a count and
the ``T`` and timestamp of the run's first trigger. If the queue is empty, the refusal takes an
entry of its own that holds only a run. The event and the refusal run of an entry keep it until
the last of their records is handed to the record formatter, and a refusal judged before then
joins that run if the entry is still the last in the queue.

The head event starts once period ``T + 1537`` has opened, the previous event has issued all
its passes, and at most one started event has not yet had its record handed to the record
formatter. Behind a stalled output later events therefore wait and can turn late. The deadline
is checked again in every period in which the first two conditions hold, whether or not the
third does: if ``now + C >= T + 3584`` the event is not processed and becomes an overflow record
with reason "late". This check leaves out the re-run reserve, so a re-run of an event that
started close to its deadline can still be cut at the read deadline of section Passes or by a
lock overrun, and its channel then carries the overrun flag.

Pile-up
~~~~~~~

An event is flagged pile-up if any pulse mark, or the ``T`` of any other event, has a sample
index ``P`` with ``T - 512 <= P <= T + 1535``. A mark or trigger arriving after the event is
compared with every queued event. One arriving before is caught by a register holding the
largest ``P`` seen, compared when the event arrives. A mark reaches the scheduler up to
``8 * 15 + 16`` periods after its firing, so an event record is not handed to the formatter
before period ``T + 1672``. The firings an event counted are not marks. The ``T`` of a refused
trigger counts like any other. The compares are modulo 2^32 as everywhere, and they stay exact
after a pause of any length in which no mark or trigger arrives, for example while CTRL.RUN is
0 for hours.

Passes
------

A started event gets one pass per channel that was enabled in ``CH_EN`` when the event arrived,
in channel order, whether or not the channel fired. Disabled channels get the flag "disabled" and no pass. At the issue of each
pass the scheduler takes the channel's coefficient set with one test-and-hold in the store. If
the set is not valid the channel gets "no coefficients" and no pass. The hold lasts until the
channel's result is final, including a retry.

A pass first reads the 512 pre-trigger samples of its channel and forms the baseline

.. code-block:: text

   b = floor((sum of samples T-512 .. T-1) / 512)        (arithmetic shift right by 9)

It then streams ``x[n] = s[T - 512 + n] - b`` for ``n = 0 .. 2047`` (15-bit signed) as the
complex sequence ``z[m] = x[2m] + j x[2m+1]``, ``m = 0 .. 1023``, through the forward
transform, the filter and the inverse transform.

A pass that fails a datapath check (see Datapath checks) is re-run from the ring once, with
the same window and the same set hold. The re-run is the next pass the scheduler issues. It
goes ahead of the next set hold and of the next event start, so it can fall between the
remaining passes of its own event or between those of the next event. Channel results
therefore complete out of channel order, and records still leave in sequence order. A
re-run channel carries the "retried" flag and the AMP, CHI2, DELAY, BASELINE, saturated and
uncorrectable values of its second run, with "check failed" if that run fails too. A re-run
counts ``RETRY`` in ``W`` from the arrival of the failed result until its own result arrives,
whether it waits, is offered or runs. An overrun of the event drops a waiting re-run, which
then stops counting, and its channel carries only the overrun flag. CNT_RETRY counts
the re-runs taken by the ring, and CNT_CHECK_FAIL every failed result that arrives while its
channel still waits for it, first runs and re-runs alike.

A pass or re-run is offered to the ring only while ``now + PASS < T + 3584``, with ``now`` the
period of the cycle before the offer, and an offer that the ring has not taken is withdrawn in
the first cycle in which this no longer holds. The margin of ``PASS`` covers the time the ring
may take to accept a command. A pass held back this way is not issued, and neither are the
remaining passes of its event, while passes already taken run on. A re-run held back this way
is dropped, also when its failed first result arrives after the limit. Every channel cut in
this way carries only the overrun flag with zero values, its set hold is released, and its
charge leaves ``W``. It is counted in no counter, so CNT_RETRY does not count a dropped re-run,
and CNT_CHECK_FAIL counts its failed first result as usual.

Datapath watchdog
~~~~~~~~~~~~~~~~~

A single upset in a control register of the ring's pass readers, the transform or the filter
could stop the datapath or hand a result to the wrong pass. The scheduler therefore watches
every pass from the cycle the ring takes it to the cycle its result is accepted. The ring
takes passes, and the transform and the filter process them, in one order, and every pass
delivers its ring stat before its filter result. The watchdog expires in a cycle ``e`` in which
any of these holds:

* Order. A stat is accepted only for the oldest taken pass still waiting for its stat, and a
  result only for the oldest taken pass still waiting for its result whose stat has arrived.
  Any other stat or result (a wrong pass id, a result ahead of its stat, one for a pass not in
  flight) is an expiry, and that stat or result is discarded. A result in the cycle of its own
  stat is ahead of it.
* Second failure. A re-run that fails (its own result or the ring's stat of the same run
  marks a failed check) is an expiry in the cycle its result is accepted, after that result has
  made its channel final with "check failed". A single upset of control state that the flush
  clears but no order or progress rule sees (a misframed window stream, for example) would
  otherwise fail every later pass twice until a reset. A failed re-run whose channel an overrun
  has already made final is dropped and is not an expiry.
* Progress. While a pass is in flight or offered to the ring, the scheduler counts the cycles
  since the last progress, which is a take by the ring or an accepted stat or result. The
  watchdog expires when the count reaches ``WD_CYCLES = 8,192`` (64 sample periods). A pass
  delivers its result within ``FIRST_PASS`` of its take and, behind other passes, within
  ``PASS`` of the result before it, so a clean pipeline never expires. The count is cleared at
  an expiry, stays zero through the flush, and is cleared in every cycle in which no pass is in
  flight or offered, so a later offer starts from zero.

At an expiry the datapath is flushed and the passes in flight fail:

* The ring's pass readers, ``lh_fft`` and ``lh_of`` are cleared by a synchronous flush that
  lasts ``FLUSH = 16`` cycles from ``e + 2``. It drops every pass, beat, verdict, coefficient
  read and result in flight and returns them to their state after reset. RAM contents, the ring
  writer, the scrub, the raw readout, the store and every counter are left as they are. A ring
  read of a pass reader granted in cycle ``e - 1`` or earlier is still counted and logged as a
  ring error where it finds one, and one granted in cycle ``e`` or ``e + 1`` is dropped with its
  error. The scrub finds such a word again. The scheduler offers no pass from ``e + 1`` to
  ``e + 17``, and stats and results in those cycles are ignored.
* Every pass taken by the ring whose result has not been accepted by cycle ``e`` counts as a
  failed result accepted in cycle ``e``, with the rules of section Passes. A first run waits for
  its re-run, and a re-run becomes final with "check failed". Each counts in CNT_CHECK_FAIL as
  usual. The values of a run cut this way are zero (AMP, CHI2, DELAY and BASELINE), and it sets
  neither "saturated" nor "uncorrectable". This holds for a re-run cut by an expiry as well,
  while a re-run that fails a check of its own keeps the values of its own run.
* An offer that the ring has not taken by cycle ``e`` is withdrawn and offered again after the
  flush, under the read deadline. It is not a failure. After the flush the waiting re-runs are
  offered first, lowest pass id first, as section Passes orders them, and the withdrawn pass or
  re-run follows them.
* The failed results of an expiry count before an overrun in the same cycle, so
  the overrun then drops the re-runs that the expiry made wait.

CNT_WATCHDOG counts every expiry and IRQ_STATUS bit 4 is set. Nothing else at the ports shows
the flush. Every trigger still yields exactly one record or one overflow record in sequence
order. Passes cut by an expiry and run again carry "retried" and, if the re-run fails too,
"check failed", so the record shows which channels were affected. A reset in any cycle of a
flush ends it with the rest of the block.

Transform arithmetic
--------------------

All transforms run through one radix-2^2 single-path delay feedback pipeline of five stage
pairs. Numbers are given as a signed mantissa and an exponent, value = mantissa * 2^exponent.
The helpers below fix every rounding.

.. code-block:: text

   rhe(v, s)   v / 2^s rounded to the nearest integer, ties to even          (s >= 1)
               v                                                              (s = 0)
   q(v)        v if v >= 0, else -v - 1
   sat(v, w)   v clamped to [-2^(w-1), 2^(w-1) - 1]
   Tc[i]       nearest integer to 65536 * cos(2 pi i / 2048), i = 0 .. 2047
   Ts[i]       nearest integer to 65536 * sin(2 pi i / 2048)
   W2048(i)    Tc[i mod 2048] - j Ts[i mod 2048]                              (18-bit each)
   cmul(a, w)  complex a * w with each part rounded: rhe(re, 16), rhe(im, 16)
   bitrev10(p) p with its ten bits reversed

Normalizer
~~~~~~~~~~

A sub-block is normalized on its own:

.. code-block:: text

   Q   = bitwise OR of q(v) over the real and imaginary parts of every sample of the sub-block
   len = bit length of Q (0 when Q = 0)
   sh  = 0                 if Q = 0
       = len - 17          otherwise
   if sh > 0:  v' = sat(rhe(v, sh), 18)
   else:       v' = v * 2^(-sh)
   exponent' = exponent + sh

Complex FFT
~~~~~~~~~~~

A frame of 1,024 complex samples with 18-bit mantissas and one exponent is one sub-block. Each
stage pair ``s = 1 .. 5`` takes every sub-block ``a`` of length ``L = 1024 / 4^(s-1)`` in stream
order and produces four sub-blocks of length ``L / 4``:

.. code-block:: text

   for i in 0 .. L/2-1:  u[i] = a[i] + a[i+L/2];  u[i+L/2] = a[i] - a[i+L/2]
   for i in 3L/4 .. L-1: u[i] = -j * u[i]
   for h in 0, 1 and i in 0 .. L/4-1, with o = h*L/2:
       v[o+i] = u[o+i] + u[o+i+L/4];  v[o+i+L/4] = u[o+i] - u[o+i+L/4]
   quarter r of v (samples r*L/4 .. (r+1)*L/4 - 1, r = 0..3) gets twiddle index factor
       f = (0, 2, 1, 3)[r]
   if s < 5: v[r*L/4 + i] = cmul(v[r*L/4 + i], W2048(i * f * 2048 / L))
   each quarter is then normalized as one sub-block, starting from the exponent of a

After stage pair 5 every sub-block is one sample with its own exponent. Stream position ``p``
holds bin ``bitrev10(p)`` of the DFT ``Z[k] = sum over m of z[m] e^(-j 2 pi k m / 1024)``.

Forward transform and real split
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The forward frame enters as mantissas ``z[m] * 8`` (each part ``x * 8``) with exponent -3.
After the FFT, all 1,024 bins are aligned to the frame's largest exponent ``E``:
``Za[k] = rhe(mantissa[k], E - e[k])`` per part. The split then forms, for ``k = 0 .. 1024``
(indices into ``Za`` taken modulo 1,024):

.. code-block:: text

   Fe   = Za[k] + conj(Za[-k])
   Fo   = Za[k] - conj(Za[-k])
   P    = cmul(Fo, W2048(k))
   X[k] = Fe - j * P            (re = Fe.re + P.im, im = Fe.im - P.re, 21-bit)
   E_X  = E - 1

so that ``X[k] * 2^E_X`` is the 2,048-point DFT of ``x``. The split delivers bins in pair order:
0, 1024, 1, 1023, 2, 1022, ... 511, 513, 512.

Filter product
~~~~~~~~~~~~~~

For every bin the filter reads the channel set's word ``k`` (``Re H``, ``Im H``, ``1/J``). Bin 0
is excluded: its ``H`` and ``1/J`` are taken as zero whatever the set holds. The set's exponent
``H_EXP`` applies to ``H``. Then

.. code-block:: text

   XH[k]  = X[k] * H[k]                             (exact complex product)
   Yp[k]  = rhe(XH[k], 16) per part                 (23-bit, pipeline copy, exponent E_X + H_EXP + 16)
   Yc[k]  = rhe(XH[k], 8) per part                  (31-bit, check copy, exponent E_X + H_EXP + 8)

Inverse split and inverse transform
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The inverse split forms 1,024 complex values from ``Yp`` for ``k = 0 .. 1023``:

.. code-block:: text

   A     = Yp[k] + conj(Yp[1024-k])
   B     = Yp[k] - conj(Yp[1024-k])
   Q     = cmul(B, conj(W2048(k)))
   Zi[k] = A + j * Q            (re = A.re - Q.im, im = A.im + Q.re, 26-bit)
   exponent E_Y - 1, with E_Y = E_X + H_EXP + 16

The 1,024 values ``Zi`` are normalized as one sub-block and fed to the FFT with their real and
imaginary parts swapped. The FFT output at stream position ``p`` is, with its parts swapped
back, proportional to ``y[2m] + j y[2m+1]`` for ``m = bitrev10(p)``, where ``y`` is the
2,048-point inverse DFT of ``Y``. The value the coarse search uses is

.. code-block:: text

   yhat[2m]   = (imaginary part of the raw FFT output at m) * 2^e[m]
   yhat[2m+1] = (real part of the raw FFT output at m)      * 2^e[m]

with ``e[m]`` the exponent of that output sample. (The true ``y`` is ``yhat * 2^-10``.)

Peak search and refinement
~~~~~~~~~~~~~~~~~~~~~~~~~~

The coarse peak ``nc`` is the smallest ``n`` in ``[DELAY_WIN.MIN, DELAY_WIN.MAX]`` with the
largest ``yhat[n]``, compared as exact values. If ``MIN > MAX`` the whole range 0 to 2047 is
searched. The filter then recomputes ``y`` at the five candidates ``nc - 2`` to ``nc + 2``
(modulo 2,048) from the check copy without intermediate rounding:

.. code-block:: text

   w[k]  = 1 for k = 0 and k = 1024, 2 otherwise
   S(n)  = sum over k = 0..1024 of w[k] * (Yc[k].re * Tc[(k n) mod 2048] - Yc[k].im * Ts[(k n) mod 2048])

The refined index ``n*`` is the candidate with the largest ``S``, the first of
``nc - 2, nc - 1, nc, nc + 1, nc + 2`` on ties. Two candidates on each side are needed because
the rounding of the transform can move the coarse peak two samples from the true maximum of a
slow pulse. The record fields are

.. code-block:: text

   AMP   = sat(rhe(S(n*), -a), 32)   if a < 0,  sat(S(n*) * 2^a, 32) otherwise,  a = E_X + H_EXP - 11
   DELAY = n* - 512                                                          (16-bit signed)

``AMP`` is ``y[n*]`` with 8 fraction bits in the units set by the channel's ``H``. DELAY_WIN
is taken when the first inverse output of the pass arrives.

Chi-square
~~~~~~~~~~

.. code-block:: text

   SUMX = sum over k = 1..1024 of w[k] * (X[k].re^2 + X[k].im^2) * invJ[k]      (exact)
   R    = SUMX * 2^(2 E_X + J_EXP + 8) - AMP^2 * NORM_M * 2^NORM_E              (exact)
   CHI2 = R rounded to the nearest integer (ties to even), clamped to [0, 2^32 - 1]

``CHI2`` has 8 fraction bits. ``J_EXP``, ``NORM_M`` and ``NORM_E`` come from the channel set.

Records
-------

Every trigger yields exactly one record: an event record if it was admitted and started, an
overflow record if it was refused or found late at its start. Records leave in sequence order
with no gap and no repeat. Each record is one AXI4-Stream packet of 32-bit words, with
``m_axis_tlast_o`` on its CRC word. The CRC is CRC-32 as used by Ethernet and zlib
(reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, final inversion) over all earlier
words of the record, each word taken as four bytes, least significant byte first.

Event record
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Word
     - Bits
     - Field
   * - 0
     - 31:28
     - TYPE, 1 for an event
   * - 0
     - 27:24
     - CLASS: 0 nuclear recoil, 1 electron recoil, 2 surface event, 3 noise or pile-up,
       15 class not valid
   * - 0
     - 23:16
     - EVENT_FLAGS: bit 0 pile-up, bit 1 raw windows follow (-R), bit 2 some channel was
       retried, bit 3 the classifier's bound expired (-C)
   * - 0
     - 15:0
     - LEN, the number of words of the record including the CRC (54 without raw windows)
   * - 1
     - 31:0
     - SEQ
   * - 2
     - 31:0
     - TIMESTAMP bits 31:0
   * - 3
     - 27:16
     - FIRED, the channels counted in the coincidence
   * - 3
     - 15:0
     - TIMESTAMP bits 47:32
   * - 4
     - 31:0
     - T, sample index of the trigger
   * - 5 + 4c
     - 31:0
     - AMP of channel c (signed)
   * - 6 + 4c
     - 31:0
     - CHI2 of channel c
   * - 7 + 4c
     - 31:16
     - DELAY of channel c (signed)
   * - 7 + 4c
     - 15:0
     - BASELINE ``b`` of channel c, sign-extended
   * - 8 + 4c
     - 7:0
     - CH_FLAGS of channel c
   * - LEN - 1
     - 31:0
     - CRC

Unused bits are zero. ``CH_FLAGS`` bits:

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Set when
   * - 0
     - no coefficients
     - the set was not valid at the pass's issue, so no pass ran, or the pass read an
       uncorrectable coefficient word. A set not valid at issue gives flag 0 alone, whether it
       is degraded or not (SET_DEGRADED tells the two apart)
   * - 1
     - degraded
     - the set was degraded (uncorrectable word or CRC mismatch) when held or during the pass
   * - 2
     - uncorrectable
     - a ring word of the baseline or window had a double error
   * - 3
     - check failed
     - the pass failed a datapath check twice
   * - 4
     - overrun
     - the ring overwrote the window before the channel's result was final
   * - 5
     - saturated
     - a window word has its saturation bit set
   * - 6
     - retried
     - the pass was run a second time
   * - 7
     - disabled
     - the channel was not enabled when the event arrived

A channel with flag 4 or 7, or with flag 0 and no pass, has AMP, CHI2, DELAY and BASELINE
zero, and the saturated flag is only set by a pass. A pass that reads an uncorrectable
coefficient word also reports flag 0, with AMP, CHI2 and DELAY zero and its own BASELINE. The
read marks the set degraded unless the set is loading, so such a channel normally carries
flag 1 as well. CLASS is always 15 in -R.

Overflow record
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Word
     - Bits
     - Field
   * - 0
     - 31:28
     - TYPE, 2 for an overflow
   * - 0
     - 23:16
     - REASON: 1 refused at arrival, 2 late at start
   * - 0
     - 15:0
     - LEN, 7
   * - 1
     - 31:0
     - SEQ
   * - 2
     - 31:0
     - TIMESTAMP bits 31:0 of the run's first trigger (of the trigger itself for reason 2)
   * - 3
     - 15:0
     - TIMESTAMP bits 47:32, as word 2
   * - 4
     - 31:0
     - T of the run's first trigger (of the trigger itself for reason 2)
   * - 5
     - 31:0
     - RUN_INDEX, the position of this trigger in its refusal run, from 0 (0 for reason 2)
   * - 6
     - 31:0
     - CRC

Raw windows (-R)
~~~~~~~~~~~~~~~~

In -R an event record that passes the selection carries EVENT_FLAGS bit 1 and, after word 52,
the raw windows of channels 0 to 11 in order, 1,024 words each, whether or not the channel was
enabled. Word ``i`` of channel ``c`` (record word ``53 + 1024 c + i``) holds sample
``T - 512 + 2i`` in bits 15:0 and sample ``T - 511 + 2i`` in bits 31:16, each the 14-bit
sample as the ring holds it, sign-extended. A single error in a ring word is corrected on the
way and counted in CNT_RING_COR. The trailer word (word 12,341) and the CRC (word 12,342)
follow, and LEN is 12,343.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Trailer bits
     - Set when
   * - 11:0
     - bit ``c``: raw overrun, a ring read of channel ``c``'s readout was granted in or after
       period ``T + 3587``
   * - 27:16
     - bit ``16 + c``: a ring word of channel ``c``'s readout had a double error. The two raw
       words of that ring word are not defined, and the read is counted in CNT_RING_UNC and logged
       with READER 0

The selection is taken from RAW_SEL, RAW_AMP_MIN and RAW_CHI2_MAX as they are in the cycle
in which the record formatter takes the record, and from the record's own fields. That cycle is
at the latest the third cycle before word 0 of the record is first valid on
``m_axis_tdata_o``, and it is exactly that cycle when ``m_axis_tvalid_o`` is low in it. It is
at the earliest the cycle after the sink accepted the ninth word before the CRC word of the
previous record (word LEN - 10 of an event record), because the formatter takes a record no
earlier than the cycle in which it queues the previous record's CRC word. A channel ``c``
qualifies when bit ``c`` of RAW_SEL.CH_MASK is set, its CH_FLAGS bits 0, 3, 4 and
7 are clear, AMP >= RAW_AMP_MIN (signed) and CHI2 <= RAW_CHI2_MAX (unsigned). The record is
selected when RAW_SEL.ENABLE is 1, the number of qualifying channels is at least
RAW_SEL.MIN_CH, and RAW_SEL.NO_PILEUP is 0 or the event is not flagged pile-up. MIN_CH 0
selects every event record, and MIN_CH above 12 selects none. Overflow records are never
selected.

The readout of a selected record reads ring words ``((T - 512) / 4 + j) mod 1024`` for ``j = 0 .. 511``
of channels 0 to 11 in order, through the ring port at the lowest priority, after the
writer, the pass readers and the scrub. Its reads run ahead of the output by at most 24
ring words: the word that holds record words ``w`` and ``w + 1`` is read after the record
reaches the formatter, after record word ``w - 48`` has been accepted by the sink, and before
record word ``w`` is first offered (``m_axis_tvalid_o`` high with that word). Channel ``c`` gets
raw overrun when a read of its readout is granted in or after period ``T + 3587``, the period in
which the writer rewrites the window's first word, and its raw words are then not defined. A
channel without raw overrun carries exactly the samples of its window. The bound above fixes
the bit except near that period: it is 0 if record word ``1075 + 1024 c`` (the channel's
last pair) was offered before period ``T + 3587`` opened, and 1 if record word
``1027 + 1024 c`` was accepted in or after it. In between it may take either value, because
the read cycle depends on the ring port's other users. The readout does not hold the scheduler's lock (see Pile-up and
Passes), which moves on as soon as the event's channel results are final, so an overrun of the
next event's window is raised as usual while a readout waits. A sink that stalls a
selected record long enough loses the later channels' windows this way, while the readout
continues and the record keeps its length and CRC.

Output rules
~~~~~~~~~~~~

``m_axis_tvalid_o`` stays high with stable ``m_axis_tdata_o`` and ``m_axis_tlast_o`` until a
cycle with ``m_axis_tready_i`` high. It may drop between two words of a record, for example
while the raw readout waits for the ring port. Backpressure never drops or reorders a record. While the
output is stalled the scheduler holds finished events, the passes stop when their buffers are
full, and the admission prediction grows as described under Admission.

Register map
------------

Registers are 32 bits, accessed at word addresses. Every access has one wait state (see
``pready_o``). A read returns the register as it was in the first cycle of its access phase. A read of
ERRLOG_DATA or RING_ERRLOG_DATA removes the entry it returns in the last cycle of the access
phase, which is the cycle the log rules below call the cycle of the read.
A write needs ``pstrb_i`` all ones and takes effect in the cycle after its access phase. Every
access to an unmapped address, a write to a read-only register, a write with partial strobes,
and a coefficient-store command that is not legal in the current state completes with
``pslverr_o`` high and changes nothing. Configuration registers are triple-voted. Reserved bits
read as zero.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 14 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4C485344
     - Block identifier
   * - 0x004
     - CONFIG
     - RO
     - variant
     - 0: variant (0 -C, 1 -R). 15:8: number of channels (12)
   * - 0x008
     - CTRL
     - RW
     - 0
     - 0: RUN, enables firings
   * - 0x00C
     - CH_EN
     - RW
     - 0xFFF
     - 11:0: channel enable
   * - 0x010
     - COINC
     - RW
     - 0x102
     - 3:0: WINDOW in blocks. 11:8: MULT
   * - 0x014
     - DELAY_WIN
     - RW
     - 0x07FF0000
     - 10:0: MIN. 26:16: MAX. Window indices of the peak search
   * - 0x018
     - STATUS
     - RO
     - 0x6
     - 0: ARMED. 1: QUEUE_EMPTY. 2: OUTPUT_IDLE
   * - 0x01C
     - IRQ_STATUS
     - RW1C
     - 0
     - Sticky causes: 0 record sent, 1 overflow record sent, 2 load done, 3 load failed,
       4 watchdog expired
   * - 0x020
     - IRQ_MASK
     - RW
     - 0
     - 4:0: mask for IRQ_STATUS
   * - 0x024
     - SEQ_NEXT
     - RO
     - 0
     - Sequence number the next trigger will get
   * - 0x028
     - EVENT_CYCLES
     - RO
     - 0
     - Cycles from the first window read to the last channel result of the last finished event
       that ran a pass
   * - 0x02C
     - CLASS_CTRL
     - RW
     - 1
     - 0: ENABLE. While 0 the classifier takes no hold and every event record carries CLASS 15.
       -C only, unmapped in -R
   * - 0x030
     - RAW_SEL
     - RW
     - 0x0FFF0000
     - 0: ENABLE. 1: NO_PILEUP. 11:8: MIN_CH. 27:16: CH_MASK. Raw window selection, -R only,
       unmapped in -C
   * - 0x034
     - RAW_AMP_MIN
     - RW
     - 0
     - Signed AMP a qualifying channel must reach. -R only
   * - 0x038
     - RAW_CHI2_MAX
     - RW
     - 0xFFFFFFFF
     - CHI2 a qualifying channel must not exceed. -R only
   * - 0x040 + 4c
     - THRESH[c]
     - RW
     - 0x7FFFFFFF
     - Signed threshold of channel c, compared as 256 times its value
   * - 0x080 + 4c
     - HOLDOFF[c]
     - RW
     - 16
     - 15:0: holdoff of channel c in blocks
   * - 0x100 + 4k
     - FIR_TAP[k]
     - RW
     - 0
     - 15:0: signed tap k, k = 0 .. 63
   * - 0x200
     - CNT_EVENTS
     - RO
     - 0
     - Event records sent
   * - 0x204
     - CNT_OVERFLOW
     - RO
     - 0
     - Overflow records sent
   * - 0x208
     - CNT_BUS_ERR
     - RO
     - 0
     - ADC bus errors
   * - 0x20C
     - CNT_TMR
     - RO
     - 0
     - Cycles in which any triple-voted value has a copy that differs from the others: the
       configuration registers, the scheduler's state, the store's set state, the read
       position of the ring's window reader, the classifier's control state, and the
       sequencing state of the record formatter and of the raw readout
   * - 0x210
     - CNT_RING_COR
     - RO
     - 0
     - Ring single errors corrected
   * - 0x214
     - CNT_RING_UNC
     - RO
     - 0
     - Ring double errors
   * - 0x218
     - CNT_CS_COR
     - RO
     - 0
     - Coefficient words corrected
   * - 0x21C
     - CNT_CS_UNC
     - RO
     - 0
     - Coefficient words uncorrectable
   * - 0x220
     - CNT_RETRY
     - RO
     - 0
     - Passes re-run
   * - 0x224
     - CNT_CHECK_FAIL
     - RO
     - 0
     - Datapath check failures
   * - 0x228
     - CNT_WATCHDOG
     - RO
     - 0
     - Expiries of the datapath watchdog and of the classifier's bound
   * - 0x300
     - CS_CMD
     - WO
     - n/a
     - 3:0: SET. 9:8: OP (1 begin, 2 commit)
   * - 0x304
     - CS_ADDR
     - RW
     - 0
     - 10:0: word index within the loading set, incremented by every CS_WDATA_HI write
   * - 0x308
     - CS_WDATA_LO
     - RW
     - 0
     - Payload bits 31:0 of the next word write
   * - 0x30C
     - CS_WDATA_HI
     - WO
     - n/a
     - 18:0: payload bits 50:32. The write stores the word at CS_ADDR
   * - 0x310
     - CS_CRC
     - RW
     - 0
     - Expected CRC-32 of the set, used by commit
   * - 0x314
     - CS_STATUS
     - RO
     - 0
     - 0: BEGIN_PENDING. 1: COMMIT_BUSY. 2: COMMIT_FAIL, the outcome of the last commit,
       cleared by a begin. 3: LOAD_READY, 1 while a set is loading and both BEGIN_PENDING and
       COMMIT_BUSY are 0. 7:4: loading set
   * - 0x318
     - SET_VALID
     - RO
     - 0
     - 12:0: set valid
   * - 0x31C
     - SET_LOADING
     - RO
     - 0
     - 12:0: set loading
   * - 0x320
     - SET_DEGRADED
     - RO
     - 0
     - 12:0: set degraded
   * - 0x340
     - ERRLOG_DATA
     - RO
     - 0
     - 31: entry present. 29:28: KIND (1 corrected, 2 uncorrectable, 3 set CRC mismatch).
       19:16: SET. 10:0: WORD. A read removes the entry it returns
   * - 0x344
     - ERRLOG_STATUS
     - RO
     - 0
     - 3:0: entries held. 31:16: LOST, entries lost to a full log
   * - 0x348
     - RING_ERRLOG_DATA
     - RO
     - 0
     - 31: entry present. 29:28: READER (0 raw readout, 1 window, 2 baseline, 3 scrub).
       19:16: CHANNEL.
       9:0: WORD. A read removes the entry it returns
   * - 0x34C
     - RING_ERRLOG_STATUS
     - RO
     - 0
     - 3:0: entries held. 31:16: LOST, entries lost to a full log

Counters wrap. CNT_CS_COR counts reads that corrected a word, so a word read twice before its
write-back counts twice. CNT_CS_UNC counts reads of uncorrectable words, including every walk
that reads one. A read of a write-only register returns zero without an error. A clear of an
IRQ_STATUS bit in the same cycle as a new cause of that bit leaves it set. The cycle of a clear
is the last cycle of its access phase, and the cause of bits 0 and 1 falls in the cycle in which
the sink accepts the record's last word. IRQ_STATUS bit 0 is set by event records only. The
cause of bit 4 falls in the cycle after an expiry of either watchdog, the cycle in which
CNT_WATCHDOG counts it.
CS_STATUS[7:4] keeps the last loading set when none is loading. CLASS_CTRL and the RAW registers
are voted like the other configuration registers.

The store keeps an error log of eight entries. Every store read that corrects a word adds an
entry of kind 1 and every read of an uncorrectable word one of kind 2, whichever requester
issued it. A set CRC mismatch found by the walk adds an entry of kind 3 with the set's CRC word
(1,027, or 463 for set 12), unless the verdict is discarded. Entries are added in the order of
their verdicts, at most one per cycle, and a read entry is readable from the sixth cycle after
the grant of its read. A CRC verdict falls one cycle after the walk's read of the CRC word
returns, and if it meets a read verdict it waits until the first cycle without one. A read of
ERRLOG_DATA returns the oldest entry and removes it. An entry that finds eight entries held, even
in the cycle of such a read, is lost and counted in LOST, and so is a CRC entry that meets a
read verdict while an earlier CRC entry still waits. LOST saturates at 65,535.

The rings keep a second log of eight entries, for double errors. Every ring read that finds a
double error adds an entry with its channel, its word address (``(s >> 2) mod 1024``) and the
reader that issued it: the window read of a pass, the baseline pre-read of a pass, the scrub,
or the raw readout of -R.
A baseline word is read by both readers of a pass and so adds two entries, and a re-run adds its
own. The scrub adds an entry at every visit that finds the word still bad, as CNT_RING_UNC
counts it, until the writer replaces the word. An entry is added at the end of the fourth cycle
after the grant of its read and is readable from the fifth. The entries of one cycle are added in the order window, baseline, scrub, raw readout. An entry that
finds eight entries held, counted before a read of RING_ERRLOG_DATA in the same cycle, is lost
and counted in LOST, and the entries after it in that cycle are lost too. LOST saturates at
65,535. A read of RING_ERRLOG_DATA returns the oldest entry and removes it. A reset empties the
log and clears LOST, and no read granted before the reset adds an entry after it.

Coefficient sets
----------------

The store holds 13 sets: one per channel (sets 0 to 11) and the classifier's (set 12). Each
stored word carries a 51-bit payload under a (64,51) extended BCH code, which corrects any 1-
and 2-bit error and detects every 3-bit error. A channel set has 1,028 words:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Word
     - Payload
   * - 0 .. 1024
     - bin k: 16:0 ``Re H`` (signed), 33:17 ``Im H`` (signed), 50:34 ``invJ`` (unsigned)
   * - 1025
     - 7:0 ``H_EXP``, 15:8 ``J_EXP``, 23:16 ``NORM_E`` (each signed)
   * - 1026
     - 23:0 ``NORM_M`` (unsigned)
   * - 1027
     - 31:0 stored CRC-32, written by the commit

The set's CRC-32 (the same CRC as the records) runs over the payloads of words 0 to 1026 in
order, each payload zero-extended to 64 bits and taken as eight bytes, least significant byte
first. ``H_EXP``, ``J_EXP`` and ``NORM_E`` must lie in -64 to 64, which keeps every exponent of
the filter within 8 bits. The classifier set has 464 words, its CRC in word 463, and its
contents are given under Classifier.

A valid set that is marked degraded (a 3-bit error read by any requester, or a CRC mismatch
found by the walk) stays valid until it is reloaded. Passes keep taking it and flag their
channel degraded, and the classifier reports CLASS 15. Only the walk after reset leaves a set
with a mismatching CRC invalid.

A set is meant to hold ``H(k) = conj(S(k)) / J(k) / norm`` for the channel's pulse template
``S`` and noise power ``J``, scaled so that ``y`` at the true delay equals the pulse amplitude,
with ``H(0) = 1/J(0) = 0`` because bin 0 carries the baseline error. The filter never reads word
0 and takes bin 0 as zero.

Load protocol
~~~~~~~~~~~~~

A load replaces one set while the others keep working.

#. Write CS_CMD with OP 1 (begin) and the set. The set's valid bit clears at once and its
   loading bit sets. While a pass or an inference holds the set, CS_STATUS.BEGIN_PENDING is 1.
   Once the hold is released, LOAD_READY is 1.
#. Write CS_ADDR, then for every word CS_WDATA_LO and CS_WDATA_HI. Each CS_WDATA_HI write stores
   one word and increments CS_ADDR.
#. Write CS_CRC with the expected CRC, then CS_CMD with OP 2 (commit). The store writes the CRC
   word, reads the set back through the decoder, and sets the set valid if the CRC of what it
   read equals CS_CRC as it was at the commit command, the value written into the CRC word. A
   later write of CS_CRC does not change the outcome. COMMIT_BUSY is 1 during the read-back.
   The loading bit clears at the end, and COMMIT_FAIL tells the outcome. IRQ_STATUS bit 2 or 3
   is set.

These accesses complete with PSLVERR and change nothing:

* a begin while another set is loading or while COMMIT_BUSY is 1 (a begin of the set already
  loading restarts its load);
* a CS_WDATA_HI write while no set is loading, while BEGIN_PENDING is 1, or with CS_ADDR at or
  above the set's CRC word;
* a commit while no set is loading, of a set other than the loading one, while BEGIN_PENDING
  is 1 or while COMMIT_BUSY is 1;
* a begin or commit of a set above 12, or of set 12 in -R;
* a CS_CMD write with OP 0 or 3, and a CS_WDATA_HI write while COMMIT_BUSY is 1.

Classifier
----------

In -C every event record is classified by a 48-32-16-4 network with INT8 weights and 32-bit
accumulators. The classifier takes event descriptors from the scheduler in sequence order and
passes overflow records through unchanged. For an event it takes the classifier set (set 12)
with a test-and-hold, as a pass does with a channel set, and keeps it until the class is
known. If the hold fails, CLASS is 15 and no inference runs. While CLASS_CTRL.ENABLE is 0 no
hold is taken and CLASS is 15. ENABLE is sampled in the cycle the classifier takes the event,
which is the first cycle the event is offered to it after the previous record has left. If the
set is degraded when the hold is taken, CLASS is 15, no inference runs and the hold is
released. CLASS is also 15 if a read of the set during the inference returns an uncorrectable
word or the set is marked degraded before the class is known. The inference reads words 0 to
452 of the set from the store once each and runs one multiply-accumulate per cycle, about 2,200
cycles per event. Descriptors are classified one at a time and leave in the order they arrive.

The classifier has a bound of ``CLASS_BOUND = 8,192`` cycles from the cycle it takes an event
to the cycle its class is known, which an inference meets with the filter reading the store
at its full rate. A class known in the last cycle of the bound is kept. If the bound expires,
the classifier's own state is cleared as after a reset, CLASS is 15, EVENT_FLAGS bit 3 is set, the hold is
released, store reads still returning for that inference are ignored, and the record is handed
on as usual. CNT_WATCHDOG counts the expiry and IRQ_STATUS bit 4 is set. The wait for
``lh_out`` to take a classified record is not bounded, because the sink may stall.

Features
~~~~~~~~

Input ``i = 4c + f`` of the network is feature ``f`` of channel ``c`` as the record carries
it: ``f = 0`` AMP (signed), 1 CHI2 (unsigned), 2 DELAY (signed), 3 BASELINE (signed). A
channel without a pass contributes its zero fields. Each input has a code word in the set
with a signed 34-bit ``OFFSET``, a 5-bit ``SHIFT`` and a ``MODE`` bit. With ``v`` the feature
as an exact integer and ``d = v - OFFSET``:

.. code-block:: text

   affine (MODE 0):       code = sat(rhe(d, SHIFT), 8)
   logarithmic (MODE 1):  L    = 0                    if d <= 0
                               = 8 (p + 1) + m        otherwise
                          code = sat(L - 128, 8)

where ``p`` is the position of the leading one of ``d`` (bit length minus one) and ``m`` the
three bits of ``d`` just below it (bits ``p-1 .. p-3``, taken as zero below bit 0). The
logarithmic code ignores ``SHIFT``. The floating-point network that a set is trained from uses
the same codes before rounding, clamped to -128 and 127: ``d / 2^SHIFT`` for an affine input,
and ``8 (p + 1 + d / 2^p - 1) - 128`` for a logarithmic one with ``d > 0`` (-128 otherwise). The
integer code is the first rounded to nearest and the second truncated.

Layers
~~~~~~

.. code-block:: text

   a0[i]  = code[i]                                            i = 0 .. 47
   acc1[j] = B1[j] + sum over i of W1[j][i] * a0[i]            j = 0 .. 31
   a1[j]  = min(rhe(max(acc1[j], 0), S1), 127)
   acc2[j] = B2[j] + sum over i of W2[j][i] * a1[i]            j = 0 .. 15, i = 0 .. 31
   a2[j]  = min(rhe(max(acc2[j], 0), S2), 127)
   acc3[j] = B3[j] + sum over i of W3[j][i] * a2[i]            j = 0 .. 3,  i = 0 .. 15
   CLASS  = the smallest j with the largest acc3[j]

Weights are signed 8-bit, biases signed 32-bit, and every accumulator is 32 bits two's
complement and wraps, so the order of the sums does not matter. ``S1`` and ``S2`` are 0 to 31.

Classifier set
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Word
     - Payload
   * - 0 .. 47
     - code of input i: 33:0 ``OFFSET`` (signed), 38:34 ``SHIFT``, 40 ``MODE``
   * - 48 .. 79
     - 31:0 ``B1[j]``
   * - 80 .. 95
     - 31:0 ``B2[j]``
   * - 96 .. 99
     - 31:0 ``B3[j]``
   * - 100
     - 4:0 ``S1``, 12:8 ``S2``
   * - 101 .. 452
     - the 2,112 weights, six per word: weight ``n`` in word ``101 + floor(n / 6)``, bits
       ``8 (n mod 6) + 7 .. 8 (n mod 6)``. ``W1[j][i]`` is ``n = 48 j + i``, ``W2[j][i]`` is
       ``n = 1536 + 32 j + i`` and ``W3[j][i]`` is ``n = 2048 + 16 j + i``
   * - 453 .. 462
     - not read; written as zero
   * - 463
     - stored CRC-32 over the payloads of words 0 to 462, as for a channel set

Unused payload bits are not read and should be written as zero.

Shared resources
----------------

Where two requests meet on one resource the outcome is fixed as follows.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Resource
     - Outcome
   * - Store port
     - One access per cycle. Priority: filter reads, classifier reads, APB word writes,
       commit read-back, scrubber. The scrubber gets a slot within 4,096 cycles whatever the
       load. A word write and a read of the same word in one cycle cannot happen.
   * - Set hold and begin
     - A begin and a test-and-hold of the same set in one cycle: the begin wins and the hold
       fails ("no coefficients"). A commit or a walk verdict that makes a set valid, and a
       test-and-hold of that set in the same cycle: the hold fails, and the set can be held
       from the next cycle. A hold taken earlier is never broken by a begin; the begin
       waits for its release.
   * - Ring port
     - The ring write of a channel has priority. A baseline or window read that meets it waits
       one cycle; the window stream absorbs this without a gap. The raw readout of -R comes
       last, after the scrub.
   * - Ring scrub write-back
     - Cancelled if the writer wrote the word since the scrub read it. A window read of the
       word before the write-back decodes the stored word and corrects it itself.
   * - Store scrub write-back
     - A word corrected by any read is queued for write-back in one pending register. The
       write-back is dropped if a word write or the commit's CRC write reaches the word first.
       A read of a word with a pending write-back decodes the stored word again and returns the
       corrected payload. The port serves one access per cycle, so a read and the write-back of
       one word never share a cycle: when both request the port in the same cycle, the read is
       served first, returns the corrected payload and counts one correction, and the
       write-back follows in the next free slot. This holds for a double-bit error too. A
       correction that finds the pending register full is not queued, and the next walk finds
       the word again.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Condition
     - Action
     - Record
   * - ring single error
     - corrected on read, scrubbed back
     - CNT_RING_COR
   * - ring double error in a baseline or window word
     - counted, logged in the ring error log, pass runs
     - channel flag uncorrectable
   * - ring double error found by the scrub
     - counted, logged in the ring error log, left in place
     - none
   * - store 1- or 2-bit error
     - corrected, written back, logged
     - CNT_CS_COR
   * - store 3-bit error or set CRC mismatch in a valid set
     - set degraded until reloaded, logged
     - channel flag degraded
   * - store 3-bit error in a commit read-back
     - the commit fails
     - none
   * - set not valid at pass issue
     - no pass
     - channel flag no coefficients
   * - Parseval, peak or duplicate check failure
     - pass re-run once
     - second failure: channel flag check failed; either way flag retried
   * - refusal at arrival
     - no processing
     - overflow record, reason 1
   * - deadline missed at start
     - no processing
     - overflow record, reason 2
   * - lock overrun
     - channels without a final result, pending retries included, are not processed further
     - channel flag overrun
   * - read deadline of a pass or re-run not yet taken by the ring
     - not issued, hold released, passes already taken run on
     - channel flag overrun
   * - raw window overwritten during a stalled -R readout
     - readout continues
     - trailer raw overrun bit
   * - ring double error in a raw readout word
     - counted, logged in the ring error log, readout continues
     - trailer raw uncorrectable bit
   * - saturated sample in a window word
     - processed
     - channel flag saturated
   * - pile-up
     - processed
     - event flag pile-up
   * - classifier set not valid or degraded
     - no inference
     - CLASS 15
   * - datapath watchdog expiry
     - datapath flushed, passes in flight failed, first runs re-run
     - flags retried and, on a second failure, check failed; CNT_WATCHDOG
   * - classifier bound expired
     - inference abandoned, hold released
     - CLASS 15, event flag 3; CNT_WATCHDOG
   * - triple-voted copy mismatch
     - corrected
     - CNT_TMR
   * - unmapped or illegal APB access
     - PSLVERR
     - none
   * - ADC bus error
     - beat ignored or lane kept
     - CNT_BUS_ERR

Datapath checks
---------------

Every forward and inverse transform is checked by energy (Parseval's relation). The check sees
only the beats that the transform's own ports accept: the window samples ``x[n]``, the split
output ``X[k]``, the product ``Yp[k]`` and the inverse output. So the inverse split,
the inverse buffer and its normalizer lie inside the inverse check. The weight ``w[k]`` is the
one defined under Peak search and refinement. For the forward transform

.. code-block:: text

   Sx   = sum over n = 0..2047 of x[n]^2                                  (40-bit, exact)
   SX   = sum over k = 0..1024 of w[k] * (X[k].re^2 + X[k].im^2)          (53-bit, exact)
   Ef   = max(E_X, -6)
   Tf   = 80 * (floor(sqrt(Sx)) + 1) * 2^(Ef + 12) + 2^(2 Ef + 28)
   u    = max(-2 E_X - 1, 0)
   v    = max(2 E_X + 1, 0)
   pass when (Sx * 2^12 - Tf) * 2^u <= SX * 2^v <= (Sx * 2^12 + Tf) * 2^u

``SX * 2^(2 E_X - 11)`` is the energy of ``x`` computed from ``X``, so the test reads
``|SX * 2^(2 E_X - 11) - Sx| <= Tf * 2^-12`` without fractions. The forward check also fails
when the exponent of one bin differs from that of bin 0, or when ``E_X`` lies outside -24 to 8,
which no frame of 15-bit samples reaches.

The forward transform is also checked linearly. At the four window indices
``n_j = 0, 1, 51, 507`` (``j = 0 .. 3``) a one-point inverse transform of ``X`` must
reproduce the window sample ``x[n_j]`` as it was accepted at the input. With ``E_X`` the
exponent of bin 0 and ``Sx`` as above,

.. code-block:: text

   P_j  = sum over k = 0..1024 of w[k] * (X[k].re * Tc[(k n_j) mod 2048] - X[k].im * Ts[(k n_j) mod 2048])
   C_j  = x[n_j] * 2^(27 - E_X)
   A    = sum over k = 0..1024 of w[k] * (|X[k].re| + |X[k].im|)
   A_j  = 0 for j = 0,  A for j = 1, 2, 3
   Tl   = 5 * (floor(sqrt(Sx)) + 1) * 2^(11 - E_X) + 2^(24 - E_X) + 2^25
   fail when 2 * |P_j - C_j| > 2 * Tl + A_j for any j

All sums are exact. ``P_j`` would equal ``C_j`` if neither ``X`` nor the tables were rounded.
``A_j / 2`` bounds the rounding of the table values, which are exact for ``n_0 = 0``, and
``Tl`` holds about six standard deviations of the rounding of ``X``. The forward check also
fails when ``X[0].im`` or ``X[1024].im`` is not zero, which the split never produces. An error
``d`` in one part of one bin ``k`` between 1 and 1,023 moves at least one ``P_j`` by
``2 * 65,536 * |d|`` if it is in the real part and by at least ``2 * 19,600 * |d|`` if it is in
the imaginary part.

For the inverse transform, with ``y_even[m]``, ``y_odd[m]`` and ``e[m]`` the parts and the
exponent of inverse output ``m``,

.. code-block:: text

   SY   = sum over k = 0..1024 of w[k] * (Yp[k].re^2 + Yp[k].im^2)        (57-bit, exact)
   Ein  = SY * 2^9
   d[m] = e[m] - E_Y
   Eout = sum over m of floor((y_even[m]^2 + y_odd[m]^2) * 4^d[m])        (exact sum)
   s    = max(0, max over m of d[m])
   Ti   = 1024 * (floor(sqrt(Ein)) + 1) * 2^s + 2^(24 + 2 s)
   pass when |Eout - Ein| <= Ti

Both energies are in units of ``4^E_Y``, and ``Ein * 4^E_Y`` is the energy of ``yhat``. It
follows from the inverse split: with ``Yp[0] = 0`` and before ``Q`` is rounded, the sum of
``|Zi[k]|^2`` is exactly ``2 * SY``, and the transform raises the energy by 1,024. The inverse
check also fails when the exponent of one product bin differs from that of bin 0, or when any
``d[m]`` exceeds 17. A term with ``d[m] < -17`` is zero. An implementation may saturate
``Eout`` at ``2^70 - 1``, which changes no verdict.

Each pass gets one verdict (pass id, forward failed, inverse failed), in pass order, at most
40 cycles after its last inverse output. A reset discards every verdict that has not left.
The tolerances hold about six standard deviations of the rounding noise that the exponents at
the ports allow, and a clean frame is expected never to fail.

The transform also checks registers of its own: a parity bit over its input register, a parity
bit over the tag rebuild state of every delay line of 8 samples or more, a parity bit in every
word of the delay lines of 64 samples or more, and the residue mod 3 of every twiddle partial
product of the stage pairs. A mismatch fails the forward or the inverse verdict of the pass
whose samples the register or word holds. A delay-line word is checked when it is read.

The filter waits for the verdict of its pass before it delivers the channel result, and the
result is marked as a failed check if a transform check failed or if any of the filter's own
checks below fails.

* Product check. The two copies of ``Y`` are formed from separately registered operands, and
  because both are rounded from the same exact product, every bin must satisfy
  ``|Yc[k].re - 256 Yp[k].re| <= 128`` and the same for the imaginary parts.
* Linear check. The pipeline's ``yhat[nc]`` is compared with the check copy's value at ``nc``,
  ``S(nc) * 2^(E_Y - 25)``, at a common exponent ``t``, with ``emax`` the largest ``e[m]`` of
  the pass's 1,024 inverse outputs:

  .. code-block:: text

     t    = max(min(E_Y + 7, emax + 5) - 4, E_Y - 25)
     u    = floor(S(nc) * 2^(E_Y - 25 - t))
     v    = floor(yhat[nc] * 2^-t)
     B    = 2^(E_Y + 7 - t) + floor(2^(emax + 5 - t))
     fail when |u - v| > B, unless emax + 5 - t > 61

  The first term of ``B`` covers the rounding of ``Yp`` and of the inverse split, and the
  second the roundings inside the inverse pipeline.
* Neighbour check. ``S(nc - 2) + S(nc - 1) + S(nc + 1) + S(nc + 2)`` is formed a second time
  from its own copy of the check-buffer word, its own phases (started from the second peak
  search's ``nc``) and its own table values, and must equal the sum of the four neighbour sums
  exactly.
* Second peak search. A second search on the same inverse outputs must give the same ``nc``,
  ``yhat[nc]`` and ``emax``.
* Second result. AMP, DELAY and CHI2 are computed a second time from second copies of
  ``E_X``, ``H_EXP``, ``J_EXP``, ``NORM_M``, ``NORM_E`` and ``SUMX`` (accumulated from
  separately registered ``X`` and ``1/J``) and from the second search's ``nc``, and must agree
  with the first.
* Coefficient fetch. Every word that the store returns to the filter carries the set and word
  that the store read, taken from the store's own address registers, and a parity bit over the
  corrected payload, formed ahead of the store's output register. The filter compares the set
  and word with those it expects, counted apart from its read requests, and checks the parity.
  A mismatch fails the pass's check.
* Parity. Every word of the coefficient prefetch buffer, the ``Yp`` output buffer and the check
  buffers carries a parity bit that is written with the word and checked when it is read.

``S(n)`` ignores ``Yc[1024].im``, but the inverse transform does not, so a channel set must
have ``Im H[1024] = 0``, as every real filter does. A set that breaks this rule can fail the
linear check on clean data.

In the ring, the baseline register with its subtraction is computed twice from separately
registered operands, and every outgoing sample is compared with its second copy. A mismatch
fails the pass's check. A failed check of any kind re-runs the pass from the ring once (see
Passes). The classifier reports CLASS 15 when its set is degraded, including when the error is
found during that event's own inference.

Throughput
----------

One pipeline serves every pass. The target is at most 40,000 cycles for a 12-channel event
without retries, from the first window read to the last channel result (register
EVENT_CYCLES). The transform keeps two reorder buffers, so a forward frame can be admitted while
the split still reads the previous one. A pass on an idle pipeline delivers its result within
the charge ``FIRST_PASS`` of section Admission, and each further pass of a steady stream within
``PASS`` of the one before.
