import numpy as np

import rx_model as rm

# FFT unit range in s2.13 LSB. The rotated sample and the bin are 16 bits,
# and the IFFT's 18-bit s2.15 path has the same range with two more bits.
FULL_SCALE = 32768.0

# Nodes are compared by magnitude, which no twiddle changes. Below full scale
# neither part can saturate, and above sqrt(2) of it one part must. In between
# the outcome depends on the phase, so no prediction is made there. The 5 %
# either side covers the design's roundings many times over.
CLEAR_BELOW = 0.95 * FULL_SCALE
SATURATED_ABOVE = 1.05 * np.sqrt(2.0) * FULL_SCALE

# Cycles in which one job can raise the FFT event: a cycle after its first
# read (r + 1) up to a cycle after its last write (r + 4152)
EVENT_SPAN = 4152


def stage_peaks(samples, fft_shift, rotate=True):
    """Largest magnitude of the FFT input and of the output of each of the
    eleven stages, each scaled by the shifts of that stage and the ones
    before, in s2.13 LSB.

    Stage s combines samples 2^(10 - s) apart, so its output at (n1, k) is
    the 2^(s + 1)-point DFT over j of x[n1 + j M], M = 2048 / 2^(s + 1), up to
    a twiddle of unit magnitude. Stage 10 gives the bins."""
    x = np.zeros(rm.NFFT, dtype=np.complex128)
    x[:len(samples)] = samples
    if rotate:
        x = x * rm.rotation()
    peaks = [float(np.abs(x).max())]
    scale = 1.0
    for stage in range(11):
        if (fft_shift >> stage) & 1:
            scale /= 2
        size = 2 << stage
        part = np.fft.fft(x.reshape(size, rm.NFFT // size), axis=0)
        peaks.append(float(np.abs(part).max()) * scale)
    return peaks


def stage_peak(samples, fft_shift, rotate=True):
    return max(stage_peaks(samples, fft_shift, rotate))


def verdict(peak):
    """True (saturates), False (cannot saturate) or None (not predicted)."""
    if peak > SATURATED_ABOVE:
        return True
    if peak < CLEAR_BELOW:
        return False
    return None


def symbol_peak(model, symbol, ant):
    return stage_peak(model.window(symbol, ant), symbol["fft_shift"])


def job_key(symbol, ant):
    return [symbol["lock"], symbol["car"], symbol["frame"], symbol["subframe"], symbol["symbol"],
            ant]
