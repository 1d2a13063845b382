Interface
=========

Menkib-DSP has one clock, one asynchronous reset, an ADC input without
flow control, a frequency word to the sampling PLL, an AXI4-Stream output of
LLRs, an APB4 slave and an interrupt. Everything is synchronous to ``clk_i``
(575 MHz in the ASAP7 implementation). ``LANES`` is the number of symbols per
clock of the build (4 in the test build, 16 in the small build, 64 in the
large build).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 10 8 58

   * - Port
     - Width
     - Dir
     - Description
   * - ``clk_i``
     - 1
     - in
     - Clock of the datapath and the APB port.
   * - ``rst_ni``
     - 1
     - in
     - Asynchronous active-low reset. It takes effect at once and is released
       inside after two rising edges of ``clk_i`` (see `Reset`_).
   * - ``adc_valid_i``
     - 1
     - in
     - A beat of samples is present. There is no ready, and a beat presented
       while either reset is active is dropped. A clock without a beat is a
       gap, which the block treats as loss of signal.
   * - ``adc_xi_i``, ``adc_xq_i``, ``adc_yi_i``, ``adc_yq_i``
     - 16·LANES
     - in
     - Two samples per symbol per rail, 8-bit two's complement. Sample *i*
       is bits [8i+7:8i] and sample 0 is the oldest.
   * - ``pll_freq_word_o``
     - 24
     - out
     - Signed frequency word to the sampling PLL, 0 after either reset (see
       `Sampling PLL`_).
   * - ``m_axis_tdata_o``
     - 48·LANES
     - out
     - 8·LANES LLRs of 6 bits. LLR *i* is bits [6i+5:6i] and LLR 0 is the
       oldest.
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - 1
     - out, in
     - AXI4-Stream handshake.
   * - ``m_axis_tlast_o``
     - 1
     - out
     - Last beat of a superframe's payload, or a closing beat.
   * - ``m_axis_tuser_o``
     - 34
     - out
     - Bits [31:0] are the symbol tag of LLR 0, bit 32 is the abort flag and
       bit 33 the lock-lost flag.
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[11:0]``,
       ``pwdata_i[31:0]``, ``pstrb_i[3:0]``, ``pprot_i[2:0]``
     - 
     - in
     - APB4 request. ``pprot_i`` is ignored.
   * - ``prdata_o[31:0]``, ``pready_o``, ``pslverr_o``
     - 
     - out
     - APB4 response. ``pready_o`` is high in the first cycle of every access
       phase once the internal reset is released, so there are no wait
       states in operation.
   * - ``irq_o``
     - 1
     - out
     - Level interrupt, the OR of the ``STATUS`` bits whose ``IRQ_ENABLE`` bit
       is set. It stays high until software clears those bits or their
       enables.

Reset
-----

``rst_ni`` resets the whole block, the register file and the output buffer
included. The internal reset is asserted as soon as ``rst_ni`` falls and
released at the second rising edge of ``clk_i`` after ``rst_ni`` rises. While
it is asserted ``m_axis_tvalid_o``, ``irq_o`` and ``pready_o`` are low and
``pll_freq_word_o`` is 0. Beats held in the output buffer are lost, so the
FEC must discard a superframe left without ``tlast`` by a hardware reset. An
APB transfer that is in progress or set up while the internal reset is
asserted is held with wait states and completes, with one more wait state,
after the release. A write held this way is applied after the reset, over
the reset values.

The software reset is bit SRST of ``CTRL``, a level. It holds the datapath,
acquisition control, the monitor and the capture control in reset, and it
takes effect at the edge that completes the ``CTRL`` write. The register
file, the gearbox output stage and the output buffer are not reset by it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Interface
     - While SRST is 1, and after it
   * - ADC input
     - Beats presented while SRST is 1 are dropped. Beats already in the
       pipeline are removed. After SRST clears, the first accepted beat has
       tag 0.
   * - AXI4-Stream output
     - A beat already presented stays until its handshake, with data,
       ``tlast`` and ``tuser`` unchanged, and the beats already in the output
       buffer leave in order. A superframe that is open when SRST rises ends
       with a closing beat behind them. No other beat is sent until a
       superframe starts while the unit is locked after SRST clears.
   * - APB
     - Transfers continue without wait states, including the one that
       follows the ``CTRL`` write back to back. Settings, status bits,
       counters and the capture RAM keep their contents.
   * - ``pll_freq_word_o``
     - Cleared by SRST and held at 0 until acquisition control enables the
       timing loop again.

Symbol tags
-----------

The ingress counts symbols. After either reset the tag of the first beat
accepted from the ADC is 0, and every accepted beat adds ``LANES``. The tag of
a symbol is the tag of its beat plus its lane. Every unit passes the tag
unchanged with its beat, and ``m_axis_tuser_o[31:0]`` carries the tag of the
symbol whose LLRs start the output beat. A gap in ``adc_valid_i`` does not
reset the count, so tags stay increasing across a gap.

Frame
-----

A superframe is 4,160 symbols on each polarization. Position 0 to 63 is the
preamble. Position 64 + 32·k (k from 0 to 127) is pilot k, and the 31
positions after each pilot carry payload, 3,968 payload symbols in all. The
superframe can start at any lane.

Preamble and pilot symbols are QPSK and come from a PRBS15 generator,
polynomial x\ :sup:`15` + x\ :sup:`14` + 1, restarted from its seed at every
superframe. With state *s* of 15 bits the output bit is
*b* = s[14] xor s[13] and the next state is {s[13:0], *b*}. The seed is
0x5F3E on X and 0x707D on Y. Output bits 0 to 127 form the preamble and bits
128 to 383 the pilots. Symbol *n* of a group takes bit 2n for I and bit 2n+1
for Q, and a 0 bit gives a positive component.

Output and lock
---------------

The unit is locked while acquisition control is in LOCKED. The output carries
a superframe only when its first beat enters the gearbox while the unit is
locked and the frame unit holds its frame lock. A superframe that starts
otherwise sends nothing, not even a closing beat, so no output ever comes
from a superframe that began unlocked. Without a DD stage the first
superframe sent after a lock or relock is the one whose preamble took the
frame lock, because its first beat reaches the gearbox several clocks after
acquisition control has entered LOCKED. With a DD stage output starts with
the first superframe whose first beat reaches the gearbox after DD has ended.

When lock is lost, acquisition control leaves LOCKED and gives a
``lock_lost`` pulse. Every beat of the open superframe that enters the gearbox
from the clock of that pulse on has the lock-lost flag
(``m_axis_tuser_o[33]``) set, and so does every beat of that superframe
pushed to the output after the first such beat, its closing beat included.
Beats pushed before it keep the flag clear. The flag is never set in a
superframe during which lock was held. The superframe then ends with a
closing beat when framing is lost, which follows every lock loss within a
few clocks, or with its normal ``tlast`` beat if it completes first.

A closing beat has ``tlast`` and the abort flag (``m_axis_tuser_o[32]``)
set, zero data and a zero tag. It carries no LLRs and is the only beat with
the abort flag. After it ``m_axis_tvalid_o`` stays low, once the beats queued
before it have left, until a superframe starts while the unit is locked.
Apart from a hardware reset, every superframe whose first beat was sent
ends with exactly one ``tlast`` beat, either its last payload beat or a
closing beat. A superframe is also
closed this way by an output overflow, by a gap in ``adc_valid_i`` and by the
software reset.

The output buffer holds eight beats. ``m_axis_tvalid_o`` comes from its
registers and never depends on ``m_axis_tready_i`` in the same clock. A stall
longer than the buffer and the rate slack can absorb aborts the superframe
with a closing beat, and the superframes that start before the closing beat
has left are dropped whole and counted (``CNT_DROPPED_SF``).

Constellations
--------------

The payload uses Gray mapping with bits b0 to b3 per symbol (b0 and b1 in
QPSK). A 0 bit gives the positive sign or the inner level.

.. list-table::
   :header-rows: 1

   * - Format
     - I
     - Q
   * - QPSK
     - (1 − 2·b0)·A
     - (1 − 2·b1)·A
   * - 16-QAM
     - (1 − 2·b0)·(1 + 2·b1)·d
     - (1 − 2·b2)·(1 + 2·b3)·d

A is 1/√2 and d is 1/√10, so each format has unit mean power. Preamble and
pilot symbols take (±A, ±A) in QPSK and the corners (±3d, ±3d) in 16-QAM.
Inside the datapath 1.0 is 256 (``SYM_ONE``), so A is 181, d is 81 and 3d is
243, and the 16-QAM slicer threshold 2d is 162.

A hard decision (``decision_t``) holds the Gray bits of the decided point,
b0 in bit 0. In QPSK bits 1 and 3 (the outer flags) are 0, and the two sign
bits are then b0 and b1 of the QPSK mapping.

Modulation change
-----------------

Every beat carries the modulation it is sliced in (``meta.modulation``). The
frame unit sets it on the beat at the equalizer output, and the fixed-latency
pipelines pass it on with the beat. Each unit that depends on the modulation
reads it from the beat it works on:

.. list-table::
   :header-rows: 1

   * - Unit
     - Use of the modulation
   * - Frequency-offset estimator
     - Ring selection
   * - Equalizer adaptation
     - RDE error on the equalizer output, decision-directed error on the
       carrier recovery output
   * - Carrier recovery
     - Fourth-power ring selection, tentative and final slicing
   * - Soft demapper
     - LLR levels and the QPSK zeros
   * - Gearbox
     - Units per lane and beats per superframe
   * - Monitor
     - Reference points of the error and phase statistics

The frame and slip units work on the sign bits alone, which are the same in
both formats. Acquisition control reads the applied ``MODULATION`` setting to
choose RDE and the blind adaptation mode.

The frame unit holds the modulation of the equalizer output in a register M,
reset to QPSK, and the beat at the equalizer output in a clock carries M as
it stands in that clock (ahead of that point the field is QPSK). At the end
of a clock M takes the applied ``MODULATION`` setting as the register file
presents it in that clock when one of these holds:

* the frame unit's controller is not in LOCKED,
* the software reset is set,
* the valid beat at the equalizer output holds a superframe start that the
  frame unit predicts there (frame synchronization chapter, Superframe start
  at the equalizer output).

Otherwise M holds. While the frame unit is locked the first beat in a new
modulation is therefore the first valid beat after the one that holds a
predicted start. The beat that holds the start keeps the modulation of the
beats before it, which is right for its payload symbols, because a beat holds
at most 64 symbols and the 64-symbol preamble leaves no payload of the new
superframe in it. Every payload symbol of a superframe whose beats pass the
equalizer output while the frame unit is locked is then sliced, demapped,
packed and measured in one modulation. A setting applied by the register file
is taken at the next predicted start after it, at the earliest in the next
superframe at the equalizer output.

When the frame unit is not locked the beats take the setting one clock after
it is applied. A superframe in flight between the equalizer output and the
frame unit when the lock is taken can then hold two modulations if the
setting changed while it passed, so software changes ``MODULATION`` while the
frame unit is locked, or while the software reset is set.

LLRs
----

An LLR is a 6-bit two's complement value and a positive LLR favours bit 0.
Every LLR is nonzero and its sign agrees with the final decision. For each
payload symbol time the LLRs of X come before those of Y, each in bit order
b0 first. A 16-QAM symbol time gives 8 LLRs and a QPSK symbol time 4, so an
output beat holds ``LANES`` symbol times in 16-QAM and 2·``LANES`` in QPSK.
Preamble and pilot symbols give no LLRs.

Quadrant
--------

The carrier recovery multiplies its input by j\ :sup:`−Q`, Q being the
quadrant of the polarization from 0 to 3, and records the Q in force in the
beat. A received constellation turned by j\ :sup:`k` against the transmitted
one is therefore corrected by raising Q by *k* modulo 4.

Sampling PLL
------------

The sampling PLL is outside the block. The frequency word is signed and one
step is a relative sampling-frequency change of 2\ :sup:`−32`, so the full
range is about ±1,950 ppm. The word comes from a register and changes at most
once per clock. It is 0 after either reset and whenever acquisition control
is in LOS, where the timing loop is disabled, so the PLL returns to its
nominal rate while the signal is lost. A clock without ``adc_valid_i`` is loss
of signal at once, so the word also returns to 0 a few clocks into every gap.

The timing loop closes through the PLL, and its stability depends on the gain
and on the response of the PLL. The word sampled at a rising edge must reach
the sample rate of the ADC beats presented from eight clocks later. From that
point the rate may follow the word as a first-order lag, with a time constant
of at most four clocks in every build.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - PLL response
     - test
     - small
     - large
   * - Delay from the word to the sample rate
     - 8 clocks
     - 8 clocks
     - 8 clocks
   * - Longest time constant of the lag
     - 4 clocks (16 symbols)
     - 4 clocks (64 symbols)
     - 4 clocks (256 symbols)
   * - Phase margin of the acquiring loop at κ = 1.7, without and with the lag
     - 49°, 47°
     - 21°, 16°
     - 18°, 13°
   * - Phase margin of the tracking loop at κ = 1.6, without and with the lag
     - 62°, 60°
     - 48°, 46°
     - 47°, 44°

At 575 MHz four clocks are 7.0 ns, which is a −3 dB bandwidth of about
23 MHz for the frequency response. A shorter delay or a faster response meets
the requirement. The phase margins are those of the timing error detector
chapter (Pipeline and loop timing), with the lag (1 − r)/(1 − r·z\ :sup:`−1`), r = e\ :sup:`−1/4`, added to the
loop gain per clock. The acquiring loop of the small and large builds has the
least margin, so it sets the limit. The hang-up pulse of the timing loop
asks for 977 ppm (2\ :sup:`22` word steps) over 2\ :sup:`10−n` beats, which
is 512 symbols and only eight clocks in the large build. The lag spreads the
pulse over a few more clocks and keeps its area, so the strobes still move
by half a symbol.

The limit was found by closing the timing loop through a PLL model with the
lag (``make ted-acquire`` with ``PLL_LAG``). At a time constant of eight
clocks, on the RTL before the acquisition schedule of the I/Q loops, the
large build took up to 1,085 beats from enable to lock with the
raised-cosine pulse of roll-off 0.5 (15 of 24 runs before the sweep was
stopped), against 605 beats without a lag on that RTL and a TIMING budget of
1,206 beats, so eight clocks was not taken. The results at four clocks are
given below, with seed 1 and the settings at their reset values.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Result at a lag of four clocks
     - test
     - small
     - large
   * - Beats from enable to lock, roll-off 0.5, median and longest
     - 1,651, 2,161
     - 816, 1,026
     - 661, 728
   * - Beats from enable to lock, roll-off 0.2, median and longest
     - 1,864, 2,050
     - 925, 1,104
     - 822, 1,071
   * - TIMING budget in beats
     - 2,624
     - 1,462
     - 1,206
   * - Clock offsets pulled in, positive and negative
     - 400 and 200 ppm
     - 200 and 200 ppm
     - 80 and 80 ppm
   * - Make target
     - ``make ted-acquire PLL_LAG=4``, ``make ted-pull-in PLL_LAG=4``
     -
     -

Every run of ``make ted-acquire`` locked within its budget, held the lock
and did not slip after it, and ``make ted-pull-in`` pulled in ±50 ppm in
every build. Against the runs without a lag, the longest acquisition of
the large build grew from 607 to 728 beats with roll-off 0.5 and from 1,039
to 1,071 beats with roll-off 0.2, and the pull-in ranges were the same. Both
sets of runs draw I and Q independently and include the acquisition schedule
of the ingress I/Q loops.

At the top level, with ``PLL_LAG=4`` on seed 1, ``make test-top-ted-edge``
left the eye edge with one hang-up pulse at a BER of 4.5·10\ :sup:`−4` and
``make test-top-qpsk`` gave 4.7·10\ :sup:`−4` on the RTL before that schedule, against the limit of
1.42·10\ :sup:`−3`. Both tests pass, with every unit bit exact against its
model.

The testbenches model the PLL with the delay of eight clocks. The make
variable ``PLL_LAG`` sets the time constant of the lag in clocks for the
ingress, timing-loop and top-level targets, and 0, its default, follows
every word at once.

Simultaneous requests
---------------------

The table gives the outcome wherever two requests can meet on one register,
buffer or setting in the same clock. The APB port takes one transfer at a
time, so two transfers never meet. The clock of a write is its access phase,
which ends at the edge where the write takes effect, and a read is decoded in
its setup phase.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Requests in one clock
     - Outcome
     - Checked by
   * - A write to a shadowed register in the clock of an application event
     - The event applies the software copies as they were before the write,
       so a value written earlier and still pending is applied. The new value
       stays pending (``STATE`` bit 11) and is applied by the next event. A
       write in the clock before the event is applied by it. With HOLD set
       the same holds for the event of a pending commit, which ends the
       commit, so the new value waits for the next commit.
     - ``test-regs``
   * - A ``CTRL`` write of COMMIT or of a new HOLD in the clock of an
       application event
     - The event finds HOLD and the pending commit as they were before the
       write. A commit written in that clock is not taken by the event and
       stays pending (``STATE`` bit 15) for the next one, and a new HOLD
       takes effect from the next event.
     - ``test-regs``
   * - A clear of a ``STATUS`` bit (W1C) in the clock its registered event
       sets it
     - The event wins and the bit stays set. ``irq_o``, if the bit is
       enabled, stays high without a gap. The other bits of the write are
       cleared, and an event in the next clock sets its bit again.
     - ``test-regs``
   * - A counter clear in the clock of a counted event
     - The counter restarts from the increment of that clock, so the event
       is counted.
     - ``test-regs``
   * - A read of ``STATUS``, ``STATE``, a counter or a monitor word in the
       clock of its setup phase, where an event changes the register at the
       edge that ends it
     - The read returns the value before the change (register map chapter,
       Transfers), and the next read shows it.
     - ``test-regs`` (``STATUS``, ``STATE``, ``CNT_SLIP_X``,
       ``MON_SIGMA_P``)
   * - A ``CAPTURE_DATA`` read set up in the clock in which a trigger is
       accepted
     - The read is taken and returns the word stored before the fill,
       because the fill writes its first word two clocks after the trigger.
     - ``test-regs``, ``test-top-capture``
   * - A ``CAPTURE_DATA`` read set up during a fill
     - From the clock after the trigger up to and including the clock of the
       last write, the read gets PSLVERR, reads 0 and leaves
       ``CAPTURE_ADDR`` unchanged. A read set up in the clock after the last
       write returns the new word.
     - ``test-regs``, ``test-top-capture``
   * - ARM and TRIGGER in one ``CAPTURE_CMD`` write
     - The trigger finds the buffer as it was before the arm. It is ignored
       by an idle buffer, which is armed, and starts a fill of a buffer that
       was already armed.
     - ``test-regs``
   * - Several enabled triggers (software, slip, loss of lock)
     - They start one fill.
     - ``test-regs`` (software with slip)
   * - A trigger in the first clock of SRST
     - SRST wins. The trigger starts nothing and the buffer is no longer
       armed. An ARM that reaches the buffer while SRST is 1 is ignored as
       well.
     - ``test-regs`` (slip trigger, and ARM with triggers while SRST is 1)
   * - An ARM that reaches the buffer during a fill, up to and including the
       clock of its last write
     - The ARM is ignored. The buffer stays unarmed and ``done`` rises with
       the last write.
     - ``test-regs``
   * - An enabled trigger in the clock in which a cleared enable bit of
       ``CAPTURE_CTRL`` reaches the buffer
     - The clear wins. No fill starts and the buffer is disarmed.
     - ``test-regs``
   * - A ``CAPTURE_DATA`` read set up in the first clock of SRST during a
       fill
     - The read gets PSLVERR and reads 0, because SRST ends the fill only at
       the edge that ends that clock. A read set up from the next clock on
       is taken. The fill can still write a word in the first clock of SRST,
       and the words after it keep the earlier capture.
     - ``formal-capture`` (the read-back rule in every clock)
   * - SRST rising while beats are in the pipeline and the stream is stalled
     - As in `Reset`_, the presented beat and the buffered beats leave
       unchanged, then the closing beat of the open superframe. The beats in
       the pipeline are removed, and the next superframe sent starts after
       SRST clears, with tags counted from 0.
     - ``test-top-sw-reset``
   * - An APB transfer set up in the first clock with SRST set or cleared
     - The transfer completes without a wait state and with the normal
       response.
     - ``test-top-sw-reset``
   * - A transfer set up or in its access phase while the reset is asserted
     - The transfer is held with wait states and completes after the
       release, as in `Reset`_.
     - ``test-regs``
   * - A new ``MODULATION`` applied while valid beats are between the
       equalizer output and the gearbox
     - These beats keep the modulation they carry, and the beats after the
       next predicted superframe start at the equalizer output take the new
       one (`Modulation change`_). Every beat is sliced, demapped, packed and
       measured in the modulation it carries, so every LLR sign agrees with
       its decision and every superframe is packed in one modulation.
     - ``test-top-hw-reset``, ``test-top-modulation``
   * - A new ``MODULATION`` applied in the clock in which the beat holding a
       predicted superframe start is at the equalizer output
     - The register file's output in that clock is the setting the frame
       unit takes, so a value applied by the event that ends the clock waits
       for the next predicted start.
     - ``test-top-modulation``
   * - A new carrier recovery α, L or joint setting at the carrier recovery
       input in the clock of a table switch
     - The switch is not made. The new setting restarts the table recompute
       and is switched in at a later switch point, or ends it when it equals
       the applied setting (carrier recovery chapter, Forgetting factor and
       window).
     - ``test-cpr``, ``test-top-cpr-rewrite``

With HOLD at 0, shadowed registers written in separate transfers can be
applied by different events when one falls between the transfers. Each unit
takes every such change in a consistent way. The carrier recovery, for
example, recomputes its table for each new α or L. Settings that must reach
the units together are written with HOLD set and applied by a commit
(register map chapter, Shadowed settings).
