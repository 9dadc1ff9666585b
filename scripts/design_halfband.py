#!/usr/bin/env python3
"""Design the half-band filters of tba_duc and tba_ddc and print their integer coefficients.

The RTL holds the printed lists as hand-written constants. For the interpolators the script
also checks that scipy.signal.resample_poly with the same coefficients matches the polyphase
form. With --ddc it prints the decimator sets of tba_ddc instead.
"""
import argparse
import itertools

import numpy as np
from scipy import signal

COEF_BITS = 17  # odd-phase coefficients are integers over 2**17
FS0 = 30.72e6


def halfband(pairs, passband, fs):
    """Equiripple half-band of 4 * pairs - 1 taps (Vaidyanathan-Nguyen)."""
    odd = signal.remez(2 * pairs, [0, 2 * passband / fs], [1], fs=1.0)
    return odd  # odd-phase taps, sum 1 up to the design error


def quantize(odd):
    """Odd-phase integers over 2**COEF_BITS, rounded to nearest."""
    pairs = len(odd) // 2
    return np.round(odd[:pairs] * 2 ** COEF_BITS).astype(np.int64)  # outer pair first


def full_list(half):
    """Half-band list over 2**(COEF_BITS + 1): zeros between the odd taps, 2**COEF_BITS centre."""
    pairs = len(half)
    odd = np.concatenate([half, half[::-1]])
    taps = np.zeros(4 * pairs - 1, dtype=np.int64)
    taps[0::2] = odd
    taps[2 * pairs - 1] = 2 ** COEF_BITS
    return taps


def report(name, taps, passband, stopband, fs):
    h = taps / 2.0 ** (COEF_BITS + 1)
    freq, resp = signal.freqz(2 * h, worN=1 << 16, fs=fs)
    mag = 20 * np.log10(np.abs(resp) + 1e-300)
    ripple = mag[freq <= passband].max() - mag[freq <= passband].min()
    atten = -mag[freq >= stopband].max()
    print(f"{name}: {len(taps)} taps, scale 2**{COEF_BITS + 1}")
    print(f"  list   {taps.tolist()}")
    print(f"  passband ripple {ripple:.5f} dB peak-to-peak to {passband / 1e6:.2f} MHz")
    print(f"  stopband attenuation {atten:.2f} dB from {stopband / 1e6:.2f} MHz")
    print(f"  group delay {(len(taps) - 1) // 2} output samples")
    print(f"  DC gain error {20 * np.log10(taps.sum() / 2.0 ** (COEF_BITS + 1)):.6f} dB")
    return h


def polyphase(x, taps):
    """x2 interpolation as the RTL computes it, in real arithmetic, centred."""
    pairs = (len(taps) + 1) // 4
    odd = taps[0::2] / 2.0 ** COEF_BITS
    pad = np.concatenate([np.zeros(pairs), x, np.zeros(pairs)])
    out = np.zeros(2 * len(x))
    out[0::2] = x
    for n in range(len(x)):
        window = pad[n + 1:n + 1 + 2 * pairs]  # x[n - pairs + 1] .. x[n + pairs]
        out[2 * n + 1] = np.dot(odd, window)
    return out


# DECIMATORS
# The down-converter reuses the interpolators' designs, but its gain at DC must be exactly
# one, so the odd taps are quantized with their sum held at 2**(COEF_BITS - 1).
DDC_PASSBAND = 9e6
DDC_FS = 4 * FS0
DDC_STAGES = (  # name, pairs, input rate, first frequency that folds into the passband
    ("h1", 3, DDC_FS, DDC_FS / 2 - DDC_PASSBAND),
    ("h2", 6, DDC_FS / 2, DDC_FS / 4 - DDC_PASSBAND),
)
DDC_NUDGE = 3  # largest change of one pair from its rounded value
DDC_GRID = 1 << 14


def decimator_list(pairs):
    """Full list over 2**(COEF_BITS + 1) from the odd-phase integers, outer pair first."""
    return full_list(np.asarray(pairs, dtype=np.int64))


def decimator_figures(taps, fs, stopband, passband=DDC_PASSBAND, grid=DDC_GRID):
    """Passband ripple (dB peak-to-peak) and attenuation of the folding band (dB) of h = taps / scale."""
    h = np.asarray(taps, dtype=float) / 2.0 ** (COEF_BITS + 1)
    freq = np.linspace(0.0, fs / 2, grid)
    _, resp = signal.freqz(h, worN=freq, fs=fs)
    mag = 20 * np.log10(np.abs(resp) + 1e-300)
    ripple = mag[freq <= passband].max() - mag[freq <= passband].min()
    atten = -mag[freq >= stopband].max()
    return ripple, atten


def chain_figures(taps1, taps2, passband=DDC_PASSBAND, grid=DDC_GRID):
    """Ripple of the cascade over the passband and its worst alias into the passband at 30.72 Msps.

    Every ADC frequency f + k 30.72 MHz (k = 1, 2, 3) folds onto f in the output, so the alias
    figure is the cascade's gain there, over |f| up to the passband edge."""
    h1 = np.asarray(taps1, dtype=float) / 2.0 ** (COEF_BITS + 1)
    h2 = np.asarray(taps2, dtype=float) / 2.0 ** (COEF_BITS + 1)

    def cascade(freq):
        _, r1 = signal.freqz(h1, worN=freq, fs=DDC_FS)
        _, r2 = signal.freqz(h2, worN=freq, fs=DDC_FS / 2)
        return np.abs(r1 * r2)

    band = np.linspace(-passband, passband, grid)
    gain = 20 * np.log10(cascade(band))
    ripple = gain.max() - gain.min()
    alias = min(-20 * np.log10(cascade(band + k * FS0).max()) for k in (1, 2, 3))
    return ripple, alias


def ddc_quantize(pairs, fs, stopband):
    """Odd-phase integers that sum to 2**(COEF_BITS - 1), outer pair first.

    Each pair moves at most DDC_NUDGE from its rounded value. Of the sets with the exact sum the
    one with the most folding-band attenuation is kept, the smaller ripple breaking a tie."""
    rounded = quantize(halfband(pairs, DDC_PASSBAND, fs))
    need = 2 ** (COEF_BITS - 1) - int(rounded.sum())
    best = None
    for nudge in itertools.product(range(-DDC_NUDGE, DDC_NUDGE + 1), repeat=pairs):
        if sum(nudge) != need:
            continue
        trial = rounded + np.array(nudge, dtype=np.int64)
        ripple, atten = decimator_figures(decimator_list(trial), fs, stopband, grid=1 << 11)
        key = (round(atten, 6), -round(ripple, 6))
        if best is None or key > best[0]:
            best = (key, trial)
    return best[1]


def ddc_sets():
    """The decimator lists of tba_ddc as {name: (odd-phase pairs, full list)}."""
    sets = {}
    for name, pairs, fs, stopband in DDC_STAGES:
        odd = ddc_quantize(pairs, fs, stopband)
        sets[name] = (odd, decimator_list(odd))
    return sets


def ddc_main():
    sets = ddc_sets()
    for name, pairs, fs, stopband in DDC_STAGES:
        odd, taps = sets[name]
        ripple, atten = decimator_figures(taps, fs, stopband)
        print(f"{name}: {len(taps)} taps at {fs / 1e6:.2f} Msps, scale 2**{COEF_BITS + 1}, "
              f"sum {taps.sum()}")
        print(f"  list   {taps.tolist()}")
        print(f"  odd-phase pairs (outer first) {odd.tolist()}")
        print(f"  passband ripple {ripple:.5f} dB peak-to-peak to {DDC_PASSBAND / 1e6:.2f} MHz")
        print(f"  folding band attenuation {atten:.2f} dB from {stopband / 1e6:.2f} MHz")
    ripple, alias = chain_figures(sets["h1"][1], sets["h2"][1])
    print(f"chain: passband ripple {ripple:.5f} dB peak-to-peak over +-{DDC_PASSBAND / 1e6:.0f} MHz,"
          f" worst alias into it {alias:.2f} dB down")

    rng = np.random.default_rng(1)
    x = rng.standard_normal(400) + 1j * rng.standard_normal(400)
    h1 = sets["h1"][1] / 2.0 ** (COEF_BITS + 1)
    h2 = sets["h2"][1] / 2.0 ** (COEF_BITS + 1)
    ref = signal.resample_poly(signal.resample_poly(x, 1, 2, window=h1), 1, 2, window=h2)
    own = np.convolve(np.convolve(x, h1)[5::2][:200], h2)[11::2][:100]
    print("resample_poly against centred convolution, max difference", np.abs(ref - own).max())


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ddc", action="store_true", help="print the decimator sets of tba_ddc")
    if parser.parse_args().ddc:
        ddc_main()
        return

    hb1 = quantize(halfband(6, 9e6, 2 * FS0))
    hb2 = quantize(halfband(3, 9e6, 4 * FS0))
    taps1 = full_list(hb1)
    taps2 = full_list(hb2)
    h1 = report("HB1", taps1, 9e6, 21.72e6, 2 * FS0)
    h2 = report("HB2", taps2, 9e6, 52.44e6, 4 * FS0)
    print("HB1 odd-phase pairs (outer first):", hb1.tolist())
    print("HB2 odd-phase pairs (outer first):", hb2.tolist())

    rng = np.random.default_rng(1)
    x = rng.standard_normal(400)
    ref = signal.resample_poly(signal.resample_poly(x, 2, 1, window=h1), 2, 1, window=h2)
    own = polyphase(polyphase(x, taps1), taps2)
    print("resample_poly against polyphase, max difference", np.abs(ref - own).max())


if __name__ == "__main__":
    main()
