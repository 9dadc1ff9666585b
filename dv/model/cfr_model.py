import numpy as np

import tba_model as tm

GENERATORS = 4
GENERATOR_REST = 32  # samples after the pulse tail before a generator is free
STAGES = 2


def quantize_port(ref):
    """Mixer output as the port carries it: s2.13 rounded half up, 16-bit saturation."""
    scaled = np.asarray(ref) * tm.FULL_SCALE
    i = np.clip(np.floor(scaled.real + 0.5), -32768, 32767)
    q = np.clip(np.floor(scaled.imag + 0.5), -32768, 32767)
    return (i + 1j * q).astype(np.complex128)


def marker_frames(config, ant, first_slot, count):
    """Frame whose settings are in force at each DAC slot of an antenna.

    Frame f takes over at its marker, sample 0 of the frame leaving with that
    frame's own delay. Slots before the first marker use frame 0.
    """
    slots = np.arange(first_slot, first_slot + count)
    frames = np.zeros(count, dtype=np.int64)
    last = max(0, int(slots[-1] // tm.FRAME_DAC) + 1)
    for frame in range(1, last + 1):
        marker = frame * tm.FRAME_DAC + config.bank(frame).ant_delay[ant]
        frames[slots >= marker] = frame
    return frames


def pulse_of(bank):
    length = min(max(bank.cfr_pulse_len, 1), tm.PULSE_TAPS)
    return length, (length - 1) // 2, bank.cfr_pulse[:length]


class StageResult:
    def __init__(self):
        self.peaks = []  # (index, frame)
        self.skipped = []
        self.ambiguous = []  # indices whose peak decision the input error could flip


def stage(x, frames, config, number, uncertainty=0.0):
    """One cancellation stage over one antenna's samples (s2.13 integer units).

    uncertainty is how far the design's input may be from x, in LSB. A sample
    well above the threshold whose comparison with a neighbour is closer than
    that could be a peak in one and not in the other, and is listed.
    """
    result = StageResult()
    banks = {int(f): config.bank(int(f)) for f in np.unique(frames)}
    thresh = np.array([banks[int(f)].cfr_thresh[number] for f in frames], dtype=np.int64)
    bypass = np.array([(banks[int(f)].cfr_bypass >> number) & 1 for f in frames], dtype=bool)
    i = x.real.astype(np.int64)
    q = x.imag.astype(np.int64)
    power = i * i + q * q
    before = np.concatenate(([0], power[:-1]))
    after = np.concatenate((power[1:], [0]))
    peaks = np.nonzero((power > thresh * thresh) & (power >= before) & (power > after)
                       & ~bypass)[0]
    if uncertainty:
        size = np.abs(x)
        margin_before = 2 * uncertainty * (size + np.concatenate(([0], size[:-1]))) \
            + 2 * uncertainty ** 2
        margin_after = 2 * uncertainty * (size + np.concatenate((size[1:], [0]))) \
            + 2 * uncertainty ** 2
        loose = (power + margin_before >= before) & (power + margin_after > after)
        tight = (power - margin_before >= before) & (power - margin_after > after)
        above = size - thresh > 2 * uncertainty
        result.ambiguous = [int(n) for n in np.nonzero(loose & ~tight & above & ~bypass)[0]]
    acc = np.zeros(x.size, dtype=np.complex128)
    free_at = [-(1 << 62)] * GENERATORS
    for n in peaks:
        n = int(n)
        bank = banks[int(frames[n])]
        length, centre, pulse = pulse_of(bank)
        free = [g for g in range(GENERATORS) if free_at[g] <= n]
        if not free:
            result.skipped.append((n, int(frames[n])))
            continue
        free_at[free[0]] = n + length - centre + GENERATOR_REST
        result.peaks.append((n, int(frames[n])))
        magnitude = abs(x[n])
        c = (magnitude - thresh[n]) * x[n] / magnitude
        lo = n - centre
        first = max(lo, 0)
        last = min(lo + length, x.size)
        acc[first:last] += c * pulse[first - lo:last - lo]
    cut_i = np.floor(acc.real + 0.5)
    cut_q = np.floor(acc.imag + 0.5)
    out_i = np.clip(i - cut_i, -32768, 32767)
    out_q = np.clip(q - cut_q, -32768, 32767)
    return out_i + 1j * out_q, result


def cancel(x, frames, config, uncertainty=(0.0, 0.0)):
    """Both stages; returns the output and the per-stage results."""
    results = []
    for number in range(STAGES):
        x, result = stage(x, frames, config, number, uncertainty[number])
        results.append(result)
    return x, results
