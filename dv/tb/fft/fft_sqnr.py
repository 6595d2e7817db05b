#!/usr/bin/env python3
"""FFT output shift study"""
import argparse
import sys

import numpy as np

POINTS = 512
OCCUPIED = np.arange(-150, 150) % POINTS
QUARTER_POWER = (0, 2, 1, 3)


def rnd(value, bits):
    if bits <= 0:
        return value
    return (value + (1 << (bits - 1))) >> bits


def rne(value, bits):
    if bits <= 0:
        return value
    quotient = value >> bits
    remainder = value - (quotient << bits)
    half = 1 << (bits - 1)
    up = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return quotient + up


def sat(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def round_away(value):
    return np.where(value >= 0, np.floor(value + 0.5), -np.floor(-value + 0.5)).astype(np.int64)


ANGLES = 2 * np.pi * np.arange(POINTS) / POINTS
TWIDDLE_COS = round_away(16384 * np.cos(ANGLES))
TWIDDLE_SIN = round_away(16384 * np.sin(ANGLES))
BIT_REVERSE = np.array([int(f"{p:09b}"[::-1], 2) for p in range(POINTS)])


def transform(re, im, width):
    """Fixed-point forward transform of the microarchitecture, rows of 512 inputs"""
    re = re.copy()
    im = im.copy()
    limit = 1 << (width - 1)
    largest = 0

    def track(*arrays):
        nonlocal largest
        largest = max(largest, *(int(np.abs(a).max()) for a in arrays))

    # Run four stage pairs
    span = POINTS
    while span >= 8:
        blocks = POINTS // span
        r = re.reshape(-1, blocks, 2, span // 2)
        i = im.reshape(-1, blocks, 2, span // 2)
        ar, br, ai, bi = r[:, :, 0].copy(), r[:, :, 1].copy(), i[:, :, 0].copy(), i[:, :, 1].copy()
        r[:, :, 0], r[:, :, 1] = rnd(ar + br, 1), rnd(ar - br, 1)
        i[:, :, 0], i[:, :, 1] = rnd(ai + bi, 1), rnd(ai - bi, 1)
        track(re, im)

        r = re.reshape(-1, blocks, 2, 2, span // 4)
        i = im.reshape(-1, blocks, 2, 2, span // 4)
        for half in range(2):
            ar, br = r[:, :, half, 0].copy(), r[:, :, half, 1].copy()
            ai, bi = i[:, :, half, 0].copy(), i[:, :, half, 1].copy()
            if half:
                br, bi = bi, -br
            r[:, :, half, 0], r[:, :, half, 1] = ar + br, ar - br
            i[:, :, half, 0], i[:, :, half, 1] = ai + bi, ai - bi
        track(re, im)

        power = np.array([k * QUARTER_POWER[q] for q in range(4) for k in range(span // 4)])
        index = (power * blocks) % POINTS
        wr, wi = TWIDDLE_COS[index], -TWIDDLE_SIN[index]
        r = re.reshape(-1, blocks, span)
        i = im.reshape(-1, blocks, span)
        ar, ai = r.copy(), i.copy()
        r[:] = np.where(power != 0, rnd(ar * wr - ai * wi, 14), ar)
        i[:] = np.where(power != 0, rnd(ar * wi + ai * wr, 14), ai)
        track(re, im)
        span //= 4

    # Run the last radix-2 stage
    r = re.reshape(-1, POINTS // 2, 2)
    i = im.reshape(-1, POINTS // 2, 2)
    ar, br, ai, bi = r[:, :, 0].copy(), r[:, :, 1].copy(), i[:, :, 0].copy(), i[:, :, 1].copy()
    r[:, :, 0], r[:, :, 1] = rnd(ar + br, 1), rnd(ar - br, 1)
    i[:, :, 0], i[:, :, 1] = rnd(ai + bi, 1), rnd(ai - bi, 1)
    track(re, im)
    if largest >= limit:
        raise SystemExit(f"internal value {largest} overflows {width} bits")

    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    out_re[:, BIT_REVERSE] = re
    out_im[:, BIT_REVERSE] = im
    return out_re, out_im


def peak_shift(re, im):
    peak = np.maximum(np.minimum(np.abs(re), 32767).max(1), np.minimum(np.abs(im), 32767).max(1))
    lead = np.floor(np.log2(np.maximum(peak, 1))).astype(int)
    return np.where(peak == 0, 15, 14 - lead)


def peak_rule(re, im):
    """Output and exponent with the exponent from the time-domain peak alone"""
    shift = peak_shift(re, im)[:, None]
    v_re, v_im = transform(sat(rnd(re << shift, 1), 15), sat(rnd(im << shift, 1), 15), 20)
    return sat(v_re, 16), sat(v_im, 16), 6 - shift[:, 0], np.zeros(len(re), int)


def bound_rule(re, im, wide=True, even=True):
    """Output and exponent with the output shift from the input bound"""
    shift = peak_shift(re, im)[:, None]
    if wide:
        x_re = np.clip(re << shift, -32767, 32767)
        x_im = np.clip(im << shift, -32767, 32767)
    else:
        x_re = sat(rnd(re << shift, 1), 15)
        x_im = sat(rnd(im << shift, 1), 15)
    larger = np.maximum(np.abs(x_re), np.abs(x_im))
    smaller = np.minimum(np.abs(x_re), np.abs(x_im))
    bound = (2 * larger + smaller).sum(1)
    out_shift = np.zeros(len(re), int)
    for s in range(5):
        out_shift += bound >= 511 << (12 + s)
    v_re, v_im = transform(x_re, x_im, 21 if wide else 20)
    rounding = rne if even else rnd
    out_re = np.stack([rounding(v_re[t], out_shift[t]) for t in range(len(re))])
    out_im = np.stack([rounding(v_im[t], out_shift[t]) for t in range(len(re))])
    exponent = (5 if wide else 6) - shift[:, 0] + out_shift
    return sat(out_re, 16), sat(out_im, 16), exponent, out_shift, (out_re, out_im)


def full_allocation(rng, count):
    """64QAM on bins -150 to 149, time-domain RMS per component from 300 to 6,000"""
    level = 10 ** rng.uniform(np.log10(300), np.log10(6000), count)
    spectrum = np.zeros((count, POINTS), complex)
    spectrum[:, OCCUPIED] = (rng.integers(0, 8, (count, 300)) * 2 - 7) + 1j * (
        rng.integers(0, 8, (count, 300)) * 2 - 7)
    time = np.fft.ifft(spectrum, axis=1)
    time *= (level / np.sqrt((np.abs(time) ** 2).mean(1) / 2))[:, None]
    re = np.clip(np.round(time.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(time.imag), -32768, 32767).astype(np.int64)
    return re, im


def narrow_allocation(rng, count):
    """One or two RBs of 256QAM at a random place, time-domain peak at full scale"""
    spectrum = np.zeros((count, POINTS), complex)
    for t in range(count):
        first = rng.integers(-150, 150 - 24)
        bins = np.arange(first, first + 12 * rng.integers(1, 3)) % POINTS
        spectrum[t, bins] = (rng.integers(0, 16, len(bins)) * 2 - 15) + 1j * (
            rng.integers(0, 16, len(bins)) * 2 - 15)
    time = np.fft.ifft(spectrum, axis=1)
    time *= (32767 / np.maximum(np.abs(time.real).max(1), np.abs(time.imag).max(1)))[:, None]
    return np.round(time.real).astype(np.int64), np.round(time.imag).astype(np.int64)


def sqnr(re, im, out_re, out_im, exponent):
    reference = np.fft.fft(re + 1j * im, axis=1)[:, OCCUPIED]
    error = (out_re + 1j * out_im)[:, OCCUPIED] * (2.0 ** exponent)[:, None] - reference
    return 10 * np.log10((np.abs(reference) ** 2).sum(1) / (np.abs(error) ** 2).sum(1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    failed = 0

    # Compare the SQNR of full-allocation symbols
    print(f"full allocation, {args.symbols} symbols, seed {args.seed}")
    re, im = full_allocation(rng, args.symbols)
    old = sqnr(re, im, *peak_rule(re, im)[:3])
    new_re, new_im, new_exp, new_shift, _ = bound_rule(re, im)
    new = sqnr(re, im, new_re, new_im, new_exp)
    for name, figure in (("peak rule", old), ("bound rule", new)):
        print(f"  {name:10s} SQNR dB  mean {figure.mean():6.2f}  10th percentile "
              f"{np.percentile(figure, 10):6.2f}  minimum {figure.min():6.2f}")
    print(f"  output shifts {np.bincount(new_shift, minlength=6).tolist()}")
    for name, wide, even in (("15-bit input", False, True), ("half-up rounding", True, False)):
        variant = sqnr(re, im, *bound_rule(re, im, wide, even)[:3])
        print(f"  bound rule with {name}: SQNR dB mean {variant.mean():6.2f}")
    for name, before, after in (("mean", old.mean(), new.mean()),
                                ("10th percentile", np.percentile(old, 10), np.percentile(new, 10)),
                                ("minimum", old.min(), new.min())):
        if after < before:
            print(f"  FAIL: {name} SQNR {after:.2f} dB below {before:.2f} dB")
            failed += 1

    # Count saturated bins of narrow allocations and full-scale tones
    print(f"one and two RBs at full scale, {args.symbols} symbols")
    re, im = narrow_allocation(rng, args.symbols)
    old_re, old_im = peak_rule(re, im)[:2]
    old_hits = int(((np.abs(old_re) >= 32767) | (np.abs(old_im) >= 32767)).any(1).sum())
    print(f"  peak rule  symbols with a saturated bin {old_hits}")
    cases = [(re, im)]
    n = np.arange(POINTS)
    tones = np.array([32767 * np.exp(1j * (2 * np.pi * k * n / POINTS + phase))
                      for k in range(POINTS) for phase in (0, np.pi / 8, 0.4636, np.pi / 4)])
    squares = np.array([32767 * (np.sign(np.cos(2 * np.pi * k * n / POINTS) + 1e-9) + 1j * np.sign(
        np.sin(2 * np.pi * k * n / POINTS) + 1e-9)) for k in range(POINTS)])
    tones = np.concatenate([tones, squares])
    cases.append((np.round(tones.real).astype(np.int64), np.round(tones.imag).astype(np.int64)))
    print(f"full-scale tones and square waves, {len(tones)} symbols")
    for case_re, case_im in cases:
        wide_re, wide_im = bound_rule(case_re, case_im)[4]
        largest = float(np.abs(wide_re + 1j * wide_im).max())
        print(f"  bound rule largest output magnitude {largest:.1f}")
        if largest >= 32743:
            print("  FAIL: output magnitude reaches 32,743")
            failed += 1

    print("TEST FAILED" if failed else "TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
