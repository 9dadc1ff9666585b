import argparse
import os
import sys

import numpy as np

import tba_model as tm


def raised_cosine(win_len):
    """Rising half of a raised-cosine window in u1.15, zero past win_len."""
    table = np.zeros(tm.WIN_TAPS, dtype=np.int64)
    if win_len:
        i = np.arange(win_len)
        table[:win_len] = np.round(tm.U15 * 0.5 * (1 - np.cos(np.pi * (i + 0.5) / win_len)))
    return table


def nco_word(offset_hz):
    return int(round(offset_hz / 122.88e6 * tm.PHASE_MOD)) % tm.PHASE_MOD


def default_settings():
    """Register reset values, FDD, both carriers at 100 RBs."""
    values = {
        "advance": 4915200 - 65536 - 1000,
        "sfn_init": 0,
        "tdd_pattern": 0,
        "dwpts_norm": 6592,
        "dwpts_ext": 7680,
        "ant_delay": [0, 0, 0, 0],
        "cfr_bypass": 3,
        "cfr_thresh": [0x7FFF, 0x7FFF],
        "cfr_pulse_len": 1,
        "cfr_pulse": [16384, 0] + [0] * (2 * tm.PULSE_TAPS - 2),
    }
    for car, offset in ((0, -10e6), (1, 10e6)):
        values.update({
            "car%d_enable" % car: 1,
            "car%d_n_rb" % car: 100,
            "car%d_cp_mask" % car: 0,
            "car%d_fft_shift" % car: 0x2AD,
            "car%d_win_len" % car: 0,
            "car%d_win" % car: list(raised_cosine(0)),
            "car%d_nco_freq" % car: nco_word(offset),
            "car%d_gain" % car: [0x8000] * tm.N_ANT,
        })
    return values


def _format(value):
    if isinstance(value, (list, tuple, np.ndarray)):
        return " ".join(str(int(v)) for v in value)
    return str(int(value))


def write_config(path, banks):
    """banks: list of (first frame, dict); bank 0 holds every key."""
    with open(path, "w") as handle:
        for first, values in banks:
            if first:
                handle.write("bank %d\n" % first)
            for key, value in values.items():
                handle.write("%s %s\n" % (key, _format(value)))


CONSTELLATIONS = {
    "qpsk": np.array([-1, 1]) / np.sqrt(2),
    "16qam": np.array([-3, -1, 1, 3]) / np.sqrt(10),
    "64qam": np.array([-7, -5, -3, -1, 1, 3, 5, 7]) / np.sqrt(42),
}


def random_grid(rng, n_rb, modulation, level=0.25):
    """Random loaded grid in s2.13 integers, RMS `level` per component pair."""
    points = CONSTELLATIONS[modulation]
    values = rng.choice(points, 12 * n_rb) + 1j * rng.choice(points, 12 * n_rb)
    scaled = np.round(values * level * tm.FULL_SCALE)
    return scaled.real.astype(np.int64) + 1j * scaled.imag.astype(np.int64)


def make_entries(config, n_frames, first_slot, end_slot, rng, modulation="qpsk",
                 zero_streams=()):
    """A SYM entry for every transmitted stream symbol that touches the slots."""
    entries = []
    sched = tm.schedule(config, n_frames)
    line = 1
    for car in range(tm.N_CAR):
        for slot in sched[car]:
            if not slot.tx:
                continue
            bank = config.bank(slot.frame)
            for ant in range(tm.N_ANT):
                delay = bank.ant_delay[ant]
                begin = slot.start * tm.DAC_PER_TS + delay
                end = (slot.start + slot.gate_len) * tm.DAC_PER_TS + delay
                if end <= first_slot or begin >= end_slot:
                    continue
                entry = tm.SymEntry()
                entry.car = car
                entry.ant = ant
                entry.sfn = (config.sfn_init + slot.frame) % 1024
                entry.subframe = slot.subframe
                entry.symbol = slot.symbol
                entry.dac_start = config.base + tm.CYC_PER_TS * slot.start + tm.CYC_PER_DAC * delay
                entry.cp_len = slot.cp_len
                entry.gate_len = slot.gate_len
                entry.last_tx = int(slot.last_tx)
                entry.zero = int((car, ant, slot.start) in zero_streams)
                entry.grid = None if entry.zero else random_grid(rng, bank.n_rb[car], modulation)
                entry.line = line
                line += 1
                entries.append(entry)
    return entries


def write_symbols(path, entries):
    with open(path, "w") as handle:
        for e in entries:
            handle.write("SYM %d %d %d %d %d %d %d %d %d %d\n"
                         % (e.car, e.ant, e.sfn, e.subframe, e.symbol, e.dac_start, e.cp_len,
                            e.gate_len, e.last_tx, e.zero))
            grid = e.grid if e.grid is not None else np.zeros(0)
            handle.write("GRID\n")
            pairs = np.column_stack((grid.real, grid.imag)).astype(np.int64)
            for i, q in pairs:
                handle.write("%d %d\n" % (i, q))


def write_dac(path, config, first_slot, samples):
    """samples: complex array (4, n) in s2.13 integer units."""
    cycles = config.base + tm.CYC_PER_DAC * (first_slot + np.arange(samples.shape[1]))
    table = np.empty((samples.shape[1], 9), dtype=np.int64)
    table[:, 0] = cycles
    for ant in range(tm.N_ANT):
        table[:, 1 + 2 * ant] = samples[ant].real
        table[:, 2 + 2 * ant] = samples[ant].imag
    np.savetxt(path, table, fmt="%d")


def quantize(x):
    scaled = x * tm.FULL_SCALE
    i = np.clip(np.round(scaled.real), -32768, 32767)
    q = np.clip(np.round(scaled.imag), -32768, 32767)
    return i + 1j * q


def build(directory, banks, first_slot, end_slot, seed=1, modulation="qpsk",
          noise_rms=0.0, gain_error=1.0, zero_streams=()):
    """Write a capture whose DAC samples are the model's own, optionally impaired.

    noise_rms is the RMS of complex white noise added to every transmitted
    sample, in full-scale units, before rounding to s2.13. Returns the model
    and the reference samples.
    """
    os.makedirs(directory, exist_ok=True)
    config_path = os.path.join(directory, "config.txt")
    write_config(config_path, banks)
    config = tm.parse_config(config_path)
    n_frames = max(1, -(-end_slot // tm.FRAME_DAC))
    rng = np.random.default_rng(seed)
    entries = make_entries(config, n_frames, first_slot, end_slot, rng, modulation,
                           zero_streams)
    write_symbols(os.path.join(directory, "symbols.txt"), entries)
    model = tm.Model(config, entries, n_frames, check_complete=False)
    refs = np.zeros((tm.N_ANT, end_slot - first_slot), dtype=np.complex128)
    out = np.zeros_like(refs)
    for ant in range(tm.N_ANT):
        ref, live = model.dac_reference(ant, first_slot, end_slot)
        refs[ant] = ref
        noise = (rng.standard_normal(ref.size) + 1j * rng.standard_normal(ref.size))
        noise *= noise_rms / np.sqrt(2)
        out[ant] = np.where(live, quantize(ref * gain_error + noise), 0)
    write_dac(os.path.join(directory, "dac.txt"), config, first_slot, out)
    return model, refs


def main(argv=None):
    parser = argparse.ArgumentParser(description="write a synthetic capture from the model")
    parser.add_argument("directory")
    parser.add_argument("--slots", type=int, default=20000,
                        help="DAC samples per antenna after the first frame start")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--noise", type=float, default=0.0, help="added noise RMS, full scale")
    args = parser.parse_args(argv)
    build(args.directory, [(0, default_settings())], -256, args.slots, seed=args.seed,
          noise_rms=args.noise)
    return 0


if __name__ == "__main__":
    sys.exit(main())
