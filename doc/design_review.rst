Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show. A second reading of the plan later added cases R1 to
R4. The changes to acquisition, the equalizer seed and joint carrier recovery
that followed the measurements at the large build were reviewed the same way
and added cases R5 to R11. Cases R12 to R17 came from runs of the whole
block against its stated behaviour, and their fixes were reviewed the same
way. Each row gives the failing case, its severity, the fix now in the design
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
       passes on seeds 1 to 4 at the test, small and large builds. With the
       guard off the outputs correlate at 1.000 in FRAME at the test and
       small builds and at 0.995 and 0.996 at the large build. With the
       guard on they correlate at 0.024 to 0.031 after lock at the test
       build, 0.023 to 0.045 at the small build and 0.033 to 0.054 at the
       large build. The guard fires once before lock in every run, and the
       block locks 51,312 to 54,000, 68,160 to 70,976 and 122,624 to
       133,696 symbols after the first ADC beat. Of these, 5,288 to 5,908,
       11,472 to 11,744 and 22,912 to 24,576 symbols belong to the pass that
       the guard restart cut short, which the test adds to its lock budget
       of 2\ :sup:`17` symbols. In a run with the guard turned on in the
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
       run on the final design (but for the enable of four assertions of the
       derotation), with every tap, acquisition control included, bit exact
       in every run. At the small and large builds the QPSK, 16-QAM, slips,
       relock, backpressure, software and hardware reset, singularity, QPSK
       and 16-QAM front-end, joint-mode, 45-degree lock and joint-entry slip
       cases pass on seeds 1 to 4, and targets (a), (c) and (d), the α and L
       rewrite, DD-return, gap, polarization-off and monitor cases pass. The
       28 16-QAM front-end cases at the large build read 44 to 96 errors
       against 100, each counted outside the window of its carrier slip
       (four cases held one). Lock took at most 106,816 symbols against
       2\ :sup:`17` at the large build. ``test-top-backend`` corrects every
       slip at both builds, with superframes in the first and the last lane.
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
       build it failed on 4 of seeds 1 to 160, where a Y slip just before the
       entry to joint mode left a quarter-turn error of the relative phase
       that confirmed itself. The quarter turn is now taken from each
       polarization's own reference and the relative-phase average is updated
       only within 45 degrees of itself (carrier recovery chapter, Joint
       mode), and the test counts its limit outside the correction window of
       each carrier slip. It passes on all 160 seeds at the small build.
       ``test-top-joint-entry-y-slip`` places a Y slip a few blocks before the
       entry and checks that the relative phase keeps no quadrant error. It
       failed on the earlier rule and passes on seeds 1 to 5, 7 and 8 at the
       test and small builds and 1 to 4 at the large build; seed 6 at the
       test build fails on the level of its check (README, Known issues).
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
   * - R5
     - A channel whose polarization rotation is near 45 degrees puts the
       diagonal CMA seed at the saddle of the CMA cost, and at the large
       build the blind adaptation does not leave it (11 of 150 random
       channels). When a failed attempt turns the seed, the second attempt
       cannot end within 2\ :sup:`17` symbols, because the first has
       already taken about 80,000.
     - high
     - The first attempt takes the orientation (diagonal, real or complex
       45 degree rotation) whose first output row has the smallest fourth
       moment over its squared power in TIMING, and a failed attempt turns
       from it.
     - ``test-top-lock-45-degrees`` at every build, target (c) at the large
       build, and the slip-rate harness from lock on 150 channels at every
       build.
     - ``test-top-lock-45-degrees`` passes on seeds 1 to 4 at every build,
       each in its first attempt, the large build from 93,440 to 107,200
       symbols (156,736 to 173,760 with a second attempt before the choice).
       Target (c) at the large build locked 80 of 80 runs on seeds 1 and 2
       within 106,816 symbols. On 150 channels per build every channel locked
       in its first attempt, at most 107,584 symbols at the large build.
   * - R6
     - The early-loss rule passes a lock on mixed outputs when the slip unit
       corrects the pilots. At 15 slips per superframe each slip costs only
       its confirming pilots, so the first pilot window stays within its
       limit while about 17 % of the data symbols are wrong.
     - high
     - A first pilot window of a LOCKED visit that holds more than four
       slips confirmed by the slip unit is an early loss as well.
     - Acquisition unit testbench with 4, 5 and 6 slips in first and later
       windows, and the 64-lane slip-rate channels that had locked mixed.
     - ``test-acq`` passes its slip-limit cases. On the design before the
       orientation choice, channels 13, 54, 89 and 114 at the large build
       ended their mixed first lock in an early loss. With the orientation
       choice none of the 150 channels locks mixed.
   * - R7
     - The per-state lock budget left out fixed overheads (the loss-of-signal
       windows after the first ADC beat, the clock from LOS to TIMING and the
       clock each block-counted state adds), so the large build's stated
       margin was negative.
     - medium
     - A fixed-overhead row per build in the acquisition chapter. The
       16-QAM budget of the large build is 1,216 symbols over 2\ :sup:`17`
       when every state runs to its bound. The state lengths were not
       changed.
     - Target (c) at every build.
     - Measured lock times stay far inside the target (see R5), because
       TIMING and FRAME end well before their bounds.
   * - R8
     - Guard events can reach acquisition control in LOS and TIMING (blocks
       that ended unfrozen still load after a timeout, and a pending guard
       request replaces one of those loads), and an event in the clock that
       leaves LOS sends the unit to CMA without a reseed or shifted seed.
     - medium
     - Acquisition control ignores ``singular_event`` in LOS and TIMING,
       which covers the clock that leaves LOS.
     - Acquisition unit testbench and proof, control-properties testbench.
     - ``test-acq`` passes its cases of events in LOS, in the LOS-exit clock
       and in TIMING. ``make formal-acq`` proves the changed guard rule at
       the three sizes. A guard request still pending at a reseed is not
       flushed by the adaptation (README, Known issues).
   * - R9
     - A refused guard event in LOCKED left joint mode allowed after the
       adaptation had re-seeded the Y row, so the relative phase jumped while
       its quarter turn was held and X's joint decisions failed for at least
       104 cycles.
     - medium
     - Every guard event in LOCKED, accepted or refused, withdraws
       ``cpr_joint_allowed`` until the next entry to LOCKED.
     - Acquisition unit testbench, proof and control-properties testbench.
     - ``test-acq`` passes its refused-event case. ``test-control-props``
       checks the withdrawal in every clock (98 withdrawals in its run).
   * - R10
     - The chapters did not say which reseeds turn the seed orientation, nor
       how a row swap ranks against a timeout, a guard event or LOS in the
       same clock. The swap hold kept counting after FRAME was left.
     - low
     - Both rules are stated in the acquisition chapter, and the hold clears
       when FRAME is left.
     - Acquisition unit testbench and proof.
     - ``test-acq`` passes a manual entry to TIMING (no turn) and a guard
       restart during the swap hold. ``make formal-acq`` checks that the hold
       has ended once FRAME is left.
   * - R11
     - A channel on which every orientation locks mixed would cycle through
       the orientations for ever, unseen by software.
     - low
     - The cycle is stated beside the guard and pilot-loss cycles, and
       ``CNT_EARLY_LOSSES`` counts early losses.
     - Register file testbench.
     - ``test-regs`` passes with the new counter and its clear.
   * - R12
     - In 16-QAM a sub-block whose fourth-power window holds only
       middle-ring symbols has a zero sum, and the tentative reference took
       the CORDIC angle of the zero vector. Bursts of 20 middle-ring symbols
       on a clean channel gave hundreds of bit errors and confirmed slips per
       eight superframes. The relative phase of joint mode and the monitor's
       phase samples acted on zero vectors the same way.
     - high
     - An empty sum (and an empty joint sum) holds θ of the previous
       sub-block, the relative phase keeps its value while its average is
       zero, and the monitor forms no phase sample from a zero vector.
     - ``test-top-qam16-middle-bursts``, carrier recovery unit testbench
       burst cases, monitor unit testbench zero case.
     - All fail on the design before the fix at the test build. The
       top-level test passes on seeds 1 to 4 at the test, small and large
       builds after it.
   * - R13
     - A timing loop that acquired while the ingress loops were still
       settling after a loss of signal was left near −300 ppm, outside its
       pull-in, and no TIMING timeout restarted it, because the TED kept
       its lock state through every timeout.
     - high
     - Every timeout taken with the TED out of lock lowers ``ted_enable``
       for one clock, so the loop acquires again, and the ingress loops take
       their reset values in every clock of LOS, so the first acquisition
       after it starts as after a reset.
     - ``test-top-timing-restart``, ``test-top-ingress-range``, acquisition
       and ingress unit testbenches, acquisition proof.
     - Locks within 2\ :sup:`17` symbols of the clean channel's first
       preamble on seeds 1 to 4 at every build. The design with the restart
       alone failed seeds 1 and 3 at the small build and 1, 2 and 4 at the
       large build.
   * - R14
     - After a timeout's reseed the adaptation applied the updates of blocks
       filtered with the old, collapsed bank to the new seed. At the large
       build about 30 such updates pulled both rows back onto one
       polarization, so a channel whose Y polarization had been off never
       relocked without a reset.
     - high
     - Every rewrite of the taps drops the blocks in flight and those of an
       earlier bank, and a guard re-seed followed by a seed gives no event.
     - ``test-top-pol-return``, adaptation unit testbench.
     - Fails on the design before the fix at the large build (seed 3),
       passes on seeds 1 to 4 after it.
   * - R15
     - ``MODULATION`` written in LOCKED reached the units at different
       times. A superframe was sliced in two modulations, the gearbox packed
       it in a third view of the setting, and LLRs of value 0 and misplaced
       tags followed.
     - high
     - The frame unit applies a new modulation at a superframe start it
       predicts at the equalizer output, and the modulation travels in the
       metadata of every beat to each unit that uses it.
     - ``test-top-modulation``, frame and gearbox unit testbenches, gearbox
       proofs.
     - Fails on seeds 1 to 4 at the test build before the fix, passes on
       seeds 1 to 4 at the test, small and large builds after it.
   * - R16
     - At the large build the DD state (64 blocks) ended before its first
       update reached the taps (about 130 blocks), so lock was declared on
       CMA or RDE taps.
     - medium
     - DD lasts ``DD_SETTLE`` blocks more, the update delay of each build.
       The seed orientation compares its rows by the fourth moment over the
       squared power, because under polarization-dependent loss the raw
       fourth moment chose a weak row near an equal split, from which one
       row stayed mixed through DD and LOCKED.
     - ``test-top-dd-settle``, acquisition unit testbench and proof, target
       (c) at the large build, adaptation unit testbench.
     - Target (c) is met at the large build, and ``test-top-dd-settle``
       passes on seeds 1 to 4 at every build.
   * - R17
     - The port minimum delays of the unit runs credited both sides of a
       connection with 5 % of the period, so 174 ps of every connection
       between units was checked for hold by no run, and no clock
       uncertainty, drive or load was set.
     - medium
     - Output minimum delays cover the receiver's credit and the skew
       between separately built clock trees. Setup and hold uncertainty, a
       driving cell and a load are set.
     - ``make pnr`` at both corners.
     - See the implementation chapter.
