#!/usr/bin/env python3
import argparse
import concurrent.futures
import json
import os
import re
import resource
import subprocess
import sys
import time
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/tests"))
import run_top  # noqa: E402

LIBS = Path(os.environ.get("PDK_ROOT", "/opt/pdk")) / "ihp-sg13g2/libs.ref"
LIBERTY = LIBS / "sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib"
SRAM_VERILOG = LIBS / "sg13g2_sram/verilog"
SRAM_CORES = ["RM_IHPSG13_1P_core_behavioral_bm_bist.v", "RM_IHPSG13_1P_core_behavioral.v",
              "RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v", "RM_IHPSG13_2P_core_behavioral_ideal.v"]
GATE = ROOT / "dv/gate"
TB_TOP = ROOT / "dv/tb/tb_top.sv"

SMOKE = {"c": "smoke", "r": "smoke_r"}
FORCE_CYCLES = 64      # cycles the formatter state copy is held wrong, from the first TVALID
X_CYCLES = 300         # cycles after reset in which Icarus checks the control outputs
REG_CNT_TMR = 0x20C
REG_CTRL = 0x008
BUILD_TIMEOUT = 4 * 3600
SIM_TIMEOUT = 4 * 3600


def log(message):
    print(message, flush=True)


def netlist_of(synth, variant):
    folder = Path(synth) / f"syn_{variant}"
    netlist = folder / f"results/ihp-sg13g2/lh_psd_{variant}/base/1_2_yosys.v"
    if not netlist.is_file():
        return None, f"no netlist at {netlist}"
    if not (folder / "units.txt").is_file():
        return None, f"{folder} has no units.txt, so its synthesis is not complete"
    return netlist, None


def sram_models(netlist):
    """The PDK's own model of every macro the netlist places, and their shared cores."""
    names = set()
    with open(netlist) as text:
        for line in text:
            found = re.match(r"\s+(RM_IHPSG13_\w+)\s", line)
            if found:
                names.add(found.group(1))
    files = [SRAM_VERILOG / f"{name}.v" for name in sorted(names)]
    files += [SRAM_VERILOG / name for name in SRAM_CORES]
    missing = [str(f) for f in files if not f.is_file()]
    return files, missing


def measured(command, log_path, cwd=ROOT, timeout=BUILD_TIMEOUT):
    """Runs a command and returns its exit code, wall time and peak memory of any child."""
    started = time.time()
    with open(log_path, "w") as out:
        try:
            result = subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1024 / 1024
    return code, time.time() - started, peak


def tail(path, lines=25):
    text = Path(path).read_text(errors="replace").splitlines() if Path(path).exists() else []
    return "\n    ".join(text[-lines:])


# VERILATOR BUILD
def gate_testbench(out):
    """tb_top without its store bit flips and its upset module, which reach into the RTL
    hierarchy that the netlist no longer has. The smoke cases flip no store bits and have no
    upset actions."""
    text = TB_TOP.read_text()
    block = re.search(r"^`ifndef LH_PSD_R\n(.*?)^`endif\n", text, re.S | re.M)
    if not block or "store_flip" not in block.group(1):
        raise RuntimeError("dv/tb/tb_top.sv: the store flip block was not found")
    text = text[:block.start()] + text[block.end():]
    instance = re.search(r"^  lh_upset u_upset \(\n.*?^  \);\n", text, re.S | re.M)
    if not instance:
        raise RuntimeError("dv/tb/tb_top.sv: the upset module instance was not found")
    path = out / "tb_top.sv"
    path.write_text(text[:instance.start()] + text[instance.end():])
    return path


def model_netlist(netlist, out):
    """The netlist with every Liberty cell written out as its function, since neither
    simulator elaborates a million cell instances as modules in reasonable time and memory."""
    out.mkdir(parents=True, exist_ok=True)
    modelled = out / "netlist.v"
    if modelled.exists() and modelled.stat().st_mtime > max(
            netlist.stat().st_mtime, (GATE / "gate_netlist.py").stat().st_mtime):
        return modelled, "up to date"
    result = subprocess.run([sys.executable, str(GATE / "gate_netlist.py"), str(LIBERTY),
                             str(netlist), str(modelled)], capture_output=True, text=True)
    if result.returncode != 0:
        modelled.unlink(missing_ok=True)
        return None, result.stderr.strip() or "gate_netlist.py failed"
    return modelled, result.stdout.strip()


def build_verilator(variant, netlist, modelled, out, jobs):
    out.mkdir(parents=True, exist_ok=True)
    rams, missing = sram_models(netlist)
    if missing:
        return None, "no PDK model for " + " ".join(missing)
    testbench = gate_testbench(out)

    # Verilator keeps about 6 GB while it runs the C++ build itself, so make runs after it.
    command = ["verilator", "--main", "--exe", "--timing", "--assert", "-j", str(jobs),
               "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--x-assign", "unique", "--x-initial", "unique", "-O1", "-CFLAGS", "-O1",
               "--output-split", "20000", "--output-split-cfuncs", "2000",
               "--timescale", "1ns/1ps", "--top-module", "tb_top", "-Mdir", str(out / "obj"),
               "-o", "../tb_top", "+define+FUNCTIONAL", "+incdir+rtl/include"]
    if variant == "r":
        command.append("+define+LH_PSD_R")
    sources = [ROOT / "rtl/pkg/lh_pkg.sv"] + rams + [modelled]
    sources += sorted((ROOT / "dv/bfm").glob("*.sv")) + [ROOT / "dv/tb/lh_raw_marks.sv",
                                                          testbench, GATE / "lh_gate_force.sv"]
    command += [str(s) for s in sources]

    binary = out / "tb_top"
    stamp = out / "command.txt"
    watched = sources + [TB_TOP]
    if binary.exists() and stamp.exists() and stamp.read_text() == " ".join(command) and \
            all(s.stat().st_mtime < binary.stat().st_mtime for s in watched if s != testbench):
        return binary, "up to date"
    stamp.unlink(missing_ok=True)
    code, seconds, peak = measured(command, out / "verilate.log")
    if code != 0:
        return None, (f"Verilator failed ({code}) after {seconds:.0f} s, peak {peak:.1f} GB:"
                      "\n    " + tail(out / "verilate.log"))
    code, compile_seconds, peak = measured(["make", "-C", str(out / "obj"), "-f", "Vtb_top.mk",
                                            f"-j{jobs}"], out / "build.log")
    if code != 0 or not binary.exists():
        return None, (f"C++ build failed ({code}) after {compile_seconds:.0f} s:\n    "
                      + tail(out / "build.log"))
    stamp.write_text(" ".join(command))
    return binary, (f"verilated in {seconds:.0f} s and compiled in {compile_seconds:.0f} s, "
                    f"peak memory {peak:.1f} GB")


# SMOKE AND FORCED COPY RUNS
def smoke_job(variant, binary, out, name):
    test = next(t for t in run_top.TESTS if t["name"] == SMOKE[variant])
    seed = (100000 + zlib.crc32(test["name"].encode()) % 100000) * 100
    return (test, variant, out / "runs" / name, seed, test["events"][0], binary, False)


def forced_copy_case(make_case):
    """The smoke case with the formatter state copy held wrong for FORCE_CYCLES cycles.
    CNT_TMR is read as zero once the block runs and as FORCE_CYCLES at the end, and the
    records must be those of the plain smoke case."""
    def make(test, variant, case_dir, seed, events, binary=None):
        error = make_case(test, variant, case_dir, seed, events, binary)
        if error:
            return error
        stim_path = case_dir / "stim.json"
        stim = json.loads(stim_path.read_text())
        run = [i for i, op in enumerate(stim["apb"]) if op[1] == "W" and op[2] == REG_CTRL
               and int(op[3]) & 1]
        if not run:
            return "the smoke case never sets CTRL.RUN"
        period = stim["apb"][run[0]][0]
        stim["apb"].insert(run[0] + 1, [period + 1, "R", REG_CNT_TMR, 0])
        stim["apb"].append([max(op[0] for op in stim["apb"]), "R", REG_CNT_TMR, FORCE_CYCLES])
        stim_path.write_text(json.dumps(stim) + "\n")
        (case_dir / "gate_force.txt").write_text(f"{FORCE_CYCLES}\n")
        return None
    return make


def run_case(job, forced):
    if forced:
        run_top.make_case = forced_copy_case(run_top.make_case)
    result = run_top.run_shard(job)
    sim = job[2] / "sim.log"
    notes = [line.split(None, 2)[2] for line in
             (sim.read_text(errors="replace").splitlines() if sim.exists() else [])
             if line.startswith("TB_NOTE")]
    if forced:
        if not any("forced" in n for n in notes) or not any("released" in n for n in notes):
            result["problems"].append("the voted copy was never forced and released")
        result["notes"] += notes
    return result


# ICARUS FROM UNKNOWN STATE
def run_icarus(variant, netlist, modelled, out):
    out.mkdir(parents=True, exist_ok=True)
    rams, missing = sram_models(netlist)
    if missing:
        return ["no PDK model for " + " ".join(missing)], []
    binary = out / "tb_gate_x.vvp"
    command = ["iverilog", "-g2012", "-gno-specify", "-DFUNCTIONAL", "-s", "tb_gate_x",
               "-o", str(binary)] + [str(r) for r in rams] + [str(modelled),
                                                              str(GATE / "tb_gate_x.sv")]
    if variant == "r":
        command.insert(3, "-DLH_PSD_R")
    code, seconds, peak = measured(command, out / "build.log")
    if code != 0:
        return [f"iverilog failed ({code}):\n    " + tail(out / "build.log")], []
    notes = [f"compiled in {seconds:.0f} s, peak memory {peak:.1f} GB"]
    code, seconds, peak = measured(["vvp", "-n", str(binary), f"+cycles={X_CYCLES}"],
                                   out / "sim.log", cwd=out, timeout=SIM_TIMEOUT)
    text = (out / "sim.log").read_text(errors="replace").splitlines()
    problems = [line for line in text if "TB_ERROR" in line][:30]
    passed = [line for line in text if line.startswith("TB_PASS")]
    if code != 0 or not passed or problems:
        problems.append(f"vvp exited with {code}, last line: {text[-1] if text else 'none'}")
    notes.append(f"ran in {seconds:.0f} s, peak memory {peak:.1f} GB")
    notes += passed
    return problems, notes


# REPORT
def report(name, result):
    problems, notes, figures = result.get("problems", []), result.get("notes", []), \
        result.get("figures", {})
    summary = ", ".join(f"{k} {v:.0f}" if isinstance(v, float) else f"{k} {v}"
                        for k, v in figures.items() if k in ("sim_cycles", "records",
                                                               "sim_seconds"))
    log(f"{'FAIL' if problems else 'PASS'} {name}{': ' + summary if summary else ''}")
    for line in notes + problems[:40]:
        log(f"  {line}")
    return not problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synth", required=True, help="folder holding syn_c and syn_r")
    parser.add_argument("--build", default="build/gate")
    parser.add_argument("--variants", default="c,r")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--skip-icarus", action="store_true")
    args = parser.parse_args()

    build = (ROOT / args.build).resolve()
    passed = True
    for variant in [v for v in args.variants.split(",") if v]:
        netlist, error = netlist_of(args.synth, variant)
        if error:
            log(f"FAIL {variant}: {error}")
            passed = False
            continue
        log(f"netlist {variant}: {netlist}")
        out = build / variant

        # voted copies present, or the forced copy means nothing
        check = subprocess.run([sys.executable, str(ROOT / "syn/tmr_check.py"), str(netlist)],
                               capture_output=True, text=True)
        log(check.stdout.strip() or check.stderr.strip())
        passed &= check.returncode == 0

        modelled, message = model_netlist(netlist, out)
        log(f"cells {variant}: {message}")
        if modelled is None:
            passed = False
            continue

        binary, message = build_verilator(variant, netlist, modelled, out, args.jobs)
        log(f"verilator {variant}: {message}")
        if binary is None:
            passed = False
        else:
            jobs = [(smoke_job(variant, binary, out, SMOKE[variant]), False),
                    (smoke_job(variant, binary, out, f"r1_forced_copy_{variant}"), True)]
            with concurrent.futures.ProcessPoolExecutor(min(args.jobs, len(jobs))) as pool:
                futures = [pool.submit(run_case, job, forced) for job, forced in jobs]
                for (job, _), future in zip(jobs, futures):
                    passed &= report(f"gate {job[2].name}", future.result())

        if args.skip_icarus:
            log(f"SKIPPED x_start_{variant}: Icarus run not asked for")
            passed = False
            continue
        problems, notes = run_icarus(variant, netlist, modelled, out / "icarus")
        passed &= report(f"gate x_start_{variant}", dict(problems=problems, notes=notes))

    log("gate: " + ("passed" if passed else "FAILED"))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
