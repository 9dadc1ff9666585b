#!/usr/bin/env python3
"""Counts the receive pool pages in use after the worst symbol, for the pool size table."""

import argparse

SYM_PAGES = 8
PRACH_PAGES = 4
PAGE_WORDS = 256
SAMPLE_CYCLES = 16
FFT_SLOT = 2048  # cycles between FFT job starts
READ_TO_DONE = 4153  # first read to done
TAKE_DELAY = 5  # last window sample to the FFT take of the first job
WRITE_STOP = 983  # 2 us write stop per packer job
PRACH_BINS = 839
SYMBOL_BINS = 1200  # 100 RBs


def packed_pages(bins):
    return (bins + PAGE_WORDS - 1) // PAGE_WORDS


def run(g, stop, prach_behind, prach_front, n_symbols=6, g_next=None, lead=16):
    """Returns the peak page count and its cycle. Cycle 0 is the last sample
    of the worst symbol's windows, whose eight jobs hold 64 pages."""
    if g_next is None:
        g_next = 144 if g == 33 else g
    events = [(-1, SYM_PAGES * 8)]
    jobs = [(TAKE_DELAY, "symbol")] * 8
    end = 0
    for k in range(1, n_symbols):
        gap = g if k == 1 else g_next
        start = end + SAMPLE_CYCLES * gap
        end = start + SAMPLE_CYCLES * 2048
        for part in range(SYM_PAGES):
            take = start + SAMPLE_CYCLES * (PAGE_WORDS * part - lead)
            for stream in range(8):
                events.append((take + 2 * stream, 1))
        jobs += [(end + TAKE_DELAY, "symbol")] * 8
    if prach_behind:
        # second repetitions hold their first page, first repetitions queue
        events.append((-1, 8 + PRACH_PAGES * prach_behind))
        jobs += [(TAKE_DELAY + 1, "prach")] * prach_behind
    fft_free = 0
    if prach_front:
        events.append((-1, PRACH_PAGES))
        jobs.insert(0, (0, "prach"))
    done = []
    pending = list(jobs)
    while pending:
        ready = [job for job in pending if job[0] <= fft_free]
        if not ready:
            fft_free = min(job[0] for job in pending)
            continue
        symbols = [job for job in ready if job[1] == "symbol"]
        if prach_front and ready[0][1] == "prach" and ready[0][0] == 0:
            job = ready[0]
        else:
            job = symbols[0] if symbols else ready[0]
        pending.remove(job)
        read = max(fft_free, job[0]) + 1
        bins = SYMBOL_BINS if job[1] == "symbol" else PRACH_BINS
        total = SYM_PAGES if job[1] == "symbol" else PRACH_PAGES
        # a symbol job reads the parts it returns first, a PRACH job last
        if job[1] == "symbol":
            returned = range(total - packed_pages(bins))
        else:
            returned = range(packed_pages(bins), total)
        for part in returned:
            events.append((read + PAGE_WORDS * (part + 1) + 1, -1))
        done.append((read + READ_TO_DONE, bins))
        fft_free = read + FFT_SLOT - 1
    packer_free = -(10**9)
    for ready_at, bins in done:
        take = max(ready_at + 1, packer_free)
        for page in range(packed_pages(bins)):
            last = min(PAGE_WORDS * (page + 1), bins)
            events.append((take + stop + last + 2, -1))
        packer_free = take + stop + bins + 2
    events.sort()
    count = peak = 0
    peak_at = None
    for cycle, change in events:
        count += change
        if count > peak:
            peak, peak_at = count, cycle
    return peak, peak_at


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lead", type=int, default=16, help="page lead of the window unit, samples")
    args = parser.parse_args()
    cases = [
        ("symbols", 0, 0),
        ("a PRACH job in front", 0, 1),
        ("eight PRACH jobs behind", 8, 0),
        ("one PRACH job in front, seven behind", 7, 1),
    ]
    print("g    case                                   write stop      no stop")
    for g in (33, 144, 160, 512):
        for name, behind, front in cases:
            stop = run(g, WRITE_STOP, behind, front, lead=args.lead)
            free = run(g, 0, behind, front, lead=args.lead)
            print(f"{g:<4} {name:<38} {stop[0]:>3} at {stop[1]:>6}  {free[0]:>3} at {free[1]:>6}")


if __name__ == "__main__":
    main()
