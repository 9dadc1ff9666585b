import os

import numpy as np
from scipy.signal import resample_poly

# NUMEROLOGY
CYC_PER_TS = 16
CYC_PER_DAC = 4
DAC_PER_TS = 4
FRAME_TS = 307200
SUBFRAME_TS = 30720
FRAME_CYC = FRAME_TS * CYC_PER_TS
FRAME_DAC = FRAME_TS * DAC_PER_TS
NFFT = 2048
N_CAR = 2
N_ANT = 4
N_SUBFRAME = 10
WIN_TAPS = 64
PULSE_TAPS = 64
SUFFIX_LEN = 64
FULL_SCALE = 8192.0  # s2.13
U15 = 32768.0
PHASE_MOD = 1 << 32

SF_DL = 0
SF_SPECIAL = 1

# HALF-BAND INTERPOLATORS
# Taps as the interface specification lists them (Interpolation), integers
# over 2^18 with the centre tap at one half. Each filter is
# resample_poly(x, 2, 1, window=taps / 2^18).
HB_SCALE = 1 << 18
HB1_TAPS = [-181, 0, 1002, 0, -3386, 0, 9016, 0, -22407, 0, 81486, 131072,
            81486, 0, -22407, 0, 9016, 0, -3386, 0, 1002, 0, -181]
HB2_TAPS = [2008, 0, -14067, 0, 77601, 131072, 77601, 0, -14067, 0, 2008]


class ModelError(Exception):
    pass


class ConfigError(ModelError):
    pass


class CaptureError(ModelError):
    pass


# CONFIG

# Every key with its number of values. car<c>_* keys exist per carrier.
GLOBAL_KEYS = {
    "advance": 1,
    "sfn_init": 1,
    "tdd_pattern": 1,
    "dwpts_norm": 1,
    "dwpts_ext": 1,
    "ant_delay": N_ANT,
    "cfr_bypass": 1,
    "cfr_thresh": 2,
    "cfr_pulse_len": 1,
    "cfr_pulse": 2 * PULSE_TAPS,
}
CARRIER_KEYS = {
    "enable": 1,
    "n_rb": 1,
    "cp_mask": 1,
    "fft_shift": 1,
    "win_len": 1,
    "win": WIN_TAPS,
    "nco_freq": 1,
    "gain": N_ANT,
}
OPTIONAL_KEYS = {"pulse_cycle": 1}
BANK_FIXED_KEYS = ("advance", "sfn_init", "pulse_cycle")


def required_keys():
    keys = dict(GLOBAL_KEYS)
    for c in range(N_CAR):
        for name, count in CARRIER_KEYS.items():
            keys["car%d_%s" % (c, name)] = count
    return keys


def _parse_int(token, where):
    try:
        return int(token, 0)
    except ValueError:
        raise ConfigError("%s: not an integer: %r" % (where, token)) from None


class Bank:
    """Settings of one frame, typed."""

    def __init__(self, values):
        self.raw = values
        self.tdd_pattern = values["tdd_pattern"][0]
        self.dwpts_norm = values["dwpts_norm"][0]
        self.dwpts_ext = values["dwpts_ext"][0]
        self.ant_delay = list(values["ant_delay"])
        self.cfr_bypass = values["cfr_bypass"][0]
        self.cfr_thresh = list(values["cfr_thresh"])
        self.cfr_pulse_len = values["cfr_pulse_len"][0]
        pulse = np.array(values["cfr_pulse"], dtype=np.float64)
        self.cfr_pulse = (pulse[0::2] + 1j * pulse[1::2]) / 16384.0
        self.car_enable = [values["car%d_enable" % c][0] != 0 for c in range(N_CAR)]
        self.n_rb = [values["car%d_n_rb" % c][0] for c in range(N_CAR)]
        self.cp_mask = [values["car%d_cp_mask" % c][0] for c in range(N_CAR)]
        self.fft_shift = [values["car%d_fft_shift" % c][0] for c in range(N_CAR)]
        self.win_len = [values["car%d_win_len" % c][0] for c in range(N_CAR)]
        self.win = [np.array(values["car%d_win" % c], dtype=np.float64) for c in range(N_CAR)]
        self.nco_freq = [values["car%d_nco_freq" % c][0] & (PHASE_MOD - 1) for c in range(N_CAR)]
        self.gain = [list(values["car%d_gain" % c]) for c in range(N_CAR)]
        self._check()

    def _check(self):
        for c in range(N_CAR):
            if not 6 <= self.n_rb[c] <= 100:
                raise ConfigError("car%d_n_rb %d outside 6..100" % (c, self.n_rb[c]))
            if not 0 <= self.win_len[c] <= WIN_TAPS:
                raise ConfigError("car%d_win_len %d outside 0..64" % (c, self.win_len[c]))
            if not 0 <= self.fft_shift[c] < (1 << 11):
                raise ConfigError("car%d_fft_shift wider than 11 bits" % c)
        for d in self.ant_delay:
            if not 0 <= d <= 63:
                raise ConfigError("ant_delay %d outside 0..63" % d)

    def sf_type(self, subframe):
        code = (self.tdd_pattern >> (2 * subframe)) & 3
        return 2 if code == 3 else code

    def cp_ext(self, car, subframe):
        return (self.cp_mask[car] >> subframe) & 1 == 1

    def cfr_on(self):
        return (self.cfr_bypass & 3) != 3


class Config:
    """config.txt: key value lines, optional `bank F` sections for later frames."""

    def __init__(self, banks, fixed):
        self.banks = banks  # list of (first frame, Bank), ascending
        self.advance = fixed["advance"][0]
        self.sfn_init = fixed["sfn_init"][0]
        self.pulse_cycle = fixed.get("pulse_cycle", [None])[0]

    @property
    def base(self):
        """Cycle of the first frame start, counted from the locking pulse."""
        return FRAME_CYC - self.advance

    def bank(self, frame):
        chosen = self.banks[0][1]
        for first, bank in self.banks:
            if frame >= first:
                chosen = bank
        return chosen


def parse_config(path):
    keys = required_keys()
    known = dict(keys)
    known.update(OPTIONAL_KEYS)
    sections = [(0, {})]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            tokens = line.replace("=", " ").replace(",", " ").split()
            key = tokens[0].lower()
            where = "%s:%d" % (path, number)
            if key == "bank":
                if len(tokens) != 2:
                    raise ConfigError("%s: bank takes one frame number" % where)
                first = _parse_int(tokens[1], where)
                if first <= sections[-1][0]:
                    raise ConfigError("%s: banks must ascend" % where)
                sections.append((first, {}))
                continue
            if key not in known:
                raise ConfigError("%s: unknown key %r" % (where, key))
            values = [_parse_int(t, where) for t in tokens[1:]]
            if len(values) != known[key]:
                raise ConfigError("%s: %s takes %d values, got %d"
                                  % (where, key, known[key], len(values)))
            if len(sections) > 1 and key in BANK_FIXED_KEYS:
                raise ConfigError("%s: %s cannot change in a later bank" % (where, key))
            if key in sections[-1][1]:
                raise ConfigError("%s: %s given twice" % (where, key))
            sections[-1][1][key] = values
    missing = [k for k in keys if k not in sections[0][1]]
    missing += [k for k in ("advance", "sfn_init") if k not in sections[0][1]]
    if missing:
        raise ConfigError("%s: missing keys: %s" % (path, " ".join(sorted(set(missing)))))
    banks = []
    current = {}
    for first, values in sections:
        current = dict(current)
        current.update(values)
        banks.append((first, Bank(current)))
    config = Config(banks, sections[0][1])
    if config.advance < 0 or config.advance >= FRAME_CYC:
        raise ConfigError("advance %d out of range" % config.advance)
    return config


# SYMBOL SCHEDULE


class SymSlot:
    """One symbol of one carrier as the frame structure places it."""

    __slots__ = ("car", "frame", "subframe", "symbol", "start", "cp_len",
                 "cp_ext", "tx", "gate_len", "last_tx")

    def __init__(self, car, frame, subframe, symbol, start, cp_len, cp_ext):
        self.car = car
        self.frame = frame
        self.subframe = subframe
        self.symbol = symbol
        self.start = start  # Ts from the first frame start
        self.cp_len = cp_len
        self.cp_ext = cp_ext
        self.tx = False
        self.gate_len = 0
        self.last_tx = False

    @property
    def length(self):
        return self.cp_len + NFFT


def carrier_slots(config, car, n_frames):
    """Every symbol of a carrier for frames 0..n_frames-1, gated per the frame bank."""
    slots = []
    for frame in range(n_frames + 1):
        bank = config.bank(frame)
        for subframe in range(N_SUBFRAME):
            sf_start = frame * FRAME_TS + subframe * SUBFRAME_TS
            ext = bank.cp_ext(car, subframe)
            kind = bank.sf_type(subframe)
            if kind == SF_DL:
                limit = SUBFRAME_TS
            elif kind == SF_SPECIAL:
                limit = bank.dwpts_ext if ext else bank.dwpts_norm
            else:
                limit = 0
            offset = 0
            for symbol in range(12 if ext else 14):
                if ext:
                    cp = 512
                else:
                    cp = 160 if symbol in (0, 7) else 144
                slot = SymSlot(car, frame, subframe, symbol, sf_start + offset, cp, ext)
                if bank.car_enable[car] and offset < limit:
                    slot.tx = True
                    slot.gate_len = min(slot.length, limit - offset)
                slots.append(slot)
                offset += slot.length
    for index, slot in enumerate(slots[:-1]):
        if slot.tx:
            following = slots[index + 1]
            if following.frame != slot.frame:
                # the record of a frame's last symbol sees its own frame bank only
                next_tx = first_symbol_sent(config.bank(slot.frame), car)
            else:
                next_tx = following.tx
            slot.last_tx = slot.gate_len < slot.length or not next_tx
    return [s for s in slots if s.frame < n_frames]


def first_symbol_sent(bank, car):
    """Symbol 0 of subframe 0 is sent under this bank."""
    if not bank.car_enable[car]:
        return False
    kind = bank.sf_type(0)
    if kind == SF_DL:
        return True
    if kind == SF_SPECIAL:
        return (bank.dwpts_ext if bank.cp_ext(car, 0) else bank.dwpts_norm) > 0
    return False


def schedule(config, n_frames):
    return {car: carrier_slots(config, car, n_frames) for car in range(N_CAR)}


# CAPTURE FILES


class SymEntry:
    __slots__ = ("car", "ant", "sfn", "subframe", "symbol", "dac_start", "cp_len",
                 "gate_len", "last_tx", "zero", "grid", "line")


def parse_symbols(path):
    entries = []
    current = None
    grid_lines = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            head = line[:4].upper()
            if head == "SYM ":
                tokens = line.split()
                if len(tokens) != 11:
                    raise CaptureError("%s:%d: SYM takes 10 fields" % (path, number))
                if current is not None:
                    _close_grid(current, grid_lines, path)
                current = SymEntry()
                try:
                    fields = [int(t, 0) for t in tokens[1:]]
                except ValueError:
                    raise CaptureError("%s:%d: bad SYM field" % (path, number)) from None
                (current.car, current.ant, current.sfn, current.subframe, current.symbol,
                 current.dac_start, current.cp_len, current.gate_len, current.last_tx,
                 current.zero) = fields
                current.grid = None
                current.line = number
                grid_lines = None
                entries.append(current)
            elif head == "GRID":
                if current is None or grid_lines is not None or line[4:5] not in ("", " ", "\t"):
                    raise CaptureError("%s:%d: GRID without its SYM line" % (path, number))
                grid_lines = [line[4:]]
            elif grid_lines is not None:
                grid_lines.append(line)
            else:
                raise CaptureError("%s:%d: unparsed line" % (path, number))
    if current is not None:
        _close_grid(current, grid_lines, path)
    return entries


def _close_grid(entry, lines, path):
    if lines is None:
        if not entry.zero:
            raise CaptureError("%s:%d: symbol without GRID" % (path, entry.line))
        return
    text = " ".join(lines)
    count = len(text.split())
    values = np.fromstring(text, dtype=np.int64, sep=" ") if count else np.zeros(0, np.int64)
    if values.size != count:
        raise CaptureError("%s:%d: bad GRID value" % (path, entry.line))
    if values.size % 24:
        raise CaptureError("%s:%d: GRID holds %d values, not whole RBs"
                           % (path, entry.line, values.size))
    if np.any(values < -32768) or np.any(values > 32767):
        raise CaptureError("%s:%d: GRID value outside s2.13" % (path, entry.line))
    grid = np.empty(values.size // 2, dtype=np.complex64)
    grid.real = values[0::2]
    grid.imag = values[1::2]
    entry.grid = grid


def read_dac(path, chunk=1 << 20):
    """dac.txt as (cycles int64, iq int16 of shape (n, 8))."""
    cycles = []
    samples = []
    with open(path) as handle:
        while True:
            block = np.loadtxt(handle, dtype=np.int64, max_rows=chunk, ndmin=2,
                               comments="#")
            if block.size == 0:
                break
            if block.shape[1] != 9:
                raise CaptureError("%s: a line holds %d fields, not 9" % (path, block.shape[1]))
            if np.any(block[:, 1:] < -32768) or np.any(block[:, 1:] > 32767):
                raise CaptureError("%s: sample outside 16 bits" % path)
            cycles.append(block[:, 0].copy())
            samples.append(block[:, 1:].astype(np.int16))
            if block.shape[0] < chunk:
                break
    if not cycles:
        raise CaptureError("%s: no samples" % path)
    return np.concatenate(cycles), np.concatenate(samples)


class Capture:
    """One capture directory: config, symbol list and DAC samples."""

    def __init__(self, directory):
        self.directory = directory
        self.config = parse_config(os.path.join(directory, "config.txt"))
        self.symbols = parse_symbols(os.path.join(directory, "symbols.txt"))
        self.cycles, self.raw = read_dac(os.path.join(directory, "dac.txt"))
        self.first_slot, self.count = check_cadence(self.config, self.cycles)
        self.end_slot = self.first_slot + self.count
        self.n_frames = max(1, -(-self.end_slot // FRAME_DAC))

    def dut(self, ant, lo=None, hi=None):
        """Captured samples of an antenna over DAC slots [lo, hi), full scale 1.0."""
        lo = self.first_slot if lo is None else lo
        hi = self.end_slot if hi is None else hi
        part = self.raw[lo - self.first_slot:hi - self.first_slot]
        return (part[:, 2 * ant] + 1j * part[:, 2 * ant + 1].astype(np.float64)) / FULL_SCALE


def check_cadence(config, cycles):
    """Valid cycles must lie on base + 4k and follow without a gap."""
    offset = cycles - config.base
    if np.any(offset % CYC_PER_DAC):
        bad = int(cycles[np.nonzero(offset % CYC_PER_DAC)[0][0]])
        raise CaptureError("valid cycle %d off the 4-cycle grid of the frame start" % bad)
    steps = np.diff(cycles)
    if np.any(steps != CYC_PER_DAC):
        where = int(np.nonzero(steps != CYC_PER_DAC)[0][0])
        raise CaptureError("valid cadence broken after cycle %d (next %d)"
                           % (cycles[where], cycles[where + 1]))
    return int(offset[0] // CYC_PER_DAC), cycles.size


# SYMBOL WAVEFORMS


def grid_to_bins(grid, n_rb):
    """Bin vector of one symbol: DC empty, upper half at 1..6N, lower at 2048-6N.."""
    half = 6 * n_rb
    if grid.size != 12 * n_rb:
        raise ModelError("grid of %d subcarriers for %d RBs" % (grid.size, n_rb))
    bins = np.zeros(NFFT, dtype=np.complex128)
    bins[1:half + 1] = grid[half:]
    bins[NFFT - half:] = grid[:half]
    return bins


def bins_to_grid(bins, n_rb):
    half = 6 * n_rb
    return np.concatenate((bins[NFFT - half:], bins[1:half + 1]))


def ifft_body(bins, fft_shift):
    shift = bin(fft_shift & 0x7FF).count("1")
    return np.fft.ifft(bins) * NFFT / (1 << shift)


def symbol_wave(body, cp_len, gate_len, last_tx, win_len, win_table, suffix_prev):
    """Gated 30.72 Msps samples of one symbol, CP first, window and ramp applied.

    Both windows of the overlap come from this symbol's own table and W, also
    where the predecessor belongs to a frame with another table or W.
    """
    wave = np.concatenate((body[NFFT - cp_len:], body))
    rise = np.asarray(win_table[:win_len], dtype=np.float64) / U15
    fall = rise[::-1]
    if win_len:
        wave[:win_len] = rise * wave[:win_len] + fall * suffix_prev[:win_len]
    wave = wave[:gate_len]
    if last_tx and win_len:
        count = min(win_len, gate_len)
        wave[gate_len - count:] *= fall[win_len - count:]
    return wave


# REFERENCE MODEL


class StreamSymbol:
    __slots__ = ("entry", "slot", "start", "wave", "previous")


class Model:
    """Reference DAC samples for a configuration and a list of stream symbols."""

    def __init__(self, config, entries, n_frames, check_complete=True):
        self.config = config
        self.n_frames = n_frames
        self.sched = schedule(config, n_frames)
        self.streams = {(c, a): [] for c in range(N_CAR) for a in range(N_ANT)}
        self.problems = []
        self.expected_missing = []
        self._place(entries)
        if check_complete:
            self._check_complete()
        self._link()
        self.hb1 = np.asarray(HB1_TAPS, dtype=np.float64) / HB_SCALE
        self.hb2 = np.asarray(HB2_TAPS, dtype=np.float64) / HB_SCALE
        self.margin_ts = (len(self.hb1) + len(self.hb2)) // 2 + 8

    # symbol list against the frame structure
    def _place(self, entries):
        by_start = {}
        for car in range(N_CAR):
            for slot in self.sched[car]:
                by_start[(car, slot.start)] = slot
        seen = set()
        for entry in entries:
            tag = "SYM line %d" % entry.line
            if entry.car not in range(N_CAR) or entry.ant not in range(N_ANT):
                self.problems.append("%s: stream out of range" % tag)
                continue
            delay = self.delay_of_frame(entry.ant, self._frame_of_cycle(entry))
            rel = entry.dac_start - self.config.base - CYC_PER_DAC * delay
            if rel % CYC_PER_TS:
                self.problems.append("%s: dac_start %d off the Ts grid" % (tag, entry.dac_start))
                continue
            slot = by_start.get((entry.car, rel // CYC_PER_TS))
            if slot is None:
                self.problems.append("%s: dac_start %d is no symbol start of carrier %d"
                                     % (tag, entry.dac_start, entry.car))
                continue
            expect = ((self.config.sfn_init + slot.frame) % 1024, slot.subframe, slot.symbol,
                      slot.cp_len, slot.gate_len, int(slot.last_tx))
            got = (entry.sfn, entry.subframe, entry.symbol, entry.cp_len, entry.gate_len,
                   entry.last_tx)
            if not slot.tx:
                self.problems.append("%s: symbol is not transmitted by the configuration" % tag)
                continue
            if expect != got:
                self.problems.append("%s: (sfn sf sym cp gate last) %s, expected %s"
                                     % (tag, got, expect))
                continue
            key = (entry.car, entry.ant, slot.start)
            if key in seen:
                self.problems.append("%s: symbol listed twice" % tag)
                continue
            seen.add(key)
            bank = self.config.bank(slot.frame)
            if not entry.zero:
                if entry.grid is None or entry.grid.size != 12 * bank.n_rb[entry.car]:
                    self.problems.append("%s: GRID size does not match n_rb %d"
                                         % (tag, bank.n_rb[entry.car]))
                    continue
            item = StreamSymbol()
            item.entry = entry
            item.slot = slot
            item.start = slot.start
            self.streams[(entry.car, entry.ant)].append(item)
        for items in self.streams.values():
            items.sort(key=lambda s: s.start)
        self.listed = seen

    def _frame_of_cycle(self, entry):
        return max(0, (entry.dac_start - self.config.base) // FRAME_CYC)

    def _check_complete(self):
        for car in range(N_CAR):
            for slot in self.sched[car]:
                if not slot.tx:
                    continue
                for ant in range(N_ANT):
                    if (car, ant, slot.start) not in self.listed:
                        self.expected_missing.append((car, ant, slot))

    def missing_in(self, first_slot, end_slot):
        """Transmitted stream symbols inside the captured DAC samples but not listed."""
        out = []
        for car, ant, slot in self.expected_missing:
            frame = slot.frame
            delay = self.delay_of_frame(ant, frame)
            begin = slot.start * DAC_PER_TS + delay
            end = (slot.start + slot.gate_len) * DAC_PER_TS + delay
            if begin >= first_slot and end <= end_slot:
                out.append((car, ant, slot))
        return out

    def _link(self):
        for items in self.streams.values():
            previous = None
            for item in items:
                item.wave = None
                adjacent = (previous is not None and not previous.slot.last_tx
                            and previous.start + previous.slot.length == item.start)
                item.previous = previous if adjacent else None
                previous = item

    def body(self, item):
        """IFFT output of a listed stream symbol, zeros for a zero symbol."""
        if item.entry.zero:
            return np.zeros(NFFT, dtype=np.complex128)
        bank = self.config.bank(item.slot.frame)
        bins = grid_to_bins(item.entry.grid.astype(np.complex128) / FULL_SCALE,
                            bank.n_rb[item.entry.car])
        return ifft_body(bins, bank.fft_shift[item.entry.car])

    def wave(self, item):
        """Gated samples of a stream symbol, computed once and kept until released."""
        if item.wave is None:
            slot = item.slot
            bank = self.config.bank(slot.frame)
            car = item.entry.car
            if item.previous is not None:
                suffix = self.body(item.previous)[:SUFFIX_LEN]
            else:
                suffix = np.zeros(SUFFIX_LEN)
            item.wave = symbol_wave(self.body(item), slot.cp_len, slot.gate_len,
                                    slot.last_tx, bank.win_len[car], bank.win[car], suffix)
        return item.wave

    def release(self, before):
        """Drop the samples of symbols that end before Ts sample `before`."""
        for items in self.streams.values():
            for item in items:
                if item.wave is not None and item.start + item.slot.gate_len < before:
                    item.wave = None

    # ANTENNA DELAY
    def delay_of_frame(self, ant, frame):
        return self.config.bank(max(frame, 0)).ant_delay[ant]

    def slot_source(self, ant, slots):
        """Undelayed sample index feeding each DAC slot, or -1 for an inserted zero.

        Every sample leaves with the delay of its own frame. A grown delay
        leaves a gap of zeros before the new frame, and a shrunk one drops the
        last samples of the old frame, because the new frame's samples win.
        """
        slots = np.asarray(slots, dtype=np.int64)
        out = np.full(slots.shape, -1, dtype=np.int64)
        frames = np.floor_divide(slots, FRAME_DAC)
        for back in (1, 0):
            frame = frames - back
            first = int(frame.min())
            delay = np.array([self.delay_of_frame(ant, f)
                              for f in range(first, int(frame.max()) + 1)])[frame - first]
            source = slots - delay
            own = np.floor_divide(source, FRAME_DAC) == frame
            out = np.where(own, source, out)
        # nothing is sent before the first frame
        return np.where(out < 0, -1, out)

    def carrier_segment(self, car, ant, n_lo, n_hi):
        """30.72 Msps samples and gate of one stream over Ts [n_lo, n_hi)."""
        x = np.zeros(n_hi - n_lo, dtype=np.complex128)
        gate = np.zeros(n_hi - n_lo, dtype=bool)
        for item in self.streams[(car, ant)]:
            begin = item.start
            end = begin + item.slot.gate_len
            if end <= n_lo or begin >= n_hi:
                continue
            wave = self.wave(item)
            lo = max(begin, n_lo)
            hi = min(end, n_hi)
            x[lo - n_lo:hi - n_lo] = wave[lo - begin:hi - begin]
            gate[lo - n_lo:hi - n_lo] = True
        return x, gate

    def interpolate(self, x):
        y = resample_poly(x, 2, 1, window=self.hb1)
        return resample_poly(y, 2, 1, window=self.hb2)

    def nco_phase(self, car, m):
        """NCO phase (fraction of a turn) at undelayed sample m."""
        return phase_at(self.config, car, m) / PHASE_MOD

    def antenna_samples(self, ant, m_lo, m_hi, carriers=(0, 1), mixed=True, magnitude=None):
        """Undelayed antenna samples over [m_lo, m_hi) and the gate of each carrier.

        magnitude, if given, is an array of m_hi - m_lo to which the sum of the
        carriers' gated magnitudes is added.
        """
        n_lo = m_lo // DAC_PER_TS - self.margin_ts
        n_hi = -(-m_hi // DAC_PER_TS) + self.margin_ts
        total = np.zeros(m_hi - m_lo, dtype=np.complex128)
        gates = np.zeros((N_CAR, m_hi - m_lo), dtype=bool)
        m = np.arange(m_lo, m_hi)
        frames = np.floor_divide(m, FRAME_DAC)
        for car in carriers:
            x, gate = self.carrier_segment(car, ant, n_lo, n_hi)
            if not gate.any():
                continue
            y = self.interpolate(x)
            start = m_lo - n_lo * DAC_PER_TS
            y = y[start:start + (m_hi - m_lo)]
            g = np.repeat(gate, DAC_PER_TS)[start:start + (m_hi - m_lo)]
            if mixed:
                y = y * np.exp(2j * np.pi * self.nco_phase(car, m))
            gains = np.array([self.config.bank(max(int(f), 0)).gain[car][ant]
                              for f in range(int(frames.min()), int(frames.max()) + 1)])
            y = y * gains[frames - frames.min()] / U15
            total += np.where(g, y, 0)
            gates[car] = g
            if magnitude is not None:
                magnitude += np.where(g, np.abs(y), 0)
        return total, gates

    def dac_reference(self, ant, slot_lo, slot_hi, block=1 << 18, with_magnitude=False):
        """Reference samples and open-gate mask for DAC slots [slot_lo, slot_hi).

        with_magnitude adds a third array, the sum of the carriers' magnitudes.
        """
        ref = np.zeros(slot_hi - slot_lo, dtype=np.complex128)
        live = np.zeros(slot_hi - slot_lo, dtype=bool)
        total_magnitude = np.zeros(slot_hi - slot_lo, dtype=np.float64)
        for lo in range(slot_lo, slot_hi, block):
            hi = min(lo + block, slot_hi)
            source = self.slot_source(ant, np.arange(lo, hi))
            ok = source >= 0
            if not ok.any():
                continue
            s_lo = int(source[ok].min())
            s_hi = int(source[ok].max()) + 1
            magnitude = np.zeros(s_hi - s_lo, dtype=np.float64)
            samples, gates = self.antenna_samples(ant, s_lo, s_hi, magnitude=magnitude)
            pick = source[ok] - s_lo
            part_magnitude = np.zeros(hi - lo, dtype=np.float64)
            part_magnitude[ok] = magnitude[pick]
            total_magnitude[lo - slot_lo:hi - slot_lo] = part_magnitude
            part_ref = np.zeros(hi - lo, dtype=np.complex128)
            part_live = np.zeros(hi - lo, dtype=bool)
            part_ref[ok] = samples[pick]
            part_live[ok] = gates[:, pick].any(axis=0)
            ref[lo - slot_lo:hi - slot_lo] = part_ref
            live[lo - slot_lo:hi - slot_lo] = part_live
            self.release(s_lo // DAC_PER_TS - self.margin_ts)
        if with_magnitude:
            return ref, live, total_magnitude
        return ref, live

    def zero_regions(self, ant, slot_lo, slot_hi):
        """DAC slot intervals [a, b) where no carrier gate is open on the antenna."""
        _, live = self.gate_mask(ant, slot_lo, slot_hi)
        return mask_to_intervals(~live, slot_lo)

    def gate_mask(self, ant, slot_lo, slot_hi):
        source = self.slot_source(ant, np.arange(slot_lo, slot_hi))
        live = np.zeros(slot_hi - slot_lo, dtype=bool)
        known = source[source >= 0]
        if not known.size:
            return source, live
        low, high = int(known.min()), int(known.max())
        for car in range(N_CAR):
            for item in self.streams[(car, ant)]:
                begin = item.start * DAC_PER_TS
                end = (item.start + item.slot.gate_len) * DAC_PER_TS
                if end <= low or begin > high:
                    continue
                live |= (source >= begin) & (source < end)
        return source, live


def phase_at(config, car, m):
    """NCO phase accumulator value at undelayed samples m, integer.

    Sample 0 of the first frame has phase 0 and earlier samples too. Each
    sample adds the frequency word of its own frame to the phase of the next,
    so a change at a frame boundary keeps the phase continuous.
    """
    m = np.asarray(m, dtype=np.int64)
    out = np.zeros(m.shape, dtype=np.int64)
    frames = np.floor_divide(m, FRAME_DAC)
    mask = np.uint64(PHASE_MOD - 1)
    for frame in np.unique(frames):
        frame = int(frame)
        sel = frames == frame
        if frame < 0:
            continue
        start = sum(FRAME_DAC * config.bank(f).nco_freq[car] for f in range(frame))
        origin = frame * FRAME_DAC
        freq = config.bank(frame).nco_freq[car]
        # unsigned wrap keeps the product exact modulo 2^32
        steps = (m[sel] - origin).astype(np.uint64)
        value = (steps * np.uint64(freq) + np.uint64(start % PHASE_MOD)) & mask
        out[sel] = value.astype(np.int64)
    return out


def mask_to_intervals(mask, offset=0):
    mask = np.asarray(mask, dtype=bool)
    if mask.size == 0:
        return []
    edges = np.diff(np.concatenate(([0], mask.view(np.int8), [0])))
    starts = np.nonzero(edges == 1)[0]
    ends = np.nonzero(edges == -1)[0]
    return [(int(s) + offset, int(e) + offset) for s, e in zip(starts, ends)]


# DEMODULATION


def to_undelayed(model, ant, first_slot, values):
    """Place DAC slot values at their undelayed sample index.

    Returns the first index, the values and a mask of the indices that were
    captured (samples skipped by a shrinking delay stay unmasked).
    """
    source = model.slot_source(ant, np.arange(first_slot, first_slot + len(values)))
    ok = source >= 0
    if not ok.any():
        return 0, np.zeros(0, dtype=np.complex128), np.zeros(0, dtype=bool)
    lo = int(source[ok].min())
    hi = int(source[ok].max()) + 1
    out = np.zeros(hi - lo, dtype=np.complex128)
    have = np.zeros(hi - lo, dtype=bool)
    out[source[ok] - lo] = np.asarray(values)[ok]
    have[source[ok] - lo] = True
    return lo, out, have


def subcarrier_index(n_rb, size=DAC_PER_TS * NFFT):
    """FFT index of each subcarrier at the 122.88 Msps rate."""
    bins = grid_to_bins(np.arange(1, 12 * n_rb + 1).astype(np.complex128), n_rb)
    where = np.zeros(12 * n_rb, dtype=np.int64)
    for b in np.nonzero(bins)[0]:
        where[int(bins[b].real) - 1] = b if b < NFFT // 2 else b - NFFT + size
    return where


def demodulate(model, car, ant, lo, x, have):
    """Loaded subcarriers of every full, non-zero symbol of one stream.

    The 8192-point FFT window starts in the middle of the CP, clear of the
    window overlap and of the filter transients, at 15 kHz bin spacing.
    Returns a list of (stream symbol, complex values of the loaded subcarriers).
    """
    size = DAC_PER_TS * NFFT
    out = []
    for item in model.streams[(car, ant)]:
        slot = item.slot
        if item.entry.zero or slot.gate_len < slot.length:
            continue
        start = (slot.start + slot.cp_len - slot.cp_len // 2) * DAC_PER_TS
        first = start - lo
        if first < 0 or first + size > x.size or not have[first:first + size].all():
            continue
        m = np.arange(start, start + size)
        segment = x[first:first + size] * np.exp(-2j * np.pi * model.nco_phase(car, m))
        spectrum = np.fft.fft(segment)
        n_rb = model.config.bank(slot.frame).n_rb[car]
        loaded = item.entry.grid != 0
        out.append((item, spectrum[subcarrier_index(n_rb)][loaded]))
    return out


# METRICS


def snr_db(ref, dut):
    signal = float(np.sum(np.abs(ref) ** 2))
    error = float(np.sum(np.abs(ref - dut) ** 2))
    if signal == 0.0:
        return float("nan")
    if error == 0.0:
        return float("inf")
    return 10.0 * np.log10(signal / error)


def papr_db(x, probability=1e-4):
    """Level in dB over the mean power that |x|^2 exceeds with the given probability."""
    power = np.abs(np.asarray(x)) ** 2
    if power.size * probability < 10:
        raise ModelError("%d samples are too few for a CCDF at %g" % (power.size, probability))
    mean = power.mean()
    if mean == 0:
        raise ModelError("all-zero signal")
    level = np.quantile(power / mean, 1.0 - probability)
    return 10.0 * np.log10(level)


def evm(ref, dut):
    ref = np.asarray(ref)
    dut = np.asarray(dut)
    return float(np.sqrt(np.sum(np.abs(dut - ref) ** 2) / np.sum(np.abs(ref) ** 2)))
