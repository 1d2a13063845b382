# Menkib-DSP

Menkib-DSP is a dual-polarization coherent receiver DSP for QPSK and 16-QAM,
written in SystemVerilog. It takes four 8-bit ADC rails at two samples per
symbol and delivers 6-bit LLRs over AXI4-Stream, with an APB4 register file
and one clock for everything. The large build handles 64 symbols per clock
(36.8 GBd at 575 MHz), the small build 16, and the test build 4.

```
 ADC rails ──► ingress ──► MIMO equalizer ──► frequency offset ──► CPR ──► frame ──► slip ──► demapper ──► gearbox ──► skid ──► AXI4-Stream
   (4 x 8 bit)   │              ▲                                   │                                                               (6-bit LLRs)
                 ▼              │                                   │
                TED        adaptation ◄─────────────────────────────┘          acquisition control, monitor, capture
                 │
                 ▼                                APB4 ──► register file ──► settings of every unit, irq
       PLL frequency word
```

## Features

- Four 8-bit ADC rails at two samples per symbol, `LANES` symbols per clock (4, 16 or 64 by build), one clock for datapath and APB.
- Ingress with per-rail integer and 4-tap Farrow deskew up to 16 samples, DC removal, Gram-Schmidt I/Q orthogonalization and power balance, per-polarization AGC and loss of signal.
- Gardner timing error detector summed over all lanes with a PI loop and a 24-bit frequency word to the sampling PLL.
- 2x2 T/2-spaced MIMO equalizer (15 or 9 taps, 10-bit coefficients) with double-buffered banks that swap on 64-symbol blocks.
- Equalizer adaptation by CMA, radius-directed and decision-directed LMS, with the DD error rotated back through the CPR phasor, the recorded quadrant and the NCO phase; power-of-two leakage; a half-band re-seed; a singularity guard that re-seeds the Y row from the X row when both outputs converge to one polarization; a delay line in 1R1W RAM that keeps only the gradient's samples.
- Feed-forward fourth-power frequency-offset estimator over the QPSK-like rings, 20-bit parallel NCO, derotation of every lane.
- Forgetting-factor DA ML carrier recovery: feed-forward tentative reference, alpha-weighted parallel prefix scan, look-ahead block recursion, reciprocal square root normalization, per polarization or joint, double-buffered alpha-power table switched at a superframe start.
- Preamble correlator for frame lock, quadrant and polarization swap; pilot-based slip correction of in-flight symbols.
- Max-log LLRs for Gray QPSK and 16-QAM, 6-bit saturated, sign always equal to the decision.
- Gearbox with pilot removal and compaction, 8-beat skid buffer with a reserved closing entry; every superframe ends with tlast, an aborted one with tlast and the abort flag.
- Acquisition control from loss of signal through CMA, frequency offset, RDE (16-QAM), frame and DD to lock, with per-state timeouts, manual mode and relock without reset; a lock-lost flag on the output beats; monitor with EVM, SNR, noise variance, LLR scale, phase-error variance, residual offset, phase-noise and additive-noise estimates with the L and α they imply, and SNR and phase-variance interrupts; 4,096-symbol capture buffer in SRAM.
- APB4 register file with shadowed settings, W1C status, interrupt and counters; C header in `sw/mkb_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, and the build file lists `mkb_test.f`, `mkb_small.f`, `mkb_large.f` |
| `dv/` | Top-level C++ harness and models, unit testbenches, formal harness, float model |
| `doc/` | Specification in reStructuredText, starting at `doc/interface.rst` and `doc/overview.rst` |
| `syn/` | Timing constraints |
| `sw/` | C register header |
| `tools/` | Everything that names the team's synthesis, layout, simulation and equivalence tools (see `tools/README.rst`) |

## Running

The test command is

```
make ci
```

which runs, in order, `make lint` (Verilator and slang on the three builds),
`make coverage` (every test in `dv/tests.mk` on the test build, counted for
line, branch and cover-point coverage of the RTL), the same property
testbench and top-level harness in the team's second simulator (see
`tools/README.rst`), `make formal` (SymbiYosys proofs), `make mutants` (every
planted fault of `dv/mutants/mutants.csv` against its test) and `make elab`
(synthesis elaboration of the three builds, refusing latches, loops, undriven
and multiply driven nets). `make test` runs the test suite alone.
`.ci/run` installs what it needs and calls `make ci`. `make synth` and the
full-size runs named below run outside CI.

## Measured results

All figures are from the test build (4 lanes) unless a build is named. `make ci` runs every test below; the full-length runs are separate targets.

| What | Result | Measured by |
|---|---|---|
| Target (a), CPR phase-error std against Eq. 3 (16-QAM, σp² = 1e-3, L = 10, 20 dB, 995k symbols per point, CPR alone, not at the top level) | α 0.5: 0.0572 rad (+4.5 %), α 0.7: 0.0550 (+3.4 %), α 0.9: 0.0611 (+1.8 %), α 1: 0.0669 (+1.4 %) against 0.0548, 0.0531, 0.0600, 0.0660 | `make cpr-unit-full` |
| Every V(k) against the finite-window Eq. 2 sum, and bit exact against the model (α 0.25 to 1, L 1 to 32, joint mode at 0, 45, 90, 180°, rewrites under traffic) | 26 of 26 cases pass | `make test-cpr` |
| Target (d), slips corrected within two pilot periods, top level, 1,000 slips of both polarizations per run at the SNR of BER 1e-3 with the impairments of target (b) (seed 1) | QPSK at 9.80 dB: 1,994 of 2,000 slip events (99.7 %), 16-QAM at 16.54 dB: 1,982 of 2,000 (99.1 %), against 99 %. Seed 2 fails both (1,945 and 1,930) after a lock loss that follows slips inside two consecutive preambles | `make test-top-slip-target-qpsk`, `make test-top-slip-target-qam16` |
| Slips corrected within two pilot periods, top level, 16-QAM at 18 dB | 24 of 24 | `make test-top-slips` |
| Slips corrected within two pilot periods, frame and slip units alone, 2e-3 symbol error rate | 467 of 468 (4 lanes) | `make test-frame` |
| Equalizer with its adaptation, and the frequency-offset unit, bit exact against their models at the top level | no differing beat, coefficient load or step in any top-level test (seed 1) | every `make test-top-*` |
| End-to-end QPSK BER at 11 dB with every channel impairment (seed 1) | 5.5e-4 against a limit of 1.42e-3 (erfc curve 1.9e-4) | `make test-top-qpsk` |
| Acquisition and QPSK BER with ``ADAPT_BYPASS`` set, 11 dB symbol SNR, raised-cosine pulses, no polarization rotation (seed 1) | locked after 31,256 symbols, BER 4.6e-4 against a limit of 1.42e-3 | `make test-top-bypass` |
| End-to-end 16-QAM BER at 18 dB (seed 1) | 3.0e-3 against a limit of 1.05e-3, failing (see Known issues) | `make test-top-qam16` |
| Gearbox and skid: order, no loss or duplication, tlast, progress | proved by k-induction at 4 lanes | `make formal` |
| Float model against Eq. 3 at the target (a) points | within 2.5 % to 6.8 % | `make test-float` |
| Synthesis, timing and area per unit | see `doc/implementation.rst` | `make synth` |
| Monitor σp², σn² and drift against the channel, monitor alone (K = 15, two windows, both polarizations) | QPSK 20 dB, σp² 1e-3: 0.98e-3 (±0.21e-3), σn² 0.0099 (±0.0003), 98.5 against 104.9 steps (±60); 16-QAM 15 dB, σp² 1e-4: 1.06e-4 (±0.24e-4), σn² 0.0310 (±0.0010), −204 against −210 steps (±20) | `make test-monitor` |
| Monitor at the top level, σp² of 1e-3 and 1e-4 by 15 and 20 dB, QPSK and 16-QAM (seed 1) | σp² within tolerance at 6 of 8 points (1.14 to 1.25 times the channel value), 16-QAM at 15 dB 2.5e-3 and 1.9e-3 against 1e-3 and 1e-4, failing; σn² 1.06 to 2.2 times the channel value at all 8, failing (see Known issues); implied L and α within one table step of the closed forms in all 32 readings | `make test-top-monitor-qpsk`, `make test-top-monitor-qam16` |
| Residual offset at the top level, frequency-offset unit held at zero, ±3e-4 of the symbol rate | 3.04e-4 and −2.97e-4 (±2.6e-5) | `make test-top-monitor-offset` |
| Capture under traffic and output stalls, re-armed, and after a software reset in mid-fill (design review finding 8) | 3 of 3 captures equal to the carrier recovery tap in all 4,096 symbols, PSLVERR on each read during a fill | `make test-top-capture` |
| Monitor tables and estimators in floating point | table within 0.5 grid steps of the Eq. 3 minimum, L limits exact; estimators within tolerance at 21 of 24 checks, σp² and drift of 16-QAM at 15 dB failing (carrier recovery slips) | `make test-float-monitor` |

Targets (b) and (c) have not been measured (see Known issues).

## Known issues

Tests that fail today stay in `make test` and are listed here; the test runner reports them as known failures.

- ``test-top-qam16``: 16-QAM BER 3.0e-3 against a limit of 1.05e-3 at 18 dB (seed 1). The CPR, frame, slip, demapper and output stage match their models bit for bit on the run, and the loss arises at the equalizer output. On one seed, slowing the I/Q and AGC loops and enabling decision-directed adaptation (`ACQ_DD_BLOCKS`) brought it to the limit, so the defaults were not changed on that evidence alone.
- ``test-top-backpressure``, ``test-top-overflow``, ``test-top-hw-reset``, ``test-top-sw-reset``, ``test-top-gap``, ``test-top-zero``: the same 16-QAM BER shortfall (3.0e-3 to 7.5e-3). Their flow-control, reset, register and gap checks pass.
- The singularity guard of the equalizer adaptation is not built (design review finding 2).
- ``test-top-frontend-qam16``: the front-end cases (skew 0 and 16.25 samples, strong I/Q imbalance, offsets 0, ±1/10 and just inside ±1/8) all lock in 16-QAM but miss the BER limit (2.2e-3 to 4.7e-3 against 1.05e-3), the same 16-QAM shortfall. The same cases pass in QPSK.
- ``test-top-relock``: the lock-lost flag is never set on the superframe during which lock was lost. Relock without reset works after a polarization jump, an SNR drop, false preambles and all-zero input.
- ``test-top-dd-quadrants``: DD acquisition after each of the four preamble quadrants passes its BER checks, but after a slip behind quadrant 3 the adaptation error power reads 148 against a limit of 145.
- Target (d) is met on seed 1 but missed on seed 2 (QPSK 1,945 and 16-QAM 1,930 of 2,000 slip events corrected, against 99 %): slips at positions 35 and 28 of two consecutive preambles left both checks below the reset check threshold of 40, and the reset ``miss_limit`` of 2 dropped the lock, so the output of the next 22 slips was lost until relock. With the check threshold at 33 (``FRAME_THRESHOLD`` 0x00022130) there was no preamble miss or lock loss on either seed, and QPSK gave 1,987 and 16-QAM 1,979 of 2,000 on seed 2 (1,992 and 1,982 on seed 1), measured before the block tick of acquisition was moved to the equalizer output. The reset value has not been changed.
- ``test-top-target-cpr``: target (a) at the top level (equalizer held at its centre spike, 16-QAM, σp² = 1e-3, L = 10, 20 dB, 10^6 symbols per point) misses with the default ingress loops, at 28 % to 63 % above Eq. 3. With the I/Q and AGC step shifts at 10 (``INGRESS_LOOP`` 0x000A0A0A) every point is within 5.5 %. The noise at the carrier recovery's input is 1.6 to 1.8 times the channel's and grows with the symbol amplitude, which points at jitter of the ingress loops.
- ``test-top-target-ber``: target (b) misses with the default settings. BER 1e-3 falls at 19.10 dB for the block and 18.25 dB for the float model, a penalty of 0.85 dB against 0.3 dB. With the slower ingress loops above the penalty is −0.19 dB.
- ``test-top-joint-r2``: joint mode from reset in 16-QAM with Y at 45 degrees (design review case R2). V_J differs from the model from tag 42724 (seed 1) and the BER is 2.11e-3 against 1.05e-3. Outside joint mode V_J also differs from the model from tag 360 in every top-level test, which drives no phasor there.
- ``test-top-singular``: a channel with a 0.6 rad rotation and 6 dB loss on Y drives both outputs to one polarization (correlation 0.996), and the guard does not act because it is not built.
- ``test-top-lock-rotation``: QPSK at 16 dB with a 45 degree polarization rotation and phase 90 degrees does not lock within 2^17 symbols (seed 1, two timeouts), and phase 0 locks only on the third attempt, after 126,936 symbols. At exactly 45 degrees CMA from the centre spike can take both outputs to one polarization (output correlation 0.994 to 0.998 in FRAME, against 0.03 on an attempt that locks). The frame unit then finds no lock and the FRAME timeout reseeds. The singularity guard that would re-seed the Y row is not built. At 11 dB the same rotations lock on the second attempt, after 81,176 and 77,016 symbols.
- ``test-top-monitor-qpsk``, ``test-top-monitor-qam16``: the additive-noise estimate is 1.06 to 2.2 times the channel's σn² at every point, and the monitor's EVM path reads the same error power, so the chain adds noise ahead of the carrier recovery output. At the six other points the phase-noise estimate passes but reads 1.14 to 1.25 times the channel's σp², which points to phase jitter added in the chain as well.
- ``test-top-monitor-qam16``, ``test-float-monitor``: at 15 dB in 16-QAM the carrier recovery slips by quarter turns, which adds to the lag-257 phase increments, so σp² reads 2.5e-3 and 1.9e-3 against 1e-3 and 1e-4 at the top level and 1.5 to 6 times the channel value in the float model.
- Targets (b) (SNR penalty against the float model) and (c) (lock within 2^17 symbols) have no test yet. Target (a) is measured on the CPR alone, not at the top level with the equalizer bypassed.
- The top-level chain is bit exact from the equalizer input to the LLRs, not from the ADC. The ingress and the timing loop have a cycle model only in Python, in the ingress testbench, and are checked at the top level through lock and BER alone.
- `make test-top-builds` runs the top-level QPSK and slip tests, with their bit-exact taps, on the small and large builds (design review finding 9). It has not been run yet.
- Coverage is not measured. The mutant shares of the monitor (m26 is now killed by a test of the accumulator alone, because the monitor's own windows never carry into the high half of the reference sum), the equalizer adaptation (m11 and m13 survive, equivalent by inspection, proof not finished; its share takes about 20 minutes) and the units tested only at the top level are not in CI.
- Timing at 575 MHz by the synthesis layout estimate: the CPR misses by 32 ps at the small build, the frequency-offset unit by 140 ps at the large build, the timing detector by 17 ps at the large build, and the whole test build by 98 ps in the adaptation update. The large CPR and the large top were not synthesized. Layout, equivalence checking and gate-level simulation have not been run.
- Multipliers per build are above the plan's estimate in the CPR (about 39 per lane and polarization against 30) and in the frequency-offset unit and NCO (1,792 against 1,300 in the large build).
- Flops outside the macro rule: the skid buffer and packing register (about 31 Kbit at 64 lanes, a stated exception) and the frame unit's pass-through delay (about 35 Kbit at 64 lanes, not yet a stated exception).
- The adaptation delay line holds 128 beats for DD, so the large build needs 160 register-file macros, and it caps the CPR latency at 105 clocks.
- The timing loop pulls in 300 ppm on the test build, 150 ppm on the small build and 30 ppm on the large build (`make ted-pull-in`, raised-cosine pulse with roll-off 0.2). Beyond that it slips, and its lock flag drops after every slip.
- ``test-ingress``: the loop-noise jitter of the test build (0.0163 symbol) is within 0.0001 of its derived limit and nearly twice the expected 0.0092. On the small build (`run_ingress.py --lanes 16`) it is 0.0305 against a limit of 0.0085 and fails. The I/Q loop at `iq_step_shift` 4 causes the excess: with 9 the same cases measure 0.0082 and 0.0060. The large build measured 0.018 before, against a limit of 0.0040, and was not rerun.
