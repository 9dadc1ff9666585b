#!/usr/bin/env python3
"""Bit-accurate model of the receive FFT path and the search for its shift schedules.

The model follows the rounding rules of the FFT section of the receive unit
notes: rotation by the downlink NCO, conjugation, the downlink IFFT's stages,
twiddles and output rounding, and the conjugation of the result. The search
runs every placement of S shifts over random uplink symbols or PRACH
sequences and prints, per S, the placements with the best signal-to-error
ratio among those whose internal values stay below the peak limit.
"""

import argparse
import itertools
import pathlib
import re

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
N = 2048
STAGES = 11
W = 18  # internal I and Q
ONE = 8192.0  # 1.0 in s2.13


def _rom_lines(path):
    return (ROOT / path).read_text().splitlines()


def _load_sin_rom():
    table = {}
    for line in _rom_lines("rtl/tba_mix_sin_rom.sv"):
        match = re.search(r"9'd(\d+): o_value = 17'd(\d+);", line)
        if match:
            table[int(match.group(1))] = int(match.group(2))
    return np.array([table[i] for i in range(257)], dtype=np.int64)


def _load_twiddle_rom():
    cos = np.zeros(512, dtype=np.int64)
    sin = np.zeros(512, dtype=np.int64)
    for line in _rom_lines("rtl/tba_fft_twiddle_rom.sv"):
        match = re.search(r"\{15'd(\d+), 15'd(\d+)\}\s*,?\s*// (\d+)", line)
        if match:
            index = int(match.group(3))
            cos[index] = int(match.group(1))
            sin[index] = int(match.group(2))
    return cos, sin


SIN_ROM = _load_sin_rom()
TW_COS, TW_SIN = _load_twiddle_rom()


def wrap(value, bits):
    """Two's complement wrap to a signed width."""
    value = np.asarray(value, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(value >= (1 << (bits - 1)), value - (1 << bits), value)


def round_even(value, drop):
    """Shift right by drop bits, rounding half to even."""
    value = np.asarray(value, dtype=np.int64)
    whole = value >> drop
    rest = value - (whole << drop)
    half = 1 << (drop - 1)
    up = (rest > half) | ((rest == half) & ((whole & 1) == 1))
    return whole + up


def clip(value, low, high):
    value = np.asarray(value, dtype=np.int64)
    return np.clip(value, low, high), (value < low) | (value > high)


# NCO (tba_mix_nco), phase of 32 bits
def nco(phase):
    phase = np.asarray(phase, dtype=np.int64) & 0xFFFFFFFF
    quadrant = phase >> 30
    index_sin = ((phase >> 22) & 0xFF) + ((phase >> 21) & 1)
    index_cos = 256 - index_sin
    delta = wrap(phase & 0x3FFFFF, 22) >> 8
    delta_rad = wrap((delta * 12868) >> 12, 17)
    sin_t = SIN_ROM[index_sin]
    cos_t = SIN_ROM[index_cos]
    sin6 = wrap(((sin_t << 7) + 64 + ((delta_rad * cos_t) >> 16)) >> 7, 18)
    cos6 = wrap(((cos_t << 7) + 64 - ((delta_rad * sin_t) >> 16)) >> 7, 18)
    cos_o = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [cos6, -sin6, -cos6], sin6)
    sin_o = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [sin6, cos6, -sin6], -cos6)
    return cos_o, sin_o


ROT_COS, ROT_SIN = nco(np.arange(N) << 20)


def rotate(x_re, x_im, rotate_on=True):
    """Rotated and conjugated sample u = conj(x exp(-j pi n / 2048)) fed to the IFFT."""
    cos = ROT_COS if rotate_on else np.full(N, 65536)
    sin = ROT_SIN if rotate_on else np.zeros(N, dtype=np.int64)
    u_re = round_even(x_re * cos + x_im * sin, 16)
    u_im = round_even(x_re * sin - x_im * cos, 16)
    u_re, sat_re = clip(u_re, -32768, 32767)
    u_im, sat_im = clip(u_im, -32767, 32767)
    return u_re, u_im, bool(np.any(sat_re | sat_im))


def bitrev(value, bits=STAGES):
    result = np.zeros_like(value)
    for b in range(bits):
        result |= ((value >> b) & 1) << (bits - 1 - b)
    return result


POS = np.arange(N)
OUT_INDEX = bitrev(POS)
LIM = 1 << (W - 1)


def ifft_hw(u_re, u_im, shift, peaks=None):
    """tba_fft on one job in natural order; returns natural-order outputs and a saturation flag."""
    re = np.asarray(u_re, dtype=np.int64) << 2
    im = np.asarray(u_im, dtype=np.int64) << 2
    sat = False
    for s in range(STAGES):
        d = 1 << (STAGES - 1 - s)
        halve = (shift >> s) & 1
        a_re = re.reshape(-1, 2, d)[:, 0, :]
        a_im = im.reshape(-1, 2, d)[:, 0, :]
        b_re = re.reshape(-1, 2, d)[:, 1, :].copy()
        b_im = im.reshape(-1, 2, d)[:, 1, :].copy()
        if s % 2 == 1:
            odd = (np.arange(b_re.shape[0]) % 2 == 1)[:, None]
            b_re, b_im = np.where(odd, -b_im, b_re), np.where(odd, b_re, b_im)
        top = [a_re + b_re, a_im + b_im]
        bot = [a_re - b_re, a_im - b_im]
        outs = []
        for value in top + bot:
            if halve:
                outs.append(round_even(value, 1))
            else:
                clipped, over = clip(value, -LIM, LIM - 1)
                sat |= bool(np.any(over))
                outs.append(clipped)
        re = np.stack([outs[0], outs[2]], axis=1).reshape(-1)
        im = np.stack([outs[1], outs[3]], axis=1).reshape(-1)
        if peaks is not None:
            peaks.append(max(np.abs(re).max(), np.abs(im).max()) / LIM)
        if s % 2 == 1:
            pair = s // 2
            span = STAGES - 2 * pair
            quarter = span - 2
            n3 = POS & ((1 << quarter) - 1)
            k1 = (POS >> (span - 1)) & 1
            k2 = (POS >> (span - 2)) & 1
            exponent = (k1 * n3 + k2 * 2 * n3) << (2 * pair)
            index = exponent & 511
            quad = exponent >> 9
            cos_v = TW_COS[index]
            sin_v = TW_SIN[index]
            tw_re = np.select([quad == 0, quad == 1], [cos_v, -sin_v], -cos_v)
            tw_im = np.select([quad == 0, quad == 1], [sin_v, cos_v], -sin_v)
            acc_re = re * tw_re - im * tw_im
            acc_im = re * tw_im + im * tw_re
            re, over_re = clip(round_even(acc_re, 14), -LIM, LIM - 1)
            im, over_im = clip(round_even(acc_im, 14), -LIM, LIM - 1)
            sat |= bool(np.any(over_re | over_im))
            if peaks is not None:
                peaks[-1] = max(peaks[-1], max(np.abs(re).max(), np.abs(im).max()) / LIM)
    out_re, over_re = clip(round_even(re, 2), -32768, 32767)
    out_im, over_im = clip(round_even(im, 2), -32768, 32767)
    sat |= bool(np.any(over_re | over_im))
    nat_re = np.empty(N, dtype=np.int64)
    nat_im = np.empty(N, dtype=np.int64)
    nat_re[OUT_INDEX] = out_re
    nat_im[OUT_INDEX] = out_im
    return nat_re, nat_im, sat


def forward(x_re, x_im, shift, prach=False, peaks=None):
    """Bins written by the unit (all 2048 in natural order) and the job's saturation flag."""
    u_re, u_im, sat_rot = rotate(x_re, x_im, rotate_on=not prach)
    if prach:
        u_re = np.concatenate([u_re[: N // 2], np.zeros(N // 2, dtype=np.int64)])
        u_im = np.concatenate([u_im[: N // 2], np.zeros(N // 2, dtype=np.int64)])
    y_re, y_im, sat_fft = ifft_hw(u_re, u_im, shift, peaks)
    out_im, sat_conj = clip(-y_im, -32768, 32767)
    written = np.arange(N) % 2 == 0 if prach else np.ones(N, dtype=bool)
    sat_conj = bool(np.any(sat_conj & written))
    return y_re, out_im, sat_rot or sat_fft or sat_conj


def reference(x, shift, prach=False):
    """Double-precision bins of the specification."""
    scale = 2.0 ** -bin(shift).count("1")
    if prach:
        padded = np.concatenate([x[: N // 2], np.zeros(N // 2)])
        return np.fft.fft(padded) * scale
    return np.fft.fft(x * np.exp(-1j * np.pi * np.arange(N) / N)) * scale


# STIMULUS
def qam(rng, count, bits):
    m = 1 << (bits // 2)
    norm = np.sqrt(2.0 * (m * m - 1) / 3.0)
    levels = 2 * rng.integers(0, m, size=(2, count)) - (m - 1)
    return (levels[0] + 1j * levels[1]) / norm


def uplink_symbol(rng, n_rb, rms, bits=6, spread=True):
    """One 2048-sample uplink window at a complex rms of rms (1.0 = 8192 LSB)."""
    n_sc = 12 * n_rb
    data = qam(rng, n_sc, bits)
    if spread:
        # SC-FDMA: one user's DFT-spread block over the whole allocation
        data = np.fft.fft(data) / np.sqrt(n_sc)
    bins = np.zeros(N, dtype=complex)
    bins[(np.arange(n_sc) - n_sc // 2) % N] = data
    x = np.fft.ifft(bins) * N
    x = x * np.exp(1j * np.pi * np.arange(N) / N)  # half-subcarrier offset
    x *= rms * ONE / np.sqrt(np.mean(np.abs(x) ** 2))
    return np.round(x.real).astype(np.int64), np.round(x.imag).astype(np.int64)


def zadoff_chu(root, length=839):
    n = np.arange(length)
    return np.exp(-1j * np.pi * root * n * (n + 1) / length)


def prach_sequence(rng, rms, users=1, noise_db=None):
    """1,024 samples of one or more preambles over 839 bins, at a complex rms of rms."""
    bins = np.zeros(1024, dtype=complex)
    seq = np.zeros(1024, dtype=complex)
    for _ in range(users):
        zc = np.fft.fft(zadoff_chu(int(rng.integers(1, 838))))
        bins[:] = 0
        bins[(np.arange(839) - 419) % 1024] = zc
        part = np.fft.ifft(bins)
        seq += np.roll(part, int(rng.integers(0, 1024)))
    if noise_db is not None:
        noise = rng.standard_normal(1024) + 1j * rng.standard_normal(1024)
        seq = seq / np.sqrt(np.mean(np.abs(seq) ** 2))
        seq += noise / np.sqrt(2.0) * 10 ** (noise_db / 20)
    seq *= rms * ONE / np.sqrt(np.mean(np.abs(seq) ** 2))
    x = np.zeros(N, dtype=complex)
    x[:1024] = seq
    return np.round(x.real).astype(np.int64), np.round(x.imag).astype(np.int64)


def ser_db(x_re, x_im, shift, prach):
    ref = reference(x_re + 1j * x_im, shift, prach)
    peaks = []
    y_re, y_im, sat = forward(x_re, x_im, shift, prach, peaks)
    keep = slice(0, N, 2) if prach else slice(0, N)
    err = (y_re + 1j * y_im)[keep] - ref[keep]
    sig = np.sum(np.abs(ref[keep]) ** 2)
    out_peak = max(np.abs(y_re[keep]).max(), np.abs(y_im[keep]).max()) / 32768.0
    out_rms = np.sqrt(np.mean(np.abs(ref[keep]) ** 2)) / ONE
    return (10 * np.log10(sig / np.sum(np.abs(err) ** 2)), np.abs(err).max(), max(peaks + [out_peak]),
            sat, out_rms)


def cases(kind, rms, count, seed):
    rng = np.random.default_rng(seed)
    out = []
    for c in range(count):
        if kind == "prach":
            out.append(prach_sequence(rng, rms, users=1 + c % 3, noise_db=None if c % 2 else 0.0))
        else:
            out.append(uplink_symbol(rng, 100, rms, bits=(2, 4, 6)[c % 3], spread=c % 2 == 0))
    return out


def search(kind, rms, counts, trials, peak_limit, seed):
    jobs = cases(kind, rms, trials, seed)
    prach = kind == "prach"
    for s_count in counts:
        rows = []
        for stages in itertools.combinations(range(STAGES), s_count):
            shift = sum(1 << s for s in stages)
            worst_ser = 1e9
            worst_err = 0.0
            peak = 0.0
            sat = False
            out_rms = 0.0
            for x_re, x_im in jobs:
                ser, err, pk, st, o_rms = ser_db(x_re, x_im, shift, prach)
                worst_ser = min(worst_ser, ser)
                worst_err = max(worst_err, err)
                peak = max(peak, pk)
                sat |= st
                out_rms = max(out_rms, o_rms)
            rows.append((worst_ser, shift, stages, peak, worst_err, sat, out_rms))
        good = sorted([r for r in rows if r[3] < peak_limit and not r[5]], reverse=True)
        print("S = %d: %d of %d placements keep every peak below %.2f" % (
            s_count, len(good), len(rows), peak_limit))
        best = good[0][0] if good else 0.0
        near = sorted([r for r in good if r[0] > best - 0.1], key=lambda r: r[3])
        for label, chosen in (("best", good[:3]), ("lowest peak within 0.1 dB", near[:3])):
            print("  %s:" % label)
            for ser, shift, stages, peak, err, _, o_rms in chosen:
                print("    0x%03X  stages %-16s  min SER %6.2f dB  peak %.3f  max err %.2f LSB"
                      "  out rms %.3f" % (shift, ",".join(str(s) for s in stages), ser, peak, err,
                                          o_rms))


def noise_sigma(shift, prach=False):
    """Predicted rms error of one bin, per component, in output LSB.

    Rotation rounding (symbols only), each shifted stage, each twiddle product
    and the output rounding add independent errors; an error made at the output
    of stage s reaches a bin through 2^(10 - s) paths of unit gain, each later
    shifted stage halving it.
    """
    var = 0.0 if prach else N * (1.0 / 12.0) / 4.0 ** bin(shift).count("1")
    for s in range(STAGES):
        later = 4.0 ** -sum((shift >> t) & 1 for t in range(s + 1, STAGES))
        paths = 2.0 ** (STAGES - 1 - s)
        if (shift >> s) & 1:
            var += paths * later * 0.125 / 16.0
        if s % 2 == 1:
            var += paths * later * (1.0 / 12.0) / 16.0
    return np.sqrt(var + 0.09375)


def sweep(kind, shift, levels, trials, seed):
    prach = kind == "prach"
    sigma = noise_sigma(shift, prach)
    print("%s, fft_shift 0x%03X, predicted error %.3f LSB rms per component" % (kind, shift, sigma))
    for dbfs in levels:
        jobs = cases(kind, 10 ** (dbfs / 20), trials, seed)
        worst = 1e9
        peak = 0.0
        sat = False
        errs = []
        for x_re, x_im in jobs:
            ref = reference(x_re + 1j * x_im, shift, prach)
            pk = []
            y_re, y_im, st = forward(x_re, x_im, shift, prach, pk)
            keep = slice(0, N, 2) if prach else slice(0, N)
            err = (y_re + 1j * y_im)[keep] - ref[keep]
            errs.append(np.concatenate([err.real, err.imag]))
            worst = min(worst, 10 * np.log10(np.sum(np.abs(ref[keep]) ** 2) / np.sum(np.abs(err) ** 2)))
            peak = max(peak, max(pk), max(np.abs(y_re).max(), np.abs(y_im).max()) / 32768.0)
            sat |= st
        errs = np.concatenate(errs)
        print("  %6.1f dBFS  min SER %6.2f dB  peak %.3f  sat %d  error rms %.3f  max %.2f LSB (%.1f sigma)" % (
            dbfs, worst, peak, sat, np.sqrt(np.mean(errs ** 2)), np.abs(errs).max(),
            np.abs(errs).max() / sigma))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--kind", choices=("symbol", "prach"), default="symbol")
    parser.add_argument("--dbfs", type=float, nargs="+", default=[-13.0],
                        help="complex rms, 0 dBFS = 1.0 = 8192 LSB")
    parser.add_argument("--shifts", type=int, nargs="+", default=[4, 5, 6])
    parser.add_argument("--sweep", type=lambda v: int(v, 0), help="fft_shift to measure over --dbfs")
    parser.add_argument("--trials", type=int, default=12)
    parser.add_argument("--peak", type=float, default=0.65, help="largest internal value, of full scale")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.sweep is not None:
        sweep(args.kind, args.sweep, args.dbfs, args.trials, args.seed)
    else:
        search(args.kind, 10 ** (args.dbfs[0] / 20), args.shifts, args.trials, args.peak, args.seed)


if __name__ == "__main__":
    main()
