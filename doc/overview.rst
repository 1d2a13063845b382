Design overview
===============

Menkib-DSP recovers the data of a dual-polarization QPSK or 16-QAM signal
from four ADC rails at two samples per symbol. It processes ``LANES`` symbols
per clock on both polarizations and delivers 6-bit LLRs to the FEC over
AXI4-Stream. One clock serves the datapath and the APB port.

.. code-block:: text

   ADC rails ─► ingress ─► MIMO equalizer ─► frequency offset ─► CPR ─► frame ─► slip ─► demapper ─► gearbox ─► skid ─► AXI4-Stream
                  │              ▲                                 │       │        │
                  ▼              │                                 ▼       ▼        ▼
                 TED       adaptation ◄────────────────────────────┘   acquisition control, monitor, capture
                  │
                  ▼
            PLL frequency word                    APB4 ─► register file ─► settings of every unit

Builds
------

The three builds share one RTL tree. The build file lists set the package
parameters through defines.

.. list-table::
   :header-rows: 1

   * - Build
     - File list
     - LANES
     - NTAPS
     - GRAD_LANES
   * - test
     - ``rtl/mkb_test.f``
     - 4
     - 15
     - 4
   * - small
     - ``rtl/mkb_small.f``
     - 16
     - 9
     - 16
   * - large
     - ``rtl/mkb_large.f``
     - 64
     - 15
     - 16

Beats
-----

A beat is one clock's worth of data. Upstream of the equalizer it holds
2·LANES samples per rail, and downstream it holds LANES complex symbols per
polarization, lane 0 the oldest. Every beat carries a metadata word
(``meta_t``) with its valid bit and the 32-bit symbol tag of lane 0. Units add
fields as the beat passes: the NCO phase and step, the quadrant in force at
the CPR input, and after frame lock the superframe position of lane 0 and the
superframe-start, preamble and pilot lane masks.

Nothing stalls upstream of the skid buffer. Every unit is a fixed-latency
pipeline that forwards the metadata on every clock, invalid beats included,
so beats stay in order by construction and the tag shows it.

A gap in ``adc_valid_i`` is a discontinuity. The ingress puts a stop mark
(``stop`` with ``valid`` low) on the first clock of the gap and a restart mark
on the next valid beat. Every cross-beat structure restarts from a restart
mark, and the output stage closes an open superframe when the stop mark
reaches it.

Resets
------

``rst_ni`` clears every unit. The software datapath reset, a bit of the
control register, clears every datapath unit up to the gearbox's output stage
and leaves the register file, the APB port, the output stage and the skid
buffer running. While either reset is active the ADC samples are discarded.
The output stage treats a software reset like an overflow and closes an open
superframe with a tlast-and-abort beat, and ``m_axis_tvalid_o`` is never
withdrawn before its handshake.

Verification
------------

The top-level testbench drives the four ADC rails from a seeded C++ channel
model and checks the sign of every LLR against the transmitted payload. Each
unit from the ingress to the output stage is also compared bit for bit with
a C++ model written from its own chapter, on every beat of every top-level
test. The comparison is bound into the unit and feeds the model with that
unit's observed inputs, so a difference is reported at the unit that made it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Model inputs taken from the unit
     - Compared
   * - Ingress
     - ADC rails and ``adc_valid_i``, ``dc_freeze``, ``iq_freeze``,
       ``agc_freeze`` and ``ingress_restart``. The settings are those the
       testbench wrote over APB.
     - Every output beat with its metadata, and ``los``, ``power_x``,
       ``power_y`` and the settings input in every clock
   * - Timing error detector
     - Ingress output beats, ``enable_i`` and ``srst_i``. The settings are
       those the testbench wrote over APB.
     - ``freq_word_o``, ``status_o.freq_word``, ``status_o.locked`` and the
       settings input in every clock
   * - MIMO equalizer and adaptation
     - Equalizer input, carrier recovery output, adaptation settings and
       acquisition commands
     - Every output beat and ``bank_swap_o``, every coefficient load,
       ``error_power``
   * - Frequency offset
     - Equalizer output, settings, ``freeze_i``,
       ``average_restart_i``
     - Derotated symbols, ``nco_phase`` and ``nco_step``, the step register
   * - Carrier recovery
     - Input beat, quadrant, settings, superframe marks
     - z, decisions, tentative decisions, phasors, and V(k) and V_J of every
       lane at the internal taps
   * - Frame and slip
     - Input beat and settings
     - Symbols, decisions, metadata, quadrant and status
   * - Demapper
     - Input beat and settings
     - LLRs
   * - Gearbox, skid buffer and stream
     - Input beat and ``m_axis_tready_i``
     - Every push and every handshake

The equalizer and adaptation models run as a closed loop. The model equalizer
takes its coefficient loads from the model adaptation, which in turn sees the
model equalizer's output, so a fault in either unit shows at the equalizer
output and at the coefficient port. Only the carrier recovery output that the
decision-directed error uses is taken from the RTL, and that output is itself
compared with its model.

A comparison fails when a beat of the unit or of the model has no partner on
the other side, and when it compared no beat although its unit's input or
the stream port carried beats. The netlist of the whole block keeps only its
ports, so a gate-level run has the stream comparison alone.

Together these comparisons check the chain bit for bit from the ADC rails to
the LLRs. The ingress model takes the ADC beats at the unit's input, which the
channel model has already sampled at the instants of the sampling PLL model.
The timing loop moves those instants through the frequency word at the PLL
port, and that word is compared in every clock. The loop's model takes the
ingress output of the RTL, which is itself compared with the ingress model.

A change of the deskew settings while a beat is in the deskew stages has no
defined result (see the ingress chapter). The ingress comparison fails and
stops there, because its model cannot follow.

Bit errors and carrier slips
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A traffic test counts the payload bits of the superframes it waits for and
fails when their error rate is above the Gray-coded erfc curve of the
modulation taken 1.5 dB below the channel's SNR. In 16-QAM at 18 dB this
allows about 100 errors in three superframes, and a carrier slip that the
slip unit corrects costs about 84 of them. The 16-QAM tests at 18 dB
(``make test-top-qam16``, ``-backpressure``, ``-overflow``, ``-hw-reset``,
``-sw-reset``, ``-gap``, ``-zero``, the cases of ``-frontend-qam16``, and the
joint-mode cases ``-joint-r2`` and ``-joint-entry-y-slip``) therefore apply
the limit to the bits outside the correction window of each carrier slip.

A carrier slip is a slip that the slip unit confirms and that the carrier
recovery's phase shows as a quarter-turn step. The angle of V(k) less the
channel's carrier phase and the NCO phase is averaged over blocks of 32
symbols, and a step is taken where the average moves more than three quarters
of a quarter turn from its level, as in the slip-rate comparison of the block
with the float model. The step is looked for from eight pilot periods before
the confirming pilot to two after it, and it must turn the other way from the
slip unit's change of Q. The nearest step before the pilot is taken ahead of a
nearer one after it, and a step with no symbol past its boundary before the
pilot is passed over, because it belongs to a later slip of the same
polarization. The window covers the slipped polarization from the first symbol
of the last run past the quadrant boundary (an eighth of a turn from the level
before the step) up to the confirming pilot. The test prints each window with
its slip, its symbols and the bits and errors it leaves out, and it fails when

- a window is longer than two pilot periods (64 symbols),
- the counted bits hold more than one carrier slip, or
- the errors outside the windows exceed the limit on the bits outside them.

In joint mode a slip of the joint reference turns X and Y together, and the
slip unit confirms it on both polarizations at the same pilot. Two windows
that turn the same way and end at the same pilot, where that pilot's lane is
in joint mode, count as one carrier slip with a window on each polarization.

A slip that a test places in the channel as its stimulus is left out of the
count of carrier slips. Its window is left out of the bits like any other,
and the test fails when the slip unit has not confirmed it within two pilot
periods of the symbol at which it was placed, or when no window belongs to
it. A window belongs to a placed slip of its polarization that lies between
one pilot period before its step and its confirming pilot.

The number of payload bits a test needs is counted over all its bits. A
confirmed slip without a step, and a step without a confirmed slip (one that a
preamble corrects, say), are printed and their errors stay counted.

``make test-top-slips`` injects 24 slips of the channel's carrier phase on
both polarizations, and each one counts as corrected when at most 5 % of the
payload bits of both polarizations from two to ten pilot periods after it are
wrong, and all 24 must be corrected. A carrier slip of the run is natural when
no injected slip of its polarization lies between one pilot period before its
step and its confirming pilot. The window of a natural slip is left out of the
check window of an injected slip on the natural slip's polarization, and the
injected slip is judged on the bits that remain. The test prints every window
it leaves out with its beat, polarization, symbols and bits, and it fails when
a natural slip in a check window is corrected more than two pilot periods
after its step, or when one check window holds more than one natural slip.

Float chain model
~~~~~~~~~~~~~~~~~

Target (b) measures the penalty of the fixed-point design against a
floating-point model of the whole chain (``dv/float/float_chain.py``). The
block's run at each SNR records its ADC samples from the first beat, and the
model processes the same samples once, in order and in double precision. Each
unit runs the algorithm and the reset values of its chapter for the build
that made the record, without bit widths, rounding or saturation, and each
feedback keeps the delay of its chapter. The model reads no state of the
block. The first table gives the values of the test build.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Unit
     - Model
     - Delay kept
   * - Ingress
     - Leaky DC mean, sign-based correlation and balance loops and the AGC
     - DC mean 4 beats, c 14 beats, g and a 13 beats
   * - Timing
     - Gardner error summed over the beat, PI loop with the acquisition gains
       for 1,024 beats and the slip step, and a cubic Lagrange interpolator in
       place of the sampling PLL
     - 31 beats from the error of a beat to the first beat that it moves
   * - Equalizer and adaptation
     - 15 T/2-spaced taps from the half-band seed moved to the offset
       estimated over TIMING, CMA, RDE and DD errors of
       the adaptation chapter over the gradient lanes, a step of
       2\ :sup:`−10` per symbol in every mode and no leakage
     - The update from block *j* first filters block *j* + 3 (CMA and RDE)
       or *j* + 8 (DD)
   * - Frequency offset
     - Differential fourth power over the ring pairs of both polarizations,
       average with a leak of 2\ :sup:`−12` per beat, NCO
     - The step of a beat is the estimate of 33 beats before
   * - Carrier recovery
     - Tentative pass over a 16-symbol window and the forgetting-factor
       estimate (α = 0x7333, L = 10) per polarization
     - The window ends at symbol *k* − 1
   * - Frame, slip and demapper
     - Quadrant from every preamble with 33 matches on both polarizations,
       the pilot rule of the slip unit, and the bits of the nearest point,
       which are the signs of the max-log LLRs
     - None

The DD error of a block is used when the block then at the equalizer output
is in DD, because the carrier recovery output reaches the adaptation 82
clocks after the equalizer output (six blocks in the test build). The record
is processed in steps no longer than the shortest delay in force, so no value
is used before the chain could have formed it.

Acquisition follows a fixed schedule in place of acquisition control. The
state lengths are those of the acquisition chapter. LOS lasts until loss of
signal clears after its two good windows (136 beats in the test build),
TIMING lasts two lock windows, the shortest the lock rule allows, and FRAME
one and a half superframes, the mean time to a frame lock.

.. list-table::
   :header-rows: 1

   * - State
     - Length
     - Start, test build
   * - LOS (loops frozen, timing loop off)
     - 136, 42 and 20 beats
     - beat 0
   * - TIMING
     - 2,048, 1,024 and 512 beats
     - beat 136
   * - CMA
     - 64 blocks
     - block 137
   * - FOE (frequency-offset step follows the estimate from here on)
     - 384 blocks
     - block 201
   * - RDE and FRAME (CMA in QPSK)
     - 162 blocks (98 in QPSK)
     - block 585
   * - DD
     - 75 blocks
     - block 747 (683 in QPSK)
   * - LOCKED, DD
     - to the end
     - block 822 (758 in QPSK)

Bits are counted from the row sampled when the block delivered its first
superframe, or from one superframe after the model enters LOCKED where that is
later. The model still differs from
the block as follows.

- Its interpolator works on samples that the block's own timing loop has
  already placed, so the ADC instants are the block's and the model's loop
  only follows what the block leaves.
- The ingress loops run on the ADC samples ahead of the interpolator, while
  the block samples at the instants of its PLL before its ingress.
- There is no deskew, singularity guard, weak-beat rule, timing lock
  detector or frame search. Target (b) has no skew, no polarization rotation
  and no gap.
- The adaptation drops no block when it changes from the equalizer stream
  to the carrier recovery stream.

A top-level test prints an event trace when its make target is given
``TRACE=1``. It lists acquisition state changes, timing lock, swap detection,
row swaps with the first equalizer beat filtered by the swapped rows, and every
strong frame search or lock check with its lane and its four match counts,
each with its clock. ``TRACE=2`` adds the pilot errors at every superframe
boundary and the error power, FOE step and frequency word every 16 blocks, and
``TRACE=3`` adds every frame search.

Carrier offset and the equalizer seed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

CMA starts from the half-band seed moved to the carrier offset. While
acquisition control is in TIMING, the adaptation sums the lag-one products
x[*n*]·conj(x[*n* − 1]) of the equalizer input over the last four lanes of
both polarizations. The angle of that sum is π·\ *f* at two samples per
symbol, without ambiguity inside the sampled band, and at the entry to CMA
each tap of the seed is turned by exp(j·π·\ *f*·(*n* − *c*)) (equalizer
adaptation chapter, Shifted seed, and acquisition control chapter, States).

A seed centred on zero frequency passes noise over a band about *f* wide at
one edge, where the input carries no signal, and cuts the signal's other
edge. The gradient moves the taps in that noise band roughly the input SNR
times more slowly than in the band, and at the large build the blind step per
block is held down by the update delay with 16 of the 64 lanes in the
gradient. With the unshifted seed the taps kept part of that noise through
acquisition and the first superframes of lock, and the equalizer output grew
noisier with the offset. The float chain model showed the same growth on the
same ADC samples, so it belongs to the algorithm and not to the fixed-point
design. In a run of 40 superframes at +1/8 on seed 1 at the large build the
excess over the run without an offset fell from 0.26 dB over the first 4,096
symbols measured to 0.14 dB over the last, and the same residue disturbed the
fourth-power estimate, whose step was 445 to 2,071 NCO units from the offset
at the end of the FOE state in the three runs traced at ±1/8.

The table gives the error power of the equalizer output against the sent
symbols in the 16-QAM front-end channel at 18 dB, after the channel's carrier
phase is taken out and a complex gain per polarization is fitted over every
1,024 symbols. Each figure is the mean over both signs of the offset and
seeds 1 to 4, taken over eight superframes from the third output superframe
on. The offsets of ±1/8 are those of the front-end cases, 2 % inside the
estimator's range.

.. list-table:: Equalizer error power (dB), block and float chain model
   :header-rows: 1

   * - Build and seed
     - 0
     - ±0.05
     - ±0.1
     - ±1/8
   * - test, block, shifted
     - −17.93
     - −17.93
     - −17.94
     - −17.93
   * - test, float model, shifted
     - −17.62
     - −17.70
     - −17.74
     - −17.71
   * - test, block, unshifted
     - −17.93
     - −17.92
     - −17.90
     - −17.88
   * - test, float model, unshifted
     - −17.62
     - −17.70
     - −17.70
     - −17.65
   * - small, block, unshifted
     - −17.83
     - −17.82
     - −17.78
     - −17.75
   * - small, float model, unshifted
     - −17.74
     - −17.75
     - −17.72
     - −17.69
   * - large, block, unshifted
     - −17.93
     - −17.88
     - −17.77
     - −17.72
   * - large, float model, unshifted
     - −17.89
     - −17.87
     - −17.76
     - −17.71

At the test build the shifted seed removes the block's growth of 0.05 dB at
±1/8. The block's BER over the 28 runs was 6.1·10\ :sup:`−4` without an
offset and 6.7·10\ :sup:`−4` at ±1/8, with four carrier slips in 224
superframes, one at +0.05, one at +0.1 and two at +1/8. At the large build
the shifted seed gives −17.93 dB without an offset and −17.92 to −17.94 dB
at every offset up to ±1/8 (means over seeds 1 to 4 and both signs), the
frequency-offset output is within 0.01 dB of it, and the step is within 614
NCO units of the offset after the FOE state, on the RTL before the seed
orientation. The small build was not measured with the shifted seed. On the
large build's ADC
samples, seeds 1 to 4, a form of the model's rule that summed every sample
pair of TIMING gave −17.84 to −17.96 dB at every offset up to ±1/8, and a BER
of 7.1·10\ :sup:`−4` without an offset and 7.6·10\ :sup:`−4` at ±1/8 against
6.3·10\ :sup:`−4` and 9.6·10\ :sup:`−4` with the unshifted seed.

With the unshifted seed, the output of the frequency-offset unit, with the
NCO phase also taken out, was within 0.01 dB of the equalizer output at every
build and offset. The strobe jitter against the channel's symbol instants
stayed between 0.0014 and 0.0017 symbol rms at the large build whatever the
offset. At the large build the growth was unchanged when the sampling
instants were held at the channel's rate, the I/Q and AGC loops were held or
the NCO was driven with the exact step, and it widened to 0.25 dB when the
adaptation was frozen after lock, so it lay in the taps.

A second change of the float model, which the block does not make, replaces
the taps when RDE starts by the seed moved to the frequency-offset estimate,
each of the four filters scaled by its own centre tap over the seed's centre
tap. With the unshifted seed at CMA it gave about the same equalizer figures
as the shifted seed except in one run at +1/8, where the model's estimate had
crossed the range end at that point and the moved seed went the wrong way
(−7.0 dB).

The figures come from ``make offset-probe`` with ``PROBE_DUMP=1`` and the
file list and model folder of each build. ``PROBE_FREEZE`` selects the loops
held from one superframe after the first output beat (the I/Q and AGC hold
in a model built with ``PROBE_HOLD=1``), ``PROBE_FRAMES=40``
gives the long run and ``TRACE=2`` the frequency-offset step. The float
model runs again on the same records with ``make offset-probe-float``, and
``PROBE_FLOAT_ARGS=--no-seed-shift`` or ``--reshape`` select the unshifted
seed or the second change.

Formal proofs
~~~~~~~~~~~~~

``make formal`` proves control rules of the block with SymbiYosys and the
Bitwuzla solver, each by k-induction and therefore for traces of any length.
Each proof has a cover run that must reach the cases its properties are about,
so a property that holds only because its condition never occurs fails the
run. A proof or cover run that ends without an answer also fails. The proofs
of the skid buffer, the compaction and the output stage are described in the
gearbox chapter (Verification). The four below read the RTL as it is, with a
checker beside it that computes the expected behaviour from the chapters.

Each control proof runs at the sizes of the test, small and large builds
(4, 16 and 64 lanes with their tap counts and ``SWAP_HOLD``), and its cover
run at the test build. k is the induction depth, and the cover depth is the
bound of the cover run with the deepest step that a cover needed.

.. list-table:: Control proofs, times on 8 shared cores under load
   :header-rows: 1
   :widths: 22 26 6 22 12 12

   * - Proof
     - Scope and cuts
     - k
     - Proof time (test, small, large)
     - Cover depth
     - Cover time
   * - Equalizer banks (``make formal-eq_bank``)
     - equalizer, filters cut
     - 4
     - 18 s, 10 s, 31 s
     - 40 (12)
     - 23 s
   * - Shadowed settings (``make formal-shadow``)
     - register file, status inputs free
     - 3
     - 7 s, 8 s, 7 s
     - 12 (9)
     - 35 s
   * - Capture read-back (``make formal-capture``)
     - register file and capture unit, RAM whole (1,024, 256 and 64 words)
     - 3
     - 6 s, 11 s, 38 s
     - 16 (14)
     - 15 s
   * - Acquisition timeouts (``make formal-acq``)
     - whole unit, every input and setting free in every clock
     - 3
     - 2 s, 4 s, 3 s
     - 16 (14)
     - 35 s

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Proof
     - Properties
   * - Equalizer banks
     - Every valid beat that does not start a block is filtered with the bank
       of the valid beat before it, so a block never mixes two banks. The
       active bank is the centre spike after either reset and changes only
       with a block-start beat while a load from an earlier clock is
       pending, to the last bank loaded. ``block_o`` and ``bank_swap_o``
       follow the block starts and swaps by ``LATENCY`` clocks, and a swap
       comes with a valid beat.
   * - Shadowed settings
     - The shadowed fields of ``cfg_o`` change only in the clock after an
       application event (a superframe boundary with the frame unit locked,
       a block tick with it unlocked, or SRST, LOS or TIMING) that finds
       HOLD at 0 or a commit pending, so with HOLD at 1 nothing changes
       without a commit. After such an event with a copy pending, every
       shadowed field equals its software copy as it stood in the clock of
       the event, so the settings of one commit move together and a write
       in that clock stays pending. With no copy pending every field equals
       its copy, and a read of ``STATE`` shows in bits 11 and 15 the pending
       and commit marks of its setup phase.
   * - Capture read-back
     - A ``CAPTURE_DATA`` read whose setup phase finds ``filling`` high
       answers PSLVERR and reads 0. A read without error of the watched
       symbol returns its slot of the word last written to the RAM before
       the setup phase, so no read returns data of a fill in progress. The
       RAM is never read in a clock with a write or while ``filling`` is
       high.
   * - Acquisition timeouts
     - A state with a nonzero timeout *L* (TIMING to DD) that has lasted *L*
       clocks since its entry or since the last accepted guard event is left
       in the next clock, by a change of state or, from TIMING, by a timeout
       pulse. A guard event is accepted only while the attempt has had fewer
       than ``guard_restarts`` of them, so with the settings held CMA lasts
       at most (``guard_restarts`` + 1)·(*L* + 1) clocks per attempt and
       every other state *L* + 1 clocks per visit. ``guard_limit`` pulses in
       exactly the clocks after the first refused event of each attempt. LOS
       with ``los`` low is left in the next clock. A loss of frame lock in DD
       returns to FRAME only while the attempt has had fewer than
       ``frame_returns`` returns, ``return_limit`` pulses in exactly the
       clocks after the other losses, and with the settings held the visits
       of an attempt keep to the counts of the acquisition chapter (Attempt
       bound). ``seed_estimate`` is high exactly in TIMING, ``seed_restart``
       exactly in the first clock of TIMING after LOS and
       ``adapt_shift_seed`` exactly in the first clock of CMA after TIMING.
       The seed orientation turns with every reseed pulse outside LOS and is
       diagonal in LOS, and LOCKED is left for TIMING outside manual mode
       only with a reseed and a ``lock_lost`` pulse.

Each checker keeps its own copy of the state it needs and reads the ports of
the unit, apart from two internal points. These are the active bank that the
equalizer gives its filters and the write port of the capture RAM. The
equalizer checker counts blocks from the restart marks and keeps the last
loaded bank and the pending mark. A beat on ``meta_i`` in clock *t* is
filtered with the active bank of clock *t* + 1. The shadow checker keeps the
software copies of the eight shadowed registers from the accepted writes (byte
strobes and field mask), HOLD, the pending mark and the commit mark. The
capture checker keeps ``CAPTURE_ADDR`` from the register map and the last word written to the RAM at
one symbol address, the watched symbol, which the solver chooses freely and
holds. The acquisition checker counts the clocks of the current state from its
entry and from each accepted guard event. It keeps its own count of accepted
events and its own mark of a refused one, both cleared on every entry to
TIMING or LOCKED seen on the state port and at a software reset. Its clock
count, restart count and mark are also asserted equal to the unit's timer,
restart count and refusal mark, which makes the properties inductive at
depth 3.

The APB requester of the register file proofs is held to the protocol. An
access phase follows each setup phase with the address, direction, data and
strobes unchanged, and ``penable_i`` is high only in an access phase. The
equalizer proof assumes restart marks only on valid beats, as the unit's own
assertion requires, and replaces the filters by a stand-in with the same
ports, because the products do not act on the bank. The capture unit takes its
settings, commands and software reset from the register file, and its trigger
inputs and tap beats are free. A fill takes 1,024 beats at four lanes, longer
than the cover run, so the covered reads without error follow a fill stopped
by a software reset or come in the clock of a trigger. Completed fills are
read back in simulation. In acquisition control LOCKED has no timeout and a
zero timeout turns the rule off, as the chapter specifies. The timer is 20
bits wide and the restart count 8 bits as in the design, so the proof holds
for every timeout and every bound.

The same properties run as concurrent assertions in a testbench that connects
the equalizer (15 taps), the register file, the capture unit and acquisition
control as the top level does, with random APB traffic, short timeouts and
random status (``make test-control-props``, 200,000 clocks, also run in the
second simulator). The traffic sets and clears HOLD and writes commits.
Guard events come rarely and in bursts of one in 30 clocks, and the guard
bound is drawn from 0 to 4 and the return bound from 0 to 3 with every set
of short timeouts in place of the register values, so that bounds run out
within an attempt. Every attempt run with held settings and every timeout in
use is also checked against the attempt bound B of the acquisition chapter. It fails unless
bank swaps, applications at a boundary and at a block tick, applications by a
commit under HOLD, events passed under HOLD without a commit, refused reads,
reads of the watched symbol (some of them after a completed fill), completed
fills, timeouts, guard restarts, refused guard events, ``guard_limit`` pulses,
returns to FRAME, ``return_limit`` pulses, attempts checked against B and
locks all occur.
