import math
import random
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import of_model as m  # noqa: E402
import lh_model as lm  # noqa: E402
import physics as ph  # noqa: E402

CHANNELS = 12
SET_STRIDE = 1032
XMAX = (1 << 20) - 1
ARITH_VECTORS = 2000
SWEEP_FRAMES = 350
CANDS = 2 * m.REACH + 1
TONE_BIN = 16  # a 128-sample period, so neighbouring sums differ far beyond table rounding
rng = random.Random(20261220)
nrng = np.random.default_rng(7)


def pack_bin(hr, hi, invj):
    return (hr & 0x1FFFF) | ((hi & 0x1FFFF) << 17) | (invj << 34)


def pack_hdr(h_exp, j_exp, norm_e):
    return (h_exp & 0xFF) | ((j_exp & 0xFF) << 8) | ((norm_e & 0xFF) << 16)


def clamp8(value):
    return max(-128, min(127, value))


def pulse_spectrum(delay, amp, noise):
    t = np.arange(m.POINTS)
    shape = np.where(t >= delay, np.exp(-(t - delay) / 60.0) - np.exp(-(t - delay) / 6.0), 0.0)
    x = amp * shape + noise * nrng.standard_normal(m.POINTS)
    return np.fft.rfft(x)


def quantize_x(spectrum):
    scale = XMAX / max(np.max(np.abs(spectrum.real)), np.max(np.abs(spectrum.imag)), 1e-9)
    x = [(int(round(v.real * scale)), int(round(v.imag * scale))) for v in spectrum]
    # bins 0 and 1024 of a real window are real
    x[0] = (x[0][0], 0)
    x[-1] = (x[-1][0], 0)
    return [(max(-XMAX, min(XMAX, a)), max(-XMAX, min(XMAX, b))) for a, b in x]


def template_set(seed_delay):
    spec = pulse_spectrum(seed_delay, 1.0, 0.0)
    h = np.conj(spec) / np.max(np.abs(spec)) * 60000
    coef = [(int(round(v.real)), int(round(v.imag)), rng.randrange(20000, 1 << 17)) for v in h]
    return coef


def random_set():
    coef = [(rng.randrange(-65536, 65536), rng.randrange(-65536, 65536), rng.randrange(0, 1 << 17))
            for _ in range(m.BINS)]
    # a real filter has a real H at bin 1024, which the specification requires
    coef[1024] = (coef[1024][0], 0, coef[1024][2])
    return coef


def ysmp_from(yc, ex_spread, force_negative=False):
    spec = np.array([complex(a, b) for a, b in yc])
    y = np.fft.irfft(spec, n=m.POINTS)
    if force_negative:
        y = -np.abs(y) - 1.0
    peak = max(np.max(np.abs(y)), 1e-9)
    base = int(np.ceil(np.log2(peak))) - 16
    beats = []
    for p in range(1024):
        idx = m.bitrev10(p)
        e = base + rng.randint(-ex_spread, 0)
        while True:
            ye = int(round(y[2 * idx] / 2.0 ** e))
            yo = int(round(y[2 * idx + 1] / 2.0 ** e))
            if max(abs(ye), abs(yo)) < (1 << 17):
                break
            e += 1
        beats.append((idx, ye, yo, e))
    return beats


def inverse_beats(yp, yexp):
    """The inverse transform of Yp as the ysmp stream, in pipeline order."""
    re = np.array([[v[0] for v in yp]], dtype=np.int64)
    im = np.array([[v[1] for v in yp]], dtype=np.int64)
    mant, exps = lm.inverse_transform(re, im, np.array([yexp]))
    beats = []
    for p in range(1024):
        idx = m.bitrev10(p)
        beats.append((idx, int(mant[0, 2 * idx]), int(mant[0, 2 * idx + 1]), int(exps[0, 2 * idx])))
    return beats


def window_x(kind):
    """X of a window of one kind, through the forward transform with its baseline removed."""
    t = np.arange(m.POINTS)
    noise = ph.noise_stream(nrng, m.POINTS, ph.NOISE_SIGMA, ph.NOISE_KNEE)
    shape = ph.pulse_shape(t - 512 - rng.randrange(20), *ph.SLOW if rng.random() < 0.5 else ph.FAST)
    base = rng.choice(ph.BASELINES)
    if kind == "w_noise":
        w = base + noise
    elif kind == "w_tiny":
        w = base + 0.2 * noise + 12 * shape
    elif kind == "w_pulse":
        w = base + noise + rng.uniform(200, 2000) * shape
    elif kind == "w_full":
        w = rng.choice([-7000, 7000]) * shape + noise
    elif kind == "w_zero":
        w = np.zeros(m.POINTS)
    elif kind == "w_nyquist":
        # full-scale samples of alternating sign, all their energy in bin 1024
        w = np.where(t % 2 == 0, 8191.0, -8192.0)
    elif kind == "w_step":
        w = np.where(t >= rng.randrange(600, 1500), 8191.0, -8192.0)
    if kind == "w_tone_sat":
        # This tone rounds a forward stage-pair output up to 2^17, so a normalizer saturates.
        x = np.rint(10152 * np.cos(2 * np.pi * (727 * t + 1189) / m.POINTS)).astype(np.int64)
    else:
        w = np.clip(np.round(w), -8192, 8191).astype(np.int64)
        x = w - (int(w[:512].sum()) >> 9)
    x_re, x_im, e_x = lm.forward_transform(x[None, :])
    return [(int(a), int(b)) for a, b in zip(x_re[0], x_im[0])], int(e_x[0])


def bound_sweep(count):
    """Linear check on clean model frames of every kind, and on single flips of Yp."""
    sets = [lm.parse_set(ph.quantize_set(p)) for p in ph.channel_layout()[:2]]
    kinds = ["w_noise", "w_tiny", "w_pulse", "w_full", "w_zero", "w_nyquist", "w_step", "w_tone_sat"]
    fired, worst, frames = 0, 0.0, 0
    names = ("bit 9", "bit 10")
    flips = {name: [0, 0, 0, 0] for name in names}  # caught, tried, moved, caught and moved
    for i in range(count):
        kind = kinds[i % len(kinds)]
        x, ex = window_x(kind)
        cs = sets[i % 2]
        coef = list(zip(cs.h_re.tolist(), cs.h_im.tolist(), cs.inv_j.tolist()))
        hdr = (cs.h_exp, cs.j_exp, cs.norm_e, cs.norm_m)
        yp, yc, yexp = m.product(x, ex, coef, cs.h_exp)
        beats = inverse_beats(yp, yexp)
        nc = m.coarse_peak(beats, 0, m.POINTS - 1)
        values, emax = m.beat_values(beats)
        fail, ratio = m.linear_fail(m.s_at(yc, nc), yexp, emax, *values[nc])
        fired += fail
        worst = max(worst, ratio)
        frames += 1
        if kind not in ("w_pulse", "w_full"):
            continue
        amp = m.result(yc, nc, ex, hdr, 0)[0]
        k = rng.randrange(21, m.BINS)
        for name, bit in zip(names, (9, 10)):
            up = list(yp)
            up[k] = (up[k][0] ^ (1 << bit), up[k][1])
            ub = inverse_beats(up, yexp)
            unc = m.coarse_peak(ub, 0, m.POINTS - 1)
            uv, uemax = m.beat_values(ub)
            hit = m.linear_fail(m.s_at(yc, unc), yexp, uemax, *uv[unc])[0]
            moved = m.result(yc, unc, ex, hdr, 0)[0]
            big = abs(moved - amp) > 0.001 * abs(amp)
            flips[name] = [a + b for a, b in zip(flips[name], (hit, 1, big, hit and big))]
    print(f"prep: linear check on {frames} clean model frames fired {fired} times, "
          f"largest |u - v| / B {worst:.3f}")
    print("prep: flips of Re Yp after the product in a bin above 20, caught by the linear check, "
          "and caught of those moving AMP by more than 0.1%: " +
          ", ".join(f"{name} {c} of {n} and {cb} of {b}" for name, (c, n, b, cb) in flips.items()))
    return fired


def tie_beats():
    # equal values in different mantissa and exponent forms, lowest index must win
    beats = []
    special = {300: (3, 5), 301: (6, 4), 1000: (12, 3), 50: (24, 2), 1301: (48, 1)}
    for p in range(1024):
        idx = m.bitrev10(p)
        vals = []
        for n in (2 * idx, 2 * idx + 1):
            vals.append(special.get(n, (rng.randrange(-40000, 40000), -9)))
        # both values of a beat share the smaller exponent
        e = min(vals[0][1], vals[1][1])
        mant = [v << (ve - e) for v, ve in vals]
        beats.append((idx, mant[0], mant[1], e))
    return beats


def main():
    out = Path(sys.argv[1])
    sets = {}
    hdrs = {}
    errs = {}

    # SETS
    for ch in range(CHANNELS):
        sets[ch] = template_set(40 + 30 * ch) if ch in (0, 1, 2, 4, 5, 6, 8, 9, 10) else random_set()
        errs[ch] = set()

    def make_x(kind, ch):
        if kind == "pulse":
            d = rng.randrange(480, 700)
            spec = pulse_spectrum(d, rng.choice([1.0, -1.0]) * 3000, 40)
        elif kind == "neg":
            spec = pulse_spectrum(rng.randrange(480, 700), -4000, 30)
        else:
            spec = nrng.standard_normal(m.BINS) + 1j * nrng.standard_normal(m.BINS)
        return quantize_x(spec)

    # header chosen so AMP and CHI2 land in range for the first pass of each channel
    def tune_hdr(ch, x, ex, mode):
        coef = sets[ch]
        h_exp = -14 - ex
        yp, yc, _ = m.product(x, ex, coef, h_exp)
        spec = np.array([complex(a, b) for a, b in yc])
        s_peak = max(np.max(np.abs(np.fft.irfft(spec, n=m.POINTS))) * m.POINTS * 65536, 1.0)
        amp_est = s_peak * 2.0 ** (ex + h_exp - 11)
        sx = m.sumx(x, coef)
        j_exp = int(round(31 - math.log2(max(sx, 1)))) - 2 * ex - 8
        norm_e = int(round(30 - np.log2(max(amp_est, 1.0) ** 2) - 23))
        norm_m = rng.randrange(1 << 22, 1 << 24)
        if mode in ("amp_sat_pos", "amp_sat_neg"):
            h_exp = 14 - ex
        if mode == "chi2_zero":
            norm_e += 12
        if mode == "chi2_max":
            j_exp += 12
        if mode == "far":
            norm_e = -120
        return (clamp8(h_exp), clamp8(j_exp), clamp8(norm_e), norm_m)

    cases = [
        # channel, X kind, E_X, (MIN, MAX), mode
        (0, "pulse", 2, (0, 2047), "normal"),
        (1, "noise", -1, (100, 900), "normal"),
        (2, "neg", 0, (0, 2047), "normal"),
        (3, "noise", 1, (100, 1400), "tie_peak"),
        (4, "pulse", 0, (0, 0), "normal"),
        (4, "pulse", 0, (2047, 2047), "normal"),
        (6, "pulse", -2, (1500, 200), "normal"),
        (7, "noise", 0, (0, 2047), "amp_sat_pos"),
        (8, "bin1", 1, (0, 0), "amp_sat_neg"),
        (9, "pulse", 0, (0, 2047), "chi2_zero"),
        (10, "pulse", 0, (0, 2047), "chi2_max"),
        (11, "noise", 0, (0, 2047), "far"),
        (2, "neg", 0, (0, 2047), "all_negative"),
        (0, "pulse", 2, (300, 1800), "normal"),
        (1, "noise", -1, (0, 2047), "normal"),
        (5, "bin512", 0, (5, 5), "s_tie"),
        (6, "noise", 1, (1024, 1023), "normal"),
        (0, "pulse", 2, (0, 2047), "normal"),
        (1, "noise", -1, (0, 2047), "normal"),
        (3, "noise", 1, (0, 2047), "normal"),
        (5, "bin1024", 0, (0, 0), "round_tie"),
        (5, "bin1024", 0, (0, 0), "round_sticky"),
        # windows through the forward transform, every kind the linear check must pass
        (0, "w_noise", 0, (0, 2047), "window"),
        (1, "w_tiny", 0, (0, 2047), "window"),
        (2, "w_pulse", 0, (400, 800), "window"),
        (4, "w_full", 0, (0, 2047), "window"),
        (6, "w_zero", 0, (0, 2047), "window"),
        (8, "w_nyquist", 0, (0, 2047), "window"),
        (9, "w_step", 0, (0, 2047), "window"),
        (0, "w_pulse", 0, (0, 2047), "window"),
        (1, "w_full", 0, (0, 2047), "window"),
        (2, "w_noise", 0, (0, 2047), "window"),
        (10, "w_tone_sat", 0, (0, 2047), "window"),
        # transform verdicts that fail
        (4, "w_pulse", 0, (0, 2047), "fwd_fail"),
        (6, "w_noise", 0, (0, 2047), "inv_fail"),
        (8, "w_pulse", 0, (0, 2047), "both_fail"),
    ]

    # The window puts nc two samples from the largest S, or on a tie of S, and the model must
    # then pick the n* given here. A tone peaks at the delay that tone_peak gives for its mode.
    tone_peak = {"max_low": 700, "max_high": 1300, "wrap_low": 2046, "wrap_high": 1}
    refine_cases = [
        ((6, "tone", 0, (702, 740), "max_low"), 700),
        ((6, "tone", 0, (1260, 1298), "max_high"), 1300),
        ((6, "tone", 0, (0, 40), "wrap_low"), 2046),
        ((6, "tone", 0, (2000, 2047), "wrap_high"), 1),
        ((6, "cos1", 0, (2047, 2047), "tie_two"), 2047),
        ((6, "cos1", 0, (0, 0), "tie_two"), 2047),
        ((5, "bin1024", 0, (1, 1), "tie_two"), 0),
        ((5, "bin1024", 0, (2, 2), "tie_two"), 0),
    ]
    meant = {}
    for case, peak in refine_cases:
        meant[len(cases)] = peak
        cases.append(case)

    # special sets and store errors
    sets[5][512] = (40000, 0, 5)
    sets[8][1] = (60000, 0, 9)
    sets[6][1] = (60000, 0, 11)
    # rounding cases at bin 1024: AMP is an exact half, and R is an odd half or a half plus
    # 2^-10
    sets[5][1024] = (256, 0, 12801)
    hdrs[5] = (-6, -18, -9, 3)
    errs[11].add(777)
    errs[10].add(1026)
    errs[3].add(0)  # bin 0 is never read, so this word must not flag the pass

    passes, xlines, ylines, blines, rlines, table = [], [], [], [], [], []
    for i, (ch, kind, ex, (dmin, dmax), mode) in enumerate(cases):
        if kind == "bin512":
            # equal parts at bin 512 only, so S(nc) and S(nc + 1) tie
            x = [(0, 0)] * m.BINS
            x[512] = (-(1 << 19), -(1 << 19))
            x[0] = (12345, -999)
        elif kind == "bin1024":
            x = [(0, 0)] * m.BINS
            x[1024] = (32, 0) if mode == "round_tie" else (1, 0)
        elif kind == "bin1":
            # a negative cosine at bin 1, so all five candidates are negative
            x = [(0, 0)] * m.BINS
            x[1] = (-XMAX, 0)
        elif kind == "cos1":
            # S(n) is a multiple of Tc[n], which is 65536 for n = 2047, 0 and 1
            x = [(0, 0)] * m.BINS
            x[1] = (XMAX, 0)
        elif kind == "tone":
            # one bin whose Y peaks at the mode's delay
            hr, hi, _ = sets[ch][TONE_BIN]
            angle = -2 * math.pi * TONE_BIN * tone_peak[mode] / m.POINTS - math.atan2(hi, hr)
            x = [(0, 0)] * m.BINS
            x[TONE_BIN] = (int(round(XMAX * math.cos(angle))), int(round(XMAX * math.sin(angle))))
        elif kind.startswith("w_"):
            x, ex = window_x(kind)
        else:
            x = make_x(kind, ch)
        if ch not in hdrs:
            hdrs[ch] = tune_hdr(ch, x, ex, mode)
        coef = sets[ch]
        h_exp, j_exp, norm_e, norm_m = hdrs[ch]
        yp, yc, yexp = m.product(x, ex, coef, h_exp)
        sx = m.sumx(x, coef)
        # Two passes keep made-up yhat values, so the model decides whether the linear check fires.
        if mode == "tie_peak":
            beats = tie_beats()
        elif mode == "all_negative":
            beats = ysmp_from(yc, 3, force_negative=True)
        else:
            beats = inverse_beats(yp, yexp)
        nc = m.coarse_peak(beats, dmin, dmax)
        amp, chi2, peak, sums = m.result(yc, nc, ex, hdrs[ch], sx)
        rerr = int(any(w in errs[ch] for w in list(range(1, 1025)) + [1025, 1026]))
        values, emax = m.beat_values(beats)
        linear, _ = m.linear_fail(sums[m.REACH], yexp, emax, *values[nc])
        if i in meant and peak != meant[i]:
            sys.exit(f"prep: pass {i} ({mode}) has nc {nc} and n* {peak}, built for n* {meant[i]}")
        fwd = int(mode in ("fwd_fail", "both_fail"))
        inv = int(mode in ("inv_fail", "both_fail"))
        check = int(linear or fwd or inv)
        # any id other than the last one, so ids are reused out of order
        pid = rng.choice([v for v in range(4) if not passes or v != int(passes[-1].split()[0])])
        passes.append(f"{pid} {ch} {dmin} {dmax} {fwd} {inv}")
        for k in m.PAIR_ORDER:
            xlines.append(f"{k} {x[k][0]} {x[k][1]} {ex}")
            blines.append(f"{k} {yp[k][0]} {yp[k][1]} {yexp}")
        for idx, ye, yo, e in beats:
            ylines.append(f"{idx} {ye} {yo} {e}")
        rlines.append(f"{pid} {amp} {chi2} {peak} {rerr} {check}")
        table.append(f"pass {i:2d} ch {ch:2d} {mode:12s} nc {nc:4d} peak {peak:4d} amp {amp:11d} "
                     f"chi2 {chi2:10d} check {check} linear {int(linear)} S {sums}")

    # RESULT ARITHMETIC VECTORS
    # Driven straight into a second lh_of_result, over the whole exponent range and with
    # rounding ties built on purpose.
    alines = []
    kinds = [0] * 4
    attempt = 0
    while len(alines) < ARITH_VECTORS:
        kind = attempt % 4
        attempt += 1
        ex = rng.randrange(-128, 128)
        h_exp = rng.randrange(-128, 128)
        j_exp = rng.randrange(-128, 128)
        norm_e = rng.randrange(-128, 128)
        norm_m = rng.randrange(0, 1 << 24) if rng.random() < 0.9 else 0
        nc = rng.randrange(m.POINTS)
        scale = rng.randrange(0, 58) if kind == 0 else rng.randrange(0, 12)
        sums = [rng.randrange(-(1 << 58), 1 << 58) >> scale for _ in range(CANDS)]
        if rng.random() < 0.2:
            sums[rng.randrange(CANDS)] = sums[rng.randrange(CANDS)]
        if rng.random() < 0.2:
            # a tie of the largest sum, at any distance
            first, second = rng.sample(range(CANDS), 2)
            sums[first] = sums[second] = max(sums)
        sx = rng.randrange(0, 1 << 70) >> rng.randrange(0, 70)
        if kind >= 1:
            # exponents near the useful range, so AMP and CHI2 are rarely clamped
            ex = rng.randrange(-12, 12)
            h_exp = rng.randrange(-40, -5) - ex
            norm_e = rng.randrange(-60, 10)
            sums = [v >> rng.randrange(0, 16) for v in sums] if kind == 1 else sums
            shift = 11 - ex - h_exp
            best = max(sums)
            if kind == 2:
                # S(n*) an exact half after the shift
                limit = 1 << max(58 - shift, 1)
                half = rng.randrange(-limit, limit) | 1
                best = half << (shift - 1)
                sums = [best - rng.randrange(1, 1000) for _ in range(CANDS)]
                at = rng.randrange(CANDS)
                sums[at] = best
                sums[rng.choice([j for j in range(CANDS) if j != at])] = best - rng.randrange(0, 2)
            amp = m.arithmetic(sums, nc, ex, (h_exp, 0, 0, 0), 0)[0]
            t2 = Fraction(amp * amp * norm_m) * Fraction(2) ** norm_e
            e1 = min(norm_e, -1) - rng.randrange(0, 45)
            j_exp = e1 - 2 * ex - 8
            if not -128 <= j_exp < 128:
                continue
            target = t2 + rng.randrange(0, 1 << 31) + Fraction(rng.choice([1, 1, 3]), 2)
            if kind == 3:
                target += Fraction(rng.choice([1, -1]), 2 ** rng.randrange(2, max(3, -e1 + 1)))
            value = target * Fraction(2) ** -e1
            if value.denominator != 1 or not 0 <= value < (1 << 70):
                continue
            sx = int(value)
        hdr = (h_exp, j_exp, norm_e, norm_m)
        amp, chi2, peak, _ = m.arithmetic(sums, nc, ex, hdr, sx)
        kinds[kind] += 1
        assert all(-(1 << 59) <= v < (1 << 59) for v in sums) and sx < (1 << 71)
        alines.append(" ".join(str(v) for v in (ex, h_exp, j_exp, norm_e, norm_m, f"{sx:x}", nc)) + " " +
                      " ".join(f"{v & ((1 << 60) - 1):x}" for v in sums) + f" {amp} {chi2} {peak}")
    print(f"prep: {len(cases)} passes, {len(alines)} arithmetic vectors {kinds}")
    if bound_sweep(SWEEP_FRAMES):
        print("prep: FAIL, the linear check fired on clean frames")
        sys.exit(1)
    (out / "of_arith.txt").write_text(f"{len(alines)}\n" + "\n".join(alines) + "\n")

    # STORE IMAGE
    slines = []
    for ch in range(CHANNELS):
        coef = sets[ch]
        h_exp, j_exp, norm_e, norm_m = hdrs.get(ch, (0, 0, 0, 0))
        words = [pack_bin(*c) for c in coef] + [pack_hdr(h_exp, j_exp, norm_e), norm_m]
        for w, payload in enumerate(words):
            slines.append(f"{ch * SET_STRIDE + w} {payload:013x} {int(w in errs[ch])}")

    (out / "of_cases.txt").write_text("\n".join(table) + "\n")
    (out / "of_store.txt").write_text("\n".join(slines) + "\n")
    (out / "of_passes.txt").write_text(f"{len(passes)}\n" + "\n".join(passes) + "\n")
    (out / "of_xbin.txt").write_text("\n".join(xlines) + "\n")
    (out / "of_ysmp.txt").write_text("\n".join(ylines) + "\n")
    (out / "of_ybin_exp.txt").write_text("\n".join(blines) + "\n")
    (out / "of_res_exp.txt").write_text("\n".join(rlines) + "\n")


if __name__ == "__main__":
    main()
