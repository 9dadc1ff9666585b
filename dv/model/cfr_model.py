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
        self.ties = 0  # of those, decisions at the threshold itself
        self.decisions = []  # (index, free generators before it, len, h) of every peak found

    def unsettled(self, count, margin=8):
        """Samples that a flipped decision can change.

        A flipped decision adds or removes its own pulse and holds one
        generator more or less until it would be free again. A later decision
        with at most one generator free may then go the other way, and so on
        down the chain.
        """
        mask = np.zeros(count, dtype=bool)
        reach = tm.PULSE_TAPS + margin
        order = [d[0] for d in self.decisions]
        for n in self.ambiguous:
            mask[max(0, n - reach):n + reach + 1] = True
            horizon = n + tm.PULSE_TAPS + GENERATOR_REST
            k = int(np.searchsorted(order, n, side="right"))
            while k < len(self.decisions) and self.decisions[k][0] <= horizon:
                m, free, length, centre = self.decisions[k]
                if free <= 1:
                    mask[max(0, m - centre - margin):m - centre + length + margin] = True
                    horizon = max(horizon, m + length - centre + GENERATOR_REST)
                k += 1
        return mask


def stage(x, frames, config, number, uncertainty=0.0, unsure=None):
    """One cancellation stage over one antenna's samples (s2.13 integer units).

    uncertainty is how far the design's input may be from x, in LSB, one value
    or one per sample. A sample whose comparison with a neighbour or with the
    threshold is closer than that could be a peak in one and not in the other,
    and is listed as ambiguous. Peaks found where unsure is set are listed too,
    because their input there is not known.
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
    if np.any(uncertainty):
        uncertainty = np.broadcast_to(np.asarray(uncertainty, dtype=np.float64), x.shape)
        size = np.abs(x)
        margin_before = 2 * uncertainty * (size + np.concatenate(([0], size[:-1]))) \
            + 2 * uncertainty ** 2
        margin_after = 2 * uncertainty * (size + np.concatenate((size[1:], [0]))) \
            + 2 * uncertainty ** 2
        loose = (power + margin_before >= before) & (power + margin_after > after)
        tight = (power - margin_before >= before) & (power - margin_after > after)
        above = size - thresh > 2 * uncertainty
        tie = loose & (np.abs(size - thresh) <= uncertainty) & ~bypass
        result.ties = int(tie.sum())
        result.ambiguous = [int(n) for n in np.nonzero((loose & ~tight & above & ~bypass) | tie)[0]]
    acc = np.zeros(x.size, dtype=np.complex128)
    free_at = [-(1 << 62)] * GENERATORS
    for n in peaks:
        n = int(n)
        bank = banks[int(frames[n])]
        length, centre, pulse = pulse_of(bank)
        free = [g for g in range(GENERATORS) if free_at[g] <= n]
        result.decisions.append((n, len(free), length, centre))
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
    if unsure is not None:
        flagged = set(result.ambiguous)
        flagged.update(n for n, _, _, _ in result.decisions if unsure[n])
        result.ambiguous = sorted(flagged)
    cut_i = np.floor(acc.real + 0.5)
    cut_q = np.floor(acc.imag + 0.5)
    out_i = np.clip(i - cut_i, -32768, 32767)
    out_q = np.clip(q - cut_q, -32768, 32767)
    return out_i + 1j * out_q, result


def cancel(x, frames, config, uncertainty=(0.0, 0.0)):
    """Both stages; returns the output and the per-stage results.

    A stage's uncertainty may hold one value per sample. Stage 1 also treats
    its peaks inside the samples left unsettled by stage 0 as ambiguous.
    """
    results = []
    unsure = None
    for number in range(STAGES):
        x, result = stage(x, frames, config, number, uncertainty[number], unsure)
        results.append(result)
        unsure = result.unsettled(x.size) if unsure is None else unsure | result.unsettled(x.size)
    return x, results


def bypassed(frames, config, number):
    """Per sample, whether the stage is bypassed by the settings in force."""
    banks = {int(f): config.bank(int(f)) for f in np.unique(frames)}
    return np.array([(banks[int(f)].cfr_bypass >> number) & 1 for f in frames], dtype=bool)
