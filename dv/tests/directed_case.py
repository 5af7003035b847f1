#!/usr/bin/env python3
import argparse
import json
import random
import zlib
from pathlib import Path

PERIOD = 128
ARM_BLOCK = 64
START_LAG = 1537
THRESH = 20
HOLDOFF = 16
COINC_WINDOW = 2
ID_VALUE = 0x4C485344
SETTLE = 300  # periods after a window completes by which a record has left, C of 12 channels is 268

REG_ID = 0x000
REG_CONFIG = 0x004
REG_CTRL = 0x008
REG_CH_EN = 0x00C
REG_COINC = 0x010
REG_DELAY_WIN = 0x014
REG_STATUS = 0x018
REG_IRQ_STATUS = 0x01C
REG_IRQ_MASK = 0x020
REG_SEQ_NEXT = 0x024
REG_EVENT_CYCLES = 0x028
REG_THRESH = 0x040
REG_HOLDOFF = 0x080
REG_FIR_TAP = 0x100
REG_CNT_EVENTS = 0x200
REG_CNT_OVERFLOW = 0x204
REG_CNT_BUS_ERR = 0x208
REG_CS_CMD = 0x300
REG_CS_ADDR = 0x304
REG_CS_WDATA_HI = 0x30C
REG_CS_CRC = 0x310
REG_CS_STATUS = 0x314
REG_SET_VALID = 0x318
REG_SET_LOADING = 0x31C


def crc_of(words):
    return zlib.crc32(b"".join(w.to_bytes(4, "little") for w in words)) & 0xFFFFFFFF


# TRIGGER
# Taps 1 and -1 make S[m] = d[m] - d[m-1], which ignores the baseline.
def firings(samples):
    """(block, channel) of every firing, from samples indexed by sidx."""
    level = 256 * THRESH
    out = []
    for c, trace in enumerate(samples):
        blocks = [sum(trace[8 * m:8 * m + 8]) for m in range(len(trace) // 8)]
        last = None
        for m in range(ARM_BLOCK, len(blocks)):
            now, before = blocks[m] - blocks[m - 1], blocks[m - 1] - blocks[m - 2]
            if now >= level and before < level and (last is None or m - last >= HOLDOFF):
                out.append((m, c))
                last = m
    return sorted(out)


def events(samples):
    """(T, FIRED) of every event. Cases are built without pulse marks or pile-up."""
    found = []
    window_start, counted = None, set()
    for block, channel in firings(samples) + [(1 << 40, -1)]:
        if window_start is not None and block > window_start + COINC_WINDOW:
            found.append((8 * window_start, sum(1 << c for c in counted)))
            window_start, counted = None, set()
        if channel < 0:
            break
        if window_start is None:
            window_start = block
        if channel in counted:
            raise ValueError("the case would produce a pulse mark")
        counted.add(channel)
    for first, second in zip(found, found[1:]):
        if second[0] - first[0] <= 2048:
            raise ValueError("the case would produce pile-up")
    return found


# STIMULUS
class Case:
    def __init__(self, rng, variant):
        self.rng = rng
        self.variant = variant
        slots = sorted(rng.sample(range(2, PERIOD - 16, 2), 11))  # odd cycles stay free
        rng.shuffle(slots)
        self.offsets = [0] + slots
        self.baselines = [rng.randrange(-6000, 2001) for _ in range(12)]
        self.baselines[5] = rng.randrange(-1000, 1001)  # a dropped beat must not fire
        self.pulses = []
        self.apb = []
        self.resets = []
        self.restarts = []
        self.faults = []
        self.first_beat = 64

    def pulse(self, start):
        self.pulses.append(start)

    def samples(self, periods):
        """Flat pulses of 64 samples, staggered by channel over the coincidence window."""
        traces = []
        for c in range(12):
            trace = [self.baselines[c] + self.rng.randrange(-3, 4) for _ in range(periods)]
            for start in self.pulses:
                first = start + 8 * (c % (COINC_WINDOW + 1))
                for s in range(first, min(first + 64, periods)):
                    trace[s] += 700 + 40 * c
            traces.append(trace)
        return traces

    def setup(self, period, cycle=None):
        """Trigger configuration and RUN, the first write at an exact cycle if given."""
        config = (1 if self.variant == "r" else 0) | 12 << 8
        ops = [[period, "W", REG_FIR_TAP, 1, cycle], [period, "R", REG_FIR_TAP, 1],
               [period, "R", REG_ID, ID_VALUE], [period, "R", REG_CONFIG, config],
               [period, "W", REG_FIR_TAP + 4, 0xFFFF]]
        ops += [[period, "W", REG_THRESH + 4 * c, THRESH] for c in range(12)]
        ops += [[period, "W", REG_CTRL, 1], [period, "R", REG_CTRL, 1]]
        self.apb += ops

    def period_at(self, cycle):
        """File period whose ops are ready at or before the cycle."""
        return max(0, (cycle - self.first_beat - self.offsets[0] - 1) // PERIOD)


def segments(case, periods):
    """Per segment: first accepted file period, sidx count and the cycle of its base."""
    bases = [case.first_beat] + case.restarts
    cuts = [r[0] for r in case.resets] + [None]
    ordinary = [0] + [r[0] + r[1] + 2 for r in case.resets]
    out = []
    for base, cut, start in zip(bases, cuts, ordinary):
        first = None
        count = 0
        bus_errors = 0
        for p in range(periods):
            beat = base + PERIOD * p + case.offsets[0]
            if cut is not None and beat >= cut:
                break
            if beat < start:
                bus_errors += sum(1 for o in case.offsets[1:] if start <= base + PERIOD * p + o
                                  and (cut is None or base + PERIOD * p + o < cut))
                continue
            if first is None:
                first = p
            count += 1
        out.append(dict(base=base, cut=cut, first=first, count=count, bus_errors=bus_errors))
    return out


def expected_records(case, traces, segs):
    lines, entries, summary = [], [], []
    for index, seg in enumerate(segs):
        if seg["first"] is None:
            summary.append(dict(events=0, records=0))
            continue
        window = [t[seg["first"]:seg["first"] + seg["count"]] for t in traces]
        found = events(window)
        records = 0
        for seq, (t, fired) in enumerate(found):
            done = t + START_LAG + SETTLE
            if seg["cut"] is not None and t + START_LAG <= seg["count"] < done:
                raise ValueError(f"event at T {t} is too close to the reset")
            if done > seg["count"]:
                continue
            timestamp = seg["base"] + PERIOD * (seg["first"] + t) + case.offsets[0]
            words = [1 << 28 | 15 << 24 | 54, seq, timestamp & 0xFFFFFFFF,
                     fired << 16 | timestamp >> 32, t]
            for _ in range(12):
                words += [0, 0, 0, 1]
            words.append(crc_of(words))
            lines.append(" ".join(f"{w:08x}" for w in words))
            entries.append(dict(segment=index, seq=seq))
            records += 1
        summary.append(dict(events=len(found), records=records,
                            triggers=[t for t, _ in found]))
    return lines, entries, summary


# KINDS
def make_nocoef(case):
    """One event, register reset values, PSLVERR cases and bus faults."""
    trigger = 8 * (128 + case.rng.randrange(16))
    case.pulse(trigger)
    periods = trigger + START_LAG + 600
    case.resets = [[0, 20]]
    case.restarts = [case.first_beat]
    case.apb += [
        [0, "R", REG_CH_EN, 0xFFF],
        [0, "R", REG_COINC, 0x102],
        [0, "R", REG_DELAY_WIN, 0x07FF0000],
        [0, "R", REG_THRESH + 4 * 7, 0x7FFFFFFF],
        [0, "R", REG_HOLDOFF + 4 * 11, 16],
        [0, "R", REG_SET_VALID, 0],
        [0, "R", REG_SEQ_NEXT, 0],
        [0, "WE", REG_ID, 0],
        [0, "RE", 0x0FC, 0],
    ]
    case.setup(0)
    case.apb += [
        [0, "WE", REG_CTRL, 0, None, 0x1],
        [0, "R", REG_CTRL, 1],
        [0, "R", REG_FIR_TAP + 4, 0xFFFF],
        [100, "R", REG_STATUS, [0, 1]],
        [700, "R", REG_STATUS, [1, 1]],
    ]
    after = trigger + START_LAG + SETTLE + 20
    case.apb += [
        [after, "R", REG_SEQ_NEXT, 1],
        [after, "R", REG_CNT_EVENTS, 1],
        [after, "R", REG_CNT_OVERFLOW, 0],
        [after, "R", REG_STATUS, 0x7],
        [after, "R", REG_IRQ_STATUS, [1, 1]],
        [after, "W", REG_IRQ_MASK, 1],
        [after, "R", REG_IRQ_MASK, 1],
        [after, "W", REG_IRQ_STATUS, 1],
        [after, "R", REG_IRQ_STATUS, [0, 1]],
        [after, "W", REG_IRQ_MASK, 0],
        [after, "RX", REG_EVENT_CYCLES, 0],
        [after + 150, "R", REG_CNT_BUS_ERR, 3],
        [after + 150, "R", REG_SEQ_NEXT, 1],
    ]

    # load protocol refusals, then a commit that must fail its CRC
    illegal_set = 12 if case.variant == "r" else 13
    load = after + 160
    case.apb += [
        [load, "WE", REG_CS_WDATA_HI, 0],
        [load, "WE", REG_CS_CMD, 2 << 8 | 3],
        [load, "WE", REG_CS_CMD, 1 << 8 | illegal_set],
        [load, "W", REG_CS_CMD, 1 << 8 | 3],
        [load + 2, "R", REG_SET_LOADING, 1 << 3],
        [load + 2, "R", REG_CS_STATUS, 3 << 4 | 1 << 3],
        [load + 2, "WE", REG_CS_CMD, 1 << 8 | 4],
        [load + 2, "W", REG_CS_ADDR, 1027],
        [load + 2, "WE", REG_CS_WDATA_HI, 0],
        [load + 2, "W", REG_CS_CRC, 0],
        [load + 2, "W", REG_CS_CMD, 2 << 8 | 3],
        [load + 40, "R", REG_CS_STATUS, [1 << 2, 0x7]],
        [load + 40, "R", REG_SET_LOADING, 0],
        [load + 40, "R", REG_SET_VALID, 0],
        [load + 40, "R", REG_IRQ_STATUS, [1 << 3, 1 << 3]],
    ]
    case.faults = [
        dict(period=after + 20, channel=5, kind="drop"),
        dict(period=after + 40, channel=7, kind="dup"),
        dict(period=after + 60, channel=2, kind="bad_channel"),
    ]
    return periods


def make_dr12(case):
    """A beat in the cycle rst_ni rises, then a beat and an access in the first ordinary cycle.

    After the power-on reset the channel-0 beat of file period 0 falls in the cycle rst_ni
    rises and is ignored, so the other beats of that period count as bus errors and sidx 0 is
    file period 1. After the second reset the channel-0 beat falls in the first ordinary cycle
    and opens sidx 0 itself."""
    first_trigger = 8 * (100 + case.rng.randrange(16))
    case.pulse(first_trigger + 1)
    periods = first_trigger + START_LAG + 450
    case.first_beat = 20
    case.resets = [[0, 20]]
    case.restarts = [20]
    case.setup(0, cycle=21)
    cut = case.first_beat + PERIOD * (first_trigger + START_LAG + 350)
    case.apb += [[case.period_at(cut) - 20, "R", REG_CNT_BUS_ERR, 11],
                 [case.period_at(cut) - 20, "R", REG_SEQ_NEXT, 1]]
    length = 30
    case.resets.append([cut, length])
    case.restarts.append(cut + length + 2)
    case.setup(case.period_at(cut + length + 2), cycle=cut + length + 1)
    tail = case.period_at(cut + length + 2) + periods - 60
    case.apb += [[tail, "R", REG_CNT_BUS_ERR, 0], [tail, "R", REG_SEQ_NEXT, 1]]
    return periods


def make_reset_in_flight(case):
    """A reset while one event waits for its window, then the same pulses again."""
    first_trigger = 8 * (100 + case.rng.randrange(16))
    second_trigger = first_trigger + 2400
    case.pulse(first_trigger)
    case.pulse(second_trigger)
    periods = second_trigger + START_LAG + 400
    case.resets = [[0, 20]]
    case.restarts = [case.first_beat]
    case.setup(0)
    cut = case.first_beat + PERIOD * (second_trigger + 700) + 37
    case.apb += [[case.period_at(cut) - 10, "R", REG_SEQ_NEXT, 2],
                 [case.period_at(cut) - 10, "R", REG_CNT_EVENTS, 1]]
    length = 50
    restart = cut + length + 2 + 5 * PERIOD + 3
    case.resets.append([cut, length])
    case.restarts.append(restart)
    case.setup(case.period_at(cut), cycle=cut + length + 2)
    case.apb += [[case.period_at(restart) + 2, "R", REG_SEQ_NEXT, 0],
                 [case.period_at(restart) + 2, "R", REG_CNT_EVENTS, 0]]
    tail = case.period_at(restart) + periods - 20
    case.apb += [[tail, "R", REG_SEQ_NEXT, 2], [tail, "R", REG_CNT_EVENTS, 2]]
    return periods


def make_arming(case):
    """Pulses inside and just after the first 512 samples after a reset in mid-traffic."""
    for start in (296, 520, 3200, 5600):
        case.pulse(start)
    periods = 5600 + START_LAG + 400
    case.resets = [[0, 20]]
    case.restarts = [case.first_beat]
    case.setup(0)
    cut = case.first_beat + PERIOD * (5600 + 400) + 91
    case.apb += [[case.period_at(cut) - 10, "R", REG_SEQ_NEXT, 3]]
    length = 64
    restart = cut + length + 2 + 200
    case.resets.append([cut, length])
    case.restarts.append(restart)
    case.setup(case.period_at(cut), cycle=cut + length + 2)
    case.apb += [[case.period_at(restart) + 300, "R", REG_STATUS, [0, 1]],
                 [case.period_at(restart) + 300, "R", REG_SEQ_NEXT, 0],
                 [case.period_at(restart) + 700, "R", REG_STATUS, [1, 1]]]
    return periods


KINDS = dict(nocoef=make_nocoef, dr12_first_cycle=make_dr12,
             reset_in_flight=make_reset_in_flight, arming=make_arming)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case_dir")
    parser.add_argument("--kind", default="nocoef", choices=sorted(KINDS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--variant", default="c")
    args = parser.parse_args()
    case = Case(random.Random(args.seed), args.variant)
    periods = KINDS[args.kind](case)
    traces = case.samples(periods)
    lines, entries, summary = expected_records(case, traces, segments(case, periods))

    out = Path(args.case_dir)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "adc.hex", "w") as hex_file:
        for s in range(periods):
            words = " ".join(f"{traces[c][s] & 0xFFFF:04x}" for c in range(12))
            hex_file.write(f"{words} 000\n")
    stim = dict(seed=args.seed, periods=periods, variant=args.variant,
                first_beat_cycle=case.first_beat, beat_offsets=case.offsets, apb=case.apb,
                resets=case.resets, restart_cycles=case.restarts,
                sink=dict(pattern="none", seed=1), bus_faults=case.faults)
    (out / "stim.json").write_text(json.dumps(stim) + "\n")
    (out / "expected.txt").write_text("".join(line + "\n" for line in lines))
    (out / "directed.json").write_text(json.dumps(dict(records=entries, segments=summary)) + "\n")


if __name__ == "__main__":
    main()
