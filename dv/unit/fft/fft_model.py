import numpy as np

N = 1024
MANT_BITS = 18
NORM_BITS = 17
TW_FRAC = 16

_angle = 2 * np.pi * np.arange(2 * N) / (2 * N)
TC = np.rint(65536 * np.cos(_angle)).astype(np.int64)
TS = np.rint(65536 * np.sin(_angle)).astype(np.int64)
BITREV = np.array([int(f"{p:010b}"[::-1], 2) for p in range(N)], dtype=np.int64)


def rhe(v, s):
    """v / 2^s to nearest, ties to even; s may be an array, and s = 0 leaves v."""
    v = np.asarray(v, dtype=np.int64)
    s = np.minimum(np.broadcast_to(np.asarray(s, dtype=np.int64), v.shape), 62)
    floor = v >> s
    rem = v - (floor << s)
    half = np.where(s > 0, np.int64(1) << np.maximum(s - 1, 0), 0)
    up = (s > 0) & ((rem > half) | ((rem == half) & ((floor & 1) == 1)))
    return floor + up.astype(np.int64)


def q(v):
    return np.where(v >= 0, v, -v - 1)


def sat(v, width):
    lo = -(1 << (width - 1))
    hi = (1 << (width - 1)) - 1
    return np.clip(v, lo, hi)


def w2048(i):
    i = np.asarray(i) % (2 * N)
    return TC[i], -TS[i]


def cmul(a_re, a_im, w_re, w_im):
    re = a_re * w_re - a_im * w_im
    im = a_re * w_im + a_im * w_re
    return rhe(re, TW_FRAC), rhe(im, TW_FRAC)


def normalize(re, im, exp):
    """Normalize the rows of re and im, one sub-block per row."""
    peak = np.bitwise_or.reduce(q(re) | q(im), axis=1)
    length = np.array([int(p).bit_length() for p in peak], dtype=np.int64)
    sh = np.where(peak == 0, 0, length - NORM_BITS)[:, None]
    right = sh > 0
    left = np.maximum(-sh, 0)
    re_n = np.where(right, sat(rhe(re, np.maximum(sh, 0)), MANT_BITS), re << left)
    im_n = np.where(right, sat(rhe(im, np.maximum(sh, 0)), MANT_BITS), im << left)
    return re_n, im_n, exp + sh[:, 0]


def complex_fft(re, im, exp, noise=None):
    """Pipeline FFT of one frame; returns stream-order mantissas and per-sample exponents.

    When noise is a list, the expected rounding noise energy at the output, in value units, is
    appended to it.
    """
    re = np.asarray(re, dtype=np.int64).reshape(1, N)
    im = np.asarray(im, dtype=np.int64).reshape(1, N)
    exps = np.array([exp], dtype=np.int64)
    for stage in range(1, 6):
        span = N >> (2 * (stage - 1))
        half, quarter = span // 2, span // 4
        a_re, a_im = re, im
        u_re = np.concatenate([a_re[:, :half] + a_re[:, half:], a_re[:, :half] - a_re[:, half:]], axis=1)
        u_im = np.concatenate([a_im[:, :half] + a_im[:, half:], a_im[:, :half] - a_im[:, half:]], axis=1)
        rot = slice(3 * quarter, span)
        u_re[:, rot], u_im[:, rot] = u_im[:, rot].copy(), -u_re[:, rot]
        v_re = np.empty_like(u_re)
        v_im = np.empty_like(u_im)
        for h in (0, 1):
            o = h * half
            lo = slice(o, o + quarter)
            hi = slice(o + quarter, o + half)
            v_re[:, lo] = u_re[:, lo] + u_re[:, hi]
            v_im[:, lo] = u_im[:, lo] + u_im[:, hi]
            v_re[:, hi] = u_re[:, lo] - u_re[:, hi]
            v_im[:, hi] = u_im[:, lo] - u_im[:, hi]
        if stage < 5:
            i = np.arange(quarter)
            for r, f in enumerate((0, 2, 1, 3)):
                cols = slice(r * quarter, (r + 1) * quarter)
                w_re, w_im = w2048(i * f * 2048 // span)
                v_re[:, cols], v_im[:, cols] = cmul(v_re[:, cols], v_im[:, cols], w_re, w_im)
        e_blocks = exps
        e_in = np.repeat(e_blocks, 4)
        re, im, exps = normalize(v_re.reshape(-1, quarter), v_im.reshape(-1, quarter), e_in)
        if noise is not None:
            gain = 4.0 ** (5 - stage)
            energy = 0.0
            if stage < 5:
                # every sample of quarters 1 to 3 except the first has a rounded twiddle product
                energy += 3 * (quarter - 1) * 2 * np.sum(4.0 ** e_blocks) / 12
            shifted = exps > e_in
            energy += np.sum(np.where(shifted, quarter * 2 * 4.0 ** exps / 12, 0.0))
            noise.append(energy * gain)
    return re.reshape(N), im.reshape(N), exps


def forward(x):
    """2,048 real samples to X[0..1024] mantissas and E_X."""
    x = np.asarray(x, dtype=np.int64)
    out_re, out_im, out_e = complex_fft(x[0::2] << 3, x[1::2] << 3, -3)
    pos = BITREV  # bin k sits at stream position bitrev10(k)
    big_e = int(out_e.max())
    za_re = rhe(out_re[pos], big_e - out_e[pos])
    za_im = rhe(out_im[pos], big_e - out_e[pos])
    k = np.arange(N + 1)
    kk = k % N
    mk = (-k) % N
    fe_re = za_re[kk] + za_re[mk]
    fe_im = za_im[kk] - za_im[mk]
    fo_re = za_re[kk] - za_re[mk]
    fo_im = za_im[kk] + za_im[mk]
    p_re, p_im = cmul(fo_re, fo_im, *w2048(k))
    return fe_re + p_im, fe_im - p_re, big_e - 1


def product(x_re, x_im, h_re, h_im):
    h_re = np.array(h_re, dtype=np.int64)
    h_im = np.array(h_im, dtype=np.int64)
    h_re[0] = 0
    h_im[0] = 0
    re = x_re * h_re - x_im * h_im
    im = x_re * h_im + x_im * h_re
    return rhe(re, 16), rhe(im, 16)


def inverse(y_re, y_im, e_y):
    """Yp[0..1024] with exponent E_Y to the ysmp stream: idx, y_even, y_odd, exp in pipeline order."""
    k = np.arange(N)
    a_re = y_re[k] + y_re[N - k]
    a_im = y_im[k] - y_im[N - k]
    b_re = y_re[k] - y_re[N - k]
    b_im = y_im[k] + y_im[N - k]
    c, s = TC[k], TS[k]
    q_re, q_im = cmul(b_re, b_im, c, s)
    zi_re = a_re - q_im
    zi_im = a_im + q_re
    zn_re, zn_im, e = normalize(zi_re[None, :], zi_im[None, :], np.array([e_y - 1]))
    out_re, out_im, out_e = complex_fft(zn_im[0], zn_re[0], int(e[0]))
    return {
        "idx": BITREV.copy(),
        "y_even": out_im,
        "y_odd": out_re,
        "exp": out_e,
        "zn_re": zn_re[0],
        "zn_im": zn_im[0],
        "e_z": int(e[0]),
        "zi_peak": int(np.bitwise_or.reduce(q(zi_re) | q(zi_im))),
    }


def forward_noise(x):
    """Expected error of X * 2^E_X as its Parseval norm, which is the norm of the error in x."""
    x = np.asarray(x, dtype=np.int64)
    noise = []
    out_re, out_im, out_e = complex_fft(x[0::2] << 3, x[1::2] << 3, -3, noise)
    big_e = float(out_e.max())
    z_energy = sum(noise) + N * 2 * 4.0 ** big_e / 12
    x_energy = 2 * z_energy + 2 * N * 2 * 4.0 ** (big_e - 1) / 12
    return np.sqrt(x_energy / (2 * N))


def inverse_noise(y_re, y_im, e_y):
    """Expected rms error of yhat over the 2,048 outputs, against the exact inverse of Yp."""
    inv = inverse(y_re, y_im, e_y)
    noise = []
    complex_fft(inv["zn_im"], inv["zn_re"], inv["e_z"], noise)
    energy = sum(noise) + N * N * 2 * 4.0 ** (e_y - 1) / 12
    if inv["e_z"] > e_y - 1:
        energy += N * N * 2 * 4.0 ** inv["e_z"] / 12
    return np.sqrt(energy / (2 * N))
