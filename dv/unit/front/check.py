#!/usr/bin/env python3
import sys
from collections import Counter
from pathlib import Path

EXACT = {
    "S": "accepted samples",
    "P": "period starts",
    "B": "bus errors",
    "A": "armed changes",
    "V": "events",
    "M": "pulse marks",
}


def read(path):
    if not path.exists():
        sys.exit(f"check: {path} is missing")
    with open(path) as f:
        return [tuple(int(v) if v.lstrip("-").isdigit() else v for v in line.split()) for line in f]


def main():
    build_dir = Path(sys.argv[1])
    expected = read(build_dir / "expected.txt")
    logged = read(build_dir / "front_log.txt")
    stim = read(build_dir / "stim.txt")
    failures = 0

    done = [line for line in logged if line[0] == "D"]
    if len(done) != 1:
        sys.exit("check: the simulation did not run to its end")
    if done[0][2] != 0:
        print(f"check: the testbench counted {done[0][2]} errors")
        failures += 1
    sim_log = (build_dir / "sim.log").read_text() if (build_dir / "sim.log").exists() else ""
    if "%Error" in sim_log or "Assertion failed" in sim_log:
        print("check: sim.log reports an error or a failed assertion")
        failures += 1

    for kind, name in EXACT.items():
        want = [line for line in expected if line[0] == kind]
        got = [line for line in logged if line[0] == kind]
        missing = sorted((Counter(want) - Counter(got)).elements(), key=lambda line: line[1])
        extra = sorted((Counter(got) - Counter(want)).elements(), key=lambda line: line[1])
        order_ok = [line[1:] for line in got] == [line[1:] for line in want]
        status = "ok" if not missing and not extra and order_ok else "FAIL"
        print(f"check: {name:17s} expected {len(want):6d} logged {len(got):6d} {status}")
        if status != "ok":
            failures += 1
            for line in missing[:5]:
                print("  missing", *line)
            for line in extra[:5]:
                print("  extra  ", *line)

    # FIR sums, keyed by segment, channel and block
    resets = sorted(line[0] for line in stim if line[1] == 3)
    want = {}
    optional = {}
    for line in expected:
        if line[0] in ("F", "f"):
            key = (line[2], line[3], line[4])
            (want if line[0] == "F" else optional)[key] = line[5]
    got = {}
    for _, cycle, now, ch, value in (line for line in logged if line[0] == "F"):
        segment = sum(1 for r in resets if r < cycle)
        block = now // 8 - 1
        if block >= 63:
            got[(segment, ch, block)] = value
    wrong = [k for k, v in got.items() if want.get(k, optional.get(k)) != v]
    absent = [k for k in want if k not in got]
    status = "ok" if not wrong and not absent else "FAIL"
    print(f"check: {'FIR sums':17s} expected {len(want):6d} logged {len(got):6d} {status}")
    if status != "ok":
        failures += 1
        for k in wrong[:5]:
            print("  wrong ", k, got[k], want.get(k, optional.get(k)))
        for k in absent[:5]:
            print("  absent", k, want[k])

    if failures:
        sys.exit(f"check: FAILED ({failures})")
    print("check: PASSED")


if __name__ == "__main__":
    main()
