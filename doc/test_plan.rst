Test plan
=========

Verification runs at two levels. Every unit has a self-checking testbench whose expected values
come from a Python reference written from the specification. The top level is driven through
bus-functional models for the ADC bus, APB and a backpressuring stream sink, and every record
is compared field by field with the bit-accurate transaction model in ``dv/model``. A
double-precision NumPy optimal filter is the physics reference. ``make test`` runs all of it at
reduced counts, and ``make accept`` runs the top-level acceptance tests at full counts.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Target
     - What it shows
   * - ``unit-front``
     - FIR sums, firing with threshold, holdoff, RUN and CH_EN, arming from block 64,
       coincidence with multiplicity, pulse marks, timestamps, every bus-error kind, reset in
       mid-stream, all against a cycle-exact NumPy reference.
   * - ``unit-ring``
     - Packing, SECDED correction and detection under injected flips, baselines, gap-free
       windows across the ring wrap under write collisions, overrun, and the background scrub
       with its cancelled write-backs.
   * - ``unit-sched``
     - Admission arithmetic, refusal runs, a full queue with one channel enabled, late starts
       under a stalled output, pile-up before and after T, set holds, overrun, retries and
       their charges at pass latencies close to the charges, sequence continuity and reset in
       mid-traffic.
   * - ``unit-fft``
     - Bit-exact forward and inverse transforms with exponents against a NumPy model of the
       specified arithmetic, the error against ``numpy.fft`` within the block-floating-point
       bound, and the pass rhythm against the admission charges.
   * - ``unit-of``
     - Bit-exact products, check copies, coarse peaks, refinement, AMP and CHI2, including
       ties, wrapping neighbours, saturation and clamping.
   * - ``unit-cstore``
     - Loads, commits, holds, the begin and hold race, read latency and priority, every 1- and
       2-bit error corrected and written back, every 3-bit error detected, the scrub walk and
       its discarded verdicts (DR3).
   * - ``unit-bch``
     - The GF(2^6) multiplier over all operand pairs, the encoder against ``galois.BCH``, every
       1- and 2-bit error corrected and every 3-bit error flagged.
   * - ``unit-out``
     - Register reset values, every PSLVERR case, counters, voted-copy upsets, record packing
       and CRC under five backpressure patterns, reset in mid-record.

Top-level tests
---------------

In every top-level test the APB master and the port checker watch each access. ``pready_o``
must be low outside access phases and in the first cycle of one, and high in the second
unless a CS_WDATA_HI write waits for the store. An access phase that begins in reset must not
complete before the first cycle after the end of reset.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it shows
   * - ``smoke``
     - One event through every channel in both variants.
   * - ``registers``, ``registers_r``
     - The register map of each variant against the specification's table: every reset value,
       every writable bit set and cleared (reserved bits read zero), and PSLVERR with no effect
       for writes to read-only registers, partial strobes, unmapped addresses, aliases in the
       upper address bits and the other variant's registers. Write-only registers read zero
       without an error, and bits 1:0 of the address are ignored. IRQ_STATUS is cleared by
       writing ones and ``irq_o`` follows ``IRQ_STATUS & IRQ_MASK`` for bits 0, 2 and 3 (a
       record, a load of zeros that passes its CRC and one that fails). Bit 4 is shown in
       ``wd_stops``, and CNT_WATCHDOG must read zero after a run without upsets. One read is held
       across the end of the power-on reset. The walk on the unloaded store leaves every set
       degraded and none valid.
   * - ``physics``
     - Fast and slow pulses on baselines of -6,000, 0 and +2,000 LSB against the
       double-precision filter (DR8, DR9, R2). Onsets are 1,600 samples apart, so no other
       trigger falls in a window, but the tail of a slow pulse reaches the next window. Above
       SNR 20 the amplitudes must agree within 0.3% rms and every delay of an event must
       equal the double-precision argmax on 99% of the events.
   * - ``burst_500``
     - Poisson triggers at 500 events/s with no overflow record (DR1), with backpressure and
       a long stall in -R.
   * - ``raw_select_r``
     - One -R event per selection rule, with RAW_SEL, RAW_AMP_MIN and RAW_CHI2_MAX written
       between events: ENABLE 0, MIN_CH 0 with an empty mask, MIN_CH 13 and 15, MIN_CH at the
       qualifying count and one above it, a mask holding only a disabled channel (flag 7) or
       only one without coefficients (flag 0), AMP_MIN and CHI2_MAX on a channel's own value
       and one step past it, AMP_MIN -1 with all twelve channels, and NO_PILEUP with and
       without a pile-up pair. The edges are taken from the model's values for that event.
       Every record, raw words included, must equal the model's. Flags 3 and 4 are in
       ``raw_select_flags_r``.
   * - ``dr5_slow_sink_r``
     - Every event selected, Poisson triggers at 100 events/s and the one-in-five sink (DR5).
       A raw record then takes 61,715 cycles (482 periods), and its last ring word must be
       read before period ``T + 3587``, so it has to start within about 1,280 periods of the
       latest pass finish at ``T + 1821``. At 100 events/s about 2e-5 of the events find
       three records still ahead of them, and the generator checks the drawn onsets against
       that worst case. No overflow record is allowed, and every record must equal the
       model's with a zero trailer. 12 events in ``make test``, 400 in ``make accept``.
   * - ``dr5_stall_r``
     - The sink stalls for 4 ms (256,000 cycles) after word 5,673 of the first selected
       record, in the middle of channel 5's window, so channels 5 to 11 are read after their
       windows were overwritten. A second event arrives during the stall and two more after
       it. The trailers follow the rule below, the other channels and records equal the
       model's, and every record keeps LEN 12,343 and a valid CRC.
   * - ``dr6_long_r``
     - Poisson triggers at 500 events/s in -R with every event selected and an always-ready
       sink (DR6). No overflow record is allowed, and every record must be exactly
       predictable and equal the model's. 48 triggers (about 41 records) in ``make test``,
       5,500 (about 5,000 records) in ``make accept``.
   * - ``burst_reload``
     - Poisson triggers at 500 events/s while channel sets are reloaded over APB in turn,
       alternating the same and new contents, and the scrub walk runs. Loads either fall
       between events or span the passes of one, whose reloaded channel then reports "no
       coefficients". Every record must be exactly predictable and equal the model's, and at
       the end every channel set must be valid and none degraded.
   * - ``burst_high``
     - Triggers above the capacity, with and without backpressure: overflow records and
       contiguous sequence numbers.
   * - ``ringwrap``, ``pileup``, ``saturated``
     - The corner cases of the requirements. Besides equal records, ``ringwrap`` must have an
       event whose window spans the wrap with every channel processed, ``pileup`` a record
       flagged pile-up, and ``saturated`` a channel flagged saturated that still has a pass.
   * - ``cs_double_meets_scrub``
     - A 2-bit error in a bin word of a channel set, injected from 300 to 7,300 cycles after
       the issue of the pass that reads it, so that some injections meet the scrub write-back
       of the word at the filter's read. Every record must equal the model's, CNT_CS_COR must
       grow by the number of corrections in the error log, one or two for each word (the walk,
       the filter or both), and the RAM model must hold the clean word at the end. The sweep
       cannot show which injection met the exact cycle, and ``unit-cstore`` covers that cycle.
       24 injections in ``make test`` and 128 in ``make accept``.
   * - ``cycles``
     - EVENT_CYCLES of a 12-channel event against the 40,000-cycle target (DR13).
   * - ``reload``, ``dr2_reload_hold``
     - A set rewritten while other channels run, and a begin between a pass's issue and its
       first coefficient read (DR2).
   * - ``dr4_reset_midrun``, ``dr4_arming``
     - Reset in mid-traffic with pulses inside and after the first 512 samples (DR4).
   * - ``dr12_first_cycle``, ``reset_in_flight``
     - An ADC beat in the cycle ``rst_ni`` rises (ignored and not counted), an ADC beat and an
       APB access phase in the first cycle after the internal reset, with the sink ready, and
       a reset with jobs in flight. In ``reset_in_flight`` a read of CNT_CS_UNC begins in
       reset and must return zero after it, and in ``dr4_arming`` the first tap write begins
       in reset and must take effect.
   * - ``reset_raw_record_r``
     - A reset while a record with raw windows is on the one-in-five sink. That packet must
       end without ``m_axis_tlast_o``, and the same event after the reset must give a complete
       record equal to the model's.
   * - ``tmr_copies``, ``tmr_copies_r``
     - One bit of one copy of a triple-voted value is inverted for a cycle, in up to three
       kinds of voted value in each of ``lh_out``, ``lh_sched`` and ``lh_cstore``, during the
       passes of two events, in both variants.
       The copies are found in Verilator's JSON output. CNT_TMR must read 0 before and the
       number of flips after, and the records must equal the model's.
   * - ``pileup_long_pause``
     - A pile-up group (an event, a single-channel pulse that becomes a mark, and a second
       event whose window holds the mark), then 40 periods with CTRL.RUN 0 in which the
       sample index registers of ``lh_front_bus`` (``now_q``, ``sidx_open_q``,
       ``sidx_plus1_q``, ``sidx_plus2_q``) are moved by 3 * 2^30 periods, a multiple of the
       ring depth, which stands for a pause of that length. The move is made in three steps
       of 2^30, eight periods apart, each by flipping bits 30 and 31 of all four registers in
       one cycle. A single jump past 2^31 would leave the busy-until register on the wrong
       side of the index, which a real pause never does, and every arrival would be refused.
       Two more groups follow. The model is told the same jump, every record must equal its
       record, and at least one record after the pause must carry the pile-up flag. A
       register of the largest index that still holds the index from before the pause misses
       the flag of a second event.
   * - ``lane3_after_reset``
     - The ``reset_midrun`` case with lane-3 beats of channels 4 to 7 dropped at lines 27, 31,
       103, 207, 311 and 1003, which both segments play. The ring holds the samples from
       before the reset, and the window of the first event after it (T near 536) covers every
       dropped word. Every record must equal the model's, which writes such a word with its
       held lane when the next period opens, and CNT_BUS_ERR must count the six drops.
   * - ``class_ctrl``
     - Three recoils under the trained classifier set with CLASS_CTRL.ENABLE 1, 0 and 1. The
       second must carry CLASS 15 and the others the model's class.
   * - ``checks_clean``
     - Clean frames of every kind fire no check: noise only, tiny and full-scale pulses on
       baselines of -6,000 to +2,000 LSB, and a saturated channel. No record carries the
       retried flag, and CNT_RETRY and CNT_CHECK_FAIL read zero.
   * - ``upset_campaign``
     - Random single-bit upsets in the registers and RAM words of the transform and the filter,
       100 in ``make test`` and 2,000 in ``make accept``. At least 99% of the upsets that move
       an amplitude by more than 0.1% must be caught and re-run, every miss is listed (DR7),
       and no record may be lost, repeated or out of sequence. See Upsets below.
   * - ``dr7_product_flip``
     - Bit 9 or 10 of Re Y in a bin above 20 is flipped on its way from the filter to the
       inverse transform. The pass must be re-run, and the record must carry the retried flag
       with the values of a clean pass (DR7).
   * - ``forced_checks``
     - Check verdicts forced to fail once or twice. One failure gives the retried flag and
       clean values, two give check failed and retried, and both set EVENT_FLAGS bit 2. A
       second failure is an expiry of the datapath watchdog, so the passes in flight at that
       moment fail as well. They may belong to the same or a neighbouring event. A first run
       cut this way must be re-run with clean values, and a re-run cut this way carries check
       failed with zero values. No other channel may fail. The records must equal the model
       told how every pass ended, CNT_RETRY and CNT_CHECK_FAIL must count the re-runs and the
       failed results, and CNT_WATCHDOG the second failures.
   * - ``wd_stops``
     - A Poisson burst at 500 events/s under the trained classifier set, in which every
       second event is kept 720 periods from its neighbours and carries one upset, so no
       other event has a pass in flight. Seven upsets are those that stopped the datapath in
       the campaign, each on channel 0's first pass of its event: bit 1 of the tag of the
       first butterfly of pair 0 at 760, 900 and 1,060 cycles after the issue and bit 7 of its
       delay line's ``now_q`` at 900, while the window streams through pair 0, and bit 9 of
       the inverse split's ``written_q`` and ``beat_q`` and the product's ``v3_q`` at the Y
       beat of bin 256. Two upsets hit the ring's window reader 300 cycles after the issue
       (``active_q`` and bit 8 of ``issued_q``). One moves the classifier core's ``state_q``
       from Mac (4) to Wait (5) 1,000 cycles after the event's first read of the store, and
       one copy of the formatter's voted state is inverted.

       Each datapath upset must be caught by a check, so that a first run fails and is re-run,
       or stop the datapath, so that an expiry flushes it and the passes in flight are re-run,
       or do both in turn. The test reports what each upset did. A window reader upset may
       instead misframe the stream, and the re-run then fails as well. That second failure is
       an expiry whose flush clears the reader, so every later record must be exact. Every
       failed run and every cut pass must belong to an upset event or a neighbour, and every
       record must equal the model told how each pass ended. The inference upset must give
       CLASS 15 and EVENT_FLAGS bit 3 on its own event, and the voted copy must change no
       record. CNT_WATCHDOG must count one expiry per upset that stopped the datapath, per
       failed re-run and per expired classifier bound, CNT_TMR the one copy, CNT_RETRY and
       CNT_CHECK_FAIL the retried channels and their failed results, and IRQ_STATUS bit 4 must
       be set, reach ``irq_o`` through its mask and clear.
   * - ``coef_fetch_upsets``
     - Eight upsets of the filter's coefficient fetch, one per event 450 periods apart, at the
       Y beat of bin 300 of a random channel's pass: bits 1 and 2 of the prefetch write
       pointer, bit 1 of its read pointer, bit 2 of its count, bits 0 and 2 of the pass's
       entry of ``channel_q``, and twice one bit of the prefetched word at the buffer's read
       pointer. Every upset must be caught, by a failed check or by an expiry, and a first run
       that fails or is cut must be re-run with the model's values. An upset can outlive its
       pass. Its re-run then either stops the datapath and is cut, with check failed and zero
       values, or fails a check of its own, which only an upset of the count or the channel
       entry may do. The flush of that expiry must clear the fetch, so every later record
       equals the model. CNT_WATCHDOG must count the expiries.
   * - ``dr11_deadline``
     - A burst whose first passes all fail, so later events run into their overwrite with
       re-runs pending. A channel without a final result at the overwrite must carry the
       overrun flag and zero values, and a dropped re-run the overrun flag alone (DR11).
   * - ``store_flips``, ``store_unc_read``
     - 1- and 2-bit errors in store words are corrected, counted, logged and written back, so
       the RAM model holds the clean word again. 3-bit errors mark the set degraded in
       SET_DEGRADED and flag the channel in the next record. In ``store_unc_read`` the bad word
       is a bin that the filter reads. The exhaustive sweep is in ``unit-cstore``.
   * - ``class_accept``
     - Bulk nuclear recoils, bulk electron recoils, surface events, glitches and pile-up over
       SNR 20 to 2,000 with the trained classifier set. CLASS must equal the model on every
       record and the floating-point network on at least 98% of them, and mismatches are
       printed (DR10). 24 events in ``make test``, 10,000 in ``make accept``.
   * - ``class_directed``
     - CLASS 15 before the classifier set is loaded, CLASS 15 on the event whose inference
       reads a weight word with a 3-bit error and on the next one, with SET_DEGRADED bit 12 set
       (R5), a reload with rotated outputs that changes every class, a 2-bit error read by an
       inference that changes nothing, and the first set loaded again.
   * - ``class_r``
     - In -R the classifier load is refused and every record carries CLASS 15.
   * - ``irq_status_bit1``
     - A burst of 16 twelve-channel events 150 samples apart, so that the admission charges
       pile up and two arrivals are refused. IRQ_STATUS is cleared and IRQ_MASK set to bit 1
       before the burst. After the first event record and before any overflow record can have
       left, IRQ_STATUS must read 1 with ``irq_o`` low. Once every record has left, bit 1 is
       set, ``irq_o`` follows the mask for bits 0 and 1, a write of ones to the other bits
       leaves bit 1 set and a write of bit 1 clears it. CNT_OVERFLOW must equal the model's
       count.
   * - ``irq_clear_meets_cause``
     - The same burst, with the sink holding the last word of the first two overflow records
       until a cycle after the model's latest hand-over, so each is sent in a known cycle. A
       clear of bit 1 is placed so that its access phase ends in that cycle (first record) or
       one cycle later (second record). The cycle of an access is the last cycle of its access
       phase and a write shows from the next cycle, so the first clear meets the cause and
       must leave bit 1 set, and the second must clear it. The sink's log and the completion
       cycle of the read after each clear show that the cycles met. The second case also
       shows that the cause is not taken later than the acceptance of the last word.
   * - ``reset_values_store_counters``
     - The classifier set is loaded with zeros. Before each of five resets a word of it is
       flipped (one bit, or three for CNT_CS_UNC and SET_DEGRADED) and the walk is given two
       passes to count and log it. The register is read before the reset and must differ
       from its reset value. A read of it begun in reset is held across the end of reset, so
       it returns the register as it was in the first cycle after the end of reset, before any
       store read can have finished, and it must be zero. This covers CNT_CS_COR (after the
       power-on reset too), ERRLOG_STATUS, ERRLOG_DATA, CNT_CS_UNC and SET_DEGRADED. The log
       held at least two entries before the ERRLOG_DATA reset, so one is left after the read
       that removes one.
   * - ``raw_select_flags_r``
     - -R on the build with upset access, with RAW_SEL MIN_CH 12, every channel in the mask,
       RAW_AMP_MIN -2^31 and RAW_CHI2_MAX all ones, so a record has raw windows exactly when
       no channel carries flag 0, 3, 4 or 7. Three events 600 samples apart get forced check
       failures: none, two on channel 4 (check failed, not selected) and one on channel 9
       (retried only, selected). A fourth event with two failures on channel 4 runs under
       MIN_CH 11 and must be selected. Each second failure expires the watchdog, which cuts
       the passes in flight, so the records of these events and their neighbours are compared
       with the model told how every pass ended, as the pass log shows. Every failed check must
       be a forced verdict, every expiry a second failure, and CNT_WATCHDOG must equal the
       expiries logged. A burst of
       16 events whose first passes all fail then runs events into their overwrite, and every
       event record must have raw windows exactly when the model's selection rule, applied
       to the record's own fields, says so. At least one record must carry flag 3 and one
       flag 4.

Raw windows
-----------

The testbench logs the cycle in which words 974 and 1,022 of every channel's raw window are
accepted. The readout reads the ring word of record words ``w`` and ``w + 1`` after word
``w - 48`` is accepted and before word ``w`` is first offered, so in every record with raw windows:

* raw overrun bit ``c`` must be 0 if word 1,022 of channel ``c`` left before period
  ``T + 3587`` opened, and 1 if word 974 was accepted in or after that period. In between the
  bit is free;
* a channel without the bit must carry exactly its samples, and one with it is not compared;
* the uncorrectable bits must be 0, since no ring error is injected.

When a record is handed over depends on when the one before it left, which bounds how long an
event holds its queue entry. The model marks a record whose admission differs between those
bounds. Every record of these four tests is exactly predictable at both counts, so no outcome
hinges on that timing. In ``dr5_stall_r`` the model
marks the first two records because of the stall, and they are compared all the same, since
their admission is certain.

Acceptance runs
---------------

``make accept`` runs the top-level tests at full counts. Every test is cut into simulations of
about 60 million cycles, each with its own seed, and these run longest first on every core
of the machine. The runner prints the shards and the expected CPU and wall time of every test
before it starts, and the measured simulation rate at the end. ``run_top.py --plan --accept``
prints the plan alone.

An unequal delay is explained by ``physics.py misses CASE_DIR``, which reruns the channel in
the bit-accurate model and in double precision. It prints the coarse peak, the reference's
values at the two indices and the refined sums, and says whether the coarse peak was more
than one sample from the argmax, the stored coefficients already reverse the order, or the
fixed-point refinement does.

Upsets
------

The upset tests that write registers or force nets run on a second top-level build
(``LH_UPSET``) in which every ``*_q`` register below ``lh_fft`` and ``lh_of`` can be written by
name through VPI. It leaves out the design's own assertions (``LH_NO_ASSERT``), because a
written register or a forced net can break the invariants they state. The register list comes
from Verilator's JSON output, and the sizes from the simulator itself. The same build reaches
the sample index registers of ``lh_front_bus``, the ring's window reader and the classifier for
``wd_stops`` and ``pileup_long_pause``, and the campaign does not draw from these. The copies of every
triple-voted value below ``lh_out``, ``lh_sched`` and ``lh_cstore`` are listed and writable
in the same way for ``tmr_copies``.

``store_flips``, ``store_unc_read`` and ``cs_double_meets_scrub`` only flip and read words of
the coefficient-store RAM models. The testbench reaches these by hierarchical name in every
build, so the three tests run on the normal build with the assertions on. A flipped RAM word is
input that the code must absorb, and no assertion may fire.

A campaign event carries pulses on all twelve channels, 450 samples after the previous one.
Each event gets one upset: a random channel, a cycle up to 9,000 cycles after the issue of that
channel's first pass (about its latency), and a random bit, weighted by size, of a register
(80%) or of a RAM word (20%). A flop reloads at its next edge, so a register upset lasts one
cycle unless the register holds. The testbench also logs every pass command and every
channel result at the scheduler's input, so the first run of a retried pass shows what the
record would have carried without the checks. It logs every expiry of the datapath watchdog as
well. ``forced_checks``, ``wd_stops`` and ``coef_fetch_upsets`` replay the watchdog's order
rule on that log, which gives how every pass ended (a clean or failed result, or cut by an
expiry) and the cause of every expiry. The campaign uses the same log. A failed or cut pass is
charged to the last upset flipped before it ended, and each upset also answers for every
channel of its own event. Each of these channels ended in one of four ways:

* clean, with one run;
* re-run after its first run failed a check;
* re-run after its first run was cut by an expiry;
* check failed, because the re-run failed a check of its own or was cut by an expiry.

An upset moves an amplitude if a run of one of its channels or the record differs from the
clean amplitude by more than 0.1%. A pass cut by an expiry counts as moved, because it emits
no amplitude. Records are compared with the model told how every pass of the run ended, and
every upset is scored:

* caught: every moved channel was re-run and the record equals the told model's, with the
  clean values and the retried flag;
* flagged: a channel ended check failed (with zero values after an expiry), and the record
  equals the told model's. It is listed, and it does not count as caught;
* harmless: the record equals the clean one and nothing was re-run;
* small change: no retry, some value differs, and no amplitude moved by more than 0.1%;
* false alarm: a re-run although no run differed from the clean one;
* missed: an amplitude moved by more than 0.1% without a retry, a record differs from the told
  model's, or a record was lost.

The catch rate is the share of amplitude-moving upsets that were caught. Every record must
arrive once and in sequence, so a lost, repeated or out-of-order record fails the test. The
summary gives the upsets drawn, the amplitude-moving upsets, those caught and re-run (and how
many of them by an expiry), those only flagged, every miss with its register, element, bit and
amplitude change, the datapath expiries and the records lost. After a miss the run starts
again from reset with the upsets still to come, because a missed upset can leave wrong state
behind that spoils every later event.

An entry of a test's name in ``dv/tests/known_issues.txt`` waives every problem of the test,
and an entry ``TEST/KIND`` waives only the problems that the scoring gives that kind. The
campaign gives the kind ``catch-rate`` to a catch rate below 99% and to escapes, the misses
that moved an amplitude past every check while every record arrived as the told model has it.
A lost, repeated or out-of-order record, a failed record check, any other miss, a scoring
error, a run in which no upset was scored, a crash and a time-out have no kind, so they fail
the test and ``make test`` whatever the list holds.

The two campaign runs below were scored before the watchdog, when a stop was counted as a miss
and a flagged upset as caught.

We ran the 2,000-upset campaign twice. The first run was on the design with the energy checks,
the filter's checks and the retry, before the re-run charge and the forward linear check. The
second run was on the design with every check built.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15

   * - Outcome
     - First run
     - Second run
   * - caught
     - 120
     - 115
   * - flagged
     - 45
     - 15
   * - false alarm
     - 101
     - 112
   * - harmless
     - 1,610
     - 1,665
   * - small change
     - 106
     - 81
   * - missed
     - 18
     - 12

The first run caught or flagged 101 of 119 amplitude-moving upsets (84.9%), and the second 77
of 89 (86.5%), both below the 99% target. The misses of the second run fall into three groups:

* six upsets stopped the pipeline, so the passes after them were lost to overruns. They hit
  bit 1 of a tag in the first butterfly of pair 0 (three times), the inverse split's written
  and beat registers, and the product's valid register in the filter;
* three upsets changed the coefficients that both copies of the product use, so every filter
  check agreed. They hit the filter's prefetch write pointer (bits 1 and 2, 0.7% and 2.6%) and
  one prefetch word;
* three upsets moved an amplitude by 0.1 to 0.7% past every check. They hit the transform's
  input register (bit 12, 0.12%), a twiddle product in pair 2 (0.21%) and a tag-rebuild
  counter of a pair 2 delay line (0.64%).

In the first run, seven of the 18 misses were in the delay lines' data, which the forward
linear check now covers, ten stopped the pipeline, and one upset of the filter's header state
(``u_of.u_product.hdr_state_q``) left wrong values in every later pass. Most false alarms are
upsets of the check copies and the check buffers, which a parity or duplicate check sees
although the result did not move.

We ran the campaign a third time on the final RTL, with the watchdog and the scoring above
(``make accept``, ``upset_campaign``, 40 shards of 50 upsets). Of 2,000 upsets, 202 were
caught, 10 flagged, 269 were false alarms, 1,380 harmless, 138 small changes and 1 was
missed. 99 of the 110 amplitude-moving upsets were caught and re-run (90.0%, 8 of them through
an expiry), below the 99% target. No record was lost, repeated or out of sequence, and 18
expiries flushed the datapath.

* The miss hit bit 14 of word 23 of the delay-line RAM of the first butterfly of pair 0
  (``u_fft.u_pipe.g_pair[0].u_pair.u_bf1.u_line.g_ram.u_ram.u_model.mem_q``), 3,729 cycles
  after the issue of channel 5's pass of SEQ 6 of shard 15, and moved that amplitude by 0.36%
  with no retry. The campaign reported 427%, because its scoring then charged the failed first
  run of a later pass of the same run to this upset. The scoring now charges a failure among
  every flip of its run, and every delay-line macro word now carries a parity bit (see the
  transform's own checks in the specification).
* The ten flagged upsets left state behind that failed the re-run as well: the tracking state
  of delay lines in pairs 0 and 1 (``cur_q`` three times, ``tail_q``, ``head_q``), a twiddle
  tag in pair 1, the transform's input count, the filter's return count (twice) and its
  verdict queue pointer. The expiry of that second failure cut the re-runs in flight, which
  carry check failed with zero values.

On the design with the revised watchdog, ``wd_stops`` gave these outcomes:

* the butterfly tag at 760 and 900 cycles stopped the datapath, and the progress rule expired.
  The window reader's ``active_q`` stopped it as well, and a stat out of order expired;
* the tag at 1,060 cycles and the delay line position were caught by a check;
* the inverse split's two counters and the product valid were caught by a check on channel 0
  and then stopped the next pass, so one expiry cut channels 1 to 3;
* bit 8 of ``issued_q`` misframed the window stream. Channels 0 to 3 failed their first runs,
  the re-run of channel 0 failed as well, and the expiry of that second failure cut the
  re-runs of channels 1 to 3, which therefore carry check failed with zero values. Every later
  record was exact.

In ``coef_fetch_upsets`` the three pointer upsets failed a check and then stopped the re-run,
so that channel carries check failed with zero values and the expiry cut the passes behind it.
The count upset failed channels 7 to 10, the re-run of channel 7 failed as well, and its
expiry cut the three re-runs behind it. The channel entry and the prefetched word upsets were
caught by a check and re-run clean. Every later record was exact.

Gate level
----------

``make gate`` runs the synthesized netlist of each variant, the ``1_2_yosys.v`` that ``make
synth`` leaves in the build folder, or the one under ``GATE_SYNTH`` (a folder holding ``syn_c``
and ``syn_r``). ``dv/gate/gate_netlist.py`` reads the function, ff and latch groups of every cell
in the IHP SG13G2 Liberty file (typical corner) and writes each cell instance of the netlist
as its function, and each flop as a process with its asynchronous clear and preset. We expand
the cells in place because neither Verilator nor Icarus could elaborate a million cell
instances as modules in reasonable time and memory (see Results). The SRAM macros stay in the netlist and run on the PDK's
functional models. The voted copies stay separate instances, so ``syn/tmr_check.py`` runs
first and must pass.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Run
     - Simulator
     - What it shows
   * - ``smoke``, ``smoke_r``
     - Verilator
     - The top-level test of the same name on the netlist: the same stimulus, the same
       expected records from the model and the same port checks, from random initial state.
       The testbench is ``tb_top`` without its store bit flips and its upset module, which
       reach into the RTL hierarchy.
   * - ``r1_forced_copy_c``, ``r1_forced_copy_r``
     - Verilator
     - The smoke case with copy 1 of the record formatter's state forced to the inverse of
       copy 0 for 64 cycles from the first cycle with ``m_axis_tvalid_o`` high. Every record
       must still equal the model's, and CNT_TMR must read 0 after RUN is set and 64 at the
       end (R1).
   * - ``x_start_c``, ``x_start_r``
     - Icarus
     - Every flop and RAM word starts at X. After 4 cycles of reset, ``m_axis_tvalid_o``,
       ``m_axis_tlast_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` must be 0 or 1 before
       each of 300 rising edges, and an X or Z fails the run. TDATA must be known while TVALID
       is high and PRDATA when a read completes. The run reads ID, CONFIG, CTRL and CNT_TMR,
       sets RUN, and writes ID to see PSLVERR, while ADC beats arrive on every channel.

Results
~~~~~~~

We developed the target on a -C netlist of an earlier revision (1,004,166 cells, 58,531
flops, 40 macros) on a machine shared with other builds, at 2 cores and about 8 GB. No run
of ``make gate`` has completed, so no row of the table above has passed yet. Of the current
revision only the -C netlist was ready in time (1,007,219 cells). ``gate_netlist.py`` expands
it and ``tmr_check.py`` passes on it, and it holds the forced copy's instance, but it has not
been simulated.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Step
     - Measured on the earlier -C netlist
   * - Verilator, cells as modules
     - Ended after 40 minutes in Verilator's own passes at 7.9 GB, when the machine ran out
       of memory, with no C++ written. On the
       50,683-cell ``lh_out`` alone, inlining took 73 of 132 seconds, and without inlining
       the scope passes took longer, so the time grows faster than the cell count.
   * - Icarus, cells as modules
     - Out of memory in elaboration at a 7 GB limit with the PDK's cell models and at
       8.3 GB with cell modules written from the Liberty file, after 1.6 and 2.8 minutes.
   * - Yosys ``flatten`` as a first step
     - Ended at 7 GB, when the machine ran out of memory, while still reading the netlist.
   * - ``gate_netlist.py``
     - 45 seconds to 4.5 minutes, depending on the load, and 23 MB for 1,004,126 cell
       instances of 53 kinds.
   * - Verilator, cells expanded
     - Verilation in about 10 minutes at 6.3 GB. The C++ (383 files, 258 MB) is compiled
       in four units of about 2 GB each, which took 18 to 33 minutes apiece on 2 cores, so
       the whole build took about 55 minutes.
   * - Verilator run
     - About 350 cycles per second, so the 766,024 cycles of the smoke case take about
       40 minutes per run. A run of the smoke case cut at 180,000 cycles completed all 24,789
       APB operations of the configuration and coefficient loads, including the read of the
       valid sets after the loads. Only its last lines were kept, so it counts as no pass.
   * - Icarus, cells expanded
     - Still elaborating at 4.3 GB after 46 minutes when we stopped it.
   * - Smoke, forced copy and X runs
     - Not completed.

Formal
------

We prove with SymbiYosys what random traffic reaches least easily: the order and occupancy of
``lh_fifo``, the store arbiter's grants and scrubber bound, the order of the scheduler's
records, the use of its pass ids, the flush and progress bound of the datapath watchdog, and
the records that the formatter and the output stage of ``lh_out`` build from the scheduler's
descriptors. The properties sit in bind modules in ``dv/formal``. Each
is written twice, as an immediate assertion of one expression for the proof, since Yosys reads
nothing else, and as a concurrent assertion for Verilator. The modules' own assertions are left
out of both runs (``LH_NO_ASSERT``), because the proofs drive every port freely.

``make formal`` runs every proof and prints one line per run with the engine, the depth or
"unbounded" and the result. It then runs each proof again on a copy of its module in the build
folder with one deliberate one-line fault from ``dv/formal/proofs.tsv``, and that run must
fail. A failed, undecided, crashed or timed-out proof fails the target, and so
does a fault that its proof does not catch. A row that repeats the proof of an earlier row adds
a further fault only. Last, ``tb_formal`` drives the same modules with 200,000 cycles of
random traffic and short resets in mid-traffic, with the concurrent form of every property
bound in, and prints what it exercised. The watchdog sits between the dispatcher and a ring
model that now and then stalls for 9,000 cycles, sends a stat with a wrong id or a result
ahead of its stat, and sends stray stats and results during a flush. A whole -C ``lh_out``
takes random descriptors with contiguous sequence numbers, a third of them overflows, and
sends them to a sink that is ready in 80% of cycles and now and then stalls for up to 100
cycles. Its FIFO (Width 34, Depth 8) gets the FIFO properties bound in as well.
``make formal`` took 10 minutes 3 seconds on the shared 8-core machine at a load average of
20 to 35 (11 minutes 59 seconds in an earlier run at about 55), most of it the dispatcher
(7 minutes) and queue (4 minutes) proofs. The record proofs and their faults took about 3
minutes of run time, shared between the two slots.

.. list-table::
   :header-rows: 1
   :widths: 14 18 36 14 8 20

   * - Proof
     - Module and size
     - Properties
     - Engine
     - Depth
     - Fault caught
   * - ``fifo_depth4``
     - ``lh_fifo``, Width 4, Depth 4
     - The count equals the words held. ``in_ready_o`` is low exactly when Depth words are
       held and ``out_valid_o`` exactly when none are. A word equal to a free constant, picked
       at any push, stays held and leaves exactly after the words pushed before it, with its
       value.
     - abc pdr
     - unbounded
     - storage written at the read pointer
   * - ``fifo_depth3``
     - ``lh_fifo``, Width 4, Depth 3
     - As above, with a pointer wrap that is not a power of two.
     - abc pdr
     - unbounded
     - count decremented on a pop with a push
   * - ``arb_wait8``
     - ``lh_cstore_arb``, MaxWait 8
     - At most one grant, only to a requester, and one whenever any requests. The grant goes
       to the lowest requesting index, except for the scrubber once it has waited
       MaxWait - 1 cycles, and then it must get it.
     - abc pdr
     - unbounded
     - starvation decoded one count late
   * - ``arb_wait4096``
     - ``lh_cstore_arb``, MaxWait 4,096 as shipped
     - As above. Two helper assertions tie the arbiter's wait count to the harness's, so the
       proof is by induction.
     - smtbmc yices
     - unbounded
     - priority loop reversed
   * - ``sched_queue``
     - ``lh_sched_queue``, all 16 entries
     - No record is handed over without an arrival owed one, and SEQ counts the records from
       0. A followed arrival stays owed until its record, which is exactly the next one after
       the records owed before it. It carries the type, T, TS and RUN_INDEX of the
       specification: an event or late record with the arrival's own T and TS for an
       admission, a refused record with the run's first T and the position in the run for a
       refusal.
     - smtbmc bitwuzla
     - 13 cycles
     - a refusal joining the head's run no longer keeps the head
   * - ``sched_pass``
     - ``lh_sched_pass``, 4 pass ids
     - An offered pass never carries an id in flight (taken by the ring, no result or expiry
       yet). A re-run owed after a failed result or an expiry is never offered on an id that
       has carried another pass since.
     - smtbmc bitwuzla
     - 20 cycles
     - a failed first run frees its id, and (``sched_pass_expiry``) a first run failed by an
       expiry frees its id
   * - ``out_fmt``
     - ``lh_out_fmt``, -C, records of 54 and 7 words as shipped
     - A word is pushed only for a taken descriptor whose record is not finished, and a
       descriptor is taken only when no record is owed or in the cycle the owed record's last
       word is pushed. Word 1 is the descriptor's SEQ. Every other word before the CRC is the
       field of the record tables, with unused bits zero. The last-word flag is set on word
       LEN - 1 alone, and the overflow kind travels with every word. While a record is owed,
       ``idle_o`` is low and a word is offered in every cycle, so the record is pushed within
       LEN ready cycles. Helper assertions tie the formatter's state, word counter, first-word
       flag, kind and body queue to the harness, so the proof is by induction (depth 5).
     - smtbmc yices
     - unbounded
     - CLASS taken from the flags (caught by the body queue helper)
   * - ``out_fmt_seq``
     - ``lh_out_fmt``, as above
     - As above, without the helpers.
     - abc bmc3
     - 12 cycles
     - SEQ word taken from T, and (``out_fmt_class``) CLASS taken from the flags,
       (``out_fmt_take``) a descriptor taken at a CRC word the FIFO refuses,
       (``out_fmt_len``) overflow records one word short, (``out_fmt_kind``) the kind follows
       the descriptor port, (``out_fmt_idle``) idle while the CRC word waits,
       (``out_fmt_stall``) the CRC word never offered
   * - ``wdog_flush``
     - ``lh_sched_watchdog``
     - After an expiry in cycle ``e``, ``flush_o`` is high in cycles ``e + 1`` to ``e + 16``
       and low after, the scheduler's own flush is high in cycles ``e + 1`` to ``e + 17``,
       and ``wdog_o`` is high in cycle ``e + 1`` alone.
     - abc pdr
     - unbounded
     - flush one cycle short, and (``wdog_flush_end``) the scheduler's flush ending with
       ``flush_o``
   * - ``wdog_empty``
     - ``lh_sched_watchdog``
     - After the flush and before the next take, no stat or result is accepted, and every
       one that arrives is an expiry. The order holds no pass from before the expiry.
     - abc pdr
     - unbounded
     - order pointers kept at an expiry
   * - ``wdog_stall``
     - ``lh_sched_watchdog``, WdCycles 8,192 as shipped
     - With a pass in flight or offered, the cycles without a take, accepted stat or accepted
       result are counted, and cleared otherwise. When the count reaches 8,192 the watchdog
       expires, and an expiry in a cycle without a stat or result comes only then. Two helper
       assertions tie the watchdog's count and pointers to the harness's, so the proof is by
       induction (depth 8).
     - smtbmc yices
     - unbounded
     - an offer with nothing in flight is not watched
   * - ``wdog_quiet``
     - ``lh_sched_watchdog``
     - During the scheduler's flush (``e + 1`` to ``e + 17``) nothing expires, no stat or
       result is accepted and the stall count is zero.
     - abc pdr
     - unbounded
     - a stat during a flush is an order expiry
   * - ``out_axis``
     - ``lh_out_axis``
     - ``m_axis_tvalid_o`` is high exactly while a word taken from the FIFO is held, a word is
       taken only when the stage is empty or its word leaves, and the sink sees the held word
       and TLAST. ``in_ready_o`` is high exactly when the stage is empty or the sink is ready.
       A stalled word keeps its data and TLAST. ``event_sent_o`` and ``overflow_sent_o`` pulse
       exactly when the sink takes the last word of an event or overflow record.
     - abc pdr
     - unbounded
     - valid set without a word, and (``out_axis_ready``) ready only when empty,
       (``out_axis_sent``) an overflow record counted as an event, (``out_axis_hold``) the
       stage reloads while stalled

We also bound the FIFO, queue and dispatcher property modules into ``unit-sched`` once, by
hand, to check the port assumptions against the real neighbours. Both variants ran to the end
with no assertion or assumption failing and ``check.py`` passed. That run is not part of
``make formal``, because ``unit-sched`` alone takes about 5 minutes. It was made before the
watchdog was added and has not been repeated, and the watchdog's property module was never
bound there.

The requester index of ``lh_cstore_arb`` is its rank. ``req_e`` in ``lh_cstore`` numbers the
requesters as the Shared resources table of the specification orders them (filter reads,
classifier reads, APB word writes, commit read-back, scrubber), so the arbiter proofs cover
that priority and the 4,096-cycle scrubber slot. The proofs do not cover the mapping itself,
which ``unit-cstore`` checks.

The scheduler proofs read only ports and constrain them as the neighbouring modules drive
them:

* The admission bit of an arrival is the decision of the cycle before, every decision is
  followed by an arrival, and a decision is made only while ``queue_free_o`` is high. The
  queue's ``now_i``, probe, slot results, ``overrun_i`` and ``rec_ready_i`` are free in every
  cycle.
* ``hold_done_i`` follows ``hold_req_o`` by one cycle, and ``start_i`` comes only while
  ``idle_o`` is high, with a T that no pass in flight or owed re-run has. Every pass taken by
  the ring gets one stat and then one result unless an expiry comes first.
* The dispatcher's ``expire_i`` and ``flush_i`` are free, except that no expiry, stat or
  result comes during a flush. A free flush covers the 16 cycles of the watchdog and every
  other length.
* The watchdog's stats, results, their ids and ``rerun_fail_i`` are free in every cycle. A
  take is an offer taken, nothing is offered during a flush, and at most four passes are in
  flight.

The record proofs also read only ports, apart from the formatter's helpers:

* A valid descriptor has TYPE 1 or 2, as the scheduler's queue forms it. Every other
  descriptor and channel field, ``rec_valid_i``, ``word_ready_i``, ``m_axis_tready_i`` and
  the FIFO side of the output stage are free in every cycle, and so is the reset after its
  first cycle.
* The formatter's CRC adder (``u_crc``) is a cut point, so the CRC word is free in the proof
  and no property reads it. The raw ports of -R are free and unused in -C.

We derive contiguous SEQ at the stream from three proofs. ``sched_queue`` shows that the queue
hands over SEQ 0, 1, 2 and so on. ``out_fmt`` shows that every descriptor taken gives exactly
one record with its own SEQ, in the order taken. The FIFO and output stage proofs show that
words leave in order, once, with TLAST.

Limits of what was run:

* 13 cycles cannot fill the 16 queue entries, so a full queue and refusal runs behind it are
  covered only by ``unit-sched`` and ``tb_formal``. The queue depth is a package constant, so
  no smaller queue can be proved. Each further cycle of depth costs about 1.6 times the one
  before, and depth 14 alone took about 3 minutes.
* The queue harness counts in 8 bits, which cannot wrap within the proof's depth.
  ``tb_formal`` asserts that they do not wrap.
* WdCycles is a package constant, so the stall proof runs at 8,192 and needs its helper
  assertions, the only properties that read state inside a module (``count_q``, ``wr_q`` and
  ``res_rd_q``). A fault that delays or advances the expiry needs more than 8,192 cycles from
  reset to show, which no proof here reaches. The stall proof therefore catches its fault
  through a helper, and ``tb_formal`` through ``WdogStallBound``.
* The record length is a package constant, so no shorter record can be proved. Event
  records of 54 words are covered by the induction proof only. The base case of its depth 5
  reaches the first word of the first record, and the trace found for its fault breaks the
  body queue helper. The other formatter faults run on the 12-cycle proof, which reaches the
  CRC word of an overflow record. Without the helpers each cycle of depth costs about twice
  the one before, and with them several times more.
* The CRC word is not proved. ``unit-out`` checks every CRC with ``zlib.crc32``.
* ``lh_out`` itself, which joins the formatter, a Depth 8 FIFO and the output stage, is not
  proved. An end-to-end bounded proof of ``lh_out`` reached only about 16 cycles in two
  minutes, short of one event record, with each cycle costing about twice the one before. The FIFO is proved at Depth 3 and 4, and the Depth 8 instance runs only in
  ``tb_formal``. The raw readout of -R is not proved.
* The dispatcher's deliberate fault (``sched_pass``) fails ``PassIdNotInFlight``, so the rule
  that a pass id is never reused while in flight has its own fault.
* ``tb_formal`` was also run by hand on copies with each of the first four watchdog faults. Each
  failed on its own property (``WdogFlushLength``, ``WdogEmptyAfterFlush``,
  ``WdogStallBound``, ``WdogQuietInFlush``), among others that the same fault breaks. These
  runs are not part of ``make formal``.

Coverage
--------

``make coverage`` merges the Verilator line, branch and user coverage of every unit
testbench and of a short set of top-level tests, and prints line and branch figures per unit
over the RTL that ships in ``rtl/lh_psd_c.f`` and ``rtl/lh_psd_r.f``. A source line counts as
covered when a line or branch point on it was hit, and every arm of an ``if`` or ``case``
counts as one branch. A point is the same statement wherever it is instantiated, so a branch
taken in a unit testbench and missed at the top level is covered. The target is 90% of lines
and of branches for every row and for the total. A row under it, an exclusion without a
reason or without a matching point, a run without data and a cover point that was not hit
each fail the target, unless the point is listed in ``dv/tests/known_issues.txt`` as
``cover:NAME`` with its reason. The annotated sources are left in ``coverage/annotated`` of
the build folder.

Every unit target builds with ``--coverage-line --coverage-user`` and keeps its data as
``coverage.dat`` in its build folder only when the whole target passed, so ``make test``
leaves the unit data behind and ``make coverage`` reuses it. A run whose data is missing or
older than any file below ``rtl/`` or ``dv/coverage`` is run again by ``make coverage``
itself, with the job count of its ``make -j``.

The counters slow the top-level simulation too much to keep them in ``make test``. We ran
``smoke`` with the same seed on both builds at the same time: 104 s of CPU time without the
counters and 169 s with them (62% more). ``make test-top`` therefore runs without them, and
``make coverage`` runs the tests below on a build of its own in ``top_cov`` of the build
folder, where ``run_top.py`` adds the counters and the cover points of
``dv/coverage/lh_top_cover.sv`` when ``LH_COVERAGE`` is set.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Why it is in the coverage set
   * - ``registers``, ``registers_r``
     - Every register of each variant, the error responses and the event of an unloaded store
   * - ``irq_status_bit1``
     - Refused triggers, overflow records, pile-up and the interrupt
   * - ``dr12_first_cycle``
     - An ADC beat and an APB access in the first cycle after reset
   * - ``reset_in_flight``
     - A reset with events queued
   * - ``saturated``
     - A saturated channel that still has a pass
   * - ``reset_raw_record_r``
     - Raw windows of -R on a stalling sink, and a reset that cuts a record
   * - ``reload``
     - A coefficient load during a run, whose CS_WDATA_HI writes wait for the store

The upset build is left out of coverage. It reaches the registers through VPI and leaves out
the design's assertions and cover properties, and its tests are scored by the pass log. The
retried, check failed and overrun flags and the watchdog's expiries at the top level are
therefore shown by those tests and by ``unit-sched``, not by a cover point.

Cover points
~~~~~~~~~~~~

The cover points below are the ones this plan asks for. ``make coverage`` prints every one
with its count, and one that was not hit fails the target. The top-level points sit in a bind
file and read only the ports of ``lh_top``, apart from the queue state of ``lh_sched``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Cover point
     - Hit when
   * - ``CoverRefusedTrigger``
     - an overflow record with REASON 1 starts
   * - ``CoverPileupEvent``
     - an event record with the pile-up flag starts
   * - ``CoverRawWindows``
     - an event record of 12,343 words with EVENT_FLAGS bit 1 starts (-R)
   * - ``CoverWindowAcrossWrap``
     - a 54-word event record has a window that spans the ring wrap, ``(T - 512) mod 4096``
       above 2,048
   * - ``CoverNoCoefficients``
     - a channel carries flag 0
   * - ``CoverSaturatedPass``
     - a channel carries flag 5 without flag 0
   * - ``CoverStreamStall``
     - the sink holds a word after the first of a record
   * - ``CoverLastWordStall``
     - the sink holds the last word of a record
   * - ``CoverResetCutsRecord``
     - ``rst_ni`` falls while a record is partly sent
   * - ``CoverResetWithJobs``
     - ``rst_ni`` falls while the scheduler's event queue is not empty
   * - ``CoverApbError``
     - an access completes with PSLVERR
   * - ``CoverApbWaitState``
     - ``pready_o`` is low in the second cycle of an access phase, outside the end of reset
   * - ``CoverApbFirstCycle``
     - an access phase starts in the first cycle after the end of reset
   * - ``CoverAdcFirstCycle``
     - an ADC beat comes in the first cycle after the end of reset
   * - ``CoverInterrupt``
     - ``irq_o`` rises

The units carry cover properties of their own, written with ``LH_COVER`` next to the logic
they watch. They count as cover points of this plan as well:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - Cover properties
   * - ``front``
     - ``CoverWindowFail``, ``CoverLaterFiring``, ``CoverOpenAndClose``
   * - ``ring``
     - ``ScrubCancel``, ``ScrubFixHeld``, ``BankWriteHoldsRead``, ``BankReadHoldsFix``,
       ``BankFixHoldsLateRead``, ``RingLogTwoReports``, ``RingLogFullReport``,
       ``RingLogSplit``, ``RawAheadFull``, ``RawReadHeld``, ``RawLastHeld``, ``PackFillTwo``,
       ``WinStallBeforeFirst``, ``WinStatCopyMismatch``
   * - ``sched``
     - ``WdogOrderExpiry``, ``WdogProgressExpiry``, ``WdogResultAheadOfStat``,
       ``WdogSecondFailure``, ``WdogCountClearedIdle``, ``WdogExpiryWithOffer``,
       ``PassRetryBetweenPasses``, ``PassRetryWhileIdle``, ``PassRetriesWaiting``,
       ``PassRetryCancelled``, ``PassCutBeforeHold``, ``PassOfferWithdrawn``,
       ``PassRetryCut``, ``PassExpiryRetry``, ``PassExpiryFinal``, ``PassExpiryTwoIds``,
       ``PassExpiryOverrun``, ``PassParkedBehindRetry``, ``PassRetryWithdrawn``,
       ``PassSecondFailure``
   * - ``fft``, ``energy``
     - ``ReorderWait``, ``NormSaturates``, ``ForwardFail``, ``InverseFail``, ``LinearFail``
   * - ``cstore``, ``bch``
     - ``HoldUsed``, ``DecClean``, ``DecSingle``, ``DecDouble``, ``DecUncorrectable``
   * - ``class``
     - ``ClassRefused``, ``ClassDisabled``, ``ClassFaultInRun``, ``ClassExpiredInRun``,
       ``ClassReturnDropped``, ``ClassOverflowAfterEvent``

The double error read in the cycle of its scrub write-back has no cover point. ``unit-cstore``
places that read in the exact cycle and checks it.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.tsv`` lists every excluded line with its reason. There are three
groups:

* the arms of the twiddle-table functions in ``lh_cos_pkg``, which all end in ``return``.
  Verilator places the counter of such an arm after the return, so it never counts, while
  the lines before the ``case`` run millions of times in ``unit-fft``;
* the clear branch of ``lh_fifo``, because every instance ties ``clear_i`` low;
* the bit-flip and peek access of ``lh_ram_2p_model``, which only the top-level tests with
  store flips use and which is not synthesized.

Results
~~~~~~~

The cost of the counters was measured on ``smoke`` (seed 18405800), running the two ``tb_top``
builds of ``run_top.py`` by hand at the same time on a shared machine: 103.7 s of CPU time
without the counters and 168.6 s with them. An earlier pair, run one after the other, gave
97 s and 164 s.

``make -j 2 coverage`` merged the ten unit targets and seven top-level tests, all of which
passed, and every row met the target. 67 of the 68 cover points were hit, and
``CoverApbWaitState`` (a CS_WDATA_HI write that waits for the store) was not. The ``reload``
test hits it 8,671 times and joined the set. The table below is from that first run. The CI
run of ``make coverage`` on the present RTL and exclusions, with ``reload`` in the set, gave
4,906 of 4,939 lines (99.3%) and 1,399 of 1,410 branches (99.2%), with ``class`` at 345 of 354
lines (97.5%) and 136 of 138 branches, and 68 of 68 cover points hit. The clear branch of
``lh_fifo`` is hit in the ring, filter, transform and classifier unit tests.

.. list-table::
   :header-rows: 1
   :widths: 16 22 12 22 12

   * - Row
     - Lines
     - %
     - Branches
     - %
   * - ``front``
     - 272 of 272
     - 100.0
     - 99 of 100
     - 99.0
   * - ``ring``
     - 557 of 557
     - 100.0
     - 198 of 198
     - 100.0
   * - ``sched``
     - 833 of 836
     - 99.6
     - 261 of 262
     - 99.6
   * - ``fft``
     - 562 of 562
     - 100.0
     - 101 of 102
     - 99.0
   * - ``energy``
     - 858 of 858
     - 100.0
     - 126 of 126
     - 100.0
   * - ``of``
     - 837 of 840
     - 99.6
     - 219 of 224
     - 97.8
   * - ``cstore``
     - 317 of 317
     - 100.0
     - 102 of 102
     - 100.0
   * - ``bch``
     - 46 of 46
     - 100.0
     - 14 of 14
     - 100.0
   * - ``class``
     - 373 of 379
     - 98.4
     - 140 of 142
     - 98.6
   * - ``out``
     - 348 of 364
     - 95.6
     - 112 of 112
     - 100.0
   * - ``rtl/prim``, ``rtl/pkg``
     - 90 of 92
     - 97.8
     - 31 of 32
     - 96.9
   * - all of ``rtl/``
     - 5,093 of 5,123
     - 99.4
     - 1,403 of 1,414
     - 99.2

``rtl/top`` holds only instances and assignments, which carry no Verilator point. On a machine
loaded far beyond its cores the unit runs took about 70 minutes one at a time, and the seven
top-level tests 33 minutes on one job after two 53-minute builds. In CI the coverage builds
took 4 to 6 minutes and the coverage set a few minutes more after ``make test``.

The earlier unit-only figures counted the line blocks of ``verilator_coverage --write-info``
as branches and kept each instance's copy of a point apart. The report now reads the merged
data itself and counts only the arms of an ``if`` or ``case``, so its branch totals are
smaller and not comparable with those figures.
