#!/usr/bin/env python3
import json
import sys
import zlib
from pathlib import Path

MAX_LOST_AT_RESET = 2


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def expected_record(desc):
    hdr = desc["hdr"]
    fields = []
    if hdr["rtype"] == 2:
        fields.append(("TYPE/REASON/LEN", (2 << 28) | (hdr["flags"] << 16) | 7))
        fields.append(("SEQ", hdr["seq"]))
        fields.append(("TIMESTAMP[31:0]", hdr["ts"] & 0xFFFFFFFF))
        fields.append(("TIMESTAMP[47:32]", hdr["ts"] >> 32))
        fields.append(("T", hdr["t"]))
        fields.append(("RUN_INDEX", hdr["run_index"]))
    else:
        fields.append(("TYPE/CLASS/FLAGS/LEN",
                       (1 << 28) | (hdr["cls"] << 24) | (hdr["flags"] << 16) | 54))
        fields.append(("SEQ", hdr["seq"]))
        fields.append(("TIMESTAMP[31:0]", hdr["ts"] & 0xFFFFFFFF))
        fields.append(("FIRED/TIMESTAMP[47:32]", (hdr["fired"] << 16) | (hdr["ts"] >> 32)))
        fields.append(("T", hdr["t"]))
        for c, ch in enumerate(desc["ch"]):
            baseline = sext(ch["baseline"], 14) & 0xFFFF
            fields.append((f"AMP[{c}]", ch["amp"]))
            fields.append((f"CHI2[{c}]", ch["chi2"]))
            fields.append((f"DELAY/BASELINE[{c}]", (ch["delay"] << 16) | baseline))
            fields.append((f"CH_FLAGS[{c}]", ch["flags"]))
    payload = b"".join(v.to_bytes(4, "little") for _, v in fields)
    fields.append(("CRC", zlib.crc32(payload) & 0xFFFFFFFF))
    return fields


def main():
    build = Path(sys.argv[1])
    descs = json.loads((build / "desc.json").read_text())
    by_seq = {d["hdr"]["seq"]: i for i, d in enumerate(descs)}
    lines = (build / "records.txt").read_text().split("\n")
    errors = 0
    groups = [[]]
    resume = None
    handed_before_reset = None
    for line in lines:
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "RESET":
            handed_before_reset = int(parts[1])
            resume = int(parts[2])
            groups.append([])
            continue
        words = [int(w, 16) for w in parts[1:]]
        if len(words) < 2 or words[1] not in by_seq:
            print(f"record with unknown SEQ: {parts[1:3]}")
            errors += 1
            continue
        index = by_seq[words[1]]
        exp = expected_record(descs[index])
        if len(words) != len(exp):
            print(f"descriptor {index}: {len(words)} words, expected {len(exp)}")
            errors += 1
        for pos, ((name, value), got) in enumerate(zip(exp, words)):
            if value != got:
                print(f"descriptor {index} word {pos} {name}: got {got:08x} expected {value:08x}")
                errors += 1
        groups[-1].append(index)

    if resume is None or len(groups) != 2:
        print("testbench did not report exactly one reset")
        errors += 1
    else:
        before, after = groups
        if before != list(range(len(before))):
            print(f"records before reset out of order or missing: {before[:8]} ...")
            errors += 1
        if after != list(range(resume, len(descs))):
            print(f"records after reset out of order or missing: {after[:8]} ...")
            errors += 1
        lost = handed_before_reset - len(before)
        if lost < 1 or lost > MAX_LOST_AT_RESET:
            print(f"{lost} records lost at reset")
            errors += 1
        print(f"records checked: {len(before)} before reset, {len(after)} after, {lost} in flight"
              " at reset")
    if errors:
        print(f"check.py: FAIL ({errors} mismatches)")
        sys.exit(1)
    print("check.py: PASS")


if __name__ == "__main__":
    main()
