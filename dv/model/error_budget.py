import math
import sys

import numpy as np
from scipy.signal import resample_poly

import tba_model as tm

# Error budget of the sample path with CFR bypassed, in s2.13 LSB at the DAC
# port. Variances are per component (I or Q) unless a name says otherwise.

FFT_STAGES = 11
TWIDDLE_AFTER = (1, 3, 5, 7, 9)
INNER_STEP = 0.25  # s2.15 in s2.13 LSB
SHIFT_SCHEDULES = (0x350, 0x361, 0x2D1, 0x35A, 0x353, 0x2AD)

# one dropped bit rounded half to even: error 0 or +-q/2 with equal odds
HALVED_VAR = INNER_STEP ** 2 / 8
# many dropped bits
FINE_VAR = INNER_STEP ** 2 / 12
# s2.15 to s2.13, half to even: 0, -1/4, +-1/2, +1/4
OUTPUT_VAR = (0.0 + 0.0625 + 0.25 + 0.0625) / 4
# s1.14 twiddles, relative error power per multiplication
TWIDDLE_REL = 2 * (2.0 ** -14) ** 2 / 12

WINDOW_VAR = 1.0 / 12  # per rounding, at most two on one sample
HB_BOUND = 0.59
HB_VAR = 1.0 / 12 + (1.0 / 8) ** 2 / 12
MIX_TRUNC_STEP = 2.0 ** -4  # 2^-17 of 1.0
MIX_VAR = 1.0 / 12
MIX_REL_BOUND = 4e-5  # of the sum of g |x| over the carriers
NCO_REL = 1.9 / 65536

N_CARRIERS = 2
CARRIER_SUM_LIMIT = 32768.0  # sum of g |x| over the carriers, LSB
TAIL_PROBABILITY = 1e-12
ESTIMATE_ALLOWANCE_DB = 3.0
NOMINAL_RMS = 4096 * math.sqrt(1200) / 64  # 100 RBs, grid rms 4096, shift 0x2AD


def fft_error(shift_mask):
    """Signal-independent variance of the IFFT output and the part above the final rounding."""
    var = 0.0
    for stage in range(FFT_STAGES):
        var *= 2.0
        if (shift_mask >> stage) & 1:
            var = var / 4.0 + HALVED_VAR
        if stage in TWIDDLE_AFTER:
            var += FINE_VAR
    return var + OUTPUT_VAR, var


def interpolator_phases():
    """Impulse responses from one 30.72 Msps input to each of the four output phases."""
    hb1 = np.asarray(tm.HB1_TAPS, dtype=np.float64) / tm.HB_SCALE
    hb2 = np.asarray(tm.HB2_TAPS, dtype=np.float64) / tm.HB_SCALE
    x = np.zeros(64)
    x[32] = 1.0
    y = resample_poly(resample_poly(x, 2, 1, window=hb1), 2, 1, window=hb2)
    return [y[p::4] for p in range(4)]


def budget():
    phases = interpolator_phases()
    power_gain = [float(np.sum(g ** 2)) for g in phases]
    l1_gain = [float(np.sum(np.abs(g))) for g in phases]
    worst = max(SHIFT_SCHEDULES, key=lambda m: fft_error(m)[0])
    fft_var, fft_inner = fft_error(worst)

    # expected error power of one carrier through the interpolators, gain one
    carrier_var = (fft_var + 2 * WINDOW_VAR) * max(power_gain) + HB_VAR
    mix_var = MIX_VAR + N_CARRIERS * MIX_TRUNC_STEP ** 2 / 12
    bias = N_CARRIERS * MIX_TRUNC_STEP / 2
    abs_var = N_CARRIERS * carrier_var + mix_var + bias ** 2
    rel_power = len(TWIDDLE_AFTER) * TWIDDLE_REL + NCO_REL ** 2
    symbol_power = 2 * abs_var * 10 ** (ESTIMATE_ALLOWANCE_DB / 10)

    # sample bound: the random part at the tail probability of a circular
    # Gaussian, the systematic NCO and twiddle parts added in full
    sigma = math.sqrt(abs_var)
    radius = sigma * math.sqrt(2 * math.log(1 / TAIL_PROBABILITY))
    systematic = math.sqrt(2) * MIX_REL_BOUND * CARRIER_SUM_LIMIT
    sample_bound = radius + systematic

    floor_nominal = 10 * math.log10(NOMINAL_RMS ** 2 / symbol_power)
    return {
        "worst_schedule": worst,
        "fft_var": fft_var,
        "fft_inner_var": fft_inner,
        "interp_power_gain": power_gain,
        "interp_l1_gain": l1_gain,
        "carrier_var": carrier_var,
        "abs_var": abs_var,
        "rel_power_db": 10 * math.log10(rel_power),
        "symbol_error_power": symbol_power,
        "sample_bound": sample_bound,
        "nominal_rms": NOMINAL_RMS,
        "floor_nominal_db": floor_nominal,
    }


def main():
    figures = budget()
    for key, value in figures.items():
        if isinstance(value, list):
            value = " ".join("%.4f" % v for v in value)
        elif isinstance(value, float):
            value = "%.4f" % value
        elif key == "worst_schedule":
            value = "0x%03X" % value
        print("%-22s %s" % (key, value))
    return 0


if __name__ == "__main__":
    sys.exit(main())
