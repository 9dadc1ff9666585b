import sys

import numpy as np

import sample_check as sc
import tba_model as tm

PAPR_TARGET_DB = 8.5
EVM_TARGET = 0.05
PROBABILITY = 1e-4


def measure(capture):
    config = capture.config
    failures = []
    if not any(bank.cfr_on() for _, bank in config.banks):
        raise tm.ModelError("both CFR stages are bypassed in every bank, nothing to measure")
    model = tm.Model(config, capture.symbols, capture.n_frames)
    failures += model.problems
    end = capture.end_slot
    failures += sc.unlisted(model, capture.first_slot, end)
    papr_rows = []
    evm_rows = []
    for ant in range(tm.N_ANT):
        ref, live = model.dac_reference(ant, capture.first_slot, end)
        dut = capture.dut(ant)
        leaks = int(np.count_nonzero((dut != 0) & ~live))
        if leaks:
            failures.append("antenna %d: %d non-zero samples outside every gate" % (ant, leaks))
        count = int(live.sum())
        try:
            papr_dut = tm.papr_db(dut[live], PROBABILITY)
            papr_ref = tm.papr_db(ref[live], PROBABILITY)
        except tm.ModelError as error:
            failures.append("antenna %d: PAPR not measurable: %s" % (ant, error))
            papr_dut = papr_ref = float("nan")
        rms = float(np.sqrt(np.mean(np.abs(ref[live]) ** 2))) if count else 0.0
        thresholds = []
        for stage in range(2):
            level = config.bank(0).cfr_thresh[stage] / tm.FULL_SCALE
            thresholds.append(20 * np.log10(level / rms) if rms else float("nan"))
        papr_rows.append((ant, count, papr_ref, papr_dut, thresholds, leaks))
        if not papr_dut <= PAPR_TARGET_DB:
            failures.append("antenna %d: PAPR %.2f dB above %.1f dB"
                            % (ant, papr_dut, PAPR_TARGET_DB))
        lo_r, ref_u, have_r = tm.to_undelayed(model, ant, capture.first_slot, ref)
        lo_d, dut_u, have_d = tm.to_undelayed(model, ant, capture.first_slot, dut)
        for car in range(tm.N_CAR):
            if not any(bank.car_enable[car] for _, bank in config.banks):
                continue
            ref_syms = tm.demodulate(model, car, ant, lo_r, ref_u, have_r)
            dut_syms = tm.demodulate(model, car, ant, lo_d, dut_u, have_d)
            if not ref_syms or len(ref_syms) != len(dut_syms):
                failures.append("antenna %d carrier %d: no complete symbol to demodulate"
                                % (ant, car))
                evm_rows.append((ant, car, 0, float("nan")))
                continue
            r = np.concatenate([values for _, values in ref_syms])
            d = np.concatenate([values for _, values in dut_syms])
            figure = tm.evm(r, d)
            evm_rows.append((ant, car, len(ref_syms), figure))
            if not figure <= EVM_TARGET:
                failures.append("antenna %d carrier %d: EVM %.2f %% above %.1f %%"
                                % (ant, car, 100 * figure, 100 * EVM_TARGET))
    return papr_rows, evm_rows, failures


def print_tables(papr_rows, evm_rows):
    print("%-4s %10s %14s %14s %12s %12s %6s" % ("ant", "samples", "PAPR ref (dB)",
                                                "PAPR dut (dB)", "thr0 (dB)", "thr1 (dB)",
                                                "leaks"))
    for ant, count, ref, dut, thresholds, leaks in papr_rows:
        print("%-4d %10d %14.2f %14.2f %12.2f %12.2f %6d" % (ant, count, ref, dut,
                                                            thresholds[0], thresholds[1], leaks))
    print("%-4s %4s %8s %10s" % ("ant", "car", "symbols", "EVM (%)"))
    for ant, car, symbols, figure in evm_rows:
        print("%-4d %4d %8d %10.3f" % (ant, car, symbols, 100 * figure))


def main(argv):
    return sc.run_checker(argv, "check_cfr.py", measure, print_tables)


if __name__ == "__main__":
    sys.exit(main(sys.argv))
