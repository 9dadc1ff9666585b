"""Stimulus of a receive block test, written before the simulation.

    python3 dv/rxmodel/rx_stim.py RUNDIR SEED TESTNAME [key=value ...]

The seed and the test name choose every setting, and key=value words fix
single settings (KEYS below). Other keys are the testbench's and are listed
as ignored. The test name selects a kind by the words it
contains: full (both carriers at 100 RBs, uncompressed), comp (both
compressed), ext (extended CP everywhere), tdd (subframe 0 special, subframe
1 uplink or downlink), cadence (withheld and extra valids) and relock (a
second lock with new settings). The run folder receives case.json, regs.txt,
adc.hex and cadence.txt, laid out as dv/rxmodel/FORMATS.md describes.

regs.txt holds one AXI4-Lite write per line, `ADDR DATA` in hex. The lines
before the first `@cycle N` line are written after reset and before the
first pulse and end with the commit request. `@cycle N` (decimal, cycles
from the end of reset) starts a section whose writes begin in cycle N, in
order. The relock test has one: relock, new settings, commit request.

cadence.txt lists `skip K` (the valid of adc.hex line K is withheld) and
`extra K D` (an extra valid D = 1 to 3 cycles after the slot of line K,
carrying line K's data inverted).

The uplink signal is plain random QAM (QPSK, 16QAM or 64QAM per symbol and
stream) on every subcarrier of every symbol, not DFT-spread, so the bins
carry the constellation points directly. Subcarrier i sits at
(i - 6N + 0.5) x 15 kHz, the CP continues the symbol's own waveform, both
carriers have the same power per subcarrier and every antenna carries its
own data. The 30.72 Msps signal is interpolated by a 193-tap Kaiser-window
filter, moved to the carrier's NCO frequency with the block's own phase
rule, summed over the carriers, scaled to the level (complex rms in dB
below 32,768) and rounded to 16 bits. Every symbol of the frame structure
carries a signal, also where the block receives nothing.

Test names with `prach` add PRACH: `prach` draws the formats, `prach0` to
`prach4` fix one, `prach_x2` runs a format 1 or 3 occasion in subframe 9
across a commit that changes the PRACH frequency, format and shift, and
`prach_load` puts format 0 in every subframe of both full carriers. Each
taken occasion carries a Zadoff-Chu preamble (TS 36.211 5.7) of a random
root and cyclic shift on every antenna of its carrier, delayed by a whole
number of Ts inside the cyclic-shift window and turned by a random phase
per antenna, a few dB below the data power of six RBs. PRACH draws use a
generator of their own, so the other test names keep their cases.

frames=F makes a frame-periodic case of F frames: one frame of samples that
the testbench repeats, with the settings drawn as for the test name.
"""

import os
import re
import sys
import zlib

import numpy as np
from scipy.signal import firwin, resample_poly

import fft_range as fr
import rx_edges
import rx_model as rm
import synth_capture as sc  # dv/model, on the path through rx_model

KEYS = {
    "n_rb0": int, "n_rb1": int, "en0": int, "en1": int, "comp0": int, "comp1": int,
    "cp_mask0": int, "cp_mask1": int, "fft_adv0": int, "fft_adv1": int,
    "fft_shift0": int, "fft_shift1": int, "freq0": int, "freq1": int, "gain": int,
    "tdd_pattern": int, "uppts": int, "advance": int, "adc_phase": int, "pulse": int,
    "sfn_init": int, "symbols": int, "skips": int, "extras": int, "relock": int,
    "relock_gap": int, "margin": int, "level": float, "modulation": str,
    "reset": int, "reset_len": int, "commit": int, "slots0": int, "slots1": int,
    "slot_stride0": int, "slot_stride1": int, "block_stride0": int, "block_stride1": int,
}
PRACH_CAR_KEYS = ("prach_en", "prach_format", "prach_mask", "prach_even", "prach_nco",
                  "prach_shift", "prach_prb")
KEYS.update({"%s%d" % (key, car): int for key in PRACH_CAR_KEYS for car in range(2)})
KEYS.update({"prach_level": float, "prach_occasions": int, "prach_margin": int,
             "slots2": int, "slots3": int,
             "slot_stride2": int, "slot_stride3": int, "block_stride2": int,
             "block_stride3": int})
SECOND_LOCK_KEYS = ("n_rb0", "n_rb1", "comp0", "comp1", "en0", "en1", "cp_mask0", "cp_mask1",
                    "fft_adv0", "fft_adv1", "tdd_pattern", "uppts")
KEYS.update({key + "_2": int for key in SECOND_LOCK_KEYS})
KEYS.update({"%s%d_2" % (key, car): int for key in PRACH_CAR_KEYS for car in range(2)})
KEYS["relock_after_prach"] = int
KEYS["frames"] = int
KEYS.update(rx_edges.KEYS)
IGNORED_KEYS = ("test",)

CHANNEL_MHZ = {6: 1.4, 15: 3.0, 25: 5.0, 50: 10.0, 75: 15.0, 100: 20.0}
EDGE_MHZ = 60.0
ADC_RATE = 122.88e6
LEVEL_DBFS = -10.0
FULL_SCALE_LSB = 32768.0
BIN_RMS_TARGET = 0.45 * 8192  # s2.13 LSB
STREAM_RMS_MAX = 0.3 * 8192  # per stream after gain, LSB
SHIFT_ORDER = (9, 8, 6, 4, 1, 0, 2, 3, 5, 7, 10)  # the first S stages are shifted
LATENCY_MARGIN = 60000
RELOCK_GAP = 40000
ADC_START = 16  # first driven slot, cycles after reset
PULSE_FIRST = 4000  # every setting written by then
UP_TAPS = 193
UP_BETA = 12.0
MODULATIONS = ("qpsk", "16qam", "64qam")
SAT_NEAR_DDC = 32000.0
SAT_NEAR_FFT = 32000.0
SAT_NEAR_PACK = 32000.0 - 64
SAT_NEAR_PRACH = 32000.0

# PRACH
NCS_LONG = (13, 15, 18, 22, 26, 32, 38, 46, 59, 76, 93, 119, 167, 279, 419)  # 36.211 table 5.7.2-2
NCS_SHORT = (2, 4, 6, 8, 10, 12, 15)  # 36.211 table 5.7.2-3
PRACH_SHIFT_ORDER = (10, 9, 7, 6, 3, 8, 5, 4, 2, 1, 0)  # five shifts give 0x6C8
PRACH_SHIFT_OTHER = (10, 9, 8, 6, 3, 7, 5, 4, 2, 1, 0)  # five shifts give 0x748
PRACH_BIN_RMS_TARGET = 0.22 * 8192
PRACH_LEVEL_DB = (-4.0, -1.0)  # preamble power against the data power of six RBs
PRACH_SUBCARRIERS = 72  # six RBs
TDD_WITH_UPPTS = (0, 1, 2, 2, 2, 0, 1, 2, 2, 2)  # TDD configuration 0
X2_SECTION_AT = 0.5  # of frame 0, the commit request of the X2 case
COMMIT_AT = 0.9  # of frame 0, the commit request of `commit`, the start of subframe 9
SKIP_GUARD = 2000  # cycles before a lock's end within which a skip may miss the counter
PRACH_LATENCY_MARGIN = 120000  # PRACH jobs wait behind every symbol job


class Stimulus:
    """Everything the generator chose and sent, kept for the self-tests."""

    def __init__(self):
        self.case = None
        self.iq = None
        self.skips = []
        self.extras = []
        self.grids = {}  # (lock, car, frame, subframe, symbol, ant) -> unit-power QAM points
        self.alpha = {}  # lock -> amplitude of one subcarrier in LSB
        self.sections = []
        self.preambles = {}  # (lock, car, frame, subframe) -> sent preamble parameters


def parse_overrides(words, ignored=None):
    """key=value words as typed settings. Keys the generator does not know,
    and bare words such as `+drop_pulse`, belong to the testbench and go into
    `ignored`."""
    out = {}
    for word in words:
        key, sep, value = word.lstrip("+").partition("=")
        if key in IGNORED_KEYS:
            continue
        if key in KEYS and not sep:
            raise rm.RxError("%r needs a value" % word)
        if key not in KEYS:
            if ignored is not None:
                ignored.append(key)
            continue
        try:
            out[key] = KEYS[key](value) if KEYS[key] is not int else int(value, 0)
        except ValueError:
            raise rm.RxError("bad value in %r" % word) from None
    return out


def name_flags(test):
    return {flag for flag in ("full", "comp", "ext", "tdd", "cadence", "relock") if flag in test}


# SETTINGS


def shift_mask(count):
    """FFT_SHIFT with `count` set bits: 0x352 for five as recommended for
    symbols, stages added from the front or removed from it for other counts."""
    return sum(1 << stage for stage in SHIFT_ORDER[:count])


def draw_offsets(rng, n_rb, fixed):
    """NCO words of both carriers: inside the band, channels not overlapping."""
    width = [CHANNEL_MHZ[n] for n in n_rb]
    for _ in range(1000):
        mhz = [rng.uniform(-(EDGE_MHZ - w / 2), EDGE_MHZ - w / 2) for w in width]
        if abs(mhz[0] - mhz[1]) >= (width[0] + width[1]) / 2:
            break
    words = [int(round(f * 1e6 / ADC_RATE * rm.PHASE_MOD)) % rm.PHASE_MOD for f in mhz]
    words = [words[0] ^ int(rng.integers(0, 16)), words[1] ^ int(rng.integers(0, 16))]
    for car in range(rm.N_CAR):
        if fixed[car] is not None:
            words[car] = fixed[car] % rm.PHASE_MOD
    return words


def draw_bank(rng, flags, keys, level_lsb):
    bank = {"frame": 0}
    if "full" in flags:
        n_rb = [100, 100]
    else:
        n_rb = [int(rng.choice(rm.RB_COUNTS)) for _ in range(rm.N_CAR)]
    car_en = [1, 1]
    if not flags & {"full", "comp", "tdd"} and rng.random() < 0.1:
        car_en[int(rng.integers(0, 2))] = 0
    if "comp" in flags:
        comp = [1, 1]
    elif "full" in flags:
        comp = [0, 0]
    else:
        comp = [int(rng.integers(0, 2)) for _ in range(rm.N_CAR)]
    if "ext" in flags:
        cp_mask = [0x3FF, 0x3FF]
    else:
        cp_mask = [int(rng.integers(0, 1 << 10)) for _ in range(rm.N_CAR)]
    fft_adv = [int(rng.integers(0, 128)) for _ in range(rm.N_CAR)]
    for car in range(rm.N_CAR):
        for name, values in (("n_rb", n_rb), ("en", car_en), ("comp", comp),
                             ("cp_mask", cp_mask), ("fft_adv", fft_adv)):
            key = "%s%d" % (name, car)
            if key in keys:
                values[car] = keys[key]
    if any(n not in rm.RB_COUNTS for n in n_rb):
        raise rm.RxError("RB counts must be one of %s" % (rm.RB_COUNTS,))
    if "tdd" in flags:
        types = [int(rng.integers(0, 3)) for _ in range(rm.N_SUBFRAME)]
        uppts = int(rng.integers(0, 3))
        types[0] = rm.SF_S
        types[1] = rm.SF_U if uppts == 0 else int(rng.choice([rm.SF_U, rm.SF_D]))
        pattern = sum(t << (2 * sf) for sf, t in enumerate(types))
    else:
        pattern = rm.FDD_PATTERN
        uppts = int(rng.integers(0, 3))
    pattern = keys.get("tdd_pattern", pattern)
    uppts = keys.get("uppts", uppts)
    bank.update({
        "tdd_pattern": pattern, "uppts": uppts, "car_en": car_en, "n_rb": n_rb,
        "comp": comp, "cp_mask": cp_mask, "fft_adv": fft_adv,
        "nco_freq": draw_offsets(rng, n_rb, [keys.get("freq0"), keys.get("freq1")]),
    })

    # GAINS AND FFT SHIFTS
    alpha = level_lsb / np.sqrt(12.0 * sum(n_rb))
    gain = []
    fft_shift = []
    for car in range(rm.N_CAR):
        stream_rms = alpha * np.sqrt(12.0 * n_rb[car])
        top = min(1.99, STREAM_RMS_MAX / stream_rms)
        row = [int(round(rng.uniform(0.6, 1.0) * top * rm.tm.U15)) for _ in range(rm.N_ANT)]
        if top >= 1.0 and rng.random() < 0.3:
            row[int(rng.integers(0, rm.N_ANT))] = 0x8000
        if "gain" in keys:
            row = [keys["gain"]] * rm.N_ANT
        gain.append(row)
        mean_gain = np.mean(row) / rm.tm.U15
        count = int(np.clip(np.round(np.log2(rm.NFFT * alpha * mean_gain / BIN_RMS_TARGET)),
                            0, 11))
        fft_shift.append(keys.get("fft_shift%d" % car, shift_mask(count)))
    bank["gain"] = gain
    bank["fft_shift"] = fft_shift
    return bank, alpha


def check_bank(bank):
    for car in range(rm.N_CAR):
        if bank["n_rb"][car] not in rm.RB_COUNTS:
            raise rm.RxError("n_rb %d" % bank["n_rb"][car])
        if not 0 <= bank["fft_adv"][car] <= 127:
            raise rm.RxError("fft_adv %d outside 0..127" % bank["fft_adv"][car])
        if not 0 <= bank["fft_shift"][car] < 1 << 11:
            raise rm.RxError("fft_shift wider than 11 bits")
        if any(not 0 <= g < 1 << 16 for g in bank["gain"][car]):
            raise rm.RxError("gain outside u1.15")
    if not 0 <= bank["uppts"] <= 2:
        raise rm.RxError("uppts %d outside 0..2" % bank["uppts"])


def draw_rings(rng, banks, keys, prach_rng=None):
    rings = []
    for ring in range(rm.N_RING):
        if ring >= rm.N_CAR:
            car = ring - rm.N_CAR
            formats = [b["prach_format"][car] for b in banks
                       if "prach_en" in b and b["prach_en"][car]
                       and b["prach_format"][car] in rm.PRACH_FORMATS]
            if not formats or prach_rng is None:
                rings.append({"base": 0, "slots": 0, "slot_stride": 0, "block_stride": 0,
                              "run": False})
                continue
            largest = max(rm.prach_block_bytes(f) for f in formats)
            rng_ring = prach_rng
        else:
            largest = max(rm.block_bytes(b["n_rb"][ring], b["comp"][ring]) for b in banks)
            rng_ring = rng
        block = -(-largest // 64) * 64 + 64 * int(rng_ring.integers(0, 3))
        block = keys.get("block_stride%d" % ring, block)
        slot = rm.HDR_BYTES + 4 * block + 64 * int(rng_ring.integers(0, 2))
        slot = keys.get("slot_stride%d" % ring, slot)
        base = (1 + ring) << 32 | 64 * int(rng_ring.integers(0, 4096))
        slots = keys.get("slots%d" % ring, 64)
        if block % 64 or slot % 64 or not 2 <= slots <= 1024:
            raise rm.RxError("ring %d: strides must be multiples of 64, slots 2 to 1024" % ring)
        rings.append({"base": base, "slots": slots, "slot_stride": slot, "block_stride": block,
                      "run": True})
    return rings


# PRACH SETTINGS


def prach_kind(test, keys):
    """(kind, fixed format) of a test name: kind None, random, x2 or load."""
    if "prach_x2" in test:
        return "x2", None
    if "prach_load" in test:
        return "load", 0
    fixed = re.search(r"prach([0-4])", test)
    if fixed:
        return "random", int(fixed.group(1))
    if "prach" in test or any(k.startswith("prach_") for k in keys):
        return "random", None
    return None, None


def prach_shift_mask(count, order=PRACH_SHIFT_ORDER):
    return sum(1 << stage for stage in order[:count])


def allowed_subframes(bank, fmt):
    kinds = [rm.sf_type(bank, sf) for sf in range(rm.N_SUBFRAME)]
    if fmt == 4:
        if min(bank["uppts"], 2) != 2:
            return []
        return [sf for sf, kind in enumerate(kinds) if kind == rm.SF_S]
    return [sf for sf, kind in enumerate(kinds) if kind in (rm.SF_U, 3)]


def prach_centre_hz(n_rb, prb):
    """Centre of a preamble whose six RBs start at RB prb, in Hz from the
    carrier's centre. It is subcarrier 419 (69) of the preamble, at
    (k + phi + K (k0 + 1/2)) spacings with k0 = 12 prb - 6 N (36.211 5.7.3)."""
    return 180e3 * (prb + 3) - 90e3 * n_rb


def preamble_power(alpha, rel_db):
    """Preamble power in LSB^2 at the ADC: the data power of six RBs, rel_db below."""
    return alpha ** 2 * PRACH_SUBCARRIERS * 10 ** (rel_db / 10)


def prach_shift_count(bank, car, fmt, alpha, rel_db):
    """Shift count that brings the returned bins near the target rms. The data
    inside the capture band adds to the preamble, and both spread over the
    bins they occupy."""
    spec = rm.PRACH_FORMATS.get(fmt, rm.PRACH_FORMATS[0])
    rate = rm.PRACH_CAPTURE * spec["spacing"]
    data_hz = min(12 * bank["n_rb"][car] * 15e3, rate)
    occupied = max(spec["n_zc"], data_hz / spec["spacing"])
    gain = np.mean(bank["gain"][car]) / rm.tm.U15
    power = gain ** 2 * (preamble_power(alpha, rel_db) + alpha ** 2 * data_hz / 15e3)
    rms = rm.PRACH_CAPTURE * np.sqrt(power / occupied)
    return int(np.clip(np.ceil(np.log2(rms / PRACH_BIN_RMS_TARGET)), 0, 11))


def draw_formats(rng, kind, fixed, keys):
    formats = []
    for car in range(rm.N_CAR):
        if kind == "x2":
            fmt = int(rng.choice([1, 3]))
        elif fixed is not None:
            fmt = fixed
        else:
            fmt = int(rng.integers(0, 5))
        formats.append(keys.get("prach_format%d" % car, fmt))
    return formats


def prach_bank_keys(rng, kind, formats, keys):
    """Settings of draw_bank that PRACH fixes: a TDD pattern with UpPTS for
    format 4, both carriers on at 15 RBs or more for the X2 case so that the
    frequency can move."""
    out = dict(keys)
    if 4 in formats and "tdd_pattern" not in keys:
        out["tdd_pattern"] = sum(t << (2 * sf) for sf, t in enumerate(TDD_WITH_UPPTS))
        out.setdefault("uppts", 2)
    if kind == "x2":
        for car in range(rm.N_CAR):
            out.setdefault("n_rb%d" % car, int(rng.choice([15, 25, 50, 75, 100])))
            out.setdefault("en%d" % car, 1)
    return out


def lift_gains(rng, bank, keys, alpha):
    """Stream gains at the top of their range, 0.9 to 1.0 of the largest that
    keeps a stream at STREAM_RMS_MAX. The capture band holds a small part of
    the carrier, and the capture rounding to 16 bits sets the ratio of a
    PRACH test, so it takes the level that the symbols allow."""
    if "gain" in keys:
        return
    for car in range(rm.N_CAR):
        top = min(1.99, STREAM_RMS_MAX / (alpha * np.sqrt(12.0 * bank["n_rb"][car])))
        bank["gain"][car] = [int(round(rng.uniform(0.9, 1.0) * top * rm.tm.U15))
                             for _ in range(rm.N_ANT)]
        if "fft_shift%d" % car not in keys:
            mean_gain = np.mean(bank["gain"][car]) / rm.tm.U15
            count = np.round(np.log2(rm.NFFT * alpha * mean_gain / BIN_RMS_TARGET))
            bank["fft_shift"][car] = shift_mask(int(np.clip(count, 0, 11)))


def draw_prach(rng, kind, formats, keys, bank, sfn, level_lsb, rel_db):
    """PRACH settings of both carriers into the bank."""
    alpha = level_lsb / np.sqrt(12.0 * sum(bank["n_rb"]))
    lift_gains(rng, bank, keys, alpha)
    bank.update({name: [0, 0] for name in rm.PRACH_SETTINGS + ("prach_prb",)})
    for car in range(rm.N_CAR):
        fmt = formats[car]
        allowed = allowed_subframes(bank, fmt) if fmt in rm.PRACH_FORMATS else []
        if kind == "x2":
            mask = 1 << 9
        elif kind == "load":
            mask = 0x3FF
        elif allowed:
            early = [sf for sf in allowed if sf < 3] or allowed[:1]
            mask = 1 << int(rng.choice(early))
            for sf in allowed:
                if rng.random() < 0.25:
                    mask |= 1 << sf
        else:
            mask = 0
        even = int(kind == "random" and sfn % 2 == 0 and rng.random() < 0.5)
        prb = int(rng.integers(0, bank["n_rb"][car] - 5))
        count = prach_shift_count(bank, car, fmt, alpha, rel_db)
        settings = {
            "prach_en": 1, "prach_format": fmt, "prach_mask": mask, "prach_even": even,
            "prach_prb": prb, "prach_shift": prach_shift_mask(count),
        }
        for name in settings:
            settings[name] = keys.get("%s%d" % (name, car), settings[name])
        if not 0 <= settings["prach_prb"] <= bank["n_rb"][car] - 6:
            raise rm.RxError("prach_prb%d outside 0..%d" % (car, bank["n_rb"][car] - 6))
        centre = prach_centre_hz(bank["n_rb"][car], settings["prach_prb"])
        settings["prach_nco"] = keys.get("prach_nco%d" % car, rm.prach_nco_word(centre))
        for name, value in settings.items():
            bank[name][car] = value
    check_prach(bank)


def check_prach(bank):
    for car in range(rm.N_CAR):
        if not 0 <= bank["prach_format"][car] <= 7:
            raise rm.RxError("prach_format%d wider than 3 bits" % car)
        if not 0 <= bank["prach_mask"][car] < 1 << 10:
            raise rm.RxError("prach_mask%d wider than 10 bits" % car)
        if not 0 <= bank["prach_shift"][car] < 1 << 11:
            raise rm.RxError("prach_shift%d wider than 11 bits" % car)


def other_placement(shift):
    """A schedule with as many shifts as `shift`, placed differently: the
    other order, else the lowest shifted stage moved to a free stage next to it."""
    count = rm.shift_count(shift)
    other = prach_shift_mask(count, PRACH_SHIFT_OTHER)
    if other != shift or count in (0, 11):
        return other
    low = (shift & -shift).bit_length() - 1
    for stage in (low - 1, low + 1):
        if 0 <= stage <= 10 and not (shift >> stage) & 1:
            return shift & ~(1 << low) | 1 << stage
    return other


def x2_bank(rng, bank):
    """Frame 1 bank of the X2 case: new PRACH frequency, format and shift, an
    occasion in subframe 0 that the running one makes skip, one in subframe 2."""
    new = dict(bank, frame=1)
    for name in rm.PRACH_SETTINGS + ("prach_prb",):
        new[name] = list(bank[name])
    for car in range(rm.N_CAR):
        n_rb = bank["n_rb"][car]
        new["prach_format"][car] = int(rng.choice([0, 2]))
        choices = [p for p in range(n_rb - 5) if p != bank["prach_prb"][car]]
        new["prach_prb"][car] = int(rng.choice(choices))
        new["prach_nco"][car] = rm.prach_nco_word(prach_centre_hz(n_rb, new["prach_prb"][car]))
        new["prach_shift"][car] = other_placement(bank["prach_shift"][car])
        new["prach_mask"][car] = 1 << 0 | 1 << 2
        new["prach_even"][car] = 0
    return new


def prach_end(lock, count, margin):
    """Cycle by which the first `count` taken occasions of each PRACH carrier
    of a lock have ended their last sequence, plus the margin."""
    probe = dict(lock, relock_cycle=lock["s0"] + 3 * rm.FRAME_CYC, reset_cycle=None)
    occasions = rm.prach_plan([probe], 0)
    end = None
    for car in range(rm.N_CAR):
        taken = [o for o in occasions if o["car"] == car and o["state"] == "taken"]
        if taken:
            last = taken[min(count, len(taken)) - 1]["end_cycle"] + margin
            end = last if end is None else max(end, last)
    return end


def prach_second_keys(keys):
    """PRACH settings of the second lock, from the keys ending in _2."""
    return {k[:-2]: v for k, v in keys.items() if k.startswith("prach_") and k.endswith("_2")}


def prach_relock_cycle(lock, delay):
    """Relock `delay` cycles after the last sequence sample of the first
    repetition of the lock's first taken occasion, so that a capture on every
    PRACH carrier is cut before its first job can leave."""
    probe = dict(lock, relock_cycle=lock["s0"] + 3 * rm.FRAME_CYC, reset_cycle=None)
    plan = [o for o in rm.prach_plan([probe], 0) if o["state"] == "taken"]
    if not plan:
        raise rm.RxError("the PRACH settings give no occasion to cut")
    first = rm.prach_repetitions([probe], plan[:1], probe["relock_cycle"], 0)[0]
    return first["last_cycle"] + delay


def draw_preambles(rng, case, occasions, rel_db):
    """Root, cyclic shift, delay and antenna phases of every occasion that may be taken."""
    out = {}
    for occasion in occasions:
        if occasion["state"] == "skipped":
            continue
        fmt = rm.PRACH_FORMATS[occasion["format"]]
        bank = case.bank(occasion["lock"], occasion["frame"])
        car = occasion["car"]
        n_zc = fmt["n_zc"]
        n_cs = int(rng.choice(NCS_SHORT if occasion["format"] == 4 else NCS_LONG))
        window = n_cs * fmt["seq"] // n_zc  # Ts of one cyclic-shift window
        prb = bank["prach_prb"][car]
        centre = prach_centre_hz(bank["n_rb"][car], prb)
        out[(occasion["lock"], car, occasion["frame"], occasion["subframe"])] = {
            "root": int(rng.integers(1, n_zc)), "n_cs": n_cs,
            "cyclic_shift": n_cs * int(rng.integers(0, n_zc // n_cs)),
            "delay": int(rng.integers(0, window)),
            "phases": [float(p) for p in rng.uniform(0, 2 * np.pi, rm.N_ANT)],
            "prb": prb, "level_db": rel_db,
            "detect": occasion["nco_freq"] == rm.prach_nco_word(centre),
        }
    return out


def preamble_wave(occasion, sent, n_rb, power, tail=0):
    """One antenna's preamble at 30.72 Msps from the occasion's first CP sample,
    before the delay and the phase: the cyclic-shifted sequence's DFT on
    subcarriers k + phi + K (k0 + 1/2) of the occasion's spacing. `tail`
    continues the sequence past its end (self-tests only)."""
    fmt = rm.PRACH_FORMATS[occasion["format"]]
    n_zc, size = fmt["n_zc"], fmt["seq"]
    k0 = 12 * sent["prb"] - 6 * n_rb
    first = 2 * k0 + 3 if occasion["format"] == 4 else 12 * k0 + 13
    spectrum = np.zeros(size, dtype=np.complex128)
    spectrum[(first + np.arange(n_zc)) % size] = rm.zc_spectrum(sent["root"], n_zc,
                                                                sent["cyclic_shift"])
    periodic = np.fft.ifft(spectrum) * size
    n = np.arange(-fmt["cp"], fmt["reps"] * size + tail)
    return np.sqrt(power) / n_zc * periodic[n % size]


def add_preambles(stim, case, lock_index, car, wave, j_lo, alpha):
    """Preambles of the carrier's occasions into its baseband, Ts j_lo on."""
    for occasion in case.data.get("prach_occasions", []):
        key = (occasion["lock"], occasion["car"], occasion["frame"], occasion["subframe"])
        if occasion["lock"] != lock_index or occasion["car"] != car or key not in stim.preambles:
            continue
        sent = stim.preambles[key]
        bank = case.bank(lock_index, occasion["frame"])
        n_rb = bank["n_rb"][car]
        level = frame_alpha(case.locks[lock_index], bank, alpha)
        pre = preamble_wave(occasion, sent, n_rb, preamble_power(level, sent["level_db"]))
        begin = occasion["frame"] * rm.FRAME_TS + occasion["start"] + sent["delay"] - j_lo
        lo, hi = max(begin, 0), min(begin + pre.size, wave.shape[1])
        if lo >= hi:
            continue
        for ant in range(rm.N_ANT):
            turn = np.exp(1j * sent["phases"][ant])
            wave[ant, lo:hi] += turn * pre[lo - begin:hi - begin]


def prach_skip_count(case, occasions):
    """Skipped occasions since the last reset, or None where one lies too near
    a lock's end or an occasion is undecided."""
    since = max([r["cycle"] + r["length"] for r in case.data["resets"]] + [0])
    count = 0
    for occasion in occasions:
        if occasion["first_cycle"] < since:
            continue
        if occasion["state"] == "undecided":
            return None
        if occasion["state"] == "skipped":
            limit = rm.lock_end(case.locks[occasion["lock"]], case.run_cycles)
            if occasion["first_cycle"] + SKIP_GUARD >= limit:
                return None
            count += 1
    return count


# TIMING


def lock_entry(rng, keys, pulse, phase, bank, first):
    step = int(rng.integers(0, 64))
    advance = keys.get("advance", rm.RX_ADVANCE_MAX - step) if first else rm.RX_ADVANCE_MAX - step
    if not 0 <= advance <= rm.RX_ADVANCE_MAX:
        raise rm.RxError("advance %d outside 0..%d" % (advance, rm.RX_ADVANCE_MAX))
    sfn = keys.get("sfn_init", int(rng.integers(0, 1024))) if first else int(rng.integers(0, 1024))
    return {"pulse": pulse, "advance": advance, "sfn_init": sfn,
            "s0": rm.lock_s0(pulse, advance, phase), "relock_cycle": None, "reset_cycle": None,
            "banks": [bank]}


def end_after_commit(lock, count, margin):
    """Cycle by which `count` symbol windows of frame 1 have ended, plus the margin."""
    probe = dict(lock, relock_cycle=lock["s0"] + 2 * rm.FRAME_CYC)
    symbols = [s for s in rm.expected_symbols([probe], 0, 0) if s["frame"] == 1]
    symbols.sort(key=lambda s: s["last_cycle"])
    if not symbols:
        raise rm.RxError("the frame 1 settings receive no symbol")
    return symbols[min(count, len(symbols)) - 1]["last_cycle"] + margin


def end_after(lock, count, margin, flags):
    """Cycle by which `count` symbol windows of the lock have ended, plus the margin."""
    if "tdd" in flags:
        # through the special subframe and two symbols into subframe 1
        return lock["s0"] + rm.CYC_PER_TS * (rm.SUBFRAME_TS + 2 * (2048 + 160)) + margin
    probe = dict(lock, relock_cycle=lock["s0"] + rm.FRAME_CYC)
    symbols = rm.expected_symbols([probe], 0, 0)
    symbols.sort(key=lambda s: s["last_cycle"])
    if not symbols:
        raise rm.RxError("the settings receive no symbol")
    return symbols[min(count, len(symbols)) - 1]["last_cycle"] + margin


# SIGNAL


def upsampler():
    return firwin(UP_TAPS, 1.0 / rm.ADC_PER_TS, window=("kaiser", UP_BETA))


def symbol_samples(points, n_rb, cp, alpha):
    """CP and body of one symbol at 30.72 Msps from its QAM points, in LSB."""
    spectrum = np.zeros(rm.NFFT, dtype=np.complex128)
    spectrum[rm.subcarrier_bins(n_rb)] = points
    periodic = np.fft.ifft(spectrum) * rm.NFFT
    n = np.arange(-cp, rm.NFFT)
    return alpha * periodic[n % rm.NFFT] * np.exp(1j * np.pi * n / rm.NFFT)


def choose_points(rng, count, modulation):
    if modulation == "mixed":
        modulation = MODULATIONS[int(rng.integers(0, 3))]
    levels = sc.CONSTELLATIONS[modulation]
    return rng.choice(levels, count) + 1j * rng.choice(levels, count)


def baseband(stim, rng, lock_index, lock, car, j_lo, j_hi, alpha, modulation):
    """Samples of one carrier on every antenna over Ts [j_lo, j_hi) of a lock."""
    out = np.zeros((rm.N_ANT, j_hi - j_lo), dtype=np.complex128)
    for frame in range(j_lo // rm.FRAME_TS, (j_hi - 1) // rm.FRAME_TS + 1):
        bank = rm.bank_of(lock, max(frame, 0))
        n_rb = bank["n_rb"][car]
        level = frame_alpha(lock, bank, alpha)
        for subframe in range(rm.N_SUBFRAME):
            sf_start = frame * rm.FRAME_TS + subframe * rm.SUBFRAME_TS
            if sf_start >= j_hi or sf_start + rm.SUBFRAME_TS <= j_lo:
                continue
            for symbol, offset, cp in rm.symbol_layout(rm.cp_ext(bank, car, subframe)):
                begin = sf_start + offset
                end = begin + cp + rm.NFFT
                if end <= j_lo or begin >= j_hi:
                    continue
                lo, hi = max(begin, j_lo), min(end, j_hi)
                for ant in range(rm.N_ANT):
                    points = choose_points(rng, 12 * n_rb, modulation)
                    stim.grids[(lock_index, car, frame, subframe, symbol, ant)] = points
                    wave = symbol_samples(points, n_rb, cp, level)
                    out[ant, lo - j_lo:hi - j_lo] = wave[lo - begin:hi - begin]
    return out


def frame_alpha(lock, bank, alpha):
    """Amplitude of one subcarrier under a bank: the ADC level stays that of
    the lock when a commit changes the RB counts, as the bank's gains assume."""
    first = lock["banks"][0]["n_rb"]
    return alpha * np.sqrt(sum(first) / sum(bank["n_rb"]))


def carrier_phase(lock, car, n):
    """Phase words of the sent carrier: the block's rule from S0 on, the frame 0
    frequency continued backwards before it."""
    phase = rm.nco_phase(lock, car, n)
    early = n < 0
    if early.any():
        freq = np.uint64(lock["banks"][0]["nco_freq"][car])
        back = (n[early] % rm.PHASE_MOD).astype(np.uint64)
        phase[early] = ((back * freq) & np.uint64(rm.PHASE_MOD - 1)).astype(np.int64)
    return phase


def build_signal(stim, rng, case, level_lsb, modulation):
    """ADC samples of every line: each lock's own signal from the end of the one before."""
    lines = case.adc_lines
    total = np.zeros((lines, rm.N_ANT), dtype=np.complex128)
    taps = upsampler()
    guard = UP_TAPS // rm.ADC_PER_TS + 8
    starts = [0]
    for lock in case.locks[:-1]:
        end = rm.lock_end(lock, case.run_cycles)
        starts.append(-(-(end - case.adc_first_cycle) // rm.CYC_PER_ADC))
    starts.append(lines)
    for index, lock in enumerate(case.locks):
        lo_line, hi_line = max(0, starts[index]), min(lines, starts[index + 1])
        if lo_line >= hi_line:
            continue
        origin = case.lock_line(index)
        n_lo, n_hi = lo_line - origin, hi_line - origin
        j_lo = n_lo // rm.ADC_PER_TS - guard
        j_hi = -(-n_hi // rm.ADC_PER_TS) + guard
        bank = lock["banks"][0]
        alpha = level_lsb / np.sqrt(12.0 * sum(bank["n_rb"]))
        stim.alpha[index] = alpha
        n = np.arange(n_lo, n_hi)
        for car in range(rm.N_CAR):
            wave = baseband(stim, rng, index, lock, car, j_lo, j_hi, alpha, modulation)
            add_preambles(stim, case, index, car, wave, j_lo, alpha)
            mix = np.exp(2j * np.pi * carrier_phase(lock, car, n) / rm.PHASE_MOD)
            for ant in range(rm.N_ANT):
                up = resample_poly(wave[ant], rm.ADC_PER_TS, 1, window=taps)
                first = n_lo - j_lo * rm.ADC_PER_TS
                total[lo_line:hi_line, ant] += up[first:first + n.size] * mix
    iq = np.empty((lines, rm.N_ANT, 2), dtype=np.int64)
    iq[:, :, 0] = np.clip(np.round(total.real), -32768, 32767)
    iq[:, :, 1] = np.clip(np.round(total.imag), -32768, 32767)
    return iq


# CADENCE


def draw_cadence(rng, case, keys, flags):
    """Withheld and extra valids, each inside a locked stretch after its pulse."""
    skips, extras = set(), set()
    count_skips = keys.get("skips", int(rng.integers(1, 9)) if "cadence" in flags else 0)
    count_extras = keys.get("extras", int(rng.integers(1, 4)) if "cadence" in flags else 0)
    spans = []
    for lock in case.locks:
        end = rm.lock_end(lock, case.run_cycles)
        first = (lock["pulse"] + 64 - case.adc_first_cycle) // rm.CYC_PER_ADC + 1
        last = (end - 64 - case.adc_first_cycle) // rm.CYC_PER_ADC - 1
        last = min(last, case.adc_lines - 1)
        if last > first:
            spans.append((first, last))
    if not spans:
        return [], []
    while len(skips) < count_skips:
        first, last = spans[int(rng.integers(0, len(spans)))]
        line = int(rng.integers(first, last))
        run = int(rng.integers(1, 4))
        for k in range(run):
            if len(skips) < count_skips and line + k <= last:
                skips.add(line + k)
    while len(extras) < count_extras:
        first, last = spans[int(rng.integers(0, len(spans)))]
        line = int(rng.integers(first, last))
        if line not in skips and line + 1 not in skips:
            extras.add((line, int(rng.integers(1, 4))))
    return sorted(skips), sorted(extras)


def cadence_count(case, skips, extras):
    """Cadence errors counted since the last reset."""
    since = max([r["cycle"] + r["length"] for r in case.data["resets"]] + [0])

    def cycle(line, delay=0):
        return case.adc_first_cycle + rm.CYC_PER_ADC * line + delay

    return (sum(1 for line in skips if cycle(line) >= since)
            + sum(1 for line, delay in extras if cycle(line, delay) >= since))


def expect_saturation(case, iq, skips):
    """Leave out the saturation counters that the model cannot rule out."""
    model = rm.RxModel(case, iq[:, :, 0] + 1j * iq[:, :, 1], skips)
    counters = case.data["expect_counters"]
    if model.stream_peak() > SAT_NEAR_DDC:
        counters.pop("sat_ddc", None)
    for symbol in case.symbols:
        for ant in range(rm.N_ANT):
            peak = np.abs(rm.interleave(model.bins(symbol, ant))).max()
            if peak > SAT_NEAR_FFT:
                counters.pop("sat_fft", None)
            if symbol["comp"] and peak > SAT_NEAR_PACK:
                counters.pop("sat_pack", None)
    for rep in case.data.get("prach", []):
        for ant in range(rm.N_ANT):
            capture = rm.interleave(model.prach_capture(rep, ant))
            if np.abs(capture).max() > SAT_NEAR_PRACH:
                counters.pop("sat_prach", None)
            if np.abs(rm.interleave(model.prach_bins(rep, ant))).max() > SAT_NEAR_FFT:
                counters.pop("sat_fft", None)


# FFT SATURATION


SAT_OVER = 4.0  # tone bin of a chosen job, of full scale
SAT_FAR = 2.0  # chosen jobs peak this far above the saturated threshold
SAT_CLEAR_MOST = 0.75  # every other job's largest stage, of full scale
SAT_TONE_BIN = 5  # subcarrier 6N + 5
SAT_TONE_GUARD = 64  # Ts of zeros either side of the tone for the interpolator
# (symbol of the carrier, carrier, antenna) of sat_neighbours: inner and outer
# streams of both carriers, each with clear symbol times in between
SAT_NEIGHBOURS = ((1, 1, 1), (3, 0, 2), (5, 0, 0), (7, 1, 3))
# sat_prach: stream 7 in symbol 13 of subframe 0 and symbol 10 of subframe 1,
# whose windows end while the two repetitions of a format 2 occasion in
# subframe 0 finish their capture
SAT_PRACH = ((13, 1, 3), (24, 1, 3))
KEYS.update({"sat_car": int, "sat_ant": int, "sat_index": int, "sat_over": float})


def saturation_targets(test, keys):
    if test.startswith("sat_neighbours"):
        return list(SAT_NEIGHBOURS)
    if test.startswith("sat_prach"):
        return list(SAT_PRACH)
    return [(keys.get("sat_index", 2), keys.get("sat_car", 0), keys.get("sat_ant", 1))]


def tone_at_adc(case, symbol, ant, amplitude):
    """(adc.hex lines, samples) of a tone on bin SAT_TONE_BIN of one window:
    exactly the window's 2048 stream samples, interpolated and mixed as the
    carrier's signal is. The CP before the next window (144 Ts or more) is
    longer than the interpolator and the DDC together, so no other window of
    the stream sees it."""
    car = symbol["car"]
    lock = case.locks[symbol["lock"]]
    begin = symbol["frame"] * rm.FRAME_TS + symbol["win_start"] - SAT_TONE_GUARD
    n = np.arange(rm.NFFT + 2 * SAT_TONE_GUARD) - SAT_TONE_GUARD
    inside = (n >= 0) & (n < rm.NFFT)
    wave = amplitude * np.exp(2j * np.pi * (SAT_TONE_BIN + 0.5) * n / rm.NFFT) * inside
    up = resample_poly(wave, rm.ADC_PER_TS, 1, window=upsampler())
    adc_n = begin * rm.ADC_PER_TS + np.arange(up.size)
    mix = np.exp(2j * np.pi * carrier_phase(lock, car, adc_n) / rm.PHASE_MOD)
    return case.lock_line(symbol["lock"]) + adc_n, up * mix


def add_saturation(case, iq, skips, keys):
    """Tones that saturate the FFT in the chosen jobs only, checked against
    the model's stage peaks of every job. The FFT counter is left to the
    checker, the DDC, PRACH and packer counters stay at zero."""
    over = keys.get("sat_over", SAT_OVER)
    chosen = []
    for index, car, ant in saturation_targets(case.test, keys):
        own = [s for s in case.symbols if s["lock"] == 0 and s["car"] == car]
        if not 1 <= index < len(own) - 1 or not all(s["required"] for s in own[index - 1:index + 2]):
            raise rm.RxError("symbol %d of carrier %d needs a required symbol either side"
                             % (index, car))
        symbol = own[index]
        if symbol["comp"]:
            raise rm.RxError("carrier %d carries a saturating symbol and must be uncompressed,"
                             " since its saturated bins would saturate the packer" % car)
        bank = case.bank(symbol["lock"], symbol["frame"])
        gain = bank["gain"][car][ant] / rm.tm.U15
        amplitude = over * fr.FULL_SCALE * (1 << rm.shift_count(symbol["fft_shift"])) / rm.NFFT
        lines, tone = tone_at_adc(case, symbol, ant, amplitude / gain)
        if lines.min() < 0 or lines.max() >= iq.shape[0]:
            raise rm.RxError("the tone lies outside the ADC samples")
        real = iq[lines, ant, 0] + tone.real
        imag = iq[lines, ant, 1] + tone.imag
        if min(real.min(), imag.min()) < -32768 or max(real.max(), imag.max()) > 32767:
            raise rm.RxError("the tone clips at the ADC")
        iq[lines, ant, 0] = np.round(real)
        iq[lines, ant, 1] = np.round(imag)
        chosen.append(fr.job_key(symbol, ant))

    model = rm.RxModel(case, iq[:, :, 0] + 1j * iq[:, :, 1], skips)
    if model.stream_peak() > SAT_NEAR_DDC:
        raise rm.RxError("a stream sample comes near saturation in the DDC")
    hot, cold = [], []
    for symbol in case.symbols:
        for ant in range(rm.N_ANT):
            peak = fr.symbol_peak(model, symbol, ant)
            (hot if fr.job_key(symbol, ant) in chosen else cold).append(peak)
    for rep in case.data.get("prach", []):
        for ant in range(rm.N_ANT):
            cold.append(fr.stage_peak(model.prach_capture(rep, ant), rep["fft_shift"], False))
    if min(hot) < SAT_FAR * fr.SATURATED_ABOVE:
        raise rm.RxError("a chosen job peaks at %.2f of full scale, below %.2f"
                         % (min(hot) / fr.FULL_SCALE, SAT_FAR * fr.SATURATED_ABOVE / fr.FULL_SCALE))
    if max(cold) > SAT_CLEAR_MOST * fr.FULL_SCALE:
        raise rm.RxError("a job that must not saturate peaks at %.2f of full scale, above %.2f"
                         % (max(cold) / fr.FULL_SCALE, SAT_CLEAR_MOST))
    case.data["sat"] = {"jobs": chosen, "over": over}
    case.expect_counters.pop("sat_fft", None)
    print("FFT saturation in %d jobs at %.2f to %.2f of full scale, %d other jobs at most %.2f"
          % (len(hot), min(hot) / fr.FULL_SCALE, max(hot) / fr.FULL_SCALE, len(cold),
             max(cold) / fr.FULL_SCALE))


# FILES FOR THE TESTBENCH


def write_tb(path, case):
    """tb.txt: the facts of case.json the testbench needs, one per line."""
    data = case.data
    out = ["run_cycles %d" % data["run_cycles"],
           "adc_first_cycle %d" % data["adc_first_cycle"],
           "adc_phase %d" % data["adc_phase"],
           "adc_lines %d" % data["adc_lines"],
           "latency_margin %d" % data["latency_margin"]]
    out += ["pulse %d" % p for p in data["pulse_cycles"]]
    out += ["reset %d %d" % (r["cycle"], r["length"]) for r in data["resets"]]
    for index, lock in enumerate(data["locks"]):
        relock = lock["relock_cycle"] if lock["relock_cycle"] is not None else -1
        out.append("lock %d %d %d %d %d %d" % (index, lock["pulse"], lock["advance"],
                                              lock["sfn_init"], lock["s0"], relock))
        for bank in lock["banks"]:
            enables = bank["car_en"][0] | bank["car_en"][1] << 1
            out.append("bank %d %d %d %d %d %d %d %d %d %d %d %d %d" % (
                index, bank["frame"], bank["tdd_pattern"], bank["uppts"], enables,
                bank["n_rb"][0], bank["n_rb"][1], bank["comp"][0], bank["comp"][1],
                bank["cp_mask"][0], bank["cp_mask"][1], bank["fft_adv"][0], bank["fft_adv"][1]))
    for ring, cfg in enumerate(data["rings"]):
        out.append("ring %d %d %d %d %d %d" % (ring, cfg["base"], cfg["slots"], cfg["slot_stride"],
                                               cfg["block_stride"], int(cfg["run"])))
    for s in data["symbols"]:
        out.append("sym %d %d %d %d %d %d %d %d %d %d %d %d" % (
            s["lock"], s["car"], s["frame"], s["sfn"], s["subframe"], s["symbol"], s["cp_ext"],
            s["n_rb"], s["comp"], s["first_cycle"], s["last_cycle"], int(s["required"])))
    if "prach_margin" in data:
        out.append("prach_margin %d" % data["prach_margin"])
    for r in data.get("prach", []):
        out.append("prach %d %d %d %d %d %d %d %d %d %d" % (
            r["lock"], r["car"], r["frame"], r["sfn"], r["subframe"], r["rep"], r["format"],
            r["first_cycle"], r["last_cycle"], int(r["required"])))
    for o in data.get("prach_occasions", []):
        if o["state"] == "skipped":
            out.append("prach_skip %d %d %d %d %d %d" % (o["lock"], o["car"], o["frame"], o["sfn"],
                                                         o["subframe"], o["first_cycle"]))
    out += ["expect %s %d" % (name, value) for name, value in data["expect_counters"].items()]
    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")


# POOL WORST CASE


POOL_WORST_SETTINGS = {
    "en0": 1, "en1": 1, "n_rb0": 100, "n_rb1": 100, "comp0": 0, "comp1": 0,
    "cp_mask0": 0, "cp_mask1": 0, "fft_adv0": 0, "fft_adv1": 0, "tdd_pattern": rm.FDD_PATTERN,
    "prach_en0": 1, "prach_en1": 1, "prach_format0": 2, "prach_format1": 2,
    "prach_mask0": 1 << 9, "prach_mask1": 1 << 9, "prach_even0": 0, "prach_even1": 0,
    "commit": 1,
}


def pool_worst_keys(test, keys):
    """Settings of the pool's worst case: both carriers at full load with
    normal CP and FFT_ADV 0, format 2 in subframe 9 on both, and a commit
    that raises FFT_ADV to 127 at the start of frame 1. Format 2 is the one
    long format whose first repetition ends next to a symbol boundary (its
    CP and first sequence make 30,816 Ts, 96 more than a subframe), so its
    first repetition ends just after the last windows of the frame and its
    second runs in subframe 0."""
    if not test.startswith("pool_worst"):
        return keys
    out = dict(POOL_WORST_SETTINGS)
    out.update(keys)
    return out


def pool_worst_bank(test, bank, second):
    """Frame 1 bank of the worst case: frame 0's settings with FFT_ADV 127."""
    if not test.startswith("pool_worst"):
        return second
    out = {name: list(value) if isinstance(value, list) else value for name, value in bank.items()}
    out["gain"] = [list(row) for row in bank["gain"]]
    out["frame"] = 1
    out["fft_adv"] = [127, 127]
    return out


# PRACH SETTINGS AT THEIR EDGES
# Runs named prach_cfg_* run both PRACH rings, also the ring of a carrier
# whose settings give no occasion, so that a slot written for it is seen.

PRACH_CFG_BLOCK = 3392  # 839 bins of four bytes, in whole 64-byte units
PRACH_CFG_SLOT = rm.HDR_BYTES + 4 * PRACH_CFG_BLOCK


def prach_cfg_rings(test, rings):
    if not test.startswith("prach_cfg"):
        return rings
    for ring in range(rm.N_CAR, rm.N_RING):
        if not rings[ring]["run"]:
            rings[ring] = {"base": (1 + ring) << 32, "slots": 64, "slot_stride": PRACH_CFG_SLOT,
                           "block_stride": PRACH_CFG_BLOCK, "run": True}
    return rings


PRACH_CTRL_OUTSIDE = 0xFC00FFE0  # bits outside enable, format, even only and mask
PRACH_SHIFT_OUTSIDE = 0xFFFFF800
KEYS["prach_high_bits"] = int


def prach_cfg_sections(test, keys, regs, sections):
    """+prach_high_bits=1 sets every bit outside the fields in the PRACH_CTRL
    and PRACH_SHIFT writes of both carriers, which must change nothing."""
    if not test.startswith("prach_cfg") or not keys.get("prach_high_bits"):
        return sections
    extra = {}
    for car in range(rm.N_CAR):
        extra[rm.car_reg(regs, car, "RX_CAR_PRACH_CTRL")] = PRACH_CTRL_OUTSIDE
        extra[rm.car_reg(regs, car, "RX_CAR_PRACH_SHIFT")] = PRACH_SHIFT_OUTSIDE
    return [(cycle, [(address, data | extra.get(address, 0)) for address, data in writes])
            for cycle, writes in sections]


def prach_cfg_guard(test, case, iq, skips):
    """Every FFT stage of every PRACH job of a prach_cfg run stays clear of
    saturation, so that its bins are compared in full whatever the shift."""
    if not test.startswith("prach_cfg"):
        return
    model = rm.RxModel(case, iq[:, :, 0] + 1j * iq[:, :, 1], skips)
    for rep in case.data.get("prach", []):
        for ant in range(rm.N_ANT):
            peak = fr.stage_peak(model.prach_capture(rep, ant), rep["fft_shift"], False)
            if fr.verdict(peak) is not False:
                raise rm.RxError("carrier %d SFN %d sf %d rep %d ant %d: PRACH FFT stages peak at"
                                 " %.2f of full scale with shift 0x%03X"
                                 % (rep["car"], rep["sfn"], rep["subframe"], rep["rep"], ant,
                                    peak / fr.FULL_SCALE, rep["fft_shift"]))


# GENERATOR


def generate(rundir, seed, test, keys=None):
    if UPPTS_WRITE_KEYS & set(keys or {}):
        return generate_uppts_write(rundir, seed, test, dict(keys))
    if "commit_sf" in (keys or {}):
        return generate_commit_sf(rundir, seed, test, dict(keys))
    if "frames" in (keys or {}):
        return generate_periodic(rundir, seed, test, dict(keys))
    keys = pool_worst_keys(test, dict(keys or {}))
    flags = name_flags(test)
    if keys.get("relock"):
        flags.add("relock")
    if keys.get("reset"):
        flags.add("reset")
    rng = np.random.default_rng([seed, zlib.crc32(test.encode())])
    level = keys.get("level", LEVEL_DBFS)
    level_lsb = FULL_SCALE_LSB * 10 ** (level / 20)
    modulation = keys.get("modulation", "mixed")
    if modulation not in MODULATIONS + ("mixed",):
        raise rm.RxError("modulation %r" % modulation)
    margin = keys.get("margin", LATENCY_MARGIN)
    stim = Stimulus()
    regs = rm.register_map()
    kind, fixed = prach_kind(test, keys)
    prach_rng = None
    bank_keys = keys
    if kind:
        prach_rng = np.random.default_rng([seed, zlib.crc32(test.encode()), 1])
        if kind == "load":
            flags.add("full")
        if kind == "x2" and flags & {"relock", "reset"}:
            raise rm.RxError("the X2 case takes no relock or reset")
        formats = draw_formats(prach_rng, kind, fixed, keys)
        bank_keys = prach_bank_keys(prach_rng, kind, formats, keys)
        rel_db = keys.get("prach_level", float(prach_rng.uniform(*PRACH_LEVEL_DB)))
        occasion_count = keys.get("prach_occasions", {"load": 3, "x2": 2}.get(kind, 1))
        prach_margin = keys.get("prach_margin", PRACH_LATENCY_MARGIN)

    # FIRST LOCK
    phase = keys.get("adc_phase", int(rng.integers(0, 4)))
    if not 0 <= phase <= 3:
        raise rm.RxError("adc_phase %d outside 0..3" % phase)
    adc_first = ADC_START + phase
    pulse = keys.get("pulse", PULSE_FIRST + int(rng.integers(0, 1024)))
    bank, _ = draw_bank(rng, flags, bank_keys, level_lsb)
    check_bank(bank)
    locks = [lock_entry(rng, keys, pulse, phase, bank, True)]
    if kind:
        draw_prach(prach_rng, kind, formats, keys, bank, locks[0]["sfn_init"], level_lsb, rel_db)
        if kind == "x2":
            locks[0]["banks"].append(x2_bank(prach_rng, bank))
    if "full" in flags:
        default_count = 6
    elif flags & {"relock", "reset"}:
        default_count = int(rng.integers(3, 6))
    else:
        default_count = int(rng.integers(4, 9))
    count = keys.get("symbols", default_count)

    def lock_end_after(lock):
        end = end_after(lock, count, margin, flags)
        if kind:
            prach = prach_end(lock, occasion_count, prach_margin)
            if prach is None:
                raise rm.RxError("the PRACH settings give no occasion in three frames")
            end = max(end, prach)
        return end

    end = lock_end_after(locks[0])
    if kind and "relock_after_prach" in keys:
        end = prach_relock_cycle(locks[0], keys["relock_after_prach"])
    resets = []

    # SECOND BANK AT FRAME 1 OF THE SAME LOCK
    if keys.get("commit"):
        if flags & {"relock", "reset"} or kind == "x2":
            raise rm.RxError("a commit in service takes no relock, reset or X2 case")
        second_keys = {k[:-2]: v for k, v in keys.items() if k.endswith("_2")}
        second_keys.setdefault("tdd_pattern", bank["tdd_pattern"])
        second_keys.setdefault("uppts", bank["uppts"])
        second, _ = draw_bank(rng, flags - {"full"}, second_keys, level_lsb)
        check_bank(second)
        second["frame"] = 1
        for name in rm.PRACH_SETTINGS + ("prach_prb",):
            if name in bank:
                second[name] = list(bank[name])
        second = pool_worst_bank(test, bank, second)
        locks[0]["banks"].append(second)
        end = max(end, end_after_commit(locks[0], count, margin))

    # SECOND LOCK AFTER A RELOCK OR A RESET
    after_end = None
    if flags & {"relock", "reset"}:
        if "reset" in flags:
            length = keys.get("reset_len", 20)
            resets.append({"cycle": end, "length": length})
            locks[0]["reset_cycle"] = end
            after_end = end + length + 16
        else:
            locks[0]["relock_cycle"] = end
        second_keys = {k[:-2]: v for k, v in keys.items() if k.endswith("_2")}
        if kind:
            second_keys = prach_bank_keys(prach_rng, kind, formats, second_keys)
        second, _ = draw_bank(rng, flags - {"full"}, second_keys, level_lsb)
        check_bank(second)
        pulse_2 = end + keys.get("relock_gap", RELOCK_GAP)
        locks.append(lock_entry(rng, keys, pulse_2, phase, second, False))
        if kind:
            draw_prach(prach_rng, kind, formats, prach_second_keys(keys), second,
                       locks[1]["sfn_init"], level_lsb, rel_db)
        end = lock_end_after(locks[1])
    run_cycles = end

    banks = [b for lock in locks for b in lock["banks"]]
    rings = draw_rings(rng, banks, keys, prach_rng)
    rings = prach_cfg_rings(test, rings)
    lines = -(-(run_cycles - adc_first) // rm.CYC_PER_ADC)
    data = {
        "test": test, "seed": seed, "run_cycles": run_cycles,
        "adc_first_cycle": adc_first, "adc_phase": phase, "adc_lines": lines,
        "pulse_cycles": [lock["pulse"] for lock in locks], "resets": resets, "locks": locks,
        "rings": rings, "symbols": [], "expect_counters": {}, "latency_margin": margin,
        "level_dbfs": level, "modulation": modulation,
    }
    data["symbols"] = rm.expected_symbols(locks, run_cycles, margin)
    if not any(s["required"] for s in data["symbols"]):
        raise rm.RxError("no symbol is required within the run")
    case = rm.Case(data)
    if kind:
        plan = rm.prach_plan(locks, run_cycles)
        stim.preambles = draw_preambles(prach_rng, case, plan, rel_db)
        for occasion in plan:
            occasion.update(stim.preambles.get(
                (occasion["lock"], occasion["car"], occasion["frame"], occasion["subframe"]), {}))
        data["prach_occasions"] = plan
        data["prach"] = rm.prach_repetitions(locks, plan, run_cycles, prach_margin)
        data["prach_margin"] = prach_margin
        if not any(r["required"] for r in data["prach"]):
            raise rm.RxError("no PRACH repetition is required within the run")
    skips, extras = draw_cadence(rng, case, keys, flags)
    counters = {name: 0 for name in rm.COUNTERS}
    counters["cadence"] = cadence_count(case, skips, extras)
    for name in ("overrun", "ring_full", "slot_size", "bus_err"):
        del counters[name]  # the testbench's own model predicts these
    if kind:
        skipped = prach_skip_count(case, data["prach_occasions"])
        if skipped is None:
            del counters["prach_skip"]
        else:
            counters["prach_skip"] = skipped
    data["expect_counters"] = counters
    case = rm.Case(data)

    # REGISTER WRITES
    def settings(lock, with_rings):
        writes = [(regs["RX_REG_ADVANCE"], lock["advance"]),
                  (regs["RX_REG_SFN_INIT"], lock["sfn_init"])]
        writes += rm.bank_writes(regs, lock["banks"][0])
        if with_rings:
            for ring, cfg in enumerate(rings):
                if cfg["run"]:
                    writes += rm.ring_writes(regs, ring, cfg)
        return writes + [(regs["RX_REG_CTRL"], 1)]

    sections = [(None, settings(locks[0], True))]
    if kind == "x2" or keys.get("commit"):
        at = locks[0]["s0"] + int(rm.FRAME_CYC * (X2_SECTION_AT if kind == "x2" else COMMIT_AT))
        sections.append((at, rm.bank_writes(regs, locks[0]["banks"][1])
                         + [(regs["RX_REG_CTRL"], 1)]))
    if len(locks) > 1:
        if after_end is not None:
            sections.append((after_end, settings(locks[1], True)))
        else:
            relock = [(regs["RX_REG_CTRL"], 2)] + settings(locks[1], False)
            sections.append((locks[0]["relock_cycle"], relock))

    sections = prach_cfg_sections(test, keys, regs, sections)

    # SAMPLES
    iq = build_signal(stim, rng, case, level_lsb, modulation)
    for line in skips:
        if not iq[line].any():
            iq[line, 0, 0] = 1

    if rx_edges.kind_of(test):
        rx_edges.shape(case, iq, keys)
    if test.startswith("sat_"):
        add_saturation(case, iq, skips, keys)
    expect_saturation(case, iq, skips)
    prach_cfg_guard(test, case, iq, skips)

    stim.case = case
    stim.iq = iq
    stim.skips = skips
    stim.extras = extras
    stim.sections = sections
    if rundir is not None:
        os.makedirs(rundir, exist_ok=True)
        case.save(rundir)
        write_tb(os.path.join(rundir, "tb.txt"), case)
        rm.write_regs(os.path.join(rundir, "regs.txt"), sections)
        rm.write_adc(os.path.join(rundir, "adc.hex"), iq)
        rm.write_cadence(os.path.join(rundir, "cadence.txt"), skips, extras)
    return stim


# FRAME-PERIODIC CASES
# Runs of many frames send the same frame again and again: the same QAM
# points and preambles in every frame, and carrier NCO words whose phase
# returns after a frame. adc.hex holds the lines up to the end of frame 0,
# and the testbench repeats its last frame of lines to the run end.

PERIODIC_WORD_STEP = rm.PHASE_MOD // np.gcd(rm.FRAME_ADC, rm.PHASE_MOD)  # 2^18, 7.5 kHz
PERIODIC_REFUSED_KEYS = ("relock", "reset", "commit", "skips", "extras", "relock_after_prach")


def periodic_word(word):
    step = int(PERIODIC_WORD_STEP)
    return (int(round(word / step)) * step) % rm.PHASE_MOD


def periodic_occasions(plan, frames, s0):
    """Preamble parameters are drawn for frame 0 and repeated, so every whole
    frame must hold the same occasions in the same states, each inside its
    frame."""
    first = {(o["car"], o["subframe"]): o["state"] for o in plan if o["frame"] == 0}
    for frame in range(frames):
        own = {(o["car"], o["subframe"]): o["state"] for o in plan if o["frame"] == frame}
        if own != first:
            raise rm.RxError("frame %d holds other PRACH occasions than frame 0" % frame)
    for o in plan:
        if o["state"] != "skipped" and o["end_cycle"] >= s0 + (o["frame"] + 1) * rm.FRAME_CYC:
            raise rm.RxError("the occasion of subframe %d runs into the next frame" % o["subframe"])


def add_periodic_preambles(stim, case, car, wave, alpha):
    """Frame 0's preambles of the carrier into its one-frame baseband, the
    part past the frame end wrapped to its start."""
    lock = case.locks[0]
    bank = lock["banks"][0]
    for occasion in case.data.get("prach_occasions", []):
        key = (0, car, 0, occasion["subframe"])
        if occasion["car"] != car or occasion["frame"] != 0 or key not in stim.preambles:
            continue
        sent = stim.preambles[key]
        pre = preamble_wave(occasion, sent, bank["n_rb"][car],
                            preamble_power(frame_alpha(lock, bank, alpha), sent["level_db"]))
        where = (occasion["start"] + sent["delay"] + np.arange(pre.size)) % rm.FRAME_TS
        for ant in range(rm.N_ANT):
            wave[ant, where] += np.exp(1j * sent["phases"][ant]) * pre


def periodic_frame(stim, rng, case, level_lsb, modulation):
    """ADC samples of one frame from S0, (FRAME_ADC, antennas, 2)."""
    lock = case.locks[0]
    bank = lock["banks"][0]
    alpha = level_lsb / np.sqrt(12.0 * sum(bank["n_rb"]))
    stim.alpha[0] = alpha
    taps = upsampler()
    guard = UP_TAPS // rm.ADC_PER_TS + 8
    n = np.arange(rm.FRAME_ADC)
    total = np.zeros((rm.FRAME_ADC, rm.N_ANT), dtype=np.complex128)
    for car in range(rm.N_CAR):
        wave = baseband(stim, rng, 0, lock, car, 0, rm.FRAME_TS, alpha, modulation)
        add_periodic_preambles(stim, case, car, wave, alpha)
        wrapped = np.concatenate((wave[:, -guard:], wave, wave[:, :guard]), axis=1)
        mix = np.exp(2j * np.pi * rm.nco_phase(lock, car, n) / rm.PHASE_MOD)
        first = guard * rm.ADC_PER_TS
        for ant in range(rm.N_ANT):
            up = resample_poly(wrapped[ant], rm.ADC_PER_TS, 1, window=taps)
            total[:, ant] += up[first:first + rm.FRAME_ADC] * mix
    iq = np.empty((rm.FRAME_ADC, rm.N_ANT, 2), dtype=np.int64)
    iq[:, :, 0] = np.clip(np.round(total.real), -32768, 32767)
    iq[:, :, 1] = np.clip(np.round(total.imag), -32768, 32767)
    return iq


def periodic_saturation(case, iq):
    """expect_saturation over the symbols and repetitions the model computes."""
    adc = rm.driven_adc(case, iq[:, :, 0] + 1j * iq[:, :, 1])
    model = rm.RxModel(case, adc)
    counters = case.data["expect_counters"]
    if model.stream_peak() > SAT_NEAR_DDC:
        counters.pop("sat_ddc", None)
    for symbol in case.symbols:
        if symbol["frame"] > 1:
            continue
        for ant in range(rm.N_ANT):
            peak = np.abs(rm.interleave(model.bins(symbol, ant))).max()
            if peak > SAT_NEAR_FFT:
                counters.pop("sat_fft", None)
            if symbol["comp"] and peak > SAT_NEAR_PACK:
                counters.pop("sat_pack", None)
    for rep in case.data.get("prach", []):
        if rep["frame"] > 1:
            continue
        for ant in range(rm.N_ANT):
            if np.abs(rm.interleave(model.prach_capture(rep, ant))).max() > SAT_NEAR_PRACH:
                counters.pop("sat_prach", None)
            if np.abs(rm.interleave(model.prach_bins(rep, ant))).max() > SAT_NEAR_FFT:
                counters.pop("sat_fft", None)


def generate_periodic(rundir, seed, test, keys):
    frames = keys["frames"]
    flags = name_flags(test)
    refused = [k for k in PERIODIC_REFUSED_KEYS if keys.get(k)] + sorted(flags & {"relock", "cadence"})
    if refused:
        raise rm.RxError("a frame-periodic case takes no %s" % ", ".join(refused))
    if frames < 2:
        raise rm.RxError("frames %d: a frame-periodic case runs two frames or more" % frames)
    rng = np.random.default_rng([seed, zlib.crc32(test.encode())])
    level = keys.get("level", LEVEL_DBFS)
    level_lsb = FULL_SCALE_LSB * 10 ** (level / 20)
    modulation = keys.get("modulation", "mixed")
    margin = keys.get("margin", LATENCY_MARGIN)
    stim = Stimulus()
    regs = rm.register_map()
    kind, fixed = prach_kind(test, keys)
    if kind == "x2":
        raise rm.RxError("the X2 case changes its settings, so it is not frame-periodic")
    prach_margin = 0
    if kind:
        prach_rng = np.random.default_rng([seed, zlib.crc32(test.encode()), 1])
        if kind == "load":
            flags.add("full")
        formats = draw_formats(prach_rng, kind, fixed, keys)
        bank_keys = prach_bank_keys(prach_rng, kind, formats, keys)
        rel_db = keys.get("prach_level", float(prach_rng.uniform(*PRACH_LEVEL_DB)))
        prach_margin = keys.get("prach_margin", PRACH_LATENCY_MARGIN)
    else:
        prach_rng = None
        bank_keys = keys

    # SETTINGS
    phase = keys.get("adc_phase", int(rng.integers(0, 4)))
    if not 0 <= phase <= 3:
        raise rm.RxError("adc_phase %d outside 0..3" % phase)
    adc_first = ADC_START + phase
    pulse = keys.get("pulse", PULSE_FIRST + int(rng.integers(0, 1024)))
    bank, _ = draw_bank(rng, flags, bank_keys, level_lsb)
    for car in range(rm.N_CAR):
        if "freq%d" % car not in keys:
            bank["nco_freq"][car] = periodic_word(bank["nco_freq"][car])
    check_bank(bank)
    lock = lock_entry(rng, keys, pulse, phase, bank, True)
    if kind:
        prach_keys = dict(keys)
        for car in range(rm.N_CAR):
            prach_keys.setdefault("prach_even%d" % car, 0)
        draw_prach(prach_rng, kind, formats, prach_keys, bank, lock["sfn_init"], level_lsb, rel_db)
    run_cycles = lock["s0"] + frames * rm.FRAME_CYC + max(margin, prach_margin)

    rings = draw_rings(rng, [bank], keys, prach_rng)
    lock_line = (lock["s0"] - adc_first) // rm.CYC_PER_ADC
    data = {
        "test": test, "seed": seed, "run_cycles": run_cycles,
        "adc_first_cycle": adc_first, "adc_phase": phase, "adc_lines": lock_line + rm.FRAME_ADC,
        "adc_period": rm.FRAME_ADC,
        "pulse_cycles": [pulse], "resets": [], "locks": [lock], "rings": rings, "symbols": [],
        "expect_counters": {}, "latency_margin": margin, "level_dbfs": level,
        "modulation": modulation,
    }
    data["symbols"] = rm.expected_symbols([lock], run_cycles, margin)
    case = rm.Case(data)
    if kind:
        plan = rm.prach_plan([lock], run_cycles)
        periodic_occasions(plan, frames, lock["s0"])
        first = draw_preambles(prach_rng, case, [o for o in plan if o["frame"] == 0], rel_db)
        for occasion in plan:
            sent = first.get((0, occasion["car"], 0, occasion["subframe"]))
            if occasion["state"] != "skipped" and sent is not None:
                occasion.update(sent)
                stim.preambles[(0, occasion["car"], occasion["frame"], occasion["subframe"])] = sent
        data["prach_occasions"] = plan
        data["prach"] = rm.prach_repetitions([lock], plan, run_cycles, prach_margin)
        data["prach_margin"] = prach_margin
        if not any(r["required"] for r in data["prach"]):
            raise rm.RxError("no PRACH repetition is required within the run")
    counters = {name: 0 for name in rm.COUNTERS}
    for name in ("overrun", "ring_full", "slot_size", "bus_err"):
        del counters[name]  # the testbench's own model predicts these
    if kind:
        skipped = prach_skip_count(case, data["prach_occasions"])
        if skipped is None:
            del counters["prach_skip"]
        else:
            counters["prach_skip"] = skipped
    data["expect_counters"] = counters
    case = rm.Case(data)

    # REGISTER WRITES
    writes = [(regs["RX_REG_ADVANCE"], lock["advance"]), (regs["RX_REG_SFN_INIT"], lock["sfn_init"])]
    writes += rm.bank_writes(regs, bank)
    for ring, cfg in enumerate(rings):
        if cfg["run"]:
            writes += rm.ring_writes(regs, ring, cfg)
    sections = [(None, writes + [(regs["RX_REG_CTRL"], 1)])]

    # SAMPLES
    one = periodic_frame(stim, rng, case, level_lsb, modulation)
    iq = one[(np.arange(case.adc_lines) - lock_line) % rm.FRAME_ADC]
    periodic_saturation(case, iq)

    stim.case = case
    stim.iq = iq
    stim.sections = sections
    if rundir is not None:
        os.makedirs(rundir, exist_ok=True)
        case.save(rundir)
        write_tb(os.path.join(rundir, "tb.txt"), case)
        with open(os.path.join(rundir, "tb.txt"), "a") as handle:
            handle.write("adc_period %d\n" % case.data["adc_period"])
        rm.write_regs(os.path.join(rundir, "regs.txt"), sections)
        rm.write_adc(os.path.join(rundir, "adc.hex"), iq)
        rm.write_cadence(os.path.join(rundir, "cadence.txt"), [], [])
    return stim


# UPPTS WRITTEN ABOVE ITS LIMIT
# uppts_write=V (uppts_write_2 for the second lock) writes V to UPPTS in
# place of the lock's setting. The register stores values above 2 as 2, so
# the lock's bank, and with it every expected symbol, keeps the setting given
# by uppts (uppts_2).

UPPTS_WRITE_KEYS = {"uppts_write", "uppts_write_2"}
KEYS.update({key: int for key in UPPTS_WRITE_KEYS})


def generate_uppts_write(rundir, seed, test, keys):
    written = [keys.pop("uppts_write", None), keys.pop("uppts_write_2", None)]
    stim = generate(None, seed, test, keys)
    locks = stim.case.locks
    if written[1] is not None and len(locks) < 2:
        raise rm.RxError("uppts_write_2 needs a second lock")
    regs = rm.register_map()
    address = regs["RX_REG_UPPTS"]
    # the first section sets up lock 0, the last one sets up lock 1
    owners = {0: 0, len(stim.sections) - 1: len(locks) - 1}
    sections = []
    for index, (cycle, writes) in enumerate(stim.sections):
        lock = owners.get(index)
        value = written[lock] if lock is not None else None
        if value is not None:
            if not 0 <= value <= 3:
                raise rm.RxError("uppts_write %d outside the 2-bit field" % value)
            if min(value, 2) != locks[lock]["banks"][0]["uppts"]:
                raise rm.RxError("uppts_write %d stores as %d, lock %d expects uppts %d"
                                 % (value, min(value, 2), lock, locks[lock]["banks"][0]["uppts"]))
            writes = [(a, value if a == address else d) for a, d in writes]
        sections.append((cycle, writes))
    stim.sections = sections
    if rundir is not None:
        os.makedirs(rundir, exist_ok=True)
        stim.case.save(rundir)
        write_tb(os.path.join(rundir, "tb.txt"), stim.case)
        rm.write_regs(os.path.join(rundir, "regs.txt"), sections)
        rm.write_adc(os.path.join(rundir, "adc.hex"), stim.iq)
        rm.write_cadence(os.path.join(rundir, "cadence.txt"), stim.skips, stim.extras)
    return stim


# COMMIT WRITTEN EARLIER IN THE FRAME
# commit_sf=K writes the frame 1 settings and the commit request at the start
# of subframe K of frame 0 in place of subframe 9. The shadow then holds the
# new settings over the last 10 - K subframes of frame 0, which must still
# follow the frame 0 bank.

KEYS["commit_sf"] = int


def generate_commit_sf(rundir, seed, test, keys):
    subframe = keys.pop("commit_sf")
    if not keys.get("commit"):
        raise rm.RxError("commit_sf needs commit=1")
    if not 1 <= subframe <= 9:
        raise rm.RxError("commit_sf %d outside 1..9" % subframe)
    stim = generate(None, seed, test, keys)
    lock = stim.case.locks[0]
    at = lock["s0"] + subframe * rm.SUBFRAME_TS * rm.CYC_PER_TS
    if len(stim.sections) != 2 or stim.sections[1][0] is None:
        raise rm.RxError("commit_sf needs one commit section after the setup")
    stim.sections = [stim.sections[0], (at, stim.sections[1][1])]
    if rundir is not None:
        os.makedirs(rundir, exist_ok=True)
        stim.case.save(rundir)
        write_tb(os.path.join(rundir, "tb.txt"), stim.case)
        rm.write_regs(os.path.join(rundir, "regs.txt"), stim.sections)
        rm.write_adc(os.path.join(rundir, "adc.hex"), stim.iq)
        rm.write_cadence(os.path.join(rundir, "cadence.txt"), stim.skips, stim.extras)
    return stim


def summary(stim):
    case = stim.case
    lines = []
    for index, lock in enumerate(case.locks):
        bank = lock["banks"][0]
        lines.append("lock %d: pulse %d advance %d s0 %d sfn %d tdd 0x%05X uppts %d"
                     % (index, lock["pulse"], lock["advance"], lock["s0"], lock["sfn_init"],
                        bank["tdd_pattern"], bank["uppts"]))
        for car in range(rm.N_CAR):
            lines.append("  car %d: en %d rb %d comp %d cp 0x%03X shift 0x%03X adv %d nco 0x%08X"
                         " gain %s" % (car, bank["car_en"][car], bank["n_rb"][car],
                                       bank["comp"][car], bank["cp_mask"][car],
                                       bank["fft_shift"][car], bank["fft_adv"][car],
                                       bank["nco_freq"][car],
                                       " ".join("%04X" % g for g in bank["gain"][car])))
        if "prach_en" in bank:
            for car in range(rm.N_CAR):
                fields = (car, bank["prach_en"][car], bank["prach_format"][car],
                          bank["prach_mask"][car], bank["prach_even"][car],
                          bank["prach_nco"][car], bank["prach_shift"][car])
                lines.append("  prach %d: en %d format %d mask 0x%03X even %d nco 0x%08X"
                             " shift 0x%03X" % fields)
    for r in case.data.get("prach", []):
        fields = (r["lock"], r["car"], r["sfn"], r["subframe"], r["rep"], r["format"], r["root"],
                  r["cyclic_shift"], r["delay"], "" if r["required"] else " (optional)")
        lines.append("  occasion L%d car %d SFN %d sf %d rep %d format %d: root %d shift %d"
                     " delay %d Ts%s" % fields)
    required = sum(1 for s in case.symbols if s["required"])
    lines.append("run %d cycles, %d ADC lines, %d symbols (%d required), %d skips, %d extras"
                 % (case.run_cycles, case.adc_lines, len(case.symbols), required,
                    len(stim.skips), len(stim.extras)))
    return "\n".join(lines)


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    if len(argv) < 3:
        print("usage: rx_stim.py RUNDIR SEED TESTNAME [key=value ...]")
        return 2
    ignored = []
    try:
        stim = generate(argv[0], int(argv[1], 0), argv[2], parse_overrides(argv[3:], ignored))
    except (rm.RxError, ValueError) as error:
        print("rx_stim: %s" % error)
        return 1
    if ignored:
        print("settings left to the testbench: %s" % " ".join(ignored))
    print(summary(stim))
    return 0


if __name__ == "__main__":
    sys.exit(main())

