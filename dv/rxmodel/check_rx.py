import os
import sys

import numpy as np

import fft_range as fr
import rx_budget as rb
import rx_edges
import rx_model as rm

SNR_MIN_DB = 60.0  # uncompressed carriers at 100 RBs
PRACH_SNR_MIN_DB = 60.0  # every PRACH repetition
DETECT_TOLERANCE = 1.0  # correlation steps between the peak and the sent delay
DETECT_PEAK_DB = {839: 11.0, 139: 10.0}  # peak over the mean of the correlation, by N_ZC
SNR_RB = 100
SLOT_FIELDS = 3 + rm.HDR_WORDS + rm.N_ANT
MAX_LISTED = 40
DROP_REASONS = ("ring_full", "slot_size", "stopped", "flush", "reset", "header_err", "refused")
REFUSED_OVERRUNS = 4  # one per antenna of the carrier
NO_DROP_COUNTERS = ("overrun", "ring_full", "slot_size", "bus_err")  # 0 in a frame-periodic case
EVT_OVERRUN = rm.COUNTERS.index("overrun")
EVT_BUS_ERR = rm.COUNTERS.index("bus_err")


class Slot:
    __slots__ = ("ring", "index", "cycle", "header", "blocks", "line")


class Dump:
    """slots.txt as the testbench wrote it."""

    def __init__(self):
        self.slots = []
        self.drops = {}
        self.prach_drops = {}
        self.expect = {}
        self.counters = {}
        self.end = None


def parse_slots(path):
    dump = Dump()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            where = "%s:%d" % (path, number)
            if dump.end is not None:
                raise rm.RxError("%s: line after END" % where)
            tokens = line.split()
            try:
                if tokens[0] == "END" and len(tokens) == 2:
                    dump.end = int(tokens[1])
                elif tokens[0] == "CNT" and len(tokens) == 3:
                    dump.counters[int(tokens[1])] = int(tokens[2], 16)
                elif tokens[0] == "EXPECT" and len(tokens) in (3, 4):
                    low = int(tokens[2])
                    high = int(tokens[-1])
                    if high < low:
                        raise ValueError
                    dump.expect[int(tokens[1])] = (low, high)
                elif tokens[0] in ("DROP", "PDROP") and len(tokens) == 7 and tokens[6] in DROP_REASONS:
                    drops = dump.drops if tokens[0] == "DROP" else dump.prach_drops
                    key = tuple(int(t) for t in tokens[1:6])
                    if key in drops:
                        raise ValueError
                    drops[key] = tokens[6]
                elif len(tokens) == SLOT_FIELDS:
                    dump.slots.append(parse_slot(tokens, number))
                else:
                    raise ValueError
            except ValueError:
                raise rm.RxError("%s: unparsed line" % where) from None
    if dump.end is None:
        raise rm.RxError("%s: no END line, the dump is truncated" % path)
    if dump.counters and sorted(dump.counters) != list(range(len(rm.COUNTERS))):
        raise rm.RxError("%s: CNT lines must list every counter 0 to %d"
                         % (path, len(rm.COUNTERS) - 1))
    return dump


def parse_slot(tokens, number):
    slot = Slot()
    slot.ring, slot.index, slot.cycle = (int(t) for t in tokens[:3])
    words = tokens[3:3 + rm.HDR_WORDS]
    if any(len(w) != 8 for w in words):
        raise ValueError
    slot.header = [int(w, 16) for w in words]
    slot.blocks = [bytes.fromhex(b) for b in tokens[3 + rm.HDR_WORDS:]]
    slot.line = number
    return slot


def field(word, hi, lo):
    return (word >> lo) & ((1 << (hi - lo + 1)) - 1)


# STREAM TALLY


class Tally:
    """Worst symbol of one stream."""

    def __init__(self, car, ant):
        self.car = car
        self.ant = ant
        self.symbols = 0
        self.worst_snr = float("inf")
        self.worst_snr_at = "-"
        self.worst_ratio = 0.0
        self.worst_ratio_at = "-"

    def add(self, tag, snr, ratio):
        self.symbols += 1
        if snr < self.worst_snr:
            self.worst_snr, self.worst_snr_at = snr, tag
        if ratio > self.worst_ratio:
            self.worst_ratio, self.worst_ratio_at = ratio, tag


class PrachTally:
    """Worst PRACH repetition of one stream."""

    def __init__(self):
        self.count = 0
        self.worst_snr = float("inf")
        self.worst_snr_at = "-"
        self.worst_ratio = 0.0
        self.worst_ratio_at = "-"
        self.detected = 0
        self.worst_peak_db = float("inf")

    def add(self, tag, snr, ratio):
        self.count += 1
        if snr < self.worst_snr:
            self.worst_snr, self.worst_snr_at = snr, tag
        if ratio > self.worst_ratio:
            self.worst_ratio, self.worst_ratio_at = ratio, tag


def prach_tag(rep):
    return "L%d SFN %d sf %d rep %d f%d" % (rep["lock"], rep["sfn"], rep["subframe"], rep["rep"],
                                           rep["format"])


# PREAMBLE DETECTION


def correlation_step_ts(fmt_number):
    """Time resolution of the correlation, Ts: the sequence over N_ZC."""
    fmt = rm.PRACH_FORMATS[fmt_number]
    return fmt["seq"] / fmt["n_zc"]


def correlate(bins, root, n_zc):
    """Power of the cyclic correlation of the returned bins with the root
    sequence: the bins times the conjugate of the root's DFT, then the IDFT.
    Index i is a delay of i correlation steps, modulo N_ZC."""
    product = np.asarray(bins) * np.conj(rm.zc_spectrum(root, n_zc))
    return np.abs(np.fft.ifft(product)) ** 2


def expected_peak(rep):
    """Correlation index, fractional, of the sent delay and cyclic shift: a
    delay of d Ts moves the peak by d / step, and the cyclic shift C_v
    (x_u(n + C_v)) moves it back by C_v."""
    n_zc = rm.PRACH_FORMATS[rep["format"]]["n_zc"]
    return (rep["delay"] / correlation_step_ts(rep["format"]) - rep["cyclic_shift"]) % n_zc


def detect(bins, rep):
    """(peak index, expected index, peak over mean in dB, found) of a repetition's bins."""
    n_zc = rm.PRACH_FORMATS[rep["format"]]["n_zc"]
    power = correlate(bins, rep["root"], n_zc)
    peak = int(np.argmax(power))
    want = expected_peak(rep)
    distance = abs(peak - want) % n_zc
    distance = min(distance, n_zc - distance)
    mean = float(np.mean(power))
    ratio_db = 10 * np.log10(power[peak] / mean) if mean > 0 else 0.0
    return peak, want, ratio_db, distance < DETECT_TOLERANCE and ratio_db >= DETECT_PEAK_DB[n_zc]


def symbol_key(symbol):
    return (symbol["lock"], symbol["car"], symbol["frame"], symbol["subframe"], symbol["symbol"])


def prach_key(rep):
    return (rep["lock"], rep["car"], rep["frame"], rep["subframe"], rep["rep"])


def tag_of(symbol):
    return "L%d SFN %d sf %d sym %d" % (symbol["lock"], symbol["sfn"], symbol["subframe"],
                                        symbol["symbol"])


# CHECKS


class Checker:
    def __init__(self, case, model, dump):
        self.case = case
        self.model = model
        self.dump = dump
        self.failures = []
        self.tallies = {(c, a): Tally(c, a) for c in range(rm.N_CAR) for a in range(rm.N_ANT)}
        self.prach_tallies = {(c, a): PrachTally()
                              for c in range(rm.N_CAR) for a in range(rm.N_ANT)}
        self.checked = 0
        self.prach_checked = 0
        drops_ok = not rm.is_periodic(case)
        self.lost_ok = drops_ok and dump.expect.get(EVT_OVERRUN, (0, 0))[1] > 0
        self.bus_ok = drops_ok and dump.expect.get(EVT_BUS_ERR, (0, 0))[1] > 0
        self.published = set()
        self.prach_published = set()
        self.sat_seen = 0
        self.references = {}

    def fail(self, text):
        self.failures.append(text)

    def run(self):
        resets = sorted(r["cycle"] for r in self.case.data.get("resets", []))
        for ring in range(rm.N_RING):
            slots = [s for s in self.dump.slots if s.ring == ring]
            if ring >= rm.N_CAR:
                self.prach_ring_order(ring, slots, resets)
                continue
            self.ring_order(ring, slots, resets)
        for slot in self.dump.slots:
            if slot.ring not in range(rm.N_RING):
                self.fail("line %d: ring %d does not exist" % (slot.line, slot.ring))
        self.drops_named()
        self.counters()
        self.overruns(resets)
        self.fft_saturation()
        rx_edges.check(self)
        if self.checked == 0:
            self.fail("no symbol was checked")
        if any(r["required"] for r in self.case.data.get("prach", [])) and self.prach_checked == 0:
            self.fail("no PRACH repetition was checked")

    def ring_order(self, ring, slots, resets):
        expected = [s for s in self.case.symbols if s["car"] == ring]
        cfg = self.case.rings[ring]
        pointer = 0
        seq = 0
        epoch = 0
        for slot in slots:
            while epoch < len(resets) and slot.cycle >= resets[epoch]:
                epoch += 1
                seq = 0
            if not 0 <= slot.index < max(cfg["slots"], 1):
                self.fail("line %d: ring %d slot index %d outside 0..%d"
                          % (slot.line, ring, slot.index, cfg["slots"] - 1))
            if slot.header[3] != seq:
                self.fail("line %d: ring %d sequence number %d, expected %d"
                          % (slot.line, ring, slot.header[3], seq))
            seq = slot.header[3] + 1
            h0 = slot.header[0]
            tag = (field(h0, 9, 0), field(h0, 13, 10), field(h0, 17, 14))
            found = None
            for k in range(pointer, len(expected)):
                s = expected[k]
                if (s["sfn"], s["subframe"], s["symbol"]) == tag:
                    found = k
                    break
            if found is None:
                self.fail("line %d: ring %d slot SFN %d sf %d sym %d is no expected symbol"
                          % ((slot.line, ring) + tag))
                continue
            for s in expected[pointer:found]:
                self.missing(s)
            pointer = found + 1
            self.published.add(symbol_key(expected[found]))
            self.slot(slot, expected[found])
        for s in expected[pointer:]:
            self.missing(s)

    def sequence(self, ring, slot, state, resets):
        """Slot index and sequence number checks; state is [seq, epoch]."""
        cfg = self.case.rings[ring]
        while state[1] < len(resets) and slot.cycle >= resets[state[1]]:
            state[1] += 1
            state[0] = 0
        if not 0 <= slot.index < max(cfg["slots"], 1):
            self.fail("line %d: ring %d slot index %d outside 0..%d"
                      % (slot.line, ring, slot.index, cfg["slots"] - 1))
        if slot.header[3] != state[0]:
            self.fail("line %d: ring %d sequence number %d, expected %d"
                      % (slot.line, ring, slot.header[3], state[0]))
        state[0] = slot.header[3] + 1

    def prach_ring_order(self, ring, slots, resets):
        car = ring - rm.N_CAR
        expected = [r for r in self.case.data.get("prach", []) if r["car"] == car]
        pointer = 0
        state = [0, 0]
        for slot in slots:
            self.sequence(ring, slot, state, resets)
            h0 = slot.header[0]
            tag = (field(h0, 9, 0), field(h0, 13, 10), field(h0, 17, 14))
            found = None
            for k in range(pointer, len(expected)):
                r = expected[k]
                if (r["sfn"], r["subframe"], r["rep"]) == tag:
                    found = k
                    break
            if found is None:
                self.fail("line %d: ring %d slot SFN %d sf %d rep %d is no expected PRACH"
                          " repetition" % ((slot.line, ring) + tag))
                continue
            for r in expected[pointer:found]:
                self.prach_missing(r)
            pointer = found + 1
            self.prach_published.add(prach_key(expected[found]))
            self.prach_slot(slot, expected[found])
        for r in expected[pointer:]:
            self.prach_missing(r)

    def prach_missing(self, rep):
        if rep["required"] and prach_key(rep) not in self.dump.prach_drops:
            self.fail("carrier %d %s: required PRACH repetition missing"
                      % (rep["car"], prach_tag(rep)))

    def prach_slot(self, slot, rep):
        where = "line %d (PRACH carrier %d %s)" % (slot.line, rep["car"], prach_tag(rep))
        h = slot.header
        size = rm.prach_block_bytes(rep["format"])
        want = {
            "carrier": (field(h[0], 18, 18), rep["car"]),
            "kind": (field(h[0], 19, 19), 1),
            "extended CP": (field(h[0], 20, 20), 0),
            "format": (field(h[1], 6, 0), rep["format"]),
            "compressed": (field(h[1], 8, 8), 0),
            "data bytes": (field(h[4], 15, 0), size),
        }
        for name, (got, expect) in want.items():
            if got != expect:
                self.fail("%s: header %s %d, expected %d" % (where, name, got, expect))
        if any(h[5:]):
            self.fail("%s: header words 5 to 15 not zero" % where)
        for ant in range(rm.N_ANT):
            status = field(h[2], 8 * ant + 7, 8 * ant)
            self.prach_antenna(where, slot.blocks[ant], status, rep, ant, size)

    def prach_antenna(self, where, block, status, rep, ant, size):
        where = "%s ant %d" % (where, ant)
        if status & ~0x7:
            self.fail("%s: status 0x%02X has undefined bits" % (where, status))
        lost = status & (1 << 0)
        bus = status & (1 << 2)
        if lost and not self.lost_ok:
            self.fail("%s: antenna lost" % where)
        if bus and not self.bus_ok:
            self.fail("%s: bus error status" % where)
        if lost or bus:
            return
        if len(block) != rm.padded(size):
            self.fail("%s: block of %d bytes, expected %d" % (where, len(block), rm.padded(size)))
            return
        if any(block[size:]):
            self.fail("%s: padding not zero" % where)
        ref, bound = self.prach_reference(rep, ant)
        values = rm.unpack_prach_block(block, ref.size)
        dut = values[0::2] + 1j * values[1::2]
        model = rm.interleave(ref)
        excess = float(np.max(np.abs(values - np.clip(model, -32768, 32767)) / bound))
        snr = rm.tm.snr_db(ref, dut)
        tally = self.prach_tallies[(rep["car"], ant)]
        tally.add(prach_tag(rep), snr, excess)
        self.prach_checked += 1
        if excess > 1.0:
            self.fail("%s: bin error %.2f times the bound of %.2f to %.2f LSB"
                      % (where, excess, bound.min(), bound.max()))
        if snr < PRACH_SNR_MIN_DB:
            self.fail("%s: SNR %.1f dB below %.0f dB" % (where, snr, PRACH_SNR_MIN_DB))
        must = bool(np.any(model > 32767 + bound) or np.any(model < -32768 - bound))
        may = bool(np.any(model > 32767 - bound) or np.any(model < -32768 + bound))
        flagged = bool(status & (1 << 1))
        if must and not flagged:
            self.fail("%s: saturated bit clear, the model's bins saturate" % where)
        if flagged and not may:
            self.fail("%s: saturated bit set, the model's bins stay inside 16 bits" % where)
        if rep.get("detect"):
            peak, want, ratio_db, found = detect(dut, rep)
            tally.worst_peak_db = min(tally.worst_peak_db, ratio_db)
            if found:
                tally.detected += 1
            else:
                self.fail("%s: preamble root %d peak at step %d (%.1f dB over the mean), sent delay"
                          " at step %.2f" % (where, rep["root"], peak, ratio_db, want))

    # MODEL OUTPUT
    # Each symbol or repetition is modelled once, a later frame of a
    # frame-periodic case as its twin in frame 1.

    def reference(self, symbol, ant):
        """(FFT stage peak, bins, per-value bound) of a symbol on an antenna."""
        twin = rm.periodic_item(self.case, symbol)
        key = ("sym",) + symbol_key(twin) + (ant,)
        if key not in self.references:
            peak = fr.symbol_peak(self.model, twin, ant)
            ref = self.model.bins(twin, ant)
            bound = np.repeat(rb.bin_bound(self.model, twin, ant, ref), 2)
            self.references[key] = (peak, ref, bound)
        return self.references[key]

    def prach_reference(self, rep, ant):
        twin = rm.periodic_item(self.case, rep)
        key = ("prach",) + prach_key(twin) + (ant,)
        if key not in self.references:
            ref = self.model.prach_bins(twin, ant)
            self.references[key] = (ref, np.repeat(rb.prach_bound(self.model, twin, ant, ref), 2))
        return self.references[key]

    def missing(self, symbol):
        if symbol["required"] and symbol_key(symbol) not in self.dump.drops:
            self.fail("carrier %d %s: required symbol missing" % (symbol["car"], tag_of(symbol)))

    def slot(self, slot, symbol):
        where = "line %d (carrier %d %s)" % (slot.line, symbol["car"], tag_of(symbol))
        h = slot.header
        n_rb, comp = symbol["n_rb"], symbol["comp"]
        size = rm.block_bytes(n_rb, comp)
        want = {
            "carrier": (field(h[0], 18, 18), symbol["car"]),
            "kind": (field(h[0], 19, 19), 0),
            "extended CP": (field(h[0], 20, 20), symbol["cp_ext"]),
            "RB count": (field(h[1], 6, 0), n_rb),
            "compressed": (field(h[1], 8, 8), comp),
            "data bytes": (field(h[4], 15, 0), size),
        }
        for name, (got, expect) in want.items():
            if got != expect:
                self.fail("%s: header %s %d, expected %d" % (where, name, got, expect))
        if any(h[5:]):
            self.fail("%s: header words 5 to 15 not zero" % where)
        for ant in range(rm.N_ANT):
            status = field(h[2], 8 * ant + 7, 8 * ant)
            self.antenna(where, slot.blocks[ant], status, symbol, ant, size)

    def antenna(self, where, block, status, symbol, ant, size):
        where = "%s ant %d" % (where, ant)
        if status & ~0x7:
            self.fail("%s: status 0x%02X has undefined bits" % (where, status))
        lost = status & (1 << 0)
        bus = status & (1 << 2)
        if lost and not self.lost_ok:
            self.fail("%s: antenna lost" % where)
        if bus and not self.bus_ok:
            self.fail("%s: bus error status" % where)
        if lost or bus:
            return
        if len(block) != rm.padded(size):
            self.fail("%s: block of %d bytes, expected %d" % (where, len(block), rm.padded(size)))
            return
        if any(block[size:]):
            self.fail("%s: padding not zero" % where)
        peak, ref, bound = self.reference(symbol, ant)
        if fr.verdict(peak):
            self.saturated_job(where, status, peak)
            return
        if symbol["comp"]:
            dut, excess, sat = self.compressed(where, block, ref, bound)
        else:
            dut, excess, sat = self.uncompressed(block, ref, bound)
        snr = rm.tm.snr_db(ref, dut)
        tag = tag_of(symbol)
        self.tallies[(symbol["car"], ant)].add(tag, snr, excess)
        self.checked += 1
        if excess > 1.0:
            self.fail("%s: bin error %.2f times the bound of %.2f to %.2f LSB"
                      % (where, excess, bound.min(), bound.max()))
        if not symbol["comp"] and symbol["n_rb"] == SNR_RB and snr < SNR_MIN_DB:
            self.fail("%s: SNR %.1f dB below %.0f dB" % (where, snr, SNR_MIN_DB))
        must, may = sat
        may = may or peak >= fr.CLEAR_BELOW
        flagged = bool(status & (1 << 1))
        if must and not flagged:
            self.fail("%s: saturated bit clear, the model's bins saturate" % where)
        if flagged and not may:
            self.fail("%s: saturated bit set, the model's bins stay inside 16 bits and its FFT"
                      " stages peak at %.2f of full scale" % (where, peak / fr.FULL_SCALE))

    def uncompressed(self, block, ref, bound):
        values = np.concatenate([rm.unpack_rb_iq(block[48 * r:48 * r + 48])
                                 for r in range(len(ref) // 12)])
        dut = values[0::2] + 1j * values[1::2]
        model = rm.interleave(ref)
        error = np.abs(values - np.clip(model, -32768, 32767))
        must = bool(np.any(model > 32767 + bound) or np.any(model < -32768 - bound))
        may = bool(np.any(model > 32767 - bound) or np.any(model < -32768 + bound))
        return dut, float(np.max(error / bound)), (must, may)

    def compressed(self, where, block, ref, bound):
        model = rm.interleave(ref)
        decoded = np.zeros(model.size)
        excess = 0.0
        must = bool(np.any(model > 32767 + bound) or np.any(model < -32768 - bound))
        may = bool(np.any(model > 32767 - bound) or np.any(model < -32768 + bound))
        for r in range(len(ref) // 12):
            e, m = rm.unpack_rb_comp(block[28 * r:28 * r + 28])
            part = model[24 * r:24 * r + 24]
            near = bound[24 * r:24 * r + 24]
            if e > 7:
                self.fail("%s RB %d: exponent byte %d" % (where, r, e))
                continue
            if e and m.max() < 128 and m.min() > -128:
                self.fail("%s RB %d: exponent %d is not the smallest that fits" % (where, r, e))
            low, high = rb.exponent_range(part, near)
            if not low <= e <= high:
                self.fail("%s RB %d: exponent %d, the model allows %d to %d"
                          % (where, r, e, low, high))
            d = rm.decompress_rb(e, m)
            decoded[24 * r:24 * r + 24] = d
            limit = near + rb.compression_step(e)
            clipped = np.clip(part, -32768, 32767)
            excess = max(excess, float(np.max(np.abs(d - clipped) / limit)))
            may = may or bool(np.any(part > rb.PACK_SAT_FROM - near))
            must = must or bool(np.any(part > rb.PACK_SAT_FROM + near))
        dut = decoded[0::2] + 1j * decoded[1::2]
        return dut, excess, (must, may)

    def drops_named(self):
        """Every DROP and PDROP line names an expected symbol or repetition
        that has no published slot."""
        for drops, expected, key_of, published, kind in (
                (self.dump.drops, self.case.symbols, symbol_key, self.published, "DROP"),
                (self.dump.prach_drops, self.case.data.get("prach", []), prach_key,
                 self.prach_published, "PDROP")):
            known = {key_of(s) for s in expected}
            for key, reason in sorted(drops.items()):
                if rm.is_periodic(self.case):
                    self.fail("%s %s %s: a frame-periodic case allows no drop"
                              % (kind, " ".join(str(k) for k in key), reason))
                elif key not in known:
                    self.fail("%s %s %s: no such expected %s" % (
                        kind, " ".join(str(k) for k in key), reason,
                        "symbol" if kind == "DROP" else "PRACH repetition"))
                elif key in published:
                    self.fail("%s %s %s: the slot was published" % (
                        kind, " ".join(str(k) for k in key), reason))

    def expected_count(self, index):
        """(low, high) of a counter at the end of the run, or None where it is open."""
        if rm.is_periodic(self.case) and rm.COUNTERS[index] in NO_DROP_COUNTERS:
            return 0, 0
        if index in self.dump.expect:
            return self.dump.expect[index]
        name = rm.COUNTERS[index]
        if name in self.case.expect_counters:
            return self.case.expect_counters[name], self.case.expect_counters[name]
        return None

    def counters(self):
        if not self.dump.counters:
            return
        for index, name in enumerate(rm.COUNTERS):
            got = self.dump.counters[index]
            expected = self.expected_count(index)
            if expected is None:
                continue
            low, high = expected
            if not low <= got <= high:
                want = "%d" % low if low == high else "%d to %d" % (low, high)
                self.fail("counter %s: %d, expected %s" % (name, got, want))

    def overruns(self, resets):
        """The overrun counter, cleared at the last reset, holds at least the
        lost antennas of the slots published since and four for each refused
        symbol or repetition since."""
        if not self.dump.counters:
            return
        since = resets[-1] if resets else 0
        lost = sum(field(slot.header[2], 8 * ant, 8 * ant)
                   for slot in self.dump.slots if slot.cycle >= since for ant in range(rm.N_ANT))
        refused = 0
        for drops, expected, key_of in ((self.dump.drops, self.case.symbols, symbol_key),
                                        (self.dump.prach_drops, self.case.data.get("prach", []),
                                         prach_key)):
            for s in expected:
                if drops.get(key_of(s)) == "refused" and s["first_cycle"] >= since:
                    refused += 1
        got = self.dump.counters[EVT_OVERRUN]
        if got < lost + REFUSED_OVERRUNS * refused:
            self.fail("counter overrun: %d, below the %d lost antennas of published slots and %d"
                      " for %d refused" % (got, lost, REFUSED_OVERRUNS * refused, refused))

    # FFT SATURATION

    def saturated_job(self, where, status, peak):
        """A job whose FFT stages exceed the range in the model. Its bins are
        whatever the saturation left and are not checked for accuracy."""
        self.sat_seen += 1
        if not status & (1 << 1):
            self.fail("%s: saturated bit clear, an FFT stage of the model peaks at %.2f of full"
                      " scale" % (where, peak / fr.FULL_SCALE))
        print("%s: FFT stages peak at %.2f of full scale, saturated bit %d, bins not checked for"
              " accuracy" % (where, peak / fr.FULL_SCALE, (status >> 1) & 1))

    def fft_saturation(self):
        """Runs that plan FFT saturation: the model must predict it for
        exactly the planned jobs and refuse no job, every planned job must have
        been checked, and the FFT counter must lie between one cycle per
        planned job and the cycles those jobs spend in the unit."""
        plan = self.case.data.get("sat")
        if plan is None:
            return
        planned = [list(job) for job in plan["jobs"]]
        predicted = []
        for symbol in self.case.symbols:
            for ant in range(rm.N_ANT):
                peak = fr.symbol_peak(self.model, symbol, ant)
                state = fr.verdict(peak)
                if state is None:
                    self.fail("carrier %d %s ant %d: FFT stages peak at %.2f of full scale, in the"
                              " band where no prediction is made"
                              % (symbol["car"], tag_of(symbol), ant, peak / fr.FULL_SCALE))
                elif state:
                    predicted.append(fr.job_key(symbol, ant))
        for rep in self.case.data.get("prach", []):
            for ant in range(rm.N_ANT):
                peak = fr.stage_peak(self.model.prach_capture(rep, ant), rep["fft_shift"], False)
                if fr.verdict(peak) is not False:
                    self.fail("carrier %d %s ant %d: FFT stages peak at %.2f of full scale, a"
                              " PRACH job is planned clear of saturation"
                              % (rep["car"], prach_tag(rep), ant, peak / fr.FULL_SCALE))
        if sorted(predicted) != sorted(planned):
            self.fail("the model predicts FFT saturation in jobs %s, the stimulus planned %s"
                      % (predicted, planned))
        if self.sat_seen != len(planned):
            self.fail("%d saturating antenna blocks checked, %d planned"
                      % (self.sat_seen, len(planned)))
        if not self.dump.counters:
            self.fail("no counters in the dump, the FFT saturation counter is unchecked")
            return
        got = self.dump.counters[rm.COUNTERS.index("sat_fft")]
        low, high = len(planned), fr.EVENT_SPAN * len(planned)
        print("FFT saturation counter %d, expected %d to %d" % (got, low, high))
        if not low <= got <= high:
            self.fail("counter sat_fft: %d, expected %d to %d" % (got, low, high))


# REPORT


def report(checker):
    print("%-4s %-4s %8s %10s  %-28s %10s  %s" % ("car", "ant", "symbols", "SNR (dB)", "at",
                                                 "err/bound", "at"))
    for (car, ant), tally in sorted(checker.tallies.items()):
        if not tally.symbols:
            continue
        print("%-4d %-4d %8d %10.2f  %-28s %10.3f  %s" % (
            car, ant, tally.symbols, tally.worst_snr, tally.worst_snr_at, tally.worst_ratio,
            tally.worst_ratio_at))
    if checker.prach_checked:
        print("%-4s %-4s %8s %10s  %-28s %10s  %8s %9s" % (
            "car", "ant", "PRACH", "SNR (dB)", "at", "err/bound", "detected", "peak (dB)"))
        for (car, ant), tally in sorted(checker.prach_tallies.items()):
            if not tally.count:
                continue
            print("%-4d %-4d %8d %10.2f  %-28s %10.3f  %8d %9.1f" % (
                car, ant, tally.count, tally.worst_snr, tally.worst_snr_at, tally.worst_ratio,
                tally.detected, tally.worst_peak_db))
    print("%d slots, %d antenna blocks and %d PRACH blocks checked"
          % (len(checker.dump.slots), checker.checked, checker.prach_checked))
    if checker.dump.counters:
        words = []
        for index, name in enumerate(rm.COUNTERS):
            expected = checker.expected_count(index)
            if expected is None:
                want = "open"
            elif expected[0] == expected[1]:
                want = "%d" % expected[0]
            else:
                want = "%d to %d" % expected
            words.append("%s %d (%s)" % (name, checker.dump.counters[index], want))
        print("counters: %s" % ", ".join(words))
    for text in checker.failures[:MAX_LISTED]:
        print("FAIL: %s" % text)
    if len(checker.failures) > MAX_LISTED:
        print("... %d more failures" % (len(checker.failures) - MAX_LISTED))


def check(rundir):
    """Failure lines of one run folder, and the checker for its report."""
    case = rm.Case.load(rundir)
    adc = rm.read_adc(os.path.join(rundir, "adc.hex"))
    if adc.shape[0] != case.adc_lines:
        raise rm.RxError("adc.hex has %d lines, case.json says %d" % (adc.shape[0], case.adc_lines))
    skips, _ = rm.read_cadence(os.path.join(rundir, "cadence.txt"))
    dump = parse_slots(os.path.join(rundir, "slots.txt"))
    model = rm.RxModel(case, rm.driven_adc(case, adc, skips), skips)
    checker = Checker(case, model, dump)
    checker.run()
    return checker


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    if len(argv) != 1:
        print("usage: check_rx.py RUNDIR")
        print("RESULT: FAIL")
        return 2
    try:
        checker = check(argv[0])
    except (rm.RxError, OSError, KeyError, ValueError) as error:
        print("FAIL: %s" % error)
        print("RESULT: FAIL")
        return 1
    report(checker)
    if checker.failures:
        print("RESULT: FAIL")
        return 1
    print("RESULT: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
