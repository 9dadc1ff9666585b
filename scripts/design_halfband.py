#!/usr/bin/env python3
"""Design the two half-band interpolators of tba_duc and print their integer coefficients.

The RTL holds the printed lists as hand-written constants. The script also checks that
scipy.signal.resample_poly with the same coefficients matches the polyphase form.
"""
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


def main():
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
