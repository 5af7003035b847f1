#!/usr/bin/env python3
import argparse
import json
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import class_events as ce  # noqa: E402
import lh_class_model as cm  # noqa: E402
import lh_model as lm  # noqa: E402
import physics  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
SET_FILE = ROOT / 'dv/tests/cases/class_set.txt'
FLOAT_FILE = ROOT / 'dv/tests/cases/class_float.txt'

SEED = 1
EVENTS_PER_CLASS = 400
VALIDATION = 0.2
EPOCHS = 200
BATCH = 64
RATE = 2e-3
DECAY = 3e-3
INPUT_SCALE = 64.0                     # codes are divided by this inside the training only
JITTER = 2.0                           # codes of input noise beyond the rounding
AGREEMENT = 0.98
ACTIVATION_QUANTILE = 99.9             # percentile of a layer's outputs mapped to 127


# FEATURES
def channel_sets(layout):
    return [lm.parse_set(physics.quantize_set(p) + [0]) for p in layout]


def make_features(seed, per_class):
    """Record features of synthetic events, computed by the bit-accurate pass model."""
    rng = np.random.default_rng(seed)
    layout = physics.channel_layout()
    sigmas = ce.sigma_amp(layout)
    thresholds = physics.trigger_thresholds(layout, np.random.default_rng(seed + 1000))
    sets = channel_sets(layout)
    windows, labels = [], []
    for index in range(4 * per_class):
        label = index % 4
        pulses = ce.event_pulses(rng, layout, sigmas, ce.ONSET + rng.uniform(0, 8), label)
        for _, window in ce.event_windows(rng, layout, thresholds, pulses):
            windows.append(window)
            labels.append(label)

    # twelve passes per event, batched across events
    flat = np.concatenate(windows)
    results = []
    step = 96
    for first in range(0, len(flat), step):
        chunk = flat[first:first + step]
        chunk_sets = [sets[k % lm.NUM_CH] for k in range(first, first + len(chunk))]
        results += lm.run_passes(chunk, chunk_sets, 0, lm.WIN_LEN - 1)
    values = np.zeros((len(windows), cm.INPUTS), dtype=np.int64)
    for e in range(len(windows)):
        for c in range(lm.NUM_CH):
            res = results[lm.NUM_CH * e + c]
            values[e, 4 * c:4 * c + 4] = (res['amp'], res['chi2'], res['delay'], res['baseline'])
    return values, np.array(labels)


# INPUT CODES
def choose_codes(values):
    """OFFSET, SHIFT and MODE of every input from the training data. AMP and CHI2 span decades
    and take the logarithmic code, DELAY and BASELINE the affine one."""
    offset, shift, mode = [], [], []
    for i in range(cm.INPUTS):
        v = values[:, i].astype(np.float64)
        feature = i % cm.NUM_FEATURES
        if feature == 0:
            offset.append(int(np.floor(np.percentile(v, 0.5))) - 512)
            shift.append(0)
            mode.append(cm.MODE_LOG)
        elif feature == 1:
            offset.append(int(0.9 * np.percentile(v, 0.5)))
            shift.append(0)
            mode.append(cm.MODE_LOG)
        else:
            centre = int(np.round(np.median(v)))
            spread = np.percentile(np.abs(v - centre), 98 if feature == 2 else 99.5)
            s = 0
            while spread / 2.0 ** s > 100 and s < 31:
                s += 1
            offset.append(centre)
            shift.append(s)
            mode.append(cm.MODE_AFFINE)
    return offset, shift, mode


def float_codes(values, offset, shift, mode):
    return np.array([[cm.float_code(int(v), offset[i], shift[i], mode[i])
                      for i, v in enumerate(row)] for row in values])


def int_codes(values, offset, shift, mode):
    return np.array([[cm.code(int(v), offset[i], shift[i], mode[i])
                      for i, v in enumerate(row)] for row in values])


# FLOATING-POINT NETWORK
def forward(params, x):
    w1, b1, w2, b2, w3, b3 = params
    z1 = x @ w1.T + b1
    h1 = np.maximum(z1, 0.0)
    z2 = h1 @ w2.T + b2
    h2 = np.maximum(z2, 0.0)
    return h1, h2, h2 @ w3.T + b3


def predict(params, codes):
    return np.argmax(forward(params, codes)[2], axis=1)


def train(x, y, rng, mode):
    """Softmax cross-entropy with Adam on the codes over INPUT_SCALE. Every input is moved by
    up to the rounding of its integer code and by JITTER codes more, so that the rounded codes
    land on the same side of the boundaries."""
    low = np.where(np.array(mode) == cm.MODE_LOG, -1.0, -0.5) - JITTER
    high = np.where(np.array(mode) == cm.MODE_LOG, 0.0, 0.5) + JITTER
    sizes = [(cm.HIDDEN1, cm.INPUTS), (cm.HIDDEN2, cm.HIDDEN1), (cm.OUTPUTS, cm.HIDDEN2)]
    params = []
    for rows, cols in sizes:
        params.append(rng.normal(0.0, np.sqrt(2.0 / cols), (rows, cols)))
        params.append(np.zeros(rows))
    moment1 = [np.zeros_like(p) for p in params]
    moment2 = [np.zeros_like(p) for p in params]
    step = 0
    for _ in range(EPOCHS):
        order = rng.permutation(len(x))
        for first in range(0, len(x), BATCH):
            pick = order[first:first + BATCH]
            xb = (x[pick] + rng.uniform(low, high, x[pick].shape)) / INPUT_SCALE
            yb = y[pick]
            h1, h2, out = forward(params, xb)
            prob = np.exp(out - out.max(axis=1, keepdims=True))
            prob /= prob.sum(axis=1, keepdims=True)
            grad_out = prob
            grad_out[np.arange(len(pick)), yb] -= 1.0
            grad_out /= len(pick)
            w1, b1, w2, b2, w3, b3 = params
            grad_h2 = (grad_out @ w3) * (h2 > 0)
            grad_h1 = (grad_h2 @ w2) * (h1 > 0)
            grads = [grad_h1.T @ xb, grad_h1.sum(0), grad_h2.T @ h1, grad_h2.sum(0),
                     grad_out.T @ h2, grad_out.sum(0)]
            step += 1
            for k, (p, g) in enumerate(zip(params, grads)):
                if g.ndim == 2:
                    g = g + DECAY * p
                moment1[k] = 0.9 * moment1[k] + 0.1 * g
                moment2[k] = 0.999 * moment2[k] + 0.001 * g * g
                corrected1 = moment1[k] / (1 - 0.9 ** step)
                corrected2 = moment2[k] / (1 - 0.999 ** step)
                p -= RATE * corrected1 / (np.sqrt(corrected2) + 1e-8)
    params[0] = params[0] / INPUT_SCALE
    return params


# QUANTIZATION
def layer_shift(weight_max, alpha_in, alpha_target):
    """Shift and weight scale that give the layer's output the target activation scale."""
    limit = 127.0 / weight_max
    shift = int(np.floor(np.log2(limit * alpha_in / alpha_target)))
    shift = max(0, min(31, shift))
    scale = min(limit, alpha_target * 2.0 ** shift / alpha_in)
    return shift, scale


def quantize(params, x, offset, shift, mode):
    w1, b1, w2, b2, w3, b3 = params
    h1, h2, _ = forward(params, x)
    alpha1 = 127.0 / max(np.percentile(h1, ACTIVATION_QUANTILE), 1e-9)
    s1, scale1 = layer_shift(np.abs(w1).max(), 1.0, alpha1)
    alpha1 = scale1 / 2.0 ** s1
    alpha2 = 127.0 / max(np.percentile(h2, ACTIVATION_QUANTILE), 1e-9)
    s2, scale2 = layer_shift(np.abs(w2).max(), alpha1, alpha2)
    alpha2 = scale2 * alpha1 / 2.0 ** s2
    scale3 = 127.0 / np.abs(w3).max()

    def ints(a):
        return [int(v) for v in np.round(a)]

    return cm.ClassSet(offset=offset, shift=shift, mode=mode,
                       b1=ints(b1 * scale1), b2=ints(b2 * scale2 * alpha1),
                       b3=ints(b3 * scale3 * alpha2), s1=s1, s2=s2,
                       w1=[ints(r) for r in w1 * scale1], w2=[ints(r) for r in w2 * scale2],
                       w3=[ints(r) for r in w3 * scale3])


# FILES
def write_set(path, words, note):
    lines = [f'# Generated by dv/model/class_train.py ({note}). Do not edit.',
             '# Classifier set, one 51-bit payload per line, words 0 to 463.']
    lines += [f'{w:013x}' for w in words]
    Path(path).write_text('\n'.join(lines) + '\n')


def write_float(path, params, note):
    names = ('w1', 'b1', 'w2', 'b2', 'w3', 'b3')
    body = {n: np.asarray(p).tolist() for n, p in zip(names, params)}
    text = f'# Generated by dv/model/class_train.py ({note}). Do not edit.\n'
    text += '# Floating-point network on the unrounded input codes, as JSON.\n'
    text += json.dumps(body) + '\n'
    Path(path).write_text(text)


def read_float(path=FLOAT_FILE):
    text = ''.join(line for line in Path(path).read_text().splitlines(True)
                   if not line.startswith('#'))
    body = json.loads(text)
    return [np.array(body[n]) for n in ('w1', 'b1', 'w2', 'b2', 'w3', 'b3')]


def float_class(params, cs, values):
    """Class of the floating-point network for one record's 48 feature values."""
    x = np.array([[cm.float_code(int(v), cs.offset[i], cs.shift[i], cs.mode[i])
                   for i, v in enumerate(values)]])
    return int(predict(params, x)[0])


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=SEED)
    parser.add_argument('--per-class', type=int, default=EVENTS_PER_CLASS)
    parser.add_argument('--set-file', default=str(SET_FILE))
    parser.add_argument('--float-file', default=str(FLOAT_FILE))
    args = parser.parse_args(argv[1:])

    started = time.time()
    values, labels = make_features(args.seed, args.per_class)
    made = time.time()
    offset, shift, mode = choose_codes(values)
    x = float_codes(values, offset, shift, mode)
    rng = np.random.default_rng(args.seed + 7)
    order = rng.permutation(len(x))
    cut = int(len(x) * (1 - VALIDATION))
    fit, held = order[:cut], order[cut:]
    params = train(x[fit], labels[fit], rng, mode)
    trained = time.time()

    cs = quantize(params, x[fit], offset, shift, mode)
    words = cm.pack_set(cs)
    float_pred = predict(params, x)
    quant_pred = cm.classify_many(cm.parse_set(words), values.tolist())
    for name, part in (('training', fit), ('validation', held)):
        agree = np.mean(float_pred[part] == quant_pred[part])
        truth = np.mean(float_pred[part] == labels[part])
        print(f'{name}: {len(part)} events, floating point equals truth on {100 * truth:.2f} %, '
              f'quantized equals floating point on {100 * agree:.2f} %')
    confusion = np.zeros((4, 4), dtype=int)
    for t, p in zip(labels[held], float_pred[held]):
        confusion[t, p] += 1
    print('validation confusion, rows true class:')
    for k, name in enumerate(ce.CLASS_NAMES):
        print(f'  {name:18s} {confusion[k].tolist()}')
    print(f'S1 {cs.s1}, S2 {cs.s2}, CRC 0x{words[cm.CRC_WORD]:08x}')
    print(f'features {made - started:.1f} s, training {trained - made:.1f} s')

    agreement = np.mean(float_pred[held] == quant_pred[held])
    if agreement < AGREEMENT:
        print(f'agreement {100 * agreement:.2f} % is below {100 * AGREEMENT:.0f} %, '
              'no files written')
        return 1
    note = f'seed {args.seed}, {args.per_class} events per class'
    write_set(args.set_file, words, note)
    write_float(args.float_file, params, note)
    print(f'wrote {args.set_file} and {args.float_file}')
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv))
