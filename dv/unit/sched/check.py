#!/usr/bin/env python3
import bisect
import sys
from collections import defaultdict
from pathlib import Path

MASK32 = (1 << 32) - 1
NUM_CH = 12
NUM_IDS = 4
QUEUE_DEPTH = 16
SLOTS = 2
START_LAG = 1537
DEADLINE_LAG = 3584
WIN_PRE = 512
WIN_LEN = 2048
FIRST_PASS = 60
PASS = 20
RETRY = 120
RAW = 100
CLASS_INVALID = 15
REC_EVENT = 1
REC_OVERFLOW = 2
REASON_REFUSED = 1
REASON_LATE = 2
FLAG_NO_COEF = 1 << 0
FLAG_DEGRADED = 1 << 1
FLAG_UNCORR = 1 << 2
FLAG_CHECK_FAIL = 1 << 3
FLAG_OVERRUN = 1 << 4
FLAG_SAT = 1 << 5
FLAG_RETRIED = 1 << 6
FLAG_DISABLED = 1 << 7
EVENT_PILEUP = 1 << 0
EVENT_RETRY = 1 << 2
CANCEL_RELEASE_SPAN = 8  # a cancelled retry gives its hold back within this many cycles
LOCK_LAG = 3  # cycles from a change of the oldest unfinished event to the lock outputs
SETTLE_LAG = 1536 + 8 * 15 + 16  # every mark of a window has arrived by period T + 1672
WD_CYCLES = 8192
STORM_STARTS = 1024  # period starts since the last progress that only a bus fault gives
FLUSH = 16
SCHEDULER_FLUSH = FLUSH + 1  # the units register flush_o, so the scheduler waits one cycle more
ARRIVAL_LAG = 1  # stats and results count in the cycle after they are on the ports
NEVER = 1 << 62


def sdiff(a, b):
    """a - b as a signed 32-bit difference."""
    d = (a - b) & MASK32
    return d - (1 << 32) if d >> 31 else d


def charge(ch_en):
    k = bin(ch_en).count("1")
    return 0 if k == 0 else FIRST_PASS + (k - 1) * PASS


def in_window(p, t):
    return ((p - (t - WIN_PRE)) & MASK32) < WIN_LEN


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Channel:
    def __init__(self):
        self.final = False
        self.flags = 0
        self.amp = 0
        self.chi2 = 0
        self.delay = 0
        self.baseline = 0

    def record(self):
        return (self.flags, self.amp, self.chi2, self.delay, self.baseline)


class Event:
    def __init__(self, seq, t, ts, fired, ch_en):
        self.seq = seq
        self.t = t
        self.ts = ts
        self.fired = fired
        self.ch_en = ch_en
        self.charge = charge(ch_en)
        self.pileup = False
        self.started = False
        self.late = False
        self.overrun_all = False
        self.overrun_at = NEVER
        self.channels = [Channel() for _ in range(NUM_CH)]
        self.first_accept = None
        self.done_cycle = None
        self.start_period = None
        self.retried = 0
        self.expired = False  # an expiry met the event while it ran

    def finished(self):
        if self.late or self.overrun_all:
            return True
        if not self.started:
            return False
        return all(self.channels[c].final for c in range(NUM_CH) if self.ch_en >> c & 1)


class Retry:
    def __init__(self, pid, event, channel, failed_at):
        self.pid = pid
        self.event = event
        self.channel = channel
        self.failed_at = failed_at
        self.offered_at = None
        self.ended_at = None  # taken by the ring or cancelled by an overrun
        self.behind = False  # withdrawn at an expiry, picked after the other re-runs

    def blocks(self, cycle):
        """Pending or offered in this cycle, which holds back hold requests and starts."""
        return self.failed_at <= cycle - 1 and (self.ended_at is None or self.ended_at >= cycle)


class Entry:
    def __init__(self, event, alloc):
        self.event = event
        self.alloc = alloc  # first cycle the entry is seen by the start pointer
        self.run = []  # (seq, t, ts) of refused triggers
        self.taken = 0


class Checker:
    def __init__(self, present_at, raw_variant):
        self.present_at = present_at  # (reset epoch, seq) -> first cycle presented
        self.raw_variant = raw_variant  # -R keeps the readout register R
        self.errors = []
        self.counts = defaultdict(int)
        self.epoch = 0
        self.in_reset = True
        self.pulses_seen = {"RT": [], "CF": []}
        self.pulses_expected = {"RT": [], "CF": []}
        self.upsets = []  # cycles in which tmr_err is due
        self.tmr_seen = []
        self.reset_state()

    def error(self, cycle, text):
        if len(self.errors) < 40:
            print(f"MISMATCH cycle {cycle}: {text}")
        self.errors.append(text)

    def reset_state(self):
        self.now = 0
        self.now_abs = 0  # sample index without the modulo, for the latest pulse
        self.busy = 0
        self.raw = 0  # R of -R
        self.arrivals = []  # decided arrivals on their way to the queue
        self.pending = 0
        self.seq = 0
        self.out_seq = 0
        self.latest = None
        self.entries = []
        self.open_index = 0
        self.slot_free_from = [0] * SLOTS
        self.slot_event = [None] * SLOTS
        self.active = None
        self.remaining = []
        self.active_charge = 0
        self.first_resolution = True
        self.stopped = False
        self.idle_from = 0
        self.hold_out = None  # (channel, request cycle)
        self.pass_ready = None  # (channel, hold cycle)
        self.ids = {}
        self.held = []
        self.release_due = []
        self.degraded = 0
        self.lock_history = []
        self.dut_lock = (0, 0)
        self.lock_before = (0, 0)
        self.period_starts = []
        self.dut_cycles = 0
        self.cycles_due = []
        self.retries = {}  # pass id -> Retry not yet taken or cancelled
        self.reruns = set()  # pass ids on their second run
        self.stat_fail = set()  # pass ids whose ring stat failed in this run
        self.retry_log = []  # every Retry since reset, for the blocking rules
        self.pulses_due = {"RT": [], "CF": []}
        self.hold_due = None  # cycle of the next hold request of an idle dispatcher
        self.pick_due = None  # (cycle, ids) of the next retry offer
        self.offer_due = None  # first cycle of the pass offer after a hold
        self.cuts = []  # passes held back at the read deadline, applied after the raise
        self.last_done_period = 0
        # watchdog
        self.take_order = []  # [pass id, cycle of its stat] of passes in flight, in take order
        self.wd_count = 0
        self.kept_count = 0  # the count if it were kept while nothing is in flight or offered
        self.storm_starts = 0  # period starts since the last progress
        self.order_broken = False  # a stat or result out of order in this cycle
        self.second_failure = False  # a re-run failed again in this cycle
        self.parked = False  # the pending pass waits behind the re-runs after an expiry
        self.progress = False
        self.flight_before = 0
        self.offer_open = False
        self.offered = False
        self.flush_from = NEVER
        self.flush_until = -1
        self.period_now = False
        self.wd_due = []  # cycles of wdog_o pulses
        self.flush_due = []  # (cycle, value) of flush_o changes

    # LOOKUPS
    def queued_events(self):
        return [e.event for e in self.entries if e.event is not None]

    def admitted_events(self):
        """Events in the queue and those admitted but not yet in an entry."""
        return self.queued_events() + [a[2] for a in self.arrivals if a[1]]

    def oldest_unfinished(self):
        for event in self.queued_events():
            if not event.finished():
                return (event.t - WIN_PRE) & MASK32
        return None

    def work(self):
        return self.pending + self.active_charge + RETRY * len(self.reruns)

    def pass_late(self, cycle, t):
        """A pass may be offered in a cycle only while now of the cycle before + PASS < T + 3584."""
        return sdiff(self.now_at(cycle - 1) + PASS, t + DEADLINE_LAG) >= 0

    def retry_blocks(self, cycle):
        self.retry_log = [r for r in self.retry_log
                          if r.ended_at is None or r.ended_at >= cycle - 1]
        return any(r.blocks(cycle) for r in self.retry_log)

    # RECORDS
    def expected_records(self, entry):
        records = []
        event = entry.event
        if event is not None:
            if event.late:
                records.append(((REC_OVERFLOW, 0, REASON_LATE, event.seq, event.ts, event.t, 0, 0),
                                [(0, 0, 0, 0, 0)] * NUM_CH, event))
            else:
                chans = []
                for c in range(NUM_CH):
                    if not event.ch_en >> c & 1:
                        chans.append((FLAG_DISABLED, 0, 0, 0, 0))
                    elif event.overrun_all:
                        chans.append((FLAG_OVERRUN, 0, 0, 0, 0))
                    else:
                        chans.append(event.channels[c].record())
                flags = EVENT_PILEUP if event.pileup else 0
                if any(ch[0] & FLAG_RETRIED for ch in chans):
                    flags |= EVENT_RETRY
                    self.counts["retried_records"] += 1
                records.append(((REC_EVENT, CLASS_INVALID, flags, event.seq, event.ts,
                                 event.t, event.fired, 0), chans, event))
        for index, (seq, _, _) in enumerate(entry.run):
            _, t, ts = entry.run[0]
            records.append(((REC_OVERFLOW, 0, REASON_REFUSED, seq, ts, t, 0, index),
                            [(0, 0, 0, 0, 0)] * NUM_CH, None))
        return records

    def on_record(self, cycle, fields):
        hdr = tuple(fields[:8])
        chans = []
        for c in range(NUM_CH):
            flags, amp, chi2, delay, baseline = fields[8 + 5 * c:13 + 5 * c]
            chans.append((flags, signed(amp, 32), chi2, signed(delay, 16), signed(baseline, 14)))
        self.counts["records"] += 1
        if not self.entries:
            self.error(cycle, f"record seq {hdr[3]} with an empty queue")
            return
        entry = self.entries[0]
        records = self.expected_records(entry)
        taken = entry.taken
        if taken >= len(records):
            self.error(cycle, "record beyond the entry")
            return
        exp_hdr, exp_chans, event = records[taken]
        if hdr[3] != self.out_seq:
            self.error(cycle, f"sequence {hdr[3]} where {self.out_seq} was due")
        if event is not None and not event.late and not event.finished():
            self.error(cycle, f"event {event.seq} sent before all channels were final")
        if event is not None and not event.late:
            shown = self.present_at.get((self.epoch, event.seq), cycle)
            if sdiff(self.now_at(shown - 1), event.t + SETTLE_LAG) < 0:
                self.error(cycle, f"event {event.seq} offered before period T + {SETTLE_LAG}")
        if hdr != exp_hdr:
            self.error(cycle, f"header {hdr} expected {exp_hdr}")
        for c in range(NUM_CH):
            if chans[c] != exp_chans[c]:
                self.error(cycle, f"seq {hdr[3]} channel {c} {chans[c]} expected {exp_chans[c]}")
        kind = "late" if hdr[2] == REASON_LATE and hdr[0] == REC_OVERFLOW else (
            "refused" if hdr[0] == REC_OVERFLOW else "event")
        self.counts[kind] += 1
        if hdr[0] == REC_EVENT and hdr[2] & 1:
            self.counts["pileup"] += 1
        if hdr[0] == REC_OVERFLOW and hdr[7] > 0:
            self.counts["run_index>0"] += 1
        self.out_seq = (self.out_seq + 1) & MASK32
        entry.taken = taken + 1
        if event is not None and event.started:
            for s in range(SLOTS):
                if self.slot_event[s] is event:
                    self.slot_event[s] = None
                    self.slot_free_from[s] = cycle + 1
        if entry.taken == len(records):
            self.entries.pop(0)
            self.open_index = max(0, self.open_index - 1)

    def now_at(self, cycle):
        index = bisect.bisect_right(self.period_starts, (cycle, MASK32 + 1))
        return self.period_starts[index - 1][1] if index else 0

    # ADMISSION
    def raise_busy(self):
        if self.raw_variant and sdiff(self.raw, self.now) < 0:
            # R is kept no earlier than now, which keeps it in range after a long pause
            self.raw = self.now
        target = (self.now + self.work()) & MASK32
        if sdiff(self.busy, target) < 0:
            if self.work():
                self.counts["raised_by_work"] += 1
            self.busy = target

    def probe(self, cycle, p):
        for event in self.admitted_events():
            if in_window(p, event.t):
                shown = self.present_at.get((self.epoch, event.seq), NEVER)
                if shown > cycle + 1:
                    event.pileup = True
        p_abs = self.now_abs + sdiff(p, self.now)
        if self.latest is None or p_abs > self.latest:
            self.latest = p_abs

    def on_event(self, cycle, t, ts, fired, ch_en):
        seq = self.seq
        self.seq = (self.seq + 1) & MASK32
        event = Event(seq, t, ts, fired, ch_en)
        start_min = (t + START_LAG) & MASK32
        start = self.busy if sdiff(self.busy, start_min) >= 0 else start_min
        finish = (start + event.charge) & MASK32
        overshoot = sdiff(finish + RETRY, t + DEADLINE_LAG)
        deadline_ok = overshoot < 0
        raw_ok = True
        if self.raw_variant:
            tail = (finish + RETRY) & MASK32
            raw_start = tail if sdiff(tail, self.raw) >= 0 else self.raw
            raw_end = (raw_start + RAW) & MASK32
            raw_over = sdiff(raw_end, t + DEADLINE_LAG)
            raw_ok = raw_over < 0
            by_tail = raw_start == tail
            if deadline_ok and raw_over in (-1, 0):
                edge = "admitted" if raw_ok else "refused"
                self.counts[f"raw_{edge}_at_edge_{'tail' if by_tail else 'r'}"] += 1
            if deadline_ok and not raw_ok:
                self.counts["raw_refused"] += 1
        # An arrival still on its way to the queue has its entry already counted.
        on_way = len(self.arrivals)
        in_queue = len(self.entries) + (1 if on_way and (self.arrivals[-1][1] or
                                                          not self.entries) else 0)
        admit = deadline_ok and raw_ok and in_queue < QUEUE_DEPTH
        if not deadline_ok:
            self.counts["refused_deadline"] += 1
            if sdiff(finish + PASS, t + DEADLINE_LAG) < 0:
                self.counts["refused_by_reserve"] += 1
            if overshoot == 0:
                self.counts["refused_at_reserve_edge"] += 1
        elif not admit:
            self.counts["refused_full"] += 1
        elif overshoot == -1:
            self.counts["admitted_at_reserve_edge"] += 1
        t_abs = self.now_abs + sdiff(t, self.now)
        own_pileup = (self.latest is not None and
                      t_abs - WIN_PRE <= self.latest < t_abs - WIN_PRE + WIN_LEN)
        if own_pileup and self.now_abs >= 1 << 31:
            self.counts["latest_pileup_after_pause"] += 1
        self.probe(cycle, t)
        if admit:
            self.busy = finish
            if self.raw_variant:
                self.raw = raw_end
            self.pending += event.charge
            event.pileup = own_pileup
        self.arrivals.append((cycle + 2, admit, event, (seq, t, ts)))

    def apply_arrivals(self, cycle):
        """A decision reaches the queue two cycles after the arrival, ahead of that cycle's
        record handshake."""
        while self.arrivals and self.arrivals[0][0] <= cycle:
            at, admit, event, run = self.arrivals.pop(0)
            if admit:
                self.entries.append(Entry(event, at + 1))
            elif self.entries:
                self.entries[-1].run.append(run)
            else:
                entry = Entry(None, at + 1)
                entry.run.append(run)
                self.entries.append(entry)

    # START
    def open_entry(self, cycle):
        if self.open_index < len(self.entries):
            entry = self.entries[self.open_index]
            if entry.alloc <= cycle:
                return entry
        return None

    def skip_step(self, cycle):
        entry = self.open_entry(cycle)
        if entry is not None and (entry.event is None or entry.event.overrun_at < cycle):
            self.open_index += 1

    def evaluate(self, cycle):
        entry = self.open_entry(cycle)
        if entry is None or entry.event is None or entry.event.overrun_at < cycle:
            return None
        event = entry.event
        opened = sdiff(self.now, event.t + START_LAG) >= 0
        late = sdiff(self.now + event.charge, event.t + DEADLINE_LAG) >= 0
        return (entry, opened, late)

    def try_start(self, cycle, evaluation):
        entry, opened, late = evaluation
        event = entry.event
        if self.open_entry(cycle) is not entry or event.overrun_all or not opened:
            return
        if self.idle_from > cycle:
            return
        if self.retry_blocks(cycle):
            self.counts["start_behind_retry"] += 1
            return
        free = [s for s in range(SLOTS) if self.slot_event[s] is None and
                self.slot_free_from[s] <= cycle]
        if not late and not free:
            return
        self.pending -= event.charge
        self.open_index += 1
        if late:
            event.late = True
            return
        event.started = True
        event.start_period = self.now_abs
        self.slot_event[free[0]] = event
        if event.ch_en:
            self.active = event
            self.remaining = [c for c in range(NUM_CH) if event.ch_en >> c & 1]
            self.active_charge = event.charge
            self.first_resolution = True
            self.stopped = False
            self.idle_from = NEVER
        else:
            event.done_cycle = cycle

    # DISPATCH
    def resolve(self, cycle, channel):
        if channel in self.remaining:
            self.remaining.remove(channel)
        if not self.stopped:
            self.active_charge -= FIRST_PASS if self.first_resolution else PASS
            self.first_resolution = False
        if not self.remaining:
            self.idle_from = cycle + 1
            self.active = None

    def mark_final(self, event, channel, cycle):
        event.channels[channel].final = True
        if event.finished() and event.done_cycle is None:
            event.done_cycle = cycle
            if event.first_accept is not None:
                self.cycles_due.append((cycle + 2, cycle - event.first_accept))
                self.check_claim(event, cycle)

    def check_claim(self, event, cycle):
        """The last result comes before period max(s, f) + C + r * RETRY ends."""
        base = max(event.start_period, self.last_done_period)
        used = self.now_abs - base
        allowed = event.charge + event.retried * RETRY
        if event.expired:
            # a stall before the expiry is outside the pipeline's worst case
            self.counts["claims_after_expiry"] += 1
            self.last_done_period = self.now_abs
            return
        if used > allowed:
            self.error(cycle, f"event {event.seq} ended {used} periods after its base, "
                       f"{allowed} allowed")
        margin = allowed - used
        key = "claim_margin_min_retried" if event.retried else "claim_margin_min"
        self.counts[key] = min(self.counts.get(key, margin), margin)
        if event.retried and used > event.charge + event.retried * PASS:
            self.counts["claims_beyond_pass_reserve"] += 1
        self.last_done_period = self.now_abs

    def on_hold_request(self, cycle, channel):
        if self.active is None or self.stopped:
            self.error(cycle, f"hold of set {channel} with no event dispatching")
            return
        if self.hold_out is not None or self.pass_ready is not None:
            self.error(cycle, f"hold of set {channel} while another is outstanding")
        if not self.remaining or channel != self.remaining[0]:
            self.error(cycle, f"hold of set {channel}, expected {self.remaining[:1]}")
        if self.retry_blocks(cycle):
            self.error(cycle, f"hold of set {channel} while a retry is pending")
        self.hold_out = (channel, cycle)
        self.hold_event = self.active

    def on_hold_done(self, cycle, channel, ok):
        if self.hold_out is None or self.hold_out[1] != cycle - 1 or self.hold_out[0] != channel:
            self.error(cycle, f"hold done for set {channel} without a request")
            return
        self.hold_out = None
        event = self.hold_event
        if self.stopped:
            if ok:
                self.release_due.append((channel, cycle + 1, cycle + 3))
            self.idle_from = cycle + 1
            return
        if ok:
            self.held.append(channel)
            self.pass_ready = (channel, cycle)
            self.offer_due = cycle + 1
            self.counts["holds"] += 1
            if self.in_flush(cycle):
                self.parked = True
        else:
            self.counts["no_coef"] += 1
            ch = event.channels[channel]
            ch.flags = FLAG_NO_COEF
            self.mark_final(event, channel, cycle)
            self.resolve(cycle, channel)

    def on_offer(self, cycle, pid, channel, t):
        if self.pass_late(cycle, t):
            self.error(cycle, f"pass of channel {channel} T {t} offered after the read deadline")
        if self.now_at(cycle - 1) == (t + DEADLINE_LAG - PASS - 1) & MASK32:
            self.counts["offers_in_last_period"] += 1
        retry = self.retries.get(pid)
        if retry is None or retry.offered_at is not None:
            return
        # picked in the cycle before, from the retries pending then, lowest id first
        waiting = [r.pid for r in self.retries.values()
                   if r.offered_at is None and r.failed_at <= cycle - 2]
        if pid not in waiting or pid != self.first_pick(waiting):
            self.error(cycle, f"retry of id {pid} offered, pending were {sorted(waiting)}")
        if channel != retry.channel or t != retry.event.t:
            self.error(cycle, f"retry of id {pid} offered as channel {channel} T {t}")
        retry.offered_at = cycle

    def first_pick(self, pids):
        """The lowest id among waiting re-runs, those withdrawn at an expiry last."""
        front = [pid for pid in pids if not self.retries[pid].behind]
        return min(front) if front else min(pids)

    def on_pass(self, cycle, pid, channel, t):
        self.take_order.append([pid, None])
        self.progress = True
        self.offer_open = False
        if self.in_flush(cycle):
            self.error(cycle, f"pass of id {pid} taken during a flush")
        if self.pass_late(cycle, t):
            self.error(cycle, f"pass of channel {channel} T {t} taken after the read deadline")
        if self.pass_late(cycle + 1, t):
            self.counts["taken_at_deadline_edge"] += 1
        retry = self.retries.get(pid)
        if retry is not None:
            if retry.offered_at is None:
                self.error(cycle, f"retry of id {pid} taken without an offer")
            if channel != retry.channel or t != retry.event.t:
                self.error(cycle, f"retry of id {pid} taken as channel {channel} T {t}")
            retry.ended_at = cycle
            del self.retries[pid]
            self.pulses_due["RT"].append(cycle + 1)
            self.counts["retry_passes"] += 1
            if self.parked:
                self.counts["reruns_ahead_of_held_pass"] += 1
            if retry.behind:
                self.counts["withdrawn_reruns_taken"] += 1
            return
        if self.pass_ready is None or self.pass_ready[0] != channel:
            self.error(cycle, f"pass of channel {channel} not held")
            return
        event = self.hold_event
        if t != event.t:
            self.error(cycle, f"pass T {t} expected {event.t}")
        if pid in self.ids:
            self.error(cycle, f"pass id {pid} in use")
        self.ids[pid] = (event, channel, self.pass_ready[1])
        self.pass_ready = None
        if event.first_accept is None:
            event.first_accept = cycle
        self.counts["passes"] += 1
        was_stopped = self.stopped
        self.resolve(cycle, channel)
        if was_stopped:
            self.idle_from = cycle + 1
            self.active = None

    # READ DEADLINE CUTS
    def on_withdraw(self, cycle, pid, channel, t):
        if not self.pass_late(cycle, t) or self.pass_late(cycle - 1, t):
            self.error(cycle, f"pass of channel {channel} T {t} withdrawn before or after the "
                       "cycle in which the read deadline passed")
        self.counts["offers_withdrawn"] += 1
        retry = self.retries.get(pid)
        if retry is not None and retry.offered_at is not None:
            self.counts["retry_offers_withdrawn"] += 1
            self.cut_retry(cycle, retry)
        elif self.pass_ready is not None and self.pass_ready[0] == channel:
            self.cut_pass(cycle)
        else:
            self.error(cycle, f"withdrawal of id {pid} channel {channel} that was not offered")

    def apply_cuts(self, cycle):
        for kind, item in self.cuts:
            if kind == "retry":
                self.counts["retries_cut_at_pick"] += 1
                self.cut_retry(cycle, item)
            elif kind == "pass":
                self.counts["passes_cut_at_hold"] += 1
                self.cut_pass(cycle)
            elif kind == "retry_flush":
                self.counts["retries_cut_in_flush"] += 1
                self.cut_retry(cycle, item)
            elif kind == "pass_parked":
                self.counts["held_passes_cut"] += 1
                self.parked = False
                self.cut_pass(cycle)
            else:
                self.counts["passes_cut_before_hold"] += 1
                self.cut_channels(cycle, self.active, list(self.remaining))
                self.end_dispatch(cycle)
        self.cuts = []

    def cut_channels(self, cycle, event, channels):
        """Channels cut at the read deadline end as at an overrun."""
        for c in sorted(set(channels)):
            ch = event.channels[c]
            if not ch.final:
                ch.flags = FLAG_OVERRUN
                ch.amp = ch.chi2 = ch.delay = ch.baseline = 0
                self.mark_final(event, c, cycle)
                self.counts["channels_cut"] += 1

    def end_dispatch(self, cycle):
        self.remaining = []
        self.active_charge = 0
        self.idle_from = cycle + 1
        self.active = None

    def cut_retry(self, cycle, retry):
        retry.ended_at = cycle
        del self.retries[retry.pid]
        self.ids.pop(retry.pid)
        self.reruns.discard(retry.pid)
        self.stat_fail.discard(retry.pid)
        self.held.remove(retry.channel)
        self.release_due.append((retry.channel, cycle + 1, cycle + CANCEL_RELEASE_SPAN))
        self.cut_channels(cycle, retry.event, [retry.channel])

    def cut_pass(self, cycle):
        channel = self.pass_ready[0]
        self.pass_ready = None
        self.held.remove(channel)
        self.release_due.append((channel, cycle + 1, cycle + 3))
        self.cut_channels(cycle, self.hold_event, [channel] + self.remaining)
        self.end_dispatch(cycle)

    def on_stat(self, cycle, pid, baseline, sat, uncorr, check_fail):
        if pid not in self.ids or pid in self.retries:
            self.error(cycle, f"stat for unknown id {pid}")
            return
        event, channel, _ = self.ids[pid]
        if check_fail:
            self.stat_fail.add(pid)
            self.counts["stat_check_fail"] += 1
        ch = event.channels[channel]
        if ch.final:
            return
        ch.baseline = baseline
        ch.flags &= ~(FLAG_SAT | FLAG_UNCORR)
        ch.flags |= (FLAG_SAT if sat else 0) | (FLAG_UNCORR if uncorr else 0)

    def on_result(self, cycle, pid, amp, chi2, peak, no_coef, check_fail):
        if pid not in self.ids or pid in self.retries:
            self.error(cycle, f"result for unknown id {pid}")
            return
        event, channel, held_from = self.ids[pid]
        ch = event.channels[channel]
        failed = bool(check_fail) or pid in self.stat_fail
        self.stat_fail.discard(pid)
        rerun = pid in self.reruns
        if failed and not ch.final:
            self.pulses_due["CF"].append(cycle + 1)
        if failed and not ch.final and not rerun:
            # keep the id and the hold, and run the pass again
            self.reruns.add(pid)
            retry = Retry(pid, event, channel, cycle)
            self.retries[pid] = retry
            self.retry_log.append(retry)
            event.retried += 1
            ch.flags |= FLAG_RETRIED
            self.counts["retries"] += 1
            return
        self.ids.pop(pid)
        self.reruns.discard(pid)
        self.release_due.append((channel, cycle + 1, cycle + 1))
        if channel in self.held:
            self.held.remove(channel)
        if ch.final:
            self.counts["discarded"] += 1
            return
        if failed and rerun:
            self.counts["failed_twice"] += 1
            self.second_failure = True
        elif rerun:
            self.counts["clean_reruns"] += 1
        degraded = any(self.degraded_at(c) >> channel & 1 for c in range(held_from, cycle + 1))
        ch.flags |= (FLAG_NO_COEF if no_coef else 0) | (FLAG_CHECK_FAIL if failed else 0)
        ch.flags |= FLAG_DEGRADED if degraded else 0
        if degraded:
            self.counts["degraded"] += 1
        if not no_coef:
            ch.amp = signed(amp, 32)
            ch.chi2 = chi2
            ch.delay = signed(peak - WIN_PRE, 16)
        self.mark_final(event, channel, cycle)

    def on_overrun(self, cycle):
        valid, sidx = self.lock_before
        if not valid:
            return
        if self.flush_from == cycle + 1:
            self.counts["overruns_at_expiry"] += 1
        target = None
        for event in self.queued_events():
            if (event.t - WIN_PRE) & MASK32 == sidx and not event.finished():
                target = event
                break
        if target is None:
            return
        self.counts["overrun"] += 1
        if not target.started:
            target.overrun_all = True
            target.overrun_at = cycle
            target.done_cycle = cycle
            self.pending -= target.charge
            return
        for c in range(NUM_CH):
            ch = target.channels[c]
            if target.ch_en >> c & 1 and not ch.final:
                ch.flags = FLAG_OVERRUN
                ch.amp = ch.chi2 = ch.delay = ch.baseline = 0
                self.mark_final(target, c, cycle)
        # A retry not yet offered is dropped and its hold given back. One already offered is
        # taken by the ring and its result is dropped.
        for pid, retry in list(self.retries.items()):
            if retry.event is target and retry.offered_at is None:
                retry.ended_at = cycle
                del self.retries[pid]
                self.ids.pop(pid)
                self.reruns.discard(pid)
                self.stat_fail.discard(pid)
                self.held.remove(retry.channel)
                self.release_due.append((retry.channel, cycle + 1, cycle + CANCEL_RELEASE_SPAN))
                self.counts["retries_cancelled"] += 1
        if target is self.active:
            self.stopped = True
            self.remaining = []
            self.active_charge = 0
            if self.pass_ready is not None and self.pass_ready[1] == cycle:
                channel = self.pass_ready[0]
                self.pass_ready = None
                self.held.remove(channel)
                self.release_due.append((channel, cycle + 1, cycle + 3))
            if self.hold_out is None and self.pass_ready is None:
                self.idle_from = cycle + 1
                self.active = None

    def degraded_at(self, cycle):
        mask = 0
        for at, value in self.degraded_changes:
            if at <= cycle:
                mask = value
            else:
                break
        return mask

    # CYCLE LOOP
    def run(self, lines):
        by_cycle = defaultdict(list)
        for cycle, kind, fields in lines:
            by_cycle[cycle].append((kind, fields))
        self.degraded_changes = [(c, f[0]) for c, k, f in lines if k == "DG"]
        evaluation = None
        end_seen = False
        previous = None
        for cycle in sorted(by_cycle):
            if previous is not None and not self.in_reset:
                evaluation = self.quiet_cycles(previous + 1, cycle, evaluation)
            previous = cycle
            items = by_cycle[cycle]
            kinds = defaultdict(list)
            for kind, fields in items:
                kinds[kind].append(fields)
            for fields in kinds["RST"]:
                if fields[0] == 0:
                    self.counts["resets"] += 1
                    self.counts["retries_at_reset"] += len(self.retries)
                    if self.in_flush(cycle):
                        self.counts["resets_in_flush"] += 1
                    self.close_pulses(cycle - 1)
                    self.in_reset = True
                    self.epoch += 1
                    self.reset_state()
                else:
                    self.in_reset = False
            if self.in_reset:
                continue
            self.begin_watch(cycle, kinds)
            self.apply_arrivals(cycle)
            self.check_due(cycle, kinds)
            self.lock_before = self.dut_lock
            for fields in kinds["LK"]:
                self.dut_lock = (fields[0], fields[1])
            for fields in kinds["TF"]:
                self.upsets.append(cycle + 1)
                self.counts["copy_upsets"] += 1
            self.tmr_seen += [cycle] * len(kinds["TE"])
            # period start and raise
            for fields in kinds["PS"]:
                self.now_abs += (fields[0] - self.now) & MASK32
                self.now = fields[0]
                self.period_starts.append((cycle, self.now))
                self.raise_busy()
            self.apply_cuts(cycle)
            for fields in kinds["PW"]:
                self.on_withdraw(cycle, fields[0], fields[1], fields[2])
            # records and results
            for fields in kinds["RH"]:
                self.on_record(cycle, fields)
            for fields in kinds["ST"]:
                if self.stat_in_order(cycle, fields[0]):
                    self.on_stat(cycle, fields[0], signed(fields[1], 14), fields[2], fields[3],
                                 fields[4])
            for fields in kinds["RS"]:
                if self.result_in_order(cycle, fields[0]):
                    self.on_result(cycle, *fields[:6])
            for fields in kinds["HD"]:
                self.on_hold_done(cycle, fields[0], fields[1])
            for fields in kinds["PO"]:
                self.on_offer(cycle, fields[0], fields[1], fields[2])
            for fields in kinds["PA"]:
                self.on_pass(cycle, fields[0], fields[1], fields[2])
            for fields in kinds["HQ"]:
                self.on_hold_request(cycle, fields[0])
            for fields in kinds["RL"]:
                self.on_release(cycle, fields[0])
            self.watch_step(cycle)
            self.check_flush_lines(cycle, kinds)
            if kinds["OV"]:
                self.on_overrun(cycle)
            if evaluation is not None and evaluation[0] == cycle - 1:
                self.try_start(cycle, evaluation[1])
            evaluation = None
            if kinds["PS"]:
                result = self.evaluate(cycle)
                if result is not None:
                    evaluation = (cycle, result)
            for fields in kinds["EV"]:
                self.on_event(cycle, *fields[:4])
            for fields in kinds["MK"]:
                self.probe(cycle, fields[0])
            self.skip_step(cycle)
            self.expect_next(cycle)
            for kind in ("RT", "CF"):
                self.pulses_seen[kind] += [cycle] * len(kinds[kind])
            self.check_status(cycle, kinds)
            self.counts["stats_lost"] += len(kinds["SL"])
            if kinds["DR"]:
                self.counts["drain_checks"] += 1
                self.check_drained(cycle)
            if kinds["END"]:
                end_seen = True
                self.check_drained(cycle)
                self.close_pulses(cycle)
                self.compare_pulses(cycle)
                if sorted(self.tmr_seen) != sorted(self.upsets):
                    self.error(cycle, f"tmr_err in cycles {sorted(self.tmr_seen)[:8]}, expected "
                               f"{sorted(self.upsets)[:8]}")
        if not end_seen:
            self.error(0, "log has no END line")

    def quiet_cycles(self, first, stop, evaluation):
        """Cycles without log lines still start events and move the start pointer. Once nothing
        else is due, only the watchdog's count moves, so the cycles up to the one in which it
        would expire are counted at once."""
        cycle = first
        while cycle < stop:
            quiet = defaultdict(list)
            self.begin_watch(cycle, quiet)
            self.apply_arrivals(cycle)
            self.check_due(cycle, quiet)
            self.apply_cuts(cycle)
            self.watch_step(cycle)
            self.check_flush_lines(cycle, quiet)
            if evaluation is not None and evaluation[0] == cycle - 1:
                self.try_start(cycle, evaluation[1])
                evaluation = None
            before = self.open_index
            self.skip_step(cycle)
            self.expect_next(cycle)
            self.lock_history.append(self.oldest_unfinished())
            self.lock_history = self.lock_history[-(LOCK_LAG + 1):]
            if (evaluation is None and before == self.open_index and cycle - first > LOCK_LAG and
                    not self.arrivals and not self.watch_busy(cycle)):
                if not (self.take_order or self.offer_open):
                    break
                skip = min(stop - cycle - 1, WD_CYCLES - self.wd_count)
                self.wd_count += skip
                self.kept_count += skip
                self.note_kept()
                cycle += skip + 1
                continue
            cycle += 1
        return evaluation

    # WATCHDOG
    def in_flush(self, cycle):
        return self.flush_from <= cycle <= self.flush_until

    def watch_busy(self, cycle):
        return (self.wd_count >= WD_CYCLES or cycle <= self.flush_until + 1 or self.parked or
                self.hold_due is not None or self.pick_due is not None or
                self.offer_due is not None or bool(self.cuts))

    def begin_watch(self, cycle, kinds):
        """State of the watchdog at the start of a cycle, and whether a pass is offered in it."""
        self.flight_before = len(self.take_order)
        self.progress = False
        self.order_broken = False
        self.second_failure = False
        self.period_now = bool(kinds["PS"])
        offered = self.offer_open
        if kinds["PW"]:
            offered = False
        if kinds["PO"]:
            offered = True
        if self.in_flush(cycle):
            if kinds["PO"]:
                self.error(cycle, "pass offered during a flush")
            offered = False
        self.offered = offered
        self.offer_open = offered

    def stat_in_order(self, cycle, pid):
        if self.in_flush(cycle):
            self.counts["ignored_in_flush"] += 1
            return False
        waiting = [entry for entry in self.take_order if entry[1] is None]
        if waiting and waiting[0][0] == pid:
            waiting[0][1] = cycle
            self.progress = True
            return True
        self.order_broken = True
        self.counts["stats_out_of_order"] += 1
        return False

    def result_in_order(self, cycle, pid):
        """A result is in order only for the oldest pass whose stat came in an earlier cycle."""
        if self.in_flush(cycle):
            self.counts["ignored_in_flush"] += 1
            return False
        head = self.take_order[0] if self.take_order else None
        if head is not None and head[0] == pid and head[1] is not None and head[1] < cycle:
            self.take_order.pop(0)
            self.progress = True
            return True
        self.order_broken = True
        if head is not None and head[0] == pid:
            self.counts["results_ahead_of_stat"] += 1
        else:
            self.counts["results_out_of_order"] += 1
        return False

    def note_kept(self):
        """A count kept while nothing is in flight or offered would have expired here."""
        if self.kept_count >= WD_CYCLES and self.wd_count < WD_CYCLES:
            self.counts["idle_clears_that_matter"] += 1
            self.kept_count = -NEVER

    def watch_step(self, cycle):
        """An order fault or a second failure expires at once. A stall expires in the cycle in
        which the count of cycles without progress has reached WD_CYCLES. The count grows in
        every cycle that begins with a pass in flight or has one offered, and is cleared by
        progress, by an expiry and by a cycle with neither."""
        watching = bool(self.flight_before) or self.offered
        stalled = self.wd_count >= WD_CYCLES
        if self.order_broken or self.second_failure or stalled:
            if self.second_failure and not self.order_broken:
                self.counts["expiries_second_failure"] += 1
            if stalled and not self.order_broken and not self.second_failure:
                self.counts["expiries_stalled"] += 1
                if self.storm_starts > STORM_STARTS:
                    self.counts["stalls_after_period_storm"] += 1
            self.apply_expiry(cycle)
            self.wd_count = 0
            self.kept_count = 0
            self.storm_starts = 0
        elif self.progress:
            self.wd_count = 0
            self.kept_count = 0
            self.storm_starts = 0
        elif not watching:
            self.wd_count = 0
        else:
            self.wd_count += 1
            self.kept_count += 1
            if self.period_now:
                self.storm_starts += 1
        self.note_kept()
        if self.in_flush(cycle) and self.pass_ready is not None:
            self.parked = True

    def apply_expiry(self, cycle):
        self.counts["expiries"] += 1
        if self.offered and not self.progress:
            self.counts["expiries_with_offer"] += 1
        if len(self.take_order) > 1:
            self.counts["expiries_two_in_flight"] += 1
        self.wd_due.append(cycle + 1)
        self.flush_due += [(cycle + 1, 1), (cycle + FLUSH + 1, 0)]
        self.flush_from = cycle + 1
        self.flush_until = cycle + SCHEDULER_FLUSH
        for event in self.slot_event:
            if event is not None and not event.finished():
                event.expired = True
        # The pending pass waits behind the re-runs, and a re-run offered and not taken waits
        # again behind the others.
        if self.pass_ready is not None:
            self.parked = True
        for retry in self.retries.values():
            if retry.offered_at is not None:
                retry.offered_at = None
                retry.behind = True
                retry.failed_at = cycle
                self.counts["retries_withdrawn_at_expiry"] += 1
        failures = 0
        releases = 0
        for pid, _ in self.take_order:
            if pid not in self.ids:
                self.error(cycle, f"pass id {pid} in flight at the expiry is not known")
                continue
            event, channel, held_from = self.ids[pid]
            ch = event.channels[channel]
            live = not ch.final
            rerun = pid in self.reruns
            self.stat_fail.discard(pid)
            if live:
                self.pulses_due["CF"].append(cycle + 1)
                failures += 1
            if live and not rerun:
                # the cut run leaves nothing, and the re-run waits like any other
                self.reruns.add(pid)
                retry = Retry(pid, event, channel, cycle)
                self.retries[pid] = retry
                self.retry_log.append(retry)
                event.retried += 1
                ch.flags = (ch.flags | FLAG_RETRIED) & ~(FLAG_SAT | FLAG_UNCORR)
                ch.baseline = 0
                self.counts["expiry_retries"] += 1
                continue
            self.ids.pop(pid)
            self.reruns.discard(pid)
            if channel in self.held:
                self.held.remove(channel)
            self.release_due.append((channel, cycle + 1, cycle + CANCEL_RELEASE_SPAN))
            releases += 1
            if not live:
                self.counts["expiry_dropped"] += 1
                continue
            degraded = any(self.degraded_at(c) >> channel & 1 for c in range(held_from, cycle + 1))
            ch.flags = FLAG_RETRIED | FLAG_CHECK_FAIL | (FLAG_DEGRADED if degraded else 0)
            ch.amp = ch.chi2 = ch.delay = ch.baseline = 0
            self.counts["expiry_final"] += 1
            self.mark_final(event, channel, cycle)
        self.take_order = []
        if failures >= 3 and releases >= 2:
            self.counts["expiries_with_three_failures_and_releases"] += 1

    def retry_state(self, cycle):
        """The dispatcher holds a picked re-run in this cycle."""
        return any(r.offered_at is not None and r.offered_at <= cycle
                   for r in self.retries.values())

    def check_flush(self, cycle, kinds):
        """Re-runs picked during a flush are cut at the read deadline or shown after it."""
        if not self.flush_from <= cycle <= self.flush_until + 1:
            return
        shown = False
        for retry in self.retries.values():
            if retry.offered_at is not None and retry.offered_at < cycle:
                if self.pass_late(cycle, retry.event.t):
                    self.cuts.append(("retry_flush", retry))
                else:
                    shown = True
        if cycle == self.flush_until + 1 and shown:
            if not kinds["PO"]:
                self.error(cycle, "re-run not shown after the flush")
            else:
                self.counts["offers_after_flush"] += 1

    def check_parked(self, cycle, kinds):
        """A pass held back by a flush is offered once no re-run waits or is held, and is cut at
        the read deadline in any cycle the dispatcher holds it."""
        if not self.parked:
            return
        if self.pass_ready is None:
            self.parked = False
            return
        if self.retry_state(cycle) or cycle <= self.pass_ready[1]:
            return
        if self.pass_late(cycle, self.hold_event.t):
            if cycle > self.pass_ready[1] + 1:
                self.cuts.append(("pass_parked", None))
            return
        if self.in_flush(cycle):
            return
        waiting = [r for r in self.retries.values() if r.failed_at <= cycle - 1]
        offered = [f for f in kinds["PO"] if f[0] not in self.retries]
        if waiting:
            if offered:
                self.error(cycle, "held pass offered while re-runs wait")
            return
        if not offered:
            self.error(cycle, "held pass not offered after the flush and the re-runs")
        else:
            self.counts["held_passes_offered"] += 1
        self.parked = False

    def check_flush_lines(self, cycle, kinds):
        if (cycle in self.wd_due) != bool(kinds["WD"]):
            self.error(cycle, f"wdog_o {bool(kinds['WD'])}, expected {cycle in self.wd_due}")
        expected = sorted(v for c, v in self.flush_due if c == cycle)
        seen = sorted(f[0] for f in kinds["FL"])
        if expected != seen:
            self.error(cycle, f"flush_o changes {seen}, expected {expected}")

    # COUNTER PULSES
    def close_pulses(self, last):
        """Pulses due up to the last cycle before a reset or the end are expected. Check
        failures of one cycle leave one per cycle."""
        queued = []
        for due in sorted(self.pulses_due["CF"]):
            queued.append(max(due, queued[-1] + 1) if queued else due)
        self.pulses_due["CF"] = queued
        for kind in ("RT", "CF"):
            self.pulses_expected[kind] += [c for c in self.pulses_due[kind] if c <= last]
            self.pulses_due[kind] = []

    def compare_pulses(self, cycle):
        for kind in ("RT", "CF"):
            seen = sorted(self.pulses_seen[kind])
            expected = sorted(self.pulses_expected[kind])
            self.counts[f"pulses_{kind}"] = len(seen)
            if seen != expected:
                extra = sorted(set(seen) - set(expected))[:4]
                missing = sorted(set(expected) - set(seen))[:4]
                self.error(cycle, f"{kind} pulses {len(seen)} expected {len(expected)}, "
                           f"extra {extra} missing {missing}")

    # DISPATCHER PROGRESS
    def expect_next(self, cycle):
        """From the state after this cycle, the dispatcher picks a waiting retry or asks for the
        next hold in the following cycle, and a picked retry is offered a cycle later."""
        self.hold_due = None
        if self.pick_due is not None:
            return
        holding = any(r.offered_at is not None for r in self.retries.values())
        choosing = self.hold_out is None and self.pass_ready is None and not holding
        parked = (self.parked and self.pass_ready is not None and not holding and
                  not self.pass_late(cycle + 1, self.hold_event.t))
        if not (choosing or parked):
            return
        waiting = [r.pid for r in self.retries.values()
                   if r.offered_at is None and r.failed_at <= cycle]
        if waiting:
            self.pick_due = (cycle + 2, set(waiting))
        elif (choosing and self.active is not None and self.remaining and not self.stopped and
              len(self.ids) < NUM_IDS):
            self.hold_due = cycle + 1

    def check_due(self, cycle, kinds):
        if (self.hold_due == cycle and self.active is not None and
                self.pass_late(cycle, self.active.t)):
            # The dispatcher cuts the rest of the event where it would ask for the next hold.
            self.hold_due = None
            if kinds["HQ"]:
                self.error(cycle, f"hold of set {kinds['HQ'][0][0]} after the read deadline")
            self.cuts.append(("select", None))
        if self.hold_due == cycle:
            self.hold_due = None
            if not kinds["HQ"]:
                self.error(cycle, f"no hold request for channel {self.remaining[:1]}")
            else:
                self.counts["holds_timed"] += 1
        if self.pick_due is not None and self.pick_due[0] == cycle:
            waiting = [pid for pid in self.pick_due[1] if pid in self.retries]
            self.pick_due = None
            offered = [f[0] for f in kinds["PO"]]
            first = self.first_pick(waiting) if waiting else None
            if waiting and self.pass_late(cycle, self.retries[first].event.t):
                if offered:
                    self.error(cycle, f"retry offered (offers {offered}) after the read deadline")
                self.cuts.append(("retry", self.retries[first]))
            elif waiting and self.in_flush(cycle):
                self.retries[first].offered_at = cycle
                self.counts["retry_offers_held"] += 1
            elif waiting and offered != [first]:
                self.error(cycle, f"retry of id {first} not offered (offers {offered})")
            elif waiting:
                self.counts["retry_offers_timed"] += 1
        if self.offer_due == cycle:
            self.offer_due = None
            if self.pass_ready is not None and self.pass_late(cycle, self.hold_event.t):
                if kinds["PO"]:
                    self.error(cycle, "pass offered after the read deadline")
                self.cuts.append(("pass", None))
        self.check_flush(cycle, kinds)
        self.check_parked(cycle, kinds)

    def on_release(self, cycle, channel):
        for index, (ch, lo, hi) in enumerate(self.release_due):
            if ch == channel and lo <= cycle <= hi:
                self.release_due.pop(index)
                self.counts["releases"] += 1
                return
        self.error(cycle, f"unexpected release of set {channel}")

    def check_status(self, cycle, kinds):
        for ch, lo, hi in self.release_due:
            if hi < cycle:
                self.error(cycle, f"release of set {ch} missing")
                self.release_due = [r for r in self.release_due if r[2] >= cycle]
                break
        for fields in kinds["SN"]:
            expected = self.seq if not kinds["EV"] else (self.seq - 1) & MASK32
            if fields[0] != expected:
                self.error(cycle, f"seq_next {fields[0]} expected {expected}")
        for due in [d for d in self.cycles_due if d[0] < cycle]:
            if due[1] != self.dut_cycles:
                self.error(cycle, f"event_cycles {self.dut_cycles} expected {due[1]}")
        self.cycles_due = [d for d in self.cycles_due if d[0] >= cycle]
        for fields in kinds["EC"]:
            matches = [d for d in self.cycles_due if d[0] == cycle and d[1] == fields[0]]
            if not matches and fields[0] != 0:
                self.error(cycle, f"event_cycles {fields[0]} not expected")
            self.dut_cycles = fields[0]
            self.counts["event_cycles"] += 1
        for due in [d for d in self.cycles_due if d[0] == cycle]:
            if due[1] != self.dut_cycles:
                self.error(cycle, f"event_cycles {self.dut_cycles} expected {due[1]}")
        self.cycles_due = [d for d in self.cycles_due if d[0] > cycle]
        expected = self.oldest_unfinished()
        self.lock_history.append(expected)
        self.lock_history = self.lock_history[-(LOCK_LAG + 1):]
        valid, sidx = self.dut_lock
        seen = sidx if valid else None
        if seen not in self.lock_history and len(self.lock_history) > LOCK_LAG:
            self.error(cycle, f"lock {seen} expected one of {self.lock_history}")

    def check_drained(self, cycle):
        if self.entries or self.arrivals:
            self.error(cycle, f"{len(self.entries)} queue entries left at the end")
        if self.release_due:
            self.error(cycle, "releases still due at the end")
        if self.retries:
            self.error(cycle, f"retries of ids {sorted(self.retries)} still pending at the end")


def parse(path):
    lines = []
    present_at = {}
    epoch = 0
    with open(path) as log:
        for raw in log:
            parts = raw.split()
            cycle = int(parts[0])
            kind = parts[1]
            fields = [int(x) for x in parts[2:]]
            if kind == "RST" and fields[0] == 0:
                epoch += 1
            if kind == "RP":
                present_at.setdefault((epoch, fields[0]), cycle)
                continue
            if kind in ("ST", "RS"):
                cycle += ARRIVAL_LAG
            lines.append((cycle, kind, fields))
    return lines, present_at


NEEDED_WATCHDOG = ("expiries_stalled", "expiries_two_in_flight", "expiries_with_offer",
                   "expiry_retries", "expiry_final", "results_out_of_order", "stats_out_of_order",
                   "results_ahead_of_stat", "expiries_second_failure",
                   "expiries_with_three_failures_and_releases", "stalls_after_period_storm",
                   "offers_after_flush", "retry_offers_held", "reruns_ahead_of_held_pass",
                   "held_passes_offered", "retries_withdrawn_at_expiry", "withdrawn_reruns_taken",
                   "overruns_at_expiry", "latest_pileup_after_pause")
NEEDED_C = ("refused_by_reserve", "refused_at_reserve_edge", "admitted_at_reserve_edge",
            "claims_beyond_pass_reserve", "offers_in_last_period", "taken_at_deadline_edge",
            "offers_withdrawn", "retry_offers_withdrawn", "retries_cut_at_pick",
            "passes_cut_at_hold", "passes_cut_before_hold", "copy_upsets",
            "resets_in_flush", "idle_clears_that_matter") + NEEDED_WATCHDOG
NEEDED_R = ("raw_admitted_at_edge_tail", "raw_refused_at_edge_tail", "raw_admitted_at_edge_r",
            "raw_refused_at_edge_r", "raw_refused", "retries", "pileup",
            "copy_upsets") + NEEDED_WATCHDOG


def check(build, tag, needed):
    log = build / f"sim_log_{tag}.txt"
    if not log.exists():
        print(f"FAIL: no simulation log {log.name}")
        return False
    lines, present_at = parse(log)
    checker = Checker(present_at, raw_variant=(tag == "r"))
    checker.run(lines)
    summary = ", ".join(f"{k} {v}" for k, v in sorted(checker.counts.items()))
    print(f"sched reference -{tag.upper()}: {summary}")
    if checker.errors:
        print(f"FAIL -{tag.upper()}: {len(checker.errors)} mismatches")
        return False
    if checker.counts["records"] == 0:
        print(f"FAIL -{tag.upper()}: no records checked")
        return False
    for name in needed:
        if checker.counts[name] == 0:
            print(f"FAIL -{tag.upper()}: no case of {name}")
            return False
    return True


def main():
    build = Path(sys.argv[1])
    passed_c = check(build, "c", NEEDED_C)
    passed_r = check(build, "r", NEEDED_R)
    if not (passed_c and passed_r):
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
