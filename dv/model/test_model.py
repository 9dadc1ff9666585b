import os

import numpy as np
import pytest

import check_accuracy
import check_cfr
import synth_capture as sc
import tba_model as tm


def settings(**changes):
    values = sc.default_settings()
    values.update(changes)
    return values


def run_check(module, directory, capsys):
    code = module.main(["check", str(directory)])
    out = capsys.readouterr().out
    return code, out


# BIN MAPPING, IFFT, CP AND WINDOW


def test_bin_mapping_by_hand():
    grid = np.arange(1, 73).astype(np.complex128)
    bins = tm.grid_to_bins(grid, 6)
    assert bins[0] == 0
    assert bins[1] == 37 and bins[36] == 72
    assert bins[37] == 0 and bins[2011] == 0
    assert bins[2012] == 1 and bins[2047] == 36
    assert np.count_nonzero(bins) == 72
    assert np.array_equal(tm.bins_to_grid(bins, 6), grid)


def test_bin_mapping_full_band():
    grid = np.arange(1, 1201).astype(np.complex128)
    bins = tm.grid_to_bins(grid, 100)
    assert bins[1] == 601 and bins[600] == 1200 and bins[601] == 0
    assert bins[1447] == 0 and bins[1448] == 1 and bins[2047] == 600


def test_ifft_single_subcarrier():
    grid = np.zeros(72, dtype=np.complex128)
    grid[36] = 1.0  # lowest subcarrier above DC, bin 1
    body = tm.ifft_body(tm.grid_to_bins(grid, 6), 0)
    assert body[0] == pytest.approx(1.0)
    assert body[512] == pytest.approx(1j)
    assert body[1024] == pytest.approx(-1.0)
    scaled = tm.ifft_body(tm.grid_to_bins(grid, 6), 0b10000000101)
    assert scaled[512] == pytest.approx(1j / 8)
    grid[:] = 0
    grid[35] = 1.0  # highest subcarrier below DC, bin 2047
    body = tm.ifft_body(tm.grid_to_bins(grid, 6), 0)
    assert body[512] == pytest.approx(-1j)


def test_cp_prepend_by_hand():
    body = np.arange(2048).astype(np.complex128)
    wave = tm.symbol_wave(body, 144, 2192, False, 0, np.zeros(64), np.zeros(64))
    assert wave.size == 2192
    assert wave[0] == 1904 and wave[143] == 2047 and wave[144] == 0 and wave[2191] == 2047
    wave = tm.symbol_wave(body, 512, 2560, False, 0, np.zeros(64), np.zeros(64))
    assert wave[0] == 1536 and wave[512] == 0


def test_window_overlap_by_hand():
    table = np.zeros(64)
    table[:4] = [8192, 16384, 24576, 32768]  # 0.25 0.5 0.75 1.0
    body = np.full(2048, 2.0 + 0j)
    suffix = np.zeros(64, dtype=np.complex128)
    suffix[:4] = [10, 20, 30, 40]
    wave = tm.symbol_wave(body, 160, 2208, False, 4, table, suffix)
    assert list(wave[:5].real) == [10.5, 16.0, 16.5, 12.0, 2.0]


def test_ramp_down_by_hand():
    table = np.zeros(64)
    table[:4] = [8192, 16384, 24576, 32768]
    body = np.full(2048, 2.0 + 0j)
    wave = tm.symbol_wave(body, 144, 100, True, 4, table, np.zeros(64))
    assert wave.size == 100
    assert list(wave[95:].real) == [2.0, 2.0, 1.5, 1.0, 0.5]


# FRAME STRUCTURE


def config_from(tmp_path, banks):
    path = os.path.join(str(tmp_path), "config.txt")
    sc.write_config(path, banks)
    return tm.parse_config(path)


def test_schedule_fdd(tmp_path):
    config = config_from(tmp_path, [(0, settings(car1_cp_mask=0x3FF))])
    sched = tm.schedule(config, 1)
    normal = [s.start for s in sched[0] if s.subframe == 0]
    assert normal[:3] == [0, 2208, 4400] and normal[7] == 15360 and len(normal) == 14
    ext = [s.start for s in sched[1] if s.subframe == 2]
    assert ext == [61440 + 2560 * k for k in range(12)]
    assert all(s.tx and s.gate_len == s.length and not s.last_tx for s in sched[0])


@pytest.mark.parametrize("dwpts,count", [(6592, 3), (19760, 9), (21952, 10), (24144, 11)])
def test_schedule_special_normal(tmp_path, dwpts, count):
    pattern = (1 << 2) | (2 << 4) | (2 << 6)  # D S U U D D ...
    config = config_from(tmp_path, [(0, settings(tdd_pattern=pattern, dwpts_norm=dwpts))])
    slots = [s for s in tm.schedule(config, 1)[0] if s.subframe == 1]
    tx = [s for s in slots if s.tx]
    assert len(tx) == count
    assert all(s.gate_len == s.length for s in tx)
    assert [s.last_tx for s in tx] == [False] * (count - 1) + [True]
    assert not any(s.tx for s in tm.schedule(config, 1)[0] if s.subframe in (2, 3))


def test_schedule_special_extended_and_cut(tmp_path):
    pattern = (1 << 2) | (2 << 4)
    config = config_from(tmp_path, [(0, settings(tdd_pattern=pattern, dwpts_norm=7000,
                                                 car1_cp_mask=0x002))])
    normal = [s for s in tm.schedule(config, 1)[0] if s.subframe == 1 and s.tx]
    assert len(normal) == 4 and normal[3].gate_len == 7000 - 6592 and normal[3].last_tx
    ext = [s for s in tm.schedule(config, 1)[1] if s.subframe == 1 and s.tx]
    assert len(ext) == 3 and ext[2].last_tx and ext[2].gate_len == 2560
    before_up = [s for s in tm.schedule(config, 1)[0] if s.subframe == 0]
    assert not before_up[-1].last_tx


def test_schedule_disabled_carrier(tmp_path):
    config = config_from(tmp_path, [(0, settings(car1_enable=0))])
    assert not any(s.tx for s in tm.schedule(config, 1)[1])


def test_last_symbol_judged_with_own_bank(tmp_path):
    config = config_from(tmp_path, [(0, settings()), (1, {"car1_enable": 0})])
    sched = tm.schedule(config, 2)
    last = [s for s in sched[1] if s.frame == 0][-1]
    assert last.tx and not last.last_tx
    assert not any(s.tx for s in sched[1] if s.frame == 1)
    config = config_from(tmp_path, [(0, settings(car0_enable=0)), (1, {"car0_enable": 1})])
    assert not any(s.tx for s in tm.schedule(config, 2)[0] if s.frame == 0)


# CONFIG PARSER


def test_config_missing_key(tmp_path):
    values = settings()
    del values["car1_nco_freq"]
    path = os.path.join(str(tmp_path), "config.txt")
    sc.write_config(path, [(0, values)])
    with pytest.raises(tm.ConfigError, match="car1_nco_freq"):
        tm.parse_config(path)


def test_config_unknown_key_and_count(tmp_path):
    path = os.path.join(str(tmp_path), "config.txt")
    sc.write_config(path, [(0, settings())])
    with open(path, "a") as handle:
        handle.write("car2_n_rb 6\n")
    with pytest.raises(tm.ConfigError, match="unknown key"):
        tm.parse_config(path)
    sc.write_config(path, [(0, settings())])
    with open(path, "a") as handle:
        handle.write("bank 2\nant_delay 1 2 3\n")
    with pytest.raises(tm.ConfigError, match="takes 4 values"):
        tm.parse_config(path)


def test_config_banks_inherit(tmp_path):
    config = config_from(tmp_path, [(0, settings()), (2, {"car0_n_rb": 6, "ant_delay": [1, 2, 3, 4]})])
    assert config.bank(1).n_rb[0] == 100 and config.bank(2).n_rb[0] == 6
    assert config.bank(5).n_rb[1] == 100 and config.bank(3).ant_delay == [1, 2, 3, 4]


# NCO AND DELAY


def test_nco_phase_continuous(tmp_path):
    config = config_from(tmp_path, [(0, settings(car0_nco_freq=1000)),
                                    (1, {"car0_nco_freq": 0xFFFFFFFF})])
    m = np.array([-5, 0, 1, tm.FRAME_DAC - 1, tm.FRAME_DAC, tm.FRAME_DAC + 1])
    phase = tm.phase_at(config, 0, m)
    start = tm.FRAME_DAC * 1000 % tm.PHASE_MOD
    assert list(phase) == [0, 0, 1000, (tm.FRAME_DAC - 1) * 1000, start, start - 1]


def test_delay_change_gap_and_skip(tmp_path):
    config = config_from(tmp_path, [(0, settings(ant_delay=[0, 8, 2, 63])),
                                    (1, {"ant_delay": [8, 0, 10, 0]})])
    model = tm.Model(config, [], 2, check_complete=False)
    f = tm.FRAME_DAC
    slots = np.arange(f - 2, f + 12)
    grow = model.slot_source(0, slots)
    assert list(grow) == [f - 2, f - 1] + [-1] * 8 + [f, f + 1, f + 2, f + 3]
    shrink = model.slot_source(1, slots)
    assert list(shrink) == [f - 10, f - 9] + list(range(f, f + 12))
    # old frame keeps its delay of 2 up to its last sample, then 8 zeros
    grow_from_two = model.slot_source(2, slots)
    assert list(grow_from_two) == [f - 4, f - 3, f - 2, f - 1] + [-1] * 8 + [f, f + 1]
    shrink_to_zero = model.slot_source(3, np.arange(-3, 2))
    assert list(shrink_to_zero) == [-1, -1, -1, -1, -1]
    assert model.slot_source(3, np.array([63, 64]))[0] == 0


# INTERPOLATION


def test_interpolator_alignment_and_gain(tmp_path):
    config = config_from(tmp_path, [(0, settings())])
    model = tm.Model(config, [], 1, check_complete=False)
    x = np.zeros(400, dtype=np.complex128)
    x[200] = 1.0
    y = model.interpolate(x)
    assert y.size == 1600 and np.argmax(np.abs(y)) == 800
    centre = 4 * model.hb1[model.hb1.size // 2] * model.hb2[model.hb2.size // 2]
    assert y[800] == pytest.approx(centre, abs=1e-12)
    assert centre == pytest.approx(1.0, abs=0.01)
    flat = model.interpolate(np.ones(400, dtype=np.complex128))
    assert np.allclose(flat[600:1000], model.hb1.sum() * model.hb2.sum(), atol=1e-3)


# SYNTHETIC CAPTURES


def expected_snr(refs, noise_rms):
    error = noise_rms ** 2 + 2 * (1 / tm.FULL_SCALE) ** 2 / 12
    live = refs != 0
    return [10 * np.log10(np.mean(np.abs(r[l]) ** 2) / error) for r, l in zip(refs, live)]


def test_snr_of_known_noise(tmp_path, capsys):
    noise = 10 ** (-75 / 20)
    values = settings(car0_win_len=32, car0_win=list(sc.raised_cosine(32)), ant_delay=[0, 3, 9, 63])
    _, refs = sc.build(str(tmp_path), [(0, values)], -256, 40000, seed=3, noise_rms=noise)
    capture = tm.Capture(str(tmp_path))
    rows, failures = check_accuracy.measure(capture)
    assert failures == []
    for row, expect in zip(rows, expected_snr(refs, noise)):
        assert row["snr"] == pytest.approx(expect, abs=0.2)
    code, out = run_check(check_accuracy, tmp_path, capsys)
    assert code == 0 and "RESULT: PASS" in out


def test_accuracy_fails_below_target(tmp_path, capsys):
    noise = 10 ** (-70 / 20)  # signal near -14 dBFS gives about 56 dB
    sc.build(str(tmp_path), [(0, settings())], -256, 20000, seed=4, noise_rms=noise)
    code, out = run_check(check_accuracy, tmp_path, capsys)
    assert code == 1 and "RESULT: FAIL" in out and "below 60.0 dB" in out


def test_accuracy_catches_leak(tmp_path, capsys):
    sc.build(str(tmp_path), [(0, settings())], -256, 8000, seed=5)
    path = os.path.join(str(tmp_path), "dac.txt")
    lines = open(path).read().splitlines()
    fields = lines[10].split()
    fields[3] = "1"  # antenna 1 I, before the first frame start
    lines[10] = " ".join(fields)
    open(path, "w").write("\n".join(lines) + "\n")
    code, out = run_check(check_accuracy, tmp_path, capsys)
    assert code == 1 and "outside every gate" in out


def test_accuracy_catches_symbol_list_errors(tmp_path, capsys):
    sc.build(str(tmp_path), [(0, settings())], -256, 12000, seed=6)
    path = os.path.join(str(tmp_path), "symbols.txt")
    text = open(path).read()
    blocks = text.split("SYM ")[1:]
    fields = blocks[1].split("\n", 1)[0].split()
    fields[5] = str(int(fields[5]) + 16)
    wrong_start = "SYM " + " ".join(fields) + "\n" + blocks[1].split("\n", 1)[1]
    open(path, "w").write("SYM " + blocks[0] + wrong_start + "".join("SYM " + b for b in blocks[2:]))
    code, out = run_check(check_accuracy, tmp_path, capsys)
    assert code == 1 and "no symbol start" in out and "not listed" in out


def test_accuracy_refuses_cfr(tmp_path, capsys):
    sc.build(str(tmp_path), [(0, settings(cfr_bypass=1))], -256, 4000, seed=7)
    code, out = run_check(check_accuracy, tmp_path, capsys)
    assert code == 1 and "CFR is on" in out


def test_missing_key_fails_check(tmp_path, capsys):
    sc.build(str(tmp_path), [(0, settings())], -256, 4000, seed=7)
    path = os.path.join(str(tmp_path), "config.txt")
    lines = [l for l in open(path) if not l.startswith("dwpts_ext")]
    open(path, "w").writelines(lines)
    code, out = run_check(check_accuracy, tmp_path, capsys)
    assert code == 1 and "missing keys: dwpts_ext" in out


def test_zero_regions_tdd(tmp_path):
    pattern = (1 << 0) | (2 << 2)  # S U D D ...
    values = settings(tdd_pattern=pattern, dwpts_norm=6592, ant_delay=[0, 0, 5, 0],
                      car0_win_len=64, car0_win=list(sc.raised_cosine(64)), car1_enable=0)
    end = 4 * 30720 * 2 + 4000
    model, refs = sc.build(str(tmp_path), [(0, values)], -256, end, seed=8)
    zeros = model.zero_regions(2, -256, end)
    dwpts_end = 4 * 6592 + 5
    assert zeros[0] == (-256, 5)
    assert zeros[1] == (dwpts_end, 4 * 2 * 30720 + 5)
    assert len(zeros) == 2
    _, live = model.dac_reference(2, -256, end)
    assert zeros == tm.mask_to_intervals(~live, -256)
    assert np.all(refs[2][dwpts_end + 256:4 * 2 * 30720 + 5 + 256] == 0)
    assert np.all(refs[2][dwpts_end + 256 - 10:dwpts_end + 256] != 0)
    code = check_accuracy.main(["check", str(tmp_path)])
    assert code == 0


def test_zero_symbol_and_ramp_up(tmp_path):
    values = settings(car1_enable=0, car0_win_len=16, car0_win=list(sc.raised_cosine(16)))
    directory = str(tmp_path)
    sc.write_config(os.path.join(directory, "config.txt"), [(0, values)])
    config = tm.parse_config(os.path.join(directory, "config.txt"))
    rng = np.random.default_rng(9)
    entries = sc.make_entries(config, 1, -256, 4 * 6592, rng, zero_streams={(0, 0, 2208)})
    model = tm.Model(config, entries, 1, check_complete=False)
    ref, live = model.dac_reference(0, 0, 9000)
    assert live[4 * 2208:4 * 4400].all()
    zero_span = ref[4 * 2208 + 200:4 * 4400 - 200]
    assert np.all(zero_span == 0)
    body = [e for e in entries if e.ant == 0 and e.symbol == 2][0]
    item = [s for s in model.streams[(0, 0)] if s.start == 4400][0]
    rise = sc.raised_cosine(16)[:16] / tm.U15
    cp = tm.ifft_body(tm.grid_to_bins(body.grid / tm.FULL_SCALE, 100), 0x2AD)[2048 - 144:]
    assert np.allclose(model.wave(item)[:16], rise * cp[:16])


def test_papr_known_signals():
    rng = np.random.default_rng(10)
    constant = np.exp(2j * np.pi * rng.random(200000))
    assert tm.papr_db(constant) == pytest.approx(0.0, abs=1e-9)
    gauss = rng.standard_normal(2000000) + 1j * rng.standard_normal(2000000)
    assert tm.papr_db(gauss) == pytest.approx(10 * np.log10(np.log(1e4)), abs=0.15)
    with pytest.raises(tm.ModelError):
        tm.papr_db(gauss[:50000])


def test_evm_by_hand():
    ref = np.array([1 + 1j, -1 + 1j, 1 - 1j, -1 - 1j])
    assert tm.evm(ref, ref * 1.03) == pytest.approx(0.03)
    assert tm.evm(ref, ref + 0.1 * np.array([1, -1, 1j, -1j])) == pytest.approx(0.1 / np.sqrt(2))


def test_demodulation_repeats_channel(tmp_path):
    values = settings(car1_enable=0, ant_delay=[7, 0, 0, 0])
    model, refs = sc.build(str(tmp_path), [(0, values)], -256, 4 * 8000, seed=11)
    lo, x, have = tm.to_undelayed(model, 0, -256, refs[0])
    symbols = tm.demodulate(model, 0, 0, lo, x, have)
    same_cp = [(item, v) for item, v in symbols if item.slot.symbol in (1, 2)]
    assert len(same_cp) == 2
    ratios = [v / item.entry.grid[item.entry.grid != 0] for item, v in same_cp]
    assert np.allclose(ratios[0], ratios[1], rtol=1e-9, atol=1e-12)
    # 2^-6 from the IFFT shifts, passband ripple of the interpolators only
    assert np.allclose(np.abs(ratios[0]) * 64, 1.0, atol=0.02)


def test_evm_of_known_gain_error(tmp_path):
    values = settings(cfr_bypass=0, car1_cp_mask=0x001, ant_delay=[0, 5, 17, 63])
    sc.build(str(tmp_path), [(0, values)], -256, 110000, seed=12, gain_error=1.02)
    papr_rows, evm_rows, failures = check_cfr.measure(tm.Capture(str(tmp_path)))
    assert len(evm_rows) == 8
    for ant, car, count, figure in evm_rows:
        assert count >= 9 and figure == pytest.approx(0.02, abs=2e-4)
    assert all("PAPR" in f for f in failures) and len(failures) == 4


def test_cfr_check_on_hard_clipping(tmp_path, capsys):
    values = settings(cfr_bypass=0)
    _, refs = sc.build(str(tmp_path), [(0, values)], -256, 110000, seed=13)
    config = tm.parse_config(os.path.join(str(tmp_path), "config.txt"))
    clipped = np.zeros_like(refs)
    for ant in range(tm.N_ANT):
        live = refs[ant] != 0
        limit = np.sqrt(np.mean(np.abs(refs[ant][live]) ** 2)) * 10 ** (8 / 20)
        magnitude = np.maximum(np.abs(refs[ant]), 1e-30)
        clipped[ant] = sc.quantize(refs[ant] * np.minimum(1.0, limit / magnitude))
    sc.write_dac(os.path.join(str(tmp_path), "dac.txt"), config, -256, clipped)
    papr_rows, evm_rows, failures = check_cfr.measure(tm.Capture(str(tmp_path)))
    assert failures == []
    for row in papr_rows:
        assert 7.9 < row[3] <= 8.05 and row[2] > 9.0
    for row in evm_rows:
        assert 0.002 < row[3] < 0.02
    code, out = run_check(check_cfr, tmp_path, capsys)
    assert code == 0 and "RESULT: PASS" in out


def test_cfr_check_refuses_bypass(tmp_path, capsys):
    sc.build(str(tmp_path), [(0, settings())], -256, 4000, seed=14)
    code, out = run_check(check_cfr, tmp_path, capsys)
    assert code == 1 and "bypassed" in out


def spec_taps(name):
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "doc",
                        "interface", "duc.rst")
    text = open(path).read()
    rows = text.split("\n" + name + " ", 1)[1]
    body = []
    for index, line in enumerate(rows.splitlines()):
        if index and not line.startswith(" "):
            break
        body.append(line)
    numbers = " ".join(body).split(None, 1)[1].replace(",", " ").split()
    return [int(v) for v in numbers]


def test_half_band_taps_match_specification():
    assert spec_taps("HB1") == tm.HB1_TAPS
    assert spec_taps("HB2") == tm.HB2_TAPS
    for taps in (tm.HB1_TAPS, tm.HB2_TAPS):
        centre = len(taps) // 2
        assert taps == taps[::-1] and taps[centre] == tm.HB_SCALE // 2
        assert all(t == 0 for i, t in enumerate(taps) if i != centre and (i - centre) % 2 == 0)
        odd = taps[1::2] if centre % 2 == 0 else taps[0::2]
        # both polyphase branches within 0.001 dB of unity, as the filter table gives
        assert abs(2 * sum(odd) / tm.HB_SCALE - 1) < 1.2e-4


def test_no_overlap_after_last_transmitted(tmp_path):
    # frame 0 ends with carrier 0 disabled in its own bank, the commit enables it
    values = settings(car1_enable=0, car0_win_len=8, car0_win=list(sc.raised_cosine(8)),
                      tdd_pattern=(2 << 0))
    config = config_from(tmp_path, [(0, values), (1, {"tdd_pattern": 0})])
    sched = tm.schedule(config, 2)
    last = [s for s in sched[0] if s.frame == 0 and s.tx][-1]
    assert last.subframe == 9 and last.symbol == 13 and last.last_tx
    rng = np.random.default_rng(15)
    entries = sc.make_entries(config, 2, tm.FRAME_DAC - 20000, tm.FRAME_DAC + 20000, rng)
    model = tm.Model(config, entries, 2, check_complete=False)
    first = [s for s in model.streams[(0, 0)] if s.start == tm.FRAME_TS][0]
    body = tm.ifft_body(tm.grid_to_bins(first.entry.grid / tm.FULL_SCALE, 100), 0x2AD)
    rise = sc.raised_cosine(8)[:8] / tm.U15
    assert np.allclose(model.wave(first)[:8], rise * body[2048 - 160:2048 - 152])


def test_reconfiguration_across_frame_boundary(tmp_path, capsys):
    first = settings(car0_n_rb=6, car0_fft_shift=0x350, car0_win_len=32,
                     car0_win=list(sc.raised_cosine(32)), ant_delay=[0, 8, 40, 63])
    later = {"car0_n_rb": 100, "car0_fft_shift": 0x2AD, "car0_win_len": 64,
             "car0_win": list(sc.raised_cosine(64)), "ant_delay": [8, 0, 41, 63],
             "car1_nco_freq": sc.nco_word(15e6), "car1_gain": [0x4000, 0x8000, 0x8000, 0x7000],
             "car1_cp_mask": 1}
    start = tm.FRAME_DAC - 12000
    sc.build(str(tmp_path), [(0, first), (1, later)], start, tm.FRAME_DAC + 24000, seed=16,
             noise_rms=10 ** (-80 / 20))
    code, out = run_check(check_accuracy, tmp_path, capsys)
    assert code == 0, out
    capture = tm.Capture(str(tmp_path))
    model = tm.Model(capture.config, capture.symbols, capture.n_frames)
    assert model.problems == []
    zeros = model.zero_regions(0, start, tm.FRAME_DAC + 100)
    assert zeros == [(tm.FRAME_DAC, tm.FRAME_DAC + 8)]


def test_silent_antenna_must_be_exactly_zero(tmp_path, capsys):
    values = settings(car0_gain=[0x8000, 0x8000, 0, 0x8000], car1_gain=[0x8000, 0x8000, 0, 0x8000])
    sc.build(str(tmp_path), [(0, values)], -256, 6000, seed=17)
    capture = tm.Capture(str(tmp_path))
    rows, failures = check_accuracy.measure(capture)
    assert failures == [] and rows[2]["snr"] == float("inf") and rows[2]["samples"] == 6000
    path = os.path.join(str(tmp_path), "dac.txt")
    lines = open(path).read().splitlines()
    fields = lines[3000].split()
    fields[5] = "1"  # antenna 2 I inside the gate
    lines[3000] = " ".join(fields)
    open(path, "w").write("\n".join(lines) + "\n")
    code, out = run_check(check_accuracy, tmp_path, capsys)
    assert code == 1 and "antenna 2: SNR -inf dB" in out


@pytest.mark.parametrize("fault", ["late_by_one", "iq_swap", "window_off", "nco_sign"])
def test_accuracy_catches_sample_faults(tmp_path, capsys, fault):
    values = settings(car0_win_len=32, car0_win=list(sc.raised_cosine(32)))
    if fault == "window_off":
        values["car0_win_len"] = 0
    if fault == "nco_sign":
        values["car1_nco_freq"] = (-values["car1_nco_freq"]) % tm.PHASE_MOD
    _, refs = sc.build(str(tmp_path), [(0, values)], -256, 12000, seed=18)
    config = tm.parse_config(os.path.join(str(tmp_path), "config.txt"))
    dut = np.array([sc.quantize(r) for r in refs])
    if fault == "late_by_one":
        dut[1, 1:] = dut[1, :-1].copy()
    if fault == "iq_swap":
        dut[3] = dut[3].imag + 1j * dut[3].real
    sc.write_dac(os.path.join(str(tmp_path), "dac.txt"), config, -256, dut)
    if fault in ("window_off", "nco_sign"):
        # the capture was made with the faulty setting, the check reads the true one
        good = settings(car0_win_len=32, car0_win=list(sc.raised_cosine(32)))
        sc.write_config(os.path.join(str(tmp_path), "config.txt"), [(0, good)])
    code, out = run_check(check_accuracy, tmp_path, capsys)
    assert code == 1 and "below 60.0 dB" in out


def test_check_runs_as_script(tmp_path):
    import subprocess
    import sys
    sc.build(str(tmp_path), [(0, settings())], -256, 3000, seed=19)
    script = os.path.join(os.path.dirname(os.path.abspath(__file__)), "check_accuracy.py")
    root = os.path.join(os.path.dirname(script), "..", "..")
    run = subprocess.run([sys.executable, script, str(tmp_path)], cwd=root,
                         capture_output=True, text=True, timeout=60)
    assert run.returncode == 0 and run.stdout.rstrip().endswith("RESULT: PASS")
