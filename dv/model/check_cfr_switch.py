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
# Input error each stage allows for when it marks a peak decision as
# ambiguous. The samples a flipped decision can reach, its pulse and the
# generator it holds, are left out of the comparison.
UNCERTAINTY = (sc.SAMPLE_ERROR_BOUND, TOLERANCE)
REACH = tm.PULSE_TAPS + 8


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
    rows = []
    first = capture.first_slot
    count = capture.end_slot - first
    for ant in range(tm.N_ANT):
        ref, live = model.dac_reference(ant, first, capture.end_slot)
        frames = cm.marker_frames(config, ant, first, count)
        out, results = cm.cancel(cm.quantize_port(ref), frames, config, UNCERTAINTY)
        out = np.where(live, out, 0)
        dut = capture.dut(ant) * tm.FULL_SCALE
        # the last samples lack the peaks that follow the capture
        checked = np.ones(count, dtype=bool)
        checked[-tm.PULSE_TAPS:] = False
        ambiguous = sorted(set(n for r in results for n in r.ambiguous))
        for n in ambiguous:
            checked[max(0, n - REACH):n + REACH + 1] = False
        deviation = np.abs(dut - out)
        over = np.nonzero((deviation > TOLERANCE) & checked)[0]
        markers = [f * tm.FRAME_DAC + config.bank(f).ant_delay[ant] - first
                   for f in range(1, capture.n_frames + 1)]
        near = [sum(1 for n, _ in r.peaks for m in markers if abs(n - m) <= NEAR and checked[n])
                for r in results]
        worst = int(np.argmax(np.where(checked, deviation, -1)))
        rows.append((ant, int(checked.sum()), float(deviation[worst]),
                     [len(r.peaks) for r in results], [len(r.skipped) for r in results], near,
                     len(ambiguous)))
        if over.size:
            cycle = config.base + tm.CYC_PER_DAC * (first + int(over[0]))
            failures.append("antenna %d: %d samples differ from the model by more than %.0f LSB, "
                            "first at cycle %d (largest %.1f LSB at cycle %d)"
                            % (ant, over.size, TOLERANCE, cycle, deviation[worst],
                               config.base + tm.CYC_PER_DAC * (first + worst)))
        if not near[0]:
            failures.append("antenna %d: no stage 0 peak within %d samples of a frame marker, "
                            "the run cannot show the switch" % (ant, NEAR))
    return rows, failures


def main(argv):
    if len(argv) != 2:
        print("usage: check_cfr_switch.py CAPTURE_DIR")
        return 2
    try:
        capture = tm.Capture(argv[1])
        rows, failures = measure(capture)
    except (tm.ModelError, OSError) as error:
        print("RESULT: FAIL %s" % error)
        return 1
    print("%-4s %10s %14s %14s %10s %16s %10s" % ("ant", "samples", "max diff LSB", "peaks",
                                                  "skips", "near marker", "ambiguous"))
    for ant, count, largest, peaks, skips, near, ambiguous in rows:
        print("%-4d %10d %14.1f %14s %10s %16s %10d" % (ant, count, largest,
                                                        "%d %d" % tuple(peaks),
                                                        "%d %d" % tuple(skips),
                                                        "%d %d" % tuple(near), ambiguous))
    return sc.verdict(failures)


if __name__ == "__main__":
    sys.exit(main(sys.argv))
