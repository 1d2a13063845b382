#!/usr/bin/env python3
"""Checks of the monitor's tables and estimators in floating point."""

import math
import os
import re
import sys

import numpy as np

import menkib_float as mf

WINDOW = 10

results = []


def check(name, passed, detail):
    results.append(passed)
    print(f"{'PASS' if passed else 'FAIL'} {name}: {detail}")


def noise_phase(modulation, noise_var):
    return noise_var / 2 if modulation == mf.QPSK else noise_var * 17 / 18


def monitor_deviations(modulation, phase_var, noise_var, beats, lanes=4):
    """Standard deviations of the monitor estimates as the monitor chapter gives them."""
    white = 2 * noise_phase(modulation, noise_var)
    lag = mf.MONITOR_LAG
    rho = [lag * phase_var + white] + [phase_var * (lag - j * lanes) for j in range(1, (lag - 1) // lanes + 1)]
    squares = rho[0] ** 2 + 2 * sum(x * x for x in rho[1:]) + (phase_var + white) ** 2
    sums = rho[0] + 2 * sum(rho[1:]) + phase_var + white
    return (math.sqrt(2 / beats * squares) / (lag - 1), noise_var * math.sqrt(2 / beats),
            math.sqrt(sums / beats) / (lag - 1))


def monitor_estimator():
    """The monitor's estimators in floating point against the channel, within
    four of the chapter's deviations over 2^17 symbols."""
    count = 1 << 17
    for modulation in (mf.QPSK, mf.QAM16):
        for phase_var in (1e-3, 1e-4):
            for snr_db in (15.0, 20.0):
                noise_var = 10 ** (-snr_db / 10)
                drift = 2 * math.pi * 3e-4
                words, _, r = mf.channel(modulation, count, snr_db, phase_var, seed=3)
                r = r * np.exp(1j * drift * np.arange(count))
                p, n, d, beats, kept = mf.monitor_estimates(modulation, r, words, 0.7, WINDOW)
                dev_p, dev_n, dev_d = monitor_deviations(modulation, phase_var, noise_var, beats)
                name = f"monitor {modulation} {phase_var:g} {snr_db:g} dB"
                print(f"{name}: {beats - kept} of {beats} increments left out around slips")
                check(name + " sigma_p^2", abs(p - phase_var) <= 4 * dev_p,
                      f"{p:.4e} against {phase_var:.1e} +- {4 * dev_p:.2e}")
                check(name + " sigma_n^2", abs(n - noise_var) <= 4 * dev_n,
                      f"{n:.4e} against {noise_var:.4e} +- {4 * dev_n:.2e}")
                check(name + " drift", abs(d - drift) <= 4 * dev_d,
                      f"{d:.4e} against {drift:.4e} +- {4 * dev_d:.2e}")


def monitor_table():
    """The generated L limits and alpha table against this model's own search."""
    here = os.path.dirname(os.path.abspath(__file__))
    path = os.path.join(here, "..", "..", "rtl", "ctrl", "mkb_monitor_table_pkg.sv")
    text = open(path, encoding="ascii").read()
    limits = [int(v) for v in re.findall(r"32'd(\d+)", text)]
    codes = [int(v) for v in re.findall(r"9'd(\d+)", text)]
    check("monitor table size", len(limits) == 32 and len(codes) == 32 * 64,
          f"{len(limits)} limits, {len(codes)} alpha entries")
    if len(limits) != 32 or len(codes) != 32 * 64:
        return
    check("monitor last L limit", limits[31] == (1 << 32) - 1, f"{limits[31]}")
    wrong = 0
    for l, limit in enumerate(limits[:31], start=1):
        if mf.optimum_length(1.0, limit / 256) > l or mf.optimum_length(1.0, (limit + 1) / 256) <= l:
            wrong += 1
    check("monitor L limits", wrong == 0, f"{wrong} of 31 limits off the length boundaries")
    worst = 0.0
    for length in range(2, 33):
        for cell in range(64):
            middle = 2.0 ** (cell // 4 - 2) * (1 + (cell % 4 + 0.5) / 4)
            alpha = mf.optimum_alpha(length, 1.0, middle)
            worst = max(worst, abs(codes[(length - 1) * 64 + cell] / 256 - alpha))
    check("monitor alpha table", worst <= 1 / 256, f"largest distance {worst * 256:.2f} table steps")


def main():
    monitor_table()
    monitor_estimator()
    passed = sum(results)
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
