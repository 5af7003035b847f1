#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ["slow", "fast"]
KEYS = ["cells", "macros", "die_mm2", "unrouted", "unpowered_VDD", "unpowered_VSS"] + [
    f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")]


def elapsed(logs):
    """Wall time of every flow step, in hours."""
    seconds = 0.0
    for log in logs.glob("*.log"):
        for match in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec",
                                 log.read_text(errors="replace")):
            hours, minutes, rest = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
    return seconds / 3600


def figures(work, run):
    # The flow variant follows the block name as in pnr/run.sh.
    match = re.fullmatch(r"(.+)_(r|s[1-5]|glue)", run)
    block, variant = match.groups() if match else (run, "base")
    reports = work / "reports" / PLATFORM / block / variant
    logs = work / "logs" / PLATFORM / block / variant
    values = {}
    for line in (reports / "6_pnr.rpt").read_text().splitlines():
        key, value = line.split()
        values[key] = float(value)
    missing = [key for key in KEYS if key not in values]
    if missing:
        raise ValueError(f"{run}: {', '.join(missing)} missing from 6_pnr.rpt")
    metrics = json.loads((logs / "5_2_route.json").read_text())
    values["drc"] = int(metrics["detailedroute__route__drc_errors"])
    values["hours"] = elapsed(logs)
    return values


def main():
    work = Path(sys.argv[1])
    failed = False
    for block in sys.argv[2:]:
        try:
            values = figures(work, block)
        except (OSError, ValueError, KeyError) as error:
            print(f"pnr {block}: no figures ({error})")
            failed = True
            continue
        slacks = ", ".join(f"{check} {corner} {values[f'{check}_{corner}']:+.3f} ns"
                           for corner in CORNERS for check in ("setup", "hold"))
        print(f"pnr {block}: {int(values['cells']):,} cells, {int(values['macros'])} macros, "
              f"{values['die_mm2']:.3f} mm2, {slacks}, {values['drc']} DRC violations, "
              f"{int(values['unrouted'])} unrouted nets, "
              f"{int(values['unpowered_VDD'] + values['unpowered_VSS'])} cells off the supply grid, "
              f"{values['hours']:.1f} h")
        misses = [key for key in KEYS if key.startswith(("setup", "hold")) and values[key] < 0]
        if values["drc"] or values["unrouted"]:
            misses.append("routing")
        if values["unpowered_VDD"] or values["unpowered_VSS"]:
            misses.append("supply")
        if misses:
            print(f"pnr {block}: missed ({', '.join(misses)})")
            failed = True
    sys.exit(1 if failed else 0)


main()
