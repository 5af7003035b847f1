import re
import sys
from pathlib import Path

build = Path(sys.argv[1])
log = (build / "sim.log").read_text()
passes = int((build / "of_passes.txt").read_text().split()[0])
expected = (build / "of_res_exp.txt").read_text().split("\n")[:passes]

# two full runs must have reported every pass, each matching the model
reported = re.findall(r"^pass +(\d+): id (\d+) amp (-?\d+) chi2 (\d+) peak (\d+) no_coef (\d)", log, re.M)
failures = []
if len(reported) != 2 * passes:
    failures.append(f"{len(reported)} results reported, {2 * passes} expected")
for i, (p, pid, amp, chi2, peak, no_coef) in enumerate(reported):
    want = expected[int(p)].split()
    if [pid, amp, chi2, peak, no_coef] != want:
        failures.append(f"result {i} (pass {p}) is {pid} {amp} {chi2} {peak} {no_coef}, model {' '.join(want)}")
if "ERROR" in log:
    failures.append("the testbench reported errors")
if "PASS tb_of" not in log:
    failures.append("no PASS line")

for line in failures:
    print("check.py:", line)
sys.exit(1 if failures else 0)
