#!/usr/bin/env python3
import argparse
import concurrent.futures
import json
import math
import os
import resource
import shutil
import subprocess
import sys
import time
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PHYSICS = ROOT / "dv/model/physics.py"
MODEL = ROOT / "dv/model/lh_model.py"
DIRECTED = ROOT / "dv/tests/directed_case.py"
PAIR = ROOT / "dv/tests/pair_case.py"
CLASS_CASE = ROOT / "dv/tests/class_case.py"
KNOWN = ROOT / "dv/tests/known_issues.txt"
UPSET = ROOT / "dv/tests/upset_case.py"
CORNER = ROOT / "dv/tests/corner_case.py"
UPSET_VLT = ROOT / "dv/tb/lh_upset.vlt"
UPSET_CPP = ROOT / "dv/tb/lh_upset.cpp"
RAW_CASE = ROOT / "dv/tests/raw_case.py"
COVER_BIND = ROOT / "dv/coverage/lh_top_cover.sv"
REGISTER_CASE = ROOT / "dv/tests/register_case.py"

PERIOD = 128
ARM_SAMPLE = 512
EVENT_LEN = 54
RAW_LEN = 12343
OVERFLOW_LEN = 7
CYCLES_TARGET = 40000
AMP_LIMIT = 0.003  # rms relative amplitude error above SNR 20
DELAY_SHARE = 0.99
POWER_ON_RESET = 4
REG_EVENT_CYCLES = 0x028
SIM_RATE = 19000  # cycles per CPU second of the top-level simulation with every core busy
PREP_RATE = 25000  # periods per second of case generation and model
SHARD_CYCLES = 60_000_000  # acceptance shard size, about 53 minutes of simulation
ROUGH_PERIODS = 2600  # per event, for a generator that cannot estimate its case
SETUP_PERIODS = 6000  # configuration, loads and the drain at the end
CXX_OPT = "-O2 -flto --param max-inline-insns-auto=100 --param inline-unit-growth=400 " \
          "--param large-function-growth=400"

# The upset build writes registers through VPI and forces nets between units. A written
# register or a forced net can break invariants that the design's assertions state, so that
# build alone leaves them out. Store RAM flips need no VPI and run on the normal build.
UPSET_DEFINES = ["+define+LH_UPSET", "+define+LH_NO_ASSERT"]

APB_OPS = {"W": 0, "R": 1, "RX": 2, "WE": 3, "RE": 4, "IRQ": 5}
FAULT_KINDS = {"drop": 0, "dup": 1, "bad_channel": 2}
SINK_PATTERNS = {"none": 0, "one_in_five": 1, "random50": 2}
RAW_OVERWRITE_LAG = 3587  # period in which the writer rewrites a window's first word
RAW_FIRST_WORD = EVENT_LEN - 1

# TEST LIST
# events and shards are (reduced, accept) pairs. Shards run as separate simulations and are
# scored together. An own case takes its stimulus and expected records from directed_case.py,
# and the model only cross-checks them.
TESTS = [
    dict(name="registers", kind="nocoef", own=True, events=(1, 1)),
    dict(name="registers_r", kind="nocoef", own=True, variant="r", events=(1, 1)),
    dict(name="smoke", kind="smoke", events=(1, 1)),
    dict(name="smoke_r", kind="smoke", variant="r", events=(1, 1)),
    dict(name="physics", kind="physics", events=(12, 10000), shards=(2, 40), physics=True),
    dict(name="physics_random50", kind="physics", events=(3, 3), sink="random50"),
    dict(name="burst_500", kind="burst", events=(60, 5000), shards=(1, 10), rate=500,
         no_overflow=True),
    dict(name="burst_500_r", kind="burst", variant="r", events=(60, 5000), shards=(1, 10),
         rate=500, no_overflow=True),
    dict(name="burst_500_bp_r", kind="burst_bp", variant="r", events=(40, 5000), rate=500,
         no_overflow=True),
    dict(name="burst_stall_r", kind="burst_stall", variant="r", events=(40, 2000), rate=500),
    # raw windows of -R, every trailer checked against the times its words left
    dict(name="raw_select_r", kind="raw_select", variant="r", events=(1, 1), all_exact=True,
         raw_rules=True),
    dict(name="dr5_slow_sink_r", kind="raw_slow_sink", variant="r", events=(12, 400),
         shards=(1, 8), rate=100, no_overflow=True, all_exact=True, raw_rules=True),
    dict(name="dr5_stall_r", kind="raw_stall", variant="r", events=(1, 1), raw_rules=True,
         raw_overrun=True),
    dict(name="dr6_long_r", kind="raw_long", variant="r", events=(48, 5500), shards=(1, 11),
         rate=500, no_overflow=True, all_exact=True, raw_rules=True),
    dict(name="burst_reload", kind="burst_reload", events=(24, 2000), rate=500,
         no_overflow=True, all_exact=True, reloads=True),
    dict(name="burst_high", kind="burst", events=(300, 3000), rate=5000, want_overflow=True),
    dict(name="burst_high_bp", kind="burst_bp", events=(300, 3000), rate=5000,
         want_overflow=True),
    dict(name="back_to_back", kind="pair", gaps="150,200,260", events=(1, 1)),
    dict(name="ringwrap", kind="ringwrap", events=(3, 3), shows="ringwrap"),
    dict(name="pileup", kind="pileup", events=(4, 200), shards=(2, 10), shows="pileup"),
    dict(name="saturated", kind="saturated", events=(1, 1), shows="saturated"),
    dict(name="cycles", kind="physics", events=(2, 20), cycles=True),
    dict(name="reload", kind="reload", events=(1, 1)),
    dict(name="dr2_reload_hold", kind="dr2_reload_hold", events=(2, 20)),
    dict(name="dr4_reset_midrun", kind="reset_midrun", events=(1, 1)),
    dict(name="dr4_arming", kind="arming", own=True, events=(1, 1)),
    dict(name="dr12_first_cycle", kind="dr12_first_cycle", own=True, events=(1, 1)),
    dict(name="reset_in_flight", kind="reset_in_flight", own=True, events=(1, 1)),
    dict(name="reset_in_flight_r", kind="reset_midrun", variant="r", events=(1, 1)),
    # upset tests, most of them on the build with VPI access to the registers
    dict(name="checks_clean", kind="upset", upset_kind="checks_clean", events=(4, 4)),
    dict(name="upset_campaign", kind="upset", upset_kind="campaign", upset_build=True,
         events=(100, 2000), shards=(4, 40)),
    dict(name="forced_checks", kind="upset", upset_kind="forced", upset_build=True,
         events=(5, 5)),
    dict(name="dr7_product_flip", kind="upset", upset_kind="dr7", upset_build=True,
         events=(6, 40), shards=(1, 4)),
    dict(name="dr11_deadline", kind="upset", upset_kind="dr11", upset_build=True,
         events=(24, 24)),
    dict(name="wd_stops", kind="upset", upset_kind="wd_stops", upset_build=True,
         events=(23, 23)),
    dict(name="coef_fetch_upsets", kind="upset", upset_kind="coef_fetch", upset_build=True,
         events=(9, 9)),
    dict(name="wd_flush_window", kind="upset", upset_kind="flush_window", upset_build=True,
         events=(16, 16)),
    dict(name="store_flips", kind="upset", upset_kind="store", events=(1, 1)),
    dict(name="store_unc_read", kind="upset", upset_kind="store_read", events=(1, 1)),
    dict(name="tmr_copies", kind="upset", upset_kind="tmr", upset_build=True, events=(2, 2)),
    dict(name="tmr_copies_r", kind="upset", upset_kind="tmr", upset_build=True, variant="r",
         events=(2, 2)),
    dict(name="cs_double_meets_scrub", kind="scrub_read", corner=True, events=(6, 32)),
    dict(name="pileup_long_pause", kind="long_pause", corner=True, upset_build=True,
         events=(2, 2)),
    dict(name="lane3_after_reset", kind="lane3_reset", corner=True, events=(1, 1)),
    dict(name="class_ctrl", kind="class_ctrl", corner=True, events=(3, 3)),
    dict(name="reset_raw_record_r", kind="raw_reset", corner=True, variant="r", events=(1, 1)),
    dict(name="class_accept", kind="class", events=(24, 10000), shards=(2, 40), classifier=True),
    dict(name="class_directed", kind="class_directed", events=(1, 1)),
    dict(name="class_r", kind="class", variant="r", events=(4, 4)),
    # register behaviour seen at the top
    dict(name="irq_status_bit1", kind="irq_bit1", regs=True, events=(1, 1)),
    dict(name="irq_clear_meets_cause", kind="irq_meet", regs=True, events=(1, 1)),
    dict(name="reset_values_store_counters", kind="reset_store", regs=True, events=(1, 1)),
    dict(name="raw_select_flags_r", kind="raw_flags", regs=True, variant="r",
         upset_build=True, events=(1, 1)),
]


def log(message):
    print(message, flush=True)


# BUILD
def rtl_sources(variant):
    listed = ROOT / f"rtl/lh_psd_{variant}.f"
    if listed.exists():
        return ["-f", str(listed.relative_to(ROOT))]
    files = []
    for path in sorted((ROOT / "rtl").glob("*/*.sv")):
        if path.parent.name in ("prim", "pkg"):
            continue
        files.append(path)
    # packages first, because Verilator needs a package before its first import
    files.sort(key=lambda p: (not p.stem.endswith("_pkg"), str(p)))
    return ["-f", "rtl/lh_common.f"] + [str(p.relative_to(ROOT)) for p in files]


def tb_sources():
    files = sorted((ROOT / "dv/bfm").glob("*.sv")) + sorted((ROOT / "dv/tb").glob("*.sv"))
    return [str(p.relative_to(ROOT)) for p in files]


def build(variant, build_dir, dut_dir=None, upset=False):
    out = build_dir / (f"{variant}_upset" if upset else variant)
    out.mkdir(parents=True, exist_ok=True)
    binary = out / "tb_top"
    if dut_dir:
        dut = ["+incdir+rtl/include", "rtl/pkg/lh_pkg.sv"] + [str(p) for p in
                                                              sorted(Path(dut_dir).glob("*.sv"))]
    else:
        dut = rtl_sources(variant)
    # the LTO and inline setup of VFLAGS in the Makefile, with its BUILD_JOBS
    jobs = int(os.environ.get("BUILD_JOBS") or 0)
    command = ["verilator", "--binary", "--timing", "--assert", "-j", str(jobs), "-Wno-fatal",
               "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
               "-O3", "-MAKEFLAGS", f"OPT_FAST='{CXX_OPT}' OPT_GLOBAL='{CXX_OPT}'",
               "-LDFLAGS", f"{CXX_OPT} -flto={jobs or 'auto'}", "--timescale", "1ns/1ps",
               "--top-module", "tb_top",
               "-Mdir", str(out / "obj"),
               "-o", "../tb_top"]
    if variant == "r":
        command.append("+define+LH_PSD_R")
    extra = []
    # make coverage sets LH_COVERAGE for its own build folder, because the counters slow the
    # simulation by about 60%
    if os.environ.get("LH_COVERAGE") and not upset:
        command += ["--coverage-line", "--coverage-user"]
        extra = [str(COVER_BIND.relative_to(ROOT))]
    if upset:
        command += ["--vpi"] + UPSET_DEFINES
        extra = [str(UPSET_VLT.relative_to(ROOT)), str(UPSET_CPP)]
    command += extra + dut + tb_sources()

    # skip the build when the binary is newer than every source and the command is unchanged
    stamp = out / "command.txt"
    sources = [ROOT / f for f in extra + dut + tb_sources() if (ROOT / f).is_file()]
    sources += list((ROOT / "rtl").rglob("*.sv*")) + list((ROOT / "rtl").glob("*.f"))
    if binary.exists() and stamp.exists() and stamp.read_text() == " ".join(command) and \
            all(p.stat().st_mtime < binary.stat().st_mtime for p in sources) and \
            (not upset or all((out / name).exists() for name in
                              ("registers.txt", "tmr_copies.txt", "sequencers.txt"))):
        return binary, "up to date"
    stamp.unlink(missing_ok=True)
    started = time.time()
    with open(out / "build.log", "w") as build_log:
        result = subprocess.run(command, cwd=ROOT, stdout=build_log, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not binary.exists():
        tail = (out / "build.log").read_text(errors="replace").splitlines()[-30:]
        return None, "build failed:\n    " + "\n    ".join(tail)
    if upset:
        sys.path.insert(0, str(UPSET.parent))
        import upset_case
        defines = list(UPSET_DEFINES)
        if variant == "r":
            defines.append("+define+LH_PSD_R")
        error = upset_case.inventory(binary, out, dut + tb_sources(), defines)
        if error:
            return None, "register inventory failed: " + error
    stamp.write_text(" ".join(command))
    return binary, f"built in {time.time() - started:.0f} s"


# CASE PREPARATION
def run_step(command, case_dir):
    with open(case_dir / "prep.log", "a") as prep_log:
        result = subprocess.run(command, cwd=ROOT, stdout=prep_log, stderr=subprocess.STDOUT)
    if result.returncode == 0:
        return None
    tail = (case_dir / "prep.log").read_text(errors="replace").splitlines()[-15:]
    return f"{Path(command[1]).name} failed:\n    " + "\n    ".join(tail)


def make_case(test, variant, case_dir, seed, events, binary=None):
    case_dir.mkdir(parents=True, exist_ok=True)
    if test.get("upset_kind"):
        command = [sys.executable, str(UPSET), str(case_dir), "--kind", test["upset_kind"],
                   "--seed", str(seed), "--events", str(events), "--label", case_dir.name,
                   "--variant", variant]
        if test.get("upset_build"):
            command += ["--registers", str(Path(binary).parent / "registers.txt")]
        error = run_step(command, case_dir)
    elif test.get("regs"):
        error = run_step([sys.executable, str(REGISTER_CASE), str(case_dir), "--kind",
                          test["kind"], "--seed", str(seed), "--variant", variant], case_dir)
    elif test.get("own"):
        error = run_step([sys.executable, str(DIRECTED), str(case_dir), "--kind", test["kind"],
                          "--seed", str(seed), "--variant", variant], case_dir)
    elif test.get("corner"):
        error = run_step([sys.executable, str(CORNER), str(case_dir), "--kind", test["kind"],
                          "--seed", str(seed), "--events", str(events), "--variant", variant],
                         case_dir)
    else:
        if not PHYSICS.exists() or not MODEL.exists():
            return "the case generator or the model is missing (dv/model)"
        if test["kind"] == "pair":
            command = [sys.executable, str(PAIR), str(case_dir), "--gaps", test["gaps"]]
        elif test["kind"].startswith("class"):
            command = [sys.executable, str(CLASS_CASE), str(case_dir), "--kind", test["kind"],
                       "--events", str(events)]
        elif test["kind"].startswith("raw_"):
            command = [sys.executable, str(RAW_CASE), str(case_dir), "--kind", test["kind"],
                       "--events", str(events)]
        else:
            command = [sys.executable, str(PHYSICS), "make-case", str(case_dir), "--kind",
                       test["kind"], "--events", str(events)]
        command += ["--seed", str(seed), "--variant", variant]
        if "rate" in test:
            command += ["--rate", str(test["rate"])]
        error = run_step(command, case_dir)

        # an added read or sink pattern is seen by the model, which runs afterwards
        if not error and (test.get("cycles") or "sink" in test):
            stim_path = case_dir / "stim.json"
            stim = json.loads(stim_path.read_text())
            if test.get("cycles"):
                stim["apb"].append([int(stim["periods"]) - 4, "RX", REG_EVENT_CYCLES, 0])
            if "sink" in test:
                stim["sink"] = dict(pattern=test["sink"], seed=seed)
            stim_path.write_text(json.dumps(stim) + "\n")
        if not error:
            error = run_step([sys.executable, str(MODEL), str(case_dir)], case_dir)
    if error:
        return error
    for name in ("stim.json", "adc.hex", "expected.txt"):
        if not (case_dir / name).exists():
            return f"the case has no {name}"
    return None


def model_cross_check(case_dir, problems, notes):
    """Runs the reference model on a directed case and compares its records with the case's."""
    if not MODEL.exists():
        problems.append("model cross-check: dv/model/lh_model.py is missing")
        return
    check_dir = case_dir / "model_check"
    check_dir.mkdir(exist_ok=True)
    for name in ("stim.json", "adc.hex"):
        shutil.copy(case_dir / name, check_dir / name)
    result = subprocess.run([sys.executable, str(MODEL), str(check_dir)], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0:
        last = (result.stderr.strip().splitlines() or ["no message"])[-1]
        notes.append(f"model cross-check not possible, the model declines the case: {last}")
        return
    own = read_records(case_dir / "expected.txt")
    model = read_records(check_dir / "expected.txt")
    if [w for w, _ in own] != [w for w, _ in model]:
        problems.append(f"model cross-check: the model predicts {len(model)} records, "
                        f"the directed case {len(own)}, and they differ")
    unsure = sum(1 for _, u in model if u)
    if unsure:
        notes.append(f"model cross-check: the model marks {unsure} record(s) as not exact")


def sink_setting(sink):
    if isinstance(sink, dict):
        name = sink.get("pattern", sink.get("name", "none"))
        seed = sink.get("seed", 1)
    elif isinstance(sink, (list, tuple)):
        name, seed = sink[0], sink[1] if len(sink) > 1 else 1
    else:
        name, seed = sink or "none", 1
    if name.startswith("stall:"):
        length, start = name[len("stall:"):].split("@")
        return f"3 {int(seed) & 0x7FFFFFFF} {int(length)} {int(start)}"
    if name.startswith("stall_word:"):
        length, word = name[len("stall_word:"):].split("@")
        return f"4 {int(seed) & 0x7FFFFFFF} {int(length)} {int(word)}"
    if name.startswith("hold_last:"):
        first, second = name[len("hold_last:"):].split("@")
        return f"5 {int(seed) & 0x7FFFFFFF} {int(first)} {int(second)}"
    if name not in SINK_PATTERNS:
        raise ValueError(f"unknown sink pattern {name}")
    return f"{SINK_PATTERNS[name]} {int(seed) & 0x7FFFFFFF} 0 0"


def write_tb_files(case_dir):
    """Turns stim.json into the plain files the testbench reads and returns the end cycle."""
    stim = json.loads((case_dir / "stim.json").read_text())
    first = int(stim["first_beat_cycle"])
    periods = int(stim["periods"])
    offsets = [int(o) for o in stim["beat_offsets"]]
    if len(offsets) != 12 or len(set(offsets)) != 12 or not all(0 <= o < PERIOD for o in offsets):
        raise ValueError("beat_offsets must be 12 distinct values in 0..127")
    if offsets[0] != min(offsets):
        raise ValueError("channel 0 must have the smallest beat offset")

    # segments of the ADC file, each cut where rst_ni falls
    resets = [[int(r[0]), int(r[1])] for r in stim.get("resets", [])]
    restarts = [int(s) for s in stim.get("restart_cycles", [])]
    if len(restarts) != len(resets):
        raise ValueError("restart_cycles needs one entry per reset")
    bases = [first] + restarts
    cuts = [r[0] for r in resets] + [-1]
    lines = [f"{periods} {len(bases)}", " ".join(str(o) for o in offsets)]
    lines += [f"{base} {cut}" for base, cut in zip(bases, cuts)]

    # bus faults, an extra beat goes one cycle after the channel's own
    taken = {}
    for fault in stim.get("bus_faults", []):
        period, channel, kind = int(fault["period"]), int(fault["channel"]), fault["kind"]
        used = taken.setdefault(period, set(offsets))
        extra = -1
        if kind != "drop":
            extra = offsets[channel] + 1
            if extra in used or extra >= PERIOD:
                raise ValueError(f"the extra beat of period {period} channel {channel} "
                                 "has no free cycle")
            used.add(extra)
        lines.append(f"{period} {channel} {FAULT_KINDS[kind]} {extra}")
    (case_dir / "tb_adc.txt").write_text("\n".join(lines) + "\n")

    lines = [f"{r[0]} {r[1]} {s}" for r, s in zip(resets, restarts)]
    if not resets or resets[0][0] != 0:
        lines.insert(0, f"0 {POWER_ON_RESET} {first}")
        if first + offsets[0] < POWER_ON_RESET + 2:
            raise ValueError("the first beat comes before the power-on reset has ended")
    (case_dir / "tb_resets.txt").write_text("".join(line + "\n" for line in lines))

    end_cycle = max([first] + restarts) + periods * PERIOD
    lines = []
    for entry in stim.get("apb", []):
        period, op, address = int(entry[0]), entry[1], int(entry[2])
        data = entry[3] if len(entry) > 3 else 0
        mask = 0xFFFFFFFF
        if isinstance(data, (list, tuple)):
            data, mask = data
        start = first + period * PERIOD + offsets[0] + 1
        exact = 0
        if len(entry) > 4 and entry[4] is not None:
            start, exact = int(entry[4]), 1
        strobe = int(entry[5]) if len(entry) > 5 else 0xF
        lines.append(f"{start} {APB_OPS[op]} {address:x} {int(data) & 0xFFFFFFFF:x} "
                     f"{int(mask) & 0xFFFFFFFF:x} {strobe:x} {exact}")
        end_cycle = max(end_cycle, start)
    (case_dir / "tb_apb.txt").write_text("".join(line + "\n" for line in lines))
    (case_dir / "tb_sink.txt").write_text(sink_setting(stim.get("sink", "none")) + "\n")

    # store flips, mode 1 waits for the next classifier read
    lines = []
    for cycle, target, word, bits, mode in stim.get("store_flips", []):
        if stim.get("variant", "c") == "r":
            raise ValueError("the testbench flips store bits in -C only")
        mask = sum(1 << int(b) for b in set(bits))
        lines.append(f"{int(cycle)} {int(target)} {int(word)} {mask:016x} {int(mode)}")
    (case_dir / "tb_flips.txt").write_text("".join(line + "\n" for line in lines))
    return stim, end_cycle


# RECORDS
def read_records(path):
    records = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        unsure = line.endswith("?")
        words = [int(w, 16) for w in line.rstrip("?").split()]
        records.append((words, unsure))
    return records


def signed(value, bits):
    return value - (1 << bits) if value & (1 << (bits - 1)) else value


def crc_of(words):
    data = b"".join(w.to_bytes(4, "little") for w in words)
    return zlib.crc32(data) & 0xFFFFFFFF


def decode(words):
    """Field name to value, in record order."""
    fields = {}
    if not words:
        return fields
    word0 = words[0]
    kind = word0 >> 28
    fields["TYPE"] = kind
    if kind == 2:
        fields["word 0 bits 27:24"] = (word0 >> 24) & 0xF
        fields["REASON"] = (word0 >> 16) & 0xFF
    else:
        fields["CLASS"] = (word0 >> 24) & 0xF
        fields["EVENT_FLAGS"] = (word0 >> 16) & 0xFF
    fields["LEN"] = word0 & 0xFFFF
    if len(words) > 4:
        fields["SEQ"] = words[1]
        fields["TIMESTAMP"] = words[2] | (words[3] & 0xFFFF) << 32
        if kind == 2:
            fields["word 3 bits 31:16"] = words[3] >> 16
        else:
            fields["FIRED"] = (words[3] >> 16) & 0xFFF
            fields["word 3 bits 31:28"] = words[3] >> 28
        fields["T"] = words[4]
    if kind == 2 and len(words) > 5:
        fields["RUN_INDEX"] = words[5]
    if kind == 1 and len(words) >= EVENT_LEN:
        for c in range(12):
            fields[f"AMP[{c}]"] = signed(words[5 + 4 * c], 32)
            fields[f"CHI2[{c}]"] = words[6 + 4 * c]
            fields[f"DELAY[{c}]"] = signed(words[7 + 4 * c] >> 16, 16)
            fields[f"BASELINE[{c}]"] = signed(words[7 + 4 * c] & 0xFFFF, 16)
            fields[f"CH_FLAGS[{c}]"] = words[8 + 4 * c] & 0xFF
            fields[f"word {8 + 4 * c} bits 31:8"] = words[8 + 4 * c] >> 8
        if len(words) > EVENT_LEN:
            for index, word in enumerate(words[EVENT_LEN - 1:-2]):
                channel, position = divmod(index, 1024)
                fields[f"RAW[{channel}][{position}]"] = word
            fields["RAW_TRAILER"] = words[-2]
    fields["CRC"] = words[-1]
    return fields


def compare_record(label, want, got, problems):
    """Prints every field that differs and returns the number of differences."""
    want_fields, got_fields = decode(want), decode(got)
    count = 0
    if len(want) != len(got):
        problems.append(f"{label}: {len(got)} words, expected {len(want)}")
        count += 1
    for name in list(want_fields) + [n for n in got_fields if n not in want_fields]:
        a, b = want_fields.get(name), got_fields.get(name)
        if a != b:
            problems.append(f"{label} {name}: expected {fmt(a)}, seen {fmt(b)}")
            count += 1
    return count


def spans(keys):
    """Segment and SEQ ranges, for example 0:3-7 1:0."""
    parts, keys = [], sorted(keys)
    start = previous = keys[0]
    for key in keys[1:] + [None]:
        if key is not None and key[0] == previous[0] and key[1] == previous[1] + 1:
            previous = key
            continue
        parts.append(f"{start[0]}:{start[1]}" + (f"-{previous[1]}" if previous != start else ""))
        start = previous = key
    return " ".join(parts[:20]) + (" ..." if len(parts) > 20 else "")


def match_records(expected, entries, seen, meta, stim, problems, notes, limit=40):
    """Pairs expected and seen records by segment and sequence number and compares them."""
    resets = sorted(int(r[0]) for r in stim.get("resets", []))
    last_segment = len(resets)

    def segment_of(cycle):
        return sum(1 for start in resets if start <= cycle)

    want = {}
    for index, (words, unsure) in enumerate(expected):
        if entries is not None:
            key = (int(entries[index]["segment"]), int(entries[index]["seq"]))
            alternatives = [[int(w, 16) for w in text.split()]
                            for text in entries[index].get("alternatives", [])]
        else:
            key = (last_segment, words[1] if len(words) > 1 else index)
            alternatives = []
        want[key] = (words, unsure, alternatives)

    got = {}
    for index, (words, _) in enumerate(seen):
        if index >= len(meta) or len(words) < 2:
            problems.append(f"record {index}: no timing or no SEQ word")
            continue
        key = (segment_of(meta[index][0]), words[1])
        if key in got:
            problems.append(f"record {index}: second record with SEQ {words[1]} "
                            f"in segment {key[0]}")
        got[key] = words

    shown, alternative_matches, missing = [], 0, []
    for key, (words, unsure, alternatives) in want.items():
        label = f"segment {key[0]} SEQ {key[1]}"
        if key not in got:
            if unsure and key[0] < last_segment:
                notes.append(f"{label}: not seen, the model allows its loss to a reset")
            else:
                missing.append(key)
            continue
        record = got[key]
        if unsure:
            if alternatives:
                if record in alternatives:
                    alternative_matches += 1
                else:
                    problems.append(f"{label}: matches none of the model's "
                                    f"{len(alternatives)} alternatives")
                    for option in alternatives:
                        compare_record(f"{label} (alternative)", option, record, shown)
            continue
        if record != words:
            compare_record(label, words, record, shown)
    if missing:
        problems.append(f"{len(missing)} missing record(s): " + spans(missing))
    extra = [key for key in got if key not in want]
    if extra:
        problems.append(f"{len(extra)} record(s) not expected: " + spans(extra))
    problems += shown[:limit]
    if len(shown) > limit:
        problems.append(f"... {len(shown) - limit} more field mismatches")
    if alternative_matches:
        notes.append(f"{alternative_matches} record(s) equal one of the model's alternatives")


def fmt(value):
    if value is None:
        return "absent"
    if value < 0 or value < 4096:
        return str(value)
    return f"0x{value:x}"


def check_invariants(seen, meta, resets, variant, problems):
    """Rules every record stream must keep, whatever the model predicts."""
    reset_cycles = sorted(int(r[0]) for r in resets if int(r[0]) > 0)
    previous = None
    for index, (words, _) in enumerate(seen):
        label = f"record {index}"
        fields = decode(words)
        kind, length = fields.get("TYPE"), fields.get("LEN")
        if length != len(words):
            problems.append(f"{label}: LEN {length} but {len(words)} words")
        if kind == 1:
            allowed = (EVENT_LEN, RAW_LEN) if variant == "r" else (EVENT_LEN,)
            if length not in allowed:
                problems.append(f"{label}: event LEN {length}")
            if (length == RAW_LEN) != bool(fields.get("EVENT_FLAGS", 0) & 2):
                problems.append(f"{label}: raw flag and LEN {length} disagree")
        elif kind == 2:
            if length != OVERFLOW_LEN:
                problems.append(f"{label}: overflow LEN {length}")
            if fields.get("REASON") not in (1, 2):
                problems.append(f"{label}: overflow REASON {fields.get('REASON')}")
        else:
            problems.append(f"{label}: TYPE {kind}")
            continue
        if len(words) < 2 or words[-1] != crc_of(words[:-1]):
            problems.append(f"{label}: CRC 0x{words[-1]:08x}, recomputed "
                            f"0x{crc_of(words[:-1]):08x}")
        for name, value in fields.items():
            if name.startswith("word ") and value != 0:
                problems.append(f"{label}: {name} is 0x{value:x}, must be zero")
        if kind == 1 and len(words) >= EVENT_LEN:
            if fields["CLASS"] not in (0, 1, 2, 3, 15):
                problems.append(f"{label}: CLASS {fields['CLASS']}")
            reserved = 0xF0 if variant == "c" else 0xF8
            if fields["EVENT_FLAGS"] & reserved:
                problems.append(f"{label}: reserved EVENT_FLAGS 0x{fields['EVENT_FLAGS']:x}")
            if fields["EVENT_FLAGS"] & 8 and fields["CLASS"] != 15:
                problems.append(f"{label}: classifier bound expired with CLASS {fields['CLASS']}")
            if fields["T"] < ARM_SAMPLE and fields["T"] < 1 << 31:
                problems.append(f"{label}: T {fields['T']} is before the trigger is armed")
            for c in range(12):
                flags = fields[f"CH_FLAGS[{c}]"]
                if flags & 0x91 and (fields[f"AMP[{c}]"] or fields[f"CHI2[{c}]"]
                                     or fields[f"DELAY[{c}]"]):
                    problems.append(f"{label}: channel {c} has flags 0x{flags:02x} "
                                    "but nonzero AMP, CHI2 or DELAY")
                # a pass that read an uncorrectable coefficient word keeps its baseline and
                # normally also marks the set degraded
                if (flags & 0x80 or flags & 0x03 == 0x01) and fields[f"BASELINE[{c}]"]:
                    problems.append(f"{label}: channel {c} has flags 0x{flags:02x} "
                                    "but a baseline")
                if flags & 0x08 and not flags & 0x40:
                    problems.append(f"{label}: channel {c} check failed without retried")
                if flags & 0x40 and not fields["EVENT_FLAGS"] & 4:
                    problems.append(f"{label}: channel {c} retried without the event flag")
        if kind == 2 and fields.get("RUN_INDEX", 0) > 0:
            if previous is None or previous.get("TYPE") != 2 or \
                    previous.get("RUN_INDEX") != fields["RUN_INDEX"] - 1 or \
                    previous.get("T") != fields["T"]:
                problems.append(f"{label}: RUN_INDEX {fields['RUN_INDEX']} does not continue "
                                "the previous record's run")

        # sequence numbers restart only across a reset
        if previous is not None and "SEQ" in fields:
            between = index < len(meta) and index > 0 and any(
                meta[index - 1][1] < cycle <= meta[index][0] for cycle in reset_cycles)
            if between:
                if fields["SEQ"] != 0:
                    problems.append(f"{label}: first record after a reset has SEQ "
                                    f"{fields['SEQ']}")
            elif fields["SEQ"] != (previous.get("SEQ", -1) + 1) & 0xFFFFFFFF:
                problems.append(f"{label}: SEQ {fields['SEQ']} after {previous.get('SEQ')}")
        elif "SEQ" in fields and fields["SEQ"] != 0:
            problems.append(f"{label}: first record has SEQ {fields['SEQ']}")
        previous = fields


# TEST-SPECIFIC CHECKS
RING_SAMPLES = 4096
FLAG_SATURATED = 1 << 5
FLAG_NO_PASS = 0x91  # no coefficients, overrun or disabled


def corner_shown(corner, seen, problems, notes):
    """The records must show the corner case the test is named after, beyond agreeing with
    the model: a window across the ring wrap, pile-up, or a saturated channel that was still
    processed."""
    events = [decode(words) for words, _ in seen if words and words[0] >> 28 == 1
              and len(words) >= EVENT_LEN]
    if corner == "ringwrap":
        wrapped = [f for f in events if (f["T"] - 512) % RING_SAMPLES > RING_SAMPLES - 2048
                   and all(not f[f"CH_FLAGS[{c}]"] & FLAG_NO_PASS for c in range(12))]
        notes.append(f"{len(wrapped)} of {len(events)} event windows span the ring wrap")
        if not wrapped:
            problems.append("no event with every channel processed has a window across the wrap")
    elif corner == "pileup":
        flagged = [f for f in events if f["EVENT_FLAGS"] & 1]
        notes.append(f"{len(flagged)} of {len(events)} event records flagged pile-up")
        if not flagged:
            problems.append("no event record carries the pile-up flag")
    elif corner == "saturated":
        hits = [(f["SEQ"], c) for f in events for c in range(12)
                if f[f"CH_FLAGS[{c}]"] & FLAG_SATURATED]
        notes.append(f"saturated channels (SEQ, channel): {hits}")
        if not hits:
            problems.append("no channel carries the saturated flag")
        for f in events:
            for c in range(12):
                flags = f[f"CH_FLAGS[{c}]"]
                if flags & FLAG_SATURATED and (flags & FLAG_NO_PASS or not f[f"AMP[{c}]"]):
                    problems.append(f"SEQ {f['SEQ']} channel {c}: saturated but not processed, "
                                    f"flags 0x{flags:02x}")
        if all(f[f"CH_FLAGS[{c}]"] & FLAG_SATURATED for f in events for c in range(12)):
            problems.append("every channel is flagged saturated")


def physics_figures(model, records):
    """Amplitude and delay agreement with the double-precision optimal filter. Delays are
    scored on events whose every scored channel is above SNR 20, and counted on all events."""
    by_seq = {}
    for words, _ in records:
        fields = decode(words)
        if fields.get("TYPE") == 1 and "AMP[0]" in fields:
            by_seq[fields["SEQ"]] = fields
    errors, mismatches = [], []
    strong = [0, 0]  # events with every delay equal, events scored
    every = [0, 0]
    for event in model["events"]:
        fields = by_seq.get(event["seq"])
        if fields is None:
            mismatches.append(f"SEQ {event['seq']}: no event record")
            continue
        equal_strong, equal_every, counted = True, True, False
        for c, ref in enumerate(event["channels"]):
            if ref is None:
                continue
            same = fields[f"DELAY[{c}]"] == ref["delay"]
            equal_every &= same
            if ref.get("snr", 0.0) <= 20.0:
                continue
            counted = True
            amp = fields[f"AMP[{c}]"] / 256.0
            errors.append((amp - ref["amp"]) / ref["amp"])
            if abs(errors[-1]) > AMP_LIMIT:
                mismatches.append(f"SEQ {event['seq']} channel {c}: AMP {amp:.3f}, "
                                  f"reference {ref['amp']:.3f}")
            if not same:
                equal_strong = False
                mismatches.append(f"SEQ {event['seq']} channel {c}: DELAY "
                                  f"{fields[f'DELAY[{c}]']}, reference {ref['delay']}")
        every[0] += equal_every
        every[1] += 1
        if counted:
            strong[0] += equal_strong
            strong[1] += 1
    return errors, strong, every, mismatches


def raw_readout_rules(test, case_dir, stim, expected, entries, seen, problems, notes, figures):
    """Checks the trailer of every record with raw windows against the times its words left.
    The readout reads the ring word of record words w and w + 1 after word w - 48 is accepted
    and before word w is first offered, so raw overrun bit c must be 0 if the channel's word 1022 left
    before period T + 3587 opened, and 1 if its word 974 was accepted in or after that period.
    Where the test allows overruns, the expected record takes the seen trailer bits that the
    rule leaves open and the seen raw words of those channels, so the rest is still compared.
    A record that the model leaves open only because of the output stall is compared too."""
    if stim.get("resets"):
        problems.append("the raw readout rules need a case without resets")
        return expected
    marks = {}
    path = case_dir / "raw_marks.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            record, word, cycle = (int(v) for v in line.split())
            marks.setdefault(record, {})[word] = cycle
    offset0 = int(stim["beat_offsets"][0])
    first = int(stim["first_beat_cycle"])
    by_seq = {words[1]: index for index, (words, _) in enumerate(expected) if len(words) > 1}
    expected = list(expected)
    raw_records = overrun_channels = forced = 0
    for index, (words, _) in enumerate(seen):
        if len(words) != RAW_LEN or words[0] >> 28 != 1:
            continue
        raw_records += 1
        label = f"record {index} (SEQ {words[1]})"
        opens = first + PERIOD * (words[4] + RAW_OVERWRITE_LAG) + offset0
        trailer = words[-2]
        if trailer & 0xF000F000:
            problems.append(f"{label}: trailer reserved bits 0x{trailer & 0xF000F000:08x}")
        if (trailer >> 16) & 0xFFF:
            problems.append(f"{label}: raw uncorrectable bits 0x{(trailer >> 16) & 0xFFF:03x} "
                            "without an injected ring error")
        allowed = 0
        for c in range(12):
            early = RAW_FIRST_WORD + 1024 * c + 974
            last = RAW_FIRST_WORD + 1024 * c + 1022
            times = marks.get(index, {})
            if early not in times or last not in times:
                problems.append(f"{label}: no time for words {early} and {last}")
                continue
            bit = (trailer >> c) & 1
            overrun_channels += bit
            if times[last] < opens and bit:
                problems.append(f"{label}: channel {c} raw overrun, but word {last} left in "
                                f"cycle {times[last]}, before period T + 3587 opened in "
                                f"cycle {opens}")
            elif times[early] >= opens:
                forced += 1
                if not bit:
                    problems.append(f"{label}: channel {c} without raw overrun, but word "
                                    f"{early} left in cycle {times[early]}, after period "
                                    f"T + 3587 opened in cycle {opens}")
            if times[last] >= opens:
                allowed |= 1 << c

        position = by_seq.get(words[1])
        if position is None:
            continue
        want, unsure = expected[position]
        reasons = set(entries[position].get("reasons", [])) if entries else set()
        if unsure and reasons == {"output stall"} and entries \
                and not entries[position].get("alternatives"):
            unsure = False
        if test.get("raw_overrun") and len(want) == RAW_LEN:
            want = list(want)
            bits = trailer & allowed
            for c in range(12):
                if bits >> c & 1:
                    span = slice(RAW_FIRST_WORD + 1024 * c, RAW_FIRST_WORD + 1024 * (c + 1))
                    want[span] = words[span]
            want[-2] = (want[-2] & ~0xFFF) | bits
            want[-1] = crc_of(want[:-1])
        expected[position] = (want, unsure)
    figures["raw_records"] = raw_records
    figures["raw_overrun_channels"] = overrun_channels
    if test.get("raw_overrun") and not forced:
        problems.append("no channel's readout was forced past T + 3587, so the stall missed "
                        "its purpose")
    return expected


# ONE SIMULATION
def run_shard(job):
    test, variant, case_dir, seed, events, binary, accept = job
    problems, notes, figures = [], [], {}
    if case_dir.exists():
        shutil.rmtree(case_dir)
    error = make_case(test, variant, case_dir, seed, events, binary)
    if error:
        return dict(problems=[error], notes=notes, figures=figures)
    try:
        stim, end_cycle = write_tb_files(case_dir)
    except (KeyError, ValueError, TypeError, IndexError) as exc:
        return dict(problems=[f"stim.json: {exc}"], notes=notes, figures=figures)
    expected = read_records(case_dir / "expected.txt")
    if test.get("own"):
        model_cross_check(case_dir, problems, notes)
    model, model_name = None, None
    for name in ("model.json", "directed.json"):
        if (case_dir / name).exists():
            model, model_name = json.loads((case_dir / name).read_text()), name
            break
    entries = model.get("records") if model else None
    if entries is not None and len(entries) != len(expected):
        problems.append(f"{model_name} has {len(entries)} records, expected.txt {len(expected)}")
        entries = None

    # a record the model may lose to a later reset is not waited for
    last_segment = len(stim.get("resets", []))
    required = len(expected)
    if entries is not None:
        required -= sum(1 for (_, unsure), entry in zip(expected, entries)
                        if unsure and int(entry["segment"]) < last_segment)

    # simulation
    command = [str(binary), f"+case={case_dir}", f"+end_cycle={end_cycle}",
               f"+expect_records={required}", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed % (1 << 31) or 1}",
               f"+verilator+coverage+file+{case_dir / 'coverage.dat'}"]
    campaign = test.get("upset_kind") == "campaign"
    # A make-test simulation gets an hour of wall clock, because CI runs it beside the mutants
    # and the coverage, and its own end cycle already stops a run that hangs.
    timeout = 7 * 24 * 3600 if accept else 3600
    started = time.time()
    cpu_before = resource.getrusage(resource.RUSAGE_CHILDREN).ru_utime
    try:
        # an upset that stops the pipeline ends the run, which then goes on with the rest
        while True:
            with open(case_dir / "sim.log", "w") as sim_log:
                result = subprocess.run(command, cwd=case_dir, stdout=sim_log,
                                        stderr=subprocess.STDOUT, timeout=timeout)
            if not campaign or not upset_next_part(case_dir):
                break
        returncode = result.returncode
    except subprocess.TimeoutExpired:
        return dict(problems=[f"simulation timed out after {timeout} s"], notes=notes,
                    figures=figures)
    figures["sim_seconds"] = time.time() - started
    figures["sim_cpu_seconds"] = resource.getrusage(resource.RUSAGE_CHILDREN).ru_utime - \
        cpu_before
    sim_text = (case_dir / "sim.log").read_text(errors="replace").splitlines()
    tb_errors = [line for line in sim_text if "TB_ERROR" in line or "%Error" in line]
    done = [line for line in sim_text if line.startswith("TB_DONE")]
    if returncode != 0:
        problems.append(f"simulation exited with {returncode}")
    if not done:
        problems.append("simulation did not reach its end: " + (sim_text[-1] if sim_text else ""))
    else:
        figures["sim_cycles"] = int(done[0].split()[2])
    problems += tb_errors[:30]
    if len(tb_errors) > 30:
        problems.append(f"... {len(tb_errors) - 30} more testbench errors")

    # records
    seen = read_records(case_dir / "records.txt") if (case_dir / "records.txt").exists() else []
    meta = []
    if (case_dir / "records_meta.txt").exists():
        meta = [tuple(int(v) for v in line.split())
                for line in (case_dir / "records_meta.txt").read_text().splitlines() if line]
    cut = (case_dir / "records_cut.txt").read_text().splitlines() \
        if (case_dir / "records_cut.txt").exists() else []
    if cut:
        note = f"{len(cut)} packet(s) cut by reset or by the end of the run"
        if any(int(r[0]) > 0 for r in stim.get("resets", [])):
            notes.append(note)
        else:
            problems.append(note)

    if test.get("raw_rules"):
        expected = raw_readout_rules(test, case_dir, stim, expected, entries, seen, problems,
                                     notes, figures)
    match_records(expected, entries, seen, meta, stim, problems, notes)
    check_invariants(seen, meta, stim.get("resets", []), variant, problems)
    if test.get("shows"):
        corner_shown(test["shows"], seen, problems, notes)
    unsure = sum(1 for _, u in expected if u)
    if unsure:
        notes.append(f"{unsure} of {len(expected)} records checked by invariants only")

    overflow = sum(1 for words, _ in seen if words and words[0] >> 28 == 2)
    figures["records"] = len(seen)
    figures["overflow"] = overflow
    if test.get("no_overflow") and overflow:
        problems.append(f"{overflow} overflow records, none allowed")
    if test.get("want_overflow") and not overflow:
        problems.append("no overflow record at a rate above the design's capacity")
    if test.get("all_exact") and unsure:
        problems.append(f"{unsure} records are not exactly predictable, the case must avoid that")
    if test.get("reloads"):
        figures["reloads"] = int(stim.get("reloads", 0))
        figures["no_coef_channels"] = sum(
            1 for words, _ in seen if words and words[0] >> 28 == 1 and len(words) >= EVENT_LEN
            for c in range(12) if words[8 + 4 * c] & 1)
        if not figures["reloads"] or not figures["no_coef_channels"]:
            problems.append("no set was reloaded, or no pass met a load")

    if test.get("cycles"):
        reads = []
        if (case_dir / "apb_reads.txt").exists():
            for line in (case_dir / "apb_reads.txt").read_text().splitlines():
                parts = line.split()
                if int(parts[2], 16) == REG_EVENT_CYCLES:
                    reads.append(int(parts[3], 16))
        if not reads:
            problems.append("the case read no EVENT_CYCLES")
        else:
            figures["event_cycles"] = max(reads)
            if max(reads) == 0 or max(reads) > CYCLES_TARGET:
                problems.append(f"EVENT_CYCLES {max(reads)}, target 1 to {CYCLES_TARGET}")

    flips = len(stim.get("store_flips", []))
    if flips:
        done_flips = sum(1 for line in sim_text
                         if line.startswith("TB_NOTE") and "flipped" in line)
        if done_flips != flips:
            problems.append(f"{done_flips} of {flips} store flips took place")

    if test.get("classifier"):
        try:
            figures["class"] = class_score(case_dir, [words for words, _ in seen])
        except (OSError, KeyError, TypeError, ValueError) as exc:
            problems.append(f"classifier scoring not possible: {exc!r}")

    if test.get("upset_kind"):
        sys.path.insert(0, str(UPSET.parent))
        import upset_case
        try:
            more = upset_case.score(case_dir, test, [words for words, _ in seen])
        except (OSError, KeyError, TypeError, ValueError, IndexError) as exc:
            more = ([f"upset scoring not possible: {exc!r}"], [], {})
        problems += more[0]
        notes += more[1]
        figures.update(more[2])

    if test.get("corner"):
        sys.path.insert(0, str(CORNER.parent))
        import corner_case
        try:
            more = corner_case.score(case_dir, test, [words for words, _ in seen])
        except (OSError, KeyError, TypeError, ValueError, IndexError) as exc:
            more = ([f"corner case scoring not possible: {exc!r}"], [], {})
        problems += more[0]
        notes += more[1]
        figures.update(more[2])

    if test.get("regs"):
        sys.path.insert(0, str(REGISTER_CASE.parent))
        import register_case
        try:
            more = register_case.score(case_dir, test, [words for words, _ in seen])
        except (OSError, KeyError, TypeError, ValueError, IndexError) as exc:
            more = ([f"register case scoring not possible: {exc!r}"], [], {})
        problems += more[0]
        notes += more[1]
        figures.update(more[2])

    if test.get("physics"):
        model_path = case_dir / "model.json"
        try:
            figures["physics"] = physics_figures(json.loads(model_path.read_text()), seen)
        except (OSError, KeyError, TypeError, ValueError) as exc:
            problems.append(f"no physics reference in model.json: {exc!r}")
    return dict(problems=problems, notes=notes, figures=figures)


def score_physics(shards, problems, notes):
    errors, strong, every, mismatches = [], [0, 0], [0, 0], []
    for shard in shards:
        if "physics" in shard["figures"]:
            e, s, a, m = shard["figures"]["physics"]
            errors += e
            strong = [strong[0] + s[0], strong[1] + s[1]]
            every = [every[0] + a[0], every[1] + a[1]]
            mismatches += m
    if not errors or not strong[1]:
        problems.append("no event with SNR above 20 to score")
        return
    rms = math.sqrt(sum(e * e for e in errors) / len(errors))
    fraction = strong[0] / strong[1]
    notes.append(f"amplitude rms error {100 * rms:.4f} % over {len(errors)} channels above "
                 f"SNR 20 (limit {100 * AMP_LIMIT:.1f} %)")
    notes.append(f"delays equal on {strong[0]} of {strong[1]} events above SNR 20 "
                 f"({100 * fraction:.2f} %, limit {100 * DELAY_SHARE:.0f} %), and on "
                 f"{every[0]} of {every[1]} events counting every channel")
    for line in mismatches[:50]:
        notes.append("mismatch " + line)
    if len(mismatches) > 50:
        notes.append(f"... {len(mismatches) - 50} more mismatches")
    if rms > AMP_LIMIT:
        problems.append(f"amplitude rms error {100 * rms:.4f} % above {100 * AMP_LIMIT:.1f} %")
    if fraction < DELAY_SHARE:
        problems.append(f"delays equal on {100 * fraction:.2f} % of events, below "
                        f"{100 * DELAY_SHARE:.0f} %")


def class_score(case_dir, seen):
    sys.path.insert(0, str(CLASS_CASE.parent))
    import class_case
    return class_case.score(case_dir, seen)


def class_total(shards, problems, notes):
    sys.path.insert(0, str(CLASS_CASE.parent))
    import class_case
    class_case.total([s["figures"].get("class") for s in shards], problems, notes)


# ACCEPTANCE PLAN
def case_periods(test, events, seed):
    """Periods of one shard's case, from its generator where it can tell, and a flag that says
    whether the figure is only a rough one."""
    kind = test["kind"]
    module = None
    if test.get("upset_kind"):
        module, kind = UPSET, test["upset_kind"]
    elif test.get("corner"):
        module = CORNER
    elif test.get("regs"):
        module = REGISTER_CASE
    elif test["kind"].startswith("class"):
        module = CLASS_CASE
    elif test["kind"].startswith("raw_"):
        module = RAW_CASE
    elif not test.get("own") and kind != "pair":
        module = PHYSICS
    if module is not None and module.exists():
        sys.path.insert(0, str(module.parent))
        generator = __import__(module.stem)
        try:
            if module == PHYSICS:
                return generator.make_case(None, kind, events, seed, test.get("rate", 500.0),
                                           test.get("variant", "c"), periods_only=True), False
            if hasattr(generator, "case_periods"):
                return generator.case_periods(kind, events, seed), False
        except Exception:  # an estimate that fails only leaves the figure rough
            pass
    return SETUP_PERIODS + ROUGH_PERIODS * events, True


def shard_plan(test, level, seed):
    """Shards and cycles per shard. An acceptance test is cut into shards of about
    SHARD_CYCLES, so that every core has work and the seeds do not depend on the machine."""
    events = test["events"][level]
    shards = test.get("shards", (1, 1))[level]
    periods, rough = case_periods(test, max(1, math.ceil(events / shards)), seed)
    if level:
        wanted = math.ceil(periods * shards * PERIOD / SHARD_CYCLES)
        shards = max(shards, min(events, wanted))
        periods, rough = case_periods(test, max(1, math.ceil(events / shards)), seed)
    return shards, periods * PERIOD, rough


def shard_seconds(cycles):
    return cycles / SIM_RATE + cycles / PERIOD / PREP_RATE


def makespan(durations, jobs):
    """Finish time of the longest-first schedule on a number of workers."""
    workers = [0.0] * max(1, jobs)
    for duration in sorted(durations, reverse=True):
        workers[workers.index(min(workers))] += duration
    return max(workers)


def hours(seconds):
    return f"{int(seconds // 3600)}:{int(seconds % 3600 // 60):02d}:{int(seconds % 60):02d}"


def upset_next_part(case_dir):
    sys.path.insert(0, str(UPSET.parent))
    import upset_case
    return upset_case.next_part(case_dir)


def known_issues():
    """Test name to the waived problem kind and the reason. An entry TEST waives every problem
    of the test, and an entry TEST/KIND only the problems of that kind."""
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            parts = line.strip().split(None, 1)
            if parts and not parts[0].startswith("#"):
                name, _, kind = parts[0].partition("/")
                known[name] = (kind or None, parts[1] if len(parts) > 1 else "")
    return known


def waived(problem, entry):
    """A problem is plain text, or a (kind, text) pair that an entry of its kind can waive."""
    if entry is None:
        return False
    kind = problem[0] if isinstance(problem, tuple) else None
    return entry[0] is None or entry[0] == kind


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/top")
    parser.add_argument("--accept", action="store_true")
    parser.add_argument("--tests", default="")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dut", default="", help="folder of a stand-in DUT for the BFMs")
    parser.add_argument("--plan", action="store_true", help="print the shards and times only")
    args = parser.parse_args()

    build_dir = (ROOT / args.build).resolve()
    level = 1 if args.accept else 0
    wanted = [t for t in args.tests.replace(",", " ").split() if t]
    tests = [t for t in TESTS if not wanted or t["name"] in wanted]
    unknown = set(wanted) - {t["name"] for t in TESTS}
    if unknown:
        log(f"unknown tests: {' '.join(sorted(unknown))}")
        return 2

    # one build per variant
    variants = sorted({(t.get("variant", "c"), bool(t.get("upset_build"))) for t in tests})
    binaries = {}
    with concurrent.futures.ThreadPoolExecutor(len(variants) if not args.plan else 1) as pool:
        futures = {v: pool.submit(build, v[0], build_dir, args.dut or None, v[1])
                   for v in variants if not args.plan}
        for key, future in futures.items():
            binaries[key], message = future.result()
            log(f"build {key[0]}{' with upset access' if key[1] else ''}: {message}")

    # every shard is one simulation
    jobs, owners, costs = [], [], []
    log(f"{'test':24} {'shards':>6} {'events':>7} {'cycles':>14} {'CPU time':>10}")
    for test in tests:
        variant = test.get("variant", "c")
        base_seed = (args.seed * 100000 + zlib.crc32(test["name"].encode()) % 100000) * 100
        shards, cycles, rough = shard_plan(test, level, base_seed)
        events = test["events"][level]
        log(f"{test['name']:24} {shards:6} {events:7} {cycles * shards:14,} "
            f"{hours(shard_seconds(cycles) * shards):>10}{' rough' if rough else ''}")
        for shard in range(shards):
            per_shard = events // shards + (shard < events % shards)
            case_dir = build_dir / "runs" / (test["name"] if shards == 1
                                              else f"{test['name']}_{shard:03d}")
            jobs.append((test, variant, case_dir, base_seed + shard, per_shard,
                         binaries.get((variant, bool(test.get("upset_build")))),
                         args.accept))
            owners.append(test["name"])
            costs.append(shard_seconds(cycles))
    log(f"{len(jobs)} simulations, {hours(sum(costs))} of CPU time, about "
        f"{hours(makespan(costs, args.jobs))} on {args.jobs} cores at {SIM_RATE:,} cycles/s")
    if args.plan:
        return 0

    # longest first, so the last simulations to start are short
    order = sorted(range(len(jobs)), key=lambda i: -costs[i])
    jobs = [jobs[i] for i in order]
    owners = [owners[i] for i in order]

    results = {t["name"]: [] for t in tests}
    pending = [(owner, job) for owner, job in zip(owners, jobs) if job[5] is not None]
    for owner, job in zip(owners, jobs):
        if job[5] is None:
            results[owner].append(dict(problems=[f"no {job[1]} build"], notes=[], figures={}))
    started = time.time()
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        futures = {pool.submit(run_shard, job): (owner, job[2].name) for owner, job in pending}
        for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
            owner, label = futures[future]
            try:
                results[owner].append(future.result())
            except Exception as exc:  # a crash of the scoring is a failure, not a skip
                results[owner].append(dict(problems=[f"runner crash: {exc!r}"],
                                           notes=[], figures={}))
            if args.accept or len(pending) > args.jobs:
                log(f"[{done}/{len(pending)}] {label} done, {hours(time.time() - started)} "
                    "elapsed")

    # report
    known = known_issues()
    passed = failed = known_failed = 0
    for test in tests:
        shards = results[test["name"]]
        problems = [p for s in shards for p in s["problems"]]
        notes = [n for s in shards for n in s["notes"]]
        if test.get("physics"):
            score_physics(shards, problems, notes)
        if test.get("classifier"):
            class_total(shards, problems, notes)
        if test.get("upset_kind") == "campaign":
            sys.path.insert(0, str(UPSET.parent))
            import upset_case
            upset_case.summarize(shards, problems, notes)
        figures = {}
        for shard in shards:
            for key, value in shard["figures"].items():
                if key not in ("physics", "class", "upset"):
                    figures[key] = figures.get(key, 0) + value if key != "event_cycles" \
                        else max(figures.get(key, 0), value)
        summary = ", ".join(f"{k} {v:.0f}" if isinstance(v, float) else f"{k} {v}"
                            for k, v in figures.items())
        entry = known.get(test["name"])
        open_problems = [p for p in problems if not waived(p, entry)]
        if not problems:
            status = "PASS"
            passed += 1
        elif not open_problems:
            status = f"KNOWN FAIL ({entry[1]})"
            known_failed += 1
        else:
            status = "FAIL"
            failed += 1
        log(f"{status} {test['name']}: {summary}")
        for line in notes:
            log(f"  {line}")
        lines = [p[1] if isinstance(p, tuple) else p for p in open_problems]
        lines += [f"{p[1] if isinstance(p, tuple) else p} (known issue)" for p in problems
                  if waived(p, entry)]
        for line in lines[:60]:
            log(f"  {line}")
        if len(lines) > 60:
            log(f"  ... {len(lines) - 60} more")
    cycles = sum(s["figures"].get("sim_cycles", 0) for r in results.values() for s in r)
    cpu = sum(s["figures"].get("sim_cpu_seconds", 0) for r in results.values() for s in r)
    if cpu > 0:
        log(f"simulation rate {cycles / cpu:,.0f} cycles per CPU second, "
            f"{hours(time.time() - started)} elapsed")
    if known_failed:
        log(f"{known_failed} known failures")
    log(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
