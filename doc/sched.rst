lh_sched scheduler
==================

``lh_sched`` numbers every trigger, decides admission, keeps the event queue, issues one pass
per enabled channel and hands record descriptors to ``lh_out`` in sequence order. The arrival
pipeline sits in ``lh_sched_admit``, the 16 entries with their runs, pile-up compares, start
pointer, lock and descriptor output in ``lh_sched_queue``, and the dispatcher, the four pass ids
and two result slots in ``lh_sched_pass``.

Normal operation
----------------

We register every event with its charge ``C``, ``T + 1537``, ``T + 1537 + C`` and the latest
start that still meets the deadline with the retry reserve. In the next cycle all compares
against ``B`` and the raised value run in parallel and a multiplexer picks the outcome, so the
admission path is one subtract deep. An admitted event takes the tail entry. A refused one joins
the run of the last entry, or takes a run-only entry when the queue is empty.

Starts are tried once per period. The compares against ``now`` are registered in the cycle
``period_start_i`` is high and the event at the start pointer starts in the following cycle if
the dispatcher is idle and a result slot is free. A late event needs no slot. The dispatcher
then sends ``hold_req_o`` for the lowest remaining channel, offers the pass once
``hold_ok_i`` is seen, and moves on when the ring takes it.

A descriptor is offered once every enabled channel is final, and frees its result slot when it
is taken. While both slots wait on the output no event starts, and waiting events turn late.
An event record is also held until ``now`` of the cycle before reaches ``T + 1672``, because a
mark can arrive ``8 * 15 + 16`` periods after its firing, later than a short event finishes.

Timing rules
------------

The testbench reference follows these rules, which the specification leaves open.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Decision
     - Rule
   * - Raise at a period opened in cycle ``p``
     - ``W`` counts events that arrived before ``p`` and were admitted, minus every pass taken,
       hold refused, late start and overrun up to ``p - 1``. It is applied after arrivals of
       cycle ``p - 1`` and before those of cycle ``p``.
   * - Charge of a resolved channel
     - The first channel resolved (pass taken or hold refused) gives back ``FIRST_PASS``, every
       later one ``PASS``.
   * - Queue space and run joins
     - An arrival in cycle ``a`` sees every entry freed by a descriptor taken up to ``a``. A
       refusal that joins the last entry keeps it even if its last descriptor is taken in
       cycle ``a + 1``.
   * - Start
     - In cycle ``p + 1``, if the previous event resolved its last channel by ``p`` and a slot
       was freed by ``p``. The late check uses ``now`` of cycle ``p``.
   * - Pile-up
     - A mark or trigger arriving in cycle ``a`` flags every queued event whose descriptor was
       not offered by ``a + 1``. The latest pulse register keeps the largest index seen.
   * - Overrun
     - ``overrun_i`` applies to the event published on ``lock_sidx_o`` in the cycle before,
       which matches the ring's registered compare. A result, stat or hold answer of the
       overrun cycle counts before it.
   * - Lock
     - Follows the oldest unfinished event two cycles after a channel turns final.
   * - Release
     - One cycle after the result. A hold answered after an overrun is given back at once.

An overrun channel carries only the overrun flag and zero values, and later stats and results
of its pass are dropped. ``EVENT_CYCLES`` is the number of cycles from the first pass taken to
the cycle in which the last channel turned final. It is updated two cycles later. An assertion
checks the charge claim of the specification: the last channel of an event turns final by the
end of period ``max(s, f) + C``, with ``s`` its start period and ``f`` the period in which the
previous event finished.

Testbench
---------

``tb_sched`` drives the stimulus from ``prep.py`` with behavioural ring, filter and store
responders and a backpressuring record sink, at 64 cycles per period, and logs every transfer.
``check.py`` replays the log through a reference of the rules above and compares every
descriptor field, hold, pass, release, lock value, ``seq_next_o`` and ``EVENT_CYCLES``.

The scenarios cover refusal runs, back-to-back arrivals, a full queue with one channel every
90 periods, late starts under a stalled output, pile-up on both window edges and out of order,
sets not valid, a begin racing a hold, a set degraded during a pass, overruns in several phases,
a random mix, and a reset in mid-traffic followed by a trigger in the next cycle.

The retry after a failed check is not built yet. A result with ``check_fail`` gets the "check
failed" flag at once. The latest pulse register is dropped once it is 65,536 periods behind
``now``, which no test reaches.
