#!/usr/bin/env python3

import sys
from pathlib import Path

import galois
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import bch_ref  # noqa: E402

PAYLOADS = 8
TRIPLE_SWEEPS = 2
EXPECTED_COUNTS = {
    "clean": PAYLOADS,
    "single": 64 * PAYLOADS,
    "double": 2016 * PAYLOADS,
    "triple": 41664 * TRIPLE_SWEEPS,
}

GF = galois.GF(2**bch_ref.GF_BITS, irreducible_poly="x^6 + x + 1")
CODE = galois.BCH(63, 51, extension_field=GF)
ALPHA = GF.primitive_element


class Failures:
    def __init__(self):
        self.count = 0

    def __call__(self, message):
        if self.count < 20:
            print("check.py:", message)
        self.count += 1


fail = Failures()


def lines(path, fields):
    if not path.exists():
        fail(f"{path.name} missing")
        return []
    rows = [line.split() for line in path.read_text().splitlines() if line.strip()]
    for row in rows:
        if len(row) != fields:
            fail(f"{path.name}: malformed line {row}")
            return []
    return rows


def galois_spb(value):
    """Shifted-basis vector of a galois element, x times its polynomial-basis vector."""
    return int(value * ALPHA)


def galois_codewords(payloads):
    messages = galois.GF2([[(p >> (50 - i)) & 1 for i in range(51)] for p in payloads])
    words = []
    for vector in CODE.encode(messages):
        word = 0
        for i, bit in enumerate(vector):
            degree = 62 - i
            word_bit = degree - bch_ref.CHECK_BITS if degree >= bch_ref.CHECK_BITS else degree + 51
            word |= int(bit) << word_bit
        parity = bin(word).count("1") & 1
        words.append(word | (parity << bch_ref.PARITY_BIT))
    return words


def galois_syndromes(words):
    """S1 and S3 of each word as r(alpha) and r(alpha^3), in the shifted basis."""
    positions = [bch_ref.position_of_bit(bit) for bit in range(63)]
    powers1 = ALPHA ** np.array(positions)
    powers3 = ALPHA ** (3 * np.array(positions))
    bits = GF([[(w >> bit) & 1 for bit in range(63)] for w in words])
    return [(galois_spb(a), galois_spb(b)) for a, b in zip(bits @ powers1, bits @ powers3)]


def check_code_constants():
    if bch_ref.GENERATOR != int(CODE.generator_poly):
        fail(f"generator {bch_ref.GENERATOR:#x}, galois {int(CODE.generator_poly):#x}")
    if bch_ref.GENERATOR != 0x1539:
        fail(f"generator {bch_ref.GENERATOR:#x} differs from the RTL constant 0x1539")


def check_multiplier(build):
    rows = lines(build / "mul.txt", 3)
    seen = set()
    for a, b, product in ((int(x, 16) for x in row) for row in rows):
        seen.add((a, b))
        own = bch_ref.to_spb(bch_ref.gf_mul(bch_ref.from_spb(a), bch_ref.from_spb(b)))
        reference = galois_spb(GF(bch_ref.from_spb(a)) * GF(bch_ref.from_spb(b)))
        if own != reference:
            fail(f"reference models disagree on {a:02x} x {b:02x}")
        if product != own:
            fail(f"multiplier {a:02x} x {b:02x} = {product:02x}, expected {own:02x}")
    if len(seen) != 4096:
        fail(f"multiplier covered {len(seen)} of 4096 operand pairs")
    return len(seen)


def check_encoder(build):
    rows = [[int(x, 16) for x in row] for row in lines(build / "enc.txt", 2)]
    references = galois_codewords([payload for payload, _ in rows]) if rows else []
    for (payload, word), reference in zip(rows, references):
        own = bch_ref.encode(payload)
        if own != reference:
            fail(f"reference models disagree on payload {payload:013x}")
        if word != own:
            fail(f"payload {payload:013x} encoded {word:016x}, expected {own:016x}")
    if len(rows) < PAYLOADS:
        fail(f"only {len(rows)} encoded payloads")
    return len(rows)


def check_decoder(build):
    rows = lines(build / "dec.txt", 6)
    outcomes = {"clean": 0, "corrected": 0, "uncorrectable": 0}
    references = galois_syndromes([int(row[0], 16) for row in rows]) if rows else []
    for row, reference in zip(rows, references):
        word, s1, s3, data = (int(x, 16) for x in row[:4])
        corrected, unc = int(row[4]), int(row[5])
        own = bch_ref.syndromes(word)
        own_spb = bch_ref.to_spb(own[0]), bch_ref.to_spb(own[1])
        if own_spb != reference:
            fail(f"reference models disagree on the syndromes of {word:016x}")
        if (s1, s3) != own_spb:
            fail(f"word {word:016x}: S1 {s1:02x} S3 {s3:02x}, expected {own_spb[0]:02x} "
                 f"{own_spb[1]:02x}")
        exp_data, exp_corrected, exp_unc = bch_ref.decode(word)
        if (data, corrected, unc) != (exp_data, exp_corrected, int(exp_unc)):
            fail(f"word {word:016x}: {data:013x} {corrected} {unc}, expected {exp_data:013x} "
                 f"{exp_corrected} {int(exp_unc)}")
        key = "uncorrectable" if exp_unc else ("corrected" if exp_corrected else "clean")
        outcomes[key] += 1
    words = len((build / "words.hex").read_text().split()) if (build / "words.hex").exists() else 0
    if len(rows) != words or words == 0:
        fail(f"{len(rows)} random words decoded, {words} sent")
    if min(outcomes.values()) == 0:
        fail(f"random words miss an outcome: {outcomes}")
    return outcomes


def check_counts(build):
    rows = lines(build / "counts.txt", 2)
    counts = {name: int(value) for name, value in rows}
    for name, value in EXPECTED_COUNTS.items():
        if counts.get(name) != value:
            fail(f"{name} sweep ran {counts.get(name)} patterns, expected {value}")
    total = sum(EXPECTED_COUNTS.values()) + counts.get("random", 0) + 1
    if counts.get("received") != total:
        fail(f"{counts.get('received')} words decoded, expected {total}")


def main():
    build = Path(sys.argv[1])
    check_code_constants()
    pairs = check_multiplier(build)
    encoded = check_encoder(build)
    outcomes = check_decoder(build)
    check_counts(build)
    print(f"check.py: {pairs} multiplier pairs, {encoded} encoded payloads, random words {outcomes}")
    if fail.count:
        print(f"check.py: FAIL, {fail.count} mismatches")
        sys.exit(1)
    print("check.py: pass, against galois", galois.__version__)


if __name__ == "__main__":
    main()
