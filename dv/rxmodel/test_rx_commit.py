import os

import pytest

import rx_model as rm
from run_lines import cases_without_samples, run_lines

RELEASE_LIST = os.path.join(rm.ROOT, "dv", "rxtop", "tb_rx_top.release")
OLD_SUBFRAMES = (7, 8, 9)
NEW_SUBFRAMES = (0, 1)
COPY_AHEAD = 16


def commit_runs():
    return run_lines([RELEASE_LIST], ("commit_",))


@pytest.fixture(scope="module")
def cases():
    return cases_without_samples(commit_runs())


def received(bank, car, subframe):
    return (rm.cp_ext(bank, car, subframe), rm.received_layout(bank, car, subframe))


def test_uppts_changes(cases):
    pairs = set()
    for stim in cases.values():
        old, new = stim.case.locks[0]["banks"]
        pairs.add((old["uppts"], new["uppts"]))
    assert {(1, 2), (2, 0)} <= pairs


def test_every_subframe_near_the_commit_differs(cases):
    """A bank taken a frame early or late changes the symbols or the CP type
    of every subframe from 7 of the old frame to 1 of the new one, on both
    carriers, and the pattern has an S subframe on each side."""
    for name, stim in cases.items():
        old, new = stim.case.locks[0]["banks"]
        assert new["frame"] == 1, name
        for car in range(rm.N_CAR):
            assert old["car_en"][car] and new["car_en"][car], name
            for subframe in OLD_SUBFRAMES + NEW_SUBFRAMES:
                assert received(old, car, subframe) != received(new, car, subframe), (name, car, subframe)
        assert rm.SF_S in [rm.sf_type(old, sf) for sf in OLD_SUBFRAMES], name
        assert rm.SF_S in [rm.sf_type(new, sf) for sf in NEW_SUBFRAMES], name


def test_commit_written_well_ahead(cases):
    for name, stim in cases.items():
        lock = stim.case.locks[0]
        at, writes = stim.sections[1]
        regs = rm.register_map()
        assert at == lock["s0"] + OLD_SUBFRAMES[0] * rm.SUBFRAME_TS * rm.CYC_PER_TS, name
        assert at + len(writes) * 100 < lock["s0"] + rm.FRAME_CYC - COPY_AHEAD, name
        assert writes[-1] == (regs["RX_REG_CTRL"], 1), name
        addresses = [a for a, _ in writes]
        for key in ("RX_REG_TDD_PATTERN", "RX_REG_UPPTS"):
            assert regs[key] in addresses, (name, key)
        for car in range(rm.N_CAR):
            assert rm.car_reg(regs, car, "RX_CAR_CP_MASK") in addresses, (name, car)


def test_frames_checked_on_both_sides(cases):
    """Every symbol of frame 0 is required, and in frame 1 every symbol of
    subframe 0 and at least the first two of subframe 1 on each carrier."""
    for name, stim in cases.items():
        symbols = stim.case.symbols
        assert all(s["required"] for s in symbols if s["frame"] == 0), name
        new = stim.case.locks[0]["banks"][1]
        for car in range(rm.N_CAR):
            wanted = [(0, sym) for sym, _, _ in rm.received_layout(new, car, 0)]
            wanted += [(1, sym) for sym, _, _ in rm.received_layout(new, car, 1)][:2]
            assert wanted, (name, car)
            got = {(s["subframe"], s["symbol"]) for s in symbols
                   if s["frame"] == 1 and s["car"] == car and s["required"]}
            assert set(wanted) <= got, (name, car)
