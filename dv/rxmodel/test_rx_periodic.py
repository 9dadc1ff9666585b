import numpy as np
import pytest

import rx_model as rm
import rx_stim as rs


@pytest.fixture(scope="module")
def periodic():
    keys = {"frames": 3, "n_rb0": 6, "n_rb1": 15, "comp0": 0, "comp1": 1, "cp_mask0": 0,
            "cp_mask1": 0x3FF, "prach_format0": 0, "prach_format1": 0, "prach_mask0": 0x202,
            "prach_mask1": 0x010, "margin": 40000}
    return rs.generate(None, 5, "periodic", keys)


def driven(case, lines):
    """What the testbench drives in every slot up to the run end."""
    period = case.data["adc_period"]
    k = np.arange(rm.driven_lines(case))
    return lines[np.where(k < lines.shape[0], k, lines.shape[0] - period
                          + (k - lines.shape[0]) % period)]


def test_file_holds_frame_zero(periodic):
    case = periodic.case
    assert case.adc_lines == case.lock_line(0) + rm.FRAME_ADC
    assert case.data["adc_period"] == rm.FRAME_ADC
    for word in case.locks[0]["banks"][0]["nco_freq"]:
        assert rm.FRAME_ADC * word % rm.PHASE_MOD == 0
    frames = {s["frame"] for s in case.symbols if s["required"]}
    assert {0, 1, 2} <= frames


def test_later_frames_are_modelled_as_frame_one(periodic):
    case = periodic.case
    lines = periodic.iq[:, :, 0] + 1j * periodic.iq[:, :, 1]
    full = rm.RxModel(case, driven(case, lines))
    short = rm.RxModel(case, rm.driven_adc(case, lines))
    assert short.adc.shape[0] < full.adc.shape[0]
    late = [s for s in case.symbols if s["frame"] == 2 and s["required"]]
    for symbol in (late[0], late[len(late) // 2], late[-1]):
        twin = rm.periodic_item(case, symbol)
        assert twin["frame"] == 1
        assert np.allclose(full.bins(symbol, 1), short.bins(twin, 1), atol=1e-6)
    reps = [r for r in case.data["prach"] if r["frame"] == 2 and r["required"]]
    assert reps
    for rep in reps:
        twin = rm.periodic_item(case, rep)
        assert np.allclose(full.prach_bins(rep, 2), short.prach_bins(twin, 2), atol=1e-6)


def test_frame_zero_is_its_own(periodic):
    case = periodic.case
    first = [s for s in case.symbols if s["frame"] == 0][0]
    assert rm.periodic_item(case, first) is first


def test_every_occasion_carries_frame_zero_preamble(periodic):
    reps = periodic.case.data["prach"]
    for rep in reps:
        first = [r for r in reps if r["frame"] == 0 and r["car"] == rep["car"]
                 and r["subframe"] == rep["subframe"]][0]
        for name in ("root", "cyclic_shift", "delay"):
            assert rep[name] == first[name]


def test_checker_refuses_a_case_that_does_not_repeat(periodic):
    case = rm.Case(dict(periodic.case.data))
    lines = periodic.iq[:, :, 0] + 1j * periodic.iq[:, :, 1]
    bank = dict(case.locks[0]["banks"][0], nco_freq=[0x12345678, 0x40000000])
    case.locks[0] = dict(case.locks[0], banks=[bank])
    with pytest.raises(rm.RxError, match="does not return"):
        rm.driven_adc(case, lines)
    with pytest.raises(rm.RxError, match="withheld"):
        rm.driven_adc(periodic.case, lines, skips=[5])


def test_periodic_case_refuses_a_relock():
    with pytest.raises(rm.RxError, match="relock"):
        rs.generate(None, 1, "periodic", {"frames": 3, "relock": 1})
