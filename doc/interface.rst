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
     - Asynchronous active-low reset, released inside through a two-stage
       synchronizer.
   * - ``adc_valid_i``
     - 1
     - in
     - A beat of samples is present. There is no ready.
   * - ``adc_xi_i``, ``adc_xq_i``, ``adc_yi_i``, ``adc_yq_i``
     - 16·LANES
     - in
     - Two samples per symbol per rail, 8-bit two's complement. Sample *i*
       is bits [8i+7:8i] and sample 0 is the oldest.
   * - ``pll_freq_word_o``
     - 24
     - out
     - Signed frequency word to the sampling PLL.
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
     - APB4 response. ``pready_o`` is high in every access phase.
   * - ``irq_o``
     - 1
     - out
     - Level interrupt, the OR of the enabled status bits.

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

Sampling PLL model
------------------

The sampling PLL is outside the block. The frequency word is signed and one
step is a relative sampling-frequency change of 2\ :sup:`−32`, so the full
range is about ±1,950 ppm. The word sampled at a rising edge sets the sample
rate of the ADC beats presented from eight clocks later on. The timing loop
is designed for this gain and latency.

.. include:: registers.rst
