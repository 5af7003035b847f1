import pathlib
import sys

import numpy as np

sys.dont_write_bytecode = True
HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "fft"))
import energy_ref as ref  # noqa: E402
import fft_model as model  # noqa: E402

N = model.N
N2 = 2 * N
X_MIN, X_MAX = -(1 << 14), (1 << 14) - 1
S_MIN, S_MAX = -(1 << 13), (1 << 13) - 1
SEED = 20261221
RESET_PASS = 20  # the testbench resets while this pass leaves the split


def pair_order():
    order = [0, N]
    for k in range(1, N // 2):
        order += [k, N - k]
    return np.array(order + [N // 2])


def remove_baseline(samples):
    samples = np.clip(np.rint(samples), S_MIN, S_MAX).astype(np.int64)
    base = int(samples[:512].sum()) >> 9
    return samples - base


def pulse(rng, amplitude, baseline, noise, rise, fall, start):
    n = np.arange(N2)
    t = np.maximum(n - start, 0)
    shape = np.where(n >= start, np.exp(-t / fall) - np.exp(-t / rise), 0.0)
    return remove_baseline(baseline + amplitude * shape / shape.max() + rng.normal(0, noise, N2))


def clean_frames(rng, count):
    frames = [
        ("zeros", np.zeros(N2, dtype=np.int64)),
        ("single_lsb", np.eye(1, N2, 901, dtype=np.int64)[0]),
        ("dc_full", np.full(N2, X_MAX, dtype=np.int64)),
        ("impulse_full", np.eye(1, N2, 0, dtype=np.int64)[0] * X_MIN),
        ("nyquist", np.where(np.arange(N2) % 2 == 0, X_MAX, X_MIN)),
        ("square_full", np.where((np.arange(N2) // 64) % 2 == 0, X_MAX, X_MIN)),
    ]
    # These two saturate a normalizer, the first in the forward and the second in the inverse
    # with the first filter set.
    tone = 10152 * np.cos(2 * np.pi * (727 * np.arange(N2) + 1189) / N2)
    frames.append(("tone_sat", np.rint(tone).astype(np.int64)))
    noise = np.random.default_rng(744373763).normal(0, 512, N2)
    frames.append(("noise_sat", np.clip(np.rint(noise), X_MIN, X_MAX).astype(np.int64)))
    kinds = ("noise", "pulse_tiny", "pulse_full", "pulse", "tone")
    while len(frames) < count:
        kind = kinds[len(frames) % len(kinds)]
        base = rng.uniform(-6000, 2000)
        start = int(rng.integers(520, 1400))
        if kind == "noise":
            sigma = 2.0 ** rng.uniform(-1, 12)
            x = remove_baseline(base + rng.normal(0, sigma, N2))
        elif kind == "pulse_tiny":
            x = pulse(rng, rng.uniform(3, 40), base, rng.uniform(0.5, 3), rng.uniform(2, 20),
                      rng.uniform(30, 400), start)
        elif kind == "pulse_full":
            base = rng.uniform(-6000, -2000)
            x = pulse(rng, S_MAX - base - 50, base, rng.uniform(1, 10), rng.uniform(2, 20),
                      rng.uniform(30, 400), start)
        elif kind == "pulse":
            x = pulse(rng, 10 ** rng.uniform(1.5, 3.8), base, rng.uniform(1, 40), rng.uniform(2, 20),
                      rng.uniform(30, 400), start)
        else:
            f = rng.uniform(0, N)
            a = 2.0 ** rng.uniform(0, 13.9)
            x = np.rint(a * np.cos(2 * np.pi * f * np.arange(N2) / N2 + rng.uniform(0, 6))).astype(np.int64)
        frames.append((kind, x))
    for name, x in frames:
        assert x.shape == (N2,) and x.min() >= X_MIN and x.max() <= X_MAX, name
    return frames


def filter_sets(rng):
    n = np.arange(N2)
    t = np.maximum(n - 512, 0)
    template = np.where(n >= 512, np.exp(-t / 250.0) - np.exp(-t / 12.5), 0.0)
    spec = np.conj(np.fft.rfft(template))
    h0 = 60000 * spec / np.abs(spec).max()
    h1 = rng.integers(-2000, 2001, N + 1) + 1j * rng.integers(-2000, 2001, N + 1)
    sets = []
    for h, h_exp in ((h0, -8), (h1, 0)):
        h_re = np.rint(h.real).astype(np.int64)
        h_im = np.rint(h.imag).astype(np.int64)
        h_re[0] = h_im[0] = h_im[N] = 0
        sets.append((h_re, h_im, h_exp))
    return sets


def run_pass(x, hset):
    """Port data of one clean pass, in port order."""
    h_re, h_im, h_exp = hset
    x_re, x_im, e_x = model.forward(x)
    y_re, y_im = model.product(x_re, x_im, h_re, h_im)
    e_y = e_x + h_exp + 16
    inv = model.inverse(y_re, y_im, e_y)
    order = pair_order()
    return {
        "x_even": x[0::2].copy(), "x_odd": x[1::2].copy(),
        "bins": order, "x_re": x_re[order], "x_im": x_im[order], "x_exp": np.full(N + 1, e_x),
        "y_re": y_re[order], "y_im": y_im[order], "y_exp": np.full(N + 1, e_y),
        "idx": inv["idx"], "o_even": inv["y_even"].copy(), "o_odd": inv["y_odd"].copy(),
        "o_exp": inv["exp"].copy(),
    }


def verdicts(p):
    fwd = ref.forward(p["x_even"], p["x_odd"], p["x_re"], p["x_im"], p["bins"], p["x_exp"])
    inv = ref.inverse(p["y_re"], p["y_im"], p["bins"], p["y_exp"], p["o_even"], p["o_odd"], p["o_exp"])
    return fwd, inv


def linear_verdict(p):
    return ref.linear(p["x_even"], p["x_odd"], p["x_re"], p["x_im"], p["bins"], p["x_exp"])


def linear_state(p):
    """Excess 2 |P_j - C_j| - (2 Tl + A_j) of every checkpoint, with the edge and range rules."""
    x = np.empty(N2, dtype=np.int64)
    x[0::2], x[1::2] = p["x_even"], p["x_odd"]
    sx = int(np.sum(x * x))
    e_x = int(p["x_exp"][0])
    sums, total = ref.linear_sums(p["x_re"], p["x_im"], p["bins"])
    tol = ref.linear_bound(sx, e_x)
    excess = []
    for j, n in enumerate(ref.LIN_POINTS):
        bound = 2 * tol + (0 if n == 0 else total)
        excess.append(2 * abs(sums[j] - int(x[n]) * 2 ** (27 - e_x)) - bound)
    return excess


def changed(p, changes):
    q = dict(p)
    for part, pos, delta in changes:
        q[part] = q[part].copy()
        q[part][pos] += delta
    return q


def flip(value, bit, width):
    raw = (int(value) ^ (1 << bit)) & ((1 << width) - 1)
    return raw - (1 << width) if raw >> (width - 1) else raw


def flip_shares(rng, passes):
    """Share of single mantissa-bit flips of X and of o that move the energy past the tolerance."""
    x_fail = x_all = o_fail = o_all = 0
    for p in passes:
        (_, sx, big_x, e_x, _), (_, ein, eo, _) = verdicts(p)
        e_y = int(p["y_exp"][0])
        span = int(p["o_exp"].max()) - e_y
        for _ in range(24):
            pos = int(rng.integers(0, N + 1))
            w = 1 if p["bins"][pos] in (0, N) else 2
            part = ("x_re", "x_im")[int(rng.integers(0, 2))]
            old = int(p[part][pos])
            for bit in range(21):
                new = flip(old, bit, 21)
                x_fail += ref.forward_compare(sx, big_x + w * (new * new - old * old), e_x)[0]
                x_all += 1
            pos = int(rng.integers(0, N))
            part, other = (("o_even", "o_odd"), ("o_odd", "o_even"))[int(rng.integers(0, 2))]
            old = int(p[part][pos])
            keep = int(p[other][pos]) ** 2
            d = int(p["o_exp"][pos]) - e_y
            for bit in range(18):
                new = flip(old, bit, 18)
                moved = eo - ref.term(keep + old * old, d) + ref.term(keep + new * new, d)
                o_fail += ref.inverse_compare(ein, moved, span)[0]
                o_all += 1
    return x_fail, x_all, o_fail, o_all


def linear_flip_shares(passes):
    """Per bit of X, the flips of every bin and both parts that fail the linear rules."""
    failing = np.zeros((3, 21), dtype=np.int64)  # linear, energy, either
    total = np.zeros(21, dtype=np.int64)
    for p in passes:
        k = p["bins"].astype(np.int64)
        w = np.where((k == 0) | (k == N), 1, 2)
        x = np.empty(N2, dtype=np.int64)
        x[0::2], x[1::2] = p["x_even"], p["x_odd"]
        e_x = int(p["x_exp"][0])
        assert -20 <= e_x <= ref.FWD_EXP_MAX
        sums, big_a = ref.linear_sums(p["x_re"], p["x_im"], p["bins"])
        sx = int(np.sum(x * x))
        tol = ref.linear_bound(sx, e_x)
        big_x = ref.weighted(p["x_re"], p["x_im"], p["bins"])
        for part, table, sign in (("x_re", ref.TC, 1), ("x_im", ref.TS, -1)):
            old = p[part].astype(np.int64)
            for bit in range(21):
                new = np.array([flip(v, bit, 21) for v in old], dtype=np.int64)
                moved_a = big_a + w * (np.abs(new) - np.abs(old))
                fail = np.zeros(N + 1, dtype=bool)
                if part == "x_im":
                    fail |= ((k == 0) | (k == N)) & (new != 0)
                for j, n in enumerate(ref.LIN_POINTS):
                    dev = sums[j] - int(x[n]) * 2 ** (27 - e_x) + sign * w * (new - old) * table[(k * n) % N2]
                    fail |= 2 * np.abs(dev) > 2 * tol + (0 if n == 0 else moved_a)
                energy = np.array([ref.forward_compare(sx, big_x + int(m), e_x)[0]
                                   for m in w * (new * new - old * old)])
                failing[:, bit] += [int(fail.sum()), int(energy.sum()), int((fail | energy).sum())]
                total[bit] += N + 1
    return failing, total


def forward_flipped(x, k, part, bit):
    """X and E_X with one bit of FFT output bin k flipped before the bins are aligned."""
    x = np.asarray(x, dtype=np.int64)
    out_re, out_im, out_e = model.complex_fft(x[0::2] << 3, x[1::2] << 3, -3)
    out = out_re if part == "re" else out_im
    pos = int(model.BITREV[k])
    out[pos] = flip(out[pos], bit, model.MANT_BITS)
    pos = model.BITREV
    big_e = int(out_e.max())
    za_re = model.rhe(out_re[pos], big_e - out_e[pos])
    za_im = model.rhe(out_im[pos], big_e - out_e[pos])
    kk = np.arange(N + 1) % N
    mk = (-np.arange(N + 1)) % N
    fo_re, fo_im = za_re[kk] - za_re[mk], za_im[kk] + za_im[mk]
    p_re, p_im = model.cmul(fo_re, fo_im, *model.w2048(np.arange(N + 1)))
    return za_re[kk] + za_re[mk] + p_im, za_im[kk] - za_im[mk] - p_re, big_e - 1


def slow_pulse_example():
    """The slow pulse with bits 14 to 17 of Im of FFT output bin 5 flipped, as verdict lines."""
    rng = np.random.default_rng(5)
    rise, fall = 12.5, 250.0
    x = pulse(rng, 2000.0, 0.0, 1.2, rise, fall, 512)
    order = pair_order()
    rows = []
    for bit in (14, 15, 16, 17):
        x_re, x_im, e_x = forward_flipped(x, 5, "im", bit)
        p = {"x_even": x[0::2], "x_odd": x[1::2], "bins": order, "x_re": x_re[order],
             "x_im": x_im[order], "x_exp": np.full(N + 1, e_x)}
        energy, sx, big_x, _, tol = ref.forward(p["x_even"], p["x_odd"], p["x_re"], p["x_im"], p["bins"],
                                                p["x_exp"])
        ratio = abs(big_x * 2.0 ** (2 * e_x - 11) - sx) / (tol / 4096.0)
        fail, worst = linear_verdict(p)
        rows.append((bit, e_x, bool(energy), ratio, bool(fail), worst))
    return rows


def bisect(passes_at, lo, hi):
    """Smallest value in (lo, hi] that fails, with lo passing and hi failing."""
    while hi - lo > 1:
        mid = (lo + hi) // 2
        if passes_at(mid):
            lo = mid
        else:
            hi = mid
    return hi


def boundary_passes(p):
    """Pairs of passes one LSB either side of the tolerance, for X, o and Yp."""
    (_, sx, big_x, e_x, _), (_, ein, eo, _) = verdicts(p)
    e_y = int(p["y_exp"][0])
    span = int(p["o_exp"].max()) - e_y
    out = []

    def with_value(key, pos, value):
        q = dict(p)
        q[key] = p[key].copy()
        q[key][pos] = value
        return q

    # X: the largest bin raised until the energy is too high, and lowered until too low
    pos = int(np.argmax(np.abs(p["x_re"])))
    old = abs(int(p["x_re"][pos]))
    sign = 1 if p["x_re"][pos] >= 0 else -1
    w = 1 if p["bins"][pos] in (0, N) else 2

    def x_passes(v):
        return not ref.forward_compare(sx, big_x + w * (v * v - old * old), e_x)[0]

    top = (1 << 20) - 1
    if not x_passes(top):
        v = bisect(x_passes, old, top)
        out += [with_value("x_re", pos, sign * (v - 1)), with_value("x_re", pos, sign * v)]
    if not x_passes(0):
        v = bisect(lambda t: x_passes(old - t), 0, old)
        out += [with_value("x_re", pos, sign * (old - v + 1)), with_value("x_re", pos, sign * (old - v))]

    # o: the largest output sample, both ways
    power = p["o_even"].astype(np.int64) ** 2 + p["o_odd"].astype(np.int64) ** 2
    pos = int(np.argmax(power * 4.0 ** p["o_exp"]))
    old = abs(int(p["o_even"][pos]))
    sign = 1 if p["o_even"][pos] >= 0 else -1
    keep = int(p["o_odd"][pos]) ** 2
    d = int(p["o_exp"][pos]) - e_y

    def o_passes(v):
        moved = eo - ref.term(keep + old * old, d) + ref.term(keep + v * v, d)
        return not ref.inverse_compare(ein, moved, span)[0]

    top = (1 << 17) - 1
    if not o_passes(top):
        v = bisect(o_passes, old, top)
        out += [with_value("o_even", pos, sign * (v - 1)), with_value("o_even", pos, sign * v)]
    if not o_passes(0):
        v = bisect(lambda t: o_passes(old - t), 0, old)
        out += [with_value("o_even", pos, sign * (old - v + 1)), with_value("o_even", pos, sign * (old - v))]

    # Yp: the largest bin raised until the input energy is too high
    pos = int(np.argmax(np.abs(p["y_re"])))
    old = abs(int(p["y_re"][pos]))
    sign = 1 if p["y_re"][pos] >= 0 else -1
    w = 1 if p["bins"][pos] in (0, N) else 2
    sy = ein >> 9

    def y_passes(v):
        return not ref.inverse_compare((sy + w * (v * v - old * old)) << 9, eo, span)[0]

    top = (1 << 22) - 1
    if not y_passes(top):
        v = bisect(y_passes, old, top)
        out += [with_value("y_re", pos, sign * (v - 1)), with_value("y_re", pos, sign * v)]
    return out


def two_squares(total, weight, limit):
    """a, b with weight a^2 + b^2 = total and both below limit, or None."""
    if total < 0:
        return None
    top = min(int(np.sqrt(total / weight)) + 1, limit - 1)
    a = np.arange(top, max(top - (1 << 22), -1), -1, dtype=np.int64)
    rest = total - weight * a * a
    a, rest = a[rest >= 0], rest[rest >= 0]
    b = np.rint(np.sqrt(rest.astype(np.float64))).astype(np.int64)
    hit = np.nonzero((b * b == rest) & (b < limit))[0]
    return None if len(hit) == 0 else (int(a[hit[0]]), int(b[hit[0]]))


def output_with_term(term, d):
    """An output pair whose power, shifted by d octave pairs and truncated, equals term."""
    if d >= 0:
        if term % (4**d):
            return None
        return two_squares(term >> (2 * d), 1, 1 << 17)
    k = 4 ** (-d)
    for a in range(min(ref.math.isqrt((term + 1) * k - 1), (1 << 17) - 1), -1, -1):
        lo, hi = term * k - a * a, (term + 1) * k - a * a
        b = ref.math.isqrt(max(lo, 0))
        b += b * b < lo
        if b * b < hi and b < (1 << 17):
            return a, b
        if a < ref.math.isqrt(term * k) - 64:
            return None
    return None


def equality_passes(p):
    """Passes whose energy lies exactly on a bound of the tolerance and one unit beyond it."""
    (_, sx, big_x, e_x, tol), (_, ein, eo, tol_i) = verdicts(p)
    out = []

    # X: SX on each bound, with the largest bin and the imaginary part of X[0] as free values
    u = max(-2 * e_x - 1, 0)
    pos = 2 + int(np.argmax(np.abs(p["x_re"][2:])))
    assert p["bins"][0] == 0 and max(2 * e_x + 1, 0) == 0
    rest = big_x - 2 * int(p["x_re"][pos]) ** 2 - int(p["x_im"][0]) ** 2
    for target in ((sx * 4096 + tol) << u, ((sx * 4096 + tol) << u) + 1,
                   (sx * 4096 - tol) << u, ((sx * 4096 - tol) << u) - 1):
        pair = two_squares(target - rest, 2, 1 << 20)
        if pair is None:
            continue
        q = dict(p)
        q["x_re"], q["x_im"] = p["x_re"].copy(), p["x_im"].copy()
        q["x_re"][pos], q["x_im"][0] = pair
        out.append(q)

    # o: the largest output sets the sum coarsely, one with a negative offset finishes it
    e_y = int(p["y_exp"][0])
    d = p["o_exp"].astype(np.int64) - e_y
    power = p["o_even"].astype(np.int64) ** 2 + p["o_odd"].astype(np.int64) ** 2
    terms = [ref.term(int(w), int(k)) for w, k in zip(power, d)]
    big = int(np.argmax(terms))
    fine_pick = [m for m in range(N) if d[m] < 0 and m != big]
    fine = max(fine_pick, key=lambda m: d[m])
    fine_max = ref.term(1 << 34, int(d[fine]))
    rest = eo - terms[big] - terms[fine]
    for target in (ein + tol_i, ein + tol_i + 1, ein - tol_i, ein - tol_i - 1):
        need = target - rest
        found = None
        coarse = max(need - fine_max // 2, 0) >> (2 * max(int(d[big]), 0))
        a = ref.math.isqrt(coarse)
        for a1 in range(a, max(a - 4096, -1), -1):
            t1 = ref.term(a1 * a1, int(d[big]))
            if 0 <= need - t1 <= fine_max:
                pair = output_with_term(need - t1, int(d[fine]))
                if pair is not None and a1 < (1 << 17):
                    found = (a1, pair)
                    break
        if found is None:
            continue
        q = dict(p)
        q["o_even"], q["o_odd"] = p["o_even"].copy(), p["o_odd"].copy()
        q["o_even"][big], q["o_odd"][big] = found[0], 0
        q["o_even"][fine], q["o_odd"][fine] = found[1]
        out.append(q)
    return out


def weights(j, part):
    """|table value| of checkpoint j for bins 1..1023 and the largest over the others."""
    k = np.arange(1, N)
    table = model.TC if part == "x_re" else model.TS
    w = np.abs(table[(np.outer(ref.LIN_POINTS, k)) % N2])
    others = np.delete(w, j, axis=0).max(axis=0)
    return k, w[j], others


def linear_boundary(p, j):
    """Two passes either side of the linear bound of checkpoint j, or none.

    A coarse move of one bin brings P_j to within one step of the bound. For an odd n_j a bin
    with a small table value then narrows the gap, and a move of the real parts of bins 0 and
    1024 with bin 512, or with bins 1 and 1023, that leaves every P unchanged raises A until the
    bound is met."""
    bins = list(p["bins"])
    if j == 0:
        coarse = ("x_re", bins.index(N // 2))
    else:
        k, own, others = weights(j, "x_im")
        coarse = ("x_im", bins.index(int(k[np.argmax(own - others)])))

    def excess(q):
        return linear_state(q)[j]

    def cross(q, part, pos, limit):
        """Largest move of one part that keeps checkpoint j passing, in the direction that fails it."""
        lo_step = changed(q, [(part, pos, 1)])
        sign = 1 if excess(lo_step) > excess(changed(q, [(part, pos, -1)])) else -1
        lo, hi = 0, 1
        while excess(changed(q, [(part, pos, sign * hi)])) <= 0:
            lo, hi = hi, 2 * hi
            if hi > limit:
                return None
        while hi - lo > 1:
            mid = (lo + hi) // 2
            if excess(changed(q, [(part, pos, sign * mid)])) <= 0:
                lo = mid
            else:
                hi = mid
        return changed(q, [(part, pos, sign * lo)]), changed(q, [(part, pos, sign * hi)])

    found = cross(p, *coarse, 1 << 18)
    if found is None:
        return []
    below, above = found
    if j > 0:
        k, own, others = weights(j, "x_im")
        pick = np.nonzero((own > 0) & (own < 1200))[0]
        k2 = int(k[pick[np.argmin(others[pick])]])
        found = cross(below, "x_im", bins.index(k2), 1 << 12)
        if found is None:
            return []
        below, above = found
        # Two moves that leave every P unchanged, the one that lowers the excess least is used.
        mid = bins.index(N // 2)
        neutral = [[("x_re", 0, -1), ("x_re", 1, -1), ("x_re", mid, 1)],
                   [("x_re", 0, -2), ("x_re", 1, -2), ("x_re", 2, 1), ("x_re", 3, 1)]]
        options = []
        for moves in neutral:
            for sign in (1, -1):
                moves_s = [(part, pos, sign * d) for part, pos, d in moves]
                drop = excess(above) - excess(changed(above, moves_s))
                if drop > 0:
                    options.append((drop, moves_s))
        if options:
            moves = min(options, key=lambda o: o[0])[1]
            step = above
            for _ in range(1 << 12):
                nxt = changed(step, moves)
                if excess(nxt) <= 0:
                    below, above = nxt, step
                    break
                step = nxt
    pair = [below, above]
    lin = [linear_verdict(q)[0] for q in pair]
    energy = [verdicts(q)[0][0] for q in pair]
    others_ok = all(e <= 0 for i, e in enumerate(linear_state(below)) if i != j)
    if lin != [False, True] or any(energy) or not others_ok:
        return []
    return pair


def rule_passes(frames, hsets):
    """Passes that fail only by the exponent rules, with energies that agree."""
    out = []
    # E_X above the range, with X scaled to keep its energy
    p = run_pass(frames[2][1], hsets[1])
    e_x = int(p["x_exp"][0])
    shift = 9 - e_x
    p["x_re"] = model.rhe(p["x_re"], shift)
    p["x_im"] = model.rhe(p["x_im"], shift)
    p["x_exp"] = np.full(N + 1, 9)
    out.append(p)
    # E_X below the range
    p = run_pass(frames[1][1], hsets[1])
    e_x = int(p["x_exp"][0])
    shift = e_x + 25
    p["x_re"] = p["x_re"] << shift
    p["x_im"] = p["x_im"] << shift
    p["x_exp"] = np.full(N + 1, -25)
    out.append(p)
    # one empty output sample far above E_Y
    p = run_pass(frames[9][1], hsets[0])
    power = p["o_even"].astype(np.int64) ** 2 + p["o_odd"].astype(np.int64) ** 2
    pos = int(np.argmin(power))
    p["o_even"][pos] = 0
    p["o_odd"][pos] = 0
    p["o_exp"][pos] = int(p["y_exp"][0]) + ref.INV_SPAN + 1
    out.append(p)
    return out


def main():
    build = pathlib.Path(sys.argv[1])
    rng = np.random.default_rng(SEED)
    hsets = filter_sets(rng)
    frames = clean_frames(rng, 60)

    # CLEAN MARGIN
    margin_f = margin_i = margin_l = 0.0
    worst_f = worst_i = worst_l = ""
    clean_fail = []
    clean = []
    for name, x in frames:
        for s in (0, 1):
            p = run_pass(x, hsets[s])
            (ff, sx, big_x, e_x, tol), (fi, ein, eo, tol_i) = verdicts(p)
            fl, ratio_l = linear_verdict(p)
            if ff or fi or fl:
                clean_fail.append(f"{name} set {s}")
            if ratio_l > margin_l:
                margin_l, worst_l = ratio_l, f"{name} set {s}"
            ex = big_x * 2.0 ** (2 * e_x - 11)
            ratio_f = abs(ex - sx) / (tol / 4096.0)
            ratio_i = abs(eo - ein) / tol_i
            if ratio_f > margin_f:
                margin_f, worst_f = ratio_f, f"{name} set {s}"
            if ratio_i > margin_i:
                margin_i, worst_i = ratio_i, f"{name} set {s}"
            clean.append((name, s, p))

    # TESTBENCH PASSES
    # Every clean pass, with single flips in X, Yp, o and the exponents placed among them, then
    # passes one LSB either side of each tolerance and passes that break an exponent rule. The
    # passes that the reset drops are run again at the end with new ids.
    plan = [(f, s, None) for f in range(len(frames)) for s in (0, 1)]
    flips = [("x", b) for b in (0, 6, 12, 16, 18, 19, 20, 20)] + \
            [("y", b) for b in (0, 8, 14, 19, 20, 21, 22, 22)] + \
            [("o", b) for b in (0, 5, 10, 14, 15, 16, 17, 17)] + \
            [("xe", 0), ("ye", 0), ("oe", 2)]
    # every bit of both parts of X, twice each at random bins
    flips += [(part, b) for part in ("xr", "xi") for b in range(21) for _ in range(2)]
    for target, bit in flips:
        f = int(rng.choice(np.arange(8, len(frames))))
        plan.insert(int(rng.integers(4, len(plan))), (f, int(rng.integers(0, 2)), (target, bit)))
    edge = []
    for f in (9, 10, 11, 12, 13):
        edge += boundary_passes(run_pass(frames[f][1], hsets[f % 2]))
    for f in (8, 11, 16, 20, 21):
        edge += equality_passes(run_pass(frames[f][1], hsets[0]))
    edge += rule_passes(frames, hsets)
    lin_edge = []
    for f in (9, 10, 11, 12, 14, 15):
        for j in range(len(ref.LIN_POINTS)):
            lin_edge += linear_boundary(run_pass(frames[f][1], hsets[0]), j)
    edge += lin_edge
    plan += [(None, None, q) for q in edge]
    plan += plan[RESET_PASS - 1:RESET_PASS + 2]
    # The first pass after the reset is the full-scale impulse, whose energy sits in its first
    # beat, so a lost beat fails it.
    plan.insert(RESET_PASS + 2, (3, 0, None))

    lines = [f"{len(plan)}"]
    expect = []
    parts = []
    kinds = []
    keys = []
    for n, (f, s, fault) in enumerate(plan):
        if f is None:
            p = fault
        else:
            p = run_pass(frames[f][1], hsets[s])
        if f is not None and fault is not None:
            target, bit = fault
            if target in ("xr", "xi"):
                pos = int(rng.integers(0, N + 1))
                part = "x_re" if target == "xr" else "x_im"
                p[part] = p[part].copy()
                p[part][pos] = flip(p[part][pos], bit, 21)
            elif target in ("x", "y"):
                pos = int(rng.integers(0, N + 1))
                part = f"{target}_{('re', 'im')[int(rng.integers(0, 2))]}"
                p[part] = p[part].copy()
                p[part][pos] = flip(p[part][pos], bit, 21 if target == "x" else 23)
            elif target == "o":
                # flip where the output is large, so that high bits matter
                pos = int(np.argmax(np.abs(p["o_even"]) + np.abs(p["o_odd"])))
                part = ("o_even", "o_odd")[int(rng.integers(0, 2))]
                p[part] = p[part].copy()
                p[part][pos] = flip(p[part][pos], bit, 18)
            else:
                # an exponent upset on one beat
                key = {"xe": "x_exp", "ye": "y_exp", "oe": "o_exp"}[target]
                pos = int(rng.integers(1, len(p[key])))
                p[key] = p[key].copy()
                p[key][pos] = p[key][pos] + (1 << bit)
        (fe, *_), (fi, *_) = verdicts(p)
        fl = linear_verdict(p)[0]
        ff = fe or fl
        expect.append((int(ff), int(fi)))
        parts.append((int(fe), int(fl)))
        kinds.append("clean" if fault is None else "fault")
        keys.append(-1 if fault is not None else 2 * f + s)
        lines.append(f"{n % 4} {int(ff)} {int(fi)} {int(fe)} {int(fl)}")
        lines += [f"{a} {b}" for a, b in zip(p["x_even"], p["x_odd"])]
        lines += [f"{k} {a} {b} {e}" for k, a, b, e in zip(p["bins"], p["x_re"], p["x_im"], p["x_exp"])]
        lines += [f"{k} {a} {b} {e}" for k, a, b, e in zip(p["bins"], p["y_re"], p["y_im"], p["y_exp"])]
        lines += [f"{k} {a} {b} {e}" for k, a, b, e in zip(p["idx"], p["o_even"], p["o_odd"], p["o_exp"])]
    (build / "passes.txt").write_text("\n".join(lines) + "\n")

    x_fail, x_all, o_fail, o_all = flip_shares(rng, [p for _, _, p in clean[:80]])
    lin_fail, lin_all = linear_flip_shares([p for _, _, p in clean[16:80:2]])
    example = slow_pulse_example()
    stats = [
        f"clean passes {len(clean)}, failing {len(clean_fail)}" + "".join(f", {c}" for c in clean_fail),
        f"forward margin {margin_f:.4f} of the tolerance ({worst_f})",
        f"inverse margin {margin_i:.4f} of the tolerance ({worst_i})",
        f"X flips past the tolerance {x_fail} of {x_all} ({100.0 * x_fail / x_all:.1f}%)",
        f"o flips past the tolerance {o_fail} of {o_all} ({100.0 * o_fail / o_all:.1f}%)",
        f"testbench passes {len(plan)}, expected forward fails {sum(e[0] for e in expect)},"
        f" inverse fails {sum(e[1] for e in expect)}",
        f"linear margin {margin_l:.4f} of the tolerance ({worst_l})",
        f"expected forward fails by energy {sum(e[0] for e in parts)}, by the linear rules"
        f" {sum(e[1] for e in parts)}, linear boundary passes {len(lin_edge)}",
    ]
    for row, name in enumerate(("the linear rules", "the energy check", "either")):
        stats.append(f"X flips failing {name}, by bit: "
                     + " ".join(f"{b}:{100.0 * f / t:.1f}%" for b, (f, t) in enumerate(zip(lin_fail[row], lin_all))))
        stats.append(f"X flips failing {name} {int(lin_fail[row].sum())} of {int(lin_all.sum())}"
                     f" ({100.0 * lin_fail[row].sum() / lin_all.sum():.1f}%)")
    stats += [f"slow pulse, Im of FFT bin 5 bit {b}: E_X {e}, energy fail {int(fe)} at {r:.2f} of its"
              f" tolerance, linear fail {int(fl)} at {w:.2f} of the linear bound" for b, e, fe, r, fl, w in example]
    (build / "stats.txt").write_text("\n".join(stats) + "\n")
    np.savez(build / "expect.npz", expect=np.array(expect), kinds=np.array(kinds), keys=np.array(keys),
             clean_fail=len(clean_fail), margin_f=margin_f, margin_i=margin_i, margin_l=margin_l,
             parts=np.array(parts), example=np.array([r[4] for r in example]))


if __name__ == "__main__":
    main()
