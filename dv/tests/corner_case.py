#!/usr/bin/env python3
import argparse
import json
import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/model"))
sys.path.insert(0, str(ROOT / "dv/tests"))
import class_case  # noqa: E402
import class_events as ce  # noqa: E402
import lh_model as lm  # noqa: E402
import physics  # noqa: E402
import raw_case  # noqa: E402
import upset_case as uc  # noqa: E402

REG_CLASS_CTRL = 0x02C
REG_CNT_CS_COR = 0x218
REG_ERRLOG_DATA = 0x340
REG_ERRLOG_STATUS = 0x344
LOG_DEPTH = 8

# CLASS_CTRL CASE
CLASS_SPACING = 2600
CLASS_SWITCH = 2000         # periods after an onset, once its record has left

# DOUBLE ERROR AGAINST THE SCRUB WRITE-BACK
SWEEP_SPACING = 2200        # onset to onset, so one event's flips settle before the next
FLIPS_PER_EVENT = 4         # at most two log entries each fit the eight-entry log
SWEEP_FIRST = 300           # cycles after the pass issue of the first sweep point
SWEEP_SPAN = 7000           # cycles covered by the sweep, about one pass
BEFORE_PASSES = 1400        # periods after the onset, before any pass of the event
AFTER_PASSES = 1537 + 500   # periods after the onset, once the walk has passed every set

# RESET DURING A RECORD WITH RAW WINDOWS
# The record of an event with raw windows leaves from about T + 1,700 periods on and takes
# five times its 12,343 words on a one-in-five sink, so it is still being sent at T + 2,100.
RAW_RESET_LAG = 2050        # periods after the onset
RAW_RESET_LENGTH = 20


# LONG PAUSE
# The sample index registers of the bus are moved by 3 * 2^30 periods, a multiple of the ring
# depth, which stands for a pause of that length with CTRL.RUN at 0. The move is made in three
# steps of 2^30, each flipping bits that add exactly that, with eight periods between them.
# A single jump past 2^31 would leave every register that the block keeps near the index from
# period to period (the busy-until register, for one) on the wrong side of it, which a real
# pause never does.
PAUSE_JUMP = 3 << 30
PAUSE_STEPS = ((30,), (30, 31), (30,))
PAUSE_STEP_PERIODS = 8
INDEX_REGISTERS = ("now_q", "sidx_open_q", "sidx_plus1_q", "sidx_plus2_q")
FRONT_BUS = "tb_top.u_dut.u_top.u_front.u_bus"
PAUSE_GAP = 4000            # periods from a pile-up group to the next, or to the pause
PAUSE_LENGTH = 40           # periods with CTRL.RUN at 0 around the steps

# MISSING LANE-3 BEATS AFTER A RESET
# Lines that hold lane 3 of a ring word, in the first periods after the restart, on channels
# at a baseline of 0 LSB so that a dropped beat fires nothing. The events after the reset have
# T near 530 and 600, so every line from 27 on lies in their windows.
LANE3_DROPS = ((27, 4), (31, 5), (103, 6), (207, 7), (311, 4), (1003, 5))


# CASES
def pileup_group(rng, onset):
    """An event, a single-channel pulse that becomes a mark, and a second event whose window
    holds the mark, so its pile-up flag comes from the largest index seen before it."""
    single = [0.0] * lm.NUM_CH
    single[int(rng.integers(lm.NUM_CH))] = 1500.0
    return [(onset, physics.event_amplitudes(rng, 500, 2000)),
            (onset + rng.uniform(700, 1100), single),
            (onset + rng.uniform(1150, 1450), physics.event_amplitudes(rng, 500, 2000))]


def make_long_pause(case_dir, seed, events):
    rng = np.random.default_rng(seed)
    layout = physics.channel_layout()
    thresholds = physics.trigger_thresholds(layout, np.random.default_rng(seed + 1000))
    stim = physics.base_stim(seed, "c", physics.beat_offsets(rng))
    first = physics.standard_setup(stim, layout, thresholds,
                                   coinc=0x200 | physics.COINC_WINDOW)
    onset = first + 200 + PAUSE_GAP
    pulses = pileup_group(rng, onset)
    pause = int(onset) + PAUSE_GAP
    flip = pause + PAUSE_STEP_PERIODS
    onset = pause + PAUSE_LENGTH + PAUSE_GAP
    for _ in range(max(events, 1)):
        pulses += pileup_group(rng, onset)
        onset += PAUSE_GAP + rng.uniform(0, 8)
    stim["apb"] += [[pause, "W", lm.REG_CTRL, 0], [pause + PAUSE_LENGTH, "W", lm.REG_CTRL, 1]]
    stim["sidx_jumps"] = [dict(segment=0, period=flip + 1, jump=PAUSE_JUMP)]
    report = uc.finish(case_dir, rng, layout, stim, pulses)

    grid = stim["first_beat_cycle"] + stim["beat_offsets"][0]
    actions = []
    for step, bits in enumerate(PAUSE_STEPS):
        cycle = grid + lm.PERIOD_CYCLES * (flip + PAUSE_STEP_PERIODS * step) + 64
        for name in INDEX_REGISTERS:
            for bit in bits:
                actions.append(uc.action(uc.ACT_FLIP_AT, len(actions), delay=cycle, arg1=-1,
                                         arg2=bit, name=f"{FRONT_BUS}.{name}"))
    after = [r["seq"] for r in report["records"] if r["type"] == "event" and r["T"] > flip]
    uc.write_upsets(case_dir, actions, extra=dict(flip_period=flip, after=after))


def make_lane3_reset(case_dir, seed):
    """A reset in mid-run over a ring full of older samples, then lane-3 beats dropped in the
    first periods after the restart, inside the windows of the first events."""
    physics.make_case(case_dir, "reset_midrun", seed=seed)
    stim = json.loads((Path(case_dir) / "stim.json").read_text())
    tail_reads = [lm.REG_CNT_EVENTS, lm.REG_CNT_OVERFLOW, lm.REG_CNT_BUS_ERR, lm.REG_SEQ_NEXT]
    if [op[2] for op in stim["apb"][-4:]] != tail_reads:
        raise SystemExit("lane-3 case: the counter reads are not the last four ops")
    stim["apb"] = stim["apb"][:-4]
    stim["bus_faults"] = [dict(period=line, channel=channel, kind="drop")
                          for line, channel in LANE3_DROPS]
    samples, sat = lm.read_adc(Path(case_dir) / "adc.hex", stim["periods"])
    physics.finish_case(case_dir, stim, samples.astype(np.int64), sat,
                        stim["physics"]["channels"])


def make_class_ctrl(case_dir, seed):
    """Three recoils with the trained set loaded: CLASS_CTRL.ENABLE 1, then 0, then 1 again."""
    rng, layout, stim, first = class_case.setup(seed, "c")
    sigmas = ce.sigma_amp(layout)
    stim["apb"] += class_case.load_ops(first - 100, class_case.set_a(), "c")
    onsets = [first + 200 + CLASS_SPACING * (k + 1) + rng.uniform(0, 8) for k in range(3)]
    pulses, truth = [], []
    for onset, label in zip(onsets, (0, 1, 2)):
        group = [ce.recoil(rng, layout, sigmas, onset, label, snr=float(rng.uniform(100, 400)))]
        pulses += group
        truth += [(p.onset, label) for p in group]
    off, on = int(onsets[0]) + CLASS_SWITCH, int(onsets[1]) + CLASS_SWITCH
    stim["apb"] += [[off, "W", REG_CLASS_CTRL, 0], [off, "R", REG_CLASS_CTRL, 0],
                    [on, "W", REG_CLASS_CTRL, 1], [on, "R", REG_CLASS_CTRL, 1]]
    report = class_case.finish(case_dir, stim, rng, layout, pulses, truth)

    # the case must show what it claims, judged on the model's records
    classes = [r["class"] for r in report["records"] if r["type"] == "event"]
    if len(classes) != 3 or classes[1] != lm.CLASS_NOT_VALID or \
            lm.CLASS_NOT_VALID in (classes[0], classes[2]):
        raise SystemExit(f"CLASS_CTRL case: the model gives classes {classes}, expected a "
                         "class, 15 and a class")
    Path(case_dir, "corner.json").write_text(json.dumps(dict(classes=classes)) + "\n")


def make_scrub_read(case_dir, seed, events):
    """Two-bit errors in bin words of channel sets, injected at a sweep of cycles after the
    issue of the pass that reads them, so that some meet the scrub write-back of the word."""
    rng, layout, stim, first = uc.base_case(seed)

    # a zero classifier set keeps the walk from correcting words the RAM powered up with
    loads, loaded = physics.load_ops(first, lm.CLASS_SET, [0] * lm.CLASS_CRC_WORD)
    stim["apb"] += loads
    drain = loaded + 200
    stim["apb"] += [[drain, "RX", REG_ERRLOG_DATA, 0] for _ in range(LOG_DEPTH)]

    onsets = [drain + 200 + SWEEP_SPACING * k + rng.uniform(0, 8) for k in range(events)]
    points = events * FLIPS_PER_EVENT
    plan = []
    for index, onset in enumerate(onsets):
        before, after = int(onset) + BEFORE_PASSES, int(onset) + AFTER_PASSES
        reads = dict(before=len(stim["apb"]))
        stim["apb"] += [[before, "RX", REG_CNT_CS_COR, 0], [before, "RX", REG_ERRLOG_STATUS, 0]]
        reads["after"] = len(stim["apb"])
        stim["apb"] += [[after, "RX", REG_CNT_CS_COR, 0], [after, "RX", REG_ERRLOG_STATUS, 0]]
        stim["apb"] += [[after, "RX", REG_ERRLOG_DATA, 0] for _ in range(LOG_DEPTH)]
        flips = []
        for slot in range(FLIPS_PER_EVENT):
            point = slot * events + index
            channel = (FLIPS_PER_EVENT * index + slot) % lm.NUM_CH
            word = int(rng.integers(1, lm.NUM_BINS))
            bits = sorted(int(b) for b in rng.choice(64, size=2, replace=False))
            flips.append(dict(channel=channel, word=word, bits=bits,
                              delay=SWEEP_FIRST + SWEEP_SPAN * point // points))
        plan.append(dict(onset=onset, reads=reads, flips=flips))

    pulses = [(p["onset"], [1500.0] * lm.NUM_CH) for p in plan]
    report = uc.finish(case_dir, rng, layout, stim, pulses)
    stim = json.loads((Path(case_dir) / "stim.json").read_text())

    # flips follow the pass issue of their channel, peeks read the RAM word before and at the end
    entries = [e for e in uc.event_entries(report) if e["exact"]]
    grid = stim["first_beat_cycle"] + stim["beat_offsets"][0]
    actions, flips = [], []
    for event in plan:
        match = [e for e in entries if abs(e["T"] - event["onset"]) <= class_case.MATCH]
        if len(match) != 1:
            raise SystemExit(f"scrub case: no single exact event near onset {event['onset']:.0f}")
        for flip in event["flips"]:
            address = uc.CH_SET_STRIDE * flip["channel"] + flip["word"]
            actions.append(uc.action(uc.ACT_PEEK, len(actions),
                                     delay=grid + lm.PERIOD_CYCLES * (drain + 10), arg1=address))
            for bit in flip["bits"]:
                actions.append(uc.action(uc.ACT_STORE_PASS, len(actions), match[0]["T"],
                                         flip["channel"], 1, flip["delay"], address, bit))
            actions.append(uc.action(uc.ACT_PEEK, len(actions), delay=grid + lm.PERIOD_CYCLES *
                                     uc.tail_period(stim), arg1=address))
            flips.append(dict(flip, address=address, seq=match[0]["seq"], reads=event["reads"]))
    uc.write_upsets(case_dir, actions, extra=dict(flips=flips))


def make_raw_reset(case_dir, seed):
    """One event selected for raw windows, a reset while its record is on a slow sink, and the
    same event again after the reset, when the ADC file is replayed from its start."""
    rng, layout, stim, first = raw_case.setup(seed)
    thresholds = physics.trigger_thresholds(layout, np.random.default_rng(seed + 1000))
    stim["apb"] += raw_case.raw_writes(first - 50, raw_case.raw_sel())
    stim["sink"] = dict(pattern="one_in_five", seed=seed)
    onset = first + 200 + rng.uniform(0, 8)

    reset_period = int(onset) + RAW_RESET_LAG
    restart_period = reset_period + 3
    grid = stim["first_beat_cycle"]
    stim["resets"] = [[grid + lm.PERIOD_CYCLES * reset_period + 50, RAW_RESET_LENGTH]]
    stim["restart_cycles"] = [grid + lm.PERIOD_CYCLES * restart_period]
    stim["apb"] += physics.config_ops(restart_period + 1, thresholds, holdoff=12)
    loads, last = physics.initial_loads(restart_period + physics.LOAD_START, layout)
    stim["apb"] += loads
    stim["apb"] += raw_case.raw_writes(last + 2, raw_case.raw_sel())
    samples, sat = physics.synthesize(rng, int(onset) + raw_case.TAIL, layout,
                                      [(onset, [1500.0] * lm.NUM_CH)])
    report = physics.finish_case(case_dir, stim, samples, sat, layout)
    after = [r for r in report["records"] if r["segment"] == 1 and r["exact"]]
    if len(after) != 1 or [r["segment"] for r in report["records"]] != [0, 1]:
        raise SystemExit(f"raw reset case: records {report['records']}, expected one in each "
                         "segment")

    # the model times a record by its hand-off to the formatter, not by its last word, so the
    # record that the reset cuts is marked as one that may be lost
    path = Path(case_dir) / "expected.txt"
    lines = path.read_text().splitlines()
    if not lines[0].endswith("?"):
        lines[0] += " ?"
    path.write_text("".join(line + "\n" for line in lines))


# SCORING
def apb_reads(case_dir):
    out = {}
    for line in (Path(case_dir) / "apb_reads.txt").read_text().splitlines():
        parts = line.split()
        out[int(parts[0])] = int(parts[3], 16)
    return out


def score_class_ctrl(case_dir, seen, problems, notes):
    want = json.loads((Path(case_dir) / "corner.json").read_text())["classes"]
    got = [(w[0] >> 24) & 0xF for w in seen if w and w[0] >> 28 == 1]
    notes.append(f"classes {got} with CLASS_CTRL.ENABLE 1, 0 and 1")
    if len(got) != 3 or got[1] != lm.CLASS_NOT_VALID or lm.CLASS_NOT_VALID in (got[0], got[2]):
        problems.append(f"classes {got}, expected {want}")


def score_scrub_read(case_dir, problems, notes):
    plan = json.loads((Path(case_dir) / "upsets.json").read_text())["extra"]["flips"]
    log = uc.read_log(case_dir)
    reads = apb_reads(case_dir)
    flipped = defaultdict(set)
    for values in log["STORE"]:
        flipped[int(values[2])].add(int(values[3]))
    peeks = defaultdict(list)
    for values in log["PEEK"]:
        peeks[int(values[2])].append(int(values[3], 16))

    by_event = defaultdict(list)
    for flip in plan:
        by_event[flip["reads"]["after"]].append(flip)
    counts = defaultdict(int)
    for after, flips in sorted(by_event.items()):
        before = flips[0]["reads"]["before"]
        missing = [i for i in (before, before + 1, after, after + 1) if i not in reads]
        if missing:
            problems.append(f"SEQ {flips[0]['seq']}: the counter reads did not complete")
            continue
        grown = (reads[after] - reads[before]) & 0xFFFFFFFF
        lost = (reads[after + 1] >> 16) - (reads[before + 1] >> 16)
        logged = [reads.get(after + 2 + k, 0) for k in range(LOG_DEPTH)]
        logged = [e for e in logged if e >> 31]
        if reads[before + 1] & 0xF:
            problems.append(f"SEQ {flips[0]['seq']}: the error log held entries before the flips")
        if lost:
            problems.append(f"SEQ {flips[0]['seq']}: {lost} log entries lost")
        if grown != len(logged):
            problems.append(f"SEQ {flips[0]['seq']}: CNT_CS_COR grew by {grown} but the log "
                            f"holds {len(logged)} corrections")
        for flip in flips:
            label = f"SEQ {flip['seq']} set {flip['channel']} word {flip['word']} " \
                    f"+{flip['delay']} cycles"
            address = flip["address"]
            if flipped.get(address) != set(flip["bits"]):
                problems.append(f"{label}: the two bits were not flipped")
                continue
            mine = [e for e in logged if (e >> 16) & 0xF == flip["channel"]
                    and e & 0x7FF == flip["word"]]
            if any((e >> 28) & 3 != 1 for e in mine):
                problems.append(f"{label}: logged as uncorrectable")
            if not 1 <= len(mine) <= 2:
                problems.append(f"{label}: {len(mine)} corrections logged, expected one or two "
                                "(the walk, the filter or both)")
            counts[len(mine)] += 1
            seen = peeks.get(address, [])
            if len(seen) != 2 or seen[0] != seen[1]:
                problems.append(f"{label}: RAM word {[f'{v:016x}' for v in seen]} before the "
                                "flip and at the end")
        strays = [e for e in logged if not any((e >> 16) & 0xF == f["channel"]
                                               and e & 0x7FF == f["word"] for f in flips)]
        if strays:
            problems.append(f"SEQ {flips[0]['seq']}: log entries of other words "
                            f"{[hex(e) for e in strays]}")
    notes.append(f"{len(plan)} double errors: {counts[1]} corrected once, {counts[2]} twice")


def score_raw_reset(case_dir, seen, problems, notes):
    path = Path(case_dir) / "records_cut.txt"
    cut = path.read_text().splitlines() if path.exists() else []
    raw = [w for w in seen if w and w[0] & 0xFFFF == lm.RAW_WORDS]
    notes.append(f"{len(cut)} packet(s) cut by the reset, {len(raw)} complete record(s) with "
                 "raw windows")
    if len(cut) != 1:
        problems.append(f"{len(cut)} packets ended without tlast, expected the one record "
                        "that the reset cut")
    else:
        words = [int(w, 16) for w in cut[0].split()[1:]]
        notes.append(f"the cut packet has {len(words)} words")
        if words[0] & 0xFFFF != lm.RAW_WORDS or not lm.EVENT_WORDS <= len(words) < lm.RAW_WORDS:
            problems.append(f"the cut packet has {len(words)} words and header "
                            f"0x{words[0]:08x}, expected a record with raw windows cut inside "
                            "them")
    if len(raw) != 1:
        problems.append(f"{len(raw)} complete records with raw windows, expected the one after "
                        "the reset")


def score_long_pause(case_dir, seen, problems, notes):
    plan = json.loads((Path(case_dir) / "upsets.json").read_text())
    flips = uc.read_log(case_dir)["FLIP"]
    wanted = [bit for bits in PAUSE_STEPS for _ in INDEX_REGISTERS for bit in bits]
    if len(flips) != len(wanted):
        problems.append(f"{len(flips)} sample index bits flipped, expected {len(wanted)}")
    # each step adds 2^30: bit 30 goes from 0 to 1, or bit 30 from 1 to 0 with bit 31 from 0
    old_values = [int(v[-1]) for v in flips]
    expected = [0] * len(INDEX_REGISTERS) + [1, 0] * len(INDEX_REGISTERS) + \
        [0] * len(INDEX_REGISTERS)
    if old_values != expected[:len(old_values)]:
        problems.append(f"the sample index bits held {old_values} before their flips, so the "
                        "steps did not add 2^30 each")
    if len({int(v[1]) for v in flips}) != len(PAUSE_STEPS):
        problems.append("the sample index registers were not flipped together in each step")
    after = set(plan["extra"]["after"])
    records = [w for w in seen if w[0] >> 28 == 1 and len(w) >= lm.EVENT_WORDS and w[1] in after]
    flagged = [w for w in records if (w[0] >> 16) & lm.EVENT_FLAG_PILEUP]
    notes.append(f"{len(flagged)} of {len(records)} event records after the pause flagged "
                 "pile-up")
    if not flagged:
        problems.append("no event record after the pause carries the pile-up flag")
    if any(w[4] < PAUSE_JUMP for w in records):
        problems.append("an event after the pause has T below the jump")


def score(case_dir, test, seen):
    problems, notes, figures = [], [], {}
    if test["kind"] == "long_pause":
        score_long_pause(case_dir, seen, problems, notes)
    elif test["kind"] == "raw_reset":
        score_raw_reset(case_dir, seen, problems, notes)
    elif test["kind"] == "class_ctrl":
        score_class_ctrl(case_dir, seen, problems, notes)
    elif test["kind"] == "scrub_read":
        score_scrub_read(case_dir, problems, notes)
    return problems, notes, figures


def case_periods(kind, events, seed):
    if kind == "raw_reset":
        _, _, _, first = raw_case.setup(seed)
        return first + 208 + raw_case.TAIL
    if kind == "class_ctrl":
        _, _, _, first = class_case.setup(seed, "c")
        return int(first + 200 + CLASS_SPACING * 3 + 8) + class_case.TAIL
    if kind == "long_pause":
        _, _, _, first = uc.base_case(seed)
        return first + 200 + PAUSE_LENGTH + (events + 2) * PAUSE_GAP + 1450 + 4200
    if kind == "lane3_reset":
        return physics.make_case(None, "reset_midrun", 1, seed, periods_only=True)
    _, _, _, first = uc.base_case(seed)
    return first + 400 + lm.CLASS_CRC_WORD // 4 + SWEEP_SPACING * events + 4200


MAKERS = {
    "class_ctrl": lambda a: make_class_ctrl(a.case_dir, a.seed),
    "scrub_read": lambda a: make_scrub_read(a.case_dir, a.seed, a.events),
    "raw_reset": lambda a: make_raw_reset(a.case_dir, a.seed),
    "long_pause": lambda a: make_long_pause(a.case_dir, a.seed, a.events),
    "lane3_reset": lambda a: make_lane3_reset(a.case_dir, a.seed),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case_dir")
    parser.add_argument("--kind", required=True, choices=sorted(MAKERS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--events", type=int, default=1)
    parser.add_argument("--variant", default="c")
    args = parser.parse_args()
    Path(args.case_dir).mkdir(parents=True, exist_ok=True)
    MAKERS[args.kind](args)


if __name__ == "__main__":
    main()
