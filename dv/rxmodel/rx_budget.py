import math
import sys

import numpy as np
from scipy.signal import resample_poly

import ddc_coef
import prach_coef
import rx_model as rm

import error_budget as dl  # noqa: E402  (stage and twiddle terms of tba_fft, dv/model)

# Error bound of a received bin against the double-precision model, in s2.13
# LSB per I or Q, as doc/rx_interface/accuracy.rst derives it.
TAIL_SIGMAS = 7.0  # two-sided tail 2.6e-12 per value
OUTPUT_MAX = 0.5  # final rounding to s2.13, added in full
STREAM_ROUND_VAR = 1.0 / 12  # stream sample rounded half up to s2.13
ROTATION_VAR = 1.0 / 12  # rotated sample rounded half to even to s2.13
RELATIVE_RMS = 1e-4  # rotation NCO and twiddle tables, of the rms bin
RELATIVE_MAX = 1e-4  # the same, of the bin itself
PACK_SAT_FROM = 32703.5  # values from 32,704 up saturate at e = 7
CAPTURE_ROUND_VAR = 1.0 / 12  # capture sample rounded half up to s2.13
PRACH_BIAS = 2.0 ** -5  # PRACH truncation and half-up biases at 0 Hz, added in full
DDC_BIAS = 2.0 ** -6  # the DDC's mixed-sample truncation, times the gain, at the carrier's 0 Hz


def abs_stream(model, lock, ant):
    """(first Ts index, A_j) of the DDC precision rule for every stream sample
    of a lock: both decimators with absolute taps applied to abs(x)."""
    key = ("abs", lock, ant)
    if key not in model.streams:
        origin = model.case.lock_line(lock)
        first = -origin
        start = first - first % rm.ADC_PER_TS
        x = np.concatenate((np.zeros(first - start), np.abs(model.adc[:, ant])))
        u = resample_poly(x, 1, 2, window=np.abs(ddc_coef.h1()))
        a = resample_poly(u, 1, 2, window=np.abs(ddc_coef.h2()))
        model.streams[key] = (start // rm.ADC_PER_TS, a)
    return model.streams[key]


def stream_slice(j0, values, begin, count):
    out = np.zeros(count)
    part = values[max(begin - j0, 0):max(begin - j0 + count, 0)]
    out[:part.size] = part
    return out


def abs_chain(model, symbol, ant):
    """A_j over the symbol's window."""
    j0, a = abs_stream(model, symbol["lock"], ant)
    begin = symbol["frame"] * rm.FRAME_TS + symbol["win_start"]
    return stream_slice(j0, a, begin, rm.NFFT)


def stream_error_var(gain, chain):
    """Variance bound of each stream sample's error per I or Q, LSB^2.

    The rounding is uniform. The internal and NCO terms are only bounded, so
    their bound squared stands for their variance.
    """
    g = gain / rm.tm.U15
    internal = g * ddc_coef.STREAM_INTERNAL
    nco = g * ddc_coef.STREAM_NCO * chain
    return STREAM_ROUND_VAR + internal ** 2 + nco ** 2


def terms(model, symbol, ant):
    """Variance of one bin's I or Q error (LSB^2) by source."""
    bank = model.case.bank(symbol["lock"], symbol["frame"])
    gain = bank["gain"][symbol["car"]][ant]
    shift = symbol["fft_shift"]
    scale = 4.0 ** -rm.shift_count(shift)
    window = model.window(symbol, ant)
    chain = abs_chain(model, symbol, ant)
    spectrum = np.fft.fft(window * rm.rotation()) * math.sqrt(scale)
    return {
        "ddc": float(np.sum(stream_error_var(gain, chain))) * scale,
        "rotation": rm.NFFT * ROTATION_VAR * scale,
        "fft": dl.fft_error(shift)[1],
        "relative": RELATIVE_RMS ** 2 * float(np.mean(np.abs(spectrum) ** 2)) / 2,
    }


def sigma(model, symbol, ant):
    return math.sqrt(sum(terms(model, symbol, ant).values()))


def bin_bound(model, symbol, ant, ref):
    """Largest error of the I or the Q of each bin of the symbol on the antenna,
    LSB, given the model's bins."""
    return OUTPUT_MAX + TAIL_SIGMAS * sigma(model, symbol, ant) + RELATIVE_MAX * np.abs(ref)


# PRACH


def prach_branch_gain(fmt_number):
    """Largest power gain from one stream sample to a returned bin, over the
    decimator's phases and the bins: max over r and the bins of abs(H_r)^2,
    H_r the DTFT of the chain's taps r, r + D, r + 2D, ... at the capture rate."""
    fmt = rm.PRACH_FORMATS[fmt_number]
    hb = prach_coef.hb()
    chain = np.convolve(hb, np.kron(hb, [1.0, 0.0])[:-1])
    if fmt["decim"] == 24:
        chain = np.convolve(chain, np.kron(prach_coef.h6(), [1.0, 0.0, 0.0, 0.0])[:-3])
    decim = fmt["decim"]
    omega = 2 * np.pi * rm.prach_bin_index(fmt_number) / rm.PRACH_CAPTURE
    best = 0.0
    for phase in range(decim):
        taps = chain[phase::decim]
        response = np.exp(-1j * np.outer(omega, np.arange(taps.size))) @ taps
        best = max(best, float(np.max(np.abs(response) ** 2)))
    return best


_BRANCH_GAIN = {}


def branch_gain(fmt_number):
    if fmt_number not in _BRANCH_GAIN:
        _BRANCH_GAIN[fmt_number] = prach_branch_gain(fmt_number)
    return _BRANCH_GAIN[fmt_number]


def prach_abs_capture(model, rep, ant):
    """A of the PRACH precision rule at each capture sample: the chain with
    absolute taps applied to abs(x), x the stream from the first CP sample."""
    key = ("prach_abs", rep["lock"], rep["car"], rep["frame"], rep["subframe"], ant)
    if key not in model.streams:
        x = np.abs(model.prach_stream(dict(rep, rep=rm.PRACH_FORMATS[rep["format"]]["reps"] - 1),
                                      ant))
        hb = np.abs(prach_coef.hb())
        a = resample_poly(resample_poly(x, 1, 2, window=hb), 1, 2, window=hb)
        if rm.PRACH_FORMATS[rep["format"]]["decim"] == 24:
            a = resample_poly(a, 1, 6, window=np.abs(prach_coef.h6()))
        model.streams[key] = a
    first = rm.prach_first_capture(rep)
    return model.streams[key][first:first + rm.PRACH_CAPTURE]


def prach_terms(model, rep, ant):
    """Variance of one returned bin's I or Q error (LSB^2) by source."""
    fmt = rm.PRACH_FORMATS[rep["format"]]
    bank = model.case.bank(rep["lock"], rep["frame"])
    gain = bank["gain"][rep["car"]][ant]
    scale = 4.0 ** -rm.shift_count(rep["fft_shift"])
    long_chain = fmt["decim"] == 24
    half = prach_coef.CHAIN_HALF_LONG if long_chain else prach_coef.CHAIN_HALF_SHORT
    internal = prach_coef.CAPTURE_INTERNAL_LONG if long_chain else prach_coef.CAPTURE_INTERNAL_SHORT

    # stream samples that reach the capture
    first = rep["frame"] * rm.FRAME_TS + rep["start"] + fmt["cp"] + rep["rep"] * fmt["seq"] - half
    count = fmt["seq"] + 2 * half
    j0, a = abs_stream(model, rep["lock"], ant)
    stream = float(np.sum(stream_error_var(gain, stream_slice(j0, a, first, count))))

    capture = prach_abs_capture(model, rep, ant)
    bounded = internal + prach_coef.CAPTURE_NCO * capture
    power = float(np.sum(np.abs(model.prach_capture(rep, ant)) ** 2))
    return {
        "ddc": branch_gain(rep["format"]) * stream * scale,
        "prach": float(np.sum(bounded ** 2)) * scale,
        "capture": rm.PRACH_CAPTURE * CAPTURE_ROUND_VAR * scale,
        "fft": dl.fft_error(rep["fft_shift"])[1],
        "relative": RELATIVE_RMS ** 2 * power * scale / 2,
    }


def prach_sigma(model, rep, ant):
    return math.sqrt(sum(prach_terms(model, rep, ant).values()))


def prach_bias(model, rep, ant):
    """Bias allowance of each returned bin, LSB: the PRACH path's own at bin 0
    and the DDC's at the bin onto which the carrier's 0 Hz is mixed."""
    half = rm.prach_half(rep["format"])
    spacing = rm.PRACH_FORMATS[rep["format"]]["spacing"]
    scale = rm.PRACH_CAPTURE / 2.0 ** rm.shift_count(rep["fft_shift"])
    bias = np.zeros(2 * half + 1)
    bias[half] += PRACH_BIAS * scale
    gain = model.case.bank(rep["lock"], rep["frame"])["gain"][rep["car"]][ant] / rm.tm.U15
    freq = ((rep["nco_freq"] + rm.PHASE_MOD // 2) % rm.PHASE_MOD - rm.PHASE_MOD // 2) \
        * rm.STREAM_RATE / rm.PHASE_MOD
    rate = rm.PRACH_CAPTURE * spacing
    if abs(freq) < rate / 2:
        # a tone off the bin grid leaks by the Dirichlet kernel, the chain's
        # passband gain taken as 1.01
        offset = np.arange(-half, half + 1) + freq / spacing
        leak = np.abs(np.sinc(offset) / np.sinc(offset / rm.PRACH_CAPTURE))
        bias += DDC_BIAS * gain * scale * 1.01 * leak
    return bias


def prach_bound(model, rep, ant, ref):
    """Largest error of the I or the Q of each returned bin, LSB, given the
    model's bins."""
    return (OUTPUT_MAX + TAIL_SIGMAS * prach_sigma(model, rep, ant)
            + RELATIVE_MAX * np.abs(ref) + prach_bias(model, rep, ant))


# COMPRESSION


def compression_step(e):
    """Largest decoding error of a value by exponent e. A value from 32,704 up
    saturates at e = 7 and decodes to 32,640, 127 below it."""
    if e == 0:
        return 0.0
    if e == 7:
        return 128.0
    return float(1 << (e - 1))


def exponent_range(values, bound):
    """Smallest and largest exponent of an RB whose 16-bit values lie within
    bound of the model's."""
    v = np.asarray(values, dtype=np.float64)
    near = np.where(v > 0, np.ceil(v - bound), np.floor(v + bound))
    near = np.where(np.abs(v) <= bound, 0, near)
    far = np.where(v >= 0, np.floor(v + bound), np.ceil(v - bound))
    near = np.clip(near, -32768, 32767).astype(np.int64)
    far = np.clip(far, -32768, 32767).astype(np.int64)
    return rm.exponent_of(near), rm.exponent_of(far)


# FIGURES FOR THE ACCURACY NOTES


def prach_main(seeds):
    """Bound terms of the PRACH repetitions of generated cases, format by format."""
    import rx_stim as rs

    print("%-6s %-3s %-4s %4s %6s %8s %8s %8s %8s %8s %8s %8s %10s" % (
        "seed", "fmt", "car", "RB", "shift", "ddc", "prach", "capture", "fft", "rel", "sigma",
        "bound", "rms bin"))
    for fmt in range(5):
        for seed in seeds:
            stim = rs.generate(None, seed, "prach%d" % fmt, {"margin": 8000, "symbols": 2})
            model = rm.RxModel(stim.case, stim.iq[:, :, 0] + 1j * stim.iq[:, :, 1])
            for rep in stim.case.data["prach"][:2]:
                t = prach_terms(model, rep, 0)
                ref = model.prach_bins(rep, 0)
                bound = prach_bound(model, rep, 0, ref)
                n_rb = stim.case.bank(rep["lock"], rep["frame"])["n_rb"][rep["car"]]
                print("%-6d %-3d %-4d %4d  0x%03X %8.4f %8.4f %8.4f %8.4f %8.4f %8.3f"
                      " %4.2f-%-4.2f %8.0f" % (
                    seed, fmt, rep["car"], n_rb, rep["fft_shift"], t["ddc"], t["prach"],
                    t["capture"], t["fft"], t["relative"], math.sqrt(sum(t.values())),
                    bound.min(), bound.max(), math.sqrt(float(np.mean(np.abs(ref) ** 2)))))
    return 0


def main(argv=None):
    """Bound terms of the first symbols of a few generated cases, or with
    `prach` first, of the PRACH repetitions."""
    import rx_stim as rs

    argv = sys.argv[1:] if argv is None else argv
    if argv and argv[0] == "prach":
        return prach_main([int(a) for a in argv[1:]] or [1, 2, 3])
    seeds = [int(a) for a in argv] or [1, 2, 3]
    print("%-6s %-4s %4s %6s %8s %8s %8s %8s %8s %8s %10s" % (
        "seed", "car", "RB", "shift", "ddc", "rot", "fft", "rel", "sigma", "bound", "rms bin"))
    for seed in seeds:
        stim = rs.generate(None, seed, "basic", {})
        model = rm.RxModel(stim.case, stim.iq[:, :, 0] + 1j * stim.iq[:, :, 1])
        for symbol in stim.case.symbols[:2]:
            t = terms(model, symbol, 0)
            rms = math.sqrt(float(np.mean(np.abs(model.bins(symbol, 0)) ** 2)))
            bound = bin_bound(model, symbol, 0, model.bins(symbol, 0)).max()
            print("%-6d %-4d %4d  0x%03X %8.4f %8.4f %8.4f %8.4f %8.3f %8.2f %10.0f" % (
                seed, symbol["car"], symbol["n_rb"], symbol["fft_shift"], t["ddc"],
                t["rotation"], t["fft"], t["relative"], math.sqrt(sum(t.values())), bound, rms))
    return 0


if __name__ == "__main__":
    sys.exit(main())
