import re
import sys
from pathlib import Path

build = Path(sys.argv[1])
log = (build / "sim.log").read_text()
passes = int((build / "of_passes.txt").read_text().split()[0])
expected = (build / "of_res_exp.txt").read_text().split("\n")[:passes]

# every result of every run must match the model
reported = re.findall(r"^pass +(\d+): id (\d+) amp (-?\d+) chi2 (\d+) peak (\d+) no_coef (\d) check_fail (\d)",
                      log, re.M)
upsets = re.findall(r"^upset pass +(\d+): (.*), id (\d+) check_fail (\d)", log, re.M)
rounds = len(re.findall(r"^upset round \d+: \d+ cycles", log, re.M))
failures = []
# every run reports each pass once, as a result or as an upset
if len(reported) + len(upsets) != (2 + rounds) * passes:
    failures.append(f"{len(reported)} results and {len(upsets)} upsets reported in {2 + rounds} runs "
                    f"of {passes} passes")
if len(upsets) != 26 or any(flag != "1" for *_, flag in upsets):
    failures.append(f"{sum(flag == '1' for *_, flag in upsets)} of {len(upsets)} upsets caught, "
                    "26 groups expected")
for i, fields in enumerate(reported):
    want = expected[int(fields[0])].split()
    if list(fields[1:]) != want:
        failures.append(f"result {i} (pass {fields[0]}) is {' '.join(fields[1:])}, model {' '.join(want)}")
if "ERROR" in log:
    failures.append("the testbench reported errors")
if "PASS tb_of" not in log:
    failures.append("no PASS line")

for line in failures:
    print("check.py:", line)
sys.exit(1 if failures else 0)
