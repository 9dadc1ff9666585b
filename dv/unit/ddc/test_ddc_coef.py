"""Decimator coefficients of tba_ddc: the specification's lists, the RTL constants, the design
script and the model checker agree, and the quantized lists meet the receive figures."""
import importlib.util
import pathlib
import re

import numpy as np
import pytest
from scipy import signal

ROOT = pathlib.Path(__file__).resolve().parents[3]
SPEC = ROOT / "doc" / "rx_interface" / "ddc.rst"
RTL = ROOT / "rtl" / "tba_ddc.sv"
SCALE = 2 ** 18
ADC_RATE = 122.88e6
PASSBAND = 9e6
MAX_RIPPLE_DB = 0.05
MIN_ALIAS_DB = 70.0
GRID = 1 << 15


def load(name, path):
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def spec_lists():
    """Tap lists of the specification's filter table, by filter name."""
    lists = {}
    current = None
    for line in SPEC.read_text().splitlines():
        match = re.match(r"^(h[12])\s+(\d+)\s+(.*)$", line)
        if match:
            current = match.group(1)
            lists[current] = {"taps": int(match.group(2)), "text": match.group(3)}
        elif current and re.match(r"^\s{6,}-?\d", line):
            lists[current]["text"] += " " + line.strip()
        else:
            current = None
    result = {}
    for name, entry in lists.items():
        values = [int(v) for v in entry["text"].replace(",", " ").split()]
        assert len(values) == entry["taps"], f"{name}: {len(values)} values for {entry['taps']} taps"
        result[name] = np.array(values, dtype=np.int64)
    return result


def rtl_pairs(name):
    """Odd-phase constants of the RTL, innermost pair first."""
    text = RTL.read_text()
    match = re.search(name + r"_COEF\s*=\s*\{([^}]*)\}", text)
    assert match, f"{name}_COEF not found in the RTL"
    values = [int(v.replace("18'sd", "").replace(" ", "")) for v in match.group(1).split(",")]
    return np.array(values[::-1], dtype=np.int64)  # the concatenation lists the outer pair first


def odd_pairs(taps):
    """Odd-phase taps of a full list, innermost pair first."""
    centre = len(taps) // 2
    return taps[centre + 1::2]


@pytest.fixture(scope="module")
def lists():
    return spec_lists()


def response(taps, freq, fs):
    _, resp = signal.freqz(taps / SCALE, worN=freq, fs=fs)
    return np.abs(resp)


@pytest.mark.parametrize("name", ["h1", "h2"])
def test_half_band_form(lists, name):
    taps = lists[name]
    centre = len(taps) // 2
    assert len(taps) % 2 == 1
    assert np.array_equal(taps, taps[::-1])
    assert taps[centre] == SCALE // 2
    offsets = np.abs(np.arange(len(taps)) - centre)
    assert np.all(taps[(offsets % 2 == 0) & (offsets > 0)] == 0)
    assert taps.sum() == SCALE  # gain exactly 1.0 at DC


@pytest.mark.parametrize("name", ["h1", "h2"])
def test_rtl_matches_spec(lists, name):
    assert np.array_equal(rtl_pairs(name.upper()), odd_pairs(lists[name]))


def test_checker_matches_spec(lists):
    checker = load("check_ddc", ROOT / "dv" / "unit" / "ddc" / "check_ddc.py")
    assert np.array_equal(np.array(checker.H1), lists["h1"])
    assert np.array_equal(np.array(checker.H2), lists["h2"])


def test_design_script_reproduces_spec(lists):
    design = load("design_halfband", ROOT / "scripts" / "design_halfband.py")
    sets = design.ddc_sets()
    for name in ("h1", "h2"):
        assert np.array_equal(sets[name][1], lists[name])


@pytest.mark.parametrize("name, fs, fold", [
    ("h1", ADC_RATE, ADC_RATE / 2 - PASSBAND),
    ("h2", ADC_RATE / 2, ADC_RATE / 4 - PASSBAND),
])
def test_stage_figures(lists, name, fs, fold):
    freq = np.linspace(0.0, fs / 2, GRID)
    gain_db = 20 * np.log10(response(lists[name], freq, fs))
    ripple = np.ptp(gain_db[freq <= PASSBAND])
    alias = -gain_db[freq >= fold].max()
    assert ripple <= MAX_RIPPLE_DB
    assert alias >= MIN_ALIAS_DB


def test_chain_figures(lists):
    """Ripple of the cascade over +-9 MHz and everything that folds into it at 30.72 Msps."""
    band = np.linspace(-PASSBAND, PASSBAND, GRID)

    def cascade(freq):
        return response(lists["h1"], freq, ADC_RATE) * response(lists["h2"], freq, ADC_RATE / 2)

    gain_db = 20 * np.log10(cascade(band))
    assert np.ptp(gain_db) <= MAX_RIPPLE_DB
    for k in (1, 2, 3):
        alias = -20 * np.log10(cascade(band + k * ADC_RATE / 4).max())
        assert alias >= MIN_ALIAS_DB, f"alias from {k} x 30.72 MHz only {alias:.1f} dB down"


def test_spec_figures_are_the_measured_ones(lists):
    """The figure table of the specification quotes the measured ripple and attenuation."""
    text = SPEC.read_text()
    for name, fs, fold in (("h1", ADC_RATE, ADC_RATE / 2 - PASSBAND),
                           ("h2", ADC_RATE / 2, ADC_RATE / 4 - PASSBAND)):
        freq = np.linspace(0.0, fs / 2, 1 << 14)
        gain_db = 20 * np.log10(response(lists[name], freq, fs))
        ripple = np.ptp(gain_db[freq <= PASSBAND])
        alias = -gain_db[freq >= fold].max()
        assert f"{ripple:.5f} dB" in text
        assert f"{alias:.2f} dB" in text


def test_resample_poly_is_centred(lists):
    """Stream sample j of the model is the filtered value at ADC sample 4j."""
    h1 = lists["h1"] / SCALE
    h2 = lists["h2"] / SCALE
    x = np.zeros(400)
    x[200] = 1.0
    v = signal.resample_poly(signal.resample_poly(x, 1, 2, window=h1), 1, 2, window=h2)
    assert np.argmax(np.abs(v)) == 50
    assert np.isclose(v[50], 0.25)  # both centre taps
