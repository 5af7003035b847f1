#!/usr/bin/env python3

import sys
from pathlib import Path

import numpy as np

NUM_CH = 12
MASK32 = (1 << 32) - 1
S0 = (1 << 32) - 4998  # first sample index, lane 2 of its word
T1 = (S0 + 510) & MASK32  # first window starts at the partly written word of S0
PERIODS = 7760

rng = np.random.default_rng(20260)
seg_rng = np.random.default_rng(20261)
lane3_rng = np.random.default_rng(20262)


def word_of(s):
    return (s >> 2) & 1023


def period_of(s):
    return (s - S0) & MASK32


# SAMPLES
def channel_samples():
    n = PERIODS
    out = np.zeros((NUM_CH, n), dtype=np.int64)
    out[0] = rng.integers(-8192, 8192, n)
    out[1] = -6000 + rng.integers(-200, 201, n)
    out[2] = 2000 + rng.integers(-50, 51, n)
    out[3] = np.clip(-8192 + rng.integers(0, 4, n), -8192, 8191)
    out[4] = np.clip(8191 - rng.integers(0, 4, n), -8192, 8191)
    for c in range(5, NUM_CH):
        walk = np.cumsum(rng.integers(-20, 21, n))
        out[c] = np.clip(rng.integers(-3000, 3000) + walk, -8192, 8191)
    # pulses
    k = np.arange(500)
    shape = (3000 * (np.exp(-k / 80.0) - np.exp(-k / 8.0))).astype(np.int64)
    for c in (2, 5, 8):
        for start in rng.integers(0, n - 600, 12):
            out[c, start:start + 500] = np.clip(out[c, start:start + 500] + shape, -8192, 8191)
    return out


def channel_sat():
    sat = rng.random((NUM_CH, PERIODS)) < 1e-4
    for c in (2, 3, 4, 9, 10):
        sat[c, :] = False
    sat[9, period_of(T1 + 1536)] = True  # just after the window
    sat[10, period_of(T1 + 777)] = True
    sat[5, period_of(T1 - 510)] = True  # first window word
    sat[2, period_of(8 - 515)] = True  # lanes 1 and 3 of the word before the window of T = 8
    sat[2, period_of(8 - 513)] = True
    sat[3, period_of(16 - 515)] = True  # word before the window of T = 16, its lane 3 is missing
    sat[3, period_of(16 + 1536)] = True
    sat[4, period_of(8 + 1535)] = True  # last window word
    return sat


# SCRUB SEGMENT
# After a reset the writer starts at word 400 with 12-cycle periods, 48 cycles a word, and the
# scrub starts at word 0 with 60 cycles an address. In its first walk the scrub skips words 0 to
# 399, which the writer reaches later, and reads words 400 to 1023 behind the writer. The events
# below are placed with margins of several hundred cycles against these rates.
SEG_S0 = 1600
SEG_LEN = NUM_CH  # a beat in every cycle
SEG_CANCEL_WORDS = [404 + 8 * i for i in range(12)]
# lane-3 beats dropped in the first periods after the reset, read by the pass of channel 3
SEG_LANE3_DROPS = {(3, 3), (5, 3), (3, 7), (3, 11), (5, 11), (3, 23)}
REAL_PERIODS = 200  # periods of 128 cycles after the main segment, the writer's real rate
REAL_LEN = 128

# window reader upsets: one copy of the voted read position, kinds 13 to 15 by copy
VOTED_READ = 13
READ_BITS = 23  # channel, word address and word count

# RAW SINK MODES
RAW_READY = 0
RAW_RANDOM = 1
RAW_STALL = 2  # arg1: beats before the stall, arg2: period that ends it
RAW_BURST = 3  # arg2 ready cycles in every arg1


def scrub_segment(base):
    """Rows, flips, passes and holds of the scrub segment, with rows counted from base."""
    rows = [[1, 0, 0, 0, 0, 0, 0]] * 2 + [[0, 0, 0, 0, 0, 0, 0]] * 3
    r0 = base + len(rows)  # row index of the first period
    last_word = SEG_CANCEL_WORDS[-1]
    periods = 4096 + 4 * (last_word - 400) + 240
    lane3 = {}  # (ch, period) -> row index of the lane-3 beat
    for p in range(periods):
        order = [0] + [int(c) for c in seg_rng.permutation(np.arange(1, NUM_CH))]
        sidx = SEG_S0 + p
        for ch in order:
            sample = int(seg_rng.integers(-8192, 8192)) & 0x3FFF
            sat = int(seg_rng.random() < 2e-3)
            if sidx & 3 == 3:
                lane3[(ch, p)] = r0 + len(rows) - 5
            if (ch, p) in SEG_LANE3_DROPS:
                rows.append([1, 0, 0, 0, 0, 0, 0])
            else:
                rows.append([1, 1, ch, sidx, sample, sat, 0])
    rows += [[1, 0, 0, 0, 0, 0, 0]] * 7000

    def row_of(p):
        return r0 + SEG_LEN * p + 1  # rows are counted from 1 by the testbench

    def bits(n):
        return [int(b) for b in seg_rng.choice(64, n, replace=False)]

    flips = []
    # never written since this reset: the scrub must skip these words
    for ch in range(NUM_CH):
        for w in range(100 + 7 * ch, 381, 47):
            for b in bits(1 + (w // 47) % 2):
                flips.append((r0 + 51, ch, w, b))
    # channel 3: some words scrubbed before its pass reads them, some read first
    for w in range(410, 581, 10):
        flips.append((row_of(1000), 3, w, bits(1)[0]))
    flips += [(row_of(1000), 3, 475, b) for b in bits(2)]
    # a double error on the last channel, where the scrub moves to the next word at the end of
    # its check, so that the word of its log entry must be the one it read
    flips += [(row_of(1000), 11, 500, 7), (row_of(1000), 11, 500, 40)]
    for w in range(650, 901, 25):
        flips.append((row_of(2500), 3, w, bits(1)[0]))
    flips += [(row_of(2500), 3, 760, b) for b in bits(2)]
    # channel 6: the window reader waits on word 728 for the scrub
    flips.append((row_of(3000), 6, 728, bits(1)[0]))
    passes = [(row_of(3000), 3, 2112), (row_of(3400), 6, 3392)]
    # Upsets of the side fields of the window stream, one pass each: 9 the pass id register, 10
    # the reported sat flag after the last word is buffered, 11 the uncorr accumulator, 12 the id
    # of the word at the head of the FIFO.
    side = []
    for k, (kind, ch, bit) in enumerate(((9, 8, 1), (10, 9, 0), (11, 10, 0), (12, 1, 0))):
        side.append((row_of(3650 + 110 * k), kind, bit, len(passes)))
        passes.append((row_of(3650 + 110 * k), ch, 3200))
    holds = [(row_of(3400), 6, 728)]
    # A raw readout from a bursty sink while the scrub walks and passes run. The next stalls with
    # the last word of channel 5 unread until period T + 3586 opens, so that word is read a
    # period before the overwrite rule applies and channel 6 is read across it.
    raws = [(row_of(2200), 2112, RAW_BURST, 3, 2, 0, 0, 0, 0),
            (row_of(3740), 2560, RAW_STALL, 6 * 1024 - 34, 2560 + 3586, 0xFC0, 0x03F, 0, 0)]

    # Cancellation. The writer waits at the lane-3 beat of each word until the scrub reads it,
    # and the beat follows 1 to 5 cycles later. The ring registers the beat, so the word is
    # written 2 to 6 cycles after the read. The first wait lasts until the second walk arrives.
    syncs = {}
    chans = [0, 1, 2, 3, 4, 5, 7, 8, 9, 10, 11, 0]
    for i, w in enumerate(SEG_CANCEL_WORDS):
        ch = chans[i]
        delay = i % 5
        kind = 2 if i == 5 else 0 if i == 6 else 1
        for b in bits(kind):
            flips.append((row_of(3800), ch, w, b))
        p = 4096 + 4 * (w - 400) + 3
        syncs[lane3[(ch, p)]] = (1 << 24) | (delay << 16) | (ch << 10) | w
    for i in range(len(rows)):
        rows[i] = rows[i] + [syncs.get(r0 - 5 + i, 0)]
    return rows, flips, passes, holds, raws, side


def main():
    out_dir = Path(sys.argv[1])
    out_dir.mkdir(parents=True, exist_ok=True)
    samples = channel_samples()
    sat = channel_sat()

    # Any beat but one of channel 0 in a lane-3 period may go missing. The word of a missing
    # lane 3 is written at the next channel-0 beat. After the reset, channel 9 misses its first
    # lane-3 beats over a ring that holds older words, and the pass of T = 1160 reads them, twice
    # together with channel 10.
    missing = rng.random((NUM_CH, PERIODS)) < 0.004
    lane3 = (((S0 + np.arange(PERIODS)) & 3) == 3)
    missing[:, lane3] = lane3_rng.random((NUM_CH, int(lane3.sum()))) < 0.004
    missing[0, lane3] = False
    missing[3, period_of(16 - 513)] = True
    missing[2, period_of(8 - 512)] = True  # lane 0 after a saturated lane 3
    for r, chans in ((7453, (9,)), (7457, (9,)), (7461, (9, 10)), (7465, (9, 10, 2))):
        missing[list(chans), r] = True

    # PERIOD SCHEDULE
    reset_period = 7452  # between lanes 1 and 2 of a word
    cycles = []  # rows: rst_n, valid, ch, sidx, sample, sat
    period_cycle = []
    for r in range(PERIODS):
        if r == reset_period:
            reset_cycle = len(cycles) + 2
            # the channel-0 beat of this period lands in the first cycle after reset
            cycles += [[1, 0, 0, 0, 0, 0]] * 2 + [[0, 0, 0, 0, 0, 0]] * 3
        length = int(rng.integers(13, 21))
        offsets = np.sort(rng.choice(np.arange(1, length), NUM_CH - 1, replace=False))
        order = rng.permutation(np.arange(1, NUM_CH))
        slot = {0: 0}
        for ch, off in zip(order, offsets):
            slot[int(off)] = int(ch)
        period_cycle.append(len(cycles))
        sidx = (S0 + r) & MASK32
        for k in range(length):
            if k in slot and not missing[slot[k], r]:
                ch = slot[k]
                cycles.append([1, 1, ch, sidx, int(samples[ch, r]) & 0x3FFF, int(sat[ch, r])])
            else:
                cycles.append([1, 0, 0, 0, 0, 0])
    # Periods at the real writer rate follow, so that a readout can be timed against the
    # passes and the writer as they run in the block.
    for r in range(PERIODS, PERIODS + REAL_PERIODS):
        offsets = np.sort(rng.choice(np.arange(1, REAL_LEN), NUM_CH - 1, replace=False))
        order = rng.permutation(np.arange(1, NUM_CH))
        slot = {0: 0}
        for ch, off in zip(order, offsets):
            slot[int(off)] = int(ch)
        period_cycle.append(len(cycles))
        sidx = (S0 + r) & MASK32
        for k in range(REAL_LEN):
            if k in slot:
                cycles.append([1, 1, slot[k], sidx, int(rng.integers(-8192, 8192)) & 0x3FFF, 0])
            else:
                cycles.append([1, 0, 0, 0, 0, 0])
    cycles += [[1, 0, 0, 0, 0, 0]] * 800
    n_cyc = len(cycles)

    # LOCK
    lock = np.zeros((n_cyc, 2), dtype=np.int64)
    cyc = 0
    cur = S0
    while cyc < n_cyc:
        seg = int(rng.integers(80, 300))
        for i in range(cyc, min(cyc + seg, n_cyc)):
            if cycles[i][1]:
                cur = cycles[i][3]
                break
        kind = rng.integers(0, 6)
        if kind == 0:
            diff = int(rng.integers(4086, 4106))
        elif kind == 1:
            diff = int(rng.choice([(1 << 31) - 1, 1 << 31, (1 << 31) + 1, (1 << 31) - 3]))
        elif kind == 2:
            diff = int(rng.integers(0, 1 << 32))
        elif kind == 3:
            diff = int(rng.integers(-4000, 4000))
        else:
            diff = int(rng.integers(3000, 6000))
        valid = int(rng.random() < 0.75)
        lock[cyc:cyc + seg, 0] = valid
        lock[cyc:cyc + seg, 1] = (cur - diff) & MASK32
        cyc += seg

    seg_rows, seg_flips, seg_passes, seg_holds, seg_raws, seg_side = scrub_segment(n_cyc)
    with open(out_dir / "stim.txt", "w") as f:
        for i, row in enumerate(cycles):
            f.write("%x %x %x %08x %04x %x %x %08x 0\n" % (*row, lock[i, 0], lock[i, 1]))
        for row in seg_rows:
            f.write("%x %x %x %08x %04x %x %x 00000000 %x\n" % tuple(row))

    # PASSES
    # batch 1: one event on all channels around the ring wrap, then the last channel again
    # batch 2: windows across sidx zero, same channel back to back
    # batch 3: a pass cut by reset, two passes from the first cycle after reset, and one over
    # the samples around the reset
    passes = []
    c1 = period_cycle[2200]
    for ch in range(NUM_CH):
        passes.append((c1, ch, T1))
    passes.append((c1, 11, (T1 + 64) & MASK32))

    # VOTED READ POSITION
    # Each bit of the window reader's read position is flipped once, in one copy, the copies in
    # turn, six bits per pass on four passes while readout 2 runs. Every window must be exact.
    # Four passes keep the ids of the later passes as they were.
    upsets = []
    upset_passes = {}
    t_voted = (S0 + 1600) & MASK32
    for k, ch in enumerate((0, 5, 9, 11)):
        row = period_cycle[3300 + 100 * k]
        upset_passes[len(passes)] = VOTED_READ
        for j, bit in enumerate(range(6 * k, min(6 * k + 6, READ_BITS))):
            upsets.append((row + 100 * j, VOTED_READ + bit % 3, bit | (len(passes) & 3) << 8))
        passes.append((row, ch, t_voted))

    # REGISTER UPSETS
    # One pass per upset, on idle readers, 4,000 rows apart. Kinds: 0 and 1 flip a bit of the
    # first or second baseline sum during the pre-read, 2 and 3 a bit of the first or second
    # baseline register during the window read, 4 a sample bit of the decoded word, and 5 a
    # bit of an outgoing sample in the FIFO head.
    t_up = (T1 + 2200) & MASK32
    for kind, (ch, offset, bit) in enumerate([(0, 60, 12), (1, 60, 12), (5, 400, 10),
                                              (6, 400, 2), (7, 400, 5), (8, 600, 3)]):
        row = period_cycle[4500] + 4000 * kind
        upset_passes[len(passes)] = kind
        passes.append((row, ch, t_up))
        upsets.append((row + offset, kind, bit))
    # FLUSHES
    # Between the upsets and batch 2 the readers are idle. A flush cuts a pass in its pre-read,
    # one in its window stream, and a stream with the next pass waiting in the pre-reader. A pass
    # on each of those channels follows the flush and must be exact.
    t_flush = (S0 + 3606) & MASK32
    flushes = []
    for period, kind, chans in ((5850, 0, (2,)), (6060, 1, (4,)), (6250, 2, (5, 6))):
        flushes.append((period_cycle[period], kind, chans))
        for ch in chans:
            passes.append((period_cycle[period], ch, t_flush))
        for ch in chans:
            passes.append((period_cycle[period + 90], ch, t_flush))
    # Three upsets of one copy each of the raw readout's voted sequencing state, during readout 4:
    # the credit's top bit, the active flag and the read pointer's low bit.
    for kind, (offset, bit) in zip((6, 7, 8), ((100, 5), (3000, 0), (6000, 6))):
        upsets.append((period_cycle[6250] + offset, kind, bit))
    b2 = len(passes)
    c2 = period_cycle[6700]
    for ch, t in ((1, 8), (1, 72), (2, 8), (0, 8), (3, 16), (4, 8), (5, 96), (5, 160)):
        passes.append((c2, ch, t))
    c3 = period_cycle[7400]
    passes.append((c3, 6, 8))
    passes.append((reset_cycle + 3, 7, 8))  # first cycle after reset
    passes.append((reset_cycle + 3, 8, 16))
    passes.append((period_cycle[7700], 9, 1160))  # window holds the word cut by reset
    # one pass per channel in step with a raw readout of the same window, at the real rate
    t_real = (S0 + 5606) & MASK32
    for ch in range(NUM_CH):
        passes.append((period_cycle[PERIODS + 70], ch, t_real))
    for row, kind, bit, k in seg_side:
        upset_passes[len(passes) + k] = kind
        upsets.append((row, kind, bit | ((len(passes) + k) & 3) << 8))
    passes += seg_passes

    # RAW READOUTS
    # Fields: row, T, sink mode, two mode arguments, the trailer bits that must be set and must
    # be clear whatever the read timing, which follow from the placement below, and whether the
    # readout is timed against the limit.
    #  1. T1 across the ring wrap, in step with the passes of batch 1 on the same channels, with
    #     the double errors of channels 2, 3 and 4 placed for batch 1
    #  2. random sink, requested while the first still runs
    #  3. sink stalled with the last word of channel 3 unread until period T + 3587 opens, the
    #     deadline past sidx zero
    #  4. bursty sink crossing period T + 3587 on its own
    #  5. cut by the reset in channel 1
    #  6. requested in the first cycle after the reset, alongside the passes of batch 3
    #  7. at the real writer rate, in step with a pass on every channel, timed against the limit
    # The first readout runs in step with passes at the accelerated writer and scrub rates of this
    # bench, which the block never sees, so only its figure is printed.
    def sidx(period):
        return (S0 + period) & MASK32

    t3 = (T1 + 1600) & MASK32
    t4 = sidx(3000)
    t5 = sidx(5606)
    raws = [
        (period_cycle[2200], T1, RAW_READY, 0, 0, 0, 0xFFF, 0x1C, 0),
        (period_cycle[2900], (T1 + 800) & MASK32, RAW_RANDOM, 0, 0, 0, 0, 0, 0),
        (period_cycle[4700], t3, RAW_STALL, 4096 - 34, (t3 + 3587) & MASK32, 0xFF8, 0x007, 0, 0),
        (period_cycle[6250], t4, RAW_BURST, 7, 5, 0x800, 0x001, 0, 0),
        (period_cycle[7380], t5, RAW_READY, 0, 0, 0, 0, 0, 0),
        (reset_cycle + 3, t5, RAW_READY, 0, 0, 0, 0xFFF, 0x060, 1),
        (period_cycle[PERIODS + 70], t5, RAW_READY, 0, 0, 0, 0xFFF, 0x001, 1),
    ]
    raws += seg_raws
    with open(out_dir / "raw_reqs.txt", "w") as f:
        for row, t, mode, arg1, arg2, *_ in raws:
            f.write("%x %08x %x %x %08x\n" % (row, t, mode, arg1, arg2))
    with open(out_dir / "raw_expect.txt", "w") as f:
        for row, t, mode, _, _, ovr_set, ovr_clear, unc_set, timed in raws:
            f.write("%d %d %d %d %d %d\n" % (row, mode, ovr_set, ovr_clear, unc_set, timed))

    with open(out_dir / "passes.txt", "w") as f:
        for i, (cyc0, ch, t) in enumerate(passes):
            f.write("%x %x %x %08x\n" % (cyc0, i & 3, ch, t))

    # BIT FLIPS
    flips = []
    f1 = period_cycle[2190]
    flips += [
        (f1, 0, word_of(T1 - 400), 20),  # data bit, pre-read word
        (f1, 0, word_of(T1 + 100), 8),  # check bit
        (f1, 1, word_of(T1 + 1000), 0),  # overall parity
        (f1, 2, word_of(T1 + 500), 3),  # double, data
        (f1, 2, word_of(T1 + 500), 40),
        (f1, 3, word_of(T1 - 200), 13),  # double in the baseline
        (f1, 3, word_of(T1 - 200), 33),
        (f1, 4, word_of(T1 + 1200), 16),  # double, check and parity
        (f1, 4, word_of(T1 + 1200), 0),
        (f1, 5, word_of(T1 + 1535), 63),  # last window word
        (f1, 6, word_of(T1 + 1600), 30),  # rewritten before any read
        (f1, 7, word_of(T1 - 512), 62),  # first window word
        (f1, 11, word_of(T1 + 64 + 1535), 45),  # same-channel second pass only
    ]
    f2 = period_cycle[6690]
    flips += [
        (f2, 0, word_of(8 - 512), 2),
        (f2, 1, word_of(8 - 100), 5),  # double in the baseline of a negative channel
        (f2, 1, word_of(8 - 100), 6),
        (f2, 2, word_of(0), 57),  # word at sidx zero
        (f2, 5, word_of(160 + 700), 11),
        (f2, 5, word_of(160 + 700), 12),
    ]
    used = set((ch, w) for _, ch, w, _ in flips)
    # Single errors in every baseline word of two passes, so that both decoders correct in the
    # same cycles while the previous pass streams.
    for ch, t in ((1, 72), (2, 8)):
        for s in range(t - 512, t, 4):
            if (ch, word_of(s)) not in used:
                used.add((ch, word_of(s)))
                flips.append((f2, ch, word_of(s), int(rng.integers(0, 64))))
    while len(used) < 290:
        p = passes[b2 + int(rng.integers(0, 8))]
        w = word_of(p[2] - 512 + 4 * int(rng.integers(0, 512)))
        if (p[1], w) in used:
            continue
        used.add((p[1], w))
        flips.append((f2, p[1], w, int(rng.integers(0, 64))))
    # Double errors in the first 128 window words of channels 3 and 4, so that the baseline
    # pre-read of (4, 8) finds one in most cycles while the window of (3, 16) does the same.
    # They stay in place, and the scrub finds them again.
    for ch, t in ((3, 16), (4, 8)):
        for s in range(t - 512, t, 4):
            if (ch, word_of(s)) not in used:
                used.add((ch, word_of(s)))
                for b in rng.choice(64, 2, replace=False):
                    flips.append((f2, ch, word_of(s), int(b)))
    # Double errors in the words that the pass cut by the reset reads in its last cycles, so that
    # the reset meets reads whose log entries are still in flight.
    for w in range(226, 240):
        for b in rng.choice(64, 2, replace=False):
            flips.append((f2, 6, w, int(b)))
    # Double errors read by the raw readout and by the baseline pre-read of channel 7 in the same
    # cycles, right after the reset.
    f3 = period_cycle[7420]
    for ch, words in ((0, range(24, 48)), (7, range(898, 962))):
        for w in words:
            for b in rng.choice(64, 2, replace=False):
                flips.append((f3, ch, w, int(b)))
    flips += seg_flips
    with open(out_dir / "flips.txt", "w") as f:
        for cyc0, ch, w, b in flips:
            f.write("%x %x %x %x\n" % (cyc0, ch, w, b))
    with open(out_dir / "upsets.txt", "w") as f:
        for r, kind, bit in upsets:
            f.write("%x %x %x\n" % (r, kind, bit))
    with open(out_dir / "upset_passes.txt", "w") as f:
        for n, kind in upset_passes.items():
            f.write("%d %d\n" % (n, kind))
    with open(out_dir / "flushes.txt", "w") as f:
        for r, kind, _ in flushes:
            f.write("%x %x\n" % (r, kind))
    with open(out_dir / "flush_expect.txt", "w") as f:
        for _, kind, chans in flushes:
            f.write(" ".join(str(c) for c in chans) + "\n")
    with open(out_dir / "holds.txt", "w") as f:
        for r, ch, w in seg_holds:
            f.write("%x %x %x\n" % (r, ch, w))
    print("prep: %d rows, %d passes, %d flips, %d raw readouts"
          % (n_cyc + len(seg_rows), len(passes), len(flips), len(raws)))


if __name__ == "__main__":
    main()
