import math

import numpy as np

N = 1024
FWD_GAIN = 80
FWD_BIAS = 1 << 16
FWD_FLOOR = -6
FWD_EXP_MIN = -24
FWD_EXP_MAX = 8
INV_GAIN = 1024
INV_BIAS = 1 << 24
INV_SPAN = 17


def weighted(re, im, bins):
    total = 0
    for r, i, k in zip(re, im, bins):
        w = 1 if k in (0, N) else 2
        total += w * (int(r) * int(r) + int(i) * int(i))
    return total


def forward(x_even, x_odd, x_re, x_im, bins, exps):
    """Forward verdict from the window and xbin beats of one pass; True means fail."""
    sx = sum(int(a) * int(a) + int(b) * int(b) for a, b in zip(x_even, x_odd))
    big_x = weighted(x_re, x_im, bins)
    e_x = int(exps[0])
    if any(int(e) != e_x for e in exps):
        return True, sx, big_x, e_x, None
    fail, tol = forward_compare(sx, big_x, e_x)
    return fail, sx, big_x, e_x, tol


def forward_compare(sx, big_x, e_x):
    if not FWD_EXP_MIN <= e_x <= FWD_EXP_MAX:
        return True, None
    e_t = max(e_x, FWD_FLOOR)
    tol = FWD_GAIN * (math.isqrt(sx) + 1) * 2 ** (e_t + 12) + FWD_BIAS * 2 ** (2 * e_t + 12)
    lo = sx * 2**12 - tol
    hi = sx * 2**12 + tol
    u = max(-2 * e_x - 1, 0)
    v = max(2 * e_x + 1, 0)
    lhs = big_x * 2**v
    ok = lo * 2**u <= lhs <= hi * 2**u
    return not ok, tol


def inverse(y_re, y_im, bins, y_exps, o_even, o_odd, o_exps):
    """Inverse verdict from the ybin and ysmp beats of one pass; True means fail."""
    sy = weighted(y_re, y_im, bins)
    e_y = int(y_exps[0])
    bad = any(int(e) != e_y for e in y_exps)
    eo = 0
    e_max = None
    for a, b, e in zip(o_even, o_odd, o_exps):
        p = int(a) * int(a) + int(b) * int(b)
        d = int(e) - e_y
        if d > INV_SPAN:
            bad = True
        eo += term(p, d)
        e_max = int(e) if e_max is None else max(e_max, int(e))
    ein = sy << 9
    fail, tol = inverse_compare(ein, eo, e_max - e_y)
    return fail or bad, ein, eo, tol


def term(p, d):
    """One output power p at exponent offset d, in units of 4^E_Y, truncated."""
    return p << (2 * d) if d >= 0 else p >> (-2 * d)


def inverse_compare(ein, eo, span):
    delta = max(0, span)
    tol = INV_GAIN * (math.isqrt(ein) + 1) * 2**delta + INV_BIAS * 4**delta
    return abs(eo - ein) > tol, tol


# LINEAR CHECK
LIN_POINTS = (0, 1, 51, 507)
LIN_GAIN = 5
TC = np.array([round(65536 * math.cos(2 * math.pi * i / 2048)) for i in range(2048)], dtype=np.int64)
TS = np.array([round(65536 * math.sin(2 * math.pi * i / 2048)) for i in range(2048)], dtype=np.int64)


def linear_sums(x_re, x_im, bins):
    """P_j for every checkpoint and A, from the split output of one pass."""
    re = np.asarray(x_re, dtype=np.int64)
    im = np.asarray(x_im, dtype=np.int64)
    k = np.asarray(bins, dtype=np.int64)
    w = np.where((k == 0) | (k == N), 1, 2)
    sums = []
    for n in LIN_POINTS:
        phase = (k * n) % 2048
        sums.append(int(np.sum(w * (re * TC[phase] - im * TS[phase]))))
    return sums, int(np.sum(w * (np.abs(re) + np.abs(im))))


def linear_bound(sx, e_x):
    return LIN_GAIN * (math.isqrt(sx) + 1) * 2 ** (11 - e_x) + 2 ** (24 - e_x) + 2**25


def linear_compare(samples, sums, total, sx, e_x):
    """Linear verdict from the checkpoint samples x[n_j], P_j, A and Sx; True means fail.

    Also returns the largest 2 |P_j - C_j| / (2 Tl + A_j) over the checkpoints."""
    if not FWD_EXP_MIN <= e_x <= FWD_EXP_MAX:
        return True, None
    tol = linear_bound(sx, e_x)
    fail = False
    worst = 0.0
    for j, (x, p) in enumerate(zip(samples, sums)):
        bound = 2 * tol + (0 if LIN_POINTS[j] == 0 else total)
        dev = 2 * abs(p - x * 2 ** (27 - e_x))
        fail = fail or dev > bound
        worst = max(worst, dev / bound)
    return fail, worst


def linear(x_even, x_odd, x_re, x_im, bins, exps):
    """Linear verdict of one pass from its window and xbin beats; True means fail."""
    x = [0] * (2 * N)
    x[0::2] = [int(v) for v in x_even]
    x[1::2] = [int(v) for v in x_odd]
    sx = sum(v * v for v in x)
    sums, total = linear_sums(x_re, x_im, bins)
    fail, worst = linear_compare([x[n] for n in LIN_POINTS], sums, total, sx, int(exps[0]))
    edge_im = any(int(i) != 0 for i, k in zip(x_im, bins) if int(k) in (0, N))
    return fail or edge_im, worst
