import numpy as np
import pytest

import fft_range as fr
import rx_model as rm
import rx_stim as rs
import test_rx_model as base

SAT_KEYS = {"en0": 1, "en1": 1, "comp0": 0, "freq0": 0xC1800000, "freq1": 0x3E800000,
            "level": -16.0, "symbols": 8}
EVT_SAT_FFT = rm.COUNTERS.index("sat_fft")


def counter_lines(sat_fft):
    return ["CNT %d %x" % (i, sat_fft if i == EVT_SAT_FFT else 0)
            for i in range(len(rm.COUNTERS))]


def set_saturated(line, ant):
    tokens = line.split()
    tokens[5] = "%08x" % (int(tokens[5], 16) | 2 << (8 * ant))
    return " ".join(tokens)


def slot_line(lines, case, key):
    """Index in the dump of the slot of a job key, and its antenna."""
    lock, car, frame, subframe, symbol, ant = key
    required = [s for s in case.symbols if s["required"]]
    for k, s in enumerate(required):
        if (s["lock"], s["car"], s["frame"], s["subframe"], s["symbol"]) == (lock, car, frame,
                                                                           subframe, symbol):
            return k, ant
    raise KeyError(key)


@pytest.fixture(scope="module")
def sat_one(tmp_path_factory):
    path = tmp_path_factory.mktemp("sat_one")
    stim = base.make(path, "sat_one", seed=5, **SAT_KEYS)
    lines = base.dump_lines(stim)
    k, ant = slot_line(lines, stim.case, stim.case.data["sat"]["jobs"][0])
    lines[k] = set_saturated(lines[k], ant)
    return path, stim, lines, k, ant


# STAGE PEAKS


def test_stage_peaks_of_a_tone():
    amplitude = 100.0
    bin_k = 7
    n = np.arange(rm.NFFT)
    x = amplitude * np.exp(2j * np.pi * (bin_k + 0.5) * n / rm.NFFT)
    peaks = fr.stage_peaks(x, 0x352)
    shifted = 0
    assert peaks[0] == pytest.approx(amplitude)
    for stage in range(11):
        shifted += (0x352 >> stage) & 1
        assert peaks[stage + 1] == pytest.approx(amplitude * 2 ** (stage + 1 - shifted))


def test_last_stage_is_the_bins():
    rng = np.random.default_rng(2)
    x = 3000 * (rng.standard_normal(rm.NFFT) + 1j * rng.standard_normal(rm.NFFT))
    bins = np.fft.fft(x * rm.rotation()) / 32
    assert fr.stage_peaks(x, 0x352)[-1] == pytest.approx(np.abs(bins).max())


def test_prach_job_has_no_rotation():
    x = np.full(rm.PRACH_CAPTURE, 10.0 + 0j)
    assert fr.stage_peaks(x, 0, rotate=False)[-1] == pytest.approx(10.0 * rm.PRACH_CAPTURE)


def test_verdict_band():
    assert fr.verdict(0.9 * fr.FULL_SCALE) is False
    assert fr.verdict(1.2 * fr.FULL_SCALE) is None
    assert fr.verdict(1.6 * fr.FULL_SCALE) is True


# STIMULUS


def test_sat_one_plans_one_job(sat_one):
    path, stim, lines, k, ant = sat_one
    case = stim.case
    model = rm.RxModel(case, base.adc_of(stim))
    hot = []
    for symbol in case.symbols:
        for a in range(rm.N_ANT):
            peak = fr.symbol_peak(model, symbol, a)
            assert fr.verdict(peak) is not None
            if fr.verdict(peak):
                hot.append(fr.job_key(symbol, a))
    assert hot == case.data["sat"]["jobs"] and len(hot) == 1
    assert "sat_fft" not in case.expect_counters
    assert case.expect_counters["sat_ddc"] == 0 and case.expect_counters["sat_pack"] == 0


def test_sat_refuses_a_compressed_carrier(tmp_path):
    keys = dict(SAT_KEYS, comp0=1)
    with pytest.raises(rm.RxError, match="uncompressed"):
        rs.generate(None, 5, "sat_one", keys)


def test_sat_refuses_a_weak_tone():
    keys = dict(SAT_KEYS, sat_over=1.2)
    with pytest.raises(rm.RxError, match="chosen job peaks"):
        rs.generate(None, 5, "sat_one", keys)


# CHECKER


def test_checker_passes_the_planned_saturation(sat_one, capsys):
    path, stim, lines, k, ant = sat_one
    base.write_dump(path, lines + counter_lines(30))
    code, out = base.run_check(path, capsys)
    assert code == 0 and "bins not checked for accuracy" in out, out


def test_checker_fails_a_neighbour_marked(sat_one, capsys):
    path, stim, lines, k, ant = sat_one
    marked = list(lines)
    marked[k] = set_saturated(marked[k], (ant + 1) % rm.N_ANT)
    base.write_dump(path, marked + counter_lines(30))
    code, out = base.run_check(path, capsys)
    assert code == 1 and "saturated bit set" in out
    marked = list(lines)
    marked[k + 1] = set_saturated(marked[k + 1], ant)
    base.write_dump(path, marked + counter_lines(30))
    code, out = base.run_check(path, capsys)
    assert code == 1 and "saturated bit set" in out


def test_checker_fails_the_saturated_job_clear(sat_one, capsys):
    path, stim, lines, k, ant = sat_one
    base.write_dump(path, base.dump_lines(stim) + counter_lines(30))
    code, out = base.run_check(path, capsys)
    assert code == 1 and "saturated bit clear, an FFT stage" in out


def test_checker_fails_the_fft_counter(sat_one, capsys):
    path, stim, lines, k, ant = sat_one
    for count in (0, fr.EVENT_SPAN + 1):
        base.write_dump(path, lines + counter_lines(count))
        code, out = base.run_check(path, capsys)
        assert code == 1 and "counter sat_fft" in out
    base.write_dump(path, lines)
    code, out = base.run_check(path, capsys)
    assert code == 1 and "FFT saturation counter is unchecked" in out


def test_checker_fails_a_missing_saturated_slot(sat_one, capsys):
    path, stim, lines, k, ant = sat_one
    kept = [line for i, line in enumerate(lines) if i != k]
    base.write_dump(path, kept + counter_lines(30))
    code, out = base.run_check(path, capsys)
    assert code == 1 and "saturating antenna blocks checked, 1 planned" in out
