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
testbench (946 checks), run the carrier recovery unit testbench (29 cases)
and build the top-level model of the test build in `build/top` before a
short run with traffic. With `JOBS=2` on a shared 8-core machine these took
19 s, 72 s, 59 s and 209 s, most of the last in building the model.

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
planted fault of `dv/mutants/mutants.csv` against its test) and `make elab`
(synthesis elaboration of the three builds, refusing latches, loops, undriven
and multiply driven nets). `make test` runs the test suite alone, and a
test named under Known issues below counts as a known failure.
`.ci/run` installs what it needs, with its Python packages in a virtual
environment of its own, and calls `make ci`. On a clean clone it took 2,054 s
(34 minutes) on an 8-core machine shared with other jobs;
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
| Target (a) at the top level, equalizer bypassed: std of the phase error of every V(k) against the channel's phase (16-QAM, σp² = 1e-3, L = 10, 20 dB, 10^6 symbols per point and polarization) | α 0.5: 0.0575 rad (+4.9 %), α 0.7: 0.0553 (+4.0 %), α 0.9: 0.0617 (+2.8 %), α 1: 0.0673 (+2.0 %) on the worse polarization, against Eq. 3 (Eq. 1 at α = 1) of 0.0548, 0.0531, 0.0600, 0.0660 and a limit of 10 %. Seed 2 read +1.8 % to +5.0 % on the RTL before the FOE restart. Large build, seed 1: +1.7 % to +3.8 % on both polarizations | `make test-top-target-cpr`; large build in `make test-top-builds` |
| Target (a) on the carrier recovery alone (995k symbols per point) | +1.4 % to +4.5 % against Eq. 3 | `make cpr-unit-full` |
| Target (b), DP-16QAM, linewidth-symbol product 6.35e-5, offset-symbol product 5e-3, 16 to 21 dB, 1.08e6 block bits and 1.07e6 float-model bits per point, against the causal float chain model on the block's ADC samples | BER 1e-3 at 17.81 dB for the block and 18.03 dB for the float chain model, penalty −0.22 dB against a limit of 0.3 dB, on the current RTL. Seeds 2 to 4 (−0.08, 0.00 and −0.08 dB) and the small build (seed 1, −0.01 dB) were measured with the FOE state of 256 blocks and not again | `make test-top-target-ber` (`SEED=2` to `4`; small build with `TOP_FILELIST=rtl/mkb_small.f TOP_BUILD=build/top-small`) |
| Target (c), lock within 2^17 symbols from a random polarization rotation, rail skew up to 16 samples with a fraction and offset up to ±1/10 of the symbol rate, 20 seeds per modulation | 40 of 40 in time. From the first ADC beat: QPSK median 47,632 and worst 52,464 symbols, 16-QAM median 51,792 and worst 56,624 (from the first preamble 46,215 and 50,381, and 50,372 and 54,541). Small build 40 of 40 (QPSK median 56,704 and worst 62,336, 16-QAM 61,440 and 65,920); large build 40 of 40 (QPSK median 95,968 and worst 108,544, 16-QAM 97,568 and 106,432) | `make test-top-lock-time`, `make test-top-builds` |
| Target (d), slips corrected within two pilot periods, 1,000 slips of both polarizations per run at the SNR of BER 1e-3 with the impairments of target (b) | seed 1: QPSK at 9.80 dB 1,989 of 2,000 slip events (99.5 %), 16-QAM at 16.54 dB 1,997 of 2,000 (99.9 %). Seed 2: 1,994 and 1,994 of 2,000. Limit 99 %. Small build: 1,987 and 1,996 of 2,000; large build: 1,989 and 1,996 of 2,000 | `make test-top-slip-target-qpsk`, `make test-top-slip-target-qam16` |
| End-to-end BER with every channel impairment | QPSK at 11 dB 4.9e-4 against a limit of 1.42e-3, 16-QAM at 18 dB 6.0e-4 against 1.05e-3. On the RTL before the FOE restart, on seeds 2 to 4 the QPSK, 16-QAM, backpressure, hardware and software reset, gap, all-zero, relock and both front-end tests pass; the overflow test fails on seed 3 and the slips test on seed 2 (see Known issues) | `make test-top-qpsk`, `make test-top-qam16` (`SEED=2` to `4`) |
| Ingress (deskew, DC removal, Gram-Schmidt, AGC, loss of signal), timing error detector and loop (frequency word and lock flag in every clock), equalizer with its adaptation and singularity guard, frequency-offset unit, CPR (every V(k), V_J, decisions), frame, slip, demapper, gearbox: bit exact against their models at the top level | no differing beat, word, lock flag, status word, coefficient load or step in any top-level test. A tap fails on a beat without its partner on the other side and when it compared no beat in a run with traffic, and the 34 top-level tests pass with these checks on seed 1; the timing loop over 5.0 million clocks with 336 slip steps, 26 hang-up pulses and 4,612 lock windows | every `make test-top-*` |
| Small and large builds at the top level, every tap bit exact in every run (design review finding 9) | small build: QPSK, 16-QAM, slips, relock, backpressure, software reset, singularity, QPSK front-end, both monitor tests and the monitor offset test pass on seeds 1 to 4, `test-top-cpr-rewrite` and `test-top-pol-off` on their seeds, targets (c) and (d) pass; 16-QAM front-end fails 5 of 28 cases. Large build: QPSK (BER 3.6e-4 to 4.7e-4), 16-QAM (6.2e-4 to 7.5e-4), slips, relock, backpressure, singularity, QPSK front-end, both monitor tests pass on seeds 1 to 4 and software reset on seeds 1 to 3; `test-top-cpr-rewrite`, `test-top-pol-off` (seeds 1 and 2) and the monitor offset test pass; target (a) +1.7 % to +3.8 %, target (c) 40 of 40 (median 95,200, worst 108,544 symbols from the first ADC beat), target (d) 1,990 and 1,995 of 2,000; 16-QAM front-end fails 7 of 28 cases (see Known issues) | `make test-top-builds`, and the same models for the other cases |
| Timing loop leaving the eye edge with a hang-up pulse, QPSK at 11 dB, no clock offset, strobes on the edge at the enable | one pulse and clean traffic on seeds 1 to 4, word and lock flag bit exact; with a PLL lag of 4 clocks one pulse, BER 4.5e-4 on seed 1 | `make test-top-ted-edge` (`PLL_LAG=4`) |
| Timing loop model alone, closed through the PLL model, ±50 ppm from 0.3 symbol and 0 ppm from the eye edge, every build | lock held, strobes within 0.05 symbol, word within 2 ppm, one hang-up pulse in every edge run | `make test-model` |
| Every V(k) against the finite-window Eq. 2 sum, and bit exact against the model (α 0.25 to 1, L 1 to 32, joint mode at 0, 45, 90, 180°, rewrites under traffic) | 29 of 29 cases pass | `make test-cpr`; at the top level `make test-top-cpr-rewrite` |
| Joint mode from reset in 16-QAM with Y at 45° (design review case R2) | BER 4.7e-4 against 1.05e-3, every V(k) and V_J bit exact | `make test-top-joint-r2` |
| DD acquisition after each of the four preamble quadrants, and a slip during DD (design review finding 1); runs beyond the four quarter turns of the carrier, with new noise, until the preamble has set all four quadrants, because blind adaptation leaves the output phase free | no bit error in any run, adaptation error power 116 to 125 against a limit of 145; seed 1 took five runs (its third landed on quadrant 3), seeds 2 to 4 four | `make test-top-dd-quadrants` (`SEED=1` to `4`) |
| Both outputs driven onto one polarization (design review finding 2) | guard off: outputs correlate at 1.000; guard on: 0.025, lock after 75,508 symbols | `make test-top-singular` |
| Relock without reset after a polarization jump, an SNR drop, false preambles and all-zero input, with the lock-lost flag and an APB access in the first cycle after each recovery | all four relock, one superframe flagged lock lost in each | `make test-top-relock` |
| One transmitted polarization switched off, then on again (QPSK at 11 dB), with the reset values and, where a pass is too short for the guard (acquisition chapter, Guard restarts), a second off phase with a FRAME timeout of 8,000 clocks | test build: three attempts of 68,224 to 69,905 clocks, CMA 9,206 to 9,214 clocks per attempt against the bound of 18,441, 9 guard events, 8 accepted restarts and one `GUARD_LIMIT` per attempt (`CNT_GUARD_LIMIT` 3, `CNT_TIMEOUTS` 3, irq_o 2 clocks after each pulse), no output beat while off, lock 46,916 symbols after the return, BER 3.5e-4. Small build, seeds 1 and 2: 0 or 1 guard event per attempt with the reset values, each attempt ended by a timeout; 10 events, 8 restarts and one pulse per attempt in the second phase; lock after 33,936 to 89,056 symbols. Large build, seeds 1 and 2: attempts of 972 to 1,875 clocks with no guard event, each ended by a timeout; about 22,200 clocks, 12 events, 8 restarts and one pulse per attempt in the second phase; lock after 46,272 and 87,424 symbols (seed 1) | `make test-top-pol-off`; small and large builds from the `make test-top-builds` models |
| 45° polarization rotation at 11 and 16 dB | every case locks, at most 64,432 symbols | `make test-top-lock-rotation` |
| Acquisition with `ADAPT_BYPASS` set | locked after 35,312 symbols, QPSK BER 4.8e-4 | `make test-top-bypass` |
| Slips at the top level, 16-QAM at 18 dB, on each polarization, in joint mode, pilots in the first and last lane, a slip before a pilot, polarization swap | 24 of 24 slips; every back-end case passes | `make test-top-slips`, `make test-top-backend` |
| Slips corrected within two pilot periods, frame and slip units alone, 2e-3 symbol error rate | 467 of 468 | `make test-frame` |
| Carrier recovery slips, 16-QAM front-end case without skew or offset at 18 dB, block against the float model on the same input symbols | seeds 1 and 2, 1,400 locked superframes: block 38, float model 42, tail probability 0.71 against a limit of 0.01. Seeds 1 to 4, 2,000 superframes, on the RTL before the AGC acquisition step: block 52 (0.026 per superframe, 95 % interval 0.019 to 0.034), float model 49 (0.025, 0.018 to 0.032) | `make test-top-slip-rate`; `SLIP_RATE_SEEDS="1 2 3 4" SLIP_RATE_FRAMES=500` for the second |
| Monitor σn² against the additive noise of the symbols that each monitor window took, 15 and 20 dB, σp² 1e-3 and 1e-4, each window and its mean over both windows and polarizations, and the delay of each result against the monitor chapter's bound | every point passes on seeds 1 to 4 at the test, small and large builds. The mean reads −0.2 % to +0.5 % from its reference in QPSK and −0.3 % to +2.8 % in 16-QAM over the three builds, within the test's tolerance, which is about 3 % at the test build and wider at the small and large builds, whose windows give fewer samples (12.5 % at the large build); the largest result delay at the test build was 485 cycles against 492 | `make test-top-monitor-qpsk`, `make test-top-monitor-qam16`; small and large builds from the `make test-top-builds` models |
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
| Whole block at 575 MHz, slow corner, by the synthesis layout estimate | test build +36 ps (1,512,406 cells, 235,325 µm²), small build +8 ps (3,592,755 cells, 559,943 µm²), both on the current RTL | `make synth SYNTH_BUILD=test`, `make synth SYNTH_BUILD=small` |
| Large top with the ingress, equalizer, adaptation, carrier recovery, frequency-offset, demapper and frame units as black boxes, one software-reset copy per unit | +39 ps by the layout estimate, on the timing detector's eye-contrast sum, on the RTL before the settings commit, the guard bound, the I/Q acquisition step and the monitor split; 554,930 cells outside the boxes, 1,882,578 µm² with them (box areas from earlier unit runs) | `make synth-boxed SYNTH_BUILD=large BOXED_TOP=mkb_top BOXES="mkb_ingress mkb_mimo_eq mkb_eq_adapt mkb_cpr mkb_foe mkb_demap mkb_frame"` with `BOX_AREAS` |
| Real multipliers at the large build | equalizer 15,360, adaptation 4,549, carrier recovery 4,277 (about 33 per lane and polarization, was 39), ingress 3,332, frequency offset 1,156, 30,006 in all | `make multipliers SYNTH_BUILD=large` |
| Gate level: QPSK on the synthesized test-build netlist, stream port against the model's stream recorded by a passing RTL run | 23,668 of 23,668 clocks and 4,825 beats equal, BER 4.73e-4, on the netlist of the current RTL | `make gate-top-qpsk-cross` (outside CI) |
| Gate level: control outputs of the test-build netlist of the current RTL started from unknown values, in the last clock of reset and 218 clocks after it | tvalid, tlast, pready, pslverr, irq_o and the PLL word known, ID read as in the register map | `make gate-reset-x` (outside CI) |
| Layout of each unit at the test build to the routed design, timed at the slow and fast corners, and the routed netlist proved equal to the RTL | 35 units and parts, the delay line (depth 128, 10 macros), the tentative pass and phasor whole, and the gradient and update at a reduced size of 3 taps, routed with no DRC violation, every routed netlist equivalent. On the current RTL the register file (+344.7 ps at WC), acquisition control (+232.2), the ingress loops (+143.4), the monitor's phase unit (+157.4) and accumulator (+204.4) and its glue (+158.3) were laid out again and pass, each with its routed netlist equivalent. The six parts laid out again in the run before that pass (`mkb_eq_guard` +139.6 ps, `mkb_cpr_alpha_table` +177.7, `mkb_cpr_normalize` +121.8, `mkb_cpr_hold` +984.6, `mkb_cpr_unwrap` +347.6, `mkb_cpr_fourth` +71.6 ps at WC), and the glue of all six split units passes, the carrier recovery's by a check in two steps (RTL against the synthesized netlist, then that netlist against the routed glue); per unit in `doc/implementation.rst` | `make pnr` |

## Release status

This tree is not release 1.0. Every feature of the requirements is in the RTL and compared bit exact at the top level of every build, but the release gate does not hold, for these reasons, each detailed under Known issues:

- The large build, the product, has not been synthesized whole, and its carrier-recovery phasor misses 575 MHz by 23 ps in a part run.
- The layout covers the units and parts at the test build, one at a time; no build has been laid out whole, and `make pnr` has not been run in one invocation.
- At the large build, 16-QAM front-end cases at offsets of ±1/10 and ±1/8 miss their BER limit on every seed, from a residual of the frequency-offset step and an excess that grows with the offset ahead of the frequency-offset unit, which has not been located.
- The ingress testbench at 64 lanes misses its jitter limit by 0.0001 symbol.

## Known issues

Tests that fail today stay in `make test` and are listed here; the test runner reports them as known failures.

- Timing at 575 MHz by the synthesis layout estimate (`doc/implementation.rst`). The whole test build meets the clock by 36 ps on the current RTL (`make synth SYNTH_BUILD=test`) and the whole small build by 8 ps (`make synth SYNTH_BUILD=small`, 3,592,755 cells, peak 11.0 GB). The large build has not been synthesized whole: the small build alone peaked at 11 GB, and the large one is about four times its size, beyond the 24 GiB of the machines. Its parts have been run instead. The tentative pass meets by 3 ps at the large build with every CORDIC instance kept in its hierarchy (`make synth-part-mkb_cpr_tentative SYNTH_BUILD=large`, was −95 ps), and the phasor misses by 23 ps on a product of the joint sum fed by a copy of ê (`make synth-part-mkb_cpr_phasor SYNTH_BUILD=large`). A third try at the phasor with one copy of ê per lane in place of one per two lanes missed by 92 ps, on a path from the recursion's output, and was not kept. The large top with its largest units as black boxes met by 39 ps on the RTL before the settings commit, the guard and return bounds, the I/Q schedule and the monitor's move to the frame output (`make synth-boxed`), and has not been run again. After these attempts the misses stand with their best figures.
- `make pnr` lays out the units of up to 40,000 cells at the test build whole and the larger ones by part. The adaptation's gradient and update run at a reduced size set for the layout alone (3 taps against 15, with 2 and 4 gradient lanes against 4, still about 42,000 cells), and the carrier recovery's tentative pass and phasor run whole. The glue of each split unit runs with its parts cut out as black boxes, so paths across a part's ports are timed against the port delays of the constraints and not in place. Every unit, part and glue of `make pnr` has been laid out on the current RTL and passes, each by its own `make pnr-UNIT` run (the register file, acquisition control, the ingress loops and the monitor's parts and glue again after this release cycle's last changes), but the whole target has not been run in one invocation, and no layout exists of a whole build.
- 16-QAM front-end cases at the large build (`make test-top-builds`, seeds 1 to 4): 7 of 28 cases fail (110 to 211 errors against 100 in 95,232 bits): seed 1 at −1/8, seed 2 with skew, at +1/10 and at +1/8, seeds 3 and 4 at −1/10. The strong I/Q imbalance case passes on every seed (56 to 95 errors). On the RTL before the I/Q schedule the causes were separated for the offset cases: the frequency-offset step at the entry to LOCKED was up to 1,034 NCO units from the offset, a residual that lasts through the case, and forcing the exact step still left 87 to 117 errors at those offsets against 58 to 66 without offset, which also remained with DD adaptation off and is absent at the test build. Something ahead of the frequency-offset unit therefore depends on the offset at 64 lanes; it has not been located. On that RTL the failing cases at −1/10 of seeds 3 and 4 and at +1/8 of seed 2 each held one carrier slip (82 to 106 bits in one beat). On the current RTL seed 2 also fails its skew case (185 errors), in a run with 5 carrier slips; it has not been traced.
- The 16-QAM front-end cases at 18 dB fail whenever a carrier slip falls in a case's three superframes, because a corrected slip costs about 84 bits against a limit of 100 in 95,232. The carrier recovery slips about once per 37 locked superframes at 18 dB at the test build (38 in 1,400 over seeds 1 and 2, float model 42 on the same input symbols, `make test-top-slip-rate`). The rate belongs to the algorithm at 18 dB and not to the fixed-point design, and the requirements give no slip-rate target. `test-top-frontend-qam16` passes on seed 1 at the test build. At the small build 1, 1, 1 and 2 of the 7 cases of seeds 1 to 4 fail, with 139 to 159 errors each; they were not traced to slips case by case on this RTL. At the large build `test-top-sw-reset` fails on seed 4 (138 errors in 101,888 bits, 91 of them in one superframe after the software reset, with one carrier slip in the run). At the test build `test-top-overflow` failed on seed 3 and `test-top-slips` on seed 2 when last run on seeds 2 to 4; `make test` runs seed 1, which passes.
- The ingress testbench at 64 lanes (`make ingress-large`, outside CI) misses its jitter limit of 0.0040 symbol with 0.0041 on its seed (0.0029 and 0.0035 on two other seeds, against 0.0024 from the linear model of the timing loop), with the I/Q loops held at their reset values as well as with their acquisition schedule, so the excess belongs to the timing loop at 64 lanes. Its deskew check measures 30.5 dB against its limit of 30.5 dB in a case that freezes every loop. These misses stand after two attempts.
- Deviations from the wording of the requirements, each with its reason in the design overview. Tentative decisions are made from a feed-forward fourth-power reference and not from the carried-in DA reference, because the carried-in reference is at least one recursion latency old (0.32 rad of drift at 64 lanes at target (b), beyond the 16-QAM decision margin). A slip does not restart the carrier recovery's window: the slip unit corrects the quadrant of every symbol in flight, and a consistent rotation of r and m̃ leaves r·m̃* and so the window unchanged.
- Target (b) passes against the causal float chain model, but the model is slightly worse than the block (penalty −0.22 dB on seed 1 on the current RTL; −0.08, 0.00 and −0.08 dB on seeds 2 to 4 measured with the FOE state of 256 blocks). Above 18 dB a single carrier-recovery slip of the model that the block did not make doubles the model's count (1.7e-4 against 6e-5 at 20 dB on seeds 1 and 2), and over those two seeds the two slip about equally often. The model takes its ADC instants from the block's own timing loop, which its interpolator only follows (0.03 dB on seed 1). It runs the ingress loops ahead of its interpolator, follows a fixed acquisition schedule in place of lock detection and frame search, keeps its frequency-offset average across the entry to FOE, and has no deskew, singularity guard or weak-beat rule (design overview, Float chain model). At 64 lanes it has been run only on a synthetic signal (`make test-float`), not against the large build.
- The timing loop acquires with doubled proportional and quadrupled integral gain, a 7.6 ppm integrator step per slip, and a half-symbol pulse on the word while the strobes stay within about an eighth of a symbol of the eye edge (timing error detector chapter, Acquisition). `make ted-acquire` passes at every build on seeds 1 and 2, and with the sampling PLL lagging by 4 clocks, the limit the interface chapter states, but no larger sample has been run. A lag of 8 clocks was not taken as the limit because the phase margin falls to 7°. A pulse with a detector gain above about 2.6 makes the acquiring loop unstable at the small and large builds (from the margin table, not simulated). The opening window does not set lock, which adds up to one window to target (c) at every build. The per-offset table of the pull-in sweep in the timing error detector chapter comes from a testbench that drew I and Q alike, since mended; only the pull-in ranges have been measured again.
- With one transmitted polarization off, the guard fires in every pass at the test build, never at the large build with the reset values (a pass holds about 970 blocks of blind adaptation against the 1,600 to 1,850 that the rows need to collapse), and at the small build, which lies between the two, 0 or 1 time per attempt on seeds 1 and 2 (acquisition chapter, Guard restarts). At the small and large builds each attempt then ends by a timeout, and the guard bound is exercised only with a longer FRAME timeout, which `make test-top-pol-off` sets in its second phase.
- Acquisition control bounds the guard restarts and the returns from DD to FRAME of each attempt (`ACQ_GUARD`, `ACQ_RETURNS`), so an attempt outside LOCKED ends within a bound of its timeouts (acquisition chapter, Attempt bound). That bound is checked in simulation only: its proof did not finish within 13 minutes, while the proof of the counts and visit lengths it rests on passes. No top-level test drives DD and FRAME in turn: in the runs tried, DD lost the lock but FRAME did not regain it. A channel that locks and then keeps firing the guard still cycles through lock losses and relocks, because each entry to LOCKED starts a new attempt and a bound across attempts would run out on a long-lived link; `CNT_LOCK_LOSSES` and `CNT_RELOCKS` show it.
- Multipliers in the carrier recovery are above the plan, 4,277 at the large build against 3,840 (about 33 per lane and polarization against 30). The rest are complex products in four-multiplier form (the two derotations and the joint mode). The ingress has 3,332 against a plan of 2,500.
- The adaptation delay line still bounds the carrier recovery latency at 105 clocks. It keeps only the gradient's samples, 58 register-file macros at the large build.
- The monitor takes its beats at the frame unit's output, so pilots and preamble symbols are marked only while framed. Before frame lock every symbol counts as data. Its σp² and drift leave out the increments around the slips that the slip unit reports, but slips corrected by a preamble result, or made while slip correction is disabled, still disturb them, and σp² reads from 15 % below to 34 % above the channel's value at the top level, within its tolerance. The longest result delay, 460 + 128/`LANES` cycles, has been checked by derivation; the runs reached at most 485 of the test build's 492 cycles.
- The monitor test's σn² reference is taken over each window's own symbols, and a harness fault that moved the sample lane to lane 0 changed the references by 0.1 % to 0.35 % only, so it was not caught. 16-QAM at σp² 1e-3 reads 0.8 % to 1.4 % above that reference at the test build, within the tolerance; the cause has not been confirmed.
- The capture read-back proof's cover run reaches error-free reads only after a fill stopped by a software reset or in the clock of a trigger, because a whole fill (1,024 beats at four lanes) is deeper than the cover bound. Reads after a finished fill are checked in simulation only.
- The top-level harness compares every unit bit for bit but acquisition control, whose tap only traces its states; acquisition control is compared against its model in its unit testbench and the proofs. The scoreboard's reference path is unused.
- The AGC floor bound of the ingress chapter covers every sequence of accepted settings, but not a change from a setting outside the accepted range, which only the unit testbench can make; its assertion is then switched off.
- The mutant draw script compares a mutated line bit by bit only where it is built from constants, casts, constant selects and concatenations. Any other line that keeps its value (a zero added, say) is refused only if its elaborated tree is unchanged.
