Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show. A second reading of the plan later added cases R1 to
R4. Each row gives the failing case, its severity, the fix now in the design
(or the reason for none) and the test or run that covers it. The last column
says whether that test exists and what it showed at the last run.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 27 18 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
     - State
   * - 1
     - The decision-directed error was rotated back by the carrier phasor and
       the NCO only. After the preamble sets Q = 2 the gradient is negated and
       the taps diverge, and with Q = 1 or 3 it is turned by 90 degrees. Every
       slip correction does the same.
     - high
     - The rotate-back also removes the quadrant recorded in the beat.
     - Top-level DD acquisition for each of the four preamble quadrants, and a
       slip during DD, with taps and error power checked.
     - ``test-eq-loop`` runs DD behind quadrant, carrier and NCO changes and
       passes. The same test caught a rotate-back that left out Q. DD now
       follows the frame lock in the default acquisition. Every top-level
       QPSK and 16-QAM traffic test passes with it on seed 1. On seeds 2 to
       4, run on the design before the FOE restart, ``test-top-overflow``
       fails on seed 3 and ``test-top-slips`` on seed 2, each on a carrier
       slip (README, Known issues), and the others pass.
       ``test-top-slips`` corrects 24 of 24 slips with DD running on seed 1.
       ``test-top-dd-quadrants`` passes: DD acquisition after each of the
       four preamble quadrants with no bit error before or after a slip, and
       an adaptation error power of 120 to 130 against a limit of 145. The
       taps are compared bit for bit with the model at the top level. On
       the current design ``test-top-slips`` passes on seeds 1 to 4 at the
       test build and on seeds 1, 3 and 4 at the large build (see row 9).
   * - 2
     - The singularity guard re-seeded Y as the time-reversed conjugate of
       the X row. For a real rotation that equals the X row, so the
       determinant stays zero and the guard fires every block.
     - high
     - h_yx[n] = −conj(h_xy[NTAPS−1−n]) and h_yy[n] = conj(h_xx[NTAPS−1−n]),
       whose determinant is the X row's DC energy.
     - Unit test of the determinant after a re-seed, and a top-level test
       with both outputs on one polarization that reaches lock.
     - Built as in the fix, with the negated parts written as −A − 1 so that
       the loaded Y row is exact. ``test-eq-adapt`` checks the guard bit for
       bit against the model and, at each re-seed, that the DC determinant
       equals the X row's DC energy and that the re-seed replaced a block
       update. It passed with 544 re-seeds, 354 determinants checked and 190
       skipped at a clamp, bit exact. ``test-eq-loop`` checks that the guard stays
       quiet on a healthy signal, fires once X drives both inputs, and that
       Y converges again afterwards. It passed with no event on the healthy
       signal, three events with X on both inputs and one more while Y
       converged, after which both outputs reached 23.0 dB on different
       polarizations. ``test-top-singular`` chooses the seed orientation on
       a rotated channel with 6 dB of loss on Y and then, at every shifted
       seed, turns the channel so that both rows of that seed start on
       transmitted X (equalizer adaptation chapter, Seed orientation). It
       passes on seeds 1 to 4 at the test build and on seeds 1 and 2 at the
       small and large builds. With the guard off the outputs correlate at
       1.000 in FRAME at the test and small builds and at 0.996 and 0.997 at
       the large build. With the guard on they correlate at 0.024 to 0.033
       after lock at the test build, 0.025 and 0.027 at the small build and
       0.057 and 0.051 at the large build, and the block locks after 50,608
       to 53,296, 65,984 and 66,944, and 110,080 and 115,136 symbols. The
       guard fires once before lock in every run except seed 1 at the large
       build, where it fires twice. In a run with the guard turned on in the
       first phase as well, the outputs correlated at 0.027 to 0.046 in
       FRAME on seeds 1 to 4 at the test build, so that phase fails. With
       the first channel changed so that acquisition chooses the diagonal
       orientation (no rotation) or the complex one (45° with a phase of
       −90°), the outputs also correlated at 1.000 without the guard (seeds
       1 and 2, test build).
   * - 3
     - Joint carrier recovery summed X and Y terms whose phases differ by the
       equalizer's arbitrary output phase and by independent quarter-turn
       counts. At 90 degrees decisions fail, at 180 degrees the sum cancels,
       and a one-sided unwrap slip cannot be fixed by Q.
     - high
     - One joint tentative reference and count, a relative phasor ê from the
       average of V_X·conj(V_Y), V_J = V_X + ê·V_Y, and Y decided with
       V̂_J·conj(ê).
     - CPR unit testbench in joint mode at relative phases of 0, 45, 90 and
       180 degrees, and a slip in joint mode at the top level.
     - ``test-cpr`` passes at all four phases, bit exact against the model
       (29 of 29 cases). ``test-frame`` passes its joint-mode slip case at
       unit level, and ``test-top-slips`` corrects its joint-mode slips at
       the top level (24 of 24 slips in all).
   * - 4
     - A software reset forced tvalid low with a beat presented, and an
       overflow could drop the only tlast beat, merging two superframes at
       the FEC.
     - high
     - The output stage and skid buffer are outside the software reset. The
       first drop or a software reset aborts the superframe with a closing
       tlast-and-abort beat from a reserved entry, and tvalid is held until
       its handshake.
     - Gearbox and skid unit testbench (software reset, long stalls across a
       superframe end, AXI assertions, tlast count) and the formal harness.
       Top-level software reset entered while the stream is stalled.
     - ``test-gearbox``, ``test-gearbox-16``, ``test-gearbox-props`` and
       ``make formal`` pass. In ``test-top-sw-reset`` the beat waiting at
       SRST and the four behind it leave unchanged, then one closing beat,
       then only beats of symbols accepted after the reset, on every seed
       run. The test passes on seeds 1 to 3 at the test and large builds.
       Seed 4 fails its BER check at both with one carrier slip after the
       relock (148 and 138 errors), and the float model of the carrier
       recovery slips at the same symbol on the block's own input, so the
       slip belongs to the algorithm at 18 dB (README, Known issues).
   * - 5
     - α and L could take effect before the α-power table was recomputed, so
       V(k) matched Eq. 2 for neither α.
     - high
     - The table is double-buffered, and α, L, the joint choice and the table
       switch together at the first superframe start after the recompute,
       with a pending bit and a stated worst-case delay.
     - CPR unit testbench with α and L rewritten at several superframe
       positions, and in the cycle of a pending switch, with every V(k)
       checked.
     - ``test-cpr`` passes on the test build, with the rewrites in the cycle
       of a switch. ``test-top-cpr-rewrite`` also times one APB write so that
       it reaches the unit in the cycle of a pending switch, and passes on
       seeds 1 to 3 with every V(k) and window restart equal to the model.
       It also commits α and L written under HOLD, which reach the unit
       together and cause one table switch. At the large build seeds 2 and
       3 first failed on a V(k) in a lane above 31, because the model and
       its tap held the superframe-start mask in 32 bits. The design was
       right, and with the mask at its full width it passes on seeds 1 to 4
       at the large build, as at the small build.
   * - 6
     - The tap update h ← h − μg − λh runs every clock at 64 lanes, and λ·h
       plus the add sits in a one-cycle loop. The DC mean and the FOE average
       have the same form.
     - high
     - Leakage and leaks are powers of two, so each loop is one shift and one
       add. μ·g is formed ahead of the loop.
     - Synthesis and timing of the large build with these loops reported.
     - ``make synth SYNTH_BUILD=large`` synthesizes every unit and part of
       the large build alone and then the top with nine units as boxes
       (implementation chapter, Units at the large build). By the layout
       estimate the ingress (DC mean) meets the clock by 17 ps and the
       equalizer adaptation by 8 ps, and the frequency-offset unit, whose
       average is one of these loops, misses by 35 ps on a derotation
       product outside it. The carrier recovery glue meets it by 3 ps, with
       its outputs registered and a copy of the beat control and the reset
       for each of its parts. The whole small build meets the clock by 45 ps, on an adder tree of the
       adaptation's gradient (README, Known issues).
   * - 7
     - The skid buffer and the packing register exceed the 4,096-bit macro
       rule but need one-cycle push and pop and writes at any offset.
     - medium
     - Flops in every build, a stated exception, one structure at every
       size.
     - Formal proof of gearbox and skid at four lanes, and the large-build
       synthesis report.
     - ``make formal`` passes (k-induction at four lanes). At the large
       build the skid buffer has 27,985 registers and meets the clock by
       8 ps, the gearbox by 31 ps (``make synth SYNTH_BUILD=large``).
   * - 8
     - The single-port capture SRAM had two users, because a slip trigger
       could start a capture during read-back.
     - medium
     - One-shot capture armed by software, indirect read-back, and a data
       read during a capture gets PSLVERR.
     - Register test with a trigger in the setup clock of a read and reads in
       the clocks of the last write and after it. Top-level captures under
       traffic and output stalls, reads in the clocks where each fill starts
       and ends and during it, a re-arm, and a software reset during a fill
       followed by a capture. A formal proof of the read-back rule.
     - ``test-regs`` passes. ``test-top-capture`` passes on seeds 1 and 2,
       with all 4,096 symbols of each of its three captures equal to the
       carrier recovery tap. The capture read-back proof of ``make formal``
       passes (k-induction).
   * - 9
     - Top-level tests on the test build do not bound the large build, where
       loops cost sixteen times more symbols and the lock target is tightest.
     - medium
     - A make target outside CI runs the bit-exact test and the targets on
       the small and large builds. Per-state symbol budgets per build are in
       the acquisition chapter.
     - That make target, run before release.
     - ``make test-top-builds`` and the same models for the other cases were
       run on the current design, with every tap, acquisition control
       included, bit exact in every run. At the large build the QPSK,
       16-QAM (6.2·10\ :sup:`−4` to 7.7·10\ :sup:`−4`), relock,
       backpressure, singularity, QPSK front-end, joint-mode, α and L
       rewrite, DD-return and monitor cases pass on seeds 1 to 4, the slips
       case on seeds 1, 3 and 4 and the software reset case on seeds 1 to 3.
       Targets (a), (c) and (d) pass at the large build, where lock took at
       most 108,608 symbols against 2\ :sup:`17`. At the small build every
       case passes on seeds 1 to 4 but joint mode on seed 1, the software
       reset case on seed 3 and three 16-QAM front-end cases. Of the 16-QAM
       front-end cases 6 of 28 fail at the large build, four with a carrier
       slip in their counted superframes and two at offsets of +1/10 and
       −1/8 without one, and every failing case at the small build holds a
       slip (README, Known issues). The strong I/Q imbalance case passes at
       both.
   * - 10
     - A gap in adc_valid_i broke the look-ahead recursion and every
       cross-beat window.
     - medium
     - A gap is a discontinuity. The next beat carries the restart mark,
       every cross-beat structure restarts from it, and acquisition control
       treats the gap as loss of signal.
     - Top-level tests with a one-beat and a long gap in mid-traffic.
     - ``test-eq-loop``, ``test-cpr`` and ``test-ingress`` pass their gap
       cases. ``test-top-gap`` passes.
   * - R1
     - One reserved closing entry cannot end two aborted superframes. A
       superframe that overflows while the entry still holds the previous
       superframe's closing beat would lose its own tlast, and the FEC would
       join two superframes. A software reset in that state does the same.
     - high
     - After an abort, output restarts only at a superframe start that finds
       the reserved entry empty. Whole superframes before it are dropped and
       counted, without closing beats.
     - Gearbox and skid unit testbench, double-abort case.
     - ``test-gearbox`` passes its double-abort case.
   * - R2
     - Joint carrier recovery programmed before acquisition cannot start.
       With Y 45 degrees from X after CMA, the joint fourth-power reference
       cancels and ê never converges, and a row swap flips the learned
       relative phase.
     - high
     - Joint mode is only allowed by acquisition control once frame lock is
       reached and ê has settled, and is withdrawn on loss of lock, re-seed
       and row swap. Until then each polarization uses its own reference.
     - CPR unit testbench at 45 degrees with joint mode requested before it
       is allowed, and top-level 16-QAM acquisition with joint mode
       programmed from reset.
     - ``test-acq`` checks in every clock that joint mode is allowed only in
       LOCKED and passes (155 checks). ``test-top-joint-r2`` passes: 16-QAM with joint mode
       programmed from reset and Y at 45 degrees, every V(k) and V_J bit
       exact against the model and a BER of 4.5e-4 against 1.05e-3, and it
       passes on seeds 1 to 4 at the test and large builds. At the small
       build it fails on seed 1 with repeated slips after the entry to joint
       mode (README, Known issues).
   * - R3
     - A lasting ADC gap leaves the FEC with an open superframe, because no
       further beat reaches the output stage to close it.
     - high
     - The ingress sends a stop mark behind the last valid beat before a gap.
       Every unit forwards it with its fixed latency, and the output stage
       closes any open superframe with tlast and abort and discards data
       until a superframe that starts while locked.
     - Gearbox and skid unit testbench with a stop mark in mid-superframe,
       and a top-level long-gap test.
     - ``test-gearbox`` passes its stop-mark case. ``test-top-gap`` passes.
   * - R4
     - A quadrant correction that emerges inside the preamble splits the
       preamble between two quadrants, so the correlator's coherent sum lies
       between them and the preamble can set a wrong Q.
     - medium
     - The correlator removes each beat's recorded Q from the decisions
       before correlation, so the sum gives the absolute quadrant whatever
       tags the preamble carries.
     - Frame test with a Q change inside the preamble.
     - ``test-frame`` passes its case with a Q change inside the preamble.
