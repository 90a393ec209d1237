Architecture
============

Laomedeia-PMC is one synchronous block on a single 533 MHz clock with one
active-low asynchronous reset. The fast path turns droop-sensor codes into
clock-stretch and throttle outputs every cycle. Everything else runs once per
control interval of ``INTERVAL_CYCLES`` cycles (533 by default, 1 us), works
for a few hundred cycles behind its own clock gate, and publishes its results
at the next interval boundary.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Rate
     - Job
   * - ``lm_regs``
     - cycle
     - APB4 slave, timebase and tick, shadow and active configuration,
       status, energy and residency counters, interrupts
   * - ``lm_snsif``
     - cycle
     - sensor input flops, baselines and thresholds, range and stuck checks,
       per-rail vote
   * - ``lm_droop``
     - cycle
     - per-core droop state, staged release ramp, event counters, output stage
   * - ``lm_therm``
     - interval
     - thermal filter, trip points, critical-temperature emergency
   * - ``lm_pmeter``
     - interval
     - activity MACs, V² scaling, leakage, gain correction, power per interval
   * - ``lm_limit``
     - interval
     - sustained, burst, current and thermal loops, min-select
   * - ``lm_alloc``
     - interval
     - water-filling of the package budget onto per-core targets
   * - ``lm_vfseq``
     - cycle
     - V-F tables, rail targets, ordering, regulator and clock handshakes,
       modelled voltage
   * - ``lm_agb``
     - interval
     - adaptive guardband offset per rail
   * - ``lm_didt``
     - cycle
     - wake token buckets
   * - ``lm_safe``
     - cycle
     - fault records, fail-safe forcing, fault log
   * - ``lm_valert``
     - cycle
     - regulator alert synchronizers and filters, trip, handoff, timers and
       the alert caps (Regulator alert)

Sizes and formats
-----------------

The size parameters live in ``lm_pkg`` and are set for a whole build by the
macros ``LM_NUM_CORES``, ``LM_NUM_RAILS``, ``LM_SENSOR_W``, ``LM_NUM_EVENTS``
and ``LM_ACT_W``. ``lm_top`` stops elaboration when a value is outside its
range or ``NUM_CORES`` is not a multiple of ``NUM_RAILS``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
   * - ``NUM_CORES``
     - 32
     - 4 to 64
   * - ``NUM_RAILS``
     - 4
     - 1 to 8
   * - ``SENSOR_W``
     - 8
     - 6 to 10
   * - ``NUM_EVENTS``
     - 16
     - 8 to 16
   * - ``ACT_W``
     - 16
     - 8 to 16

Core ``c`` sits on rail ``c / (NUM_CORES / NUM_RAILS)``.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Unit
   * - voltage code
     - 8
     - 5 mV
   * - modelled voltage (Vmodel, interval mean)
     - 12, u8.4
     - 5/16 mV
   * - frequency ratio
     - 8
     - 25 MHz
   * - thermal code
     - 10
     - 0.125 C
   * - filtered temperature
     - 14, u10.4
     - 0.125/16 C
   * - telemetry voltage
     - 16
     - 1/32 mV
   * - telemetry current
     - 16
     - 1/32 A (full scale 2,048 A)
   * - power and energy per interval
     - 24
     - 1 nJ per interval (1 mW at 1 us)
   * - budget
     - 16
     - sum of ratio codes
   * - throttle level
     - 3
     - 0 is unthrottled, 7 the deepest

Naming
------

Signals are named ``source_destination_meaning_stage``. The source and
destination are unit names without the prefix (``regs``, ``snsif``, ``droop``
and so on), ``units`` where a signal goes to several units, and ``lm`` for the
block seen from a port. The stage suffix is ``_sN`` on the fast path, where N
is the clock edge after the sensor input flop, ``_q`` for any other flop output
and ``_d`` for its next value. Every inter-unit signal is a flop output.

Fast path
---------

.. list-table::
   :header-rows: 1

   * - Edge
     - Unit
     - Registered
   * - 0
     - ``lm_snsif``
     - sensor code at the input flop
   * - 1
     - ``lm_snsif``
     - the set and hold flags per sensor and level, and the vote flags per
       rail and level
   * - 2
     - ``lm_droop``
     - per-core droop state and the stretch outputs, per-rail droop state
   * - 3
     - ``lm_droop``
     - throttle outputs, the largest of the droop, thermal emergency and
       fail-safe levels

A sensor's set flag for a level means that the sensor is healthy, warm, its
sample is in range and below the level's assert threshold. Its hold flag
means the same against the release threshold, so a sensor has released a
level when its hold flag is low. A rail's set flag means that at least
``VOTE`` sensors of the rail have their set flag, and its hold flag that at
least ``VOTE`` have their hold flag, where ``VOTE`` is clamped to the number of
healthy sensors on the rail.

A core's droop level is set by its own set flag or its rail's set flag and is
released only when its own hold flag and its rail's hold flag are both low.
The per-rail droop state follows the rail flags alone.

Interval pipeline
-----------------

``lm_regs`` raises ``regs_units_tick_q`` for one cycle, in the last cycle of
every interval. At that tick the committed configuration is applied (unless
a shadow write in the last eight cycles defers it to the next tick, as the
Interface document describes under Apply and COMMIT), the activity snapshot
strobe goes out, and every interval-rate unit loads its
published registers from the work it did during the interval that ends. Each
interval-rate unit starts in the cycle after the tick from values published at
that tick and nothing else, raises its busy flag until it is done, and sits
behind its own clock gate, open while it is busy and in the tick cycle. The
gate is also held open through reset and the first cycle after it by a flop
of the unit, so every term of the enable is a flop output and the reset never
reaches it. A unit still busy at a tick has overrun.

.. list-table::
   :header-rows: 1

   * - Activity of interval
     - Snapshot at tick
     - Metered by tick
     - Limited by tick
     - Allocated by tick
     - Taken by ``lm_vfseq`` at tick
   * - k-1
     - k
     - k+1
     - k+2
     - k+3
     - k+3

``lm_therm`` samples thermal codes at tick k and publishes filtered values at
tick k+1. ``lm_pmeter`` uses the interval-mean modelled voltage that
``lm_vfseq`` publishes at tick k (the mean over the interval that ends there)
for the activity snapshotted at tick k, and the temperature published at tick
k. ``lm_limit`` uses power, temperature and targets published at tick k.

Overrun
~~~~~~~

Every worst done cycle is below ``INTERVAL_CYCLES_MIN``, so a legal
configuration never overruns, and an overrun means that something has gone
wrong. It is seen as a tick in a cycle in which the unit's
``<unit>_regs_busy_q`` is high. ``lm_regs`` records it in ``OVERRUN``, and
``lm_safe`` puts the whole package in fail-safe (see Supervision). The units
themselves follow one rule at a tick that finds them busy:

- the pass in progress is dropped, and nothing from it is published at that
  tick, so the published record keeps its previous value as a whole;
- busy stays high in the tick cycle and through the new pass;
- a new pass starts in the cycle after the tick from the values published at
  that tick, as after any other tick, so no pass is carried across a tick.

We drop the pass rather than let it finish because the other units publish
new records at the same tick, and a pass that went on would mix the inputs
of two intervals.

A dropped pass may already have written state that it keeps from one pass to
the next. Each such write is made in one cycle for one element (a core's
filter and trip state, a loop's state with its previous measurement, an
EWMA, the trim), so no element is left half updated. Writes due up to and
including the tick cycle are made, and the elements the pass had not reached
keep their old state. Three units need more than that:

- ``lm_pmeter`` writes the calibration sums of the rails one by one and the
  shared window count last, so a dropped pass with calibration on taints every
  rail. The window in progress then ends without a gain step.
- ``lm_limit`` writes a loop's previous measurement together with its state
  at write-back, and drops the write-backs of the dropped pass that arrive
  after the tick. Otherwise the next proportional step would miss the change
  that the dropped update had already recorded.
- ``lm_agb`` decides within the tick cycle and has no pass to drop. A tick in
  its busy cycle, one cycle after the last tick, is not taken. Nothing is
  decided or published, busy is low in the next cycle, and the interval that
  the tick would have ended runs on to the next tick. Taking it would close a
  one-cycle interval with no time to count, which could step the offset down.

The unit documents give the exact outcome for each unit. This behaviour is
tested at unit level only, with early ticks (a tick while the unit is busy)
in every unit testbench, each followed by normal passes checked against the
testbench's own model.

Unit boundaries
---------------

Every signal in this table is registered in its source unit. Records are
the packed structs of ``lm_pkg``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``regs_units_tick_q``
     - 1
     - last cycle of the interval
   * - ``regs_units_applied_q``
     - 1
     - first cycle in which a newly applied configuration is active
   * - ``regs_units_stamp_q``
     - 32
     - interval count since reset
   * - ``regs_units_ctrl_q``
     - ``lm_ctrl_cfg_t``
     - active block and feature enables, interval length
   * - ``regs_<unit>_cfg_q``
     - ``lm_<unit>_cfg_t``
     - active configuration of one unit
   * - ``regs_vfseq_table_q``
     - ``lm_vfseq_table_t``
     - active and shadow V-F tables and the rails whose table is pending
   * - ``regs_units_safe_cfg_q``
     - ``lm_safe_cfg_t``
     - fail-safe ratio, code and throttle level
   * - ``regs_snsif_cmd_q``, ``regs_therm_cmd_q``, ``regs_safe_cmd_q``
     - command records
     - one-cycle clear pulses written by firmware
   * - ``snsif_droop_set_s1``, ``snsif_droop_hold_s1``
     - cores x levels
     - per-sensor set and hold flags
   * - ``snsif_droop_rail_set_s1``, ``snsif_droop_rail_hold_s1``
     - rails x levels
     - per-rail vote flags
   * - ``snsif_droop_ready_q``
     - 1
     - no enabled sensor is in warm-up
   * - ``snsif_vfseq_need_q``
     - rails x 8
     - the need code that every threshold of the rail has been refreshed with
   * - ``droop_units_rail_droop_q``
     - rails
     - rail droop state from the vote alone
   * - ``droop_agb_mitig_q``
     - rails
     - one-cycle pulse when any core of the rail starts a stretch
   * - ``droop_agb_stretch_q``
     - rails
     - any core of the rail is stretching
   * - ``therm_units_pub_q``
     - ``lm_therm_pub_t``
     - filtered temperatures and trip state
   * - ``therm_droop_level_q``
     - cores x 3
     - emergency throttle level, zero when not critical
   * - ``therm_vfseq_force_q``
     - cores
     - force the core no higher than the fail-safe ratio
   * - ``pmeter_units_pub_q``
     - ``lm_pmeter_pub_t``
     - power per core, rail and package, telemetry current, gains
   * - ``limit_units_pub_q``
     - ``lm_limit_pub_t``
     - package budget, per-core caps and loop states
   * - ``alloc_units_pub_q``
     - ``lm_alloc_pub_t``
     - per-core targets, level, sum, infeasible flag
   * - ``vfseq_regs_adopt_q``
     - rails
     - the rail adopted its pending table in the cycle before, one cycle
   * - ``vfseq_snsif_vmodel_q``
     - rails x 12
     - modelled voltage, every cycle
   * - ``vfseq_snsif_valid_q``
     - rails
     - the rail's modelled voltage is known, set by the acknowledge of the
       boot code in reset bring-up and low from reset until then
   * - ``vfseq_snsif_need_q``
     - rails x 8
     - need of the highest ratio the rail may run or is about to request
   * - ``vfseq_pmeter_vmean_q``
     - rails x 12
     - interval-mean modelled voltage, published at the tick
   * - ``vfseq_droop_ready_q``
     - 1
     - reset bring-up finished, every core acknowledged at the lowest ratio
   * - ``agb_vfseq_offset_q``
     - rails x 8, signed
     - adaptive guardband offset
   * - ``safe_droop_level_q``, ``safe_vfseq_force_q``
     - cores
     - fail-safe throttle and ratio force
   * - ``safe_vfseq_rail_q``
     - rails
     - rail in fail-safe, requests at least the fail-safe code
   * - ``safe_agb_hold_q``
     - rails
     - rail in fail-safe, holds the guardband offset
   * - ``safe_regs_stat_q``
     - ``lm_safe_stat_t``
     - fault records, fail-safe flags, raise and drop pulses, log head, count
       and overflow
   * - ``didt_regs_stat_q``, ``agb_regs_stat_q``
     - ``lm_didt_stat_t``, ``lm_agb_stat_t``
     - bucket, wait and grant status per rail, and offset, window count and
       steps per rail
   * - ``didt_safe_violation_q``
     - rails
     - one-cycle pulse when a rail's wait-bound violation flag sets
   * - ``valert_droop_level_q``
     - rails x 3
     - alert throttle level of a tripped rail, 0 otherwise
   * - ``valert_vfseq_hold_q``
     - rails
     - no frequency increase while tripped or in the hold
   * - ``valert_units_pub_q``
     - ``lm_valert_pub_t``
     - reload, freeze, reloaded ceiling and per-core alert caps, loaded at
       the tick
   * - ``valert_safe_stuck_q``, ``valert_safe_handoff_q``
     - rails
     - stuck-alert and handoff-timeout fault causes
   * - ``valert_regs_stat_q``
     - ``lm_valert_stat_t``
     - synchronized and filtered alert, trip, hold and trip pulse per rail
   * - ``<unit>_regs_busy_q``, ``<unit>_safe_busy_q``
     - 1
     - interval-rate unit is working

Register file clocking
----------------------

Most of ``lm_regs`` is storage that changes rarely, and the ASAP7 library has
no flop with an enable, so an enabled flop costs a multiplexer and an
inverter on top of the flop. The wide registers of ``lm_regs`` therefore sit
behind clock gates of their own and take their data without a multiplexer.

- Each shadow register word has its own ``lm_clk_gate``, open in the cycle in
  which a write to that word completes. A register array has one gate for the
  array and, below it, one gate per element.
- The active set has one gate, open in the tick cycle of an apply that passes
  the check.
- Each residency counter has a gate, open in a cycle in which its core is
  throttled and for a clear. Each adder stage of the energy accumulators and
  each energy snapshot has a gate of its own.
- The three wide stages of the apply check are clocked only while a shadow
  write passes them. The shadow set does not change while the check runs to
  an apply, so the later stages read shadow fields directly.

As in the interval-rate units, every gate of ``lm_regs`` is also open through
reset and the first cycle after it, held by a flop of ``lm_regs``. The gated
flops therefore see the reset on a clock edge, and in that first cycle each
shadow word and the active set load their reset values again. Narrow
registers that change often (the APB slave, the timebase, interrupts and
commands) keep ordinary enables. With ``test_mode`` high every gate is open,
and the shadow words then load the APB write data in every cycle.

The configuration read forms the word of the shadow copy and of the active
copy side by side, each with one-hot word selects into an OR, and chooses the
copy on the 32-bit result. The status read is built in the same way.

Protection across a reset
-------------------------

A block reset leaves the regulators and clock generators where they were, so
the cores can be running close to their need with nothing watching the
sensors. The stretch outputs therefore reset to asserted and the throttle
outputs to the deepest level. ``lm_droop`` holds both until
``vfseq_droop_ready_q`` and ``snsif_droop_ready_q`` are high, that is until
every core has acknowledged the lowest table ratio and no sensor is in
warm-up.

The modelled voltage means nothing until the regulator has acknowledged a
code after reset, so ``lm_snsif`` admits a sensor only while
``vfseq_snsif_valid_q`` is high for its rail. Baselines are therefore taken
against a known voltage. The ports still accept no transfer while the block is in reset.

Frequency increases and thresholds
----------------------------------

The shared threshold datapath of ``lm_snsif`` refreshes one sensor at a time,
so a rail's thresholds lag a change of its need. ``lm_vfseq`` raises
``vfseq_snsif_need_q`` to the need of the ratio it is about to request and
issues a frequency increase only once ``snsif_vfseq_need_q`` for the rail has
reached that need. A decrease of the need takes effect in the thresholds
whenever the datapath gets to it, which is safe because the old thresholds
are higher.

Adaptive guardband
------------------

``lm_agb`` counts a mitigation whenever any core of the rail starts a stretch
(``droop_agb_mitig_q``), not only rail-vote events, so a droop seen by one
core counts. A rail whose ``droop_agb_stretch_q`` stays high for a whole
window is treated as over the high target, since it has no rising edge to
count. The unit counts on the ungated clock and has no pass of its own. It
decides in the tick cycle behind a gate open only then, publishes in the
cycle after, and is busy for that one cycle. The Adaptive guardband document
gives the exact rules.

Supervision
-----------

``lm_safe`` keeps a sticky record of every fault it sees, forces the cores
and rails that a fault endangers into fail-safe, and logs each raised fault
with the interval stamp in a 16-entry FIFO that firmware pops. Detection runs
only while ``en_block`` and ``en_safe`` are set, and nothing is forced while
either is low. A fail-safe lasts until firmware clears the fault record.

.. list-table::
   :header-rows: 1

   * - Scope
     - Faults that force
     - Faults only recorded
     - Forced
   * - package
     - ``OVERRUN`` of therm, pmeter, limit, alloc or agb
     -
     - every rail and core
   * - rail
     - ``VR_TIMEOUT``, ``WAKE_BOUND``
     - ``TEL_STALE``, ``BLIND``, ``VR_ACK``
     - the rail and its cores
   * - core
     - ``CLK_TIMEOUT``, ``THERM``
     - ``CRIT``, ``CLK_ACK``
     - the core

A core in fail-safe runs no higher than the fail-safe ratio and is throttled
at least at ``failsafe_throttle``. A rail in fail-safe requests at least the
fail-safe code and holds its guardband offset. The faults that are only
recorded already have a response in the unit that reports them. The
Supervision document gives the codes, the cycle-exact rules and the log.

Area accounting
---------------

The table gives each unit's cells, flops and area in ``make synth`` at the
default size (ASAP7, slow corner, before placement), with the budget where
one is set. It is refreshed from ``make synth`` whenever a change moves a
unit's size by more than 5%. ASAP7 has no flop with an enable, so every
enabled flop carries a multiplexer and an inverter. We count those as a
fixed cost of the flops, and the large stores of ``lm_regs`` and
``lm_snsif`` sit behind clock gates instead. In ``lm_therm``, ``lm_pmeter``
and ``lm_alloc`` the pipeline stages, the per-core state, the per-rail sums
and the published records are also gated by the group of flops written
together. A set of such gates on one clock, each with its own enable and all
held open by the unit's gate reset, is one ``lm_clk_gate_bank``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Budget (cells)
   * - ``lm_regs``
     - 56,424
     - 14,843
     - 9,470
     - 60,000
   * - ``lm_vfseq``
     - 59,454
     - 4,522
     - 7,135
     - 30,000
   * - ``lm_limit``
     - 29,861
     - 3,800
     - 3,985
     -
   * - ``lm_pmeter``
     - 28,170
     - 4,099
     - 3,931
     -
   * - ``lm_snsif``
     - 30,279
     - 5,478
     - 4,494
     -
   * - ``lm_therm``
     - 10,538
     - 2,972
     - 1,797
     -
   * - ``lm_didt``
     - 10,840
     - 1,520
     - 1,514
     -
   * - ``lm_alloc``
     - 10,886
     - 1,186
     - 1,439
     -
   * - ``lm_droop``
     - 12,391
     - 1,510
     - 1,629
     -
   * - ``lm_valert``
     - 6,666
     - 892
     - 909
     -
   * - ``lm_safe``
     - 5,797
     - 1,161
     - 894
     -
   * - ``lm_agb``
     - 6,353
     - 578
     - 797
     -
   * - total
     - 267,665
     - 42,563
     - 37,995
     - 200,000

Every row comes from one ``make synth`` run of the shipped RTL, with a
slow-corner WNS of +227.0 ps, hold before clock-tree synthesis +0.3 ps and
no failing endpoint. The shift that each sensor's warm-up count was set
for added 701 cells and 154 flops to ``lm_snsif``. The found flags of the
sequencer's lookups and the register stage of its adoption strobe added 687 cells and 8 flops to
``lm_vfseq``, the 18-bit warm-up counts 179 cells and 70 flops to
``lm_snsif``, and the wider filter step 184 cells and one flop to
``lm_therm``. The regulator
alert added ``lm_valert`` (6,666 cells, 892 flops, most of them the captured
ratios and the timers), 1,019 cells to ``lm_droop`` for the alert level in
every core's output maximum and ramp, 930 to ``lm_alloc`` for the second cap
compare of each lane, 638 to ``lm_limit`` for the reload and freeze at the
write-back, and 2,608 to ``lm_regs`` for the registers, counters and the
check of the handoff timeout. ``lm_vfseq``
gained 589 flops with the register stage of its published status, and
``lm_snsif`` 288 with that of its warm flags and own drop. The own drop
(its per-core estimates and the two products of its pass) added 7,112
cells and 447 flops to ``lm_snsif`` before that. The six cells and two
flops of the reset synchronizer in ``lm_top`` are in the total only. With the alert
the block has 404 more flops than before the guardband, meter and area
changes, which had taken 782 off. ``lm_snsif`` gained 312 flops with the level-1 window, and
``lm_limit`` still carries the third telemetry sample and the chase and
approach flags of the current loop.

The largest blocks of logic in each unit, with what they do and why they run
as often as they do. The sizes come from synthesizing each block alone, so
they are approximate.

- ``lm_vfseq``: the per-rail sequencing (target clamps, decrease and
  increase sets, step and request ratios, about 15,000 cells), which runs
  every cycle because a phase issues to every eligible core at once and a
  force lowers a target at once. Then the two lookup engines, the two max
  trees and the floors of each rail, and the 512-bit select of the new table
  between the shadow and the active copy, which a rail needs when only its
  fused offset is pending. The clock handshakes (about 300 cells a core) and
  the increase queue (about 2,300 a rail) follow, because every core can
  have its own transfer open. The sequencer keeps no table copy, so 2,048
  flops and the 520-bit compare of each rail are gone (about 4,900 cells).
- ``lm_regs``: the residency and energy counters (about 10,500 cells), since
  a residency counter steps in every throttled cycle and stays readable, and
  the energy adders run once per tick. The shadow tables go to the sequencer
  as a port of their own, and the flow puts a buffer on each of its 2,048
  bits, which is most of the 2,078 cells that the table adoption added. The configuration read (about 9,300),
  which forms any word of either copy in one wait state. The apply check
  (about 5,600), mostly 248 compares of the V-F table entries, clocked only
  after shadow writes but run in parallel to keep its eight-cycle latency.
- ``lm_limit``: the per-core thermal loops, their state, read multiplexers
  into the shared PI and the cap selection, written once per core per pass
  and loaded at each tick. The shared PI datapath, one update per cycle
  through eight stages, is 6,695 cells alone (9,359 before the area
  changes). The prelude of each pass (two averaging windows, the trim
  multiplier and the burst setpoint), once per pass. The unit went from
  37,144 to 29,145 cells and from 4,446 to 3,799 flops in ``make synth``.
  Each loop state now sits behind a clock gate of its own, so the state
  flops share one data input and need no enable multiplexer, and a ceiling
  is held in 24 bits instead of 32. The stage registers of the PI, the
  averaging windows and the trim load in every cycle of the pass without an
  enable, and an update carries its loop kind instead of its gains, margin
  and range. The rail maxima of the targets are a running maximum as the
  thermal updates issue, in place of a compare tree per rail. Synthesized
  alone with yosys and the slow-corner ASAP7 cells, the unit went from
  29,642 to 22,204 cells. The cap selection (three compares per core, every
  tick) and the read multiplexers into the PI (70 bits per core) are the
  largest parts left.
- ``lm_pmeter``: the post stages (about 12,700 cells alone), with their
  multipliers (about 5,400), one per product for every core every interval,
  and the leakage table read. The MAC module (about 3,600), every cycle of
  the read walk, because 512 products must fit in 256 cycles. Calibration
  (about 3,100). The core-power shift register and the published record
  (1,788 flops), which must hold while the next pass runs and sit behind
  gates of their own.
- ``lm_snsif``: the crossing and range compares (192 comparators), every
  cycle, because the flags must be ready one edge after the input flop. The
  per-sensor stores (2,464 flops), written once per visit and read by the
  compares in every cycle. The range counters and the need minimum tree.
- ``lm_therm``: the per-core state (1,376 flops) with its 43-bit read
  select, written once per core per pass through two gates per core. The
  input, sample and published flops (1,248), every cycle or at the tick. The
  critical compares (64), every cycle for the two-cycle emergency throttle.
- ``lm_droop``: the ramp dwell counters (16 bits a core), the stretch hold
  timers (8 bits a core) and the per-core level, ramp and output logic, all
  every cycle, since they are the fast path.
- ``lm_alloc``: the eight-lane share datapath (eight 8 x 16 multipliers,
  clamps and pair adders), every cycle of a sweep. The per-lane operand
  selects and the per-core target registers follow. The stages, the target
  groups and the record sit behind gates of their own.
- ``lm_didt``: one slice per rail (about 3,000 cells alone), made of the
  token bucket (about 900), the age matrix with the oldest select (about
  550), and the wait counters, grant and worst-wait status with the request
  and grant flops (about 1,500). Everything runs every cycle, because a wake
  may be granted in any cycle.
- ``lm_safe`` and ``lm_agb`` have not been broken down by block.
  ``lm_agb`` grew by about 1,500 cells with its residency counter per rail.
