#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import lh_model as lm  # noqa: E402
import physics  # noqa: E402

# DETECTOR
# Even channels are fast charge electrodes and odd channels slow phonon sensors, as in the
# physics layout. Channels 0 to 5 sit on face A and 6 to 11 on face B, three of each kind per
# face at 120 degrees.
NUCLEAR, ELECTRON, SURFACE, NOISE = 0, 1, 2, 3
CLASS_NAMES = ('nuclear recoil', 'electron recoil', 'surface event', 'noise or pile-up')
CHARGE = [c for c in range(lm.NUM_CH) if c % 2 == 0]
PHONON = [c for c in range(lm.NUM_CH) if c % 2 == 1]
FACE_B = [c >= 6 for c in range(lm.NUM_CH)]
SENSOR_ANGLE = [2 * np.pi * ((c % 6) // 2) / 3 for c in range(lm.NUM_CH)]

SNR_LOW = 20.0
SNR_HIGH = 2000.0
YIELD_NUCLEAR = (0.30, 0.03)           # ionization yield, mean and spread
YIELD_ELECTRON = (1.00, 0.05)
YIELD_SURFACE = (0.35, 0.75)           # uniform range, charge lost at the surface
SURFACE_RISE = 0.35                    # near-face phonon rise time, fraction of the bulk one
GLITCH_SHAPE = (0.8, 6.0)              # rise and fall of an electronic glitch, in samples
GLITCH_LSB = (15.0, 600.0)
PILEUP_GAP = (100.0, 1300.0)           # samples between the two pulses
PILEUP_SHARE = 0.5                     # of the noise class, the rest are glitches

# TRIGGER AS THE CASES SET IT UP
HOLDOFF = physics.HOLDOFF_BLOCKS
COINC_WINDOW = physics.COINC_WINDOW
TRACE = 8192
ONSET = 3000.0


def sigma_amp(layout):
    """Amplitude noise of the double-precision filter of every channel, in LSB."""
    return [1.0 / np.sqrt(physics.filter_design(p)[2]) for p in layout]


# PULSES
class Pulse:
    """One deposit: onset in samples, and per channel an amplitude, a rise and fall time and
    an onset shift."""

    def __init__(self, onset, amps, shapes, shifts):
        self.onset = onset
        self.amps = amps
        self.shapes = shapes
        self.shifts = shifts


def face_shares(rng, face_a):
    """Sharing of one face's signal between its three sensors, from a random position."""
    radius = rng.uniform(0.0, 0.8)
    angle = rng.uniform(0.0, 2 * np.pi)
    shares = []
    for c in range(lm.NUM_CH):
        weight = 1.0 + 0.6 * radius * np.cos(angle - SENSOR_ANGLE[c])
        shares.append(weight)
    out = np.array(shares)
    for kind in (CHARGE, PHONON):
        for face in (False, True):
            group = [c for c in kind if FACE_B[c] == face]
            total = out[group].sum()
            fraction = face_a if not face else 1.0 - face_a
            out[group] = out[group] / total * fraction
    return out


def recoil(rng, layout, sigmas, onset, kind, snr=None):
    """A bulk or surface recoil. snr is the largest phonon amplitude over its noise."""
    if snr is None:
        snr = float(np.exp(rng.uniform(np.log(SNR_LOW), np.log(SNR_HIGH))))
    shapes = [(p['tau_rise'], p['tau_fall']) for p in layout]
    shifts = [0.0] * lm.NUM_CH
    if kind == SURFACE:
        near_a = rng.uniform() < 0.5
        phonon_a = rng.uniform(0.75, 0.9) if near_a else rng.uniform(0.1, 0.25)
        charge_a = rng.uniform(0.9, 1.0) if near_a else rng.uniform(0.0, 0.1)
        ionization = rng.uniform(*YIELD_SURFACE)
        for c in PHONON:
            if FACE_B[c] != near_a:
                shapes[c] = (shapes[c][0] * SURFACE_RISE, shapes[c][1])
        for c in range(lm.NUM_CH):
            shifts[c] = -1.5 if FACE_B[c] != near_a else 4.0
    else:
        depth = rng.uniform(0.15, 0.85)
        phonon_a = 0.5 + 0.3 * (0.5 - depth)
        charge_a = 0.5 + rng.normal(0.0, 0.03)
        mean, spread = YIELD_NUCLEAR if kind == NUCLEAR else YIELD_ELECTRON
        ionization = max(0.05, rng.normal(mean, spread))
        for c in range(lm.NUM_CH):
            shifts[c] = 3.0 * (depth - 0.5) * (1 if not FACE_B[c] else -1)
    phonon = face_shares(rng, phonon_a)
    charge = face_shares(rng, charge_a)
    scale = snr * sigmas[PHONON[0]] / max(phonon[c] for c in PHONON)
    amps = [0.0] * lm.NUM_CH
    for c in range(lm.NUM_CH):
        amps[c] = scale * (phonon[c] if c in PHONON else ionization * charge[c])
    return Pulse(onset, amps, shapes, shifts)


def glitch(rng, onset):
    chosen = rng.choice(lm.NUM_CH, size=int(rng.integers(1, 5)), replace=False)
    amps = [0.0] * lm.NUM_CH
    for c in chosen:
        amps[c] = float(np.exp(rng.uniform(np.log(GLITCH_LSB[0]), np.log(GLITCH_LSB[1]))))
    return Pulse(onset, amps, [GLITCH_SHAPE] * lm.NUM_CH, [0.0] * lm.NUM_CH)


def event_pulses(rng, layout, sigmas, onset, label):
    """The pulses of one event of the given class."""
    if label != NOISE:
        return [recoil(rng, layout, sigmas, onset, label)]
    if rng.uniform() >= PILEUP_SHARE:
        return [glitch(rng, onset)]
    first = recoil(rng, layout, sigmas, onset, int(rng.integers(0, 2)))
    gap = rng.uniform(*PILEUP_GAP)
    second = recoil(rng, layout, sigmas, onset + gap, int(rng.integers(0, 2)))
    return [first, second]


# SIGNALS
def add_pulse(trace, pulse, c, first_sample=0):
    amp = pulse.amps[c]
    if amp == 0.0:
        return
    rise, fall = pulse.shapes[c]
    onset = pulse.onset + pulse.shifts[c] - first_sample
    start = max(0, int(np.floor(onset)))
    stop = min(len(trace), start + int(12 * fall) + 2)
    if stop <= start:
        return
    n = np.arange(start, stop)
    trace[start:stop] += amp * physics.pulse_shape(n - onset, rise, fall)


def synthesize(rng, periods, layout, pulses):
    """Samples and saturation flags of every channel, as physics.synthesize but with a shape
    and an onset shift per pulse and channel."""
    samples = np.zeros((periods, lm.NUM_CH), dtype=np.int64)
    sat = np.zeros((periods, lm.NUM_CH), dtype=bool)
    for c, params in enumerate(layout):
        trace = params['baseline'] + physics.noise_stream(rng, periods, params['sigma'],
                                                          params['knee'])
        for pulse in pulses:
            add_pulse(trace, pulse, c)
        value = np.round(trace)
        sat[:, c] = (value > 8191) | (value < -8192)
        samples[:, c] = np.clip(value, -8192, 8191)
    return samples, sat


# TRIGGER
def trigger_times(samples, thresholds):
    """T of every event in a trace of all channels, by the specification's FIR, holdoff and
    coincidence with COINC.MULT 1. The trace starts on a block boundary."""
    blocks = samples.shape[0] // 8
    taps = np.array(physics.FIR, dtype=np.int64)
    d = samples[:blocks * 8].reshape(blocks, 8, lm.NUM_CH).sum(axis=1)
    firings = []
    for c in range(lm.NUM_CH):
        s = np.convolve(d[:, c], taps)[:blocks]
        level = 256 * thresholds[c]
        cross = np.nonzero((s[1:] >= level) & (s[:-1] < level))[0] + 1
        last = None
        for m in cross:
            if m < len(taps):
                continue
            if last is None or m - last >= HOLDOFF:
                firings.append(int(m))
                last = int(m)
    out = []
    open_block = None
    for m in sorted(firings):
        if open_block is None or m > open_block + COINC_WINDOW:
            open_block = m
            out.append(8 * m)
    return out


def event_windows(rng, layout, thresholds, pulses):
    """Trigger times and raw windows of the events that a group of pulses gives on a fresh
    stretch of noise, pulses placed relative to ONSET."""
    samples, _ = synthesize(rng, TRACE, layout, pulses)
    out = []
    for t in trigger_times(samples, thresholds):
        if t - lm.WIN_PRE >= 0 and t - lm.WIN_PRE + lm.WIN_LEN <= TRACE:
            out.append((t, samples[t - lm.WIN_PRE:t - lm.WIN_PRE + lm.WIN_LEN].T))
    return out
