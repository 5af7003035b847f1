#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/model"))
import lh_model as lm  # noqa: E402
import physics as ph  # noqa: E402

TAIL = 4200
ONE_IN_FIVE = 5
SPACING = 3000            # onset to onset of the directed selection events
PILEUP_GAP = 400          # second pulse of a pile-up pair, inside both windows
REG_WRITE_LEAD = 700      # selection registers are written this long before the next onset
LATE_LOAD = 7             # channel whose set the selection case loads only halfway
STALL_CYCLES = 256_000    # 4 ms
STALL_WORD = lm.EVENT_WORDS - 1 + 5 * lm.RAW_CH_WORDS + 500   # in the middle of channel 5
RATES = {"raw_slow_sink": 100.0, "raw_long": 500.0}   # events/s
EARLIEST_HANDOVER = 1672  # after T, once every pile-up mark of the window has arrived


def raw_sel(enable=1, no_pileup=0, min_ch=0, mask=0xFFF):
    return enable | (no_pileup << 1) | (min_ch << 8) | (mask << 16)


def raw_writes(period, sel, amp_min=0, chi2_max=0xFFFFFFFF):
    return [[period, "W", lm.REG_RAW_SEL, sel],
            [period, "W", lm.REG_RAW_AMP_MIN, amp_min & 0xFFFFFFFF],
            [period, "W", lm.REG_RAW_CHI2_MAX, chi2_max & 0xFFFFFFFF]]


def setup(seed, skip_load=None):
    """Configuration, the loads of every channel set except skip_load, and RUN, with holdoff
    12 blocks as in the burst cases. Returns the generator, layout, stim and first free period."""
    rng = np.random.default_rng(seed)
    layout = ph.channel_layout()
    thresholds = ph.trigger_thresholds(layout, np.random.default_rng(seed + 1000))
    stim = ph.base_stim(seed, "r", ph.beat_offsets(rng))
    start = 1
    stim["apb"] += [[start, "R", lm.REG_CONFIG, (12 << 8) | 1]]
    stim["apb"] += ph.config_ops(start, thresholds, run=False, holdoff=12)
    period = start + ph.LOAD_START
    valid = 0
    for c, params in enumerate(layout):
        if c == skip_load:
            continue
        load, _ = ph.load_ops(period, c, ph.quantize_set(params))
        stim["apb"] += load
        period += ph.LOAD_SPACING
        valid |= 1 << c
    stim["apb"].append([period, "R", lm.REG_SET_VALID, valid])
    stim["apb"].append([period + 2, "W", lm.REG_CTRL, 1])
    return rng, layout, stim, period + 130


def check_exact(report, what):
    loose = [r for r in report["records"] if not r["exact"]]
    if loose:
        reasons = sorted({reason for r in loose for reason in r["reasons"]})
        raise ValueError(f"{what}: {len(loose)} records are not exactly predictable "
                         f"({'; '.join(reasons)})")


# SELECTION RULES
def selection_steps(fields):
    """Register settings of each step, the outcome the step is meant to show, and its name.
    fields(step) gives the model's channel values of the step's first event, so the AMP and
    CHI2 edges sit exactly on them."""
    def sixth_largest(step):
        return sorted(ch["amp"] for ch in fields(step))[-6]

    return [
        dict(name="ENABLE 0", regs=None, want=False),
        dict(name="MIN_CH 0 with an empty mask", regs=(raw_sel(mask=0),), want=True),
        dict(name="MIN_CH 13", regs=(raw_sel(min_ch=13),), want=False),
        dict(name="MIN_CH 15", regs=(raw_sel(min_ch=15),), want=False, ch_en=0xFFF & ~(1 << 3)),
        dict(name="MIN_CH at 10 qualifying", regs=(raw_sel(min_ch=10),), want=True),
        dict(name="MIN_CH one above 10 qualifying", regs=(raw_sel(min_ch=11),), want=False),
        dict(name="only a channel without coefficients",
             regs=(raw_sel(min_ch=1, mask=1 << LATE_LOAD),), want=False),
        dict(name="only a disabled channel", regs=(raw_sel(min_ch=1, mask=1 << 3),), want=False),
        dict(name="CH_MASK of one good channel", regs=(raw_sel(min_ch=1, mask=1 << 5),),
             want=True),
        dict(name="all 12 with AMP_MIN -1", regs=(raw_sel(min_ch=12), -1), want=True,
             load=True, ch_en=0xFFF),
        dict(name="AMP_MIN at AMP", regs=lambda s: (raw_sel(min_ch=1, mask=1 << 2),
                                                   fields(s)[2]["amp"]), want=True),
        dict(name="AMP_MIN one above AMP", regs=lambda s: (raw_sel(min_ch=1, mask=1 << 2),
                                                          fields(s)[2]["amp"] + 1), want=False),
        dict(name="CHI2_MAX at CHI2", regs=lambda s: (raw_sel(min_ch=1, mask=1 << 9), 0,
                                                     fields(s)[9]["chi2"]), want=True),
        dict(name="CHI2_MAX one below CHI2", regs=lambda s: (raw_sel(min_ch=1, mask=1 << 9), 0,
                                                            fields(s)[9]["chi2"] - 1),
             want=False),
        dict(name="AMP_MIN at the sixth largest AMP, MIN_CH 6",
             regs=lambda s: (raw_sel(min_ch=6), sixth_largest(s)), want=True),
        dict(name="AMP_MIN at the sixth largest AMP, MIN_CH 7",
             regs=lambda s: (raw_sel(min_ch=7), sixth_largest(s)), want=False),
        dict(name="NO_PILEUP with a pile-up pair", regs=(raw_sel(no_pileup=1),), want=False,
             pileup=True),
        dict(name="NO_PILEUP without pile-up", regs=(raw_sel(no_pileup=1),), want=True),
        dict(name="pile-up pair with NO_PILEUP 0", regs=(raw_sel(),), want=True, pileup=True),
    ]


def select_case(case_dir, seed):
    rng, layout, stim, first = setup(seed, skip_load=LATE_LOAD)
    base_apb = list(stim["apb"])

    # one or two 12-channel pulses per step
    steps = selection_steps(lambda s: None)
    onsets, pulses = [], []
    onset = first + 400
    for step in steps:
        onsets.append(onset)
        pulses.append((onset + rng.uniform(0, 8), ph.event_amplitudes(rng, 800, 3000)))
        if step.get("pileup"):
            pulses.append((onset + PILEUP_GAP, ph.event_amplitudes(rng, 800, 3000)))
        onset += SPACING + (PILEUP_GAP if step.get("pileup") else 0)
    periods = int(max(p[0] for p in pulses)) + TAIL
    samples, sat = ph.synthesize(rng, periods, layout, pulses)

    def build(fields):
        stim["apb"] = list(base_apb)
        for index, step in enumerate(selection_steps(fields)):
            period = onsets[index] - REG_WRITE_LEAD
            if step.get("load"):
                load, _ = ph.load_ops(period - 300, LATE_LOAD,
                                      ph.quantize_set(layout[LATE_LOAD]))
                stim["apb"] += load
                stim["apb"].append([period - 150, "R", lm.REG_SET_VALID, 0xFFF])
            if "ch_en" in step:
                stim["apb"].append([period, "W", lm.REG_CH_EN, step["ch_en"]])
            regs = step["regs"]
            if callable(regs):
                regs = regs(index)
            if regs is not None:
                stim["apb"] += raw_writes(period, *regs)
        stim["apb"].append([onsets[-1] + SPACING, "R", lm.REG_RAW_SEL, raw_sel()])
        stim["selection_steps"] = [s["name"] for s in selection_steps(fields)]
        return ph.finish_case(case_dir, stim, samples, sat, layout)

    # the first pass finds the channel values that the edges of the second are set on
    report = build(lambda s: [dict(amp=0, chi2=1)] * lm.NUM_CH)
    events = [r for r in report["records"] if r["type"] == "event"]
    firsts = []
    for index, onset in enumerate(onsets):
        near = [r for r in events if onset - 64 <= r["T"] <= onset + 160]
        if not near:
            raise ValueError(f"step {index} formed no event")
        firsts.append(near[0])
    report = build(lambda s: firsts[s]["channels"])
    check_exact(report, "selection case")

    # every step must show the outcome it was set up for
    lengths = {}
    for line, entry in zip((Path(case_dir) / "expected.txt").read_text().splitlines(),
                           report["records"]):
        lengths[entry["seq"]] = len(line.split())
    for index, step in enumerate(selection_steps(lambda s: firsts[s]["channels"])):
        onset = onsets[index]
        span = onset + (PILEUP_GAP if step.get("pileup") else 0)
        mine = [r for r in report["records"] if r["type"] == "event"
                and onset - 64 <= r["T"] <= span + 160]
        if len(mine) != (2 if step.get("pileup") else 1):
            raise ValueError(f"step '{step['name']}' formed {len(mine)} events")
        for record in mine:
            got = lengths[record["seq"]] == lm.RAW_WORDS
            if got != step["want"] or bool(record["pileup"]) != bool(step.get("pileup")):
                raise ValueError(f"step '{step['name']}': the model selects {got}, "
                                 f"pile-up {record['pileup']}")
    return report


# STALL DURING A READOUT
def stall_case(case_dir, seed):
    rng, layout, stim, first = setup(seed)
    stim["apb"] += raw_writes(first - 100, raw_sel())
    onset = first + 400
    onsets = [onset, onset + 1950, onset + 6500, onset + 9500]
    pulses = [(o + rng.uniform(0, 8), ph.event_amplitudes(rng, 800, 3000)) for o in onsets]

    # the stall begins at a word of the first record, somewhere between its earliest hand-over
    # and the latest time the passes allow
    lag_lo, lag_hi = ph.TRIGGER_LAG
    word_periods = STALL_WORD // lm.PERIOD_CYCLES + 1
    lo = onset + lag_lo + EARLIEST_HANDOVER
    hi = onset + lag_hi + lm.START_LAG + lm.charge_of(12) + lm.EMIT_MARGIN + word_periods
    first_cycle = ph.FIRST_BEAT_CYCLE + lm.PERIOD_CYCLES * lo
    last_cycle = ph.FIRST_BEAT_CYCLE + lm.PERIOD_CYCLES * (hi + lm.RAW) + STALL_CYCLES
    stim["sink"] = dict(pattern=f"stall_word:{STALL_CYCLES}@{STALL_WORD}", seed=seed,
                        window=[first_cycle, last_cycle])
    periods = int(onsets[-1]) + TAIL
    samples, sat = ph.synthesize(rng, periods, layout, pulses)
    return ph.finish_case(case_dir, stim, samples, sat, layout)


# POISSON TRAFFIC
def slow_sink_margin(onsets):
    """Worst margin, in periods, of the last raw read of every record against T + 3587 on the
    one-in-five sink: T as late as the trigger allows, every record handed over at the latest
    pass finish of 12 channels, and a raw record taking 5 cycles per word."""
    service = lm.RAW_WORDS * ONE_IN_FIVE / lm.PERIOD_CYCLES
    last_read = (lm.RAW_WORDS - 4) * ONE_IN_FIVE / lm.PERIOD_CYCLES
    free = -1e18
    worst = 1e18
    for onset in onsets:
        t = onset + ph.TRIGGER_LAG[1]
        begin = max(t + lm.START_LAG + lm.charge_of(12) + lm.EMIT_MARGIN, free)
        free = begin + service
        worst = min(worst, t + lm.RAW_OVERWRITE_LAG - (begin + last_read))
    return worst


def poisson_case(case_dir, kind, events, seed, rate):
    rng, layout, stim, first = setup(seed)
    stim["apb"] += raw_writes(first - 100, raw_sel())
    onsets = ph.poisson_onsets(rng, first, events, rate)
    if kind == "raw_slow_sink":
        stim["sink"] = dict(pattern="one_in_five", seed=seed)
        margin = slow_sink_margin(onsets)
        stim["slow_sink_margin"] = round(margin, 1)
        if margin <= 0:
            raise ValueError(f"the drawn onsets let a raw readout run {-margin:.0f} periods past "
                             "its window on the one-in-five sink, so the case cannot expect "
                             "exact windows")
    pulses = [(o, ph.event_amplitudes(rng, 400, 4000)) for o in onsets]
    periods = int(onsets[-1]) + TAIL
    samples, sat = ph.synthesize(rng, periods, layout, pulses)
    return ph.finish_case(case_dir, stim, samples, sat, layout)


def case_periods(kind, events, seed, rate=None):
    """Lines of the case, for the acceptance plan."""
    rate = rate or RATES.get(kind, 500.0)
    if kind == "raw_select":
        steps = selection_steps(lambda s: None)
        pairs = sum(1 for s in steps if s.get("pileup"))
        return 1500 + len(steps) * SPACING + pairs * PILEUP_GAP + TAIL
    if kind == "raw_stall":
        return 1500 + 9900 + TAIL
    return 1500 + int(events * ph.SAMPLE_RATE / rate) + TAIL


def make_case(case_dir, kind, events, seed, rate):
    if kind == "raw_select":
        return select_case(case_dir, seed)
    if kind == "raw_stall":
        return stall_case(case_dir, seed)
    if kind in ("raw_slow_sink", "raw_long"):
        return poisson_case(case_dir, kind, events, seed, rate)
    raise ValueError(f"unknown kind {kind}")


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("case_dir")
    parser.add_argument("--kind", required=True)
    parser.add_argument("--events", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rate", type=float, default=500.0)
    parser.add_argument("--variant", choices=("r",), default="r")
    args = parser.parse_args(argv[1:])
    report = make_case(args.case_dir, args.kind, args.events, args.seed, args.rate)
    records = report["records"]
    inexact = sum(1 for r in records if not r["exact"])
    print(f"{args.case_dir}: {len(records)} records, {inexact} not exactly predictable")
    stim = json.loads((Path(args.case_dir) / "stim.json").read_text())
    if "slow_sink_margin" in stim:
        print(f"worst readout margin on the one-in-five sink: {stim['slow_sink_margin']} periods")
    for note in report["notes"]:
        print("note:", note)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
