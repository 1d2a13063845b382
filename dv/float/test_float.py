#!/usr/bin/env python3
"""Checks of the float model against Eq. 1, Eq. 3 and the erfc BER curves."""

import math
import sys

import numpy as np

import float_chain as fc
import menkib_float as mf

PHASE_VAR = 1e-3
WINDOW = 10
SNR_DB = 20.0
NOISE_VAR = 10 ** (-SNR_DB / 10)
SYMBOLS = 1_000_000

# Eq. 3 std at the target (a) points to three places, in rad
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


def pulse_shaped(modulation, count, snr_db, phase_var, offset, seed):
    """Dual-polarization signal at two samples per symbol through root-raised-
    cosine pulses (roll-off 0.15), with noise sized for Es/N0 after a matched
    filter, as rails XI, XQ, YI, YQ and the transmitted symbols."""
    rng = np.random.default_rng(seed)
    words = rng.integers(0, 1 << mf.bits_per_symbol(modulation), (2, count))
    symbols = mf.map_symbols(modulation, words)
    theta = rng.uniform(-math.pi, math.pi) + np.cumsum(rng.normal(0.0, math.sqrt(phase_var), count))
    carrier = np.exp(1j * (theta + 2 * math.pi * offset * np.arange(count)))
    t = np.arange(-32, 33) / 2
    beta = 0.15
    with np.errstate(divide="ignore", invalid="ignore"):
        pulse = (np.sin(math.pi * t * (1 - beta)) + 4 * beta * t * np.cos(math.pi * t * (1 + beta))) / (
            math.pi * t * (1 - (4 * beta * t) ** 2))
    pulse[t == 0] = 1 - beta + 4 * beta / math.pi
    edge = np.isclose(np.abs(t), 1 / (4 * beta))
    pulse[edge] = beta / math.sqrt(2) * ((1 + 2 / math.pi) * math.sin(math.pi / (4 * beta)) +
                                         (1 - 2 / math.pi) * math.cos(math.pi / (4 * beta)))
    upsampled = np.zeros((2, 2 * count), complex)
    upsampled[:, ::2] = symbols * carrier
    sigma = math.sqrt(10 ** (-snr_db / 10))
    x = np.array([np.convolve(row, pulse, "same") for row in upsampled])
    x += sigma * (rng.standard_normal(x.shape) + 1j * rng.standard_normal(x.shape))
    rails = np.array([x[0].real, x[0].imag, x[1].real, x[1].imag])
    return rails, words, symbols


def chain_ber(lanes):
    """The whole causal float chain of a build in QPSK, on a pulse-shaped
    signal with target (b)'s linewidth and offset at the ADC's scale of 40
    codes per unit amplitude, stays within 1 dB of the erfc curve from its own
    lock on."""
    snr_db, count = 9.0, 200_000
    rails, words, _ = pulse_shaped(mf.QPSK, count, snr_db, 2 * math.pi * 6.35e-5, 5e-3, seed=3)
    build = fc.Build(lanes)
    z, delay, plan = fc.run(build, mf.QPSK, 40 * rails, 0x7333 / 32768, 10)
    start, end = plan["locked"] * fc.BLOCK, z.shape[1] - 16
    # symbol n is on sample 2n, so its time is n
    centre = int(round(fc.symbol_time(build, start, delay))) - start
    # There are no pilots here, so the quarter turn is taken from the data per
    # two pilot periods, the time within which the design corrects a slip.
    segment = 64
    end = start + (end - start) // segment * segment
    errors = 0
    for pol in range(2):
        best = None
        for lag in range(centre - 4, centre + 5):
            difference = np.array([mf.slice_words(mf.QPSK, z[pol, start:end] * 1j**turn) ^ words[pol, start + lag:end + lag]
                                   for turn in range(4)])
            counts = sum(((difference >> b) & 1) for b in range(2)).reshape(4, -1, segment).sum(axis=2)
            total = int(counts.min(axis=0).sum())
            best = total if best is None else min(best, total)
        errors += best
    measured = errors / (2 * 2 * (end - start))
    limit = mf.ber_awgn(mf.QPSK, snr_db - 1.0)
    check(f"chain ber qpsk {snr_db:g} dB {lanes} lanes", measured <= limit,
          f"{measured:.3e} against erfc {mf.ber_awgn(mf.QPSK, snr_db):.3e}, limit {limit:.3e}, "
          f"{2 * 2 * (end - start)} bits from symbol {start}")


def main():
    closed_forms()
    plan_values()
    model_against_eq3()
    ber_curves()
    for lanes in (4, 16, 64):
        chain_ber(lanes)
    passed = sum(results)
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
