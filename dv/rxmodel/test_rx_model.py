import json
import os

import numpy as np
import pytest

import check_rx as cr
import ddc_coef
import rx_budget as rb
import rx_model as rm
import rx_stim as rs

RASTER = 1 << 19  # NCO word of 15 kHz


def make(tmp_path, test="basic", seed=1, **keys):
    keys.setdefault("margin", 8000)
    keys.setdefault("symbols", 2)
    return rs.generate(str(tmp_path), seed, test, keys)


def adc_of(stim):
    return stim.iq[:, :, 0] + 1j * stim.iq[:, :, 1]


# FAKE DESIGN: the model's own bins, rounded, as the testbench would dump them


def header(symbol, seq):
    words = [0] * rm.HDR_WORDS
    words[0] = (symbol["sfn"] | symbol["subframe"] << 10 | symbol["symbol"] << 14
                | symbol["car"] << 18 | symbol["cp_ext"] << 20)
    words[1] = symbol["n_rb"] | symbol["comp"] << 8
    words[3] = seq
    words[4] = rm.block_bytes(symbol["n_rb"], symbol["comp"])
    return words


def dump_lines(stim, shift=0, swap=None, noise=0.0, seed=0):
    """slots.txt lines of every required symbol; shift moves every window,
    swap exchanges two antennas' blocks, noise adds Gaussian error in LSB."""
    case = stim.case
    model = rm.RxModel(case, adc_of(stim), stim.skips)
    rng = np.random.default_rng(seed)
    seq = [0, 0]
    seq_lock = [0, 0]
    lines = []
    for symbol in case.symbols:
        if not symbol["required"]:
            continue
        car = symbol["car"]
        if symbol["lock"] and case.locks[symbol["lock"] - 1]["reset_cycle"] is not None:
            if seq_lock[car] != symbol["lock"]:
                seq[car] = 0
        seq_lock[car] = symbol["lock"]
        blocks = []
        for ant in range(rm.N_ANT):
            bins = model.bins(symbol, ant, shift)
            bins = bins + noise * (rng.standard_normal(bins.size)
                                   + 1j * rng.standard_normal(bins.size))
            blocks.append(rm.pack_block(rm.quantize(bins), symbol["n_rb"], symbol["comp"]).hex())
        if swap:
            blocks[swap[0]], blocks[swap[1]] = blocks[swap[1]], blocks[swap[0]]
        words = " ".join("%08x" % w for w in header(symbol, seq[car]))
        lines.append("%d %d %d %s %s" % (car, seq[car] % case.rings[car]["slots"],
                                         symbol["last_cycle"] + 5000, words, " ".join(blocks)))
        seq[car] += 1
    return lines


def write_dump(tmp_path, lines, end=True):
    text = "\n".join(lines + (["END 1"] if end else [])) + "\n"
    (tmp_path / "slots.txt").write_text(text)


def run_check(tmp_path, capsys):
    code = cr.main([str(tmp_path)])
    out = capsys.readouterr().out
    return code, out


@pytest.fixture(scope="module")
def basic(tmp_path_factory):
    path = tmp_path_factory.mktemp("basic")
    stim = make(path, "basic", seed=3, n_rb0=25, n_rb1=100, comp0=1, comp1=0, symbols=6)
    return path, stim, dump_lines(stim)


# SPECIFICATION FACTS


def test_ddc_taps_as_listed():
    for taps, length in ((ddc_coef.H1_TAPS, 11), (ddc_coef.H2_TAPS, 23)):
        assert len(taps) == length
        assert taps == taps[::-1]
        centre = length // 2
        assert taps[centre] == 1 << 17
        assert sum(taps) == 1 << 18
        assert all(t == 0 for k, t in enumerate(taps) if (k - centre) % 2 == 0 and k != centre)
    assert ddc_coef.CHAIN_HALF_LENGTH == 5 + 2 * 11


def test_decimation_is_centred():
    x = np.zeros(400)
    x[200] = 1.0
    v = rm.decimate(x)
    h1, h2 = ddc_coef.h1(), ddc_coef.h2()
    assert v[50] == pytest.approx(h1[5] * h2[11])
    assert np.sum(rm.decimate(np.ones(400))[20:80] - 1.0) == pytest.approx(0.0, abs=1e-12)


def test_frame_layout():
    for ext, count in ((False, 14), (True, 12)):
        layout = rm.symbol_layout(ext)
        assert len(layout) == count
        assert layout[-1][1] + layout[-1][2] + rm.NFFT == rm.SUBFRAME_TS
    bank = {"tdd_pattern": rm.SF_S, "uppts": 2, "car_en": [1, 1], "cp_mask": [0, 1]}
    assert [s for s, _, _ in rm.received_layout(bank, 0, 0)] == [12, 13]
    assert [s for s, _, _ in rm.received_layout(bank, 1, 0)] == [10, 11]
    assert rm.received_layout(bank, 0, 1) == []
    bank["car_en"] = [0, 1]
    assert rm.received_layout(bank, 0, 0) == []


def test_first_frame_start():
    for phase in range(4):
        for step in range(16):
            s0 = rm.lock_s0(1000, rm.RX_ADVANCE_MAX - step, phase)
            assert s0 % 4 == phase
            assert 0 <= s0 - (1000 + 8192 + step) <= 3


def test_register_writes():
    regs = rm.register_map()
    assert regs["RX_REG_CTRL"] == 0x008 and regs["RX_REG_CAR_BASE"] == 0x080
    bank = {"tdd_pattern": rm.FDD_PATTERN, "uppts": 1, "car_en": [1, 0], "n_rb": [100, 6],
            "comp": [0, 1], "cp_mask": [3, 0], "fft_shift": [0x2AD, 0x350],
            "fft_adv": [5, 7], "nco_freq": [1, 2], "gain": [[0x8000] * 4, [0x4000] * 4]}
    writes = dict(rm.bank_writes(regs, bank))
    assert writes[0x080] == 0x6401
    assert writes[0x0C0] == 0x10600
    assert writes[0x0D4 + 12] == 0x4000
    assert writes[0x040] == 0xAAAAA


def test_nco_phase_continuous_over_a_frequency_change():
    lock = {"banks": [{"frame": 0, "nco_freq": [5, 0]}, {"frame": 1, "nco_freq": [7, 0]}]}
    n = np.array([-3, 0, 1, rm.FRAME_ADC - 1, rm.FRAME_ADC, rm.FRAME_ADC + 2])
    phase = rm.nco_phase(lock, 0, n)
    assert list(phase) == [0, 0, 5, 5 * (rm.FRAME_ADC - 1), 5 * rm.FRAME_ADC,
                           5 * rm.FRAME_ADC + 14]


# COMPRESSION


def test_compression_examples_of_the_grid_rule():
    assert rm.compress_rb([32703] + [0] * 23)[0] == 7
    for value in (32703, 32704, 32767):
        e, m = rm.compress_rb([value] + [0] * 23)
        assert (e, m[0], rm.decompress_rb(e, m)[0]) == (7, 255, 32640)
    e, m = rm.compress_rb([-32768] + [0] * 23)
    assert (e, m[0], rm.decompress_rb(e, m)[0]) == (7, -256, -32768)
    assert rm.compress_rb([255, -256] + [0] * 22)[0] == 0
    e, m = rm.compress_rb([256] + [0] * 23)
    assert (e, m[0]) == (1, 128)
    e, m = rm.compress_rb([-3, 3] + [300] * 22)
    assert (e, list(m[:2])) == (1, [-1, 2])  # halves round up


def test_compressed_rb_bit_positions():
    mantissas = np.zeros(24, dtype=np.int64)
    mantissas[0] = -1
    mantissas[3] = 0x0AA
    data = rm.pack_rb_comp(5, mantissas)
    field = int.from_bytes(data[1:], "little")
    assert data[0] == 5 and len(data) == 28
    assert field & 0x1FF == 0x1FF
    assert (field >> 27) & 0x1FF == 0x0AA
    rng = np.random.default_rng(1)
    for _ in range(20):
        m = rng.integers(-256, 256, 24)
        e, back = rm.unpack_rb_comp(rm.pack_rb_comp(3, m))
        assert e == 3 and np.array_equal(back, m)


def test_exponent_range_brackets_every_value_in_the_bound():
    rng = np.random.default_rng(2)
    for _ in range(200):
        model = rng.normal(0, 10 ** rng.uniform(1, 4), 24)
        low, high = rb.exponent_range(model, 3.0)
        for _ in range(5):
            dut = np.round(model + rng.uniform(-3, 3, 24)).astype(np.int64)
            assert low <= rm.exponent_of(np.clip(dut, -32768, 32767)) <= high


# STIMULUS AND MODEL


def test_files_round_trip(basic):
    path, stim, _ = basic
    adc = rm.read_adc(str(path / "adc.hex"))
    assert np.array_equal(adc, adc_of(stim))
    sections = rm.read_regs(str(path / "regs.txt"))
    assert sections[0][1][-1] == (0x008, 1)
    with open(path / "case.json") as handle:
        data = json.load(handle)
    assert data["symbols"] == stim.case.symbols
    text = (path / "tb.txt").read_text().splitlines()
    assert sum(1 for line in text if line.startswith("sym ")) == len(stim.case.symbols)


def test_model_gives_the_sent_points_back(tmp_path):
    """Ideal settings: carriers on the 15 kHz raster with the same CP, so the
    other carrier is orthogonal, and the decimators' known response removed."""
    stim = make(tmp_path, "ideal", seed=5, n_rb0=50, n_rb1=25, cp_mask0=0x155, cp_mask1=0x155,
                freq0=700 * RASTER, freq1=(-900 * RASTER) % rm.PHASE_MOD, gain=0x8000,
                fft_shift0=0x2AD, fft_shift1=0x2AD, level=-16.0, symbols=6)
    case = stim.case
    model = rm.RxModel(case, adc_of(stim))
    checked = 0
    for symbol in case.symbols:
        car, n_rb = symbol["car"], symbol["n_rb"]
        bank = case.bank(symbol["lock"], symbol["frame"])
        offsets = np.arange(12 * n_rb) - 6 * n_rb + 0.5
        delay = np.exp(-2j * np.pi * offsets * bank["fft_adv"][car] / rm.NFFT)
        response = rm.ddc_response(offsets * 15e3)
        scale = rm.NFFT * stim.alpha[0] / (1 << rm.shift_count(symbol["fft_shift"]))
        for ant in range(rm.N_ANT):
            sent = stim.grids[(0, car, symbol["frame"], symbol["subframe"], symbol["symbol"], ant)]
            got = model.bins(symbol, ant) / (scale * delay * response)
            assert rm.tm.snr_db(sent, got) > 80.0
            levels = np.array([-7, -5, -3, -1, 1, 3, 5, 7]) / np.sqrt(42)
            decided = (levels[np.argmin(np.abs(got.real[:, None] - levels), axis=1)]
                       + 1j * levels[np.argmin(np.abs(got.imag[:, None] - levels), axis=1)])
            mod = int(np.max(np.abs(sent.real)) * np.sqrt(42) + 0.5)
            if mod == 7:
                assert np.array_equal(decided, sent)
            checked += 1
    assert checked >= 16


def test_skipped_slots_are_zero(tmp_path):
    stim = make(tmp_path, "cadence", seed=2, skips=5, extras=2)
    assert len(stim.skips) == 5 and len(stim.extras) == 2
    assert stim.case.expect_counters["cadence"] == 7
    model = rm.RxModel(stim.case, adc_of(stim), stim.skips)
    assert not model.adc[stim.skips].any()
    assert adc_of(stim)[stim.skips].any()  # the data is still driven
    assert rm.read_cadence(str(tmp_path / "cadence.txt")) == (stim.skips, stim.extras)


def test_bound_of_a_full_carrier(basic):
    path, stim, _ = basic
    model = rm.RxModel(stim.case, adc_of(stim))
    symbol = next(s for s in stim.case.symbols if s["car"] == 1)
    bound = rb.bin_bound(model, symbol, 0, model.bins(symbol, 0))
    assert 1.0 < bound.min() and bound.max() < 8.0


# CHECKER


def test_checker_passes_the_model(basic, capsys):
    path, stim, lines = basic
    write_dump(path, lines)
    code, out = run_check(path, capsys)
    assert code == 0 and "RESULT: PASS" in out


def test_checker_fails_a_window_one_sample_late(basic, capsys):
    path, stim, _ = basic
    write_dump(path, dump_lines(stim, shift=1))
    code, out = run_check(path, capsys)
    assert code == 1 and "RESULT: FAIL" in out and "bound" in out


def test_checker_fails_swapped_antennas(basic, capsys):
    path, stim, _ = basic
    write_dump(path, dump_lines(stim, swap=(1, 2)))
    code, out = run_check(path, capsys)
    assert code == 1 and "ant 1: bin error" in out


def test_checker_fails_a_wrong_sequence_number(basic, capsys):
    path, stim, lines = basic
    tokens = lines[2].split()
    tokens[6] = "%08x" % (int(tokens[6], 16) + 1)
    write_dump(path, lines[:2] + [" ".join(tokens)] + lines[3:])
    code, out = run_check(path, capsys)
    assert code == 1 and "sequence number" in out


def test_checker_fails_a_missing_symbol(basic, capsys):
    path, stim, lines = basic
    ring_zero = [k for k, line in enumerate(lines) if line.startswith("0 ")]
    kept = [line for k, line in enumerate(lines) if k != ring_zero[-1]]
    write_dump(path, kept)
    code, out = run_check(path, capsys)
    assert code == 1 and "required symbol missing" in out


def test_checker_accepts_a_dropped_symbol(basic, capsys):
    path, stim, lines = basic
    ring_zero = [k for k, line in enumerate(lines) if line.startswith("0 ")]
    symbol = [s for s in stim.case.symbols if s["car"] == 0 and s["required"]][-1]
    kept = [line for k, line in enumerate(lines) if k != ring_zero[-1]]
    kept.append("DROP %d 0 %d %d %d ring_full" % (symbol["lock"], symbol["frame"],
                                                   symbol["subframe"], symbol["symbol"]))
    write_dump(path, kept)
    code, out = run_check(path, capsys)
    assert code == 0



def counter_lines(stim, overrun, expect):
    """CNT lines of every counter, the overrun counter at overrun, and the
    testbench's EXPECT line for it."""
    lines = []
    for index, name in enumerate(rm.COUNTERS):
        value = overrun if name == "overrun" else stim.case.expect_counters.get(name, 0)
        lines.append("CNT %d %x" % (index, value))
    return lines + ["EXPECT %d %s" % (cr.EVT_OVERRUN, expect)]


def test_checker_counts_four_overruns_per_refused_symbol(basic, capsys):
    path, stim, lines = basic
    ring_zero = [k for k, line in enumerate(lines) if line.startswith("0 ")]
    symbol = [s for s in stim.case.symbols if s["car"] == 0 and s["required"]][-1]
    kept = [line for k, line in enumerate(lines) if k != ring_zero[-1]]
    drop = "DROP %d 0 %d %d %d refused" % (symbol["lock"], symbol["frame"], symbol["subframe"],
                                           symbol["symbol"])
    write_dump(path, kept + [drop] + counter_lines(stim, 4, "4"))
    code, out = run_check(path, capsys)
    assert code == 0, out
    write_dump(path, kept + [drop] + counter_lines(stim, 5, "4 8"))
    code, out = run_check(path, capsys)
    assert code == 0, out
    write_dump(path, kept + [drop] + counter_lines(stim, 9, "4 8"))
    code, out = run_check(path, capsys)
    assert code == 1 and "counter overrun: 9, expected 4 to 8" in out
    # the testbench's own expectation too low for the refused symbol
    write_dump(path, kept + [drop] + counter_lines(stim, 3, "3"))
    code, out = run_check(path, capsys)
    assert code == 1 and "below the 0 lost antennas of published slots and 4 for 1 refused" in out


def test_checker_fails_a_drop_of_a_published_or_unknown_symbol(basic, capsys):
    path, stim, lines = basic
    symbol = [s for s in stim.case.symbols if s["car"] == 0 and s["required"]][-1]
    drop = "DROP %d 0 %d %d %d refused" % (symbol["lock"], symbol["frame"], symbol["subframe"],
                                           symbol["symbol"])
    write_dump(path, lines + [drop])
    code, out = run_check(path, capsys)
    assert code == 1 and "the slot was published" in out
    write_dump(path, lines + ["DROP 0 0 0 0 14 refused"])
    code, out = run_check(path, capsys)
    assert code == 1 and "no such expected symbol" in out
    write_dump(path, lines + [drop, drop])
    assert run_check(path, capsys)[0] == 1

def test_checker_fails_bad_files(basic, capsys):
    path, stim, lines = basic
    write_dump(path, lines, end=False)
    assert run_check(path, capsys)[0] == 1
    write_dump(path, lines + ["garbage here"])
    assert run_check(path, capsys)[0] == 1
    write_dump(path, [])
    code, out = run_check(path, capsys)
    assert code == 1 and "no symbol was checked" in out
    os.remove(path / "slots.txt")
    assert run_check(path, capsys)[0] == 1


def test_checker_fails_a_status_and_a_header_field(basic, capsys):
    path, stim, lines = basic
    tokens = lines[0].split()
    tokens[5] = "00000200"  # antenna 1 saturated
    write_dump(path, [" ".join(tokens)] + lines[1:])
    code, out = run_check(path, capsys)
    assert code == 1 and "saturated bit set" in out
    tokens = lines[0].split()
    tokens[4] = "%08x" % (int(tokens[4], 16) ^ 1)  # RB count
    write_dump(path, [" ".join(tokens)] + lines[1:])
    code, out = run_check(path, capsys)
    assert code == 1 and "RB count" in out


def test_checker_fails_a_non_minimal_exponent(basic, capsys):
    path, stim, lines = basic
    index = next(k for k, line in enumerate(lines) if line.startswith("0 "))
    tokens = lines[index].split()
    block = bytearray(bytes.fromhex(tokens[19]))
    e, m = rm.unpack_rb_comp(bytes(block[:28]))
    block[:28] = rm.pack_rb_comp(e + 1, (m + 1) >> 1)
    tokens[19] = block.hex()
    write_dump(path, [" ".join(tokens) if k == index else line for k, line in enumerate(lines)])
    code, out = run_check(path, capsys)
    assert code == 1 and "exponent" in out


def test_checker_fails_a_low_snr(basic, capsys):
    path, stim, _ = basic
    write_dump(path, dump_lines(stim, noise=8.0))
    code, out = run_check(path, capsys)
    assert code == 1 and "SNR" in out


def test_checker_follows_a_relock(tmp_path, capsys):
    stim = make(tmp_path, "relock", seed=4, symbols=2)
    assert len(stim.case.locks) == 2
    assert stim.sections[1][0] == stim.case.locks[0]["relock_cycle"]
    write_dump(tmp_path, dump_lines(stim))
    code, out = run_check(tmp_path, capsys)
    assert code == 0, out


def test_checker_restarts_the_sequence_after_a_reset(tmp_path, capsys):
    stim = make(tmp_path, "crand", seed=6, reset=1, symbols=3)
    assert stim.case.data["resets"][0]["cycle"] == stim.case.locks[0]["reset_cycle"]
    write_dump(tmp_path, dump_lines(stim))
    code, out = run_check(tmp_path, capsys)
    assert code == 0, out
    lines = dump_lines(stim)
    last = [k for k, line in enumerate(lines) if line.startswith("1 ")][-1]
    tokens = lines[last].split()
    tokens[6] = "%08x" % (int(tokens[6], 16) + 2)  # counting on across the reset
    lines[last] = " ".join(tokens)
    write_dump(tmp_path, lines)
    code, out = run_check(tmp_path, capsys)
    assert code == 1 and "sequence number" in out


# PRACH: SEQUENCES, FILTERS AND OCCASIONS


@pytest.mark.parametrize("n_zc, roots", [(839, (1, 129, 838)), (139, (1, 69, 138))])
def test_zadoff_chu_properties(n_zc, roots):
    for u in roots:
        x = rm.zc_root(u, n_zc)
        assert x[1] == pytest.approx(np.exp(-2j * np.pi * u / n_zc))
        assert np.allclose(np.abs(x), 1.0)
        correlation = np.fft.ifft(np.fft.fft(x) * np.conj(np.fft.fft(x)))
        assert abs(correlation[0]) == pytest.approx(n_zc)
        assert np.max(np.abs(correlation[1:])) < 1e-9 * n_zc
        assert np.allclose(np.abs(rm.zc_spectrum(u, n_zc)), np.sqrt(n_zc))
        assert np.allclose(rm.zc_sequence(u, n_zc, 5), np.roll(x, -5))
    other = rm.zc_root(roots[0] + 1, n_zc)
    cross = np.fft.ifft(np.fft.fft(rm.zc_root(roots[0], n_zc)) * np.conj(np.fft.fft(other)))
    assert np.allclose(np.abs(cross), np.sqrt(n_zc))


def test_prach_taps_as_listed():
    import prach_coef
    assert len(prach_coef.HB_TAPS) == 11 and len(prach_coef.H6_TAPS) == 99
    for taps in (prach_coef.HB_TAPS, prach_coef.H6_TAPS):
        assert taps == taps[::-1]
        assert sum(taps) == 1 << 18
    assert prach_coef.H6_TAPS[49] == 42932 and prach_coef.H6_TAPS[0] == -179
    assert np.abs(prach_coef.hb()).sum() == pytest.approx(1.1953, abs=5e-5)
    assert np.abs(prach_coef.h6()).sum() == pytest.approx(1.7619, abs=5e-5)
    assert prach_coef.CHAIN_HALF_LONG == 5 + 2 * 5 + 4 * 49
    assert prach_coef.CHAIN_HALF_SHORT == 5 + 2 * 5


def chain_response(freq_hz, long_chain):
    import prach_coef
    hb = prach_coef.hb()
    chain = np.convolve(hb, np.kron(hb, [1.0, 0.0])[:-1])
    if long_chain:
        chain = np.convolve(chain, np.kron(prach_coef.h6(), [1.0, 0.0, 0.0, 0.0])[:-3])
    k = np.arange(chain.size) - (chain.size - 1) // 2
    return np.exp(-2j * np.pi * np.outer(np.asarray(freq_hz) / rm.STREAM_RATE, k)) @ chain


@pytest.mark.parametrize("long_chain, edge, rate, ripple, attenuation",
                         [(True, 525e3, 1.28e6, 0.0824, 64.3),
                          (False, 521e3, 7.68e6, 0.0001, 101.4)])
def test_prach_chain_figures(long_chain, edge, rate, ripple, attenuation):
    freq = np.linspace(-edge, edge, 1001)
    gain = 20 * np.log10(np.abs(chain_response(freq, long_chain)))
    assert gain.max() - gain.min() <= ripple + 5e-5
    folds = [freq + k * rate for k in range(1, int(rm.STREAM_RATE / rate))]
    worst = max(np.abs(chain_response(f, long_chain)).max() for f in folds)
    assert -20 * np.log10(worst) >= attenuation - 0.05


def test_prach_decimation_is_centred():
    import prach_coef
    x = np.zeros(4800)
    x[24 * 100] = 1.0
    w = rm.prach_decimate(x, 0)
    assert int(np.argmax(np.abs(w))) == 100
    assert w[100] == pytest.approx(prach_coef.hb()[5] ** 2 * prach_coef.h6()[49])
    v = rm.prach_decimate(x, 4)
    assert int(np.argmax(np.abs(v))) == 600


def prach_bank(**changes):
    bank = {"frame": 0, "tdd_pattern": rm.FDD_PATTERN, "uppts": 0, "car_en": [1, 1],
            "n_rb": [25, 100], "prach_en": [1, 0], "prach_format": [0, 0],
            "prach_even": [0, 0], "prach_mask": [0, 0], "prach_nco": [11, 0],
            "prach_shift": [0x6C8, 0]}
    for key, value in changes.items():
        bank[key] = value
    return bank


def plan(banks, sfn=0, frames=2):
    lock = {"s0": 1000, "sfn_init": sfn, "banks": banks, "relock_cycle": None,
            "reset_cycle": None}
    run = 1000 + frames * rm.FRAME_CYC
    occasions = rm.prach_plan([lock], run)
    return occasions, rm.prach_repetitions([lock], occasions, run, 1000)


def test_prach_occasion_rules():
    occasions, reps = plan([prach_bank(prach_mask=[0x3FF, 0])], frames=1)
    assert [o["subframe"] for o in occasions] == list(range(10))
    assert all(o["state"] == "taken" for o in occasions)
    assert [r["seq_start"] for r in reps[:2]] == [3168, 30720 + 3168]

    occasions, _ = plan([prach_bank(prach_format=[1, 0], prach_mask=[0x7, 0])], frames=1)
    assert [o["state"] for o in occasions] == ["taken", "skipped", "taken"]

    occasions, reps = plan([prach_bank(prach_format=[3, 0], prach_mask=[0xF, 0])], frames=1)
    assert [o["state"] for o in occasions] == ["taken", "skipped", "skipped", "taken"]
    assert reps[1]["first_cycle"] - reps[0]["first_cycle"] == 24576 * rm.CYC_PER_TS
    assert [r["rep"] for r in reps] == [0, 1, 0, 1]

    assert plan([prach_bank(prach_even=[1, 0], prach_mask=[1, 0])], sfn=1, frames=1)[0] == []
    assert len(plan([prach_bank(prach_even=[1, 0], prach_mask=[1, 0])], sfn=2, frames=1)[0]) == 1
    assert plan([prach_bank(prach_format=[4, 0], prach_mask=[0x3FF, 0])])[0] == []
    assert plan([prach_bank(prach_format=[5, 0], prach_mask=[0x3FF, 0])])[0] == []
    assert plan([prach_bank(car_en=[0, 1], prach_mask=[0x3FF, 0])])[0] == []

    tdd = sum(t << (2 * sf) for sf, t in enumerate(rs.TDD_WITH_UPPTS))
    short = prach_bank(tdd_pattern=tdd, uppts=2, prach_format=[4, 0], prach_mask=[0x3FF, 0])
    occasions, reps = plan([short], frames=1)
    assert [(o["subframe"], o["start"]) for o in occasions] == [(1, 30720 + 25888),
                                                                 (6, 6 * 30720 + 25888)]
    assert reps[0]["seq_start"] == 30720 + 26336
    assert plan([dict(short, uppts=1)], frames=1)[0] == []
    long_in_tdd = prach_bank(tdd_pattern=tdd, prach_mask=[0x3FF, 0])
    assert [o["subframe"] for o in plan([long_in_tdd], frames=1)[0]] == [2, 3, 4, 7, 8, 9]


def test_prach_x2_occasion_keeps_its_settings():
    first = prach_bank(prach_format=[3, 0], prach_mask=[1 << 9, 0], prach_nco=[111, 0],
                       prach_shift=[0x6C8, 0])
    second = prach_bank(frame=1, prach_format=[0, 0], prach_mask=[0x7, 0], prach_nco=[222, 0],
                        prach_shift=[0x748, 0])
    occasions, reps = plan([first, second])
    states = [(o["frame"], o["subframe"], o["state"]) for o in occasions[:4]]
    assert states == [(0, 9, "taken"), (1, 0, "skipped"), (1, 1, "skipped"), (1, 2, "taken")]
    assert [(r["frame"], r["rep"], r["format"], r["nco_freq"], r["fft_shift"]) for r in reps[:3]] \
        == [(0, 0, 3, 111, 0x6C8), (0, 1, 3, 111, 0x6C8), (1, 0, 0, 222, 0x748)]
    assert reps[1]["first_cycle"] > 1000 + rm.FRAME_CYC  # the second repetition lies in frame 1


# PRACH: STIMULUS, MODEL AND DETECTOR


def preamble_bins(fmt, prb=7, root=129, shift=0, delay=0):
    """Bins of one preamble alone through the PRACH model, tuned as software would."""
    n_rb = 25
    spec = rm.PRACH_FORMATS[fmt]
    n_zc = spec["n_zc"]
    occasion = {"format": fmt}
    sent = {"prb": prb, "root": root % n_zc or 1, "cyclic_shift": shift}
    wave = rs.preamble_wave(occasion, sent, n_rb, 1e6, tail=400)
    stream = np.zeros(wave.size, dtype=np.complex128)
    stream[delay:] = wave[:stream.size - delay]
    word = rm.prach_nco_word(rs.prach_centre_hz(n_rb, prb))
    w = rm.prach_decimate(rm.prach_mix(stream, word), fmt)
    first = spec["cp"] // spec["decim"]
    return np.fft.fft(w[first:first + rm.PRACH_CAPTURE])[rm.prach_bin_index(fmt)], sent


@pytest.mark.parametrize("fmt", range(5))
def test_preamble_lands_on_its_bins(fmt):
    """Subcarrier k of the sent preamble comes back in bin k - 419 (k - 69),
    flat within the chain's ripple and with one phase over all bins."""
    bins, sent = preamble_bins(fmt)
    n_zc = rm.PRACH_FORMATS[fmt]["n_zc"]
    ratio = bins / rm.zc_spectrum(sent["root"], n_zc)
    gain_db = 20 * np.log10(np.abs(ratio))
    assert gain_db.max() - gain_db.min() < 0.1
    assert np.max(np.abs(np.angle(ratio / ratio[n_zc // 2]))) < 1e-3


@pytest.mark.parametrize("fmt, delay, shift", [(0, 0, 0), (0, 300, 26), (1, 1234, 0), (4, 50, 4),
                                               (4, 0, 10), (3, 4000, 419)])
def test_detector_finds_a_known_delay(fmt, delay, shift):
    bins, sent = preamble_bins(fmt, root=700, shift=shift, delay=delay)
    rep = dict(sent, format=fmt, delay=delay)
    peak, want, ratio_db, found = cr.detect(bins, rep)
    assert found and ratio_db > 20
    assert cr.detect(bins, dict(rep, root=rep["root"] + 1))[3] is False
    step = cr.correlation_step_ts(fmt)
    assert cr.detect(bins, dict(rep, delay=delay + int(2 * step)))[3] is False
    assert cr.detect(bins, dict(rep, cyclic_shift=shift + 2))[3] is False


def prach_header(rep, seq):
    words = [0] * rm.HDR_WORDS
    words[0] = rep["sfn"] | rep["subframe"] << 10 | rep["rep"] << 14 | rep["car"] << 18 | 1 << 19
    words[1] = rep["format"]
    words[3] = seq
    words[4] = rm.prach_block_bytes(rep["format"])
    return words


def prach_lines(stim, shift=0):
    """slots.txt lines of every required PRACH repetition from the model's bins."""
    case = stim.case
    model = rm.RxModel(case, adc_of(stim), stim.skips)
    seq = [0, 0]
    lines = []
    for rep in case.data["prach"]:
        if not rep["required"]:
            continue
        car = rep["car"]
        blocks = [rm.pack_prach_block(rm.quantize(model.prach_bins(rep, ant, shift))).hex()
                  for ant in range(rm.N_ANT)]
        words = " ".join("%08x" % w for w in prach_header(rep, seq[car]))
        lines.append("%d %d %d %s %s" % (rm.N_CAR + car, seq[car], rep["last_cycle"] + 5000,
                                         words, " ".join(blocks)))
        seq[car] += 1
    return lines


@pytest.fixture(scope="module")
def prach(tmp_path_factory):
    path = tmp_path_factory.mktemp("prach")
    stim = make(path, "prach0", seed=7, prach_mask0=1, prach_mask1=1, symbols=3)
    return path, stim, dump_lines(stim), prach_lines(stim)


def test_prach_case_files(prach):
    path, stim, _, _ = prach
    case = stim.case
    reps = case.data["prach"]
    assert {r["car"] for r in reps if r["required"]} == {0, 1}
    for rep in reps:
        bank = case.bank(rep["lock"], rep["frame"])
        centre = rs.prach_centre_hz(bank["n_rb"][rep["car"]], rep["prb"])
        assert rep["nco_freq"] == rm.prach_nco_word(centre) and rep["detect"]
        assert 1 <= rep["root"] <= 838 and rep["cyclic_shift"] % rep["n_cs"] == 0
        assert 0 <= rep["delay"] < rep["n_cs"] * 24576 / 839
    writes = dict(rm.read_regs(str(path / "regs.txt"))[0][1])
    regs = rm.register_map()
    for car in range(rm.N_CAR):
        ring = rm.N_CAR + car
        assert writes[rm.ring_reg(regs, ring, "RXR_CTRL")] == 1
        assert writes[rm.ring_reg(regs, ring, "RXR_BLOCK_STRIDE")] >= 3392
        assert writes[rm.car_reg(regs, car, "RX_CAR_PRACH_CTRL")] == rm.prach_ctrl(
            case.locks[0]["banks"][0], car)
    text = (path / "tb.txt").read_text().splitlines()
    assert sum(1 for line in text if line.startswith("prach ")) == len(reps)


def test_detector_on_model_bins(prach):
    path, stim, _, _ = prach
    model = rm.RxModel(stim.case, adc_of(stim))
    for rep in stim.case.data["prach"]:
        for ant in range(rm.N_ANT):
            assert cr.detect(model.prach_bins(rep, ant), rep)[3]
        assert not cr.detect(model.prach_bins(rep, 0, shift=3), rep)[3]
        assert not cr.detect(model.prach_bins(rep, 0), dict(rep, root=rep["root"] % 838 + 1))[3]


def test_checker_passes_prach(prach, capsys):
    path, stim, lines, extra = prach
    write_dump(path, lines + extra)
    code, out = run_check(path, capsys)
    assert code == 0 and "RESULT: PASS" in out, out
    assert "%d PRACH blocks checked" % (4 * len(extra)) in out


def test_checker_fails_prach_off_by_one_capture_sample(prach, capsys):
    path, stim, lines, _ = prach
    write_dump(path, lines + prach_lines(stim, shift=1))
    code, out = run_check(path, capsys)
    assert code == 1 and "bin error" in out


def test_checker_fails_missing_extra_and_unchecked_prach(prach, capsys):
    path, stim, lines, extra = prach
    write_dump(path, lines + extra[1:])
    code, out = run_check(path, capsys)
    assert code == 1 and "required PRACH repetition missing" in out
    tokens = extra[0].split()
    tokens[3] = "%08x" % (int(tokens[3], 16) ^ 1 << 10)  # subframe
    write_dump(path, lines + [" ".join(tokens)] + extra[1:])
    code, out = run_check(path, capsys)
    assert code == 1 and "no expected PRACH repetition" in out
    write_dump(path, lines)
    code, out = run_check(path, capsys)
    assert code == 1 and "no PRACH repetition was checked" in out
    tokens = extra[0].split()
    tokens[3] = "%08x" % (int(tokens[3], 16) & ~(1 << 19))  # kind
    write_dump(path, lines + [" ".join(tokens)] + extra[1:])
    code, out = run_check(path, capsys)
    assert code == 1 and "header kind" in out


def test_prach_x2_case(tmp_path, monkeypatch):
    """The X2 case's settings, commit section and expected slots; the samples
    are left out to keep the run short."""
    no_samples(monkeypatch)
    stim = make(tmp_path, "prach_x2", seed=3)
    case = stim.case
    old, new = case.locks[0]["banks"]
    assert new["frame"] == 1
    cycle, writes = stim.sections[1]
    assert case.locks[0]["s0"] < cycle < case.locks[0]["s0"] + rm.FRAME_CYC - 100000
    assert writes[-1] == (0x008, 1)
    assert dict(writes) == dict(rm.bank_writes(rm.register_map(), new) + [(0x008, 1)])
    for car in range(rm.N_CAR):
        assert old["prach_format"][car] in (1, 3)
        for name in ("prach_format", "prach_nco", "prach_shift"):
            assert old[name][car] != new[name][car]
        assert rm.shift_count(old["prach_shift"][car]) == rm.shift_count(new["prach_shift"][car])
        reps = [r for r in case.data["prach"] if r["car"] == car]
        crossing = [r for r in reps if r["frame"] == 0]
        assert all(r["subframe"] == 9 and r["format"] == old["prach_format"][car]
                   and r["nco_freq"] == old["prach_nco"][car] for r in crossing)
        assert crossing[-1]["last_cycle"] > case.locks[0]["s0"] + rm.FRAME_CYC
        later = [r for r in reps if r["frame"] == 1]
        assert later and all(r["format"] == new["prach_format"][car]
                             and r["fft_shift"] == new["prach_shift"][car] for r in later)
        assert all(r["required"] for r in reps)
    assert case.expect_counters["prach_skip"] == 2


def no_samples(monkeypatch):
    monkeypatch.setattr(rs, "build_signal",
                        lambda stim, rng, case, level, modulation:
                        np.zeros((case.adc_lines, rm.N_ANT, 2), dtype=np.int64))
    monkeypatch.setattr(rs, "expect_saturation", lambda case, iq, skips: None)


def test_commit_in_service(tmp_path, monkeypatch):
    no_samples(monkeypatch)
    stim = make(tmp_path, "reconfig", seed=8, commit=1, n_rb0=6, comp0=1, n_rb0_2=100, comp0_2=0,
                tdd_pattern=0x80002, symbols=3)
    case = stim.case
    old, new = case.locks[0]["banks"]
    assert new["frame"] == 1 and (new["n_rb"][0], new["comp"][0]) == (100, 0)
    assert new["tdd_pattern"] == old["tdd_pattern"] == 0x80002
    cycle, writes = stim.sections[1]
    s0 = case.locks[0]["s0"]
    assert s0 + 9 * rm.SUBFRAME_TS * rm.CYC_PER_TS <= cycle < s0 + rm.FRAME_CYC - 10000
    assert writes[-1] == (0x008, 1)
    later = [s for s in case.symbols if s["frame"] == 1 and s["required"]]
    assert len(later) >= 3 and all(s["n_rb"] == new["n_rb"][s["car"]] for s in later)
    assert case.rings[0]["block_stride"] >= rm.block_bytes(100, 0)
    text = (tmp_path / "tb.txt").read_text().splitlines()
    assert sum(1 for line in text if line.startswith("bank 0 ")) == 2


def test_testbench_words_are_left_alone():
    ignored = []
    keys = rs.parse_overrides(["+n_rb0=25", "+drop_pulse", "+stall=9", "test=x"], ignored)
    assert keys == {"n_rb0": 25} and ignored == ["drop_pulse", "stall"]
    with pytest.raises(rm.RxError):
        rs.parse_overrides(["+n_rb0"])


def test_prach_relock_case(tmp_path, monkeypatch):
    """The relock lands the given number of cycles after the last sequence
    sample of the first repetition, and the keys ending in _2 set the PRACH of
    the second lock."""
    no_samples(monkeypatch)
    stim = make(tmp_path, "prach_relock", seed=5, prach_format0=2, prach_format1=2,
                prach_mask0=1, prach_mask1=1, prach_format0_2=0, prach_format1_2=0,
                prach_mask0_2=1, prach_mask1_2=1, relock_after_prach=1000, relock_gap=20000)
    case = stim.case
    first, second = case.locks
    rep0_last = first["s0"] + rm.CYC_PER_TS * (6240 + 24576 - 1)
    assert first["relock_cycle"] == rep0_last + 1000
    assert stim.sections[1][0] == rep0_last + 1000 and stim.sections[1][1][0] == (0x008, 2)
    assert second["pulse"] == rep0_last + 1000 + 20000
    bank = second["banks"][0]
    assert bank["prach_format"] == [0, 0] and bank["prach_mask"] == [1, 1]
    reps = case.data["prach"]
    assert [(r["lock"], r["rep"], r["required"]) for r in reps] == [
        (0, 0, False), (0, 0, False), (1, 0, True), (1, 0, True)]
    assert case.expect_counters["prach_skip"] == 0


# UpPTS length in Ts by CP type and symbol count, TS 36.211 table 4.2-1
UPPTS_TS = {(0, 1): 2192, (0, 2): 4384, (1, 1): 2560, (1, 2): 5120}


def test_uppts_windows_and_the_uppts_write(tmp_path, monkeypatch):
    """UpPTS windows fill the end of the special subframe as long as the
    table's UpPTS, FFT_ADV samples before each CP end, and a write of 3 to
    UPPTS leaves the lock expecting 2 while regs.txt carries the 3."""
    no_samples(monkeypatch)
    stim = make(tmp_path, "tdd_win", seed=3, relock=1, tdd_pattern=0x9, uppts=1, cp_mask0=0,
                cp_mask1=1, fft_adv0=0, fft_adv1=127, tdd_pattern_2=0xD, uppts_2=2,
                uppts_write_2=3, cp_mask0_2=1, cp_mask1_2=0, fft_adv0_2=127, fft_adv1_2=0)
    case = stim.case
    for index, lock in enumerate(case.locks):
        bank = lock["banks"][0]
        for car in range(rm.N_CAR):
            ext = (bank["cp_mask"][car] & 1)
            cp = 512 if ext else 144
            count = bank["uppts"]
            first = rm.SUBFRAME_TS - UPPTS_TS[(ext, count)]
            want = [first + k * (cp + rm.NFFT) + cp - bank["fft_adv"][car] for k in range(count)]
            got = [s["win_start"] for s in case.symbols
                   if (s["lock"], s["car"], s["subframe"]) == (index, car, 0)]
            assert got == want
    setup, relock = stim.sections
    assert (0x044, 1) in setup[1] and (0x044, 3) in relock[1] and (0x044, 2) not in relock[1]
    assert case.locks[1]["banks"][0]["uppts"] == 2
    assert "044 00000003" in (tmp_path / "regs.txt").read_text()
    with pytest.raises(rm.RxError):
        make(tmp_path, "tdd_win", seed=3, relock=1, uppts_2=1, uppts_write_2=3)
