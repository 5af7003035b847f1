Linhares-PSD microarchitecture
==============================

The block is eight units around one shared FFT pipeline. ``lh_front`` takes the ADC bus and
finds events, ``lh_ring`` keeps the samples and streams windows, ``lh_sched`` admits events and
issues one pass per channel, ``lh_fft`` and ``lh_of`` run the optimal filter, ``lh_cstore``
holds the coefficients, and ``lh_out`` owns the registers and the record output. ``lh_class``
joins between ``lh_sched`` and ``lh_out`` in -C. Types and widths are in ``lh_pkg``; the
arithmetic every unit implements is in the interface specification. This note fixes what
passes between the units.

.. code-block:: text

   ADC ─► lh_front ──smp──► lh_ring ──win──► lh_fft ──xbin──► lh_of ◄── lh_cstore
            │ evt, mark      ▲ pass   │ stat    ▲  ◄──ybin───┘ │ res      ▲ hold, cmd, wr
            ▼                │        ▼         └──ysmp──────► │          │
          lh_sched ──────────┴── pass ─────────────────────────┘          │
            │ rec                                                         │
            ▼                                                             │
          lh_out ── APB registers, record formatter, AXI4-Stream ─────────┘

Conventions
-----------

Every interface below is synchronous to ``clk_i``. ``valid`` and ``ready`` follow the
AXI4-Stream rule: data is transferred in a cycle where both are high, and a valid payload stays
stable until it is taken. An interface listed without ``ready`` must be accepted in every cycle
its ``valid`` is high. Pulse outputs are high for one cycle per occurrence.

Front
-----

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Rule
   * - ``smp_valid_o``, ``smp_o``
     - One pulse per accepted ADC beat, one cycle after the beat, with its ``sidx``.
   * - ``now_o``
     - ``sidx`` of the current period. Changes in the cycle ``period_start_o`` is high.
   * - ``period_start_o``
     - Pulse in the cycle after a channel-0 beat is accepted, when ``now_o`` takes its new value.
   * - ``evt_valid_o``, ``evt_o``
     - One pulse per event, in the period the window closes.
   * - ``mark_valid_o``, ``mark_o``
     - One pulse per pulse mark. Never in the same cycle as ``evt_valid_o``.
   * - ``armed_o``
     - Block 64 has been reached since reset.
   * - ``bus_err_o``
     - Number of bus errors to count in this cycle.

Ring
----

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Rule
   * - ``pass_valid_i/ready_o``, ``pass_i``
     - A pass command. The ring takes it once it can start the baseline pre-read, and may hold
       one command pre-reading while another streams. The scheduler withdraws a command that the ring has not
       taken once its window is within ``PASS`` of the read deadline.
   * - ``win_valid_o/ready_i``, ``win_o``
     - The window of a pass as 1,024 beats, ``x_even = x[2m]`` and ``x_odd = x[2m+1]``, with
       ``last`` on beat 1023. Once the first beat is taken the ring keeps ``win_valid_o`` high
       until ``last`` is taken; ``lh_fft`` keeps ``win_ready_i`` high over a frame once it
       has taken its first beat. Frames leave in the order the passes were accepted.
   * - ``stat_valid_o``, ``stat_o``
     - One pulse per pass after its last window word is read, with the baseline and the
       saturation and double-error findings of the pre-read and window words.
   * - ``lock_valid_i``, ``lock_sidx_i``
     - First sample of the oldest window not yet finished. A ring write of sample ``s`` with
       ``s - lock_sidx >= 4096`` raises ``overrun_o`` once per write while the lock holds.
   * - ``cor_o``, ``unc_o``
     - Single errors corrected and double errors seen, one pulse each.
   * - ``log_valid_o``, ``log_o``, ``log_pop_i``, ``log_count_o``, ``log_lost_o``
     - The head of the ring error log, its pop from a read of RING_ERRLOG_DATA, and the counts
       shown in RING_ERRLOG_STATUS.
   * - ``raw_req_valid_i/ready_o``, ``raw_req_t_i`` (-R)
     - The readout of one selected record, by its ``T``, from ``lh_out``. The ring takes it
       when the raw reader is idle.
   * - ``raw_valid_o/ready_i``, ``raw_o``, ``raw_trailer_o`` (-R)
     - 12,288 raw words, channels 0 to 11, ``last`` on the final one, with the trailer bits
       valid beside it. At most 16 ring words are read ahead of the words ``lh_out`` has taken.

Transform and filter
--------------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Rule
   * - ``xbin_valid_o/ready_i``, ``xbin_o``
     - The 1,025 split outputs of a forward frame in pair order, ``last`` on bin 512, with the
       frame exponent ``E_X`` on every beat. ``lh_of`` may hold ``ready`` low for any number
       of cycles. A long hold only delays the next forward frame, which waits for a free
       reorder buffer.
   * - ``ybin_valid_i/ready_o``, ``ybin_o``
     - The 1,025 pipeline products ``Yp`` in the same order, ``last`` on bin 512.
   * - ``ysmp_valid_o``, ``ysmp_o``
     - The 1,024 inverse outputs of a pass in pipeline order, no backpressure. ``idx`` is
       ``m``; ``y_even`` and ``y_odd`` are the mantissas of ``yhat[2m]`` and ``yhat[2m+1]``,
       ``exp`` their exponent. ``last`` on the final output of the frame.
   * - ``pass_valid_i``, ``pass_i`` (lh_of)
     - Every pass command the ring accepts, so the filter knows the channel of a pass id.
   * - ``cs_req_o``, ``cs_addr_o``, ``cs_gnt_i``
     - A store read is requested with a stable address until granted, or until a flush
       withdraws it.
   * - ``cs_rvalid_i``, ``cs_rdata_i``, ``cs_rerr_i``, ``cs_rtag_i``
     - Read data returns exactly ``CsRdLatency`` cycles after its grant, in grant order.
       ``cs_rerr_i`` marks an uncorrectable word. ``cs_rtag_i`` carries the set and word that
       the store read and the parity of the corrected payload.
   * - ``flush_i`` (lh_of)
     - High for ``FlushCycles`` cycles. The filter registers it once, and in the following
       ``FlushCycles`` cycles it drops everything in flight, ignores its inputs, holds its
       outputs low and returns to its state after reset.
   * - ``chk_valid_o``, ``chk_o`` (lh_fft) to ``fchk_valid_i``, ``fchk_i`` (lh_of)
     - The energy and forward linear verdicts of a pass, in pass order, at most 40 cycles
       after its last inverse output. The filter holds the pass's result until it arrives.
   * - ``res_valid_o``, ``res_o``
     - One result per pass, by pass id, after the refinement and chi-square, straight from a
       register. ``check_fail`` is the OR of every datapath check of the pass.

The pass id travels with every beat. A pass id is reused only after its result is out.

Coefficient store
-----------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Rule
   * - ``hold_req_i``, ``hold_set_i``
     - Test-and-hold request, one cycle. ``hold_done_o`` pulses in the next cycle with
       ``hold_ok_o`` high if the set was valid, not loading and is now held.
   * - ``release_i``, ``release_set_i``
     - Releases a hold.
   * - ``cls_hold_req_i``, ``cls_hold_done_o``, ``cls_hold_ok_o``, ``cls_release_i``
     - The classifier's test-and-hold of set 12, with the same rules as the scheduler's port.
       A begin of set 12 waits until both holders have released it.
   * - ``cmd_valid_i``, ``cmd_i``
     - Begin or commit from the register file, already checked for legality against
       ``status_o``.
   * - ``wr_valid_i/ready_o``, ``wr_i``
     - Word write into the loading set at ``word``. ``ready`` low holds the APB transfer.
   * - ``status_o``
     - Registered set state and load state, as shown in CS_STATUS and the set registers.
   * - ``load_done_o``, ``load_fail_o``
     - Commit outcome pulses.

Scheduler and output
--------------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Rule
   * - ``rec_valid_o/ready_i``, ``rec_hdr_o``, ``rec_ch_o``
     - One record descriptor per trigger in sequence order, from flops, with one idle cycle
       between descriptors. An overflow run is expanded into one descriptor per refused
       trigger. The formatter takes a descriptor when it can start the record.
   * - ``seq_next_o``, ``queue_empty_o``, ``event_cycles_o``
     - Status for the register file.
   * - ``retry_o``, ``check_fail_o``
     - One pulse per re-run taken by the ring and per failed result, for CNT_RETRY and
       CNT_CHECK_FAIL.
   * - ``tmr_err_o`` (lh_sched, lh_cstore)
     - High in every cycle in which a voted copy of the unit differs, for CNT_TMR.
   * - ``flush_o`` (lh_sched) to ``flush_i`` (lh_ring, lh_fft, lh_of)
     - High for ``FlushCycles`` cycles from the cycle after a watchdog expiry, driven by a
       flop. Each unit registers it once before use, so the units flush one cycle later. No
       pass is offered while it is high nor in the cycle after it falls.
   * - ``wdog_o`` (lh_sched) to ``wdog_i`` (lh_out)
     - One pulse per expiry, in the first cycle of the flush.
   * - ``cls_enable_o`` (lh_out) to ``enable_i`` (lh_class)
     - CLASS_CTRL.ENABLE.
   * - ``lh_class`` between ``lh_sched`` and ``lh_out`` (-C)
     - Takes each descriptor, fills CLASS of an event record and passes it on unchanged
       otherwise. The scheduler holds a descriptor stable until it is taken. In -R the
       descriptors go to ``lh_out`` directly.

Pass timing
-----------

The forward frame of channel ``c+1`` overlaps the product and inverse of channel ``c``. The
pipeline gives an inverse frame priority at its input, and a forward frame starts only when
1,024 free input cycles are ahead of it. The admission charges of the specification
(``FIRST_PASS`` 60 and ``PASS`` 20 sample periods, and ``RETRY`` 120 for a re-run) must hold
for the worst case of this schedule, and ``lh_sched`` asserts it.
