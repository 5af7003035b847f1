lh_sched scheduler
==================

``lh_sched`` numbers every trigger, decides admission, keeps the event queue, issues one pass
per enabled channel and hands record descriptors to ``lh_out`` in sequence order. The arrival
pipeline sits in ``lh_sched_admit``, the 16 entries with their runs, pile-up compares, start
pointer, lock and descriptor output in ``lh_sched_queue``, and the dispatcher with its retries,
the four pass ids and two result slots in ``lh_sched_pass``, and the datapath watchdog in
``lh_sched_watchdog``. The parameter ``Variant`` adds the readout register ``R`` of -R to the
admission and nothing else.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Description
   * - ``rec_valid_o``, ``rec_hdr_o``, ``rec_ch_o``
     - out
     - Descriptor of the head record, straight from the output register.
   * - ``flush_o``
     - out
     - High for ``FLUSH`` (16) cycles from the cycle after a watchdog expiry, straight from a
       register. The ring's pass readers, ``lh_fft`` and ``lh_of`` register it once more and
       are cleared one cycle later.
   * - ``wdog_o``
     - out
     - One-cycle pulse in the first cycle of a flush, for CNT_WATCHDOG and IRQ_STATUS bit 4.
   * - ``tmr_err_o``
     - out
     - High in every cycle in which a copy of a voted register differs from the other two.

Normal operation
----------------

We register every event with its charge ``C``, ``T + 1537``, ``T + 1537 + C`` and the latest
start that still meets the deadline with the re-run reserve ``RETRY``. In the next cycle all
compares against ``B`` and against both candidates of the raised value, with and without the
charge of the decision before, run in parallel and multiplexers pick the outcome, so the
admission path is one subtract deep and the decision before only drives selects. The decision is registered once more
before it reaches the queue, because its write enables fan out to every field of all 16
entries. In the cycle after the decision an admitted event takes the tail entry, and a refused
one joins the run of the last entry, or takes a run-only entry when the queue is empty. Queue
space is judged on the entries in use plus the one still on its way, from a flag registered
out of the count and the decision of the cycle before. A mark or trigger is compared with that
arrival as well as with the entries, so pile-up flags and runs come out as with a single
stage.

Starts are tried once per period. The compares against ``now`` are registered in the cycle
``period_start_i`` is high and the event at the start pointer starts in the following cycle if
the dispatcher is idle and a result slot is free. A late event needs no slot. The dispatcher
then sends ``hold_req_o`` for the lowest remaining channel, offers the pass once
``hold_ok_i`` is seen, and moves on when the ring takes it.

A descriptor is loaded into the output register once every enabled channel is final, and
frees its result slot when it is taken. The queue state moves on only at the output handshake,
and the next descriptor is loaded in the cycle after, so one idle cycle follows every record.
The wide fields of the head are selected with one-hot copies of the head pointer (see Timing
structure). Channels of an event may turn final in any order,
because of retries, but descriptors still leave in sequence order. While both slots wait on
the output no event starts, and waiting events turn late. An event record is also loaded only
once ``now`` of the cycle before has reached ``T + 1672``, because a mark can arrive
``8 * 15 + 16`` periods after its firing, later than a short event finishes. A mark compared in
the load cycle still sets the pile-up flag of the loaded record.

Watchdog
--------

The watchdog keeps the ids of the passes the ring has taken in a four-entry FIFO, in take
order, with one read pointer for the oldest pass still waiting for its stat and one for the
oldest still waiting for its result. A stat is accepted only if its id equals the entry at the
stat pointer. A result is accepted only if its id equals the entry at the result pointer and
the stat pointer has already moved past that entry, so the result pointer never overtakes the
stat pointer. Any other stat or result is an expiry and is dropped before it reaches the slots.
A result whose stat was lost therefore expires instead of leaving the channel with the
baseline and flags of an older run, and a stat that comes after its result is never seen,
because the result has already expired.

A cycle counter runs in every cycle that begins with a pass in the FIFO or has
``pass_valid_o`` high. It is cleared by a take, an accepted stat or result, an expiry and any
cycle with neither a pass in flight nor an offer, so an offer after an idle stretch starts from
zero. The watchdog expires when the counter holds ``WD_CYCLES`` (8,192). Period starts play no
part, so a bus fault that opens a period at every beat cannot shorten the wait.

``lh_sched_pass`` also reports a result that fails a re-run whose channel still waits for it,
from the id table and the result alone. The watchdog turns it into an expiry when the result is
accepted. The result itself is applied as usual, so the channel turns final with "check
failed" and the values of its own run, and only the other passes in flight are cut. A failed
re-run whose channel an overrun has already made final is dropped like its other results and
is not an expiry.

An expiry empties the FIFO and loads the flush counter, and ``flush_o`` is set from the next
cycle on. Every id in flight, including one taken in the expiry cycle, is failed in
``lh_sched_pass`` with the retry rules. A first run turns into a waiting re-run and clears the
baseline, saturated and uncorrectable values its stat may have left. A re-run turns final with
"check failed" and zero values, and a pass of a discarded event is dropped. The holds of finished and dropped passes are given back through the same owed
releases as retries cancelled by an overrun. Several failures can arrive in one cycle, so
``check_fail_o`` pulses once per cycle from a small count of owed pulses.

The units that ``flush_o`` clears register it before they use it, and their flush runs in
cycles ``e + 2`` to ``e + 17``. The scheduler's own flush (``flushing_q`` in the watchdog) is
one cycle longer than ``flush_o`` and covers ``e + 1`` to ``e + 17``, so that no pass is offered
before the units have left theirs. During it ``pass_valid_o`` is held low, the ring's ready is
ignored, stats and results are dropped and the stall count stays at zero. The watchdog cannot
expire in that time. Holds and retry picks go on. After the flush the waiting re-runs are
offered first, lowest pass id first, and the offer withdrawn at the expiry follows:

* A re-run offered and not taken at the expiry returns to the waiting re-runs with a mark
  (``id_behind_q``), and the pick takes a marked re-run only when no unmarked one waits.
* A pass whose offer is pending at the expiry, or whose hold is answered during the flush, is
  parked (``park_q``, voted with the dispatcher state). The dispatcher keeps its state and
  picks waiting re-runs from it as it would when idle, and returns to the parked pass after
  each re-run is taken. The pass is shown in the first cycle after the flush in which no re-run
  waits and none is held, and from then on it stays valid like any other offer.

The read deadline cuts a parked pass in any cycle in which the dispatcher holds it and the
limit fails, as it would withdraw a visible offer. The charge claim is not checked for an event
that was unfinished at an expiry, because the stall before it lies outside the pipeline's worst
case.

Raw readout charge (-R)
-----------------------

In -R every admitted event also books its raw readout in ``R``, after its own finish plus
``RETRY``. The arrival is admitted only if the readout ends before ``T + 3584``, and ``R`` then
takes that end. ``R`` is not raised at period starts, so the scheduler needs nothing from the
record formatter.

The start has three candidates, so every compare of ``finish + RETRY`` against ``R`` and of
the readout end against the deadline is formed from registers in parallel, and the start
decision only selects among them. The admission compare stays one three-input add deep in -R.

In a cycle without an admission, ``R`` is set to ``now`` if it has fallen behind. This changes
no decision, because ``finish + RETRY`` is always later than ``now``. Without it, ``R`` would
fall more than 2^31 periods behind after about 72 minutes without an admission, and the
modulo compares would then place it in the future and refuse every arrival.

Timing structure
----------------

The unit must leave margin for the full block, where its cells spread over a large die. We
keep every select that fans out to many registers in several copies and decode lookups from
registers ahead of the ports that index them.

* Stats and results are registered where they enter ``lh_sched``, ahead of the watchdog's
  order compare and the slot logic. The -R netlist missed 64 MHz by 1.575 ns on 827 endpoints
  from the filter's refined result into the result slots, because one result decodes into
  every cell of both slots. This register adds one cycle to every rule that follows a stat or
  result (see Timing rules) and changes no other port cycle.
* The one-hot head select is held in 29 copies (``g_sel`` in ``lh_sched_queue``). Each copy
  rotates its own bits when the head moves, so synthesis cannot merge the copies, and none of
  them is a voted copy for the upset tests. Fourteen copies each select 16 bits of the head
  fields, two select ``T`` of the entry behind the head for the settle compare, one per channel
  picks the slot, enable and overrun state for that channel's result, and one gives the head
  to the lock when no entry is unfinished. An assertion checks that every copy equals
  ``head_sel_q``. A registered head entry, loaded when the head moves, would replace them only
  if it also took every write that lands on the head while it waits (pile-up marks, run joins,
  the start with its slot, an overrun before the start). We have not built that, so the copies
  stay. A single select would drive about 450 multiplexer inputs from each of its 16 bits.
* The lock search runs on one-hot vectors from the head, and every entry stores ``T - 512`` at
  arrival, so the lock register follows the pick without an adder.
* The slot cell, open state and flags of each pass id are decoded from the id table. The ids
  of ``res_i`` and ``stat_i`` only pick among them, and a result writes only the fields it
  replaces, so no slot is read on the way in.
* A channel cut by an overrun or a read deadline turns final at once and is cleared to the
  overrun flag in the next cycle, while the slot output already shows the flag. The stop from
  the ring then loads one flag per channel. Updates to a cell in the cycle of its cut still
  take place, because the cut clears the whole cell, so the stop stays off the field enables.
* The results of a free slot are cleared for every start the queue tries (``slot_clear_o``),
  before the overrun that can still cancel that start is known. A free slot is never read, so
  a clear without a start changes no record. The clear loads every cell of the slot and would
  otherwise wait for ``overrun_i``.
* The read deadline is compared for the started event, the held event, every pass id and
  the held re-run in parallel. The start and the retry pick, which depend on ``overrun_i``,
  only select one of the results.
* The arrival sequence counter and its successor (``u_seq_plus``) are loaded from the
  registered arrival, and ``seq_next_o`` shows the successor in the cycle after an arrival,
  as before. A counter enabled by ``evt_valid_i`` missed the 7.5 ns input budget by 2.1 ns,
  because synthesis put the enable at the start of the carry chain. The record sequence
  counter is built the same way from the registered handshake (``u_out_sent``), and a record
  loaded in the cycle after a handshake takes the successor.
* ``T + StartLag + C`` is added in the decision stage from the registered charge, next to
  ``B + C``, so that ``ch_en_i`` does not pass through the charge and a 32-bit add before its
  register.
* Queue window compares take the probe valid from its own register in the admission stage.

Apart from the input register of stats and results, none of this changes a port cycle.

Voted copies
------------

A single upset of a sequence counter, a queue pointer or the dispatcher could lose or repeat
records, so these registers are triple-voted. Each group is one ``lh_tmr_reg`` whose three
``lh_tmr_copy`` instances load the next value computed from the voted one in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 24 46

   * - Instance
     - Module
     - Registers
   * - ``u_admit.u_seq``
     - ``lh_sched_admit``
     - arrival sequence counter
   * - ``u_admit.u_seq_plus``
     - ``lh_sched_admit``
     - successor of the arrival sequence counter (``seq_q + 1``)
   * - ``u_queue.u_out_seq``
     - ``lh_sched_queue``
     - record sequence counter
   * - ``u_queue.u_out_seq_plus``
     - ``lh_sched_queue``
     - successor of the record sequence counter (``out_seq_q + 1``)
   * - ``u_queue.u_out_sent``
     - ``lh_sched_queue``
     - record handshake of the previous cycle, which loads both counters
   * - ``u_queue.u_ptr``
     - ``lh_sched_queue``
     - ``head_q``, ``tail_q``, ``open_q`` (start pointer), ``count_q``, ``open_count_q``,
       ``out_event_done_q`` and ``out_run_q`` (position in the head's records)
   * - ``u_pass.u_disp``
     - ``lh_sched_pass``
     - dispatcher state ``state_q``, its channel mask ``mask_q`` and ``park_q``

``tmr_err_o`` is the OR of their mismatch outputs, without a register, and ``lh_out`` counts it
in CNT_TMR. The one-hot head select copies, the pass id table, the result slots and the
watchdog's own FIFO and counters are not voted, and a single upset there can still cost or
corrupt a record.

Retries
-------

A result whose check failed, either ``res_i.check_fail`` or ``check_fail`` in the ring stat of
the same run, is not final on the first run of a pass. The pass keeps its id and its set hold,
the channel gets the "retried" flag, and the re-run waits for the dispatcher. The dispatcher
offers a waiting re-run before its next hold request and before the next event start, so a
re-run goes in as the next pass to issue. It may land behind the passes already offered by
its own event or between the passes of the next one. The re-run reuses the id, channel and
``T`` of the first run, and its stat and result replace those of the first run. A second
failure is final with "check failed" and the second run's values.

A re-run is charged ``RETRY`` (120 periods, ``FIRST_PASS + 3 * PASS``). It can be issued only
once the failed result is in, a full pass latency after the first run, and by then the
dispatcher may have issued further passes on the three other pass ids. It therefore adds
``RETRY`` to the work ``W`` of the raise from the failure until its own result, also while the
ring runs it, so that later arrivals see the delay it causes. The dispatcher counts the ids that are
busy with a second run and multiplies by ``RETRY``. ``retry_o`` pulses in the cycle after a
re-run pass is taken, and ``check_fail_o`` in the cycle after every failed result that is not
dropped. ``lh_out`` counts them in CNT_RETRY and CNT_CHECK_FAIL.

An overrun of the event drops a waiting re-run at once, frees its id and gives its hold back,
and the channel carries only the overrun flag. A re-run already offered stays valid until the
ring takes it or the read deadline withdraws it, and its result is dropped like that of any other
pass of the event.

Read deadline
-------------

The ring must not read a window from period ``T + 3584`` on, and it may take a command up to
one frame after the previous one, because the pre-reader hands its baseline over only once the
window reader has issued the last read of the previous pass. With the ring's figures of 141
cycles to the first beat and 1,023 cycles per frame this is about 9 periods at 128 cycles per
period, as long as the filter does not hold the stream. We therefore offer a pass or re-run
only while ``now + PASS < T + 3584`` and withdraw an untaken offer once that fails. The compare
is registered from ``now`` of the cycle before, so ``pass_valid_o`` depends on no input.

A cut works like an overrun that spares the passes already taken. The dispatcher cuts the rest
of the event instead of asking for the next hold, or when it withdraws an offered pass, and it
gives that pass's hold back at once. A picked re-run past the limit is dropped in the cycle it
would be offered, and its hold is given back through the same path as a retry dropped by an
overrun. Every cut channel turns final with only the overrun flag, and its charge leaves ``W``.
Neither ``retry_o`` nor any other output pulses for it.

Timing rules
------------

The testbench reference follows these rules, which the specification leaves open.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Decision
     - Rule
   * - Arrival of stats and results
     - A stat or result counts in the cycle after it is on ``stat_i`` or ``res_i``. Every rule
       below that names the cycle of a stat or result means that cycle.
   * - Raise at a period opened in cycle ``p``
     - ``W`` counts events that arrived before ``p`` and were admitted, minus every pass taken,
       hold refused, late start and overrun up to ``p - 1``. It is applied after arrivals of
       cycle ``p - 1`` and before those of cycle ``p``.
   * - Charge of a resolved channel
     - The first channel resolved (pass taken or hold refused) gives back ``FIRST_PASS``, every
       later one ``PASS``.
   * - Queue space and run joins
     - An arrival in cycle ``a`` sees every entry freed by a descriptor taken up to ``a``, and
       the entry of every earlier arrival. A refusal joins the last entry as it is after the
       descriptors taken up to ``a + 1``, and keeps that entry even if its last descriptor is
       taken in cycle ``a + 2``. The start pointer sees the new entry from ``a + 3``.
   * - Start
     - In cycle ``p + 1``, if the previous event resolved its last channel by ``p``, a slot
       was freed by ``p`` and no retry waits or is offered in ``p + 1``. The late check uses
       ``now`` of cycle ``p``.
   * - Retry
     - A failed first result in cycle ``r`` waits from ``r + 1``. In the first cycle from then
       on in which the dispatcher is idle, would ask for a hold or holds a parked pass that the
       read deadline does not cut in that cycle, it picks the waiting retry with the lowest id,
       one withdrawn at an expiry only when no other waits, and offers it in the next cycle. No
       hold is asked for and no event starts while a retry waits or is offered.
   * - Raise with retries
     - ``W`` also counts ``RETRY`` for every re-run whose failed first result arrived before
       ``p`` and whose own result did not, unless an overrun dropped it before ``p``.
   * - Pile-up
     - A mark or trigger arriving in cycle ``a`` flags every admitted event whose descriptor was
       not offered by ``a + 1``, including one that arrived in ``a - 1``. The latest pulse
       register keeps the largest index seen.
   * - Overrun
     - ``overrun_i`` applies to the event published on ``lock_sidx_o`` in the cycle before,
       which matches the ring's registered compare. A result, stat or hold answer of the
       overrun cycle counts before it.
   * - Lock
     - Follows the oldest unfinished event two cycles after a channel turns final.
   * - Read deadline
     - A pass or re-run is offered in cycle ``c`` only if ``now`` of cycle ``c - 1`` plus
       ``PASS`` is below ``T + 3584``. In the first cycle that fails this the dispatcher
       withdraws an offer not yet taken, cuts the rest of the event where it would ask for a
       hold, does not offer a pass whose hold was answered in the cycle before, and drops a
       re-run picked in the cycle before. The cut channels turn final in that cycle and their
       charge counts in ``W`` up to that cycle.
   * - Release
     - One cycle after a final or dropped result. A hold answered after an overrun is given
       back at once. A retry dropped by an overrun in cycle ``v``, including one failed in
       ``v``, gives its hold back within 8 cycles, after result releases and the answered
       hold, in id order. The hold of a pass withdrawn at the read deadline is given back like
       a hold answered after an overrun, and that of a re-run dropped there like a retry
       dropped by an overrun.
   * - Watchdog expiry
     - A stat or result out of take order expires in its own cycle and is ignored. A result
       in the same cycle as its own stat is ahead of it. A re-run's failed result, whose channel
       still waits for it, expires in its own cycle after it has been applied. A cycle adds one
       to the stall count if a pass was in flight at its start or ``pass_valid_o`` is high in
       it, and no take, accepted stat or accepted result falls in it. Any other cycle clears
       the count. A stall expires in the cycle after the one that brings the count to 8,192,
       so ``e`` is the 8,193rd cycle after the last progress when a pass stayed in flight.
   * - Expiry results
     - A pass taken in the expiry cycle fails with the others, and an accepted result of that
       cycle counts as it is. The failures count before an overrun of the same cycle, so a
       re-run that the expiry makes wait is dropped by it. Their ``check_fail_o`` pulses leave
       one per cycle from ``e + 1``, behind any still owed. The release of a result accepted in
       ``e`` leaves in ``e + 1``. The holds of passes that the expiry makes final or drops leave
       one per cycle in id order from ``e + 2``, behind a hold given back in the same cycles,
       and all by ``e + 8``.
   * - Flush
     - ``flush_o`` is high in cycles ``e + 1`` to ``e + 16`` and ``wdog_o`` in ``e + 1``. Stats
       and results arriving in cycles ``e + 1`` to ``e + 17`` are ignored and no pass is
       offered in them. A re-run picked during that time is shown in ``e + 18``. A pass parked
       at ``e``, or by a hold answered up to ``e + 17``, is shown in the first cycle from
       ``e + 18`` on in which no re-run waits and none is picked or offered. The read deadline
       cuts a picked re-run or a parked pass in the cycle it would withdraw a visible offer,
       but not a parked pass while a re-run is picked or offered ahead of it.

An overrun channel carries only the overrun flag and zero values, and later stats and results
of its pass are dropped. ``EVENT_CYCLES`` is the number of cycles from the first pass taken to
the cycle in which the last channel turned final, retries included. It is updated two cycles
later. An assertion checks the charge claim of the specification: the last channel of an event
turns final by the end of period ``max(s, f) + C + r * RETRY``, with ``s`` its start period,
``f`` the period in which the previous event finished and ``r`` the number of its channels
that were retried. ``f`` is taken only when it lies less than 65,536 periods after ``s``, so
that a long pause between two events does not wrap the compare. Events that an expiry met are
left out (see Watchdog).

Testbench
---------

``tb_sched`` holds two copies of ``sched_bench``, one per variant, each with its own stimulus
from ``prep.py`` and its own log. A bench drives behavioural ring, filter and store responders
and a backpressuring record sink at 64 cycles per period, and logs every transfer. Its
formatter model stays busy for a set number of cycles after each event record it takes and
refuses records meanwhile. ``check.py`` replays each log through a reference of the rules
above, with ``R`` for the -R log, and compares every descriptor field, hold, pass, retry
offer, release, lock value, counter pulse, ``seq_next_o``, ``EVENT_CYCLES`` and the cycles in
which ``tmr_err_o`` is high. It also requires every hold request and retry offer in the exact cycle
the rules give, every offer, take and withdrawal on the right side of the read deadline, and an
empty queue before the resets at the end. It checks the charge claim
of every event that issued a pass and prints the smallest margin, with and without re-runs.
The run fails if it has no arrival refused by the re-run reserve alone, no admission one
period inside the reserve, no refusal exactly at it, or no retried event that ends later than
``C + r * PASS`` would allow. It also fails without an offer judged in the last allowed period,
a pass taken in the first cycle of the next period, a withdrawn pass and a withdrawn re-run,
and a cut before a hold, after a hold and at a re-run pick. The -R run fails unless a readout
ends exactly in ``T + 3583`` and one would end in ``T + 3584``, each once behind its own
finish and once behind ``R``.

The scenarios cover refusal runs, back-to-back arrivals, a full queue with one channel every
90 periods, late starts under a stalled output, pile-up on both window edges and out of order,
sets not valid, a begin racing a hold, a set degraded during a pass, overruns in several phases,
a random mix, and a reset in mid-traffic followed by a trigger in the next cycle. Outside the
queue-full case, whose filter is slower than the pass charge, the responders fail 3% of the
results and 2% of the stats at random. The retry scenarios add:

* a failed first run at every channel position, double failures, failures in the stat alone
  and in both runs' stats, and three retries in one event;
* failures of the last channels while the next event issues its passes;
* an overrun with one retry offered and one waiting (the two near-deadline failures of design
  review case DR11), and an overrun in the cycle of the failed result;
* a failed result one cycle before, at and after the cycle in which the next event may start;
* a waiting retry whose charge makes the raise refuse a marginal arrival;
* pass latencies close to the charges, halved for 64 cycles per period, with the ring taking
  a pass at most every 1,211 cycles and each result 3,642 cycles after the take. A failed
  single channel on an idle pipeline ends 114 periods after its start. The last pass of a
  twelve-channel event fails while the next event issues, and the event ends 60 periods inside
  its claim and 40 periods after ``C + PASS``. Arrivals land one period inside the reserve,
  7 periods beyond it and exactly on it, and one is refused only because a re-run that the
  ring has taken still counts in ``W``. Any overrun in this scenario is an error;
* frequent failures with the record output taking one cycle in seven;
* a reset while a retry waits.

Both benches force each copy of each voted register to the inverse of the voted value for one
cycle, the sequence counters while arrivals and records go on and the pointers and the
dispatcher at the end, again with traffic. ``tmr_err_o`` must be high in exactly the cycle
after each force, and every record must still match the model.

The -R bench runs the basic, pile-up, join race, refusal, stalled output, retry position,
random mix and reset scenarios as well, and adds:

* twelve-channel arrivals in one period with ``B = R = now``, the first ending its readout in
  ``T + 3583`` behind its own finish and the second in ``T + 3584``, refused although its
  finish leaves 100 periods;
* a twelve-channel and two one-channel arrivals in one period with ``B = R = now``. The first
  readout ends in ``T + 3583`` behind its own finish. The second waits for ``R`` and ends in
  ``T + 3583``, and the third would wait for ``R`` and end in ``T + 3584``, so it is refused
  although its ``finish + RETRY`` leaves 180 periods;
* a formatter busy for 200 to 12,000 cycles after every event record under random arrivals.

The two edge scenarios judge their arrivals 2,800 to 3,100 periods after ``T``. ``R`` can
decide an admission only that late, and ``lh_front`` never delivers such an arrival.

The read deadline scenarios start each event in the last period that passes the late check,
while two short events hold both result slots on a stalled output:

* a one-channel event whose first run fails in period ``T + 3583``, so its re-run is dropped
  when picked, and one whose re-run is offered in period ``T + 3550`` and withdrawn because the
  ring does not take it;
* a twelve-channel event whose ring takes a pass every 2,003 cycles, so the ninth pass is
  withdrawn and the last four channels are cut, and one whose four passes keep every pass id
  until period ``T + 3564``, so the fifth is cut before its hold;
* a two-channel event whose second pass is offered and taken in period ``T + 3563``, offered
  there and withdrawn, taken in the first cycle of period ``T + 3564``, held in that cycle and
  cut before the offer, and one whose first pass is still offered when that period opens.

The watchdog scenarios run behind the others, with the failure rates at zero:

* the results stop with one pass in flight, with the only passes of two events in flight, and
  with a re-run in flight, and each stall expires 8,192 cycles after the last progress, which
  at 64 cycles per period is 128 period starts. In the first stall a period opens in every
  cycle for 3,000 cycles, which must not bring the expiry forward;
* the ring stops taking with two passes in flight and a third offered, and the third is offered
  only after the re-runs of the two;
* the ring stops once a re-run is offered, with three first runs in flight, and the re-run is
  offered again only after their three re-runs;
* the first result of a twelve-channel event carries the id of a younger pass, and the first
  stat of another does, with a pass taken in the expiry cycle;
* the only stat of a one-channel event is lost, so its result comes ahead of it;
* every first run of a four-channel event fails and the re-run of channel 0 fails again while
  the other three re-runs are in flight, which end with "check failed" and zero values, with
  four releases and four ``check_fail_o`` pulses from one cycle;
* an out-of-order result meets an overrun of its event in the expiry cycle, once with two first
  runs, whose re-runs the overrun drops, and once with a re-run in flight, which keeps "check
  failed";
* an offer waits 101 periods and is withdrawn at the read deadline, and the pass of the next
  event waits 3,000 cycles for the ring without an expiry (-C only). A count kept while nothing
  is in flight or offered would have expired there;
* a reset in the sixth cycle of a flush, followed by a trigger in the first cycle after reset
  (-C only).

The bench ends the ring's wait for an offer when ``flush_o`` rises and drops every pass in
flight one cycle later, as the ring does with its registered flush, so a stat or result due in
the first cycle of ``flush_o`` still arrives and must be ignored.
``check.py`` keeps its own take-order list, stat marks and cycle count, predicts every expiry,
the cycles of ``flush_o`` and ``wdog_o``, the failed passes with their records, pulses and
releases, the picks after the flush and the cycle in which a parked pass is shown. With the
random failure rates of the other scenarios, a re-run that fails again now expires as well.

A long pause is driven by moving ``now_i`` on by 2^28 periods in each of 12 consecutive
periods, 3.2 * 10^9 periods in all, with no mark or trigger. Pile-up is then judged on both
window edges, from the latest pulse register and from the queue compare. The model keeps the
latest pulse as an index without the modulo. The latest pulse register is dropped once it is
65,536 periods behind ``now``, which the first step does, so the compare stays exact. The
register was dropped this way before this test was added, and the test passes on that design
too. It would fail on a register that is only compared modulo 2^32, because the pause leaves
the new marks more than 2^31 periods ahead of it. The pause also exercises the pull of ``R`` up
to ``now`` in -R.

Results
-------

``make unit-sched`` with seed 1 gave the following records and cases, with no mismatch.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - -C
     - -R
   * - Records checked (event, late, refused)
     - 300 (248, 9, 43)
     - 210 (158, 13, 39)
   * - Event records flagged pile-up
     - 222
     - 140
   * - Re-runs taken by the ring
     - 146
     - 105
   * - Smallest claim margin without and with re-runs (periods)
     - 12, 60
     - 53, 229
   * - Readouts ending in ``T + 3583``, admitted (own finish, ``R``)
     - none
     - 2, 1
   * - Readouts ending in ``T + 3584``, refused (own finish, ``R``)
     - none
     - 1, 1
   * - Arrivals refused by ``R`` alone
     - none
     - 14
   * - Watchdog expiries (stall, order, second failure)
     - 39 (9, 5, 25)
     - 19 (5, 5, 9)
   * - Passes failed by an expiry (re-run waits, re-run final, dropped)
     - 53, 20, 4
     - 31, 7, 0
   * - Parked passes offered after the flush (re-runs taken ahead of them)
     - 5 (8)
     - 2 (4)
   * - Events left out of the claim check after an expiry
     - 27
     - 16
   * - Voted copies forced, each seen on ``tmr_err_o`` in the next cycle
     - 12
     - 12
