import pathlib
import sys

import numpy as np

VERDICT_LIMIT = 40


def main():
    build = pathlib.Path(sys.argv[1])
    failures = []
    if "TB PASS" not in (build / "sim.log").read_text():
        failures.append("testbench did not report TB PASS")

    data = np.load(build / "expect.npz")
    expect, kinds, keys = data["expect"], data["kinds"], data["keys"]
    rows = np.loadtxt(build / "verdicts.txt", dtype=np.int64, ndmin=2)
    if len(rows) != len(expect):
        failures.append(f"{len(rows)} verdict rows for {len(expect)} passes")
    seen = rows[:, 4] >= 0
    dropped = [int(r[0]) for r in rows if r[4] < 0]
    print(f"passes {len(rows)}, with a verdict {int(seen.sum())}, dropped by the reset {dropped}")
    if len(dropped) > 3:
        failures.append("the reset dropped more than the three passes in flight")

    # every clean pass reaches a verdict, re-runs included, and none fails
    clean = kinds == "clean"
    for kind in ("clean", "fault"):
        pick = (kinds == kind) & seen
        fwd = int(np.sum(rows[pick, 2]))
        inv = int(np.sum(rows[pick, 3]))
        print(f"{kind} passes with a verdict {int(pick.sum())}: forward fails {fwd}, inverse fails {inv}")
    if np.any(rows[clean & seen, 2:4] != 0):
        failures.append("a clean pass failed in the testbench")
    if np.any(expect[clean] != 0) or int(data["clean_fail"]) != 0:
        failures.append("a clean pass fails the reference compare")
    for p in np.nonzero(clean & ~seen)[0]:
        again = [q for q in range(p + 1, len(rows)) if seen[q] and keys[q] == keys[p]]
        if not again:
            failures.append(f"clean pass {p} was dropped and not run again")
    mismatch = seen & np.any(rows[:, 2:4] != expect, axis=1)
    for p in np.nonzero(mismatch)[0]:
        failures.append(f"pass {p} verdict {rows[p, 2:4]} expected {expect[p]}")
    # the energy and linear parts of the forward verdict, taken inside the checker
    parts = data["parts"]
    inner = rows[:, 5] >= 0
    for p in np.nonzero(inner & np.any(rows[:, 5:7] != parts, axis=1))[0]:
        failures.append(f"pass {p} energy and linear verdicts {rows[p, 5:7]} expected {parts[p]}")
    print(f"forward parts seen {int(inner.sum())}: energy fails {int(rows[inner, 5].sum())},"
          f" linear fails {int(rows[inner, 6].sum())}")
    if np.any(rows[clean & inner, 5:7] != 0):
        failures.append("a clean pass failed the energy or linear part")
    if not np.all(data["example"]):
        failures.append("a flip of bits 14 to 17 of the slow pulse's bin 5 passed the linear rules")
    latency = rows[seen, 4]
    print(f"verdict latency after the last output: {int(latency.min())} to {int(latency.max())} cycles")
    if latency.max() > VERDICT_LIMIT:
        failures.append("a verdict came too late")

    print((build / "stats.txt").read_text().rstrip())
    for f in failures:
        print("FAIL:", f)
    if failures:
        sys.exit(1)
    print("CHECK PASS")


if __name__ == "__main__":
    main()
