import argparse
import os
import shutil
import sys
import time

import sample_check as sc
import tba_model as tm

FILES = ("config.txt", "symbols.txt", "dac.txt")
SIM_EXIT = "simulation_exit"
MAX_PRINTED = 200


class StreamState:
    def __init__(self):
        self.tallies = [sc.AntennaTally(ant) for ant in range(tm.N_ANT)]
        self.failures = []
        self.pieces = 0
        self.next_own = None
        self.kept_failed = False
        self.seconds = 0.0


def parse_ready(path):
    words = open(path).read().split()
    if len(words) != 9 or words[0] != "piece" or words[2] != "from" or words[4] != "to" \
            or words[6] != "own":
        raise tm.CaptureError("%s: unparsed ready line" % path)
    try:
        k, lo, hi, own_lo, own_hi = (int(words[i]) for i in (1, 3, 5, 7, 8))
    except ValueError:
        raise tm.CaptureError("%s: unparsed ready line" % path) from None
    return k, lo, hi, own_lo, own_hi


def slot_of(config, cycle):
    """First DAC slot at or after the cycle."""
    return -(-(cycle - config.base) // tm.CYC_PER_DAC)


def check_piece(state, folder, k, own_lo, own_hi):
    capture = tm.Capture(folder)
    config = capture.config
    sc.require_bypass(config)
    # a piece may list symbols that start after its last sample
    listed = [(e.dac_start - config.base) // tm.FRAME_CYC + 1 for e in capture.symbols]
    model = tm.Model(config, capture.symbols, max([capture.n_frames] + listed))
    failures = ["piece %d: %s" % (k, p) for p in model.problems]
    for car, ant, slot in model.missing_in(capture.first_slot, capture.end_slot):
        failures.append("piece %d: carrier %d antenna %d frame %d subframe %d symbol %d is "
                        "transmitted but not listed"
                        % (k, car, ant, slot.frame, slot.subframe, slot.symbol))
    lo_slot = slot_of(config, own_lo)
    hi_slot = slot_of(config, own_hi)
    if k == 0:
        lo_slot = max(lo_slot, capture.first_slot)
    if lo_slot < capture.first_slot or hi_slot > capture.end_slot:
        failures.append("piece %d: samples cover slots %d to %d, the piece owns %d to %d"
                        % (k, capture.first_slot, capture.end_slot, lo_slot, hi_slot))
    if state.next_own is not None and own_lo != state.next_own:
        failures.append("piece %d owns cycles from %d, the previous one ended at %d"
                        % (k, own_lo, state.next_own))
    state.next_own = own_hi
    before = [len(t.failures) for t in state.tallies]
    for tally in state.tallies:
        sc.check_block(model, tally, capture.first_slot, capture.end_slot,
                       capture.dut(tally.ant), lo_slot, hi_slot)
    for tally, count in zip(state.tallies, before):
        failures += ["piece %d: %s" % (k, line) for line in tally.failures[count:]]
    return failures


def take_piece(state, stream, k):
    """Check piece k if its ready file is there; returns True when it was."""
    prefix = os.path.join(stream, "%05d_" % k)
    if not os.path.exists(prefix + "ready"):
        return False
    # The simulator may still be writing the ready line, so a line that does not
    # parse yet is taken as not ready until the simulation has exited.
    if not os.path.exists(os.path.join(stream, SIM_EXIT)):
        try:
            parse_ready(prefix + "ready")
        except (tm.ModelError, OSError):
            return False
    folder = os.path.join(stream, "%05d" % k)
    os.makedirs(folder, exist_ok=True)
    start = time.time()
    span = ""
    try:
        number, lo, hi, own_lo, own_hi = parse_ready(prefix + "ready")
        span = "cycles %d to %d, " % (lo, hi)
        if number != k:
            raise tm.CaptureError("%sready names piece %d" % (prefix, number))
        for name in FILES:
            os.replace(prefix + name, os.path.join(folder, name))
        os.replace(prefix + "ready", os.path.join(folder, "ready"))
        failures = check_piece(state, folder, k, own_lo, own_hi)
    except (tm.ModelError, OSError) as error:
        failures = ["piece %d: %s" % (k, error)]
    except Exception as error:
        # keep going so that later pieces are still removed and disk use stays bounded
        failures = ["piece %d: checker error %s: %s" % (k, type(error).__name__, error)]
    seconds = time.time() - start
    state.seconds += seconds
    state.failures += failures
    state.pieces += 1
    print("piece %d: %s%d problems, %.1f s" % (k, span, len(failures), seconds), flush=True)
    # the first failed piece stays for a look, every other one goes
    if failures and not state.kept_failed:
        state.kept_failed = True
        print("piece %d is kept in %s" % (k, folder), flush=True)
    else:
        shutil.rmtree(folder, ignore_errors=True)
    return True


def read_end(path):
    words = open(path).read().split()
    if len(words) != 5 or words[0] != "end" or words[1] != "pieces" or words[3] != "cycles":
        raise tm.CaptureError("%s: unparsed end marker" % path)
    return int(words[2]), int(words[4])


def summary(state, cycles):
    print("%-4s %10s %10s %12s %12s %10s %6s %14s" % ("ant", "samples", "zeros", "SNR (dB)",
                                                     "max err LSB", "symbols", "leaks",
                                                     "sym err LSB^2"))
    for tally in state.tallies:
        row = tally.row()
        print("%-4d %10d %10d %12.2f %12.1f %10d %6d %14.2f" % (
            row["ant"], row["samples"], row["zeros"], row["snr"], row["max_error"],
            row["symbols"], row["leaks"], row["largest_power"]))
    for tally in state.tallies:
        print("symbols checked: antenna %d carrier 0 %d carrier 1 %d"
              % (tally.ant, tally.symbols.get(0, 0), tally.symbols.get(1, 0)))
    for tally in state.tallies:
        print(sc.describe_worst(tally))
    print("pieces %d, cycles run %s, check time %.1f s"
          % (state.pieces, "unknown" if cycles is None else cycles, state.seconds))


def main(argv=None):
    parser = argparse.ArgumentParser(description="check a run's capture pieces as they appear")
    parser.add_argument("run_dir")
    parser.add_argument("--poll", type=float, default=0.5)
    args = parser.parse_args(argv)
    stream = os.path.join(args.run_dir, "stream")
    os.makedirs(stream, exist_ok=True)
    state = StreamState()
    cycles = None
    k = 0
    while True:
        if take_piece(state, stream, k):
            k += 1
            continue
        end_path = os.path.join(stream, "end")
        if os.path.exists(end_path):
            try:
                pieces, cycles = read_end(end_path)
            except (tm.ModelError, OSError, ValueError) as error:
                # the end line may still be on its way, as with the ready files
                if not os.path.exists(os.path.join(stream, SIM_EXIT)):
                    time.sleep(args.poll)
                    continue
                state.failures.append(str(error))
                break
            if k >= pieces:
                if k != pieces:
                    state.failures.append("%d pieces checked, the end marker counts %d"
                                          % (k, pieces))
                break
        if os.path.exists(os.path.join(stream, SIM_EXIT)):
            # the simulation is gone: take what it left, then stop
            if take_piece(state, stream, k):
                k += 1
                continue
            if not os.path.exists(end_path):
                state.failures.append("the run ended after %d pieces without its end marker" % k)
                break
            if k < read_end(end_path)[0]:
                state.failures.append("piece %d is missing" % k)
                break
        time.sleep(args.poll)

    if k == 0:
        state.failures.append("no piece was checked")
    for tally in state.tallies:
        tally.failures = []
        state.failures += tally.finish()
    summary(state, cycles)
    for line in state.failures[:MAX_PRINTED]:
        print("FAIL: %s" % line)
    if len(state.failures) > MAX_PRINTED:
        print("FAIL: %d more problems not printed" % (len(state.failures) - MAX_PRINTED))
    if state.failures:
        print("RESULT: FAIL %d problems" % len(state.failures))
        return 1
    print("RESULT: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
