"""PRACH decimation filters: the specification's lists, the RTL constants, the design script and
the model checker agree, and the quantized lists meet the PRACH figures."""
import importlib.util
import pathlib
import re

import numpy as np
import pytest

ROOT = pathlib.Path(__file__).resolve().parents[3]
SPEC = ROOT / "doc" / "rx_interface" / "prach.rst"
RTL_TOP = ROOT / "rtl" / "tba_prach.sv"
RTL_FIR = ROOT / "rtl" / "tba_prach_fir.sv"
SCALE = 2 ** 18
MAX_RIPPLE_DB = 0.1
MIN_ALIAS_DB = 60.0
SHORTEST_CP_TS = 448


def load(name, path):
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


@pytest.fixture(scope="module")
def design():
    return load("design_prach_filters", ROOT / "scripts" / "design_prach_filters.py")


def spec_lists():
    """Tap lists of the specification's filter table: the half-band in full, the decimator by six
    as its centre tap and one side."""
    lists = {}
    current = None
    for line in SPEC.read_text().splitlines():
        match = re.match(r"^(hb|h6)\s+(\d+)\s+(.*)$", line)
        if match:
            current = match.group(1)
            lists[current] = {"taps": int(match.group(2)), "text": match.group(3)}
        elif current and re.match(r"^\s{6,}-?\d", line):
            lists[current]["text"] += " " + line.strip()
        else:
            current = None
    result = {}
    for name, entry in lists.items():
        values = np.array([int(v) for v in entry["text"].replace(",", " ").split()], dtype=np.int64)
        if name == "h6":
            values = np.concatenate([values[:0:-1], values])
        assert len(values) == entry["taps"], f"{name}: {len(values)} values for {entry['taps']} taps"
        result[name] = values
    return result


@pytest.fixture(scope="module")
def lists():
    return spec_lists()


def signed_literals(text):
    return [int(v.replace("18'sd", "").replace(" ", "")) for v in text.split(",")]


def rtl_hb_pairs():
    """Odd-phase half-band constants of the RTL, innermost pair first."""
    match = re.search(r"HB_COEF\s*=\s*\{([^}]*)\}", RTL_TOP.read_text())
    assert match, "HB_COEF not found in the RTL"
    return np.array(signed_literals(match.group(1))[::-1], dtype=np.int64)


def rtl_fir_half():
    """Decimator taps of the RTL, centre tap first."""
    match = re.search(r"\] TAP\s*=\s*\{([^}]*)\}", RTL_FIR.read_text())
    assert match, "TAP not found in the RTL"
    return np.array(signed_literals(match.group(1))[::-1], dtype=np.int64)


def test_half_band_form(lists):
    taps = lists["hb"]
    centre = len(taps) // 2
    assert np.array_equal(taps, taps[::-1])
    assert taps[centre] == SCALE // 2
    offsets = np.abs(np.arange(len(taps)) - centre)
    assert np.all(taps[(offsets % 2 == 0) & (offsets > 0)] == 0)
    assert taps.sum() == SCALE  # gain exactly 1.0 at DC


def test_decimator_form(lists):
    taps = lists["h6"]
    assert len(taps) % 6 == 3  # whole blocks of three either side of the centre block
    assert np.array_equal(taps, taps[::-1])
    assert taps.sum() == SCALE  # gain exactly 1.0 at DC
    assert np.abs(taps).max() < 2 ** 17  # 18-bit signed constants


def test_rtl_matches_spec(lists):
    centre = len(lists["hb"]) // 2
    assert np.array_equal(rtl_hb_pairs(), lists["hb"][centre + 1::2])
    assert np.array_equal(rtl_fir_half(), lists["h6"][len(lists["h6"]) // 2:])


def test_checker_matches_spec(lists):
    checker = load("check_prach", ROOT / "dv" / "unit" / "prach" / "check_prach.py")
    assert np.array_equal(np.array(checker.HB), lists["hb"])
    assert np.allclose(checker.full_h6() * SCALE, lists["h6"])


def test_design_script_reproduces_spec(design, lists):
    assert np.array_equal(design.halfband_list(), lists["hb"])
    assert np.array_equal(design.fir_list(), lists["h6"])


def test_figures(design, lists):
    for name, long_form in (("formats 0 to 3", True), ("format 4", False)):
        ripple, alias = design.chain_figures(lists["hb"], lists["h6"], long_form)
        assert ripple <= MAX_RIPPLE_DB, f"{name}: ripple {ripple:.4f} dB"
        assert alias >= MIN_ALIAS_DB, f"{name}: folding attenuation {alias:.2f} dB"


def test_spec_figures_are_the_measured_ones(design):
    """The figure table of the specification quotes the measured ripple and attenuation."""
    text = SPEC.read_text()
    _, _, result, sums = design.figures()
    for key in ("fir", "long", "short"):
        ripple, alias = result[key]
        assert f"{ripple:.4f} dB" in text, key
        assert f"{alias:.1f} dB" in text, key
    for key in ("hb1", "hb2"):
        ripple, alias = result[key]
        assert ripple < 0.001
        assert f"{alias:.1f} dB" in text, key
    assert f"{sums['hb']:.4f}" in text
    assert f"{sums['fir']:.4f}" in text


def test_half_length_within_shortest_cp(lists):
    """No capture sample depends on a stream sample before its occasion's first CP sample."""
    reach_hb = len(lists["hb"]) // 2  # at 30.72 Msps, then again at 15.36 Msps
    reach_h6 = len(lists["h6"]) // 2  # at 7.68 Msps
    long_reach = reach_hb + 2 * reach_hb + 4 * reach_h6
    short_reach = reach_hb + 2 * reach_hb
    assert long_reach == 211 and short_reach == 15
    assert long_reach < SHORTEST_CP_TS and short_reach < SHORTEST_CP_TS
    assert f"{long_reach} Ts" in SPEC.read_text()


def test_model_is_centred(lists):
    """A unit pulse at stream sample 24 p leads to a peak at 1.28 Msps sample p with the checker's
    indexing, and the gain at DC of the chain is exactly one."""
    checker = load("check_prach_model", ROOT / "dv" / "unit" / "prach" / "check_prach.py")
    hb = np.array(checker.HB) / SCALE
    h6 = checker.full_h6()
    x = np.zeros(24 * 200)
    x[24 * 100] = 1.0
    u = np.convolve(x, hb)[len(hb) // 2::2]
    v = np.convolve(u, hb)[len(hb) // 2::2]
    w = np.convolve(v, h6)[len(h6) // 2::6]
    assert np.argmax(np.abs(w)) == 100
    dc = np.convolve(np.convolve(np.convolve(np.ones(24 * 200), hb)[5::2], hb)[5::2], h6)[49::6]
    assert np.isclose(dc[100], 1.0)
