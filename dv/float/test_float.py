#!/usr/bin/env python3
"""Checks of the float model against Eq. 1, Eq. 3 and the erfc BER curves."""

import math
import sys

import menkib_float as mf

PHASE_VAR = 1e-3
WINDOW = 10
SNR_DB = 20.0
NOISE_VAR = 10 ** (-SNR_DB / 10)
SYMBOLS = 1_000_000

# Eq. 3 std at the target (a) points as the architecture states them, in rad
PLAN_STD = {0.5: 0.055, 0.7: 0.053, 0.9: 0.060, 1.0: 0.066}
MODEL_TOLERANCE = 0.10
BER_TOLERANCE = 0.05

results = []


def check(name, passed, detail):
    results.append(passed)
    print(f"{'PASS' if passed else 'FAIL'} {name}: {detail}")


def closed_forms():
    for alpha in (0.3, 0.5, 0.7, 0.9, 0.99):
        for delay in (0, 3):
            closed = mf.eq3(alpha, WINDOW, PHASE_VAR, NOISE_VAR, delay)
            summed = mf.weighted_variance(alpha, WINDOW, PHASE_VAR, NOISE_VAR, delay)
            check(f"eq3 alpha {alpha} d {delay}", math.isclose(closed, summed, rel_tol=1e-9),
                  f"closed form {closed:.6e}, window sum {summed:.6e}")
    closed = mf.eq1(WINDOW, PHASE_VAR, NOISE_VAR)
    summed = mf.weighted_variance(1.0, WINDOW, PHASE_VAR, NOISE_VAR)
    check("eq1", math.isclose(closed, summed, rel_tol=1e-12), f"closed form {closed:.6e}, window sum {summed:.6e}")


def plan_values():
    for alpha, planned in PLAN_STD.items():
        std = math.sqrt(mf.eq3(alpha, WINDOW, PHASE_VAR, NOISE_VAR))
        check(f"plan std alpha {alpha}", round(std, 3) == planned, f"Eq. 3 gives {std:.4f}, plan {planned}")


def model_against_eq3():
    for alpha in PLAN_STD:
        theory = math.sqrt(mf.eq3(alpha, WINDOW, PHASE_VAR, NOISE_VAR))
        measured = mf.measured_std(alpha, WINDOW, PHASE_VAR, SNR_DB, SYMBOLS, seed=1)
        error = measured / theory - 1
        check(f"model std alpha {alpha}", abs(error) <= MODEL_TOLERANCE,
              f"{measured:.4f} against {theory:.4f} ({100 * error:+.1f}%)")


def ber_curves():
    for modulation, snr_db in ((mf.QPSK, 7.0), (mf.QAM16, 14.0)):
        words, _, r = mf.channel(modulation, SYMBOLS, snr_db, 0.0, seed=2, start_phase=0.0)
        decisions = mf.slice_words(modulation, r)
        errors, bits = mf.bit_errors(modulation, words, decisions)
        measured = errors / bits
        theory = mf.ber_awgn(modulation, snr_db)
        check(f"ber {modulation} {snr_db:g} dB", abs(measured / theory - 1) <= BER_TOLERANCE,
              f"{measured:.4e} against erfc {theory:.4e}")


def main():
    closed_forms()
    plan_values()
    model_against_eq3()
    ber_curves()
    passed = sum(results)
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
