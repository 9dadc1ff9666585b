import numpy as np
import pytest

import fft_range as fr
import rx_edges as edges_
import rx_model as rm
import test_rx_model as base

FREQS = {"freq0": 0xC0123457, "freq1": 0x3FEDCBA9}
ZERO_KEYS = {"n_rb0": 100, "n_rb1": 75, "symbols": 4}
TONE_KEYS = dict(FREQS, n_rb0=100, n_rb1=15, fft_shift0=0x357, fft_shift1=0x357, symbols=6)
RAMP_KEYS = dict(FREQS, n_rb0=25, n_rb1=50, gain=0x8000, fft_shift0=0x357, fft_shift1=0x357,
                 cp_mask0=0, cp_mask1=0, symbols=22)
CLIP_KEYS = dict(FREQS, n_rb0=50, n_rb1=25, gain=0x8000, level=-30.0, cp_mask0=0, symbols=14)


def counter_lines(**values):
    return ["CNT %d %x" % (i, values.get(name, 0)) for i, name in enumerate(rm.COUNTERS)]


def line_symbol(case, line):
    tokens = line.split()
    h0 = int(tokens[3], 16)
    tag = (h0 & 0x3FF, (h0 >> 10) & 0xF, (h0 >> 14) & 0xF)
    return next(s for s in case.symbols if s["car"] == int(tokens[0])
                and (s["sfn"], s["subframe"], s["symbol"]) == tag)


def set_status(line, ant, bits):
    tokens = line.split()
    tokens[5] = "%08x" % (int(tokens[5], 16) | bits << (8 * ant))
    return " ".join(tokens)


def block_of(line, ant):
    return bytearray(bytes.fromhex(line.split()[3 + rm.HDR_WORDS + ant]))


def with_block(line, ant, block):
    tokens = line.split()
    tokens[3 + rm.HDR_WORDS + ant] = bytes(block).hex()
    return " ".join(tokens)


def flag_saturated(case, lines, hot):
    """The fake design's saturated bits: every antenna block in hot(symbol, ant)."""
    out = []
    for line in lines:
        symbol = line_symbol(case, line)
        for ant in range(rm.N_ANT):
            if hot(symbol, ant):
                line = set_status(line, ant, 2)
        out.append(line)
    return out


def ramp_saturated(case, symbol, ant):
    return any(mark == edges_.SATURATED
               for _, mark in edges_.planned_rbs(case, symbol, ant).values())


def ramp_saturated_rbs(case, symbol):
    return sum(mark == edges_.SATURATED for ant in range(rm.N_ANT)
               for _, mark in edges_.planned_rbs(case, symbol, ant).values())


@pytest.fixture(scope="module")
def zero(tmp_path_factory):
    path = tmp_path_factory.mktemp("comp_zero")
    stim = base.make(path, "comp_zero", seed=81, **ZERO_KEYS)
    return path, stim, base.dump_lines(stim)


@pytest.fixture(scope="module")
def tone(tmp_path_factory):
    path = tmp_path_factory.mktemp("comp_tone")
    stim = base.make(path, "comp_tone_s7", seed=85, **TONE_KEYS)
    return path, stim, base.dump_lines(stim)


@pytest.fixture(scope="module")
def ramp(tmp_path_factory):
    path = tmp_path_factory.mktemp("comp_ramp")
    stim = base.make(path, "comp_ramp", seed=83, **RAMP_KEYS)
    case = stim.case
    lines = flag_saturated(case, base.dump_lines(stim), lambda s, a: ramp_saturated(case, s, a))
    count = sum(ramp_saturated_rbs(case, line_symbol(case, line)) for line in lines)
    return path, stim, lines, count


@pytest.fixture(scope="module")
def clip(tmp_path_factory):
    path = tmp_path_factory.mktemp("comp_clip")
    stim = base.make(path, "comp_clip", seed=84, **CLIP_KEYS)
    case = stim.case
    hot = [list(j) for j in case.data["edges"]["hot_jobs"]]
    lines = flag_saturated(case, base.dump_lines(stim), lambda s, a: fr.job_key(s, a) in hot)
    return path, stim, lines


def run(path, lines, capsys, **counters):
    base.write_dump(path, lines + counter_lines(**counters))
    return base.run_check(path, capsys)


# STIMULUS


def test_zero_run_drives_zeros(zero):
    _, stim, _ = zero
    assert not stim.iq.any()


def test_tone_plan_sits_in_one_rb_per_stream(tone):
    _, stim, _ = tone
    case = stim.case
    model = rm.RxModel(case, base.adc_of(stim))
    exponents = set()
    for symbol in case.symbols:
        for ant in range(rm.N_ANT):
            values = rm.quantize(model.bins(symbol, ant))
            planned = edges_.planned_rbs(case, symbol, ant)
            assert len(planned) == 1
            for rb_index in range(symbol["n_rb"]):
                e, _ = rm.compress_rb(values[24 * rb_index:24 * rb_index + 24])
                assert e == planned.get(rb_index, (0, edges_.PLAIN))[0]
            exponents |= {e for e, _ in planned.values()}
    assert exponents == set(range(8))


def test_ramp_walks_every_exponent_on_every_stream(ramp):
    _, stim, _, count = ramp
    case = stim.case
    for car in range(rm.N_CAR):
        for ant in range(rm.N_ANT):
            seen = set()
            for symbol in edges_.carrier_symbols(case, car):
                seen |= set(edges_.planned_rbs(case, symbol, ant).values())
            assert {e for e, _ in seen} == set(range(8))
            assert (7, edges_.SATURATED) in seen and (7, edges_.NEGATIVE_FULL) in seen
    assert count > 0


def test_clip_saturates_one_antenna_only(clip):
    _, stim, _ = clip
    case = stim.case
    edges = case.data["edges"]
    low, high = edges["ddc_saturations"]
    assert 0 < low <= high
    assert {job[5] for job in edges["hot_jobs"]} == {edges["hot_ant"]}
    others = [a for a in range(rm.N_ANT) if a != edges["hot_ant"]]
    assert np.abs(stim.iq[:, others]).max() < 32767
    assert (np.abs(stim.iq[:, edges["hot_ant"]]) >= 32767).any()
    hot = stim.iq[:, edges["hot_ant"]]
    assert ((hot[:, 0] == -32768) & (hot[:, 1] == -32768)).any()
    for name in ("sat_ddc", "sat_fft", "sat_pack"):
        assert name not in case.expect_counters


# CHECKER: THE MODEL PASSES, EACH PLANTED FAULT FAILS


def test_zero_passes(zero, capsys):
    path, _, lines = zero
    code, out = run(path, lines, capsys)
    assert code == 0, out


def test_zero_fails_a_small_mantissa(zero, capsys):
    path, _, lines = zero
    planted = list(lines)
    block = block_of(planted[1], 2)
    block[28 * 7 + 1] = 0x01  # RB 7, mantissa 0 = 1 at e = 0, inside the accuracy bound
    planted[1] = with_block(planted[1], 2, block)
    code, out = run(path, planted, capsys)
    assert code == 1 and "with zero input (RB 7)" in out, out


def test_zero_fails_a_status_and_a_counter(zero, capsys):
    path, _, lines = zero
    code, out = run(path, lines, capsys, sat_ddc=1)
    assert code == 1 and "counter sat_ddc: 1" in out
    code, out = run(path, lines, capsys, sat_pack=1)
    assert code == 1 and "counter sat_pack" in out


def test_tone_passes(tone, capsys):
    path, _, lines = tone
    code, out = run(path, lines, capsys)
    assert code == 0, out


def recode(block, rb_index, e):
    """The RB re-coded at exponent e from its own decoded values."""
    old_e, m = rm.unpack_rb_comp(bytes(block[28 * rb_index:28 * rb_index + 28]))
    values = rm.decompress_rb(old_e, m)
    m = values if e == 0 else (values + (1 << (e - 1))) >> e
    block[28 * rb_index:28 * rb_index + 28] = rm.pack_rb_comp(e, np.clip(m, -256, 255))
    return block


def test_tone_fails_an_exponent_one_up(tone, capsys):
    path, stim, lines = tone
    symbol = line_symbol(stim.case, lines[0])
    (rb_index, (e, _)), = edges_.planned_rbs(stim.case, symbol, 1).items()
    planted = list(lines)
    planted[0] = with_block(planted[0], 1, recode(block_of(planted[0], 1), rb_index, e + 1))
    code, out = run(path, planted, capsys)
    want = "RB %d: exponent %d, the planned tone gives %d" % (rb_index, e + 1, e)
    assert code == 1 and want in out, out


def test_tone_fails_an_empty_rb_at_exponent_one(tone, capsys):
    path, stim, lines = tone
    symbol = line_symbol(stim.case, lines[0])
    planned = edges_.planned_rbs(stim.case, symbol, 0)
    empty = next(r for r in range(symbol["n_rb"]) if r not in planned)
    planted = list(lines)
    planted[0] = with_block(planted[0], 0, recode(block_of(planted[0], 0), empty, 1))
    code, out = run(path, planted, capsys)
    assert code == 1 and "RB %d: exponent 1, the planned empty RB gives 0" % empty in out, out


def test_ramp_passes(ramp, capsys):
    path, _, lines, count = ramp
    code, out = run(path, lines, capsys, sat_pack=count)
    assert code == 0, out


def test_ramp_fails_a_saturated_mantissa_of_254(ramp, capsys):
    path, stim, lines, count = ramp
    case = stim.case
    planted = list(lines)
    for k, line in enumerate(lines):
        symbol = line_symbol(case, line)
        for ant in range(rm.N_ANT):
            for rb_index, (e, mark) in edges_.planned_rbs(case, symbol, ant).items():
                if mark == edges_.SATURATED:
                    block = block_of(line, ant)
                    e_got, m = rm.unpack_rb_comp(bytes(block[28 * rb_index:28 * rb_index + 28]))
                    m = np.where(m == 255, 254, m)
                    block[28 * rb_index:28 * rb_index + 28] = rm.pack_rb_comp(e_got, m)
                    planted[k] = with_block(line, ant, block)
                    code, out = run(path, planted, capsys, sat_pack=count)
                    assert code == 1 and "saturated RB with largest mantissa 254" in out, out
                    return
    pytest.fail("no saturated RB in the ramp")


def test_ramp_fails_a_negative_full_mantissa_of_minus_255(ramp, capsys):
    path, stim, lines, count = ramp
    case = stim.case
    planted = list(lines)
    for k, line in enumerate(lines):
        symbol = line_symbol(case, line)
        for ant in range(rm.N_ANT):
            for rb_index, (e, mark) in edges_.planned_rbs(case, symbol, ant).items():
                if mark == edges_.NEGATIVE_FULL:
                    block = block_of(line, ant)
                    e_got, m = rm.unpack_rb_comp(bytes(block[28 * rb_index:28 * rb_index + 28]))
                    coded = rm.pack_rb_comp(e_got, np.maximum(m, -255))
                    block[28 * rb_index:28 * rb_index + 28] = coded
                    planted[k] = with_block(line, ant, block)
                    code, out = run(path, planted, capsys, sat_pack=count)
                    assert code == 1 and "smallest mantissa -255" in out, out
                    return
    pytest.fail("no RB near -32,768 in the ramp")


def test_ramp_fails_the_packer_and_fft_counters(ramp, capsys):
    path, _, lines, count = ramp
    for value in (count - 1, count + 10, 0):
        code, out = run(path, lines, capsys, sat_pack=value)
        assert code == 1 and "counter sat_pack" in out
    code, out = run(path, lines, capsys, sat_pack=count, sat_fft=1)
    assert code == 1 and "counter sat_fft" in out


def test_ramp_fails_a_missing_exponent(ramp, capsys):
    path, stim, lines, count = ramp
    case = stim.case
    kept = [line for line in lines
            if all(e != 4 for ant in range(rm.N_ANT)
                   for e, _ in edges_.planned_rbs(case, line_symbol(case, line), ant).values())]
    assert len(kept) < len(lines)
    code, out = run(path, kept, capsys, sat_pack=count)
    assert code == 1 and "exponents [4] never seen" in out


def test_clip_passes(clip, capsys):
    path, stim, lines = clip
    low, _ = stim.case.data["edges"]["ddc_saturations"]
    code, out = run(path, lines, capsys, sat_ddc=low, sat_fft=300, sat_pack=5)
    assert code == 0, out


def test_clip_fails_the_ddc_counter(clip, capsys):
    path, stim, lines = clip
    low, high = stim.case.data["edges"]["ddc_saturations"]
    for value in (low - 1, high + 1, 2 * low):
        code, out = run(path, lines, capsys, sat_ddc=value, sat_fft=300)
        assert code == 1 and "counter sat_ddc" in out


def test_clip_fails_the_fft_counter_and_a_clear_hot_job(clip, capsys):
    path, stim, lines = clip
    low, _ = stim.case.data["edges"]["ddc_saturations"]
    code, out = run(path, lines, capsys, sat_ddc=low, sat_fft=0)
    assert code == 1 and "counter sat_fft" in out
    code, out = run(path, base.dump_lines(stim), capsys, sat_ddc=low, sat_fft=300)
    assert code == 1 and "saturated bit clear on a hot job" in out


@pytest.fixture(scope="module")
def clip_adc(tmp_path_factory):
    path = tmp_path_factory.mktemp("comp_clip_adc")
    stim = base.make(path, "comp_clip_adc", seed=86, hot_mhz=0.7, **CLIP_KEYS)
    return path, stim, base.dump_lines(stim)


def test_clip_adc_plans_no_saturation_after_the_adc(clip_adc):
    _, stim, _ = clip_adc
    edges = stim.case.data["edges"]
    assert edges["hot_jobs"] == [] and edges["ddc_saturations"] == [0, 0]
    assert (np.abs(stim.iq[:, edges["hot_ant"]]) >= 32767).any()


def test_clip_adc_passes_and_fails_a_count_or_a_status(clip_adc, capsys):
    path, stim, lines = clip_adc
    code, out = run(path, lines, capsys)
    assert code == 0, out
    for name in ("sat_ddc", "sat_fft", "sat_pack"):
        code, out = run(path, lines, capsys, **{name: 1})
        assert code == 1 and "counter %s: 1" % name in out, out
    planted = list(lines)
    planted[2] = set_status(planted[2], stim.case.data["edges"]["hot_ant"], 2)
    code, out = run(path, planted, capsys)
    assert code == 1 and "saturated bit set" in out, out
