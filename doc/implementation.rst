Implementation
==============

The design is synthesized to the ASAP7 slow corner (regular threshold cells)
at 575 MHz, a period of 1,739 ps, against ``syn/mkb.sdc``. Inputs and outputs
have a maximum delay of 30 % of the period, so a path from a port has 70 % of
the cycle. ``make synth`` runs one build and one top (``SYNTH_BUILD``,
``SYNTH_TOP``), and ``make synth-part-MODULE`` runs one module. The flow and
its output files are described in ``tools/README.rst``.

Each run gives two slack figures. The worst slack by ideal clocks is taken
before any buffering or sizing, with wires estimated by fan-out alone, so a
net of high fan-out shows a large negative slack that buffering removes. The
layout estimate adds wires, the clock tree and port buffers after repair, and
it is the figure that predicts whether the clock is met. Synthesis spends
spare time on area, so a path that meets the clock by the estimate mostly
does so by tens of picoseconds, and the estimate of one path can move by
that much between runs of almost the same RTL.

Results
-------

Cells include registers and macros. Area is in µm² and includes the macros.
Slack is in ps. Every figure comes from a run of the target in the last
column on the RTL as it stands after the changes described below, except
where noted.

Units at the large build
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area
     - Worst slack, ideal clocks
     - Slack, layout estimate
     - Target
   * - ``mkb_regs``
     - 6,038
     - 1,354
     - 0
     - 941
     - +32
     - +34
     - ``make synth SYNTH_TOP=mkb_regs``
   * - ``mkb_acq``
     - 652
     - 86
     - 0
     - 89
     - −47
     - +10
     - ``make synth SYNTH_TOP=mkb_acq``
   * - ``mkb_ingress``
     - 1,341,126
     - 228,168
     - 0
     - 205,398
     - −327
     - +22
     - ``make synth SYNTH_TOP=mkb_ingress``
   * - ``mkb_ted``
     - 181,951
     - 23,488
     - 0
     - 26,730
     - −143
     - +11
     - ``make synth SYNTH_TOP=mkb_ted``
   * - ``mkb_eq_adapt``
     - 2,014,033
     - 275,096
     - 58
     - 315,993
     - −914
     - +17
     - ``make synth SYNTH_TOP=mkb_eq_adapt``
   * - ``mkb_foe``
     - 472,927
     - 70,837
     - 0
     - 68,926
     - −291
     - +1
     - ``make synth SYNTH_TOP=mkb_foe``
   * - ``mkb_frame``
     - 234,954
     - 58,957
     - 0
     - 35,670
     - −77
     - +156
     - ``make synth SYNTH_TOP=mkb_frame``
   * - ``mkb_slip``
     - 41,600
     - 12,036
     - 0
     - 6,072
     - −116
     - +23
     - ``make synth SYNTH_TOP=mkb_slip``
   * - ``mkb_demap``
     - 287,858
     - 35,227
     - 0
     - 42,034
     - −226
     - +9
     - ``make synth SYNTH_TOP=mkb_demap``
   * - ``mkb_gearbox``
     - 73,907
     - 10,026
     - 0
     - 9,986
     - −152
     - +31
     - ``make synth SYNTH_TOP=mkb_gearbox``
   * - ``mkb_skid``
     - 99,909
     - 27,985
     - 0
     - 14,685
     - +536
     - +39
     - ``make synth SYNTH_TOP=mkb_skid``
   * - ``mkb_monitor``
     - 134,400
     - 26,162
     - 0
     - 20,398
     - −299
     - +10
     - ``make synth SYNTH_TOP=mkb_monitor``
   * - ``mkb_capture``
     - 16,261
     - 2,071
     - 8
     - 14,138
     - +269
     - +16
     - ``make synth SYNTH_TOP=mkb_capture``
   * - ``mkb_mimo_eq``
     - by part
     -
     -
     -
     -
     -
     - see below
   * - ``mkb_cpr``
     - by part
     -
     -
     -
     -
     -
     - see below

Every unit runs with ``SYNTH_BUILD=large``. ``mkb_rst_sync`` (two registers)
is left out. The row of ``mkb_ingress`` was made before loss of
signal was decided on windows of beats. ``mkb_ingress_los`` alone, on the
current RTL (``make synth-part-mkb_ingress_los``), has 68,619 cells with
15,995 registers and an area of 10,393 µm², and meets the clock with 107 ps
to spare by ideal clocks and 177 ps by the layout estimate.

The phase units of ``mkb_monitor`` register their inputs, so no port of the
unit drives a product. The layout estimate meets the clock by 10 ps at the
large build, on the products that undo the carrier phasor, with the error
powers of ``mkb_monitor_accum`` and a stage of the carrier CORDIC next
(+11 ps and +12 ps). At the small build it meets the clock by 2 ps, on a
stage of the residual CORDIC, with the products of the decided points next
(+4 ps). Earlier runs of almost the same RTL gave +1 ps and +19 ps, so the
margin at either build is within the scatter between runs. The latest path of ``mkb_ted`` is an eye-contrast product of one
lane, with 11 ps to spare, and an earlier run of almost the same RTL had a
level of the eye-contrast sum tree, a single tree of ripple-carry adders of
26 bits, latest at +2 ps. The hang-up logic of the loop filter meets the
clock by 287 ps, on a path from the lock settings.

The layout estimate of ``mkb_foe`` at the large build meets the clock by
1 ps, on a path from the phasor table of one NCO lane to a product of the
derotation, in a run before the phasor copies of ``mkb_nco``. At the small
build the unit missed by 18 ps on the same kind of path before that change
and meets the clock by 1 ps after it, on a stage of the estimator's CORDIC. The path
from the step register to the lane offsets of the NCO has 6 ps to spare, and
the next path between registers, in another derotation lane, 15 ps. No path
of the estimator's terms is among them. ``mkb_foe_term`` is built once for
all 64 terms, and in its own estimate its latest path, a product of d, has
8 ps to spare and the product of d⁴ 12 ps.

The carrier recovery and the MIMO equalizer do not fit whole in the memory
of a shared machine at this build. The first whole run of the carrier
recovery was stopped after 25 minutes in technology mapping and the second
was ended by the system after 20 minutes, out of memory. The run of the
equalizer was stopped at 7.7 GB and still growing. Both units are therefore
synthesized by part, each part alone with the constraints of the whole
design, and then whole with these parts taken in as black boxes (see
`Black boxes`_), which times their delay lines, beat control and the logic
of the unit itself. The inputs of a part carry the port delay of 30 % of
the period, but for those listed in `Ports of a part`_.

.. list-table::
   :header-rows: 1

   * - Part, large build
     - Instances
     - Cells
     - Registers
     - Area
     - Worst slack, ideal clocks
     - Slack, layout estimate
   * - ``mkb_cpr_alpha_table``
     - 1
     - 7,839
     - 2,233
     - 1,327
     - −66
     - +6
   * - ``mkb_cpr_tentative``
     - 1
     - 733,697
     - 101,975
     - 105,083
     - −424
     - −95
   * - ``mkb_cpr_terms``
     - 2
     - 265,109
     - 24,090
     - 37,210
     - −214
     - +19
   * - ``mkb_cpr_scan``
     - 2
     - 334,467
     - 74,950
     - 50,469
     - −377
     - +7
   * - ``mkb_cpr_recursion``
     - 2
     - 129,210
     - 16,675
     - 19,136
     - −361
     - +32
   * - ``mkb_cpr_relative``
     - 1
     - 16,563
     - 2,955
     - 2,426
     - −78
     - +4
   * - ``mkb_cpr_phasor``
     - 1
     - 1,195,081
     - 191,868
     - 171,362
     - −347
     - −23
   * - ``mkb_eq_fir``
     - 128
     - 33,015
     - 5,040
     - 4,860
     - −268
     - +1

The carrier recovery parts are run by ``make synth-cpr-parts
SYNTH_BUILD=large`` and the equalizer's filter by ``make
synth-part-mkb_eq_fir SYNTH_BUILD=large``. Counted by instance, with the
figures of the runs before the changes below, the parts of the carrier
recovery held 3.41 million cells and 493,455 µm², and the 128
filters of the equalizer 4.23 million cells, 645,120 registers and
622,100 µm².

The rows of ``mkb_cpr_tentative`` and ``mkb_cpr_phasor`` come from runs with
the port delays of `Ports of a part`_. With the port delay of 30 % on every
input, the two parts missed by 195 ps and 248 ps, each on a path from an
input port.

``mkb_cpr_tentative`` is run on the RTL as it stands. With the port delays
alone, before the changes to the carrier recovery at the end of the table
of changes, it missed by 96 ps from the read data of the RAM macros of the
symbol delay to the products of the derotation, and that path now starts at
a register of the part. The latest path now runs from the port of the copy
of the input symbols to the cross product of the fourth power, a single
12 × 12 bit multiply, and misses by 95 ps in the timing of the whole, while
the module estimate of the same run (``estimate.txt``) has every path of
the part meet the clock, the latest by 3 ps. In place that port is the
register ``sym_cross_q`` of ``mkb_cpr``.

``mkb_cpr_phasor`` is run on the RTL as it stands. With the port delays
alone and the registered symbols of the final correction, it missed by
66 ps from a copy of the relative phasor ê to the products of the joint sum.
With one copy of ê per two lanes the same path misses by 23 ps in the timing
of the whole, and the module estimate has every path meet the clock, the
latest, a product of the reciprocal square root, by 0.2 ps.
``mkb_cpr_terms``, ``mkb_cpr_scan`` and ``mkb_cpr_relative`` have not been
run again since their changes, because the shared machine had less than the
12 GB that a large run needs free while the other runs went on. Their
rows and the others come from earlier runs on the RTL as it stood before
these changes.

The filter runs alone, so its coefficients come from ports, while in
``mkb_mimo_eq`` each coefficient register feeds the same tap of all 64
lanes. A run with the filters as black boxes times that fan-out (see
`Black boxes`_).

Ports of a part
~~~~~~~~~~~~~~~

A part runs alone with the constraints of the whole design, so an input
that no constraint names has the port delay of 30 % of the period. Where a
register or a RAM macro of the unit drives the input directly, nothing stands
before the port in place, and the constraints give it the clock-to-output
delay of that driver instead: 10 % of the period (174 ps) for a register,
and 15 % (261 ps) for the register-file macro, whose read data leave 218 ps
after the clock. The ports below take these delays.

.. list-table::
   :header-rows: 1

   * - Part
     - Port
     - Driver in the unit
     - Maximum input delay, ps
   * - ``mkb_cpr_tentative``
     - ``ctrl_i``
     - beat control register of the input stage
     - 174
   * -
     - ``sym_i``, ``sym_cross_i``
     - copies of the input symbol register
     - 174
   * -
     - ``sym_late_i``
     - read data of the symbol delay (RAM macros)
     - 261
   * - ``mkb_cpr_phasor``
     - ``ctrl_i``, ``relative_early_i``
     - registers of the beat control delay
     - 174
   * -
     - ``v_i``
     - output registers of ``mkb_cpr_recursion``
     - 174
   * -
     - ``sym_i``
     - read data of the final symbol delay (RAM macros)
     - 261

Black boxes
~~~~~~~~~~~

``make synth-boxed`` synthesizes a unit or the top (``BOXED_TOP``) with the
parts or units of ``BOXES`` taken in as black boxes. The timing model of the
boxes is written by ``syn/box_model.py`` from the constraints. An input of a
box must arrive 30 % of the period after the clock, the port delay with
which the box met the clock alone, and an output leaves 10 % of the period
after the clock, as from a register. A box adds the area of its own run, or
the area given in ``BOX_AREAS`` where that run was not repeated. A path that
passes through a box within one cycle is not in the model, so only parts and
units whose outputs are registers are boxed. The outputs of the carrier
recovery leave through the gate that zeroes invalid beats, which the model
leaves out. The alpha-power table of the carrier recovery has outputs that
follow its inputs in the same cycle, and it is synthesized with the logic
of the unit.

.. list-table::
   :header-rows: 1

   * - Top, large build
     - Boxes
     - Cells outside the boxes
     - Registers outside the boxes
     - Area with the boxes
     - Worst slack, ideal clocks
     - Slack, layout estimate
   * - ``mkb_mimo_eq``
     - 128 × ``mkb_eq_fir`` (4,860 µm² each)
     - 29,791
     - 10,624
     - 627,153
     - −174
     - +150
   * - ``mkb_top``
     - ``mkb_ingress``, ``mkb_mimo_eq``, ``mkb_eq_adapt``, ``mkb_cpr``,
       ``mkb_foe``, ``mkb_demap``, ``mkb_frame``
     - 554,930
     - 102,941
     - 1,882,578
     - −356
     - +39

The row is measured by ``make synth-boxed BOXED_TOP=mkb_mimo_eq
BOXES=mkb_eq_fir BOX_AREAS=mkb_eq_fir=4860 SYNTH_BUILD=large``. Its latest
path runs from the metadata input to its delay. The paths from the window
registers to the filters meet the clock by 190 ps, and those from the
coefficient registers, each of which feeds the same input of 64 filters
through the buffers that synthesis adds, by more than 150 ps. The worst
slack by ideal clocks is that of a coefficient bit before buffering.

The row of the top is measured by ``make synth-boxed SYNTH_BUILD=large
BOXED_TOP=mkb_top BOXES="mkb_ingress mkb_mimo_eq mkb_eq_adapt mkb_cpr mkb_foe
mkb_demap mkb_frame"`` with the areas of the boxes given in ``BOX_AREAS``:
the rows of `Units at the large build`_, the row of ``mkb_mimo_eq`` above,
and for ``mkb_cpr`` the 493,455 µm² of its parts counted by instance, which
leaves out its logic outside the parts. These areas come from runs on
earlier RTL. The run took 6 minutes with a peak of 2.3 GB.

By the layout estimate the top meets the clock by 39 ps, on a level of the
eye-contrast sum of ``mkb_ted``, with two more levels of that sum and a
term of the detector next (+42 ps and +43 ps). Every path from a box
output and from an input port meets the clock. The outputs of the carrier
recovery leave through the gate that zeroes invalid beats, which the model
of its box leaves out, so the paths from them are timed as from a
register. The worst slack by ideal clocks is a word of the gearbox's
compaction before buffering.

A run before the copies of the reset bit missed by 47 ps, on a single path
from the SRST bit of the ``CTRL`` register to the synchronous reset input
``srst_i`` of ``mkb_demap``. That net reached every unit, and the last two
buffers of its tree drove 167 and 120 pins. A box input must arrive at
30 % of the period, the port delay with which the unit met the clock
alone, so the net had 30 % of the period less the clock-to-output delay of
the register. The register file now keeps one copy of the bit per unit,
marked ``keep`` and loaded in the same clock as the bit (see the table of
changes), and no path from these copies is among the latest. The netlist
holds all 13 copies.
The carrier recovery with its parts as black boxes
(``BOXED_TOP=mkb_cpr``) has not been run.

Whole block
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Macros
     - Area
     - Worst slack, ideal clocks
     - Slack, layout estimate
     - Target
   * - test
     - 1,512,406
     - 235,693
     - 34
     - 235,325
     - −358
     - +36
     - ``make synth SYNTH_BUILD=test``
   * - small
     - 3,592,755
     - 554,736
     - 83
     - 559,943
     - −898
     - +8
     - ``make synth SYNTH_BUILD=small``

Other builds of single units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit, build
     - Cells
     - Registers
     - Area
     - Worst slack, ideal clocks
     - Slack, layout estimate
     - Target
   * - ``mkb_cpr``, small
     - 832,331
     - 131,310
     - 128,256
     - −776
     - −20
     - ``make synth SYNTH_BUILD=small SYNTH_TOP=mkb_cpr``
   * - ``mkb_foe``, small
     - 128,509
     - 20,101
     - 18,662
     - −223
     - +1
     - ``make synth SYNTH_BUILD=small SYNTH_TOP=mkb_foe``
   * - ``mkb_eq_adapt``, small
     - 1,333,864
     - 180,953
     - 208,294
     - −315
     - +58
     - ``make synth SYNTH_BUILD=small SYNTH_TOP=mkb_eq_adapt``
   * - ``mkb_monitor``, small
     - 80,810
     - 17,510
     - 12,344
     - −379
     - +2
     - ``make synth SYNTH_BUILD=small SYNTH_TOP=mkb_monitor``

The carrier recovery at the small build is run on the RTL as it stands. A
run before the change to ``mkb_cpr_scan`` and the copies of ê missed by
58 ps, on a path through the table select of a scan combine, and that path
now meets the clock. The latest path runs from a copy of ê to a product of
the joint sum, as in ``mkb_cpr_phasor`` at the large build, and its module
estimate shows it 1 ps late. The next are the Newton product of the
reciprocal square root and the product (q.re + q.im)(q.re − q.im) of the
fourth power, each with 2 ps to spare. The CORDIC stages of the tentative
pass meet the clock by more than 4 ps.

Area by build
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Area
     - Source
   * - large
     - 12,543,786
     - 1,876,942
     - sum of the unit and part runs of `Units at the large build`_
   * - small
     - 3,653,869
     - 564,956
     - ``make synth SYNTH_BUILD=small``

The large figures add each unit run whole and each part run once per
instance, with the part figures of the carrier recovery before the changes
of the table above. They leave out the logic of the top and the logic of
the equalizer and the carrier recovery outside their parts. The top with
its largest units as black boxes (see `Black boxes`_) comes to
1,882,578 µm², with the carrier recovery counted by its parts alone. At the
small build only the carrier recovery and the adaptation have been run alone (see
`Other builds of single units`_).

Multipliers
~~~~~~~~~~~

``make multipliers`` counts the real multipliers of each unit from a
word-level reference of its RTL, built without optimization, at the build
given by ``SYNTH_BUILD``. A real multiplier is a product of which neither
operand is a constant. A product by a constant is built from shifts and adds
and is not counted. The budgets are those of the architecture.

.. list-table:: Large build, ``make multipliers SYNTH_BUILD=large``
   :header-rows: 1

   * - Unit
     - Real multipliers
     - Budget
   * - ``mkb_mimo_eq``
     - 15,360
     - 15,360 (16·NTAPS·LANES)
   * - ``mkb_eq_adapt``
     - 4,549
     - 3,840 for the gradient (16·NTAPS·GRAD_LANES)
   * - ``mkb_cpr``
     - 4,277
     - 3,840 (about 30 per lane and polarization)
   * - ``mkb_ingress``
     - 3,332
     - 2,500
   * - ``mkb_foe``
     - 1,156
     - 1,300 with the NCO
   * - ``mkb_demap``
     - 514
     -
   * - ``mkb_ted``
     - 512
     -
   * - ``mkb_monitor``
     - 306
     -
   * - Others
     - 0
     -
   * - Total
     - 30,006
     -

The budget of the adaptation covers its gradient alone, and the count of the
unit includes the error path and the step-size products. The ingress is 832
multipliers above its budget.

The carrier recovery had 5,047 real multipliers at the large build, about 39
per lane and polarization. Three steps used general multipliers where none is
needed, and they now give exactly the same values without them (see the
carrier recovery chapter): the real part of the fourth power as one product
in place of two squares, the terms r·m̃* as signed sums scaled by a constant
constellation level, and y₀² of the reciprocal square root as a table. The
count by part, each part counted once:

.. list-table:: ``make multipliers SYNTH_BUILD=large`` with the parts in ``MULTIPLIER_MODULES``
   :header-rows: 1

   * - Part
     - Instances
     - Before the change
     - Now
   * - ``mkb_cpr_tentative``
     - 1
     - 1,344
     - 1,216
   * - ``mkb_cpr_terms``
     - 2
     - 512
     - 256
   * - ``mkb_cpr_scan``
     - 2
     - 240
     - 240
   * - ``mkb_cpr_recursion``
     - 2
     - 130
     - 130
   * - ``mkb_cpr_relative``
     - 1
     - 18
     - 16
   * - ``mkb_cpr_phasor``
     - 1
     - 1,920
     - 1,792
   * - ``mkb_cpr_alpha_table``
     - 1
     - 1
     - 1
   * - ``mkb_cpr``
     - 1
     - 5,047
     - 4,277

The 4,277 are about 33 per lane and polarization, 437 above the budget. The
rest lie in the complex products that take four multipliers each: the
tentative derotation and the final correction of both polarizations, and the
two rotations of joint mode. Each could take three, but only with the sum of
the components of each operand registered a stage ahead. In each of them one
operand is formed in the stage before the products, by the phasor table, the
hold of the phasors or the join, so the sums would need a second output of
that step or a stage more of latency. This has not been done.

Run times
~~~~~~~~~

On a machine shared with other jobs, with three threads, a run took 1 to
40 seconds for the small control and output units at the large build, 2 to
8 minutes for the demapper and the frequency-offset unit, 8 minutes for the
equalizer adaptation, 17 minutes for the ingress and 2 to 4 minutes for the
carrier recovery at the small build. The parts of the carrier recovery at
the large build took 1 second to 7 minutes each, and the whole block took
3 to 9 minutes at the test build, with a peak of 5.4 GB, and 16 minutes at
the small build, with a peak of 9.7 GB. A first run of the whole small
build was ended by the system after 27 minutes, out of memory, while other
jobs held the rest.

With the machine heavily loaded by other jobs, ``mkb_cpr_phasor`` at the
large build took 4 to 11 minutes with a peak of 3.1 GB, ``mkb_cpr_tentative``
took 4 minutes with 1.9 GB, and the carrier recovery at the small build took
9 to 13 minutes with 2.3 GB. The run of ``mkb_mimo_eq`` with its filters as black
boxes took 11 seconds with 0.25 GB.

Both rows are runs of the current RTL with three threads. The test row took
10 minutes of processor time with a peak of 5.4 GB, and its latest path runs
from the adaptation's delay line into a gradient product. The small row took
26 minutes of processor time with a peak of 11.0 GB, and its latest path is
the block power sum of the adaptation. A run of the small build on the RTL
before this release cycle's last changes (the I/Q schedule, the AGC ranges,
the return bound and the monitor at the frame output) met the clock by
13 ps, and the run before the copies of the reset bit and the kept CORDIC
instances missed by 57 ps on three CORDIC stages of the tentative pass. The
registers by unit below are from the test build run before this release
cycle's last changes, those of the two kept CORDIC instances (1,057 each)
counted in ``u_cpr``. The netlist is flat but for those instances, so other
cells cannot be given per unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers
   * - ``u_eq_adapt``
     - 92,313
   * - ``u_mimo_eq``
     - 43,880
   * - ``u_cpr``
     - 36,646
   * - ``u_monitor``
     - 19,772
   * - ``u_ingress``
     - 17,147
   * - ``u_frame``
     - 7,677
   * - ``u_foe``
     - 7,136
   * - ``u_demap``
     - 2,311
   * - ``u_skid``
     - 2,065
   * - ``u_ted``
     - 1,816
   * - ``u_regs``
     - 1,444
   * - ``u_slip``
     - 835
   * - ``u_gearbox``
     - 694
   * - ``u_capture``
     - 156
   * - ``u_acq``
     - 103
   * - ``u_rst_sync``
     - 2

Changes for timing
------------------

Every change below keeps the results bit exact, except that the small and
large builds of the frequency-offset estimator take half the pairs and that
the carrier CORDIC of the monitor drops two bits. The first change and the
registered inputs of the monitor change a latency. The frequency-offset
changes are described in its chapter and the monitor changes in the monitor
chapter.

.. list-table::
   :header-rows: 1

   * - Module
     - Path
     - Change
   * - ``mkb_foe_term``
     - Each bit of the input symbol register fed about nine multipliers of
       12 × 12 bits across the whole unit, and the layout estimate missed
       the clock by 140 ps at the large build.
     - The estimator's term forms d = r(k)·r*(k − 1) from three products
       over registered operand sums, c(a + b), b(c − e) and a(c + e), in
       place of four products. The sums take a stage of their own, so the
       estimator is one clock longer, and each bit of the input register
       now drives one squarer and two adders.
   * - ``mkb_foe_estimator``
     - The large build had 1,792 multipliers in the unit against the plan's
       1,300.
     - The small and large builds take half the pairs, chained as (k, k + 1)
       over the first half of the beat, which leaves 1,092 multipliers at the
       large build (1,156 since the change of d⁴ below). The power is formed
       once per symbol of the chain, outside the terms. Most symbols of the chain feed two terms, so the earlier
       symbol of each pair comes from a second input register that synthesis
       keeps apart. Each bit of the input register drives at most one squarer,
       one adder and two registers, and each bit of the copy two adders and one
       register. The cost in accuracy is given in the frequency-offset
       chapter.
   * - ``mkb_foe_term``
     - With the chained pairs, the product of d⁴, (u + v)(u − v) of
       16 × 16 bits with its rounding, missed the clock by 136 ps in every
       term when the whole unit was timed with the estimate's wires, at the
       large build.
     - The real part of d⁴ is formed as u² − v². The two squares of 15 bits
       are registered beside the product uv in the stage that held the
       adders of the factors, and the subtraction and rounding take the last
       stage. The latency is unchanged, and each term holds one multiplier
       more, 1,156 in the unit at the large build. The layout estimate of the
       unit meets the clock by 1 ps.
   * - ``mkb_cpr_relative``
     - ``cfg_i.relative_leak_shift`` drove two variable shifts and the
       three-operand add of the relative-phase average in one stage, with
       70 % of the cycle after the port delay (−32 ps at the small build).
     - The setting passes one register. A new value reaches the average one
       clock later, as the carrier recovery chapter states.
   * - ``mkb_ted``
     - At 64 lanes the full-width adders at the top of the detector's sum
       tree were built as ripple-carry chains of 28 bits and missed the
       clock by 17 ps.
     - The two 10 × 11 bit products of a lane and their sum form one stage,
       no larger than one 16 × 16 bit multiply. The stage this frees holds
       a final add, and the sum tree is split into a tree of the low 11 bits
       and a tree of the upper bits, so that no adder in either is wider
       than 19 bits. The latency and every result are unchanged.
   * - ``mkb_monitor_accum``
     - The adders of the error sum tree, up to 32 bits wide, were built as
       ripple-carry chains, and its third level missed the clock by 18 ps at
       the large build.
     - As in ``mkb_ted``, the two 13 × 13 bit squares of a lane and their sum
       form one stage. The stage this frees holds the add that joins a tree
       of the low 12 bits of the error powers and a tree of the upper 13
       bits, and no adder in either tree is wider than 20 bits. The latency
       and every result are unchanged.
   * - ``mkb_cpr_tentative``
     - The joint combination formed S_Y·ê⁴ as a complex multiply with its
       sum in one stage, and the next stage added the rounding constant and
       S_X in two carry chains.
     - The four products are registered. The next stage adds S_X shifted
       left by 10 to the products and the rounding constant in one sum and
       shifts the result, which equals the former value exactly.
   * - ``mkb_cpr_recursion``
     - The weight α\ :sup:`j` of each joined lane was selected from the
       table bank in the same stage as its 24 × 17 bit multiply.
     - The weight is selected and registered one stage earlier.
   * - ``mkb_cpr_phasor``
     - The relative phasor ê was read from its table into one register that
       fed the 24 × 12 bit products of the joint sum in all lanes. The path
       from it missed the clock by 124 ps at the large build.
     - The table is read one clock earlier, and its output is registered
       again in one copy per four lanes, so that a bit drives eight
       multipliers. The second reading of ê, for Y in joint lanes, is copied
       in the same way. The path now meets the clock by 16 ps.
   * - ``mkb_cpr_tentative``
     - The last register of the ê⁴ delay fed the joint products of every
       sub-block and missed the clock by 17 ps at the large build.
     - The delay is one register shorter, and its last stage is one copy per
       four sub-blocks. The path now meets the clock by 22 ps.
   * - ``mkb_cpr``
     - Each bit of the input symbol register fed the symbol delay line and
       the three 12 × 12 bit multipliers of the fourth power in its lane, and
       the whole unit missed the clock by 44 ps at the small build on the
       cross product.
     - The fourth powers read two copies of the input register, one for the
       squares and one for the cross product, and the register itself feeds
       only the delay line.
   * - ``mkb_cpr_terms``
     - With the change above, the small build missed by 75 ps from the beat
       control to the products of the leaving term. The bank of each lane
       was selected in the same stage as its 17 × 16 bit multiplies.
     - The two weights of a lane are selected and registered one stage
       earlier, into registers that each polarization keeps for itself.
   * - ``mkb_cpr``, ``mkb_cpr_scan``
     - The two polarizations hold equal control values, and synthesis merged
       their registers, so that one register drove the table selects or the
       segment muxes of both. The latest paths of the small build moved
       between these after the change above (−36 ps to −98 ps).
     - The last stage of the join control is one copy per polarization, and
       the right-node flag of each scan node is kept in each polarization.
       The small build now meets the clock by 5 ps, and its latest path runs
       from a selected weight of the terms to its product.
   * - ``mkb_eq_adapt_update``
     - One step-size register fed all 16·NTAPS multipliers of the update
       (240 at 15 taps) through a shared Booth recoding. The layout estimate
       missed the clock by 25 ps at the large build and by 180 ps in the
       whole block at the test build. Plain copies of the register were
       joined back into one by synthesis. Once this path was mended, the
       leak shift, which drives the shifters of all 8·NTAPS accumulators,
       missed by 48 ps in the whole block.
     - Every tap of every filter registers its own copies of the step size,
       the leak shift and its nonzero flag, marked with the ``keep``
       attribute so that synthesis leaves the copies apart. Each copy is
       loaded in the same clock as the single register was.
   * - ``mkb_eq_adapt``
     - Each bit of the error register fed 4·NTAPS multipliers of the
       gradient, and in the whole block at the test build the path to the
       products missed by 74 ps.
     - The error is registered in one copy per input polarization and group
       of four taps, each marked ``keep``, so that a bit feeds at most eight
       multipliers. The error power reads the first copy.
   * - ``mkb_regs``
     - The read value of a request was formed by a chain of selects, one for
       each setting and counter, behind the case of the fixed addresses. The
       path from ``paddr_i`` to the read data register missed the clock by
       51 ps in the whole block at the test build.
     - The address selects are one-hot, so the fixed registers, the settings
       and the counters are each selected by an AND-OR of their words, and
       the three words are ORed. The legality check of a write is ORed in the
       same way. The APB timing is unchanged.
   * - ``mkb_cpr``
     - The last register of the flag delay held the valid flag that zeroes
       every output word of an invalid beat. The path from it through the
       gates to the products of ``mkb_monitor_angles`` missed the clock by
       12 ps in the whole block at the test build.
     - The gates of each lane read their own copy of the last stage of the
       flag, marked ``keep``, loaded in the same clock as the flag.
   * - ``mkb_monitor_moment``
     - The sum of squares added each square into its low 32 bits in one
       33-bit add, which missed the clock by 29 ps in the whole block at the
       test build.
     - The low 32 bits are kept in two parts of 16 bits. Each part takes the
       carry of the part below one cycle later, and the carries still in
       flight are added to the upper parts at the output, so the sums that
       are read are unchanged.
   * - ``mkb_cpr``, ``mkb_cpr_tentative``, ``mkb_cpr_phasor``
     - With its ports timed as in place, the tentative pass still missed by
       96 ps at the large build, from the read data of the RAM macros of the
       symbol delay, which leave 218 ps after the clock, to the products of
       the derotation. The final correction read its symbols from RAM macros
       in the same way.
     - Both symbol delays end one stage short, and each part registers the
       read data before its products. The latency is unchanged.
   * - ``mkb_cpr_phasor``
     - With its ports timed as in place, the part missed by 66 ps at the
       large build from a copy of ê to the products of the joint sum. Each
       bit of a copy fed eight multipliers of 24 × 12 bits.
     - The copies of ê for the joint sum are one per two lanes, so each bit
       feeds four. The copies for Y stay one per four lanes.
   * - ``mkb_cpr_scan``
     - In the unit at the small build the latest path (−58 ps) ran from a
       register of the beat control, which synthesis had merged with the
       equal registers of the other polarization and of the join control,
       through the table select of a combine to its 24 × 17 bit multiply.
     - Past the first level of the scan the weight of each combine is
       selected one stage ahead, into a register kept in each polarization.
       The first level still selects in the stage of its multiply.
   * - ``mkb_monitor_accum``
     - The error sum added each beat into its low 32 bits in one 33-bit add,
       15 ps late in the whole block at the small build.
     - Both window sums are kept in parts of 16, 16 and 8 bits in the same
       way as the sums of squares of ``mkb_monitor_moment``. The latency and
       the sums are unchanged.
   * - ``mkb_monitor_phase``
     - The products of ``mkb_monitor_angles`` read ``cpr_z_i``,
       ``cpr_phasor_i`` and the decisions straight from the ports, and
       ``modulation_i`` fanned out to every lane, 231 ps late at the large
       build with the port delay.
     - The phase units register their inputs and the symbol of the sample
       lane, and ``modulation_i`` passes one register in ``mkb_monitor``.
       The monitor chapter gives the latency.
   * - ``mkb_monitor_angles``
     - A CORDIC stage of the carrier phase (adders of 28 bits) and the
       general product that scales the radial error were up to 11 ps and
       13 ps late at the small build.
     - The residual CORDIC takes the 21 bits its products can reach, and the
       carrier CORDIC the products shifted right by two bits, 20 bits, as the
       monitor chapter states. The radial error is scaled by one of three
       constant products chosen by the point class.
   * - ``mkb_monitor_phase``
     - The serial multiplier added a 32-bit operand each clock, 11 ps late at
       the large build.
     - The squares of the means and the two scalings run on two multipliers
       whose wide operand is the one shifted through, so neither adds more
       than 18 bits a clock.
   * - ``mkb_eq_adapt_update``
     - The product of a step-size copy with the high part of the gradient,
       17 × 17 bits, was the latest path of the whole block at the test
       build, 40 ps late by the timing of the whole netlist. A copy of the
       step size for each part of a tap had left the figure unchanged.
     - The step size is split into its two bytes, so each part of a tap
       forms four products of at most 9 × 17 bits. Only the product of the
       low byte and the low 16 bits of g is truncated, because the other
       three are multiples of 256. The next stage adds the four products in a
       low half of 21 bits and a high half of 22 bits, and the saturation
       stage adds the carries of the low half into the high half first. The
       update delay and every result are unchanged.
   * - ``mkb_ingress_gain``
     - Each bit of a copy of the gains fed the products of eight samples,
       and the whole block at the small build missed by 42 ps from a copy of
       the quadrature gain to its products.
     - One copy of each coefficient is kept per four samples.
   * - ``mkb_nco``, ``mkb_derotate``
     - Each bit of the phasor register of an NCO lane fed the four products
       of both polarizations in the derotation, and ``mkb_foe`` missed the
       clock by 18 ps at the small build on that path.
     - The lane add of the NCO feeds the table read in the same clock, which
       had over 700 ps to spare, and the stage this frees registers the
       phasor again in one kept copy per polarization. The latency and every
       result are unchanged.
   * - ``mkb_regs``
     - The SRST bit of ``CTRL`` drove the synchronous reset of every unit,
       and the top with its largest units as black boxes missed by 47 ps at
       the large build, on the reset of the ``mkb_demap`` box.
     - The register file keeps one copy of the bit per unit (``srst_t``),
       each marked ``keep`` and loaded in the same clock as the bit, so every
       unit sees the reset in the same clock as before. The top meets the
       clock by 39 ps.
   * - ``mkb_cpr_tentative``
     - In the whole block at the small build synthesis built one of the
       eight instances of ``mkb_cordic`` flat, with ripple-carry adds of 28
       bits, and missed by 57 ps on three of its stages.
     - Each instance is kept as a module (``keep_hierarchy``). The logic and
       the latency are unchanged. The whole small build has not been run
       again (see `Failing paths`_).
   * - ``mkb_farrow``
     - One copy of the fraction and of m6 per eight samples fed both Horner
       products and the product by m6 of every sample in its group. The
       whole block missed by 26 ps at the test build, from a fraction copy
       to a product of t2, and by 25 ps at the small build, from a copy of
       m6 to its product.
     - Each of the three products keeps its own copies, one per two
       samples, marked ``keep``. They load in the same clock as the single
       copy did, so the latency and every result are unchanged.

The early selection of α\ :sup:`j` and of the weights of the terms is
safe because a table bank is never written while a beat that uses it is in
flight (the guard of ``TABLE_GUARD`` cycles). Synthesis merges registers
that hold equal values, so every copy above and every register kept per
polarization is declared with the ``keep`` attribute. An assertion checks
that the copies within a module hold equal values. The changes to the
detector and to the frequency-offset term were checked against the previous
RTL in simulation at 4 and 64 lanes. The detector matched on every cycle,
and the term matched one clock later on every input, saturated ones
included. The top-level monitor tests print the same figures before and
after the change to ``mkb_monitor_accum``, and its unit testbench checks
both window sums exactly over symbols drawn across their whole range, which
it also does for the split sums of the later change. The changes to
``mkb_regs`` and ``mkb_monitor_moment`` were checked
against the previous RTL in simulation, the first on random APB requests and
status inputs over 400,000 cycles, the second on random samples and windows
over 4 million cycles. No output differed on any cycle. After the change to
``mkb_farrow``, the top-level QPSK and 16-QAM tests at the test build
(``make test-top-qpsk test-top-qam16``, seed 1) compared 19,252 and 20,292
beats of the ingress with the model, and none differed.

The copies of the reset bit were checked by ``make test-regs``, which reads
every copy after each write of SRST, by the shadow proof at all three sizes
(``make formal-shadow``) and the capture proof (``make formal-capture``), and
by an assertion that every copy equals the bit on every clock. That
assertion held in ``make test-top-qpsk`` and ``make test-top-sw-reset``
(seed 1), where every tap but that of the frequency-offset unit matched the
model on every beat and the QPSK bit error rate was 4.88e-4, as before. The
tap of the frequency-offset unit differs from the model in both runs,
because the model does not restart the offset average on entry to the
FOE state of acquisition, which the RTL does, so both tests fail.

Storage
-------

Arrays above 4,096 bits use RAM macros behind the wrappers in
``rtl/common``, with two stated exceptions that are flops in every build:

- the skid buffer and the gearbox's packing register (see the gearbox
  chapter), about 31 Kbit at 64 lanes,
- the pass-through delay of the frame unit (see the frame chapter), about
  35 Kbit at 64 lanes. It is 8 to 23 beats deep, so a 64-word macro would
  stay mostly empty, and at 64 lanes the 56 macros it would need take more
  area than its flops.

Without the macros, the 1R1W wrapper holds a register array of its own depth,
which is 21 to 60 words in some instances. A read address past the last word
reads word 0, so the read is defined at every depth, and assertions check
that no read or write address passes the depth.

Failing paths
-------------

The paths below still miss the clock by the layout estimate. The worst
slack by ideal clocks is negative in most units, from nets of high fan-out
before buffering, and is not listed.

Whole block at the test build.
   The whole block meets the clock by 16 ps (``make synth SYNTH_BUILD=test``,
   on the current RTL with the CORDIC instances of ``mkb_cpr_tentative`` kept
   as modules, see the small build below). The four latest paths lie in the
   adder trees of ``mkb_eq_adapt_grad`` that sum a gradient term over the
   lanes of a beat, each from the first level of a tree to the second, with
   16 to 28 ps to spare. Each is a ripple-carry chain of full adders about
   1.6 ns long. In this run no module is built apart, so there are no module
   estimates, and the netlist holds the top and the two kept CORDIC
   instances as modules of their own. The run took 6 minutes with a peak of
   5.6 GB.

   The run before, on the RTL before the guard bound and the longer FOE
   state of the acquisition, the shadowed settings of the register file, the
   acquisition step of the ingress loops and the result sequence of the
   monitor phase in a module of its own, met the clock by 23 ps. Its latest path ran from a copy of the
   error register of ``mkb_eq_adapt`` to a gradient product, and the next
   from the first stage of the estimator's CORDIC in ``mkb_foe`` (+26 ps).
   The RTL of the gradient is the same in both runs.

   A run before that met the clock by 6 ps, with its latest path from the
   restart flag of ``mkb_cpr_tentative`` to its fourth-power sums, and the
   module estimate of ``mkb_cpr_fourth``, which synthesis then built once for
   all lanes, showed one path 1.6 ps late, from the difference of the squares
   to the product that forms the real part of the fourth power. Alone at the
   test build (the synthesis of ``make pnr-mkb_cpr_fourth``) the part meets
   the clock with 0 ps to spare by the layout estimate, and its layout meets
   setup at WC by 71.6 ps, so the RTL of that path is unchanged. Earlier runs
   missed by 26 ps, from a fraction copy of ``mkb_farrow`` to a product of
   t2, and by 40 ps, from a copy of the step size to its high product with
   the gradient, and the changes in the table above removed both paths. In
   the form now used the update alone meets the clock by 3 ps (``make
   synth-part-mkb_eq_adapt_update SYNTH_BUILD=test``), on a path from its
   gradient input port that in place starts at a register.

Whole block at the small build.
   The whole block misses by 57 ps (``make synth SYNTH_BUILD=small``). By
   the timing of the whole, the latest paths are three CORDIC stages of one
   sub-block of ``mkb_cpr_tentative`` (polarization Y, sub-block 1), late by
   57, 33 and 13 ps. Synthesis built that one instance of
   ``mkb_cordic`` flat in the top and formed each 28-bit add of y as a
   ripple-carry chain of full adders, about 1.5 ns long. The other instances
   are built once as a module whose latest stage has 3.5 ps to spare. No
   other path of the top is late. Every module estimate meets the clock, the
   closest by 2.4 ps (``mkb_cpr_normalize``, from the rounded square to the
   Newton product of the reciprocal square root) and 4.0 ps
   (``mkb_monitor_phase``, from its registered input to a product of the
   carrier angle).

   The instances are alike in the RTL: the same parameters, inputs from
   registers of the part, and the same readers of their outputs. The part
   alone at the small build (``make synth-part-mkb_cpr_tentative
   SYNTH_BUILD=small``) is built flat, with every instance alike (1,057
   registers each) and its latest path on a CORDIC stage of X, sub-block 1,
   with 7 ps to spare. Why the whole block built one instance apart from the
   others could not be found without its run, which needs more memory than
   the shared machine leaves. Each instance is now kept as a module
   (``keep_hierarchy``), so that synthesis builds all eight alike. Alone at
   the small build the part then meets the clock by 28 ps, on a joint
   product, and no CORDIC stage is among its latest paths. The whole small
   build has not been run again with this change, because its last run
   peaked at 10.2 GB and an earlier one was ended by the system out of
   memory. Note that the kept instances changed how the whole test build is
   built (see above), and the same change at the small build can cost more
   time and memory than before.

   On the RTL before the change to ``mkb_farrow`` the whole block missed by
   25 ps, from a copy of m6 in ``mkb_farrow`` to its product, with the same
   module estimates, and no CORDIC stage of the top was late. Each stage of
   the CORDIC forms y ± x·2⁻ⁱ and needs the sign of that result in the next
   clock, so the add cannot be split over two stages without a clock more
   per iteration, which would change the latency of the tentative pass and
   of the carrier recovery. This has not been done.

Carrier recovery at the small build.
   The unit misses by 20 ps (``make synth SYNTH_BUILD=small
   SYNTH_TOP=mkb_cpr``), from a copy of ê to a product of the joint sum of
   ``mkb_cpr_phasor``, after two changes. The CORDIC stage that the whole
   block showed 8 ps late meets the clock in the unit, and ``mkb_cordic``,
   which other units share, was not changed.

Carrier recovery parts at the large build.
   ``mkb_cpr_tentative`` misses by 95 ps (``make
   synth-part-mkb_cpr_tentative SYNTH_BUILD=large``) after two changes, from
   its port ``sym_cross_i`` to the cross product of the fourth power. Its
   module estimate meets the clock. Moving the two copies of the input
   symbol register from ``mkb_cpr`` into the part would make the path start
   at a register of the part without a change of latency, and has not been
   done. ``mkb_cpr_phasor`` misses by 23 ps (``make
   synth-part-mkb_cpr_phasor SYNTH_BUILD=large``) after two changes, from a
   copy of ê to a product of the joint sum, and its module estimate meets
   the clock.

Copies of the sign of y in ``mkb_cordic``, marked ``keep``, were tried for
the CORDIC stages of ``mkb_monitor_angles``. With them synthesis built the
whole test build flat, in place of building its repeated modules once, and
the integrator of ``mkb_ted_loop`` then missed by 246 ps. The CORDIC is
therefore unchanged. In the whole block at the test build the CORDIC
stages of ``mkb_monitor_angles`` meet the clock by 5 ps.

Layout
------

``make pnr`` lays out the design unit by unit at the test build. Each unit
is synthesized alone, placed and routed by the router under the stock
OpenROAD flow scripts from the synthesized netlist, and its routed netlist
is then checked for equivalence with its RTL. The units run one at a time,
all with the configuration ``syn/config.mk`` and the constraints
``syn/mkb.sdc``. ``make pnr-UNIT`` runs one unit, and ``PNR_UNITS`` and
``PNR_PARTS`` set the lists. The tools and their options are given in
``tools/README.rst``.

Setup
~~~~~

The layout is timed at two corners, WC (slow cells, 0.63 V, 100 °C) and BC
(fast cells, 0.77 V, 25 °C), with regular threshold cells at 575 MHz. The
core is sized for 40 % utilization of the synthesized cells and placed at a
density of 0.60. The RAM macros are read in every run and are placed with a
halo of 2 µm. At the test build ``mkb_capture`` and the adaptation's
delay line hold macros.

Every port but the clock has a maximum delay of 30 % and a minimum delay of
5 % of the period. At the top, ``rst_ni`` reaches only the reset
synchronizer and is a false path. In a unit it is the synchronized reset,
so the layout of a unit times it against the recovery and removal checks of
the registers (``TIME_UNIT_RESET`` in the configuration). Synthesis still
leaves it untimed, because before the layout buffers the net its fan-out
would set the slack of the whole unit.

A unit passes when all of the following hold:

- the flow ends without error,
- the router's wiring check finds no open or dangling wire,
- the detailed router reports no DRC violation,
- the worst setup and hold slack at both corners, timed on the extracted
  wires of the routed design, is zero or more,
- the equivalence check proves the routed netlist equal to the RTL.

A figure that is missing from the reports fails the unit. Where the
reference of the RTL holds an unknown value, the equivalence check lets the
netlist take any value there. In ``mkb_skid`` these come from reads of its
nine entries by 4-bit pointers, which never pass 8. In ``mkb_regs``,
``mkb_capture`` and ``mkb_cpr_alpha_table`` they are selects with no arm
active, which the logic around them never passes on, and these three were
also proved with unknown values held as in the reference.

Results
~~~~~~~

Every unit and part below passes, as does the glue of each split unit.
Cells are the instances of the routed netlist, macros included and tap and
fill cells left out. Area is their area in µm², and utilization is that
area over the core. Slack is the worst
of all paths in ps, from ports and the reset included. DRC counts the
violations left by the detailed router. Time is the wall time of the layout
and of the equivalence check, on 4 cores of a machine shared with other
jobs. Synthesis took under 10 seconds for each. The rows of ``mkb_acq``,
``mkb_regs``, ``mkb_ingress_loops``, ``mkb_monitor_accum``,
``mkb_monitor_phase`` and the glue of ``mkb_monitor`` come from runs on the
current RTL with two cores (``make pnr-UNIT PNR_CORES=2``), the others from
runs on RTL that these units' changes did not touch.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Utilization
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Equivalence
     - Time, s
   * - ``mkb_acq``
     - 1,035
     - 130
     - 50.7 %
     - +232.2
     - +49.4
     - +551.7
     - +41.6
     - 0
     - pass
     - 161, 4
   * - ``mkb_slip``
     - 4,459
     - 626
     - 47.5 %
     - +484.6
     - +21.0
     - +875.8
     - +23.1
     - 0
     - pass
     - 87, 6
   * - ``mkb_gearbox``
     - 3,358
     - 492
     - 46.5 %
     - +385.7
     - +24.9
     - +548.7
     - +32.8
     - 0
     - pass
     - 96, 6
   * - ``mkb_regs``
     - 8,486
     - 1,195
     - 46.7 %
     - +344.7
     - +44.1
     - +538.9
     - +32.3
     - 0
     - pass
     - 87, 5
   * - ``mkb_capture``
     - 2,757
     - 5,984
     - 41.4 %
     - +348.4
     - +33.6
     - +752.4
     - +22.2
     - 0
     - pass
     - 114, 4
   * - ``mkb_skid``
     - 8,329
     - 1,181
     - 43.8 %
     - +649.8
     - +16.6
     - +927.5
     - +34.6
     - 0
     - pass
     - 103, 13
   * - ``mkb_ted``
     - 15,049
     - 2,125
     - 42.7 %
     - +107.4
     - +32.5
     - +842.7
     - +20.5
     - 0
     - pass
     - 155, 56
   * - ``mkb_demap``
     - 20,918
     - 3,002
     - 43.6 %
     - +93.9
     - +42.5
     - +698.7
     - +25.4
     - 0
     - pass
     - 193, 50
   * - ``mkb_frame``
     - 29,929
     - 4,791
     - 43.2 %
     - +213.3
     - +41.7
     - +639.3
     - +15.3
     - 0
     - pass
     - 122, 19

.. list-table::
   :header-rows: 1

   * - Unit
     - Part
     - Cells
     - Area
     - Utilization
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Equivalence
     - Time, s
   * - ``mkb_monitor``
     - ``mkb_monitor_accum``
     - 3,111
     - 452
     - 43.7 %
     - +204.4
     - +39.4
     - +731.1
     - +25.1
     - 0
     - pass
     - 60, 4
   * -
     - ``mkb_monitor_phase``
     - 36,245
     - 5,584
     - 42.0 %
     - +157.4
     - +41.7
     - +903.4
     - +15.6
     - 0
     - pass
     - 233, 76
   * -
     - ``mkb_serial_divide``
     - 1,058
     - 145
     - 46.5 %
     - +313.0
     - +38.9
     - +1014.8
     - +42.2
     - 0
     - pass
     - 69, 4
   * - ``mkb_foe``
     - ``mkb_foe_estimator``
     - 41,069
     - 5,777
     - 43.0 %
     - +47.9
     - +48.1
     - +666.4
     - +18.7
     - 0
     - pass
     - 234, 55
   * -
     - ``mkb_nco``
     - 2,876
     - 360
     - 44.6 %
     - +276.3
     - +28.0
     - +759.2
     - +26.5
     - 0
     - pass
     - 70, 5
   * -
     - ``mkb_derotate``
     - 12,270
     - 1,626
     - 43.9 %
     - +93.0
     - +62.6
     - +681.7
     - +38.5
     - 0
     - pass
     - 110, 12
   * - ``mkb_ingress``
     - ``mkb_ingress_deskew``
     - 1,565
     - 205
     - 45.6 %
     - +749.4
     - +45.2
     - +997.1
     - +43.6
     - 0
     - pass
     - 76, 2
   * -
     - ``mkb_farrow``
     - 11,924
     - 1,780
     - 42.3 %
     - +124.2
     - +49.2
     - +729.8
     - +20.0
     - 0
     - pass
     - 121, 26
   * -
     - ``mkb_ingress_dc``
     - 1,504
     - 209
     - 46.7 %
     - +159.8
     - +55.7
     - +710.7
     - +33.2
     - 0
     - pass
     - 78, 3
   * -
     - ``mkb_ingress_gain``
     - 13,405
     - 1,834
     - 43.9 %
     - +69.8
     - +36.3
     - +673.5
     - +23.5
     - 0
     - pass
     - 143, 30
   * -
     - ``mkb_ingress_loops``
     - 7,917
     - 1,185
     - 43.0 %
     - +143.4
     - +42.3
     - +721.4
     - +20.5
     - 0
     - pass
     - 71, 9
   * -
     - ``mkb_ingress_los``
     - 5,304
     - 796
     - 43.1 %
     - +438.4
     - +36.2
     - +930.4
     - +19.2
     - 0
     - pass
     - 77, 5
   * - ``mkb_mimo_eq``
     - ``mkb_eq_fir``
     - 37,770
     - 5,273
     - 43.6 %
     - +111.4
     - +50.5
     - +699.2
     - +28.9
     - 0
     - pass
     - 248, 58
   * - ``mkb_eq_adapt``
     - ``mkb_eq_adapt_error``
     - 15,167
     - 2,146
     - 44.1 %
     - +129.5
     - +42.6
     - +722.7
     - +20.1
     - 0
     - pass
     - 126, 24
   * -
     - ``mkb_eq_adapt_power``
     - 4,500
     - 653
     - 43.0 %
     - +89.8
     - +49.2
     - +689.1
     - +20.2
     - 0
     - pass
     - 94, 56
   * -
     - ``mkb_eq_adapt_dd``
     - 39,001
     - 5,364
     - 43.7 %
     - +123.4
     - +50.6
     - +949.1
     - +20.2
     - 0
     - pass
     - 352, 68
   * -
     - ``mkb_eq_guard``
     - 11,341
     - 1,684
     - 45.8 %
     - +139.6
     - +29.8
     - +959.2
     - +19.2
     - 0
     - pass
     - 252, 40
   * -
     - ``mkb_eq_delay_line``
     - 9,842
     - 3,436
     - 45.9 %
     - +733.6
     - +48.5
     - +981.7
     - +29.6
     - 0
     - pass
     - 146, 8
   * -
     - ``mkb_eq_adapt_grad``
     - 46,660
     - 6,576
     - 42.7 %
     - +63.0
     - +55.5
     - +671.9
     - +31.4
     - 0
     - pass
     - 631, 126
   * -
     - ``mkb_eq_adapt_update``
     - 46,381
     - 6,529
     - 42.4 %
     - +63.7
     - +49.7
     - +591.6
     - +18.5
     - 0
     - pass
     - 2848, 165
   * - ``mkb_cpr``
     - ``mkb_cpr_alpha_table``
     - 2,063
     - 296
     - 46.5 %
     - +177.7
     - +50.2
     - +442.7
     - +39.8
     - 0
     - pass
     - 183, 54
   * -
     - ``mkb_cpr_terms``
     - 18,339
     - 2,584
     - 42.9 %
     - +151.6
     - +43.3
     - +708.0
     - +28.1
     - 0
     - pass
     - 113, 21
   * -
     - ``mkb_cpr_scan``
     - 9,763
     - 1,387
     - 44.6 %
     - +87.8
     - +39.4
     - +681.4
     - +20.1
     - 0
     - pass
     - 100, 13
   * -
     - ``mkb_cpr_recursion``
     - 11,177
     - 1,553
     - 44.7 %
     - +92.3
     - +33.8
     - +685.1
     - +23.8
     - 0
     - pass
     - 113, 9
   * -
     - ``mkb_cpr_relative``
     - 17,322
     - 2,502
     - 42.5 %
     - +128.0
     - +47.6
     - +771.0
     - +21.1
     - 0
     - pass
     - 119, 23
   * -
     - ``mkb_cpr_normalize``
     - 5,616
     - 790
     - 42.6 %
     - +121.8
     - +49.2
     - +767.3
     - +21.3
     - 0
     - pass
     - 136, 18
   * -
     - ``mkb_cpr_hold``
     - 671
     - 85
     - 53.8 %
     - +984.6
     - +46.7
     - +1106.3
     - +44.0
     - 0
     - pass
     - 81, 3
   * -
     - ``mkb_cpr_unwrap``
     - 186
     - 29
     - 49.2 %
     - +347.6
     - +56.6
     - +806.6
     - +45.7
     - 0
     - pass
     - 72, 5
   * -
     - ``mkb_cpr_fourth``
     - 10,781
     - 1,399
     - 43.0 %
     - +71.6
     - +60.8
     - +667.6
     - +31.2
     - 0
     - pass
     - 259, 30
   * -
     - ``mkb_cpr_tentative``
     - 56,285
     - 7,986
     - 42.8 %
     - +85.5
     - +37.9
     - +871.5
     - +13.4
     - 0
     - pass
     - 180, 70
   * -
     - ``mkb_cpr_phasor``
     - 87,487
     - 11,976
     - 43.4 %
     - +60.0
     - +48.6
     - +676.2
     - +18.4
     - 0
     - pass
     - 911, 556

The units above 40,000 cells at the test build run by part. They are
``mkb_monitor`` (71,450 cells), ``mkb_foe`` (51,813) and ``mkb_ingress``
(93,957), and ``mkb_mimo_eq``, ``mkb_eq_adapt`` and ``mkb_cpr``, which
hold 43,871, 82,962 and 35,904 registers in the whole block. A part runs
alone, with its ports on the delays of the constraints, so a path from a
part's input is timed more strictly than in place. ``mkb_cpr_rotate``, which
has neither clock nor registers, and the delay lines of the carrier recovery
are laid out only in its glue.

Parts at another size
~~~~~~~~~~~~~~~~~~~~~

The delay line runs at the depth of 128 words that the adaptation gives it,
against its default of 64, so it holds two banks of five
``fakeregfile_64x64`` macros. The flow's macro placer places them with the
halo of the configuration.

The gradient and the update have no build small enough for one layout, so
each runs at a reduced size, set by defines for its layout alone
(``PNR_DEFINES_UNIT`` in the Makefile). The product is unchanged. Three taps
are the smallest odd filter with taps on both sides of the centre. The
update keeps four gradient lanes, so its gradient input keeps the width of
the test build (33 bits) and its step-size products keep theirs. The
gradient sums two lanes, through one level of its adder tree against two.
Lint of the whole block by Verilator reports nothing at either size. The
figures of the test build are given in parentheses below.

.. list-table::
   :header-rows: 1

   * - Part
     - Taps
     - Gradient lanes
     - Cells at the test build
     - Cells synthesized at the reduced size
   * - ``mkb_eq_adapt_grad``
     - 3 (15)
     - 2 (4)
     - 421,407
     - 42,418
   * - ``mkb_eq_adapt_update``
     - 3 (15)
     - 4 (4)
     - 220,123
     - 42,977

The tentative pass and the phasor of the carrier recovery run whole at the
test build, although they are above 40,000 cells. The carrier recovery has
no build below four lanes, because it works on sub-blocks of four lanes,
and most of their logic lies outside the parts that run alone.

Glue of the split units
~~~~~~~~~~~~~~~~~~~~~~~

The logic of each split unit around its parts runs as a layout of its own,
under the name of the unit. The unit is synthesized with its parts as black
boxes (``PNR_BOXES_UNIT`` in the Makefile), and ``syn/pnr_glue.py`` cuts the
boxes out of the netlist. Each bit that the glue drives into a part or reads
from a part becomes a port of the glue, so every register and gate of the
unit outside its parts is placed and routed. A bit that passes from one part
to another, from a part to an output of the unit or from an input of the
unit to a part touches no gate, and it is connected outside the layout. The
new ports take the delays of the constraints, as the ports of a part do.

For the equivalence check, a wrapper puts the boxes back around the routed
glue, and the boxes are compared at their pins. The check runs in two
steps. The netlist of synthesis, with the parts as black boxes, is proved
equal to the RTL of the unit with the same boxes, with the stages of
synthesis as hints. The routed glue in its wrapper is then proved equal to
that netlist. Each step shows that every power-up of its candidate acts as
one of its golden design, so the two together prove the routed glue
against the RTL. Before the layout, the check of the wrapped glue failed as
it should on a glue netlist of ``mkb_foe`` with one gate changed and on a
wrapper with two pins of a part swapped. The routed glue of ``mkb_cpr``
with one AND gate turned into an OR gate was found unequal to its
unrouted glue.

This form was chosen because it needs neither a timing model of each part
nor a smaller build. The carrier recovery has no smaller build, and the
adaptation at three taps and one gradient lane would still hold more than
100,000 cells by the sum of its parts.

.. list-table::
   :header-rows: 1

   * - Unit
     - Ports
     - Cells
     - Area
     - Utilization
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Equivalence
     - Time, s
   * - ``mkb_monitor``
     - 993
     - 8,626
     - 1,288
     - 46.8 %
     - +158.3
     - +34.3
     - +433.2
     - +17.1
     - 0
     - pass
     - 72, 11
   * - ``mkb_foe``
     - 1,168
     - 6,183
     - 947
     - 49.4 %
     - +653.4
     - +27.8
     - +675.2
     - +20.4
     - 0
     - pass
     - 62, 4
   * - ``mkb_ingress``
     - 847
     - 3,378
     - 518
     - 51.0 %
     - +237.0
     - +20.0
     - +656.9
     - +25.4
     - 0
     - pass
     - 71, 3
   * - ``mkb_mimo_eq``
     - 3,778
     - 19,853
     - 2,855
     - 53.6 %
     - +857.2
     - +36.5
     - +1042.0
     - +26.6
     - 0
     - pass
     - 89, 10
   * - ``mkb_eq_adapt``
     - 3,287
     - 11,520
     - 1,652
     - 52.2 %
     - +431.4
     - +12.9
     - +631.7
     - +23.4
     - 0
     - pass
     - 75, 10
   * - ``mkb_cpr``
     - 2,630
     - 20,122
     - 4,813
     - 45.6 %
     - +589.7
     - +34.2
     - +653.0
     - +11.5
     - 0
     - pass
     - 99, 31

Ports counts the bits of every port of the glue, those of the unit
included.

A single check of the wrapped glue against the RTL ended without an answer
for ``mkb_cpr`` (exit 2). Its registers lie one level down in the wrapper,
none of the 11,982 found a partner by name, and the check reported a
difference at an input of ``mkb_cpr_tentative`` under a guessed pairing.
With the check in two steps the glue of every split unit passes, and the
rows of the table come from these runs, each on the current RTL by ``make
pnr-UNIT``. The netlist of ``mkb_foe`` sets a parameter on one box, which
the check refuses, so the parameter is taken off that instance, as in the
reference and the wrapper. The glue of ``mkb_eq_adapt`` (3,287 ports) and
of ``mkb_mimo_eq`` (3,778 ports) stopped at pin placement
on every second track, and they are given every track
(``PLACE_PINS_ARGS`` in the configuration).

The whole ``make pnr`` took 31 to 34 minutes for the 35 units and parts
first laid out. The delay line, gradient, update, tentative pass, phasor and
glue were each run alone (``make pnr-UNIT``) on 3 cores of a machine shared
with other jobs at a load of about 30, and the whole ``make pnr`` has not
been run with them. Their times are in the tables above.

The nine units and 20 of the parts were laid out again on the current RTL,
each alone by ``make pnr-UNIT`` on 4 cores of the shared machine, and every
one of them passes. Their rows and times come from these runs, which took
about twice as long as the first ones. ``mkb_eq_guard``,
``mkb_cpr_alpha_table``, ``mkb_cpr_normalize``, ``mkb_cpr_hold``,
``mkb_cpr_unwrap`` and ``mkb_cpr_fourth`` were laid out again later in the
same way, and the layout check (``tools/pnr_check.py`` over their six
folders) passes all six. Their rows come from these runs. Against the first
runs, ``mkb_cpr_normalize`` has 5,616 cells in place of 5,855 and 18 ps less
setup slack at WC, and ``mkb_cpr_fourth`` 10,781 cells in place of 9,464
and 14 ps more. The other four have the figures of their first runs.
``mkb_cpr_tentative`` was laid out again with its CORDIC instances kept as
modules, and its row comes from that run.

Gate-level simulation
---------------------

The netlist of the whole block at the test build (``make synth
SYNTH_BUILD=test``) is simulated with the cell models of the ASAP7 platform
and the behavioural models of the RAM macros, without delays. Both runs are
outside CI, and each fails when the netlist is missing or its check cannot
run. The simulators for each run are given in ``tools/README.rst``.

``make gate-top-qpsk`` runs the top-level QPSK test on the netlist. The
netlist keeps only the ports of the block, so the taps inside the units are
gone and only the tap of the stream port remains. The model's stream is
therefore recorded first, in a run of the same test and seed on the RTL: there
the gearbox model runs on the tapped output of the demapper, every other tap
compares its unit with its model, and the record is kept only if the run
ends without an error. The run on the netlist compares its stream port with
the record on every clock, tvalid and, on each beat, tlast, tuser and every
LLR, and fails if it ends on another clock than the record. The test's own
checks, the bit error rate over the payload, the superframe structure and
the monitor read, run as they do on the RTL.

``make gate-reset-x`` starts the netlist with every net unknown, in four
states, and holds reset for 16 clocks with every input idle and tready high.
The testbench ``dv/gate/tb_gate_reset.sv`` checks that tvalid, tlast,
pready, pslverr, irq_o and the PLL word are known in the last clock of reset
and in each of the 200 clocks after it. It then reads the ``ID`` register,
which must complete within 32 clocks with the word of the register map and
no error.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Result
   * - ``make gate-reset-x``
     - test build, current RTL
     - Passes on the netlist of the current RTL. tvalid, tlast, pready, pslverr, irq_o and the PLL word are
       known in the last clock of reset and in the 218 clocks after it, and
       the ``ID`` register reads as in the register map. An earlier netlist
       failed, because tlast was read from an entry of the skid buffer that
       no reset clears. The tlast flags of the entries are now reset
       registers. The run took 17 s.
   * - ``make gate-top-qpsk``
     - test build, RTL of an earlier release cycle
     - Passed on seed 1. The stream port equalled the record on all 18,752
       clocks and 3,968 beats, and the bit error rate was 4.88e-4 over
       126,976 bits, as on the RTL. Built by the simulator's verilate mode,
       which took about 7 minutes and over 11.5 GB. A build by Verilator was
       not tried, for lack of memory on the shared machine.
   * - ``make gate-top-qpsk-cross``
     - test build, current RTL
     - Passes on seed 1. The stream port equals the record on all 23,668
       clocks and 4,825 beats, and the bit error rate is 4.73e-4 over
       154,400 bits, as on the RTL. The build took about 3 minutes with two
       jobs, and at most 15 GB of the machine was in use by all its jobs
       together. The run took 169 s. Two earlier builds on a busier machine
       were stopped at 8 GB before the netlist model was compiled.
