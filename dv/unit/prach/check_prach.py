#!/usr/bin/env python3
"""Checks a tb_prach capture against a double-precision model of PRACH extraction.

The model follows the PRACH section of the receive specification: the occasion's NCO from its
first CP sample, mix down, the two half-bands, the decimator by six for formats 0 to 3, and the
capture of each repetition's 1,024 samples. Which occasions run and which are skipped follows
the specification's rule in stream samples. Which repetitions are admitted follows the queue rule:
when a carrier's first stream asks for the first page of a repetition, the free entries of the
testbench's PRACH queue less the entries promised to admitted repetitions that have not pushed
their jobs must leave room for four jobs. Every captured sample must lie within the specified
error bound of the model, every expected job must appear once, the last job of each stream must
leave within the specified cycles of its last sequence beat, and the event counts must match.
"""
import pathlib
import sys

import numpy as np

# Tap lists over 2**18, as listed in the specification
HB = [1536, 0, -12800, 0, 76800, 131072, 76800, 0, -12800, 0, 1536]
H6_HALF = [42932, 41039, 35848, 27739, 18255, 9027, 943, -4916, -8296, -8710, -7014, -4194, -877,
           2015, 4125, 4627, 3963, 2584, 775, -921, -2351, -2736, -2444, -1691, -649, 379, 1363,
           1634, 1513, 1100, 509, -92, -764, -933, -904, -677, -376, -38, 389, 498, 493, 393, 240,
           90, -197, -237, -287, -228, -224, -179]  # centre tap first
SCALE = 2.0 ** 18

CP = {0: 3168, 1: 21024, 2: 6240, 3: 21024, 4: 448}
REPS = {0: 1, 1: 1, 2: 2, 3: 2, 4: 1}
SEQ_TS = {0: 24576, 1: 24576, 2: 24576, 3: 24576, 4: 4096}
STEP = {0: 24, 1: 24, 2: 24, 3: 24, 4: 4}  # stream samples between capture samples
SEQ_LEN = 1024
N_STREAM = 8
NCO_ERROR = 1.9 * 2.0 ** -16
HALF_LENGTH = 5 + 10 + 4 * 49  # stream samples either side of a capture sample, formats 0 to 3
GUARD = 400  # stream samples after a sequence end where the skip decision depends on latency
FLUSH_GRACE = 2  # cycles after a flush or reset starts in which a job may still leave
LAST_JOB_LATENCY = {0: 3600, 1: 3600, 2: 3600, 3: 3600, 4: 270}  # cycles after the last sequence beat
MAX_MEAN = 0.06  # LSB, mean error over a run
MAX_REPORTED = 20
PREFETCH = 8  # 7.68 Msps samples from a first page request to the first capture event
WANT_AT = 1016  # capture sample of repetition 0 that asks for repetition 1's first page
DECIDE_SPAN = {"first": 40, "next": 60}  # stream samples after the earliest decision sample
QUIET = 4  # cycles around a decision in which the queue must not change
JOBS_PER_REP = 4


def full_h6():
    half = np.array(H6_HALF, dtype=float)
    return np.concatenate([half[:0:-1], half]) / SCALE


def internal_errors():
    """Rounding inside the unit, in LSB: v (h2 output) and the decimator output."""
    hb = np.abs(np.array(HB)).sum() / SCALE
    h6 = np.abs(full_h6()).sum()
    e_v = 2.0 ** -6 + hb * (2.0 ** -6 + hb * 2.0 ** -5)
    e_w = h6 * (2.0 ** -3 + e_v)
    return e_v, e_w


class Occasion:
    def __init__(self, edge, issue_j, fields):
        (self.car, self.sfn, self.subframe, self.en, self.format, self.even, self.mask,
         self.nco, self.shift, self.seq_start) = fields
        self.edge = edge
        self.issue_j = issue_j
        self.cp_j = None
        self.end_j = None
        self.expected = set()
        self.seen = set()
        self.cancelled = None  # edge of a flush or reset that ended it
        self.models = {}
        self.admitted = {}  # repetition -> admitted


class Capture:
    def __init__(self, path):
        self.test = ""
        self.samples = {}  # j -> (idx, sof, aligned, complex per stream)
        self.sample_edge = {}  # j -> edge of the sample's round
        self.depth = None
        self.pops = []  # edges of jobs taken from the queue
        self.empties = []  # edges at which the queue was emptied
        self.records = []
        self.jobs = []  # (edge, fields, data or None)
        self.events = []  # (edge, skip, overrun, sat, other)
        self.cancels = []  # edges of flush starts and resets
        self.locks = []
        self.end = 0
        pending = None
        for line in path.read_text().splitlines():
            words = line.split()
            if not words:
                continue
            kind, values = words[0], words[1:]
            if kind == "T":
                self.test = values[0]
                continue
            numbers = [int(v) for v in values]
            if kind == "B":
                iq = np.array(numbers[5::2], dtype=float) + 1j * np.array(numbers[6::2], dtype=float)
                self.samples[numbers[0]] = (numbers[2], numbers[3], numbers[4], iq)
                self.sample_edge[numbers[0]] = numbers[1]
            elif kind == "O":
                self.records.append(Occasion(numbers[0], numbers[1], numbers[2:12]))
            elif kind == "J":
                pending = (numbers[0], numbers[1:])
                if numbers[2]:  # lost, no data line
                    self.jobs.append((pending[0], pending[1], None))
                    pending = None
            elif kind == "D":
                self.jobs.append((pending[0], pending[1], np.array(numbers, dtype=float)))
                pending = None
            elif kind == "E":
                self.events.append(tuple(numbers))
            elif kind in ("F", "R"):
                self.cancels.append(numbers[0])
                if kind == "R":
                    self.empties.append(numbers[0])
            elif kind == "K":
                self.depth = numbers[0]
            elif kind == "C":
                self.pops.append(numbers[0])
            elif kind == "Z":
                self.empties.append(numbers[0])
            elif kind == "L":
                self.locks.append(numbers[0])
            elif kind in ("G", "r", "P", "Q"):
                pass
            elif kind == "X":
                self.end = numbers[0]
            else:
                raise SystemExit(f"unknown capture line: {line}")


class Report:
    def __init__(self):
        self.errors = 0
        self.checked = 0
        self.worst_ratio = 0.0
        self.worst_error = 0.0
        self.sum_error = 0.0
        self.count_stat = 0
        self.sum_square = 0.0
        self.worst_snr = np.inf

    def fail(self, text):
        self.errors += 1
        if self.errors <= MAX_REPORTED:
            print("ERROR:", text)


def find_cp_start(cap, occ):
    """The first aligned stream sample at or after the record whose frame index is the CP start."""
    cp_idx = occ.seq_start - CP[occ.format]
    j = occ.issue_j
    last = max(cap.samples)
    while j <= last:
        entry = cap.samples.get(j)
        if entry is not None and entry[2] and entry[0] == cp_idx:
            return j
        j += 1
    return None


def model(cap, occ, stream):
    """Captured samples of every repetition (reps x 1024 complex), their error bounds, and the
    chain applied to abs(x) with the absolute taps."""
    fmt = occ.format
    length = CP[fmt] + REPS[fmt] * SEQ_TS[fmt] + HALF_LENGTH + 8
    x = np.zeros(length, dtype=complex)
    for n in range(length):
        entry = cap.samples.get(occ.cp_j + n)
        if entry is None:
            raise KeyError(f"stream sample {occ.cp_j + n} not in the capture")
        x[n] = entry[3][stream]
    n = np.arange(length, dtype=np.uint64)
    phase = (n * np.uint64(occ.nco)) % np.uint64(1 << 32)
    y = x * np.exp(-2j * np.pi * phase.astype(float) / 2.0 ** 32)

    hb = np.array(HB, dtype=float) / SCALE
    h6 = full_h6()
    half_hb = len(HB) // 2
    half_h6 = len(h6) // 2

    def decimate(signal, taps, factor, half):
        return np.convolve(signal, taps)[half::factor]

    def chain(signal, hb_taps, h6_taps):
        u = decimate(signal, hb_taps, 2, half_hb)
        v = decimate(u, hb_taps, 2, half_hb)
        if fmt == 4:
            return v[CP[fmt] // 4:][:SEQ_LEN]
        w = decimate(v, h6_taps, 6, half_h6)
        return w[CP[fmt] // 24:][:REPS[fmt] * SEQ_LEN]

    value = chain(y, hb, h6)
    reach = chain(np.abs(x), np.abs(hb), np.abs(h6))
    e_v, e_w = internal_errors()
    bound = 0.5 + (e_v if fmt == 4 else e_w) + NCO_ERROR * reach
    return value.reshape(REPS[fmt], SEQ_LEN), bound.reshape(REPS[fmt], SEQ_LEN)


def saturation_counts(value, bound):
    """Samples that surely saturate and samples that may, I or Q."""
    sure = 0
    maybe = 0
    for v, b in zip(value.ravel(), bound.ravel()):
        parts = (v.real, v.imag)
        if any(p > 32767.0 + b or p < -32768.0 - b for p in parts):
            sure += 1
        elif not all(-32768.0 + b < p < 32767.0 - b for p in parts):
            maybe += 1
    return sure, maybe


def check_samples(report, where, got, value, bound):
    clipped = np.clip(value.real, -32768, 32767) + 1j * np.clip(value.imag, -32768, 32767)
    error = got - clipped
    worst = np.maximum(np.abs(error.real), np.abs(error.imag))
    ratio = worst / bound
    report.checked += len(got)
    report.worst_ratio = max(report.worst_ratio, ratio.max())
    report.worst_error = max(report.worst_error, worst.max())
    bad = np.nonzero(ratio > 1.0)[0]
    for m in bad[:3]:
        report.fail(f"{where} sample {m}: got {got[m].real:.0f} {got[m].imag:.0f}, model "
                    f"{value[m].real:.3f} {value[m].imag:.3f}, bound {bound[m]:.3f}")
    if len(bad) > 3:
        report.fail(f"{where}: {len(bad)} samples beyond their bound")
    inside = (np.abs(value.real) < 32000) & (np.abs(value.imag) < 32000)
    rounded = np.floor(value.real + 0.5) + 1j * np.floor(value.imag + 0.5)
    report.sum_error += float(np.sum((got - rounded).real[inside] + (got - rounded).imag[inside]))
    report.count_stat += 2 * int(inside.sum())
    report.sum_square += float(np.sum(np.abs(error[inside]) ** 2))
    power = np.mean(np.abs(clipped) ** 2)
    noise = np.mean(np.abs(error) ** 2)
    if noise > 0 and power > 0:
        report.worst_snr = min(report.worst_snr, 10 * np.log10(power / noise))


def edge_of(cap, j):
    """Edge of stream sample j, or of the nearest logged sample after it."""
    last = max(cap.sample_edge)
    while j <= last:
        if j in cap.sample_edge:
            return cap.sample_edge[j]
        j += 1
    return None


def decisions(cap, accepted):
    """Earliest and latest edges at which each repetition of each occasion is admitted or
    refused: the first-page request of repetition 0, and for formats 2 and 3 the request of
    repetition 1's first page at capture sample WANT_AT of repetition 0."""
    found = []
    for occ in accepted:
        fmt = occ.format
        first_gap = CP[fmt] // 4 + (0 if fmt == 4 else 49)
        spans = [(0, occ.cp_j + 4 * (first_gap - PREFETCH), DECIDE_SPAN["first"])]
        if REPS[fmt] == 2:
            spans.append((1, occ.cp_j + CP[fmt] + STEP[fmt] * WANT_AT + HALF_LENGTH - 15,
                          DECIDE_SPAN["next"]))
        for rep, j, span in spans:
            lo = edge_of(cap, j)
            hi = edge_of(cap, j + span)
            if lo is None or hi is None:
                continue
            found.append((lo, hi, occ, rep))
    found.sort(key=lambda d: (d[0], d[2].car))
    return found


def rep_start_edge(cap, occ, rep):
    """Edge by which a repetition's first capture sample has reached the capture."""
    fmt = occ.format
    late = 15 if fmt == 4 else HALF_LENGTH
    return edge_of(cap, occ.cp_j + CP[fmt] + rep * SEQ_TS[fmt] + late + 40)


def admit(cap, report, accepted):
    """Decides each repetition by the queue rule. Returns the refused repetitions whose overrun
    events must have been counted."""
    jobs = [(edge, fields[0] % 2, fields[4]) for edge, fields, _ in cap.jobs]
    changes = sorted([e for e, _, _ in jobs] + cap.pops + cap.empties)

    def owner(edge, car):
        owners = [o for o in accepted if o.car == car and o.edge < edge]
        return owners[-1] if owners else None

    refused = 0
    for lo, hi, occ, rep in decisions(cap, accepted):
        where = f"occasion recorded at edge {occ.edge} (carrier {occ.car}) repetition {rep}"
        if occ.cancelled is not None and occ.cancelled <= hi:
            if occ.cancelled >= lo:
                report.fail(f"{where}: flush or reset during its admission")
            continue
        if any(lo - QUIET <= e <= hi + QUIET for e in changes):
            report.fail(f"{where}: the queue changes during its admission, the test cannot tell "
                        f"the outcome")
        since = max([e for e in cap.empties if e < lo], default=-1)
        queued = sum(1 for e, _, _ in jobs if since < e < lo) - \
            sum(1 for e in cap.pops if since < e < lo)
        promised = 0
        for other in accepted:
            if other.cancelled is not None and other.cancelled < lo:
                continue
            for other_rep, taken in other.admitted.items():
                if taken:
                    pushed = sum(1 for e, c, r in jobs
                                 if c == other.car and r == other_rep and e < lo
                                 and owner(e, c) is other)
                    promised += JOBS_PER_REP - pushed
        ok = cap.depth - queued - promised >= JOBS_PER_REP
        occ.admitted[rep] = ok
        print(f"{where}: {cap.depth - queued} free, {promised} promised, "
              f"{'admitted' if ok else 'refused'}")
        if ok:
            for a in range(4):
                occ.expected.add((2 * a + occ.car, rep))
            continue
        start = rep_start_edge(cap, occ, rep)
        if occ.cancelled is None or (start is not None and occ.cancelled > start + 400):
            refused += 1
        elif start is None or occ.cancelled > start - 400:
            report.fail(f"{where}: flush or reset near the start of a refused repetition")
    return refused


def beat_edge(cap, j, stream):
    """Edge at which the unit samples stream sample j of a stream.

    The testbench drives stream s's beat 2 s edges after its round's first edge, and the unit
    takes it at the next edge. A job is logged at the edge that takes it, so the difference of
    two such edges counts the cycles between the beat and the job.
    """
    return cap.sample_edge[j] + 2 * stream + 1


def main():
    rundir = pathlib.Path(sys.argv[1])
    cap = Capture(rundir / "prach_capture.txt")
    report = Report()

    # OCCASIONS: taken or skipped by the rule in stream samples
    running = {0: None, 1: None}
    skips = 0
    accepted = []
    for occ in cap.records:
        for edge in cap.cancels:
            for c in (0, 1):
                prev = running[c]
                if prev is not None and prev.edge < edge < occ.edge and prev.cancelled is None:
                    prev.cancelled = edge
                    running[c] = None
        occ.cp_j = find_cp_start(cap, occ)
        if occ.cp_j is None:
            report.fail(f"record at edge {occ.edge}: its first CP sample is not in the capture")
            continue
        occ.end_j = occ.cp_j + CP[occ.format] + REPS[occ.format] * SEQ_TS[occ.format]
        prev = running[occ.car]
        if prev is not None and prev.cancelled is None and occ.cp_j < prev.end_j:
            skips += 1
            print(f"record at edge {occ.edge} (carrier {occ.car}, format {occ.format}): skipped")
            continue
        if prev is not None and prev.end_j <= occ.cp_j < prev.end_j + GUARD:
            report.fail(f"record at edge {occ.edge} starts within {GUARD} samples of the last "
                        f"occasion's end, where the test cannot tell the outcome")
        running[occ.car] = occ
        accepted.append(occ)
    for edge in cap.cancels:
        for occ in accepted:
            if occ.cancelled is None and occ.edge < edge:
                occ.cancelled = edge
    if cap.depth is None:
        raise SystemExit("capture has no queue depth line")
    refused = admit(cap, report, accepted)

    # JOBS
    lost = 0
    latencies = {}  # (format, last repetition) -> cycles from the sequence's last beat to the job
    for edge, fields, data in cap.jobs:
        stream, is_lost, sfn, subframe, symbol, n_rb, shift = fields[:7]
        car = stream % 2
        owners = [o for o in accepted if o.car == car and o.edge < edge]
        if not owners:
            report.fail(f"job at edge {edge} of stream {stream} without an occasion")
            continue
        occ = owners[-1]
        key = (stream, symbol)
        if occ.cancelled is not None and edge > occ.cancelled + FLUSH_GRACE:
            report.fail(f"job at edge {edge} of stream {stream} after the flush or reset at "
                        f"edge {occ.cancelled}")
        if key not in occ.expected or key in occ.seen:
            report.fail(f"job at edge {edge}: stream {stream} repetition {symbol} not expected "
                        f"from the occasion recorded at edge {occ.edge}"
                        f"{' (refused)' if occ.admitted.get(symbol) is False else ''}")
            continue
        occ.seen.add(key)
        last_j = occ.cp_j + CP[occ.format] + (symbol + 1) * SEQ_TS[occ.format] - 1
        if last_j not in cap.sample_edge:
            report.fail(f"job at edge {edge}: sample {last_j} of its last sequence beat is not logged")
        else:
            latency = edge - beat_edge(cap, last_j, stream)
            latencies.setdefault((occ.format, symbol == REPS[occ.format] - 1), []).append(latency)
            if symbol == REPS[occ.format] - 1 and latency > LAST_JOB_LATENCY[occ.format]:
                report.fail(f"job at edge {edge}: stream {stream} format {occ.format} leaves "
                            f"{latency} cycles after its last sequence beat, more than "
                            f"{LAST_JOB_LATENCY[occ.format]}")
        if (sfn, subframe, n_rb, shift) != (occ.sfn, occ.subframe, occ.format, occ.shift):
            report.fail(f"job at edge {edge}: tag {sfn} {subframe} format {n_rb} shift {shift}, "
                        f"record {occ.sfn} {occ.subframe} {occ.format} {occ.shift}")
        if is_lost:
            lost += 1
            continue
        if stream not in occ.models:
            try:
                occ.models[stream] = model(cap, occ, stream)
            except KeyError as error:
                report.fail(f"job at edge {edge}: {error}")
                continue
        value, bound = occ.models[stream]
        got = data[0::2] + 1j * data[1::2]
        check_samples(report, f"edge {edge} stream {stream} repetition {symbol}", got,
                      value[symbol], bound[symbol])

    for occ in accepted:
        missing = occ.expected - occ.seen
        if missing and occ.cancelled is None:
            report.fail(f"occasion recorded at edge {occ.edge}: no job for "
                        f"{sorted(missing)[:4]}")

    # EVENTS
    skip_events = sum(e[1] for e in cap.events)
    overrun_events = sum(e[2] for e in cap.events)
    sat_events = sum(e[3] for e in cap.events)
    if any(e[4] for e in cap.events):
        report.fail("events other than PRACH skip, overrun and PRACH saturation")
    if skip_events != skips:
        report.fail(f"{skip_events} skip events, {skips} occasions skipped")
    if overrun_events != lost + JOBS_PER_REP * refused:
        report.fail(f"{overrun_events} overrun events, {lost} lost jobs and {refused} refused "
                    f"repetitions")
    sure = 0
    maybe = 0
    for occ in accepted:
        for a in range(4):
            stream = 2 * a + occ.car
            if stream not in occ.models:
                try:
                    occ.models[stream] = model(cap, occ, stream)
                except KeyError:
                    continue
            s, m = saturation_counts(*occ.models[stream])
            if occ.cancelled is None:
                sure += s
                maybe += m
            else:
                maybe += s + m
    if not sure <= sat_events <= sure + maybe:
        report.fail(f"{sat_events} saturation events, expected {sure} to {sure + maybe}")

    print(f"{cap.test}: {len(accepted)} occasions, {skips} skipped, {refused} repetitions refused, "
          f"{len(cap.jobs)} jobs ({lost} lost), {report.checked} samples checked, {sat_events} "
          f"saturated, worst error "
          f"{report.worst_error:.3f} LSB ({report.worst_ratio:.3f} of its bound)")
    for (fmt, last_rep), values in sorted(latencies.items()):
        print(f"  format {fmt} {'last' if last_rep else 'first'} repetition: jobs leave "
              f"{min(values)} to {max(values)} cycles after the sequence's last beat "
              f"({len(values)} jobs)")
    if report.count_stat:
        mean = report.sum_error / report.count_stat
        rms = np.sqrt(report.sum_square / report.count_stat)
        print(f"  mean error against the rounded model {mean:+.4f} LSB, rms error {rms:.4f} LSB, "
              f"lowest signal to error {report.worst_snr:.1f} dB")
        if abs(mean) > MAX_MEAN:
            report.fail(f"mean error {mean:+.4f} LSB beyond {MAX_MEAN}")
    if report.checked < SEQ_LEN:
        report.fail(f"only {report.checked} samples checked")
    if report.errors:
        print(f"RESULT: FAIL ({report.errors} errors)")
        return 1
    print("RESULT: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
