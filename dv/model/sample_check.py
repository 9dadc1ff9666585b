import math

import numpy as np

import tba_model as tm

# ACCURACY LIMITS
# The two per-symbol and per-sample figures are those of the Accuracy section
# of the interface specification, rounded up from error_budget.py.
SNR_TARGET_DB = 60.0
SYMBOL_ERROR_POWER = 4.1  # LSB^2, complex, mean over a symbol's samples
SAMPLE_ERROR_BOUND = 9.5  # LSB, magnitude of the complex error
MIN_SYMBOL_SAMPLES = 64
CARRIER_SUM_LIMIT = 32768.0  # LSB, sum of the carriers' magnitudes


class SymbolResult:
    __slots__ = ("car", "ant", "frame", "subframe", "symbol", "cycle", "samples",
                 "signal", "error", "max_error", "zero")

    def snr(self):
        if self.signal == 0.0:
            return float("nan")
        if self.error == 0.0:
            return float("inf")
        return 10 * math.log10(self.signal / self.error)

    def floor(self):
        if self.signal == 0.0:
            return float("nan")
        return 10 * math.log10(self.signal / self.samples / SYMBOL_ERROR_POWER)

    def error_power(self):
        return self.error / self.samples if self.samples else 0.0

    def name(self):
        return ("carrier %d antenna %d frame %d subframe %d symbol %d (cycle %d)"
                % (self.car, self.ant, self.frame, self.subframe, self.symbol, self.cycle))


class AntennaTally:
    """Sums of one antenna over every block checked, and its failures."""

    def __init__(self, ant):
        self.ant = ant
        self.samples = 0
        self.zeros = 0
        self.leaks = 0
        self.first_leak = None
        self.over_bound = 0
        self.first_over = None
        self.signal = 0.0
        self.error = 0.0
        self.max_error = 0.0
        self.max_error_cycle = None
        self.symbols = {}  # (car) -> count
        self.worst = None
        self.largest_power = 0.0  # LSB^2, of the symbols the limit applies to
        self.failures = []
        self.carrier_sum_over = 0

    def snr(self):
        if not self.samples:
            return float("nan")
        if self.error == 0.0:
            return float("inf")
        if self.signal == 0.0:
            return float("-inf")
        return 10 * math.log10(self.signal / self.error)

    def rms(self):
        return math.sqrt(self.signal / self.samples) if self.samples else 0.0

    def row(self):
        return {
            "ant": self.ant,
            "samples": self.samples,
            "zeros": self.zeros,
            "leaks": self.leaks,
            "snr": self.snr(),
            "max_error": self.max_error,
            "rms": self.rms() / tm.FULL_SCALE,
            "over_bound": self.over_bound,
            "symbols": sum(self.symbols.values()),
            "worst": self.worst,
            "largest_power": self.largest_power,
        }

    def finish(self):
        """Whole-run failures, after every block."""
        out = list(self.failures)
        ant = self.ant
        snr = self.snr()
        if not self.samples:
            out.append("antenna %d: no transmitted sample in the capture" % ant)
        elif not snr >= SNR_TARGET_DB:
            out.append("antenna %d: SNR %.2f dB below %.1f dB" % (ant, snr, SNR_TARGET_DB))
        if self.leaks:
            out.append("antenna %d: %d non-zero samples outside every gate, first at cycle %d"
                       % (ant, self.leaks, self.first_leak))
        if self.over_bound:
            out.append("antenna %d: %d samples with an error above %.1f LSB, first at cycle %d"
                       % (ant, self.over_bound, SAMPLE_ERROR_BOUND, self.first_over))
        if self.carrier_sum_over:
            out.append("antenna %d: %d samples whose carriers sum above %d LSB, outside the "
                       "range of the sample bound" % (ant, self.carrier_sum_over,
                                                      CARRIER_SUM_LIMIT))
        return out


def symbol_spans(model, ant):
    """(begin, end, item) in DAC slots of every listed symbol at the antenna port."""
    spans = []
    for car in range(tm.N_CAR):
        for item in model.streams[(car, ant)]:
            delay = model.delay_of_frame(ant, item.slot.frame)
            begin = item.start * tm.DAC_PER_TS + delay
            spans.append((begin, begin + item.slot.gate_len * tm.DAC_PER_TS, item))
    spans.sort(key=lambda s: s[0])
    return spans


def check_block(model, tally, lo, hi, dut, own_lo=None, own_hi=None):
    """Check DAC slots [lo, hi) of one antenna; dut in full-scale units.

    Samples and whole-run sums count over [own_lo, own_hi) only, and a symbol
    counts where its first slot lies there, so blocks that overlap count each
    sample and each symbol once.
    """
    own_lo = lo if own_lo is None else max(lo, own_lo)
    own_hi = hi if own_hi is None else min(hi, own_hi)
    ant = tally.ant
    base = model.config.base
    ref, live, magnitude = model.dac_reference(ant, lo, hi, with_magnitude=True)
    err = np.abs(dut - ref) * tm.FULL_SCALE
    power_ref = np.abs(ref * tm.FULL_SCALE) ** 2
    power_err = err ** 2

    own = np.zeros(hi - lo, dtype=bool)
    own[own_lo - lo:own_hi - lo] = True
    leak = np.nonzero((dut != 0) & ~live & own)[0]
    if leak.size:
        if tally.first_leak is None:
            tally.first_leak = base + tm.CYC_PER_DAC * (lo + int(leak[0]))
        tally.leaks += int(leak.size)
    gated = live & own
    over = np.nonzero((err > SAMPLE_ERROR_BOUND) & own)[0]
    if over.size:
        if tally.first_over is None:
            tally.first_over = base + tm.CYC_PER_DAC * (lo + int(over[0]))
        tally.over_bound += int(over.size)
    tally.carrier_sum_over += int(np.count_nonzero(
        (magnitude * tm.FULL_SCALE > CARRIER_SUM_LIMIT) & own))
    tally.samples += int(gated.sum())
    tally.zeros += int((~live & own).sum())
    tally.signal += float(np.sum(power_ref[gated]))
    tally.error += float(np.sum(power_err[gated]))
    if gated.any():
        where = int(np.argmax(np.where(gated, err, -1.0)))
        if err[where] > tally.max_error:
            tally.max_error = float(err[where])
            tally.max_error_cycle = base + tm.CYC_PER_DAC * (lo + where)

    # PER SYMBOL
    cum_ref = np.concatenate(([0.0], np.cumsum(power_ref)))
    cum_err = np.concatenate(([0.0], np.cumsum(power_err)))
    for begin, end, item in symbol_spans(model, ant):
        if begin < own_lo or begin >= own_hi:
            continue
        a = begin - lo
        b = min(end, hi) - lo
        if b <= a:
            continue
        result = SymbolResult()
        slot = item.slot
        result.car = item.entry.car
        result.ant = ant
        result.frame = slot.frame
        result.subframe = slot.subframe
        result.symbol = slot.symbol
        result.cycle = base + tm.CYC_PER_DAC * begin
        result.samples = b - a
        result.signal = float(cum_ref[b] - cum_ref[a])
        result.error = float(cum_err[b] - cum_err[a])
        result.max_error = float(err[a:b].max())
        result.zero = bool(item.entry.zero)
        tally.symbols[result.car] = tally.symbols.get(result.car, 0) + 1
        judge_symbol(tally, result)
    return ref


def judge_symbol(tally, result):
    if result.max_error > SAMPLE_ERROR_BOUND:
        tally.failures.append("%s: largest error %.1f LSB above %.1f LSB"
                              % (result.name(), result.max_error, SAMPLE_ERROR_BOUND))
    if result.samples >= MIN_SYMBOL_SAMPLES:
        tally.largest_power = max(tally.largest_power, result.error_power())
    if result.samples >= MIN_SYMBOL_SAMPLES and result.error_power() > SYMBOL_ERROR_POWER:
        if result.signal > 0.0:
            tally.failures.append("%s: SNR %.2f dB below its floor of %.2f dB, largest "
                                  "error %.1f LSB" % (result.name(), result.snr(),
                                                      result.floor(), result.max_error))
        else:
            tally.failures.append("%s: error power %.2f LSB^2 above %.1f on a silent symbol"
                                  % (result.name(), result.error_power(), SYMBOL_ERROR_POWER))
    if result.signal > 0.0 and result.samples >= MIN_SYMBOL_SAMPLES:
        if tally.worst is None or result.snr() < tally.worst.snr():
            tally.worst = result


def require_bypass(config):
    for first, bank in config.banks:
        if bank.cfr_on():
            raise tm.ModelError("CFR is on from frame %d (cfr_bypass %d), the accuracy "
                                "check needs both stages bypassed" % (first, bank.cfr_bypass))


def describe_worst(tally):
    worst = tally.worst
    if worst is None:
        return "antenna %d: no symbol of %d samples or more with signal" % (
            tally.ant, MIN_SYMBOL_SAMPLES)
    return ("antenna %d: worst symbol %s, SNR %.2f dB (floor %.2f dB), largest error %.1f LSB"
            % (tally.ant, worst.name(), worst.snr(), worst.floor(), worst.max_error))


def unlisted(model, lo, hi):
    """Failure lines for the symbols transmitted in slots lo to hi but not listed."""
    return ["carrier %d antenna %d frame %d subframe %d symbol %d is transmitted "
            "but not listed" % (car, ant, slot.frame, slot.subframe, slot.symbol)
            for car, ant, slot in model.missing_in(lo, hi)]


def run_checker(argv, script, measure, report):
    """Command line of a capture checker: measure returns the figures for report, then the failures."""
    if len(argv) != 2:
        print("usage: %s CAPTURE_DIR" % script)
        return 2
    try:
        capture = tm.Capture(argv[1])
        *figures, failures = measure(capture)
    except (tm.ModelError, OSError) as error:
        print("RESULT: FAIL %s" % error)
        return 1
    report(*figures)
    return verdict(failures)


def verdict(failures):
    """Prints the failures and the closing line, and returns the exit code."""
    for line in failures:
        print("FAIL: %s" % line)
    if failures:
        print("RESULT: FAIL %d problems" % len(failures))
        return 1
    print("RESULT: PASS")
    return 0
