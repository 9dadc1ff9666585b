import os

import numpy as np

import check_cfr_exact
import synth_capture as sc
import tba_model as tm
from test_model import cfr_switch_capture, run_check


def test_exact_check_passes_the_model_output(tmp_path, capsys):
    cfr_switch_capture(tmp_path, 22)
    code, out = run_check(check_cfr_exact, tmp_path, capsys)
    assert code == 0 and "RESULT: PASS" in out, out


def test_exact_check_catches_an_early_switch(tmp_path, capsys):
    cfr_switch_capture(tmp_path, 22, switch_with_antenna_zero=True)
    code, out = run_check(check_cfr_exact, tmp_path, capsys)
    assert code == 1 and "differ from the model" in out
    assert "antenna 0:" not in out and "antenna 2:" not in out


def test_exact_check_catches_one_sample(tmp_path, capsys):
    cfr_switch_capture(tmp_path, 22)
    config = tm.parse_config(os.path.join(str(tmp_path), "config.txt"))
    capture = tm.Capture(str(tmp_path))
    dut = np.stack([capture.dut(ant) for ant in range(tm.N_ANT)]) * tm.FULL_SCALE
    live = np.nonzero(dut[1] != 0)[0]
    dut[1, live[live.size // 2]] += 40
    sc.write_dac(os.path.join(str(tmp_path), "dac.txt"), config, capture.first_slot, dut)
    code, out = run_check(check_cfr_exact, tmp_path, capsys)
    assert code == 1 and "antenna 1: 1 samples differ from the model" in out, out


def test_exact_check_needs_cfr(tmp_path, capsys):
    directory = str(tmp_path)
    sc.build(directory, [(0, sc.default_settings())], tm.FRAME_DAC - 3000, tm.FRAME_DAC + 3000,
             seed=3)
    code, out = run_check(check_cfr_exact, tmp_path, capsys)
    assert code == 1 and "bypassed" in out
