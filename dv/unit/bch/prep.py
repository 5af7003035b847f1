#!/usr/bin/env python3

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import bch_ref  # noqa: E402

PAYLOADS = 8
RANDOM_WORDS = 6000

rng = np.random.default_rng(5164)


def random_bits(width):
    return int.from_bytes(rng.bytes(8), "little") & ((1 << width) - 1)


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)

    # PAYLOADS
    # The first two are the all-zero and all-one payloads, the rest are random.
    payloads = [0, (1 << bch_ref.PAYLOAD_BITS) - 1]
    payloads += [random_bits(bch_ref.PAYLOAD_BITS) for _ in range(PAYLOADS - 2)]
    (out / "payloads.hex").write_text("".join(f"{p:013x}\n" for p in payloads))

    # RANDOM WORDS
    # Codewords with zero to five flipped bits, and one word in six fully random.
    words = []
    for _ in range(RANDOM_WORDS):
        if rng.integers(6) == 0:
            words.append(random_bits(bch_ref.WORD_BITS))
            continue
        word = bch_ref.encode(random_bits(bch_ref.PAYLOAD_BITS))
        flips = rng.choice(bch_ref.WORD_BITS, size=int(rng.integers(6)), replace=False)
        for bit in flips:
            word ^= 1 << int(bit)
        words.append(word)
    (out / "words.hex").write_text("".join(f"{w:016x}\n" for w in words))


if __name__ == "__main__":
    main()
