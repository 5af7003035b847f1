#!/usr/bin/env python3
import json
import random
import sys
from pathlib import Path

NUM_DESC = 160
NUM_CH = 12
HDR_FIELDS = [("rtype", 4), ("cls", 4), ("flags", 8), ("seq", 32), ("ts", 48), ("t", 32),
              ("fired", 12), ("run_index", 32)]
CH_FIELDS = [("flags", 8), ("amp", 32), ("chi2", 32), ("delay", 16), ("baseline", 14)]
MASK32 = 0xFFFFFFFF


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def random_descriptors(rng):
    descs = []
    seq = rng.getrandbits(32)
    for i in range(NUM_DESC):
        overflow = rng.random() < 0.4
        hdr = {
            "rtype": 2 if overflow else 1,
            "cls": rng.getrandbits(4),
            "flags": rng.choice([1, 2]) if overflow else rng.getrandbits(8),
            "seq": (seq + i) & MASK32,
            "ts": rng.getrandbits(48),
            "t": rng.getrandbits(32),
            "fired": rng.getrandbits(12),
            "run_index": rng.getrandbits(32) if rng.random() < 0.5 else rng.randrange(4),
        }
        chans = []
        for _ in range(NUM_CH):
            chans.append({
                "flags": rng.getrandbits(8),
                "amp": rng.getrandbits(32),
                "chi2": rng.getrandbits(32),
                "delay": rng.getrandbits(16),
                "baseline": rng.choice([rng.getrandbits(14), 0x2000, 0x1FFF, 0x3FFF, 0]),
            })
        descs.append({"hdr": hdr, "ch": chans})
    return descs


# RAW WINDOW CASES
# Each case holds the RAW register writes, one descriptor and the test conditions. The register
# values are written as given, reserved bits included.
def raw_cases(rng):
    seq = [rng.getrandbits(32)]

    def event(pileup=False, flags=0):
        hdr = {"rtype": 1, "cls": 15, "flags": flags | int(pileup), "seq": seq[0],
               "ts": rng.getrandbits(48), "t": rng.getrandbits(32), "fired": rng.getrandbits(12),
               "run_index": 0}
        seq[0] = (seq[0] + 1) & MASK32
        chans = [{"flags": 0, "amp": 1000 + 16 * c, "chi2": 100 + c,
                  "delay": rng.getrandbits(16), "baseline": rng.getrandbits(14)}
                 for c in range(NUM_CH)]
        return {"hdr": hdr, "ch": chans}

    def case(desc, enable=1, no_pileup=0, min_ch=1, mask=0xFFF, amp_min=0, chi2_max=MASK32,
             pattern=0, eager=1, reset_at=0, junk=0, rewrite=0, note=""):
        sel = enable | (no_pileup << 1) | (min_ch << 8) | (mask << 16) | junk
        return {"raw_sel": sel, "amp_min": amp_min & MASK32, "chi2_max": chi2_max & MASK32,
                "pattern": pattern, "eager": eager, "reset_at": reset_at, "rewrite": rewrite,
                "desc": desc,
                "note": note}

    def with_ch5(desc, **fields):
        desc["ch"][5].update(fields)
        return desc

    cases = [
        case(event(), enable=0, min_ch=0, note="ENABLE 0"),
        case(event(), min_ch=0, mask=0, note="MIN_CH 0 with no channel qualifying"),
        case(event(), min_ch=13, note="MIN_CH 13 with every channel qualifying"),
        case(event(), min_ch=12, pattern=1, eager=0, note="MIN_CH 12, random sink and source"),
        case(event(), min_ch=12, mask=0xFFE, note="MIN_CH 12 with channel 0 masked"),
        case(event(), mask=1 << 5, amp_min=1080, pattern=2, eager=0, note="AMP equal to AMP_MIN"),
        case(event(), mask=1 << 5, amp_min=1081, note="AMP one below AMP_MIN"),
        case(with_ch5(event(), amp=-7), mask=1 << 5, amp_min=-7, pattern=3,
             note="negative AMP equal to AMP_MIN"),
        case(with_ch5(event(), amp=-7), mask=1 << 5, amp_min=-6, note="negative AMP below AMP_MIN"),
        case(with_ch5(event(), amp=-1), mask=1 << 5, amp_min=1, note="AMP -1 against AMP_MIN 1"),
        case(with_ch5(event(), amp=0x7FFFFFFF), mask=1 << 5, amp_min=-(1 << 31), pattern=4,
             eager=0, note="largest AMP against the smallest AMP_MIN"),
        case(with_ch5(event(), chi2=MASK32), mask=1 << 5, chi2_max=MASK32,
             note="CHI2 and CHI2_MAX all ones"),
        case(with_ch5(event(), chi2=MASK32), mask=1 << 5, chi2_max=MASK32 - 1,
             note="CHI2 one above CHI2_MAX"),
        case(with_ch5(event(), chi2=0x80000000), mask=1 << 5, chi2_max=0x7FFFFFFF,
             note="CHI2 with bit 31 set above CHI2_MAX"),
        case(with_ch5(event(), chi2=5), mask=1 << 5, chi2_max=5, pattern=1,
             note="CHI2 equal to CHI2_MAX"),
        case(event(pileup=True), no_pileup=1, note="NO_PILEUP with a pile-up event"),
        case(event(), no_pileup=1, note="NO_PILEUP with a clean event"),
        case(event(pileup=True, flags=0xFC), no_pileup=0, junk=0xF000F0FC,
             note="pile-up event without NO_PILEUP, reserved flag and register bits set"),
    ]
    for bit in (0, 3, 4, 7):
        cases.append(case(with_ch5(event(), flags=1 << bit), mask=1 << 5,
                          note=f"CH_FLAGS bit {bit} disqualifies"))
    cases.append(case(with_ch5(event(), flags=0x66), mask=1 << 5,
                      note="CH_FLAGS bits 1, 2, 5 and 6 do not disqualify"))
    overflow = event()
    overflow["hdr"].update({"rtype": 2, "flags": 1, "run_index": 3})
    cases.append(case(overflow, min_ch=0, note="overflow record"))
    cases.append(case(event(), min_ch=0, pattern=0, reset_at=2, note="reset after two words"))
    cases.append(case(event(), min_ch=0, pattern=1, eager=0, reset_at=3000,
                      note="reset inside the raw windows"))
    cases.append(case(event(), min_ch=0, note="first record after reset"))
    cases.append(case(event(), min_ch=12, pattern=1, rewrite=1,
                      note="registers rewritten to select nothing after the take"))
    cases.append(case(event(), enable=0, rewrite=2,
                      note="registers rewritten to select everything after the take"))

    # exactly seven qualifying channels
    seven = event()
    for c in range(NUM_CH):
        if c in (0, 1):
            seven["ch"][c]["flags"] = 1 << 4
        elif c in (2, 3):
            seven["ch"][c]["amp"] = 10
        elif c == 4:
            seven["ch"][c]["chi2"] = 5000
    cases.append(case(seven, min_ch=7, amp_min=500, chi2_max=4999, note="seven qualify, MIN_CH 7"))
    seven = json.loads(json.dumps(seven))
    seven["hdr"]["seq"] = seq[0]
    seq[0] += 1
    cases.append(case(seven, min_ch=8, amp_min=500, chi2_max=4999, note="seven qualify, MIN_CH 8"))

    # random cases around the thresholds
    for _ in range(12):
        desc = event(pileup=rng.random() < 0.3, flags=rng.choice([0, 4]))
        amp_min = rng.randrange(-2000, 2000)
        chi2_max = rng.randrange(0, 4000)
        for ch in desc["ch"]:
            ch["amp"] = amp_min + rng.randrange(-50, 50)
            ch["chi2"] = max(0, chi2_max + rng.randrange(-50, 50))
            ch["flags"] = rng.choice([0, 0, 0, 0x20, 0x40, 0x02, 0x01, 0x08, 0x10, 0x80])
        cases.append(case(desc, enable=int(rng.random() < 0.9), no_pileup=rng.getrandbits(1),
                          min_ch=rng.randrange(0, 8), mask=rng.getrandbits(12), amp_min=amp_min,
                          chi2_max=chi2_max, pattern=rng.randrange(5), eager=rng.getrandbits(1),
                          note="random"))
    return cases


def main():
    out = Path(sys.argv[1])
    rng = random.Random(20261220)
    descs = random_descriptors(rng)
    with open(out / "desc_hdr.hex", "w") as f:
        for d in descs:
            f.write("%044x\n" % pack(HDR_FIELDS, d["hdr"]))
    with open(out / "desc_ch.hex", "w") as f:
        for d in descs:
            block = 0
            for c in range(NUM_CH):
                block |= pack(CH_FIELDS, d["ch"][c]) << (102 * c)
            f.write("%0306x\n" % block)
    with open(out / "desc.json", "w") as f:
        json.dump(descs, f)

    cases = raw_cases(random.Random(20261221))
    assert len(cases) < 64 and all(c["raw_sel"] != MASK32 for c in cases)
    with open(out / "raw_hdr.hex", "w") as f:
        for c in cases:
            f.write("%044x\n" % pack(HDR_FIELDS, c["desc"]["hdr"]))
    with open(out / "raw_ch.hex", "w") as f:
        for c in cases:
            block = 0
            for ch in range(NUM_CH):
                block |= pack(CH_FIELDS, c["desc"]["ch"][ch]) << (102 * ch)
            f.write("%0306x\n" % block)
    with open(out / "raw_ctrl.hex", "w") as f:
        for c in cases:
            ctrl = c["pattern"] | (c["eager"] << 4) | (c["rewrite"] << 5) | (c["reset_at"] << 16)
            f.write("%08x%08x%08x%08x\n" % (c["raw_sel"], c["amp_min"], c["chi2_max"], ctrl))
        f.write("f" * 32 + "\n")
    with open(out / "raw_cases.json", "w") as f:
        json.dump(cases, f)


if __name__ == "__main__":
    main()
