#!/usr/bin/env python3
"""Search for AGC settings that take A_acc to its floor, from the equations of the ingress chapter.

Only the gain loop of one polarization is modelled, one accepted beat per clock, with every
setting of agc_step_shift and a grid of targets evaluated at once. The I/Q coefficients are held
at a chosen value, which covers the slow I/Q loops. Prints, per build, the lowest A_acc reached
by each shift and the smallest shift that stays off the floor in every case.
"""
import argparse
import math

import numpy as np

GAIN_FLOOR = 1 << 17
GAIN_MAX = (1 << 32) - 1
GAIN_RESET = 1 << 27
AGC_ACQUIRE_UPDATES = 1024
AGC_ACQUIRE_SHIFT = 6
SHIFTS = np.arange(16)
D_MAX = 8191


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def targets(step, lowest):
    grid = set(range(lowest, 65536, step)) | {lowest, 64, 256, 1024, 4096, 16384}
    grid |= set(range(32512, 33025, 32)) | set(range(65024, 65536, 32)) | {32767, 32768, 32769, 65535}
    return np.array(sorted(grid), dtype=np.int64)


class Loop:
    """A_acc of every (target, shift) pair, with the a of each beat taken 10 + n updates late."""

    def __init__(self, lanes, target_grid, start_gain, acquiring, c, g):
        self.n = int(math.log2(2 * lanes))
        self.delay = 10 + self.n
        self.target = np.repeat(target_grid, len(SHIFTS))[:, None]
        self.shift = np.tile(SHIFTS, len(target_grid))[:, None]
        size = len(target_grid) * len(SHIFTS)
        self.acc = np.broadcast_to(np.asarray(start_gain, dtype=np.int64), (size, 1)).copy()
        self.history = [self.acc.copy() for _ in range(self.delay)]
        self.updates = 0 if acquiring else AGC_ACQUIRE_UPDATES
        self.c = c
        self.g = g
        self.lowest = self.acc.copy()
        self.floored = np.zeros((size, 1), dtype=bool)

    def beat(self, i_in, q_in):
        a = self.history[0] >> 17
        q = np.minimum(rnd(a * (self.g >> 16), 14), 32767)
        q_prime = q_in - rnd(self.c * i_in, 14)
        i_out = np.clip(rnd(a * i_in, 14), -512, 511)
        q_out = np.clip(rnd(q * q_prime, 14), -512, 511)
        power = (i_out * i_out + q_out * q_out).sum(axis=1, keepdims=True) >> self.n
        error = np.where(power > 2 * self.target, -self.target, self.target - power)

        # the cap follows the count of two clocks before the update
        shift = self.shift
        if max(self.updates - 2, 0) < AGC_ACQUIRE_UPDATES:
            shift = np.minimum(shift, AGC_ACQUIRE_SHIFT)
        step = (2 * a * error) >> shift
        raw = self.acc + step
        self.floored |= raw < GAIN_FLOOR
        self.acc = np.clip(raw, GAIN_FLOOR, GAIN_MAX)
        self.lowest = np.minimum(self.lowest, self.acc)
        self.history = self.history[1:] + [self.acc.copy()]
        self.updates = min(self.updates + 1, AGC_ACQUIRE_UPDATES)


def wave(kind, level, samples, rng):
    """One beat of S sample pairs in 1/16 ADC LSB."""
    if kind == 'square':
        return level * rng.choice([-1, 1], samples), level * rng.choice([-1, 1], samples)
    if kind == 'constant':
        return np.full(samples, level), np.full(samples, level)
    if kind == 'envelope':
        phase = rng.uniform(0, 2 * math.pi, samples)
        return np.round(level * np.cos(phase)).astype(np.int64), np.round(level * np.sin(phase)).astype(np.int64)
    raise ValueError(kind)


def settled_gain(target, level):
    """A_acc where a balanced input of this level meets the target, as large as the register allows."""
    a = 1024 * math.sqrt(target / 2) / (level / 16)
    return min(int(a) << 17, GAIN_MAX)


def scenario(lanes, grid, kind, level, start_gain, acquiring, c, g, beats, seed):
    rng = np.random.default_rng(seed)
    loop = Loop(lanes, grid, start_gain, acquiring, c, g)
    for _ in range(beats):
        i_in, q_in = wave(kind, level, 2 * lanes, rng)
        loop.beat(i_in[None, :], q_in[None, :])
    return loop


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--lanes', type=int, nargs='+', default=[4, 16, 64])
    parser.add_argument('--target-step', type=int, default=512, help='spacing of the target grid')
    parser.add_argument('--lowest-target', type=int, default=36)
    parser.add_argument('--beats', type=int, default=1500)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--iq-extreme', action='store_true',
                        help='also hold c and g at the ends of their ranges')
    args = parser.parse_args()

    grid = targets(args.target_step, args.lowest_target)
    levels = {'full scale': 127 * 16, 'DC step': 255 * 16, 'bound of d': D_MAX}
    coefficients = [('c 0, g 1', 0, 1 << 30)]
    if args.iq_extreme:
        coefficients += [('c -2, g 4', -32768, GAIN_MAX), ('c 2, g 4', 32767, GAIN_MAX)]

    for lanes in args.lanes:
        worst = np.full((len(grid), len(SHIFTS)), np.int64(GAIN_MAX))
        floored = np.zeros((len(grid), len(SHIFTS)), dtype=bool)
        for coefficient_name, c, g in coefficients:
            for level_name, level in levels.items():
                for kind in ('square', 'constant', 'envelope'):
                    for acquiring in (True, False):
                        for start_name in ('largest gain', 'settled on 6 LSB'):
                            if start_name == 'largest gain':
                                start = np.full(len(grid), GAIN_MAX)
                            else:
                                start = np.array([settled_gain(t, 6 * 16) for t in grid])
                            loop = scenario(lanes, grid, kind, level, np.repeat(start, len(SHIFTS))[:, None],
                                            acquiring, c, g, args.beats, args.seed)
                            low = loop.lowest.reshape(len(grid), len(SHIFTS))
                            hit = loop.floored.reshape(len(grid), len(SHIFTS))
                            worst = np.minimum(worst, low)
                            floored |= hit
                            shifts = sorted({int(s) for s in np.nonzero(hit)[1]})
                            print(f'{lanes:2d} lanes, {coefficient_name}, {level_name}, {kind}, '
                                  f'{"acquiring" if acquiring else "tracking"}, {start_name}: '
                                  f'floor at shifts {shifts}')
        print(f'{lanes} lanes, target grid of {len(grid)}, lowest a (Q5.10 LSB) per shift:')
        for s in SHIFTS:
            hit_targets = grid[floored[:, s]]
            lowest = int(np.argmin(worst[:, s]))
            text = f'  shift {s:2d}: lowest a {int(worst[lowest, s]) >> 17:5d} at target {int(grid[lowest])}'
            if len(hit_targets):
                text += f', floor for targets {int(hit_targets.min())} to {int(hit_targets.max())}'
            print(text)
        safe = [s for s in SHIFTS if not floored[:, s:].any()]
        print(f'{lanes} lanes: smallest shift off the floor from there up: {safe[0] if safe else "none"}')


if __name__ == '__main__':
    main()
