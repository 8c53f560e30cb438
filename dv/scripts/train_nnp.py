#!/usr/bin/env python3
"""Train the noise predictor on pass-1 steps of the bit-exact model and quantize it to a bank."""

import argparse
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases")

# media-noise reads of two sectors, each seed at 26, 28 and 30 dB; the BER tests read seeds 40 to 43
TRAIN_SEEDS = [1001, 1002, 1003, 1004, 1005]
VALID_SEEDS = [1006]
NUMPY_SEED = 7

# two sectors of 1010 on both tracks or of long runs on one track against 1010 on the other, as in
# twin-alltrans, at zero noise from each seed's own track-2 phase at +2e-4
PATTERN_TRAIN = ["%d:%d:2e-4" % (seed, track) for seed in (1011, 1012) for track in (0, 1, 2)]
PATTERN_VALID = ["1016:%d:2e-4" % track for track in (0, 1, 2)]

# pass-1 decisions wrong on this many bits of a track in a row mean that the loop has lost the bit or that
# a window has inverted a 1010 run, so the written bits do not give the noise there
LOST_RUN = 16

# hidden weights stay below 2, so that HID_SHIFT 8 keeps them in 8 bits
HIDDEN_LIMIT = 1.95

FIELDS = 14
HIDDEN = 8
LAYERS = 4
WEIGHTS = 368
BIASES = 34

# the samples and LLRs of step k itself are left out, because an estimate built on them pulls the
# samples back to the pass-1 decision
OWN_INPUTS = (2, 7, 12, 17)


def dump(build, reads, path):
    run_twin = os.path.join(build, "chan", "run_twin")
    subprocess.check_call(["make", "-s", "BUILD=" + os.path.relpath(build, ROOT), run_twin], cwd=ROOT)
    subprocess.check_call([run_twin, "dump", os.path.join(CASES, "bank_default.txt"), path]
                          + [str(r) for r in reads], cwd=ROOT)
    return np.fromfile(path, dtype=np.int32).reshape(-1, FIELDS)


def lost(steps):
    """Steps within two places of LOST_RUN or more wrong pass-1 decisions in a row on a track."""
    out = np.zeros(len(steps), dtype=bool)
    for track in range(2):
        index = np.where(steps[:, 12 + track] >= 0)[0]
        wrong = (steps[index, 6 + track] > 0) != (steps[index, 12 + track] == 1)
        edges = np.diff(np.concatenate([[0], wrong.astype(np.int8), [0]]))
        for start, stop in zip(np.where(edges == 1)[0], np.where(edges == -1)[0]):
            if stop - start >= LOST_RUN:
                out[max(index[start] - 2, 0):index[stop - 1] + 3] = True
    return out


def sat(x, bits):
    return np.clip(x, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def inputs(steps, llr_shift):
    """20 inputs per step: samples and shifted LLRs of steps k-2..k+2 of the same read."""
    kind = steps[:, 0]
    first = steps[:, 1].astype(bool)
    track1 = (kind == 0) | (kind == 2)
    track2 = (kind == 0) | (kind == 1)
    own = np.stack([np.where(track1, steps[:, 4], 0),
                    np.where(track2, steps[:, 5], 0),
                    np.where(track1, sat(steps[:, 6] >> llr_shift, 8), 0),
                    np.where(track2, sat(steps[:, 7] >> llr_shift, 8), 0)], axis=1)
    read = np.cumsum(first)
    n = len(steps)
    x = np.zeros((n, 20), dtype=np.int64)
    for d in range(-2, 3):
        index = np.arange(n) + d
        inside = (index >= 0) & (index < n)
        index = np.clip(index, 0, n - 1)
        inside &= read[index] == read
        for group in range(4):
            x[:, 5 * group + 2 + d] = np.where(inside, own[index, group], 0)
    return x


def targets(steps):
    noise = np.stack([steps[:, 4] - steps[:, 8] / 32.0, steps[:, 5] - steps[:, 9] / 32.0], axis=1)
    mask = steps[:, 10:12].astype(float) * ~lost(steps)[:, None]
    return noise * mask, mask


# float network: z1 = W1 x + b1, four tanh layers, linear outputs in sample units
def init(rng):
    sizes = [20] + [HIDDEN] * LAYERS + [2]
    return [[rng.normal(0, 1 / np.sqrt(a), (b, a)), np.zeros(b)] for a, b in zip(sizes[:-1], sizes[1:])]


def forward(params, x, scale):
    acts = [x * scale]
    for w, b in params[:-1]:
        acts.append(np.tanh(acts[-1] @ w.T + b))
    w, b = params[-1]
    return acts, acts[-1] @ w.T + b


def train(params, x, y, mask, scale, epochs, rate, rng, frozen):
    moments = [[np.zeros_like(p) for p in layer] for layer in params]
    squares = [[np.zeros_like(p) for p in layer] for layer in params]
    step = 0
    for epoch in range(epochs):
        order = rng.permutation(len(x))
        for start in range(0, len(x), 2048):
            batch = order[start:start + 2048]
            acts, out = forward(params, x[batch], scale)
            grad = 2 * (out - y[batch]) * mask[batch] / len(batch)
            grads = []
            for layer in range(len(params) - 1, -1, -1):
                w, b = params[layer]
                grads.append([grad.T @ acts[layer], grad.sum(0)])
                grad = grad @ w
                if layer:
                    grad = grad * (1 - acts[layer] ** 2)
            grads.reverse()
            grads[0][0][:, frozen] = 0
            step += 1
            for layer in range(len(params)):
                for k in range(2):
                    moments[layer][k] = 0.9 * moments[layer][k] + 0.1 * grads[layer][k]
                    squares[layer][k] = 0.999 * squares[layer][k] + 0.001 * grads[layer][k] ** 2
                    m = moments[layer][k] / (1 - 0.9 ** step)
                    v = squares[layer][k] / (1 - 0.999 ** step)
                    params[layer][k] -= rate * m / (np.sqrt(v) + 1e-8)
            for layer in range(1, LAYERS):
                np.clip(params[layer][0], -HIDDEN_LIMIT, HIDDEN_LIMIT, out=params[layer][0])
        rate *= 0.85
    return params


def natural(params, scale):
    """Weights on the raw inputs, hidden activations in -1..1, outputs in sample units."""
    out = [[w.copy(), b.copy()] for w, b in params]
    out[0][0] = out[0][0] * scale
    return out


def shift_for(limit):
    return int(np.clip(np.floor(np.log2(127.0 / limit)), 0, 15))


def quantize(nat, llr_shift):
    w1, b1 = nat[0]
    s1 = shift_for(np.abs(w1).max() * 32)
    sh = shift_for(max(np.abs(w).max() for w, _ in nat[1:LAYERS]) * 32 / 127)
    so = shift_for(np.abs(nat[LAYERS][0]).max() / 127)
    layers = [(np.round(w1 * 32 * 2 ** s1), np.round(b1 * 32))]
    layers += [(np.round(w * 32 * 2 ** sh / 127), np.round(b * 32)) for w, b in nat[1:LAYERS]]
    layers.append((np.round(nat[LAYERS][0] * 2 ** so / 127), np.round(nat[LAYERS][1])))
    layers = [(sat(w, 8).astype(np.int64), sat(b, 8).astype(np.int64)) for w, b in layers]
    shifts = llr_shift | s1 << 4 | sh << 8 | so << 12
    return layers, shifts


def dequantize(layers, shifts):
    """Float weights that the bank represents exactly, so that the twin runs the fixed-point network."""
    s1, sh, so = shifts >> 4 & 15, shifts >> 8 & 15, shifts >> 12 & 15
    nat = [[layers[0][0] / (32.0 * 2 ** s1), layers[0][1] / 32.0]]
    nat += [[w * 127 / (32.0 * 2 ** sh), b / 32.0] for w, b in layers[1:LAYERS]]
    nat.append([layers[LAYERS][0] * 127 / 2.0 ** so, layers[LAYERS][1].astype(float)])
    return nat


TABLE = np.array([int(np.sign(v) * np.floor(abs(v) + 0.5)) for v in 127 * np.tanh(np.arange(-16, 18) / 4.0)])


def tanh_pl(u):
    s = u >> 3
    low = TABLE[s + 16]
    return low + (((TABLE[s + 17] - low) * (u & 7) + 4) >> 3)


def neuron_layer(w, b, x, shift):
    acc = x @ w.T
    if shift:
        acc = acc + (1 << (shift - 1))
    return sat((acc >> shift) + b, 8)


def quantized_forward(layers, shifts, x):
    s1, sh, so = shifts >> 4 & 15, shifts >> 8 & 15, shifts >> 12 & 15
    h = tanh_pl(neuron_layer(*layers[0], x, s1))
    for w, b in layers[1:LAYERS]:
        h = tanh_pl(neuron_layer(w, b, h, sh))
    return neuron_layer(*layers[LAYERS], h, so)


def finetune(layers, shifts, x, y, mask, epochs, rng, frozen):
    """Quantization-aware fine-tuning: the forward pass is the integer one, the backward pass takes
    floor and round as identity and tanh_pl as 127 tanh(u / 32)."""
    master = [[w.astype(float), b.astype(float)] for w, b in layers]
    shift = [shifts >> 4 & 15] + [shifts >> 8 & 15] * (LAYERS - 1) + [shifts >> 12 & 15]
    moments = [[np.zeros_like(p) for p in layer] for layer in master]
    squares = [[np.zeros_like(p) for p in layer] for layer in master]
    rate, step = 0.2, 0
    for epoch in range(epochs):
        order = rng.permutation(len(x))
        for start in range(0, len(x), 4096):
            batch = order[start:start + 4096]
            acts, raws = [x[batch]], []
            for layer, (w, b) in enumerate(master):
                wq, bq = sat(np.round(w), 8).astype(np.int64), sat(np.round(b), 8).astype(np.int64)
                acc = acts[-1] @ wq.T
                if shift[layer]:
                    acc = acc + (1 << (shift[layer] - 1))
                raw = (acc >> shift[layer]) + bq
                raws.append(raw)
                u = sat(raw, 8)
                acts.append(tanh_pl(u) if layer < LAYERS else u)
            grad = 2 * (acts[-1] - y[batch]) * mask[batch] / len(batch)
            grads = []
            for layer in range(LAYERS, -1, -1):
                w = sat(np.round(master[layer][0]), 8)
                raw = raws[layer]
                if layer < LAYERS:
                    grad = grad * 127 / 32 * (1 - np.tanh(np.clip(raw, -128, 127) / 32) ** 2)
                grad = grad * ((raw >= -128) & (raw <= 127))
                grads.append([(grad / 2 ** shift[layer]).T @ acts[layer], grad.sum(0)])
                grad = (grad / 2 ** shift[layer]) @ w
            grads.reverse()
            grads[0][0][:, frozen] = 0
            step += 1
            for layer in range(len(master)):
                for k in range(2):
                    moments[layer][k] = 0.9 * moments[layer][k] + 0.1 * grads[layer][k]
                    squares[layer][k] = 0.999 * squares[layer][k] + 0.001 * grads[layer][k] ** 2
                    m = moments[layer][k] / (1 - 0.9 ** step)
                    v = squares[layer][k] / (1 - 0.999 ** step)
                    master[layer][k] = np.clip(master[layer][k] - rate * m / (np.sqrt(v) + 1e-8), -128, 127)
        rate *= 0.7
    return [(sat(np.round(w), 8).astype(np.int64), sat(np.round(b), 8).astype(np.int64)) for w, b in master]


def residual(estimate, y, mask):
    return np.sqrt(((estimate - y) ** 2 * mask).sum(0) / mask.sum(0))


def write_bank(path, layers, shifts, command):
    weights = np.concatenate([w.reshape(-1) for w, _ in layers])
    biases = np.concatenate([b for _, b in layers])
    assert len(weights) == WEIGHTS and len(biases) == BIASES
    with open(path, "w") as f:
        f.write("# generated by %s\n" % command)
        f.write("# perceptron weights, biases and shift word; offset value, hex, relative to the bank base\n")
        for n, v in enumerate(weights):
            f.write("%03x %08x\n" % (0x400 + 4 * n, int(v) & 0xFFFFFFFF))
        for n, v in enumerate(biases):
            f.write("%03x %08x\n" % (0xA00 + 4 * n, int(v) & 0xFFFFFFFF))
        f.write("b00 %08x\n" % shifts)


def write_float(path, nat, llr_shift, command):
    with open(path, "w") as f:
        f.write("# generated by %s\n" % command)
        f.write("# llr shift, then per layer the weights by neuron and input and the biases\n")
        f.write("%d\n" % llr_shift)
        for w, b in nat:
            for row in w:
                f.write(" ".join("%.9e" % v for v in row) + "\n")
            f.write(" ".join("%.9e" % v for v in b) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build"))
    parser.add_argument("--epochs", type=int, default=10)
    parser.add_argument("--tune-epochs", type=int, default=10)
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.makedirs(os.path.join(build, "nnp"), exist_ok=True)
    command = "make train-nnp (dv/scripts/train_nnp.py)"

    media_steps = dump(build, TRAIN_SEEDS, os.path.join(build, "nnp", "train.bin"))
    pattern_steps = dump(build, PATTERN_TRAIN, os.path.join(build, "nnp", "pattern.bin"))
    valid_steps = dump(build, VALID_SEEDS, os.path.join(build, "nnp", "valid.bin"))
    pattern_valid = dump(build, PATTERN_VALID, os.path.join(build, "nnp", "pattern_valid.bin"))
    print("pattern steps left out as lost: %d of %d (training), %d of %d (validation)" % (
        lost(pattern_steps).sum(), len(pattern_steps), lost(pattern_valid).sum(), len(pattern_valid)))

    # the LLR shift maps the 99th percentile of |L| on the media-noise reads to about the 8-bit limit
    llr = np.abs(media_steps[:, 6:8][media_steps[:, 10:12] == 1])
    llr_shift = int(np.clip(np.ceil(np.log2(np.percentile(llr, 99) / 127.0)), 0, 15))

    train_steps = np.concatenate([media_steps, pattern_steps])
    x, xv, xp = inputs(train_steps, llr_shift), inputs(valid_steps, llr_shift), inputs(pattern_valid, llr_shift)
    y, mask = targets(train_steps)
    yv, maskv = targets(valid_steps)
    yp, maskp = targets(pattern_valid)
    keep = mask.any(1)
    x, y, mask = x[keep], y[keep], mask[keep]
    scale = 1 / 64.0

    rng = np.random.default_rng(NUMPY_SEED)
    params = init(rng)
    params[0][0][:, list(OWN_INPUTS)] = 0
    params = train(params, x.astype(float), y, mask, scale, args.epochs, 3e-3, rng, list(OWN_INPUTS))
    nat = natural(params, scale)
    layers, shifts = quantize(nat, llr_shift)

    def report(what, estimate, estimate_pattern):
        print("%-31s %.3f %.3f   %.3f %.3f" % ((what,) + tuple(residual(estimate, yv, maskv))
                                               + tuple(residual(estimate_pattern, yp, maskp))))

    print("noise rms per track on the validation reads, media noise and zero-noise patterns")
    report("noise:", 0 * yv, 0 * yp)
    report("after the float predictor:", forward(nat, xv.astype(float), 1.0)[1], forward(nat, xp.astype(float), 1.0)[1])
    report("after rounding the weights:", quantized_forward(layers, shifts, xv), quantized_forward(layers, shifts, xp))
    layers = finetune(layers, shifts, x, y, mask, args.tune_epochs, rng, list(OWN_INPUTS))
    report("after fine-tuning:", quantized_forward(layers, shifts, xv), quantized_forward(layers, shifts, xp))
    print("llr shift %d, shift word %04x" % (llr_shift, shifts))

    # the twin takes the tuned bank's own weights rather than the float ones, which drift during tuning
    nat = dequantize(layers, shifts)
    report("twin on the tuned weights:", forward(nat, xv.astype(float), 1.0)[1], forward(nat, xp.astype(float), 1.0)[1])

    write_bank(os.path.join(CASES, "nnp_bank.txt"), layers, shifts, command)
    write_float(os.path.join(CASES, "nnp_float.txt"), nat, llr_shift, command)
    return 0


if __name__ == "__main__":
    sys.exit(main())
