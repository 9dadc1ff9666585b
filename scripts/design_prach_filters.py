#!/usr/bin/env python3
"""Design the PRACH decimation filters of tba_prach and print their integer coefficients.

Two equal half-bands take each stream from 30.72 to 7.68 Msps, and a symmetric FIR decimates
by six to 1.28 Msps for formats 0 to 3. Every list is a set of integers over 2**18 whose sum is
exactly 2**18, so each stage has a gain of exactly 1.0 at DC. The RTL holds the printed lists
as hand-written constants, and the script also prints the figures that the specification
quotes.
"""
import argparse

import numpy as np
from scipy import signal

SCALE_BITS = 18
SCALE = 2 ** SCALE_BITS
FS_STREAM = 30.72e6
FS_SHORT = FS_STREAM / 4  # 7.68 Msps, format 4
FS_LONG = FS_STREAM / 24  # 1.28 Msps, formats 0 to 3

# Preamble bins after the NCO: 839 x 1.25 kHz and 139 x 7.5 kHz
PASS_LONG = 525e3
PASS_SHORT = 521e3
MAX_RIPPLE_DB = 0.1
MIN_ALIAS_DB = 60.0

HB_PAIRS = 3
FIR_TAPS = 99  # 6 q + 3 with q = 16, so the taps split into whole blocks of three
FIR_WEIGHT = 8.0  # stopband weight of the equiripple design
GRID = 1 << 14


def halfband_list(pairs=HB_PAIRS):
    """Maximally flat half-band of 4 pairs - 1 taps over 2**18.

    The odd taps are the Lagrange weights that interpolate halfway between samples, so they
    are multiples of 2**-(2 pairs + 1) and the list is exact in 18 bits."""
    offsets = np.arange(2 * pairs) - (pairs - 0.5)
    odd = []
    for k, at in enumerate(offsets):
        weight = 1.0
        for m, other in enumerate(offsets):
            if m != k:
                weight *= (0.0 - other) / (at - other)
        odd.append(weight)
    taps = np.zeros(4 * pairs - 1)
    taps[0::2] = np.array(odd) / 2
    taps[2 * pairs - 1] = 0.5
    scaled = taps * SCALE
    assert np.allclose(scaled, np.round(scaled)), "half-band taps are not exact in 18 bits"
    return np.round(scaled).astype(np.int64)


def fir_bands(fs=FS_SHORT, passband=PASS_LONG):
    """Stopbands of the decimator by six: every band that folds onto the passband at 1.28 Msps."""
    bands = []
    k = 1
    while k * FS_LONG - passband < fs / 2:
        bands.append((k * FS_LONG - passband, min(k * FS_LONG + passband, fs / 2)))
        k += 1
    return bands


def fir_float(taps=FIR_TAPS, weight=FIR_WEIGHT):
    """Equiripple design over the passband and the folding bands, scaled to a DC gain of one."""
    edges = [0.0, PASS_LONG]
    desired = [1.0]
    weights = [1.0]
    for low, high in fir_bands():
        edges += [low, high]
        desired.append(0.0)
        weights.append(weight)
    h = signal.remez(taps, edges, desired, weight=weights, fs=FS_SHORT, maxiter=500)
    return h / h.sum()


def quantize_symmetric(h):
    """Integers over 2**18 with the sum held at exactly 2**18.

    Taps are rounded to nearest. An odd remainder moves the centre tap, and the rest moves the
    pairs whose rounding went furthest the other way, one step each."""
    exact = h * SCALE
    q = np.round(exact).astype(np.int64)
    centre = len(h) // 2
    need = SCALE - int(q.sum())
    if need % 2:
        q[centre] += 1 if need > 0 else -1
        need -= 1 if need > 0 else -1
    step = 1 if need > 0 else -1
    residual = (exact - q)[:centre] * step  # how far each pair was rounded against the step
    for index in np.argsort(-residual, kind="stable")[:abs(need) // 2]:
        q[index] += step
        q[len(h) - 1 - index] += step
    assert q.sum() == SCALE and np.array_equal(q, q[::-1])
    return q


def fir_list():
    return quantize_symmetric(fir_float())


def response(taps, freq, fs):
    _, resp = signal.freqz(np.asarray(taps, dtype=float) / SCALE, worN=np.asarray(freq), fs=fs)
    return np.abs(resp)


def stage_figures(taps, fs, passband, stopbands):
    """Ripple (dB peak to peak) over the passband and the least attenuation over the stopbands."""
    freq = np.linspace(0.0, fs / 2, GRID)
    gain_db = 20 * np.log10(response(taps, freq, fs) + 1e-300)
    ripple = np.ptp(gain_db[freq <= passband])
    alias = min(-gain_db[(freq >= low) & (freq <= high)].max() for low, high in stopbands)
    return ripple, alias


def chain_response(hb, fir, freq, long_form):
    """Gain of the chain at stream frequencies freq (Hz, 30.72 Msps stream)."""
    gain = response(hb, freq, FS_STREAM) * response(hb, freq, FS_STREAM / 2)
    if long_form:
        gain = gain * response(fir, freq, FS_SHORT)
    return gain


def chain_figures(hb, fir, long_form):
    """Ripple over the preamble's bins and the least attenuation of every stream frequency that
    folds onto them at the capture rate."""
    passband = PASS_LONG if long_form else PASS_SHORT
    rate = FS_LONG if long_form else FS_SHORT
    band = np.linspace(-passband, passband, GRID)
    gain_db = 20 * np.log10(chain_response(hb, fir, band, long_form))
    ripple = np.ptp(gain_db)
    alias = np.inf
    k_max = int(np.ceil(FS_STREAM / rate))
    for k in range(-k_max, k_max + 1):
        if k == 0:
            continue
        shifted = band + k * rate
        inside = np.abs(shifted) <= FS_STREAM / 2
        if inside.any():
            worst = chain_response(hb, fir, shifted[inside], long_form).max()
            alias = min(alias, -20 * np.log10(worst))
    return ripple, alias


def figures():
    """Every figure of the specification's tables, by name."""
    hb = halfband_list()
    fir = fir_list()
    result = {
        "hb1": stage_figures(hb, FS_STREAM, PASS_LONG, [(FS_STREAM / 2 - PASS_LONG, FS_STREAM / 2)]),
        "hb2": stage_figures(hb, FS_STREAM / 2, PASS_LONG,
                             [(FS_STREAM / 4 - PASS_LONG, FS_STREAM / 4)]),
        "fir": stage_figures(fir, FS_SHORT, PASS_LONG, fir_bands()),
        "long": chain_figures(hb, fir, True),
        "short": chain_figures(hb, fir, False),
    }
    sums = {"hb": np.abs(hb).sum() / SCALE, "fir": np.abs(fir).sum() / SCALE}
    return hb, fir, result, sums


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.parse_args()
    hb, fir, result, sums = figures()
    centre = len(fir) // 2
    print(f"half-band: {len(hb)} taps over 2**{SCALE_BITS}, sum {hb.sum()}")
    print(f"  list {hb.tolist()}")
    print(f"  absolute sum {sums['hb']:.6f}")
    print(f"decimator by six: {len(fir)} taps over 2**{SCALE_BITS}, sum {fir.sum()}")
    print(f"  centre and one side {fir[centre:].tolist()}")
    print(f"  absolute sum {sums['fir']:.6f}, largest tap {np.abs(fir).max()}")
    names = {"hb1": "half-band at 30.72 Msps", "hb2": "half-band at 15.36 Msps",
             "fir": "decimator by six at 7.68 Msps", "long": "chain, formats 0 to 3",
             "short": "chain, format 4"}
    for key, name in names.items():
        ripple, alias = result[key]
        print(f"{name}: ripple {ripple:.5f} dB peak-peak, folding attenuation {alias:.2f} dB")
    worst_ripple = max(result["long"][0], result["short"][0])
    worst_alias = min(result["long"][1], result["short"][1])
    ok = worst_ripple <= MAX_RIPPLE_DB and worst_alias >= MIN_ALIAS_DB
    print("figures met" if ok else "FIGURES NOT MET")
    return 0 if ok else 1


if __name__ == "__main__":
    raise SystemExit(main())
