#!/usr/bin/env python3
"""Checks a tb_prach_occ capture against an occasion list built from the specification's rules.

For every frame start the checker takes the bank in force and the frame's SFN, lists the
occasions of both carriers with their record fields and the cycle of their first slot, and
compares that list with the records the unit issued, cycle for cycle.
"""
import pathlib
import sys

CP = {0: 3168, 1: 21024, 2: 6240, 3: 21024, 4: 448}
SHORT_LEAD = 4832  # format 4 starts this many Ts before the end of its S subframe
SLOT_CYCLES = 4
MAX_REPORTED = 20


class Bank:
    def __init__(self, numbers):
        self.pattern, self.uppts, self.car_en = numbers[0:3]
        self.car = []
        for c in range(2):
            n_rb, en, fmt, even, mask, nco, shift, _ = numbers[3 + 8 * c:11 + 8 * c]
            self.car.append({"n_rb": n_rb, "en": en, "format": fmt, "even": even, "mask": mask,
                             "nco": nco, "shift": shift})

    def kind(self, sf):
        return (self.pattern >> (2 * sf)) & 3


def occasions(bank, sfn, sof_edge, ts_per_sf):
    """Records of one frame as (edge, car, sfn, subframe, en, format, even, mask, nco, shift,
    seq_start), edge being the cycle in which the record is on the output."""
    result = []
    for sf in range(10):
        for c in range(2):
            p = bank.car[c]
            carrier_on = (bank.car_en >> c) & 1 and 6 <= bank.car[c]["n_rb"] <= 100
            if not (p["en"] and carrier_on and (p["mask"] >> sf) & 1 and p["format"] <= 4):
                continue
            if p["even"] and sfn % 2:
                continue
            if p["format"] <= 3:
                if bank.kind(sf) not in (2, 3):
                    continue
                start_ts = sf * ts_per_sf
                seq = start_ts + CP[p["format"]]
            else:
                if bank.kind(sf) != 1 or bank.uppts < 2:
                    continue
                start_ts = (sf + 1) * ts_per_sf - SHORT_LEAD
                seq = start_ts + CP[4]
            tick = sof_edge + SLOT_CYCLES * 4 * start_ts  # four ADC slots per Ts
            result.append((tick + 2 + c, c, sfn, sf, p["en"], p["format"], p["even"], p["mask"],
                           p["nco"], p["shift"], seq))
    return result


def main():
    rundir = pathlib.Path(sys.argv[1])
    banks = []
    sofs = []
    records = []
    stops = []  # (from, to) edges of flushes and resets: no record, count lost
    flush_from = None
    missing_sof = []  # edges of frame starts sent without sof
    test = ""
    ts_per_sf = 30720
    end = 0
    for line in (rundir / "occ_capture.txt").read_text().splitlines():
        words = line.split()
        if not words:
            continue
        kind, values = words[0], words[1:]
        if kind == "T":
            test, ts_per_sf = values[0], int(values[2])
            continue
        numbers = [int(v) for v in values]
        if kind == "C":
            banks.append((numbers[0], Bank(numbers[1:])))
        elif kind == "S":
            sofs.append((numbers[0], numbers[1]))
        elif kind == "O":
            records.append(tuple(numbers))
        elif kind in ("F", "R"):
            flush_from = numbers[0]
        elif kind in ("G", "r"):
            stops.append((flush_from, numbers[0]))
            flush_from = None
        elif kind == "M":
            missing_sof.append(numbers[0])
        elif kind == "X":
            end = numbers[0]
        else:
            raise SystemExit(f"unknown capture line: {line}")
    if flush_from is not None:
        stops.append((flush_from, end))

    errors = 0

    def fail(text):
        nonlocal errors
        errors += 1
        if errors <= MAX_REPORTED:
            print("ERROR:", text)

    expected = []
    frame_cycles = SLOT_CYCLES * 4 * 10 * ts_per_sf
    for k, (sof_edge, sfn) in enumerate(sofs):
        bank = [b for edge, b in banks if edge <= sof_edge][-1]
        frame_end = sofs[k + 1][0] if k + 1 < len(sofs) else sof_edge + frame_cycles
        # A stop ends the frame's count; the count resumes at the next frame start after it
        cut = min([lo for lo, _ in stops if lo > sof_edge] + [frame_end, end - 4])
        for rec in occasions(bank, sfn, sof_edge, ts_per_sf):
            tick = rec[0] - 2 - rec[1]
            if tick + 3 < cut:
                expected.append(rec)
            elif tick < cut:
                fail(f"occasion at cycle {tick} meets a stop at {cut}; the test cannot tell")

    expected.sort()
    got = sorted(records)
    missing = [r for r in expected if r not in got]
    extra = [r for r in got if r not in expected]
    for r in missing[:5]:
        fail(f"record missing: cycle {r[0]} carrier {r[1]} SFN {r[2]} subframe {r[3]} "
             f"format {r[5]}")
    for r in extra[:5]:
        fail(f"record not expected: cycle {r[0]} carrier {r[1]} SFN {r[2]} subframe {r[3]} "
             f"format {r[5]} sequence at {r[10]}")
    if len(missing) > 5 or len(extra) > 5:
        fail(f"{len(missing)} records missing and {len(extra)} not expected in all")

    if test == "nosof":
        # The frame after a missing frame start must be empty, and the count
        # must resume at the next frame start
        if not missing_sof:
            fail("no frame start was left out")
        for edge in missing_sof:
            if not any(sof > edge for sof, _ in sofs):
                fail(f"no frame start after the one left out at cycle {edge}")
            elif not any(r[0] > edge + frame_cycles for r in expected):
                fail(f"no record expected after the frame left out at cycle {edge}")

    formats = sorted({r[5] for r in expected})
    print(f"{test}: {len(sofs)} frame starts, {len(expected)} records expected, {len(got)} issued,"
          f" formats {formats}")
    if not expected:
        fail("no record expected")
    if errors:
        print(f"RESULT: FAIL ({errors} errors)")
        return 1
    print("RESULT: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
