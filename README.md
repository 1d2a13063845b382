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
line, branch and cover-point coverage of the RTL), the same property
testbench and top-level harness in the team's second simulator (see
`tools/README.rst`), `make formal` (SymbiYosys proofs), `make mutants` (every
planted fault of `dv/mutants/mutants.csv` against its test) and `make elab`
(synthesis elaboration of the three builds, refusing latches, loops, undriven
and multiply driven nets). `make test` runs the test suite alone.
`.ci/run` installs what it needs and calls `make ci`, which passed on a
clean clone in 1,949 s on an 8-core machine. `make synth`, `make pnr`,
`make foe-settling`, `make ted-pull-in`, `make ted-acquire` and the runs on the small and large builds
(`make test-top-builds`) run outside CI.

## Measured results

All figures are from the test build (4 lanes) and seed 1 unless a build or seed is named. `make ci` runs every test below at full length.

| What | Result | Measured by |
|---|---|---|
| Target (a) at the top level, equalizer bypassed: std of the phase error of every V(k) against the channel's phase (16-QAM, σp² = 1e-3, L = 10, 20 dB, 10^6 symbols per point and polarization) | α 0.5: 0.0580 rad (+5.9 %), α 0.7: 0.0557 (+4.8 %), α 0.9: 0.0621 (+3.5 %), α 1: 0.0676 (+2.4 %) against Eq. 3 (Eq. 1 at α = 1) of 0.0548, 0.0531, 0.0600, 0.0660 and a limit of 10 % | `make test-top-target-cpr` |
| Target (a) on the carrier recovery alone (995k symbols per point) | +1.4 % to +4.5 % against Eq. 3 | `make cpr-unit-full` |
| Target (b), DP-16QAM, linewidth-symbol product 6.35e-5, offset-symbol product 5e-3, 16 to 21 dB, 1.08e6 block bits and 1.02e6 float-model bits per point | BER 1e-3 at 17.87 dB for the block and 17.75 dB for the float chain model, penalty +0.13 dB against a limit of 0.3 dB | `make test-top-target-ber` |
| Target (c), lock within 2^17 symbols from a random polarization rotation, rail skew up to 16 samples with a fraction and offset up to ±1/10 of the symbol rate, 20 seeds per modulation | 40 of 40 in time. From the first ADC beat: QPSK median 36,176 and worst 40,176 symbols, 16-QAM median 40,752 and worst 47,536 (from the first preamble 33,748 and 37,921, and 37,914 and 46,215) | `make test-top-lock-time` |
| Target (d), slips corrected within two pilot periods, 1,000 slips of both polarizations per run at the SNR of BER 1e-3 with the impairments of target (b) | seed 1: QPSK at 9.80 dB 1,989 of 2,000 slip events (99.5 %), 16-QAM at 16.54 dB 1,997 of 2,000 (99.9 %). Seed 2: 1,994 and 1,994 of 2,000. Limit 99 % | `make test-top-slip-target-qpsk`, `make test-top-slip-target-qam16` |
| End-to-end BER with every channel impairment | QPSK at 11 dB 4.9e-4 against a limit of 1.42e-3, 16-QAM at 18 dB 5.9e-4 against 1.05e-3. The 16-QAM traffic, backpressure, overflow, reset, gap and all-zero tests also pass on seeds 2 to 4 | `make test-top-qpsk`, `make test-top-qam16` (`SEED=2` to `4`) |
| Ingress (deskew, DC removal, Gram-Schmidt, AGC, loss of signal), equalizer with its adaptation and singularity guard, frequency-offset unit, CPR (every V(k), V_J, decisions), frame, slip, demapper, gearbox: bit exact against their models at the top level | no differing beat, status word, coefficient load or step in any top-level test | every `make test-top-*` |
| Every V(k) against the finite-window Eq. 2 sum, and bit exact against the model (α 0.25 to 1, L 1 to 32, joint mode at 0, 45, 90, 180°, rewrites under traffic) | 26 of 26 cases pass | `make test-cpr`; at the top level `make test-top-cpr-rewrite` |
| Joint mode from reset in 16-QAM with Y at 45° (design review case R2) | BER 4.7e-4 against 1.05e-3, every V(k) and V_J bit exact | `make test-top-joint-r2` |
| DD acquisition after each of the four preamble quadrants, and a slip during DD (design review finding 1) | no bit error in any case, adaptation error power 120 to 130 against a limit of 145 | `make test-top-dd-quadrants` |
| Both outputs driven onto one polarization (design review finding 2) | guard off: outputs correlate at 1.000; guard on: 0.025, lock after 75,508 symbols | `make test-top-singular` |
| Relock without reset after a polarization jump, an SNR drop, false preambles and all-zero input, with the lock-lost flag and an APB access in the first cycle after each recovery | all four relock, one superframe flagged lock lost in each | `make test-top-relock` |
| 45° polarization rotation at 11 and 16 dB | every case locks, at most 64,432 symbols | `make test-top-lock-rotation` |
| Acquisition with `ADAPT_BYPASS` set | locked after 35,312 symbols, QPSK BER 4.8e-4 | `make test-top-bypass` |
| Slips at the top level, 16-QAM at 18 dB, on each polarization, in joint mode, pilots in the first and last lane, a slip before a pilot, polarization swap | 24 of 24 slips; every back-end case passes | `make test-top-slips`, `make test-top-backend` |
| Slips corrected within two pilot periods, frame and slip units alone, 2e-3 symbol error rate | 467 of 468 | `make test-frame` |
| Carrier recovery slips, 16-QAM front-end case without skew or offset at 18 dB, block against the float model on the same input symbols | seeds 1 and 2, 1,400 locked superframes: block 37, float model 34, tail probability 0.41 against a limit of 0.01. Seeds 1 to 4, 2,000 superframes: block 52 (0.026 per superframe, 95 % interval 0.019 to 0.034), float model 49 (0.025, 0.018 to 0.032) | `make test-top-slip-rate`; `SLIP_RATE_SEEDS="1 2 3 4" SLIP_RATE_FRAMES=500` for the second |
| Monitor σn² against the additive noise at the carrier recovery input, 15 and 20 dB, σp² 1e-3 and 1e-4 | QPSK within 1.5 % at every point on seeds 1 to 3 (0.01052 against 0.01057 at 20 dB and 1e-3), 16-QAM within 1.6 % at 20 dB (0.0105 against 0.01051 at 1e-3 on seed 2) and 0.8 % to 2.6 % low at 15 dB on seeds 1 to 3, against a tolerance of about 3 %. Decision errors alone make 16-QAM read 2.5 % low at 15 dB (monitor chapter, Accuracy). The input noise is 4 % to 17 % above the channel's at 20 dB | `make test-top-monitor-qpsk`, `make test-top-monitor-qam16` |
| Frequency-offset model on the channel's symbols, settling to 1e-3 of the symbol rate and deviation of the step, 16-QAM at 20 dB and QPSK at 12 dB, offsets 0, 0.1 and ±0.124, seeds 1 to 3 (12 runs per point) | settling median (worst) in beats, test 309 (768) and 240.5 (499), small 129.5 (712) and 142 (339), large 58.5 (73) and 74 (121), against FOE budgets of 4,096, 1,024 and 256 beats. Deviation 1.2e-4 and 1.3e-4 (test), 1.5e-4 and 2.3e-4 (small), 1.6e-4 and 1.7e-4 (large) against 1.5e-4 (test) and 2.1e-4 within 32 %. 16 of 16 checks pass | `make foe-settling` (outside CI) |
| Timing acquisition, enable to lock, 24 runs per pulse with a random strobe phase and a clock offset within ±150 ppm (small) and ±30 ppm (large), no noise | beats median (longest): raised cosine with roll-off 0.5, small 1,040 (1,334) and large 730 (1,040) against TIMING budgets of 1,462 and 1,206; roll-off 0.2, small 2,188 (3,495) and large 1,282 (2,065), reported only. 9 of 10 checks pass | `make ted-acquire` (outside CI) |
| Residual offset at the top level, frequency-offset unit held at zero, ±3e-4 of the symbol rate | 3.04e-4 and −2.97e-4 (±2.6e-5) | `make test-top-monitor-offset` |
| Capture under traffic and output stalls, re-armed, and after a software reset in mid-fill (design review finding 8) | 3 of 3 captures equal to the carrier recovery tap in all 4,096 symbols, PSLVERR on each read during a fill | `make test-top-capture` |
| Gearbox and skid: order, no loss or duplication, tlast, progress | proved by k-induction at 4 lanes | `make formal` |
| Coverage of the RTL lines, branches and cover points by the test suite, one exclusion with its reason in `dv/coverage.exclude` | lines 97.8 %, branches 94.4 %, cover points 12 of 12, against 90 % | `make coverage` |
| Planted faults (deliberate test bugs, `dv/mutants/mutants.csv`) | 30 of 30: 26 killed, m05 and m12 proved equivalent, m11 and m13 waived with their reasons | `make mutants` |
| Synthesis, timing and area per unit and for the whole block | see `doc/implementation.rst` | `make synth` |
| Layout of each unit at the test build to the routed design, timed at the slow and fast corners, and the routed netlist proved equal to the RTL | 35 of 35 units and parts, and the delay line (depth 128, 10 macros), the tentative pass and phasor whole, and the gradient and update at a reduced size of 3 taps, routed with no DRC violation, worst setup slack +47.9 ps (WC) and hold slack +15.3 ps (BC), every routed netlist equivalent; glue of 5 of the 6 split units passes and that of the carrier recovery is routed and timed but its equivalence check ends without an answer; per unit in `doc/implementation.rst` | `make pnr` |

## Known issues

Tests that fail today stay in `make test` and are listed here; the test runner reports them as known failures.

- ``test-top-frontend-qam16``: of seven 16-QAM front-end cases at 18 dB (skew 0 and 16.25 samples, strong I/Q imbalance, offsets 0, ±1/10 and just inside ±1/8), six pass (BER 6.5e-4 to 9.7e-4) and the case without skew or offset fails at 1.51e-3 against 1.05e-3 over three superframes (95,232 bits). 85 of its 144 errors come from one quarter-turn cycle slip of the carrier recovery on X, corrected by the pilots 54 symbols after its onset as the slip chapter specifies; without it the case has 59 errors. In this case the carrier recovery slips about once per 38 locked superframes (52 slips in 2,000 superframes over seeds 1 to 4), and the float model of the same estimator slips as often on the same input symbols (49), so the rate belongs to the algorithm at 18 dB and not to the fixed-point design (`make test-top-slip-rate`). A corrected slip costs about 84 bits, so any slip inside a three-superframe window fails the case. The requirements give no slip-rate target, and the reference papers give no expression for one.
- ``test-top-monitor-qam16``: in 16-QAM at 15 dB the carrier recovery slips by quarter turns, which adds to the lag-257 phase increments, so σp² reads 1.31e-3 to 1.33e-3 against 1e-3 (2.6e-4 to 4.1e-4 against 1e-4) on seeds 1 to 3, and the residual-offset estimate is off by 1/64 cycle per symbol at one or both of the 15 dB points of each seed. The implied L and α are within one table step of the closed forms at every point, and σn² is within its tolerance at every point of seeds 1 to 3.
- ``test-float-monitor``: the same quarter-turn slips in the float model's carrier recovery at 15 dB in 16-QAM (about 20 in 2^17 symbols) put σp² outside tolerance at 2 of 28 checks (1.27e-3 against 1e-3 ± 2.1e-4, and 4.6e-4 against 1e-4 ± 2.4e-5).
- Target (b) passes, but its float chain model follows the chapters only in its rules and constants (ring limits, step size, half-band seed, ingress power target, preamble and pilot quadrant rules). It takes its sampling instants from the block's own timing loop and its DC, I/Q and power corrections from the whole record, adapts its equalizer in two passes over the record without the update delay, and leaves out the delay of the frequency-offset estimator. It reaches BER 1e-3 at 17.75 dB, 1.2 dB from the erfc curve (16.54 dB).
- Timing at 575 MHz by the synthesis layout estimate (`doc/implementation.rst`): every unit meets the clock alone, the adaptation by 17 ps and the frequency-offset unit by 1 ps at the large build and the carrier recovery by 5 ps at the small build, except two. The monitor misses by 231 ps at the large build only on a path from its input port that in place starts at a register. The frequency-offset unit misses by 18 ps at the small build on a derotation product behind the NCO phasor table, outside the estimator. The whole block misses by 49 ps at the test build and by 42 ps at the small build, on the step-size products of the adaptation update at the test build and on the ingress gain products, the monitor error sum and a carrier-recovery CORDIC stage at the small build, in runs that predate the chained pairs of the frequency-offset estimator. The large carrier recovery and the large equalizer were synthesized by part, not whole.
- `make pnr` lays out the units of up to 40,000 cells at the test build whole and the larger ones by part. The adaptation's gradient and update run at a reduced size set for the layout alone (3 taps against 15, with 2 and 4 gradient lanes against 4), and the carrier recovery's tentative pass and phasor run whole (48,481 and 77,212 cells). The glue of each split unit runs with its parts cut out as black boxes, so paths across a part's ports are timed against the port delays of the constraints and not in place. The glue of the carrier recovery (18,945 cells) is routed with no DRC violation and meets timing, but its equivalence check ends without an answer (exit 2), which counts as a failure; the netlist of synthesis with the same parts as boxes is proved equal. The added runs were each made alone (`make pnr-UNIT`), and the whole `make pnr` has not been run with them. Gate-level simulation and the start from X of the netlist have not been run.
- `make test-top-builds`: on the small build the top-level QPSK test (BER 4.8e-4) and slip test (24 of 24) pass with every tap bit exact, the equalizer and frequency-offset taps included. On the large build both pass on seed 1 (QPSK BER 5.5e-4 with one row swap, 24 of 24 slips). A row swap needs 117 clocks to reach the frame unit's search at the large build, longer than its 65-clock superframe, and acquisition control holds the search for that time (acquisition chapter, swap and relock). Still failing on the large build, with every tap bit exact, in runs that predate the lock-window change of the timing loop: `test-top-qam16` on seed 1 at BER 3.4e-3 against 1.05e-3 (monitor SNR 15.4 dB on X and 14.4 dB on Y), QPSK on seeds 3 and 4 and 16-QAM on seeds 2 to 4 at their cycle limits (QPSK passes on seeds 1 and 2 at BER 5.2e-4 and 8.4e-4). In those runs TIMING took up to 1,554 clocks against its budget of 1,206, and 16-QAM lost lock once after locking on seeds 2 and 4 (on seed 2 by the pilot error rate, with the frame unit still locked). The large build takes 16 gradient symbols per block against 64 at the small build with the same default step, so its taps have had a quarter of the adaptation when FRAME starts, which may explain the weaker Y output; this is not proven. The large model takes 25 to 40 minutes to compile.
- The timing error detector and its loop are modelled only in Python, in the ingress testbench, so the top-level tests do not compare them with a model.
- The ingress testbench's loop-noise jitter on the test build (0.0163 symbol) is within 0.0001 of its derived limit and nearly twice the expected 0.0092, with the testbench's own I/Q step shift of 4. At 16 lanes (`run_ingress.py --lanes 16`, outside CI) it is 0.0305 against 0.0085 and fails; an I/Q step shift of 9 brings it to 0.0060. Built with coverage counting, the testbench drew a different noise sequence and its loop checks moved (0.0514 against the limit of 0.05 it had then), so it stays out of the coverage pass.
- The timing loop pulls in 300 ppm of clock offset on the test build, 150 ppm on the small build and 30 ppm on the large build (`make ted-pull-in`). Beyond that it slips, and its lock flag drops after every slip. Its gains are the same in acquisition and tracking, because the loop delay and not the detector noise bounds the bandwidth per beat, so a pulse with a lower detector gain than the design point locks later. With a raised-cosine pulse of roll-off 0.2 (`make ted-acquire`), the small and large builds exceed their TIMING budgets in most runs, and on the large build the lock flag dropped again after it was first set in 4 of 24 runs, so acquisition control would leave TIMING too early in those runs.
- Loss of signal is decided per beat on the mean power of both polarizations, without hysteresis, so an input a few dB above the threshold still flags single beats, and each sends acquisition to LOS. The register file accepts an AGC step shift of 0, below the chapter's stable range, without PSLVERR.
- Multipliers in the carrier recovery are above the plan's estimate, about 39 per lane and polarization against 30.
- The adaptation delay line still bounds the carrier recovery latency at 105 clocks. It keeps only the gradient's samples, 58 register-file macros at the large build.
- The monitor publishes phase results of an earlier window when the window is shorter than 512 beats.
- The monitor's ``phase_var`` is the phase variance of lane 0. When the pilots fall into lane 0, its additive-noise part in 16-QAM is 10 %, 36 % and 71 % below the constellation's average at 4, 16 and 64 lanes (monitor chapter, Phase statistics). σn², σp² and the drift do not depend on the pilots' lane.
