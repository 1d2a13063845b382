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
- Ingress with per-rail integer and 4-tap Farrow deskew up to 16 samples, DC removal, Gram-Schmidt I/Q orthogonalization and power balance with an acquisition schedule of both loops (a wide step that narrows as the update count doubles), per-polarization AGC, and loss of signal decided on windows of 256 symbols with set and clear counts.
- Gardner timing error detector summed over all lanes with a PI loop, wider gains and an integrator step per slip while acquiring, and a 24-bit frequency word to the sampling PLL, which must follow a word within 8 clocks and a first-order lag of at most 4 clocks (interface chapter).
- 2x2 T/2-spaced MIMO equalizer (15 or 9 taps, 10-bit coefficients) with double-buffered banks that swap on 64-symbol blocks.
- Equalizer adaptation by CMA, radius-directed and decision-directed LMS, with the DD error rotated back through the CPR phasor, the recorded quadrant and the NCO phase; power-of-two leakage; a half-band re-seed; a singularity guard that re-seeds the Y row from the X row when both outputs converge to one polarization; a delay line in 1R1W RAM that keeps only the gradient's samples.
- Feed-forward fourth-power frequency-offset estimator over the QPSK-like rings, its average restarted on entry to the FOE state of acquisition, 20-bit parallel NCO, derotation of every lane.
- Forgetting-factor DA ML carrier recovery: feed-forward tentative reference, alpha-weighted parallel prefix scan, look-ahead block recursion, reciprocal square root normalization, per polarization or joint, double-buffered alpha-power table switched at a superframe start.
- Preamble correlator for frame lock, quadrant and polarization swap; pilot-based slip correction of in-flight symbols.
- Max-log LLRs for Gray QPSK and 16-QAM, 6-bit saturated, sign always equal to the decision.
- Gearbox with pilot removal and compaction, 8-beat skid buffer with a reserved closing entry; every superframe ends with tlast, an aborted one with tlast and the abort flag.
- Acquisition control from loss of signal through CMA, frequency offset, RDE (16-QAM), frame and DD to lock, with per-state timeouts, bounds on the singularity-guard restarts and on the returns from DD to FRAME of each attempt, manual mode and relock without reset; a lock-lost flag on the output beats; monitor with EVM, SNR, noise variance, LLR scale, phase-error variance, residual offset, phase-noise and additive-noise estimates with the L and α they imply, and SNR and phase-variance interrupts; 4,096-symbol capture buffer in SRAM.
- APB4 register file with shadowed settings that can be held and committed together, range checks that answer PSLVERR, W1C status, interrupt and counters; C header in `sw/mkb_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, and the build file lists `mkb_test.f`, `mkb_small.f`, `mkb_large.f` |
| `dv/` | Top-level C++ harness and models, unit testbenches, formal harness, float model |
| `doc/` | Specification in reStructuredText, one chapter per file, listed in `doc/index.rst` |
| `syn/` | Timing constraints and the layout configuration |
| `sw/` | C register header |
| `tools/` | Everything that names the team's synthesis, layout, simulation and equivalence tools (see `tools/README.rst`) |

## Building

The flow needs GNU make, a C++17 compiler, Python 3 with numpy and scipy,
Verilator and slang for lint and simulation, and SymbiYosys for the proofs.
Synthesis, layout, the second simulator and the equivalence check use the
tools named in `tools/README.rst`, which also gives the versions the flow was
last run with. `make check-tools` reports whether the lint, simulation and
synthesis tools are on `PATH` and prints their versions.

A first session on a clean clone can run

```
make check-tools
make lint-test
make test-regs
make test-cpr
make test-top-smoke
```

which lint the test build, run the register file and capture buffer
testbench (1,093 checks), run the carrier recovery unit testbench and build
the top-level model of the test build in `build/top` before a short run with
traffic. On an 8-core machine heavily loaded by other jobs the first four
took 1 s, 26 s, 96 s (with `JOBS=2`) and 139 s. The last, which builds the
model, was not timed on this tree.

Every top-level test is `make test-top-NAME`, with the names of `TOP_TESTS`
in `dv/tb/top.mk`. It runs seed 1 unless `SEED` is given, and later tests
reuse the model. `JOBS` sets the parallel jobs of a model build and
`BUILD_DIR` (default `build`) the folder of every output. Setting
`TOP_FILELIST=rtl/mkb_small.f TOP_BUILD=build/top-small` runs a top-level test
on the small build. Unit testbenches, proofs and the runs outside CI are
listed in `dv/tests.mk`, `dv/formal/formal.mk` and the Makefile.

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
planted fault of `dv/mutants/mutants.csv` against its test, or those of the
units named in `MUTANT_UNITS`) and `make elab`
(synthesis elaboration of the three builds, refusing latches, loops, undriven
and multiply driven nets). `make test` runs the test suite alone, and a
test named under Known issues below counts as a known failure.
`.ci/run` installs what it needs, with its Python packages in a virtual
environment of its own, and calls `make ci`. On a clean clone of this tree it
took 2,070 s (35 minutes) on an 8-core machine shared with other jobs;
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
| Target (a) at the top level, equalizer bypassed: std of the phase error of every V(k) against the channel's phase (16-QAM, σp² = 1e-3, L = 10, 20 dB, 10^6 symbols per point and polarization) | α 0.5: 0.0575 rad (+5.0 %), α 0.7: 0.0553 (+4.0 %), α 0.9: 0.0617 (+2.8 %), α 1: 0.0673 (+2.0 %) on the worse polarization, against Eq. 3 (Eq. 1 at α = 1) of 0.0548, 0.0531, 0.0600, 0.0660 and a limit of 10 %. Seed 2 read +1.8 % to +5.0 % on the RTL before the FOE restart. Large build, seed 1, on the current RTL: +1.7 % to +3.8 % on both polarizations | `make test-top-target-cpr`; large build in `make test-top-builds` |
| Target (a) on the carrier recovery alone (995k symbols per point) | +1.4 % to +4.5 % against Eq. 3 | `make cpr-unit-full` |
| Target (b), DP-16QAM, linewidth-symbol product 6.35e-5, offset-symbol product 5e-3, 16 to 21 dB, 1.08e6 block bits and 1.07e6 float-model bits per point, against the causal float chain model on the block's ADC samples | BER 1e-3 at 17.81 dB for the block and 18.03 dB for the float chain model, penalty −0.22 dB against a limit of 0.3 dB, on the current RTL. Seeds 2 to 4 (−0.08, 0.00 and −0.08 dB) and the small build (seed 1, −0.01 dB) were measured with the FOE state of 256 blocks and not again | `make test-top-target-ber` (`SEED=2` to `4`; small build with `TOP_FILELIST=rtl/mkb_small.f TOP_BUILD=build/top-small`) |
| Target (c), lock within 2^17 symbols from a random polarization rotation, rail skew up to 16 samples with a fraction and offset up to ±1/10 of the symbol rate, 20 seeds per modulation | 40 of 40 in time. From the first ADC beat: QPSK median 47,664 and worst 52,464 symbols, 16-QAM median 51,824 and worst 56,624 (from the first preamble 46,220 and 50,381, and 50,375 and 54,541). Small build 40 of 40 (QPSK median 56,704 and worst 62,336, 16-QAM 61,440 and 65,920); large build 40 of 40 (QPSK and 16-QAM median 95,264 and worst 108,608), both on the current RTL | `make test-top-lock-time`, `make test-top-builds` |
| Target (d), slips corrected within two pilot periods, 1,000 slips of both polarizations per run at the SNR of BER 1e-3 with the impairments of target (b) | seed 1: QPSK at 9.80 dB 1,989 of 2,000 slip events (99.5 %), 16-QAM at 16.54 dB 1,994 of 2,000 (99.7 %). Seed 2, on the RTL before the carrier recovery's joint sum took one more cycle: 1,994 and 1,994 of 2,000. Limit 99 %. On the current RTL, small build: 1,988 and 1,995 of 2,000; large build: 1,990 and 1,996 of 2,000 | `make test-top-slip-target-qpsk`, `make test-top-slip-target-qam16` |
| End-to-end BER with every channel impairment | QPSK at 11 dB 4.7e-4 against a limit of 1.42e-3, 16-QAM at 18 dB 6.0e-4 against 1.05e-3 (seeds 2 to 4 on the current RTL: QPSK 3.2e-4 to 4.2e-4, 16-QAM 5.3e-4 to 6.8e-4). On seeds 2 to 4 on the current RTL the overflow, slips, backpressure, all-zero, relock and QPSK front-end tests pass. Seed 4 holds one Y carrier slip in superframe 30, on which the hardware reset, gap and software reset tests fail, and seed 3 holds one in the strong I/Q imbalance case of the 16-QAM front-end test (see Known issues) | `make test-top-qpsk`, `make test-top-qam16` (`SEED=2` to `4`) |
| Ingress (deskew, DC removal, Gram-Schmidt, AGC, loss of signal), timing error detector and loop (frequency word and lock flag in every clock), equalizer with its adaptation and singularity guard, frequency-offset unit, CPR (every V(k), V_J, decisions), frame, slip, demapper, gearbox: bit exact against their models at the top level | no differing beat, word, lock flag, status word, coefficient load or step in any top-level test. A tap fails on a beat without its partner on the other side and when it compared no beat in a run with traffic, and the 35 top-level tests pass with these checks on seed 1; the timing loop over 5.0 million clocks with 336 slip steps, 26 hang-up pulses and 4,612 lock windows | every `make test-top-*` |
| Small and large builds at the top level, every tap bit exact in every run, acquisition control included (design review finding 9) | current RTL, seeds 1 to 4. Small build: QPSK, 16-QAM, slips, relock, backpressure, singularity, QPSK front-end, α and L rewrite, DD returns and both monitor tests pass on every seed, joint mode on seeds 2 to 4 and software reset on seeds 1, 2 and 4; `test-top-pol-off`, the monitor offset test and targets (c) and (d) pass; 16-QAM front-end fails 3 of 28 cases, each with a carrier slip. Large build: QPSK (BER 3.6e-4 to 4.7e-4), 16-QAM (6.2e-4 to 7.7e-4), relock, backpressure, singularity, QPSK front-end, joint mode (5.4e-4 to 5.7e-4), α and L rewrite, DD returns and both monitor tests pass on every seed, slips on seeds 1, 3 and 4 and software reset on seeds 1 to 3; `test-top-pol-off`, the monitor offset test, target (a) (+1.7 % to +3.8 %), target (c) (40 of 40, median 95,264 and worst 108,608 symbols from the first ADC beat) and target (d) (1,990 and 1,996 of 2,000) pass; 16-QAM front-end fails 6 of 28 cases (see Known issues) | `make test-top-builds`, and the same models for the other cases |
| Timing loop leaving the eye edge with a hang-up pulse, QPSK at 11 dB, no clock offset, strobes on the edge at the enable | one pulse and clean traffic on seeds 1 to 4, word and lock flag bit exact; with a PLL lag of 4 clocks one pulse, BER 4.5e-4 on seed 1 | `make test-top-ted-edge` (`PLL_LAG=4`) |
| Timing loop model alone, closed through the PLL model, ±50 ppm from 0.3 symbol and 0 ppm from the eye edge, every build | lock held, strobes within 0.05 symbol, word within 2 ppm, one hang-up pulse in every edge run | `make test-model` |
| Every V(k) against the finite-window Eq. 2 sum, and bit exact against the model (α 0.25 to 1, L 1 to 32, joint mode at 0, 45, 90, 180°, rewrites under traffic) | 30 of 30 cases pass, among them one that switches tables in lane 43 modulo the lane count. At 64 lanes (`make cpr-unit CPR_LANES=64`) every case is bit exact and 8 fail statistical checks (see Known issues) | `make test-cpr`; at the top level `make test-top-cpr-rewrite` |
| Joint mode from reset in 16-QAM with Y at 45° (design review case R2) | BER 4.5e-4 against 1.05e-3, every V(k) and V_J bit exact; seeds 2 to 4 read 4.3e-4, 3.9e-4 and 4.5e-4. Large build: seeds 1 to 4 pass (5.4e-4 to 5.7e-4). Small build: seeds 2 to 4 pass, seed 1 fails (see Known issues) | `make test-top-joint-r2` |
| DD acquisition after each of the four preamble quadrants, and a slip during DD (design review finding 1); runs beyond the four quarter turns of the carrier, with new noise, until the preamble has set all four quadrants, because blind adaptation leaves the output phase free | no bit error in any run, adaptation error power 116 to 125 against a limit of 145; seed 1 took five runs (its third landed on quadrant 3), seeds 2 to 4 four | `make test-top-dd-quadrants` (`SEED=1` to `4`) |
| Both outputs driven onto one polarization (design review finding 2) | guard off: outputs correlate at 1.000; guard on: 0.025, lock after 75,508 symbols | `make test-top-singular` |
| Relock without reset after a polarization jump, an SNR drop, false preambles and all-zero input, with the lock-lost flag and an APB access in the first cycle after each recovery | all four relock, one superframe flagged lock lost in each | `make test-top-relock` |
| Acquisition control against a model written from the acquisition chapter, in every top-level test: state, every command (reseed, row swap, frequency-offset restart, freezes, adaptation mode, search, lock) and every status pulse in every clock, on the unit's inputs, each of which another tap compares bit exact | no differing clock in the 35 top-level tests on seed 1 at the test build, nor in the runs of the small and large builds below | every `make test-top-*` |
| DD and FRAME in turn: preambles with random signs in every DD visit drop the frame lock, with `ACQ_RETURNS` at 2 | two returns to FRAME with the lock regained, the third loss to TIMING with a reseed and one `return_limit` pulse, `STATUS` bit 17, irq_o two clocks later and `CNT_RETURN_LIMIT` 1 equal to the model, then one return and lock in the next attempt; seeds 1 to 4 pass at the test, small and large builds (BER 2.5e-4 to 7.2e-4 against 1.42e-3) | `make test-top-dd-returns` |
| One transmitted polarization switched off, then on again (QPSK at 11 dB), with the reset values and, where a pass is too short for the guard (acquisition chapter, Guard restarts), a second off phase with a FRAME timeout of 8,000 clocks | test build: three attempts of 68,224 to 69,905 clocks, CMA 9,206 to 9,214 clocks per attempt against the bound of 18,441, 9 guard events, 8 accepted restarts and one `GUARD_LIMIT` per attempt (`CNT_GUARD_LIMIT` 3, `CNT_TIMEOUTS` 3, irq_o 2 clocks after each pulse), no output beat while off, lock 46,916 symbols after the return, BER 3.5e-4. Small build, seeds 1 and 2: 0 or 1 guard event per attempt with the reset values, each attempt ended by a timeout; 10 events, 8 restarts and one pulse per attempt in the second phase; lock after 33,936 to 89,056 symbols. Large build, seeds 1 and 2: attempts of 972 to 1,875 clocks with no guard event, each ended by a timeout; about 22,200 clocks, 12 events, 8 restarts and one pulse per attempt in the second phase; lock after 46,272 and 87,424 symbols (seed 1) | `make test-top-pol-off`; small and large builds from the `make test-top-builds` models |
| 45° polarization rotation at 11 and 16 dB | every case locks, at most 64,432 symbols | `make test-top-lock-rotation` |
| Acquisition with `ADAPT_BYPASS` set | locked after 35,312 symbols, QPSK BER 4.8e-4 | `make test-top-bypass` |
| Slips at the top level, 16-QAM at 18 dB, on each polarization, in joint mode, pilots in the first and last lane, a slip before a pilot, polarization swap | 24 of 24 slips; every back-end case passes | `make test-top-slips`, `make test-top-backend` |
| Slips corrected within two pilot periods, frame and slip units alone, 2e-3 symbol error rate | 467 of 468 | `make test-frame` |
| Carrier recovery slips, 16-QAM front-end case without skew or offset at 18 dB, block against the float model on the same input symbols | seeds 1 and 2, 1,400 locked superframes: block 41 (0.029 per superframe, 95 % interval 0.021 to 0.040), float model 48, tail probability 0.80 against a limit of 0.01. Large build, seeds 1 and 2, 1,400 superframes: block 33 (0.024, 0.016 to 0.033), float model 35 (0.025, 0.017 to 0.035), tail probability 0.64, and the slip unit confirmed 32 of them by pilots and one by a later preamble. Seeds 1 to 4 at the test build, 2,000 superframes, on the RTL before the AGC acquisition step: block 52 (0.026 per superframe, 95 % interval 0.019 to 0.034), float model 49 (0.025, 0.018 to 0.032) | `make test-top-slip-rate`; large build with `TOP_FILELIST=rtl/mkb_large.f TOP_BUILD=build/top-large`; `SLIP_RATE_SEEDS="1 2 3 4" SLIP_RATE_FRAMES=500` for the last |
| Monitor σn² against the additive noise of the symbols that each monitor window took, 15 and 20 dB, σp² 1e-3 and 1e-4, each window and its mean over both windows and polarizations, and the delay of each result against the monitor chapter's bound | every point passes on seeds 1 to 4 at the test, small and large builds. The mean reads −0.2 % to +0.5 % from its reference in QPSK and −0.3 % to +2.8 % in 16-QAM over the three builds, within the test's tolerance, which is about 3 % at the test build and wider at the small and large builds, whose windows give fewer samples (12.5 % at the large build); the largest result delay at the test build was 485 cycles against 492 | `make test-top-monitor-qpsk`, `make test-top-monitor-qam16`; small and large builds from the `make test-top-builds` models |
| Monitor `noise_var`, `evm`, `snr`, `llr_scale` and `sigma_n` of every window and polarization, bit exact against a reference built from the symbols, decisions and sample lanes at the monitor input | every code equal on seeds 1 to 4 at the test, small and large builds (80 per run, 40 in the offset test). A copy of the RTL whose phase unit samples lane 0, a deliberate test bug, fails both monitor tests on seeds 1 to 4 with 14 to 16 of 16 `sigma_n` codes differing, where the statistical checks alone had passed it | `make test-top-monitor-qpsk`, `make test-top-monitor-qam16`, `make test-top-monitor-offset` |
| Error power at the equalizer and frequency-offset outputs against the sent symbols, channel phase removed, 16-QAM front-end channel at 18 dB, offsets 0, ±1/20, ±1/10, ±1/8, seeds 1 to 4 | equalizer output in dB, 0 to ±1/8: test build −17.93 to −17.88, small −17.83 to −17.75, large −17.93 to −17.72, and the float chain model on the large build's ADC samples −17.89 to −17.71. The frequency-offset output is within 0.01 dB of the equalizer's at every point. At 64 lanes, holding the timing word, the I/Q and AGC loops or the NCO step leaves the growth, and freezing the adaptation widens it (design overview, Carrier offset and the equalizer seed) | `make offset-probe` (outside CI) |
| Timing jitter of 16-QAM against the carrier offset (0, ±1/20, ±1/10, ±1/8), two seeds per point, every build | at 18 dB, 0.0061 to 0.0076 symbol at 4 lanes, 0.0049 to 0.0056 at 16, 0.0023 to 0.0030 at 64; noiseless, 0.0004, 0.0002 and 0.0001 at every offset; lock held in every run and 21 of 21 checks pass | `make ted-offset-jitter` (outside CI) |
| Frequency-offset model on the channel's symbols, settling to 1e-3 of the symbol rate and deviation of the step, 16-QAM at 20 dB and QPSK at 12 dB, offsets 0, 0.1 and ±0.124, seeds 1 to 3 (12 runs per point), entering FOE with the average restarted after a stale average of the opposite offset | settling median (worst) in beats, test 323.5 (697) and 133.5 (678), small 266.5 (532) and 170.5 (367), large 69 (143) and 58.5 (83), against one time constant of the average (4,096, 1,024 and 256 beats). Deviation 1.19e-4 and 1.26e-4 (test), 1.51e-4 and 2.25e-4 (small), 1.60e-4 and 1.72e-4 (large) against 1.5e-4 (test) and 2.1e-4 within 32 %. 16 of 16 checks pass | `make foe-settling` (outside CI) |
| Timing acquisition, enable to lock, 24 runs per pulse with a random strobe phase and a clock offset within ±50 ppm, no noise, I and Q drawn independently | beats longest (median): raised cosine with roll-off 0.5, test 2,050 (1,596), small 1,026 (801), large 607 (534); roll-off 0.2, test 2,050 (1,866), small 1,052 (912), large 1,039 (702), against TIMING budgets of 2,624, 1,462 and 1,206 beats. With the sampling PLL lagging by 4 clocks, the interface chapter's limit: roll-off 0.5, test 2,161 (1,651), small 1,026 (816), large 728 (661); roll-off 0.2, test 2,050 (1,864), small 1,104 (925), large 1,071 (822). Lock held from the first lock to the end in every run and the loop did not slip after it; every check passes | `make ted-acquire`, `make ted-acquire PLL_LAG=4` (outside CI) |
| Timing pull-in, both signs, initial strobe offset 0.3 symbol, no noise | pulled in: test +400 and −200 ppm, small ±200 ppm, large ±80 ppm, against ±50 ppm, with no PLL lag and with a lag of 4 clocks alike; every check passes | `make ted-pull-in`, `make ted-pull-in PLL_LAG=4` (outside CI) |
| Residual offset at the top level, frequency-offset unit held at zero, ±3e-4 of the symbol rate | 3.02e-4 and −2.95e-4 (±2.6e-5) | `make test-top-monitor-offset` |
| Monitor σp² and residual offset at the top level, 15 and 20 dB, σp² 1e-3 and 1e-4, increments around reported slips left out, pilots left out of phase_var | QPSK 1.11e-4 to 1.13e-3, 16-QAM 1.12e-4 to 1.14e-3 (1.25e-4 ± 3.4e-5 at 15 dB and 1e-4), offset within 1.5e-5 of 0 | `make test-top-monitor-qpsk`, `make test-top-monitor-qam16` |
| Monitor estimators in the float model, with its carrier recovery's slips, 2^17 symbols | 28 of 28; 16-QAM at 15 dB σp² 9.8e-4 and 1.16e-4 against 1e-3 and 1e-4 | `make test-float-monitor` |
| Loss of signal on windows of 256 symbols (4 low windows to set, 2 good to clear): noise alone at the threshold, 3 dB above it for 131,072 symbols, 3 dB below it, then the signal again | no low window and no LOS 3 dB above. LOS set 290 and 286 clocks after the drop (seeds 1 and 2, stated limit 327) and cleared 116 clocks after the return (limit 136). Relock after 47,964 and 43,868 symbols, BER 4.1e-4 and 3.8e-4 | `make test-top-los` |
| Setting ranges of the register map: every range written at both edges and just beyond, a refused write answers PSLVERR and keeps the old value. The AGC step shift (6 to 15) and target (36 to 65,535) are limited so that no accepted setting takes the AGC gain to its floor (ingress chapter, Settings) | every range passes, within the 1,093 checks of the row below | `make test-regs` |
| Ingress testbench at the reset values, 4 and 16 lanes, both I/Q loops on their acquisition schedule | jitter 0.0066 and 0.0058 symbol against 0.0164 and 0.0085, settling 0.0147 and 0.0049 against 0.05 (0.0148 and 0.0072 at 20 ppm); 40 of 40 checks at each build. Strong I/Q imbalance (gain 1.25 and 12°, 0.8 and −8°): correlation 0.0120 and 0.0164 against 0.03, Q/I power ratio 1.024 and 1.008 against 5 % after 900 beats | `make test-ingress`, `make test-ingress-16`, `make test-ingress-iq-acquire` |
| Capture under traffic and output stalls, re-armed, and after a software reset in mid-fill (design review finding 8) | 3 of 3 captures equal to the carrier recovery tap in all 4,096 symbols, PSLVERR on each read during a fill | `make test-top-capture` |
| Simultaneous requests at the register file and capture buffer: shadowed write in the clock of a boundary or block tick, W1C and counter clear against an event (irq_o), capture reads set up in the trigger clock and at both ends of a fill, two triggers in one clock, a trigger in the first SRST clock, ARM with TRIGGER, an access held by reset, and the settings commit (held writes, a write joining a pending commit, writes and commits in the clock of the event, HOLD cleared and a software reset with a commit pending), `ACQ_GUARD` and `ACQ_RETURNS` at both ends of their fields, `GUARD_LIMIT` against a clear in its clock with irq_o, `CNT_GUARD_LIMIT` and `CNT_RETURN_LIMIT`, ARM and triggers while SRST is held, ARM during a fill and in the clock of its last write, the capture enable cleared in the clock of a trigger, and reads of `STATUS`, `STATE`, a counter and a monitor word set up in the clock that changes them | 1,093 checks pass, together with the setting ranges of the row above | `make test-regs` |
| Capture reads at the fill edges under traffic and output stalls: the trigger clock returns the old word, the first fill clock and the clock of the last write get PSLVERR, the clock after returns the new word | seeds 1 and 2 pass, 3 × 4,096 symbols equal to the carrier recovery tap | `make test-top-capture` |
| Software reset on a stalled stream: the waiting beat and 4 buffered beats leave unchanged, one closing beat, then only symbols accepted after the reset; reads right after both SRST writes without wait states | seeds 1 to 4 pass | `make test-top-sw-reset` |
| α or L reaching the carrier recovery in the clock of a pending table switch | switch withheld, later switch bit exact against the model: 3 unit cases, and the top level on seeds 1 to 3 | `make test-cpr`, `make test-top-cpr-rewrite` |
| α and L written in separate transfers under `CTRL.HOLD` with a superframe boundary between them, then one `COMMIT` | nothing reaches the carrier recovery before the commit, the pair reaches it once, one clock after the first boundary after the commit, one table switch, every V(k) bit exact; seeds 1 to 3 | `make test-top-cpr-rewrite` |
| Gearbox and skid: order, no loss or duplication, tlast, progress | proved by k-induction at 4 lanes | `make formal` |
| Equalizer banks: every beat of a block filtered with one bank, the active bank changed only at a block start with a load pending, to the last bank loaded | proved by k-induction (k = 4) at the test, small and large build sizes, filters cut; every cover reached | `make formal-eq_bank` |
| Shadowed settings applied only in the clock after an application event (superframe boundary while frame locked, block tick while unlocked, SRST, LOS or TIMING), all together; with `CTRL.HOLD` set only after a `COMMIT`, every copy pending at that event together | proved by k-induction (k = 3) at the three build sizes | `make formal-shadow` |
| Capture read-back: a `CAPTURE_DATA` read during a fill answers PSLVERR and 0; a read without error returns the word last written before its setup phase | proved by k-induction (k = 3) with the register file at the three build sizes | `make formal-capture` |
| Acquisition progress: a state with a nonzero timeout L is left within L + 1 clocks outside manual mode, LOS when `los` falls, with guard events and returns from DD taken in: at most `ACQ_GUARD` accepted restarts and `ACQ_RETURNS` returns from DD to FRAME per attempt, CMA left within (`ACQ_GUARD` + 1)·(L + 1) clocks, one `guard_limit` pulse on the first refused event and one `return_limit` pulse when the returns run out | proved by k-induction (k = 3) for any inputs and settings at the lane counts of the three builds. The bound on a whole attempt outside LOCKED (acquisition chapter, Attempt bound) is checked in simulation only, by the row below | `make formal-acq` |
| The four proofs' properties as concurrent assertions on random traffic, 200,000 clocks, with commits under HOLD, bursts of guard events and losses of frame lock in DD, and every attempt against the attempt bound | pass on seed 1 in Verilator and in the second simulator (Verilator: 7 returns from DD, one `return_limit` pulse and 184 attempts checked against the bound; second simulator: 8 returns, one pulse, 269 attempts) | `make test-control-props`, `make test-control-props-4state` |
| Coverage of the RTL lines, branches and cover points by the test suite, two exclusions with their reasons in `dv/coverage.exclude` | lines 97.8 %, branches 94.8 %, cover points 20 of 20, against 90 %; the whole suite passes with no known failure | `make coverage` |
| Planted faults (deliberate test bugs, `dv/mutants/mutants.csv`) | 30 of 30: 26 killed, m05, m11, m12 and m13 proved equivalent, none waived | `make mutants` |
| Synthesis elaboration of the test, small and large builds | no errors and no warnings | `make elab` |
| Synthesis, timing and area per unit and for the whole block | see `doc/implementation.rst` | `make synth` |
| Whole block at 575 MHz, slow corner, by the synthesis layout estimate | small build +45 ps on the current RTL (3,617,561 cells, 562,526 µm², peak 11.1 GB), on an adder tree of the adaptation's gradient; test build +36 ps (1,512,406 cells, 235,325 µm²) on the RTL before the carrier recovery's joint sum took one more cycle, not run again | `make synth SYNTH_BUILD=small`, `make synth SYNTH_BUILD=test` |
| Large build by unit at 575 MHz, slow corner, by the layout estimate: every unit and part alone, the equalizer and carrier recovery glue with their parts as boxes, the top with nine units as boxes, each box input needed at the delay its own run met | every run meets the clock but `mkb_foe` (−35 ps) and the carrier recovery glue (−26 ps); the top +2 ps; the carrier recovery parts +3 to +32 ps (phasor +8 ps after the split of its joint sum), the adaptation +8 ps, the ingress +17 ps; 12,750,145 cells and 1,935,041 µm² in all; the target fails on the two misses (see Known issues) | `make synth SYNTH_BUILD=large` |
| Real multipliers at the large build | equalizer 15,360, adaptation 4,549, carrier recovery 4,533 (about 35 per lane and polarization), ingress 3,332, frequency offset 1,156, 30,262 in all; the carrier recovery figure is from the current RTL and the others from the RTL before the carrier recovery's joint sum took one more cycle | `make multipliers SYNTH_BUILD=large` |
| Gate level: QPSK on the synthesized test-build netlist, stream port against the model's stream recorded by a passing RTL run | 23,668 of 23,668 clocks and 4,825 beats equal, BER 4.73e-4, on the netlist of the current RTL | `make gate-top-qpsk-cross` (outside CI) |
| Gate level: control outputs of the test-build netlist of the current RTL started from unknown values, in the last clock of reset and 218 clocks after it | tvalid, tlast, pready, pslverr, irq_o and the PLL word known, ID read as in the register map | `make gate-reset-x` (outside CI) |
| Layout of each unit at the test build to the routed design, timed at the slow and fast corners, and the routed netlist proved equal to the RTL | one invocation on the current RTL: 46 of 46 units, parts and glues routed with no DRC violation and every routed netlist equivalent; worst setup slack +47.9 ps at WC (`mkb_foe_estimator`) and +433.2 ps at BC, worst hold slack +12.9 ps at WC (adaptation glue) and +8.1 ps at BC (carrier recovery glue), in 93 minutes. Acquisition control changed during the run and was laid out again alone (+195.5 ps setup, +50.8 ps hold at WC); per unit in `doc/implementation.rst` | `make pnr`, `make pnr-mkb_acq` |

## Release status

This tree is not release 1.0. Every feature of the requirements is in the RTL and compared bit exact at the top level of every build, but the release gate does not hold, for these reasons, each detailed under Known issues:

- The large build, the product, is synthesized by unit, and two of its runs miss 575 MHz by the layout estimate: the frequency-offset unit by 35 ps and the carrier recovery's glue by 26 ps. The top with nine units as boxes meets by 2 ps, with the boxes' outputs modelled earlier than their own runs put them.
- At the large build, 16-QAM front-end cases with a carrier offset of ±1/10 or more miss their BER limit on seeds where no carrier slip explains them. The excess lies in the equalizer's convergence from its half-band seed, which the float chain model shows alike on the same ADC samples (design overview, Carrier offset and the equalizer seed). It is located, and a shifted seed that removes it in the float model is not in the RTL.
- On one seed of a slip-rate probe at the large build the frequency-offset step leaves its value during RDE and the block loses and regains lock every two superframes with hundreds of slips, alike in the design and its models. It has not been traced.
- Joint carrier recovery at the small build fails `test-top-joint-r2` on seed 1 with repeated slips after the entry to joint mode, where a quarter-turn error of the relative phase confirms itself (4 of 160 seeds fail).
- At the large build `test-top-slips` corrects 23 of its 24 injected slips on seed 2, against 24 needed, and the cause has not been traced.
- The ingress testbench at 64 lanes misses its jitter limit by 0.0001 symbol and its deskew limit by 0.06 dB, against expected values that the timing error detector and ingress chapters show to be understated.

## Known issues

Tests that fail today stay in `make test` and are listed here; the test runner reports them as known failures.

- Timing at 575 MHz by the synthesis layout estimate (implementation chapter, Units at the large build). The large build is synthesized by unit in one `make synth SYNTH_BUILD=large`, because a flat run does not fit in the machine's 24 GiB (the whole small build peaked at 11.1 GB and the large build holds about four times its logic): every unit and part alone, the equalizer and the carrier recovery glue with their parts as boxes, and the top with nine units as boxes, 12,750,145 cells and 1,935,041 µm² in all. Every run meets the clock but two. `mkb_foe` misses by 35 ps on a derotation product; three rewrites that keep every result exact (copies of the step for the NCO, a kept copy of the symbol stage, the rounding constant moved into the sum) made it miss by 150 to 178 ps in four runs and were not kept. The carrier recovery glue misses by 26 ps, from its beat-control register to `ctrl_i` of the tentative pass, which that part met alone with a port budget of 174 ps, and by 11 ps from its reset to the phasor's `clear_i`. In the top run each box input is needed at the delay its own run met, but each box output is modelled as leaving at 174 ps, while the units' own runs put their latest outputs 129 to 891 ps after the clock edge, so paths that leave a box are timed optimistically there. The whole small build meets the clock by 45 ps (`make synth SYNTH_BUILD=small`, 3,617,561 cells, 562,526 µm², peak 11.1 GB), on the current RTL.
- `make pnr` lays out the units of up to 40,000 cells at the test build whole and the larger ones by part, the adaptation's gradient and update at a reduced size set for the layout alone (3 taps against 15), and the glue of each split unit with its parts cut out as black boxes, so paths across a part's ports are timed against the port delays of the constraints and not in place. One invocation on the current RTL passed all 46 units, parts and glues (93 minutes), but acquisition control changed while it ran and was laid out again alone (`make pnr-mkb_acq`, +195.5 ps setup and +50.8 ps hold at WC). No layout exists of a whole build.
- 16-QAM front-end cases at the large build (`make test-top-builds`, seeds 1 to 4): on the current RTL 6 of 28 cases fail. Four hold one carrier slip in their counted superframes, which the run prints from the slip unit (seed 1 with skew, 201 errors; seed 2 at +1/8, 210; seeds 3 and 4 at −1/10, 163 and 182), and two fail without a slip (seed 1 at −1/8, 112 errors; seed 2 at +1/10, 123), against a limit of 100 in 95,232 bits. No passing case holds a slip, and the cases without an offset read 52 to 63 errors. The error power at the equalizer output grows with the offset at the large build, from −17.93 dB without an offset to −17.72 dB at ±1/8 (seeds 1 to 4, 0.06 dB at the test build), and the float chain model on the same ADC samples grows alike (−17.89 to −17.71 dB), so the growth belongs to the algorithm and not to the fixed-point design (`make offset-probe`, `PROBE_DUMP=1`). The output of the frequency-offset unit is within 0.01 dB of the equalizer's at every build and offset. Holding the timing word at the channel's rate, the I/Q and AGC loops, or the NCO at the exact step leaves the growth unchanged; freezing the adaptation widens it, so it is stored in the taps. The half-band seed is centred on zero frequency, and with an offset it passes a noise band that adapts slowly at 64 lanes, where 16 of 64 lanes feed the gradient behind a 29-block update delay. The same residue leaves the frequency-offset step 445 to 2,071 NCO units off at the end of the FOE state. A seed shifted by the lag-one autocorrelation of the equalizer input removes the growth in the float model (`make offset-probe-float`) but is not in the RTL (design overview, Carrier offset and the equalizer seed). The timing loop is not the cause: its jitter at 64 lanes is 0.0023 to 0.0030 symbol at 18 dB for offsets up to ±1/8, below the test build's 0.0061 without an offset (`make ted-offset-jitter`).
- The 16-QAM front-end cases at 18 dB fail whenever a carrier slip falls in a case's three superframes, because a corrected slip costs about 84 bits against a limit of 100 in 95,232. The carrier recovery slips about once per 34 locked superframes at 18 dB at the test build (41 in 1,400 over seeds 1 and 2, float model 48 on the same input symbols, `make test-top-slip-rate`) and about once per 42 at the large build (33 in 1,400, float model 35 on the same input symbols, tail probability 0.64; `make test-top-slip-rate TOP_FILELIST=rtl/mkb_large.f TOP_BUILD=build/top-large`). The rate belongs to the algorithm at 18 dB and not to the fixed-point design, and the requirements give no slip-rate target. At the small build 3 of the 28 cases fail on seeds 1, 3 and 4 (136 to 166 errors), each with one slip in its counted superframes. At the test build seed 4 holds one Y carrier slip at position 3,934 of superframe 30, at which the float model of the carrier recovery slips too on the block's own input, and `test-top-sw-reset` (148 errors in 95,584 bits), `test-top-hw-reset` (145 in 95,296) and `test-top-gap` (127 in 63,456) fail on it; seed 3 fails the strong I/Q imbalance case of `test-top-frontend-qam16` with one slip (160 errors). `test-top-sw-reset` also fails on seed 4 at the large build (138 in 101,888, 91 of them in the first superframe after the relock), and on seed 3 at the small build (154 in 96,640), each with one carrier slip; at the large build the float model of the carrier recovery slips at the same symbol on the block's own input, helped by a frequency-offset residual of 689 NCO units at lock, which it takes about 78 clocks to remove. `test-top-slips` at the large build fails on seed 2, where 23 of its 24 injected slips are corrected within two pilot periods against 24 needed; it passed on the RTL before the joint sum took one more cycle, and which natural slip or window spoiled the 24th has not been traced. Target (d), with 1,000 slips per polarization, passes at the large build (1,990 and 1,996 of 2,000).
- On seed 114 of the slip-rate harness run from lock (`+test=slip_rate +settle=0 +frames=24` at the large build), without a carrier offset, the frequency-offset step reads −294 at the end of FOE and 10,553 at the end of RDE, the block then loses lock every two superframes, and the slip unit confirms 805 slips in 24 superframes. The block and the float model of the carrier recovery slip alike on the same input, and every tap, the frequency-offset tap included, is bit exact, so the models do the same; with an offset of 1/10 the seed does not lock within 2^17 symbols. The other 39 seeds of that probe slip at 23 in 916 superframes (float model 27). It has not been traced beyond the step leaving its value during RDE.
- Joint carrier recovery at the small build: `test-top-joint-r2` fails on seed 1 (6,288 errors in 260,352 bits against a limit of 1.05e-3, 24 slips after lock) and passes on seeds 2 to 4. A Y carrier slip just before the entry to joint mode leaves the relative phase ψ swinging between 45° and 135° for about 1,000 clocks, because in joint mode ψ is measured from Y decisions made with the reference less ψ, so a quarter-turn error in ψ confirms itself. The carrier recovery is bit exact, and the RTL before its joint sum took one more cycle, with one register added behind the carrier recovery, gives the same result bit for bit: the extra cycle moves the DD update of the small build by one block (j + 31 to j + 32) and so changes which seeds meet a slip at the entry. Over seeds 1 to 160 the test fails on 4 seeds (3 before the change, on other seeds). Holding ψ while joint mode comes on, or measuring it from each polarization's own reference, would change the joint-mode rule of the carrier recovery chapter and has not been tried. The test passes on seeds 1 to 4 at the test and large builds.
- The ingress testbench at 64 lanes (`make ingress-large`, outside CI) misses its jitter limit, 0.0041 symbol against 0.0040. The loop delay (35 beats) and gains match the linearized loop, but the expected jitter draws one noise value for both strobes of a Gardner term, so it understates the beat error (1.10·10^5 read from the integrator steps against 0.84·10^5; with one noise value per sample the expected jitter is 0.0031 and three runs read 0.0029 to 0.0031). Its deskew check reads 30.46 dB against 30.52 dB, because the expected value treats the ADC rounding as independent of the signal, while on the unskewed rail it follows the symbols (0.82 against 0.68 LSB²). The cubic Lagrange interpolator leaves no design margin. Both limits have been left as they are (timing error detector chapter, Pipeline and loop timing; ingress chapter, Verification).
- The carrier recovery unit testbench at 64 lanes (`make cpr-unit CPR_LANES=64`, outside CI) matches the model bit for bit in all 30 cases but fails 8 of them on their statistical checks: the four joint cases (symbol error rate 8e-3 to 1.2e-2 against 2e-3, the switch into joint mode never happening in the run), Eq. 3 at α 0.5 and 0.7 (+12 % and +11 %), and two grid cases. Its run lengths are set in cycles for the 4-lane recompute, so at 64 lanes up to 37 % of the checked V(k) come before the first table switch; that this explains the misses has not been confirmed. The top-level target (a) at the large build passes (+1.7 % to +3.8 %).
- Deviations from the wording of the requirements, each with its reason in the design overview. Tentative decisions are made from a feed-forward fourth-power reference and not from the carried-in DA reference, because the carried-in reference is at least one recursion latency old (0.32 rad of drift at 64 lanes at target (b), beyond the 16-QAM decision margin). A slip does not restart the carrier recovery's window: the slip unit corrects the quadrant of every symbol in flight, and a consistent rotation of r and m̃ leaves r·m̃* and so the window unchanged.
- Target (b) passes against the causal float chain model, but the model is slightly worse than the block (penalty −0.22 dB on seed 1 on the current RTL; −0.08, 0.00 and −0.08 dB on seeds 2 to 4 measured with the FOE state of 256 blocks). Above 18 dB a single carrier-recovery slip of the model that the block did not make doubles the model's count (1.7e-4 against 6e-5 at 20 dB on seeds 1 and 2), and over those two seeds the two slip about equally often. The model takes its ADC instants from the block's own timing loop, which its interpolator only follows (0.03 dB on seed 1). It runs the ingress loops ahead of its interpolator, follows a fixed acquisition schedule in place of lock detection and frame search, keeps its frequency-offset average across the entry to FOE, and has no deskew, singularity guard or weak-beat rule (design overview, Float chain model). At 64 lanes it has been run only on a synthetic signal (`make test-float`), not against the large build.
- The timing loop acquires with doubled proportional and quadrupled integral gain, a 7.6 ppm integrator step per slip, and a half-symbol pulse on the word while the strobes stay within about an eighth of a symbol of the eye edge (timing error detector chapter, Acquisition). `make ted-acquire` passes at every build on seeds 1 and 2, and with the sampling PLL lagging by 4 clocks, the limit the interface chapter states, but no larger sample has been run. A lag of 8 clocks was not taken as the limit because the large build then took up to 1,085 beats to lock on an earlier RTL, against a TIMING budget of 1,206 (interface chapter). A pulse with a detector gain above about 2.6 makes the acquiring loop unstable at the small and large builds (from the margin table, not simulated). The opening window does not set lock, which adds up to one window to target (c) at every build. The per-offset table of the pull-in sweep in the timing error detector chapter comes from a testbench that drew I and Q alike, since mended; only the pull-in ranges have been measured again.
- With one transmitted polarization off, the guard fires in every pass at the test build, never at the large build with the reset values (a pass holds about 970 blocks of blind adaptation against the 1,600 to 1,850 that the rows need to collapse), and at the small build, which lies between the two, 0 or 1 time per attempt on seeds 1 and 2 (acquisition chapter, Guard restarts). At the small and large builds each attempt then ends by a timeout, and the guard bound is exercised only with a longer FRAME timeout, which `make test-top-pol-off` sets in its second phase.
- Acquisition control bounds the guard restarts and the returns from DD to FRAME of each attempt (`ACQ_GUARD`, `ACQ_RETURNS`), so an attempt outside LOCKED ends within a bound of its timeouts (acquisition chapter, Attempt bound). That bound is checked in simulation only: its proof did not finish within 13 minutes, while the proof of the counts and visit lengths it rests on passes. A channel that locks and then keeps firing the guard still cycles through lock losses and relocks, because each entry to LOCKED starts a new attempt and a bound across attempts would run out on a long-lived link; `CNT_LOCK_LOSSES` and `CNT_RELOCKS` show it.
- Multipliers in the carrier recovery are above the plan, 4,533 at the large build against 3,840 (about 35 per lane and polarization against 30), after the joint sum's products were split in halves of ê to meet the clock. The rest are complex products in four-multiplier form (the two derotations and the joint mode). The ingress has 3,332 against a plan of 2,500.
- The adaptation delay line still bounds the carrier recovery latency at 105 clocks, against 91 at the large build. It keeps only the gradient's samples, 58 register-file macros at the large build.
- The monitor takes its beats at the frame unit's output, so pilots and preamble symbols are marked only while framed. Before frame lock every symbol counts as data. Its σp² and drift leave out the increments around the slips that the slip unit reports, but slips corrected by a preamble result, or made while slip correction is disabled, still disturb them, and σp² reads from 15 % below to 34 % above the channel's value at the top level, within its tolerance. The longest result delay, 460 + 128/`LANES` cycles, has been checked by derivation; the runs reached at most 485 of the test build's 492 cycles.
- 16-QAM at σp² 1e-3 reads 0.8 % to 1.4 % above the monitor test's σn² reference at the test build, within the tolerance; the cause has not been confirmed.
- The capture read-back proof's cover run reaches error-free reads only after a fill stopped by a software reset or in the clock of a trigger, because a whole fill (1,024 beats at four lanes) is deeper than the cover bound. Reads after a finished fill are checked in simulation only.
- The AGC floor bound of the ingress chapter covers every sequence of accepted settings, but not a change from a setting outside the accepted range, which only the unit testbench can make; its assertion is then switched off.
- The mutant draw script compares a mutated line bit by bit only where it is built from constants, casts, constant selects and concatenations. Any other line that keeps its value (a zero added, say) is refused only if its elaborated tree is unchanged.
