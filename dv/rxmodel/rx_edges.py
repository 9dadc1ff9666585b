import numpy as np

import ddc_coef
import fft_range as fr
import rx_budget as rb
import rx_model as rm

KINDS = ("comp_zero", "comp_tone", "comp_ramp", "comp_clip")
KEYS = {"hot_ant": int, "hot_first": int, "hot_count": int, "hot_over": float,
        "hot_mhz": float}

# Meter clear and read, case cycles: the clear this long after S0, the read
# this long before the run end (the testbench uses the same figures)
METER_CLEAR_AFTER_S0 = 4000
METER_READ_BEFORE_END = 30000
METER_GUARD = 2000

MANT_MAX = 255
MANT_MIN = -256

# Marks of a planned RB
PLAIN = ""
SATURATED = "saturated"  # a value from 32,704 up, mantissa 255 at e = 7
NEGATIVE_FULL = "negative full"  # a value near -32,768, mantissa -256 at e = 7

# comp_tone: (subcarrier, exponent) of each antenna's tone on each carrier.
# Subcarrier names: first, last, dc (bin 0), below_dc (bin -1), or a number.
TONE_PLAN = (
    (("first", 1), ("last", 7), ("dc", 5), ("below_dc", 3)),
    (("last", 2), ("first", 0), (31, 6), ("above_dc", 4)),
)
TONE_FILL = 0.85  # largest part of the bin, of 255 x 2^e, at the best phase

# comp_ramp: the main part of each level's bin, by level index. Levels 0 to
# 7 hold exponents 0 to 7 near 0.8 of the mantissa range, level 8 saturates
# the packer (32,704 and up) and level 9 codes as m = -256 at e = 7 without
# saturating.
RAMP_FILL = 0.8
RAMP_LEVELS = 10
RAMP_PACK_SAT = 32736.0
RAMP_NEG_FULL = -32740.0
RAMP_TONES = 2  # tones per stream, each in its own RB, levels 5 apart

# comp_clip defaults
HOT_ANT = 2
HOT_FIRST = 2
HOT_COUNT = 3
HOT_OVER = 1.5  # ADC tone amplitude over full scale: both parts clip near 45 degrees
HOT_BIN = 3  # of carrier 0
ADC_RATE = 122.88e6


def kind_of(test):
    for kind in KINDS:
        if test.startswith(kind):
            return kind
    return None


# STIMULUS


def carrier_symbols(case, car):
    return [s for s in case.symbols if s["lock"] == 0 and s["car"] == car]


def window_start(symbol):
    """Stream index, from S0, of a window's first sample."""
    return symbol["frame"] * rm.FRAME_TS + symbol["win_start"]


def boundaries(symbols):
    """Stream index at which the signal of each symbol begins: halfway
    through the gap before its window. The DDC spreads a step by about 7
    stream samples, and the gap is a CP of 144 samples or more."""
    out = [-np.inf]
    for before, after in zip(symbols, symbols[1:]):
        end = window_start(before) + rm.NFFT
        out.append((end + window_start(after)) / 2.0)
    return out


def segment_of(n, symbols):
    """Index of the symbol whose signal ADC samples n (from S0) carry."""
    edges = np.array(boundaries(symbols)[1:]) * rm.ADC_PER_TS
    return np.searchsorted(edges, n, side="right")


def subcarrier(name, n_rb):
    last = 12 * n_rb - 1
    named = {"first": 0, "last": last, "dc": 6 * n_rb, "below_dc": 6 * n_rb - 1,
             "above_dc": 6 * n_rb + 11}
    return named[name] if name in named else int(name)


def tone(case, car, n, bin_k, amplitude, phase):
    """ADC samples n (from S0) of a tone that the carrier's DDC turns into
    amplitude x exp(j (2 pi (bin_k + 1/2) j / 2048 + phase)) at stream
    sample j. From S0 on the NCO removes the carrier offset exactly."""
    word = np.uint64(case.locks[0]["banks"][0]["nco_freq"][car])
    steps = (n % rm.PHASE_MOD).astype(np.uint64)
    carrier = ((steps * word) & np.uint64(rm.PHASE_MOD - 1)).astype(np.float64) / rm.PHASE_MOD
    offset = (bin_k + 0.5) * n / (rm.ADC_PER_TS * rm.NFFT)
    return amplitude * np.exp(2j * np.pi * (carrier + offset) + 1j * phase)


def bin_scale(symbol):
    """Bin of a unit stream tone on that bin."""
    return rm.NFFT / (1 << rm.shift_count(symbol["fft_shift"]))


def tone_plan(case):
    """RB tones of comp_tone: car -> ant -> (subcarrier, exponent, bin value)."""
    bank = case.locks[0]["banks"][0]
    plan = {}
    for car in range(rm.N_CAR):
        n_rb = bank["n_rb"][car]
        for ant, (name, e) in enumerate(TONE_PLAN[car]):
            plan[(car, ant)] = (subcarrier(name, n_rb), e, TONE_FILL * MANT_MAX * (1 << e))
    return plan


def ramp_tones(n_rb, ant):
    """Subcarriers of a stream's ramp tones, each in its own RB."""
    step = max(n_rb // rm.N_ANT, RAMP_TONES)
    out = []
    for t in range(RAMP_TONES):
        rb = (ant * step + t * (step // 2 + 1)) % n_rb
        out.append(12 * rb + (5 + 3 * t + ant) % 12)
    return out


def ramp_level(index, car, ant, tone_index):
    return (index + 5 * tone_index + ant + 2 * car) % RAMP_LEVELS


def ramp_value(level, turn):
    """(bin value, exponent, mark) of a level. turn (0 to 3) places a level
    0 to 7 value on +I, +Q, -I or -Q."""
    if level == 8:
        return RAMP_PACK_SAT * (1j if turn % 2 else 1), 7, SATURATED
    if level == 9:
        return RAMP_NEG_FULL * (1j if turn % 2 else 1), 7, NEGATIVE_FULL
    size = RAMP_FILL * MANT_MAX * (1 << level)
    return size * (1j ** turn), level, PLAIN


def planned_rbs(case, symbol, ant):
    """RB -> (exponent, mark) of the planned tones of a symbol,
    every other RB empty. None for a run without RB tones."""
    plan = case.data.get("edges", {})
    if plan.get("kind") == "comp_tone":
        sub, e, _ = tone_plan(case)[(symbol["car"], ant)]
        return {sub // 12: (e, PLAIN)}
    if plan.get("kind") == "comp_ramp":
        index = carrier_symbols(case, symbol["car"]).index(symbol)
        out = {}
        for t, sub in enumerate(ramp_tones(symbol["n_rb"], ant)):
            level = ramp_level(index, symbol["car"], ant, t)
            _, e, mark = ramp_value(level, index + t)
            out[sub // 12] = (e, mark)
        return out
    return None


def shape(case, iq, keys):
    """Rewrite the ADC samples of an edge run and record its plan in the case."""
    kind = kind_of(case.test)
    case.data["edges"] = {"kind": kind}
    if kind == "comp_clip":
        defaults = {"hot_ant": HOT_ANT, "hot_first": HOT_FIRST, "hot_count": HOT_COUNT,
                    "hot_over": HOT_OVER, "hot_mhz": None}
        case.data["edges"].update({key: keys.get(key, value) for key, value in defaults.items()})
    origin = case.lock_line(0)
    n = np.arange(iq.shape[0], dtype=np.int64) - origin
    bank = case.locks[0]["banks"][0]
    if kind == "comp_zero":
        iq[:] = 0
    elif kind in ("comp_tone", "comp_ramp"):
        if not all(bank["comp"]) or not all(bank["car_en"]):
            raise rm.RxError("%s needs both carriers enabled and compressed" % kind)
        total = np.zeros((iq.shape[0], rm.N_ANT), dtype=np.complex128)
        for car in range(rm.N_CAR):
            symbols = carrier_symbols(case, car)
            if kind == "comp_tone":
                add_tones(case, car, symbols, n, total)
            else:
                add_ramp(case, car, symbols, n, total)
        place(iq, total)
    else:
        add_hot_tone(case, iq, n)
    verify(case, iq)


def place(iq, total):
    if np.abs(total.real).max() > 32767 or np.abs(total.imag).max() > 32767:
        raise rm.RxError("the tones clip at the ADC")
    iq[:, :, 0] = np.round(total.real)
    iq[:, :, 1] = np.round(total.imag)


def add_tones(case, car, symbols, n, total):
    """One continuous tone per stream. Its bin turns from symbol to symbol,
    and the level keeps the exponent at every phase."""
    bank = case.locks[0]["banks"][0]
    n_rb = bank["n_rb"][car]
    scale = bin_scale(symbols[0])
    for ant in range(rm.N_ANT):
        sub, _, size = tone_plan(case)[(car, ant)]
        gain = bank["gain"][car][ant] / rm.tm.U15
        total[:, ant] += tone(case, car, n, sub - 6 * n_rb, size / scale / gain, 0.7 * ant + car)


def add_ramp(case, car, symbols, n, total):
    """Tones whose level and phase step in the gap before each window, so
    that each window holds one level per tone at a chosen phase."""
    bank = case.locks[0]["banks"][0]
    n_rb = bank["n_rb"][car]
    segment = segment_of(n, symbols)
    for index, symbol in enumerate(symbols):
        here = segment == index
        if not here.any():
            continue
        scale = bin_scale(symbol)
        for ant in range(rm.N_ANT):
            gain = bank["gain"][car][ant] / rm.tm.U15
            for t, sub in enumerate(ramp_tones(n_rb, ant)):
                value, _, _ = ramp_value(ramp_level(index, car, ant, t), index + t)
                bin_k = sub - 6 * n_rb
                # phase that gives the bin this value at the window's first sample
                turn = (bin_k + 0.5) * window_start(symbol) / rm.NFFT
                phase = np.angle(value) - 2 * np.pi * turn
                amplitude = abs(value) / scale / gain
                total[here, ant] += tone(case, car, n[here], bin_k, amplitude, phase)


def add_hot_tone(case, iq, n):
    """A tone of HOT_OVER times full scale on one antenna in the gaps around
    a few symbols of carrier 0, added to the other signal and clipped at
    the ADC. On bin HOT_BIN of carrier 0 the DDC saturates, and so does the
    FFT. At hot_mhz from the ADC band's centre, outside both carriers, the
    DDC takes out the tone and its harmonics, and nothing saturates after
    the ADC."""
    edges = case.data["edges"]
    ant, first, count = edges["hot_ant"], edges["hot_first"], edges["hot_count"]
    symbols = carrier_symbols(case, 0)
    if not 1 <= first or first + count >= len(symbols):
        raise rm.RxError("the hot symbols need a symbol of carrier 0 either side")
    segment = segment_of(n, symbols)
    hot = (segment >= first) & (segment < first + count)
    amplitude = edges["hot_over"] * 32768.0
    if edges["hot_mhz"] is None:
        wave = tone(case, 0, n[hot], HOT_BIN, amplitude, 0.0)
    else:
        wave = amplitude * np.exp(2j * np.pi * edges["hot_mhz"] * 1e6 / ADC_RATE * n[hot])
    iq[hot, ant, 0] = np.clip(np.round(iq[hot, ant, 0] + wave.real), -32768, 32767)
    iq[hot, ant, 1] = np.clip(np.round(iq[hot, ant, 1] + wave.imag), -32768, 32767)
    lines = np.nonzero(hot)[0]
    edges["hot_lines"] = [int(lines[0]), int(lines[-1])]
    edges["hot_jobs"] = []
    if edges["hot_mhz"] is None:
        edges["hot_jobs"] = [fr.job_key(s, ant) for s in symbols[first:first + count]]
    clear_at = case.locks[0]["s0"] + METER_CLEAR_AFTER_S0
    read_at = case.run_cycles - METER_READ_BEFORE_END
    first_cycle = case.adc_first_cycle + rm.CYC_PER_ADC * int(lines[0])
    last_cycle = case.adc_first_cycle + rm.CYC_PER_ADC * int(lines[-1])
    if first_cycle < clear_at + METER_GUARD or last_cycle > read_at - METER_GUARD:
        raise rm.RxError("the hot samples must lie between the meter clear and read")


# EXPECTATIONS


def raw_stream(model, car, ant):
    """Stream samples of lock 0 after gain, before rounding and saturation."""
    origin = model.case.lock_line(0)
    first = -origin
    start = first - first % rm.ADC_PER_TS
    x = np.concatenate((np.zeros(first - start), model.adc[:, ant]))
    n = np.arange(start, start + x.size)
    y = x * np.exp(-2j * np.pi * rm.nco_phase(model.case.locks[0], car, n) / rm.PHASE_MOD)
    gain = model.case.locks[0]["banks"][0]["gain"][car][ant] / rm.tm.U15
    return gain * rm.decimate(y), gain


def ddc_saturations(model):
    """(certain, possible) stream samples with I or Q saturated, over all
    eight streams. Each part lies within 0.5 + g (0.0905 + 2.9e-5 A_j) of
    the model before the saturation (DDC precision rule)."""
    certain = possible = 0
    for car in range(rm.N_CAR):
        for ant in range(rm.N_ANT):
            v, gain = raw_stream(model, car, ant)
            _, a = rb.abs_stream(model, 0, ant)
            internal = ddc_coef.STREAM_INTERNAL + ddc_coef.STREAM_NCO * a[:v.size]
            bound = ddc_coef.STREAM_ROUND + gain * internal
            hit = np.zeros(v.size, dtype=bool)
            near = np.zeros(v.size, dtype=bool)
            for part in (v.real, v.imag):
                hit |= (part > 32767 + bound) | (part < -32768 - bound)
                near |= (part > 32767 - bound) | (part < -32768 + bound)
            certain += int(hit.sum())
            possible += int(near.sum())
    return certain, possible


def verify(case, iq):
    """Refuse a case whose model output misses the plan."""
    kind = case.data["edges"]["kind"]
    model = rm.RxModel(case, iq[:, :, 0] + 1j * iq[:, :, 1])
    if kind == "comp_clip":
        verify_clip(case, model)
        return
    for symbol in case.symbols:
        for ant in range(rm.N_ANT):
            peaks = fr.stage_peaks(model.window(symbol, ant), symbol["fft_shift"])
            if max(peaks[:-1]) >= fr.CLEAR_BELOW or peaks[-1] > 32767 - 16:
                raise rm.RxError("%s: a stage of a job comes near the FFT's range" % kind)
            values = rm.interleave(model.bins(symbol, ant))
            planned = planned_rbs(case, symbol, ant) or {}
            for rb_index in range(symbol["n_rb"]):
                part = values[24 * rb_index:24 * rb_index + 24]
                e = rm.exponent_of(np.clip(np.round(part), -32768, 32767))
                want = planned.get(rb_index, (0, PLAIN))[0]
                if e != want:
                    raise rm.RxError("%s: RB %d of a symbol has exponent %d in the model, %d"
                                     " planned" % (kind, rb_index, e, want))


def verify_clip(case, model):
    edges = case.data["edges"]
    hot = [list(j) for j in edges["hot_jobs"]]
    for symbol in case.symbols:
        for ant in range(rm.N_ANT):
            state = fr.verdict(fr.symbol_peak(model, symbol, ant))
            if state is None:
                raise rm.RxError("comp_clip: a job lies in the band where no FFT prediction"
                                 " is made")
            if state != (fr.job_key(symbol, ant) in hot):
                raise rm.RxError("comp_clip: FFT saturation of %s is %s, planned %s"
                                 % (fr.job_key(symbol, ant), state, not state))
    certain, possible = ddc_saturations(model)
    if hot and certain == 0:
        raise rm.RxError("comp_clip: no stream sample saturates in the DDC")
    if not hot and possible:
        raise rm.RxError("comp_clip: a stream sample comes near saturation with the tone"
                         " outside the carriers")
    edges["ddc_saturations"] = [certain, possible]
    print("DDC saturation in %d to %d stream samples, FFT saturation in %d jobs"
          % (certain, possible, len(hot)))


# CHECKS AFTER THE RUN


def published_blocks(checker):
    """(slot, symbol, antenna, status, block) of every symbol slot of lock 0."""
    out = []
    for slot in checker.dump.slots:
        if slot.ring not in range(rm.N_CAR):
            continue
        h0 = slot.header[0]
        tag = (h0 & 0x3FF, (h0 >> 10) & 0xF, (h0 >> 14) & 0xF)
        for symbol in carrier_symbols(checker.case, slot.ring):
            if (symbol["sfn"], symbol["subframe"], symbol["symbol"]) == tag:
                for ant in range(rm.N_ANT):
                    status = (slot.header[2] >> (8 * ant)) & 0xFF
                    out.append((slot, symbol, ant, status, slot.blocks[ant]))
                break
    return out


def counter(checker, name):
    return checker.dump.counters.get(rm.COUNTERS.index(name))


def in_range(checker, name, low, high, why):
    got = counter(checker, name)
    if got is None:
        checker.fail("counter %s was not read, so %s is unchecked" % (name, why))
        return
    print("counter %s %d, expected %d to %d (%s)" % (name, got, low, high, why))
    if not low <= got <= high:
        checker.fail("counter %s: %d, expected %d to %d (%s)" % (name, got, low, high, why))


def check(checker):
    edges = checker.case.data.get("edges")
    if edges is None:
        return
    blocks = published_blocks(checker)
    if not blocks:
        checker.fail("%s: no symbol slot to check" % edges["kind"])
        return
    if edges["kind"] == "comp_zero":
        check_zero(checker, blocks)
    elif edges["kind"] == "comp_clip":
        check_clip(checker, edges)
    else:
        check_rbs(checker, blocks, edges["kind"])


def check_zero(checker, blocks):
    """Every stage maps exact zeros to exact zeros, so every RB is e = 0 with
    zero mantissas and the padding is zero."""
    for slot, symbol, ant, status, block in blocks:
        if status:
            checker.fail("line %d ant %d: status 0x%02X with zero input" % (slot.line, ant, status))
        if any(block):
            first = next(k for k, b in enumerate(block) if b)
            checker.fail("line %d ant %d: byte %d of the block is 0x%02X with zero input (RB %d)"
                         % (slot.line, ant, first, block[first], first // rm.RB_BYTES_COMP))
    for name in ("sat_ddc", "sat_fft", "sat_pack"):
        in_range(checker, name, 0, 0, "zero input")


def check_rbs(checker, blocks, kind):
    """Each planned RB carries its planned exponent and every other RB e = 0.
    A saturated value shows mantissa 255 and a value near -32,768 mantissa
    -256. Every exponent 0 to 7 must be seen, and in the ramp both marks."""
    seen = set()
    marks = set()
    for slot, symbol, ant, status, block in blocks:
        if status & 0x5:
            continue
        planned = planned_rbs(checker.case, symbol, ant)
        for rb_index in range(symbol["n_rb"]):
            e, m = rm.unpack_rb_comp(block[28 * rb_index:28 * rb_index + 28])
            want, mark = planned.get(rb_index, (0, PLAIN))
            where = "line %d ant %d RB %d" % (slot.line, ant, rb_index)
            if e != want:
                checker.fail("%s: exponent %d, the planned %s gives %d"
                             % (where, e, "tone" if rb_index in planned else "empty RB", want))
                continue
            if rb_index in planned:
                seen.add(e)
            if mark == SATURATED and m.max() != MANT_MAX:
                checker.fail("%s: saturated RB with largest mantissa %d, expected %d"
                             % (where, m.max(), MANT_MAX))
            elif mark == NEGATIVE_FULL and m.min() != MANT_MIN:
                checker.fail("%s: RB near -32,768 with smallest mantissa %d, expected %d"
                             % (where, m.min(), MANT_MIN))
            else:
                marks.add(mark)
    missing = sorted(set(range(8)) - seen)
    if missing:
        checker.fail("%s: exponents %s never seen on a planned RB" % (kind, missing))
    if kind == "comp_ramp" and not {SATURATED, NEGATIVE_FULL} <= marks:
        checker.fail("comp_ramp: no saturated RB or no RB near -32,768 was checked")
    low, high = packer_range(checker)
    in_range(checker, "sat_pack", low, high, "one per saturated RB")
    in_range(checker, "sat_fft", 0, 0, "every FFT value inside its range")


def packer_range(checker):
    """RBs that must (required symbols) and may (all listed symbols)
    saturate the packer: a value above 32,703.5 by more than B_k, or not
    below it by more than B_k."""
    low = high = 0
    for symbol in checker.case.symbols:
        if not symbol["comp"]:
            continue
        for ant in range(rm.N_ANT):
            _, ref, bound = checker.reference(symbol, ant)
            values = rm.interleave(ref)
            for rb_index in range(symbol["n_rb"]):
                part = values[24 * rb_index:24 * rb_index + 24]
                near = bound[24 * rb_index:24 * rb_index + 24]
                if symbol["required"] and np.any(part > rb.PACK_SAT_FROM + near):
                    low += 1
                if np.any(part > rb.PACK_SAT_FROM - near):
                    high += 1
    return low, high


def check_clip(checker, edges):
    low, high = edges["ddc_saturations"]
    in_range(checker, "sat_ddc", low, high, "stream samples with I or Q saturated")
    hot = [list(j) for j in edges["hot_jobs"]]
    required = [s for s in checker.case.symbols if s["required"]]
    jobs = sum(1 for s in required for ant in range(rm.N_ANT) if fr.job_key(s, ant) in hot)
    in_range(checker, "sat_fft", jobs, fr.EVENT_SPAN * len(hot),
             "a cycle to a job time per hot job")
    for slot, symbol, ant, status, block in published_blocks(checker):
        if fr.job_key(symbol, ant) in hot and not status & 0x2:
            checker.fail("line %d ant %d: saturated bit clear on a hot job" % (slot.line, ant))
    if not hot:
        low, high = packer_range(checker)
        in_range(checker, "sat_pack", low, high, "one per saturated RB")
