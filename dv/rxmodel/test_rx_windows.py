import os

import pytest

import rx_model as rm
from run_lines import cases_without_samples, run_lines

RUN_LISTS = [os.path.join(rm.ROOT, "dv", "rxtop", "tb_rx_top." + suffix)
             for suffix in ("tests", "release")]
SHORT_RUN_CYCLES = 1_500_000
FRAME_LONG_RUNS = ("win_frame_end",)


def window_runs():
    return run_lines(RUN_LISTS, ("win_", "tdd_win"))


@pytest.fixture(scope="module")
def cases():
    return cases_without_samples(window_runs())


def uppts_written(stim, lock):
    """Last UPPTS value written in the section that sets up a lock."""
    section = stim.sections[0 if lock == 0 else -1][1]
    return [d for a, d in section if a == rm.register_map()["RX_REG_UPPTS"]][-1]


def test_runs_are_listed_and_short(cases):
    assert len(cases) == 7
    for name, stim in cases.items():
        if name not in FRAME_LONG_RUNS:
            assert stim.case.run_cycles < SHORT_RUN_CYCLES, name


def test_special_subframes_of_every_uppts_and_cp(cases):
    """Every UPPTS value under both CP types in a special subframe of a lock
    that receives it, and the UpPTS symbols as the only ones of that subframe."""
    seen = set()
    for stim in cases.values():
        case = stim.case
        for index, lock in enumerate(case.locks):
            bank = lock["banks"][0]
            for subframe in range(rm.N_SUBFRAME):
                if rm.sf_type(bank, subframe) != rm.SF_S:
                    continue
                for car in range(rm.N_CAR):
                    ext = int(rm.cp_ext(bank, car, subframe))
                    got = [s["symbol"] for s in case.symbols
                           if (s["lock"], s["frame"], s["subframe"], s["car"])
                           == (index, 0, subframe, car) and s["required"]]
                    count = min(uppts_written(stim, index), 2)
                    n_sym = 12 if ext else 14
                    assert got == list(range(n_sym - count, n_sym))
                    if any(s["lock"] == index and s["frame"] == 0 and s["subframe"] > subframe
                           and s["required"] for s in case.symbols):
                        seen.add((uppts_written(stim, index), car, ext))
    for uppts in (1, 2):
        assert {(uppts, car, ext) for car in range(2) for ext in range(2)} <= seen
    for uppts in (0, 3):
        assert {ext for u, _, ext in seen if u == uppts} == {0, 1}


def test_every_symbol_at_both_fft_adv_limits(cases):
    seen = set()
    for stim in cases.values():
        for s in stim.case.symbols:
            if not s["required"]:
                continue
            bank = rm.bank_of(stim.case.locks[s["lock"]], s["frame"])
            adv = bank["fft_adv"][s["car"]]
            if adv in (0, 127):
                seen.add((adv, s["car"], s["cp_ext"], s["symbol"]))
    for adv in (0, 127):
        for car in range(rm.N_CAR):
            assert {(adv, car, 0, k) for k in range(14)} <= seen
            assert {(adv, car, 1, k) for k in range(12)} <= seen


def test_frame_end_and_start_windows(cases):
    """The last window of a frame ends on its last sample at FFT_ADV 0, and
    the next frame's first windows start FFT_ADV 127 before their CP ends."""
    symbols = [s for s in cases["win_frame_end"].case.symbols if s["required"]]
    last = {s["cp_ext"] for s in symbols
            if s["frame"] == 0 and s["win_start"] + rm.NFFT == rm.FRAME_TS}
    first = {(s["cp_ext"], s["win_start"]) for s in symbols
             if s["frame"] == 1 and s["subframe"] == 0 and s["symbol"] == 0}
    assert last == {0, 1}
    assert first == {(0, 160 - 127), (1, 512 - 127)}
