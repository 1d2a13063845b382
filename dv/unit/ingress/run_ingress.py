#!/usr/bin/env python3
"""Unit test of the ingress and the timing error detector against ingress_model.py."""
import argparse
import concurrent.futures
import math
import os
import random
import subprocess
import sys

import numpy as np

from ingress_model import Cfg, Ingress, Ted

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, '..', '..', '..'))
RTL = ['rtl/pkg/mkb_pkg.sv', 'rtl/ctrl/mkb_regs_pkg.sv', 'rtl/front/mkb_sum_tree.sv', 'rtl/front/mkb_ingress_deskew.sv',
       'rtl/front/mkb_farrow.sv', 'rtl/front/mkb_ingress_dc.sv', 'rtl/front/mkb_ingress_gain.sv',
       'rtl/front/mkb_ingress_loops.sv', 'rtl/front/mkb_ingress_los.sv', 'rtl/front/mkb_ingress.sv',
       'rtl/front/mkb_ted_loop.sv', 'rtl/front/mkb_ted.sv']
LATENCY = 14

# defaults of the specification per build
TED_DEFAULT = {4: (4, 13, 2048, 16384, 1024), 16: (7, 15, 2048, 8192, 512), 64: (11, 19, 2048, 2048, 256)}
# dc_leak_shift, iq_step_shift, agc_step_shift
LOOP_DEFAULT = {4: (10, 9, 8), 16: (8, 9, 6), 64: (6, 9, 6)}
# los_window_shift, los_set_windows, los_clear_windows
LOS_DEFAULT = {4: (6, 4, 2), 16: (4, 4, 2), 64: (2, 4, 2)}
# closed-loop figures stated in the specification
SETTLE = {4: 1600, 16: 950, 64: 950}
LOOP_BEATS = {4: 6000, 16: 4000, 64: 3000}
# beats from the adc input to the lock decision: ingress 14, detector and loop 9 + n, and rounding
LOOP_DELAY = {4: 40, 16: 40, 64: 40}
# an offset that each build does not pull in
SLIPPING = {4: 1000, 16: 300, 64: 300}
# clock offset sweep of both signs, slow to simulate at 64 lanes. Every offset up to the pull-in
# range of the timing chapter must lock, the larger ones are reported.
PULL_IN_RANGE = 50
PULL_IN_PPM = {4: (10, 20, 30, 40, 50, 60, 100, 200, 300, 400, 1000),
               16: (10, 20, 30, 40, 50, 60, 100, 150, 200, 300),
               64: (10, 20, 30, 40, 50, 60, 80, 100)}
PULL_IN_BEATS = {4: 8000, 16: 8000, 64: 4000}
# acquisition runs: clock offsets within the pull-in range, and the TIMING budget of the
# acquisition chapter in beats (77,184 symbols over 64 lanes is 1,206 beats)
ACQUIRE_PPM = PULL_IN_RANGE
ACQUIRE_BUDGET = {4: 10496 // 4, 16: 23392 // 16, 64: 77184 // 64}
ACQUIRE_RUNS = 24
ENABLE_BEAT = 200
# carrier offset sweep in symbol rates, 16-QAM at 18 dB (symbol power over the noise power of one
# rail, as in the channel model) and without noise, from the centre of the eye. The jitter is taken
# after the skipped beats, in blocks for its standard error.
OFFSETS = (0.0, 0.05, -0.05, 0.1, -0.1, 0.125, -0.125)
OFFSET_SNR = 18.0
OFFSET_BEATS = {4: 24000, 16: 16000, 64: 12000}
OFFSET_SKIP = {4: 6000, 16: 4000, 64: 3000}
OFFSET_SEEDS = (1, 2)
OFFSET_BLOCKS = 6
# time constant of the first-order lag of the sampling PLL model in clocks, 0 follows every word at once
pll_lag = 0.0
build_jobs = 4

results = []


def check(name, ok, detail=''):
    results.append(ok)
    print(('PASS ' if ok else 'FAIL ') + name + ('  ' + detail if detail else ''))


def cfg_list(lanes, delays=(0, 0, 0, 0), fracs=(0, 0, 0, 0), dc=None, iq=None, agc=None, target=32768,
             los=64, ted=None, los_window=None):
    loop = [default if value is None else value for value, default in zip((dc, iq, agc), LOOP_DEFAULT[lanes])]
    return (list(delays) + list(fracs) + loop + [target, los] + list(ted or TED_DEFAULT[lanes]) +
            list(los_window or LOS_DEFAULT[lanes]))


def build(top, lanes, build_dir):
    obj = os.path.join(build_dir, f'{top}_{lanes}')
    cmd = ['verilator', '--binary', '-j', str(build_jobs), '--assert', '-Wno-fatal', '-Wno-lint', '-Wno-style',
           '--top-module', top, f'+define+MKB_LANES={lanes}', '+incdir+rtl/common'] + RTL + \
          [os.path.join(HERE, top + '.sv'), '-Mdir', obj, '-o', top]
    with open(obj + '.log', 'w') as log:
        subprocess.run(cmd, cwd=ROOT, check=True, stdout=log, stderr=subprocess.STDOUT)
    return os.path.join(obj, top)


def fmt_rail(vals):
    v = 0
    for j, x in enumerate(vals):
        v |= (int(x) & 0xff) << (8 * j)
    return format(v, 'x')


def parse_samples(text, count):
    v = int(text, 16)
    out = []
    for j in range(count):
        w = (v >> (20 * j)) & 0xfffff
        re, im = (w >> 10) & 0x3ff, w & 0x3ff
        out.append((re - 1024 if re & 0x200 else re, im - 1024 if im & 0x200 else im))
    return out


def rc(t, beta=0.2):
    t = np.asarray(t, float)
    den = 1 - (2 * beta * t) ** 2
    sing = np.abs(den) < 1e-9
    out = np.sinc(t) * np.cos(np.pi * beta * t) / np.where(sing, 1, den)
    return np.where(sing, np.pi / 4 * np.sinc(1 / (2 * beta)), out)


def lagrange_taps(mu):
    """cubic lagrange through x0 to x3 (delays 0 to 3 samples) at a delay of 1 + mu"""
    delay = 1 + mu
    return [np.prod([(delay - m) / (k - m) for m in range(4) if m != k]) for k in range(4)]


def deskew_errors_expected(beats, ints, fracs, ideal, k):
    """Error power of each rail that the deskew section allows on the test signal, in LSB^2.

    The cubic lagrange interpolator runs in floating point on the rail's own adc
    samples and is compared with the delayed signal at the measured samples k,
    so the rounding of the adc input enters as it falls on the signal. On a rail
    without skew the samples fall on the symbol centres, where the noiseless
    qpsk signal always rounds the same way, and that rounding follows the
    symbols instead of adding to the interpolation error as independent noise.
    The rounding of the output to whole LSB adds 1/12 LSB^2 where the fraction
    is not 0, and with a fraction of 0 the output is the input sample itself.
    The rounding of the Farrow terms is below 1/16 LSB and left out.
    """
    errors = []
    for rail, (delay, frac) in enumerate(zip(ints, fracs)):
        x = np.concatenate([beat[rail] for beat in beats]).astype(float)
        taps = lagrange_taps(frac / 256)
        interpolated = sum(h * x[k - min(delay, 16) - m] for m, h in enumerate(taps))
        ref = ideal.real if rail % 2 == 0 else ideal.imag
        errors.append(((interpolated - ref) ** 2).mean() + (1 / 12 if frac else 0))
    return np.array(errors)


class Signal:
    """qpsk with a raised-cosine pulse at any time in symbol periods"""

    def __init__(self, seed, nsym, rms=40.0):
        rng = np.random.default_rng(seed)
        self.a = (rng.choice([-1, 1], nsym) + 1j * rng.choice([-1, 1], nsym)) / math.sqrt(2)
        self.rms = rms

    def at(self, t):
        t = np.asarray(t, float)
        k0 = np.floor(t).astype(int)
        x = np.zeros(t.shape, complex)
        for d in range(-16, 17):
            k = np.clip(k0 - d, 0, len(self.a) - 1)
            x += self.a[k] * rc(t - k)
        return x * self.rms


def run_case(binary, name, lanes, cfgvals, stim, work):
    """stim rows: (srst, valid, enable, dc_freeze, iq_freeze, agc_freeze, restart, rails)"""
    samples = 2 * lanes
    d = os.path.join(work, f'{name}_{lanes}')
    os.makedirs(d, exist_ok=True)
    with open(os.path.join(d, 'cfg.txt'), 'w') as f:
        f.write(' '.join(str(x) for x in cfgvals) + ' 0 0\n')
    with open(os.path.join(d, 'stim.txt'), 'w') as f:
        for s in stim:
            f.write('%d %d %d %d %d %d %d %s %s %s %s\n' % (*s[:7], *[fmt_rail(r) for r in s[7]]))
    subprocess.run([binary, f'+in={d}/stim.txt', f'+out={d}/dut.txt', f'+cfg={d}/cfg.txt'],
                   check=True, stdout=subprocess.DEVNULL)
    dut = [line.split() for line in open(os.path.join(d, 'dut.txt'))]
    cfg = Cfg(cfgvals)
    ingress, ted = Ingress(lanes, cfg), Ted(lanes, cfg)
    zero = [[0] * samples for _ in range(4)]
    mismatches, first, outs = 0, None, []
    for t, got in enumerate(dut):
        s = stim[t] if t < len(stim) else (0, 0, 0, 0, 0, 0, 0, zero)
        exp = ingress.out.get(t)
        ev = exp if exp is not None else (0, 0, 0, 0, None)
        gv, gr, gs, gtag = (int(x) for x in got[:4])
        errors = []
        if (gv, gr, gs) != ev[:3] or (gv and gtag != ev[3]):
            errors.append('metadata')
        beat = None
        if gv:
            beat = [parse_samples(got[4], samples), parse_samples(got[5], samples)]
            if ev[0] and beat != ev[4]:
                errors.append('samples')
        if tuple(int(x) for x in got[6:9]) != ingress.status.get(t, (1, 0, 0)):
            errors.append('status')
        if int(got[9]) != ted.word.get(t, 0) or int(got[10]) != ted.locked.get(t, 0):
            errors.append('timing loop')
        if errors:
            mismatches += 1
            first = first or (t, errors)
        outs.append((gv, beat, int(got[6]), int(got[9]), int(got[10])))
        ted.step(t, s[0], s[2], exp)
        ingress.step(t, s[0], s[1], s[3:7], s[7])
    check(f'{name} matches the model over {len(dut)} cycles', mismatches == 0,
          '' if first is None else f'{mismatches} cycles differ, first {first}')
    return outs


def rails_from(sig, t0, nbeats, lanes, skew=(0, 0, 0, 0), dc=(0, 0, 0, 0), iq=((1, 0), (1, 0)),
               noise=0.0, rng=None):
    """adc beats, rail r sample k taken at symbol time t0 + (k - skew[r]) / 2"""
    samples = 2 * lanes
    k = np.arange(nbeats * samples)
    rails = []
    for r in range(4):
        x = sig.at(t0 + (k - skew[r]) / 2.0)
        gain, phase = iq[r // 2]
        v = x.real if r % 2 == 0 else gain * (math.sin(phase) * x.real + math.cos(phase) * x.imag)
        v = v + dc[r]
        if noise:
            v = v + rng.normal(0, noise, v.shape)
        rails.append([int(z) for z in np.clip(np.round(v), -128, 127)])
    return [[rails[r][b * samples:(b + 1) * samples] for r in range(4)] for b in range(nbeats)]


def stim_of(beats, valid=None, enable=0, freeze=(0, 0, 0), srst_at=(), restart=None):
    return [(1 if i in srst_at else 0, 1 if valid is None else valid[i], enable, *freeze,
             0 if restart is None else restart[i], b) for i, b in enumerate(beats)]


def test_random(binary, lanes, work, seed):
    rnd = random.Random(seed)
    samples = 2 * lanes
    for case in range(3):
        cfgvals = cfg_list(lanes, [rnd.randint(0, 20) for _ in range(4)],
                           [rnd.randint(0, 255) for _ in range(4)], dc=rnd.randint(0, 8),
                           iq=rnd.randint(2, 8), agc=rnd.randint(3, 9), target=rnd.randint(1000, 65535),
                           los=rnd.randint(0, 3000),
                           ted=(rnd.randint(0, 15), rnd.randint(0, 31), rnd.randint(0, 20000),
                                rnd.randint(0, 3000), rnd.randint(0, 40)),
                           los_window=(rnd.randint(0, 4), rnd.randint(0, 3), rnd.randint(0, 3)))
        stim, valid, enable = [], 0, 1
        amp = rnd.choice([127, 60, 20])
        for _ in range(2500):
            r = rnd.random()
            if valid and r < 0.01:
                valid = 0
            elif not valid and r < 0.3:
                valid = 1
            srst = 1 if rnd.random() < 0.003 else 0
            if rnd.random() < 0.005:
                enable ^= 1
            freeze = [1 if rnd.random() < 0.02 else 0 for _ in range(3)]
            restart = 1 if rnd.random() < 0.005 else 0
            rails = [[max(-128, min(127, int(rnd.gauss(0, amp / 2)) + (8 if k == 1 else 0)))
                      for _ in range(samples)] for k in range(4)]
            if rnd.random() < 0.05:
                rails = [[rnd.choice([-128, 127]) for _ in range(samples)] for _ in range(4)]
            stim.append((srst, valid, enable, *freeze, restart, rails))
        run_case(binary, f'random{case}', lanes, cfgvals, stim, work)


def dc_bounds(lanes, leak, imbalance, dc, noise, window, scales, rms=40.0):
    """Limits of the residual dc of one polarization's I and Q output, in output LSB.

    The dc mean is a leaky mean of the beat means with a time constant of 2^k
    beats (k = dc_leak_shift), so it weighs like a plain mean over 2^(k+1) * S
    samples. The test signal at two samples per symbol puts a variance of
    2 * sigma^2 / N into a plain mean of N samples, sigma^2 being the power of
    one rail's symbols (rms^2 / 2), so the mean misses by a standard deviation
    of sigma / sqrt(2^k * S), and white noise adds noise^2 / (2^(k+1) * S). The
    offset applied at the start decays by (1 - 2^-k) per beat, and what is
    left of it over the measured window adds to the limit. The Gram-Schmidt
    step takes c = g * sin(phi) times the I rail out of Q, which cancels the I
    symbols' share of the Q mean and moves c times the I noise and offset into
    Q, and Q is then measured against the symbols scaled by g * cos(phi). Four
    standard deviations give a false failure on fewer than 3 in 10,000 rails.
    """
    samples = 2 * lanes
    gain, phase = imbalance
    weights = 2 ** leak * samples
    c = gain * math.sin(phase)
    symbols = (rms ** 2 / 2) / weights
    white = noise ** 2 / (2 * weights)
    sigma_i = math.sqrt(symbols + white)
    sigma_q = math.sqrt(symbols + white * (1 + c ** 2) / (gain * math.cos(phase)) ** 2)
    left = np.mean([(1 - 2.0 ** -leak) ** (t - LATENCY) for t in window])
    drift_i = left * dc[0]
    drift_q = left * (dc[1] - c * dc[0]) / (gain * math.cos(phase))
    return (scales[0] * (abs(drift_i) + 4 * sigma_i), scales[1] * (abs(drift_q) + 4 * sigma_q))


def test_iq_acquire(binary, lanes, work):
    """The imbalance of the directed dc and i/q case at the reset values. The tracking step alone
    has a time constant of about 2,560 beats and would leave most of it after 900 beats, the
    acquisition step leaves about 1 %."""
    sig = Signal(1, 120000)
    rng = np.random.default_rng(3)
    iq = ((1.25, math.radians(12)), (0.8, math.radians(-8)))
    noise = 1.0
    beats = rails_from(sig, 50.0, 900, lanes, iq=iq, noise=noise, rng=rng)
    outs = run_case(binary, 'iq_acquire', lanes, cfg_list(lanes), stim_of(beats), work)
    last = [o[1] for o in outs[-300:] if o[0]]
    for p in range(2):
        i = np.array([s[0] for o in last for s in o[p]], float)
        q = np.array([s[1] for o in last for s in o[p]], float)
        rho = (i * q).mean() / math.sqrt((i * i).mean() * (q * q).mean())
        ratio = (q * q).mean() / (i * i).mean()
        check(f'pol {p} i/q correlation below 0.03 after the acquisition step', abs(rho) < 0.03, f'{rho:.4f}')
        check(f'pol {p} q/i power ratio within 5 % after the acquisition step', abs(ratio - 1) < 0.05,
              f'{ratio:.4f}')


def test_directed(binary, lanes, work):
    samples = 2 * lanes
    n = int(math.log2(samples))
    sig = Signal(1, 120000)

    # skew of 0 and 16 samples with fractions, removed by the settings
    skew = (0.0, 16.25, 3.5, 9.75)
    delays = [16.25 - s for s in skew]
    ints = [int(math.floor(d)) for d in delays]
    fracs = [int(round((d - math.floor(d)) * 256)) for d in delays]
    beats = rails_from(sig, 50.0, 300, lanes, skew=skew)

    def deskew_snr(name, cfgvals, shift):
        outs = run_case(binary, name, lanes, cfgvals, stim_of(beats, freeze=(1, 1, 1)), work)
        rail_err = np.zeros(4)
        power = 0.0
        count = 0
        measured = []
        for t, o in enumerate(outs):
            if o[0] and t - LATENCY >= 40:
                k = np.arange((t - LATENCY) * samples, (t - LATENCY + 1) * samples)
                ideal = sig.at(50.0 + (k - shift) / 2.0)
                ref = np.stack([ideal.real, ideal.imag], 1)
                for p in range(2):
                    rail_err[2 * p:2 * p + 2] += ((np.array(o[1][p]) - ref) ** 2).sum(0)
                    power += (ref ** 2).sum()
                    count += ref.size
                measured.append(k)
        k = np.concatenate(measured)
        return 10 * math.log10(power / rail_err.sum()), power / count, count, rail_err / (count / 4), k

    snr, rail_power, count, rail_err, k = deskew_snr('deskew', cfg_list(lanes, ints, fracs), 16.25 + 1)
    # The limit is the SNR the deskew section allows, less three standard deviations of the error
    # power measured over count values, taken as half as many independent ones because the
    # interpolation error of neighbouring samples is correlated.
    allowed = deskew_errors_expected(beats, ints, fracs, sig.at(50.0 + (k - 16.25 - 1) / 2.0), k)
    expected = 10 * math.log10(4 * rail_power / allowed.sum())
    limit = expected - 10 * math.log10(1 + 3 * math.sqrt(2 / (count / 2)))
    check(f'skew removed to an SNR above {limit:.2f} dB (expected {expected:.2f} dB)', snr > limit,
          f'{snr:.2f} dB')
    for rail, frac in enumerate(fracs):
        print(f'INFO deskew rail {rail}, fraction {frac}/256: error power {rail_err[rail]:.3f} LSB^2, '
              f'expected {allowed[rail]:.3f} LSB^2')
    snr, _, _, _, _ = deskew_snr('skew', cfg_list(lanes), 1)
    check('skew left in place gives an SNR below 10 dB', snr < 10, f'{snr:.1f} dB')

    # dc, i/q imbalance and agc
    rng = np.random.default_rng(2)
    nbeats = {4: 4000, 16: 2500, 64: 1500}[lanes]
    dc = (5, -7, 3, 0)
    iq = ((1.25, math.radians(12)), (0.8, math.radians(-8)))
    noise = 1.0
    beats = rails_from(sig, 50.0, nbeats, lanes, dc=dc, iq=iq, noise=noise, rng=rng)
    # loops faster than the reset values, so that they settle within the run
    cfgvals = cfg_list(lanes, iq=3 if lanes == 4 else 4, agc=6)
    outs = run_case(binary, 'iq', lanes, cfgvals, stim_of(beats), work)
    last = [(t, o[1]) for t, o in enumerate(outs[-300:], len(outs) - 300) if o[0]]
    for p in range(2):
        i = np.array([s[0] for _, o in last for s in o[p]], float)
        q = np.array([s[1] for _, o in last for s in o[p]], float)
        rho = (i * q).mean() / math.sqrt((i * i).mean() * (q * q).mean())
        ratio = (q * q).mean() / (i * i).mean()
        power = (i * i + q * q).mean()
        check(f'pol {p} i/q correlation below 0.03', abs(rho) < 0.03, f'{rho:.4f}')
        check(f'pol {p} q/i power ratio within 5 %', abs(ratio - 1) < 0.05, f'{ratio:.4f}')
        check(f'pol {p} power within 5 % of the target', abs(power / 32768 - 1) < 0.05, f'{power:.0f}')
        k = np.concatenate([np.arange((t - LATENCY) * samples, (t - LATENCY + 1) * samples) for t, _ in last])
        x = sig.at(50.0 + (k - 1) / 2.0)
        residual = []
        scales = []
        for got, ref in ((i, x.real), (q, x.imag)):
            scale = (got * ref).sum() / (ref * ref).sum()
            residual.append(got.mean() - scale * ref.mean())
            scales.append(scale)
        bounds = dc_bounds(lanes, cfgvals[8], iq[p], dc[2 * p:2 * p + 2], noise, [t for t, _ in last], scales)
        check(f'pol {p} residual dc below {bounds[0]:.2f} and {bounds[1]:.2f} LSB',
              all(abs(r) < b for r, b in zip(residual, bounds)), f'{residual[0]:.2f} {residual[1]:.2f}')

    # All-zero input, then the signal again. From the loss-of-signal section: a window of 2^w beats
    # is decided 5 + n clocks after its last beat and los shows one clock later; it rises at the
    # latest (set + 1) * 2^w + 4 + n clocks after the input drops and not before (set - 1) * 2^w
    # + 6 + n, falls exactly clear * 2^w + 5 + n after the first beat following a reset or gap,
    # and after a return without a gap within the same bounds with the clear count.
    shift, set_windows, clear_windows = LOS_DEFAULT[lanes]
    window = 1 << shift
    signal = rails_from(sig, 50.0, 1000, lanes)
    drop = 400
    back = drop + (set_windows + 1) * window + 300
    zero = [[[0] * samples for _ in range(4)] for _ in range(back - drop)]
    outs = run_case(binary, 'zero', lanes, cfg_list(lanes, iq=4, agc=6), stim_of(signal[:drop] + zero + signal[drop:]),
                    work)
    first_clear = clear_windows * window + 5 + n
    check(f'loss of signal falls exactly {first_clear} clocks after the first beat',
          all(outs[t][2] == 1 for t in range(first_clear)) and
          all(outs[t][2] == 0 for t in range(first_clear, drop + (set_windows - 1) * window + 6 + n)))
    rise = drop + (set_windows + 1) * window + 4 + n
    check(f'all-zero input gives loss of signal by {rise - drop} clocks after it starts',
          all(outs[t][2] == 1 for t in range(rise, back + (clear_windows - 1) * window + 6 + n)))
    clear = back + (clear_windows + 1) * window + 4 + n
    check(f'loss of signal clears by {clear - back} clocks after the signal returns',
          all(outs[t][2] == 0 for t in range(clear, len(outs) - 2)))
    tail = [o[1] for o in outs[-200:] if o[0]]
    power = np.mean([s[0] ** 2 + s[1] ** 2 for o in tail for s in o[0]])
    check('output power back at the target', abs(power / 32768 - 1) < 0.1, f'{power:.0f}')

    # Y silent while X carries the signal, which a rotation near 45 degrees
    # can give over a short beat
    silent = [[b[0], b[1], [0] * samples, [0] * samples] for b in signal[:300]]
    outs = run_case(binary, 'silent', lanes, cfg_list(lanes), stim_of(signal[:300] + silent + signal[300:600]),
                    work)
    check('one silent polarization is not loss of signal',
          all(outs[t][2] == 0 for t in range(first_clear, len(outs) - 2)))

    # one-beat gap, long gap, software reset under traffic
    beats = rails_from(sig, 50.0, 600, lanes)
    valid = [1] * 600
    valid[200] = 0
    for t in range(350, 450):
        valid[t] = 0
    outs = run_case(binary, 'gaps', lanes, cfg_list(lanes), stim_of(beats, valid, enable=1, srst_at=(520,)),
                    work)
    dut = [line.split() for line in open(os.path.join(work, f'gaps_{lanes}', 'dut.txt'))]
    meta = [tuple(int(x) for x in d[:4]) for d in dut]
    stops = [t for t, m in enumerate(meta) if m[2]]
    restarts = [t for t, m in enumerate(meta) if m[1]]
    check('stop mark on the first invalid cycle of each gap', stops == [200 + LATENCY, 350 + LATENCY],
          str(stops))
    check('restart on the first beat, after each gap and after the reset',
          restarts == [LATENCY, 201 + LATENCY, 450 + LATENCY, 521 + LATENCY], str(restarts))
    valid_cycles = [t for t, m in enumerate(meta) if m[0]]
    tags_ok = meta[valid_cycles[0]][3] == 0
    for a, b in zip(valid_cycles, valid_cycles[1:]):
        expected = 0 if b == 521 + LATENCY else meta[a][3] + lanes
        tags_ok = tags_ok and meta[b][3] == expected
    check('tags count accepted beats across gaps and restart at the reset', tags_ok)
    check('no valid beat leaves while the reset clears the pipeline',
          all(not meta[t][0] for t in range(521, 521 + LATENCY)))
    check('loss of signal during the long gap', all(outs[t][2] == 1 for t in range(356 + n, 456 + n)))
    check('a one-beat gap sets loss of signal at once and restarts both counts',
          all(outs[t][2] == 0 for t in range(first_clear, 206 + n)) and
          all(outs[t][2] == 1 for t in range(206 + n, 201 + first_clear)) and outs[201 + first_clear][2] == 0)

    # A restart held through a gap puts the means and loops back to their reset values, so the beats
    # after the gap leave exactly as from a unit that saw nothing before them. The same run with the
    # freezes alone must differ, or the comparison could not fail.
    before, gap, after = 400, 60, 300
    skewed = rails_from(sig, 50.0, before, lanes, dc=(20, -25, 15, 10),
                        iq=((1.6, math.radians(25)), (0.5, math.radians(-20))), noise=1.0,
                        rng=np.random.default_rng(4))
    clean = rails_from(sig, 50.0 + before * lanes, after, lanes)
    idle = [[[0] * samples for _ in range(4)] for _ in range(gap)]
    valid = [1] * before + [0] * gap + [1] * after
    held = [0] * before + [1] * gap + [0] * after
    fast = cfg_list(lanes, iq=3, agc=6)

    def after_gap(name, restart):
        stim = stim_of(skewed + idle + clean, valid, freeze=(0, 0, 0), restart=restart)
        for t in range(before, before + gap):
            stim[t] = stim[t][:3] + (1, 1, 1) + stim[t][6:]
        outs = run_case(binary, name, lanes, fast, stim, work)
        return [(o[0], o[1], o[2]) for o in outs[before + gap + LATENCY:]]

    restarted = after_gap('restart', held)
    frozen = after_gap('restart_frozen', None)
    fresh_stim = stim_of(idle * (before // gap + 1) + clean, [0] * (gap * (before // gap + 1)) + [1] * after)
    fresh = run_case(binary, 'restart_fresh', lanes, fast, fresh_stim, work)[gap * (before // gap + 1) + LATENCY:]
    fresh = [(o[0], o[1], o[2]) for o in fresh]
    count = min(len(restarted), len(fresh))
    check(f'after a restart the {count} beats after the gap leave as from reset', count >= after - LATENCY and
          restarted[:count] == fresh[:count])
    check('the freezes alone leave them different', frozen[:count] != fresh[:count])

    # timing error detector on a signal, open loop
    beats = rails_from(sig, 50.3, 1500, lanes)
    run_case(binary, 'ted', lanes, cfg_list(lanes), stim_of(beats, enable=1), work)


def loop_jitter(lanes, noise, beats, rms=40.0, seed=5, nsym=24000, step=0.01):
    """Strobe jitter of the closed timing loop on the test signal, and its limit, in symbols.

    The detector statistics come from the test signal itself: QPSK with a
    raised-cosine pulse (roll-off 0.2), white noise of the given rms on every
    rail, and rounding to whole adc LSB. Every sample takes its own noise value,
    as in the bench, so a strobe carries the same noise in the two terms that
    share it and none of it cancels in the difference of a term. The beat error
    at the strobe offset tau is e = K * tau + nu, with the slope K taken from the
    mean Gardner sum at tau = +-step and nu the spread of the sum over the lanes
    of a beat at tau = 0, both scaled by the AGC to 32,768 per sample. The loop
    equations of the timing chapter, linearized, give the impulse response h
    from nu to tau, so the jitter is std(nu) * sqrt(sum h^2). The test takes the
    standard deviation of tau over half of the run, whose independent samples
    number about the half length over the correlation time of tau (1 + 2 * sum
    of the normalized autocorrelation of h). The limit adds three standard
    deviations of that estimate.
    """
    kp, ki = TED_DEFAULT[lanes][:2]
    delay = 28 + int(math.log2(2 * lanes))
    rng = np.random.default_rng(seed)
    signals = [Signal(seed + p, nsym + 64, rms) for p in range(2)]
    beat_terms = nsym // lanes * lanes
    # term j takes the strobe 2j, the midpoint 2j + 1 and the strobe 2j + 2
    times = 31 + np.arange(2 * beat_terms + 1) / 2.0

    def terms(signal, tau, rails):
        x = signal.at(times + tau)
        i = np.round(x.real + noise * rails[0])
        q = np.round(x.imag + noise * rails[1])
        g = i[1::2] * (i[2::2] - i[:-2:2]) + q[1::2] * (q[2::2] - q[:-2:2])
        power = (i[1:] ** 2 + q[1:] ** 2).mean()
        return g, power

    slope = 0.0
    spread = 0.0
    power = 0.0
    for signal in signals:
        # the same noise at every offset, so that it drops out of the slope
        rails = rng.standard_normal((2, len(times)))
        late, _ = terms(signal, step, rails)
        early, _ = terms(signal, -step, rails)
        centre, p = terms(signal, 0.0, rails)
        slope += (late.mean() - early.mean()) / (2 * step) * lanes
        spread += centre.reshape(-1, lanes).sum(1).var()
        power += p / 2
    scale = 32768 / power
    gain = slope * scale
    nu = math.sqrt(spread) * scale

    length = 1 << 15
    tau = np.zeros(length + 1)
    word = np.zeros(length)
    integral = 0.0
    rate_word = 0.0
    follow = 1.0 - math.exp(-1.0 / pll_lag) if pll_lag > 0 else 1.0
    for b in range(length):
        e = gain * tau[b] + (1.0 if b == 0 else 0.0)
        integral += e * 2.0 ** (16 - ki)
        word[b] = e * 2.0 ** (8 - kp) + integral / 256
        rate_word += follow * ((word[b - delay] if b >= delay else 0.0) - rate_word)
        tau[b + 1] = tau[b] - lanes * 2.0 ** -32 * rate_word
    h = tau[1:]
    energy = (h * h).sum()
    sigma = nu * math.sqrt(energy)
    spectrum = np.fft.rfft(h, 2 * length)
    correlation = np.fft.irfft(np.abs(spectrum) ** 2)[:length] / energy
    span = 1 + 2 * correlation[1:].sum()
    independent = min(beats / 2, beats / 2 / max(span, 1.0))
    return sigma, sigma * (1 + 3 / math.sqrt(2 * independent)), nu


def run_loop(binary, lanes, work, name, beats, args):
    log = os.path.join(work, f'{name.replace(" ", "_")}_{lanes}.txt')
    subprocess.run([binary, f'+beats={beats}', f'+log={log}', f'+pll_lag={pll_lag}'] + args, check=True,
                   stdout=subprocess.DEVNULL)
    return np.loadtxt(log)


def slips_of(d):
    """beats where the strobe offset, followed across beats, passes half a symbol from its lock point"""
    offset = ((d[:, 1] - 0.5) + 0.5) % 1 - 0.5
    phase = np.unwrap(offset * 2 * np.pi) / (2 * np.pi)
    cycle = np.round(phase)
    return np.nonzero(np.diff(cycle) != 0)[0] + 1


def flag_after_slips(d, lanes):
    """every slip must clear the lock flag before the window after the one that holds it has ended"""
    window = TED_DEFAULT[lanes][4]
    leak = 1 << (11 - int(math.log2(2 * lanes)))
    reach = window + leak + LOOP_DELAY[lanes]
    locked = d[:, 3]
    missed = [b for b in slips_of(d) if locked[b:b + reach].min() == 1]
    return missed


def test_loop(binary, lanes, work):
    beats = LOOP_BEATS[lanes]
    half = beats // 2
    cases = [('loop clean', ['+tau=0.3']), ('loop noise', ['+tau=-0.45', '+noise=6', '+seed=3']),
             ('loop 20 ppm', ['+tau=0.3', '+ppm=20'])]
    for name, args in cases:
        d = run_loop(binary, lanes, work, name, beats, args)
        tau = ((d[:, 1] - 0.5) + 0.5) % 1 - 0.5
        locked = d[:, 3]
        if name == 'loop noise':
            expected, limit, nu = loop_jitter(lanes, 6.0, beats)
            check(f'{name}: jitter below {limit:.4f} symbol (expected {expected:.4f})', tau[half:].std() < limit,
                  f'{tau[half:].std():.4f}')
            # the second half is past the acquisition gains, so every integrator step is the beat
            # error shifted by ki - 16
            error = np.diff(d[half:, 5]) * 2.0 ** (TED_DEFAULT[lanes][1] - 16)
            print(f'INFO {name}: beat error from the integrator steps, standard deviation {error.std():.4g} '
                  f'against {nu:.4g} in the expected jitter')
            check(f'{name}: locked in the second half', locked[half:].mean() > 0.9, f'{locked[half:].mean():.2f}')
        else:
            worst = np.abs(tau[SETTLE[lanes]:]).max()
            check(f'{name}: strobe within 0.05 symbol after {SETTLE[lanes]} beats', worst < 0.05, f'{worst:.4f}')
            check(f'{name}: locked in the second half', locked[half:].min() == 1)
        if name == 'loop 20 ppm':
            ppm = d[half:, 2].mean() * 2.0 ** -32 * 1e6
            check(f'{name}: word settles at the clock offset', abs(ppm - 20) < 1, f'{ppm:.2f} ppm')

    # A strobe step in the clean loop must first move the word 20 + n beats after the stepped beat
    # (ingress 14, detector and loop 6 + n) and the sampling rate 28 + n beats after it, the loop
    # delay D of the linearized loop above.
    n = int(math.log2(2 * lanes))
    at = beats // 2
    plain = run_loop(binary, lanes, work, 'loop step reference', beats, ['+tau=0'])
    moved = run_loop(binary, lanes, work, 'loop step', beats, ['+tau=0', f'+step_beat={at}', '+step=0.02'])
    word_moves = np.nonzero(plain[:, 2] != moved[:, 2])[0]
    rate = [np.diff(np.unwrap(d[:, 1] * 2 * np.pi) / (2 * np.pi))[at:] for d in (plain, moved)]
    rate_moves = np.nonzero(np.abs(rate[0] - rate[1]) > 1e-5)[0] + at
    word_delay = word_moves[0] - at if len(word_moves) else None
    rate_delay = rate_moves[0] - at if len(rate_moves) else None
    check(f'strobe step: the word moves {20 + n} beats later', word_delay == 20 + n, f'{word_delay} beats')
    check(f'strobe step: the sampling rate moves {28 + n} beats later', rate_delay == 28 + n, f'{rate_delay} beats')

    # beyond the pull-in range the loop slips, and every slip must drop the flag
    name = f'loop {SLIPPING[lanes]} ppm'
    d = run_loop(binary, lanes, work, name, beats, ['+tau=0.3', f'+ppm={SLIPPING[lanes]}'])
    slips = slips_of(d)
    missed = flag_after_slips(d, lanes)
    check(f'{name}: the loop slips', len(slips) > 0, f'{len(slips)} slips')
    check(f'{name}: the lock flag drops after every slip', not missed,
          f'{len(missed)} of {len(slips)} slips missed, first at beat {missed[0]}' if missed else '')


def run_loops(binary, lanes, work, beats, cases, jobs):
    """closed-loop runs of (name, plusargs) in parallel, logs in the order given"""
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        futures = [pool.submit(run_loop, binary, lanes, work, name, beats, args) for name, args in cases]
        return [f.result() for f in futures]


def test_pull_in(binary, lanes, work, jobs):
    """clock offset sweep of both signs, checked for lock within the pull-in range and the flag at every slip"""
    beats = PULL_IN_BEATS[lanes]
    offsets = [sign * ppm for ppm in PULL_IN_PPM[lanes] for sign in (1, -1)]
    cases = [(f'pull-in {ppm} ppm', ['+tau=0.3', f'+ppm={ppm}']) for ppm in offsets]
    pulled = {}
    for ppm, (name, _), d in zip(offsets, cases, run_loops(binary, lanes, work, beats, cases, jobs)):
        slips = slips_of(d)
        missed = flag_after_slips(d, lanes)
        unlocked = np.nonzero(d[:, 3] == 0)[0]
        locked_from = unlocked[-1] + 1 if len(unlocked) else 0
        pulled[ppm] = locked_from <= beats * 3 // 4
        print(f'INFO {lanes} lanes {ppm:+d} ppm: {len(slips)} slips, last at beat '
              f'{slips[-1] if len(slips) else "-"}, locked from beat '
              f'{locked_from if locked_from < beats else "-"}')
        check(f'{name}: the lock flag drops after every slip', not missed,
              f'{len(missed)} of {len(slips)} slips missed' if missed else f'{len(slips)} slips')
        if abs(ppm) <= PULL_IN_RANGE:
            check(f'{name}: locked from three quarters of the run to its end', pulled[ppm],
                  f'locked from beat {locked_from}')
    for sign, label in ((1, 'positive'), (-1, 'negative')):
        largest = 0
        for ppm in PULL_IN_PPM[lanes]:
            if not pulled[sign * ppm]:
                break
            largest = ppm
        print(f'INFO {lanes} lanes: {label} offsets pulled in up to {largest} ppm within {beats * 3 // 4} beats')


def test_acquire(binary, lanes, work, seed, jobs):
    """TIMING duration over random strobe phases and clock offsets, from the enable to the lock flag.

    Both raised-cosine pulses are checked against the budget of the acquisition
    chapter, over clock offsets drawn within the pull-in range. A lock must hold
    to the end of the run and the loop must not slip after it. The contrast
    floor of the lock rule, a quarter of the error limit below zero, bounds the
    strobe offset of a locked beat, because the contrast term is
    c0 * P * cos(2 pi tau) with c0 from the timing chapter (0.29 for roll-off
    0.5, 0.105 for 0.2).
    """
    rng = np.random.default_rng(seed)
    beats = PULL_IN_BEATS[lanes]
    budget = ACQUIRE_BUDGET[lanes]
    floor = TED_DEFAULT[lanes][2] / 4
    for beta, contrast in ((0.5, 0.29), (0.2, 0.105)):
        bound = math.acos(-floor / (contrast * 32768)) / (2 * math.pi)
        cases = []
        for run in range(ACQUIRE_RUNS):
            tau = rng.uniform(-0.5, 0.5)
            ppm = rng.uniform(-ACQUIRE_PPM, ACQUIRE_PPM)
            cases.append((f'acquire {beta} {run}',
                          [f'+tau={tau:.4f}', f'+ppm={ppm:.3f}', f'+beta={beta}', f'+seed={run + 1}']))
        times, worst_offset, lost, slipped = [], 0.0, 0, 0
        for (name, args), d in zip(cases, run_loops(binary, lanes, work, beats, cases, jobs)):
            locked = d[ENABLE_BEAT:, 3]
            offset = d[ENABLE_BEAT:, 1] % 1 - 0.5
            on = np.nonzero(locked == 1)[0]
            times.append(on[0] if len(on) else beats)
            if len(on):
                lost += int(locked[on[0]:].min() == 0)
                slipped += int(np.any(slips_of(d[ENABLE_BEAT:]) > on[0]))
                worst_offset = max(worst_offset, np.abs(offset[locked == 1]).max())
            else:
                lost += 1
            print(f'INFO {name}: {args[1][1:]} {args[0][1:]}, locked after '
                  f'{on[0] if len(on) else "-"} beats')
        times = np.array(times)
        print(f'INFO {lanes} lanes, roll-off {beta}: TIMING median {np.median(times):.0f}, 90th percentile '
              f'{np.percentile(times, 90):.0f}, longest {times.max()} beats, budget {budget} beats')
        check(f'roll-off {beta}: every run locks and holds the lock', lost == 0, f'{lost} of {ACQUIRE_RUNS} runs')
        check(f'roll-off {beta}: no slip after the first lock', slipped == 0, f'{slipped} of {ACQUIRE_RUNS} runs')
        check(f'roll-off {beta}: strobes within {bound:.3f} symbol while locked', worst_offset < bound,
              f'{worst_offset:.3f} symbol')
        check(f'roll-off {beta}: every run locks within the TIMING budget of {budget} beats',
              times.max() <= budget, f'{times.max()} beats')


def test_offset_jitter(binary, lanes, work, jobs):
    """Strobe jitter of 16-QAM against the carrier offset.

    With s the signal without the offset and the carrier turning by 2 pi f per
    symbol, the Gardner term is cos(pi f) times the term of s, less
    sin(pi f) Im{s*(k - 1/2) (s(k) + s(k - 1))}. Summed over the lanes of a beat,
    the second part is the imaginary part of a Hermitian form in the symbols,
    so only the pairs of symbols across the two ends of the beat are left. The
    offset should then only lower the detector slope by cos(pi f), and in the
    linearized loop of the timing chapter that raises the jitter by less than
    1 / cos(pi f) for every build and for a slope within 30 % of the test
    signal's. Each run must hold the lock over the measured span. At 18 dB the
    jitter at each offset must stay within 1 / cos(pi f) of the jitter without
    offset, plus three standard errors of their ratio, taken from the spread of
    the mean square over blocks of the span. The noiseless runs are reported.
    """
    beats, skip = OFFSET_BEATS[lanes], OFFSET_SKIP[lanes]
    sigma = 40.0 * 10 ** (-OFFSET_SNR / 20)
    noises = (('18 dB', sigma), ('noiseless', 0.0))
    cases, keys = [], []
    for label, noise in noises:
        for offset in OFFSETS:
            for seed in OFFSET_SEEDS:
                keys.append((label, offset))
                cases.append((f'offset {label} {offset} {seed}',
                              ['+tau=0', '+points=16', f'+carrier={offset}', f'+noise={noise}', f'+seed={seed}']))
    blocks = {}
    unlocked = 0
    for key, d in zip(keys, run_loops(binary, lanes, work, beats, cases, jobs)):
        tau = ((d[skip:, 1] - 0.5) + 0.5) % 1 - 0.5
        unlocked += int(d[skip:, 3].min() == 0)
        squares = (tau - tau.mean()) ** 2
        blocks.setdefault(key, []).extend(squares[:len(squares) // OFFSET_BLOCKS * OFFSET_BLOCKS]
                                          .reshape(OFFSET_BLOCKS, -1).mean(1))
    check(f'{lanes} lanes: lock held over the measured span in every offset run', unlocked == 0,
          f'{unlocked} of {len(cases)} runs lost it')
    for label, _ in noises:
        jitter = {offset: math.sqrt(np.mean(blocks[(label, offset)])) for offset in OFFSETS}
        print(f'INFO {lanes} lanes, 16-QAM {label}, jitter in symbols at offsets ' +
              ', '.join(f'{offset:+g}: {jitter[offset]:.5f}' for offset in OFFSETS))
    base = np.array(blocks[('18 dB', 0.0)])
    for offset in OFFSETS[1:]:
        values = np.array(blocks[('18 dB', offset)])
        ratio = math.sqrt(values.mean() / base.mean())
        spread = 0.5 * math.sqrt((values.std(ddof=1) / values.mean()) ** 2 / len(values) +
                                 (base.std(ddof=1) / base.mean()) ** 2 / len(base))
        limit = (1 + 3 * spread) / math.cos(math.pi * offset)
        check(f'{lanes} lanes, 18 dB, offset {offset:+g}: jitter ratio to no offset below {limit:.3f}',
              ratio < limit, f'{ratio:.3f}')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--lanes', type=int, default=4, choices=(4, 16, 64))
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'unit_ingress'))
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--jobs', type=int, default=1, help='closed-loop runs in parallel')
    parser.add_argument('--no-loop', action='store_true')
    parser.add_argument('--pull-in', action='store_true', help='clock offset sweep of the timing loop only')
    parser.add_argument('--acquire', action='store_true', help='timing acquisition times of the timing loop only')
    parser.add_argument('--iq-acquire', action='store_true', help='i/q acquisition step at the reset values only')
    parser.add_argument('--offset-jitter', action='store_true', help='timing jitter against the carrier offset only')
    parser.add_argument('--pll-lag', type=float, default=0.0,
                        help='first-order lag of the sampling PLL model, time constant in clocks')
    parser.add_argument('--build-jobs', type=int, default=4, help='compile jobs of the simulator build')
    args = parser.parse_args()
    global pll_lag, build_jobs
    pll_lag = args.pll_lag
    build_jobs = args.build_jobs
    if pll_lag:
        print(f'INFO sampling PLL lag {pll_lag:g} clocks')
    os.makedirs(args.build, exist_ok=True)
    work = os.path.join(args.build, 'work')
    os.makedirs(work, exist_ok=True)
    if args.acquire:
        test_acquire(build('tb_timing_loop', args.lanes, args.build), args.lanes, work, args.seed, args.jobs)
        passed = sum(results)
        print(f'{passed} passed, {len(results) - passed} failed')
        return 0 if passed == len(results) else 1
    if args.offset_jitter:
        test_offset_jitter(build('tb_timing_loop', args.lanes, args.build), args.lanes, work, args.jobs)
        passed = sum(results)
        print(f'{passed} passed, {len(results) - passed} failed')
        return 0 if passed == len(results) else 1
    if args.pull_in:
        test_pull_in(build('tb_timing_loop', args.lanes, args.build), args.lanes, work, args.jobs)
        passed = sum(results)
        print(f'{passed} passed, {len(results) - passed} failed')
        return 0 if passed == len(results) else 1
    tb = build('tb_ingress', args.lanes, args.build)
    if args.iq_acquire:
        test_iq_acquire(tb, args.lanes, work)
        passed = sum(results)
        print(f'{passed} passed, {len(results) - passed} failed')
        return 0 if passed == len(results) else 1
    test_random(tb, args.lanes, work, args.seed)
    test_directed(tb, args.lanes, work)
    if not args.no_loop:
        test_loop(build('tb_timing_loop', args.lanes, args.build), args.lanes, work)
    passed = sum(results)
    print(f'{passed} passed, {len(results) - passed} failed')
    return 0 if passed == len(results) else 1


if __name__ == '__main__':
    sys.exit(main())
