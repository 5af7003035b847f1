#!/usr/bin/env python3
import argparse
import json
import re
import shutil
import subprocess
import sys
import zlib
from collections import Counter, defaultdict
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/model"))
import lh_model as lm  # noqa: E402
import physics  # noqa: E402

TOP = "tb_top.u_dut.u_top"
UPSET_UNITS = ("u_fft", "u_of")
TMR_UNITS = ("u_out", "u_sched", "u_cstore", "u_ring", "g_class.u_class")
TMR_COPY = "lh_tmr_copy"
SEQUENCER_MODULES = ("lh_front_bus", "lh_ring_win")  # reachable for the stop and pause tests
SEQUENCER_UNITS = ("g_class.u_class",)
RAM_MODELS = ("lh_ram_1p_model", "lh_ram_2p_model")

# CAMPAIGN
EVENT_SPACING = 450         # periods between campaign events, above the 384-sample holdoff
UPSET_SPAN = 9000           # cycles after the issue of the upset pass, about its latency
RAM_SHARE = 0.2             # share of upsets that go to RAM words, the rest to flop bits
AMP_MOVE = 1e-3             # relative amplitude change that an upset must not pass unflagged
CATCH_TARGET = 0.99
CATCH_KIND = "catch-rate"   # problem kind of a rate shortfall and its escapes
DR7_BITS = (9, 10)
DR7_FIRST_BIN = 21

# DEADLINE CASE
# A result that arrives between the period from which no window read may happen and the
# period in which the first window word is overwritten may or may not count as final.
READ_LIMIT_LAG = 3584
OVERWRITE_LAG = 3587
OVERRUN_MARGIN = 256        # cycles on either side of that span

# STORE CASE
CH_SET_STRIDE = 1032
STORE_WALK_WAIT = 400       # periods after a flip by which the scrub walk has passed it
REG_CNT_CS_COR = 0x218
REG_CNT_CS_UNC = 0x21C
REG_CNT_RETRY = 0x220
REG_CNT_CHECK_FAIL = 0x224
REG_SET_DEGRADED = 0x320
REG_ERRLOG_DATA = 0x340
REG_ERRLOG_STATUS = 0x344

# VOTED COPIES
REG_CNT_TMR = 0x20C
TMR_PER_UNIT = 3            # copies flipped in each of the registers, the scheduler and the store
TMR_SPACING = 700           # cycles between two copy flips of one event

FLAG_NO_COEF = 1 << 0
FLAG_DEGRADED = 1 << 1
FLAG_CHECK_FAIL = 1 << 3
FLAG_OVERRUN = 1 << 4
FLAG_RETRIED = 1 << 6
FLAG_NO_PASS = 0x91         # no coefficients, overrun or disabled

ACT_FLIP, ACT_YBIN, ACT_VERDICT, ACT_STORE, ACT_PEEK, ACT_FLIP_AT, ACT_FLIP_CLASS, \
    ACT_FLIP_YBIN, ACT_STORE_PASS, ACT_STRAY = range(10)
PASS_ELEMENT = -2           # element of a register array picked by the pass id at its issue
READ_ELEMENT = -3           # element of a FIFO's storage at its read pointer when flipped


# REGISTER INVENTORY
def _children(items, prefix):
    for node in items or []:
        kind = node.get("type")
        if kind in ("CELL", "VAR"):
            yield kind, prefix + node["name"], node
        elif kind == "GENBLOCK" and node.get("name"):
            yield from _children(node.get("itemsp"), prefix + node["name"] + ".")


def _walk(modules, module, path, found):
    for kind, name, node in _children(module.get("stmtsp"), ""):
        if kind == "CELL":
            _walk(modules, modules[node["modp"]], f"{path}.{name}", found)
        elif node.get("varType") == "VAR" and name.endswith("_q"):
            found.append((f"{path}.{name}", module["origName"]))


def inventory(binary, out_dir, sources, defines):
    """Lists every *_q register under the transform and the filter with its size."""
    out_dir = Path(out_dir)
    json_dir = out_dir / "inventory"
    json_dir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--json-only", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", "tb_top", "--Mdir", str(json_dir)] + defines + sources
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    tree_path = json_dir / "Vtb_top.tree.json"
    if result.returncode != 0 or not tree_path.exists():
        return "verilator --json-only failed: " + result.stderr[-2000:]
    tree = json.loads(tree_path.read_text())
    modules = {m["addr"]: m for m in tree["modulesp"]}
    tops = [m for m in tree["modulesp"] if m["name"] == "tb_top"]
    found = []
    _walk(modules, tops[0], "tb_top", found)
    names = [(name, origin) for name, origin in found
             if any(name.startswith(f"{TOP}.{unit}.") for unit in UPSET_UNITS)]
    if not names:
        return "no register found under the transform and the filter"
    copies = [(name, origin) for name, origin in found if origin == TMR_COPY
              and any(name.startswith(f"{TOP}.{unit}.") for unit in TMR_UNITS)]
    if not copies:
        return "no voted copy found under the registers, the scheduler and the store"
    names += copies
    sequencers = [(name, origin) for name, origin in found
                  if (origin in SEQUENCER_MODULES
                      or any(name.startswith(f"{TOP}.{unit}.") for unit in SEQUENCER_UNITS))
                  and (origin.startswith(("lh_class", "lh_fifo")) or origin in SEQUENCER_MODULES)]
    names += [n for n in sequencers if n not in names]

    # sizes come from the simulator, which also proves that every name is reachable
    list_path = json_dir / "names.txt"
    list_path.write_text("".join(name + "\n" for name, _ in names))
    dummy = json_dir / "case"
    dummy.mkdir(exist_ok=True)
    (dummy / "tb_resets.txt").write_text("0 4 200\n")
    (dummy / "tb_adc.txt").write_text("0 1\n" + " ".join(str(c) for c in range(12)) + "\n200 -1\n")
    (dummy / "adc.hex").write_text("")
    (dummy / "tb_apb.txt").write_text("")
    (dummy / "tb_sink.txt").write_text("0 1 0 0\n")
    (dummy / "tb_upsets.txt").write_text("")
    result = subprocess.run([str(binary), f"+case={dummy}", f"+upset_inventory={list_path}"],
                            cwd=dummy, capture_output=True, text=True, timeout=120)
    sizes_path = Path(str(list_path) + ".sizes")
    if not sizes_path.exists():
        return "the inventory run wrote no sizes: " + result.stdout[-1000:] + result.stderr[-1000:]
    origins = dict(names)
    lines, missing = [], []
    for line in sizes_path.read_text().splitlines():
        name, width, elements = line.split()
        if int(width) <= 0:
            missing.append(name)
            continue
        lines.append(f"{name} {width} {elements} {origins[name]}")
    if missing:
        return f"{len(missing)} registers are not reachable by name, first {missing[0]}"
    kept = {name for name, _ in sequencers}
    (out_dir / "registers.txt").write_text("".join(line + "\n" for line in lines
                                               if not line.endswith(" " + TMR_COPY)
                                               and line.split()[0] not in kept))
    (out_dir / "sequencers.txt").write_text("".join(line + "\n" for line in lines
                                                if line.split()[0] in kept))
    (out_dir / "tmr_copies.txt").write_text("".join(line + "\n" for line in lines
                                                if line.endswith(" " + TMR_COPY)))
    return None


def read_registers(path):
    registers = []
    for line in Path(path).read_text().splitlines():
        name, width, elements, origin = line.split()
        registers.append(dict(name=name, width=int(width), elements=int(elements),
                              origin=origin))
    return registers


def register_group(name):
    """Module instance that holds the register, below the top."""
    return name[len(TOP) + 1:].rsplit(".", 1)[0]


def is_ram(register):
    return register["origin"] in RAM_MODELS and register["name"].endswith(".mem_q")


def draw_upset(rng, flops, rams):
    pool = rams if (rams and rng.random() < RAM_SHARE) else flops
    bits = np.array([r["width"] * max(1, r["elements"]) for r in pool], dtype=np.float64)
    register = pool[int(rng.choice(len(pool), p=bits / bits.sum()))]
    element = int(rng.integers(register["elements"])) if register["elements"] else -1
    return register, element, int(rng.integers(register["width"]))


# CASE FILES
def action(kind, index, t=0, ch=0, attempt=1, delay=0, arg1=0, arg2=0, name="-"):
    return f"{kind} {index} {t} {ch} {attempt} {delay} {arg1} {arg2} {name}"


def event_entries(report):
    return [r for r in report["records"] if r["type"] == "event" and "channels" in r]


def mark_inexact(case_dir, seqs):
    path = Path(case_dir) / "expected.txt"
    lines = path.read_text().splitlines()
    out = []
    for line in lines:
        words = line.rstrip(" ?").split()
        if len(words) > 1 and int(words[1], 16) in seqs and not line.endswith("?"):
            line += " ?"
        out.append(line)
    path.write_text("".join(line + "\n" for line in out))


def set_channel_flags(case_dir, changes, cleared=()):
    """ORs flags into channels of expected records, keyed by SEQ, and recomputes the CRC. The
    channels listed in cleared get AMP, CHI2 and DELAY zero."""
    path = Path(case_dir) / "expected.txt"
    out = []
    for line in path.read_text().splitlines():
        unsure = line.endswith("?")
        words = [int(w, 16) for w in line.rstrip(" ?").split()]
        if len(words) == lm.EVENT_WORDS and words[1] in changes:
            for channel, flags in changes[words[1]].items():
                words[8 + 4 * channel] |= flags
                if channel in cleared:
                    words[5 + 4 * channel] = words[6 + 4 * channel] = 0
                    words[7 + 4 * channel] &= 0xFFFF
            words[-1] = lm.crc_words(words[:-1])
        out.append(" ".join(f"{w:08x}" for w in words) + (" ?" if unsure else ""))
    path.write_text("".join(line + "\n" for line in out))


def tail_period(stim):
    return stim["periods"] - 8


def base_case(seed, holdoff=physics.HOLDOFF_BLOCKS, variant="c"):
    rng = np.random.default_rng(seed)
    layout = physics.channel_layout()
    thresholds = physics.trigger_thresholds(layout, np.random.default_rng(seed + 1000))
    stim = physics.base_stim(seed, variant, physics.beat_offsets(rng))
    first = physics.standard_setup(stim, layout, thresholds, holdoff=holdoff)
    return rng, layout, stim, first


def finish(case_dir, rng, layout, stim, pulses, tail=4200, extra_sat=()):
    periods = int(max(p[0] for p in pulses)) + tail
    samples, sat = physics.synthesize(rng, periods, layout, pulses)
    for line, channel in extra_sat:
        sat[line, channel] = True
    return physics.finish_case(case_dir, stim, samples, sat, layout)


def remodel(case_dir, stim):
    physics.write_stim(Path(case_dir) / "stim.json", stim)
    return lm.model_case(case_dir)


def write_upsets(case_dir, actions, upsets=None, extra=None):
    case_dir = Path(case_dir)
    (case_dir / "tb_upsets.txt").write_text("".join(a + "\n" for a in actions))
    (case_dir / "upsets.json").write_text(json.dumps(dict(upsets=upsets or [],
                                                          extra=extra or {}), indent=1))


def campaign_events(rng, first, count, spacing=EVENT_SPACING, low=400, high=4000):
    pulses = []
    onset = first + 200
    for _ in range(count):
        onset += spacing + rng.uniform(0, 8)
        pulses.append((onset, physics.event_amplitudes(rng, low, high)))
    return pulses


# CASE KINDS
def make_campaign(case_dir, seed, events, registers, label):
    rng, layout, stim, first = base_case(seed)
    report = finish(case_dir, rng, layout, stim, campaign_events(rng, first, events))
    stim = json.loads((Path(case_dir) / "stim.json").read_text())
    stim["apb"] += [[tail_period(stim), "RX", REG_CNT_RETRY, 0],
                    [tail_period(stim), "RX", REG_CNT_CHECK_FAIL, 0]]
    physics.write_stim(Path(case_dir) / "stim.json", stim)

    flops = [r for r in registers if not is_ram(r)]
    rams = [r for r in registers if is_ram(r)]
    upset_rng = np.random.default_rng(zlib.crc32(f"{label} upsets {seed}".encode()))
    actions, upsets = [], []
    for index, entry in enumerate(e for e in event_entries(report) if e["exact"]):
        register, element, bit = draw_upset(upset_rng, flops, rams)
        channel = int(upset_rng.integers(lm.NUM_CH))
        delay = int(upset_rng.integers(UPSET_SPAN))
        actions.append(action(ACT_FLIP, index, entry["T"], channel, 1, delay, element, bit,
                              register["name"]))
        upsets.append(dict(index=index, label=f"{label}#{index}", seq=entry["seq"], T=entry["T"],
                           channel=channel, delay=delay, name=register["name"],
                           element=element, bit=bit, ram=is_ram(register),
                           group=register_group(register["name"])))
    mark_inexact(case_dir, {u["seq"] for u in upsets})
    targets = dict(flops=len(flops), flop_bits=sum(r["width"] * max(1, r["elements"])
                                                   for r in flops),
                   rams=len(rams), ram_bits=sum(r["width"] * r["elements"] for r in rams))
    write_upsets(case_dir, actions, upsets, extra=targets)


def make_checks_clean(case_dir, seed):
    """Every clean frame kind, with the check counters read back as zero."""
    rng, layout, stim, first = base_case(seed)
    quiet = [0.0] * lm.NUM_CH
    noise_only = list(quiet)
    noise_only[0] = 3000.0
    tiny = [float(rng.uniform(20, 40)) for _ in range(lm.NUM_CH)]
    tiny[2] = 1500.0
    headroom = 6 * physics.NOISE_SIGMA + 40
    full = [0.97 * (8191 - p["baseline"] - headroom) for p in layout]
    saturated = [800.0] * lm.NUM_CH
    saturated[9] = 9000.0
    onset = first + 300.37
    pulses = []
    for amplitudes in (noise_only, tiny, full, saturated):
        pulses.append((onset, amplitudes))
        onset += 2600 + rng.uniform(0, 8)
    finish(case_dir, rng, layout, stim, pulses)
    stim = json.loads((Path(case_dir) / "stim.json").read_text())
    stim["apb"] += [[tail_period(stim), "R", REG_CNT_RETRY, 0],
                    [tail_period(stim), "R", REG_CNT_CHECK_FAIL, 0]]
    physics.write_stim(Path(case_dir) / "stim.json", stim)
    write_upsets(case_dir, [])


def forced_failure_case(case_dir, stim, report, plan, label):
    """plan: per event index, a list of (channel, failed attempts). The model gets the
    failures, and the testbench forces the verdicts."""
    entries = [e for e in event_entries(report) if e["exact"]]
    failures, actions, upsets = [], [], []
    for event_index, channels in plan.items():
        entry = entries[event_index]
        for channel, attempts in channels:
            failures.append(dict(segment=entry["segment"], seq=entry["seq"], channel=channel,
                                 failures=attempts))
            for attempt in range(1, attempts + 1):
                actions.append(action(ACT_VERDICT, len(actions), entry["T"], channel, attempt))
            upsets.append(dict(label=f"{label}#{len(upsets)}", seq=entry["seq"], T=entry["T"],
                               channel=channel, failures=attempts))
    stim["check_failures"] = failures
    return failures, actions, upsets


def make_forced_checks(case_dir, seed):
    rng, layout, stim, first = base_case(seed)
    report = finish(case_dir, rng, layout, stim, campaign_events(rng, first, 5))
    stim = json.loads((Path(case_dir) / "stim.json").read_text())
    plan = {0: [(3, 1)], 1: [(7, 2)], 2: [(0, 1), (11, 1)], 3: [(5, 2), (6, 1)]}
    failures, actions, upsets = forced_failure_case(case_dir, stim, report, plan, "forced")

    # a second failure flushes the passes in flight, which may belong to a neighbouring event
    stim["apb"] += [[tail_period(stim), "RX", REG_CNT_RETRY, 0],
                    [tail_period(stim), "RX", REG_CNT_CHECK_FAIL, 0],
                    [tail_period(stim), "RX", REG_CNT_WATCHDOG, 0]]
    remodel(case_dir, stim)
    mark_inexact(case_dir, {f["seq"] + d for f in failures if f["failures"] == 2
                            for d in (-1, 0, 1)})
    write_upsets(case_dir, actions, upsets)


def make_dr7(case_dir, seed, events):
    rng, layout, stim, first = base_case(seed)
    report = finish(case_dir, rng, layout, stim, campaign_events(rng, first, events))
    stim = json.loads((Path(case_dir) / "stim.json").read_text())
    entries = [e for e in event_entries(report) if e["exact"]]
    failures, actions, upsets = [], [], []
    for index, entry in enumerate(entries):
        channel = int(rng.integers(lm.NUM_CH))
        bin_index = int(rng.integers(DR7_FIRST_BIN, lm.NUM_BINS - DR7_FIRST_BIN))
        bit = int(rng.choice(DR7_BITS))
        failures.append(dict(segment=entry["segment"], seq=entry["seq"], channel=channel,
                             failures=1))
        actions.append(action(ACT_YBIN, index, entry["T"], channel, 1, 0, bin_index, bit))
        upsets.append(dict(label=f"dr7#{index}", seq=entry["seq"], T=entry["T"],
                           channel=channel, bin=bin_index, bit=bit))
    stim["check_failures"] = failures
    stim["apb"] += [[tail_period(stim), "R", REG_CNT_RETRY, len(failures)],
                    [tail_period(stim), "R", REG_CNT_CHECK_FAIL, len(failures)]]
    remodel(case_dir, stim)
    write_upsets(case_dir, actions, upsets)


def make_dr11(case_dir, seed, events):
    """A burst whose every first pass fails its check, so later events start near their
    deadline and run out of time with retries pending."""
    rng, layout, stim, first = base_case(seed, holdoff=12)
    # onsets 150 to 210 samples apart stay clear of the 128-sample coincidence window
    pulses = []
    onset = first + 200
    for _ in range(events):
        onset += 150 + rng.uniform(0, 60)
        pulses.append((onset, physics.event_amplitudes(rng, 800, 2000)))
    report = finish(case_dir, rng, layout, stim, pulses)
    stim = json.loads((Path(case_dir) / "stim.json").read_text())
    # every trigger, since retries change which ones the block admits
    actions = []
    for entry in report["records"]:
        for channel in range(lm.NUM_CH):
            actions.append(action(ACT_VERDICT, len(actions), entry["T"], channel, 1))
    # retries make events late, so the record counters only go to the log
    for op in stim["apb"]:
        if op[1] == "R" and op[2] in (lm.REG_CNT_EVENTS, lm.REG_CNT_OVERFLOW):
            op[1] = "RX"
    stim["apb"] += [[tail_period(stim), "RX", REG_CNT_RETRY, 0],
                    [tail_period(stim), "RX", REG_CNT_CHECK_FAIL, 0]]
    physics.write_stim(Path(case_dir) / "stim.json", stim)
    mark_inexact(case_dir, {r["seq"] for r in report["records"]})
    write_upsets(case_dir, actions)


def make_store_flips(case_dir, seed, read_word):
    """Store words flipped while the store is idle. The classifier set is loaded with zeros
    first, because an unloaded set holds whatever the RAM powered up with and the walk would
    keep correcting it."""
    rng, layout, stim, first = base_case(seed)
    grid = stim["first_beat_cycle"] + stim["beat_offsets"][0]

    def cycle_of(period):
        return grid + lm.PERIOD_CYCLES * period + 64

    loads, loaded = physics.load_ops(first, lm.CLASS_SET, [0] * lm.CLASS_CRC_WORD)
    stim["apb"] += loads

    # correctable errors, in distinct sets so every write-back is done before the next
    flip_at = loaded + STORE_WALK_WAIT
    check_at = flip_at + STORE_WALK_WAIT
    stim["apb"] += [[flip_at - 10, "RX", REG_CNT_CS_COR, 0]]
    stim["apb"] += [[flip_at - 10, "RX", REG_ERRLOG_DATA, 0] for _ in range(8)]
    stim["apb"] += [[flip_at - 10, "RX", REG_ERRLOG_STATUS, 0]]
    actions, words = [], []
    sets = [int(s) for s in rng.permutation(lm.NUM_CH)[:8]]
    for index, set_index in enumerate(sets):
        word = int(rng.integers(lm.CH_SET_WORDS))
        bits = sorted(int(b) for b in rng.choice(64, size=1 + index % 2, replace=False))
        address = CH_SET_STRIDE * set_index + word
        words.append(dict(set=set_index, word=word, address=address, bits=bits, kind="corrected"))
        actions.append(action(ACT_PEEK, len(actions), delay=cycle_of(flip_at) - 8, arg1=address))
        for bit in bits:
            actions.append(action(ACT_STORE, len(actions), delay=cycle_of(flip_at), arg1=address,
                                  arg2=bit))
        actions.append(action(ACT_PEEK, len(actions), delay=cycle_of(check_at), arg1=address))
    stim["apb"] += [[check_at, "RX", REG_CNT_CS_COR, 0], [check_at, "RX", REG_ERRLOG_STATUS, 0]]
    stim["apb"] += [[check_at, "RX", REG_ERRLOG_DATA, 0] for _ in words]

    # uncorrectable errors: word 0 and the CRC word are never read by a pass, a bin word is
    bad_at = check_at + 20
    degraded = {2: 0, 9: lm.CH_CRC_WORD}
    if read_word:
        degraded = {5: 300}
    for set_index, word in degraded.items():
        address = CH_SET_STRIDE * set_index + word
        bits = sorted(int(b) for b in rng.choice(64, size=3, replace=False))
        words.append(dict(set=set_index, word=word, address=address, bits=bits,
                          kind="uncorrectable"))
        actions.append(action(ACT_PEEK, len(actions), delay=cycle_of(bad_at) - 8, arg1=address))
        for bit in bits:
            actions.append(action(ACT_STORE, len(actions), delay=cycle_of(bad_at), arg1=address,
                                  arg2=bit))
    mask = sum(1 << s for s in degraded)
    event_at = bad_at + STORE_WALK_WAIT
    stim["apb"] += [[event_at, "R", REG_SET_DEGRADED, mask],
                    [event_at, "RX", REG_CNT_CS_UNC, 0]]
    pulses = [(event_at + 100.37, [1500.0] * lm.NUM_CH)]
    report = finish(case_dir, rng, layout, stim, pulses)
    stim = json.loads((Path(case_dir) / "stim.json").read_text())
    for item in words[len(sets):]:
        actions.append(action(ACT_PEEK, len(actions), delay=cycle_of(tail_period(stim)),
                              arg1=item["address"]))

    # the degraded flag on every channel whose set was hit, and a pass that read the bad word
    # reports no coefficients with its own baseline
    flags = FLAG_DEGRADED | (FLAG_NO_COEF if read_word else 0)
    changes = {entry["seq"]: {s: flags for s in degraded} for entry in event_entries(report)}
    set_channel_flags(case_dir, changes, cleared=list(degraded) if read_word else [])
    write_upsets(case_dir, actions, extra=dict(words=words))


def make_tmr(case_dir, seed, events, copies, label, variant):
    """One bit of one voted copy inverted for a cycle, a few times in each unit that votes,
    while the events run. CNT_TMR must count one cycle per flip and the records must not
    change."""
    rng, layout, stim, first = base_case(seed, variant=variant)
    report = finish(case_dir, rng, layout, stim, campaign_events(rng, first, events))
    stim = json.loads((Path(case_dir) / "stim.json").read_text())
    entries = [e for e in event_entries(report) if e["exact"]]
    if not entries:
        raise ValueError("the case has no exactly predictable event to flip copies in")

    # distinct kinds of voted value in each unit, so the 64 taps do not crowd out the rest
    pick = np.random.default_rng(zlib.crc32(f"{label} copies {seed}".encode()))
    chosen = []
    for unit in TMR_UNITS:
        kinds = defaultdict(list)
        for copy in copies:
            if copy["name"].startswith(f"{TOP}.{unit}."):
                kinds[re.sub(r"\[\d+\]", "", copy["name"].split(".g_copy[")[0])].append(copy)
        if not kinds and unit == "g_class.u_class" and variant == "r":
            continue
        if not kinds:
            raise ValueError(f"no voted copy under {unit}")
        names = sorted(kinds)
        for index in pick.choice(len(names), size=min(TMR_PER_UNIT, len(names)), replace=False):
            pool = kinds[names[int(index)]]
            chosen.append(pool[int(pick.integers(len(pool)))])
    actions, upsets = [], []
    per_event = -(-len(chosen) // len(entries))
    for index, copy in enumerate(chosen):
        entry = entries[index // per_event]
        delay = 200 + TMR_SPACING * (index % per_event) + int(pick.integers(100))
        element = int(pick.integers(copy["elements"])) if copy["elements"] else -1
        bit = int(pick.integers(copy["width"]))
        actions.append(action(ACT_FLIP, index, entry["T"], 0, 1, delay, element, bit,
                              copy["name"]))
        upsets.append(dict(index=index, seq=entry["seq"], name=copy["name"], element=element,
                           bit=bit, delay=delay))
    # the ops run in file order, so the early read goes in among the setup ops
    early = next((i for i, op in enumerate(stim["apb"]) if op[0] > first), len(stim["apb"]))
    stim["apb"].insert(early, [first, "R", REG_CNT_TMR, 0])
    stim["apb"].append([tail_period(stim), "R", REG_CNT_TMR, len(actions)])
    physics.write_stim(Path(case_dir) / "stim.json", stim)
    write_upsets(case_dir, actions, upsets)


# WATCHDOG STOPS
REG_IRQ_STATUS = 0x01C
REG_IRQ_MASK = 0x020
REG_CNT_WATCHDOG = 0x228
IRQ_WATCHDOG = 1 << 4
STOP_CLEARANCE = 720        # periods to the neighbouring onsets, so no other event is in flight
STOP_EVERY = 2              # every second event of the burst carries an upset
PAIR0 = "u_fft.u_pipe.g_pair[0].u_pair"

# Single upsets that stopped the datapath in the campaign, each on channel 0's first pass of
# its own event. That pass starts on an idle pipeline, and its stat arrives about 1,165 cycles
# after the issue, so a forward target is flipped while the window streams through pair 0. A
# target behind the product is flipped at the Y beat of bin 256, the middle of the pass's
# stream in pair order.
DATAPATH_STOPS = (
    ("butterfly tag, early", f"{PAIR0}.u_bf1.out_tag_q", 1, "issue", 760),
    ("butterfly tag", f"{PAIR0}.u_bf1.out_tag_q", 1, "issue", 900),
    ("butterfly tag, late", f"{PAIR0}.u_bf1.out_tag_q", 1, "issue", 1060),
    ("delay line position", f"{PAIR0}.u_bf1.u_line.g_track.now_q", 7, "issue", 900),
    ("inverse split written count", "u_fft.u_isplit.written_q", 9, "ybin", 256),
    ("inverse split beat count", "u_fft.u_isplit.beat_q", 9, "ybin", 256),
    ("product valid", "u_of.u_product.v3_q", 0, "ybin", 256),
)

# SEQUENCER STOPS
# The window reader upset is flipped a delay after the issue of channel 0's pass. The inference
# upset moves the core from Mac (4) to Wait (5) a delay after the first classifier grant of the
# event, which stalls it until the bound. The reader's read position and the formatter state
# are voted, so one copy of each is inverted, which must change nothing.
WINDOW_READER_STOPS = (
    ("window reader active", "u_ring.u_win.active_q", 0, 300),
)
READER_COPY = ("u_ring.u_win.u_read.g_copy[1].u_copy.copy_q", 8, 300)
INFERENCE_STOP = ("g_class.u_class.u_core.state_q", 0, 1000)
FORMATTER_COPY = ("u_out.u_fmt.u_state.g_copy[1].u_copy.copy_q", 0, 2600)

# COEFFICIENT FETCH
FETCH = "u_of.u_fetch"
FETCH_BIN = 300             # Y beat of the upset pass at which the fetch register is flipped
FETCH_UPSETS = (
    ("prefetch write pointer", f"{FETCH}.u_prefetch.wr_ptr_q", -1, 1),
    ("prefetch write pointer", f"{FETCH}.u_prefetch.wr_ptr_q", -1, 2),
    ("prefetch read pointer", f"{FETCH}.u_prefetch.rd_ptr_q", -1, 1),
    ("prefetch count", f"{FETCH}.u_prefetch.count_q", -1, 2),
    ("channel number", f"{FETCH}.channel_q", PASS_ELEMENT, 0),
    ("channel number", f"{FETCH}.channel_q", PASS_ELEMENT, 2),
    ("prefetched word", f"{FETCH}.u_prefetch.mem_q", READ_ELEMENT, 20),
    ("prefetched word", f"{FETCH}.u_prefetch.mem_q", READ_ELEMENT, 40),
)
# An upset of these can outlive its pass, so its re-run may fail a check as well, and the flush
# of that second failure clears it.
FETCH_SURVIVORS = (f"{FETCH}.u_prefetch.count_q", f"{FETCH}.channel_q", f"{FETCH}.ret_step_q",
                   f"{FETCH}.u_ret_channel.mem_q")


def stop_onsets(rng, first, events, rate=500.0):
    """Poisson onsets at the rate, with every STOP_EVERY-th event kept STOP_CLEARANCE periods
    from its neighbours. Returns the onsets and the indices of the kept events."""
    per_period = rate / physics.SAMPLE_RATE
    onsets, kept = [], []
    onset = first + 200
    for index in range(events):
        gap = rng.exponential(1.0 / per_period)
        stop = index % STOP_EVERY == 1
        after_stop = index % STOP_EVERY == 0 and index > 0
        if stop or after_stop:
            gap = max(gap, STOP_CLEARANCE + rng.uniform(0, 40))
        onset += gap
        onsets.append(onset)
        if stop:
            kept.append(index)
    if len(onsets) - 1 in kept:
        raise ValueError("the last event must not carry an upset")
    return onsets, kept


def register_index(registers):
    return {r["name"][len(TOP) + 1:]: r for r in registers}


def checked_target(index, name, element, bit):
    """None if the register exists with that bit, else the reason."""
    register = index.get(name)
    if register is None:
        return f"{name} is not in the register inventory"
    if bit >= register["width"]:
        return f"{name} has {register['width']} bits, no bit {bit}"
    if element >= 0 and element >= max(1, register["elements"]):
        return f"{name} has no element {element}"
    if element == -1 and register["elements"]:
        return f"{name} is an array and needs an element"
    return None


def stop_entries(report, onsets, kept):
    """Model entries of the kept events, which must be exact event records."""
    events = [e for e in event_entries(report)]
    entries = []
    for index in kept:
        near = [e for e in events if abs(e["T"] - onsets[index]) < 64]
        if len(near) != 1 or not near[0]["exact"]:
            raise ValueError(f"the event at onset {onsets[index]:.0f} is not one exact record")
        entries.append(near[0])
    return entries


def make_wd_stops(case_dir, seed, events, registers, sequencers, copies, label):
    import class_case
    rng, layout, stim, first = base_case(seed, holdoff=12)

    # the trained classifier set, so that every event runs an inference
    stim["apb"] += class_case.load_ops(first - 100, class_case.set_a(), "c")
    onsets, kept = stop_onsets(rng, first, events)
    pulses = [(onset, physics.event_amplitudes(rng, 400, 4000)) for onset in onsets]
    report = finish(case_dir, rng, layout, stim, pulses)
    stim = json.loads((Path(case_dir) / "stim.json").read_text())
    entries = stop_entries(report, onsets, kept)

    index = register_index(registers + sequencers)
    copy_index = register_index(copies)
    plan = [dict(label=name, target=target, element=-1, bit=bit, at=at, delay=delay,
                 kind="datapath") for name, target, bit, at, delay in DATAPATH_STOPS]
    plan += [dict(label=name, target=target, element=-1, bit=bit, at="issue", delay=delay,
                  kind="datapath", survives=True)
             for name, target, bit, delay in WINDOW_READER_STOPS]
    plan.append(dict(label="window reader voted copy", target=READER_COPY[0], element=-1,
                     bit=READER_COPY[1], at="issue", delay=READER_COPY[2], kind="copy"))
    plan.append(dict(label="inference", target=INFERENCE_STOP[0], element=-1,
                     bit=INFERENCE_STOP[1], at="class", delay=INFERENCE_STOP[2], kind="class"))
    plan.append(dict(label="formatter voted copy", target=FORMATTER_COPY[0], element=-1,
                     bit=FORMATTER_COPY[1], at="class", delay=FORMATTER_COPY[2], kind="copy"))
    if len(entries) < len(plan):
        raise ValueError(f"{len(entries)} events for {len(plan)} upsets")

    actions, upsets, unusable = [], [], []
    for item, entry in zip(plan, entries):
        pool = copy_index if item["kind"] == "copy" else index
        reason = "no register named" if not item["target"] else \
            checked_target(pool, item["target"], item["element"], item["bit"])
        upset = dict(item, index=len(upsets), seq=entry["seq"], T=entry["T"],
                     segment=entry["segment"], channel=0)
        upsets.append(upset)
        if reason:
            unusable.append(f"{item['label']}: {reason}")
            upset["skipped"] = reason
            continue
        kind, channel, delay = ACT_FLIP, 0, item["delay"]
        if item["at"] == "ybin":
            kind = ACT_FLIP_YBIN
        elif item["at"] == "class":
            kind, channel = ACT_FLIP_CLASS, lm.NUM_CH - 1
        upset["channel"] = channel
        actions.append(action(kind, upset["index"], entry["T"], channel, 1, delay,
                              item["element"], item["bit"], f"{TOP}.{item['target']}"))

    # the upset events and their neighbours are scored against the model told of the retries
    stops = sum(1 for u in upsets if u["kind"] != "copy" and "skipped" not in u)
    copy_flips = sum(1 for u in upsets if u["kind"] == "copy" and "skipped" not in u)
    near = {u["seq"] + d for u in upsets for d in (-1, 0, 1)}
    mark_inexact(case_dir, near)
    tail = tail_period(stim)
    stim["apb"] += [[tail, "RX", REG_CNT_WATCHDOG, 0],
                    [tail, "R", REG_CNT_TMR, copy_flips],
                    [tail, "RX", REG_CNT_RETRY, 0],
                    [tail, "RX", REG_CNT_CHECK_FAIL, 0],
                    [tail, "R", REG_IRQ_STATUS, [IRQ_WATCHDOG if stops else 0, IRQ_WATCHDOG]],
                    [tail, "IRQ", 0, 0],
                    [tail, "W", REG_IRQ_MASK, IRQ_WATCHDOG],
                    [tail + 1, "IRQ", 0, 1 if stops else 0],
                    [tail + 1, "W", REG_IRQ_STATUS, IRQ_WATCHDOG],
                    [tail + 2, "R", REG_IRQ_STATUS, [0, IRQ_WATCHDOG]],
                    [tail + 2, "IRQ", 0, 0],
                    [tail + 2, "W", REG_IRQ_MASK, 0]]
    physics.write_stim(Path(case_dir) / "stim.json", stim)
    write_upsets(case_dir, actions, upsets, extra=dict(unusable=unusable, stops=stops))


def make_coef_fetch(case_dir, seed, registers, label):
    rng, layout, stim, first = base_case(seed)
    pulses = campaign_events(rng, first, len(FETCH_UPSETS) + 1)
    report = finish(case_dir, rng, layout, stim, pulses)
    stim = json.loads((Path(case_dir) / "stim.json").read_text())
    entries = [e for e in event_entries(report) if e["exact"]]
    if len(entries) < len(FETCH_UPSETS):
        raise ValueError("too few exactly predictable events for the fetch upsets")
    index = register_index(registers)
    pick = np.random.default_rng(zlib.crc32(f"{label} fetch {seed}".encode()))
    actions, upsets, unusable = [], [], []
    for number, ((name, target, element, bit), entry) in enumerate(zip(FETCH_UPSETS, entries)):
        channel = int(pick.integers(lm.NUM_CH))
        upset = dict(index=number, label=f"{name} bit {bit}", target=target, element=element,
                     bit=bit, seq=entry["seq"], T=entry["T"], segment=entry["segment"],
                     channel=channel, survives=target in FETCH_SURVIVORS)
        upsets.append(upset)
        reason = checked_target(index, target, 0 if element in (PASS_ELEMENT, READ_ELEMENT)
                                else element, bit)
        if reason:
            unusable.append(f"{upset['label']}: {reason}")
            upset["skipped"] = reason
            continue
        actions.append(action(ACT_FLIP_YBIN, number, entry["T"], channel, 1, FETCH_BIN,
                              element, bit, f"{TOP}.{target}"))
    mark_inexact(case_dir, {u["seq"] + d for u in upsets for d in (-1, 0, 1)})
    stim["apb"] += [[tail_period(stim), "RX", REG_CNT_RETRY, 0],
                    [tail_period(stim), "RX", REG_CNT_CHECK_FAIL, 0],
                    [tail_period(stim), "RX", REG_CNT_WATCHDOG, 0]]
    physics.write_stim(Path(case_dir) / "stim.json", stim)
    write_upsets(case_dir, actions, upsets, extra=dict(unusable=unusable))


# FLUSH WINDOW
# A chain of forced strays starts a random delay after the issue of a random channel's first
# pass of its event, so its expiry meets the passes in flight at a random phase. Step k of a
# chain reaches the scheduler k cycles after the first stray, which is the expiry. Steps 1 and
# 17 and one step between them fall where the scheduler must ignore them. Every third chain
# also has step 18, the first cycle after that span, which must expire again, and step 19,
# which lies in the span of that second expiry.
STRAY_SPAN = 4000           # cycles after the issue in which a chain starts
STRAY_AGAIN_EVERY = 3
STRAY_LAG_MAX = 8           # cycles from a stray to the watchdog pulse of its expiry


def make_flush_window(case_dir, seed, events, label):
    rng, layout, stim, first = base_case(seed, holdoff=12)
    pulses = [(onset, physics.event_amplitudes(rng, 400, 4000))
              for onset in physics.poisson_onsets(rng, first, events, 500.0)]
    report = finish(case_dir, rng, layout, stim, pulses)
    stim = json.loads((Path(case_dir) / "stim.json").read_text())
    entries = [e for e in event_entries(report) if e["exact"]]
    if len(entries) < STRAY_AGAIN_EVERY:
        raise ValueError(f"{len(entries)} exactly predictable events, too few for the strays")

    pick = np.random.default_rng(zlib.crc32(f"{label} strays {seed}".encode()))
    actions, chains = [], []
    for index, entry in enumerate(entries):
        steps = [0, 1, int(pick.integers(2, QUIET_END)), QUIET_END]
        if index % STRAY_AGAIN_EVERY == STRAY_AGAIN_EVERY - 1:
            steps += [QUIET_END + 1, QUIET_END + 2]
        channel = int(pick.integers(lm.NUM_CH))
        delay = int(pick.integers(STRAY_SPAN))
        actions.append(action(ACT_STRAY, index, entry["T"], channel, 1, delay, 0,
                              sum(1 << step for step in steps)))
        chains.append(dict(index=index, label=f"strays#{index}", seq=entry["seq"],
                           T=entry["T"], channel=channel, delay=delay, steps=steps))

    # every record is compared with the model told how each pass ended
    mark_inexact(case_dir, {e["seq"] for e in event_entries(report)})
    tail = tail_period(stim)
    stim["apb"] += [[tail, "RX", REG_CNT_WATCHDOG, 0],
                    [tail, "RX", REG_CNT_RETRY, 0],
                    [tail, "RX", REG_CNT_CHECK_FAIL, 0],
                    [tail, "R", REG_IRQ_STATUS, [IRQ_WATCHDOG, IRQ_WATCHDOG]]]
    physics.write_stim(Path(case_dir) / "stim.json", stim)
    write_upsets(case_dir, actions, chains, extra=dict(exact=[e["seq"] for e in entries]))


# SIMULATION LOGS
def read_passes(case_dir):
    """Per (T, channel): attempts in issue order with their results."""
    path = Path(case_dir) / "passes.txt"
    passes = defaultdict(list)
    current = {}
    if not path.exists():
        return None
    for line in path.read_text().splitlines():
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "P":
            cycle, pass_id, channel, t, attempt = map(int, parts[1:6])
            entry = dict(issue=cycle, attempt=attempt, result=None, stat=None)
            passes[(t, channel)].append(entry)
            current[pass_id] = entry
        elif parts[0] == "R" and int(parts[2]) in current:
            cycle, pass_id, amp, chi2, peak, fail, no_coef = map(int, parts[1:8])
            current[pass_id]["result"] = dict(cycle=cycle, amp=amp, chi2=chi2, peak=peak,
                                              check_fail=fail, no_coef=no_coef)
        elif parts[0] == "S" and int(parts[2]) in current:
            cycle, pass_id, baseline, sat, uncorr, fail = map(int, parts[1:7])
            current[pass_id]["stat"] = dict(cycle=cycle, baseline=baseline, check_fail=fail)
    return passes


# After an expiry in cycle e the ring's pass readers, the transform and the filter are flushed
# in cycles e + 2 to e + 17, and the scheduler offers no pass and ignores stats and results in
# cycles e + 1 to e + 17.
FLUSH_CYCLES = 16
FLUSH_START = 2
QUIET_END = FLUSH_START + FLUSH_CYCLES - 1
WD_CYCLES = 8192
EXPIRY_REACH = 4            # cycles from an order break or a failed re-run to its expiry pulse
BASELINE_BITS = 14


def pass_timeline(case_dir):
    """Every pass the ring took, in take order, judged by the watchdog's rules. A stat or
    result counts from the cycle after it is logged, because the scheduler registers it, and
    an expiry logged by its pulse in cycle w happened in cycle w - 1. An offer counts in the
    cycle it is logged. Returns the attempts per (T, channel), the expiries, the stats or
    results that broke the order and the offers made while the scheduler had to stay quiet."""
    path = Path(case_dir) / "passes.txt"
    if not path.exists():
        return None
    events = []
    for number, line in enumerate(path.read_text().splitlines()):
        parts = line.split()
        if not parts:
            continue
        values = [int(v) for v in parts[1:]]
        if parts[0] == "P":
            events.append((values[0], 0, number, "P", values))
        elif parts[0] in ("S", "R"):
            events.append((values[0] + 1, 0, number, parts[0], values))
        elif parts[0] == "W":
            events.append((values[0] - 1, 1, number, "W", values))
        elif parts[0] == "O":
            events.append((values[0], 2, number, "O", values))
    events.sort()

    attempts = defaultdict(list)
    flight, expiries, strays, offers = [], [], [], []
    expiry_cycle = flush_end = -1
    last_progress = 0
    for cycle, _, _, kind, values in events:
        if kind == "O":
            if expiry_cycle < cycle <= flush_end:
                offers.append(dict(cycle=cycle, expiry=expiry_cycle))
            continue
        if kind == "P":
            _, pass_id, channel, t, attempt = values
            entry = dict(issue=values[0], id=pass_id, channel=channel, t=t, attempt=attempt,
                         stat=None, result=None, end="open", expiry=None)
            attempts[(t, channel)].append(entry)
            flight.append(entry)
            last_progress = cycle
        elif kind == "W":
            expiry = dict(cycle=cycle, pulse=values[0], cut=[e for e in flight],
                          quiet=cycle - last_progress, cause=None)
            for entry in flight:
                entry.update(end="cut", expiry=cycle)
            flight = []
            expiries.append(expiry)
            expiry_cycle = cycle
            flush_end = cycle + QUIET_END
            last_progress = flush_end
        elif cycle <= flush_end:
            continue
        elif kind == "S":
            _, pass_id, baseline, sat, uncorr, fail = values
            waiting = [e for e in flight if e["stat"] is None]
            if not waiting or waiting[0]["id"] != pass_id:
                strays.append(dict(cycle=cycle, kind="stat", id=pass_id))
                continue
            waiting[0]["stat"] = dict(cycle=cycle, baseline=lm.signed(baseline & 0x3FFF,
                                                                      BASELINE_BITS),
                                      sat=sat, uncorr=uncorr, check_fail=fail)
            last_progress = cycle
        else:
            _, pass_id, amp, chi2, peak, fail, no_coef = values
            waiting = [e for e in flight if e["result"] is None]
            if not waiting or waiting[0]["id"] != pass_id or waiting[0]["stat"] is None \
                    or waiting[0]["stat"]["cycle"] >= cycle:
                strays.append(dict(cycle=cycle, kind="result", id=pass_id))
                continue
            entry = waiting[0]
            entry["result"] = dict(cycle=cycle, amp=lm.signed(amp & 0xFFFFFFFF, 32), chi2=chi2,
                                   peak=peak, check_fail=fail, no_coef=no_coef)
            entry["failed"] = bool(fail or entry["stat"]["check_fail"])
            entry["end"] = "result"
            flight.remove(entry)
            last_progress = cycle

    # the cause of every expiry, from what came just before it
    for expiry in expiries:
        cycle = expiry["cycle"]
        broken = [s for s in strays if cycle - EXPIRY_REACH <= s["cycle"] <= cycle]
        second = [e for runs in attempts.values() for e in runs
                  if e["attempt"] >= 2 and e["end"] == "result" and e["failed"]
                  and cycle - EXPIRY_REACH <= e["result"]["cycle"] <= cycle]
        if second:
            expiry["cause"] = "second failure"
            expiry["rerun"] = second[0]
        elif broken:
            expiry["cause"] = f"order ({broken[0]['kind']} of pass id {broken[0]['id']})"
        elif expiry["quiet"] >= WD_CYCLES - EXPIRY_REACH:
            expiry["cause"] = "progress"
    for runs in attempts.values():
        for entry in runs:
            entry.setdefault("failed", False)
    return dict(attempts=attempts, expiries=expiries, strays=strays, offers=offers)


def quiet_offers(timeline):
    """Problems for the offers made in the cycles after an expiry in which none may be."""
    return [f"pass offered in cycle {o['cycle']}, {o['cycle'] - o['expiry']} cycles after the "
            f"expiry in cycle {o['expiry']}, where the scheduler must offer none until "
            f"e + {QUIET_END + 1}" for o in timeline["offers"]]


def run_values(entry):
    """Record fields of a run from its own stat and result."""
    return dict(amp=entry["result"]["amp"], chi2=entry["result"]["chi2"],
                delay=entry["result"]["peak"] - lm.WIN_PRE, baseline=entry["stat"]["baseline"],
                sat=entry["stat"]["sat"], uncorr=entry["stat"]["uncorr"])


def read_log(case_dir):
    path = Path(case_dir) / "upset_log.txt"
    entries = defaultdict(list)
    if path.exists():
        for line in path.read_text().splitlines():
            parts = line.split()
            if parts:
                entries[parts[0]].append(parts[1:])
    return entries


PART_FILES = ("upset_log.txt", "passes.txt", "records.txt", "records_meta.txt",
              "records_cut.txt", "sim.log", "apb_reads.txt", "tb_upsets.txt")


def next_part(case_dir):
    """Keeps the logs of a run and lists the upsets still to come, if the run stopped injecting
    or an upset was missed. A missed upset may have left state behind that spoils the events
    after it, so their upsets run again from reset. Returns True if the campaign must run
    again."""
    case_dir = Path(case_dir)
    log = read_log(case_dir)
    order = [int(v[0]) for v in log["FLIP"]]
    plan = json.loads((case_dir / "upsets.json").read_text())["upsets"]
    outcomes, _ = score_campaign(case_dir, case_dir, [u for u in plan if u["index"] in order],
                                 log, expected_words(case_dir))
    result = {o["index"]: o["result"] for o in outcomes}
    kept, reason = order, "stopped"
    for position, index in enumerate(order):
        if result.get(index) == "missed" and position + 1 < len(order):
            kept, reason = order[:position + 1], "missed"
            break
    lines = (case_dir / "tb_upsets.txt").read_text().splitlines()
    remaining = [line for line in lines if int(line.split()[1]) not in kept]
    if not remaining or not kept:
        return False
    part = case_dir / f"part{len(list(case_dir.glob('part*')))}"
    part.mkdir()
    for name in PART_FILES:
        if (case_dir / name).exists():
            (case_dir / name).rename(part / name)
    (part / "kept.txt").write_text(f"{reason} " + " ".join(map(str, kept)) + "\n")
    (case_dir / "tb_upsets.txt").write_text("".join(line + "\n" for line in remaining))
    return True


def read_records(path):
    out = []
    if Path(path).exists():
        for line in Path(path).read_text().splitlines():
            if line.strip():
                out.append([int(w, 16) for w in line.split()])
    return out


def records_by_seq(words_list):
    out = {}
    for words in words_list:
        if len(words) > 1:
            out[words[1]] = words
    return out


def channel_fields(words, channel):
    base = 5 + 4 * channel
    return dict(amp=lm.signed(words[base], 32), chi2=words[base + 1],
                delay=lm.signed(words[base + 2] >> 16, 16),
                baseline=lm.signed(words[base + 2] & 0xFFFF, 16), flags=words[base + 3] & 0xFF)


def moved(amp, clean):
    return abs(amp - clean) > AMP_MOVE * max(abs(clean), 256)


def clean_results(case_dir, triggers):
    """Clean channel fields of the events at the given T, from the model's pass arithmetic
    alone, for cases whose admissions the model cannot follow. The case loads every channel
    set once and keeps DELAY_WIN at its reset value."""
    stim = json.loads((case_dir / "stim.json").read_text())
    samples, sat = lm.read_adc(case_dir / "adc.hex", stim["periods"])
    segment = lm.build_segments(stim)[0]
    lm.accept_segment(segment, samples, sat, stim["beat_offsets"], {})
    ops = [lm.parse_op(entry) for entry in stim["apb"]]
    lm.schedule_apb(ops, stim["first_beat_cycle"], stim["beat_offsets"][0], [])
    store = lm.StoreState(words=[[0] * lm.CH_SET_WORDS for _ in range(lm.NUM_SETS)])
    lm.apply_apb(ops, [segment], store, "c", [])
    latest = {}
    for target in range(lm.NUM_CH):
        for _, _, state in store.timelines[target].transitions:
            if state is not None and state != lm.UNKNOWN:
                latest[target] = state
    out = {}
    for t in triggers:
        windows = [lm.window_of(segment, t, c) for c in range(lm.NUM_CH)]
        results = lm.run_passes(windows, [store.versions[latest[c]] for c in range(lm.NUM_CH)],
                                0, lm.WIN_LEN - 1)
        for c, result in enumerate(results):
            sat_bit = segment.stored_sat[t - lm.WIN_PRE:t - lm.WIN_PRE + lm.WIN_LEN, c].any()
            out[(t, c)] = dict(amp=result["amp"], chi2=result["chi2"], delay=result["delay"],
                               baseline=result["baseline"],
                               flags=lm.FLAG_SATURATED if sat_bit else 0)
    return out


def expected_words(case_dir):
    out = {}
    for line in (Path(case_dir) / "expected.txt").read_text().splitlines():
        words = [int(w, 16) for w in line.rstrip(" ?").split()]
        if len(words) > 1:
            out[words[1]] = words
    return out


# SCORING OF TOLD UPSETS
def told_model(case_dir, failures, expiries):
    """Runs the model again, told of the failed runs of each channel and how its re-run
    ended, and that the classifier bound of the listed events expired. Returns its records by
    SEQ with their exactness."""
    folder = Path(case_dir) / "model_told"
    folder.mkdir(exist_ok=True)
    stim = json.loads((Path(case_dir) / "stim.json").read_text())
    stim["check_failures"] = failures
    stim["class_bound_expiries"] = [dict(segment=0, seq=seq) for seq in sorted(expiries)]
    shutil.copy(Path(case_dir) / "adc.hex", folder / "adc.hex")
    physics.write_stim(folder / "stim.json", stim)
    lm.model_case(folder)
    out = {}
    for line in (folder / "expected.txt").read_text().splitlines():
        words = [int(w, 16) for w in line.rstrip(" ?").split()]
        if len(words) > 1:
            out[words[1]] = (words, not line.endswith("?"))
    return out


def record_differences(label, want, have):
    if len(want) != len(have):
        return [f"{label}: {len(have)} words, expected {len(want)}"]
    out = []
    if want[0] != have[0]:
        out.append(f"{label} word 0: expected 0x{want[0]:08x}, seen 0x{have[0]:08x}")
    for channel in range(lm.NUM_CH):
        a, b = channel_fields(want, channel), channel_fields(have, channel)
        for field in ("amp", "chi2", "delay", "baseline", "flags"):
            if a[field] != b[field]:
                out.append(f"{label} channel {channel} {field}: expected {a[field]}, "
                           f"seen {b[field]}")
    if not out and want != have:
        out.append(f"{label}: records differ outside the channel fields")
    return out


def channel_failures(timeline, events, model_values):
    """The failures every channel must show, from how its runs ended: a first run that failed
    a check or was cut by an expiry is re-run, and a re-run that fails or is cut makes the
    channel check failed. A re-run that failed a check of its own keeps its values, which come
    from the model where the failure was forced on a clean run and from the run itself where an
    upset may have spoiled it."""
    failures, problems = [], []
    for seq, words in sorted(events.items()):
        for channel in range(lm.NUM_CH):
            runs = timeline["attempts"].get((words[4], channel), [])
            label = f"SEQ {seq} channel {channel}"
            if not runs or (runs[0]["end"] == "result" and not runs[0]["failed"]):
                if len(runs) > 1:
                    problems.append(f"{label}: re-run after a clean first run")
                continue
            if runs[0]["end"] == "open" or len(runs) < 2 or runs[1]["end"] == "open":
                problems.append(f"{label}: the first run ended {runs[0]['end']}, and "
                                f"{len(runs) - 1} re-run(s) ended")
                continue
            entry = dict(segment=0, seq=seq, channel=channel, failures=1)
            second = runs[1]
            if second["end"] == "cut":
                entry.update(failures=2, cut=True)
            elif second["failed"]:
                entry["failures"] = 2
                if not model_values:
                    entry["values"] = run_values(second)
            failures.append(entry)
    return failures, problems


def describe_run(entry):
    if entry["end"] == "cut":
        return f"cut by the expiry in cycle {entry['expiry']}"
    if entry["end"] == "open":
        return "never ended"
    return "failed a check" if entry["failed"] else "clean"


def flip_cycles(log):
    return {int(v[0]): int(v[1]) for v in log["FLIP"] if int(v[-1]) >= 0}


def score_told(case_dir, test, plan, log, got, problems, notes, figures):
    """Records are compared with the model told how every pass ended, as the pass log shows,
    and every failure and expiry must have a cause the specification allows: an upset of its
    own or a neighbouring event, or a forced verdict."""
    kind = test["upset_kind"]
    for reason in plan["extra"].get("unusable", []):
        problems.append(f"upset not injected, {reason}")
    timeline = pass_timeline(case_dir)
    if timeline is None:
        problems.append("the testbench wrote no pass log")
        return
    events = {seq: w for seq, w in got.items() if w[0] >> 28 == 1 and len(w) == lm.EVENT_WORDS}
    seq_of = {w[4]: seq for seq, w in events.items()}
    failures, found = channel_failures(timeline, events, model_values=kind == "forced")
    problems += found
    problems += quiet_offers(timeline)

    # causes: upsets in flip order, or forced verdicts
    flipped = flip_cycles(log)
    upsets = [u for u in plan["upsets"] if "skipped" not in u]
    forced = {}
    if kind == "forced":
        for line in (Path(case_dir) / "tb_upsets.txt").read_text().splitlines():
            parts = line.split()
            forced[(int(parts[2]), int(parts[3]), int(parts[4]))] = int(parts[1])
        applied = {int(v[0]) for v in log["VERDICT"]}
    else:
        for upset in upsets:
            if upset["index"] not in flipped:
                problems.append(f"{upset['label']} (SEQ {upset['seq']}): never flipped")
    watched = sorted((u for u in upsets if u.get("kind", "fetch") in ("datapath", "fetch")
                      and u.get("index") in flipped), key=lambda u: flipped[u["index"]])

    def upset_before(cycle):
        earlier = [u for u in watched if flipped[u["index"]] <= cycle]
        return earlier[-1] if earlier else None

    outcome = defaultdict(list)
    stops = defaultdict(int)
    seconds = defaultdict(int)
    second_failures = 0

    # every failed check of a first run
    for (t, channel), runs in sorted(timeline["attempts"].items()):
        first = runs[0]
        if first["end"] != "result" or not first["failed"]:
            continue
        seq = seq_of.get(t)
        label = f"SEQ {seq} channel {channel}"
        if kind == "forced":
            if (t, channel, 1) not in forced:
                problems.append(f"{label}: first run failed a check without a forced verdict")
            continue
        upset = upset_before(first["result"]["cycle"])
        if upset is None or seq is None or abs(seq - upset["seq"]) > 1:
            problems.append(f"{label}: first run failed a check, but no upset pass could have "
                            "been in flight")
            continue
        outcome[upset["index"]].append(f"channel {channel} of SEQ {seq} failed a check")

    # every expiry of the datapath watchdog
    for expiry in timeline["expiries"]:
        cut = ", ".join(f"SEQ {seq_of.get(e['t'])} channel {e['channel']}"
                        + (" (re-run)" if e["attempt"] > 1 else "") for e in expiry["cut"])
        text = f"expiry in cycle {expiry['cycle']} by {expiry['cause']}, cut {cut or 'nothing'}"
        if expiry["cause"] is None:
            problems.append(f"expiry in cycle {expiry['cycle']} without a cause the rules give "
                            f"({expiry['quiet']} cycles after the last progress)")
            continue
        far = [e for e in expiry["cut"] if seq_of.get(e["t"]) is None]
        if expiry["cause"] == "second failure":
            rerun = expiry["rerun"]
            seq = seq_of.get(rerun["t"])
            far += [e for e in expiry["cut"] if abs(seq_of.get(e["t"], seq) - seq) > 1]
            second_failures += 1
            rerun["expiry_text"] = text
        else:
            upset = upset_before(expiry["cycle"]) if kind != "forced" else None
            if upset is None:
                problems.append(f"{text}, with no upset before it")
                continue
            far += [e for e in expiry["cut"] if abs(seq_of.get(e["t"], upset["seq"])
                                                    - upset["seq"]) > 1]
            stops[upset["index"]] += 1
            outcome[upset["index"]].append(f"stopped the datapath, {text}")
        for entry in far:
            problems.append(f"the expiry in cycle {expiry['cycle']} cut the pass of T "
                            f"{entry['t']} channel {entry['channel']}, which no upset or "
                            "forced failure could have held in flight")

    # every re-run that failed a check of its own
    for (t, channel), runs in sorted(timeline["attempts"].items()):
        seq = seq_of.get(t)
        label = f"SEQ {seq} channel {channel}"
        for rerun in runs[1:]:
            if rerun["end"] != "result" or not rerun["failed"]:
                continue
            after = rerun.get("expiry_text", "no expiry followed")
            if kind == "forced":
                if (t, channel, rerun["attempt"]) not in forced:
                    problems.append(f"{label}: re-run failed a check without a forced verdict")
                notes.append(f"{label} failed twice, {after}")
                continue
            upset = upset_before(rerun["result"]["cycle"])
            if upset is None or not upset.get("survives") or seq is None \
                    or abs(seq - upset["seq"]) > 1:
                problems.append(f"{label}: re-run failed a check, but no upset of state that "
                                "outlives a pass came before it")
                continue
            seconds[upset["index"]] += 1
            outcome[upset["index"]].append(f"the re-run of channel {channel} failed too, "
                                           f"{after}")

    # what each upset did
    for upset in upsets:
        label = f"{upset['label']} (SEQ {upset['seq']})"
        if upset.get("kind") == "class":
            bound_seen = bool(events.get(upset["seq"], [0])[0] >> 16 & lm.EVENT_FLAG_CLASS_BOUND)
            notes.append(f"{label}: classifier bound "
                         + ("expired" if bound_seen else "did not expire"))
            continue
        if upset.get("kind") == "copy":
            notes.append(f"{label}: one voted copy flipped")
            continue
        if kind == "forced":
            continue
        seen = outcome.get(upset["index"], [])
        if not seen:
            problems.append(f"{label}: neither a failed check nor an expiry followed it")
            continue
        if stops[upset["index"]] + seconds[upset["index"]] > 1:
            problems.append(f"{label}: {stops[upset['index']] + seconds[upset['index']]} "
                            "expiries, the flush of the first must clear the upset")
        notes.append(f"{label}: " + "; ".join(seen))
    if kind == "forced":
        for (t, channel, attempt), index in sorted(forced.items()):
            if index not in applied:
                runs = timeline["attempts"].get((t, channel), [])
                ended = describe_run(runs[attempt - 1]) if len(runs) >= attempt else "not run"
                problems.append(f"forced verdict on T {t} channel {channel} run {attempt} not "
                                f"applied, the run {ended}")
    figures["upsets_shown"] = sum(1 for u in upsets if outcome.get(u.get("index")))

    # records against the model told of every failure and of the classifier bound
    bound = {seq for seq, w in events.items() if (w[0] >> 16) & lm.EVENT_FLAG_CLASS_BOUND}
    planned = {u["seq"] for u in upsets if u.get("kind") == "class"}
    for seq in sorted(bound - planned):
        problems.append(f"SEQ {seq}: classifier bound expired without an upset")
    told = told_model(case_dir, failures, planned)
    compared, differing, shown = 0, [], []
    for seq, (want, exact) in sorted(told.items()):
        if seq not in got:
            problems.append(f"SEQ {seq}: no record")
            continue
        if not exact:
            notes.append(f"SEQ {seq}: the told model cannot predict it exactly")
            continue
        found = record_differences(f"SEQ {seq}", want, got[seq])
        compared += 1
        if found:
            differing.append(seq)
            shown += found[:6] + ([f"SEQ {seq}: {len(found) - 6} more differences"]
                                  if len(found) > 6 else [])
    retried = len(failures)
    checked = sum(1 for f in failures if f["failures"] == 2)
    cut = sum(1 for f in failures if f.get("cut"))
    notes.append(f"{retried} retried channels, {checked} check failed ({cut} of them cut by an "
                 f"expiry), {compared} records compared with the model told of them")
    if differing:
        problems.append(f"{len(differing)} record(s) differ from the told model, SEQ "
                        + " ".join(map(str, differing)))
        problems += shown[:40]

    # counters
    reads = defaultdict(list)
    for line in (Path(case_dir) / "apb_reads.txt").read_text().splitlines():
        parts = line.split()
        reads[int(parts[2], 16)].append(int(parts[3], 16))
    if reads[REG_CNT_RETRY] != [retried]:
        problems.append(f"CNT_RETRY read {reads[REG_CNT_RETRY]}, the records carry "
                        f"{retried} retried channels")
    if reads[REG_CNT_CHECK_FAIL] != [retried + checked]:
        problems.append(f"CNT_CHECK_FAIL read {reads[REG_CNT_CHECK_FAIL]}, expected "
                        f"{retried + checked} failed results")
    own_failures = checked - cut
    expected = sum(1 for count in stops.values() if count) + own_failures + len(planned & bound)
    if own_failures != second_failures:
        problems.append(f"{own_failures} re-runs failed a check of their own, but "
                        f"{second_failures} expiries followed one")
    figures["expiries"] = len(timeline["expiries"])
    notes.append(f"expiries: {sum(1 for c in stops.values() if c)} upset(s) stopped the "
                 f"datapath, {own_failures} re-run(s) failed, {len(planned & bound)} "
                 f"classifier bound(s) expired, {len(timeline['expiries'])} flushes logged")
    if len(timeline["expiries"]) != expected - len(planned & bound):
        problems.append(f"{len(timeline['expiries'])} flushes logged, the records and upsets "
                        f"give {expected - len(planned & bound)}")
    if reads[REG_CNT_WATCHDOG] != [expected]:
        problems.append(f"CNT_WATCHDOG read {reads[REG_CNT_WATCHDOG]}, the records and upsets "
                        f"give {expected}")


def score_flush_window(case_dir, plan, log, got, problems, notes, figures):
    """Every chain must give exactly the expiries its steps call for, at the same lag after
    their strays, and no other expiry may happen. Every record must equal the model told how
    each pass ended, and the counters must agree with the pass log."""
    timeline = pass_timeline(case_dir)
    if timeline is None:
        problems.append("the testbench wrote no pass log")
        return
    forced = defaultdict(dict)
    for values in log["STRAY"]:
        forced[int(values[0])][int(values[2])] = int(values[1])
    pulses = sorted(e["pulse"] for e in timeline["expiries"])
    cuts = {e["pulse"]: len(e["cut"]) for e in timeline["expiries"]}

    # expiries of every chain
    explained, lags = set(), Counter()
    ignored = again = meeting = 0
    for chain in plan["upsets"]:
        label = f"{chain['label']} (SEQ {chain['seq']} channel {chain['channel']} " \
                f"+{chain['delay']} cycles)"
        steps = forced.get(chain["index"], {})
        if sorted(steps) != sorted(chain["steps"]):
            problems.append(f"{label}: strays forced at steps {sorted(steps)}, planned "
                            f"{chain['steps']}")
            continue
        start = steps[0]
        first = [p for p in pulses if start <= p <= start + STRAY_LAG_MAX]
        if not first:
            problems.append(f"{label}: the stray of cycle {start} was not an expiry")
            continue
        lag = first[0] - start
        lags[lag] += 1
        expiry = first[0] - 1
        meeting += cuts[first[0]] > 0
        want = {first[0]}
        if QUIET_END + 1 in chain["steps"]:
            want.add(first[0] + QUIET_END + 1)
            again += 1
        span = [p for p in pulses if start <= p <= start + max(chain["steps"]) + STRAY_LAG_MAX]
        explained.update(span)
        for pulse in span:
            if pulse not in want:
                problems.append(f"{label}: expiry pulse in cycle {pulse}, from the stray seen "
                                f"in cycle e + {pulse - first[0]} after the expiry in cycle "
                                f"e = {expiry}, which the scheduler must ignore")
        for pulse in sorted(want - set(span)):
            problems.append(f"{label}: the stray seen in cycle e + {pulse - first[0]} after "
                            f"the expiry in cycle e = {expiry} was not an expiry")
        ignored += sum(1 for step in chain["steps"] if step
                       and (step <= QUIET_END or step > QUIET_END + 1))
    if len(lags) > 1:
        problems.append("expiry pulses follow their strays after different lags: "
                        + ", ".join(f"{n} after {lag} cycles" for lag, n in sorted(lags.items())))
    for pulse in pulses:
        if pulse not in explained:
            problems.append(f"expiry pulse in cycle {pulse} that no stray explains")
    problems += quiet_offers(timeline)
    notes.append(f"{len(plan['upsets'])} chains, {len(pulses)} expiries ({again} in the first "
                 f"cycle after a quiet span), {ignored} strays ignored, {meeting} first "
                 "expiries met passes in flight")
    if not meeting:
        problems.append("no chain met a pass in flight, so no flush cut one")

    # clean data fails no check
    for (t, channel), runs in sorted(timeline["attempts"].items()):
        for run in runs:
            if run["end"] == "result" and run["failed"]:
                problems.append(f"T {t} channel {channel}: run {run['attempt']} failed a check "
                                "on clean data")

    # records against the model told how every pass ended
    events = {seq: w for seq, w in got.items() if w[0] >> 28 == 1 and len(w) == lm.EVENT_WORDS}
    failures, found = channel_failures(timeline, events, model_values=True)
    problems += found
    told = told_model(case_dir, failures, set())
    exact = set(plan["extra"]["exact"])
    compared, differing, shown = 0, [], []
    for seq, (want, sure) in sorted(told.items()):
        if seq not in got:
            continue
        if not sure:
            if seq in exact:
                problems.append(f"SEQ {seq}: the told model cannot predict it exactly")
            continue
        found = record_differences(f"SEQ {seq}", want, got[seq])
        compared += 1
        if found:
            differing.append(seq)
            shown += found[:6]
    if differing:
        problems.append(f"{len(differing)} record(s) differ from the told model, SEQ "
                        + " ".join(map(str, differing)))
        problems += shown[:40]
    retried = len(failures)
    checked = sum(1 for f in failures if f["failures"] == 2)
    notes.append(f"{retried} channels re-run after a cut, {checked} re-runs cut as well, "
                 f"{compared} records compared with the told model")

    # counters
    reads = defaultdict(list)
    for line in (Path(case_dir) / "apb_reads.txt").read_text().splitlines():
        parts = line.split()
        reads[int(parts[2], 16)].append(int(parts[3], 16))
    expected = len(plan["upsets"]) + again
    if reads[REG_CNT_WATCHDOG] != [expected]:
        problems.append(f"CNT_WATCHDOG read {reads[REG_CNT_WATCHDOG]}, the strays give "
                        f"{expected}")
    if reads[REG_CNT_RETRY] != [retried]:
        problems.append(f"CNT_RETRY read {reads[REG_CNT_RETRY]}, the pass log gives {retried}")
    if reads[REG_CNT_CHECK_FAIL] != [retried + checked]:
        problems.append(f"CNT_CHECK_FAIL read {reads[REG_CNT_CHECK_FAIL]}, the pass log gives "
                        f"{retried + checked}")
    figures["expiries"] = len(pulses)
    figures["strays_ignored"] = ignored
    figures["cut_channels"] = retried + checked


# SCORING
def score(case_dir, test, seen):
    """Returns problems, notes and figures of one shard."""
    kind = test["upset_kind"]
    case_dir = Path(case_dir)
    problems, notes, figures = [], [], {}
    if kind == "checks_clean":
        return problems, notes, figures
    plan = json.loads((case_dir / "upsets.json").read_text())
    passes = read_passes(case_dir)
    log = read_log(case_dir)
    if passes is None:
        return [f"{kind}: the testbench wrote no pass log"], notes, figures
    got = records_by_seq(seen)
    clean = expected_words(case_dir)
    if kind == "campaign":
        outcomes = {}
        parts = sorted(case_dir.glob("part*"), key=lambda d: int(d.name[4:])) + [case_dir]
        lost = extra = expiries = 0
        for part in parts:
            part_log = read_log(part)
            order = [int(v[0]) for v in part_log["FLIP"]]
            reason = "last" if part == case_dir else "stopped"
            if (part / "kept.txt").exists():
                reason, *kept = (part / "kept.txt").read_text().split()
                order = [int(i) for i in kept]
            scored, found = score_campaign(case_dir, part,
                                           [u for u in plan["upsets"] if u["index"] in order],
                                           part_log, clean)
            for outcome in scored:
                outcomes[outcome["index"]] = outcome
            problems += [f"run {part.name}: {p}" for p in found["problems"]]
            lost += found["lost"]
            extra += found["extra"]
            expiries += found["expiries"]
            if reason == "stopped":
                problems.append(f"run {part.name} stopped injecting after {len(order)} upsets")
        figures["upset"] = [outcomes.get(u["index"], dict(u, result="not injected", detail=""))
                            for u in plan["upsets"]]
        figures["expiries"] = expiries
        figures["records_lost"] = lost
        figures["records_extra"] = extra
        missing = [o["label"] for o in figures["upset"] if o["result"] == "not injected"]
        if missing:
            problems.append(f"{len(missing)} upset(s) never injected, first {missing[0]}")
        notes.append(f"{len(parts)} run(s)")
        extra_plan = plan["extra"]
        if "flops" in extra_plan and (case_dir.name.endswith("_000")
                                      or case_dir.name == test["name"]):
            notes.append(f"targets: {extra_plan['flops']} registers of "
                         f"{extra_plan['flop_bits']} bits and {extra_plan['rams']} RAM arrays of "
                         f"{extra_plan['ram_bits']} bits")
        check_retry_count(case_dir, got, problems)
    elif kind in ("wd_stops", "coef_fetch", "forced"):
        score_told(case_dir, test, plan, log, got, problems, notes, figures)
    elif kind == "flush_window":
        score_flush_window(case_dir, plan, log, got, problems, notes, figures)
    elif kind == "dr7":
        score_dr7(plan["upsets"], passes, log, problems, notes, clean)
    elif kind == "dr11":
        score_dr11(case_dir, passes, log, got, clean, problems, notes)
    elif kind in ("store", "store_read"):
        score_store(plan["extra"], log, case_dir, problems, notes)
    elif kind == "tmr":
        flipped = {int(v[0]) for v in log["FLIP"] if int(v[-1]) >= 0}
        for upset in plan["upsets"]:
            if upset["index"] not in flipped:
                problems.append(f"voted copy {upset['name'][len(TOP) + 1:]} bit {upset['bit']} "
                                "was never flipped")
        notes.append(f"{len(flipped)} voted copies flipped: " + ", ".join(
            sorted(u["name"][len(TOP) + 1:] for u in plan["upsets"])))
    return problems, notes, figures


def sequence_faults(seen, expected):
    """SEQs of the expected records that never arrived, and the arrivals that repeat a SEQ,
    were not expected or came out of order."""
    lost = sorted(set(expected) - {w[1] for w in seen if len(w) > 1})
    faults, last, arrived = [], None, set()
    for words in seen:
        if len(words) < 2:
            continue
        seq = words[1]
        if seq in arrived:
            faults.append((seq, "repeated"))
        elif seq not in expected:
            faults.append((seq, "not expected"))
        elif last is not None and seq != last + 1 and seq not in lost:
            faults.append((seq, f"after SEQ {last}"))
        arrived.add(seq)
        last = seq
    return lost, faults


def channel_end(runs):
    """How the passes of one channel ended, from the pass log."""
    if not runs or runs[0]["end"] == "open":
        return "open"
    first = runs[0]
    if first["end"] == "result" and not first["failed"]:
        return "clean" if len(runs) == 1 else "re-run after a clean run"
    if len(runs) < 2 or runs[1]["end"] == "open":
        return "no re-run"
    if runs[1]["end"] == "cut" or runs[1]["failed"]:
        return "check failed"
    return "re-run after a check" if first["end"] == "result" else "re-run after an expiry"


def score_campaign(case_dir, run_dir, upsets, log, clean):
    """Scores the upsets of one run. Every pass that failed a check or was cut by an expiry is
    charged to the last upset flipped before it ended, and the upset's own event is checked
    for moved amplitudes. Records are compared with the model told how every pass ended."""
    found = dict(problems=[], lost=0, extra=0, expiries=0)
    flipped = flip_cycles(log)
    order = sorted((u for u in upsets if u["index"] in flipped),
                   key=lambda u: flipped[u["index"]])
    outcomes = {u["index"]: dict(u, result="not injected", detail="") for u in upsets}
    timeline = pass_timeline(run_dir)
    seen = read_records(run_dir / "records.txt")
    if timeline is None:
        found["problems"].append("the testbench wrote no pass log")
        timeline = dict(attempts={}, expiries=[], strays=[], offers=[])
    got = records_by_seq(seen)

    # records lost, repeated or out of sequence
    lost, faults = sequence_faults(seen, clean)
    found["lost"], found["extra"] = len(lost), len(faults)
    if lost:
        found["problems"].append(f"{len(lost)} record(s) lost, SEQ "
                                 + " ".join(map(str, lost[:20])))
    for seq, what in faults[:20]:
        found["problems"].append(f"SEQ {seq}: {what}")
    spoiled = set(lost) | {seq for seq, _ in faults}

    # the model told of every failed or cut pass of the run
    events = {seq: w for seq, w in got.items() if w[0] >> 28 == 1 and len(w) >= lm.EVENT_WORDS}
    failures, open_runs = channel_failures(timeline, events, model_values=False)
    found["problems"] += open_runs
    found["problems"] += quiet_offers(timeline)
    told = told_model(case_dir, failures, set())
    seq_of = {w[4]: seq for seq, w in clean.items() if len(w) >= lm.EVENT_WORDS}

    # A part that ended at a miss also flipped the upsets after it, which run again in the next
    # part, so a failure is charged among every flip of the run and counted only if it is kept.
    kept = {u["index"] for u in order}
    every = sorted(flipped, key=flipped.get)

    def owner(cycle):
        earlier = [index for index in every if flipped[index] <= cycle]
        return earlier[-1] if earlier else None

    # failed and cut passes, charged to an upset
    charged = defaultdict(set)
    for (t, channel), runs in timeline["attempts"].items():
        for run in runs:
            if run["end"] == "cut":
                ended = run["expiry"]
            elif run["end"] == "result" and run["failed"]:
                ended = run["result"]["cycle"]
            else:
                continue
            index = owner(ended)
            if index is None:
                found["problems"].append(f"T {t} channel {channel}: run {run['attempt']} "
                                         f"{describe_run(run)} before any upset")
                continue
            charged[index].add((t, channel))
    expiries = defaultdict(list)
    for expiry in timeline["expiries"]:
        index = owner(expiry["cycle"])
        if index is None:
            found["expiries"] += 1
            found["problems"].append(f"expiry in cycle {expiry['cycle']} before any upset")
            continue
        if index in kept:
            found["expiries"] += 1
        expiries[index].append(expiry["cause"] or "no cause the rules give")

    for upset in order:
        outcome = outcomes[upset["index"]]
        channels = set(charged[upset["index"]])
        channels |= {(upset["T"], c) for c in range(lm.NUM_CH)}
        ends, shift, cut, moved_any, changed = {}, 0.0, False, False, False
        missed, escaped, flagged, reruns, differs, small = [], [], [], [], [], False
        for t, channel in sorted(channels):
            seq = seq_of.get(t)
            reference = clean.get(seq)
            if reference is None or len(reference) < lm.EVENT_WORDS:
                continue
            want = channel_fields(reference, channel)
            if want["flags"] & FLAG_NO_PASS:
                continue
            label = f"SEQ {seq} channel {channel}"
            runs = timeline["attempts"].get((t, channel), [])
            end = channel_end(runs)
            ends[label] = end
            record = got.get(seq)
            have = channel_fields(record, channel) if record and \
                len(record) >= lm.EVENT_WORDS else None
            emitted = [r["result"]["amp"] for r in runs if r["end"] == "result"]
            if have is not None:
                emitted.append(have["amp"])
            for amp in emitted:
                shift = max(shift, abs(amp - want["amp"]) / max(abs(want["amp"]), 256))
            moving = any(moved(amp, want["amp"]) for amp in emitted)
            changed |= any(r["end"] == "result" and (r["result"]["amp"], r["result"]["chi2"])
                           != (want["amp"], want["chi2"]) for r in runs)
            cut |= any(r["end"] == "cut" for r in runs)
            moving |= any(r["end"] == "cut" for r in runs)
            moved_any |= moving
            expect = told.get(seq, (None, False))[0]
            if have is None or expect is None or seq in spoiled:
                missed.append(f"{label}: record lost")
                continue
            equal = channel_fields(expect, channel) == have
            if end == "check failed":
                if not equal:
                    differs.append(f"{label}: check-failed values differ from the told model")
                flagged.append(f"{label} check failed" + (
                    " with zero values" if not (have["amp"] or have["chi2"]) else ""))
            elif end.startswith("re-run after a"):
                reruns.append(label)
                if not equal:
                    differs.append(f"{label}: re-run values differ from the told model")
            elif end == "clean":
                if moving:
                    escaped.append(f"{label}: amplitude moved without a retry")
                elif have != want:
                    small = True
            else:
                missed.append(f"{label}: {end}")
        # An escape moved an amplitude past every check while every record arrived as the told
        # model has it, so it costs catch rate and nothing else.
        outcome.update(moved=moved_any, shift=shift, cut=cut, ends=ends,
                       expiries=expiries.get(upset["index"], []),
                       escape=bool(escaped) and not missed and not differs)
        missed = escaped + missed
        if moved_any and (missed or differs):
            outcome.update(result="missed", detail="; ".join(missed + differs))
        elif moved_any and flagged:
            outcome.update(result="flagged", detail="; ".join(flagged))
        elif moved_any:
            outcome["result"] = "caught"
        elif missed or differs:
            outcome.update(result="missed", detail="; ".join(missed + differs))
        elif flagged:
            outcome.update(result="flagged", detail="; ".join(flagged))
        elif reruns:
            outcome["result"] = "caught" if changed else "false alarm"
        elif small:
            outcome["result"] = "small change"
        else:
            outcome["result"] = "harmless"
    return list(outcomes.values()), found


def check_retry_count(case_dir, got, problems):
    """CNT_RETRY of the last run against the retried flags of its records. A re-run that the
    ring took and an overrun then cut short counts without the flag."""
    reads = defaultdict(list)
    for line in (case_dir / "apb_reads.txt").read_text().splitlines():
        parts = line.split()
        reads[int(parts[2], 16)].append(int(parts[3], 16))
    flags = [words[8 + 4 * channel] for words in got.values() if len(words) == lm.EVENT_WORDS
             for channel in range(lm.NUM_CH)]
    flagged = sum(1 for f in flags if f & FLAG_RETRIED)
    cut = sum(1 for f in flags if f & FLAG_OVERRUN)
    count = reads[REG_CNT_RETRY]
    if len(count) != 1 or not flagged <= count[0] <= flagged + cut:
        problems.append(f"CNT_RETRY read {count}, the records carry {flagged} retried channels "
                        f"and {cut} cut by an overrun")
    if reads[REG_CNT_CHECK_FAIL] and reads[REG_CNT_CHECK_FAIL][0] < flagged:
        problems.append(f"CNT_CHECK_FAIL {reads[REG_CNT_CHECK_FAIL][0]} is below the "
                        f"{flagged} re-runs")


def upset_text(outcome):
    element = f"[{outcome['element']}]" if outcome["element"] >= 0 else ""
    return (f"{outcome['label']}: {outcome['name'][len(TOP) + 1:]}{element} bit "
            f"{outcome['bit']}, SEQ {outcome['seq']} channel {outcome['channel']} "
            f"+{outcome['delay']} cycles, amplitude change {100 * outcome.get('shift', 0):.3f} %")


def summarize(shards, problems, notes):
    """Campaign figures over every shard against the catch target. A shortfall of the catch
    rate and its escapes are problems of kind catch-rate, given as (kind, text), which a
    known-issues entry of that kind can waive. Every other problem is a plain text."""
    outcomes = [o for shard in shards for o in shard["figures"].get("upset", [])]
    if not outcomes:
        problems.append("no upset was scored")
        return
    counts = Counter(o["result"] for o in outcomes)
    moving = [o for o in outcomes if o.get("moved")]
    caught = [o for o in moving if o["result"] == "caught"]
    flagged = [o for o in moving if o["result"] == "flagged"]
    missed = [o for o in outcomes if o["result"] == "missed"]
    by_expiry = sum(1 for o in caught if o.get("cut"))
    expiries = sum(shard["figures"].get("expiries", 0) for shard in shards)
    lost = sum(shard["figures"].get("records_lost", 0) for shard in shards)
    extra = sum(shard["figures"].get("records_extra", 0) for shard in shards)
    notes.append(f"{len(outcomes)} upsets: "
                 + ", ".join(f"{counts[k]} {k}" for k in sorted(counts)))
    groups = defaultdict(Counter)
    for o in outcomes:
        groups[o["group"] + (" (RAM)" if o.get("ram") else "")][o["result"]] += 1
    for group in sorted(groups):
        notes.append(f"  {group}: " + ", ".join(f"{groups[group][k]} {k}"
                                                 for k in sorted(groups[group])))
    for o in [o for o in outcomes if o["result"] == "false alarm"][:30]:
        notes.append(f"false alarm {upset_text(o)}")
    for o in flagged:
        notes.append(f"flagged {upset_text(o)}, {o['detail']}")
    for o in missed:
        notes.append(f"miss {upset_text(o)}, {o['detail']}")
    notes.append(f"upsets drawn {len(outcomes)}, amplitude-moving {len(moving)}, caught and "
                 f"re-run {len(caught)} ({by_expiry} of them cut by an expiry), flagged only "
                 f"{len(flagged)}, missed {len(missed)}")
    notes.append(f"datapath expiries {expiries}, records lost {lost}, records repeated or out "
                 f"of sequence {extra}")
    if lost or extra:
        problems.append(f"{lost} record(s) lost and {extra} repeated or out of sequence")
    if not moving:
        problems.append("no upset moved an amplitude by more than 0.1 %, so the catch rate "
                        "is not measured")
        return
    rate = len(caught) / len(moving)
    notes.append(f"{len(caught)} of {len(moving)} amplitude-moving upsets caught and re-run "
                 f"({100 * rate:.2f} %, target {100 * CATCH_TARGET:.0f} %), "
                 f"{counts['false alarm']} retries where the result did not change")
    if rate < CATCH_TARGET:
        problems.append((CATCH_KIND, f"catch rate {100 * rate:.2f} % below "
                                     f"{100 * CATCH_TARGET:.0f} %"))
    escapes = [o for o in missed if o.get("escape")]
    if escapes:
        problems.append((CATCH_KIND, f"{len(escapes)} upset(s) moved an amplitude past every "
                                     "check"))
    others = [o for o in missed if not o.get("escape")]
    if others:
        problems.append(f"{len(others)} missed upset(s) lost a record, went without a re-run or "
                        f"differ from the told model, first {others[0]['label']}")


def score_dr7(upsets, passes, log, problems, notes, clean):
    forced = {int(v[0]) for v in log["YBIN"]}
    for index, upset in enumerate(upsets):
        if index not in forced:
            problems.append(f"{upset['label']}: bin {upset['bin']} of channel {upset['channel']} "
                            "was never flipped")
            continue
        attempts = passes.get((upset["T"], upset["channel"]), [])
        first = attempts[0]["result"] if attempts else None
        reference = clean.get(upset["seq"])
        if first is not None and reference is not None:
            want = channel_fields(reference, upset["channel"])["amp"]
            shift = abs(first["amp"] - want) / max(abs(want), 1)
            notes.append(f"{upset['label']}: channel {upset['channel']} bin {upset['bin']} bit "
                         f"{upset['bit']}, first pass {100 * shift:.3f} % off, check "
                         f"{'failed' if first['check_fail'] else 'passed'}")


def score_dr11(case_dir, passes, log, got, clean, problems, notes):
    stim = json.loads((case_dir / "stim.json").read_text())
    grid = stim["first_beat_cycle"]
    offsets = stim["beat_offsets"]
    pending_hits = late_clean = 0
    events = {seq: record for seq, record in got.items()
              if record[0] >> 28 == 1 and len(record) == lm.EVENT_WORDS}
    reference = clean_results(case_dir, sorted({record[4] for record in events.values()}))
    for seq, record in sorted(events.items()):
        t = record[4]
        for channel in range(lm.NUM_CH):
            have = channel_fields(record, channel)
            read_limit = grid + lm.PERIOD_CYCLES * (t + READ_LIMIT_LAG) + min(offsets)
            overwrite = grid + lm.PERIOD_CYCLES * (t + OVERWRITE_LAG) + min(offsets) + 1
            attempts = passes.get((t, channel), [])
            results = [a["result"] for a in attempts if a["result"] is not None]
            final = None
            for result in results:
                final = result
                if not result["check_fail"]:
                    break
            if final is not None and (final["check_fail"] and len(results) < 2):
                final = None
            label = f"SEQ {seq} channel {channel}"
            final_cycle = final["cycle"] if final else None
            if results and results[0]["check_fail"] and results[0]["cycle"] < read_limit and \
                    (final_cycle is None or final_cycle > overwrite + OVERRUN_MARGIN):
                pending_hits += 1
            if final_cycle is None or final_cycle > overwrite + OVERRUN_MARGIN:
                if not have["flags"] & FLAG_OVERRUN:
                    problems.append(f"{label}: no final result before the overwrite at cycle "
                                    f"{overwrite}, flags 0x{have['flags']:02x} without overrun")
                elif have["amp"] or have["chi2"] or have["delay"] or have["baseline"]:
                    problems.append(f"{label}: overrun with nonzero AMP, CHI2, DELAY or BASELINE")
                elif len(attempts) == 1 and results and have["flags"] != FLAG_OVERRUN:
                    problems.append(f"{label}: re-run dropped by the overrun, flags "
                                    f"0x{have['flags']:02x} instead of the overrun flag alone")
            elif final_cycle < read_limit - OVERRUN_MARGIN:
                late_clean += 1
                if have["flags"] & FLAG_OVERRUN:
                    problems.append(f"{label}: final at cycle {final_cycle}, before the "
                                    f"overwrite at {overwrite}, but flagged overrun")
                else:
                    want = reference[(t, channel)]
                    for field in ("amp", "chi2", "delay", "baseline"):
                        if have[field] != want[field]:
                            problems.append(f"{label} {field}: expected {want[field]}, "
                                            f"seen {have[field]}")
                    if results[0]["check_fail"] and not have["flags"] & FLAG_RETRIED:
                        problems.append(f"{label}: first pass failed but no retried flag")
    notes.append(f"{pending_hits} channel(s) had a retry pending at the overwrite, "
                 f"{late_clean} finished before it")
    if pending_hits == 0:
        problems.append("the case never met a pending retry at the overwrite")


def score_store(extra, log, case_dir, problems, notes):
    peeks = defaultdict(list)
    for values in log["PEEK"]:
        peeks[int(values[2])].append(int(values[3], 16))
    for item in extra["words"]:
        seen = peeks.get(item["address"], [])
        label = f"set {item['set']} word {item['word']} bits {item['bits']}"
        if len(seen) < 2:
            problems.append(f"{label}: the RAM word was not read back ({len(seen)} peeks)")
            continue
        flipped = seen[0]
        for bit in item["bits"]:
            flipped ^= 1 << bit
        if item["kind"] == "corrected" and seen[1] != seen[0]:
            problems.append(f"{label}: reads 0x{seen[1]:016x} after the scrub, "
                            f"0x{seen[0]:016x} before the flip")
        if item["kind"] == "uncorrectable" and seen[1] != flipped:
            problems.append(f"{label}: reads 0x{seen[1]:016x}, the flipped word is "
                            f"0x{flipped:016x}")

    # reads in stimulus order: the counter and the drained log before the flips, then after
    reads = defaultdict(list)
    for line in (case_dir / "apb_reads.txt").read_text().splitlines():
        parts = line.split()
        reads[int(parts[2], 16)].append(int(parts[3], 16))
    corrected = [i for i in extra["words"] if i["kind"] == "corrected"]
    counts = reads[REG_CNT_CS_COR]
    status = reads[REG_ERRLOG_STATUS]
    entries = reads[REG_ERRLOG_DATA][8:]
    if len(counts) != 2 or len(status) != 2:
        problems.append("the store counters were not read")
        return
    if counts[1] - counts[0] != len(corrected):
        problems.append(f"CNT_CS_COR grew by {counts[1] - counts[0]}, expected {len(corrected)}")
    if status[0] & 0xF:
        problems.append(f"the error log still held {status[0] & 0xF} entries after draining")
    if status[1] & 0xF != len(corrected) or status[1] >> 16 != status[0] >> 16:
        problems.append(f"ERRLOG_STATUS 0x{status[1]:08x} after the flips, expected "
                        f"{len(corrected)} entries and LOST {status[0] >> 16}")
    logged = sorted(((e >> 16) & 0xF, e & 0x7FF) for e in entries
                    if e >> 31 and (e >> 28) & 3 == 1)
    want = sorted((i["set"], i["word"]) for i in corrected)
    if logged != want:
        problems.append(f"error log holds corrections of {logged}, expected {want}")
    unc = reads[REG_CNT_CS_UNC]
    bad = len(extra["words"]) - len(corrected)
    if not unc or unc[0] < bad:
        problems.append(f"CNT_CS_UNC read {unc}, expected at least {bad}")

    notes.append(f"{len(extra['words'])} store words flipped")


def case_periods(kind, events, seed):
    """Length of a case in periods, for the run plan, without building it."""
    first = 1 + physics.LOAD_START + physics.LOAD_SPACING * lm.NUM_CH + 130
    body = {"campaign": 200 + events * (EVENT_SPACING + 4),
            "checks_clean": 300 + 3 * 2604,
            "forced": 200 + 5 * (EVENT_SPACING + 4),
            "dr7": 200 + events * (EVENT_SPACING + 4),
            "dr11": 200 + events * 180,
            "store": 1 + 3 * STORE_WALK_WAIT + 120,
            "store_read": 1 + 3 * STORE_WALK_WAIT + 120,
            "tmr": 200 + events * (EVENT_SPACING + 4),
            "wd_stops": 200 + events * (1000 + STOP_CLEARANCE),
            "coef_fetch": 200 + (len(FETCH_UPSETS) + 1) * (EVENT_SPACING + 4),
            "flush_window": 200 + events * 1000}[kind]
    return first + body + 4200


# ENTRY
MAKERS = {
    "campaign": lambda a, regs: make_campaign(a.case_dir, a.seed, a.events, regs, a.label),
    "checks_clean": lambda a, regs: make_checks_clean(a.case_dir, a.seed),
    "forced": lambda a, regs: make_forced_checks(a.case_dir, a.seed),
    "dr7": lambda a, regs: make_dr7(a.case_dir, a.seed, a.events),
    "dr11": lambda a, regs: make_dr11(a.case_dir, a.seed, a.events),
    "store": lambda a, regs: make_store_flips(a.case_dir, a.seed, False),
    "store_read": lambda a, regs: make_store_flips(a.case_dir, a.seed, True),
    "wd_stops": lambda a, regs: make_wd_stops(
        a.case_dir, a.seed, a.events, regs,
        read_registers(Path(a.registers).parent / "sequencers.txt"),
        read_registers(Path(a.registers).parent / "tmr_copies.txt"), a.label),
    "coef_fetch": lambda a, regs: make_coef_fetch(a.case_dir, a.seed, regs, a.label),
    "flush_window": lambda a, regs: make_flush_window(a.case_dir, a.seed, a.events, a.label),
    "tmr": lambda a, regs: make_tmr(a.case_dir, a.seed, a.events,
                                    read_registers(Path(a.registers).parent / "tmr_copies.txt"),
                                    a.label, a.variant),
}


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("case_dir")
    parser.add_argument("--kind", required=True, choices=sorted(MAKERS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--events", type=int, default=1)
    parser.add_argument("--registers", default="")
    parser.add_argument("--label", default="upset")
    parser.add_argument("--variant", default="c")
    args = parser.parse_args(argv[1:])
    Path(args.case_dir).mkdir(parents=True, exist_ok=True)
    registers = read_registers(args.registers) if args.registers else []
    if args.kind in ("campaign", "tmr", "wd_stops", "coef_fetch") and not registers:
        print("the campaign needs the register list of an upset build", file=sys.stderr)
        return 2
    MAKERS[args.kind](args, registers)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
