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
- Ingress with per-rail integer and 4-tap Farrow deskew up to 16 samples, DC removal, Gram-Schmidt I/Q orthogonalization and power balance, per-polarization AGC, and loss of signal decided on windows of 256 symbols with set and clear counts.
- Gardner timing error detector summed over all lanes with a PI loop, wider gains and an integrator step per slip while acquiring, and a 24-bit frequency word to the sampling PLL.
- 2x2 T/2-spaced MIMO equalizer (15 or 9 taps, 10-bit coefficients) with double-buffered banks that swap on 64-symbol blocks.
- Equalizer adaptation by CMA, radius-directed and decision-directed LMS, with the DD error rotated back through the CPR phasor, the recorded quadrant and the NCO phase; power-of-two leakage; a half-band re-seed; a singularity guard that re-seeds the Y row from the X row when both outputs converge to one polarization; a delay line in 1R1W RAM that keeps only the gradient's samples.
- Feed-forward fourth-power frequency-offset estimator over the QPSK-like rings, 20-bit parallel NCO, derotation of every lane.
- Forgetting-factor DA ML carrier recovery: feed-forward tentative reference, alpha-weighted parallel prefix scan, look-ahead block recursion, reciprocal square root normalization, per polarization or joint, double-buffered alpha-power table switched at a superframe start.
- Preamble correlator for frame lock, quadrant and polarization swap; pilot-based slip correction of in-flight symbols.
- Max-log LLRs for Gray QPSK and 16-QAM, 6-bit saturated, sign always equal to the decision.
- Gearbox with pilot removal and compaction, 8-beat skid buffer with a reserved closing entry; every superframe ends with tlast, an aborted one with tlast and the abort flag.
- Acquisition control from loss of signal through CMA, frequency offset, RDE (16-QAM), frame and DD to lock, with per-state timeouts, manual mode and relock without reset; a lock-lost flag on the output beats; monitor with EVM, SNR, noise variance, LLR scale, phase-error variance, residual offset, phase-noise and additive-noise estimates with the L and α they imply, and SNR and phase-variance interrupts; 4,096-symbol capture buffer in SRAM.
- APB4 register file with shadowed settings, range checks that answer PSLVERR, W1C status, interrupt and counters; C header in `sw/mkb_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, and the build file lists `mkb_test.f`, `mkb_small.f`, `mkb_large.f` |
| `dv/` | Top-level C++ harness and models, unit testbenches, formal harness, float model |
| `doc/` | Specification in reStructuredText, starting at `doc/interface.rst` and `doc/overview.rst` |
| `syn/` | Timing constraints and the layout configuration |
| `sw/` | C register header |
| `tools/` | Everything that names the team's synthesis, layout, simulation and equivalence tools (see `tools/README.rst`) |

## Running

The test command is

```
make ci
```

which runs, in order, `make lint` (Verilator and slang on the three builds),
`make coverage` (every test in `dv/tests.mk` on the test build, counted for
line, branch and cover-point coverage of the RTL), the gearbox and control
property testbenches and the top-level harness in the team's second simulator
(see `tools/README.rst`), `make formal` (SymbiYosys proofs of the gearbox, skid
buffer, output stage, equalizer banks, shadowed settings, capture read-back
and acquisition timeouts), `make mutants` (every
planted fault of `dv/mutants/mutants.csv` against its test) and `make elab`
(synthesis elaboration of the three builds, refusing latches, loops, undriven
and multiply driven nets). `make test` runs the test suite alone.
`.ci/run` installs what it needs, with its Python packages in a virtual
environment of its own, and calls `make ci`. On a clean clone it took 2,083 s
(35 minutes) on an 8-core machine with no other load;
the coverage model of the top level builds in about two minutes. `make synth`, `make pnr`,
`make foe-settling`, `make ted-pull-in`, `make ted-acquire`, the gate-level runs
(`make gate-top-qpsk-cross`, `make gate-reset-x`) and the top-level cases
and targets on the small and large builds, seeds 1 to 4, side by side from one
model per build (`make test-top-builds`, `make test-top-target-ber-large`) run
outside CI.

## Measured results

All figures are from the test build (4 lanes) and seed 1 unless a build or seed is named. `make ci` runs every test below at full length.

| What | Result | Measured by |
|---|---|---|
| Target (a) at the top level, equalizer bypassed: std of the phase error of every V(k) against the channel's phase (16-QAM, σp² = 1e-3, L = 10, 20 dB, 10^6 symbols per point and polarization) | α 0.5: 0.0576 rad (+5.1 %), α 0.7: 0.0553 (+4.0 %), α 0.9: 0.0617 (+2.8 %), α 1: 0.0673 (+2.0 %) on the worse polarization, against Eq. 3 (Eq. 1 at α = 1) of 0.0548, 0.0531, 0.0600, 0.0660 and a limit of 10 %. Seed 2 reads +1.8 % to +5.0 %. Large build, seed 1: +1.8 % to +3.8 % on both polarizations | `make test-top-target-cpr`; large build in `make test-top-builds` |
| Target (a) on the carrier recovery alone (995k symbols per point) | +1.4 % to +4.5 % against Eq. 3 | `make cpr-unit-full` |
| Target (b), DP-16QAM, linewidth-symbol product 6.35e-5, offset-symbol product 5e-3, 16 to 21 dB, 1.08e6 block bits and 1.07e6 float-model bits per point, against the causal float chain model on the block's ADC samples | BER 1e-3 at 17.80 dB for the block and 17.93 dB for the float chain model, penalty −0.13 dB against a limit of 0.3 dB. Seeds 2 to 4: −0.08, 0.00 and −0.08 dB. Small build, seed 1: 17.68 and 17.69 dB, −0.01 dB | `make test-top-target-ber` (`SEED=2` to `4`; small build with `TOP_FILELIST=rtl/mkb_small.f TOP_BUILD=build/top-small`) |
| Target (c), lock within 2^17 symbols from a random polarization rotation, rail skew up to 16 samples with a fraction and offset up to ±1/10 of the symbol rate, 20 seeds per modulation | 40 of 40 in time. From the first ADC beat: QPSK median 39,792 and worst 47,984 symbols, 16-QAM median 43,472 and worst 52,144 (from the first preamble 37,900 and 46,241, and 42,055 and 50,401). Small build 40 of 40 (QPSK median 49,024 and worst 57,792, 16-QAM 53,184 and 58,176); large build 38 of 40, two 16-QAM runs without lock in time (see Known issues) | `make test-top-lock-time`, `make test-top-builds` |
| Target (d), slips corrected within two pilot periods, 1,000 slips of both polarizations per run at the SNR of BER 1e-3 with the impairments of target (b) | seed 1: QPSK at 9.80 dB 1,989 of 2,000 slip events (99.5 %), 16-QAM at 16.54 dB 1,997 of 2,000 (99.9 %). Seed 2: 1,994 and 1,994 of 2,000. Limit 99 %. Small build: 1,988 and 1,994 of 2,000; large build: 1,986 and 1,990 of 2,000 | `make test-top-slip-target-qpsk`, `make test-top-slip-target-qam16` |
| End-to-end BER with every channel impairment | QPSK at 11 dB 4.7e-4 against a limit of 1.42e-3, 16-QAM at 18 dB 6.0e-4 against 1.05e-3. On seeds 2 to 4 the QPSK, 16-QAM, backpressure, hardware and software reset, gap, all-zero, relock and both front-end tests pass; the overflow test fails on seed 3 and the slips test on seed 2 (see Known issues) | `make test-top-qpsk`, `make test-top-qam16` (`SEED=2` to `4`) |
| Ingress (deskew, DC removal, Gram-Schmidt, AGC, loss of signal), timing error detector and loop (frequency word and lock flag in every clock), equalizer with its adaptation and singularity guard, frequency-offset unit, CPR (every V(k), V_J, decisions), frame, slip, demapper, gearbox: bit exact against their models at the top level | no differing beat, word, lock flag, status word, coefficient load or step in any top-level test; the timing loop over 5.0 million clocks with 336 slip steps, 26 hang-up pulses and 4,612 lock windows | every `make test-top-*` |
| Timing loop leaving the eye edge with a hang-up pulse, QPSK at 11 dB, no clock offset, strobes on the edge at the enable | one pulse and clean traffic on seeds 1 to 4, word and lock flag bit exact | `make test-top-ted-edge` |
| Timing loop model alone, closed through the PLL model, ±50 ppm from 0.3 symbol and 0 ppm from the eye edge, every build | lock held, strobes within 0.05 symbol, word within 2 ppm, one hang-up pulse in every edge run | `make test-model` |
| Every V(k) against the finite-window Eq. 2 sum, and bit exact against the model (α 0.25 to 1, L 1 to 32, joint mode at 0, 45, 90, 180°, rewrites under traffic) | 29 of 29 cases pass | `make test-cpr`; at the top level `make test-top-cpr-rewrite` |
| Joint mode from reset in 16-QAM with Y at 45° (design review case R2) | BER 4.7e-4 against 1.05e-3, every V(k) and V_J bit exact | `make test-top-joint-r2` |
| DD acquisition after each of the four preamble quadrants, and a slip during DD (design review finding 1) | no bit error in any case, adaptation error power 120 to 130 against a limit of 145 | `make test-top-dd-quadrants` |
| Both outputs driven onto one polarization (design review finding 2) | guard off: outputs correlate at 1.000; guard on: 0.025, lock after 75,508 symbols | `make test-top-singular` |
| Relock without reset after a polarization jump, an SNR drop, false preambles and all-zero input, with the lock-lost flag and an APB access in the first cycle after each recovery | all four relock, one superframe flagged lock lost in each | `make test-top-relock` |
| 45° polarization rotation at 11 and 16 dB | every case locks, at most 64,432 symbols | `make test-top-lock-rotation` |
| Acquisition with `ADAPT_BYPASS` set | locked after 35,312 symbols, QPSK BER 4.8e-4 | `make test-top-bypass` |
| Slips at the top level, 16-QAM at 18 dB, on each polarization, in joint mode, pilots in the first and last lane, a slip before a pilot, polarization swap | 24 of 24 slips; every back-end case passes | `make test-top-slips`, `make test-top-backend` |
| Slips corrected within two pilot periods, frame and slip units alone, 2e-3 symbol error rate | 467 of 468 | `make test-frame` |
| Carrier recovery slips, 16-QAM front-end case without skew or offset at 18 dB, block against the float model on the same input symbols | seeds 1 and 2, 1,400 locked superframes: block 45, float model 43, tail probability 0.458 against a limit of 0.01. Seeds 1 to 4, 2,000 superframes, on the RTL before the AGC acquisition step: block 52 (0.026 per superframe, 95 % interval 0.019 to 0.034), float model 49 (0.025, 0.018 to 0.032) | `make test-top-slip-rate`; `SLIP_RATE_SEEDS="1 2 3 4" SLIP_RATE_FRAMES=500` for the second |
| Monitor σn² against the additive noise at the carrier recovery input, 15 and 20 dB, σp² 1e-3 and 1e-4 | 16-QAM within 2.7 % at 20 dB on seeds 1 to 3 (0.01055 against 0.01050 at 1e-3 on seed 1) and 0.5 % to 2.3 % low at 15 dB. QPSK within 0.4 % at every point on seeds 1 and 3, and seed 2 fails at 20 dB and 1e-4 (see Known issues). The tolerance is about 3 %. Decision errors alone make 16-QAM read 2.5 % low at 15 dB (monitor chapter, Accuracy) | `make test-top-monitor-qpsk`, `make test-top-monitor-qam16` |
| Frequency-offset model on the channel's symbols, settling to 1e-3 of the symbol rate and deviation of the step, 16-QAM at 20 dB and QPSK at 12 dB, offsets 0, 0.1 and ±0.124, seeds 1 to 3 (12 runs per point) | settling median (worst) in beats, test 309 (768) and 240.5 (499), small 129.5 (712) and 142 (339), large 58.5 (73) and 74 (121), against FOE budgets of 4,096, 1,024 and 256 beats. Deviation 1.2e-4 and 1.3e-4 (test), 1.5e-4 and 2.3e-4 (small), 1.6e-4 and 1.7e-4 (large) against 1.5e-4 (test) and 2.1e-4 within 32 %. 16 of 16 checks pass | `make foe-settling` (outside CI) |
| Timing acquisition, enable to lock, 24 runs per pulse with a random strobe phase and a clock offset within ±50 ppm, no noise | beats longest (median): raised cosine with roll-off 0.5, test 2,050 (1,604), small 1,026 (805), large 605 (538); roll-off 0.2, test 2,052 (1,876), small 1,069 (915), large 989 (680), against TIMING budgets of 2,624, 1,462 and 1,206 beats. Lock held from the first lock to the end in every run and the loop did not slip after it; every check passes | `make ted-acquire` (outside CI) |
| Timing pull-in, both signs, initial strobe offset 0.3 symbol, no noise | pulled in: test ±400 ppm, small ±200 ppm, large ±80 ppm, against ±50 ppm; every check passes | `make ted-pull-in` (outside CI) |
| Residual offset at the top level, frequency-offset unit held at zero, ±3e-4 of the symbol rate | 3.02e-4 and −2.95e-4 (±2.6e-5) | `make test-top-monitor-offset` |
| Monitor σp² and residual offset at the top level, 15 and 20 dB, σp² 1e-3 and 1e-4, increments around reported slips left out, pilots left out of phase_var | QPSK 1.11e-4 to 1.13e-3, 16-QAM 1.12e-4 to 1.14e-3 (1.25e-4 ± 3.4e-5 at 15 dB and 1e-4), offset within 1.5e-5 of 0 | `make test-top-monitor-qpsk`, `make test-top-monitor-qam16` |
| Monitor estimators in the float model, with its carrier recovery's slips, 2^17 symbols | 28 of 28; 16-QAM at 15 dB σp² 9.8e-4 and 1.16e-4 against 1e-3 and 1e-4 | `make test-float-monitor` |
| Loss of signal on windows of 256 symbols (4 low windows to set, 2 good to clear): noise alone at the threshold, 3 dB above it for 131,072 symbols, 3 dB below it, then the signal again | no low window and no LOS 3 dB above. LOS set 290 and 286 clocks after the drop (seeds 1 and 2, stated limit 327) and cleared 116 clocks after the return (limit 136). Relock after 47,964 and 43,868 symbols, BER 4.1e-4 and 3.8e-4 | `make test-top-los` |
| Setting ranges of the register map: every range written at both edges and just beyond, a refused write answers PSLVERR and keeps the old value | 703 of 703 checks | `make test-regs` |
| Ingress testbench at the reset values, 4 and 16 lanes | jitter 0.0078 and 0.0058 symbol against 0.0164 and 0.0085, settling 0.0153 and 0.0079 against 0.05, 40 of 40 checks each | `make test-ingress`, `make test-ingress-16` |
| Capture under traffic and output stalls, re-armed, and after a software reset in mid-fill (design review finding 8) | 3 of 3 captures equal to the carrier recovery tap in all 4,096 symbols, PSLVERR on each read during a fill | `make test-top-capture` |
| Simultaneous requests at the register file and capture buffer: shadowed write in the clock of a boundary or block tick, W1C and counter clear against an event (irq_o), capture reads set up in the trigger clock and at both ends of a fill, two triggers in one clock, a trigger in the first SRST clock, ARM with TRIGGER, an access held by reset | 804 checks pass | `make test-regs` |
| Capture reads at the fill edges under traffic and output stalls: the trigger clock returns the old word, the first fill clock and the clock of the last write get PSLVERR, the clock after returns the new word | seeds 1 and 2 pass, 3 × 4,096 symbols equal to the carrier recovery tap | `make test-top-capture` |
| Software reset on a stalled stream: the waiting beat and 4 buffered beats leave unchanged, one closing beat, then only symbols accepted after the reset; reads right after both SRST writes without wait states | seeds 1 to 4 pass | `make test-top-sw-reset` |
| α or L reaching the carrier recovery in the clock of a pending table switch | switch withheld, later switch bit exact against the model: 3 unit cases, and the top level on seeds 1 to 3 | `make test-cpr`, `make test-top-cpr-rewrite` |
| Gearbox and skid: order, no loss or duplication, tlast, progress | proved by k-induction at 4 lanes | `make formal` |
| Equalizer banks: every beat of a block filtered with one bank, the active bank changed only at a block start with a load pending, to the last bank loaded | proved by k-induction (k = 4) at the test, small and large build sizes, filters cut; every cover reached | `make formal-eq_bank` |
| Shadowed settings applied only in the clock after an application event (superframe boundary while frame locked, block tick while unlocked, SRST, LOS or TIMING), all together | proved by k-induction (k = 3) at the three build sizes | `make formal-shadow` |
| Capture read-back: a `CAPTURE_DATA` read during a fill answers PSLVERR and 0; a read without error returns the word last written before its setup phase | proved by k-induction (k = 3) with the register file at the three build sizes | `make formal-capture` |
| Acquisition progress: a state with a nonzero timeout L is left within L + 1 clocks outside manual mode, LOS when `los` falls | proved by k-induction (k = 3) for any inputs and settings | `make formal-acq` |
| The four proofs' properties as concurrent assertions on random traffic, 200,000 clocks | pass on seeds 1 to 5 in the second simulator and on seed 1 in Verilator (seed 1: 4,330 bank swaps, 29 fills, 80 reads after a finished fill, 159 timeouts) | `make test-control-props`, `make test-control-props-4state` |
| Coverage of the RTL lines, branches and cover points by the test suite, one exclusion with its reason in `dv/coverage.exclude` | lines 97.7 %, branches 94.7 %, cover points 18 of 20 (see Known issues), against 90 % | `make coverage` |
| Planted faults (deliberate test bugs, `dv/mutants/mutants.csv`) | 30 of 30: 26 killed, m05, m11, m12 and m13 proved equivalent, none waived | `make mutants` |
| Synthesis elaboration of the test, small and large builds | no errors and no warnings | `make elab` |
| Synthesis, timing and area per unit and for the whole block | see `doc/implementation.rst` | `make synth` |
| Whole block at 575 MHz, slow corner, by the synthesis layout estimate | test build +6 ps (1,508,275 cells, 234,810 µm²); small build −57 ps (3,653,869 cells, 564,956 µm²) | `make synth SYNTH_BUILD=test`, `make synth SYNTH_BUILD=small` |
| Large top with the ingress, equalizer, adaptation, carrier recovery, frequency-offset, demapper and frame units as black boxes | −47 ps by the layout estimate, on the soft reset into the demapper box; every other path meets the clock; 553,223 cells outside the boxes, 1,882,550 µm² with them (box areas from earlier unit runs) | `make synth-boxed SYNTH_BUILD=large BOXED_TOP=mkb_top BOXES="mkb_ingress mkb_mimo_eq mkb_eq_adapt mkb_cpr mkb_foe mkb_demap mkb_frame"` with `BOX_AREAS` |
| Real multipliers at the large build | equalizer 15,360, adaptation 4,549, carrier recovery 4,277 (about 33 per lane and polarization, was 39), ingress 3,332, frequency offset 1,156, 30,006 in all | `make multipliers SYNTH_BUILD=large` |
| Gate level: QPSK on the synthesized test-build netlist, stream port against the model's stream recorded by a passing RTL run | 18,752 of 18,752 clocks and 3,968 beats equal, BER 4.88e-4 | `make gate-top-qpsk-cross` (outside CI) |
| Gate level: control outputs of the test-build netlist started from unknown values, in the last clock of reset and 218 clocks after it | tvalid, tlast, pready, pslverr, irq_o and the PLL word known, ID read as in the register map (an earlier netlist had tlast unknown, read from an unreset skid-buffer entry) | `make gate-reset-x` (outside CI) |
| Layout of each unit at the test build to the routed design, timed at the slow and fast corners, and the routed netlist proved equal to the RTL | 35 units and parts, the delay line (depth 128, 10 macros), the tentative pass and phasor whole, and the gradient and update at a reduced size of 3 taps, routed with no DRC violation. The nine units and 20 parts laid out again on the current RTL all pass, worst setup slack +47.9 ps (WC) and hold slack +14.9 ps (BC), every routed netlist equivalent; six parts were not laid out again (see Known issues). Glue of 5 of the 6 split units passes, and that of the carrier recovery is routed and timed but its equivalence check ends without an answer; per unit in `doc/implementation.rst` | `make pnr` |

## Known issues

Tests that fail today stay in `make test` and are listed here; the test runner reports them as known failures.

- ``test-ingress-iq-acquire``: the I/Q imbalance of the ingress testbench (gain 1.25 and 12°, 0.8 and −8°) at the reset values leaves a Q/I power ratio of 1.37 and 0.70 after 900 beats against a limit of 5 %, while the correlation passes (0.008 and 0.016 against 0.03). Only the correlation loop takes the acquisition step (shift 4 for 512 updates). With the balance loop acquiring as well, the timing loop's jitter at 16 lanes rose to 0.0204 symbol against its limit of 0.0085 in every variant tried, so the balance loop removes an amplitude imbalance at its tracking time constant of about 2,560 beats, which is after lock at the large build (ingress chapter, Gram-Schmidt and AGC).

- `test-top-frontend-qam16` passes on seeds 1 to 4 on the test build (BER 4.5e-4 to 9.2e-4), but the carrier recovery slips about once per 31 locked superframes at 18 dB (45 in 1,400 over seeds 1 and 2, float model 43 on the same input symbols, `make test-top-slip-rate`), so a case fails whenever a slip falls in its three superframes: a corrected slip costs about 84 bits. The rate belongs to the algorithm at 18 dB and not to the fixed-point design. The requirements give no slip-rate target, and the reference papers give no expression for one.
- Target (b) passes against the causal float chain model, but the model is slightly worse than the block (penalty −0.13, −0.08, 0.00 and −0.08 dB on seeds 1 to 4). Above 18 dB a single carrier-recovery slip of the model that the block did not make doubles the model's count (1.7e-4 against 6e-5 at 20 dB on seeds 1 and 2), and over those two seeds the two slip about equally often (51 and 47). The model takes its ADC instants from the block's own timing loop, which its interpolator only follows (0.03 dB on seed 1). It runs the ingress loops ahead of its interpolator, follows a fixed acquisition schedule in place of lock detection and frame search, and has no deskew, singularity guard or weak-beat rule (design overview, Float chain model). At 64 lanes it has been run only on a synthetic signal (`make test-float`), not against the large build.
- Timing at 575 MHz by the synthesis layout estimate (`doc/implementation.rst`). The whole test build meets the clock by 6 ps (`make synth SYNTH_BUILD=test`), but the module estimate of `mkb_cpr_fourth` shows one path 1.6 ps late. The whole small build misses by 57 ps (`make synth SYNTH_BUILD=small`) on three CORDIC stages of one sub-block of the tentative pass, which synthesis built flat with 28-bit ripple-carry adds while the other instances, built once as a module, meet by 3.5 ps; a run before the Farrow copies missed by 25 ps on the Farrow m6 product, with no CORDIC stage late. The large top with its largest units as black boxes misses by 47 ps from the SRST bit to the `srst_i` input of the demapper box, where two buffers drive 167 and 120 pins (one copy of the bit per unit would mend it); the top has not been synthesized whole. The carrier recovery alone misses by 20 ps at the small build, and at the large build its tentative pass misses by 95 ps and its phasor by 23 ps in part runs; its terms, scan and relative parts have not been synthesized again since their changes. The timing error detector alone at the large build meets by 11 ps.
- `make pnr` lays out the units of up to 40,000 cells at the test build whole and the larger ones by part. The adaptation's gradient and update run at a reduced size set for the layout alone (3 taps against 15, with 2 and 4 gradient lanes against 4, still about 42,000 cells), and the carrier recovery's tentative pass and phasor run whole (53,740 and 87,487 cells). The glue of each split unit runs with its parts cut out as black boxes, so paths across a part's ports are timed against the port delays of the constraints and not in place. The glue of the carrier recovery is routed with no DRC violation and meets timing, but its equivalence check ends without an answer (exit 2), which counts as a failure. `mkb_eq_guard`, `mkb_cpr_alpha_table`, `mkb_cpr_normalize`, `mkb_cpr_hold`, `mkb_cpr_unwrap` and `mkb_cpr_fourth` were not laid out again on the current RTL, and the layout check refuses their earlier folders, which lack the size record, so the whole `make pnr` fails until they are run; it has not been run as a whole.
- The gate-level QPSK run (`make gate-top-qpsk-cross`) was made on the netlist before the last RTL changes, and the Verilator build of the gate-level harness (`make gate-top-qpsk`) was not tried, for lack of memory.
- `make test-top-builds` (outside CI) was run case by case from one model per build, the small build on the RTL before the timing loop's hang-up pulse and the large build on the RTL before the AGC acquisition step and the pilot count of the lock-loss window. The harness fixes found on the way (the singularity test awaits lock before its capture, and the watchdogs and settings allowances count the clocks that do not shrink with the superframe) were applied to the runs that needed them, and target (a) and target (d) pass at the large build. Every tap was bit exact in every run. Small build: QPSK, slips, relock, singularity and QPSK front-end cases pass on seeds 1 to 4; 16-QAM fails on seeds 3 and 4 (1.13e-3 and 1.11e-3 against 1.05e-3, one carrier slip each), backpressure on seeds 3 and 4 (1.12e-3, 1.11e-3), software reset on seed 3 (1.58e-3), and the 16-QAM front-end cases fail one or two of seven cases on every seed (1.06e-3 to 1.68e-3). Large build: QPSK, slips, relock, singularity and QPSK front-end cases pass on seeds 1 to 4; 16-QAM, backpressure and software reset fail on seed 2 (1.70e-3, 1.70e-3, 2.06e-3), and the 16-QAM front-end cases fail 17 of 28 (1.11e-3 to 8.83e-3), the strong I/Q imbalance case on every seed. At the large build the frequency-offset step is often not settled when the FOE state ends (4,186 to 8,924 in 16-QAM and down to 1,617 in QPSK at the end of the state, against 5,243), because the estimator cannot work on polarizations that are not yet separated, the 64 CMA blocks separate them less at 64 lanes (the large build adapts a quarter as much per block, with a 29-block update delay), and the FOE average keeps the terms taken before the state began. The failing 16-QAM runs are those with the largest FOE error at lock. Restarting the FOE average at the entry to the FOE state, or more CMA blocks at the large build, are the candidate fixes; neither has been made. The I/Q loop's time constant at 64 lanes (known issue below) fits the I/Q imbalance case. The adaptation is not the cause: the error power in LOCKED is 75 to 84 in 16-QAM and 323 to 344 in QPSK at 64 lanes, against 79 and 325 at the test build. The monitor SNR at the large build reads 5.5 and 7.8 dB in QPSK on seeds 2 and 4, where the BER (3.1e-4, 3.5e-4) and the error power match the runs reading 10.7 to 10.9 dB; the cause has not been found. The lock-loss window now counts pilots, so the large build, with two pilots in some beats, drops lock at the same error rate as the other builds; this has not been simulated at 64 lanes. Target (c) at the large build locks 20 of 20 QPSK runs in time (median 89,120, worst 112,704 symbols) and 18 of 20 16-QAM runs (median 90,272). The large model takes 60 to 120 minutes to compile on a loaded 8-core machine.
- The timing loop acquires with doubled proportional and quadrupled integral gain, a 7.6 ppm integrator step per slip, and a half-symbol pulse on the word while the strobes stay within about an eighth of a symbol of the eye edge (timing error detector chapter, Acquisition). `make ted-acquire` passes at every build on seed 1, and a second draw (seed 2) also passes, but no larger sample has been run. The small and large builds were measured on the RTL before the test build's AGC acquisition step, which leaves them unchanged; the test build gives the same longest times with both changes and still pulls in ±400 ppm (`run_ingress.py --acquire --lanes 4`, `--pull-in --lanes 4`). A pulse with a detector gain above about 2.6 makes the acquiring loop unstable at the small and large builds and should lock only after the 1,024 acquiring beats (from the margin table, not simulated). The opening window does not set lock, which adds up to one window to target (c) at every build.
- The hang-up pulse asks the sampling PLL for 977 ppm over up to 512 symbols. The testbench's PLL model follows each word at once, so a PLL with a slower frequency response has not been simulated.
- The ingress I/Q step shift is 9 at every build, as the timing loop's jitter at 16 and 64 lanes needs, which gives the correlation loop a time constant of about 2,560 beats (163,840 symbols at the large build, longer than the 2^17-symbol lock time), so an I/Q imbalance is still being removed after lock at the large build. The ingress testbench settles to 0.0153 and 0.0170 symbol on the test build against 0.05, and `make ingress-large` (64 lanes) has not been run. The AGC gain floor (A_acc = 2^17) cannot be reached with settings the register file accepts, so no test reaches that clamp.
- Multipliers in the carrier recovery are above the plan, 4,277 at the large build against 3,840 (about 33 per lane and polarization against 30). The rest are complex products in four-multiplier form (the two derotations and the joint mode). The ingress has 3,332 against a plan of 2,500.
- The adaptation delay line still bounds the carrier recovery latency at 105 clocks. It keeps only the gradient's samples, 58 register-file macros at the large build.
- The monitor's σp² and drift leave out the increments around the slips that the slip unit reports. Slips corrected by a preamble result, or made while slip correction is disabled, still disturb them. The layout of `mkb_monitor_accum` and `mkb_monitor_phase` has not been run again since the changes to the monitor's sums and phase statistics.
- Acquisition control restarts the CMA timer on every guard event, as its chapter specifies, so guard events repeated within the CMA timeout keep the unit in CMA with no timeout. The acquisition proof leaves these restarts out (found by reasoning).
- The capture read-back proof's cover run reaches error-free reads only after a fill stopped by a software reset or in the clock of a trigger, because a whole fill (1,024 beats at four lanes) is deeper than the cover bound. Reads after a finished fill are checked in simulation only.
- Shadowed settings have no commit bit, so two settings written in separate transfers can apply at different events (interface chapter, Simultaneous requests).
- `test-top-monitor-qpsk` on seed 2: σn² at 20 dB and σp² 1e-4 reads 0.01149 against 0.01196 ± 0.00039, with the same result on the RTL before the AGC acquisition step. The noise at the carrier recovery input is 19 % above the channel's, and its tangential part (0.0122) is larger than its radial part (0.0117). The cause has not been found. Seed 1, which `make test` runs, passes.
- The AGC tracking step rule (a time constant of at least 2,048 samples, ingress chapter) was measured at the test build only. The small and large builds keep a step shift of 6, which the rule also gives. Target (a) passes at the large build (+1.8 % to +3.8 %); the monitor tests have not been run at the small and large builds.
- `mkb_ingress_loops` alone misses 575 MHz by 13 ps at the test build on its accumulator adds (10 ps before the AGC acquisition step), by `make synth-part-mkb_ingress_loops SYNTH_BUILD=test`.
- The mutant draw script compares a mutated line bit by bit only where it is built from constants, casts, constant selects and concatenations. Any other line that keeps its value (a zero added, say) is refused only if its elaborated tree is unchanged.
- On seeds 2 to 4 of the test build two 16-QAM cases at 18 dB fail: `test-top-overflow` on seed 3 (BER 1.54e-3 against 1.05e-3 over three superframes) and `test-top-slips` on seed 2 (23 of its 24 planted slips corrected within two pilot periods, where 99 % of 24 leaves no miss). Both belong to the rates measured by the targets: a natural carrier slip in a three-superframe window fails the BER check as in the front-end case above, and target (d) corrects 99.5 % to 99.9 % of slips, so a run of 24 slips misses one in about 2 to 11 % of seeds. `make test` runs seed 1, which passes.
- ``coverage``: two of the 20 cover points are not reached by the test suite, so `make coverage` reports them as a known failure. `c_gain_floor` in `mkb_ingress_loops` (the AGC gain clamped at its floor) has not been reached since the AGC acquisition step; the AGC gain floor cannot be reached with settings the register file accepts (see the I/Q step item above). `c_residual_skipped` in `mkb_monitor_phase` (a residual-offset increment left out because lanes 0 and 1 both carry pilot or preamble symbols) is reached by no test; whether the monitor is ever given such a beat while a window is open has not been worked out. Lines (97.7 %) and branches (94.7 %) are above their limits.
