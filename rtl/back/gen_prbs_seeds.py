#!/usr/bin/env python3
"""Choose the PRBS15 seeds of the X and Y preambles and pilots.

Usage: gen_prbs_seeds.py [--check PACKAGE]

Prints the chosen pair, which mkb_frame_pkg holds as PRBS_SEED_X and
PRBS_SEED_Y, with the figures of the frame chapter. With --check it fails
unless the package holds that pair.

A seed qualifies when its preamble has 16 symbols in each quadrant and its
pilots at most PILOT_BALANCE in any quadrant. The RANKED qualifying seeds
with the lowest off-peak count against their own superframe are paired, and
the pair with the lowest worst count, own or crossed, wins, ties going to the
lower X seed and then the lower Y seed. An off-peak count is the
correlator's best count over the four hypotheses at a candidate start d
symbols from the true one (-63 to 63, d = 0 only when crossed), with known
preamble and pilot symbols taken as sent and each payload symbol counted at
its expected 1/4.
"""

import argparse
import re
import sys

import numpy as np

PRBS_W = 15
PREAMBLE = 64
PILOTS = 128
PILOT_PERIOD = 32
SF_LEN = 4160
BITS = 2 * (PREAMBLE + PILOTS)
PILOT_BALANCE = 36
RANKED = 160
UNKNOWN = -1


def prbs_bits(seeds):
    """output bits 0 to BITS-1 for every seed, bit 0 taken before the first shift"""
    state = np.asarray(seeds, dtype=np.int64)
    bits = np.zeros((len(state), BITS), dtype=np.int8)
    for n in range(BITS):
        out = ((state >> (PRBS_W - 1)) ^ (state >> (PRBS_W - 2))) & 1
        bits[:, n] = out
        state = ((state << 1) | out) & ((1 << PRBS_W) - 1)
    return bits


def quadrants(bits):
    """quadrant index of each symbol, 0 (+,+), 1 (-,+), 2 (-,-), 3 (+,-)"""
    i_neg = bits[:, 0::2]
    q_neg = bits[:, 1::2]
    return 2 * q_neg + (i_neg ^ q_neg)


def superframe(quadrant):
    """known quadrant of every position of one superframe, UNKNOWN for payload"""
    frame = np.full(SF_LEN, UNKNOWN, dtype=np.int64)
    frame[:PREAMBLE] = quadrant[:PREAMBLE]
    frame[PREAMBLE::PILOT_PERIOD] = quadrant[PREAMBLE:]
    return frame


def worst_count(stream, reference, include_zero):
    """highest expected best count of the reference over the stream's windows"""
    frame = np.concatenate([stream, stream])
    shifts = [d for d in range(-PREAMBLE + 1, PREAMBLE) if d != 0 or include_zero]
    window = np.stack([frame[SF_LEN + d:SF_LEN + d + PREAMBLE] for d in shifts])
    known = window != UNKNOWN
    difference = (window - reference) % 4
    best = np.stack([((difference == k) & known).sum(1) for k in range(4)], 1).max(1)
    payload = PREAMBLE - known.sum(1)
    return float((best + payload / 4).max())


def figures(quadrant):
    preamble = np.bincount(quadrant[:PREAMBLE], minlength=4)
    pilots = np.bincount(quadrant[PREAMBLE:], minlength=4)
    own = worst_count(superframe(quadrant), quadrant[:PREAMBLE], False)
    return preamble, pilots, own


def crossed(quadrant_x, quadrant_y):
    return max(worst_count(superframe(quadrant_x), quadrant_y[:PREAMBLE], True),
               worst_count(superframe(quadrant_y), quadrant_x[:PREAMBLE], True))


def search():
    seeds = np.arange(1, 1 << PRBS_W)
    quadrant = quadrants(prbs_bits(seeds))
    counts = np.stack([(quadrant[:, :PREAMBLE] == q).sum(1) for q in range(4)], 1)
    pilot_counts = np.stack([(quadrant[:, PREAMBLE:] == q).sum(1) for q in range(4)], 1)
    balanced = np.nonzero((counts == PREAMBLE // 4).all(1) & (pilot_counts.max(1) <= PILOT_BALANCE))[0]
    own = {int(i): figures(quadrant[i])[2] for i in balanced}
    ranked = sorted(own, key=lambda i: (own[i], seeds[i]))[:RANKED]
    best = None
    for a in ranked:
        for b in ranked:
            if a == b:
                continue
            score = max(own[a], own[b])
            if best is not None and score > best[0]:
                continue
            cross = crossed(quadrant[a], quadrant[b])
            key = (max(score, cross), score + cross, int(seeds[a]), int(seeds[b]))
            if best is None or key < best:
                best = key
    return best[2], best[3], len(balanced)


def report(seed_x, seed_y):
    quadrant = quadrants(prbs_bits([seed_x, seed_y]))
    for name, seed, q in (('X', seed_x, quadrant[0]), ('Y', seed_y, quadrant[1])):
        preamble, pilots, own = figures(q)
        print(f'{name}: seed 0x{seed:04X}, preamble quadrants {[int(c) for c in preamble]}, '
              f'pilot quadrants {[int(c) for c in pilots]}, worst own off-peak count {own:.2f}')
    print(f'worst crossed count {crossed(quadrant[0], quadrant[1]):.2f}')


def package_seeds(path):
    text = open(path).read()
    seeds = []
    for name in ('PRBS_SEED_X', 'PRBS_SEED_Y'):
        match = re.search(name + r"\s*=\s*\d+'h([0-9a-fA-F]+)", text)
        if match is None:
            raise ValueError(f'{name} not found in {path}')
        seeds.append(int(match.group(1), 16))
    return tuple(seeds)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--check', metavar='PACKAGE')
    args = parser.parse_args()
    seed_x, seed_y, qualified = search()
    print(f'{qualified} seeds qualify')
    report(seed_x, seed_y)
    if args.check:
        committed = package_seeds(args.check)
        if committed != (seed_x, seed_y):
            print(f'error: {args.check} has seeds 0x{committed[0]:04X} 0x{committed[1]:04X}',
                  file=sys.stderr)
            report(*committed)
            return 1
        print(f'{args.check} holds the chosen seeds')
    return 0


if __name__ == '__main__':
    sys.exit(main())
