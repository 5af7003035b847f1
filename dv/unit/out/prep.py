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


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def main():
    out = Path(sys.argv[1])
    rng = random.Random(20261220)
    descs = []
    seq = rng.getrandbits(32)
    for i in range(NUM_DESC):
        overflow = rng.random() < 0.4
        hdr = {
            "rtype": 2 if overflow else 1,
            "cls": rng.getrandbits(4),
            "flags": rng.choice([1, 2]) if overflow else rng.getrandbits(8),
            "seq": (seq + i) & 0xFFFFFFFF,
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


if __name__ == "__main__":
    main()
