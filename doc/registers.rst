Register map
============

The register file (``mkb_regs``) is an APB4 slave with 32-bit data and a
4 KB window (``paddr_i[11:0]``). Registers are word aligned. ``pprot_i`` is
ignored. The APB logic is behind the hardware reset only, so it answers while
the datapath is held in software reset. The C header ``sw/mkb_regs.h`` gives
every offset and field below.

Transfers
---------

A transfer is decoded in its setup phase and answered in the first cycle of
its access phase, where ``pready_o`` is high. Read data is the value of the
register at the end of the setup phase. A read-only status word returns the
unit's status in the setup clock of the read; ``TED_FREQ`` is the word on
``pll_freq_word_o`` in that clock. A write takes effect at the edge
that ends the access phase. Wait states occur only around a hardware reset
(interface chapter, Reset).

Byte strobes are honoured. A byte whose ``pstrb_i`` bit is 0 keeps its old
value, and the legality check applies to the merged word. A write with no
strobe bit set changes nothing and gets no error unless its address is
unmapped or read-only. Bits outside a register's fields read as 0 and ignore
writes.

PSLVERR
-------

A transfer gets PSLVERR and leaves every register unchanged when:

* its address is unmapped or not word aligned,
* it writes a read-only register (``ID``, ``STATE``, the status and monitor
  words, ``CAPTURE_STATUS`` and ``CAPTURE_DATA``),
* the merged value puts a field outside its range in `Settings`_,
* it reads ``CAPTURE_DATA`` while the capture buffer is filling.

A refused read returns 0.

Identification and control
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Register
     - Offset
     - Access
     - Content
   * - ``ID``
     - 0x000
     - RO
     - [7:0] version (1), [15:8] ``LANES``, [23:16] ``NTAPS``, [31:24]
       ``GRAD_LANES``. The test build reads 0x040F0401.
   * - ``CTRL``
     - 0x004
     - RW
     - [0] SRST, the software datapath reset, and [1] HOLD, which holds the
       shadowed settings, both with reset value 0. [2] COMMIT applies the
       held settings when written with 1 and reads 0.
   * - ``STATUS``
     - 0x008
     - W1C
     - Sticky status bits, see below. Reset value 0.
   * - ``IRQ_ENABLE``
     - 0x00C
     - RW
     - One enable per ``STATUS`` bit, reset value 0.
   * - ``STATE``
     - 0x010
     - RO
     - [3:0] acquisition state, [4] TED locked, [5] frame locked, [6] loss
       of signal, [7] CPR α/L pending, [8] CPR joint active, [9] CPR floor
       hold, [10] swap detected, [11] shadow pending, [12] capture armed,
       [13] capture filling, [14] capture done, [15] commit pending.
   * - ``TED_FREQ``
     - 0x014
     - RO
     - TED frequency word, sign-extended.
   * - ``FOE_STEP_STATUS``
     - 0x018
     - RO
     - NCO step in force, sign-extended.
   * - ``INGRESS_POWER``
     - 0x01C
     - RO
     - [15:0] ``power_x``, [31:16] ``power_y``.
   * - ``ADAPT_ERROR``
     - 0x020
     - RO
     - [15:0] ``error_power`` of the last block.

SRST is a level. While it is 1 every bit of ``srst_o`` is high and every
datapath unit, acquisition control, the monitor and the capture control are
held in reset, and the output stage closes an open superframe as the
interface chapter describes in its Reset section. Software clears the bit to
end the reset. ``srst_o`` holds one register per unit (``srst_t``), each
loaded in the same clock as the bit, and every unit enters and leaves the
reset in that clock. The register file
keeps every setting, status bit and counter, and the capture RAM keeps its
contents and can be read.

Status and interrupt
--------------------

Each ``STATUS`` bit is set by its event and cleared by writing 1 to it
(the byte strobe of its byte must be set). Events are registered once, so an
event present at the inputs in clock *c* sets its bit at the edge that ends
clock *c* + 1. A clear that meets an event is covered in the interface
chapter (Simultaneous requests). ``irq_o`` is the OR of the set bits whose
``IRQ_ENABLE`` bit is 1, from flops without further delay.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Set by
   * - 0
     - OVERFLOW
     - An output overflow event.
   * - 1
     - ABORT
     - A closing beat with the abort flag.
   * - 2, 3
     - SLIP_X, SLIP_Y
     - A confirmed slip on X or Y.
   * - 4
     - PREAMBLE_MISS
     - A missed preamble check.
   * - 5
     - LOCK_LOST
     - The acquisition control's ``lock_lost`` pulse.
   * - 6
     - RELOCK
     - The acquisition control's ``relock`` pulse.
   * - 7
     - SINGULAR
     - A singularity-guard re-seed of the adaptation (``singular_event``).
   * - 8
     - ACQ_TIMEOUT
     - An acquisition state timed out.
   * - 9
     - CAPTURE_DONE
     - The capture buffer finished filling.
   * - 10
     - LOS
     - Loss of signal, in every clock it persists.
   * - 11
     - LOCKED
     - Acquisition entered LOCKED.
   * - 12
     - MONITOR_UPDATE
     - A monitor update pulse.
   * - 13
     - SF_DROPPED
     - A superframe was dropped by the output stage.
   * - 14
     - SNR_LOW
     - A monitor update with ``snr_x`` or ``snr_y`` below ``MONITOR_LIMITS``
       [15:0].
   * - 15
     - PHASE_VAR_HIGH
     - A monitor update with ``phase_var_x`` or ``phase_var_y`` above
       ``MONITOR_LIMITS`` [31:16].
   * - 16
     - GUARD_LIMIT
     - The acquisition control's ``guard_limit`` pulse, whose bound is set
       by ``ACQ_GUARD``.
   * - 17
     - RETURN_LIMIT
     - The acquisition control's ``return_limit`` pulse, whose bound is set
       by ``ACQ_RETURNS``.

Counters
--------

The counters are 32 bits wide and saturate at 0xFFFFFFFF. They count the
same registered events as ``STATUS``. A write with at least one byte strobe
set clears a counter, whatever the data, and the counter then holds the
increment of the clock of the write, so no event is lost. A pilot error
counter adds the ``pilot_bit_errors`` of each beat that holds a pilot.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Register
     - Offset
     - Counts
   * - ``CNT_SLIP_X``, ``CNT_SLIP_Y``
     - 0x040, 0x044
     - Slips per polarization.
   * - ``CNT_PILOT_ERRORS_X``, ``CNT_PILOT_ERRORS_Y``
     - 0x048, 0x04C
     - Pilot sign-bit errors per polarization.
   * - ``CNT_DROPPED_SF``
     - 0x050
     - Dropped superframes.
   * - ``CNT_ABORTS``
     - 0x054
     - Aborted superframes.
   * - ``CNT_OVERFLOWS``
     - 0x058
     - Overflow events.
   * - ``CNT_PREAMBLE_MISSES``
     - 0x05C
     - Missed preamble checks.
   * - ``CNT_LOCK_LOSSES``
     - 0x060
     - Losses of lock.
   * - ``CNT_RELOCKS``
     - 0x064
     - Relocks.
   * - ``CNT_TIMEOUTS``
     - 0x068
     - Acquisition timeouts.
   * - ``CNT_SINGULAR``
     - 0x06C
     - Singularity-guard events.
   * - ``CNT_GUARD_LIMIT``
     - 0x070
     - Guard restart limits reached (``guard_limit`` pulses).
   * - ``CNT_RETURN_LIMIT``
     - 0x074
     - Attempts ended by the return limit (``return_limit`` pulses).
   * - ``CNT_EARLY_LOSSES``
     - 0x078
     - Attempts ended by an early loss in LOCKED (``early_loss`` pulses).

Monitor results
---------------

The monitor words are read-only. Their formats are given in the monitor
chapter.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Register
     - Offset
     - Fields
   * - ``MON_EVM``
     - 0x080
     - [15:0] evm_x, [31:16] evm_y
   * - ``MON_SNR``
     - 0x084
     - [15:0] snr_x, [31:16] snr_y
   * - ``MON_NOISE_VAR``
     - 0x088
     - [15:0] noise_var_x, [31:16] noise_var_y
   * - ``MON_PHASE_VAR``
     - 0x08C
     - [15:0] phase_var_x, [31:16] phase_var_y
   * - ``MON_OFFSET``
     - 0x090
     - [31:0] residual_offset, sign-extended from 16 bits
   * - ``MON_LLR_SCALE``
     - 0x094
     - [15:0] llr_scale_x, [31:16] llr_scale_y
   * - ``MON_SIGMA_P``
     - 0x098
     - [15:0] sigma_p_x, [31:16] sigma_p_y
   * - ``MON_SIGMA_N``
     - 0x09C
     - [15:0] sigma_n_x, [31:16] sigma_n_y
   * - ``MON_IMPLIED_L``
     - 0x0A0
     - [5:0] length_x, [21:16] length_y, other bits 0
   * - ``MON_IMPLIED_ALPHA``
     - 0x0A4
     - [15:0] alpha_x, [31:16] alpha_y

Settings
--------

Each setting drives the field of the same name in the unit's settings, whose
meaning and units are in the unit chapter. The defaults acquire a QPSK signal
in every build. Where three reset values are given they are those of the
test, small and large builds.

The Range column gives the values that keep a unit in its stable or defined
operating range, and a write that leaves it gets PSLVERR and changes nothing.
An empty cell accepts every value of the field. The I/Q step limit follows
from the loop delay of the ingress (see the ingress chapter, Loop timing). The
AGC step and target limits keep the AGC gain off its floor in every build, as
the ingress chapter shows in its Settings section. Each field is checked on its
own, so the AGC settings can be written in either order.

.. list-table::
   :header-rows: 1
   :widths: 18 7 24 13 6 16 16

   * - Register
     - Offset
     - Fields
     - Reset (test / small / large)
     - Shadow
     - Range
     - Notes
   * - ``CTRL``
     - 0x004
     - [0] SRST, [1] HOLD, [2] COMMIT
     - 0
     - no
     -
     - Software datapath reset, level, and the shadow hold and commit. See
       above and `Shadowed settings`_.
   * - ``IRQ_ENABLE``
     - 0x00C
     - [17:0]
     - 0
     - no
     -
     - Interrupt enable per STATUS bit.
   * - ``MODULATION``
     - 0x100
     - [0] QAM16
     - 0
     - yes
     -
     - 0 is QPSK, 1 is 16-QAM. While the frame unit is locked, the
       applied value reaches the data at the next superframe start at the
       equalizer output (interface chapter, Modulation change).
   * - ``INGRESS_DELAY``
     - 0x110
     - [4:0] XI, [12:8] XQ, [20:16] YI, [28:24] YQ
     - 0
     - no
     - 0 to 16 per field
     - Integer delay in samples.
   * - ``INGRESS_FRAC``
     - 0x114
     - [7:0] XI, [15:8] XQ, [23:16] YI, [31:24] YQ
     - 0
     - no
     -
     - Fractional delay, unsigned Q0.8.
   * - ``INGRESS_LOOP``
     - 0x118
     - [3:0] dc_leak_shift, [11:8] iq_step_shift, [19:16] agc_step_shift
     - 0x0008090A / 0x00060908 / 0x00060906
     - no
     - iq_step_shift 3 to 15, agc_step_shift 6 to 15
     - The ingress chapter gives the reasons for the reset values.
   * - ``INGRESS_AGC_TARGET``
     - 0x11C
     - [15:0]
     - 32768
     - no
     - 36 to 65,535
     -
   * - ``INGRESS_LOS_THRESHOLD``
     - 0x120
     - [15:0] threshold, [19:16] window_shift, [23:20] set_windows, [27:24] clear_windows
     - 0x02460040 / 0x02440040 / 0x02420040
     - no
     - set_windows and clear_windows 1 to 15
     - Loss of signal, see the ingress chapter.
   * - ``TED_GAIN``
     - 0x130
     - [3:0] kp_shift, [12:8] ki_shift
     - 0x0D04 / 0x0F07 / 0x130B
     - no
     -
     -
   * - ``TED_LOCK_ERROR``
     - 0x134
     - [15:0]
     - 2048
     - no
     -
     -
   * - ``TED_LOCK_DRIFT``
     - 0x138
     - [15:0]
     - 16384 / 8192 / 2048
     - no
     -
     -
   * - ``TED_LOCK_WINDOW``
     - 0x13C
     - [15:0]
     - 1024 / 512 / 256
     - no
     -
     -
   * - ``ADAPT_MU``
     - 0x140
     - [15:0] mu, [31:16] mu_dd
     - 0x04000400 / 0x02000200 / 0x02000400
     - yes
     -
     - Step sizes of CMA and RDE (mu) and of DD (mu_dd), set per build by
       their update delays (equalizer adaptation chapter, Step size).
   * - ``ADAPT_LEAK``
     - 0x144
     - [4:0] leak_shift
     - 0
     - yes
     -
     -
   * - ``ADAPT_BYPASS``
     - 0x148
     - [0]
     - 0
     - no
     -
     - The symbols then have the power of the samples at the strobes, so
       ``INGRESS_AGC_TARGET`` must be set for the pulse in use to give them
       unit power.
   * - ``ADAPT_CMA_RADIUS``
     - 0x14C
     - [15:0]
     - 256
     - no
     -
     - 338 is the 16-QAM value.
   * - ``ADAPT_RDE_INNER``
     - 0x150
     - [15:0]
     - 51
     - no
     -
     -
   * - ``ADAPT_RDE_MIDDLE``
     - 0x154
     - [15:0]
     - 256
     - no
     -
     -
   * - ``ADAPT_RDE_OUTER``
     - 0x158
     - [15:0]
     - 461
     - no
     -
     -
   * - ``ADAPT_SINGULAR``
     - 0x15C
     - [15:0] singular_threshold, [16] singular_enable
     - 0x00010400
     - no
     -
     - Singularity guard, threshold in units of 2\ :sup:`−16`.
   * - ``FOE_LEAK``
     - 0x160
     - [3:0]
     - 12 / 10 / 8
     - no
     -
     -
   * - ``FOE_RING_INNER``
     - 0x164
     - [15:0] low, [31:16] high
     - 0x08610000
     - no
     -
     -
   * - ``FOE_RING_OUTER``
     - 0x168
     - [15:0] low, [31:16] high
     - 0xFFFF15EF
     - no
     -
     -
   * - ``FOE_STEP``
     - 0x16C
     - [19:0] step_value, [31] step_override
     - 0
     - no
     -
     -
   * - ``CPR_ALPHA``
     - 0x180
     - [15:0]
     - 0x7333
     - yes
     - 0x2000 to 0x8000
     - α in Q1.15.
   * - ``CPR_WINDOW``
     - 0x184
     - [5:0] window, [8] joint
     - 10
     - yes
     - window 1 to 32
     -
   * - ``CPR_FLOOR``
     - 0x188
     - [15:0] magnitude_floor
     - 0
     - no
     -
     -
   * - ``CPR_RELATIVE_LEAK``
     - 0x18C
     - [3:0]
     - 4
     - no
     -
     -
   * - ``FRAME_THRESHOLD``
     - 0x1A0
     - [6:0] detect, [14:8] check, [19:16] miss_limit
     - 0x00022130
     - yes
     -
     -
   * - ``SLIP_ENABLE``
     - 0x1B0
     - [0]
     - 1
     - no
     -
     -
   * - ``DEMAP_CTRL``
     - 0x1C0
     - [0] scale_override
     - 1
     - yes
     -
     - Set at reset because the monitor scales are not built yet.
   * - ``DEMAP_SCALE``
     - 0x1C4
     - [15:0] scale_x, [31:16] scale_y
     - 0x0A000A00
     - yes
     -
     - Q8.8 of 1/σ².
   * - ``MONITOR_WINDOW``
     - 0x1D0
     - [3:0] window_log2
     - 12
     - no
     - log2(``LANES``) to 15
     -
   * - ``MONITOR_LIMITS``
     - 0x1D4
     - [15:0] snr_low, [31:16] phase_var_high
     - 0xFFFF0000
     - no
     -
     - Thresholds of SNR_LOW and PHASE_VAR_HIGH. The reset value never fires.
   * - ``ACQ_CTRL``
     - 0x200
     - [0] manual, [11:8] manual_state
     - 0
     - no
     - manual_state 0 to 7
     -
   * - ``ACQ_TIMEOUT_TIMING``
     - 0x204
     - [19:0] clocks
     - 8192 / 4096 / 2048
     - no
     -
     - 0 turns the timeout off.
   * - ``ACQ_TIMEOUT_CMA``
     - 0x208
     - [19:0] clocks
     - 2048 / 512 / 128
     - no
     -
     -
   * - ``ACQ_TIMEOUT_FOE``
     - 0x20C
     - [19:0] clocks
     - 12288 / 3072 / 768
     - no
     -
     -
   * - ``ACQ_TIMEOUT_RDE``
     - 0x210
     - [19:0] clocks
     - 2048 / 512 / 128
     - no
     -
     -
   * - ``ACQ_TIMEOUT_FRAME``
     - 0x214
     - [19:0] clocks
     - 6240 / 1560 / 520
     - no
     -
     -
   * - ``ACQ_TIMEOUT_DD``
     - 0x218
     - [19:0] clocks
     - 2400 / 784 / 650
     - no
     -
     - Twice the DD state's length at the reset value of ``ACQ_DD_BLOCKS``,
       which includes the update delay of DD.
   * - ``ACQ_CMA_BLOCKS``
     - 0x220
     - [15:0]
     - 64
     - no
     -
     -
   * - ``ACQ_FOE_BLOCKS``
     - 0x224
     - [15:0]
     - 384
     - no
     -
     -
   * - ``ACQ_RDE_BLOCKS``
     - 0x228
     - [15:0]
     - 64
     - no
     -
     -
   * - ``ACQ_DD_BLOCKS``
     - 0x22C
     - [15:0]
     - 64 / 64 / 192
     - no
     -
     - Blocks of DD counted after its update delay (11, 34 and 133 blocks), so
       that DD lasts 75, 98 and 325 blocks at the reset value. 0 leaves DD
       out, and LOCKED then keeps the acquisition mode.
   * - ``ACQ_PILOT_LIMIT``
     - 0x230
     - [15:0]
     - 100
     - no
     -
     -
   * - ``ACQ_PILOT_WINDOW``
     - 0x234
     - [3:0] pilot_window_log2
     - 8
     - no
     -
     -
   * - ``ACQ_GUARD``
     - 0x238
     - [7:0] guard_restarts
     - 8
     - no
     -
     - Bound on the guard restarts of the acquisition control.
   * - ``ACQ_RETURNS``
     - 0x23C
     - [7:0] frame_returns
     - 4
     - no
     -
     - Bound on the returns from DD to FRAME of the acquisition control.
   * - ``CAPTURE_CTRL``
     - 0x300
     - [0] enable, [4] source_cpr, [8] trigger_software, [9] trigger_slip, [10] trigger_lock_loss
     - 0x101
     - no
     -
     -

Shadowed settings
-----------------

A write to a shadowed register goes to its software copy, which is what a
read returns. The copy is pending until it is applied, and every pending copy
moves to the units together, in the clock after an application event. The
events are:

* a superframe boundary (``sf_boundary`` of the frame status) while the frame
  unit is locked,
* a block tick (the adaptation's ``bank_swap``, one per 64-symbol block when
  the taps load) while the frame unit is not locked,
* any clock while SRST is set or acquisition is in LOS or TIMING, where no
  datapath result depends on the settings.

``STATE`` bit 11 shows that a copy is pending, and a write that meets an
application event is covered in the interface chapter (Simultaneous
requests). The carrier recovery then applies α, L and the joint setting at
its own switch point after its table recompute.

With HOLD (``CTRL`` bit 1) at 0 each copy is applied by the first event after
its write, so settings written in separate transfers are applied by
different events when one falls between the transfers. To have several
settings applied together, such as α and L of the carrier recovery, software
sets HOLD, writes the settings and then writes 1 to COMMIT (``CTRL`` bit 2).
While HOLD is 1 no event applies a copy unless a commit is pending, and this
holds for the events of SRST, LOS and TIMING as well. A commit is pending
from the edge that completes its write up to the next application event.
That event applies every copy pending at that moment, ends the commit and
clears ``STATE`` bit 15. A shadowed write that falls between the commit write
and its event therefore joins the commit. An event ends a commit even when
no copy is pending, and a commit written while HOLD is 0 changes no setting.

A write of ``CTRL`` also writes SRST and HOLD, so a commit is written as HOLD
and COMMIT together, with SRST when the datapath is to stay in reset. When
software clears HOLD while copies are pending, they are applied by the next
event as with HOLD at 0.

SRST leaves HOLD, the copies and a pending commit as they are. Every clock
with SRST set is an application event, so a commit pending when SRST rises
is applied in the first clock of the software reset. With HOLD at 1 and no
commit the copies stay pending through the software reset. A hardware reset
clears HOLD and the pending commit and returns every copy and applied value
to its reset value.

These rules are proved by k-induction at the three build sizes by
``make formal-shadow`` (design overview, Verification, Formal proofs).

Capture access
--------------

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Register
     - Offset
     - Access
     - Content
   * - ``CAPTURE_CMD``
     - 0x304
     - W
     - [0] ARM, [1] TRIGGER. Writing 1 gives one pulse. Reads 0.
   * - ``CAPTURE_STATUS``
     - 0x308
     - RO
     - [0] armed, [1] filling, [2] done.
   * - ``CAPTURE_ADDR``
     - 0x30C
     - RW
     - [11:0] symbol time to read, reset value 0.
   * - ``CAPTURE_DATA``
     - 0x310
     - RO
     - The 32-bit word of the symbol time at ``CAPTURE_ADDR``.

A read of ``CAPTURE_DATA`` reads the RAM in its setup phase and returns the
word in its access phase, then adds 1 to ``CAPTURE_ADDR`` modulo 4,096, so a
block reads out with consecutive transfers. A read while the buffer fills
gets PSLVERR and leaves ``CAPTURE_ADDR`` unchanged. A command reaches the
capture buffer in the clock after the access phase, so ``CAPTURE_STATUS``
shows it from the second transfer after the write.
