#!/usr/bin/env python3
"""Eq. 3 and the float model's phase-error std at the target (a) points."""

import argparse
import math

import menkib_float as mf

PHASE_VAR = 1e-3
WINDOW = 10
SNR_DB = 20.0
ALPHAS = (0.5, 0.7, 0.9, 1.0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, default=1_000_000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    noise_var = 10 ** (-SNR_DB / 10)
    print(f"16-QAM, phase-noise variance {PHASE_VAR:g}, L = {WINDOW}, SNR {SNR_DB:g} dB, d = 0, "
          f"{args.symbols} symbols")
    print(f"{'alpha':>6} {'Eq. 3 std':>10} {'model std':>10} {'ratio':>7}")
    for alpha in ALPHAS:
        theory = math.sqrt(mf.eq3(alpha, WINDOW, PHASE_VAR, noise_var))
        measured = mf.measured_std(alpha, WINDOW, PHASE_VAR, SNR_DB, args.symbols, args.seed)
        print(f"{alpha:6.2f} {theory:10.4f} {measured:10.4f} {measured / theory:7.3f}")


if __name__ == "__main__":
    main()
