import json
import os
import re
import sys

import numpy as np
from scipy.signal import resample_poly

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import tba_model as tm  # noqa: E402

import ddc_coef  # noqa: E402
import prach_coef  # noqa: E402

# NUMEROLOGY
CYC_PER_ADC = 4
ADC_PER_TS = 4
CYC_PER_TS = CYC_PER_ADC * ADC_PER_TS
FRAME_TS = tm.FRAME_TS
SUBFRAME_TS = tm.SUBFRAME_TS
FRAME_ADC = FRAME_TS * ADC_PER_TS
FRAME_CYC = FRAME_TS * CYC_PER_TS
NFFT = tm.NFFT
N_CAR = tm.N_CAR
N_ANT = tm.N_ANT
N_SUBFRAME = tm.N_SUBFRAME
N_RING = 4
PHASE_MOD = tm.PHASE_MOD
RX_ADVANCE_MAX = FRAME_CYC - 8192
RX_FLUSH_DRAIN = 1024
STREAM_RATE = 30.72e6
RB_COUNTS = (6, 15, 25, 50, 75, 100)

SF_D, SF_S, SF_U = 0, 1, 2
FDD_PATTERN = sum(SF_U << (2 * sf) for sf in range(N_SUBFRAME))

HDR_BYTES = 64
HDR_WORDS = 16
RB_BYTES_COMP = 28
RB_BYTES_IQ = 48
BEAT_BYTES = 16
MANT_MIN, MANT_MAX = -256, 255

# rx_evt_t bits, LSB first, as the counters are laid out
COUNTERS = ("pulse_err", "cadence", "sat_ddc", "sat_prach", "sat_fft", "sat_pack",
            "overrun", "ring_full", "slot_size", "bus_err", "prach_skip")

# PRACH formats: CP and sequence in Ts, repetitions, decimation to the
# capture rate, sequence length and subcarrier spacing
PRACH_FORMATS = {
    0: {"cp": 3168, "seq": 24576, "reps": 1, "decim": 24, "n_zc": 839, "spacing": 1250.0},
    1: {"cp": 21024, "seq": 24576, "reps": 1, "decim": 24, "n_zc": 839, "spacing": 1250.0},
    2: {"cp": 6240, "seq": 24576, "reps": 2, "decim": 24, "n_zc": 839, "spacing": 1250.0},
    3: {"cp": 21024, "seq": 24576, "reps": 2, "decim": 24, "n_zc": 839, "spacing": 1250.0},
    4: {"cp": 448, "seq": 4096, "reps": 1, "decim": 4, "n_zc": 139, "spacing": 7500.0},
}
PRACH_CAPTURE = 1024
PRACH_SHORT_START = SUBFRAME_TS - 4832  # first CP sample of format 4 in its S subframe
PRACH_TAKE_GAP = 240  # Ts after the previous sequence from which an occasion is always taken
PRACH_BYTES_PER_BIN = 4
PRACH_SETTINGS = ("prach_en", "prach_format", "prach_even", "prach_mask", "prach_nco",
                  "prach_shift")

PKG_PATH = os.path.join(ROOT, "rtl", "tba_rx_pkg.sv")


class RxError(Exception):
    pass


# REGISTER MAP


def register_map(path=PKG_PATH):
    """Byte offsets of the register map, read from the package."""
    pattern = re.compile(r"localparam\s+logic\s*\[AXIL_ADDR_W-1:0\]\s+(\w+)\s*=\s*12'h([0-9A-Fa-f]+)")
    regs = {}
    with open(path) as handle:
        for line in handle:
            found = pattern.search(line)
            if found:
                regs[found.group(1)] = int(found.group(2), 16)
    needed = ("RX_REG_CTRL", "RX_REG_ADVANCE", "RX_REG_SFN_INIT", "RX_REG_TDD_PATTERN",
              "RX_REG_UPPTS", "RX_REG_CAR_BASE", "RX_REG_CAR_STRIDE", "RX_CAR_CTRL",
              "RX_CAR_CP_MASK", "RX_CAR_FFT_SHIFT", "RX_CAR_FFT_ADV", "RX_CAR_NCO_FREQ",
              "RX_CAR_GAIN0", "RX_REG_RING_BASE", "RX_REG_RING_STRIDE", "RXR_BASE_LO",
              "RXR_BASE_HI", "RXR_SLOTS", "RXR_SLOT_STRIDE", "RXR_BLOCK_STRIDE", "RXR_CTRL",
              "RX_REG_CNT_BASE", "RX_CAR_PRACH_CTRL", "RX_CAR_PRACH_NCO",
              "RX_CAR_PRACH_SHIFT")
    missing = [name for name in needed if name not in regs]
    if missing:
        raise RxError("%s: no offset for %s" % (path, " ".join(missing)))
    return regs


def car_reg(regs, car, name):
    return regs["RX_REG_CAR_BASE"] + car * regs["RX_REG_CAR_STRIDE"] + regs[name]


def ring_reg(regs, ring, name):
    return regs["RX_REG_RING_BASE"] + ring * regs["RX_REG_RING_STRIDE"] + regs[name]


def bank_writes(regs, bank):
    """(address, data) writes that set every shadowed setting of a bank."""
    writes = [(regs["RX_REG_TDD_PATTERN"], bank["tdd_pattern"]),
              (regs["RX_REG_UPPTS"], bank["uppts"])]
    for car in range(N_CAR):
        ctrl = int(bank["car_en"][car]) | (bank["n_rb"][car] << 8) | (int(bank["comp"][car]) << 16)
        writes += [
            (car_reg(regs, car, "RX_CAR_CTRL"), ctrl),
            (car_reg(regs, car, "RX_CAR_CP_MASK"), bank["cp_mask"][car]),
            (car_reg(regs, car, "RX_CAR_FFT_SHIFT"), bank["fft_shift"][car]),
            (car_reg(regs, car, "RX_CAR_FFT_ADV"), bank["fft_adv"][car]),
            (car_reg(regs, car, "RX_CAR_NCO_FREQ"), bank["nco_freq"][car]),
        ]
        for ant in range(N_ANT):
            writes.append((car_reg(regs, car, "RX_CAR_GAIN0") + 4 * ant, bank["gain"][car][ant]))
        if "prach_en" in bank:
            writes += [
                (car_reg(regs, car, "RX_CAR_PRACH_CTRL"), prach_ctrl(bank, car)),
                (car_reg(regs, car, "RX_CAR_PRACH_NCO"), bank["prach_nco"][car]),
                (car_reg(regs, car, "RX_CAR_PRACH_SHIFT"), bank["prach_shift"][car]),
            ]
    return writes


def prach_ctrl(bank, car):
    return (int(bank["prach_en"][car]) | (bank["prach_format"][car] & 7) << 1
            | int(bank["prach_even"][car]) << 4 | (bank["prach_mask"][car] & 0x3FF) << 16)


def ring_writes(regs, ring, cfg):
    writes = [
        (ring_reg(regs, ring, "RXR_BASE_LO"), cfg["base"] & 0xFFFFFFFF),
        (ring_reg(regs, ring, "RXR_BASE_HI"), cfg["base"] >> 32),
        (ring_reg(regs, ring, "RXR_SLOTS"), cfg["slots"]),
        (ring_reg(regs, ring, "RXR_SLOT_STRIDE"), cfg["slot_stride"]),
        (ring_reg(regs, ring, "RXR_BLOCK_STRIDE"), cfg["block_stride"]),
    ]
    if cfg["run"]:
        writes.append((ring_reg(regs, ring, "RXR_CTRL"), 1))
    return writes


def write_regs(path, sections):
    """sections: list of (cycle or None, [(address, data)]), the first with None."""
    with open(path, "w") as handle:
        for cycle, writes in sections:
            if cycle is not None:
                handle.write("@cycle %d\n" % cycle)
            for address, data in writes:
                handle.write("%03X %08X\n" % (address, data & 0xFFFFFFFF))


def read_regs(path):
    sections = [(None, [])]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            tokens = line.split()
            where = "%s:%d" % (path, number)
            if tokens[0] == "@cycle" and len(tokens) == 2 and tokens[1].isdigit():
                cycle = int(tokens[1])
                if sections[-1][0] is not None and cycle <= sections[-1][0]:
                    raise RxError("%s: @cycle sections must ascend" % where)
                sections.append((cycle, []))
                continue
            try:
                if len(tokens) != 2:
                    raise ValueError
                sections[-1][1].append((int(tokens[0], 16), int(tokens[1], 16)))
            except ValueError:
                raise RxError("%s: unparsed line" % where) from None
    return sections


# FRAME STRUCTURE


def symbol_layout(ext):
    """(symbol, start in the subframe, CP length) of every symbol of a subframe."""
    out = []
    offset = 0
    for symbol in range(12 if ext else 14):
        if ext:
            cp = 512
        else:
            cp = 160 if symbol in (0, 7) else 144
        out.append((symbol, offset, cp))
        offset += cp + NFFT
    return out


def sf_type(bank, subframe):
    return (bank["tdd_pattern"] >> (2 * subframe)) & 3


def cp_ext(bank, car, subframe):
    return (bank["cp_mask"][car] >> subframe) & 1 == 1


def received_layout(bank, car, subframe):
    """Symbols of a carrier received in a subframe under a bank."""
    if not bank["car_en"][car]:
        return []
    layout = symbol_layout(cp_ext(bank, car, subframe))
    kind = sf_type(bank, subframe)
    if kind in (SF_U, 3):
        return layout
    if kind == SF_S and bank["uppts"]:
        return layout[-bank["uppts"]:]
    return []


def shift_count(fft_shift):
    return bin(fft_shift & 0x7FF).count("1")


def block_bytes(n_rb, comp):
    return n_rb * (RB_BYTES_COMP if comp else RB_BYTES_IQ)


def padded(size):
    return -(-size // BEAT_BYTES) * BEAT_BYTES


# CASE


class Case:
    """case.json of a run folder."""

    def __init__(self, data):
        self.data = data
        self.test = data["test"]
        self.seed = data["seed"]
        self.run_cycles = data["run_cycles"]
        self.adc_first_cycle = data["adc_first_cycle"]
        self.adc_lines = data["adc_lines"]
        self.locks = data["locks"]
        self.rings = data["rings"]
        self.symbols = data["symbols"]
        self.expect_counters = data["expect_counters"]
        self.latency_margin = data["latency_margin"]
        for lock in self.locks:
            if (lock["s0"] - self.adc_first_cycle) % CYC_PER_ADC:
                raise RxError("s0 %d off the ADC slots" % lock["s0"])
            lock["banks"].sort(key=lambda b: b["frame"])
            if lock["banks"][0]["frame"] != 0:
                raise RxError("a lock's first bank must be frame 0")

    @staticmethod
    def load(rundir):
        with open(os.path.join(rundir, "case.json")) as handle:
            return Case(json.load(handle))

    def save(self, rundir):
        with open(os.path.join(rundir, "case.json"), "w") as handle:
            json.dump(self.data, handle, indent=1)
            handle.write("\n")

    def bank(self, lock, frame):
        return bank_of(self.locks[lock], frame)

    def lock_line(self, lock):
        """adc.hex line of ADC sample 0 (the frame start S0) of a lock."""
        return (self.locks[lock]["s0"] - self.adc_first_cycle) // CYC_PER_ADC


def first_slot_at(cycle, phase):
    return cycle + (phase - cycle) % CYC_PER_ADC


def lock_s0(pulse, advance, phase):
    return first_slot_at(pulse + FRAME_CYC - advance, phase)


def lock_end(lock, run_cycles):
    """Cycle of the relock or reset that ends a lock, else the run end."""
    for key in ("relock_cycle", "reset_cycle"):
        if lock.get(key) is not None:
            return lock[key]
    return run_cycles


def expected_symbols(locks, run_cycles, margin):
    """Every symbol whose window ends before its lock ends, in time order.

    A symbol is required when its slot has `margin` cycles to be published
    before the run end, the relock or the reset, else optional.
    """
    out = []
    for index, lock in enumerate(locks):
        limit = lock_end(lock, run_cycles)
        frame = 0
        while lock["s0"] + frame * FRAME_CYC < limit:
            bank = bank_of(lock, frame)
            for subframe in range(N_SUBFRAME):
                for car in range(N_CAR):
                    for symbol, offset, cp in received_layout(bank, car, subframe):
                        start = subframe * SUBFRAME_TS + offset + cp - bank["fft_adv"][car]
                        first = lock["s0"] + CYC_PER_TS * (frame * FRAME_TS + start)
                        last = first + CYC_PER_TS * (NFFT - 1)
                        if last >= limit:
                            continue
                        out.append({
                            "lock": index, "car": car, "frame": frame,
                            "sfn": (lock["sfn_init"] + frame) % 1024,
                            "subframe": subframe, "symbol": symbol,
                            "cp_ext": int(cp_ext(bank, car, subframe)),
                            "n_rb": bank["n_rb"][car], "comp": int(bank["comp"][car]),
                            "fft_shift": bank["fft_shift"][car], "win_start": start,
                            "first_cycle": first, "last_cycle": last,
                            "required": last + margin <= limit,
                        })
            frame += 1
    out.sort(key=lambda s: (s["first_cycle"], s["car"]))
    return out


def bank_of(lock, frame):
    chosen = lock["banks"][0]
    for bank in lock["banks"]:
        if frame >= bank["frame"]:
            chosen = bank
    return chosen


# ADC FILES


def write_adc(path, iq):
    """iq: int array (lines, antennas, 2) of I and Q."""
    words = (iq[:, :, 0].astype(np.int64) & 0xFFFF) | ((iq[:, :, 1].astype(np.int64) & 0xFFFF) << 16)
    with open(path, "w") as handle:
        for row in words:
            handle.write("%08x%08x%08x%08x\n" % (row[3], row[2], row[1], row[0]))


def read_adc(path):
    """adc.hex as a complex array (lines, antennas) in LSB."""
    with open(path) as handle:
        lines = [line.strip() for line in handle]
    lines = [line for line in lines if line and not line.startswith("#")]
    if not lines:
        raise RxError("%s: no samples" % path)
    bad = [n for n, line in enumerate(lines) if len(line) != 32]
    if bad:
        raise RxError("%s: line %d is not 32 hex digits" % (path, bad[0] + 1))
    try:
        raw = np.array([[int(line[8 * (3 - a):8 * (4 - a)], 16) for a in range(N_ANT)]
                        for line in lines], dtype=np.int64)
    except ValueError:
        raise RxError("%s: bad hex digit" % path) from None
    i = (raw & 0xFFFF).astype(np.uint16).view(np.int16).astype(np.float64)
    q = ((raw >> 16) & 0xFFFF).astype(np.uint16).view(np.int16).astype(np.float64)
    return i + 1j * q


def write_cadence(path, skips, extras):
    with open(path, "w") as handle:
        for line in sorted(skips):
            handle.write("skip %d\n" % line)
        for line, delay in sorted(extras):
            handle.write("extra %d %d\n" % (line, delay))


def read_cadence(path):
    skips, extras = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            tokens = line.split()
            try:
                if tokens[0] == "skip" and len(tokens) == 2:
                    skips.append(int(tokens[1]))
                elif tokens[0] == "extra" and len(tokens) == 3 and 1 <= int(tokens[2]) <= 3:
                    extras.append((int(tokens[1]), int(tokens[2])))
                else:
                    raise ValueError
            except ValueError:
                raise RxError("%s:%d: unparsed line" % (path, number)) from None
    return skips, extras


# NCO, DDC AND FFT


def nco_phase(lock, car, n):
    """Phase words of ADC samples n of a lock: 0 before S0, then the sum of the
    frequency words of the earlier samples, each from its own frame's bank."""
    n = np.asarray(n, dtype=np.int64)
    out = np.zeros(n.shape, dtype=np.int64)
    frames = np.floor_divide(n, FRAME_ADC)
    mask = np.uint64(PHASE_MOD - 1)
    for frame in np.unique(frames):
        frame = int(frame)
        if frame < 0:
            continue
        sel = frames == frame
        start = sum(FRAME_ADC * bank_of(lock, f)["nco_freq"][car] for f in range(frame))
        freq = bank_of(lock, frame)["nco_freq"][car] % PHASE_MOD
        steps = (n[sel] - frame * FRAME_ADC).astype(np.uint64)
        value = (steps * np.uint64(freq) + np.uint64(start % PHASE_MOD)) & mask
        out[sel] = value.astype(np.int64)
    return out


def decimate(y):
    """Both half-band decimators, sample 0 of y at an ADC index divisible by four."""
    u = resample_poly(y, 1, 2, window=ddc_coef.h1())
    return resample_poly(u, 1, 2, window=ddc_coef.h2())


def rotation():
    return np.exp(-1j * np.pi * np.arange(NFFT) / NFFT)


def subcarrier_bins(n_rb):
    return (np.arange(12 * n_rb) - 6 * n_rb) % NFFT


def window_bins(window, n_rb, fft_shift):
    """Bins of subcarriers 0 to 12N - 1 of one window, in LSB."""
    spectrum = np.fft.fft(window * rotation()) / (1 << shift_count(fft_shift))
    return spectrum[subcarrier_bins(n_rb)]


class RxModel:
    """Stream samples and symbol bins in double precision from the ADC samples driven."""

    def __init__(self, case, adc, skips=()):
        self.case = case
        self.adc = np.array(adc, dtype=np.complex128)
        if len(skips):
            self.adc[np.asarray(sorted(skips), dtype=np.int64)] = 0
        self.streams = {}

    def stream(self, lock, car, ant):
        """(first Ts index, 30.72 Msps samples after gain) of one stream of a lock."""
        key = (lock, car, ant)
        if key not in self.streams:
            origin = self.case.lock_line(lock)
            first = -origin
            start = first - first % ADC_PER_TS
            x = np.concatenate((np.zeros(first - start), self.adc[:, ant]))
            n = np.arange(start, start + x.size)
            y = x * np.exp(-2j * np.pi * nco_phase(self.case.locks[lock], car, n) / PHASE_MOD)
            v = decimate(y)
            j0 = start // ADC_PER_TS
            frames = np.floor_divide(np.arange(j0, j0 + v.size), FRAME_TS)
            gains = np.array([self.case.bank(lock, max(int(f), 0))["gain"][car][ant]
                              for f in range(int(frames.min()), int(frames.max()) + 1)],
                             dtype=np.float64) / tm.U15
            v = v * gains[frames - frames.min()]
            v = np.clip(v.real, -32768, 32767) + 1j * np.clip(v.imag, -32768, 32767)
            self.streams[key] = (j0, v)
        return self.streams[key]

    def stream_peak(self):
        """Largest I or Q of any stream sample of any lock, LSB."""
        peak = 0.0
        for lock in range(len(self.case.locks)):
            for car in range(N_CAR):
                for ant in range(N_ANT):
                    v = self.stream(lock, car, ant)[1]
                    peak = max(peak, float(np.abs(v.real).max()), float(np.abs(v.imag).max()))
        return peak

    def window(self, symbol, ant, shift=0):
        j0, v = self.stream(symbol["lock"], symbol["car"], ant)
        start = symbol["frame"] * FRAME_TS + symbol["win_start"] + shift - j0
        if start < 0:
            raise RxError("window starts before the first ADC sample")
        out = np.zeros(NFFT, dtype=np.complex128)
        part = v[start:start + NFFT]
        out[:part.size] = part
        return out

    def bins(self, symbol, ant, shift=0):
        """Bins of subcarriers 0 to 12N - 1 of a symbol on an antenna, in LSB.

        shift moves the window by whole stream samples (self-tests only).
        """
        return window_bins(self.window(symbol, ant, shift), symbol["n_rb"], symbol["fft_shift"])

    def prach_stream(self, rep, ant):
        """Stream samples of a repetition's occasion from its first CP sample on."""
        j0, v = self.stream(rep["lock"], rep["car"], ant)
        start = rep["frame"] * FRAME_TS + rep["start"] - j0
        if start < 0:
            raise RxError("occasion starts before the first ADC sample")
        out = np.zeros(prach_span(rep), dtype=np.complex128)
        part = v[start:start + out.size]
        out[:part.size] = part
        return out

    def prach_decimated(self, rep, ant):
        key = ("prach", rep["lock"], rep["car"], rep["frame"], rep["subframe"], ant)
        if key not in self.streams or self.streams[key].size < prach_span(rep):
            y = prach_mix(self.prach_stream(rep, ant), rep["nco_freq"])
            self.streams[key] = prach_decimate(y, rep["format"])
        return self.streams[key]

    def prach_capture(self, rep, ant, shift=0):
        """The 1,024 capture samples of a repetition, saturated, in LSB.

        shift moves the capture by whole capture samples (self-tests only).
        """
        w = self.prach_decimated(rep, ant)
        first = prach_first_capture(rep, shift)
        if first < 0 or first + PRACH_CAPTURE > w.size:
            raise RxError("capture outside the modelled span")
        return saturate(w[first:first + PRACH_CAPTURE])

    def prach_bins(self, rep, ant, shift=0):
        """Bins -419 to 419 (format 4: -69 to 69) of a repetition, in LSB."""
        scale = 1 << shift_count(rep["fft_shift"])
        spectrum = np.fft.fft(self.prach_capture(rep, ant, shift)) / scale
        return spectrum[prach_bin_index(rep["format"])]


def ddc_response(freq_hz):
    """Complex gain of both decimators at a baseband frequency (model self-tests)."""
    h1 = ddc_coef.h1()
    h2 = ddc_coef.h2()
    w1 = 2 * np.pi * np.asarray(freq_hz) / 122.88e6
    w2 = 2 * np.pi * np.asarray(freq_hz) / 61.44e6
    k1 = np.arange(h1.size) - (h1.size - 1) // 2
    k2 = np.arange(h2.size) - (h2.size - 1) // 2
    return (np.exp(-1j * np.outer(w1, k1)) @ h1) * (np.exp(-1j * np.outer(w2, k2)) @ h2)


# PRACH OCCASIONS


def prach_format(bank, car):
    """Format table entry of the carrier's PRACH in a bank, None when it has no occasion."""
    if "prach_en" not in bank or not bank["prach_en"][car]:
        return None
    if bank["prach_format"][car] not in PRACH_FORMATS:
        return None
    if not bank["car_en"][car] or bank["n_rb"][car] not in range(6, 101):
        return None
    return PRACH_FORMATS[bank["prach_format"][car]]


def prach_start(bank, car, sfn, subframe):
    """Ts in the frame of the first CP sample of the carrier's occasion in a
    subframe, or None."""
    if prach_format(bank, car) is None:
        return None
    if not (bank["prach_mask"][car] >> subframe) & 1:
        return None
    if bank["prach_even"][car] and sfn % 2:
        return None
    kind = sf_type(bank, subframe)
    if bank["prach_format"][car] == 4:
        if kind == SF_S and min(bank["uppts"], 2) == 2:
            return subframe * SUBFRAME_TS + PRACH_SHORT_START
        return None
    if kind in (SF_U, 3):
        return subframe * SUBFRAME_TS
    return None


def prach_plan(locks, run_cycles):
    """Every occasion whose record comes before its lock ends, in time order.

    An occasion is taken, skipped (it starts before the carrier's previous
    occasion has ended its last sequence) or undecided (it starts less than
    PRACH_TAKE_GAP Ts after that end, where the design may do either).
    """
    out = []
    for index, lock in enumerate(locks):
        limit = lock_end(lock, run_cycles)
        found = []
        frame = 0
        while lock["s0"] + frame * FRAME_CYC < limit:
            bank = bank_of(lock, frame)
            sfn = (lock["sfn_init"] + frame) % 1024
            for subframe in range(N_SUBFRAME):
                for car in range(N_CAR):
                    start = prach_start(bank, car, sfn, subframe)
                    if start is None:
                        continue
                    first = lock["s0"] + CYC_PER_TS * (frame * FRAME_TS + start)
                    if first >= limit:
                        continue
                    fmt = PRACH_FORMATS[bank["prach_format"][car]]
                    length = fmt["cp"] + fmt["reps"] * fmt["seq"]
                    found.append({
                        "lock": index, "car": car, "frame": frame, "sfn": sfn,
                        "subframe": subframe, "format": bank["prach_format"][car],
                        "start": start, "seq_start": start + fmt["cp"],
                        "nco_freq": bank["prach_nco"][car], "fft_shift": bank["prach_shift"][car],
                        "first_cycle": first, "end_cycle": first + CYC_PER_TS * (length - 1),
                    })
            frame += 1
        found.sort(key=lambda o: (o["first_cycle"], o["car"]))
        ends = [None] * N_CAR  # cycle after the last sequence sample of the running occasion
        for occasion in found:
            end = ends[occasion["car"]]
            if end is not None and occasion["first_cycle"] < end:
                occasion["state"] = "skipped"
                continue
            if end is not None and occasion["first_cycle"] < end + CYC_PER_TS * PRACH_TAKE_GAP:
                occasion["state"] = "undecided"
            else:
                occasion["state"] = "taken"
            ends[occasion["car"]] = occasion["end_cycle"] + CYC_PER_TS
        out += found
    return out


def prach_repetitions(locks, occasions, run_cycles, margin):
    """Expected PRACH slots: one per repetition of every occasion that is
    taken or undecided, if its last sequence sample comes before its lock ends.

    A repetition is required when it is taken and its slot has `margin` cycles
    to be published before the lock ends.
    """
    out = []
    for occasion in occasions:
        if occasion["state"] == "skipped":
            continue
        limit = lock_end(locks[occasion["lock"]], run_cycles)
        fmt = PRACH_FORMATS[occasion["format"]]
        for rep in range(fmt["reps"]):
            first = occasion["first_cycle"] + CYC_PER_TS * (fmt["cp"] + rep * fmt["seq"])
            last = first + CYC_PER_TS * (fmt["seq"] - 1)
            if last >= limit:
                continue
            entry = dict(occasion, rep=rep, first_cycle=first, last_cycle=last)
            del entry["end_cycle"]
            entry["required"] = occasion["state"] == "taken" and last + margin <= limit
            out.append(entry)
    out.sort(key=lambda r: (r["first_cycle"], r["car"]))
    return out


def prach_half(fmt_number):
    return (PRACH_FORMATS[fmt_number]["n_zc"] - 1) // 2


def prach_bin_index(fmt_number):
    """1024-point DFT index of the returned bins -419 to 419 (-69 to 69), in order."""
    half = prach_half(fmt_number)
    return np.arange(-half, half + 1) % PRACH_CAPTURE


def prach_block_bytes(fmt_number):
    return PRACH_FORMATS[fmt_number]["n_zc"] * PRACH_BYTES_PER_BIN


def prach_nco_word(freq_hz):
    """PRACH_NCO that moves a stream frequency to 0 Hz."""
    return int(round(freq_hz / STREAM_RATE * PHASE_MOD)) % PHASE_MOD


# ZADOFF-CHU SEQUENCES (TS 36.211 5.7.2)


def zc_root(u, n_zc):
    """x_u(n) = exp(-j pi u n (n + 1) / N_ZC), the exponent reduced exactly."""
    n = np.arange(n_zc, dtype=np.int64)
    turns = (u * n * (n + 1)) % (2 * n_zc)
    return np.exp(-1j * np.pi * turns / n_zc)


def zc_sequence(u, n_zc, shift):
    """x_u,v(n) = x_u((n + C_v) mod N_ZC)."""
    return zc_root(u, n_zc)[(np.arange(n_zc) + shift) % n_zc]


def zc_spectrum(u, n_zc, shift=0):
    """Preamble subcarrier values x_u,v(n) transformed by the N_ZC-point DFT."""
    return np.fft.fft(zc_sequence(u, n_zc, shift))


# PRACH MODEL


def prach_mix(x, freq):
    """The occasion's NCO, phase 0 at x[0] (the first CP sample)."""
    steps = np.arange(x.size, dtype=np.uint64)
    phase = (steps * np.uint64(freq % PHASE_MOD)) & np.uint64(PHASE_MOD - 1)
    return x * np.exp(-2j * np.pi * phase.astype(np.float64) / PHASE_MOD)


def prach_decimate(y, fmt_number):
    """Half-bands to 7.68 Msps, then h6 to 1.28 Msps for formats 0 to 3.
    Output i is the centred filter output at y index 4i (format 4) or 24i."""
    hb = prach_coef.hb()
    v = resample_poly(resample_poly(y, 1, 2, window=hb), 1, 2, window=hb)
    if PRACH_FORMATS[fmt_number]["decim"] == 4:
        return v
    return resample_poly(v, 1, 6, window=prach_coef.h6())


def prach_span(rep):
    """Stream samples of an occasion the model reads for a repetition, from
    the first CP sample on."""
    fmt = PRACH_FORMATS[rep["format"]]
    half = prach_coef.CHAIN_HALF_LONG if fmt["decim"] == 24 else prach_coef.CHAIN_HALF_SHORT
    return fmt["cp"] + (rep["rep"] + 1) * fmt["seq"] + half + fmt["decim"]


def prach_first_capture(rep, shift=0):
    """Index in the decimated output of capture sample 0 of a repetition."""
    fmt = PRACH_FORMATS[rep["format"]]
    return (fmt["cp"] + rep["rep"] * fmt["seq"]) // fmt["decim"] + shift


def saturate(values):
    return np.clip(values.real, -32768, 32767) + 1j * np.clip(values.imag, -32768, 32767)


# COMPRESSION


def compress_rb(values):
    """Exponent and 24 mantissas of one RB by the grid store's rule."""
    v = np.asarray(values, dtype=np.int64)
    for e in range(8):
        m = v if e == 0 else (v + (1 << (e - 1))) >> e
        if m.min() >= MANT_MIN and m.max() <= MANT_MAX:
            return e, m
    return 7, np.clip((v + 64) >> 7, MANT_MIN, MANT_MAX)


def decompress_rb(e, mantissas):
    return np.asarray(mantissas, dtype=np.int64) << e


def exponent_of(values):
    return compress_rb(values)[0]


def pack_rb_comp(e, mantissas):
    field = 0
    for index, m in enumerate(mantissas):
        field |= (int(m) & 0x1FF) << (9 * index)
    return bytes([e]) + field.to_bytes(27, "little")


def unpack_rb_comp(data):
    field = int.from_bytes(data[1:28], "little")
    m = np.array([(field >> (9 * i)) & 0x1FF for i in range(24)], dtype=np.int64)
    return data[0], np.where(m >= 256, m - 512, m)


def pack_rb_iq(values):
    out = bytearray()
    for k in range(12):
        word = (int(values[2 * k]) & 0xFFFF) | ((int(values[2 * k + 1]) & 0xFFFF) << 16)
        out += word.to_bytes(4, "little")
    return bytes(out)


def unpack_rb_iq(data):
    words = np.frombuffer(data, dtype="<u4").astype(np.int64)
    i = (words & 0xFFFF).astype(np.uint16).view(np.int16)
    q = (words >> 16).astype(np.uint16).view(np.int16)
    out = np.empty(24, dtype=np.int64)
    out[0::2] = i
    out[1::2] = q
    return out


def interleave(bins):
    """Complex bins to I, Q, I, Q, ... values."""
    out = np.empty(2 * len(bins), dtype=np.float64)
    out[0::2] = np.real(bins)
    out[1::2] = np.imag(bins)
    return out


def quantize(bins):
    """Round half to even and saturate to 16 bits, as I and Q values."""
    return np.clip(np.round(interleave(bins)), -32768, 32767).astype(np.int64)


def pack_prach_block(values):
    """Block bytes of one antenna's PRACH bins, I and Q words in bin order."""
    words = (np.asarray(values[0::2], dtype=np.int64) & 0xFFFF) | (
        (np.asarray(values[1::2], dtype=np.int64) & 0xFFFF) << 16)
    out = words.astype("<u4").tobytes()
    return out + bytes(padded(len(out)) - len(out))


def unpack_prach_block(data, count):
    """I, Q, I, Q, ... values of the first `count` bins of a PRACH block."""
    words = np.frombuffer(data[:PRACH_BYTES_PER_BIN * count], dtype="<u4").astype(np.int64)
    out = np.empty(2 * words.size, dtype=np.int64)
    out[0::2] = (words & 0xFFFF).astype(np.uint16).view(np.int16)
    out[1::2] = (words >> 16).astype(np.uint16).view(np.int16)
    return out


def pack_block(values, n_rb, comp):
    """Block bytes of one antenna, padded to whole beats, from integer I/Q values."""
    out = bytearray()
    for r in range(n_rb):
        rb = values[24 * r:24 * r + 24]
        out += pack_rb_comp(*compress_rb(rb)) if comp else pack_rb_iq(rb)
    return bytes(out) + bytes(padded(len(out)) - len(out))


# FRAME-PERIODIC CASES
# A case with adc_period drives the lines of adc.hex, then its last
# adc_period lines over and over. When that period is a frame and the lock
# has one bank, every frame from frame 1 on sees the same samples, so each
# symbol or repetition of those frames is modelled once, in frame 1.

PERIODIC_TAIL = FRAME_ADC // 2  # lines past frame 1 for window and filter tails


def is_periodic(case):
    return case.data.get("adc_period", 0) > 0


def driven_lines(case):
    """ADC lines the testbench drives from adc_first_cycle to the run end."""
    return -(-(case.run_cycles - case.adc_first_cycle) // CYC_PER_ADC)


def check_periodic(case, skips=()):
    """Conditions under which frames 1 on repeat frame 1 exactly."""
    period = case.data["adc_period"]
    if period != FRAME_ADC:
        raise RxError("adc_period %d, only a frame (%d lines) is modelled" % (period, FRAME_ADC))
    if len(case.locks) != 1 or case.data.get("resets"):
        raise RxError("a frame-periodic case has one lock and no reset")
    lock = case.locks[0]
    if len(lock["banks"]) != 1:
        raise RxError("a frame-periodic case has one bank")
    if case.adc_lines > case.lock_line(0) + 2 * FRAME_ADC - PERIODIC_TAIL:
        raise RxError("adc.hex is too long for its period to start before frame 1")
    if len(skips):
        raise RxError("a frame-periodic case has no withheld valid")
    bank = lock["banks"][0]
    for car in range(N_CAR):
        if FRAME_ADC * bank["nco_freq"][car] % PHASE_MOD:
            raise RxError("carrier %d: NCO word 0x%08X does not return to its phase after a"
                          " frame" % (car, bank["nco_freq"][car]))
        if bank.get("prach_even", [0, 0])[car]:
            raise RxError("carrier %d: PRACH on even frames only is not frame-periodic" % car)


def driven_adc(case, adc, skips=()):
    """The samples driven from adc.hex as far as the model needs them: all of
    a plain case, up to half a frame past frame 1 of a frame-periodic one."""
    if not is_periodic(case):
        return adc
    check_periodic(case, skips)
    period = case.data["adc_period"]
    size = adc.shape[0]
    count = min(driven_lines(case), case.lock_line(0) + 2 * FRAME_ADC + PERIODIC_TAIL)
    k = np.arange(count)
    return adc[np.where(k < size, k, size - period + (k - size) % np.int64(period))]


def periodic_item(case, item):
    """The symbol or repetition the model computes for `item`: itself, or its
    twin in frame 1 for a later frame of a frame-periodic case."""
    if not is_periodic(case) or item["frame"] <= 1:
        return item
    return dict(item, frame=1)
