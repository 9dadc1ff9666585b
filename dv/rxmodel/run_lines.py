"""Run list lines and their cases, built without samples, for the generator self-tests."""

import shlex

import numpy as np
import pytest

import rx_model as rm
import rx_stim as rs


def run_lines(paths, prefixes):
    """Name, seed and setting words of every line of the lists that starts with a prefix."""
    runs = []
    for path in paths:
        with open(path) as handle:
            for line in handle:
                if line.startswith(prefixes):
                    words = shlex.split(line)
                    runs.append((words[0], int(words[1]), words[2:]))
    return runs


def cases_without_samples(runs):
    """The generator's case of each run with zero samples, so that only its settings count."""
    patch = pytest.MonkeyPatch()
    patch.setattr(rs, "build_signal", lambda stim, rng, case, level, modulation:
                  np.zeros((case.adc_lines, rm.N_ANT, 2), dtype=np.int64))
    patch.setattr(rs, "expect_saturation", lambda case, iq, skips: None)
    out = {}
    try:
        for name, seed, words in runs:
            out[name] = rs.generate(None, seed, name, rs.parse_overrides(words))
    finally:
        patch.undo()
    return out
