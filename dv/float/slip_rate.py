#!/usr/bin/env python3
"""Quarter-turn slips of the carrier recovery: the block against the float
model on the same input symbols, recorded by the top-level slip-rate run."""

import argparse
import math
import pathlib

import numpy as np
from scipy import stats

import menkib_float as mf

# one record per symbol, padded to 40 bytes
RECORD = np.dtype({"names": ["symbol", "truth", "angle", "input", "flags"],
                   "formats": ["<i8", "<f8", ("<f4", 2), ("<i2", 4), "<i4"],
                   "offsets": [0, 8, 16, 24, 32], "itemsize": 40})
SYMBOL_ONE = 256

# outer ring limit of the tentative pass at the halfway amplitude, run beside
# the chapter's limit to show what the higher limit saves
HALFWAY_ABOVE = 89950 / 65536

# the float model's own start needs a few windows, so both skip them
SETTLE = 256

# Slip detector. The error of V(k) against the channel phase is averaged on
# the circle over blocks of 32 symbols and unwrapped. A slip is counted when
# the average is more than three quarters of a quarter turn from its level,
# which then moves by whole quarter turns. The threshold sits a quarter of a
# quarter turn past the midpoint, so an error that lingers there is not
# counted twice. The level follows slow phase changes of the equalizer with a
# time constant of 64 blocks, far longer than a slip.
BLOCK = 32
TRACK = 1 / 64
QUARTER = math.pi / 2
THRESHOLD = 0.75 * QUARTER

# Limit. The requirements set no slip rate, and the reference papers give no
# expression for one. The float model of the same estimator anchors accuracy,
# so the block must not slip more often than the float model on the same
# symbols. With equal rates the two counts are Poisson with equal means, and
# given their sum n the block's count is binomial(n, 1/2). The block fails when
# its count lies in the upper 1 % tail of that distribution. Slips of the two
# on the same symbols are positively correlated, which narrows the difference,
# so the test errs towards passing.
SIGNIFICANCE = 0.01


def slips(error):
    """Signed quarter-turn slips of a phase-error sequence, with the symbol
    index of each."""
    blocks = error.size // BLOCK
    mean = np.angle(np.exp(1j * error[: blocks * BLOCK]).reshape(blocks, BLOCK).sum(axis=1))
    level = np.unwrap(mean)
    reference = level[0]
    found = []
    for block in range(1, blocks):
        offset = level[block] - reference
        if abs(offset) > THRESHOLD:
            turns = int(np.round(offset / QUARTER))
            found.append((block * BLOCK, turns))
            reference += turns * QUARTER
            offset -= turns * QUARTER
        reference += TRACK * offset
    return found


def residual_offsets(truth):
    """Slope of the carrier phase left after the NCO, per whole superframe,
    as a fraction of the symbol rate. A turning equalizer is not seen here."""
    phase = np.unwrap(truth)
    count = phase.size // mf.SUPERFRAME
    steps = np.arange(mf.SUPERFRAME)
    return [np.polyfit(steps, phase[i * mf.SUPERFRAME:(i + 1) * mf.SUPERFRAME], 1)[0] / (2 * math.pi)
            for i in range(count)]


def interval(count, exposure, level=0.95):
    """Exact Poisson interval of a rate."""
    tail = (1 - level) / 2
    low = 0.0 if count == 0 else stats.chi2.ppf(tail, 2 * count) / 2
    high = stats.chi2.ppf(1 - tail, 2 * count + 2) / 2
    return low / exposure, high / exposure


# written by the top-level run beside the records
KEYS = ("seed", "lanes", "snr_db", "phase_var", "offset", "alpha", "window", "settle", "frames", "symbols",
        "unmatched", "reanchors", "restarts", "locked", "unit_slips_x", "unit_slips_y", "preamble_moves_x",
        "preamble_moves_y")


def read_run(stem):
    info = {}
    for line in pathlib.Path(f"{stem}.txt").read_text().splitlines():
        key, value = line.split()
        info[key] = float(value)
    missing = [key for key in KEYS if key not in info]
    if missing:
        raise ValueError(f"{stem}.txt lacks {', '.join(missing)}")
    records = np.fromfile(f"{stem}.bin", dtype=RECORD)
    if records.size != int(info["symbols"]):
        raise ValueError(f"{stem}.bin holds {records.size} records, {int(info['symbols'])} expected")
    return info, records


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("--list", action="store_true",
                        help="print every slip and the carrier offset left after the NCO per superframe")
    args = parser.parse_args()

    stems = sorted(str(p)[: -len(".txt")] for p in args.folder.glob("seed*.txt"))
    failures = []
    if not stems:
        failures.append(f"no recorded run in {args.folder}")

    total = {"block": 0, "float": 0, "halfway": 0}
    unit = {"slips": 0, "moves": 0}
    superframes = 0.0
    lanes = None
    print(f"{'seed':>5} {'superframes':>11} {'block X':>8} {'block Y':>8} {'float X':>8} {'float Y':>8} "
          f"{'unit X':>7} {'unit Y':>7}")
    for stem in stems:
        info, records = read_run(stem)
        seed = int(info["seed"])
        if lanes is not None and int(info["lanes"]) != lanes:
            failures.append(f"seed {seed}: recorded at {int(info['lanes'])} lanes, the others at {lanes}")
        lanes = int(info["lanes"])
        if not info["locked"]:
            failures.append(f"seed {seed}: the block was not locked at the end of the run")
        if info["unmatched"] or info["reanchors"] or info["restarts"]:
            failures.append(f"seed {seed}: {int(info['unmatched'])} unmatched symbols, {int(info['reanchors'])} "
                            f"re-anchors, {int(info['restarts'])} window restarts while recording")
        if records.size < 2 * SETTLE or np.any(np.diff(records["symbol"]) != 1):
            failures.append(f"seed {seed}: the recorded symbols are not one contiguous run")
            continue

        alpha = info["alpha"] / 32768
        window = int(info["window"])
        counts = {"block": [], "float": [], "halfway": []}
        for pol in range(2):
            truth = records["truth"][SETTLE:]
            block_error = records["angle"][SETTLE:, pol].astype(float) - truth
            r = (records["input"][:, 2 * pol] + 1j * records["input"][:, 2 * pol + 1]) / SYMBOL_ONE
            found = {"block": slips(block_error)}
            for name, outer in (("float", mf.RING_OUTER_ABOVE), ("halfway", HALFWAY_ABOVE)):
                estimate, _, _ = mf.carrier_recovery(mf.QAM16, r, alpha, window, outer)
                float_error = np.angle(estimate[SETTLE:]) - truth[: estimate.size - SETTLE]
                found[name] = slips(float_error)
            for name in counts:
                counts[name].append(len(found[name]))
            if args.list:
                for name in ("block", "float"):
                    for at, turns in found[name]:
                        symbol = records["symbol"][SETTLE + at]
                        into = (SETTLE + at) / mf.SUPERFRAME
                        when = (f"superframe {info['settle'] + into:.2f} after lock" if info["settle"] >= 0
                                else f"superframe {into:.2f} of the recording")
                        print(f"  seed {seed} {'XY'[pol]} {name:5s} {turns:+d} at symbol {symbol}, {when}")
        if args.list:
            offsets = " ".join(f"{value * 1e4:+.1f}" for value in residual_offsets(records["truth"]))
            print(f"  seed {seed} carrier offset left after the NCO per superframe, 1e-4 of the symbol rate: "
                  f"{offsets}")
        frames = (records.size - SETTLE) / mf.SUPERFRAME
        superframes += frames
        for name in total:
            total[name] += sum(counts[name])
        unit_slips = [int(info["unit_slips_x"]), int(info["unit_slips_y"])]
        unit["slips"] += sum(unit_slips)
        unit["moves"] += int(info["preamble_moves_x"] + info["preamble_moves_y"])
        print(f"{seed:5d} {frames:11.1f} {counts['block'][0]:8d} {counts['block'][1]:8d} "
              f"{counts['float'][0]:8d} {counts['float'][1]:8d} {unit_slips[0]:7d} {unit_slips[1]:7d}")

    if superframes > 0:
        print(f"16-QAM, {lanes} lanes, alpha {alpha:.4f}, L {window}, {superframes:.1f} locked superframes, "
              f"both polarizations")
        for name, label in (("block", "block"), ("float", "float model, the chapter's ring limits"),
                            ("halfway", "float model, outer ring limit halfway (not a check)")):
            low, high = interval(total[name], superframes)
            rate = total[name] / superframes
            print(f"{label}: {total[name]} slips, {rate:.4f} per superframe (95 % interval {low:.4f} to {high:.4f})")
        print(f"slip unit while recording (not a check): {unit['slips']} slips confirmed by pilots and "
              f"{unit['moves']} quadrants moved by a later preamble")
        # without a slip of the float model the run cannot compare anything
        if total["float"] == 0:
            failures.append("the float model did not slip once, so the run is too short to compare")
        count = total["block"] + total["float"]
        tail = stats.binom.sf(total["block"] - 1, count, 0.5) if count else 1.0
        print(f"probability of {total['block']} or more block slips of {count} at equal rates: {tail:.3g}, "
              f"limit {SIGNIFICANCE}")
        if tail < SIGNIFICANCE:
            failures.append(f"the block slips more often than the float model: {total['block']} against "
                            f"{total['float']}, tail probability {tail:.3g} below {SIGNIFICANCE}")

    for failure in failures:
        print(f"FAIL slip rate: {failure}")
    if not failures:
        print("PASS slip rate")
    return 1 if failures else 0


if __name__ == "__main__":
    raise SystemExit(main())
