Verification
============

We verify at two levels. The hardest units have testbenches of their own,
each checking the unit against a model written from its specification. The
whole block is run in a C++ Verilator harness that drives ``lm_top`` through
its ports only, with a plant around it and the transaction-level reference
model beside it. Every simulation runs with assertions on, random initial
state (``--x-initial unique``, ``+verilator+rand+reset+2``) and fixed seeds.

Bound checkers
--------------

Each unit has a checker module bound to it (``lm_<unit>_chk.sv`` and
``lm_<unit>_bind.sv``, listed in ``rtl/lm_checkers.f``). They hold the APB
protocol, the handshake rules, the V-F invariant (each core's larger of old
and new ratio at most fmax of its rail's safe voltage, every cycle), the fast
path latency in two halves, the ramp and hold rules, bounded loop outputs and
clamps, allocation bounds and the interval timing of every interval unit. An
assertion failure fails the test that hit it.

Verilator 5.052 misreports ``|=>`` when the left side is a signal declared
inside a generate block, so the checkers use explicit history flops and
same-cycle implications instead.

Reference model
---------------

``dv/model`` is one C++ model written from the documents, without reading
the RTL. It runs from the port values once per cycle. It models the register
file and apply rules, the timebase, the fast path cycle by cycle, and every
interval unit bit-exactly. The sequencer is modelled at transaction level: the
model does not predict the cycle of each request, but it checks every request
against the ordering rules and the invariant and raises a stall when a rail
with work stays idle. The top-level tests read every published value through
the status registers each interval and compare it with the model, and compare
stretch and throttle every cycle on every core.

The wake scheduler is modelled cycle by cycle (input flops, age order, token
buckets, grants, releases, withdrawals and status), and ``lm_core_wake_gnt``
is compared on every core in every cycle. The documents do not give the
latency of the status, so the model leaves a value undecided (not compared)
only where a reading one cycle either way is possible: the grant count in the
cycle after a grant, and the violation flag and its interrupt from the first
cycle a wait may exceed the bound until three cycles after it certainly
does. The adaptive guardband is modelled interval by
interval. Its stretch-start and stretch inputs come from the model's own fast
path, its blind input from the model's sensor intake and its fault input from
the sequencer model, and its offset feeds the model's voltage target. For the
staggered increases the sequencer model checks the spacing of increase
requests on a rail and the size of each step. The model also holds the new
registers, the legality checks 20 to 26, ``LOCK`` over ``AGB_WINDOW`` and
``AGB_TARGET``, interrupt 14 and the deferred apply.

A wake checker in the test environment keeps its own upper bound of each
rail's tokens from the ports alone. It starts at zero at reset, refills every
cycle and pays the cost of every grant seen rising. A grant rising above the
bound, two grants on a rail in one cycle, a grant with no request two cycles
earlier or a wait above the bound fails the test. Around an apply it takes the
looser of the old and new configuration until the test confirms the apply.

The model takes a rail's valid bit as rising two cycles after the first
regulator acknowledge at the port, because the acknowledge is taken from its
input register. With the other reading the admission of the rail's sensors
stayed undecided after bring-up, and the fast path and the guardband went
unchecked for the rest of a run. The regulator fault flag is undecided for a
few cycles around a timeout and over the phase wait after a late acknowledge
that needs no voltage move.

Plant
-----

``dv/plant`` holds a second-order PDN per rail with its resonance at 100 MHz,
core current from activity, frequency and voltage, a delay-line sensor per
core with offset, drift, noise and five fault types, a thermal RC network, a
regulator per rail with finite slew, acknowledge on arrival and interval
telemetry, and clock generators with a lock delay. A core running above what
its rail's die voltage supports without a stretch in that cycle raises the
timing-failure flag. The plant's timing truth is the programmed V-F table less
5 mV, so a wrong table is not detected by it. Workloads are in
``dv/tests/cases``.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Group
     - Tests
     - What is checked
   * - register file
     - ``regs_access_*``, ``regs_apply_*``, ``regs_reset_default``,
       ``regs_irq_*``, ``regs_counters_*``, ``regs_random_*``,
       ``regs_didt_agb_*``, ``regs_defer_*``
     - reset values and access rules through ``sw/lm_regs.h``, every
       PSLVERR case, shadow write and COMMIT in the tick cycle, every legality
       check rejected whole, reset in mid-transfer and an access in the first
       cycle after it, interrupts and collisions, counters, the di/dt,
       guardband and stagger registers with their checks, status words,
       ``DIDT_CLR`` and LOCK, and the apply deferred by a shadow write in
       each of the last eight cycles before a tick
   * - sensor intake
     - ``snsif_default``, ``snsif_min``, ``snsif_wide1``, ``snsif_max``
     - baselines, thresholds, need propagation, range and stuck faults,
       re-admission, vote clamping, blind rails (in warm-up, with every
       sensor off or bad, with the intake off), IR compensation, admission
       after a known voltage, the one-cycle need of a rail with no enabled
       sensor
   * - fast response
     - ``droop_default``, ``droop_min``, ``droop_max``
     - latency, hysteresis, hold, ramp, counters, reset in a droop, reset
       protection
   * - thermal and meter
     - ``therm_default``, ``therm_max``, ``pmeter_min``, ``pmeter_default``,
       ``pmeter_max``, ``pmeter_odd``
     - filter, trip points on and next to their thresholds, critical latency,
       faults, MACs, V² and leakage corner points, calibration, stale
       telemetry
   * - limit loops and allocator
     - ``limit_{random,capping,floor,bumpless,stale,thermal}_*``,
       ``alloc_{directed,random}_*``
     - every published field against the unit model, step responses, limit
       below the floor sum, bumpless changes, stale telemetry, floors above
       caps
   * - guardband unit
     - ``agb_default``, ``agb_min``, ``agb_max``
     - every output against the unit model in every cycle, window edges,
       count saturation, every bound and clamp, steps up on the count and on
       a whole window of stretch, hold-down, every hold cause, configuration
       at ticks, reset in mid-operation, random runs
   * - sequencer
     - ``vfseq_*`` (17 tests)
     - random agent latency, droop during a change, table commit during a
       decrease, missing and late acknowledges, a dead clock generator, reset
       bring-up, the need handshake with the sensor intake
   * - top level
     - ``top_*`` (15 tests)
     - register smoke, reset in traffic, reset protection, latency, vote,
       sensor faults, commanded step, droop during a frequency change, shadow
       write at the tick, missing acknowledges, reset with rails below the
       boot code, and short runs at 4 x 1 and 64 x 8, all compared with the
       model every cycle
   * - wake scheduler
     - ``top_didt_burst``, ``top_didt_review``, ``top_didt_random``,
       ``top_didt_reset``, ``top_didt_droop_freq``, ``top_didt_violation``
     - every core raising both requests in one cycle at a legal edge, with
       the bucket full and with it drained below one grant, the review case
       rejected at apply and accepted with capacity 12, random traffic with
       withdrawals and a disabled spell, a block reset in traffic with an
       access in the first cycle after it, requests through a droop and a
       frequency change, a violation with its interrupt and both clears
   * - adaptive guardband
     - ``top_agb_quiet_down``, ``top_agb_stretch_up``, ``top_agb_hold``,
       ``top_agb_commanded``, ``top_agb_stretch_rate``
     - stepping down on a quiet rail to the fused minimum, one core
       stretching often stepping the offset up, every hold cause (disable,
       every sensor off, every sensor warming up, regulator fault), a
       commanded 50 mV decrease and increase with no droop event, and the
       stretch rate rising as the offset steps down
   * - new registers and apply
     - ``top_newregs``, ``top_regs_defer``, ``top_sensors_off_increase``,
       ``top_stagger``
     - reset values, checks 20 to 26 with their index, ``LOCK`` coverage,
       15 interrupt sources, a shadow write completing 0, 3, 7, 8 and 20
       cycles before the tick, ``COMMIT`` alone in the tick cycle, an
       increase on a rail with every sensor off, and a climb of every core
       from ratio 40 to 140 with a spacing of 64 and steps of 16, checked at
       the ports for spacing, step size and lowest index first
   * - model comparison
     - ``model_*`` (12 tests)
     - the model alone on worked cases, the k+3 pipeline latency, random
       configurations, random fast-path stimulus, random register traffic,
       late acknowledges

Targets
-------

``make latency``, ``make capping`` and ``make metering`` measure the
requirement's figures on the plant and fail when one is missed. The latency
run crosses one sensor at a time on every core, then whole rails, then all
cores, 512 crossings in all. The capping run uses a sustained window of 2^10
intervals, a burst window of 2^5, a burst limit of 1.2 times the sustained
limit, floors under half the limit and a demand above 1.5 times it, and steps
the limit down and up by 10% and the workload from light to heavy. The
metering run covers idle, compute, vector-heavy, bursty and resonant
workloads after gain calibration.

Mutants
-------

``dv/mutants/table.csv`` holds 30 one-line faults drawn with ``shuf`` over the
built units, half in control logic. ``make mutants`` applies each to a copy
and runs its catching test. A survivor gets a new test or an equivalence proof
by eqy, recorded in the table.

Test plan for work not yet done
-------------------------------

- ``lm_agb``: the guardband target run, which compares the mean rail voltage
  of an adaptive run on the resonant workload with a fixed-guardband run with
  no timing failure, is not written yet.
- ``lm_safe``: every watchdog firing, fault scopes and the fault log FIFO
  overflow.

Not run yet
-----------

The new top-level tests above run at the default size only (32 cores on 4
rails). The stagger reset values have not been run against the plant with
clock generators that switch at the request.

Coverage, formal proofs, synthesis and layout have not been run on the whole
block. No top-level test commits a V-F table during a voltage decrease, which
is covered in the sequencer's own testbench only.
