#!/usr/bin/env python3
"""Fit FIR start coefficients to a fixed 2-D target with strong cross-track taps."""

import argparse
import os
import sys

import numpy as np

import fit_targets as fit

# The cross main tap into both outputs is half the own main tap. The second cross taps stay small, since
# the track-1 slicer has no cross term and fails wherever the cross terms can reach the own main tap. The
# fit runs on the default noisy channel, which keeps the main response on taps 5 and 6, and is checked
# noiseless. The track-2 slicer removes the cross part, which the check does with the written bits.
OWN = (29, 29)
CROSS = ((15, 4), (15, 4))
XTALK = 0.25


def cross_slicer_errors(problem, target, coefficients):
    cross = problem[2]
    return fit.slicer_errors(problem, target, coefficients, cross @ target[2:])


def signed_word(value, bits):
    return int(value) & ((1 << bits) - 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(fit.ROOT, "build", "chan"))
    parser.add_argument("--bits", type=int, default=60000)
    parser.add_argument("--out", default=os.path.join(fit.ROOT, "dv", "tests", "cases", "bank_xtalk.txt"))
    args = parser.parse_args()

    fit.CHANNEL["xtalk"] = XTALK
    lib = fit.load_channel(args.build)
    problems = fit.problems(*fit.record(lib, fit.FIT_SEED, args.bits), args.bits)
    fit.CHANNEL["noiseless"] = 1.0
    clean = fit.problems(*fit.record(lib, fit.CHECK_SEED, args.bits), args.bits)
    del fit.CHANNEL["noiseless"]

    filters = []
    report = []
    for output, name in enumerate(("y1", "y2")):
        target = np.array(OWN + CROSS[output], dtype=float)
        weights, _ = fit.target_fir(problems[output], target)
        coefficients = fit.quantize(weights, fit.COEF_MAX)
        filters.append(coefficients)
        x, own, cross = clean[output]
        desired = own @ target[:2] + cross @ target[2:]
        fixed = fit.fixed_output(x, coefficients, 128 if output == 0 else 256)
        report.append("%s check error mse %.3f, largest %.2f, early-decision error rate %.5f" %
                      (name, np.mean((fixed - desired) ** 2), np.max(np.abs(fixed - desired)),
                       (fit.slicer_errors if output == 0 else cross_slicer_errors)(clean[output], target,
                                                                                   coefficients)))

    f11, f21 = filters[0][:fit.TAPS], filters[0][fit.TAPS:]
    f12, f22 = filters[1][:fit.TAPS], filters[1][fit.TAPS:]
    for name, taps in (("F11", f11), ("F22", f22)):
        order = np.argsort(-np.abs(taps))
        if set(order[:2]) != {fit.MAIN_TAP, fit.MAIN_TAP + 1}:
            sys.exit("%s main response is not on taps 5 and 6: %s" % (name, taps.tolist()))

    own = signed_word(OWN[0], 8) | signed_word(OWN[1], 8) << 8 | signed_word(OWN[0], 8) << 16
    own |= signed_word(OWN[1], 8) << 24
    cross = signed_word(CROSS[0][0], 8) | signed_word(CROSS[0][1], 8) << 8
    cross |= signed_word(CROSS[1][0], 8) << 16 | signed_word(CROSS[1][1], 8) << 24

    settings = " ".join("%s=%g" % item for item in fit.CHANNEL.items())
    lines = ["# bank start values from dv/scripts/fit_xtalk_bank.py, own target %s, cross target %s into y1 "
             "and %s into y2" % (list(OWN), list(CROSS[0]), list(CROSS[1])),
             "# channel seeds %d (fit) and %d (check), %d bits per track, %s" %
             (fit.FIT_SEED, fit.CHECK_SEED, args.bits, settings),
             "# offset value, hex, relative to the bank base"]
    for f, taps in enumerate((f11, f21, f12, f22)):
        for i, value in enumerate(taps):
            lines.append("%03x %08x" % (4 * (fit.TAPS * f + i), signed_word(value, 32)))
    lines.append("100 %08x" % own)
    lines.append("104 %08x" % cross)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(report))
    print("wrote %s" % os.path.relpath(args.out, fit.ROOT))


if __name__ == "__main__":
    main()
