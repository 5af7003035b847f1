#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/model"))
sys.path.insert(0, str(ROOT / "dv/tests"))
import lh_model as lm  # noqa: E402
import physics  # noqa: E402
import raw_case  # noqa: E402
import upset_case as uc  # noqa: E402

REG_IRQ_STATUS = 0x01C
REG_IRQ_MASK = 0x020
REG_CNT_OVERFLOW = 0x204
REG_CNT_CS_COR = 0x218
REG_CNT_CS_UNC = 0x21C
REG_SET_DEGRADED = 0x320
REG_ERRLOG_DATA = 0x340
REG_ERRLOG_STATUS = 0x344

IRQ_RECORD = 1 << 0
IRQ_OVERFLOW = 1 << 1
IRQ_ALL = 0x1F
TAG = 0x7A600000           # data of an RX read, so the case can find it again

# REFUSAL BURST
# Every 12-channel event is charged 280 periods, so arrivals 150 periods apart push B ahead of
# the deadline by 130 periods per event and the thirteenth or so is refused.
BURST_EVENTS = 16
BURST_SPACING = 150
BURST_JITTER = 8
HOLD_MARGIN = 8            # periods after the model's latest hand-over of a held record
HOLD_GAP = 4000            # cycles between the releases of the two held records
SEEN_BEFORE = 40           # cycles before a release at which bit 1 is read

# RESET VALUES OF THE STORE REGISTERS
POWER_ON_RESET = 4         # cycles, as the runner drives it when a case names no reset at 0
RESET_LENGTH = 30
HELD_LEAD = 8              # cycles before rst_ni rises at which the held read begins
LOAD_PERIOD = 2
FIRST_FLIP = 100           # periods, once the load has committed
FLIP_TO_READ = 250         # periods from a flip to the reads, about two idle walks
READ_TO_RESET = 10
RESTART_LAG = 64           # cycles from the end of a reset to the first ADC beat
FLIP_SET = lm.CLASS_SET    # the only set whose flips the model follows
FLIP_WORD = 5
HELD_REGISTERS = (REG_CNT_CS_COR, REG_CNT_CS_COR, REG_ERRLOG_STATUS, REG_ERRLOG_DATA,
                  REG_CNT_CS_UNC, REG_SET_DEGRADED)

# RAW SELECTION
RAW_SPACING = 2400
DIRECTED_SPACING = 600
RAW_SEL_LEAD = 300         # periods, after the previous record has left
INT32_MIN = -(1 << 31)
DIRECTED_FAILURES = {1: [(4, 2)], 2: [(9, 1)], 3: [(4, 2)]}   # event: (channel, failed runs)
OVERRUN_EVENTS = 16
OVERRUN_SPACING = (150, 210)


# HELPERS
def op_cycle(stim, op):
    if len(op) > 4 and op[4] is not None:
        return int(op[4])
    return stim["first_beat_cycle"] + lm.PERIOD_CYCLES * int(op[0]) + stim["beat_offsets"][0] + 1


def period_of(stim, cycle):
    return (cycle - stim["first_beat_cycle"] - stim["beat_offsets"][0] - 1) // lm.PERIOD_CYCLES


def cycle_of(stim, period):
    return stim["first_beat_cycle"] + lm.PERIOD_CYCLES * period + stim["beat_offsets"][0] + 1


def exact(stim, cycle, op, address, data=0):
    return [period_of(stim, cycle), op, address, data, cycle]


def sort_ops(stim):
    """APB ops in the order they start, since the testbench runs them in file order."""
    stim["apb"] = sorted(stim["apb"], key=lambda op: op_cycle(stim, op))


def save(case_dir, stim, extra):
    physics.write_stim(Path(case_dir) / "stim.json", stim)
    report = lm.model_case(case_dir)
    (Path(case_dir) / "register.json").write_text(json.dumps(extra, indent=1) + "\n")
    return report


def apb_reads(case_dir):
    """Op index to (value, cycle of completion)."""
    out = {}
    path = Path(case_dir) / "apb_reads.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            parts = line.split()
            out[int(parts[0])] = (int(parts[3], 16), int(parts[5]))
    return out


def read_index(stim, tag):
    """Index of the RX op whose data slot holds a tag. The case clears the tags afterwards."""
    for index, op in enumerate(stim["apb"]):
        if op[1] == "RX" and op[3] == tag:
            return index
    raise ValueError(f"no read tagged {tag}")


# CASES
def refusal_burst(case_dir, seed):
    """A burst of 12-channel events close enough that some arrivals are refused. Interrupt
    status is cleared and the mask set to bit 1 before the burst."""
    rng, layout, stim, first = uc.base_case(seed, holdoff=12)
    clear = first + 100
    stim["apb"] += [[clear, "W", REG_IRQ_STATUS, IRQ_ALL], [clear, "R", REG_IRQ_STATUS, 0],
                    [clear, "W", REG_IRQ_MASK, IRQ_OVERFLOW],
                    [clear, "R", REG_IRQ_MASK, IRQ_OVERFLOW], [clear + 1, "IRQ", 0, 0]]
    onsets = [first + 200 + BURST_SPACING * k + rng.uniform(0, BURST_JITTER)
              for k in range(BURST_EVENTS)]
    pulses = [(onset, physics.event_amplitudes(rng, 800, 2000)) for onset in onsets]
    report = uc.finish(case_dir, rng, layout, stim, pulses)
    stim = json.loads((Path(case_dir) / "stim.json").read_text())

    records = report["records"]
    overflow = [i for i, r in enumerate(records) if r["type"] == "overflow"]
    if len(overflow) < 2 or overflow[0] == 0:
        raise SystemExit(f"refusal burst: the model gives overflow records at {overflow}, "
                         "expected two or more after the first event record")
    loose = [r["seq"] for r in records[:overflow[1] + 1] if not r["exact"]]
    if loose:
        raise SystemExit(f"refusal burst: records {loose} are not exactly predictable")
    return stim, report, overflow


def make_irq_bit1(case_dir, seed):
    stim, report, overflow = refusal_burst(case_dir, seed)
    records = report["records"]

    # after the first event record and before any overflow record can have left
    early = records[0]["emit"][1] + 2
    late = records[overflow[0] - 1]["emit"][0] - 4
    if early >= late:
        raise SystemExit(f"irq case: no period between the first event record ({early}) and "
                         f"the first overflow record ({late})")
    stim["apb"] += [[early, "R", REG_IRQ_STATUS, [IRQ_RECORD, IRQ_RECORD | IRQ_OVERFLOW]],
                    [early, "IRQ", 0, 0],
                    [early, "W", REG_IRQ_MASK, IRQ_RECORD],
                    [early, "R", REG_IRQ_MASK, IRQ_RECORD], [early + 1, "IRQ", 0, 1],
                    [early + 1, "W", REG_IRQ_MASK, IRQ_OVERFLOW],
                    [early + 1, "R", REG_IRQ_MASK, IRQ_OVERFLOW], [early + 2, "IRQ", 0, 0]]

    # every record has left, bit 1 is set and clears only by its own write
    tail = stim["periods"] - 6
    count = sum(1 for r in records if r["type"] == "overflow")
    stim["apb"] += [[tail, "R", REG_CNT_OVERFLOW, count],
                    [tail, "R", REG_IRQ_STATUS, IRQ_RECORD | IRQ_OVERFLOW],
                    [tail, "IRQ", 0, 1],
                    [tail, "W", REG_IRQ_MASK, 0xC], [tail, "R", REG_IRQ_MASK, 0xC],
                    [tail + 1, "IRQ", 0, 0],
                    [tail + 1, "W", REG_IRQ_MASK, IRQ_OVERFLOW],
                    [tail + 1, "R", REG_IRQ_MASK, IRQ_OVERFLOW], [tail + 2, "IRQ", 0, 1],
                    [tail + 2, "W", REG_IRQ_STATUS, IRQ_RECORD],
                    [tail + 2, "R", REG_IRQ_STATUS, IRQ_OVERFLOW], [tail + 3, "IRQ", 0, 1],
                    [tail + 3, "W", REG_IRQ_STATUS, IRQ_ALL & ~IRQ_OVERFLOW],
                    [tail + 3, "R", REG_IRQ_STATUS, IRQ_OVERFLOW],
                    [tail + 3, "W", REG_IRQ_STATUS, IRQ_OVERFLOW],
                    [tail + 3, "R", REG_IRQ_STATUS, 0], [tail + 4, "IRQ", 0, 0],
                    [tail + 4, "W", REG_IRQ_MASK, 0], [tail + 4, "R", REG_IRQ_MASK, 0]]
    stim["periods"] = max(stim["periods"], tail + 6)
    sort_ops(stim)
    save(case_dir, stim, dict(overflow=count))


def make_irq_meet(case_dir, seed):
    """The last words of the first two overflow records are held by the sink until set cycles,
    so each record is sent in a known cycle. The cycle of an access is the last cycle of its
    access phase, two cycles after its setup, so a clear begun two cycles before a release
    meets that record's cause and one begun a cycle before comes a cycle after it."""
    stim, report, overflow = refusal_burst(case_dir, seed)
    records = report["records"]
    first, second = (records[i] for i in overflow[:2])
    grid = stim["first_beat_cycle"] + stim["beat_offsets"][0]
    release = [grid + lm.PERIOD_CYCLES * (first["emit"][1] + HOLD_MARGIN) + 64]
    release.append(max(grid + lm.PERIOD_CYCLES * (second["emit"][1] + HOLD_MARGIN) + 64,
                       release[0] + HOLD_GAP))
    held_from = grid + lm.PERIOD_CYCLES * records[overflow[0] - 1]["emit"][0]
    stim["sink"] = dict(pattern=f"hold_last:{release[0]}@{release[1]}", seed=seed,
                        window=[held_from, release[1] + 1000])

    # the reads that show the outcome are found again by their tags
    meet, after = release
    stim["apb"] += [exact(stim, meet - SEEN_BEFORE, "R", REG_IRQ_STATUS, [0, IRQ_OVERFLOW]),
                    exact(stim, meet - 2, "W", REG_IRQ_STATUS, IRQ_OVERFLOW),
                    exact(stim, meet + 1, "RX", REG_IRQ_STATUS, TAG + 1),
                    exact(stim, after - SEEN_BEFORE, "R", REG_IRQ_STATUS,
                          [IRQ_OVERFLOW, IRQ_OVERFLOW]),
                    exact(stim, after - 1, "W", REG_IRQ_STATUS, IRQ_OVERFLOW),
                    exact(stim, after + 2, "RX", REG_IRQ_STATUS, TAG + 2)]
    sort_ops(stim)
    reads = [read_index(stim, TAG + 1), read_index(stim, TAG + 2)]
    for index in reads:
        stim["apb"][index][3] = 0
    report = save(case_dir, stim, dict(release=release, reads=reads,
                                       overflow_seqs=[first["seq"], second["seq"]]))
    if not report["counters"]["exact"]:
        for op in stim["apb"]:
            if op[1] == "R" and op[2] in (lm.REG_CNT_EVENTS, lm.REG_CNT_OVERFLOW):
                op[1] = "RX"
        physics.write_stim(Path(case_dir) / "stim.json", stim)
    mine = [r for r in report["records"] if r["seq"] in (first["seq"], second["seq"])]
    if [r["type"] for r in mine] != ["overflow", "overflow"]:
        raise SystemExit("irq meeting case: the held records are no longer overflow records")


def make_reset_store(case_dir, seed):
    """The classifier set is loaded with zeros. In every segment a word of it is flipped so that
    the walk counts and logs it, the register is read while it holds that count, and a read of
    it begun in the following reset is held across the end of reset. That read returns the
    register as it was in the first cycle after the end of reset, before any store read of the
    new walk can have finished."""
    rng = np.random.default_rng(seed)
    layout = physics.channel_layout()
    stim = physics.base_stim(seed, "c", physics.beat_offsets(rng))
    loads, loaded = physics.load_ops(LOAD_PERIOD, FLIP_SET, [0] * lm.CLASS_CRC_WORD)
    stim["apb"] += loads

    held = [dict(register=HELD_REGISTERS[0], start=0, length=POWER_ON_RESET,
                 read=exact(stim, POWER_ON_RESET - 2, "RX", HELD_REGISTERS[0], TAG + 100))]
    flips, segment_start, word = [], 0, FLIP_WORD
    for number, register in enumerate(HELD_REGISTERS[1:], 1):
        flip_period = (FIRST_FLIP if number == 1 else 20) + segment_start
        bits = [3, 17, 40] if register in (REG_CNT_CS_UNC, REG_SET_DEGRADED) else [3]
        flip_cycle = cycle_of(stim, flip_period) + 40
        flips.append([flip_cycle, FLIP_SET, word, bits, 0])
        word += 1

        # the value before the reset must differ from the reset value
        read_period = flip_period + FLIP_TO_READ
        before = [[read_period, "RX", REG_ERRLOG_STATUS, TAG + 200 + number]] \
            if register == REG_ERRLOG_DATA else []
        before.append([read_period, "RX", register, TAG + 300 + number])
        cut = cycle_of(stim, read_period + READ_TO_RESET) + 17
        stim["apb"] += before
        held.append(dict(register=register, start=cut, length=RESET_LENGTH,
                         read=exact(stim, cut + RESET_LENGTH - HELD_LEAD, "RX", register,
                                    TAG + 100 + number)))
        restart = cut + RESET_LENGTH + 2 + RESTART_LAG
        stim["resets"].append([cut, RESET_LENGTH])
        stim["restart_cycles"].append(restart)
        segment_start = period_of(stim, restart) + 1
    stim["apb"] += [h["read"] for h in held]
    stim["store_flips"] = flips
    if loaded + 60 > FIRST_FLIP:
        raise SystemExit("reset case: the load ends after the first flip")

    # one file of samples, replayed from its start after every reset
    periods = FIRST_FLIP + FLIP_TO_READ + READ_TO_RESET + 40
    samples, sat = physics.synthesize(rng, periods, layout, [])
    stim["periods"] = periods
    sort_ops(stim)
    tags = dict(held=[], before=[])
    for number, entry in enumerate(held):
        tags["held"].append(dict(index=read_index(stim, TAG + 100 + number),
                                 register=entry["register"],
                                 end=entry["start"] + entry["length"] + 2))
    for number in range(1, len(HELD_REGISTERS)):
        index = read_index(stim, TAG + 300 + number)
        tags["before"].append(dict(index=index, register=HELD_REGISTERS[number]))
        if HELD_REGISTERS[number] == REG_ERRLOG_DATA:
            tags["log_before"] = read_index(stim, TAG + 200 + number)
    for op in stim["apb"]:
        if op[1] == "RX":
            op[3] = 0
    lm.write_adc(Path(case_dir) / "adc.hex", samples, sat)
    save(case_dir, stim, tags)


def make_raw_flags(case_dir, seed):
    """-R with MIN_CH 12 and edges that every channel passes, so a record has raw windows
    exactly when no channel carries a disqualifying flag. Directed events get forced check
    failures, and a burst whose every first pass fails runs events into their deadline."""
    rng, layout, stim, first = uc.base_case(seed, holdoff=12, variant="r")
    settings = []

    def select(period, min_ch, from_t):
        sel = raw_case.raw_sel(min_ch=min_ch)
        stim["apb"] += raw_case.raw_writes(period, sel, INT32_MIN, 0xFFFFFFFF)
        settings.append(dict(from_t=from_t, sel=sel, amp_min=INT32_MIN & 0xFFFFFFFF,
                             chi2_max=0xFFFFFFFF))

    # the first three share one setting, so only the fourth needs a record-free gap before it
    gaps = [0, DIRECTED_SPACING, 2 * DIRECTED_SPACING, 2 * DIRECTED_SPACING + RAW_SPACING]
    onsets = [first + 200 + gap + rng.uniform(0, 8) for gap in gaps]
    select(first - 50, 12, 0)
    select(int(onsets[3]) - RAW_SEL_LEAD, 11, int(onsets[3]) - 100)
    onset = onsets[3] + RAW_SPACING + RAW_SEL_LEAD
    select(int(onset) - RAW_SEL_LEAD, 12, int(onset) - 100)
    burst = []
    for _ in range(OVERRUN_EVENTS):
        onset += rng.uniform(*OVERRUN_SPACING)
        burst.append(onset)
    pulses = [(o, physics.event_amplitudes(rng, 800, 2000)) for o in onsets + burst]
    report = uc.finish(case_dir, rng, layout, stim, pulses)
    stim = json.loads((Path(case_dir) / "stim.json").read_text())

    entries = [e for e in uc.event_entries(report) if e["exact"]]
    directed = [e for e in entries if e["T"] < burst[0] - 200]
    if len(directed) != 4:
        raise SystemExit(f"raw flags case: {len(directed)} exact directed events, expected 4")
    failures, actions, _ = uc.forced_failure_case(case_dir, stim, report, DIRECTED_FAILURES,
                                                  "raw_flags")
    late = [r for r in report["records"] if r["T"] >= burst[0] - 200]
    for entry in late:
        for channel in range(lm.NUM_CH):
            actions.append(uc.action(uc.ACT_VERDICT, len(actions), entry["T"], channel, 1))
    for op in stim["apb"]:
        if op[1] == "R" and op[2] in (lm.REG_CNT_EVENTS, lm.REG_CNT_OVERFLOW):
            op[1] = "RX"
    stim["apb"].append([uc.tail_period(stim), "RX", uc.REG_CNT_WATCHDOG, 0])
    report = save(case_dir, stim, dict(settings=settings, burst_t=int(burst[0]) - 200))

    # A second failure expires the watchdog, which cuts the passes in flight of the event or
    # its neighbours. Those records are compared with the model told of the pass log.
    doubles = {f["seq"] + d for f in failures if f["failures"] == 2 for d in (-1, 0, 1)}
    uc.mark_inexact(case_dir, {r["seq"] for r in late} | doubles)
    uc.write_upsets(case_dir, actions)

    # the directed events must show what they claim, judged on the model's records
    lengths = {}
    for line in (Path(case_dir) / "expected.txt").read_text().splitlines():
        words = line.rstrip(" ?").split()
        lengths[int(words[1], 16)] = len(words)
    got = [lengths[e["seq"]] == lm.RAW_WORDS for e in directed]
    if got != [True, False, True, True]:
        raise SystemExit(f"raw flags case: the model selects {got} for the directed events")


# SCORING
def records_meta(case_dir):
    path = Path(case_dir) / "records_meta.txt"
    if not path.exists():
        return []
    return [tuple(int(v) for v in line.split()) for line in path.read_text().splitlines()
            if line.strip()]


def score_irq_meet(case_dir, seen, problems, notes, figures):
    extra = json.loads((Path(case_dir) / "register.json").read_text())
    meta = records_meta(case_dir)
    reads = apb_reads(case_dir)
    sent = {}
    for index, words in enumerate(seen):
        if len(words) > 1 and words[0] >> 28 == 2 and index < len(meta):
            sent[words[1]] = meta[index][1]
    labels = ("clear in the cycle of the cause", "clear one cycle after the cause")
    expected_bit = (1, 0)
    met = 0
    for seq, release, index, label, bit in zip(extra["overflow_seqs"], extra["release"],
                                               extra["reads"], labels, expected_bit):
        cycle = sent.get(seq)
        offset = 0 if bit else 1
        if cycle != release:
            problems.append(f"{label}: the last word of overflow record SEQ {seq} left in cycle "
                            f"{cycle}, not in cycle {release}, so the test shows nothing")
            continue
        if index not in reads:
            problems.append(f"{label}: the read of IRQ_STATUS did not complete")
            continue
        value, done = reads[index]
        if done != release + offset + 3:
            problems.append(f"{label}: the read after the clear completed in cycle {done}, "
                            f"expected {release + offset + 3}, so the clear did not fall in "
                            f"cycle {release + offset}")
            continue
        met += 1
        notes.append(f"{label}: SEQ {seq} sent in cycle {cycle}, IRQ_STATUS then 0x{value:x}")
        if (value >> 1) & 1 != bit:
            problems.append(f"{label}: IRQ_STATUS bit 1 is {(value >> 1) & 1}, expected {bit}")
    figures["meetings"] = met


def score_reset_store(case_dir, problems, notes, figures):
    extra = json.loads((Path(case_dir) / "register.json").read_text())
    reads = apb_reads(case_dir)
    names = {REG_CNT_CS_COR: "CNT_CS_COR", REG_CNT_CS_UNC: "CNT_CS_UNC",
             REG_ERRLOG_DATA: "ERRLOG_DATA", REG_ERRLOG_STATUS: "ERRLOG_STATUS",
             REG_SET_DEGRADED: "SET_DEGRADED"}
    shown = 0
    for number, entry in enumerate(extra["held"]):
        name = names[entry["register"]]
        label = f"reset {number} {name}"
        if entry["index"] not in reads:
            problems.append(f"{label}: the held read did not complete")
            continue
        value, done = reads[entry["index"]]
        if done != entry["end"] + 1:
            problems.append(f"{label}: the held read completed in cycle {done}, expected "
                            f"{entry['end'] + 1}, the second cycle after the end of reset")
        if value != 0:
            problems.append(f"{label}: 0x{value:08x} in the first cycle after reset, expected 0")
        if number == 0:
            notes.append(f"{label}: 0x{value:08x} after the power-on reset")
            continue
        before = extra["before"][number - 1]
        if before["index"] not in reads:
            problems.append(f"{label}: the read before the reset did not complete")
            continue
        prior = reads[before["index"]][0]
        if entry["register"] == REG_ERRLOG_DATA:
            held = reads.get(extra["log_before"], (0, 0))[0] & 0xF
            if not prior >> 31 or held < 2:
                problems.append(f"{label}: the log held {held} entries before the reset, so an "
                                "empty log after it shows nothing")
                continue
        elif entry["register"] == REG_SET_DEGRADED:
            if not prior & (1 << FLIP_SET):
                problems.append(f"{label}: set {FLIP_SET} was not degraded before the reset")
                continue
        elif (entry["register"] == REG_ERRLOG_STATUS and not prior & 0xF) or prior == 0:
            problems.append(f"{label}: 0x{prior:08x} before the reset, so the reset value "
                            "shows nothing")
            continue
        shown += 1
        notes.append(f"{label}: 0x{prior:08x} before the reset, 0x{value:08x} after it")
    figures["resets_shown"] = shown


def score_raw_flags(case_dir, seen, problems, notes, figures):
    extra = json.loads((Path(case_dir) / "register.json").read_text())
    settings = sorted(extra["settings"], key=lambda s: s["from_t"])
    counts = dict(check_failed=0, overrun=0, selected=0, refused=0)
    for words in seen:
        if len(words) < lm.EVENT_WORDS or words[0] >> 28 != 1:
            continue
        setting = [s for s in settings if s["from_t"] <= words[4]][-1]
        head = words[:lm.EVENT_WORDS - 1]
        want = lm.raw_selected(head, setting["sel"], setting["amp_min"], setting["chi2_max"])
        got = len(words) == lm.RAW_WORDS
        flags = [words[8 + 4 * c] & 0xFF for c in range(lm.NUM_CH)]
        counts["check_failed"] += any(f & lm.FLAG_CHECK_FAIL for f in flags)
        counts["overrun"] += any(f & lm.FLAG_OVERRUN for f in flags)
        counts["selected" if got else "refused"] += 1
        if want != got:
            problems.append(f"SEQ {words[1]}: raw windows {got}, the selection rule gives {want}"
                            f" with MIN_CH {(setting['sel'] >> 8) & 0xF} and channel flags "
                            f"{' '.join(f'{f:02x}' for f in flags)}")
    score_directed_passes(case_dir, extra["burst_t"], seen, problems, notes)
    figures.update(counts)
    notes.append(f"{counts['check_failed']} records with a check-failed channel, "
                 f"{counts['overrun']} with an overrun channel")
    if not counts["check_failed"]:
        problems.append("no record carries a check-failed channel")
    if not counts["overrun"]:
        problems.append("no record carries an overrun channel, so flag 4 was not tested")


def score_directed_passes(case_dir, burst_t, seen, problems, notes):
    """The directed events are compared with the model told how every pass ended, as the pass
    log shows. Every failed check must be a forced verdict, and every expiry the second failure
    of a forced re-run."""
    timeline = uc.pass_timeline(case_dir)
    if timeline is None:
        problems.append("the testbench wrote no pass log")
        return
    events = {w[1]: w for w in seen if len(w) >= lm.EVENT_WORDS and w[0] >> 28 == 1
              and w[4] < burst_t}
    seq_of = {w[4]: seq for seq, w in events.items()}
    forced = set()
    for line in (Path(case_dir) / "tb_upsets.txt").read_text().splitlines():
        parts = line.split()
        forced.add((int(parts[2]), int(parts[3]), int(parts[4])))
    failures, found = uc.channel_failures(timeline, events, model_values=True)
    problems += found
    problems += uc.quiet_offers(timeline)

    # failed checks and expiries of the directed events
    for (t, channel), runs in sorted(timeline["attempts"].items()):
        if t >= burst_t:
            continue
        for run in runs:
            if run["end"] == "result" and run["failed"] and (t, channel, run["attempt"]) \
                    not in forced:
                problems.append(f"SEQ {seq_of.get(t)} channel {channel}: run {run['attempt']} "
                                "failed a check without a forced verdict")
    for expiry in timeline["expiries"]:
        if expiry["cause"] != "second failure":
            problems.append(f"expiry in cycle {expiry['cycle']} by {expiry['cause']}, only a "
                            "second failure may expire the watchdog")
            continue
        rerun = expiry["rerun"]
        seq = seq_of.get(rerun["t"])
        cut = expiry["cut"]
        far = [e for e in cut if seq is None or abs(seq_of.get(e["t"], seq + 2) - seq) > 1]
        for entry in far:
            problems.append(f"the expiry in cycle {expiry['cycle']} cut the pass of T "
                            f"{entry['t']} channel {entry['channel']}, outside SEQ {seq} and its "
                            "neighbours")
        notes.append(f"SEQ {seq} channel {rerun['channel']} failed twice, the expiry in cycle "
                     f"{expiry['cycle']} cut " + (", ".join(
                         f"SEQ {seq_of.get(e['t'])} channel {e['channel']}"
                         + (" (re-run)" if e["attempt"] > 1 else "") for e in cut) or "nothing"))
    doubles = sum(1 for t, channel, attempt in forced if attempt == 2)
    if len(timeline["expiries"]) != doubles:
        problems.append(f"{len(timeline['expiries'])} expiries, the {doubles} forced second "
                        "failures give one each")
    reads = [v for address, v in apb_values(case_dir) if address == uc.REG_CNT_WATCHDOG]
    if reads != [len(timeline["expiries"])]:
        problems.append(f"CNT_WATCHDOG read {reads}, the pass log holds "
                        f"{len(timeline['expiries'])} expiries")

    # records that the case left to the pass log
    marked = set()
    for line in (Path(case_dir) / "expected.txt").read_text().splitlines():
        if line.endswith("?"):
            marked.add(int(line.split()[1], 16))
    told = uc.told_model(case_dir, failures, set())
    compared = 0
    for seq, words in sorted(events.items()):
        if seq not in marked:
            continue
        want, exact = told.get(seq, (None, False))
        if want is None or not exact:
            problems.append(f"SEQ {seq}: the told model cannot predict it exactly")
            continue
        compared += 1
        problems += uc.record_differences(f"SEQ {seq}", want, words)[:12]
    retried = len(failures)
    notes.append(f"{retried} retried channels in the directed events, "
                 f"{sum(1 for f in failures if f.get('cut'))} re-runs cut, {compared} records "
                 "compared with the model told of the pass log")


def apb_values(case_dir):
    out = []
    path = Path(case_dir) / "apb_reads.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            parts = line.split()
            out.append((int(parts[2], 16), int(parts[3], 16)))
    return out


def score(case_dir, test, seen):
    problems, notes, figures = [], [], {}
    kind = test["kind"]
    if kind == "irq_meet":
        score_irq_meet(case_dir, seen, problems, notes, figures)
    elif kind == "reset_store":
        score_reset_store(case_dir, problems, notes, figures)
    elif kind == "raw_flags":
        score_raw_flags(case_dir, seen, problems, notes, figures)
    return problems, notes, figures


def case_periods(kind, events, seed):
    if kind == "reset_store":
        return (FIRST_FLIP + FLIP_TO_READ + READ_TO_RESET) * len(HELD_REGISTERS)
    if kind == "raw_flags":
        return 1500 + 200 + 2 * DIRECTED_SPACING + 2 * RAW_SPACING + RAW_SEL_LEAD \
            + OVERRUN_EVENTS * 210 + 4200
    return 1500 + 200 + BURST_EVENTS * BURST_SPACING + 4200


MAKERS = {
    "irq_bit1": make_irq_bit1,
    "irq_meet": make_irq_meet,
    "reset_store": make_reset_store,
    "raw_flags": make_raw_flags,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case_dir")
    parser.add_argument("--kind", required=True, choices=sorted(MAKERS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--events", type=int, default=1)
    parser.add_argument("--variant", default="c")
    args = parser.parse_args()
    Path(args.case_dir).mkdir(parents=True, exist_ok=True)
    MAKERS[args.kind](args.case_dir, args.seed)


if __name__ == "__main__":
    main()
