Capture buffer
==============

The capture buffer (``mkb_capture``) stores 4,096 consecutive symbol times
from one tap, the equalizer output or the carrier recovery output
(``source_cpr``), in a single-port RAM behind the RAM wrapper. A RAM word
holds one beat, ``LANES`` symbol times of 32 bits, so the RAM is
32·\ ``LANES`` bits wide and 4,096/``LANES`` words deep.

.. list-table::
   :header-rows: 1

   * - Build
     - RAM words
     - Word width
   * - test
     - 1,024
     - 128
   * - small
     - 256
     - 512
   * - large
     - 64
     - 2,048

Symbol format
-------------

Symbol time *s* is lane *s* mod ``LANES`` of word ⌊\ *s*/``LANES``\ ⌋, at
bits [32j+31:32j] of the word for lane *j*. Its 32 bits are X I in [7:0],
X Q in [15:8], Y I in [23:16] and Y Q in [31:24]. Each 12-bit component *c*
becomes

   sat\ :sub:`8`\ (⌊(*c* + 2) / 4⌋)

in two's complement, so 1.0 is 64 and the range is about ±2.

Operation
---------

Capture is one-shot. An ARM pulse while ``cfg_i.arm`` (the enable bit of
``CAPTURE_CTRL``) is set and no fill runs sets ``armed`` and clears ``done``.
While armed, a trigger whose enable bit is set (software, slip or loss of
lock) starts a fill and clears ``armed``. Triggers while not armed are
ignored. Clearing the enable bit disarms but lets a running fill finish.

A trigger accepted in clock *t* stores the valid beats presented at the tap
from clock *t* + 1 on, 4,096/``LANES`` of them, each written one clock
after it was presented. Beats marked invalid are skipped, so a gap leaves no
hole in the buffer. ``filling`` is high from *t* + 1 until the last write,
and ``done`` is high from the clock after the last write until the next arm.

Read-back
---------

The register file issues a RAM read in the setup phase of a ``CAPTURE_DATA``
read and the word is presented in the access phase, so reads need no wait
state. The register file never reads while ``filling`` is high, and the
fill's first write comes two clocks after the trigger, so a read issued in
the clock of a trigger is finished before any write. The RAM never has two
users in one clock, which an assertion checks. The lane of a read is
registered and selects the 32-bit slot from the RAM word.

``srst_i`` clears ``armed``, ``filling``, ``done`` and the fill. The RAM and
the read path are not reset, so captured data stays readable during and after
a software reset.

The refusal of data reads during a fill, and that a read without error
returns the word last written before its setup phase, are proved by
k-induction with the register file by ``make formal-capture`` (design
overview, Verification, Formal proofs).

The capture unit is tested with the register file in ``make test-regs``:
a capture of a known stream checked against this format, a trigger while
not armed, a slip trigger in the setup clock of a data read, reads of the
last symbol set up in the clock of the last write and in the clock after it,
ARM with TRIGGER in one write on an idle and on an armed buffer, ARM and
triggers while the software reset is held, ARM during a fill and in the clock
of its last write, and the enable cleared in the clock of a trigger.

``make test-top-capture`` captures the carrier recovery output at the top
level while QPSK traffic runs and ``m_axis_tready_i`` stalls in bursts of one
to six clocks. The first captured beat is the first valid beat at the tap two
edges after the edge that completes the ``CAPTURE_CMD`` trigger write. Every
word read back is compared with the beat that the harness saw at the carrier
recovery output, which its own model checks bit for bit, converted as above.
A ``CAPTURE_DATA`` read while ``CAPTURE_STATUS`` shows ``filling`` must get
PSLVERR and read 0. The first capture places a data read in the first clock
of the fill and one in the clock of its last write, and both must get
PSLVERR. The second places one in the clock in which the trigger reaches the
buffer, which must return the word of the first capture, and one in the clock
after the last write, which must return the new last word. The clock of the
last write is predicted from the beats entering the carrier recovery, whose
latency is fixed, and compared afterwards with the beats seen at the tap.
The test captures once, re-arms and captures again, then
asserts the software reset in mid-fill, checks that ``armed``, ``filling`` and
``done`` are clear, and captures once more after the datapath has locked
again.
