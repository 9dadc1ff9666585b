import sys

import numpy as np

import sample_check as sc
import tba_model as tm

SNR_TARGET_DB = sc.SNR_TARGET_DB


def measure(capture):
    """Per-antenna figures and a list of failure lines."""
    config = capture.config
    failures = []
    sc.require_bypass(config)
    model = tm.Model(config, capture.symbols, capture.n_frames)
    failures += model.problems
    end = capture.end_slot
    failures += sc.unlisted(model, capture.first_slot, end)
    rows = []
    capture.tallies = []
    for ant in range(tm.N_ANT):
        tally = sc.AntennaTally(ant)
        sc.check_block(model, tally, capture.first_slot, end, capture.dut(ant))
        capture.tallies.append(tally)
        rows.append(tally.row())
        failures += tally.finish()
    return rows, failures


def print_tables(rows):
    print("%-4s %10s %10s %12s %10s %12s %6s %8s %14s" % (
        "ant", "samples", "zeros", "rms (dBFS)", "SNR (dB)", "max err LSB", "leaks", "symbols",
        "sym err LSB^2"))
    for row in rows:
        rms = 20 * np.log10(row["rms"]) if row["rms"] else float("-inf")
        print("%-4d %10d %10d %12.2f %10.2f %12.1f %6d %8d %14.2f" % (
            row["ant"], row["samples"], row["zeros"], rms, row["snr"], row["max_error"],
            row["leaks"], row["symbols"], row["largest_power"]))
    print("%-4s %8s %8s %6s %4s %4s %10s %10s %12s" % ("ant", "car", "frame", "sf", "sym", "",
                                                     "SNR (dB)", "floor (dB)", "max err LSB"))
    for row in rows:
        worst = row["worst"]
        if worst is None:
            print("%-4d no symbol with signal" % row["ant"])
            continue
        print("%-4d %8d %8d %6d %4d %4s %10.2f %10.2f %12.1f" % (
            row["ant"], worst.car, worst.frame, worst.subframe, worst.symbol, "",
            worst.snr(), worst.floor(), worst.max_error))


def main(argv):
    return sc.run_checker(argv, "check_accuracy.py", measure, print_tables)


if __name__ == "__main__":
    sys.exit(main(sys.argv))
