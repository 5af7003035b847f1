#!/usr/bin/env python3
import random
import sys
import zlib
from pathlib import Path

PAYLOAD_BITS = 51
CH_SET_CRC_WORDS = 1027
CLASS_SET_CRC_WORDS = 463


def set_crc(payloads):
    return zlib.crc32(b"".join(p.to_bytes(8, "little") for p in payloads)) & 0xFFFFFFFF


def main():
    out = Path(sys.argv[1])
    rng = random.Random(1027)
    sets = {
        "set_a": [rng.getrandbits(PAYLOAD_BITS) for _ in range(CH_SET_CRC_WORDS)],
        "set_b": [rng.getrandbits(PAYLOAD_BITS) for _ in range(CH_SET_CRC_WORDS)],
        "set_cls": [rng.getrandbits(PAYLOAD_BITS) for _ in range(CLASS_SET_CRC_WORDS)],
    }
    sets["set_a"][0] = (1 << PAYLOAD_BITS) - 1
    sets["set_a"][1] = 0
    crcs = []
    for name, payloads in sets.items():
        (out / f"{name}.hex").write_text("".join("%013x\n" % p for p in payloads))
        crcs.append(set_crc(payloads))
    (out / "crc.hex").write_text("".join("%08x\n" % c for c in crcs))


if __name__ == "__main__":
    main()
