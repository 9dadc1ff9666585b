import sys

import numpy as np

import cfr_model as cm
import sample_check as sc
import tba_model as tm

# Allowed difference per sample, LSB magnitude. The stages are fed the
# model's sample rounded as the mixer rounds it, which may differ from the
# design's by the per-sample accuracy bound, and the pulse scales carry the
# CORDIC's error on top.
TOLERANCE = sc.SAMPLE_ERROR_BOUND + 6.0
NEAR = 200  # samples either side of an antenna's frame marker
# NEAR-TIES
# The model cannot decide a peak where a comparison, with a neighbour or with
# the threshold, is closer than the input error the stage allows for: the
# sample bound for stage 0, and for stage 1 the bound plus the CORDIC's share
# where stage 0 is on, or the bound alone where stage 0 is bypassed. Such a
# decision is ambiguous. The samples it can change (its pulse, and the pulses
# of later peaks that find at most one generator free while it would hold
# one) are unsettled. Every settled sample must match. An unsettled sample
# that differs is excused and counted, and the check fails when more than
# MAX_EXCUSED of an antenna's transmitted samples are excused, because a few
# flipped decisions cannot explain that many.
UNCERTAINTY = (sc.SAMPLE_ERROR_BOUND, TOLERANCE)
MAX_EXCUSED = 0.01


def compare(model, capture, ant):
    """One antenna through the model's stages; the samples it can decide are checked."""
    config = capture.config
    first = capture.first_slot
    count = capture.end_slot - first
    ref, live = model.dac_reference(ant, first, capture.end_slot)
    frames = cm.marker_frames(config, ant, first, count)
    uncertainty = (UNCERTAINTY[0], np.where(cm.bypassed(frames, config, 0),
                                            UNCERTAINTY[0], UNCERTAINTY[1]))
    out, results = cm.cancel(cm.quantize_port(ref), frames, config, uncertainty)
    out = np.where(live, out, 0)
    dut = capture.dut(ant) * tm.FULL_SCALE
    # the last samples lack the peaks that follow the capture
    checked = np.ones(count, dtype=bool)
    checked[-tm.PULSE_TAPS:] = False
    unsettled = np.zeros(count, dtype=bool)
    for r in results:
        unsettled |= r.unsettled(count)
    checked &= ~unsettled
    return results, dut, out, live, checked, unsettled


def on(bank, number):
    return ((bank.cfr_bypass >> number) & 1) == 0


def shown_stages(config):
    """Stages that must show the switch.

    The first stage that is on in some bank always does. A later stage does
    when it is on in every bank and its threshold is below that of every
    earlier stage that is on, so that it takes peaks of its own. Above an
    earlier stage it sees little more than that stage's regrowth.
    """
    banks = [bank for _, bank in config.banks]
    shown = []
    for number in range(cm.STAGES):
        if not any(on(bank, number) for bank in banks):
            continue
        if not shown:
            shown.append(number)
        elif all(on(bank, number) and
                 all(bank.cfr_thresh[number] < bank.cfr_thresh[k]
                     for k in range(number) if on(bank, k))
                 for bank in banks):
            shown.append(number)
    return shown


def measure(capture):
    config = capture.config
    if len(config.banks) < 2:
        raise tm.ModelError("the capture has one frame bank, no settings switch to check")
    if not any(bank.cfr_on() for _, bank in config.banks):
        raise tm.ModelError("both CFR stages are bypassed in every bank")
    model = tm.Model(config, capture.symbols, capture.n_frames)
    failures = list(model.problems)
    for car, ant, slot in model.missing_in(capture.first_slot, capture.end_slot):
        failures.append("carrier %d antenna %d frame %d subframe %d symbol %d is transmitted "
                        "but not listed" % (car, ant, slot.frame, slot.subframe, slot.symbol))
    shown = shown_stages(config)
    rows = []
    first = capture.first_slot
    count = capture.end_slot - first
    for ant in range(tm.N_ANT):
        results, dut, out, live, checked, unsettled = compare(model, capture, ant)
        ambiguous = sorted(set(n for r in results for n in r.ambiguous))
        deviation = np.abs(dut - out)
        excused = int((unsettled & live & (deviation > TOLERANCE)).sum())
        # a peak shows the switch where its own sample matched the model
        shows = deviation <= TOLERANCE
        shows[-tm.PULSE_TAPS:] = False
        over = np.nonzero((deviation > TOLERANCE) & checked)[0]
        markers = [f * tm.FRAME_DAC + config.bank(f).ant_delay[ant] - first
                   for f in range(1, capture.n_frames + 1)]
        near = [sum(1 for n, _ in r.peaks for m in markers if abs(n - m) <= NEAR and shows[n])
                for r in results]
        before = [sum(1 for n, f in results[number].peaks for m in markers
                      if m - NEAR <= n < m and shows[n]) for number in shown]
        after = [sum(1 for n, f in results[number].peaks for m in markers
                     if m <= n <= m + NEAR and shows[n]) for number in shown]
        worst = int(np.argmax(np.where(checked, deviation, -1)))
        rows.append((ant, int(checked.sum()), float(deviation[worst]),
                     [len(r.peaks) for r in results], [len(r.skipped) for r in results], near,
                     len(ambiguous), list(zip(before, after)), sum(r.ties for r in results),
                     int((unsettled & live).sum()), excused))
        if over.size:
            cycle = config.base + tm.CYC_PER_DAC * (first + int(over[0]))
            failures.append("antenna %d: %d samples differ from the model by more than %.0f LSB, "
                            "first at cycle %d (largest %.1f LSB at cycle %d)"
                            % (ant, over.size, TOLERANCE, cycle, deviation[worst],
                               config.base + tm.CYC_PER_DAC * (first + worst)))
        for number in shown:
            if not near[number]:
                failures.append("antenna %d: no stage %d peak within %d samples of a frame "
                                "marker, the run cannot show the switch" % (ant, number, NEAR))
            frames_seen = set(f for n, f in results[number].peaks if shows[n])
            if len(frames_seen) < 2:
                failures.append("antenna %d: stage %d takes checked peaks with the settings of "
                                "%d frame only" % (ant, number, len(frames_seen)))
        if excused > MAX_EXCUSED * live.sum():
            failures.append("antenna %d: %d of %d transmitted samples differ next to "
                            "ambiguous peaks, above %.0f %%" % (ant, excused, int(live.sum()),
                                                                 100 * MAX_EXCUSED))
    return shown, rows, failures


def main(argv):
    if len(argv) != 2:
        print("usage: check_cfr_switch.py CAPTURE_DIR")
        return 2
    try:
        capture = tm.Capture(argv[1])
        shown, rows, failures = measure(capture)
    except (tm.ModelError, OSError) as error:
        print("RESULT: FAIL %s" % error)
        return 1
    print("switch shown by stage %s, peaks per stage 0 and 1"
          % " and ".join(str(number) for number in shown))
    print("%-4s %10s %14s %12s %8s %12s %10s %6s %10s %8s %14s"
          % ("ant", "samples", "max diff LSB", "peaks", "skips", "near marker", "ambiguous",
             "ties", "unsettled", "excused", "before after"))
    for ant, count, largest, peaks, skips, near, ambiguous, sides, ties, unsettled, excused \
            in rows:
        print("%-4d %10d %14.1f %12s %8s %12s %10d %6d %10d %8d %14s"
              % (ant, count, largest, "%d %d" % tuple(peaks), "%d %d" % tuple(skips),
                 "%d %d" % tuple(near), ambiguous, ties, unsettled, excused,
                 " ".join("%d %d" % side for side in sides)))
    return sc.verdict(failures)


if __name__ == "__main__":
    sys.exit(main(sys.argv))
