#!/usr/bin/env python3
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import cs_ref  # noqa: E402

PAYLOAD_BITS = 51
CH_SET_CRC_WORDS = 1027
CLASS_SET_CRC_WORDS = 463
BUFFER_WORDS = 6
CHANGED_WORD = 700
CHANGED_BIT = 13


def write_hex(path, values, digits):
    path.write_text("".join("%0*x\n" % (digits, v) for v in values))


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
        write_hex(out / f"{name}.hex", payloads, 13)
        write_hex(out / f"code_{name[4:]}.hex", cs_ref.encode_all(payloads), 16)
        crcs.append(cs_ref.set_crc(payloads))
    write_hex(out / "crc.hex", crcs, 8)
    write_hex(out / "code_crc.hex", cs_ref.encode_all(crcs), 16)

    # words of the write buffer test, and a valid codeword that differs in one payload bit
    buffered = [w * 1000 + 7 for w in range(BUFFER_WORDS)]
    write_hex(out / "code_buf.hex", cs_ref.encode_all(buffered), 16)
    original = sets["set_b"][CHANGED_WORD]
    changed = original ^ (1 << CHANGED_BIT)
    codes = cs_ref.encode_all([original, changed])
    write_hex(out / "changed_mask.hex", [codes[0] ^ codes[1]], 16)

    # replacement payloads of set_b words 40, 60, 10 and 900, and the CRC of set_b with the
    # last two replaced
    set_b = sets["set_b"]
    fresh = [set_b[40] ^ 0x15555, set_b[60] ^ 0x2AAAA, set_b[10] ^ 1, set_b[900] ^ (1 << 50)]
    write_hex(out / "fresh.hex", fresh, 13)
    write_hex(out / "code_fresh.hex", cs_ref.encode_all(fresh), 16)
    modified = list(set_b)
    modified[10] = fresh[2]
    modified[900] = fresh[3]
    write_hex(out / "crc_modified.hex", [cs_ref.set_crc(modified)], 8)


if __name__ == "__main__":
    main()
