#!/usr/bin/env python3
"""Check the acquisition model's transforms and search grid against NumPy."""

import argparse
import math
import sys

import numpy as np

# Worst-case error bounds, in units of the last bit.
#
# A stage rounds each component of (y + 2) >>> 2 and of the twiddle product
# once, half a unit each, so each rounding moves a point by at most
# sqrt(2) / 2. A twiddle is cmul(A[a], B[b]) of two tables rounded to half a
# unit at 65536 scale, so it is off from the true root by at most
# (|A| + |B|) * sqrt(2) / 2 + sqrt(2) / 2 units of 2^-16, and that error
# scales with the point it multiplies. A butterfly divided by four takes the
# mean of four inputs, so an error carried in from the stage before never
# grows. The bounds of the stages therefore add up.
ROUNDING = math.sqrt(2) / 2
TWIDDLE = 3 * ROUNDING / 65536


def fft_bound(points, largest):
    """Bound of the error of one transform whose inputs have modulus <= largest."""
    stages = int(round(math.log(points, 4)))
    bound = 0.0
    for stage in range(stages):
        # The spec bounds a stage's growth at four units
        modulus = largest + 4 * stage
        bound += ROUNDING
        if stage < stages - 1:
            bound += ROUNDING + TWIDDLE * modulus
    return bound


def check_fft(tokens, position):
    points, inverse, count = tokens[position:position + 3]
    position += 3
    worst_ratio = 0.0
    for _ in range(count):
        values = np.array(tokens[position:position + 4 * points], dtype=np.float64)
        position += 4 * points
        source = values[0:points] + 1j * values[points:2 * points]
        seen = values[2 * points:3 * points] + 1j * values[3 * points:4 * points]
        if inverse:
            expected = np.fft.ifft(source)
        else:
            expected = np.fft.fft(source) / points
        error = np.max(np.abs(seen - expected))
        bound = fft_bound(points, np.max(np.abs(source)))
        worst_ratio = max(worst_ratio, error / bound)
        kind = "inverse" if inverse else "forward"
        print(f"fft {kind} N={points}: max error {error:.2f}, bound {bound:.2f}")
        if not error <= bound:
            print(f"ERROR: fft {kind} N={points} error {error:.2f} above bound {bound:.2f}")
            return position, False
    return position, True


def rotation_tables():
    angles = 2 * np.pi * np.arange(64) / 64
    cosine = np.array([round(4096 * math.cos(a)) for a in angles], dtype=np.int64)
    sine = np.array([round(4096 * math.sin(a)) for a in angles], dtype=np.int64)
    return cosine, sine


def check_grid(tokens, position):
    points, periods, bins, prod_shift, power_shift = tokens[position:position + 5]
    position += 5
    rotations = []
    residuals = []
    for _ in range(bins):
        rotations.append(tokens[position])
        residuals.append(tokens[position + 1])
        position += 2
    samples = np.array(tokens[position:position + 2 * periods * points], dtype=np.int64)
    position += 2 * periods * points
    sample_i = samples[0::2].reshape(periods, points)
    sample_q = samples[1::2].reshape(periods, points)
    replica = np.array(tokens[position:position + points], dtype=np.float64)
    position += points
    grid = np.array(tokens[position:position + bins * points], dtype=np.float64)
    grid = grid.reshape(bins, points)
    position += bins * points

    cosine, sine = rotation_tables()
    code = np.conj(np.fft.fft(65536 * replica) / points)
    code_error = fft_bound(points, 65536)
    index = np.arange(points, dtype=np.int64)
    worst = 0.0
    ok = True

    for bin_number in range(bins):
        phase = (residuals[bin_number] * index) >> 26
        shifted = code[(index - rotations[bin_number]) % points]
        expected = np.zeros(points)
        bound = np.zeros(points)
        for period in range(periods):
            i = sample_i[period]
            q = sample_q[period]
            rotated = (i * cosine[phase] + q * sine[phase]) + 1j * (q * cosine[phase] - i * sine[phase])
            spectrum = np.fft.fft(rotated) / points
            spectrum_error = fft_bound(points, np.max(np.abs(rotated)))

            # Product, its error carried and its own rounding
            product = spectrum * shifted / 2.0**prod_shift
            product_error = (np.abs(spectrum) * code_error + np.abs(shifted) * spectrum_error
                             + spectrum_error * code_error) / 2.0**prod_shift
            if prod_shift > 0:
                product_error += ROUNDING
            largest = np.max(np.abs(product.real) + product_error)
            largest = max(largest, np.max(np.abs(product.imag) + product_error))
            if largest >= 65536:
                print(f"ERROR: grid bin {bin_number} product may clamp, the case cannot be checked")
                return position, False

            # An error at the inverse's input moves every output by at most its largest value
            output = np.fft.ifft(product)
            output_error = np.max(product_error) + fft_bound(points, np.max(np.abs(product)) + np.max(product_error))
            power = np.abs(output) ** 2 / 2.0**power_shift
            expected += power
            bound += (2 * np.abs(output) * output_error + output_error**2) / 2.0**power_shift + 1
        if np.max(expected + bound) >= 2.0**32:
            print(f"ERROR: grid bin {bin_number} may saturate, the case cannot be checked")
            return position, False
        error = np.abs(grid[bin_number] - expected)
        worst = max(worst, np.max(error / bound))
        bad = np.nonzero(error > bound)[0]
        if bad.size:
            tau = bad[0]
            print(f"ERROR: grid bin {bin_number} tau {tau}: model {grid[bin_number][tau]:.0f}, "
                  f"NumPy {expected[tau]:.1f}, bound {bound[tau]:.1f}")
            ok = False

    best = np.unravel_index(np.argmax(grid), grid.shape)
    print(f"grid N={points} K={periods} bins={bins}: worst error {worst:.3f} of the bound, "
          f"peak at bin {best[0]} tau {best[1]}")
    return position, ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases", help="file written by the model test")
    options = parser.parse_args()
    with open(options.cases) as handle:
        words = handle.read().split()

    tokens = []
    kinds = []
    for word in words:
        if word in ("fft", "grid"):
            kinds.append((word, len(tokens)))
        else:
            tokens.append(int(word))
    if not kinds:
        print("ERROR: no cases in the file")
        return 1

    ok = True
    for kind, position in kinds:
        if kind == "fft":
            _, passed = check_fft(tokens, position)
        else:
            _, passed = check_grid(tokens, position)
        ok = ok and passed
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
