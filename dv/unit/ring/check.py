#!/usr/bin/env python3

import sys
from pathlib import Path

NUM_CH = 12
MASK32 = (1 << 32) - 1
WORDS = 1024
PRE_WORDS = 128
WIN_WORDS = 512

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


def main():
    run = Path(sys.argv[1])
    fail = Failure()
    need = ["stim.txt", "passes.txt", "flips.txt", "beats.txt", "stats.txt", "accepts.txt",
            "offers.txt", "events.txt"]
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
    n_passes = len(read_rows(run / "passes.txt", lambda r: r))
    if len(accepts) != n_passes:
        fail("%d of %d passes accepted" % (len(accepts), n_passes))

    # WRITER MODEL
    # Stimulus line i is sampled by rising edge i + 1. A flip lands before the edge of its cycle.
    flips_at = {}
    for cyc, ch, addr, bit in flips:
        flips_at.setdefault(cyc, []).append((ch, addr, bit))
    mem = [dict() for _ in range(NUM_CH)]
    lane = [[0] * 4 for _ in range(NUM_CH)]
    sat_of_word = [dict() for _ in range(NUM_CH)]
    word_touch = [dict() for _ in range(NUM_CH)]  # (ch, word) -> cycles of writes and flips
    snapshots = {}
    accept_cycles = {a[0] for a in accepts}
    expect_ovr = []
    reset_cycles = []
    for i, (rst_n, valid, ch, sidx, sample, sat, lock_valid, lock) in enumerate(stim):
        cyc = i + 1
        for fch, addr, bit in flips_at.get(cyc, []):
            mem[fch][addr] = mem[fch].get(addr, None)
            if mem[fch][addr] is None:
                fail("flip of unwritten word %d of channel %d" % (addr, fch))
                mem[fch][addr] = 0
            mem[fch][addr] ^= 1 << bit
            word_touch[fch].setdefault(addr, []).append(cyc)
        if cyc in accept_cycles:
            snapshots[cyc] = [dict(m) for m in mem]
        if not rst_n:
            reset_cycles.append(cyc)
            lane = [[0] * 4 for _ in range(NUM_CH)]
            sat_of_word = [dict() for _ in range(NUM_CH)]
            continue
        if not valid:
            continue
        l = sidx & 3
        key = sidx >> 2
        lane[ch][l] = sample
        sat_of_word[ch][key] = sat_of_word[ch].get(key, 0) | sat
        if l == 3:
            data = sum(lane[ch][k] << (14 * k) for k in range(4)) | (sat_of_word[ch].pop(key) << 56)
            addr = key & (WORDS - 1)
            mem[ch][addr] = encode(data)
            word_touch[ch].setdefault(addr, []).append(cyc)
            diff = (sidx - lock) & MASK32
            if lock_valid and diff < (1 << 31) and diff >= 4096:
                expect_ovr.append(cyc + 1)

    # OVERRUN
    got_ovr = [c for c, k in events if k == "ovr"]
    if got_ovr != expect_ovr:
        missing = sorted(set(expect_ovr) - set(got_ovr))[:5]
        extra = sorted(set(got_ovr) - set(expect_ovr))[:5]
        fail("overrun pulses %d, expected %d (missing %s, extra %s)"
             % (len(got_ovr), len(expect_ovr), missing, extra))

    # PASSES
    # Frames and status leave in acceptance order. A pass still running at a reset is cut off.
    first_reset = reset_cycles[0] if reset_cycles else 1 << 62
    frames = []
    cut_beats = []
    cur = []
    for row in beats:
        if row[0] >= first_reset and cur and cur[0][0] < first_reset:
            cut_beats = cur
            cur = []
        cur.append(row)
        if row[2]:
            frames.append(cur)
            cur = []
    if cur:
        fail("%d beats after the last frame" % len(cur))
    exp_cor = exp_unc = 0
    idle = []
    after_frame = []
    prev_last = None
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

        if acc_cyc < first_reset and (si >= len(stats) or stats[si][0] >= first_reset):
            for b, row in enumerate(cut_beats):
                lanes = lanes_of(words[b >> 1][0])[0]
                exp = [pid, 0, lanes[2 * (b & 1)] - base, lanes[2 * (b & 1) + 1] - base]
                if row[1:] != exp:
                    fail("cut pass %d beat %d: got %s expected %s" % (n, b, row[1:], exp))
                    break
            if not cut_beats:
                fail("pass %d: the reset did not land inside its frame" % n)
            print("check: pass %2d ch %2d cut by reset after %d beats" % (n, ch, len(cut_beats)))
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
        bad = 0
        for b, row in enumerate(frame[:2 * WIN_WORDS]):
            lanes = lanes_of(words[b >> 1][0])[0]
            even = lanes[2 * (b & 1)] - base
            odd = lanes[2 * (b & 1) + 1] - base
            exp = [pid, int(b == 2 * WIN_WORDS - 1), even, odd]
            if row[1:] != exp:
                bad += 1
                if bad <= 3:
                    fail("pass %d beat %d: got %s expected %s" % (n, b, row[1:], exp))
        if bad:
            fail("pass %d: %d wrong beats" % (n, bad))

        for data_cor_unc in (words[:PRE_WORDS], words):
            exp_cor += sum(1 for _, c, _ in data_cor_unc if c)
            exp_unc += sum(1 for _, _, u in data_cor_unc if u)

        if si >= len(stats):
            fail("pass %d: no status" % n)
        else:
            s_cyc, s_id, s_base, s_sat, s_unc = stats[si]
            si += 1
            if [s_id, s_base, s_sat, s_unc] != [pid, base, int(sat), int(uncorr)]:
                fail("pass %d status %s expected %s"
                     % (n, [s_id, s_base, s_sat, s_unc], [pid, base, int(sat), int(uncorr)]))
            if s_cyc > frame[-1][0]:
                fail("pass %d status after the last beat" % n)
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
    if si != len(stats):
        fail("%d status pulses without a pass" % (len(stats) - si))

    # ERROR PULSES
    got_cor = sum(1 for _, k in events if k == "cor")
    got_unc = sum(1 for _, k in events if k == "unc")
    if (got_cor, got_unc) != (exp_cor, exp_unc):
        fail("cor %d unc %d, expected %d %d" % (got_cor, got_unc, exp_cor, exp_unc))
    print("check: cor %d unc %d overrun %d" % (got_cor, got_unc, len(got_ovr)))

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
