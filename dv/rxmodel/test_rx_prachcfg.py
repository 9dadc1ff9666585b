import pytest

import rx_model as rm
import rx_stim as rs

BASE = {"en0": 1, "en1": 1, "prach_even0": 0, "prach_even1": 0, "margin": 8000, "symbols": 2}


def occasions(stim):
    return sorted((o["car"], o["frame"], o["subframe"]) for o in stim.case.data["prach_occasions"])


def test_ring_of_a_carrier_without_occasions_runs():
    keys = dict(BASE, prach_en0=0, prach_format0=0, prach_mask0=0x3FF, prach_format1=0, prach_mask1=1)
    stim = rs.generate(None, 201, "prach_cfg_off", keys)
    assert [r["run"] for r in stim.case.data["rings"]] == [True] * rm.N_RING
    assert stim.case.data["rings"][2]["block_stride"] >= rm.prach_block_bytes(0)
    assert occasions(stim) == [(1, 0, 0)]


def test_other_names_keep_the_ring_stopped():
    keys = dict(BASE, prach_en0=0, prach_format0=0, prach_mask0=0x3FF, prach_format1=0, prach_mask1=1)
    stim = rs.generate(None, 201, "prach_off", keys)
    assert not stim.case.data["rings"][2]["run"]


@pytest.mark.parametrize("fmt", [5, 6, 7])
def test_formats_above_four_give_no_occasion(fmt):
    keys = dict(BASE, prach_format0=fmt, prach_mask0=0x3FF, prach_format1=0, prach_mask1=1)
    stim = rs.generate(None, 204, "prach_cfg_fmt", keys)
    assert occasions(stim) == [(1, 0, 0)]


def test_format_four_needs_two_uppts_symbols():
    pattern = sum(t << (2 * sf) for sf, t in enumerate((1, 3, 0, 2, 2, 0, 1, 2, 2, 2)))
    assert pattern == 0xA928D
    keys = dict(BASE, tdd_pattern=pattern, uppts=1, prach_format0=4, prach_mask0=0x3FF,
                prach_format1=0, prach_mask1=0x3FF)
    stim = rs.generate(None, 208, "prach_cfg_f4up1", keys)
    assert occasions(stim) == [(1, 0, 1)]
    assert [r["required"] for r in stim.case.data["prach"]] == [True]
    assert stim.case.data["run_cycles"] < 1100000


def test_even_frame_then_odd_frame():
    keys = dict(BASE, sfn_init=1022, n_rb0=6, n_rb1=6, prach_format0=0, prach_mask0=0x3FF,
                prach_even0=1, prach_format1=0, prach_mask1=1, prach_occasions=2)
    stim = rs.generate(None, 211, "prach_cfg_even_odd", keys)
    sfn_of = {o["frame"]: o["sfn"] for o in stim.case.data["prach_occasions"]}
    assert sfn_of == {0: 1022, 1: 1023}
    assert occasions(stim) == sorted([(0, 0, sf) for sf in range(10)] + [(1, 0, 0), (1, 1, 0)])
    assert all(r["required"] for r in stim.case.data["prach"])


def test_loud_capture_without_shifts_is_refused():
    keys = dict(BASE, n_rb0=6, prach_level=20.0, prach_format0=0, prach_mask0=1, prach_shift0=0,
                prach_format1=6, prach_mask1=0x3FF, gain=0x1000)
    with pytest.raises(rm.RxError, match="FFT stages peak"):
        rs.generate(None, 206, "prach_cfg_shift0", keys)


def test_bits_outside_the_fields_go_into_the_prach_writes_only():
    keys = dict(BASE, prach_high_bits=1, prach_format0=7, prach_mask0=0x3FF, prach_format1=1,
                prach_mask1=1)
    plain = dict(keys, prach_high_bits=0)
    regs = rm.register_map()
    high = rs.generate(None, 204, "prach_cfg_fmt7", keys).sections
    low = rs.generate(None, 204, "prach_cfg_fmt7", plain).sections
    ctrl = {rm.car_reg(regs, c, "RX_CAR_PRACH_CTRL") for c in range(rm.N_CAR)}
    shift = {rm.car_reg(regs, c, "RX_CAR_PRACH_SHIFT") for c in range(rm.N_CAR)}
    changed = 0
    for (_, a), (_, b) in zip(high, low):
        for (addr, data), (addr_low, data_low) in zip(a, b):
            assert addr == addr_low
            if addr in ctrl:
                assert data == data_low | rs.PRACH_CTRL_OUTSIDE
                changed += 1
            elif addr in shift:
                assert data == data_low | rs.PRACH_SHIFT_OUTSIDE
                changed += 1
            else:
                assert data == data_low
    assert changed == 4
