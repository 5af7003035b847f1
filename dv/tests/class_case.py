#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/model"))
import class_events as ce  # noqa: E402
import class_train  # noqa: E402
import lh_class_model as cm  # noqa: E402
import lh_model as lm  # noqa: E402
import physics  # noqa: E402

REG_SET_VALID = 0x318
REG_SET_DEGRADED = 0x320
CLASS_BIT = 1 << lm.CLASS_SET
AGREEMENT = 0.98
SPACING = 2600                # periods between events, as in the physics cases
DIRECTED_SPACING = 3000
FLIP_WORD = 452               # last weight word, W3[3][10..15]
FLIP_BITS = (5, 27, 58)
FLIP_ARM = 1000               # periods after the onset, before the event's inference can start
CORRECTED_WORD = 300          # a W1 weight word
CORRECTED_BITS = (3, 40)
MATCH = 150                   # samples between a record's T and the onset it belongs to
TAIL = 4200                   # periods after the last onset


# SETS
def set_a():
    return cm.read_set_file(class_train.SET_FILE)


def rotated(words):
    """The same network with its outputs moved up by one class, so every class changes."""
    cs = cm.parse_set(words)
    cs.w3 = cs.w3[-1:] + cs.w3[:-1]
    cs.b3 = cs.b3[-1:] + cs.b3[:-1]
    return cm.pack_set(cs)


def load_ops(period, words, variant):
    """APB ops of a classifier set load, followed by reads of its state. In -R every begin,
    word write and commit of set 12 must be refused."""
    ops, end = physics.load_ops(period, lm.CLASS_SET, words[:cm.CRC_WORD])
    if variant == "r":
        for op in ops:
            if op[2] in (lm.REG_CS_CMD, lm.REG_CS_WDATA_HI):
                op[1] = "WE"
    valid = CLASS_BIT if variant == "c" else 0
    ops.append([end + 40, "R", REG_SET_VALID, [valid, CLASS_BIT]])
    ops.append([end + 40, "R", REG_SET_DEGRADED, [0, CLASS_BIT]])
    return ops


# CASES
def setup(seed, variant):
    rng = np.random.default_rng(seed)
    layout = physics.channel_layout()
    thresholds = physics.trigger_thresholds(layout, np.random.default_rng(seed + 1000))
    stim = physics.base_stim(seed, variant, physics.beat_offsets(rng))
    first = physics.standard_setup(stim, layout, thresholds)
    return rng, layout, stim, first


def stream(seed, events, variant):
    """Events of the four classes in turn, with the trained set loaded before the first."""
    rng, layout, stim, first = setup(seed, variant)
    sigmas = ce.sigma_amp(layout)
    stim["apb"] += load_ops(first - 100, set_a(), variant)
    pulses, truth = [], []
    onset = first + 200
    for index in range(events):
        onset += SPACING + rng.uniform(0, 8)
        label = (index + seed) % 4
        group = ce.event_pulses(rng, layout, sigmas, onset, label)
        pulses += group
        truth += [(p.onset, label) for p in group]
        onset = group[-1].onset
    return rng, layout, stim, pulses, truth


def case_periods(kind, events, seed):
    """Lines of the case that make-case would write, for the acceptance plan."""
    if kind == "class_directed":
        rng, layout, stim, first = setup(seed, "c")
        return int(first + 200 + DIRECTED_SPACING * 8 + 8) + TAIL
    _, _, _, pulses, _ = stream(seed, events, "c")
    return int(max(p.onset for p in pulses)) + TAIL


def directed_case(case_dir, seed, variant):
    """One event without a classifier set, two under set A, an uncorrectable weight word read
    by the third inference, one more on the degraded set, two after a reload with the outputs
    rotated (the second reading a word with two flipped bits), and one after A is loaded
    again."""
    rng, layout, stim, first = setup(seed, variant)
    sigmas = ce.sigma_amp(layout)
    words_a = set_a()
    words_b = rotated(words_a)
    labels = [1, 0, 2, 1, 0, 2, 1, 0]
    onsets = [first + 200 + DIRECTED_SPACING * (k + 1) + rng.uniform(0, 8)
              for k in range(len(labels))]
    pulses, truth = [], []
    for onset, label in zip(onsets, labels):
        group = [ce.recoil(rng, layout, sigmas, onset, label, snr=float(rng.uniform(100, 400)))]
        pulses += group
        truth += [(p.onset, label) for p in group]

    between = [int(o) + 2000 for o in onsets]
    stim["apb"] += load_ops(between[0], words_a, variant)
    flip_period = int(onsets[3]) + FLIP_ARM
    flip_cycle = stim["first_beat_cycle"] + lm.PERIOD_CYCLES * flip_period
    stim["store_flips"] = [[flip_cycle, lm.CLASS_SET, FLIP_WORD, list(FLIP_BITS), 1]]
    # a degraded set stays valid, since a pass may hold a degraded channel set and flag it
    stim["apb"].append([between[3], "R", REG_SET_DEGRADED, [CLASS_BIT, CLASS_BIT]])
    stim["apb"].append([between[3], "R", REG_SET_VALID, [CLASS_BIT, CLASS_BIT]])
    stim["apb"] += load_ops(between[4], words_b, variant)

    # two flipped bits read by the inference of event 6 are corrected and change nothing
    flip_period = int(onsets[6]) + FLIP_ARM
    flip_cycle = stim["first_beat_cycle"] + lm.PERIOD_CYCLES * flip_period
    stim["store_flips"].append([flip_cycle, lm.CLASS_SET, CORRECTED_WORD, list(CORRECTED_BITS), 1])
    stim["apb"].append([between[6], "R", REG_SET_DEGRADED, [0, CLASS_BIT]])
    stim["apb"] += load_ops(between[6], words_a, variant)
    report = finish(case_dir, stim, rng, layout, pulses, truth)

    # the case must show what it claims, judged on the model's records
    classes = [(r["T"], r["class"]) for r in report["records"] if r["type"] == "event"]
    want = [None] * len(onsets)
    for t, k in classes:
        near = [i for i, o in enumerate(onsets) if abs(t - o) <= MATCH]
        if len(near) == 1:
            want[near[0]] = k
    cs_a = cm.parse_set(words_a)
    expected_a = []
    for entry in report["records"]:
        if entry["type"] == "event":
            expected_a.append(cm.classify(cs_a, cm.channel_features(entry["channels"])))
    problems = []
    if None in want:
        problems.append(f"an event gave no record or more than one: {want}")
    else:
        if want[0] != 15 or want[3] != 15 or want[4] != 15:
            problems.append(f"events 0, 3 and 4 must have CLASS 15, the model gives {want}")
        if 15 in want[1:3] + want[5:]:
            problems.append(f"events 1, 2 and 5 to 7 must be classified, the model gives {want}")
        if len(expected_a) == len(want) and any(want[i] == expected_a[i] for i in (5, 6)):
            problems.append("the rotated set leaves a class unchanged")
    if problems:
        raise SystemExit("directed classifier case: " + "; ".join(problems))
    return report


def finish(case_dir, stim, rng, layout, pulses, truth):
    periods = int(max(p.onset for p in pulses)) + TAIL
    samples, sat = ce.synthesize(rng, periods, layout, pulses)
    report = physics.finish_case(case_dir, stim, samples, sat, layout)
    for entry, record in zip(report["records"], Path(case_dir, "expected.txt").read_text()
                             .splitlines()):
        entry["class"] = int(record.split()[0], 16) >> 24 & 0xF
    Path(case_dir, "class_truth.json").write_text(json.dumps(truth) + "\n")
    return report


# SCORING
def signed(value, bits):
    return value - (1 << bits) if value & (1 << (bits - 1)) else value


def score(case_dir, seen):
    """Per shard: the classes seen against the model's, the floating-point network's and the
    class each event was made as."""
    case_dir = Path(case_dir)
    expected, unsure = {}, set()
    for line in (case_dir / "expected.txt").read_text().splitlines():
        words = [int(w, 16) for w in line.rstrip("?").split()]
        if words and words[0] >> 28 == 1:
            expected[words[1]] = words
            if line.rstrip().endswith("?"):
                unsure.add(words[1])
    truth = json.loads((case_dir / "class_truth.json").read_text())
    cs = cm.parse_set(set_a())
    network = class_train.read_float()
    out = dict(model=[0, 0], network=[0, 0], truth=[0, 0], unsure=0, mismatches=[])
    for words in seen:
        if len(words) != lm.EVENT_WORDS or words[0] >> 28 != 1:
            continue
        seq, got = words[1], (words[0] >> 24) & 0xF
        want = expected.get(seq)
        if seq in unsure:
            # the runner matches these against the model's alternatives
            out["unsure"] += 1
        elif want is not None and (want[0] >> 24) & 0xF == got:
            out["model"][0] += 1
            out["model"][1] += 1
        else:
            out["model"][1] += 1
            model_class = "none" if want is None else (want[0] >> 24) & 0xF
            out["mismatches"].append(f"{case_dir.name} SEQ {seq}: CLASS {got}, model "
                                     f"{model_class}")
        values = cm.record_features(words)
        floating = class_train.float_class(network, cs, values)
        out["network"][1] += 1
        if floating == got:
            out["network"][0] += 1
        else:
            out["mismatches"].append(f"{case_dir.name} SEQ {seq}: CLASS {got}, floating-point "
                                     f"network {floating}")
        t = words[4]
        near = [label for onset, label in truth if abs(t - onset) <= MATCH]
        if near:
            out["truth"][1] += 1
            out["truth"][0] += near[0] == got
    return out


def total(results, problems, notes):
    """Sums the shards' scores. Every class must equal the model's and at least 98% the
    floating-point network's."""
    if not results or any(r is None for r in results):
        problems.append("a shard has no classifier score")
        return
    model = [sum(r["model"][k] for r in results) for k in (0, 1)]
    network = [sum(r["network"][k] for r in results) for k in (0, 1)]
    truth = [sum(r["truth"][k] for r in results) for k in (0, 1)]
    mismatches = [m for r in results for m in r["mismatches"]]
    if not network[1]:
        problems.append("no event record to score")
        return
    share = network[0] / network[1]
    notes.append(f"CLASS equals the model on {model[0]} of {model[1]} exactly predicted event "
                 "records")
    unsure = sum(r["unsure"] for r in results)
    if unsure:
        notes.append(f"{unsure} event records with alternatives are left to the record check")
    notes.append(f"CLASS equals the floating-point network on {network[0]} of {network[1]} "
                 f"({100 * share:.2f} %, limit {100 * AGREEMENT:.0f} %)")
    if truth[1]:
        notes.append(f"CLASS equals the class the event was made as on {truth[0]} of {truth[1]} "
                     f"({100 * truth[0] / truth[1]:.2f} %)")
    for line in mismatches[:50]:
        notes.append("mismatch " + line)
    if len(mismatches) > 50:
        notes.append(f"... {len(mismatches) - 50} more mismatches")
    if model[0] != model[1]:
        problems.append(f"CLASS differs from the model on {model[1] - model[0]} records")
    if share < AGREEMENT:
        problems.append(f"CLASS equals the floating-point network on {100 * share:.2f} %, below "
                        f"{100 * AGREEMENT:.0f} %")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case_dir")
    parser.add_argument("--kind", required=True)
    parser.add_argument("--events", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--variant", default="c")
    args = parser.parse_args()
    if args.kind == "class":
        rng, layout, stim, pulses, truth = stream(args.seed, args.events, args.variant)
        report = finish(args.case_dir, stim, rng, layout, pulses, truth)
    elif args.kind == "class_directed":
        report = directed_case(args.case_dir, args.seed, args.variant)
    else:
        raise SystemExit(f"unknown kind {args.kind}")
    inexact = sum(1 for r in report["records"] if not r["exact"])
    print(f"{args.case_dir}: {len(report['records'])} records, {inexact} not exactly predictable")
    for note in report["notes"]:
        print("note:", note)


if __name__ == "__main__":
    main()
