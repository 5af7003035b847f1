Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the
plan, and each fault below was shown with a worked case. A second review of the plan and the
requirements added the cases R1 to R5. The two reorder buffers and the retry were reviewed
in the same way once designed (R6 to R8), and so were the datapath checks, the retry rules
and the classifier (R9 to R12), the raw readout of -R with its admission charge (R13 to
R18), and the datapath watchdog, the classifier's bound, the checked coefficient fetch and the
rewrite of a word whose lane-3 beat is missing (R19 to R35). The reviewer of that last plan
worked its cases from the specification alone, after the designs had started, so several
fixes changed work in progress. The table keeps the failing case, its severity, the fix
and the test or run that covers it. The tests are described in the test plan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 29 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - An event keeps its queue entry for about 3.6 ms because it waits for its own window.
       With 8 entries at Poisson 500/s about 5 in 10,000 events are lost.
     - serious
     - 16 entries, refusal runs stored as a count, the predictor charges the design's own
       worst-case pass times.
     - top test ``burst_500``, both variants
   * - DR2
     - A pass checks its set at issue, but reads its first coefficient about 2,400 cycles
       later. A reload begun in between rewrites the low bins under it.
     - serious
     - The pass takes its set with one test-and-hold at issue and holds it until its result is
       final. A begin waits for the hold.
     - top test ``dr2_reload_hold``, unit test of lh_cstore (hold and begin in one cycle)
   * - DR3
     - Right after reset the scrubber can read ahead of a reload, match the old CRC and
       validate a set that is still loading. A walk that spans a commit degrades a good set.
     - serious
     - A load generation per set, bumped by begin and commit. The scrubber drops its verdict
       when the generation moved or the set is loading.
     - unit test of lh_cstore (reload right after reset, and during a walk of the same set)
   * - DR4
     - After a mid-run reset the ring still holds valid words from before it, and a trigger at
       sample 200 splices them into its window. The stale FIR history can fire.
     - serious
     - Triggers are armed from block 64, once 512 fresh samples of every channel are written.
       The ring scrub covers only words written since reset.
     - top tests ``dr4_reset_midrun`` and ``dr4_arming``, unit tests of lh_front (arming) and
       lh_ring (scrub after reset)
   * - DR5
     - In -R with a slow sink, refusing arrivals during backpressure loses half the triggers.
       A long stall lets the writer overwrite raw windows that then leave unflagged.
     - serious
     - Backpressure refuses nothing by itself because the prediction grows with the stall. A
       trailer word reports raw overruns, and the readout holds no scheduler lock (R15).
     - top tests ``dr5_slow_sink_r`` (one-in-five sink at 100 events/s, no overflow record)
       and ``dr5_stall_r`` (4 ms stall in a raw readout, overwritten channels flagged in the
       trailer)
   * - DR6
     - Charging each -R readout to the queue tail refuses about 1.2e-3 of events at 500/s.
     - serious
     - Only transform time is charged to the tail. Each event's own readout is checked
       against its deadline.
     - top test ``dr6_long_r`` (500 events/s with every event selected, no overflow record)
   * - DR7
     - An upset orthogonal to the signal in Y moves the amplitude by 0.2 to 0.4% but the
       energy by only 1e-5, so energy checks miss 10 to 20% of such upsets.
     - serious
     - A wider copy of Y in parity-protected check buffers, a one-point inverse DFT at the
       coarse peak compared with the pipeline, and an energy check across the inverse.
     - top tests ``dr7_product_flip`` and ``upset_campaign`` (the campaign misses its 99%
       target, see the known issues), ``unit-of`` (upsets in every register group)
   * - DR8
     - With a baseline of -6,000 LSB, bin 0 sets every block exponent and the amplitude error
       grows to 1.4% rms.
     - serious
     - The integer mean of the 512 pre-trigger samples is subtracted before the transform.
     - top test ``physics`` with baselines of -6,000, 0 and +2,000 LSB
   * - DR9
     - For slow pulses neighbouring samples at the peak differ by about A/6,250, so an 18-bit
       coarse search picks the wrong sample on about 2% of events.
     - serious
     - Delay and amplitude come from exact one-point DFTs at the coarse peak and its
       neighbours, two on each side since top-level runs found coarse peaks two samples
       from the maximum.
     - top test ``physics`` with slow pulses, 4,800 events of ``make accept`` (``physics``)
   * - DR10
     - Linear INT8 feature codes leave low-energy amplitudes with one or two codes, so the
       network agrees with the floating-point one on fewer than 98% of events.
     - serious
     - A per-input code, affine or logarithmic, and a floating-point network trained on the
       same codes.
     - top test ``class_accept`` (reduced count; the full count is in ``make accept``)
   * - DR11
     - Two check failures near the deadline: the overrun flags only channels not yet read, so
       a pending retry reads an overwritten window and leaves unflagged.
     - minor
     - An overrun flags every channel without a final result, pending retries included.
     - top test ``dr11_deadline``, unit test of lh_sched (``retry_overrun``)
   * - DR12
     - With a two-flop reset synchronizer a zero-wait APB write or an ADC beat in the first
       cycle after ``rst_ni`` rises is lost.
     - minor
     - Reset ends at the synchronizer output, two cycles after ``rst_ni`` rises.
       ``pready_o`` stays low and beats are ignored until then.
     - top test ``dr12_first_cycle``
   * - DR13
     - A 2,048-cycle rhythm does not fit one reorder buffer, because the split still reads a
       bin when the next forward frame writes it.
     - minor
     - A rhythm of about 2,300 to 2,450 cycles per channel, the split's completion releasing
       the reorder buffer. The 40,000-cycle target stands. Two reorder buffers filled in turn,
       and a forward frame admitted only while one is free, so that a filter hold of any length
       cannot overwrite unread bins.
     - top test ``cycles`` (EVENT_CYCLES of a 12-channel event), ``unit-fft`` (filter holds
       of up to 9,000 cycles, bit-exact)
   * - R1
     - Synthesis merges the three copies of a voted register, which load the same value on
       the same clock, and the voter becomes a wire. Duplicated checkers can vanish alike.
     - serious
     - Each copy is its own instance of a module kept through synthesis, and its flop carries
       a keep attribute.
     - ``make synth`` checks that every voted register keeps three copies with their flops;
       ``make gate`` forces one formatter copy in the netlist (``r1_forced_copy_c`` and
       ``_r``), which has not completed a run
   * - R2
     - The trigger sample comes after the pulse onset, so the pre-trigger mean contains part
       of the pulse and shifts the amplitude through bin 0 by several percent.
     - serious
     - Bin 0 is excluded from the product and the chi-square. Sets are generated with
       ``H(0) = 1/J(0) = 0`` and normalized over bins 1 to 1024, and the physics reference
       filters the raw window with the same bins.
     - top test ``physics``
   * - R3
     - An upset in a neighbour's refinement accumulator or in the baseline register moves
       the amplitude while every listed check agrees.
     - serious
     - The neighbour recomputation and the baseline register with its subtraction are
       duplicated and compared. A mismatch fails the pass's check.
     - ``unit-of`` (upsets in the neighbour sums), ``unit-ring`` (upsets in either baseline
       copy and in the outgoing samples)
   * - R4
     - With one channel enabled and a trigger every 90 samples the deadline admits every
       event, and the 17th arrives while all 16 entries are busy.
     - serious
     - Admission also needs a free entry. A refusal is added to the run of the last entry.
     - unit test of lh_sched (queue full)
   * - R5
     - A 3-bit error in a classifier weight word degrades the set, but the class is still
       computed from it and carries no flag.
     - serious
     - The class is "not valid" whenever the classifier set is degraded, including when the
       error is found during that event's own inference.
     - top test ``class_directed`` (3-bit flip of a weight word landing inside one inference)
   * - R6
     - A re-run can start only after the failed pass's result, a full pass latency after it
       entered the pipeline, and up to three further passes are issued ahead of it. One
       channel on an idle pipeline finishes after 114 periods against 60 + 20 charged, and an
       event at the edge of its reserve loses its correctly re-run channel to an overrun.
     - serious
     - A re-run is charged RETRY = FIRST_PASS + 3 PASS. The admission compare keeps RETRY in
       reserve, ``W`` counts it from the failure until the re-run's result, and the charge
       claim allows ``C + r RETRY`` for ``r`` re-runs.
     - unit test of lh_sched (re-runs at realistic pass latencies near the charge bound)
   * - R7
     - With two reorder buffers the note claimed that holds of ``xbin_ready`` under about
       1,390 cycles per frame leave the rhythm unchanged, but the inverse frame's turn at the
       input leaves only about 350 cycles, so three holds of 1,000 cycles in one event exceed
       its charge slack.
     - minor
     - The transform note gives the real tolerance. The filter holds ready for at most a few
       cycles per frame, so no charge is missed in operation.
     - ``unit-fft`` (rhythm figures)
   * - R8
     - The plan still described one reorder buffer, a first pass of about 5,900 cycles and an
       unspecified retry timing.
     - minor
     - The specification's sections Admission, Passes and Throughput and the transform note
       describe two reorder buffers, the measured first pass and the retry rules.
     - document change
   * - R9
     - Forward-path upsets that move the amplitude by more than 0.1% pass the energy check.
       For a matched filter the energy moves by about twice the relative amplitude change,
       and a flip of the top bit of a mantissa nearly negates one part and keeps its power.
       Of 231 amplitude-moving flips in the FFT output of a slow pulse, 158 passed, and the
       filter's checks all see the same bad ``X``.
     - serious
     - A linear check of the forward transform: one-point inverse transforms of ``X`` at four
       window indices are compared with the exact input samples.
     - ``unit-energy`` (flips of every bit of ``X``), top test ``upset_campaign``
   * - R10
     - A re-run of a late-started event can be offered after its window's read deadline,
       because the ring accepts a command only once its window reader is free, so the ring
       reads a window that is being overwritten before the overrun stops the pass.
     - minor
     - A pass or re-run is offered only while ``now + PASS < T + 3584``. One held back is cut
       as at an overrun.
     - unit test of lh_sched (offers at the deadline margin)
   * - R11
     - A pass that reads an uncorrectable coefficient word got a record that the
       specification did not define (no coefficients with a baseline).
     - minor
     - The specification defines the record: flag 0 with AMP, CHI2 and DELAY zero and the
       pass's baseline, and flag 1 from the degraded set unless it is loading.
     - top test ``store_unc_read``
   * - R12
     - A commit, or the walk's verdict, and a test-and-hold of the same set in one cycle had
       no specified outcome.
     - minor
     - The hold fails in that cycle and succeeds from the next. The specification's section
       Shared resources states it.
     - document change
   * - R13
     - The raw overrun bit of a channel depended on the cycle of a ring read that the
       specification left free within the read-ahead, about 1.25 periods on a one-in-five sink,
       so two correct designs could set different bits for one record.
     - serious
     - The specification states the read-ahead bound of the whole output path and gives the
       band in which the bit is free: 0 if the channel's last pair was offered before period
       ``T + 3587``, 1 if the word 48 before it was accepted in or after it. A clear bit still
       guarantees exact samples. The bit stays at the ring, where the read happens, so the
       trailer need not wait for the output to drain.
     - top tests ``dr5_stall_r`` and ``raw_select_r`` (trailer against the logged word times),
       ``unit-ring`` (boundary cases)
   * - R14
     - Raising the raw busy-until register ``R`` to ``now + RAW * N`` for unsent records could
       never change an admission, since an arrival is judged by period ``T + 136`` and ``N`` is
       at most 17.
     - minor
     - The raise was removed. ``R`` moves at admissions and is otherwise only pulled up to
       ``now``, which changes no decision.
     - ``unit-sched`` (admission at ``rend = T + 3583`` and refusal at ``T + 3584``), model
       self-check ``raw_admission_chain``
   * - R15
     - Keeping the scheduler's single lock on an event until its raw readout ends hides the
       overrun of the next event's window while the readout stalls, so a late re-run result
       of that event would leave without the overrun flag.
     - minor
     - The readout holds no scheduler lock. Its own overwrite is judged by period in the ring
       and reported in the trailer, and the scheduler's lock moves on once the results are
       final.
     - top test ``dr5_stall_r`` (the events after the stalled record equal the model),
       ``unit-ring``
   * - R16
     - After CTRL.RUN has been 0 for more than 2^31 periods (about 72 minutes), the register
       holding the largest mark index no longer looks larger than new marks, so an event can
       miss its pile-up flag for up to 43 minutes.
     - minor
     - A reading of the scheduler found that the register is already dropped once it is
       65,536 periods behind ``now``, so the compare stays right after a pause of any length.
       The specification now says so.
     - top test ``pileup_long_pause`` (three jumps of 2^30 periods), ``unit-sched`` (long
       pause)
   * - R17
     - A missing lane-3 beat in the first periods after reset leaves the ring word written
       before reset in place, so the first window can carry pre-reset samples, counted only in
       CNT_BUS_ERR.
     - minor
     - The word is still written, at the next period's channel-0 beat, with lane 3 keeping the
       value it held, so every word a window reads was written since reset.
     - top test ``lane3_after_reset``, ``unit-ring`` (dropped lane-3 beats after both resets)
   * - R18
     - Read literally, the arming rule ``m >= 64`` disarms the trigger for 512 periods after
       every wrap of the sample index.
     - minor
     - The specification says blocks are counted from reset without wrapping, as the saturating
       block counter does.
     - document change
   * - R19
     - The order check compared every ring stat and filter result with the oldest pass in
       flight. The stat of the second pass of an event arrives while the first still waits for
       its result, so every clean event with two or more passes would expire.
     - serious
     - One take-order list with two heads. A stat is checked against the oldest pass still
       waiting for its stat, a result against the oldest still waiting for its result.
     - ``unit-sched`` (watchdog cases), top tests ``checks_clean`` and ``burst_500`` (no retry
       on clean data)
   * - R20
     - A result with the id of another pass in flight (an upset of the filter's result id)
       triggered an order expiry but was still accepted, so that pass went final with the
       values of another channel, unflagged.
     - serious
     - The stat or result that causes an order expiry is discarded, and every pass whose result
       was not accepted in order fails.
     - ``unit-sched`` (out-of-order result)
   * - R21
     - A lost ring stat was never seen. The result arrived in order and the channel went final
       with a stale baseline and flags, or held its event.
     - serious
     - A result for a pass still waiting for its stat is an order expiry.
     - ``unit-sched`` (result ahead of its stat)
   * - R22
     - With only the store's tag checked where words return, an upset of the prefetch buffer's
       read pointer shifted every later coefficient by one word, which every check then shared.
     - serious
     - The store's word number travels with each word through the prefetch buffer and is
       compared with the product's own bin count where it leaves. A word out of step stops the
       product, and the watchdog flushes it.
     - ``unit-of`` (fetch path upsets), top test ``coef_fetch_upsets``
   * - R23
     - The expected set of the fetch check came from the same channel register as the request,
       so an upset of it filtered a window with another channel's set unseen.
     - serious
     - The return check keeps its own copy of each pass's channel, and the store recovers set
       and word from the bank address flops that drove the macro.
     - ``unit-of``, ``unit-cstore`` (tag of every filter read), top test ``coef_fetch_upsets``
   * - R24
     - At a bound expiry the classifier only released its hold, so an upset of its read count
       left it stalled, and every later event would expire too.
     - serious
     - The classifier's own state is cleared as after a reset at the expiry, and store reads
       still returning are dropped.
     - ``unit-class`` (23 expiries, each followed by an exact event)
   * - R25
     - The classifier's output valid and state flops are outside the bound and not voted. An
       upset can stop the record stream for good or offer a descriptor twice.
     - serious
     - Every control flop of the classifier, the output valid, the state, CLASS and flag 3
       included, is one field of a triple-voted register. A copy that differs is written over
       in the next cycle and counted in CNT_TMR.
     - ``unit-class`` (one copy flipped at each of the 15 bits at the take, in the inference
       and at the output, 60 records equal to the model, ``tmr_err_o`` in each flip cycle)
   * - R26
     - Several failed results in one expiry cycle need several hold releases and CNT_CHECK_FAIL
       counts in one cycle, and the store has one release port.
     - serious
     - Releases and check-failure pulses are given one per cycle in the cycles after the
       expiry.
     - ``unit-sched`` (stops with several passes in flight)
   * - R27
     - The progress count was not cleared at an expiry, so a withdrawn offer offered again
       after the flush would expire at once.
     - minor
     - The count is cleared at an expiry, stays zero through the flush and while nothing is in
       flight or offered.
     - ``unit-sched`` (offer pending at the expiry)
   * - R28
     - The progress count used period starts. A bus fault that opens a period at every beat
       would expire a clean pass within about 700 cycles.
     - minor
     - The count is in cycles, ``WD_CYCLES = 8,192``.
     - ``unit-sched``
   * - R29
     - The order of the re-runs and the withdrawn pass after a flush was not fixed.
     - minor
     - Re-runs first, lowest pass id first, then the withdrawn pass. The specification states
       it.
     - ``unit-sched``
   * - R30
     - Whether a ring read in flight at a flush still counts and logs its error was not stated.
     - minor
     - Reads granted three or more cycles before the flush count and log as usual, and later
       ones are dropped. The specification states it.
     - ``unit-ring`` (flushes during a pre-read and a stream)
   * - R31
     - A class known in the last cycle of the bound had no stated outcome.
     - minor
     - The class is kept. The specification states it.
     - document change, not tested at that exact cycle
   * - R32
     - The store's read tag was taken at the grant, so an upset of a bank's address flops read
       another word under a correct tag.
     - minor
     - Set and word are recovered from the bank address flops that drove the macro.
     - ``unit-cstore`` (a fault taking the tag from the grant is caught)
   * - R33
     - Rewriting several words of missing lane-3 beats in one cycle needs one write path per
       bank, and the packer held no lane-3 value to keep. The wording said every word is
       rewritten every four periods.
     - minor
     - Per-channel encoders and per-bank write data registers, a lane-3 hold register per
       channel, and the sentence corrected.
     - ``unit-ring``, top test ``lane3_after_reset``
   * - R34
     - The window reader's read address and word count are outside every comparison, so an
       upset shifts a window unseen.
     - minor
     - The window reader's channel, word address and word count are one triple-voted
       register, counted in CNT_TMR like the other voted values.
     - ``unit-ring`` (one copy flipped at each of the 23 bits during the issue, every window
       exact and read from its own words, ``tmr_err_o`` in each flip cycle)
   * - R35
     - An upset of the window reader's active flag misframed the stream, so every later pass
       failed twice until a reset while results kept their order and nothing stopped.
     - serious
     - A failed re-run is an expiry, and its flush clears the reader.
     - top test ``wd_stops`` (window reader upset)
   * - R36
     - A flip of one bit of a delay-line macro word (bit 14 of word 23 of bf1 in stage pair 1)
       moved one sample part by 2^14 units. The energy check's tolerance and the four points of
       the linear check let it pass, so an amplitude moved without a retry.
     - serious
     - A parity bit in every macro word, checked on the line's output register. A mismatch on a
       sample with a valid tag fails the verdict of its pass and direction.
     - ``unit-fft`` (flips in all six macro lines), top test ``upset_campaign``
