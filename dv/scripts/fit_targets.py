#!/usr/bin/env python3
"""Fit the default 2-D target and FIR start coefficients on the test channel."""

import argparse
import ctypes
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
MODEL = os.path.join(ROOT, "dv", "model")

TAPS = 12
MAIN_TAP = 5
COEF_MAX = 511
SYNC_MARK = 0x1ACFFC1D

CHANNEL = {
    "pw50": 2.0,
    "xtalk": 0.25,
    "jitter": 0.04,
    "ar": 0.5,
    "snr_db": 26.0,
    "gain": 40.0,
    "t2_offset": 2e-4,
    "t2_phase": 0.3,
}
FIT_SEED = 1
CHECK_SEED = 2
# The second own tap is held to at most OWN_RATIO times the first. The free fit gives equal taps on this
# channel, and equal taps have a null at the Nyquist frequency, so all-transition data gives zero
# expected samples and its shifted copy cannot be told apart. Lower ratios leave the track-1 noise less
# predictable. At 0.75 the retrained perceptron left 0.68 to 0.80 of the pass-1 track-1 errors on seed 1006.
OWN_RATIO = 0.85

# Both targets are scaled to this own-tap energy (g0^2 + g1^2), which the default tracking gains assume.
ENERGY = 1700.0

# The early decisions slice with the own first tap alone, so the cross-track taps that the
# unconstrained fit finds (about a third of the own taps at xtalk 0.25) are scaled down to keep
# their error rate near 1e-3. The MIMO filters then cancel most of the crosstalk.
CROSS_SCALE = 0.3


def load_channel(build):
    lib_path = os.path.join(build, "libals_chan.so")
    source = os.path.join(MODEL, "als_chan.c")
    if not os.path.exists(lib_path) or os.path.getmtime(lib_path) < os.path.getmtime(source):
        os.makedirs(build, exist_ok=True)
        subprocess.check_call(["gcc", "-std=c99", "-D_DEFAULT_SOURCE", "-O2", "-fPIC", "-shared",
                               "-I" + MODEL, "-o", lib_path, source, "-lm"])
    lib = ctypes.CDLL(lib_path)
    lib.als_chan_create.restype = ctypes.c_void_p
    lib.als_chan_create.argtypes = [ctypes.c_int]
    lib.als_chan_free.argtypes = [ctypes.c_void_p]
    lib.als_chan_set.argtypes = [ctypes.c_void_p, ctypes.c_char_p, ctypes.c_double]
    lib.als_chan_write_sector.argtypes = [ctypes.c_void_p, ctypes.c_int, ctypes.c_int, ctypes.c_uint,
                                          ctypes.c_int, ctypes.c_int]
    lib.als_chan_bit.argtypes = [ctypes.c_void_p, ctypes.c_int, ctypes.c_int]
    lib.als_chan_bit_count.argtypes = [ctypes.c_void_p, ctypes.c_int]
    lib.als_chan_sample.argtypes = [ctypes.c_void_p, ctypes.c_int, ctypes.c_long]
    lib.als_chan_t2_instant.restype = ctypes.c_double
    lib.als_chan_t2_instant.argtypes = [ctypes.c_void_p, ctypes.c_long]
    return lib


def record(lib, seed, bits):
    chan = lib.als_chan_create(seed)
    for name, value in CHANNEL.items():
        lib.als_chan_set(chan, name.encode(), value)
    lib.als_chan_write_sector(chan, 1, 0, SYNC_MARK, bits + 400, 2 * seed + 1001)
    lib.als_chan_write_sector(chan, 2, 0, SYNC_MARK, bits + 400, 2 * seed + 1002)
    a = np.array([lib.als_chan_bit(chan, 1, i) for i in range(bits + 400)], dtype=float) * 2 - 1
    b = np.array([lib.als_chan_bit(chan, 2, i) for i in range(bits + 400)], dtype=float) * 2 - 1
    x1 = np.array([lib.als_chan_sample(chan, 1, k) for k in range(bits + 200)], dtype=float)
    x2 = np.array([lib.als_chan_sample(chan, 2, k) for k in range(bits + 200)], dtype=float)
    t2 = np.array([lib.als_chan_t2_instant(chan, j) for j in range(bits + 400)])
    lib.als_chan_free(chan)
    return a, b, x1, x2, t2


def lagrange(x, p):
    """cubic Lagrange interpolation of x at real instants p"""
    m = np.floor(p).astype(int)
    mu = p - m
    xm1, x0, xp1, xp2 = (x[np.clip(m + d, 0, len(x) - 1)] for d in (-1, 0, 1, 2))
    return (-mu * (mu - 1) * (mu - 2) / 6 * xm1 + (mu + 1) * (mu - 1) * (mu - 2) / 2 * x0
            - (mu + 1) * mu * (mu - 2) / 2 * xp1 + (mu + 1) * mu * (mu - 1) / 6 * xp2)


def tent(x):
    return np.maximum(0.0, 1.0 - np.abs(x))


def cross_terms(positions, amplitudes, times):
    """sum over bits of the tents at offsets 0 and 1 from each time"""
    first = np.zeros(len(times))
    second = np.zeros(len(times))
    order = np.searchsorted(positions, times)
    for shift in range(-3, 3):
        index = np.clip(order + shift, 0, len(positions) - 1)
        offset = times - positions[index]
        first += tent(offset) * amplitudes[index]
        second += tent(offset - 1.0) * amplitudes[index]
    return first, second


def history(u, v, rows):
    """columns u[n - i], v[n - i] for i < TAPS"""
    return np.column_stack([u[rows - i] for i in range(TAPS)] + [v[rows - i] for i in range(TAPS)])


def problems(a, b, x1, x2, t2, bits):
    """regressors and target columns of both outputs, equalizer delay MAIN_TAP"""
    rows = np.arange(40, bits)
    k = rows - MAIN_TAP
    y1_x = history(x1, x2, rows) / 128.0
    y1_own = np.column_stack([a[k], a[k - 1]])
    y1_cross = np.column_stack(cross_terms(t2, b, k.astype(float)))

    r1 = 2 * lagrange(x1, t2)
    r2 = 2 * lagrange(x2, t2)
    j = rows - MAIN_TAP
    y2_x = history(r1, r2, rows) / 256.0
    y2_own = np.column_stack([b[j], b[j - 1]])
    d0, d1 = cross_terms(np.arange(len(a), dtype=float), a, t2[j])
    y2_cross = np.column_stack([d0, d1])
    return (y1_x, y1_own, y1_cross), (y2_x, y2_own, y2_cross)


def joint_fit(problem, ratio):
    """least squares of FIR and target with own taps summing to one and |g1| <= ratio g0"""
    x, own, cross = problem
    design = np.column_stack([x, -(own[:, 0] - own[:, 1]), -cross])
    rhs = own[:, 1]
    solution, *_ = np.linalg.lstsq(design, rhs, rcond=None)
    first = solution[2 * TAPS]
    free = np.array([first, 1.0 - first, solution[2 * TAPS + 1], solution[2 * TAPS + 2]])
    if abs(free[1]) <= ratio * free[0]:
        return free, free

    # bound active, so refit FIR and cross taps against the own taps held on it
    second = np.copysign(ratio, free[1])
    held = np.array([1.0, second]) / (1.0 + second)
    design = np.column_stack([x, -cross])
    solution, *_ = np.linalg.lstsq(design, own @ held, rcond=None)
    return np.concatenate([held, solution[2 * TAPS:]]), free


def target_fir(problem, target):
    x, own, cross = problem
    desired = own @ target[:2] + cross @ target[2:]
    weights, *_ = np.linalg.lstsq(x, desired, rcond=None)
    return weights, desired


def energy(target):
    return target[0] ** 2 + target[1] ** 2


def quantize(values, limit):
    return np.clip(np.round(values), -limit - 1, limit).astype(int)


def fixed_output(x, coefficients, scale):
    shift = 7 if scale == 128 else 8
    raw = x * scale
    total = np.round(raw).astype(np.int64) @ coefficients
    return np.clip((total + (1 << (shift - 1))) >> shift, -128, 127)


def slicer_errors(problem, target, coefficients, removed=0.0):
    """error rate of the one-tap decision-feedback slicer of the early decisions"""
    x, own, _ = problem
    y = x @ coefficients - removed
    previous = -1.0
    errors = 0
    for value, bit in zip(y, own[:, 0]):
        decision = 1.0 if value - target[1] * previous >= 0 else -1.0
        errors += decision != bit
        previous = decision
    return errors / len(y)


def signed_word(value, bits):
    return value & ((1 << bits) - 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "chan"))
    parser.add_argument("--bits", type=int, default=60000)
    parser.add_argument("--ratio", type=float, default=OWN_RATIO)
    parser.add_argument("--out", default=os.path.join(ROOT, "dv", "tests", "cases", "bank_default.txt"))
    parser.add_argument("--set", action="append", default=[], metavar="NAME=VALUE",
                        help="channel setting in place of the default, for example pw50=1.05")
    args = parser.parse_args()
    for setting in args.set:
        name, value = setting.split("=")
        CHANNEL[name] = float(value)

    lib = load_channel(args.build)
    fit = problems(*record(lib, FIT_SEED, args.bits), args.bits)
    check = problems(*record(lib, CHECK_SEED, args.bits), args.bits)

    targets = []
    filters = []
    report = []
    for output, name in enumerate(("y1", "y2")):
        unit, free = joint_fit(fit[output], args.ratio)
        unit[2:] *= CROSS_SCALE
        target = quantize(unit * np.sqrt(ENERGY / energy(unit)), 127)
        weights, _ = target_fir(fit[output], target.astype(float))
        coefficients = quantize(weights, COEF_MAX)
        targets.append(target)
        filters.append(coefficients)

        for label, problem in (("fit", fit[output]), ("check", check[output])):
            x, own, cross = problem
            desired = own @ target[:2] + cross @ target[2:]
            real = x @ coefficients
            fixed = fixed_output(x, coefficients, 128 if output == 0 else 256)
            report.append("%s %-5s mse real %.3f  fixed %.3f  signal power %.1f" %
                          (name, label, np.mean((real - desired) ** 2), np.mean((fixed - desired) ** 2),
                           np.mean(desired ** 2)))
        report.append("%s target %s, own taps scaled to sum 1: %s (free fit %s), early-decision error rate %.4f" %
                      (name, target.tolist(), np.round(unit, 4).tolist(), np.round(free[:2], 4).tolist(),
                       slicer_errors(check[output], target, coefficients)))

    f11, f21 = filters[0][:TAPS], filters[0][TAPS:]
    f12, f22 = filters[1][:TAPS], filters[1][TAPS:]
    for name, taps in (("F11", f11), ("F21", f21), ("F12", f12), ("F22", f22)):
        report.append("%s %s" % (name, taps.tolist()))
    # the held taps fix the equalizer delay, which needs the largest tap on MAIN_TAP; with unequal own
    # taps tap 6 is no longer the second largest
    for name, taps in (("F11", f11), ("F22", f22)):
        if np.argmax(np.abs(taps)) != MAIN_TAP:
            sys.exit("%s main response is not on tap %d: %s" % (name, MAIN_TAP, taps.tolist()))

    g0, g1, c0, c1 = targets[0]
    f0, f1, d0, d1 = targets[1]
    own = (signed_word(int(g0), 8) | signed_word(int(g1), 8) << 8 | signed_word(int(f0), 8) << 16 |
           signed_word(int(f1), 8) << 24)
    cross = (signed_word(int(c0), 8) | signed_word(int(c1), 8) << 8 | signed_word(int(d0), 8) << 16 |
             signed_word(int(d1), 8) << 24)

    settings = " ".join("%s=%g" % item for item in CHANNEL.items())
    options = ["--ratio %g" % args.ratio] if args.ratio != OWN_RATIO else []
    options += ["--set " + item for item in args.set]
    command = " ".join(["dv/scripts/fit_targets.py"] + options)
    lines = ["# bank start values, generated by %s" % command,
             "# channel seeds %d (fit) and %d (check), %d bits per track, %s" %
             (FIT_SEED, CHECK_SEED, args.bits, settings),
             "# second own tap at most %g times the first, own-tap energy %g" % (args.ratio, ENERGY),
             "# offset value, hex, relative to the bank base"]
    for f, taps in enumerate((f11, f21, f12, f22)):
        for i, value in enumerate(taps):
            lines.append("%03x %08x" % (4 * (TAPS * f + i), signed_word(int(value), 32)))
    lines.append("100 %08x" % own)
    lines.append("104 %08x" % cross)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(report))
    print("wrote %s" % os.path.relpath(args.out, ROOT))


if __name__ == "__main__":
    main()
