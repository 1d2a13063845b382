Acquisition control
===================

Acquisition control (``mkb_acq``) sequences the loops from loss of signal to
lock. It is one state register with a clock timer and a block counter, and
every command is decoded from the state register, so a command changes in
the clock after the state does. ``ted_enable`` is also lowered by a
registered restart flag (rule 4 below). The pulse commands (``adapt_reseed``,
``adapt_shift_seed``, ``adapt_swap_rows``, ``seed_restart``) and the status pulses (``lock_lost``, ``relock``,
``timeout``, ``guard_limit``, ``return_limit``, ``early_loss``) are registered
and last one clock.

States
------

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - State
     - Commands
     - Leaves when
   * - LOS
     - ``ted_enable`` low, ``ingress_restart`` high, DC, I/Q, AGC,
       adaptation and FOE frozen
     - ``los`` is low: TIMING with a reseed pulse
   * - TIMING
     - TED enabled, except in the first clock after a timeout taken with
       the TED out of lock, adaptation and FOE frozen, offset estimate running
       (``seed_estimate``)
     - ``ted_status.locked``: CMA
   * - CMA
     - adaptation in CMA, FOE frozen, ``adapt_shift_seed`` in the first clock
       with the seed orientation of the attempt
     - ``cma_blocks`` block ticks: FOE
   * - FOE
     - FOE running, adaptation in CMA, ``foe_restart`` in the first clock
     - ``foe_settle_blocks`` ticks: RDE in 16-QAM, else FRAME
   * - RDE
     - adaptation in RDE
     - ``rde_blocks`` ticks: FRAME
   * - FRAME
     - ``frame_search`` high, adaptation in RDE (16-QAM) or CMA
     - frame locked: DD, or LOCKED when ``dd_blocks`` is 0
   * - DD
     - adaptation in DD, ``frame_search`` high
     - ``DD_SETTLE`` + ``dd_blocks`` ticks with the frame locked: LOCKED
       (see `DD length`_). Frame lock lost:
       FRAME, or TIMING with a reseed when the attempt has no returns left
       (see `Frame returns`_)
   * - LOCKED
     - ``locked`` and ``cpr_joint_allowed`` high, adaptation in DD when
       ``dd_blocks`` is not 0, else as in FRAME
     - frame lock lost or pilot errors over the limit: FRAME with a
       ``lock_lost`` pulse. Pilot errors over the limit in the first
       window of the visit: TIMING with a reseed, a ``lock_lost`` and an
       ``early_loss`` pulse (see `Early loss`_)

The block tick ``block_i`` is the equalizer's ``block_o``, one per 64-symbol
block at the equalizer output whether the taps load or not. The block counter
and the timer restart at every state change. The counter holds the ticks of
the earlier clocks of the visit, and a state that ends on a block count is
left at the end of the first clock in which the counter holds that count, so
the next state shows two clocks after the tick that completed it. Because the tick does not wait
for the taps, the first CMA update reaches the equalizer a few blocks into the
state (the update delay of the equalizer adaptation chapter), so
``cma_blocks`` counts blocks of symbols and not tap updates.

With ``ADAPT_BYPASS`` set the sequence is the same. The taps stay at the
centre spike through CMA and RDE, which end on their block counts, and
acquisition goes on through FOE and FRAME to LOCKED.

The default sequence is the same for both modulations apart from RDE, which
runs in 16-QAM only: CMA, FOE, RDE, FRAME, DD until ``dd_blocks`` blocks
filtered with DD-updated taps have passed (see `DD length`_), and LOCKED
with the adaptation kept in DD. DD is entered only after the frame unit has set the quadrant, because the DD error is rotated back through the
quadrant of the beat. The CMA and RDE errors of 16-QAM stay large at the best
taps and keep the taps noisy, while the DD error shrinks with the noise, so DD
stays on in LOCKED to track the channel.
Setting ``dd_blocks`` to 0 leaves the DD state out, and LOCKED then keeps
the acquisition mode (RDE in 16-QAM, CMA in QPSK).

Rules that apply in every state, in this order of priority:

#. ``srst_i`` sends the unit to LOS and clears every register.
#. With ``cfg_i.manual`` set the state is ``cfg_i.manual_state`` from the next
   clock. Timeouts, transitions, swap handling and status pulses are off,
   and the commands are those of the forced state.
#. ``ingress_status.los`` sends the unit to LOS from any state. Leaving
   LOCKED this way gives a ``lock_lost`` pulse. The ingress decides ``los``
   on windows of beats and sets it at once in a gap (see the ingress chapter,
   Loss of signal), and every clock with ``los`` high counts here. The unit
   stays in LOS for at least one clock and then restarts
   from TIMING with a reseed, and the TED, which is disabled in LOS, starts
   its loop again. In LOS the ingress loops are held at their reset values
   (ingress chapter, Restart), so the acquisition after a loss of signal
   starts from the state of a reset, whatever input came before.
#. A state with a nonzero timeout (TIMING to DD) that stays for that many
   clocks goes to TIMING with a reseed pulse and a ``timeout`` pulse. When
   ``ted_status.locked`` is low in the clock of the timeout, in whichever
   state, ``ted_enable`` is low for exactly one clock, the clock after the
   timeout, in which the reseed and ``timeout`` pulses are high. The TED
   clears its loop there and starts its acquisition again from the next
   clock (timing error detector chapter, Acquisition), so a loop left outside
   its pull-in range is restarted by the next timeout and does not wait for
   a loss of signal. Such a loop can still report lock now and then, long
   enough to leave TIMING, so a timeout of TIMING alone would not reach it. A
   timeout with ``ted_status.locked`` high leaves ``ted_enable`` high, and
   the TED keeps its lock, so TIMING passes in one clock when it still holds.
#. ``adapt_status.singular_event`` sends the unit to CMA and restarts the
   timer and the block counter, also when it is in CMA already, as long as
   the attempt has restarts left (see `Guard restarts`_). No reseed pulse
   goes out, because the adaptation has already re-seeded the Y row from the
   X row, and CMA is the state that converges that row blind onto the other
   polarization. Leaving LOCKED this way gives a ``lock_lost`` pulse. The
   event is ignored while the state register holds LOS or TIMING, which
   includes the clock in which LOS is left. Blocks that ended before the
   adaptation froze can still load about 20 clocks after the entry to LOS,
   and a pending guard request replaces one of those loads, so an event can
   reach a short LOS. After a timeout the seed write drops every block in
   flight and withholds the event of a guard re-seed written just before it
   (equalizer adaptation chapter, Blocks after a rewrite). Taken in LOS or
   TIMING, it would send the unit to CMA without
   the reseed of TIMING and without the shifted seed. An ignored event is not
   counted and gives no ``guard_limit`` pulse.

``foe_restart`` is high for exactly one clock, the first clock in which the
state register holds FOE after holding another state in the clock before.
Manual entry to FOE raises it too, and a software reset clears it. It
restarts the average of the frequency-offset unit (see the frequency-offset
chapter, Reset and restart), so in the FOE state the average holds that
state's terms only.

``seed_estimate`` is high in every clock in which the state register holds
TIMING, and the adaptation sums the lag-one products of the equalizer input in
those clocks (equalizer adaptation chapter, Shifted seed). ``seed_restart`` is
high for one clock, the first clock of TIMING after LOS, and clears that sum.
``adapt_shift_seed`` is high for one clock, the first clock of CMA after
TIMING, and makes the adaptation write the half-band seed moved to the
estimated carrier offset, so CMA starts from it. Both pulses follow the state
register as ``foe_restart`` does, in manual mode too, and a software reset
clears them.

The estimate restarts only when LOS is left, because a loss of signal may
bring another carrier. A timeout or a return limit sends the unit to TIMING
with a reseed, which writes the half-band seed, and the estimate goes on from
the sum of the earlier visits. The TED usually still holds its lock then, so
TIMING passes in one clock, and a restarted sum would hold a single beat. The
next entry to CMA writes the shifted seed from the whole sum. A guard restart
and a relock from FRAME do not pass TIMING and leave the taps to the
adaptation. After a software reset the sum is zero, and the estimate restarts
when LOS is left.

``cpr_joint_allowed`` is high only in LOCKED. It is withdrawn on loss of lock,
on a reseed and on a row swap, all of which leave LOCKED first, so joint mode
never starts before the relative phase of a settled lock exists. Every
``singular_event`` in LOCKED, accepted or refused, also withdraws it from the
next clock until the next entry to LOCKED. A refused event keeps LOCKED, but
the adaptation has re-seeded the Y row, so the relative phase jumps while the
joint sum still holds the old one, and the joint decisions of X would fail
until the sum has followed it.

DD length
---------

A DD update is computed from a block of the carrier recovery output, so it
reaches that output only after the whole loop through the equalizer and the
carrier recovery. For a DD block *j* the first block on the carrier recovery
stream filtered with its taps is block *j* + 1 + ⌈(\ *D* + *P*\ :sub:`DD`)
/ *B*\ ⌉ (equalizer adaptation chapter, Update delay), with *B* the block in
beats, *D* = 9 + 7 + the carrier recovery latency and *P*\ :sub:`DD` = 18 +
log\ :sub:`2` ``GRAD_LANES``. The DD state therefore does not count
``dd_blocks`` from its entry. Its block counter runs from the entry as in
every state, and DD is left for LOCKED at the end of the first clock in
which the counter holds ``DD_SETTLE`` + ``dd_blocks`` with the frame locked.
``DD_SETTLE`` is a parameter that the top level sets to

   ``DD_SETTLE`` = 3 + ⌈(\ *D* + *P*\ :sub:`DD`) / *B*\ ⌉,

the update delay above plus two blocks, within which the first DD block ends
on the carrier recovery stream after the entry. The ticks after tick
``DD_SETTLE`` of the visit are then blocks that leave the carrier recovery
filtered with DD-updated taps, so ``dd_blocks`` counts blocks of DD with its
loop closed, in every build. Loss of frame lock, the timeout and the other
rules act from the entry as before.

.. list-table::
   :header-rows: 1

   * - Build
     - *B*
     - *D* + *P*\ :sub:`DD` (clocks)
     - ``DD_SETTLE``
     - ``dd_blocks``
     - DD state (blocks)
     - DD timeout (clocks)
   * - Test
     - 16
     - 93 + 20
     - 11
     - 64
     - 75
     - 2,400
   * - Small
     - 4
     - 100 + 22
     - 34
     - 64
     - 98
     - 784
   * - Large
     - 1
     - 108 + 22
     - 133
     - 192
     - 325
     - 650

The DD step is the same in DD and LOCKED, but a tap set that enters LOCKED
still mixed between the polarizations may stay mixed there, so DD must finish
the separation before LOCKED. DD moves the taps by *G*·μ\ :sub:`DD`
per block, 65,536, 32,768 and 8,192 in the test, small and large builds
(equalizer adaptation chapter, Step size), which is a time constant of
about 16, 32 and 128 blocks. The reset value of ``dd_blocks`` is 64 in the
test and small builds, four and two time constants, and 192 in the large
build, one and a half. A longer DD state at the large build would leave the
lock target no margin (see `Budgets`_), and twice its μ\ :sub:`DD` would
pass the stability limit of the update delay. The default DD timeouts are
twice the state's length in clocks.

DD cannot finish a separation that the blind modes left far from done. At the
large build, a channel with 2.5 dB of polarization-dependent loss whose CMA
started near an equal split entered DD with one row at a
signal-to-interference ratio of about 4 dB, and DD in LOCKED raised it by
less than 1 dB over 1,200 blocks, because many of its decisions were wrong
(30 % bit errors on that polarization). The seed orientation is chosen so
that CMA does not start there, also under polarization-dependent loss
(equalizer adaptation chapter, Seed orientation).

Guard restarts
--------------

An acquisition attempt begins at every entry to TIMING (from LOS, after a
timeout, after reset or a software reset) and at every entry to LOCKED, and
the guard restart count is cleared there. While the count is below
``cfg_i.guard_restarts`` (register ``ACQ_GUARD``), a guard event is accepted:
it acts as in the rules above and the count goes up by one. Once the count
has reached ``cfg_i.guard_restarts``, a guard event is refused. A refused
event changes nothing in acquisition control. The state, the timer, the
block counter and the lock are kept, and the state's own transitions and
timeout act in that clock as if there were no event. The first refused event
of an attempt gives one ``guard_limit`` pulse, registered like the other
status pulses, and later refused events of the same attempt give none. The
register file holds the pulse as a sticky status bit and counts it.

A guard event that meets a timeout, loss of signal, manual mode or a
software reset, or that comes in LOS or TIMING, is neither accepted nor
refused. Those rules come first, the
event is not counted and no ``guard_limit`` pulse goes out. A value of 0
refuses every guard event. The reset value of 8 leaves a wide margin over
the top-level singularity test, which sees exactly one guard event before
lock on seeds 1 to 4 at the test build.

Every accepted event restarts the timer, but there are at most
``cfg_i.guard_restarts`` of them per attempt, so no sequence of states can
enter CMA through guard events more often than that before the attempt ends
in TIMING or LOCKED. With the settings held, the unit spends at most
(``guard_restarts`` + 1)·(T + 1) clocks in CMA in one attempt, T being the
CMA timeout, and every visit of another state with a nonzero timeout lasts at
most its timeout plus one clock, since a guard event there leaves the state.
A refused event in CMA lets the block count run on, so CMA ends on
``cma_blocks`` or on its timeout. A refused event in LOCKED keeps the lock
and withdraws ``cpr_joint_allowed`` until the next entry to LOCKED.
The adaptation has still re-seeded the Y row, which then reconverges in the
LOCKED adaptation mode or gives pilot errors that end the lock (see `Swap and
relock`_). With ``guard_restarts`` at 1 or more, a refused event in LOCKED
needs the value to have been lowered during the attempt, because the count
is cleared on entry to LOCKED and the first event there is accepted.

An input whose polarizations stay degenerate (one transmitted polarization
off, or a very large polarization-dependent loss) gives blind CMA only the one
source for both rows. After each re-seed the Y row converges onto that source
again, and the guard fires once the blind adaptation since the re-seed, the
sum of *G*·μ over its blocks (equalizer adaptation chapter, Step size), has
reached about 2.5·10\ :sup:`7` to 3.0·10\ :sup:`7`. That is the range
measured by ``make test-top-pol-off`` over 102 guard events with Y off on
seeds 1 and 2, at the test build with the reset values and at the large
build with a FRAME timeout of 8,000. A QPSK pass from the entry to CMA to the
FRAME timeout holds ``cma_blocks`` + ``foe_settle_blocks`` blocks and the FRAME
timeout in blocks. A pass of at least 3·2\ :sup:`24` (5.0·10\ :sup:`7`) lets
the guard fire in every pass, and one below 2\ :sup:`24` (1.7·10\ :sup:`7`)
gives no guard event. With the reset values the builds compare as follows.

.. list-table::
   :header-rows: 1

   * - Build
     - *G*·μ per block
     - QPSK pass (blocks)
     - Blind adaptation of a pass
     - Guard with one polarization off
   * - Test
     - 65,536
     - 838
     - 5.5·10\ :sup:`7`
     - fires in every pass
   * - Small
     - 32,768
     - 838
     - 2.7·10\ :sup:`7`
     - 0 or 1 event per attempt (QPSK at 11 dB, seeds 1 and 2)
   * - Large
     - 16,384
     - 968
     - 1.6·10\ :sup:`7`
     - no event

Where the guard fires in every pass, acquisition control spends the
attempt's restarts and then goes on through FOE to FRAME with both outputs on
the one source, unless CMA times out first. A direct or swap result of the
frame unit needs both polarizations above its threshold (frame
synchronization chapter), so FRAME times out, and a new attempt starts from
TIMING with a reseed. The ``guard_limit`` status bit is set by the first
attempt in which the guard fires more often than ``guard_restarts``, and
``CNT_GUARD_LIMIT`` goes up by one for every such attempt.

At the large build FRAME times out before the rows have come together, and
the reseed restores the centre spike. Every attempt then ends by a timeout
without a guard event, ``guard_limit`` stays clear and ``CNT_GUARD_LIMIT``
does not move. A FRAME timeout long enough for blind CMA to converge onto the
one source brings the guard bound back. With ``ACQ_TIMEOUT_FRAME`` at 8,000
a pass holds 1.4·10\ :sup:`8`, and the attempts spend their restarts and give
``guard_limit`` as at the test build. At the small build a pass holds about
what the guard needs, so whether it fires before the timeout depends on the
input. In the test with Y switched off it fired at most once per attempt, so
the attempts ended by a timeout with restarts left, and the bound was reached
only with the FRAME timeout raised.

In every build the block never reaches LOCKED while the input stays
degenerate and delivers no superframes, and ``CNT_TIMEOUTS`` rises by one for
every attempt.

Frame returns
-------------

A loss of frame lock in DD sends the unit back to FRAME, and every entry to
FRAME or DD restarts the timer, so the timeouts alone would not end an
attempt whose frame lock keeps coming and going. The unit counts the returns
from DD to FRAME of an attempt. The count is cleared with the guard restart
count, at every entry to TIMING or LOCKED, and a guard restart leaves it
unchanged. While the count is below ``cfg_i.frame_returns`` (register
``ACQ_RETURNS``), a loss of frame lock in DD is a return to FRAME and raises
the count by one. Once the count has reached ``cfg_i.frame_returns``, a loss
of frame lock in DD ends the attempt. The unit goes to TIMING with a reseed
pulse, as on a timeout, and gives a ``return_limit`` pulse in place of the
``timeout`` pulse. The register file holds the pulse as a sticky status bit
and counts it (``CNT_RETURN_LIMIT``). A value of 0 ends the attempt at the
first loss of frame lock in DD.

The loss of frame lock acts with the priority of the state's own
transitions, below a software reset, manual mode, loss of signal, a timeout
and an accepted guard event, which decide the clock as before. A healthy
acquisition passes DD once, and every return costs up to one FRAME and one DD
timeout, which the lock budget of `Budgets`_ does not hold. The reset value
of 4 therefore only keeps a frame unit that drops a marginal lock a few times
from restarting the whole sequence.

Seed orientation
----------------

CMA moves the taps along the gradient of its cost, and the diagonal seed
starts it at a saddle of that cost for a channel that splits each
transmitted polarization equally between the two inputs (a rotation near
45°). Away from the saddle the gradient separates the outputs within the
CMA and FOE states, but near it the separation needs more blocks than those
states hold at the large build, and the outputs stay mixed. A mixed lock
then loses and regains lock every few superframes without end, because a
relock from FRAME keeps the taps.

The first attempt therefore starts CMA from the orientation of the seed that
the adaptation chooses from the equalizer input over TIMING, and each attempt
that follows a failed one turns it one step further (equalizer adaptation
chapter, Seed orientation). The three orientations are:

.. list-table::
   :header-rows: 1

   * - Value
     - Seed
   * - ``SEED_DIAGONAL``
     - h\ :sub:`xx` = h\ :sub:`yy` = *s*, cross filters zero
   * - ``SEED_REAL``
     - h\ :sub:`xx` = h\ :sub:`yy` = h\ :sub:`yx` = *s*/√2,
       h\ :sub:`xy` = −\ *s*/√2
   * - ``SEED_COMPLEX``
     - h\ :sub:`xx` = h\ :sub:`yy` = *s*/√2,
       h\ :sub:`xy` = h\ :sub:`yx` = −j·\ *s*/√2

where *s* is the shifted seed. A channel's effect on the split is set by its
Stokes vector (*s*\ :sub:`1`, *s*\ :sub:`2`, *s*\ :sub:`3`), and the three
seeds leave output X with the power (1 + *s*\ :sub:`1`)/2, (1 −
*s*\ :sub:`2`)/2 and (1 + *s*\ :sub:`3`)/2 of one transmitted polarization. One
component of the unit vector is at least 1/√3 in magnitude, so at least one
seed starts CMA with a split of 0.21 to 0.79 or better, far from the saddle.
The chosen orientation is the one whose first row has the smallest fourth
moment over its squared power, which is the one with the split furthest from
one half also when polarization-dependent loss makes the rows unequal in
power (equalizer adaptation chapter, Seed orientation).

The register ``seed_orientation`` holds the turn from the chosen orientation,
in the order of the table: ``SEED_DIAGONAL`` keeps it, ``SEED_REAL`` takes the
next one and ``SEED_COMPLEX`` the one after, wrapping round. The register
goes out as ``cmd_o.seed_orientation``, and the adaptation applies the turn to
the shifted seed written at the entry to CMA.

The register holds the turn from the orientation chosen over TIMING. It
advances by one value at every reseed that the unit decides outside LOS and
outside manual mode, which is a reseed on a timeout, on a return limit or on
an early loss. The reseed that leaves LOS does not advance it. After
``SEED_COMPLEX`` the register wraps to ``SEED_DIAGONAL``. It is set to
``SEED_DIAGONAL`` whenever the next state is LOS, a manual LOS included, and
on either reset, so every attempt after a loss of signal starts from the
chosen orientation. Manual mode gives no reseed, so a manual entry to TIMING
leaves the register as it is, and the next entry to CMA writes the shifted
seed in that turn of the choice. The register goes out as
``cmd_o.seed_orientation``, and the adaptation turns the chosen orientation by
it for the shifted seed written at the entry to CMA.

``seed_restart`` in the first clock of TIMING after LOS restarts the
fourth-moment sums together with the offset estimate, and a software reset
clears both. A timeout or another reseed outside LOS does not restart them,
so the sums run on through the later visits to TIMING, and a later attempt
turns from the choice as it then stands.

A channel near 45° therefore locks in its first attempt like any other. An
attempt that fails all the same costs about one lock time plus a pilot window
(8,192 symbols) before the next orientation is tried. The measured lock times
are in `Test`_.

Early loss
----------

A lock that never delivered a clean pilot window ends a failed attempt. In
LOCKED, when the first pilot window of the visit closes with an error sum over
``pilot_error_limit`` and the frame unit still holds its lock, the unit goes
to TIMING with a reseed, a ``lock_lost`` pulse and an ``early_loss`` pulse
instead of to FRAME. A window that closes within the limit marks the visit,
and every later loss of the visit goes to FRAME as before. A loss of frame
lock always goes to FRAME. The register file counts the ``early_loss`` pulses
in ``CNT_EARLY_LOSSES``, which has no status bit or interrupt. The early loss
also counts in ``CNT_LOCK_LOSSES``, and the lock that follows gives a
``relock`` pulse.

Confirmed slips do not end a visit, because their count does not separate a
lock on mixed outputs, which slips about 15 times per superframe at 18 dB,
from a separated 16-QAM lock at 15 dB with σ\ :sub:`p`\ ² = 10\ :sup:`−3`,
which also slips several times per superframe. Mixed locks are avoided
instead by the seed orientation, which keeps the first attempt off the
saddle (see `Seed orientation`_).

A channel on which every orientation locks with pilot errors over the limit
is not bounded. Each attempt ends in an early loss, the next one starts from
the next orientation, and the unit cycles through the three orientations for
as long as the channel stays. Each attempt costs about a lock time and a
pilot window and delivers the superframes of its one window in LOCKED. This
cycle stands beside the guard and pilot-loss cycles of `Attempt bound`_,
and software sees it in ``CNT_EARLY_LOSSES``.

Attempt bound
-------------

With every timeout nonzero and the settings held through an attempt, the
attempt reaches LOCKED, restarts from TIMING or meets loss of signal within
B clocks of its start or of its exit from LOCKED:

B = T\ :sub:`TIMING` + (G + 1)·P + R·Q, with P = T\ :sub:`CMA` +
T\ :sub:`FOE` + T\ :sub:`RDE` + T\ :sub:`FRAME` + T\ :sub:`DD` and
Q = T\ :sub:`FRAME` + T\ :sub:`DD`,

where each T is a state's timeout, G is ``guard_restarts`` and R is
``frame_returns``. An attempt visits TIMING at most once and CMA at most
G + 1 times, FOE once per CMA visit at most, RDE and a first FRAME once per
FOE visit at most, FRAME once more for every return (and once from LOCKED),
and DD once per FRAME visit at most. A visit that ends by a transition or an
accepted guard event lasts at most its timeout, and the visit that times out
one clock more. At the reset values B is 267,968 clocks in the test build,
71,432 in the small build and 26,474 in the large build. A timeout of 0
leaves its state, and so the attempt, without a bound.

A channel that locks and then keeps firing the guard, or keeps losing lock
on pilot errors after a clean first window, is not bounded across attempts,
because each entry to LOCKED starts a new attempt and clears both counts. These
cycles, and the early-loss cycle of `Early loss`_, are left without a bound
of their own. Each pass through LOCKED delivers superframes and
gives a ``lock_lost`` and a ``relock`` pulse, and each stay outside LOCKED
is bounded as above, so the unit never stays outside LOCKED without limit.
A bound across attempts would have to forget old events over time, because a
link that sees a rare guard event over days of traffic must keep its
restarts. Software sees the cycles in ``CNT_LOCK_LOSSES``, ``CNT_RELOCKS``
and ``CNT_EARLY_LOSSES`` and decides on them.

Swap and relock
---------------

In FRAME a high ``swap_detected`` gives one ``adapt_swap_rows`` pulse and lowers
``frame_search`` for ``SWAP_HOLD`` clocks and until ``swap_detected`` falls,
after which the search starts again. Until the swapped rows reach the frame
unit its correlator still sees preambles filtered by the old rows, and it
would find them swapped again and undo the swap. ``SWAP_HOLD`` is a parameter
that the top level sets to the longest time from the pulse until the frame
unit searches a beat filtered by the swapped rows. That is three clocks to the
adaptation's load of the swapped bank, at most one block to the equalizer's
next block start, and the latencies of the equalizer (9), the frequency offset unit (7),
the carrier recovery and the frame unit up to its search.

.. list-table::
   :header-rows: 1

   * - Build
     - Block (beats)
     - Carrier recovery latency
     - Frame unit to its search
     - ``SWAP_HOLD`` (clocks)
     - Superframe (clocks)
   * - Test
     - 16
     - 77
     - 22
     - 134
     - 1,040
   * - Small
     - 4
     - 84
     - 10
     - 117
     - 260
   * - Large
     - 1
     - 92
     - 7
     - 119
     - 65

In the test and small builds the search is back before the next preamble. In
the large build the hold is longer than a superframe, so the preamble after the
swap is passed over and the search finds the one after it.

Swap handling ranks with the state's own transitions, below a software reset,
manual mode, loss of signal, a timeout and an accepted guard event. When one
of these decides a clock in FRAME, no ``adapt_swap_rows`` pulse goes out,
even with ``swap_detected`` high, and a refused guard event lets the swap go
ahead. In FRAME a high ``swap_detected`` comes before the frame lock, and
neither is taken while the search is held low. The swap hold, like the search
hold after a loss on pilot errors, ends when FRAME is left, whatever the rule
that leaves it, so the next visit to FRAME searches from its first clock.

Lock is lost only from LOCKED, in the three ways below. Each gives one
``lock_lost`` pulse in the first clock outside LOCKED, and ``locked`` and
``cpr_joint_allowed`` are low from that clock on.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Cause
     - Condition in LOCKED
     - Next state and relock path
   * - Pilot error rate
     - A closed pilot window whose error sum exceeds ``pilot_error_limit``
       (see `Pilot error rate`_)
     - FRAME. ``frame_search`` is held low for three clocks when the frame
       unit still reports lock, so that it drops the lock and searches
       afresh (its status follows ``search_i`` two clocks later). FRAME
       takes a frame lock only in a clock with ``frame_search`` high, so the
       lock still reported during the hold is not taken.
   * - Repeated preamble misses
     - ``frame_status.locked`` low, which the frame unit gives after
       ``miss_limit`` consecutive preamble misses
     - FRAME. ``frame_search`` stays high and the frame unit searches on its
       own.
   * - Loss of signal
     - ``ingress_status.los`` high (all-zero input, for example)
     - LOS, where every loop is frozen. When ``los`` falls the unit passes
       TIMING with a reseed and acquires again from the start.

A polarization jump or an SNR drop in mid-traffic shows as the pilot error
rate. An isolated preamble miss changes nothing in acquisition control. A
relock from FRAME runs without a reseed, and a FRAME timeout sends the unit
to TIMING with a reseed as in every other state. The first entry to LOCKED
after a lock loss gives a ``relock`` pulse, however many states and timeouts
lie between. The register file counts both pulses (``CNT_LOCK_LOSSES`` and
``CNT_RELOCKS``). A software reset clears the pending relock, and manual mode
gives no pulses.

The output follows the ``locked`` command: a superframe is sent only when it
starts while acquisition control is in LOCKED, and the beats that reach the
output stage after lock was lost carry the lock-lost flag (see the interface
chapter).

Pilot error rate
----------------

In DD and LOCKED the unit adds the ``pilot_count`` of every beat and sums
``pilot_bit_errors`` of both polarizations over windows of
2\ :sup:`pilot_window_log2` pilots. A window closes with the beat that brings
its count to the window size or past it. In the clock after a window closes
the sum is compared with ``pilot_error_limit``, and a larger sum is a loss of
lock. The window restarts at every state change, and the next window starts
in the clock after the comparison, so the pilots of the comparison clock
belong to no window.

The window is counted in pilots and not in beats because a beat holds two
pilots at 64 lanes. Counted in beats, the large build's window would hold
twice as many pilots as the others, and the same limit would drop the lock at
half the error rate. With the reset values (a window of 256 pilots, a limit
of 100) every build loses lock above about one pilot bit error in five pilots
per polarization, over 8,192 symbols.

Budgets
-------

The budget of a state is its expected duration in symbols. The timing loop
closes in a fixed number of beats, so its cost grows with ``LANES``. The TIMING
budget was set from the settling time of the timing loop at the design point
(1,600 beats in the test build, 950 in the small and large builds) plus one
lock window, because the TED declares lock one window after the last beat out
of its limits. The timing error detector chapter (Acquisition time) gives the
measured times against these budgets for two pulses. CMA and RDE take 64
blocks each, DD the 75, 98 and 325 blocks of `DD length`_, the FOE state
lasts one and a half time constants of the average (24,576 symbols, see `FOE state length`_), and frame lock needs three superframes at most, one of them for a row swap.
In the large build the swap passes over one more preamble (see `Swap and
relock`_), so frame lock needs four. The default timeouts are
about twice the budgets, counted in clocks.

.. list-table::
   :header-rows: 1

   * - State
     - Test (4 lanes)
     - Small (16 lanes)
     - Large (64 lanes)
   * - TIMING
     - 10,496
     - 23,392
     - 77,184
   * - CMA
     - 4,096
     - 4,096
     - 4,096
   * - FOE
     - 24,576
     - 24,576
     - 24,576
   * - RDE (16-QAM)
     - 4,096
     - 4,096
     - 4,096
   * - FRAME
     - 12,480
     - 12,480
     - 16,640
   * - DD
     - 4,800
     - 6,272
     - 20,800
   * - Fixed overhead
     - 564
     - 752
     - 1,600
   * - Sum
     - 61,108
     - 75,664
     - 148,992

The lock time is counted in symbols from the first valid ADC beat after the
settings are written to the entry to LOCKED, which includes the search for
the first preamble. The fixed overhead is the time the states take beyond
their budgets. After the first ADC beat ``los`` falls 136, 42 and 20 clocks
later in the test, small and large builds (ingress chapter, Loss of signal),
LOS takes one more clock before TIMING, and CMA, FOE, RDE and DD each last
one clock beyond their block counts. That is 141, 47 and 25 clocks, or 564,
752 and 1,600 symbols.

Against the lock target of 2\ :sup:`17` (131,072) symbols the test build
has 69,964 symbols of margin and the small build 55,408. The large build's
sums exceed the target, by 17,920 symbols in 16-QAM and by 13,760 in QPSK,
which leaves out RDE (4,096 symbols and one clock). The budgets are expected
durations. The lock times below were measured with a DD state of
64 blocks. The DD state of `DD length`_ is longer by 11, 34 and 261 blocks,
which adds 704, 2,176 and 16,704 symbols to every lock. The worst measured
locks, 57,904 symbols in the test build, 66,496 in the small build and
108,608 in the large build (from the first ADC beat over 40 random
channels), then become 58,608, 68,672 and 125,312 symbols, and the large
build keeps 5,760 symbols of margin. The default register values of each
build are in the register map chapter.

FOE state length
----------------

The average of the frequency-offset estimator is restarted on entry to FOE
and has a time constant of 16,384 symbols in every build. The state lasts
384 blocks, one and a half time constants, because the large build needs the
extra half. Its equalizer makes half the adaptation per block of the other
builds (the equalizer adaptation chapter, Step size), so its outputs are
still separating during the first part of FOE, and the terms of those blocks
are the noisiest in the average. With 256 blocks the step at the entry to
LOCKED was off by up to 15,000 NCO units (1.4 % of the symbol rate) in the
large build's 16-QAM front-end cases at offsets of ±1/10 and ±1/8, and those
cases slipped 65 times in 21 superframes (seed 2). With 384 blocks the step at the entry to
LOCKED was within 910 units (0.09 % of the symbol rate) of the offset of
±1/10 on seeds 1 to 4, and ``test-top-qam16`` (16-QAM at 18 dB) passed on
seeds 1 to 4 in the large build (``make test-top-builds``). The longer state costs 8,192 symbols
of the lock budget in every build.

Assertions
----------

The unit checks that joint mode is allowed only in LOCKED and never with a
reseed or row swap, that a reseed is never two clocks long, that loss of
signal always leads to LOS outside manual mode, that a row swap happens only
in FRAME and starts the swap hold with the search low, that ``seed_restart``
comes only in TIMING and ``adapt_shift_seed`` only in CMA and never with a
reseed, and that a relock enters LOCKED. For the guard it checks that an accepted event goes to CMA
with the count below ``guard_restarts`` and raises the count by one, that an
entry to TIMING or LOCKED clears the count and the refusal mark, that a
refused event sends no state but TIMING or CMA to CMA, restarts no timer in
the state it keeps and leaves a held lock in LOCKED, and that
``guard_limit`` comes only with the first refused event of an attempt.
For the frame returns it checks that a return to FRAME happens only from DD
with the count below ``frame_returns`` and raises the count by one, that an
entry to TIMING or LOCKED clears the count, and that ``return_limit`` comes
only from DD with the count at the bound and sends the unit to TIMING with a
reseed. It checks that an early loss goes from LOCKED to TIMING with a reseed
and never after a clean window of the visit, that the orientation is
diagonal in LOS and that it never holds the unused value 3.

Test
----

``make test-acq`` drives scripted status into the unit and checks each state,
the reseed on leaving LOS, the swap handling, relock from FRAME, loss of lock
on pilot errors, a FRAME timeout, loss of signal, the DD path, manual mode,
the return to CMA on a guard event from LOCKED and from CMA, and the joint
rule and ``ingress_restart`` high exactly in LOS in every clock. With
``guard_restarts`` at 3 it checks that three events restart the CMA block
count and the fourth is refused with one
``guard_limit`` pulse and lets CMA end on its blocks, that a second refusal
in FOE gives no pulse and keeps FOE, that the count is cleared on entry to
LOCKED and to TIMING, and that a refused event 100 clocks after the last
accepted one leaves the CMA timeout of 200 clocks running from that accepted
one. With ``guard_restarts`` at 0 an event in LOCKED is refused with a pulse,
the lock is kept and ``cpr_joint_allowed`` falls and stays low for 200 clocks,
until it rises again at the next entry to LOCKED. In every clock it checks that ``guard_limit`` and
``return_limit`` last one clock. With ``frame_returns`` at 2 it checks that
two losses of frame lock in DD return to FRAME and the third goes to TIMING
with a reseed and a ``return_limit`` pulse and no timeout, that the entry to
TIMING clears the count while a guard restart keeps it, and that the entry
to LOCKED clears it. With ``frame_returns`` at 0 the first loss in DD is
refused, and at 255 the unit returns 255 times and refuses the 256th. It then takes each of the three lock losses
from LOCKED (pilot errors at the rate of a polarization jump after a clean
window, four missed preambles, loss of signal) and checks the ``lock_lost`` pulse, that
``locked`` is withdrawn with it and stays low until the relock, the relock
path with or without a reseed, and the ``relock`` pulse and counts. In every
clock it checks that ``lock_lost`` never comes while ``locked`` is commanded
and ``relock`` never without it, and that ``foe_restart`` is high exactly in
the first clock of each FOE state, automatic or manual, that
``seed_estimate`` is high exactly in TIMING, ``seed_restart`` exactly in the
first clock of TIMING after LOS and ``adapt_shift_seed`` exactly in the first
clock of CMA after TIMING. Clocks with ``srst_i`` high are left out of these
checks. Before the bypass part it checks that every entry to CMA from TIMING
gave one shifted-seed command, at least four of them, and that the estimate
was restarted at least twice. In every clock it checks the seed orientation
against its own count of reseed pulses outside LOS. With the pilot window at
four pilots it checks that four losses in the first window of each visit
return through TIMING with a reseed, a ``lock_lost`` pulse and a turned seed
and no timeout, that a loss after a clean window of the visit returns to
FRAME without a reseed, that LOS turns the seed back to diagonal, and that
each orientation was written by a shifted seed. Each early loss must give
one ``early_loss`` pulse with the ``lock_lost`` pulse and the reseed. Sixteen
confirmed slips in the first window of a visit must keep the lock with no
early loss and no reseed. Guard events
in LOS, in the clock that leaves LOS and in TIMING, with restarts left and
with none, must leave the state alone and give no ``guard_limit`` pulse, and
the next entry to CMA must bring the shifted seed. A guard restart during the
swap hold must end the hold, so that the next visit to FRAME searches at
once, and a guard event in the clock of a swap flag must win with no row
swap. A manual entry to TIMING must keep the orientation and give no reseed.
Run against the unit before these rules, 13 of these checks fail. A second
instance takes its
block ticks from an equalizer that never loads taps, as with the adaptation
bypassed, and must pass from CMA through FOE and FRAME to LOCKED on the
equalizer's block marks alone, one mark per block of valid output beats, one
``foe_restart`` pulse and no bank swap.

``make test-top-bypass`` sets ``ADAPT_BYPASS`` before the ADC starts and
runs QPSK at a symbol SNR of 11 dB through a channel without polarization
rotation and with raised-cosine pulses, so the centre-spike taps suffice. It
checks that acquisition leaves CMA and FOE, locks within 2\ :sup:`17`
symbols and delivers superframes within the BER limit of the top-level QPSK
test.

``make test-top-pol-off`` runs QPSK at 11 dB with the transmitted Y
polarization switched off and a fixed rotation of 0.6 rad, so that both
received rows carry X alone, for three acquisition attempts. It replays the
attempts from the unit's ports and checks in each attempt at most
``guard_restarts`` entries to CMA on guard events, at most
(``guard_restarts`` + 1)·(T + 1) clocks in CMA, every other timed visit
within its timeout and one clock, one ``guard_limit`` pulse in the clock
after the first refused event and none without one, and an end by a timeout
to TIMING. It checks that GUARD_LIMIT in ``STATUS`` and ``irq_o`` follow
every pulse with the same delay, that ``CNT_GUARD_LIMIT`` and
``CNT_TIMEOUTS`` equal the pulses seen, and that the unit never locks and
sends no output beat. Y is then switched on again, and the block must lock
within the longest attempt (TIMING once and one pass through every timed
state per restart) plus 2\ :sup:`17` symbols and deliver within the BER
limit of the top-level QPSK test.

The test decides from the reset values and the rule of `Guard restarts`_
which outcome the build must give. Where a pass is long enough for the guard
bound, at least one attempt must run out of restarts. Where it is too short,
no guard event and no ``guard_limit`` pulse may come. A build below the guard
bound then switches Y off again after the lock, with ``ACQ_TIMEOUT_FRAME``
at 8,000, and checks the same bounds over two attempts that begin after the
lock is lost, at least one of them out of restarts. The reset value is
written back at the start of the next attempt, and the block must lock
again as after the first return, with no aborted superframe and no beat
flagged lock lost after Y returns.

``make test-top-dd-returns`` drives FRAME and DD in turn at the top level.
It runs QPSK at 11 dB with ``ACQ_RETURNS`` at 2, and with ``ACQ_DD_BLOCKS``
at 521 (eight superframes) and ``ACQ_TIMEOUT_DD`` at twice that length, so
that a loss of frame lock always falls in DD. In every DD visit it sends
two superframes of preambles with random signs, which drop the frame lock at
the reset miss limit while the equalizer stays converged. The first two
losses must return to FRAME, which regains the lock from the next clean
preambles, and the third must go to TIMING with a reseed and a
``return_limit`` pulse and no ``timeout`` pulse. RETURN_LIMIT in ``STATUS``
must be set, ``irq_o`` must rise two clocks after the pulse with only that bit
enabled and fall when it is cleared, and ``CNT_RETURN_LIMIT`` and
``CNT_TIMEOUTS`` must equal the model's pulses. In the next attempt one more
loss must return to FRAME, since the count was cleared on entry to TIMING,
and the block must then lock and deliver within the BER limit of the
top-level QPSK test.

``make test-top-lock-45-degrees`` runs 16-QAM at 18 dB through a fixed
rotation of 45° (an equal split) with the phase of −0.195 rad between the
columns, as in random channel 114, where the diagonal seed leaves CMA at the
saddle at the large build. It allows four lock budgets of 2\ :sup:`17`
symbols, takes as the lock the first visit to LOCKED that holds through
three superframes, and then checks the BER over four superframes against
the limit of the top-level 16-QAM test and that no lock loss is counted and
no output beat is flagged lock lost after it. It reports the lock time, the
visits to LOCKED, the timeouts, the early losses and the seed turns, and the
orientations taken against the split that each orientation gives the channel's
Jones matrix. ``make test-top-lock-time`` and the slip-rate run report the same.

.. list-table::
   :header-rows: 1

   * - Build, seed
     - Attempts
     - Lock held from (symbols)
     - BER (limit 1.05e-3)
   * - Test, 1
     - real
     - 56,112
     - 6.3e-4
   * - Test, 2
     - real
     - 52,912
     - 7.3e-4
   * - Test, 3
     - real
     - 53,296
     - 6.5e-4 outside one slip window
   * - Test, 4
     - real
     - 54,768
     - 5.4e-4
   * - Small, 1
     - real
     - 61,824
     - 8.0e-4
   * - Small, 2
     - real
     - 62,784
     - 6.3e-4
   * - Small, 3
     - real
     - 63,168
     - 7.6e-4
   * - Small, 4
     - real
     - 64,640
     - 7.2e-4
   * - Large, 1
     - real
     - 93,440
     - 6.2e-4
   * - Large, 2
     - real
     - 94,336
     - 6.0e-4
   * - Large, 3
     - real
     - 107,200
     - 5.4e-4
   * - Large, 4
     - real
     - 100,352
     - 6.5e-4

The channel leaves output X with 0.500, 0.009 and 0.403 of one transmitted
polarization in the diagonal, real and complex orientations, and every run
chose the real one and locked in its first attempt, with no timeout, early
loss or seed turn. On the diagonal seed alone, seeds 2 and 4 of the small
build had locked on outputs that were still mixed (BER 0.12 and 0.13), and
the large build had needed a second attempt (156,736 to 173,760 symbols).

At the large build the slip-rate run (``+test=slip_rate +settle=0 +frames=4
+attempts=4``, 16-QAM at 18 dB) locked on every one of the random channels 1
to 150 in its first attempt, within 80,512 to 107,584 symbols (median
93,888), with no timeout, early loss or seed turn. No lock was lost in the
four superframes that followed, 130 channels did not slip and 20 slipped once
or twice (23 slips in all). The eleven channels whose diagonal split lies
within 0.04 of one half (13, 23, 24, 31, 33, 54, 58, 70, 84, 96 and 114) chose
the real or the complex orientation and locked within 81,728 to 102,080
symbols. On the diagonal seed alone 146 channels had locked within
2\ :sup:`17` symbols, those near 45° only in a second attempt, and three had
slipped 64 to 111 times on mixed outputs. Every tap was bit exact in every
run.

The orientation taken was the one that the channel's Jones matrix separates
best on 138 of the 150 channels, and the others took one whose split was
close to the best in all cases but channel 22 (splits 0.844, 0.831 and
0.648), which took the complex orientation and locked in its first attempt
with two slips. No channel took an orientation that left output X with a
split within 0.148 of one half. With the sums over four lanes at the large
build, the same run took the best orientation on 130 channels, and channel 38
(0.101, 0.441 and 0.795) took the real one, 0.059 from one half (equalizer
adaptation chapter, Seed orientation). Every channel locked in its first
attempt then too.

The same run at the test and small builds locked every channel in its first
attempt, within 57,904 and 66,496 symbols at most, and lost no lock. It took
the best orientation on 137 and 139 of the 150 channels, never one within
0.25 and 0.23 of one half, and the channels slipped 20 and 22 times in all,
at most twice each.

``make test-top-lock-time`` (target (c), 20 runs per modulation with rail
skew and a carrier offset) locked every run within 2\ :sup:`17` symbols of
the first ADC beat. The test build (seed 1) took at most 53,616 symbols in
QPSK and 57,776 in 16-QAM, the small build (seed 1) 62,336 and 65,920, and the
large build (seeds 1 to 3) 104,704 and 106,816, with medians of 89,472 to
96,576. The orientation taken was the best one for the channel's Jones matrix
in 37 and 35 of the 40 runs at the test and small builds and in 112 of the
120 at the large build, and it never left output X with a split within 0.21
of one half.

The runs of this section were made before the guard rules of this chapter
were added. The top-level runs listed in
the README were made with them.

In every top-level test a C++ model written from this chapter runs beside
the unit on the unit's own inputs and compares the state, every command and
every status pulse in every clock, the adaptation mode only while the
adaptation runs. Clocks with ``srst_i`` high are left out. A test fails on
the first differing clock and when a run with block ticks compared no event.
The inputs are the other units' status ports, which their own taps compare
bit exact against their models, and the applied settings of the register
file.

That every state with a nonzero timeout is left when the timeout runs out,
counted from its entry or from the last accepted guard event, that at most
``guard_restarts`` events per attempt are accepted, that ``guard_limit``
pulses after exactly the first refused event of each attempt, and that LOS
is left when ``los`` falls, is proved by k-induction at depth 3 for any
inputs and settings (design overview, Verification, Formal proofs). The same
proof shows that returns to FRAME are taken exactly while the attempt has
returns left, that ``return_limit`` pulses after exactly the refused losses,
and, with the settings held, the visit counts of `Attempt bound`_ and that
no visit outlasts its timeout. Its guard rule ignores events in LOS and
TIMING. It also shows that ``ingress_restart`` is high exactly in LOS and
that ``seed_estimate``, ``seed_restart`` and ``adapt_shift_seed`` follow the
state register as described above, and its cover run reaches both pulses outside manual mode
and a timeout of TIMING with the estimate running. It proves that the
orientation turns with every reseed pulse outside LOS and is diagonal in
LOS, and that LOCKED is left for TIMING outside manual mode only with a
reseed and a ``lock_lost`` pulse and no timeout, and its cover run reaches
an early loss, a shifted seed in the complex orientation and a diagonal one
after it. It proves that ``early_loss`` pulses exactly on a move from LOCKED
to TIMING outside manual mode, that ``cpr_joint_allowed`` is high exactly in
LOCKED without a ``singular_event`` since the entry, that a row swap keeps
FRAME, and that the swap hold has ended once FRAME is left. Its cover run
reaches a LOCKED state with joint mode withdrawn. The sum B itself is a product of settings and
is checked in simulation only, by the control-properties testbench, which
compares the clocks of every attempt run with held settings against B and
against the running sum of the visits. A proof of that sum by k-induction
did not finish within 13 minutes and was set aside.
