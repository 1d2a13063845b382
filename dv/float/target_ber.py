#!/usr/bin/env python3
"""Target (b): SNR at BER 1e-3 of the block and of the float model on the same
ADC samples, and the penalty between them."""

import argparse
import math
import pathlib
import sys

import numpy as np

import float_chain as fc
import menkib_float as mf

TARGET_BER = 1e-3
MAX_PENALTY_DB = 0.3
MIN_BITS = 1_000_000
ALPHA = 0x7333 / 32768
WINDOW = 10


def read_point(stem):
    info = {}
    for line in pathlib.Path(f"{stem}.txt").read_text().splitlines():
        key, value = line.split()
        info[key] = float(value)
    lanes = int(info["lanes"])
    beats = int(info["beats"])
    raw = np.fromfile(f"{stem}.adc", dtype=np.int8)
    if raw.size != beats * 4 * 2 * lanes:
        raise ValueError(f"{stem}.adc holds {raw.size} samples, {beats} beats expected")
    rails = raw.reshape(beats, 4, 2 * lanes).transpose(1, 0, 2).reshape(4, -1)
    symbols = np.fromfile(f"{stem}.tx", dtype=np.float32).reshape(-1, 2, 4)
    return info, rails, symbols


def float_point(info, rails, symbols):
    """Bit errors and bits of the float chain model on the ADC samples of one
    run. They are counted from the row sampled when the block delivered its
    first superframe, or from one superframe after the model enters LOCKED
    where that is later, so that a preamble has set the model's quadrants."""
    build = fc.Build(int(info["lanes"]))
    z, delay, plan = fc.run(build, mf.QAM16, rails, ALPHA, WINDOW)
    start = plan["locked"] * fc.BLOCK
    # the first ADC sample is 64 to 65 symbols after the first row of symbols
    expected = int(round(64.5 + fc.symbol_time(build, start, delay)))
    first_row = max(info["locked_time"] - info["first_symbol"], expected + mf.SUPERFRAME)
    errors, bits, _ = fc.bit_errors(mf.QAM16, z[:, start:], symbols, expected, first_row)
    return errors, bits


def crossing(snrs, bers):
    """SNR at TARGET_BER by linear interpolation of log10 BER between the
    first pair of points that brackets it, or None."""
    for (s0, b0), (s1, b1) in zip(zip(snrs, bers), zip(snrs[1:], bers[1:])):
        if b0 >= TARGET_BER > b1 and b1 > 0:
            t = (math.log10(b0) - math.log10(TARGET_BER)) / (math.log10(b0) - math.log10(b1))
            return s0 + t * (s1 - s0), (s0, s1)
    return None, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=pathlib.Path)
    args = parser.parse_args()

    stems = sorted((str(p)[: -len(".txt")] for p in args.folder.glob("snr*.txt")),
                   key=lambda stem: float(pathlib.Path(stem).name[len("snr"):]))
    if len(stems) < 2:
        print(f"FAIL target b: {len(stems)} SNR points in {args.folder}, at least 2 needed")
        return 1

    rows = []
    print(f"{'SNR dB':>7} {'block bits':>11} {'block BER':>10} {'float bits':>11} {'float BER':>10} {'erfc':>9}")
    for stem in stems:
        info, rails, symbols = read_point(stem)
        errors, bits = float_point(info, rails, symbols)
        snr = info["snr_db"]
        block_bits, block_errors = int(info["block_bits"]), int(info["block_errors"])
        row = (snr, block_bits, block_errors / max(block_bits, 1), bits, errors / max(bits, 1))
        rows.append(row)
        print(f"{snr:7.2f} {row[1]:11d} {row[2]:10.3e} {row[3]:11d} {row[4]:10.3e} {mf.ber_awgn(mf.QAM16, snr):9.2e}")

    snrs = [row[0] for row in rows]
    failures = []
    found = {}
    for name, bits_column, ber_column in (("block", 1, 2), ("float model", 3, 4)):
        snr, bracket = crossing(snrs, [row[ber_column] for row in rows])
        if snr is None:
            failures.append(f"the {name} BER does not cross {TARGET_BER:g} between two measured points")
            continue
        found[name] = snr
        print(f"{name}: BER {TARGET_BER:g} at {snr:.2f} dB")
        for row in rows:
            if row[0] in bracket and row[bits_column] < MIN_BITS:
                failures.append(f"{name} at {row[0]:g} dB counted {row[bits_column]} bits, {MIN_BITS} needed")

    if len(found) == 2:
        penalty = found["block"] - found["float model"]
        print(f"penalty {penalty:+.2f} dB, limit {MAX_PENALTY_DB} dB")
        if penalty > MAX_PENALTY_DB:
            failures.append(f"penalty {penalty:.2f} dB above {MAX_PENALTY_DB} dB")

    for failure in failures:
        print(f"FAIL target b: {failure}")
    if failures:
        return 1
    print("PASS target b")
    return 0


if __name__ == "__main__":
    sys.exit(main())
