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
       ``regs_irq_*``, ``regs_counters_*``, ``regs_random_*``
     - reset values and access rules through ``sw/lm_regs.h``, every
       PSLVERR case, shadow write and COMMIT in the tick cycle, every legality
       check rejected whole, reset in mid-transfer and an access in the first
       cycle after it, interrupts and collisions, counters
   * - sensor intake
     - ``snsif_default``, ``snsif_min``, ``snsif_wide1``, ``snsif_max``
     - baselines, thresholds, need propagation, range and stuck faults,
       re-admission, vote clamping, blind rails, IR compensation, admission
       after a known voltage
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
   * - sequencer
     - ``vfseq_*`` (25 tests)
     - random agent latency, droop during a change, table commit during a
       decrease, missing and late acknowledges, a dead clock generator, reset
       bring-up, the need handshake with the sensor intake, increase spacing
       and step, the boot and fail-safe floors, guardband offset steps
   * - top level
     - ``top_*`` (15 tests)
     - register smoke, reset in traffic, reset protection, latency, vote,
       sensor faults, commanded step, droop during a frequency change, shadow
       write at the tick, missing acknowledges, reset with rails below the
       boot code, and short runs at 4 x 1 and 64 x 8, all compared with the
       model every cycle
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

Test plan for units not yet built
---------------------------------

- ``lm_agb``: a single core stretching a thousand times in a window on a rail
  whose vote never rises must step the offset up, and a rail stretching for a
  whole window must count as over the high target. The guardband target run
  compares the mean rail voltage of an adaptive run on the resonant workload
  with a fixed-guardband run, with no timing failure, and a directed test
  checks that the stretch rate rises as the offset steps down.
- ``lm_didt``: every core asking to wake in the same cycle at a configuration
  exactly at the legal edge, checking the longest wait against the bound and
  tokens never below zero, and the apply rejecting cost 10, capacity 10,
  refill 3 with a bound of 54 cycles over the grant latency for 16
  requesters, which the capacity rule catches.
- ``lm_safe``: every watchdog firing, fault scopes and the fault log FIFO
  overflow.

Not run yet
-----------

Coverage, formal proofs, synthesis and layout have not been run on the whole
block. No top-level test commits a V-F table during a voltage decrease, which
is covered in the sequencer's own testbench only.
