#!/usr/bin/env python3

import bisect
import sys
from pathlib import Path

NUM_CH = 12
MASK32 = (1 << 32) - 1
WORDS = 1024
PRE_WORDS = 128
WIN_WORDS = 512
SCRUB_INTERVAL = 5  # as set by tb_ring
LOSS = 6  # an error found this close before a reset may lose its pulse
LOG_DEPTH = 8
LOST_MAX = 65535
LOG_DELAY = 4  # grant of a read to the edge that adds its entry
READERS = {"w": 1, "p": 2, "s": 3, "r": 0}  # reader codes of a log entry
ORDER = "wpsr"  # order of the entries of one cycle
RAW_LAG = 3587  # period in which a window's first word is rewritten
RAW_BEATS = NUM_CH * 2 * WIN_WORDS
RAW_LIMIT = 100 * 128 - 55  # cycles a readout may take on a ready sink
FLUSH = 16  # cycles of a datapath flush
FLUSH_LAG = 1  # cycles from flush_i to the flush of the readers
RAW_COPY_KINDS = (6, 7, 8)  # one copy of the raw readout's voted sequencing state
READ_COPY_KINDS = (13, 14, 15)  # one copy of the window reader's voted read position
READ_BITS = 23

# (64,57) EXTENDED HAMMING
# Bit 0 is the overall parity, check bit k is at bit 2^k, and data bit j at the j-th position
# that is not a power of two, counted upwards from 3.
DATA_POS = [p for p in range(3, 64) if p & (p - 1)]
assert len(DATA_POS) == 57


def encode(data):
    code = 0
    for j, p in enumerate(DATA_POS):
        if (data >> j) & 1:
            code |= 1 << p
    syndrome = 0
    for p in range(1, 64):
        if (code >> p) & 1:
            syndrome ^= p
    for k in range(6):
        if (syndrome >> k) & 1:
            code |= 1 << (1 << k)
    if bin(code).count("1") & 1:
        code |= 1
    return code


def decode(code):
    """Returns data, corrected, uncorrectable. A double error passes the stored data bits."""
    syndrome = 0
    for p in range(1, 64):
        if (code >> p) & 1:
            syndrome ^= p
    odd = bin(code).count("1") & 1
    if odd:
        code ^= 1 << syndrome
    data = 0
    for j, p in enumerate(DATA_POS):
        data |= ((code >> p) & 1) << j
    return data, bool(odd), bool(not odd and syndrome)


def signed(v, w):
    v &= (1 << w) - 1
    return v - (1 << w) if v >> (w - 1) else v


def lanes_of(data):
    return [signed(data >> (14 * l), 14) for l in range(4)], (data >> 56) & 1


def kind_of(code):
    _, cor, unc = decode(code)
    return "single" if cor else "double" if unc else "clean"


class ScrubModel:
    """The scrub as the ring note states it. Visits start at least SCRUB_INTERVAL cycles apart,
    and never before the previous one ends, in address order with the channel counting fastest. A
    word outside its ring's written span is skipped. A covered word is read after the pass
    readers, and a single error is written back from four cycles after the read, again after the
    pass readers and only in a cycle without a ring write, unless the writer wrote the word in
    between. The raw readout never holds the scrub."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.state = "wait"
        self.timer = SCRUB_INTERVAL - 1
        self.ch = 0
        self.addr = 0
        self.first = [0] * NUM_CH
        self.span = [0] * NUM_CH
        self.cancel = False
        self.code = None
        self.read_cycle = None
        self.visit_start = None

    def covered(self, ch, addr):
        return ((addr - self.first[ch]) & (WORDS - 1)) < self.span[ch]

    def note_write(self, ch, addr):
        if self.span[ch] == 0:
            self.first[ch] = addr
            self.span[ch] = 1
        else:
            off = (addr - self.first[ch]) & (WORDS - 1)
            if off >= self.span[ch]:
                self.span[ch] = off + 1

    def step(self, cyc, mem, busy, writer_words):
        """One cycle. Returns a dict of what the scrub does in it."""
        out = {}
        st = self.state
        take = st == "wait" and self.timer == 0
        done = False
        nxt = st
        ch, addr = self.ch, self.addr
        if st == "wait":
            if take:
                if self.covered(ch, addr):
                    nxt = "read"
                    self.visit_start = cyc + 1
                else:
                    done = True
                    out["skip"] = (ch, addr)
        elif st == "read":
            out["request"] = (ch, addr, int(not busy(ch)))
            if not busy(ch):
                self.code = mem[ch].get(addr)
                self.read_cycle = cyc
                out["read"] = (ch, addr, self.code)
                nxt = "sent"
        elif st == "sent":
            nxt = "return"
        elif st == "return":
            nxt = "check"
        elif st == "check":
            kind = kind_of(self.code)
            out["found"] = kind
            if kind == "single":
                nxt = "fix"
            else:
                done = True
        elif st == "fix":
            if self.cancel:
                out["cancel"] = (ch, addr, self.read_cycle)
                done = True
            elif not busy(ch) and not writer_words:
                data = decode(self.code)[0]
                out["fix"] = (ch, addr, encode(data), self.read_cycle)
                done = True

        if st == "read":
            self.cancel = False
        elif (ch, addr) in writer_words:
            self.cancel = True
        if take:
            self.timer = SCRUB_INTERVAL - 1
        elif self.timer:
            self.timer -= 1
        if done:
            if st != "wait":
                out["visit"] = cyc - self.visit_start + 1
            self.state = "wait"
            if self.ch == NUM_CH - 1:
                self.ch = 0
                self.addr = (self.addr + 1) & (WORDS - 1)
                if self.addr == 0:
                    out["walk"] = True
            else:
                self.ch += 1
        else:
            self.state = nxt
        return out


class Failure:
    def __init__(self):
        self.count = 0

    def __call__(self, msg):
        self.count += 1
        if self.count <= 30:
            print("check: " + msg)


def read_rows(path, conv):
    rows = []
    with open(path) as f:
        for line in f:
            if line.strip():
                rows.append(conv(line.split()))
    return rows


def check_log(run, fail, reports, reset_cycles, last_cycle):
    """Model of the ring error log. Every double error found by a read adds an entry at the end
    of the fourth cycle after its grant, so that it is readable from the fifth. Entries of one
    cycle go in reader order (window, baseline, scrub, raw readout), and one that finds eight
    entries held, counted before a read of the same cycle, is lost and counted in LOST, which
    saturates. A read removes the oldest entry. A reset empties the log, clears LOST, and drops
    the reports of reads granted in the four cycles before it."""
    tries = {}
    presets = {}
    got_states = []
    for line in open(run / "log.txt"):
        f = line.split()
        if f[1] == "try":
            tries[int(f[0])] = tuple(int(x) for x in f[2:])
        elif f[1] == "preset":
            presets[int(f[0])] = int(f[2])
        else:
            got_states.append((int(f[0]), int(f[2]), int(f[3])))
    resets = set(reset_cycles)
    at_edge = {}
    dropped = 0
    for edge, reader, ch, word in reports:
        if any(r in resets for r in range(edge - LOG_DELAY + 1, edge + 1)):
            dropped += 1
            continue
        at_edge.setdefault(edge, []).append((ORDER.index(reader), READERS[reader], ch, word))
    fifo = []
    lost = 0
    exp_states = []
    prev = None
    cover = dict(two_readers=0, window_and_baseline=0, scrub_added=0, lost_before_preset=0,
                 lost_while_read=0, saturated=0, reset_with_entries=0, read_of_empty=0,
                 reads=0, dropped_by_reset=dropped, scrub_added_last_channel=0, raw_added=0,
                 raw_with_another=0)
    bad = 0
    for c in range(0, last_cycle + 1):
        if c in resets:
            if fifo:
                cover["reset_with_entries"] += 1
            fifo = []
            lost = 0
        if c in presets:
            lost = presets[c]
        state = (len(fifo), lost)
        if c >= 1 and state != prev:
            exp_states.append((c,) + state)
            prev = state
        if c in resets:
            continue
        pop = False
        if c in tries:
            valid, reader, ch, word = tries[c]
            if valid != int(bool(fifo)) or (fifo and (reader, ch, word) != fifo[0]):
                bad += 1
                if bad <= 5:
                    fail("log read in cycle %d returned %s, expected %s"
                         % (c, tries[c], fifo[0] if fifo else "no entry"))
            if fifo:
                pop = True
                cover["reads"] += 1
            else:
                cover["read_of_empty"] += 1
        entries = [e[1:] for e in sorted(at_edge.get(c, []))]
        if len(entries) > 1:
            cover["two_readers"] += 1
            if {e[0] for e in entries} >= {1, 2}:
                cover["window_and_baseline"] += 1
            if 0 in {e[0] for e in entries}:
                cover["raw_with_another"] += 1
        room = LOG_DEPTH - len(fifo)
        for e in entries:
            if room:
                fifo.append(e)
                room -= 1
                cover["scrub_added"] += e[0] == 3
                cover["raw_added"] += e[0] == 0
                cover["scrub_added_last_channel"] += e[0] == 3 and e[1] == NUM_CH - 1
            else:
                if not presets or c < min(presets):
                    cover["lost_before_preset"] += 1
                cover["lost_while_read"] += pop
                lost = min(lost + 1, LOST_MAX)
                cover["saturated"] += lost == LOST_MAX
        if pop:
            fifo.pop(0)
    if got_states != exp_states:
        n = next((k for k, (g, e) in enumerate(zip(got_states, exp_states)) if g != e),
                 min(len(got_states), len(exp_states)))
        fail("log count and LOST differ from change %d of %d: got %s expected %s"
             % (n, len(exp_states), got_states[n:n + 3], exp_states[n:n + 3]))
    print("check: log %d reports, %d dropped by a reset, %d reads, preset %s"
          % (len(reports), dropped, cover["reads"], presets))
    for name, count in cover.items():
        print("check: log case %-20s %d" % (name, count))
        if count == 0:
            fail("log case %s not covered" % name)


def raw_value(lanes, half):
    return ((lanes[2 * half + 1] & 0xFFFF) << 16) | (lanes[2 * half] & 0xFFFF)


def check_raw(fail, raw_log, raw_expect, raw_reads, snapshots, reset_cycles, req_cycles, access):
    """Every readout reads its twelve windows in record order and sends the decoded samples, two
    per beat. A channel gets raw overrun when one of its reads is granted in or after period
    T + 3587, compared modulo 2^32, and raw uncorrectable when one of its reads decodes a double
    error. Samples of a channel without overrun must also equal its window as stored when the
    readout was accepted. A reset ends a readout and nothing of it leaves afterwards."""
    readouts = []
    for cyc, kind, f in raw_log:
        if kind == "accept":
            readouts.append(dict(cycle=cyc, t=int(f[0]), reads=[], beats=[]))
        elif not readouts:
            fail("raw %s in cycle %d before any request" % (kind, cyc))
        elif kind == "read":
            readouts[-1]["reads"].append((cyc, int(f[0]), int(f[1]), int(f[2])))
        else:
            readouts[-1]["beats"].append((cyc, int(f[0], 16), int(f[1]), int(f[2], 16),
                                          int(f[3], 16)))
    if len(readouts) != len(raw_expect):
        fail("%d raw readouts accepted, %d requested" % (len(readouts), len(raw_expect)))
    cover = dict(waited=0, straddle=0, unc=0, ovr=0, cut=0, after_reset=0, modes=0,
                 timed_with_pass=0)
    pass_reads = {}  # cycle -> channels granted to a window or baseline read
    for cyc, kind, ch, _, gnt in access:
        if kind in "wp" and gnt:
            pass_reads.setdefault(cyc, set()).add(ch)
    modes = set()
    durations = []
    for n, (ro, exp) in enumerate(zip(readouts, raw_expect)):
        row, mode, ovr_set, ovr_clear, unc_set, timed = exp
        t = ro["t"]
        first = ((t - 512) >> 2) & (WORDS - 1)
        order = [(c, (first + j) & (WORDS - 1)) for c in range(NUM_CH) for j in range(WIN_WORDS)]
        cut = min([r for r in reset_cycles if r > ro["cycle"]], default=None)
        if cut is not None and any(c >= cut for c, *_ in ro["reads"] + ro["beats"]):
            late = [c for c, *_ in ro["reads"] + ro["beats"] if c >= cut]
            fail("raw %d: %d reads or beats after the reset in cycle %d" % (n, len(late), cut))
        if any(r - ro["cycle"] in (-4, -3) for r in reset_cycles):
            cover["after_reset"] += 1
        if ro["cycle"] > req_cycles[n] + 2:
            cover["waited"] += 1
        got_order = [(ch, addr) for _, ch, addr, _ in ro["reads"]]
        complete = len(ro["beats"]) == RAW_BEATS and ro["beats"][-1][2] == 1
        if got_order != order[:len(got_order)] or (complete and got_order != order):
            fail("raw %d: reads %d words out of order" % (n, len(got_order)))
            continue

        # expected trailer from the reads
        exp_ovr = 0
        exp_unc = 0
        lanes = []
        bad_words = set()  # the beats of a double error are not defined
        before = 0
        after = 0
        for cyc, ch, addr, now in ro["reads"]:
            if cyc not in raw_reads:
                fail("raw %d: read in cycle %d not modelled" % (n, cyc))
                lanes.append([0, 0, 0, 0])
                continue
            _, _, data, _, unc = raw_reads[cyc]
            if unc:
                bad_words.add(len(lanes))
            if ((now - t - RAW_LAG) & MASK32) < (1 << 31):
                exp_ovr |= 1 << ch
                after |= 1 << ch
            else:
                before |= 1 << ch
            exp_unc |= int(unc) << ch
            lanes.append(lanes_of(data)[0])
        cover["straddle"] += bin(before & after).count("1")

        # beats
        snap = snapshots[ro["cycle"]]
        bad = 0
        for b, (cyc, data, last, unc, ovr) in enumerate(ro["beats"]):
            ch = b // (2 * WIN_WORDS)
            if b >= RAW_BEATS:
                fail("raw %d: more than %d beats" % (n, RAW_BEATS))
                break
            if last != int(b == RAW_BEATS - 1):
                fail("raw %d beat %d: last %d" % (n, b, last))
            if (exp_ovr >> ch) & 1 or (b >> 1) in bad_words:
                continue
            exp = raw_value(lanes[b >> 1], b & 1)
            code = snap[ch].get(order[b >> 1][1])
            stored = raw_value(lanes_of(decode(code)[0])[0], b & 1) if code is not None else None
            if data != exp or data != stored:
                bad += 1
                if bad <= 3:
                    fail("raw %d beat %d (channel %d): got %08x, read %08x, stored %s"
                         % (n, b, ch, data, exp, "%08x" % stored if stored is not None else "none"))
        if bad:
            fail("raw %d: %d wrong beats" % (n, bad))
        if not complete:
            if cut is None:
                fail("raw %d: %d beats and no last one" % (n, len(ro["beats"])))
            else:
                cover["cut"] += 1
                print("check: raw %d T %d cut by the reset after %d beats and %d reads"
                      % (n, t, len(ro["beats"]), len(ro["reads"])))
            continue
        modes.add(mode)
        got_unc, got_ovr = ro["beats"][-1][3:5]
        if (got_unc, got_ovr) != (exp_unc, exp_ovr):
            fail("raw %d trailer unc %03x ovr %03x, expected unc %03x ovr %03x"
                 % (n, got_unc, got_ovr, exp_unc, exp_ovr))
        if ((got_ovr & ovr_set) != ovr_set or (got_ovr & ovr_clear)
                or (got_unc & unc_set) != unc_set):
            fail("raw %d trailer unc %03x ovr %03x against the placement: ovr set %03x, clear %03x,"
                 " unc set %03x" % (n, got_unc, got_ovr, ovr_set, ovr_clear, unc_set))
        cover["unc"] += got_unc != 0
        cover["ovr"] += got_ovr != 0
        cycles = ro["beats"][-1][0] - ro["cycle"]
        print("check: raw %d T %d mode %d: %d cycles from request to last beat, trailer unc %03x"
              " ovr %03x" % (n, t, mode, cycles, got_unc, got_ovr))
        # pass reads granted on the channel the readout is reading
        shared = 0
        reads = ro["reads"]
        for k, (cyc, ch, _, _) in enumerate(reads):
            end = reads[k + 1][0] if k + 1 < len(reads) else cyc + 1
            shared += sum(1 for c in range(cyc, end) if ch in pass_reads.get(c, ()))
        print("check: raw %d: %d pass reads on the channel being read out" % (n, shared))
        if timed:
            durations.append(cycles)
            cover["timed_with_pass"] += shared >= WIN_WORDS
            if cycles > RAW_LIMIT:
                fail("raw %d takes %d cycles on a ready sink, limit %d" % (n, cycles, RAW_LIMIT))
    cover["modes"] = len(modes) >= 4
    if durations:
        print("check: raw readout on a ready sink at most %d cycles, limit %d"
              % (max(durations), RAW_LIMIT))
    for name, count in cover.items():
        print("check: raw case %-20s %d" % (name, count))
        if count == 0:
            fail("raw case %s not covered" % name)


def main():
    run = Path(sys.argv[1])
    fail = Failure()
    need = ["stim.txt", "passes.txt", "flips.txt", "beats.txt", "stats.txt", "accepts.txt",
            "offers.txt", "events.txt", "access.txt", "writes.txt", "stalls.txt", "dump.txt",
            "upsets.txt", "upset_passes.txt", "applied.txt", "log.txt", "raw.txt",
            "raw_reqs.txt", "raw_expect.txt", "flushes.txt", "flushes_applied.txt",
            "flush_expect.txt"]
    for name in need:
        if not (run / name).exists():
            print("check: %s missing" % name)
            sys.exit(1)

    stim = read_rows(run / "stim.txt", lambda r: [int(x, 16) for x in r])
    flips = read_rows(run / "flips.txt", lambda r: [int(x, 16) for x in r])
    accepts = read_rows(run / "accepts.txt", lambda r: [int(x) for x in r])
    beats = read_rows(run / "beats.txt", lambda r: [int(x) for x in r])
    stats = read_rows(run / "stats.txt", lambda r: [int(x) for x in r])
    offers = read_rows(run / "offers.txt", lambda r: [int(x) for x in r])
    events = read_rows(run / "events.txt", lambda r: (int(r[0]), r[1]))
    access = read_rows(run / "access.txt", lambda r: (int(r[0]), r[1], int(r[2]), int(r[3]),
                                                      int(r[4])))
    ram_writes = read_rows(run / "writes.txt", lambda r: (int(r[0]), int(r[1]), int(r[2]),
                                                          int(r[3], 16)))
    stalls = dict(read_rows(run / "stalls.txt", lambda r: (int(r[0]), int(r[1]))))
    dump = read_rows(run / "dump.txt", lambda r: (int(r[0]), int(r[1]), int(r[2], 16)))
    n_passes = len(read_rows(run / "passes.txt", lambda r: r))
    upsets = read_rows(run / "upsets.txt", lambda r: [int(x, 16) for x in r])
    upset_passes = dict(read_rows(run / "upset_passes.txt", lambda r: (int(r[0]), int(r[1]))))
    applied = read_rows(run / "applied.txt", lambda r: [int(x) for x in r])
    applied = [[c, k, b & 0xFF] for c, k, b in applied]
    upsets = [[r, k, b & 0xFF] for r, k, b in upsets]
    if [a[1:] for a in applied] != [u[1:] for u in upsets]:
        fail("register upsets applied %s, planned %s" % (applied, upsets))
    if len(accepts) != n_passes:
        fail("%d of %d passes accepted" % (len(accepts), n_passes))
    raw_log = read_rows(run / "raw.txt", lambda r: (int(r[0]), r[1], r[2:]))
    flush_rows = read_rows(run / "flushes_applied.txt", lambda r: [int(x) for x in r])
    # The ring registers flush_i, so its readers are flushed from the cycle after the first
    # cycle in which the testbench drives it.
    flush_starts = [r[0] + FLUSH_LAG for r in flush_rows]
    flush_kinds = [r[1] for r in flush_rows]
    planned = read_rows(run / "flushes.txt", lambda r: [int(x, 16) for x in r])
    if [r[1] for r in planned] != flush_kinds:
        fail("flushes applied %s, planned %s" % (flush_rows, planned))
    raw_expect = read_rows(run / "raw_expect.txt", lambda r: [int(x) for x in r])

    # ROWS AND CYCLES
    # Stimulus line i is row i + 1. Without waits row r is sampled by rising edge r. A row that
    # waited for a scrub read is applied as many cycles later as it waited, with idle cycles
    # between. Flips are keyed by row and land before the edge of its cycle.
    cycle_of_row = [0] * (len(stim) + 1)
    cyc = 0
    for r in range(1, len(stim) + 1):
        cyc += 1 + stalls.get(r, 0)
        cycle_of_row[r] = cyc
    last_cycle = cyc
    row_at = {cycle_of_row[i + 1]: i for i in range(len(stim))}
    flips_at = {}
    for row, ch, addr, bit in flips:
        flips_at.setdefault(cycle_of_row[row], []).append((ch, addr, bit))
    requests_at = {}
    for cyc, kind, ch, addr, gnt in access:
        requests_at.setdefault(cyc, []).append((kind, ch, addr, gnt))
    for cyc, kind, f in raw_log:
        if kind == "read":
            requests_at.setdefault(cyc, []).append(("r", int(f[0]), int(f[1]), 1))
    # The RAM sees the winner of a cycle in the next one, so a reset that starts in that cycle
    # drops its access.
    reset_rows = {cycle_of_row[i + 1] for i in range(len(stim)) if not stim[i][0]}
    raw_reads = {}  # cycle -> (ch, addr, data, cor, unc)

    # WRITER, PASS READ AND SCRUB MODEL
    mem = [dict() for _ in range(NUM_CH)]
    lane = [[0] * 4 for _ in range(NUM_CH)]
    sat_of_word = [dict() for _ in range(NUM_CH)]
    word_touch = [dict() for _ in range(NUM_CH)]  # (ch, word) -> cycles of writes and flips
    snapshots = {}
    accept_cycles = {a[0] for a in accepts} | {c for c, k, _ in raw_log if k == "accept"}
    expect_ovr = []
    reset_cycles = []
    scrub = ScrubModel()
    exp_writes = []  # (cycle, ch, addr, code) of the writer and of the scrub write-backs
    exp_scrub_req = []
    found = []  # (cycle, "cor" or "unc") of every error a read or a write-back deals with
    walks = []
    walk_start = None
    longest_visit = 0
    cover = dict(skipped_bad=0, scrubbed_then_clean=0, cancel=0, fix_then_rewrite=0,
                 double_kept=0, read_before_fix=0)
    scrubbed = set()  # words written back since their last flip or write
    double_seen = set()  # words the scrub found with a double error
    pending_fix = None  # word read by the scrub, waiting for its write-back
    last_fix = {}  # word -> cycle of its last write-back
    n_fix = 0
    missing = set()  # channels whose lane-3 beat is still due
    fill_key = 0
    n_fill = 0
    cover_fill_together = 0
    reports = []  # (edge that adds the entry, reader, ch, word) of every double error found
    # The ring registers the sample bus on entry, so the writer works in each cycle from the beat
    # of the cycle before and checks it against the lock of its own cycle. A waiting row holds
    # the lock inputs of the row before it.
    held_lock = (0, 0)
    beat_q = None
    # The testbench releases reset one edge before its cycle 1, so the model starts at cycle 0.
    for cyc in range(0, last_cycle + 1):
        # A flip lands before the edge of its cycle, so a read granted a cycle earlier sees it.
        for fch, addr, bit in flips_at.get(cyc + 1, []):
            mem[fch][addr] = mem[fch].get(addr, None)
            if mem[fch][addr] is None:
                fail("flip of unwritten word %d of channel %d" % (addr, fch))
                mem[fch][addr] = 0
            mem[fch][addr] ^= 1 << bit
            word_touch[fch].setdefault(addr, []).append(cyc + 1)
            scrubbed.discard((fch, addr))
            double_seen.discard((fch, addr))
        dropped_op = (cyc + 1) in reset_rows
        if cyc in accept_cycles:
            snapshots[cyc] = [dict(m) for m in mem]
        i = row_at.get(cyc)
        rst_n = stim[i][0] if i is not None else 1
        if i is not None:
            held_lock = tuple(stim[i][6:8])
        lock_valid, lock = held_lock
        valid, ch, sidx, sample, sat = beat_q if beat_q is not None else (0, 0, 0, 0, 0)
        beat_q = tuple(stim[i][1:6]) if i is not None and rst_n and stim[i][1] else None
        if not rst_n:
            reset_cycles.append(cyc)
            lane = [[0] * 4 for _ in range(NUM_CH)]
            sat_of_word = [dict() for _ in range(NUM_CH)]
            missing = set()
            scrub.reset()
            pending_fix = None
            walk_start = None
            continue

        # writer words of this cycle, written at the edge after every read
        # A channel without its lane-3 beat in a period gets its word written in the cycle of the
        # next channel-0 beat, with lane 3 as it was.
        writes = []
        if valid:
            l = sidx & 3
            key = sidx >> 2
            if ch == 0:
                for c in sorted(missing):
                    data = sum(lane[c][k] << (14 * k) for k in range(4)) | \
                        (sat_of_word[c].pop(fill_key, 0) << 56)
                    writes.append((c, fill_key & (WORDS - 1), encode(data)))
                    n_fill += 1
                cover_fill_together += len(missing) >= 2
                missing = set(range(1, NUM_CH)) if l == 3 else set()
                fill_key = key
            elif l == 3:
                missing.discard(ch)
            lane[ch][l] = sample
            sat_of_word[ch][key] = sat_of_word[ch].get(key, 0) | sat
            if l == 3:
                data = sum(lane[ch][k] << (14 * k) for k in range(4)) | \
                    (sat_of_word[ch].pop(key) << 56)
                writes.append((ch, key & (WORDS - 1), encode(data)))
                diff = (sidx - lock) & MASK32
                if lock_valid and diff < (1 << 31) and diff >= 4096:
                    expect_ovr.append(cyc + 1)

        # pass reads, decoded as the word stands at their edge
        busy_ch = {w[0] for w in writes}
        for kind, rch, raddr, gnt in requests_at.get(cyc, []):
            if kind in "wpr":
                if kind != "r":
                    busy_ch.add(rch)
                if gnt:
                    code = mem[rch].get(raddr)
                    if code is None:
                        fail("%s read of unwritten word %d of channel %d" % (kind, raddr, rch))
                        continue
                    if kind != "r" and ({cyc + 1, cyc + 2} & set(flush_starts)):
                        continue  # dropped from the read pipeline by the flush
                    k = kind_of(code)
                    if kind == "r":
                        raw_reads[cyc] = (rch, raddr, decode(code)[0], k == "single",
                                          k == "double")
                    if k == "single":
                        found.append((cyc, "cor"))
                    elif k == "double":
                        found.append((cyc, "unc"))
                        reports.append((cyc + LOG_DELAY, kind, rch, raddr))
                        if (rch, raddr) in double_seen:
                            cover["double_kept"] += 1
                    elif (rch, raddr) in scrubbed:
                        cover["scrubbed_then_clean"] += 1
                        scrubbed.discard((rch, raddr))
                    if pending_fix == (rch, raddr) and k == "single":
                        cover["read_before_fix"] += 1

        # scrub
        if walk_start is None:
            walk_start = cyc
        out = scrub.step(cyc, mem, lambda c: c in busy_ch, {w[:2] for w in writes})
        if "skip" in out:
            sch, saddr = out["skip"]
            code = mem[sch].get(saddr)
            if code is not None and kind_of(code) != "clean":
                cover["skipped_bad"] += 1
        if "request" in out:
            exp_scrub_req.append((cyc, "s") + out["request"])
        if "read" in out:
            sch, saddr, code = out["read"]
            if code is None:
                fail("scrub read of unwritten word %d of channel %d" % (saddr, sch))
            pending_fix = (sch, saddr)
        if out.get("found") == "double":
            found.append((cyc, "unc"))
            # the check falls three cycles after the grant of the scrub read
            reports.append((cyc + LOG_DELAY - 3, "s") + pending_fix)
            double_seen.add(pending_fix)
        if out.get("found") in ("clean", "double"):
            pending_fix = None
        if "cancel" in out:
            cover["cancel"] += 1
            pending_fix = None
        if "fix" in out:
            sch, saddr, code, _ = out["fix"]
            found.append((cyc, "cor"))
            if not dropped_op:
                exp_writes.append((cyc + 1, sch, saddr, code))
                mem[sch][saddr] = code
            scrubbed.add((sch, saddr))
            last_fix[(sch, saddr)] = cyc
            n_fix += 1
            pending_fix = None
        if "visit" in out:
            longest_visit = max(longest_visit, out["visit"])
        if "walk" in out:
            walks.append(cyc - walk_start + 1)
            walk_start = cyc + 1

        for wch, waddr, code in writes if not dropped_op else []:
            mem[wch][waddr] = code
            exp_writes.append((cyc + 1, wch, waddr, code))
            word_touch[wch].setdefault(waddr, []).append(cyc)
            scrub.note_write(wch, waddr)
            scrubbed.discard((wch, waddr))
            double_seen.discard((wch, waddr))
            if cyc - last_fix.get((wch, waddr), -99) <= 5:
                cover["fix_then_rewrite"] += 1

    print("check: %d words written for a missing lane-3 beat, %d cycles with two or more"
          % (n_fill, cover_fill_together))
    if n_fill == 0 or cover_fill_together == 0:
        fail("words written for a missing lane-3 beat not covered")

    # OVERRUN
    got_ovr = [c for c, k in events if k == "ovr"]
    if got_ovr != expect_ovr:
        missing = sorted(set(expect_ovr) - set(got_ovr))[:5]
        extra = sorted(set(got_ovr) - set(expect_ovr))[:5]
        fail("overrun pulses %d, expected %d (missing %s, extra %s)"
             % (len(got_ovr), len(expect_ovr), missing, extra))

    cuts = sorted(set(reset_cycles) | set(flush_starts))

    # FLUSHES
    # A flush lasts FLUSH cycles. In them no pass is accepted and no beat or status leaves.
    for f in flush_starts:
        span = range(f, f + FLUSH)
        for name, rows in (("accept", accepts), ("beat", beats), ("status", stats)):
            inside = [r[0] for r in rows if r[0] in span]
            if inside:
                fail("%s in cycle %d of the flush from cycle %d" % (name, inside[0], f))

    # PASSES
    # Frames and status leave in acceptance order. Every pass still running at a reset or a
    # flush is cut off, with no status and at most part of its frame.
    def next_cut(c):
        k = bisect.bisect_right(cuts, c)
        return cuts[k] if k < len(cuts) else 1 << 62

    frames = []
    cur = []
    for row in beats:
        if cur and next_cut(cur[0][0]) <= row[0]:
            frames.append(cur)
            cur = []
        cur.append(row)
        if row[2]:
            frames.append(cur)
            cur = []
    if cur:
        if next_cut(cur[0][0]) > last_cycle:
            fail("%d beats after the last frame" % len(cur))
        frames.append(cur)
    cut_by = {}  # cut cycle -> beats of each pass it cut
    idle = []
    after_frame = []
    prev_last = None
    voted_flips = set()  # cycles of read position flips inside a pass that expects them
    fi = si = oi = 0
    for n, (acc_cyc, pid, ch, t) in enumerate(accepts):
        snap = snapshots[acc_cyc][ch]
        first = ((t - 512) >> 2) & (WORDS - 1)
        words = []
        for j in range(WIN_WORDS):
            addr = (first + j) & (WORDS - 1)
            if addr not in snap:
                fail("pass %d reads unwritten word %d" % (n, addr))
                words.append((0, False, False))
            else:
                words.append(decode(snap[addr]))
        total = 0
        for data, _, _ in words[:PRE_WORDS]:
            total += sum(lanes_of(data)[0])
        base = total >> 9
        sat = any(lanes_of(d)[1] for d, _, _ in words)
        uncorr = any(u for _, _, u in words)

        cut = next_cut(acc_cyc)
        if si >= len(stats) or stats[si][0] >= cut:
            cut_beats = []
            if fi < len(frames) and frames[fi][0][0] < cut:
                cut_beats = frames[fi]
                fi += 1
            for b, row in enumerate(cut_beats):
                lanes = lanes_of(words[b >> 1][0])[0]
                exp = [pid, int(b == 2 * WIN_WORDS - 1), lanes[2 * (b & 1)] - base,
                       lanes[2 * (b & 1) + 1] - base]
                if row[1:] != exp:
                    fail("cut pass %d beat %d: got %s expected %s" % (n, b, row[1:], exp))
                    break
            how = "flush" if cut in flush_starts else "reset"
            if how == "reset" and not cut_beats:
                fail("pass %d: the reset did not land inside its frame" % n)
            cut_by.setdefault(cut, []).append((ch, len(cut_beats)))
            print("check: pass %2d ch %2d cut by %s after %d beats"
                  % (n, ch, how, len(cut_beats)))
            continue

        if fi >= len(frames):
            fail("pass %d: no frame" % n)
            continue
        frame = frames[fi]
        fi += 1
        if len(frame) != 2 * WIN_WORDS:
            fail("pass %d: %d beats" % (n, len(frame)))
        if frame[-1][0] - frame[0][0] != len(frame) - 1:
            fail("pass %d: frame has gaps (%d cycles for %d beats)"
                 % (n, frame[-1][0] - frame[0][0] + 1, len(frame)))
        # An upset of the first baseline moves every later sample, one of a sample moves exactly
        # one value, and one of the check copy moves none. Every upset must fail the check. A
        # flip of one copy of the voted read position must leave the pass exact.
        kind = upset_passes.get(n)
        voted = kind in READ_COPY_KINDS
        if voted:
            kind = None
        bad = 0
        wrong_values = 0
        wrong_ids = 0
        for b, row in enumerate(frame[:2 * WIN_WORDS]):
            lanes = lanes_of(words[b >> 1][0])[0]
            even = lanes[2 * (b & 1)] - base
            odd = lanes[2 * (b & 1) + 1] - base
            exp = [pid, int(b == 2 * WIN_WORDS - 1), even, odd]
            wrong_ids += row[1] != pid
            if row[1:3] != exp[:2] and not (kind in (9, 12) and row[2] == exp[1]):
                fail("pass %d beat %d: got %s expected %s" % (n, b, row[1:], exp))
            wrong_values += (row[3] != exp[2]) + (row[4] != exp[3])
            if row[1:] != exp:
                bad += 1
                if bad <= 3 and kind is None:
                    fail("pass %d beat %d: got %s expected %s" % (n, b, row[1:], exp))
        if kind is None and bad:
            fail("pass %d: %d wrong beats" % (n, bad))
        if kind in (1, 3) and wrong_values:
            fail("pass %d: upset of the check copy moved %d samples" % (n, wrong_values))
        if kind in (4, 5) and wrong_values != 1:
            fail("pass %d: upset of one sample moved %d samples" % (n, wrong_values))
        if kind in (0, 2) and wrong_values == 0:
            fail("pass %d: upset of the baseline moved no sample" % n)
        # An upset of a side field moves no sample. One of the id register renames every later
        # beat, and one of the FIFO head renames the two beats of that word.
        if kind in (9, 10, 11, 12) and wrong_values:
            fail("pass %d: upset of a side field moved %d samples" % (n, wrong_values))
        if (kind == 9 and wrong_ids == 0) or (kind == 12 and wrong_ids != 2) or \
                (kind not in (9, 12) and wrong_ids):
            fail("pass %d: %d beats with a wrong id after an upset of kind %s" % (n, wrong_ids, kind))

        if si >= len(stats):
            fail("pass %d: no status" % n)
        else:
            s_cyc, s_id, s_base, s_sat, s_unc, s_check = stats[si]
            si += 1
            exp_check = int(kind is not None)
            got = [s_id, s_base, s_sat, s_unc, s_check]
            exp = [pid, base, int(sat), int(uncorr), exp_check]
            if kind in (0, 2):
                exp[1] = got[1]  # the reported baseline is the upset one
                if got[1] == base:
                    fail("pass %d: upset of the first baseline left the status baseline" % n)
            if kind == 9:
                exp[0] = got[0]  # so is the id
            if kind == 10 and got[2] == int(sat) or kind == 11 and got[3] == int(uncorr):
                fail("pass %d: upset of kind %d left the status flag" % (n, kind))
            if kind == 10:
                exp[2] = got[2]
            if kind == 11:
                exp[3] = got[3]
            if got != exp:
                fail("pass %d status %s expected %s" % (n, got, exp))
            if s_cyc != frame[-1][0] + 1:
                fail("pass %d status in cycle %d, last beat in %d" % (n, s_cyc, frame[-1][0]))
            if kind is not None:
                inside = [a for a in applied if a[1] == kind and acc_cyc <= a[0] < frame[-1][0]]
                if not inside:
                    fail("pass %d: upset kind %d not applied inside the pass" % (n, kind))
                print("check: pass %2d upset kind %d, %d samples moved, %d ids, check_fail %d"
                      % (n, kind, wrong_values, wrong_ids, s_check))
            if voted:
                inside = [a for a in applied if a[1] in READ_COPY_KINDS
                          and acc_cyc <= a[0] < frame[-1][0]]
                if not inside:
                    fail("pass %d: no read position copy flipped inside the pass" % n)
                voted_flips |= {a[0] for a in inside}
                print("check: pass %2d read position copy flips at bits %s, check_fail %d"
                      % (n, [a[2] for a in inside], s_check))
            for addr in range(WIN_WORDS):
                w = (first + addr) & (WORDS - 1)
                if any(acc_cyc <= c <= s_cyc for c in word_touch[ch].get(w, [])):
                    fail("pass %d: stimulus touches word %d during the pass" % (n, w))

        # An offer either follows the acceptance on idle readers or the previous frame's end.
        while oi < len(offers) and offers[oi][0] < acc_cyc:
            oi += 1
        if oi < len(offers):
            if prev_last is not None and prev_last >= acc_cyc:
                after_frame.append(offers[oi][0] - prev_last)
            else:
                idle.append(offers[oi][0] - acc_cyc)
            oi += 1
        prev_last = frame[-1][0]
        print("check: pass %2d ch %2d T %10d base %6d sat %d unc %d"
              % (n, ch, t, base, sat, uncorr))

    if fi != len(frames):
        fail("%d frames without a pass" % (len(frames) - fi))
    planned_read = sorted(b for _, k, b in upsets if k in READ_COPY_KINDS)
    applied_read = {a[0] for a in applied if a[1] in READ_COPY_KINDS}
    if voted_flips != applied_read or planned_read != list(range(READ_BITS)):
        fail("%d of %d read position copy flips inside their passes, bits planned %s"
             % (len(voted_flips), len(applied_read), planned_read))
    # kind 0 cuts a pre-read, kind 1 a stream, kind 2 a stream and the pass waiting behind it
    flush_chans = read_rows(run / "flush_expect.txt", lambda r: [int(x) for x in r])
    for f, kind, chans in zip(flush_starts, flush_kinds, flush_chans):
        got = cut_by.get(f, [])
        want = list(zip(chans, {0: [False], 1: [True], 2: [True, False]}[kind]))
        if [(c, bool(b)) for c, b in got] != want:
            fail("flush of kind %d in cycle %d cut passes (channel, beats) %s" % (kind, f, got))
    if si != len(stats):
        fail("%d status pulses without a pass" % (len(stats) - si))

    # PASS READ ADDRESSES
    # Each pass reads its 128 baseline words and its 512 window words in order. Only a pass cut
    # by a reset may stop short.
    for kind, count in (("p", PRE_WORDS), ("w", WIN_WORDS)):
        got = [(c, ch, a) for c, k, ch, a, g in access if k == kind and g]
        gi = 0
        for n, (acc_cyc, _, ch, t) in enumerate(accepts):
            first = ((t - 512) >> 2) & (WORDS - 1)
            block = [(ch, (first + j) & (WORDS - 1)) for j in range(count)]
            cut = min(next_cut(acc_cyc), last_cycle + 1)
            seen = []
            while gi < len(got) and len(seen) < count and got[gi][0] < cut:
                seen.append(got[gi][1:])
                gi += 1
            if seen != block[:len(seen)] or (len(seen) < count and cut > last_cycle):
                fail("pass %d: %s reads %d words, not its own %d" % (n, kind, len(seen), count))
        if gi != len(got):
            fail("%d %s reads outside every pass" % (len(got) - gi, kind))

    # SCRUB
    got_scrub_req = [a for a in access if a[1] == "s"]
    if got_scrub_req != exp_scrub_req:
        n = next((k for k, (g, e) in enumerate(zip(got_scrub_req, exp_scrub_req)) if g != e),
                 min(len(got_scrub_req), len(exp_scrub_req)))
        fail("scrub requests differ from request %d of %d: got %s expected %s"
             % (n, len(exp_scrub_req), got_scrub_req[n:n + 2], exp_scrub_req[n:n + 2]))
    if sorted(ram_writes) != sorted(exp_writes):
        extra = sorted(set(ram_writes) - set(exp_writes))[:4]
        missing = sorted(set(exp_writes) - set(ram_writes))[:4]
        fail("RAM writes: %d extra %s, %d missing %s"
             % (len(set(ram_writes) - set(exp_writes)), extra,
                len(set(exp_writes) - set(ram_writes)), missing))
    bad = [(c, a) for c, a, code in dump if a in mem[c] and mem[c][a] != code]
    if bad:
        fail("%d RAM words differ from the model at the end, first %s" % (len(bad), bad[:4]))
    print("check: scrub %d reads, %d write-backs, walks of %s cycles, longest visit %d cycles"
          % (sum(1 for a in got_scrub_req if a[4]), n_fix, walks, longest_visit))
    for name, count in cover.items():
        print("check: scrub case %-20s %d" % (name, count))
        if count == 0:
            fail("scrub case %s not covered" % name)

    # ERROR PULSES
    # Pulses are compared between resets. An error found just before a reset may lose its pulse.
    bounds = sorted(set(reset_cycles)) + [last_cycle + LOSS + 1]
    start = 0
    total = {"cor": [0, 0, 0], "unc": [0, 0, 0]}
    for end in bounds:
        for k in ("cor", "unc"):
            got = sum(1 for c, e in events if e == k and start < c < end)
            sure = sum(1 for c, e in found if e == k and start < c < end - LOSS)
            maybe = sum(1 for c, e in found if e == k and end - LOSS <= c < end)
            if not sure <= got <= sure + maybe:
                fail("%s pulses %d in cycles %d to %d, expected %d to %d"
                     % (k, got, start + 1, end - 1, sure, sure + maybe))
            total[k] = [total[k][0] + got, total[k][1] + sure, total[k][2] + maybe]
        start = end
    print("check: cor %d unc %d overrun %d (expected cor %d unc %d, %d near a reset)"
          % (total["cor"][0], total["unc"][0], len(got_ovr), total["cor"][1], total["unc"][1],
             total["cor"][2] + total["unc"][2]))

    # VOTED REGISTERS
    # An upset of one copy shows on tmr_err_o in its own cycle only, and the readout or the pass
    # goes on.
    got_tmr = [c for c, k in events if k == "tmr"]
    exp_tmr = [a[0] for a in applied if a[1] in RAW_COPY_KINDS + READ_COPY_KINDS]
    if got_tmr != exp_tmr or len(exp_tmr) != len(RAW_COPY_KINDS) + READ_BITS:
        fail("tmr_err_o in cycles %s, copy upsets in cycles %s" % (got_tmr, exp_tmr))
    print("check: %d voted copy upsets, tmr_err_o in exactly their cycles: %s"
          % (len(exp_tmr), got_tmr == exp_tmr))

    # ERROR LOG
    check_log(run, fail, reports, reset_cycles, last_cycle)

    # RAW READOUT
    req_cycles = [cycle_of_row[min(e[0] + 1, len(stim))] for e in raw_expect]
    check_raw(fail, raw_log, raw_expect, raw_reads, snapshots, reset_cycles, req_cycles, access)

    # LATENCY
    if not idle or not after_frame:
        fail("latency not measured")
    else:
        print("check: accept to first beat offered on idle readers: %s cycles" % sorted(set(idle)))
        print("check: last beat to next frame offered: %d to %d cycles"
              % (min(after_frame), max(after_frame)))

    if fail.count:
        print("check: FAIL, %d mismatches" % fail.count)
        sys.exit(1)
    print("check: PASS")


if __name__ == "__main__":
    main()
