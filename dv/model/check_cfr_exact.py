import sys

import numpy as np

import cfr_model as cm
import check_cfr_switch as switch
import sample_check as sc
import tba_model as tm


def measure(capture):
    """Both stages sample by sample against the peak-cancellation model, any number of banks."""
    config = capture.config
    if not any(bank.cfr_on() for _, bank in config.banks):
        raise tm.ModelError("both CFR stages are bypassed in every bank")
    model = tm.Model(config, capture.symbols, capture.n_frames)
    failures = list(model.problems)
    failures += sc.unlisted(model, capture.first_slot, capture.end_slot)
    rows = []
    first = capture.first_slot
    count = capture.end_slot - first
    for ant in range(tm.N_ANT):
        results, dut, out, live, checked, unsettled = switch.compare(model, capture, ant)
        ambiguous = sorted(set(n for r in results for n in r.ambiguous))
        deviation = np.abs(dut - out)
        excused = int((unsettled & live & (deviation > switch.TOLERANCE)).sum())
        over = np.nonzero((deviation > switch.TOLERANCE) & checked)[0]
        worst = int(np.argmax(np.where(checked, deviation, -1)))
        peaks = [len(r.peaks) for r in results]
        rows.append((ant, int(checked.sum()), float(deviation[worst]), peaks,
                     [len(r.skipped) for r in results], len(ambiguous)))
        if over.size:
            cycle = config.base + tm.CYC_PER_DAC * (first + int(over[0]))
            failures.append("antenna %d: %d samples differ from the model by more than %.0f LSB, "
                            "first at cycle %d (largest %.1f LSB at cycle %d)"
                            % (ant, over.size, switch.TOLERANCE, cycle, deviation[worst],
                               config.base + tm.CYC_PER_DAC * (first + worst)))
        if excused > switch.MAX_EXCUSED * live.sum():
            failures.append("antenna %d: %d of %d transmitted samples differ next to "
                            "ambiguous peaks, above %.0f %%" % (ant, excused, int(live.sum()),
                                                                 100 * switch.MAX_EXCUSED))
        for stage in range(cm.STAGES):
            if not peaks[stage] and any(not (bank.cfr_bypass >> stage) & 1
                                        for _, bank in config.banks):
                failures.append("antenna %d: stage %d found no peak, the run does not show it"
                                % (ant, stage))
    return rows, failures


def print_table(rows):
    print("%-4s %10s %14s %14s %10s %10s" % ("ant", "samples", "max diff LSB", "peaks", "skips",
                                            "ambiguous"))
    for ant, checked, largest, peaks, skips, ambiguous in rows:
        print("%-4d %10d %14.1f %14s %10s %10d" % (ant, checked, largest, "%d %d" % tuple(peaks),
                                                   "%d %d" % tuple(skips), ambiguous))


def main(argv):
    return sc.run_checker(argv, "check_cfr_exact.py", measure, print_table)


if __name__ == "__main__":
    sys.exit(main(sys.argv))
