#!/usr/bin/env python3
"""Checks a tb_ddc capture against a double-precision model of the down-converter.

The model follows the DDC section of the receive specification: NCO phase from the committed
words, mix down, the two half-band decimators through resample_poly, stream gain, rounding and
saturation. Every output sample must lie within the specified error bound of the model.
"""
import pathlib
import sys

import numpy as np
from scipy import signal

# Tap lists over 2**18, as listed in the specification
H1 = [2005, 0, -14070, 0, 77601, 131072, 77601, 0, -14070, 0, 2005]
H2 = [-178, 0, 1001, 0, -3384, 0, 9017, 0, -22407, 0, 81487, 131072,
      81487, 0, -22407, 0, 9017, 0, -3384, 0, 1001, 0, -178]
SCALE = 2.0 ** 18
NCO_ERROR = 1.9 * 2.0 ** -16
N_ANT = 4
N_STREAM = 8
FIRST_REACH = 29  # the first live pair reaches stream samples this far back
LAST_REACH = 28  # the last stream sample needs the pair that ends this many samples later
GAIN_LEAD = 4  # cycles from the gain stage to the output beat
PAD = 64  # zero samples the model runs ahead of each segment
MAX_MEAN = 0.06  # LSB, mean error over a run
MAX_REPORTED = 20


class Capture:
    def __init__(self, path):
        self.test = ""
        self.frame_len = 0
        self.latency = 0
        self.resets = []
        self.locks = []
        self.freq = []  # (edge, (f0, f1))
        self.gain = []  # (edge, [g0..g7])
        self.beats = []  # (edge, idx, sof, aligned, [complex per antenna])
        self.outputs = []  # (edge, stream, sof, aligned, i, q, sat)
        self.stray_sat = []
        self.end = 0
        for line in path.read_text().splitlines():
            words = line.split()
            if not words:
                continue
            kind, values = words[0], words[1:]
            if kind == "T":
                self.test, self.frame_len, self.latency = values[0], int(values[1]), int(values[2])
                continue
            numbers = [int(v) for v in values]
            if kind == "R":
                self.resets.append(numbers[0])
            elif kind == "L":
                self.locks.append(numbers[0])
            elif kind == "F":
                self.freq.append((numbers[0], tuple(numbers[1:3])))
            elif kind == "G":
                self.gain.append((numbers[0], numbers[1:9]))
            elif kind == "B":
                iq = [complex(numbers[4 + 2 * a], numbers[5 + 2 * a]) for a in range(N_ANT)]
                self.beats.append((numbers[0], numbers[1], numbers[2], numbers[3], iq))
            elif kind == "O":
                self.outputs.append(tuple(numbers[:7]))
            elif kind == "S":
                self.stray_sat.append(numbers[0])
            elif kind == "X":
                self.end = numbers[0]
            else:
                raise SystemExit(f"unknown capture line: {line}")

    def setting_at(self, table, edge):
        """The value of a logged setting as the unit saw it at an edge."""
        value = table[0][1]
        for when, entry in table:
            if when > edge:
                break
            value = entry
        return value


class Report:
    def __init__(self):
        self.errors = 0
        self.checked = 0
        self.worst_ratio = 0.0
        self.worst_error = 0.0
        self.sum_error = 0.0
        self.sum_square = 0.0
        self.count_stat = 0
        self.saturated = 0

    def fail(self, text):
        self.errors += 1
        if self.errors <= MAX_REPORTED:
            print("ERROR:", text)


def model_segment(cap, beats, first_odd):
    """Model of one segment: the position of run sample 0, and per stream the chain output v and
    the chain applied to abs(x) for the error bound.

    Position n counts ADC samples from the segment's first beat; the run starts PAD samples
    early, at a position whose index is divisible by four."""
    n_beats = len(beats)
    phase0 = beats[0][1] % 4
    start = -phase0 - PAD  # position of run sample 0, index divisible by four
    length = n_beats - start + 4
    x = np.zeros((N_ANT, length), dtype=complex)
    for n, (_, _, _, _, iq) in enumerate(beats):
        if n >= first_odd:
            x[:, n - start] = iq

    # NCO phase: zero up to the first frame start, then the word of each sample's frame
    sof_positions = [n for n, b in enumerate(beats) if b[2]]
    phase = np.zeros((2, length), dtype=np.uint64)
    if sof_positions:
        words = np.zeros((2, length), dtype=np.uint64)
        marks = sof_positions + [n_beats + 4]
        for k, first in enumerate(sof_positions):
            f = cap.setting_at(cap.freq, beats[first][0])
            lo = first - start
            hi = min(marks[k + 1] - start, length)
            words[0, lo:hi] = f[0]
            words[1, lo:hi] = f[1]
        steps = np.cumsum(words, axis=1) % (1 << 32)
        phase[:, 1:] = steps[:, :-1]
    angle = 2 * np.pi * phase.astype(float) / 2.0 ** 32

    h1 = np.array(H1) / SCALE
    h2 = np.array(H2) / SCALE
    result = {}
    for s in range(N_STREAM):
        a, c = s // 2, s % 2
        y = x[a] * np.exp(-1j * angle[c])
        v = signal.resample_poly(signal.resample_poly(y, 1, 2, window=h1), 1, 2, window=h2)
        mag = np.abs(x[a])
        reach = signal.resample_poly(signal.resample_poly(mag, 1, 2, window=np.abs(h1)), 1, 2,
                                     window=np.abs(h2))
        result[s] = (v, reach)
    return start, result


def internal_error():
    sum1 = np.abs(np.array(H1)).sum() / SCALE
    sum2 = np.abs(np.array(H2)).sum() / SCALE
    return 2.0 ** -6 + sum2 * (2.0 ** -6 + sum1 * 2.0 ** -5)


def check_segment(cap, report, lo, hi, outputs, last_segment):
    """Beats after edge lo and before edge hi, outputs after lo up to hi."""
    beats = [b for b in cap.beats if lo < b[0] < hi]
    if not beats:
        if outputs:
            report.fail(f"{len(outputs)} outputs after edge {lo} without any beat")
        return
    edges = [b[0] for b in beats]
    regular = all(b - a == 4 for a, b in zip(edges, edges[1:]))
    counting = all((b[1] - a[1]) % 4 == 1 for a, b in zip(beats, beats[1:]))
    if not (regular and counting):
        if any(o[3] for o in outputs):
            report.fail(f"aligned outputs after irregular beats from edge {edges[0]}")
        print(f"segment from edge {lo}: irregular beats, {len(outputs)} outputs not modelled")
        return

    first_odd = next((n for n, b in enumerate(beats) if b[1] % 2 == 1), len(beats))
    start, model = model_segment(cap, beats, first_odd)
    e0 = edges[0]
    phase0 = beats[0][1] % 4
    bound_const = internal_error()
    sof_positions = [n for n, b in enumerate(beats) if b[2]]

    seen = {s: [] for s in range(N_STREAM)}
    for edge, stream, sof, aligned, out_i, out_q, sat in outputs:
        offset = edge - cap.latency - 2 * stream - e0
        if offset % 4:
            report.fail(f"edge {edge} stream {stream}: not on an ADC sample")
            continue
        n = offset // 4
        if (phase0 + n) % 4:
            report.fail(f"edge {edge} stream {stream}: ADC sample {n} is not on idx[1:0] = 0")
            continue
        seen[stream].append(n)

        # Flags come from the ADC beat of the sample, once live pairs reach it
        if first_odd < n < len(beats):
            want_sof, want_aligned = beats[n][2], beats[n][3]
        else:
            want_sof, want_aligned = 0, 0
        if (sof, aligned) != (want_sof, want_aligned):
            report.fail(f"edge {edge} stream {stream} sample {n}: sof {sof} aligned {aligned}, "
                        f"expected {want_sof} {want_aligned}")

        # Gain taken as sample 0 of the frame passes the gain stage, or as the sample itself
        # passes it before the first frame start
        frame_start = max((f for f in sof_positions if f <= n), default=n)
        taken = e0 + 4 * frame_start + cap.latency + 2 * stream - GAIN_LEAD
        gain = cap.setting_at(cap.gain, taken)[stream]

        v, reach = model[stream]
        index = (n - start) // 4
        value = gain / 32768.0 * v[index]
        bound = 0.5 + gain / 32768.0 * (bound_const + NCO_ERROR * reach[index])
        clipped = complex(min(max(value.real, -32768.0), 32767.0),
                          min(max(value.imag, -32768.0), 32767.0))
        error = complex(out_i, out_q) - clipped
        worst = max(abs(error.real), abs(error.imag))
        report.checked += 1
        report.worst_ratio = max(report.worst_ratio, worst / bound)
        report.worst_error = max(report.worst_error, worst)
        if worst > bound:
            report.fail(f"edge {edge} stream {stream} sample {n}: got {out_i} {out_q}, "
                        f"model {value.real:.3f} {value.imag:.3f}, bound {bound:.3f}")

        # Saturation is certain beyond the bound and impossible within it
        margin = bound
        surely = any(p > 32767.0 + margin or p < -32768.0 - margin
                     for p in (value.real, value.imag))
        never = all(-32768.0 + margin < p < 32767.0 - margin for p in (value.real, value.imag))
        if sat and never:
            report.fail(f"edge {edge} stream {stream} sample {n}: saturation flagged, "
                        f"model {value.real:.1f} {value.imag:.1f}")
        if not sat and surely:
            report.fail(f"edge {edge} stream {stream} sample {n}: saturation missing, "
                        f"model {value.real:.1f} {value.imag:.1f}")
        if sat:
            report.saturated += 1
        elif never:
            # The bias is measured against the model rounded half up, so exact halves,
            # common with rail inputs, count as no error
            rounded = np.floor(value.real + 0.5 + 1e-9), np.floor(value.imag + 0.5 + 1e-9)
            report.sum_error += out_i - rounded[0] + out_q - rounded[1]
            report.sum_square += error.real ** 2 + error.imag ** 2
            report.count_stat += 2

    # Every stream sample from the first one the live pairs reach to the last one whose beats
    # arrived and whose output time falls inside the segment
    last_edge = cap.end if last_segment else hi
    first = first_odd - FIRST_REACH
    first += (-(phase0 + first)) % 4
    for s in range(N_STREAM):
        last = min((last_edge - cap.latency - 2 * s - e0) // 4, len(beats) - 1 - LAST_REACH)
        last -= (phase0 + last) % 4
        expected = list(range(first, last + 1, 4))
        if seen[s] != expected:
            missing = sorted(set(expected) - set(seen[s]))[:5]
            extra = sorted(set(seen[s]) - set(expected))[:5]
            report.fail(f"segment from edge {lo}, stream {s}: {len(seen[s])} samples, "
                        f"expected {len(expected)} ({first} to {last}); missing {missing}, "
                        f"extra {extra}")


def main():
    rundir = pathlib.Path(sys.argv[1])
    cap = Capture(rundir / "ddc_capture.txt")
    report = Report()
    for edge in cap.stray_sat:
        report.fail(f"edge {edge}: saturation event without an output beat")

    # A reset or a lock starts a segment, and each segment is modelled from scratch
    starts = sorted(set(cap.resets + cap.locks))
    for k, lo in enumerate(starts):
        hi = starts[k + 1] if k + 1 < len(starts) else cap.end + 1
        outputs = [o for o in cap.outputs if lo < o[0] <= hi]
        check_segment(cap, report, lo, hi, outputs, k + 1 == len(starts))
    outside = [o for o in cap.outputs if o[0] <= starts[0]]
    if outside:
        report.fail(f"{len(outside)} outputs before the first reset")

    print(f"{cap.test}: {report.checked} stream samples checked, {report.saturated} saturated, "
          f"worst error {report.worst_error:.3f} LSB ({report.worst_ratio:.3f} of its bound)")
    if report.count_stat:
        mean = report.sum_error / report.count_stat
        rms = np.sqrt(report.sum_square / report.count_stat)
        print(f"  mean error against the rounded model {mean:+.4f} LSB, rms error {rms:.4f} LSB")
        if abs(mean) > MAX_MEAN:
            report.fail(f"mean error {mean:+.4f} LSB beyond {MAX_MEAN}")
    if report.checked < 1000:
        report.fail(f"only {report.checked} stream samples checked")
    if report.errors:
        print(f"RESULT: FAIL ({report.errors} errors)")
        return 1
    print("RESULT: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
