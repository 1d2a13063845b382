#!/usr/bin/env python3
"""Unit test of the ingress and the timing error detector against ingress_model.py."""
import argparse
import math
import os
import random
import subprocess
import sys

import numpy as np

from ingress_model import Cfg, Ingress, Ted

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, '..', '..', '..'))
RTL = ['rtl/pkg/mkb_pkg.sv', 'rtl/front/mkb_sum_tree.sv', 'rtl/front/mkb_ingress_deskew.sv',
       'rtl/front/mkb_farrow.sv', 'rtl/front/mkb_ingress_dc.sv', 'rtl/front/mkb_ingress_gain.sv',
       'rtl/front/mkb_ingress_loops.sv', 'rtl/front/mkb_ingress_los.sv', 'rtl/front/mkb_ingress.sv',
       'rtl/front/mkb_ted_loop.sv', 'rtl/front/mkb_ted.sv']
LATENCY = 14

# defaults of the specification per build
TED_DEFAULT = {4: (4, 13, 2048, 16384, 1024), 16: (7, 15, 2048, 8192, 512), 64: (11, 19, 2048, 2048, 256)}
DC_DEFAULT = {4: 10, 16: 8, 64: 6}
# closed-loop figures stated in the specification
SETTLE = {4: 1600, 16: 950, 64: 950}
JITTER = {4: 0.04, 16: 0.04, 64: 0.04}
LOOP_BEATS = {4: 6000, 16: 4000, 64: 3000}

results = []


def check(name, ok, detail=''):
    results.append(ok)
    print(('PASS ' if ok else 'FAIL ') + name + ('  ' + detail if detail else ''))


def cfg_list(lanes, delays=(0, 0, 0, 0), fracs=(0, 0, 0, 0), dc=None, iq=4, agc=6, target=32768,
             los=64, ted=None):
    dc = DC_DEFAULT[lanes] if dc is None else dc
    return list(delays) + list(fracs) + [dc, iq, agc, target, los] + list(ted or TED_DEFAULT[lanes])


# the coverage build of make coverage, one file per run
COVERAGE_BUILD = ['--coverage-line', '--coverage-user'] if os.environ.get('COVERAGE') else []


def coverage_file(path):
    return [f'+verilator+coverage+file+{path}'] if COVERAGE_BUILD else []


def build(top, lanes, build_dir):
    obj = os.path.join(build_dir, f'{top}_{lanes}')
    cmd = ['verilator', '--binary', '-j', '4', '--assert', '-Wno-fatal', '-Wno-lint', '-Wno-style',
           '--top-module', top, f'+define+MKB_LANES={lanes}', '+incdir+rtl/common'] + RTL + \
          [os.path.join(HERE, top + '.sv'), '-Mdir', obj, '-o', top] + COVERAGE_BUILD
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
    """stim rows: (srst, valid, enable, dc_freeze, iq_freeze, agc_freeze, rails)"""
    samples = 2 * lanes
    d = os.path.join(work, f'{name}_{lanes}')
    os.makedirs(d, exist_ok=True)
    with open(os.path.join(d, 'cfg.txt'), 'w') as f:
        f.write(' '.join(str(x) for x in cfgvals) + ' 0 0\n')
    with open(os.path.join(d, 'stim.txt'), 'w') as f:
        for s in stim:
            f.write('%d %d %d %d %d %d %s %s %s %s\n' % (*s[:6], *[fmt_rail(r) for r in s[6]]))
    subprocess.run([binary, f'+in={d}/stim.txt', f'+out={d}/dut.txt', f'+cfg={d}/cfg.txt'] + coverage_file(os.path.join(d, 'coverage.dat')),
                   check=True, stdout=subprocess.DEVNULL)
    dut = [line.split() for line in open(os.path.join(d, 'dut.txt'))]
    cfg = Cfg(cfgvals)
    ingress, ted = Ingress(lanes, cfg), Ted(lanes, cfg)
    zero = [[0] * samples for _ in range(4)]
    mismatches, first, outs = 0, None, []
    for t, got in enumerate(dut):
        s = stim[t] if t < len(stim) else (0, 0, 0, 0, 0, 0, zero)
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
        ingress.step(t, s[0], s[1], (s[3], s[4], s[5]), s[6])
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


def stim_of(beats, valid=None, enable=0, freeze=(0, 0, 0), srst_at=()):
    return [(1 if i in srst_at else 0, 1 if valid is None else valid[i], enable, *freeze, b)
            for i, b in enumerate(beats)]


def test_random(binary, lanes, work, seed):
    rnd = random.Random(seed)
    samples = 2 * lanes
    for case in range(3):
        cfgvals = cfg_list(lanes, [rnd.randint(0, 20) for _ in range(4)],
                           [rnd.randint(0, 255) for _ in range(4)], dc=rnd.randint(0, 8),
                           iq=rnd.randint(2, 8), agc=rnd.randint(3, 9), target=rnd.randint(1000, 65535),
                           los=rnd.randint(0, 3000),
                           ted=(rnd.randint(0, 15), rnd.randint(0, 31), rnd.randint(0, 20000),
                                rnd.randint(0, 3000), rnd.randint(0, 40)))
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
            rails = [[max(-128, min(127, int(rnd.gauss(0, amp / 2)) + (8 if k == 1 else 0)))
                      for _ in range(samples)] for k in range(4)]
            if rnd.random() < 0.05:
                rails = [[rnd.choice([-128, 127]) for _ in range(samples)] for _ in range(4)]
            stim.append((srst, valid, enable, *freeze, rails))
        run_case(binary, f'random{case}', lanes, cfgvals, stim, work)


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
        err = power = 0.0
        for t, o in enumerate(outs):
            if o[0] and t - LATENCY >= 40:
                k = np.arange((t - LATENCY) * samples, (t - LATENCY + 1) * samples)
                ideal = sig.at(50.0 + (k - shift) / 2.0)
                ref = np.stack([ideal.real, ideal.imag], 1)
                for p in range(2):
                    err += ((np.array(o[1][p]) - ref) ** 2).sum()
                    power += (ref ** 2).sum()
        return 10 * math.log10(power / err)

    snr = deskew_snr('deskew', cfg_list(lanes, ints, fracs), 16.25 + 1)
    check('skew removed to an SNR above 30 dB', snr > 30, f'{snr:.1f} dB')
    snr = deskew_snr('skew', cfg_list(lanes), 1)
    check('skew left in place gives an SNR below 10 dB', snr < 10, f'{snr:.1f} dB')

    # dc, i/q imbalance and agc
    rng = np.random.default_rng(2)
    nbeats = {4: 4000, 16: 2500, 64: 1500}[lanes]
    beats = rails_from(sig, 50.0, nbeats, lanes, dc=(5, -7, 3, 0),
                       iq=((1.25, math.radians(12)), (0.8, math.radians(-8))), noise=1.0, rng=rng)
    cfgvals = cfg_list(lanes, iq=3 if lanes == 4 else 4)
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
        # the leaky mean over about 2^k * S samples leaves a random offset of
        # about rms / sqrt(2^k * S / 2); allow twice that
        k = np.concatenate([np.arange((t - LATENCY) * samples, (t - LATENCY + 1) * samples) for t, _ in last])
        x = sig.at(50.0 + (k - 1) / 2.0)
        residual = []
        for got, ref in ((i, x.real), (q, x.imag)):
            scale = (got * ref).sum() / (ref * ref).sum()
            residual.append(got.mean() - scale * ref.mean())
        bound = 2 * math.sqrt(power / 2) / math.sqrt((1 << cfgvals[8]) * samples / 2)
        check(f'pol {p} residual dc below {bound:.2f} LSB', max(abs(r) for r in residual) < bound,
              f'{residual[0]:.2f} {residual[1]:.2f}')

    # all-zero input, then the signal again
    signal = rails_from(sig, 50.0, 1000, lanes)
    zero = [[[0] * samples for _ in range(4)] for _ in range(300)]
    outs = run_case(binary, 'zero', lanes, cfg_list(lanes), stim_of(signal[:400] + zero + signal[400:]), work)
    delay = 4 + n
    check('all-zero input gives loss of signal', all(outs[t][2] == 1 for t in range(401 + delay, 700 + delay)))
    check('loss of signal clears when the signal returns',
          all(outs[t][2] == 0 for t in range(701 + delay, len(outs) - 2)))
    tail = [o[1] for o in outs[-200:] if o[0]]
    power = np.mean([s[0] ** 2 + s[1] ** 2 for o in tail for s in o[0]])
    check('output power back at the target', abs(power / 32768 - 1) < 0.1, f'{power:.0f}')

    # Y silent while X carries the signal, which a rotation near 45 degrees
    # can give over a short beat
    silent = [[b[0], b[1], [0] * samples, [0] * samples] for b in signal[:300]]
    outs = run_case(binary, 'silent', lanes, cfg_list(lanes), stim_of(signal[:300] + silent + signal[300:600]),
                    work)
    check('one silent polarization is not loss of signal',
          all(outs[t][2] == 0 for t in range(1 + delay, len(outs) - 2)))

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
    check('loss of signal during the long gap', all(outs[t][2] == 1 for t in range(355 + n, 450 + n)))

    # timing error detector on a signal, open loop
    beats = rails_from(sig, 50.3, 1500, lanes)
    run_case(binary, 'ted', lanes, cfg_list(lanes), stim_of(beats, enable=1), work)


def test_loop(binary, lanes, work):
    beats = LOOP_BEATS[lanes]
    half = beats // 2
    cases = [('loop clean', ['+tau=0.3']), ('loop noise', ['+tau=-0.45', '+noise=6', '+seed=3']),
             ('loop 20 ppm', ['+tau=0.3', '+ppm=20'])]
    for name, args in cases:
        log = os.path.join(work, f'{name.replace(" ", "_")}_{lanes}.txt')
        subprocess.run([binary, f'+beats={beats}', f'+log={log}'] + args + coverage_file(log.replace('.txt', '-coverage.dat')), check=True,
                       stdout=subprocess.DEVNULL)
        d = np.loadtxt(log)
        tau = ((d[:, 1] - 0.5) + 0.5) % 1 - 0.5
        locked = d[:, 3]
        if name == 'loop noise':
            check(f'{name}: jitter below {JITTER[lanes]} symbol', tau[half:].std() < JITTER[lanes],
                  f'{tau[half:].std():.4f}')
            check(f'{name}: locked in the second half', locked[half:].mean() > 0.9, f'{locked[half:].mean():.2f}')
        else:
            worst = np.abs(tau[SETTLE[lanes]:]).max()
            check(f'{name}: strobe within 0.05 symbol after {SETTLE[lanes]} beats', worst < 0.05, f'{worst:.4f}')
            check(f'{name}: locked in the second half', locked[half:].min() == 1)
        if name == 'loop 20 ppm':
            ppm = d[half:, 2].mean() * 2.0 ** -32 * 1e6
            check(f'{name}: word settles at the clock offset', abs(ppm - 20) < 1, f'{ppm:.2f} ppm')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--lanes', type=int, default=4, choices=(4, 16, 64))
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'unit_ingress'))
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--no-loop', action='store_true')
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    work = os.path.join(args.build, 'work')
    os.makedirs(work, exist_ok=True)
    tb = build('tb_ingress', args.lanes, args.build)
    test_random(tb, args.lanes, work, args.seed)
    test_directed(tb, args.lanes, work)
    if not args.no_loop:
        test_loop(build('tb_timing_loop', args.lanes, args.build), args.lanes, work)
    passed = sum(results)
    print(f'{passed} passed, {len(results) - passed} failed')
    return 0 if passed == len(results) else 1


if __name__ == '__main__':
    sys.exit(main())
