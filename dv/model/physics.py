#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import lh_model as lm  # noqa: E402

# DETECTOR DEFAULTS
SAMPLE_RATE = 500_000
N = 2048
FAST = (2.0, 25.0)                     # rise and fall time constants in samples
SLOW = (12.5, 250.0)
BASELINES = (-6000, 0, 2000)
NOISE_SIGMA = 6.0                      # white level in LSB
NOISE_KNEE = 0.004                     # 1/f corner in cycles per sample
NOISE_FLOOR_FREQ = 1.0 / 4096
FIR = [8] * 4 + [0] * 4 + [-8] * 4 + [0] * 52
TRIGGER_SIGMAS = 6.5
HOLDOFF_BLOCKS = 48
COINC_WINDOW = 15
FIRST_BEAT_CYCLE = 200
LOAD_SPACING = 112                     # periods between the begins of two initial loads
LOAD_START = 8
PHYSICS_SPACING = 1600                 # onset to onset, the window after T plus the trigger lag


def channel_layout():
    """Baseline and pulse shape of every channel, covering every combination twice."""
    layout = []
    for c in range(lm.NUM_CH):
        layout.append(dict(baseline=BASELINES[c // 4], tau_rise=(FAST, SLOW)[c % 2][0],
                           tau_fall=(FAST, SLOW)[c % 2][1], sigma=NOISE_SIGMA, knee=NOISE_KNEE))
    return layout


# SHAPES AND NOISE
def pulse_shape(t, tau_rise, tau_fall):
    """Two-exponential pulse of unit peak, zero before t = 0."""
    t = np.asarray(t, dtype=np.float64)
    peak_t = tau_rise * tau_fall / (tau_fall - tau_rise) * np.log(tau_fall / tau_rise)
    peak = np.exp(-peak_t / tau_fall) - np.exp(-peak_t / tau_rise)
    tp = np.maximum(t, 0.0)
    return np.where(t > 0, (np.exp(-tp / tau_fall) - np.exp(-tp / tau_rise)) / peak, 0.0)


def noise_shape(freq, knee):
    f = np.maximum(np.abs(freq), NOISE_FLOOR_FREQ)
    return 1.0 + knee / f


def noise_stream(rng, length, sigma, knee):
    white = rng.standard_normal(length) * sigma
    spectrum = np.fft.rfft(white)
    spectrum *= np.sqrt(noise_shape(np.fft.rfftfreq(length), knee))
    return np.fft.irfft(spectrum, length)


def noise_psd(params):
    """Expected |DFT|^2 of the noise in bins 0..1024 of a 2,048-sample window."""
    freq = np.arange(N // 2 + 1) / N
    return N * params['sigma'] ** 2 * noise_shape(freq, params['knee'])


# OPTIMAL FILTER
def filter_design(params):
    """Double-precision H over bins 0..1024 and the gain constant G."""
    template = pulse_shape(np.arange(N), params['tau_rise'], params['tau_fall'])
    s = np.fft.rfft(template)
    j = noise_psd(params)
    weight = np.full(N // 2 + 1, 2.0)
    weight[0] = 0.0
    weight[-1] = 1.0
    gain = float(np.sum(weight * np.abs(s) ** 2 / j))
    h = np.conj(s) / j * N / gain
    h[0] = 0.0
    return h, j, gain


def optimal_filter(window, h, delay_min=0, delay_max=N - 1):
    """Amplitude and delay of the double-precision filter over one raw window."""
    spectrum = np.fft.rfft(np.asarray(window, dtype=np.float64))
    y = np.fft.irfft(spectrum * h, N)
    if delay_min > delay_max:
        delay_min, delay_max = 0, N - 1
    n = delay_min + int(np.argmax(y[delay_min:delay_max + 1]))
    return float(y[n]), n - 512


class Reference:
    """Physics reference built from the channel parameters stored with a case."""

    def __init__(self, physics):
        self.channels = physics['channels']
        self.designs = [filter_design(p) for p in self.channels]

    def channel(self, ring_column, t, channel, delay_win):
        h, _, gain = self.designs[channel]
        window = ring_column[t - 512:t + 1536]
        amp, delay = optimal_filter(window, h, delay_win & 0x7FF, (delay_win >> 16) & 0x7FF)
        sigma_amp = 1.0 / np.sqrt(gain)
        return dict(amp_ref=amp, delay_ref=delay, snr=amp / sigma_amp)


# COEFFICIENT SETS
def quantize_set(params, scale=1.0):
    """Payloads of words 0..1026 of a channel set."""
    h, j, gain = filter_design(params)
    h = h * scale
    parts = np.concatenate([h.real[1:], h.imag[1:]])
    h_exp = int(np.ceil(np.log2(np.max(np.abs(parts)) / 65535.0)))
    h_re = np.clip(np.round(h.real / 2.0 ** h_exp), -65536, 65535).astype(np.int64)
    h_im = np.clip(np.round(h.imag / 2.0 ** h_exp), -65536, 65535).astype(np.int64)
    inv_j = 1.0 / j
    j_exp = int(np.ceil(np.log2(np.max(inv_j[1:]) / 131071.0)))
    inv_jq = np.clip(np.round(inv_j / 2.0 ** j_exp), 0, 131071).astype(np.int64)
    norm = gain / scale ** 2 / 256.0
    norm_e = int(np.ceil(np.log2(norm / (2 ** 24 - 1))))
    norm_m = int(round(norm / 2.0 ** norm_e))
    h_re[0] = h_im[0] = inv_jq[0] = 0
    for value in (h_exp, j_exp, norm_e):
        if not -128 <= value <= 127:
            raise ValueError('set exponent outside 8 bits')
    words = [int(r & 0x1FFFF) | (int(i & 0x1FFFF) << 17) | (int(q) << 34)
             for r, i, q in zip(h_re, h_im, inv_jq)]
    words.append((h_exp & 0xFF) | ((j_exp & 0xFF) << 8) | ((norm_e & 0xFF) << 16))
    words.append(norm_m)
    return words


def load_ops(period, target, words, words_per_period=None):
    """APB ops of one load, all from one period or spread over several."""
    ops = [[period, 'W', lm.REG_CS_CMD, (1 << 8) | target], [period, 'W', lm.REG_CS_ADDR, 0]]
    p = period
    for index, word in enumerate(words):
        if words_per_period and index and index % words_per_period == 0:
            p += 1
        ops.append([p, 'W', lm.REG_CS_WDATA_LO, word & 0xFFFFFFFF])
        ops.append([p, 'W', lm.REG_CS_WDATA_HI, word >> 32])
    p += 1 if words_per_period else 0
    ops.append([p, 'W', lm.REG_CS_CRC, lm.set_crc(words)])
    ops.append([p, 'W', lm.REG_CS_CMD, (2 << 8) | target])
    return ops, p


# LOADS DURING A BURST
REG_CS_STATUS = 0x314
REG_SET_LOADING = 0x31C
REG_SET_DEGRADED = 0x320
TRIGGER_LAG = (-24, 96)                # T against the pulse onset, in samples, with margin
LOAD_PERIODS = 110                     # one burst load and its read-back, worst case
RELOAD_SCALES = (1.0, 0.5, 0.5, 1.0)   # a channel alternates between same and new contents


def poisson_onsets(rng, first, events, rate):
    """Onsets of events at random at the mean rate per second, from period first + 200 on."""
    onset = first + 200
    per_period = rate / SAMPLE_RATE
    out = []
    for _ in range(events):
        onset += rng.exponential(1.0 / per_period)
        out.append(onset)
    return out


def pass_spans(onsets):
    """Periods in which some pass may be issued or held, merged over overlapping events."""
    charge = lm.charge_of(lm.NUM_CH)
    busy = 0
    spans = []
    for onset in sorted(onsets):
        first = int(onset) + TRIGGER_LAG[0] + lm.START_LAG - 2
        start = max(busy, int(onset) + TRIGGER_LAG[1] + lm.START_LAG)
        busy = start + charge
        last = busy + 8
        if spans and first <= spans[-1][1] + 1:
            spans[-1][1] = max(spans[-1][1], last)
        else:
            spans.append([first, last])
    return spans


def spread_load_ops(start, stop, target, words):
    """A load whose word writes are spread evenly over periods start to stop, with the commit
    in period stop + 1."""
    ops = [[start, 'W', lm.REG_CS_CMD, (1 << 8) | target], [start, 'W', lm.REG_CS_ADDR, 0]]
    for index, word in enumerate(words):
        period = start + index * (stop + 1 - start) // len(words)
        ops.append([period, 'W', lm.REG_CS_WDATA_LO, word & 0xFFFFFFFF])
        ops.append([period, 'W', lm.REG_CS_WDATA_HI, word >> 32])
    ops.append([stop + 1, 'W', lm.REG_CS_CRC, lm.set_crc(words)])
    ops.append([stop + 1, 'W', lm.REG_CS_CMD, (2 << 8) | target])
    return ops


def reload_plan(onsets, layout, begin, end):
    """Loads of rotating channels from period begin on, for the spans that open before end.
    A load either fits in a gap between pass spans, or begins just before a span and commits
    after it, so the channel's passes in that span find no coefficients. No load meets a
    pass's set hold, which keeps every record exactly predictable. Returns the ops, the
    number of loads and the period after which none is in progress."""
    spans = pass_spans(onsets)
    ops = []
    count = 0
    cursor = begin
    previous = -1
    for index, (first, last) in enumerate(spans):
        following = spans[index + 1][0] if index + 1 < len(spans) else last + 4 * LOAD_PERIODS
        if first > end:
            break
        target = count % lm.NUM_CH
        scale = RELOAD_SCALES[(count // lm.NUM_CH) % len(RELOAD_SCALES)]
        across = index % 3 == 1
        start = first - 4 if across else max(cursor, last + 2)
        if across and start > max(cursor, previous + 1) and last + LOAD_PERIODS // 2 < following:
            ops += spread_load_ops(start, last + 1, target, quantize_set(layout[target], scale))
            cursor = last + 2 + LOAD_PERIODS // 2
            count += 1
        elif not across and start + LOAD_PERIODS < following:
            load, _ = load_ops(start, target, quantize_set(layout[target], scale))
            ops += load
            cursor = start + LOAD_PERIODS
            count += 1
        previous = last
    return ops, count, cursor


# TRIGGER SETUP
def trigger_thresholds(layout, rng):
    """Thresholds at a fixed number of standard deviations of the FIR output on noise."""
    thresholds = []
    taps = np.array(FIR, dtype=np.float64)
    for params in layout:
        noise = noise_stream(rng, 1 << 17, params['sigma'], params['knee'])
        d = noise[:(len(noise) // 8) * 8].reshape(-1, 8).sum(axis=1)
        s = np.convolve(d, taps)[len(taps):len(d)]
        thresholds.append(int(np.ceil(TRIGGER_SIGMAS * np.std(s) / 256.0)))
    return thresholds


def config_ops(period, thresholds, coinc=None, run=True, holdoff=HOLDOFF_BLOCKS):
    ops = [[period, 'R', lm.REG_ID, lm.ID_VALUE]]
    for k, tap in enumerate(FIR):
        ops.append([period, 'W', lm.REG_FIR_TAP + 4 * k, tap & 0xFFFF])
    for c, thresh in enumerate(thresholds):
        ops.append([period, 'W', lm.REG_THRESH + 4 * c, thresh & 0xFFFFFFFF])
        ops.append([period, 'W', lm.REG_HOLDOFF + 4 * c, holdoff])
    ops.append([period, 'W', lm.REG_COINC, coinc if coinc is not None else (0x100 | COINC_WINDOW)])
    if run:
        ops.append([period + 1, 'W', lm.REG_CTRL, 1])
    return ops


def initial_loads(period, layout):
    ops = []
    for c, params in enumerate(layout):
        load, _ = load_ops(period + LOAD_SPACING * c, c, quantize_set(params))
        ops += load
    last = period + LOAD_SPACING * len(layout)
    ops.append([last, 'R', lm.REG_SET_VALID, 0xFFF])
    return ops, last


# SIGNAL SYNTHESIS
def synthesize(rng, periods, layout, pulses):
    """Samples and saturation flags of every channel. A pulse is (onset, amplitudes), and every
    channel uses its own shape."""
    samples = np.zeros((periods, lm.NUM_CH), dtype=np.int64)
    sat = np.zeros((periods, lm.NUM_CH), dtype=bool)
    for c, params in enumerate(layout):
        trace = params['baseline'] + noise_stream(rng, periods, params['sigma'], params['knee'])
        rise, fall = params['tau_rise'], params['tau_fall']
        for onset, amplitudes in pulses:
            amp = amplitudes[c]
            if amp == 0:
                continue
            first = int(np.floor(onset))
            last = min(periods, first + int(12 * fall) + 2)
            n = np.arange(first, last)
            trace[first:last] += amp * pulse_shape(n - onset, rise, fall)
        value = np.round(trace)
        sat[:, c] = (value > 8191) | (value < -8192)
        samples[:, c] = np.clip(value, -8192, 8191)
    return samples, sat


def beat_offsets(rng):
    others = rng.choice(np.arange(1, 128), size=lm.NUM_CH - 1, replace=False)
    return [0] + [int(v) for v in others]


def event_amplitudes(rng, low, high):
    scale = float(np.exp(rng.uniform(np.log(low), np.log(high))))
    return [round(scale * u, 3) for u in rng.uniform(0.6, 1.0, lm.NUM_CH)]


def base_stim(seed, variant, offsets):
    return dict(seed=seed, periods=0, variant=variant, first_beat_cycle=FIRST_BEAT_CYCLE,
                beat_offsets=offsets, apb=[], resets=[], restart_cycles=[],
                sink=dict(pattern='none', seed=seed), bus_faults=[])


def standard_setup(stim, layout, thresholds, start=1, coinc=None, holdoff=HOLDOFF_BLOCKS):
    """Configuration, initial loads and RUN. Returns the first period free for pulses."""
    stim['apb'] += [[start, 'R', lm.REG_CONFIG, (12 << 8) | (1 if stim['variant'] == 'r' else 0)]]
    stim['apb'] += config_ops(start, thresholds, coinc, run=False, holdoff=holdoff)
    loads, last = initial_loads(start + LOAD_START, layout)
    stim['apb'] += loads
    stim['apb'].append([last + 2, 'W', lm.REG_CTRL, 1])
    return last + 130


def finish_case(case_dir, stim, samples, sat, layout):
    case_dir = Path(case_dir)
    case_dir.mkdir(parents=True, exist_ok=True)
    stim['periods'] = int(samples.shape[0])
    stim['physics'] = dict(channels=layout)
    (case_dir / 'stim.json').write_text(json.dumps(stim))
    lm.write_adc(case_dir / 'adc.hex', samples, sat)

    # final counter reads, compared only where the model is exact
    report = lm.model_case(case_dir)
    counters = report['counters']
    op = 'R' if counters['exact'] else 'RX'
    restart = stim['restart_cycles'][-1] if stim['restart_cycles'] else stim['first_beat_cycle']
    tail = (restart - stim['first_beat_cycle']) // lm.PERIOD_CYCLES + stim['periods'] - 8
    stim['apb'] += [[tail, op, lm.REG_CNT_EVENTS, counters['events']],
                    [tail, op, lm.REG_CNT_OVERFLOW, counters['overflow']],
                    [tail, 'R', lm.REG_CNT_BUS_ERR, counters['bus_errors']],
                    [tail, 'R', lm.REG_SEQ_NEXT, counters['seq_next']]]
    # reads change no state, so the records written above still hold
    write_stim(case_dir / 'stim.json', stim)
    return report


def write_stim(path, stim):
    """One APB op per line keeps long loads readable in a diff."""
    lines = [f' {json.dumps(k)}: {json.dumps(v)}' for k, v in stim.items() if k != 'apb']
    lines.append(' "apb": [\n' + ',\n'.join('  ' + json.dumps(op) for op in stim['apb']) + '\n ]')
    text = '{\n' + ',\n'.join(lines) + '\n}\n'
    Path(path).write_text(text)


# CASE KINDS
def make_case(case_dir, kind, events=1, seed=1, rate=500.0, variant='c', periods_only=False):
    rng = np.random.default_rng(seed)
    layout = channel_layout()
    thresholds = [0] * lm.NUM_CH if periods_only else \
        trigger_thresholds(layout, np.random.default_rng(seed + 1000))
    stim = base_stim(seed, variant, beat_offsets(rng))
    coinc = None
    if kind == 'pileup':
        coinc = 0x200 | COINC_WINDOW
    holdoff = 12 if kind.startswith('burst') else HOLDOFF_BLOCKS
    if kind == 'burst_bp':
        stim['sink'] = dict(pattern='one_in_five', seed=seed)
    first = standard_setup(stim, layout, thresholds, coinc=coinc, holdoff=holdoff)
    pulses = []
    tail = 4200

    if kind == 'smoke':
        pulses.append((first + 300.37, [1500.0] * lm.NUM_CH))
    elif kind == 'busfault':
        # faults inside the window reach the record through the ring lane and the trigger sum
        onset = first + 300.37
        pulses.append((onset, [1500.0] * lm.NUM_CH))
        line = int(onset)
        stim['bus_faults'] = [dict(period=line + 3, channel=4, kind='drop'),
                              dict(period=line - 200, channel=7, kind='drop'),
                              dict(period=line + 40, channel=9, kind='dup'),
                              dict(period=line + 41, channel=2, kind='bad_channel'),
                              dict(period=line + 900, channel=11, kind='drop')]
    elif kind == 'physics':
        onset = first + 200
        for _ in range(events):
            onset += PHYSICS_SPACING + rng.uniform(0, 8)
            pulses.append((onset, event_amplitudes(rng, 40, 5000)))
    elif kind in ('burst', 'burst_bp', 'burst_stall'):
        onset = first + 200
        per_period = rate / SAMPLE_RATE
        for _ in range(events):
            onset += rng.exponential(1.0 / per_period)
            pulses.append((onset, event_amplitudes(rng, 400, 4000)))
    elif kind == 'burst_reload':
        onset = first + 200
        per_period = rate / SAMPLE_RATE
        for _ in range(events):
            onset += rng.exponential(1.0 / per_period)
            pulses.append((onset, event_amplitudes(rng, 400, 4000)))
        loads, count, done = reload_plan([p[0] for p in pulses], layout, first + 200,
                                         int(pulses[-1][0]))
        stim['apb'] += loads
        stim['reloads'] = count
        stim['apb'] += [[done, 'R', lm.REG_SET_VALID, [0xFFF, 0xFFF]],
                        [done, 'R', REG_SET_LOADING, [0, 0x1FFF]],
                        [done, 'R', REG_SET_DEGRADED, [0, 0xFFF]],
                        [done, 'R', REG_CS_STATUS, [0, 0x7]]]
    elif kind == 'pileup':
        onset = first + 200
        for _ in range(max(events, 1)):
            onset += 4000 + rng.uniform(0, 8)
            pulses.append((onset, event_amplitudes(rng, 500, 2000)))
            single = [0.0] * lm.NUM_CH
            single[int(rng.integers(lm.NUM_CH))] = 1500.0
            pulses.append((onset + rng.uniform(700, 1100), single))
            pulses.append((onset + rng.uniform(1150, 1450), event_amplitudes(rng, 500, 2000)))
    elif kind == 'ringwrap':
        wrap = ((first + 600) // 4096 + 1) * 4096
        for shift in (-200, 400, 1400):
            pulses.append((wrap + shift + 12.5 + 4096 * len(pulses), [1200.0] * lm.NUM_CH))
    elif kind == 'saturated':
        # channel 9 sits at +2,000, so its large pulse clips at the top rail
        onset = first + 400
        big = [800.0] * lm.NUM_CH
        big[9] = 9000.0
        pulses.append((onset, big))
        pulses.append((onset + 4000, [800.0] * lm.NUM_CH))
        pulses.append((onset + 8000, [800.0] * lm.NUM_CH))
        rail_strobes = [(int(onset) + 4000 - 300, 6), (int(onset) + 6000, 9)]
    elif kind == 'reset_midrun':
        # lines 200 and 400 fall before the arming block after either reset, 530 and 600 after it
        for line in (200.5, 400.5, 530.5, 600.5):
            pulses.append((line, [1500.0] * lm.NUM_CH))
        done = first + 600
        in_passes = done + 2200
        pulses.append((done, [1200.0] * lm.NUM_CH))
        pulses.append((in_passes, [1200.0] * lm.NUM_CH))
        pulses.append((in_passes + 900, [1200.0] * lm.NUM_CH))
        reset_period = int(in_passes) + 1537 + 120
        reset_cycle = FIRST_BEAT_CYCLE + lm.PERIOD_CYCLES * reset_period + 50
        restart_period = reset_period + 3
        stim['resets'] = [[reset_cycle, 20]]
        stim['restart_cycles'] = [FIRST_BEAT_CYCLE + lm.PERIOD_CYCLES * restart_period]
        stim['apb'] += config_ops(restart_period + 1, thresholds)
        loads, _ = initial_loads(restart_period + LOAD_START, layout)
        stim['apb'] += loads
        tail = reset_period - int(in_passes + 900) + 4200
    elif kind == 'reload':
        target = 5
        begin = first + 3000
        words = quantize_set(layout[target], scale=0.5)
        ops, commit = load_ops(begin, target, words, words_per_period=2)
        stim['apb'] += ops
        stim['apb'].append([commit + 80, 'R', lm.REG_SET_VALID, 0xFFF])
        for offset in (-2400, -1450, -1060, -500, 400, 1400):
            pulses.append((begin + offset + 0.25, event_amplitudes(rng, 800, 2000)))
    elif kind == 'dr2_reload_hold':
        # every event sees a begin for one channel shortly after that channel's pass may have
        # been issued, and the words follow once the hold is surely released
        onset = first + 200
        for index in range(max(events, 1)):
            onset += 3000 + rng.uniform(0, 8)
            pulses.append((onset, event_amplitudes(rng, 800, 2000)))
            target = (5 * index) % lm.NUM_CH
            begin = int(onset) + 8 + 1537 + 2 + 19 * target
            scale = 0.5 if index % 2 == 0 else 1.0
            ops, _ = load_ops(begin, target, quantize_set(layout[target], scale))
            writes_from = int(onset) + 8 + 1537 + 268 + 20
            stim['apb'] += ops[:1] + [[max(op[0], writes_from)] + op[1:] for op in ops[1:]]
    else:
        raise ValueError(f'unknown kind {kind}')

    periods = int(max(p[0] for p in pulses)) + tail
    if periods_only:
        return periods
    if kind == 'burst_stall':
        # a 4 ms stall of the sink in the middle of the traffic
        middle = int(pulses[len(pulses) // 2][0])
        stall_at = FIRST_BEAT_CYCLE + lm.PERIOD_CYCLES * middle
        stim['sink'] = dict(pattern=f'stall:256000@{stall_at}', seed=seed)
    samples, sat = synthesize(rng, periods, layout, pulses)
    if kind == 'saturated':
        # bare saturation strobes leave the samples alone, one lies in a window and one outside all
        for line, channel in rail_strobes:
            sat[line, channel] = True
    return finish_case(case_dir, stim, samples, sat, layout)


# DELAY MISSES
def explain_delay(window, params, delay_min=0, delay_max=N - 1):
    """Reruns one channel window in the bit-accurate model and in double precision, with the
    set that the physics cases load, and names the cause when the two delays differ."""
    window = np.asarray(window, dtype=np.int64)
    h, _, _ = filter_design(params)
    cs = lm.parse_set(quantize_set(params))
    if delay_min > delay_max:
        delay_min, delay_max = 0, N - 1

    # bit-accurate pass, kept apart to see the coarse peak and the refinement sums
    baseline = int(window[:512].sum()) >> 9
    x = window - baseline
    x_re, x_im, e_x = lm.forward_transform(x[None, :])
    h_re, h_im = cs.h_re.copy(), cs.h_im.copy()
    h_re[0] = h_im[0] = 0
    xh_re = x_re * h_re - x_im * h_im
    xh_im = x_re * h_im + x_im * h_re
    yp_re, yp_im = lm.rhe(xh_re, 16), lm.rhe(xh_im, 16)
    yc_re, yc_im = lm.rhe(xh_re[0], 8), lm.rhe(xh_im[0], 8)
    mant, exps = lm.inverse_transform(yp_re, yp_im, e_x + cs.h_exp + 16)
    nc = lm.coarse_peak(mant[0], exps[0], delay_min, delay_max)
    candidates = [(nc + d) % N for d in range(-lm.REFINE_REACH, lm.REFINE_REACH + 1)]
    scale = 2.0 ** (int(e_x[0]) + cs.h_exp - 19)
    sums = [lm.refine_sum(yc_re, yc_im, n) for n in candidates]
    n_star, _ = lm.refine_peak(yc_re, yc_im, nc)

    # double precision with the exact filter and with the stored coefficients
    y_ref = np.fft.irfft(np.fft.rfft(window.astype(np.float64)) * h, N)
    n_ref = delay_min + int(np.argmax(y_ref[delay_min:delay_max + 1]))
    h_stored = (cs.h_re + 1j * cs.h_im) * 2.0 ** cs.h_exp
    h_stored[0] = 0.0
    y_stored = np.fft.irfft(np.fft.rfft(x.astype(np.float64)) * h_stored, N)

    out = dict(coarse=nc, refined=n_star, reference=n_ref,
               y_ref={n: float(y_ref[n]) for n in {n_ref, n_star}},
               y_stored={n: float(y_stored[n]) for n in {n_ref, n_star}},
               y_fixed={n: s * scale for n, s in zip(candidates, sums)})
    if n_ref == n_star:
        out['cause'] = 'none'
    elif min((nc - n_ref) % N, (n_ref - nc) % N) > lm.REFINE_REACH:
        out['cause'] = f'coarse peak more than {lm.REFINE_REACH} samples from the argmax'
    elif y_stored[n_star] >= y_stored[n_ref]:
        out['cause'] = 'near-tie decided by the stored coefficients'
    else:
        out['cause'] = 'precision of the refinement'
    out['y_fixed'][n_ref] = lm.refine_sum(yc_re, yc_im, n_ref) * scale
    return out


def design_delays(case_dir):
    """DELAY of every channel of the event records a simulation wrote, by SEQ."""
    delays = {}
    path = Path(case_dir) / 'records.txt'
    if not path.exists():
        return None
    for line in path.read_text().splitlines():
        words = [int(w, 16) for w in line.split() if not w.startswith('#')]
        if len(words) >= lm.EVENT_WORDS and words[0] >> 28 == 1:
            delays[words[1]] = [lm.signed(words[7 + 4 * c] >> 16, 16) for c in range(lm.NUM_CH)]
    return delays


def delay_misses(case_dir):
    """Every channel of a physics case whose delay differs from the reference: the delay of the
    simulated record where the case holds one, else the bit-accurate model's."""
    case_dir = Path(case_dir)
    stim = json.loads((case_dir / 'stim.json').read_text())
    model = json.loads((case_dir / 'model.json').read_text())
    samples, _ = lm.read_adc(case_dir / 'adc.hex', stim['periods'])
    layout = stim['physics']['channels']
    design = design_delays(case_dir)
    misses = []
    for record in model['records']:
        if record['type'] != 'event' or not record['exact'] or 'channels' not in record:
            continue
        t = record['T']
        for c, ch in enumerate(record['channels']):
            if 'delay_ref' not in ch or ch['flags'] & (lm.FLAG_NO_COEF | lm.FLAG_DISABLED):
                continue
            delay = ch['delay']
            if design is not None:
                delay = design.get(record['seq'], [None] * lm.NUM_CH)[c]
            if delay == ch['delay_ref']:
                continue
            window = samples[t - 512:t + 1536, c]
            info = explain_delay(window, layout[c])
            info.update(seq=record['seq'], channel=c, snr=ch['snr'], delay=delay,
                        model_delay=ch['delay'], delay_ref=ch['delay_ref'])
            misses.append(info)
    return misses


def print_misses(misses):
    for m in misses:
        n_ref, n_star = m['reference'], m['refined']
        a, b = m['y_ref'][n_ref], m['y_ref'][n_star]
        model = '' if m['delay'] == m['model_delay'] else f", model {m['model_delay']}"
        print(f"SEQ {m['seq']} channel {m['channel']} SNR {m['snr']:.0f}: DELAY {m['delay']}"
              f"{model}, reference {m['delay_ref']}, coarse {m['coarse'] - 512}. {m['cause']}")
        print(f"  reference y {a:.6f} at {n_ref - 512} and {b:.6f} at {n_star - 512} "
              f"(relative margin {(a - b) / abs(a):.2e})")
        print(f"  stored coefficients {m['y_stored'][n_ref]:.6f} and {m['y_stored'][n_star]:.6f}, "
              f"fixed point {m['y_fixed'][n_ref]:.6f} and {m['y_fixed'][n_star]:.6f}")


def main(argv):
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest='command', required=True)
    explain = sub.add_parser('misses')
    explain.add_argument('case_dir', nargs='+')
    make = sub.add_parser('make-case')
    make.add_argument('case_dir')
    make.add_argument('--kind', required=True)
    make.add_argument('--events', type=int, default=1)
    make.add_argument('--seed', type=int, default=1)
    make.add_argument('--rate', type=float, default=500.0)
    make.add_argument('--variant', choices=('c', 'r'), default='c')
    args = parser.parse_args(argv[1:])
    if args.command == 'misses':
        misses = [m for case_dir in args.case_dir for m in delay_misses(case_dir)]
        print_misses(misses)
        print(f'{len(misses)} channel delays differ from the reference')
        return 0
    report = make_case(args.case_dir, args.kind, args.events, args.seed, args.rate, args.variant)
    records = report['records']
    inexact = sum(1 for r in records if not r['exact'])
    print(f'{args.case_dir}: {len(records)} records, {inexact} not exactly predictable')
    for note in report['notes']:
        print('note:', note)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv))
