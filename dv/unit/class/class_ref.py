"""Reference arithmetic of the classifier, written from the interface specification,
section Classifier."""

N_IN, N_H1, N_H2, N_OUT = 48, 32, 16, 4
SET_WORDS = 463
W_CODE, W_B1, W_B2, W_B3, W_SHIFT, W_WEIGHT = 0, 48, 80, 96, 100, 101
N_WEIGHTS = 2112
CLASS_INVALID = 15


def rhe(v, s):
    """v / 2^s rounded to nearest, ties to even; s = 0 leaves v."""
    if s == 0:
        return v
    q = v >> s
    r = v - (q << s)
    half = 1 << (s - 1)
    if r > half or (r == half and q & 1):
        q += 1
    return q


def sat(v, w):
    lo, hi = -(1 << (w - 1)), (1 << (w - 1)) - 1
    return max(lo, min(hi, v))


def wrap32(v):
    return ((v + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)


def feature_code(v, offset, shift, mode):
    d = v - offset
    if mode == 0:
        return sat(rhe(d, shift), 8)
    if d <= 0:
        level = 0
    else:
        p = d.bit_length() - 1
        m = (d >> (p - 3)) & 7 if p >= 3 else (d << (3 - p)) & 7
        level = 8 * (p + 1) + m
    return sat(level - 128, 8)


def features(channels):
    """channels: 12 tuples (amp, chi2, delay, baseline) as exact integers."""
    out = []
    for amp, chi2, delay, baseline in channels:
        out += [amp, chi2, delay, baseline]
    return out


class ClassSet:
    def __init__(self, offsets, shifts, modes, b1, b2, b3, s1, s2, weights):
        self.offsets, self.shifts, self.modes = offsets, shifts, modes
        self.b1, self.b2, self.b3 = b1, b2, b3
        self.s1, self.s2 = s1, s2
        self.weights = weights  # flat, n = 0 .. 2111

    def w1(self, j, i):
        return self.weights[48 * j + i]

    def w2(self, j, i):
        return self.weights[1536 + 32 * j + i]

    def w3(self, j, i):
        return self.weights[2048 + 16 * j + i]

    def payloads(self):
        words = [0] * SET_WORDS
        for i in range(N_IN):
            words[W_CODE + i] = ((self.offsets[i] & ((1 << 34) - 1))
                                 | (self.shifts[i] << 34) | (self.modes[i] << 40))
        for j in range(N_H1):
            words[W_B1 + j] = self.b1[j] & 0xFFFFFFFF
        for j in range(N_H2):
            words[W_B2 + j] = self.b2[j] & 0xFFFFFFFF
        for j in range(N_OUT):
            words[W_B3 + j] = self.b3[j] & 0xFFFFFFFF
        words[W_SHIFT] = self.s1 | (self.s2 << 8)
        for n, w in enumerate(self.weights):
            words[W_WEIGHT + n // 6] |= (w & 0xFF) << (8 * (n % 6))
        return words

    def infer(self, channels):
        v = features(channels)
        a0 = [feature_code(v[i], self.offsets[i], self.shifts[i], self.modes[i])
              for i in range(N_IN)]
        a1 = []
        for j in range(N_H1):
            acc = wrap32(self.b1[j] + sum(self.w1(j, i) * a0[i] for i in range(N_IN)))
            a1.append(min(rhe(max(acc, 0), self.s1), 127))
        a2 = []
        for j in range(N_H2):
            acc = wrap32(self.b2[j] + sum(self.w2(j, i) * a1[i] for i in range(N_H1)))
            a2.append(min(rhe(max(acc, 0), self.s2), 127))
        logits = [wrap32(self.b3[j] + sum(self.w3(j, i) * a2[i] for i in range(N_H2)))
                  for j in range(N_OUT)]
        best = max(logits)
        return logits.index(best), a0, a1, a2, logits
