#!/usr/bin/env python3
"""Noise bandwidths that the loop gain words reach, checked against the required ranges."""

import argparse
import cmath
import math
import sys
from fractions import Fraction

SAMPLE_RATES_MSPS = (2.0, 8.4, 20.0, 75.0)
PERIOD_SECONDS = 1e-3
LENGTHS = (1, 20)
APPLY_DELAY = 128

GAIN_MAX = (1 << 17) - 1
SHIFT_MAX = 31

# Continuous-time damping of the PLL's K1/K2 pair
DAMPING = 1 / math.sqrt(2)

# Margins of the largest usable gain: the loop must stay stable at twice
# that gain (6 dB) and keep 30 degrees of phase at its crossover
GAIN_MARGIN = 2
PHASE_MARGIN_DEGREES = 30

STEP_LIMIT = 0.03

# One e_code full scale (32,767) per chip of code error, the slope of a
# narrow early-minus-late on BPSK. A steeper discriminator (SinBOC(1,1) is
# about four times steeper at narrow spacing) reaches the same bandwidths
# with smaller words.
DLL_SLOPE = 1

REQUIRED_HZ = {"PLL": (2.0, 30.0), "FLL": (1.0, 10.0), "DLL": (0.05, 5.0)}

# Scale of a gain word's K 2^G in rate per sample per unit error
WORD_SCALE = {"PLL": Fraction(1, 1 << 48), "FLL": Fraction(1, 1 << 48),
              "DLL": Fraction(DLL_SLOPE, 1 << 49)}


class Cell:
    """One sample rate and integration length."""

    def __init__(self, rate_msps, length):
        self.rate_msps = rate_msps
        self.length = length
        self.samples = round(rate_msps * 1e6 * PERIOD_SECONDS) * length
        self.seconds = self.samples / (rate_msps * 1e6)


def poly_mul(a, b):
    out = [Fraction(0)] * (len(a) + len(b) - 1)
    for i, x in enumerate(a):
        for j, y in enumerate(b):
            out[i + j] += x * y
    return out


def poly_add(a, b):
    size = max(len(a), len(b))
    a = [Fraction(0)] * (size - len(a)) + list(a)
    b = [Fraction(0)] * (size - len(b)) + list(b)
    return [x + y for x, y in zip(a, b)]


def nco_numerator(samples):
    """Numerator q(z) of the mean NCO phase of a dump per unit rate, over z^2 (z - 1).

    A dump runs the rate of the update before last for its first APPLY_DELAY
    samples and the last update's rate after that. The correlator sees the
    mean phase over the dump."""
    delay = APPLY_DELAY
    early = Fraction(delay * (delay + 1) // 2 + delay * (samples - 1 - delay), samples)
    late = Fraction((samples - 1 - delay) * (samples - delay) // 2, samples)
    return [late, samples - delay + early - late, delay - early]


def open_loop(loop, cell, gains):
    """Numerator and denominator of the open loop, highest power first.

    gains holds rates per sample per unit error: (proportional, integral) for
    the PLL, with the integral already multiplied by L, and (gain,) for the
    FLL and the DLL."""
    q = nco_numerator(cell.samples)
    if loop == "PLL":
        proportional, integral = gains
        numerator = poly_mul([proportional + integral, -proportional], q)
        denominator = poly_mul([1, 0, 0], [1, -2, 1])
    else:
        # The FLL's frequency integrator on the phase difference of two dumps
        # has the same loop as the DLL's rate on the code phase
        numerator = poly_mul([gains[0]], q)
        denominator = [Fraction(1), Fraction(-1), Fraction(0), Fraction(0)]
    return numerator, [Fraction(x) for x in denominator]


def closed_loop(loop, cell, gains):
    numerator, denominator = open_loop(loop, cell, gains)
    return numerator, poly_add(denominator, numerator)


def phase_margin(loop, cell, gains):
    """Smallest phase margin in degrees over the gain crossovers, from a log
    grid of frequencies refined by bisection."""
    numerator, denominator = open_loop(loop, cell, gains)
    numerator = [float(x) for x in numerator]
    denominator = [float(x) for x in denominator]

    def response(omega):
        z = cmath.exp(1j * omega)
        top = sum(c * z ** (len(numerator) - 1 - i) for i, c in enumerate(numerator))
        bottom = sum(c * z ** (len(denominator) - 1 - i) for i, c in enumerate(denominator))
        return top / bottom

    points = [math.pi * 10 ** (-i / 50) for i in range(400, -1, -1)]
    excess = [abs(response(omega)) - 1 for omega in points]
    margins = []
    for index in range(len(points) - 1):
        if excess[index] * excess[index + 1] > 0:
            continue
        low, high, low_excess = points[index], points[index + 1], excess[index]
        for _ in range(40):
            middle = 0.5 * (low + high)
            middle_excess = abs(response(middle)) - 1
            if low_excess * middle_excess <= 0:
                high = middle
            else:
                low, low_excess = middle, middle_excess
        phase = math.degrees(cmath.phase(response(high)))
        margins.append((phase + 360) % 360 - 180)
    return min(margins) if margins else None


def noise_sum(numerator, denominator):
    """Sum of the squared impulse response, or None if the loop is not stable.

    Jury's table of the denominator, with the numerator reduced alongside it,
    gives the sum as a by-product. We keep it in rational arithmetic because
    the narrowest loops have poles within 1e-11 of z = 1."""
    order = len(denominator) - 1
    a = list(denominator)
    b = [Fraction(0)] * (order + 1 - len(numerator)) + list(numerator)
    lead = a[0]
    if lead <= 0:
        return None
    total = Fraction(0)
    for k in range(order, 0, -1):
        alpha = a[k] / a[0]
        beta = b[k] / a[0]
        total += a[0] * beta * beta
        a, b = ([a[i] - alpha * a[k - i] for i in range(k)],
                [b[i] - beta * a[k - i] for i in range(k)])
        if a[0] <= 0:
            return None
    total += a[0] * (b[0] / a[0]) ** 2
    return total / lead


def bandwidth_hz(loop, cell, gains):
    """One-sided noise bandwidth B_L, or None if the loop is not stable."""
    numerator, denominator = closed_loop(loop, cell, gains)
    total = noise_sum(numerator, denominator)
    if total is None:
        return None
    return float(total) / (2 * cell.seconds)


def stable_with_margin(loop, cell, gains):
    wider = tuple(GAIN_MARGIN * gain for gain in gains)
    if bandwidth_hz(loop, cell, gains) is None or bandwidth_hz(loop, cell, wider) is None:
        return False
    margin = phase_margin(loop, cell, gains)
    return margin is not None and margin >= PHASE_MARGIN_DEGREES


def to_word(value, rounding=round):
    """(K, G) with K 2^G closest to value and the largest K, or None if out of range."""
    if value <= 0:
        return None
    shift = 0
    while value / (1 << shift) > GAIN_MAX:
        shift += 1
    gain = int(rounding(value / (1 << shift)))
    if gain > GAIN_MAX:
        shift += 1
        gain = int(rounding(value / (1 << shift)))
    if shift > SHIFT_MAX or gain < 1:
        return None
    return gain, shift


def word_value(word):
    return Fraction(word[0] << word[1])


def words_for_share(loop, cell, share, rounding=round):
    """Gain words for a share of the error corrected per dump.

    For the PLL the share is a, the proportional one, and b follows from the
    damping as b = a^2 / (4 damping^2)."""
    scale = WORD_SCALE[loop]
    if loop == "PLL":
        integral_share = share * share / (4 * DAMPING * DAMPING)
        k1 = to_word(share / cell.samples / scale, rounding)
        k2 = to_word(integral_share / cell.samples / cell.length / scale, rounding)
        if k1 is None or k2 is None:
            return None
        return (k1, k2)
    word = to_word(share / cell.samples / scale, rounding)
    return None if word is None else (word,)


def gains_of(loop, cell, words):
    scale = WORD_SCALE[loop]
    if loop == "PLL":
        return (word_value(words[0]) * scale, word_value(words[1]) * scale * cell.length)
    return (word_value(words[0]) * scale,)


def smallest_words(loop, cell):
    """Smallest gain words: K = 1, G = 0, with the PLL's K1 set for the damping."""
    if loop != "PLL":
        return ((1, 0),)
    integral = WORD_SCALE[loop] * cell.length
    share = 2 * DAMPING * math.sqrt(float(integral) * cell.samples)
    k1 = to_word(share / cell.samples / float(WORD_SCALE[loop]))
    return None if k1 is None else (k1, (1, 0))


def largest_share(loop, cell):
    """Largest share per dump that keeps the loop stable with the margin."""
    def stable(share):
        words = words_for_share(loop, cell, share, math.floor)
        return words is not None and stable_with_margin(loop, cell, gains_of(loop, cell, words))

    low, high = 1e-3, 4.0
    if not stable(low) or stable(high):
        return None
    for _ in range(40):
        middle = math.sqrt(low * high)
        if stable(middle):
            low = middle
        else:
            high = middle
    return low


def share_for_bandwidth(loop, cell, target_hz, top_share):
    """Share per dump whose loop has B_L = target_hz, or None beyond top_share."""
    def reached(share):
        words = words_for_share(loop, cell, share)
        if words is None:
            return 0.0
        return bandwidth_hz(loop, cell, gains_of(loop, cell, words))

    top = reached(top_share)
    if top is None or top < target_hz:
        return None
    low, high = top_share * 1e-12, top_share
    for _ in range(100):
        middle = math.sqrt(low * high)
        value = reached(middle)
        if value is not None and value < target_hz:
            low = middle
        else:
            high = middle
    return high


def step_of(words):
    return max(1 / word[0] for word in words)


def describe(words):
    return ", ".join(f"{gain:,} << {shift}" for gain, shift in words)


def evaluate(loop, cell):
    """Range, edge steps and problems of one loop in one cell."""
    result = {"problems": []}
    smallest = smallest_words(loop, cell)
    lowest = None if smallest is None else bandwidth_hz(loop, cell, gains_of(loop, cell, smallest))
    if lowest is None:
        result["problems"].append("smallest words not computable")
        return result
    result["lowest"] = lowest

    top_share = largest_share(loop, cell)
    if top_share is None:
        result["problems"].append("largest stable gain not found")
        return result
    largest = words_for_share(loop, cell, top_share, math.floor)
    result["highest"] = bandwidth_hz(loop, cell, gains_of(loop, cell, largest))
    result["largest"] = largest

    low_edge, high_edge = REQUIRED_HZ[loop]
    if lowest > low_edge:
        result["problems"].append(f"lowest {lowest:.3g} Hz above {low_edge} Hz")
    if result["highest"] < high_edge:
        result["problems"].append(f"highest {result['highest']:.3g} Hz below {high_edge} Hz")
    steps = []
    for edge in (low_edge, high_edge):
        share = share_for_bandwidth(loop, cell, edge, top_share)
        if share is None:
            steps.append(None)
            if lowest <= edge <= result["highest"]:
                result["problems"].append(f"no words found for {edge} Hz")
            continue
        step = step_of(words_for_share(loop, cell, share))
        steps.append(step)
        if step > STEP_LIMIT:
            result["problems"].append(f"step {step:.1%} at {edge} Hz")
    result["steps"] = steps
    return result


def print_words(loop, rate_msps, length, target_hz):
    cell = Cell(rate_msps, length)
    top_share = largest_share(loop, cell)
    share = None if top_share is None else share_for_bandwidth(loop, cell, target_hz, top_share)
    if share is None:
        print(f"{loop} {target_hz} Hz is out of reach at {rate_msps} Msps, {length} ms")
        return 1
    words = words_for_share(loop, cell, share)
    reached = bandwidth_hz(loop, cell, gains_of(loop, cell, words))
    print(f"{loop} at {rate_msps} Msps, {length} ms (N = {cell.samples:,}): "
          f"{describe(words)}, share per dump {share:.4g}, B_L {reached:.3f} Hz, "
          f"step {step_of(words):.4%}")
    return 0


def format_hz(value):
    if value is None:
        return "-"
    if value >= 0.01:
        return f"{value:.3g}"
    return f"{value:.1e}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--length", type=int, nargs="+", choices=LENGTHS, default=LENGTHS,
                        help="integration lengths in code periods")
    parser.add_argument("--loop", nargs="+", choices=tuple(REQUIRED_HZ), default=tuple(REQUIRED_HZ))
    parser.add_argument("--words", nargs=4, metavar=("LOOP", "RATE_MSPS", "MS", "HZ"),
                        help="print the gain words of one loop bandwidth and stop")
    options = parser.parse_args()
    if options.words:
        loop, rate, length, target = options.words
        return print_words(loop.upper(), float(rate), int(length), float(target))

    print(f"PLL damping {DAMPING:.3f}, gain margin {GAIN_MARGIN}x, phase margin "
          f"{PHASE_MARGIN_DEGREES} degrees, step limit {STEP_LIMIT:.0%}, "
          f"DLL slope {DLL_SLOPE} per chip, update {APPLY_DELAY} samples after the dump")
    print(f"{'ms':>3} {'Msps':>5} {'N':>9}  {'loop':4} {'lowest Hz':>9} {'highest Hz':>10} "
          f"{'step low':>8} {'step high':>9}  largest words")
    failures = 0
    for length in options.length:
        for rate in SAMPLE_RATES_MSPS:
            cell = Cell(rate, length)
            for loop in options.loop:
                try:
                    result = evaluate(loop, cell)
                except (ArithmeticError, ValueError) as error:
                    result = {"problems": [f"cannot compute ({error})"]}
                steps = result.get("steps", [None, None])
                step_text = ["-" if step is None else f"{step:.4%}" for step in steps]
                words = describe(result["largest"]) if "largest" in result else "-"
                print(f"{length:>3} {rate:>5} {cell.samples:>9,}  {loop:4} "
                      f"{format_hz(result.get('lowest')):>9} "
                      f"{format_hz(result.get('highest')):>10} "
                      f"{step_text[0]:>8} {step_text[1]:>9}  {words}")
                for problem in result["problems"]:
                    print(f"FAIL  {loop} at {rate} Msps, {length} ms: {problem}")
                    failures += 1
    if failures:
        print(f"FAIL  gain range: {failures} shortfalls")
        return 1
    print("PASS  gain range")
    return 0


if __name__ == "__main__":
    sys.exit(main())
