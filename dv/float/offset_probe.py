#!/usr/bin/env python3
"""Error power at the equalizer and frequency-offset outputs per carrier
offset, from the logs of the top-level offset probe, and the same figures of
the float chain model on each run's ADC record."""

import argparse
import math
import pathlib
import re
import sys

import numpy as np

import float_chain as fc
import menkib_float as mf
from target_ber import read_point

ALPHA = 0x7333 / 32768
WINDOW = 10
FIT = 1024
SEARCH = 12

LINE = re.compile(r"^probe lanes (\d+) seed (\d+) offset (\S+) freeze (\S+) eq (\S+) foe (\S+) eqX (\S+) eqY (\S+) "
                  r"jitter (\S+) strobe (\S+) bits (\d+) errors (\d+) slips (\d+) step (\S+) exact (\S+)$")


def read_log(path):
    text = path.read_text(errors="replace").splitlines()
    found = [LINE.match(line) for line in text]
    found = [match for match in found if match]
    if not found or not text or text[-1] != "exit 0":
        return None
    m = found[-1]
    return {"lanes": int(m[1]), "seed": int(m[2]), "offset": float(m[3]), "freeze": m[4], "eq": float(m[5]),
            "foe": float(m[6]), "jitter": float(m[9]), "strobe": float(m[10]), "bits": int(m[11]),
            "errors": int(m[12]), "slips": int(m[13]), "step": int(m[14]), "exact": int(m[15])}


def error_power(y, sent, keep):
    """Error power in dB of rows y against the sent symbols (pol, symbol),
    with the complex gain of each row on its stronger sent polarization
    fitted per FIT symbols, over the symbols where keep is true."""
    error = signal = 0.0
    for first in range(0, y.shape[1] - FIT + 1, FIT):
        part = slice(first, first + FIT)
        if not keep[part].all():
            continue
        for row in y[:, part]:
            cross = sent[:, part].conj() @ row
            power = (np.abs(sent[:, part]) ** 2).sum(axis=1)
            q = int(np.argmax(np.abs(cross) ** 2 / power))
            gain = cross[q] / power[q]
            error += (np.abs(row - gain * sent[q, part]) ** 2).sum() / abs(gain) ** 2
            signal += power[q]
    return 10 * math.log10(error / signal) if signal else float("nan")


def float_run(stem, lanes=None, reshape=False, seed_shift=True):
    """Float chain model on the ADC record of one probe run: error power of
    its equalizer and derotated outputs over the probe's measured span, and
    its bit errors over the same span. lanes other than the record's regroups
    the samples into the beats of that build."""
    info, rails, records = read_point(stem)
    lanes = lanes or int(info["lanes"])
    rails = rails[:, : rails.shape[1] // (2 * lanes) * 2 * lanes]
    phase = np.fromfile(f"{stem}.phase", dtype=np.float64)
    first = int(info["first_symbol"])
    sent_all = (records[:, :, 0] + 1j * records[:, :, 1]).T
    offset, period = info["offset"], info["period"]
    numbers = first + np.arange(phase.size)
    carrier = phase + 2 * math.pi * np.mod(offset * period * numbers, 1.0)

    build = fc.Build(lanes)
    build.reshape = reshape
    build.seed_shift = seed_shift
    keep = {}
    z, delay, plan = fc.run(build, mf.QAM16, rails, ALPHA, WINDOW, keep)
    y, u, nco = keep["y"], keep["u"], keep["nco"]
    count = z.shape[1]
    k = np.arange(count)
    times = info["adc_time"] + np.array([fc.symbol_time(build, int(i), delay) for i in range(0, count, lanes)])
    times = np.repeat(times, lanes)[:count] + (k % lanes)
    span = (times >= info["locked_time"]) & (times < info["end_time"])
    if not span.any():
        raise ValueError(f"{stem}: no float model symbol inside the measured span")

    # the sent symbol of each output symbol, searched near the model's own timing
    low, high = np.flatnonzero(span)[[0, -1]]
    best = None
    for shift in range(-SEARCH, SEARCH + 1):
        rows = np.round(times[low : high + 1]).astype(np.int64) + shift - first
        if rows.min() < 0 or rows.max() >= phase.size:
            continue
        turned = y[:, low : high + 1] * np.exp(-1j * carrier[rows])
        sent = sent_all[:, rows]
        score = sum(np.abs(sent.conj() @ row).max() / math.sqrt((np.abs(row) ** 2).sum()) for row in turned)
        if best is None or score > best[0]:
            best = (score, shift, rows)
    if best is None:
        raise ValueError(f"{stem}: sent symbols do not cover the measured span")
    rows = best[2]
    sent = sent_all[:, rows]
    keep_rows = np.ones(rows.size, bool)
    part = slice(low, high + 1)
    eq_db = error_power(y[:, part] * np.exp(-1j * carrier[rows]), sent, keep_rows)
    foe_db = error_power(u[:, part] * np.exp(-1j * (carrier[rows] - 2 * math.pi * nco[part])), sent, keep_rows)

    # bit errors over the same span, after the preamble's alignment and quadrants
    expected = int(round(info["adc_time"] + fc.symbol_time(build, plan["locked"] * fc.BLOCK, delay))) - first
    first_row = info["locked_time"] - first
    end = min(high + 1, count)
    errors, bits, _ = fc.bit_errors(mf.QAM16, z[:, plan["locked"] * fc.BLOCK : end], records, expected, first_row)
    return eq_db, foe_db, errors, bits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("--float", action="store_true", help="run the float chain model on each ADC record")
    parser.add_argument("--runs", nargs="+", required=True, help="seed/offset of every run")
    parser.add_argument("--lanes", type=int, help="lanes of the float model, by default the record's")
    parser.add_argument("--reshape", action="store_true",
                        help="replace the model's taps by the seed moved to the estimated offset when RDE starts")
    parser.add_argument("--no-seed-shift", dest="seed_shift", action="store_false",
                        help="start CMA from the half-band seed centred on zero frequency")
    args = parser.parse_args()

    failures = []
    rows = []
    for run in args.runs:
        seed, offset = run.split("/")
        log = args.folder / f"seed{seed}-offset{offset}.log"
        result = read_log(log) if log.exists() else None
        if result is None:
            failures.append(f"{log} holds no finished probe result")
            continue
        if args.float:
            stem = args.folder / f"offset{float(offset):+.4f}-seed{seed}"
            try:
                result["float"] = float_run(stem, args.lanes, args.reshape, args.seed_shift)
            except (OSError, ValueError) as problem:
                failures.append(f"float model on {stem}: {problem}")
        rows.append(result)

    print(f"{'lanes':>5} {'seed':>4} {'offset':>8} {'freeze':>12} {'eq dB':>7} {'foe dB':>7} {'jitter':>8} "
          f"{'strobe':>7} {'errors':>6} {'bits':>7} {'slips':>5} {'step-exact':>10}"
          + (f" {'float eq':>8} {'float foe':>9} {'f errors':>8} {'f bits':>7}" if args.float else ""))
    for r in sorted(rows, key=lambda r: (r["offset"], r["seed"])):
        line = (f"{r['lanes']:5d} {r['seed']:4d} {r['offset']:+8.4f} {r['freeze']:>12} {r['eq']:7.2f} {r['foe']:7.2f} "
                f"{r['jitter']:8.5f} {r['strobe']:+7.4f} {r['errors']:6d} {r['bits']:7d} {r['slips']:5d} "
                f"{r['step'] - r['exact']:10d}")
        if "float" in r:
            eq_db, foe_db, errors, bits = r["float"]
            line += f" {eq_db:8.2f} {foe_db:9.2f} {errors:8d} {bits:7d}"
        print(line)

    # means over seeds per offset
    print(f"{'offset':>8} {'runs':>4} {'eq dB':>7} {'foe dB':>7} {'jitter':>8} {'errors':>7}"
          + (f" {'float eq':>8} {'float foe':>9}" if args.float else ""))
    for offset in sorted({r["offset"] for r in rows}):
        group = [r for r in rows if r["offset"] == offset]
        mean_db = lambda key: 10 * math.log10(np.mean([10 ** (r[key] / 10) for r in group]))
        line = (f"{offset:+8.4f} {len(group):4d} {mean_db('eq'):7.2f} {mean_db('foe'):7.2f} "
                f"{math.sqrt(np.mean([r['jitter'] ** 2 for r in group])):8.5f} "
                f"{sum(r['errors'] for r in group):7d}")
        floats = [r["float"] for r in group if "float" in r]
        if floats:
            line += (f" {10 * math.log10(np.mean([10 ** (f[0] / 10) for f in floats])):8.2f}"
                     f" {10 * math.log10(np.mean([10 ** (f[1] / 10) for f in floats])):9.2f}")
        print(line)

    for failure in failures:
        print(f"FAIL offset probe: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
