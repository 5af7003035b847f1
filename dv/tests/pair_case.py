#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import physics  # noqa: E402

# Two 12-channel events whose triggers lie closer than one event's passes, so the second
# becomes ready while the first still runs. The short holdoff lets the second pulse fire.
HOLDOFF = 12


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case_dir")
    parser.add_argument("--gaps", default="200")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--variant", default="c")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    layout = physics.channel_layout()
    thresholds = physics.trigger_thresholds(layout, np.random.default_rng(args.seed + 1000))
    stim = physics.base_stim(args.seed, args.variant, physics.beat_offsets(rng))
    first = physics.standard_setup(stim, layout, thresholds, holdoff=HOLDOFF)

    pulses = []
    onset = first + 300.37
    for gap in (int(g) for g in args.gaps.split(",")):
        pulses.append((onset, [1500.0] * 12))
        pulses.append((onset + gap, [1500.0] * 12))
        onset += gap + 4000
    periods = int(pulses[-1][0]) + 4200
    samples, sat = physics.synthesize(rng, periods, layout, pulses)
    physics.finish_case(args.case_dir, stim, samples, sat, layout)


if __name__ == "__main__":
    main()
