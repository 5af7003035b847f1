import math
from fractions import Fraction

POINTS = 2048
BINS = 1025
REACH = 2  # candidates on each side of the coarse peak
PAIR_ORDER = [k for j in range(512) for k in (j, 1024 - j)] + [512]

TC = [round(65536 * math.cos(2 * math.pi * i / POINTS)) for i in range(POINTS)]
TS = [round(65536 * math.sin(2 * math.pi * i / POINTS)) for i in range(POINTS)]


def rhe(value, shift):
    if shift == 0:
        return value
    quotient = value >> shift
    rest = value - (quotient << shift)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and quotient & 1):
        quotient += 1
    return quotient


def sat(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return max(low, min(high, value))


def bitrev10(p):
    return int(f"{p:010b}"[::-1], 2)


def weight(k):
    return 1 if k in (0, 1024) else 2


def product(x, ex, coef, h_exp):
    yp, yc = [], []
    for k in range(BINS):
        xr, xi = x[k]
        hr, hi, _ = coef[k] if k else (0, 0, 0)
        re, im = xr * hr - xi * hi, xr * hi + xi * hr
        yp.append((rhe(re, 16), rhe(im, 16)))
        yc.append((rhe(re, 8), rhe(im, 8)))
    return yp, yc, ex + h_exp + 16


def sumx(x, coef):
    return sum(weight(k) * (x[k][0] ** 2 + x[k][1] ** 2) * coef[k][2] for k in range(1, BINS))


def s_at(yc, n):
    total = 0
    for k in range(BINS):
        i = (k * n) % POINTS
        total += weight(k) * (yc[k][0] * TC[i] - yc[k][1] * TS[i])
    return total


def coarse_peak(beats, dmin, dmax):
    values = {}
    for idx, ye, yo, e in beats:
        values[2 * idx] = Fraction(ye) * Fraction(2) ** e
        values[2 * idx + 1] = Fraction(yo) * Fraction(2) ** e
    window = range(POINTS) if dmin > dmax else range(dmin, dmax + 1)
    best = None
    for n in window:
        if best is None or values[n] > values[best]:
            best = n
    return best


def candidates(nc):
    return [(nc + d) % POINTS for d in range(-REACH, REACH + 1)]


def result(yc, nc, ex, hdr, sx):
    sums = [s_at(yc, n) for n in candidates(nc)]
    return arithmetic(sums, nc, ex, hdr, sx)


def arithmetic(sums, nc, ex, hdr, sx):
    """AMP, CHI2, n* and the sums, with n* the first candidate of the largest S."""
    h_exp, j_exp, norm_e, norm_m = hdr
    cands = candidates(nc)
    best = 0
    for j in range(1, len(cands)):
        if sums[j] > sums[best]:
            best = j
    s = sums[best]
    a = ex + h_exp - 11
    amp = sat(rhe(s, -a), 32) if a < 0 else sat(s * 2 ** a, 32)
    r = Fraction(sx) * Fraction(2) ** (2 * ex + j_exp + 8) - Fraction(amp * amp * norm_m) * Fraction(2) ** norm_e
    chi2 = min(max(round(r), 0), 2 ** 32 - 1)
    return amp, chi2, cands[best], sums


def linear_fail(s_nc, e_y, emax, y_mant, y_exp):
    """Linear check of the interface specification: yhat[nc] against S(nc), both at exponent t."""
    t = max(min(e_y + 7, emax + 5) - 4, e_y - 25)
    u = s_nc >> (t - (e_y - 25))
    v = y_mant << (y_exp - t) if y_exp >= t else y_mant >> (t - y_exp)
    if emax + 5 - t > 61:
        return False, 0.0
    bound = (1 << (e_y + 7 - t)) + ((1 << (emax + 5 - t)) if emax + 5 >= t else 0)
    return abs(u - v) > bound, abs(u - v) / bound


def beat_values(beats):
    """yhat mantissa and exponent of every n, and the largest exponent of the frame."""
    values = {}
    for idx, ye, yo, e in beats:
        values[2 * idx] = (ye, e)
        values[2 * idx + 1] = (yo, e)
    return values, max(e for _, _, _, e in beats)
