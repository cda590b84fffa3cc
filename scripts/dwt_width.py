#!/usr/bin/env python3
# =============================================================================
# dwt_width.py
# Fixed-point 9/7 and ICT error against the double model
# =============================================================================
import argparse
import math
import sys

import numpy as np

LEVELS = 5
SIZE = 128
WORD_FRACTION = 8
WORD_BITS = 32
LIFT_CHOSEN = 24
ICT_CHOSEN = 20

# Stands in for exact constants, and keeps every product inside 64 bits
EXACT = 28

# Double-model error from which the 0.2 dB rule is judged, in square LSB
JUDGED_ERROR = 1.0
RULE_DB = 0.2

# -----------------------------------------------------------------------------
# Double-precision constants
# -----------------------------------------------------------------------------

ALPHA = -1.586134342059924
BETA = -0.052980118572961
GAMMA = 0.882911075530934
DELTA = 0.443506852043971
K = 1.230174104914001
LIFT = (ALPHA, BETA, GAMMA, DELTA)
SCALE = (1.0 / K, K / 2.0)

ICT = np.array([[0.299, 0.587, 0.114],
                [-0.16875, -0.33126, 0.5],
                [0.5, -0.41869, -0.08131]])


def quantize(value, fraction):
    return int(math.floor(value * (1 << fraction) + 0.5))


def constants(lift_fraction, ict_fraction):
    return {
        "lift": [quantize(c, lift_fraction) for c in LIFT],
        "scale": [quantize(c, lift_fraction) for c in SCALE],
        "ict": [[quantize(c, ict_fraction) for c in row] for row in ICT],
    }


# -----------------------------------------------------------------------------
# One-dimensional lifting along axis 0, even first coordinate
# -----------------------------------------------------------------------------

def right(even):
    return np.concatenate([even[1:], even[-1:]])


def left(odd):
    return np.concatenate([odd[:1], odd[:-1]])


def forward_fixed(x, lift, scale, fraction):
    half = np.int64(1) << (fraction - 1)
    even = x[0::2].copy()
    odd = x[1::2].copy()
    odd += (lift[0] * (even + right(even)) + half) >> fraction
    even += (lift[1] * (left(odd) + odd) + half) >> fraction
    odd += (lift[2] * (even + right(even)) + half) >> fraction
    even += (lift[3] * (left(odd) + odd) + half) >> fraction
    even = (scale[0] * even + half) >> fraction
    odd = (scale[1] * odd + half) >> fraction
    return even, odd


def forward_double(x):
    even = x[0::2].copy()
    odd = x[1::2].copy()
    odd += ALPHA * (even + right(even))
    even += BETA * (left(odd) + odd)
    odd += GAMMA * (even + right(even))
    even += DELTA * (left(odd) + odd)
    return even * SCALE[0], odd * SCALE[1]


def inverse_double(even, odd):
    even = even / SCALE[0]
    odd = odd / SCALE[1]
    even -= DELTA * (left(odd) + odd)
    odd -= GAMMA * (even + right(even))
    even -= BETA * (left(odd) + odd)
    odd -= ALPHA * (even + right(even))
    x = np.empty((even.shape[0] * 2,) + even.shape[1:])
    x[0::2] = even
    x[1::2] = odd
    return x


# -----------------------------------------------------------------------------
# Two-dimensional decomposition, vertical first
# -----------------------------------------------------------------------------

def analyse(image, one_dimension):
    out = image.copy()
    size = image.shape[0]
    for _ in range(LEVELS):
        region = out[:size, :size]
        low, high = one_dimension(region)
        region = np.concatenate([low, high])
        low, high = one_dimension(region.T)
        out[:size, :size] = np.concatenate([low, high]).T
        size //= 2
    return out


def synthesise(coefficients):
    out = coefficients.copy()
    size = SIZE >> (LEVELS - 1)
    for _ in range(LEVELS):
        region = out[:size, :size]
        half = size // 2
        region = inverse_double(region.T[:half], region.T[half:]).T
        region = inverse_double(region[:half], region[half:])
        out[:size, :size] = region
        size *= 2
    return out


# -----------------------------------------------------------------------------
# Quantizer and dequantizer
# -----------------------------------------------------------------------------

def quantize_fixed(coefficients, precision, exponent):
    reciprocal = (1 << 32) // 2048
    shift = 29 + precision - exponent
    magnitude = np.abs(coefficients) * reciprocal
    magnitude = magnitude >> shift if shift >= 0 else magnitude << -shift
    return np.sign(coefficients) * magnitude


def quantize_double(coefficients, step):
    return np.sign(coefficients) * np.floor(np.abs(coefficients) / step)


def dequantize(indices, step):
    return np.sign(indices) * (np.abs(indices) + 0.5) * step


# -----------------------------------------------------------------------------
# Test images
# -----------------------------------------------------------------------------

def images(precision, signed, rng):
    low = -(1 << (precision - 1)) if signed else 0
    high = low + (1 << precision) - 1
    span = high - low
    y, x = np.mgrid[0:SIZE, 0:SIZE] / SIZE
    out = {}
    smooth = []
    for phase in range(3):
        field = 0.5 + 0.35 * np.sin(2 * np.pi * (x + 0.7 * y + phase / 3))
        field += 0.1 * np.cos(5 * np.pi * x * y)
        field = field * span + low + rng.normal(0, 0.02 * span + 0.5, field.shape)
        smooth.append(np.clip(np.rint(field), low, high).astype(np.int64))
    out["smooth"] = np.stack(smooth)
    out["noise"] = rng.integers(low, high + 1, (3, SIZE, SIZE), dtype=np.int64)
    return out, low, high


# -----------------------------------------------------------------------------
# Encode, decode and compare
# -----------------------------------------------------------------------------

def shifted(image, precision, signed):
    return image if signed else image - (1 << (precision - 1))


def components_fixed(image, table, ict_fraction, mct):
    if not mct:
        return [channel << WORD_FRACTION for channel in image]
    shift = ict_fraction - WORD_FRACTION
    half = np.int64(1) << (shift - 1)
    return [(sum(int(c) * image[i] for i, c in enumerate(row)) + half) >> shift
            for row in table["ict"]]


def reconstruct(coefficients, precision, signed, mct, low, high):
    planes = np.stack([synthesise(c) for c in coefficients])
    if mct:
        planes = np.einsum("ij,jyx->iyx", np.linalg.inv(ICT), planes)
    if not signed:
        planes = planes + (1 << (precision - 1))
    return planes, np.clip(np.rint(planes), low, high)


def psnr(reference, image, precision):
    error = np.mean((reference.astype(float) - image) ** 2)
    if error == 0:
        return math.inf
    return 10 * math.log10(((1 << precision) - 1) ** 2 / error)


def loss(reference_psnr, fixed_psnr):
    if reference_psnr == fixed_psnr:
        return 0.0
    return reference_psnr - fixed_psnr


def case(table, lift_fraction, ict_fraction, precision, signed, mct, image,
         low, high, exponent):
    step = 2.0 ** (precision - exponent)
    source = shifted(image, precision, signed)

    words = []
    for channel in components_fixed(source, table, ict_fraction, mct):
        one = lambda x: forward_fixed(x, table["lift"], table["scale"], lift_fraction)
        words.append(analyse(channel, one))
    peak = max(int(np.max(np.abs(w))) for w in words)
    assert peak < 1 << (WORD_BITS - 1)
    fixed = [dequantize(quantize_fixed(w, precision, exponent), step) for w in words]

    channels = source.astype(float)
    if mct:
        channels = np.einsum("ij,jyx->iyx", ICT, channels)
    reference = [dequantize(quantize_double(analyse(c, forward_double), step), step)
                 for c in channels]

    fixed_planes, fixed_image = reconstruct(fixed, precision, signed, mct, low, high)
    reference_planes, reference_image = reconstruct(reference, precision, signed, mct,
                                                    low, high)
    difference = fixed_planes - reference_planes
    added = float(np.mean(difference ** 2))
    deviation = float(np.max(np.abs(difference)))
    result = loss(psnr(image, reference_image, precision),
                  psnr(image, fixed_image, precision))
    judged = np.mean((reference_image - image) ** 2) >= JUDGED_ERROR
    return {
        "judged": result if judged else 0.0,
        "unjudged": 0.0 if judged else result,
        "added": added,
        "deviation": deviation,
        "peak": peak,
    }


def finest_exponent(precision):
    # Step exponents are at most B + 16, and Mb = G + eps - 1 at most 30 with G >= 1
    return min(precision + 16, 30)


def sweep(lift_fraction, ict_fraction, step_log2=None):
    table = constants(lift_fraction, ict_fraction)
    worst = {"judged": 0.0, "unjudged": 0.0, "added": 0.0, "deviation": 0.0, "peak": 0}
    for precision in range(1, 17):
        for signed in (False, True):
            rng = np.random.default_rng(precision * 2 + signed)
            pictures, low, high = images(precision, signed, rng)
            for image in pictures.values():
                for mct in (False, True):
                    if step_log2 is None:
                        exponent = finest_exponent(precision)
                    else:
                        exponent = min(precision - step_log2, finest_exponent(precision))
                    if exponent >= 0:
                        found = case(table, lift_fraction, ict_fraction, precision,
                                     signed, mct, image, low, high, exponent)
                        for key, value in found.items():
                            worst[key] = max(worst[key], value)
    return worst


def row(lift_fraction, ict_fraction, step_log2=None):
    worst = sweep(lift_fraction, ict_fraction, step_log2)
    floor = 10 * math.log10(1 + worst["added"] / JUDGED_ERROR)
    step = "finest" if step_log2 is None else f"2^{step_log2}"
    print(f"{lift_fraction:6d} {ict_fraction:6d} {step:>8} {worst['added']:10.5f} "
          f"{floor:9.4f} {worst['deviation']:10.4f} {worst['judged']:8.4f} "
          f"{worst['unjudged']:9.4f} {worst['peak']:10d}")
    return floor, worst["judged"]


def print_constants(lift_fraction, ict_fraction):
    table = constants(lift_fraction, ict_fraction)
    names = ("LIFT_ALPHA", "LIFT_BETA", "LIFT_GAMMA", "LIFT_DELTA", "SCALE_LOW",
             "SCALE_HIGH")
    for name, value in zip(names, table["lift"] + table["scale"]):
        print(f"{name:<10} {value:>10d}")
    for name, values in zip(("Y", "Cb", "Cr"), table["ict"]):
        print(f"{name:<10} " + " ".join(f"{v:>10d}" for v in values))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lift", type=int, nargs="*", default=list(range(14, 29)))
    parser.add_argument("--ict", type=int, nargs="*", default=list(range(14, 25)))
    parser.add_argument("--chosen", type=int, nargs=2, default=[LIFT_CHOSEN, ICT_CHOSEN])
    parser.add_argument("--steps", type=int, nargs="*", default=[-8, -4, -3, -2, -1, 0, 2, 4, 6])
    parser.add_argument("--constants", action="store_true")
    args = parser.parse_args()

    lift_chosen, ict_chosen = args.chosen
    if args.constants:
        print_constants(lift_chosen, ict_chosen)
        return

    print("  lift    ict     step      added  floor_db  deviation  judged  "
          "unjudged  peak_word")
    for fraction in args.lift:
        row(fraction, EXACT)
    for fraction in args.ict:
        row(EXACT, fraction)
    row(14, 14)

    # The chosen widths must hold the rule at the finest steps and wherever it is judged
    floor, judged = row(lift_chosen, ict_chosen)
    for step_log2 in args.steps:
        judged = max(judged, row(lift_chosen, ict_chosen, step_log2)[1])
    print(f"margin at the finest steps {RULE_DB - floor:.4f} dB, "
          f"judged {RULE_DB - judged:.4f} dB")
    if floor >= RULE_DB or judged >= RULE_DB:
        sys.exit(1)


if __name__ == "__main__":
    main()
