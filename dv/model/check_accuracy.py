import sys

import numpy as np

import tba_model as tm

SNR_TARGET_DB = 60.0
BLOCK = 1 << 20


def measure(capture):
    """Per-antenna figures and a list of failure lines."""
    config = capture.config
    failures = []
    for first, bank in config.banks:
        if bank.cfr_on():
            raise tm.ModelError("CFR is on from frame %d (cfr_bypass %d), the accuracy "
                                "check needs both stages bypassed" % (first, bank.cfr_bypass))
    model = tm.Model(config, capture.symbols, capture.n_frames)
    failures += model.problems
    end = capture.end_slot
    for car, ant, slot in model.missing_in(capture.first_slot, end):
        failures.append("carrier %d antenna %d frame %d subframe %d symbol %d is transmitted "
                        "but not listed" % (car, ant, slot.frame, slot.subframe, slot.symbol))
    rows = []
    for ant in range(tm.N_ANT):
        signal = error = 0.0
        count = zeros = leaks = 0
        first_leak = None
        max_error = 0.0
        for lo in range(capture.first_slot, end, BLOCK):
            hi = min(lo + BLOCK, end)
            ref, live = model.dac_reference(ant, lo, hi)
            dut = capture.dut(ant, lo, hi)
            leak = np.nonzero((dut != 0) & ~live)[0]
            if leak.size and first_leak is None:
                first_leak = lo + int(leak[0])
            leaks += leak.size
            count += int(live.sum())
            zeros += int((~live).sum())
            diff = np.abs(ref[live] - dut[live]) ** 2
            signal += float(np.sum(np.abs(ref[live]) ** 2))
            error += float(np.sum(diff))
            if diff.size:
                max_error = max(max_error, float(np.sqrt(diff.max())))
        if not count:
            snr = float("nan")
        elif error == 0.0:
            snr = float("inf")
        elif signal == 0.0:
            snr = float("-inf")
        else:
            snr = 10 * np.log10(signal / error)
        rows.append({
            "ant": ant,
            "samples": count,
            "zeros": zeros,
            "leaks": leaks,
            "snr": snr,
            "max_error": max_error * tm.FULL_SCALE,
            "rms": float(np.sqrt(signal / count)) if count else 0.0,
        })
        if not count:
            failures.append("antenna %d: no transmitted sample in the capture" % ant)
        elif not snr >= SNR_TARGET_DB:
            failures.append("antenna %d: SNR %.2f dB below %.1f dB" % (ant, snr, SNR_TARGET_DB))
        if leaks:
            cycle = config.base + tm.CYC_PER_DAC * first_leak
            failures.append("antenna %d: %d non-zero samples outside every gate, first at cycle %d"
                            % (ant, leaks, cycle))
    return rows, failures


def main(argv):
    if len(argv) != 2:
        print("usage: check_accuracy.py CAPTURE_DIR")
        return 2
    try:
        capture = tm.Capture(argv[1])
        rows, failures = measure(capture)
    except (tm.ModelError, OSError) as error:
        print("RESULT: FAIL %s" % error)
        return 1
    print("%-4s %10s %10s %12s %10s %12s %6s" % ("ant", "samples", "zeros", "rms (dBFS)",
                                                "SNR (dB)", "max err LSB", "leaks"))
    for row in rows:
        rms = 20 * np.log10(row["rms"]) if row["rms"] else float("-inf")
        print("%-4d %10d %10d %12.2f %10.2f %12.1f %6d" % (row["ant"], row["samples"],
                                                           row["zeros"], rms, row["snr"],
                                                           row["max_error"], row["leaks"]))
    for line in failures:
        print("FAIL: %s" % line)
    if failures:
        print("RESULT: FAIL %d problems" % len(failures))
        return 1
    print("RESULT: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
