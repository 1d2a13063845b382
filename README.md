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
- Equalizer adaptation by CMA, radius-directed and decision-directed LMS, with the DD error rotated back through the CPR phasor, the recorded quadrant and the NCO phase; power-of-two leakage; a CMA seed made of the half-band filter shifted to the carrier offset, estimated over the TIMING state from the lag-one autocorrelation of the equalizer input, in the one of three polarization orientations (diagonal, real or complex 45° rotation) whose output has the smallest fourth moment over its squared power in TIMING, turned to the next orientation on each failed attempt; a singularity guard that re-seeds the Y row from the X row when both outputs converge to one polarization; every rewrite of the taps drops the blocks filtered with an earlier bank; a delay line in 1R1W RAM that keeps only the gradient's samples.
- Feed-forward fourth-power frequency-offset estimator over the QPSK-like rings, its average restarted on entry to the FOE state of acquisition, 20-bit parallel NCO, derotation of every lane.
- Forgetting-factor DA ML carrier recovery: feed-forward tentative reference that holds its angle over a window with no ring symbol, alpha-weighted parallel prefix scan, look-ahead block recursion, reciprocal square root normalization, per polarization or joint (the quarter turn of the relative phase taken from each polarization's own reference and its average updated only within 45° of itself, so a quadrant error cannot confirm itself), every output registered, double-buffered alpha-power table switched at a superframe start.
- Preamble correlator for frame lock, quadrant and polarization swap; pilot-based slip correction of in-flight symbols. A new `MODULATION` takes effect at a superframe start at the equalizer output and travels in the metadata of every beat.
- Max-log LLRs for Gray QPSK and 16-QAM, 6-bit saturated, sign always equal to the decision.
- Gearbox with pilot removal and compaction, 8-beat skid buffer with a reserved closing entry; every superframe ends with tlast, an aborted one with tlast and the abort flag.
- Acquisition control from loss of signal through CMA, frequency offset, RDE (16-QAM), frame and DD to lock, with per-state timeouts, bounds on the singularity-guard restarts and on the returns from DD to FRAME of each attempt, a failed attempt when the first pilot window of a lock fails, a restart of the timing loop at every timeout taken with it out of lock, a DD state that lasts until its updates have reached the taps, manual mode and relock without reset; a lock-lost flag on the output beats; monitor with EVM, SNR, noise variance, LLR scale, phase-error variance, residual offset, phase-noise and additive-noise estimates with the L and α they imply, and SNR and phase-variance interrupts; 4,096-symbol capture buffer in SRAM.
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
passed in 2,763 s (46 minutes) on an 8-core machine shared with layout, synthesis and simulation jobs, and it needs a few GB of free disk for its build folders;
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
| Target (a) at the top level, equalizer bypassed: std of the phase error of every V(k) against the channel's phase (16-QAM, σp² = 1e-3, L = 10, 20 dB, 10^6 symbols per point and polarization) | α 0.5: 0.0575 rad (+5.0 %), α 0.7: 0.0553 (+4.0 %), α 0.9: 0.0617 (+2.8 %), α 1: 0.0673 (+2.0 %) on the worse polarization, against Eq. 3 (Eq. 1 at α = 1) of 0.0548, 0.0531, 0.0600, 0.0660 and a limit of 10 %. Large build, seed 1: +1.7 % to +3.9 % on both polarizations | `make test-top-target-cpr`; large build in `make test-top-builds` |
| Target (a) on the carrier recovery alone (995k symbols per point) | +1.4 % to +4.5 % against Eq. 3 | `make cpr-unit-full` |
| Target (b), DP-16QAM, linewidth-symbol product 6.35e-5, offset-symbol product 5e-3, 16 to 21 dB, 1.08e6 block bits and 1.07e6 float-model bits per point, against the causal float chain model on the block's ADC samples | BER 1e-3 at 17.79 dB for the block and 18.10 dB for the float chain model, which now starts CMA from the shifted seed as the block does, penalty −0.30 dB against a limit of 0.3 dB, on seed 1. Seeds 2 to 4 and the small build were measured on earlier RTL and not again | `make test-top-target-ber` (`SEED=2` to `4`; small build with `TOP_FILELIST=rtl/mkb_small.f TOP_BUILD=build/top-small`) |
| Target (c), lock within 2^17 symbols from a random polarization rotation, rail skew up to 16 samples with a fraction and offset up to ±1/10 of the symbol rate, 20 seeds per modulation | 40 of 40 in time, with DD lasting until its updates have reached the taps. From the first ADC beat: QPSK median 48,880 and worst 54,320 symbols, 16-QAM median 53,040 and worst 58,480 (from the first preamble 46,937 and 51,099, and 51,098 and 55,259). Small build 40 of 40 (QPSK median 59,552 and worst 64,512, 16-QAM 63,776 and 68,096, measured again on the current RTL); large build, seed 1, 40 of 40 (QPSK median 113,280 and worst 120,064, 16-QAM 114,528 and 122,496; from the first preamble worst 116,869 and 120,988) | `make test-top-lock-time`, `make test-top-builds` |
| Target (d), slips corrected within two pilot periods, 1,000 slips of both polarizations per run at the SNR of BER 1e-3 with the impairments of target (b) | seed 1: QPSK at 9.80 dB 1,989 of 2,000 slip events (99.5 %), 16-QAM at 16.54 dB 1,994 of 2,000 (99.7 %), limit 99 %. Small build: 1,988 and 1,996 of 2,000; large build: 1,990 and 1,995 of 2,000 | `make test-top-slip-target-qpsk`, `make test-top-slip-target-qam16` |
| End-to-end BER with every channel impairment | QPSK at 11 dB 4.9e-4 against a limit of 1.42e-3, 16-QAM at 18 dB 6.2e-4 against 1.05e-3, each 16-QAM case counted on the bits outside the correction window of each carrier slip (design overview, Bit errors and carrier slips). The test build's seed 4 slip in superframe 30 is now left out in its window, and the hardware reset, gap and software reset tests pass on it | `make test-top-qpsk`, `make test-top-qam16` (`SEED=2` to `4`) |
| Ingress (deskew, DC removal, Gram-Schmidt, AGC, loss of signal), timing error detector and loop (frequency word and lock flag in every clock), equalizer with its adaptation and singularity guard, frequency-offset unit, CPR (every V(k), V_J, decisions), frame, slip, demapper, gearbox: bit exact against their models at the top level | no differing beat, word, lock flag, status word, coefficient load or step in any top-level test. A tap fails on a beat without its partner on the other side and when it compared no beat in a run with traffic, and the 35 top-level tests pass with these checks on seed 1; the timing loop over 5.0 million clocks with 336 slip steps, 26 hang-up pulses and 4,612 lock windows | every `make test-top-*` |
| Small and large builds at the top level, every tap bit exact in every run, acquisition control included (design review finding 9) | current RTL, one model per build, 103 large-build runs and 39 small-build runs, every one passing. Large build, seeds 1 to 4: QPSK, 16-QAM, slips, relock, backpressure, software and hardware reset, QPSK and 16-QAM front-end, the 45° lock, the singularity test, joint mode (`test-top-joint-r2`, `test-top-joint-entry-y-slip`), `MODULATION` rewrites, the back-end cases, capture, ingress ranges, the middle-ring bursts, the timing restart, the polarization return and the DD settling with polarization-dependent loss; seed 1: target (a), target (c), target (d) in both modulations, α and L rewrite, DD quadrants, DD returns, gap, `test-top-pol-off`, the three monitor tests, LOS, all-zero input, overflow, bypass, the 45° rotation, smoke and the edge case. Small build, seeds 1 to 4: singularity, joint mode, `MODULATION` rewrites, ingress ranges, timing restart and DD settling; seed 1: QPSK, 16-QAM, slips, relock, software reset, LOS, capture, the back-end cases, the 45° lock, the polarization return and target (c). The figures of earlier RTL, for example the large build's 16-QAM front-end cases at 44 to 96 errors against 100, were not measured again | `make test-top-builds`, and the same models for the other cases |
| 16-QAM on a clean channel (35 dB, no phase noise or offset, step forced to 20 NCO units) whose payload holds bursts of 20 middle-ring symbols every 263 symbols from symbol 1,000, so that fourth-power windows are empty | no bit error and no slip in 8 superframes (12 at the large build) on seeds 1 to 4 at the test, small and large builds; the RTL that took θ from the angle of an empty sum gave 362 to 575 errors and up to two slips per run at the test build | `make test-top-qam16-middle-bursts` |
| `MODULATION` rewritten in LOCKED twelve times, three superframes apart (four at the small build, six at the large), QPSK at 30 dB with random rotation and offset within ±0.02, the far end switching at the superframe the interface chapter gives | every superframe whole in one modulation, each rewrite changing it once, no zero LLR, every LLR sign equal to its decision and no bit error in superframes sent and packed alike, on seeds 1 to 4 at the test, small and large builds, the first superframe in the new modulation being the one predicted for every rewrite. A write that would complete within a few beats of the frame unit's superframe boundary is moved past it, because a write in the clock of the boundary waits for the next one (interface chapter, Simultaneous requests). The RTL that fed the setting to each unit undelayed failed every seed at the test build with 492 to 504 zero LLRs and a misplaced tag | `make test-top-modulation` |
| Ingress loops driven to their ends in manual TIMING, then loss of signal and a clean QPSK channel at 22 dB (the ingress loops restart in LOS) | lock within 2^17 symbols of the clean channel's first preamble on seeds 1 to 4 at every build: 42,774 to 51,066 symbols at the test build, 54,066 to 62,366 at the small build and 112,542 to 116,718 at the large build. The RTL that only froze the ingress loops in LOS failed seeds 1 and 3 at the small build and 1, 2 and 4 at the large build, where the AGC gain stood at 27.8 against the channel's 4.56 when LOS ended and the timing loop's first acquisition failed | `make test-top-timing-restart` |
| Transmitted Y off for 6,000 clocks at the large build (the same symbols at every build), several attempts ending by timeouts, then on again, QPSK at 11 dB, four channels per seed | every channel locks within one superframe plus 2^17 symbols of the end of the attempt that the return meets, without a reset, on seeds 1 to 4 at the test, small and large builds. On the RTL whose reseed left the blocks in flight to update the new seed, channel 12 (seed 3) at the large build did not lock, with `CNT_SINGULAR` rising from 3 to 36 | `make test-top-pol-return` |
| DD until its updates have reached the taps: six 16-QAM acquisitions at 35 dB with offsets within ±0.05 (no bit error in the first three superframes after LOCKED), then four channels with 2.5 dB of polarization-dependent loss between two random rotations and 0.3 symbol of DGD on two of them (no bit error from the fourth superframe after LOCKED for 16) | passes at the test, small and large builds on seeds 1 to 4, every channel with both polarizations at the full-scale `MON_SNR`; the channels with loss lock after 59,632 to 68,208 symbols from their software reset at the small build and 89,088 to 134,464 at the large build (seed 2 channel 1 the latest, as before the seed comparison at equal power) | `make test-top-dd-settle` |
| Monitor phase statistics with symbols of exactly zero at its input (whole zero beats, and single zeros in lanes 0 and 1 and 256 symbols before a nonzero one) | kept φ and increment counts equal to the reference, `phase_var`, `sigma_p` and `residual_offset` within their tolerances; the RTL that formed samples from zero vectors failed 18 of 594 checks | `make test-monitor` |
| Timing loop leaving the eye edge with a hang-up pulse, QPSK at 11 dB, no clock offset, strobes on the edge at the enable | one pulse and clean traffic on seeds 1 to 4, word and lock flag bit exact; with a PLL lag of 4 clocks one pulse, BER 4.5e-4 on seed 1 | `make test-top-ted-edge` (`PLL_LAG=4`) |
| Timing loop model alone, closed through the PLL model, ±50 ppm from 0.3 symbol and 0 ppm from the eye edge, every build | lock held, strobes within 0.05 symbol, word within 2 ppm, one hang-up pulse in every edge run | `make test-model` |
| Every V(k) against the finite-window Eq. 2 sum, and bit exact against the model (α 0.25 to 1, L 1 to 32, joint mode at 0, 45, 90, 180°, rewrites under traffic) | 30 of 30 cases pass, among them one that switches tables in lane 43 modulo the lane count; the statistical runs are set in symbols and start from the table switch that applies the setting under test. At 64 lanes (`make cpr-unit CPR_LANES=64`) every case is bit exact and 29 of 30 pass: the joint cases reach symbol error rates of 0 to 8.8e-4 against 2e-3 and Eq. 3 reads +0.5 % to +5.2 %; the grid case at α 0.9, L 1 fails its own sensitivity check (see Known issues) | `make test-cpr`; at the top level `make test-top-cpr-rewrite` |
| Joint mode from reset in 16-QAM with Y at 45° (design review case R2), and a Y slip placed a few blocks before the entry to joint mode | `test-top-joint-r2`: every V(k) and V_J bit exact; passes on seeds 1 to 4 at every build and on seeds 1 to 160 at the small build (two of them, 6 and 84, with one slip of the joint reference left out in its window; 4 of 160 failed under the earlier joint rule). `test-top-joint-entry-y-slip`, with DD lengthened by the case to one block less than a whole number of superframes (two at the test and small builds, six at the large): the placed slip confirmed 35 to 63 symbols after the jump and the relative phase within 5.1° of its level afterwards; passes on seeds 1 to 8 at the test build (BER 3.6e-4 to 5.0e-4) and 1 to 8 at the small build (4.5e-4 to 6.3e-4), small seed 4 with a natural Y slip before the ramp taken into the level, and on seeds 1 to 4 at the large build (confirmed 10 to 32 symbols after the jump, within 4.8°, BER 4.1e-4 to 7.3e-4); failed on the earlier rule | `make test-top-joint-r2`, `make test-top-joint-entry-y-slip` |
| Lock on a channel at 45°, where the diagonal seed sits at the saddle of the CMA cost (16-QAM at 18 dB, fixed Jones matrix) | the orientation chosen over TIMING separates it in the first attempt at every build, seeds 1 to 4: lock held from 52,912 to 56,112 (test), 61,824 to 64,640 (small) and 93,440 to 107,200 symbols (large, 156,736 to 173,760 with a second attempt before the choice), BER 6.3e-4 to 7.9e-4, before the seed comparison at equal power. With it, seed 1: lock held from 56,816 symbols at the test build and 110,144 at the large build, BER 6.0e-4 and 5.4e-4 | `make test-top-lock-45-degrees` |
| Lock on 150 random channels per build, 4 superframes each, 16-QAM at 18 dB (slip-rate harness from lock) | every channel locked in its first attempt: worst 57,904 (test), 66,496 (small) and 107,584 symbols (large, median 93,888), no lock loss, at most 2 slips per channel; the chosen orientation was the channel's best in 137 to 139 of 150, and the 11 channels near 45° that had not separated at the large build before took the real or complex orientation. On the RTL before the guard and early-loss changes of the acquisition chapter | `+test=slip_rate +settle=0 +frames=4`, seeds 1 to 150 |
| Lock from the start and after it, large build, slip-rate harness on channels 101 to 140 at carrier offsets 0 and ±1/10 (16-QAM at 18 dB, 8 superframes recorded from lock) | 120 of 120 runs locked in their first attempt, 80,512 to 105,920 symbols from the first ADC beat, with no lock loss or relock after it; channel 114, whose step had left its value during RDE and which then lost lock every two superframes with the diagonal seed, locks at every offset. The float chain model was not run on these records; the block lost lock in none | `+test=slip_rate +settle=0 +frames=8 +offset=` (`0`, `0.1`, `-0.1`), seeds 101 to 140 |
| DD acquisition after each of the four preamble quadrants, and a slip during DD (design review finding 1); runs beyond the four quarter turns of the carrier, with new noise, until the preamble has set all four quadrants, because blind adaptation leaves the output phase free | no bit error in any run, adaptation error power 116 to 125 against a limit of 145; seed 1 took five runs (its third landed on quadrant 3), seeds 2 to 4 four | `make test-top-dd-quadrants` (`SEED=1` to `4`) |
| Both outputs driven onto one polarization (design review finding 2): the channel turns to a 45° rotation each time a shifted seed is written, so that the chosen seed converges both rows to one polarization | guard off: outputs correlate at 1.000 at the test and small builds and 0.994 to 0.996 at the large build; guard on: one accepted guard restart before lock in every run, outputs at 0.025 to 0.035, 0.026 to 0.050 and 0.032 to 0.062 after lock, and lock after 51,312 to 54,000, 66,816 to 69,504 and 122,624 to 133,696 symbols from the first ADC beat at the test, small and large builds, seeds 1 to 4. The lock budget is 2^17 symbols for the pass that locks, with the clocks of the pass that the restart cut short added: 5,288 to 5,908, 11,472 to 11,744 and 22,912 to 24,576 symbols, so the large build locked 99,712 to 110,016 symbols into its budget | `make test-top-singular` |
| Relock without reset after a polarization jump, an SNR drop, false preambles and all-zero input, with the lock-lost flag and an APB access in the first cycle after each recovery | all four relock, one superframe flagged lock lost in each | `make test-top-relock` |
| Acquisition control against a model written from the acquisition chapter, in every top-level test: state, every command (reseed, row swap, frequency-offset restart, freezes, adaptation mode, search, lock) and every status pulse in every clock, on the unit's inputs, each of which another tap compares bit exact | no differing clock in the 35 top-level tests on seed 1 at the test build, nor in the runs of the small and large builds below | every `make test-top-*` |
| DD and FRAME in turn: preambles with random signs in every DD visit drop the frame lock, with `ACQ_RETURNS` at 2 | two returns to FRAME with the lock regained, the third loss to TIMING with a reseed and one `return_limit` pulse, `STATUS` bit 17, irq_o two clocks later and `CNT_RETURN_LIMIT` 1 equal to the model, then one return and lock in the next attempt; seeds 1 to 4 pass at the test, small and large builds (BER 2.5e-4 to 7.2e-4 against 1.42e-3) | `make test-top-dd-returns` |
| One transmitted polarization switched off, then on again (QPSK at 11 dB), with the reset values and, where a pass is too short for the guard (acquisition chapter, Guard restarts), a second off phase with a FRAME timeout of 8,000 clocks | test build: three attempts of 68,224 to 69,905 clocks, CMA 9,206 to 9,214 clocks per attempt against the bound of 18,441, 9 guard events, 8 accepted restarts and one `GUARD_LIMIT` per attempt (`CNT_GUARD_LIMIT` 3, `CNT_TIMEOUTS` 3, irq_o 2 clocks after each pulse), no output beat while off, lock 46,916 symbols after the return, BER 3.5e-4. Small build, seeds 1 and 2: 0 or 1 guard event per attempt with the reset values, each attempt ended by a timeout; 10 events, 8 restarts and one pulse per attempt in the second phase; lock after 33,936 to 89,056 symbols. Large build, seeds 1 and 2: attempts of 972 to 1,875 clocks with no guard event, each ended by a timeout; about 22,200 clocks, 12 events, 8 restarts and one pulse per attempt in the second phase; lock after 46,272 and 87,424 symbols (seed 1) | `make test-top-pol-off`; small and large builds from the `make test-top-builds` models |
| 45° polarization rotation at 11 and 16 dB | every case locks, at most 64,432 symbols | `make test-top-lock-rotation` |
| Acquisition with `ADAPT_BYPASS` set | locked after 35,312 symbols, QPSK BER 4.8e-4 | `make test-top-bypass` |
| Slips at the top level, 16-QAM at 18 dB, on each polarization, in joint mode, pilots in the first and last lane, a slip before a pilot, polarization swap; a natural carrier slip corrected within two pilot periods has its window left out of an injected slip's check window | 24 of 24 slips on seeds 1 to 4 at every build and on seeds 1 to 16 at the large build (two natural slips left out, on seeds 2 and 15); every back-end case passes at every build on seeds 1 to 4, with superframes in lanes 0 and 3 (test), 0 and 15 (small) and 0 and 63 (large), each case's ADC start set from the lane of the case before it | `make test-top-slips`, `make test-top-backend` |
| Slips corrected within two pilot periods, frame and slip units alone, 2e-3 symbol error rate | 467 of 468 | `make test-frame` |
| Carrier recovery slips, 16-QAM front-end case without skew or offset at 18 dB, block against the float model on the same input symbols | large build, seeds 1 and 2, 1,400 locked superframes, on the RTL with the shifted seed before the seed orientation: block 36 (0.026 per superframe, 95 % interval 0.018 to 0.036), float model 38 (0.027, 0.019 to 0.037), tail probability 0.64 against a limit of 0.01, and the slip unit confirmed all 36 by pilots. Test build, seeds 1 and 2, on the RTL before this round: block 41, float model 48, tail probability 0.80 | `make test-top-slip-rate`; large build with `TOP_FILELIST=rtl/mkb_large.f TOP_BUILD=build/top-large` |
| Monitor σn² against the additive noise of the symbols that each monitor window took, 15 and 20 dB, σp² 1e-3 and 1e-4, each window and its mean over both windows and polarizations, and the delay of each result against the monitor chapter's bound | every point passes on seeds 1 to 4 at the test, small and large builds. The mean reads −0.2 % to +0.5 % from its reference in QPSK and −0.3 % to +2.8 % in 16-QAM over the three builds, within the test's tolerance, which is about 3 % at the test build and wider at the small and large builds, whose windows give fewer samples (12.5 % at the large build); the largest result delay at the test build was 485 cycles against 492 | `make test-top-monitor-qpsk`, `make test-top-monitor-qam16`; small and large builds from the `make test-top-builds` models |
| Monitor `noise_var`, `evm`, `snr`, `llr_scale` and `sigma_n` of every window and polarization, bit exact against a reference built from the symbols, decisions and sample lanes at the monitor input | every code equal on seeds 1 to 4 at the test, small and large builds (80 per run, 40 in the offset test). A copy of the RTL whose phase unit samples lane 0, a deliberate test bug, fails both monitor tests on seeds 1 to 4 with 14 to 16 of 16 `sigma_n` codes differing, where the statistical checks alone had passed it | `make test-top-monitor-qpsk`, `make test-top-monitor-qam16`, `make test-top-monitor-offset` |
| Error power at the equalizer and frequency-offset outputs against the sent symbols, channel phase removed, 16-QAM front-end channel at 18 dB, offsets 0, ±1/20, ±1/10, ±1/8, seeds 1 to 4 | with the shifted seed and the seed orientation, large build: equalizer output −17.94 dB without an offset and −17.94 to −17.96 dB at every offset (means of four seeds; single runs −17.92 to −17.99 dB), the frequency-offset output within 0.01 dB of it, and the frequency-offset step within 649 NCO units of the offset after the FOE state. Test build −17.92 to −17.94 dB (single runs −17.88 to −17.97 dB). The half-band seed had given −17.93 to −17.72 dB at the large build (design overview, Carrier offset and the equalizer seed) | `make offset-probe` (outside CI; large build with `TOP_FILELIST=rtl/mkb_large.f TOP_BUILD=build/top-large`) |
| Timing jitter of 16-QAM against the carrier offset (0, ±1/20, ±1/10, ±1/8), two seeds per point, every build | at 18 dB, 0.0061 to 0.0076 symbol at 4 lanes, 0.0049 to 0.0056 at 16, 0.0023 to 0.0030 at 64; noiseless, 0.0004, 0.0002 and 0.0001 at every offset; lock held in every run and 21 of 21 checks pass | `make ted-offset-jitter` (outside CI) |
| Frequency-offset model on the channel's symbols, settling to 1e-3 of the symbol rate and deviation of the step, 16-QAM at 20 dB and QPSK at 12 dB, offsets 0, 0.1 and ±0.124, seeds 1 to 3 (12 runs per point), entering FOE with the average restarted after a stale average of the opposite offset | settling median (worst) in beats, test 324.5 (698) and 134.5 (679), small 267.5 (533) and 171.5 (368), large 70 (144) and 59.5 (84), against one time constant of the average (4,096, 1,024 and 256 beats), one beat longer than before the estimator's term took one more clock. Deviation unchanged. 16 of 16 checks pass | `make foe-settling` (outside CI) |
| Timing acquisition, enable to lock, 24 runs per pulse with a random strobe phase and a clock offset within ±50 ppm, no noise, I and Q drawn independently | beats longest (median): raised cosine with roll-off 0.5, test 2,050 (1,596), small 1,026 (801), large 607 (534); roll-off 0.2, test 2,050 (1,866), small 1,052 (912), large 1,039 (702), against TIMING budgets of 2,624, 1,462 and 1,206 beats. With the sampling PLL lagging by 4 clocks, the interface chapter's limit: roll-off 0.5, test 2,161 (1,651), small 1,026 (816), large 728 (661); roll-off 0.2, test 2,050 (1,864), small 1,104 (925), large 1,071 (822). Lock held from the first lock to the end in every run and the loop did not slip after it; every check passes | `make ted-acquire`, `make ted-acquire PLL_LAG=4` (outside CI) |
| Timing pull-in, both signs, initial strobe offset 0.3 symbol, no noise | pulled in: test +400 and −200 ppm, small ±200 ppm, large ±80 ppm, against ±50 ppm, with no PLL lag and with a lag of 4 clocks alike; every check passes | `make ted-pull-in`, `make ted-pull-in PLL_LAG=4` (outside CI) |
| Residual offset at the top level, frequency-offset unit held at zero, ±3e-4 of the symbol rate | 3.02e-4 and −2.95e-4 (±2.6e-5) | `make test-top-monitor-offset` |
| Monitor σp² and residual offset at the top level, 15 and 20 dB, σp² 1e-3 and 1e-4, increments around reported slips left out, pilots left out of phase_var | QPSK 1.11e-4 to 1.13e-3, 16-QAM 1.12e-4 to 1.14e-3 (1.25e-4 ± 3.4e-5 at 15 dB and 1e-4), offset within 1.5e-5 of 0 | `make test-top-monitor-qpsk`, `make test-top-monitor-qam16` |
| Monitor estimators in the float model, with its carrier recovery's slips, 2^17 symbols | 28 of 28; 16-QAM at 15 dB σp² 9.8e-4 and 1.16e-4 against 1e-3 and 1e-4 | `make test-float-monitor` |
| Loss of signal on windows of 256 symbols (4 low windows to set, 2 good to clear): noise alone at the threshold, 3 dB above it for 131,072 symbols, 3 dB below it, then the signal again | no low window and no LOS 3 dB above. LOS set 304 and 300 clocks after the drop (seeds 1 and 2, stated limit 327) and cleared 116 clocks after the return (limit 136). Relock 52,764 and 48,668 symbols after the signal returns (seeds 1 and 2); at the large build (seed 1) LOS set 28 clocks after the drop, cleared 20 after the return and relock 111,040 symbols after it | `make test-top-los` |
| Setting ranges of the register map: every range written at both edges and just beyond, a refused write answers PSLVERR and keeps the old value. The AGC step shift (6 to 15) and target (36 to 65,535) are limited so that no accepted setting takes the AGC gain to its floor (ingress chapter, Settings) | every range passes, within the 1,093 checks of the row below | `make test-regs` |
| Ingress testbench at the reset values, 4, 16 and 64 lanes, both I/Q loops on their acquisition schedule, expected jitter from one noise value per sample and expected deskew error from each rail's own ADC samples | jitter 0.0066, 0.0058 and 0.0041 symbol against limits of 0.0194, 0.0112 and 0.0055 (expected 0.0109, 0.0068 and 0.0032); deskew SNR 30.68, 30.61 and 30.46 dB against 30.42, 30.46 and 30.39; 47 of 47 checks at each build, among them the restart in random stimulus and a restart through a gap that must leave the output as from reset, where the freezes alone must not. Strong I/Q imbalance (gain 1.25 and 12°, 0.8 and −8°): correlation 0.0120 and 0.0164 against 0.03, Q/I power ratio 1.024 and 1.008 against 5 % | `make test-ingress`, `make test-ingress-16`, `make ingress-large` (outside CI), `make test-ingress-iq-acquire` |
| AGC and ingress loop settings under traffic: the highest AGC target, a +12 dB input step with ADC clipping, the DC leak and I/Q step shifts changed one at a time, refused AGC settings, then a loss-of-signal threshold at the input power and 10 dB above it with the input lowered by 4.4 dB while below it | every output power within 0.5 % of its target against a tolerance of 5 % (10 % in LOS, where the loops hold their reset values and the output power must equal the input power), no 64-beat mean below half the target after the step, lock again after the defaults are restored, on seeds 1 to 4 at the test, small and large builds; the watchdog sums the test's spans, which take one clock per beat at every build | `make test-top-ingress-range` |
| Capture under traffic and output stalls, re-armed, and after a software reset in mid-fill (design review finding 8) | 3 of 3 captures equal to the carrier recovery tap in all 4,096 symbols, PSLVERR on each read during a fill | `make test-top-capture` |
| Simultaneous requests at the register file and capture buffer: shadowed write in the clock of a boundary or block tick, W1C and counter clear against an event (irq_o), capture reads set up in the trigger clock and at both ends of a fill, two triggers in one clock, a trigger in the first SRST clock, ARM with TRIGGER, an access held by reset, and the settings commit (held writes, a write joining a pending commit, writes and commits in the clock of the event, HOLD cleared and a software reset with a commit pending), `ACQ_GUARD` and `ACQ_RETURNS` at both ends of their fields, `GUARD_LIMIT` against a clear in its clock with irq_o, `CNT_GUARD_LIMIT` and `CNT_RETURN_LIMIT`, ARM and triggers while SRST is held, ARM during a fill and in the clock of its last write, the capture enable cleared in the clock of a trigger, and reads of `STATUS`, `STATE`, a counter and a monitor word set up in the clock that changes them | 1,093 checks pass, together with the setting ranges of the row above | `make test-regs` |
| Capture reads at the fill edges under traffic and output stalls: the trigger clock returns the old word, the first fill clock and the clock of the last write get PSLVERR, the clock after returns the new word | seeds 1 to 4 pass at the test, small and large builds, 3 × 4,096 symbols equal to the carrier recovery tap, with the end of each fill placed from the carrier recovery latency of the build | `make test-top-capture` |
| Software reset on a stalled stream: the waiting beat and 4 buffered beats leave unchanged, one closing beat, then only symbols accepted after the reset; reads right after both SRST writes without wait states | seeds 1 to 4 pass | `make test-top-sw-reset` |
| α or L reaching the carrier recovery in the clock of a pending table switch | switch withheld, later switch bit exact against the model: 3 unit cases, and the top level on seeds 1 to 3 | `make test-cpr`, `make test-top-cpr-rewrite` |
| α and L written in separate transfers under `CTRL.HOLD` with a superframe boundary between them, then one `COMMIT` | nothing reaches the carrier recovery before the commit, the pair reaches it once, one clock after the first boundary after the commit, one table switch, every V(k) bit exact; seeds 1 to 3 | `make test-top-cpr-rewrite` |
| Gearbox and skid: order, no loss or duplication, tlast, progress | proved by k-induction at 4 lanes | `make formal` |
| Equalizer banks: every beat of a block filtered with one bank, the active bank changed only at a block start with a load pending, to the last bank loaded | proved by k-induction (k = 4) at the test, small and large build sizes, filters cut; every cover reached | `make formal-eq_bank` |
| Shadowed settings applied only in the clock after an application event (superframe boundary while frame locked, block tick while unlocked, SRST, LOS or TIMING), all together; with `CTRL.HOLD` set only after a `COMMIT`, every copy pending at that event together | proved by k-induction (k = 3) at the three build sizes | `make formal-shadow` |
| Capture read-back: a `CAPTURE_DATA` read during a fill answers PSLVERR and 0; a read without error returns the word last written before its setup phase | proved by k-induction (k = 3) with the register file at the three build sizes | `make formal-capture` |
| Acquisition progress: a state with a nonzero timeout L is left within L + 1 clocks outside manual mode, LOS when `los` falls, with guard events and returns from DD taken in: at most `ACQ_GUARD` accepted restarts and `ACQ_RETURNS` returns from DD to FRAME per attempt, CMA left within (`ACQ_GUARD` + 1)·(L + 1) clocks, one `guard_limit` pulse on the first refused event and one `return_limit` pulse when the returns run out | proved by k-induction (k = 3) for any inputs and settings at the lane counts of the three builds. The bound on a whole attempt outside LOCKED (acquisition chapter, Attempt bound) is checked in simulation only, by the row below | `make formal-acq` |
| The four proofs' properties as concurrent assertions on random traffic, 200,000 clocks, with commits under HOLD, bursts of guard events and losses of frame lock in DD, and every attempt against the attempt bound | pass on seed 1 in Verilator and in the second simulator (Verilator: 7 returns from DD, one `return_limit` pulse and 184 attempts checked against the bound; second simulator: 8 returns, one pulse, 269 attempts) | `make test-control-props`, `make test-control-props-4state` |
| Coverage of the RTL lines, branches and cover points by the test suite, two exclusions with their reasons in `dv/coverage.exclude` | lines 98.2 %, branches 95.1 %, cover points 21 of 21, against 90 %; the whole suite of 61 tests passes with no known failure | `make coverage` |
| Planted faults (deliberate test bugs, `dv/mutants/mutants.csv`) | 30 of 30: 27 killed, m05, m12 and m13 proved equivalent, none waived (m11's line is gone and m32 was drawn in its place) | `make mutants` |
| Synthesis elaboration of the test, small and large builds | no errors and no warnings | `make elab` |
| Synthesis, timing and area per unit and for the whole block | see `doc/implementation.rst` | `make synth` |
| Whole block at 575 MHz, slow corner, by the synthesis layout estimate | test build −13 ps on the current RTL under the 35 ps of setup uncertainty (1,575,100 cells, 245,633 µm², peak 5.8 GB), on the accumulator of the correlation in the ingress loops (see Known issues); small build +61 ps (3,679,220 cells, 570,646 µm², peak 10.8 GB) on the RTL with the shifted seed before the seed orientation and without the uncertainty | `make synth SYNTH_BUILD=test`, `make synth SYNTH_BUILD=small` |
| Large build by unit at 575 MHz, slow corner, by the layout estimate, with port budgets written once in `syn/mkb.sdc` and read by the unit runs and the box model (outputs 30 %, inputs from another unit 60 %), 35 ps of setup uncertainty, a driving cell and a load on every port | current RTL: the top with nine boxes +5 ps; every unit, part and glue meets the clock (`mkb_ted` +0, `mkb_derotate` +1, `mkb_farrow` +2, `mkb_eq_adapt` +4, the `mkb_cpr` glue +4, the `mkb_mimo_eq` glue +5, the `mkb_cpr_phasor` glue +5, the `mkb_foe` glue +48 ps); 13,059,130 cells and 1,983,048 µm², 27 minutes (see Known issues) | `make synth SYNTH_BUILD=large` |
| Real multipliers at the large build | equalizer 15,360, adaptation 4,549, ingress 3,332 and frequency offset 1,668 (each half-product of the split derotation counts as one) on the RTL before the shifted seed and seed orientation for the adaptation; carrier recovery 5,057 on the current RTL, each half of a product split to meet the clock counted as one (4,281 as whole products) | `make multipliers SYNTH_BUILD=large` |
| Gate level: QPSK on the synthesized test-build netlist, stream port against the model's stream recorded by a passing RTL run | 24,698 of 24,698 clocks and 4,819 beats equal, BER 4.67e-4, on the netlist of the current RTL | `make gate-top-qpsk-cross` (outside CI) |
| Gate level: control outputs of the test-build netlist of the current RTL started from unknown values, in the last clock of reset and 218 clocks after it | tvalid, tlast, pready, pslverr, irq_o and the PLL word known, ID read as in the register map | `make gate-reset-x` (outside CI) |
| Layout of each unit at the test build to the routed design, timed at the slow and fast corners under the constraints of `syn/mkb.sdc` (composed hold budgets, uncertainty, drive and load), and the routed netlist proved equal to the RTL | one `make pnr PNR_JOBS=3 PNR_CORES=2 PNR_FREE_GB=6` in 64 minutes on the current RTL, with hold repaired at both corners and again after the detailed route, and `mkb_cpr_alpha_table` laid out in the `mkb_cpr` glue: 45 of 45 pass, routed with no DRC violation and every routed netlist equivalent; worst setup slack +16.6 ps at WC (`mkb_eq_adapt_update`) and +220.8 ps at BC, worst hold slack +14.2 ps at WC (`mkb_nco`) and +5.0 ps at BC (`mkb_derotate`); per unit in `doc/implementation.rst` | `make pnr` |

## Release status

The release gate of the requirements holds on this tree, as measured by the rows above: every feature is in the RTL and compared bit exact at the top level of every build; `make pnr` lays out all 45 units, parts and glues at the test build with no DRC violation, no negative setup or hold slack at either corner and every routed netlist proved equal to its RTL; the synthesized test-build netlist passes `make gate-top-qpsk-cross` and leaves reset with every control output known (`make gate-reset-x`); the large build, the product, is synthesized by unit with port budgets that compose and meets 575 MHz by the layout estimate in every run (`make synth SYNTH_BUILD=large`); and at the large build the 103 top-level runs of the current RTL (twenty cases on seeds 1 to 4 and the rest on seed 1) all pass. The items under Known issues remain open and none of them is a known data corruption or hang. Among them, the whole test build synthesized flat misses by 13 ps by the layout estimate, the small build was not synthesized again on this RTL, and the frequency-offset step leaves its value for some superframes after DD at the large build.

## Known issues

Tests that fail today stay in `make test` and are listed here; the test runner reports them as known failures.

- Timing at 575 MHz by the synthesis layout estimate (implementation chapter, Units at the large build). The large build is synthesized by unit in one `make synth SYNTH_BUILD=large`, because a flat run does not fit in the machine's 24 GiB: every unit and part alone, the ingress, equalizer, frequency-offset, carrier recovery and phasor step glues with their parts as boxes, and the top with nine units as boxes, each port with one budget written in `syn/mkb.sdc`, under 35 ps of setup uncertainty. On the current RTL the top meets by 5 ps and every run meets. `mkb_cpr_phasor` built whole missed by 7 ps on its outputs, because the estimate set its clock tree at 299 ps for 238,183 registers, so it is synthesized as a glue with its 128 normalizations as boxes, which meets by 5 ps with its outputs 26 ps inside their budget. Several runs meet by 0 to 5 ps (`mkb_ted`, `mkb_derotate`, `mkb_farrow`, `mkb_eq_adapt`, `mkb_mimo_eq`), within the estimate's spread between runs. The whole small build met by 61 ps (`make synth SYNTH_BUILD=small`, peak 10.8 GB) on an earlier RTL without the uncertainty and was not run again; `mkb_foe` alone at the small build, built whole, misses by 82 ps by the same whole-unit wire estimate that the large build avoids by its parts.
- Layout at the test build (`make pnr`) under the composed hold budgets (output minimum delay −117 ps against an input credit of +87 ps), 35 ps of setup and 15 ps of hold uncertainty, a driving cell and a load: all 45 units, parts and glues pass at both corners (worst hold slack +5.0 ps at BC). The layout is made unit by unit at the test build only, and the 30 ps of skew between separately built clock trees that the hold budgets allow is a requirement on the top's clock distribution, which no layout of a whole build checks.
- At the large build the frequency-offset step leaves the offset by up to about 1,060 NCO units at the entry to DD and returns over 8 to 12 superframes of LOCKED. Traces of `test-top-dd-settle` (seeds 1 to 4) show the error following the equalizer's error power, and the same step with the taps frozen in the offset probe: the estimator's terms are taken while the equalizer is still converging, and the residual intersymbol interference and crosstalk bias them, while the average's time constant is 16,384 symbols (about 3.9 superframes). No bit error or lock loss has been traced to it. Restarting the average at the entry to DD or LOCKED would drop the biased terms, but was not tried.
- The seed orientation is chosen from fourth moments over squared power, summed over TIMING on 4 lanes at the test and small builds and 16 at the large build. With the fourth moments alone, over 150 unitary channels per build, it took the channel's best orientation 137 to 139 times and never left an output within 0.148 of an equal split, and every channel locked in its first attempt, but the block's estimate was noisier than an ideal float simulation of the same statistic (at 4 lanes at the large build one channel took an orientation 0.059 from an equal split), which has not been traced. The 150-channel runs were not repeated with the comparison at equal power. `test-eq-adapt-large` (outside CI) is bit exact but fails its stimulus check, because 50,000 clocks give only two tone checks and no halving of the offset sum.
- The whole test build, synthesized flat (`make synth SYNTH_BUILD=test`), misses 575 MHz by 13 ps by the layout estimate under the 35 ps of setup uncertainty, on the 32-bit accumulator of the correlation in the ingress loops, whose reset now also takes the restart in LOS. The same logic meets the clock in the large build's ingress glue (+8 ps) and in the layout of the loops at the test build (implementation chapter).
- The output register of the held flag of `mkb_cpr_phasor` has no asynchronous reset, because a register with one leaves too late for the output budget at the large build. The clear of the part, which the glue holds high throughout a reset, zeroes it (carrier recovery chapter, Reset), so it departs from the house rule that control state is reset asynchronously.
- The adaptation's rewrite is decoded once, in the glue, from the write select, and an assertion in the update part compares it with the write select. The adaptation unit testbench does not reach a guard judgement on a due and unfrozen block, so a decode without its guard term still passes it (the row-swap term is caught). The same testbench packs the command word by bit positions of its own, which a field added to the command type moves.
- Early losses (a LOCKED visit whose first pilot window fails) are counted in `CNT_EARLY_LOSSES`, and the cycle through the seed orientations that a channel would make if every orientation failed its first window has no bound across attempts (acquisition chapter). A slip count in the first window was tried as a second early-loss test and removed, because at 15 dB with σp² 1e-3 a separated 16-QAM channel slips as often as a mixed one at 18 dB.
- The carrier recovery unit testbench at 64 lanes (`make cpr-unit CPR_LANES=64`, outside CI) passes 32 of 33 cases on the current RTL, every one bit exact. The grid case at α 0.9, L 1 fails its own sensitivity check: a weight one power too high is caught in 48.9 % of V(k) against 90 %, because at 64 lanes the table part of the tolerance is about 0.35 times the mean term. The design's largest error is 0.014 of the tolerance. A tighter tolerance would have to be derived from the carrier recovery chapter's Accuracy section.
- The slip unit's enable, written under traffic, was seen to take effect one clock later in the design than in the model in a planted run of the slip test; the slip chapter does not say which clock's enable applies to a beat, and no test writes it under traffic.
- Deviations from the wording of the requirements, each with its reason in the design overview. Tentative decisions are made from a feed-forward fourth-power reference and not from the carried-in DA reference, because the carried-in reference is at least one recursion latency old (0.32 rad of drift at 64 lanes at target (b), beyond the 16-QAM decision margin). A slip does not restart the carrier recovery's window: the slip unit corrects the quadrant of every symbol in flight, and a consistent rotation of r and m̃ leaves r·m̃* and so the window unchanged.
- Target (b) passes against the causal float chain model, but the model is worse than the block (penalty −0.30 dB on seed 1 on the current RTL, with the model's CMA started from the shifted seed as the block's). Above 18 dB a single carrier-recovery slip of the model that the block did not make doubles the model's count, and over seeds 1 and 2 the two slip about equally often. The model takes its ADC instants from the block's own timing loop, which its interpolator only follows. It runs the ingress loops ahead of its interpolator at a fixed step without the acquisition schedule, follows a fixed acquisition schedule in place of lock detection and frame search, keeps its frequency-offset average across the entry to FOE, and has no deskew, singularity guard or weak-beat rule (design overview, Float chain model). At 64 lanes it has been run against the large build's ADC samples by the offset probe and the slip-rate run.
- The timing loop acquires with doubled proportional and quadrupled integral gain, a 7.6 ppm integrator step per slip, and a half-symbol pulse on the word while the strobes stay within about an eighth of a symbol of the eye edge (timing error detector chapter, Acquisition). `make ted-acquire` passes at every build on seeds 1 and 2, and with the sampling PLL lagging by 4 clocks, the limit the interface chapter states, but no larger sample has been run. A lag of 8 clocks was not taken as the limit because the large build then took up to 1,085 beats to lock on an earlier RTL, against a TIMING budget of 1,206 (interface chapter). A pulse with a detector gain above about 2.6 makes the acquiring loop unstable at the small and large builds (from the margin table, not simulated). The opening window does not set lock, which adds up to one window to target (c) at every build. The per-offset table of the pull-in sweep in the timing error detector chapter comes from a testbench that drew I and Q alike, since mended; only the pull-in ranges have been measured again.
- With one transmitted polarization off, the guard fires in every pass at the test build, never at the large build with the reset values (a pass holds about 970 blocks of blind adaptation against the 1,600 to 1,850 that the rows need to collapse), and at the small build, which lies between the two, 0 or 1 time per attempt on seeds 1 and 2 (acquisition chapter, Guard restarts). At the small and large builds each attempt then ends by a timeout, and the guard bound is exercised only with a longer FRAME timeout, which `make test-top-pol-off` sets in its second phase.
- Acquisition control bounds the guard restarts and the returns from DD to FRAME of each attempt (`ACQ_GUARD`, `ACQ_RETURNS`), so an attempt outside LOCKED ends within a bound of its timeouts (acquisition chapter, Attempt bound). That bound is checked in simulation only: its proof did not finish within 13 minutes, while the proof of the counts and visit lengths it rests on passes. A channel that locks and then keeps firing the guard still cycles through lock losses and relocks, because each entry to LOCKED starts a new attempt and a bound across attempts would run out on a long-lived link; `CNT_LOCK_LOSSES` and `CNT_RELOCKS` show it.
- Multipliers are above the plan in three units at the large build: the carrier recovery 5,057 against 3,840 (4,281 as whole products, about 33 per lane and polarization against 30), after products of the joint sum and the normalization were split to meet the clock, the ingress 3,332 against 2,500, and the frequency-offset unit 1,668 against 1,300, where each half-product of the split derotation counts as one. The seed estimate and orientation add 14 complex products and 192 plus 96 small products at the large build, and the comparison of the orientations at equal power three products of 12 × 12 bits and six of 16 × 16 bits.
- The adaptation delay line still bounds the carrier recovery latency at 105 clocks, against 92 at the large build. It keeps only the gradient's samples, 58 register-file macros at the large build.
- The monitor takes its beats at the frame unit's output, so pilots and preamble symbols are marked only while framed. Before frame lock every symbol counts as data. Its σp² and drift leave out the increments around the slips that the slip unit reports, but slips corrected by a preamble result, or made while slip correction is disabled, still disturb them, and σp² reads from 15 % below to 34 % above the channel's value at the top level, within its tolerance. The longest result delay, 460 + 128/`LANES` cycles, has been checked by derivation; the runs reached at most 485 of the test build's 492 cycles.
- 16-QAM at σp² 1e-3 reads 0.8 % to 1.4 % above the monitor test's σn² reference at the test build, within the tolerance; the cause has not been confirmed.
- The capture read-back proof's cover run reaches error-free reads only after a fill stopped by a software reset or in the clock of a trigger, because a whole fill (1,024 beats at four lanes) is deeper than the cover bound. Reads after a finished fill are checked in simulation only.
- The AGC floor bound of the ingress chapter covers every sequence of accepted settings, but not a change from a setting outside the accepted range, which only the unit testbench can make; its assertion is then switched off.
- The mutant draw script compares a mutated line bit by bit only where it is built from constants, casts, constant selects and concatenations. Any other line that keeps its value (a zero added, say) is refused only if its elaborated tree is unchanged.
