#!/usr/bin/env python3
import sys
import zlib
from dataclasses import dataclass
from pathlib import Path

import numpy as np

# SET LAYOUT
NUM_CH = 12
NUM_FEATURES = 4
INPUTS = 48
HIDDEN1 = 32
HIDDEN2 = 16
OUTPUTS = 4
SET_WORDS = 464
CRC_WORD = 463
WORD_BIAS1 = 48
WORD_BIAS2 = 80
WORD_BIAS3 = 96
WORD_SHIFT = 100
WORD_WEIGHT = 101
WEIGHTS_PER_WORD = 6
WEIGHT_W2 = 1536
WEIGHT_W3 = 2048
NUM_WEIGHTS = 2112
CLASS_NOT_VALID = 15
MODE_AFFINE = 0
MODE_LOG = 1
FEATURES = ('AMP', 'CHI2', 'DELAY', 'BASELINE')


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def wrap32(value):
    return signed(value, 32)


def rhe(v, s):
    """v / 2^s to nearest, ties to even, on Python ints."""
    if s <= 0:
        return v
    quot = v >> s
    rem = v - (quot << s)
    half = 1 << (s - 1)
    if rem > half or (rem == half and quot & 1):
        quot += 1
    return quot


def sat8(v):
    return max(-128, min(127, v))


@dataclass
class ClassSet:
    offset: list        # 48 signed OFFSET values
    shift: list         # 48 SHIFT values
    mode: list          # 48 MODE bits
    b1: list
    b2: list
    b3: list
    s1: int
    s2: int
    w1: list            # [32][48]
    w2: list            # [16][32]
    w3: list            # [4][16]


# PACKING
def set_crc(payloads):
    data = b''.join(int(w).to_bytes(8, 'little') for w in payloads[:CRC_WORD])
    return zlib.crc32(data) & 0xFFFFFFFF


def weight_list(cs):
    flat = [0] * NUM_WEIGHTS
    for j in range(HIDDEN1):
        for i in range(INPUTS):
            flat[INPUTS * j + i] = cs.w1[j][i]
    for j in range(HIDDEN2):
        for i in range(HIDDEN1):
            flat[WEIGHT_W2 + HIDDEN1 * j + i] = cs.w2[j][i]
    for j in range(OUTPUTS):
        for i in range(HIDDEN2):
            flat[WEIGHT_W3 + HIDDEN2 * j + i] = cs.w3[j][i]
    return flat


def pack_set(cs):
    """The 464 payloads of a classifier set, with its CRC in the last word."""
    words = [0] * SET_WORDS
    for i in range(INPUTS):
        words[i] = (cs.offset[i] & ((1 << 34) - 1)) | ((cs.shift[i] & 0x1F) << 34) \
            | ((cs.mode[i] & 1) << 40)
    for j, b in enumerate(cs.b1):
        words[WORD_BIAS1 + j] = b & 0xFFFFFFFF
    for j, b in enumerate(cs.b2):
        words[WORD_BIAS2 + j] = b & 0xFFFFFFFF
    for j, b in enumerate(cs.b3):
        words[WORD_BIAS3 + j] = b & 0xFFFFFFFF
    words[WORD_SHIFT] = (cs.s1 & 0x1F) | ((cs.s2 & 0x1F) << 8)
    for n, w in enumerate(weight_list(cs)):
        if not -128 <= w <= 127:
            raise ValueError(f'weight {n} is {w}, outside INT8')
        words[WORD_WEIGHT + n // WEIGHTS_PER_WORD] |= (w & 0xFF) << (8 * (n % WEIGHTS_PER_WORD))
    words[CRC_WORD] = set_crc(words)
    return words


def parse_set(payloads):
    """Reads only the fields the specification names, so stray payload bits are ignored."""
    p = [int(w) for w in payloads]
    offset = [signed(p[i], 34) for i in range(INPUTS)]
    shift = [(p[i] >> 34) & 0x1F for i in range(INPUTS)]
    mode = [(p[i] >> 40) & 1 for i in range(INPUTS)]
    b1 = [signed(p[WORD_BIAS1 + j], 32) for j in range(HIDDEN1)]
    b2 = [signed(p[WORD_BIAS2 + j], 32) for j in range(HIDDEN2)]
    b3 = [signed(p[WORD_BIAS3 + j], 32) for j in range(OUTPUTS)]
    s1 = p[WORD_SHIFT] & 0x1F
    s2 = (p[WORD_SHIFT] >> 8) & 0x1F
    flat = [signed(p[WORD_WEIGHT + n // WEIGHTS_PER_WORD] >> (8 * (n % WEIGHTS_PER_WORD)), 8)
            for n in range(NUM_WEIGHTS)]
    w1 = [[flat[INPUTS * j + i] for i in range(INPUTS)] for j in range(HIDDEN1)]
    w2 = [[flat[WEIGHT_W2 + HIDDEN1 * j + i] for i in range(HIDDEN1)] for j in range(HIDDEN2)]
    w3 = [[flat[WEIGHT_W3 + HIDDEN2 * j + i] for i in range(HIDDEN2)] for j in range(OUTPUTS)]
    return ClassSet(offset, shift, mode, b1, b2, b3, s1, s2, w1, w2, w3)


def read_set_file(path):
    """Payloads of a set file: one hex payload per line, # starts a comment."""
    words = []
    for line in Path(path).read_text().splitlines():
        line = line.split('#', 1)[0].strip()
        if line:
            words.append(int(line, 16))
    if len(words) != SET_WORDS:
        raise ValueError(f'{path}: {len(words)} words, a classifier set has {SET_WORDS}')
    if set_crc(words) != words[CRC_WORD]:
        raise ValueError(f'{path}: stored CRC does not match the payloads')
    return words


# FEATURES
def record_features(words):
    """The 48 network inputs as exact integers, from the words of an event record."""
    values = []
    for c in range(NUM_CH):
        values.append(signed(words[5 + 4 * c], 32))
        values.append(words[6 + 4 * c] & 0xFFFFFFFF)
        values.append(signed(words[7 + 4 * c] >> 16, 16))
        values.append(signed(words[7 + 4 * c], 16))
    return values


def channel_features(channels):
    """The same inputs from the model's channel results."""
    values = []
    for ch in channels:
        values += [int(ch['amp']), int(ch['chi2']), int(ch['delay']), int(ch['baseline'])]
    return values


def code(value, offset, shift, mode):
    d = value - offset
    if mode == MODE_AFFINE:
        return sat8(rhe(d, shift))
    if d <= 0:
        return -128
    p = d.bit_length() - 1
    m = ((d << 3) >> p) & 7
    return sat8(8 * (p + 1) + m - 128)


def float_code(value, offset, shift, mode):
    """The code before rounding, as the floating-point network sees it."""
    d = value - offset
    if mode == MODE_AFFINE:
        return min(127.0, max(-128.0, d / 2.0 ** shift))
    if d <= 0:
        return -128.0
    p = d.bit_length() - 1
    return min(127.0, max(-128.0, 8.0 * (p + 1 + d / 2.0 ** p - 1) - 128.0))


def codes(cs, values):
    return [code(v, cs.offset[i], cs.shift[i], cs.mode[i]) for i, v in enumerate(values)]


# INFERENCE
def layer(weights, biases, inputs):
    return [wrap32(b + sum(w * a for w, a in zip(row, inputs))) for row, b in zip(weights, biases)]


def activation(acc, shift):
    return [min(rhe(max(a, 0), shift), 127) for a in acc]


def logits(cs, values):
    a0 = codes(cs, values)
    a1 = activation(layer(cs.w1, cs.b1, a0), cs.s1)
    a2 = activation(layer(cs.w2, cs.b2, a1), cs.s2)
    return layer(cs.w3, cs.b3, a2)


def classify(cs, values):
    acc3 = logits(cs, values)
    return acc3.index(max(acc3))


def classify_many(cs, rows):
    """Vectorized form of classify for many events, checked against it in the self test."""
    rows = [list(r) for r in rows]
    a0 = np.array([codes(cs, r) for r in rows], dtype=np.int64)
    out = []
    for weights, biases, shift in ((cs.w1, cs.b1, cs.s1), (cs.w2, cs.b2, cs.s2),
                                   (cs.w3, cs.b3, None)):
        acc = a0 @ np.array(weights, dtype=np.int64).T + np.array(biases, dtype=np.int64)
        acc = ((acc + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)
        if shift is None:
            out = acc
            break
        positive = np.maximum(acc, 0)
        if shift > 0:
            positive = (positive + ((1 << (shift - 1)) - 1) + ((positive >> shift) & 1)) >> shift
        a0 = np.minimum(positive, 127)
    return np.argmax(out, axis=1)


# SELF TEST
def self_test():
    rng = np.random.default_rng(5)

    # codes at their edges
    assert code(0, 0, 0, MODE_LOG) == -128
    assert code(1, 0, 0, MODE_LOG) == -120
    assert code(2, 0, 0, MODE_LOG) == -112
    assert code(3, 0, 0, MODE_LOG) == -108
    assert code(0b1011_0000, 0, 0, MODE_LOG) == 8 * 8 + 3 - 128
    assert code(0b1011_1111, 0, 0, MODE_LOG) == 8 * 8 + 3 - 128
    assert code(1 << 33, -(1 << 33), 0, MODE_LOG) == 127
    assert code(-5, -4, 0, MODE_LOG) == -128
    assert code(6, 0, 2, MODE_AFFINE) == 2
    assert code(10, 0, 2, MODE_AFFINE) == 2
    assert code(14, 0, 2, MODE_AFFINE) == 4
    assert code(-6, 0, 2, MODE_AFFINE) == -2
    assert code(-10, 0, 2, MODE_AFFINE) == -2
    assert code(1000, 0, 0, MODE_AFFINE) == 127
    assert code(-1000, 0, 0, MODE_AFFINE) == -128
    for _ in range(2000):
        value = int(rng.integers(-(1 << 33), 1 << 33))
        offset = int(rng.integers(-(1 << 33), 1 << 33))
        shift = int(rng.integers(0, 32))
        mode = int(rng.integers(0, 2))
        exact = code(value, offset, shift, mode)
        real = float_code(value, offset, shift, mode)
        if mode == MODE_LOG:
            assert exact == max(-128, min(127, int(np.floor(real)))), (value, offset)
        else:
            assert abs(exact - real) <= 0.5 or exact in (-128, 127), (value, offset, shift)

    # packing round trip and the vector form
    cs = ClassSet(offset=[int(v) for v in rng.integers(-(1 << 33), 1 << 33, INPUTS)],
                  shift=[int(v) for v in rng.integers(0, 32, INPUTS)],
                  mode=[int(v) for v in rng.integers(0, 2, INPUTS)],
                  b1=[int(v) for v in rng.integers(-(1 << 31), 1 << 31, HIDDEN1)],
                  b2=[int(v) for v in rng.integers(-(1 << 31), 1 << 31, HIDDEN2)],
                  b3=[int(v) for v in rng.integers(-(1 << 31), 1 << 31, OUTPUTS)],
                  s1=3, s2=31,
                  w1=rng.integers(-128, 128, (HIDDEN1, INPUTS)).tolist(),
                  w2=rng.integers(-128, 128, (HIDDEN2, HIDDEN1)).tolist(),
                  w3=rng.integers(-128, 128, (OUTPUTS, HIDDEN2)).tolist())
    words = pack_set(cs)
    assert parse_set(words) == cs
    assert all(w >> 51 == 0 for w in words)
    assert all(w == 0 for w in words[453:463])
    cs.offset = [0] * INPUTS
    cs.shift = [0] * INPUTS
    cs.mode = [MODE_AFFINE] * INPUTS
    cs.b1 = [int(v) for v in rng.integers(-3000, 3000, HIDDEN1)]
    cs.b2 = [int(v) for v in rng.integers(-3000, 3000, HIDDEN2)]
    cs.s1, cs.s2 = 6, 0
    rows = rng.integers(-140, 140, (300, INPUTS)).tolist()
    assert [classify(cs, r) for r in rows] == classify_many(cs, rows).tolist()

    # the ties go to the smallest class and the accumulators wrap
    cs.w3 = [[0] * HIDDEN2 for _ in range(OUTPUTS)]
    cs.b3 = [5, 7, 7, -3]
    assert classify(cs, rows[0]) == 1
    cs.b3 = [(1 << 31) - 1, 0, 0, 0]
    cs.w3[0][0] = 1
    cs.b1 = [1 << 20] * HIDDEN1
    cs.w1 = [[0] * INPUTS for _ in range(HIDDEN1)]
    cs.w2 = [[0] * HIDDEN1 for _ in range(HIDDEN2)]
    cs.w2[0][0] = 1
    cs.b2 = [0] * HIDDEN2
    assert logits(cs, rows[0])[0] == wrap32((1 << 31) - 1 + 127)
    assert classify(cs, rows[0]) == 1
    print('lh_class_model self test passed')


if __name__ == '__main__':
    if sys.argv[1:] == ['--self-test']:
        self_test()
        sys.exit(0)
    print('usage: lh_class_model.py --self-test', file=sys.stderr)
    sys.exit(2)
