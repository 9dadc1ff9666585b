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


# PER-SYMBOL AND PER-SAMPLE CHECKS


def test_limits_follow_the_budget():
    import error_budget
    import sample_check
    figures = error_budget.budget()
    assert figures["symbol_error_power"] <= sample_check.SYMBOL_ERROR_POWER
    assert sample_check.SYMBOL_ERROR_POWER < figures["symbol_error_power"] + 0.1
    assert figures["sample_bound"] <= sample_check.SAMPLE_ERROR_BOUND
    assert sample_check.SAMPLE_ERROR_BOUND < figures["sample_bound"] + 0.5
    assert figures["worst_schedule"] == 0x2AD


def single_carrier_capture(tmp_path, end=40000, seed=20):
    values = settings(car1_enable=0, car0_win_len=16, car0_win=list(sc.raised_cosine(16)))
    directory = str(tmp_path)
    model, refs = sc.build(directory, [(0, values)], -256, end, seed=seed)
    config = tm.parse_config(os.path.join(directory, "config.txt"))
    dut = np.array([np.where(r != 0, sc.quantize(r), 0) for r in refs])
    return model, config, dut


def rewrite_dac(tmp_path, config, dut):
    sc.write_dac(os.path.join(str(tmp_path), "dac.txt"), config, -256, dut)


def span_of(model, ant, subframe, symbol):
    for begin, end, item in __import__("sample_check").symbol_spans(model, ant):
        if item.slot.subframe == subframe and item.slot.symbol == symbol:
            return begin + 256, end + 256  # index into dut, which starts at slot -256
    raise AssertionError("no such symbol")


def whole_snr_ok(out):
    return "below 60.0 dB" not in out


def test_clean_capture_passes_per_symbol(tmp_path, capsys):
    model, config, dut = single_carrier_capture(tmp_path)
    capture = tm.Capture(str(tmp_path))
    rows, failures = check_accuracy.measure(capture)
    assert failures == []
    for row in rows:
        worst = row["worst"]
        # only the final rounding: 2 / 12 LSB^2
        assert worst.snr() > worst.floor() + 12
        assert row["max_error"] <= 0.5 * np.sqrt(2) + 1e-9
        assert row["symbols"] == 5
    code, out = run_check(check_accuracy, tmp_path, capsys)
    assert code == 0 and "RESULT: PASS" in out and "floor (dB)" in out


def test_symbol_late_by_one_sample_fails(tmp_path, capsys):
    model, config, dut = single_carrier_capture(tmp_path)
    begin, end = span_of(model, 2, 0, 2)
    assert begin > 4 * 2208  # inside the contiguous run of subframe 0
    dut[2, begin + 4:end + 4] = dut[2, begin:end].copy()
    rewrite_dac(tmp_path, config, dut)
    code, out = run_check(check_accuracy, tmp_path, capsys)
    assert code == 1
    assert "carrier 0 antenna 2 frame 0 subframe 0 symbol 2" in out
    assert "below its floor" in out and "samples with an error above 9.5 LSB" in out
    line = [l for l in out.splitlines() if "subframe 0 symbol 2 " in l and "SNR" in l][0]
    assert float(line.split("SNR ")[1].split()[0]) < 20


def pick_sample(dut, ant, begin, end, other, low=40, high=200):
    """A sample in [begin, end) whose replacement by other(k) changes it by low to high LSB."""
    for k in range(begin + 300, end - 300):
        change = abs(dut[ant, k] - other(k))
        if low < change < high:
            return k
    raise AssertionError("no suitable sample")


def test_duplicated_sample_fails(tmp_path, capsys):
    model, config, dut = single_carrier_capture(tmp_path)
    begin, end = span_of(model, 1, 0, 3)
    k = pick_sample(dut, 1, begin, end, lambda k: dut[1, k - 1])
    dut[1, k] = dut[1, k - 1]
    rewrite_dac(tmp_path, config, dut)
    code, out = run_check(check_accuracy, tmp_path, capsys)
    assert code == 1 and whole_snr_ok(out)
    assert "antenna 1: 1 samples with an error above 9.5 LSB" in out
    assert "carrier 0 antenna 1 frame 0 subframe 0 symbol 3" in out


def test_stale_sample_fails(tmp_path, capsys):
    model, config, dut = single_carrier_capture(tmp_path)
    begin, end = span_of(model, 3, 0, 3)
    previous, _ = span_of(model, 3, 0, 2)
    step = begin - previous
    k = pick_sample(dut, 3, begin, end, lambda k: dut[3, k - step])
    dut[3, k] = dut[3, k - step]
    rewrite_dac(tmp_path, config, dut)
    code, out = run_check(check_accuracy, tmp_path, capsys)
    assert code == 1 and whole_snr_ok(out)
    assert "antenna 3: 1 samples with an error above 9.5 LSB" in out
    assert "carrier 0 antenna 3 frame 0 subframe 0 symbol 3" in out


def switch_model(tmp_path, old_win, new_win):
    """Carrier 0 alone, subframe 9 of frame 0 sent, then a new table and W."""
    old = settings(car1_enable=0, car0_win_len=old_win[0], car0_win=list(old_win[1]),
                   tdd_pattern=(2 << 2))
    config = config_from(tmp_path, [(0, old), (1, {"car0_win_len": new_win[0],
                                                   "car0_win": list(new_win[1])})])
    rng = np.random.default_rng(21)
    entries = sc.make_entries(config, 2, tm.FRAME_DAC - 20000, tm.FRAME_DAC + 20000, rng)
    model = tm.Model(config, entries, 2, check_complete=False)
    first = [s for s in model.streams[(0, 0)] if s.start == tm.FRAME_TS][0]
    last = first.previous
    assert last is not None and last.slot.frame == 0
    body = tm.ifft_body(tm.grid_to_bins(first.entry.grid / tm.FULL_SCALE, 100), 0x2AD)
    suffix = tm.ifft_body(tm.grid_to_bins(last.entry.grid / tm.FULL_SCALE, 100), 0x2AD)
    return model, first, np.concatenate((body[2048 - 160:], body)), suffix


def test_window_table_switch_uses_own_table(tmp_path):
    table = sc.raised_cosine(64)
    model, first, wave, suffix = switch_model(tmp_path, (32, sc.raised_cosine(32)), (64, table))
    rise = table / tm.U15
    fall = rise[::-1]  # c_new[63 - j]
    assert np.allclose(model.wave(first)[:64], rise * wave[:64] + fall * suffix[:64])
    assert np.allclose(model.wave(first)[64:200], wave[64:200])

    # 32 to 64 taps of a raised cosine: the weights sum to 1 at every sample
    assert np.all(np.abs(rise + fall - 1) <= 1 / tm.U15)

    # the old frame's table read with the new W cuts the suffix and overshoots
    fall_old = sc.raised_cosine(32)[::-1] / tm.U15
    assert np.all(fall_old[:32] == 0) and max(rise + fall_old) > 1.5
    assert not np.allclose(model.wave(first)[:64], rise * wave[:64] + fall_old * suffix[:64])


def test_window_table_switch_linear_to_shorter(tmp_path):
    linear = [int(round(32768 * (i + 0.5) / 48)) for i in range(48)] + [0] * 16
    model, first, wave, suffix = switch_model(tmp_path, (64, sc.raised_cosine(64)), (48, linear))
    rise = np.array(linear[:48]) / tm.U15
    assert np.allclose(model.wave(first)[:48], rise * wave[:48] + rise[::-1] * suffix[:48])
    assert np.all(np.abs(rise + rise[::-1] - 1) <= 1 / tm.U15)
    assert np.allclose(model.wave(first)[48:100], wave[48:100])


# STREAM CHECK


def write_pieces(tmp_path, dut, config, piece, overlap, end_marker=True):
    """Cut a synthetic capture into stream pieces as the testbench writes them."""
    run = os.path.join(str(tmp_path), "run")
    stream = os.path.join(run, "stream")
    os.makedirs(stream)
    symbols = open(os.path.join(str(tmp_path), "symbols.txt")).read()
    config_text = open(os.path.join(str(tmp_path), "config.txt")).read()
    first = -256
    total = dut.shape[1]
    lo = 0
    own_lo = 0
    k = 0
    while True:
        hi = min(lo + piece, total)
        own_hi = hi if hi == total else hi - overlap
        prefix = os.path.join(stream, "%05d_" % k)
        open(prefix + "config.txt", "w").write(config_text)
        open(prefix + "symbols.txt", "w").write(symbols)
        sc.write_dac(prefix + "dac.txt", config, first + lo, dut[:, lo:hi])
        cycle = lambda index: config.base + tm.CYC_PER_DAC * (first + index)
        open(prefix + "ready", "w").write("piece %d from %d to %d own %d %d\n"
                                          % (k, cycle(lo), cycle(hi), cycle(own_lo),
                                             cycle(own_hi)))
        k += 1
        if hi == total:
            break
        own_lo = own_hi
        lo = hi - overlap
    if end_marker:
        open(os.path.join(stream, "end"), "w").write("end pieces %d cycles %d\n"
                                                     % (k, 4 * total))
    else:
        open(os.path.join(stream, "simulation_exit"), "w").write("0\n")
    return run, k


def test_stream_check_passes_and_counts_once(tmp_path, capsys):
    import check_stream
    model, config, dut = single_carrier_capture(tmp_path, end=60000)
    run, pieces = write_pieces(tmp_path, dut, config, 25000, 12000)
    assert pieces == 4
    code = check_stream.main([run, "--poll", "0.01"])
    out = capsys.readouterr().out
    assert code == 0 and out.rstrip().endswith("RESULT: PASS"), out
    whole = check_accuracy.measure(tm.Capture(str(tmp_path)))[0]
    lines = [l for l in out.splitlines() if l.startswith("symbols checked: antenna 0 ")]
    assert lines == ["symbols checked: antenna 0 carrier 0 %d carrier 1 0" % whole[0]["symbols"]]
    table = [l.split() for l in out.splitlines() if l[:1].isdigit() and len(l.split()) == 8]
    assert [int(t[1]) for t in table] == [row["samples"] for row in whole]
    assert [int(t[2]) for t in table] == [row["zeros"] for row in whole]
    assert os.listdir(os.path.join(run, "stream")) == ["end"]
    assert "worst symbol" in out and "cycles run %d," % (4 * dut.shape[1]) in out


def test_stream_check_catches_a_stale_sample_in_one_piece(tmp_path, capsys):
    import check_stream
    model, config, dut = single_carrier_capture(tmp_path, end=60000)
    begin, end = span_of(model, 0, 0, 5)
    previous, _ = span_of(model, 0, 0, 4)
    step = begin - previous
    k = pick_sample(dut, 0, begin, end, lambda k: dut[0, k - step])
    dut[0, k] = dut[0, k - step]
    run, _ = write_pieces(tmp_path, dut, config, 25000, 12000)
    code = check_stream.main([run, "--poll", "0.01"])
    out = capsys.readouterr().out
    assert code == 1 and "RESULT: FAIL" in out
    assert "samples with an error above 9.5 LSB" in out
    assert "subframe 0 symbol 5" in out


def test_stream_check_needs_the_end_marker(tmp_path, capsys):
    import check_stream
    model, config, dut = single_carrier_capture(tmp_path, end=30000)
    run, _ = write_pieces(tmp_path, dut, config, 25000, 12000, end_marker=False)
    code = check_stream.main([run, "--poll", "0.01"])
    out = capsys.readouterr().out
    assert code == 1 and "without its end marker" in out


def test_stream_check_waits_for_a_ready_line_being_written(tmp_path, capsys):
    import check_stream
    model, config, dut = single_carrier_capture(tmp_path, end=30000)
    run, pieces = write_pieces(tmp_path, dut, config, 25000, 12000)
    stream = os.path.join(run, "stream")
    ready = os.path.join(stream, "00001_ready")
    line = open(ready).read()
    open(ready, "w").close()
    state = check_stream.StreamState()
    assert check_stream.take_piece(state, stream, 0)
    assert not check_stream.take_piece(state, stream, 1)
    assert state.failures == [] and os.path.exists(ready)
    open(ready, "w").write(line)
    assert check_stream.take_piece(state, stream, 1)
    assert state.failures == [] and state.pieces == pieces


# PEAK CANCELLATION MODEL


def cfr_config(tmp_path, taps, threshold, banks_later=None, delays=(0, 0, 0, 0)):
    pulse = []
    for tap in taps:
        pulse += [int(round(16384 * tap)), 0]
    pulse += [0] * (2 * tm.PULSE_TAPS - len(pulse))
    first = settings(cfr_bypass=0, cfr_thresh=[threshold, 0x7FFF], cfr_pulse_len=len(taps),
                     cfr_pulse=pulse, ant_delay=list(delays))
    return config_from(tmp_path, [(0, first)] + (banks_later or []))


def test_cfr_stage_by_hand(tmp_path):
    import cfr_model as cm
    config = cfr_config(tmp_path, [0.25, 0.5, 1.0, 0.5, 0.25], 6000)
    x = np.zeros(200, dtype=np.complex128)
    x[99:102] = [7000, 8000, 7000]
    frames = np.zeros(200, dtype=np.int64)
    y, result = cm.stage(x, frames, config, 0)
    assert [n for n, _ in result.peaks] == [100]
    assert list(y[97:104].real) == [0, -500, 6000, 6000, 6000, -500, 0]
    # complex peak: the excess leaves along the peak's own direction
    x[:] = 0
    x[100] = 6000 + 8000j
    y, _ = cm.stage(x, frames, config, 0)
    assert abs(y[100]) == pytest.approx(6000, abs=1)
    assert y[101] == pytest.approx(-np.round(0.5 * 4000 * 0.6) - 1j * np.round(0.5 * 4000 * 0.8))


def test_cfr_plateau_and_generators(tmp_path):
    import cfr_model as cm
    config = cfr_config(tmp_path, [1.0], 1000)
    frames = np.zeros(400, dtype=np.int64)
    x = np.zeros(400, dtype=np.complex128)
    x[10:13] = 2000  # plateau: the last sample is the peak
    y, result = cm.stage(x, frames, config, 0)
    assert [n for n, _ in result.peaks] == [12]
    assert list(y[10:13].real) == [2000, 2000, 1000]
    # len 1: a generator rests 1 - 0 + 32 samples, four of them
    x[:] = 0
    x[100:300:6] = 2000
    y, result = cm.stage(x, frames, config, 0)
    taken = [n for n, _ in result.peaks]
    skipped = [n for n, _ in result.skipped]
    assert taken[:4] == [100, 106, 112, 118] and skipped[0] == 124
    assert 136 in taken  # 100 + 33 is free again at 136, the next peak after 133
    assert set(taken) | set(skipped) == set(range(100, 300, 6))


def test_cfr_settings_follow_each_antenna_marker(tmp_path):
    import cfr_model as cm
    later = [(1, {"cfr_pulse_len": 1, "cfr_thresh": [5000, 0x7FFF]})]
    config = cfr_config(tmp_path, [0.5, 1.0, 0.5], 6000, later, delays=(0, 63, 0, 63))
    lo = tm.FRAME_DAC - 100
    frames = cm.marker_frames(config, 1, lo, 300)
    assert frames[100 + 62] == 0 and frames[100 + 63] == 1
    assert cm.marker_frames(config, 0, lo, 300)[100] == 1
    # a peak one sample before antenna 1's marker keeps the old threshold and
    # its whole three-tap pulse, even the tap past the marker
    x = np.zeros(300, dtype=np.complex128)
    x[100 + 62] = 8000
    y, result = cm.stage(x, frames, config, 0)
    assert [n for n, _ in result.peaks] == [162]
    assert list(y[161:164].real) == [-1000, 6000, -1000]


def cfr_switch_capture(tmp_path, seed, switch_with_antenna_zero=False):
    import cfr_model as cm
    pulse_old = [0, 0] * tm.PULSE_TAPS
    pulse_new = [0, 0] * tm.PULSE_TAPS
    for k in range(31):
        pulse_old[2 * k] = int(round(16384 * np.sinc(0.3 * (k - 15)) * np.hanning(33)[k + 1]))
    for k in range(15):
        pulse_new[2 * k] = int(round(16384 * np.sinc(0.2 * (k - 7)) * np.hanning(17)[k + 1]))
    first = settings(cfr_bypass=0, cfr_thresh=[2600, 2900], cfr_pulse_len=31,
                     cfr_pulse=pulse_old, ant_delay=[0, 63, 0, 63])
    later = {"cfr_thresh": [2400, 2800], "cfr_pulse_len": 15, "cfr_pulse": pulse_new}
    start = tm.FRAME_DAC - 6000
    end = tm.FRAME_DAC + 6000
    directory = str(tmp_path)
    model, refs = sc.build(directory, [(0, first), (1, later)], start, end, seed=seed)
    config = tm.parse_config(os.path.join(directory, "config.txt"))
    dut = np.zeros_like(refs)
    for ant in range(tm.N_ANT):
        frames = cm.marker_frames(config, 0 if switch_with_antenna_zero else ant, start,
                                  end - start)
        live = refs[ant] != 0
        out, _ = cm.cancel(cm.quantize_port(refs[ant]), frames, config)
        dut[ant] = np.where(live, out, 0)
    sc.write_dac(os.path.join(directory, "dac.txt"), config, start, dut)


def test_cfr_switch_check(tmp_path, capsys):
    import check_cfr_switch
    cfr_switch_capture(tmp_path / "good", 22)
    code, out = run_check(check_cfr_switch, tmp_path / "good", capsys)
    assert code == 0 and "RESULT: PASS" in out, out
    cfr_switch_capture(tmp_path / "early", 22, switch_with_antenna_zero=True)
    code, out = run_check(check_cfr_switch, tmp_path / "early", capsys)
    assert code == 1 and "antenna 0:" not in out and "antenna 2:" not in out
    assert "antenna 1: " in out or "antenna 3: " in out
    assert "differ from the model" in out


def test_cfr_switch_stages_shown():
    import types
    import check_cfr_switch

    def config(*banks):
        return types.SimpleNamespace(banks=[
            (f, types.SimpleNamespace(cfr_bypass=bypass, cfr_thresh=list(thresh)))
            for f, (bypass, thresh) in enumerate(banks)])

    shown = check_cfr_switch.shown_stages
    # stage 1 above stage 0 sees only its regrowth
    assert shown(config((0, (7000, 7600)), (0, (6600, 7200)))) == [0]
    assert shown(config((1, (7000, 6400)), (1, (6000, 4400)))) == [1]
    assert shown(config((0, (5400, 4800)), (0, (5000, 4200)))) == [0, 1]
    # below stage 0 in one bank only, or bypassed in one bank
    assert shown(config((0, (5400, 4800)), (0, (5000, 5200)))) == [0]
    assert shown(config((0, (5400, 4800)), (2, (5000, 4200)))) == [0]
    assert shown(config((3, (5400, 4800)), (3, (5000, 4200)))) == []
