Verification
============

We verify at two levels. The hardest units have testbenches of their own,
each checking the unit against a model written from its specification. The
whole block is run in a C++ Verilator harness that drives ``lm_top`` through
its ports only, with a plant around it and the transaction-level reference
model beside it. Every simulation runs with assertions on, random initial
state (``--x-initial unique``, ``+verilator+rand+reset+2``) and fixed seeds.

The harness gives the synchronized reset a falling edge at time zero, before
the first check. Driving ``rst_n`` from high to low is not enough, because the
two flops of the reset synchronizer start at random values too. When the
second one starts low, the block reset is low from time zero with no falling
edge, and every asynchronous-reset flop of the units keeps its random value
until the first clock edge. The harness therefore holds ``test_mode`` high
for the two evaluations at time zero, so that the block reset follows
``rst_n`` through the bypass and falls with it, and drops ``test_mode``
before any clock edge. The unit testbenches drive the units' reset directly
and see its edge. ``top_reset_start`` checks the result at the ports with
random flop values on eight seeds. Every request and grant is low, and
``apb_pready`` too, from time zero through the reset and the first cycles
after the release, and the reference model compares every output from the
first edge on.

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
interval unit bit-exactly. The sequencer is modelled at transaction level. The
model does not predict the cycle of each request, but it checks every request
against the ordering rules and the invariant and raises a stall when a rail
with work stays idle. The top-level tests read every published value through
the status registers each interval and compare it with the model, and compare
stretch and throttle every cycle on every core.

The wake scheduler is modelled cycle by cycle (input flops, age order, token
buckets, grants, releases, withdrawals and status), and ``lm_core_wake_gnt``
is compared on every core in every cycle, and its status (tokens, worst
wait, grant count, violation flag and interrupt) is predicted exactly as the
di/dt scheduler notes give it. The adaptive guardband is modelled interval by
interval. Its stretch-start and stretch inputs come from the model's own fast
path, its blind input from the model's sensor intake and its fault input from
the sequencer model, and its offset feeds the model's voltage target. For the
staggered increases the sequencer model checks the spacing of increase
requests on a rail and the size of each step. The model also holds the new
registers, the legality checks 20 to 26, ``LOCK`` over ``AGB_WINDOW`` and
``AGB_TARGET``, interrupt 14 and the deferred apply.

The supervisor is modelled cycle by cycle as the Supervision document gives
it: records, raises and clears, the fail-safe flags with the raise of the
same cycle counted in, the pick register, the log with its stamp, pops,
drops and the overflow count, and interrupts 15 to 18. Its throttle level
enters the model's throttle output, its forces and rail holds enter the
sequencer model and the guardband hold, and the rail fail-safe floor enters
the sequencer model's checks of voltage decreases and stalled rails from the
third cycle the rail is held.

The sequencer's ``vr_fault`` and ``clk_fault`` flags are predicted to the
cycle that V-F Sequencer (Handshakes) gives. They rise two cycles after the
timeout, also when the late acknowledge comes in the timeout cycle itself
(for a clock only if the acknowledged ratio is above ``F[r]``), and they fall
two cycles (clock) or three cycles (regulator) after the acknowledge that
ends them. One case stays open. After a late regulator acknowledge the model
knows the fail-safe code only as a range when the need of the exposures is
not known exactly, so it cannot tell whether a fail-safe move follows. The
flag's fall is then undecided for 35 cycles or until that move is
acknowledged. Such a cause reaches ``lm_safe`` undecided, and for it the
model keeps every supervisor state that a legal timing could give. A
register read or ``lm_irq`` removes the states it contradicts, and a
mismatch is reported only when none is left. A run that would need more
than 256 states, or more than four undecided raises in one cycle, is
reported as a mismatch rather than left unchecked.

The sequencer model also takes a V-F table committed after bring-up. From the
first cycle in which a rail could adopt it (unit enabled, no request of its
own open and no fault, the new need of its exposures at most the
acknowledged code, from the 17th cycle after a tick) it accepts requests and
the invariant under either table. V-F Sequencer (Table changes) bounds the
adoption at 32 cycles after adoption becomes allowed, with the exposures,
the safe voltage and the targets unchanged. The model counts those cycles,
restarts the count when one of them changes or when the rail may be in
droop (a wait for the droop end does not allow adoption), and takes the new
table for certain from the 33rd cycle. ``table_pending`` is not predicted in
between.

The register file model keeps the dirty and pending flags of each rail as
the Interface document gives them under V-F table adoption. An apply makes a
dirty rail pending and leaves its active words alone, and the model copies
the rail's shadow words into the active copy when the sequencer model takes
the new table, at bring-up or at the adoption. From the first cycle in which
adoption is allowed until then, the active read-back of that rail's table is
not predicted. A write to one of its shadow words in that span shows which
side of the adoption its first access cycle was on. A write that completes
without PSLVERR places the adoption before it, and the model takes the new
table in that cycle.

The fast path model places level 1 on need or on Vnet as ``SNS_L1`` gives
it. A level-1 threshold on Vnet comes from the visit's own ``KV`` and is
exact, so the run of each sensor below its level-1 release and the mask of
the transient window are decided whenever the sensor's state and baseline
are. The model forms both rail holds of the Fast path document from the
sequencer's fault flag, open request and requested code, the modelled
voltage and the stale flag of the meter's published record. The tracking
hold takes every open request, and the level-1 mask only a request past its
ramp. It takes the busy and requested-code inputs from the port request of
the same cycle, as Fast path (Rail hold) gives them, so both holds are
undecided only while the fault flag is, and with them the freeze and the
level-1 masks of that rail. The model used to leave them undecided for four
cycles after every regulator request or acknowledge as well, which changed
no figure of ``target_capping`` or ``target_windup`` when it was removed.
Taking the hold as undecided for the whole of an open request instead left
a slowly ramping rail's sensors in warm-up in the model, so the model took
the rail as blind and the guardband as held, and ``top_agb_quiet_down``
failed on the frozen flag. The guardband model counts residency from droop
at a level on need only and re-arms the rate count from droop at either
level.

The guardband target runs several environments in one test, its fixed,
adaptive and bound runs. Started with ``--model``, as ``make test`` and
``make guardband`` start every guardband run, each run has its own model,
prints its figures and first mismatches, and a mismatch in any run fails
the test.

The interrupt edges of the sensor ``bad`` and ``blind`` flags, like that of
the di/dt violation flag, are taken from the flags as ``lm_regs`` sees them
in the cycle, not from the model's value for the next cycle.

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

The model's fast path does not always decide the droop flags. A sensor code
between the thresholds of the lowest and highest need the sequencer may have
sent leaves a flag undecided. The model then keeps every droop state of the
core (level bits, stretch timer, throttle level and dwell) that the
undecided flags allow, each with the stretch and throttle outputs it gives,
and removes the states that the observed outputs contradict. The core's
outputs are checked in every such cycle against the states left, and a
mismatch is reported when none explains them. When one state is left the
core is decided again. The states are merged after every cycle, so a core
keeps only the distinct ones. A core that would need more than 256 states,
or whose outputs no state explains, waits for a quiet spell with its own and
its rail's hold flags surely low before its outputs are checked again,
because a level that the block still holds inside the hysteresis band would
otherwise be taken as released.

The rail's droop state cannot be seen at the ports. The model decides each
rail level bit from the vote flags of the cycle whenever they decide it,
that is when the set flag is surely high, when both flags are surely low,
or when the level was decided in the cycle before and the flag it then
depends on is decided (the hold flag while the level is high, the set flag
while it is low). The
freeze of the rail, the guardband's droop inputs and the sequencer checks
below take the level as unknown otherwise.

The need range comes from the sequencer model. Its low end is the need of
the exposures ``M``. Its high end also covers the step ratios of an
increase queue, which V-F Sequencer (Normal sequencing) bounds by the
targets latched at the step's boundary, by ``fmax(Vs)`` and by
``incr_step`` above the ratio (the largest ``incr_step`` since reset). We
take targets older than those of the last tick only while the rail's
handshakes follow each other within 32 + ``incr_spacing`` + 2 x
``CORES_PER_RAIL`` cycles, because a queue held by a droop or by the need
is abandoned when the targets change. We take no queue while a regulator
request is open, because the increase phase starts only after every
regulator request of its step is acknowledged. Both ends are widened over
the last 27 cycles for the lookup lag.

The sequencer checks use the droop state as follows.

- The rules that no frequency increase and no voltage decrease rises in the
  cycle after a droop cycle are checked only when the model knows the droop
  state of that cycle.
- A rail has stalled when it has work and stays quiet for 6 x NUM_CORES +
  120 + ``incr_spacing`` cycles, with no handshake open and its droop state
  known and low. A cycle with an unknown droop state is not quiet. A rail
  with increases queued raises its need and so its thresholds, and under a
  heavy load it can then wait in level-1 droop for as long as the load
  lasts, which V-F Sequencer (Staggered increases) allows.
- New targets for the rail at a tick restart the count, because the rail
  leaves a wait for the need or the droop and starts its step over (V-F
  Sequencer, Normal sequencing).

A core's outputs go unchecked in a cycle for one of four reasons, and every
run with ``--model`` prints the count of each. Another test covers each of
them.

.. list-table::
   :header-rows: 1

   * - Kind
     - Cause
     - Checked instead by
   * - admission
     - a rail's valid bit rose in a cycle the model cannot place while the
       intake ran, so the admission of its sensors stays undecided for the
       rest of the run (the model places the rise exactly, and no run has
       hit this)
     - ``snsif_*``, which compare admission and every flag in every cycle
       with the unit model
   * - droop
     - a core that needed more than 256 droop states, or whose outputs no
       state explained, until its quiet spell
     - ``droop_*`` (every output in every cycle against the unit model),
       ``top_threshold_edges`` and ``top_threshold_edges_min`` (every
       threshold edge and the vote at its edge, with no cycle unchecked),
       ``top_latency_short`` and ``top_vote``
   * - protection
     - the end of the reset protection, which follows
       ``vfseq_droop_ready_q`` within the sequencer's bound, until an
       output shows it
     - ``top_reset_protect``, ``droop_*`` (protection hold)
   * - fail-safe throttle
     - the supervisor's throttle level while the model keeps more than one
       supervisor state (the stretch output is still checked)
     - ``safe_*`` (every output in every cycle against the unit model),
       ``top_safe_*``

In the short capping run (``target_capping``) the model made 104.1 million
checks. None of its 25.7 million core-cycles went unchecked, and 3.2 million
(12.6%) were checked against more than one droop state. The short windup
run (``target_windup``) left none of its 24.6 million core-cycles unchecked
and checked 6.0 million (24.5%) against more than one state. Every run with
``--model`` also prints how many threshold writes of the shared datapath
carried a need range or a baseline range, which are the two causes of the
states that remain.

.. list-table::
   :header-rows: 1

   * - Run
     - Unchecked core-cycles
     - Several states
     - Threshold writes
     - With a need range
     - With a baseline range
   * - ``target_capping``, before
     - 16.6 million (64.5%)
     - 6.8 million
     - 131,221
     - 122,577
     - 128,012
   * - ``target_capping``
     - 0
     - 3.2 million
     - 131,221
     - 20,957
     - 25,016
   * - ``target_windup``, before
     - 20.6 million (83.6%)
     - 4,459
     - 125,533
     - 71,600
     - 108,836
   * - ``target_windup``
     - 0
     - 6.0 million
     - 125,533
     - 18,505
     - 46,167

Three things had kept the model undecided under the vector workload. The
bound on the step targets behind the need was restarted only on a quiet
rail, which needs a known droop state, so it kept the highest target since
bring-up and the need range stayed about 13 codes wide. A rail level, once
undecided, was decided again only after two quiet cycles, so the freeze
stayed undecided and left a baseline range at almost every visit. And a
core with more than 32 states was given up until a quiet spell, which under
load did not come. The figures marked before are from the tree before these
changes, whose threshold writes were counted by the same counters.

The need range that remains is that of a rail waiting in droop with cores
below their targets. Its thresholds then carry a need between that of the
exposures and that of the step ratios, because V-F Sequencer (Normal
sequencing) bounds the waits between phases only beyond the droop
condition, so it leaves free the cycle in which a waiting rail computes its
queue and raises its need. We tried taking the queue as computed once the
rail had waited 128 cycles with no handshake, unchanged targets and its
voltage at the target. That cut the core-cycles with several states of
``target_capping`` to 0.1 million, but ``top_climb_vector`` then failed at
interval 693, where a core of rail 3 left level 1 earlier than that need
allowed. So the block does not always raise its need in such a wait, and
the model keeps the range. The baseline ranges follow from the need range
through undecided freezes. The other top-level tests leave few or no cycles
unchecked, for example none in ``top_threshold_edges`` and
``top_vr_noack``.

The model holds the alert registers of the Interface document, checks 30 to
33 after check 29, the trip counters with their clear rule and interrupt 19.
Its limit pass reloads a rail's current loop from the alert record published
at the tick, and while the record's freeze is set it centres the anti-windup
window on the reloaded ceiling and keeps the lower of the new and the old
state. Its allocator bounds every core by the lower of its cap and its alert
cap. In a reload pass the rail's ``m_prev`` takes the pass's measurement, as
in every enabled pass. With ``m_prev`` left alone instead, ``model_alertloop``
fails on ``LIM_RAIL_CEIL``, so the block does the same. With the allocator
disabled a core's target is the lower of its cap and its alert cap, and the
block does the same, since with the cap alone seeds 1 and 3 of
``model_alertloop`` fail.

A trip captures the clock fields of the sequencer status, which the model
takes from the ports with the timing of the Sequencer document. Where it
cannot decide them (a clock fault flag around a timeout), a limit or
allocator pass on that record cannot be followed. The model counts such
passes, and ``model_bench`` prints the count when there are any.
``model_alertloop`` raises alerts at random points of the interval, clock
handshakes and increases included, with the loops in control, glitches
shorter than the filter, re-trips, every rail at once, counter clears aimed
at a trip, an apply that disables a tripped rail, and a step of 255 with a
margin of 0, and it disables the allocator through a trip. Every published
value, the alert status and the trip counters are compared, and no pass
took an undecided record on seeds 1 to 4.
``model_alertloop`` or ``model_alertloop_seed2`` fails when the model's
freeze rule, its reload bound, its ``m_prev`` or the alert cap of the
allocator is taken out. ``model_alertregs`` checks the alert registers
through the ports against values of the Interface document as well as the
model.

Edge interrupt sources are taken as ``lm_regs`` sees them in the cycle, which
for ``SNS_BAD`` and ``SNS_BLIND`` means the sensor flags from before the
model's own update of that cycle. ``lm_irq`` then rises two cycles after the
flag first reads 1 at ``lm_regs``.

The end of the reset protection follows the sequencer's ready flag, which the
model does not place exactly. The model ends it in the first cycle whose
stretch and throttle outputs only the unprotected values explain, and takes
the unprotected values for that cycle as well, so ``RESID(c)`` does not count
it as throttled.

Plant
-----

``dv/plant`` is the chip around the block. It holds a second-order PDN per
rail, the cores' current, a droop sensor and a thermal sensor per core, a
regulator per rail and a clock generator per core. Workloads are in
``dv/tests/cases``.

- The PDN of each rail has its own resonance, about 100 MHz by default. A
  test can move it, and the inductance and capacitance then scale together so
  that the characteristic impedance and the damping stay the same.
- Core current comes from the activity of the workload at the core's running
  ratio and its own voltage. Every event has a true energy that differs from
  the nominal table by a few percent, drawn once per die, and every core
  scales all of its events by its own factor. Energy per event rises by 0.3
  of itself per volt above 0.8 V, a short-circuit share that the meter's
  voltage law follows only after bring-up.
- Each core counts its events and returns the snapshot counts on
  ``core_lm_act_count``. A count saturates at full scale, so a core
  prescales each event by the smallest power of two that keeps the count
  of the reset interval (533 cycles) below full scale at the top ratio of
  the clock port (255). The clock event runs at one per core cycle, and
  every other event is taken at a peak of two per core cycle
  (``event_peak``), above every workload's rate. The divider runs free
  across snapshots, so its remainder is carried into the next interval.
  Every test keeps the reset interval. The prescale is chosen in the
  plant's constructor (``count_shift``), and the table gives it with the
  largest count an interval can then reach at the peak rates. The c8r8 and
  c16r2 points are only linted and elaborated.

  .. list-table::
     :header-rows: 1

     * - ``LM_ACT_W``
       - Size points
       - Clock event
       - Other events
       - Largest count
     * - 8
       - min (4 x 1)
       - 32
       - 64
       - 200
     * - 9
       - c8r8 (8 x 8)
       - 16
       - 32
       - 399
     * - 12
       - c16r2 (16 x 2)
       - 2
       - 4
       - 3,188
     * - 16
       - default, max, wide1, odd
       - 1
       - 1
       - 12,750

- Leakage is a subthreshold term, exponential in voltage and temperature,
  plus a gate term cubic in voltage. Each core carries its own log-normal
  factor on both.
- A vector or matrix unit draws 3 A or 6 A on its core from the cycle its
  grant on ``lm_core_wake_gnt`` rises to the cycle it falls. The workload
  raises and drops the wake requests.
- Each core sits behind a local resistance of 0.5 mΩ from its rail's die
  node, so its own current droops its own sensor and timing more than its
  neighbours'.
- Each core has its own silicon, an fmax curve
  ``k (V - vt)^1.3 / V`` in ratio units whose threshold falls by 0.8 mV/°C
  and whose ``k`` falls by 0.2%/°C, with a spread of 2% in ``k`` and 8 mV in
  ``vt`` across cores.
- A clock generator either ramps its frequency over its 40-cycle lock time or
  switches to the larger of the old and new ratios at the request, the worst
  the interface allows.
- Each rail's regulator raises its alert while its output current is above
  its alert threshold, releases it once the current is below the threshold
  less a hysteresis, and drives ``vr_lm_alert`` after a delay of whole
  cycles (``alert_amps``, ``alert_hysteresis_amps`` and
  ``alert_delay_cycles`` of the rail's parameters). The regulator senses its
  own phase current, which the ringing of the package network near 100 MHz
  does not reach, so the comparator takes the rail current through a
  first-order low-pass of 200 ns (``alert_sense_ns``). On the highest current
  of each cycle instead, the ripple of a loaded rail (5 to 10 A) made the
  comparator chatter through a hysteresis of 2 A, and each chatter was a
  new trip at a filter of 1. The threshold is at the largest value by
  default, which turns the alert off, so every test written before the
  alert sees the port low.
- The resonant-droop workloads (``resonant_droop_50``, ``_100`` and ``_150``)
  run scalar code on every core and, once every 2,132 cycles (four
  intervals), swing every core between vector issue and scalar code at the
  named resonance for 128 cycles. Each cycle takes the profile of its phase
  in the resonance period. The profiles are those of the ``resonant``
  workload. ``dv/tests/cases/resonant_droop.py`` writes the files.

The die is drawn from its own seed (``silicon_seed``), so every test sees
the same part whatever its stimulus seed.

A timing failure is counted for every core and cycle in which the core runs
above fmax of its lowest voltage in that cycle, after its local drop, at its
own temperature, without a stretch. The truth never reads the programmed V-F
table, so a wrong table, a wrong fused offset or a core run above its voltage
all show up as failures.

Characterization
~~~~~~~~~~~~~~~~

The environment programs the block from a characterization of the die, as
firmware tables are made, and never from the plant's constants. A second,
unattached copy of the plant is run on a bench with every rail at one supply,
every core at one ratio and every core held at one temperature. Its current
and voltage readings carry a 0.5% error.

- Leakage is measured with the clocks stopped at six supplies from 0.6 V to
  1.1 V and four temperatures from 30 °C to 110 °C, and fitted as
  log-quadratic in voltage, log-linear in temperature with a cross term. The
  meter's table entries are then fitted to that model over the measured range
  with relative weights, because bilinear interpolation of sampled points on
  the 160 mV grid overestimates an exponential by up to a tenth between
  points.
- Event energies come from one kernel per event on top of the clock, at
  0.75 V and 0.95 V, each rail one equation, solved by least squares after
  subtracting the leakage measured at the same point. The bench reads the
  counts as the cores count them, so each energy is per count and takes in
  the core's prescale. The coefficients are scaled for ``dyn_shift`` 24,
  and the shift is lowered one step at a time until the largest fits its
  12 bits (20 at 4 x 1 in ``top_owndrop_vector_estimate_min``).
- Each rail's V-F table keeps the ratios 40 + 4p. The code of each point is
  the supply at which the slowest core of the rail passes a shmoo at its
  worst temperature from 40 °C to 110 °C, plus a margin of 10 mV, rounded up
  to a whole code.
- The bench reads the drop from each rail's grid to each of its cores,
  with the same relative error. The local resistance of a rail is the
  least-squares slope of the summed drop of its cores on the rail current,
  over the clocks stopped and the ``vector``, ``compute`` and ``bursty``
  workloads at two ratios and two supplies, and it gives ``own_gain``. The
  largest mean drop of a core is taken at the top of the tables (ratio 164),
  the top of the voltage range (1.15 V) and 110 °C.

``top_plant_check`` checks that no count of one reset interval at ratio 255
reaches full scale with every event at its peak rate, and reports the fit.
The fitted event energies lie within 3% of the die's mean per count at
0.8 V, the leakage fit leaves 3.5% rms, and the tables run from about code
139 at ratio 40 to code 206 to 211 at ratio 164. The
local resistance comes out within 1% of the die's 0.5 mΩ (``own_gain`` 326
to 328), and the largest core drop at 2.9 to 3.1 codes.

The environment programs the characterized ``own_gain`` and ``own_worst`` in
every test that enables the meter, as it programs the IR gain, and a test
can ask for the reset value with ``+own_off``. A test that brings the block
up without the meter keeps the term at reset unless it programs the term
itself, as ``top_owndrop_meter_off`` does. With the meter off every core
takes the worst-case drop of the hottest corner, which is meant for a meter
that stops, not for a block run without one. When the environment also
programmed it in the tests that run with the meter off and level 1 on need
8 codes above need at a guardband of 12, it raised level 1 by about 3 codes
at idle, and ``top_vote``, ``top_latency_short`` and ``top_sensor_faults``
failed their quiet checks. ``top_stagger_switch`` also runs without the
meter, and we did not finish a run of it with the term programmed.

The largest drop and the drop that a baseline learned under the vector
workload (1.2 to 1.5 codes) are consistent. The bench takes the largest one
at 1.15 V and 110 °C, over the ``compute`` and ``bursty`` workloads as well,
where leakage and dynamic current are both higher. On the vector workload
the plant's true drop is 0.9 code per core at ratio 100 and 1.6 to 1.8
codes at ratio 164 (the trace of the loop runs below).
``top_owndrop_estimate`` holds the estimate against the plant's true drop
across its local resistance, core by core, with every core on the vector
workload at ratio 100. The Fast path formula applied to the plant's true
core energy and the rail's mean regulator voltage comes within 2.1% of the
true drop on every core, so neither the gain nor the reciprocal scaling is
off by a factor. The estimate read back comes within 9.5%, the rest being
the meter's error on a single core, and the reference model predicts every
register read of the run.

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
       ``regs_didt_agb_*``, ``regs_defer_*``, ``regs_table_*``,
       ``regs_safe_*``, ``regs_alert_*``
     - reset values and access rules through ``sw/lm_regs.h``, every
       PSLVERR case, shadow write and COMMIT in the tick cycle, every legality
       check rejected whole, reset in mid-transfer and an access in the first
       cycle after it, interrupts and collisions, counters, the di/dt,
       guardband and stagger registers with their checks, status words,
       ``DIDT_CLR`` and LOCK, the apply deferred by a shadow write in
       each of the last eight cycles before a tick, and the V-F table
       adoption: a written table pending only after an apply that passes,
       PSLVERR on a write to a pending rail (also with the adoption in the
       write's first access or completion cycle and with the apply in its
       first access cycle), the active copy taking exactly the committed
       words at an adopt pulse and nothing at a pulse of a rail that is not
       pending, and reset clearing the flags. ``regs_safe_*`` reads every word
       of the supervision window with its reset value and field positions
       and random records against the model. The testbench adopts a
       pending table after a delay, random in ``regs_random_*``, and sends
       stray adopt pulses. ``regs_alert_*`` checks the alert registers
       against the header's reset values, each of checks 30 to 33 alone
       and at its legal boundary (check 33 also where the product is zero
       in 16 bits), LOCK on ``ALERT_ENABLE``, the ``ALERT_RAIL`` fields,
       the trip counters with saturation and a clear in a trip cycle, and
       interrupt 19
   * - sensor intake
     - ``snsif_default``, ``snsif_min``, ``snsif_wide1``, ``snsif_max``
     - baselines, thresholds, need propagation, range and stuck faults,
       re-admission, vote clamping, blind rails (in warm-up, with every
       sensor off or bad, with the intake off), IR compensation, admission
       after a known voltage, the one-cycle need of a rail with no enabled
       sensor, the warm-up count under changes of ``base_shift`` (raised,
       lowered, met while frozen or out of range, below a large
       ``warmup``, and at random on three seeds)
   * - fast response
     - ``droop_default``, ``droop_min``, ``droop_max``
     - latency, hysteresis, hold, ramp, counters, reset in a droop, reset
       protection
   * - thermal and meter
     - ``therm_default``, ``therm_max``, ``pmeter_min``, ``pmeter_default``,
       ``pmeter_max``, ``pmeter_odd``
     - filter, filter steps between the code extremes at every shift, trip
       points on and next to their thresholds, critical latency, faults,
       MACs, V² and leakage corner points, calibration, stale telemetry,
       early ticks (overrun)
   * - limit loops and allocator
     - ``limit_{random,capping,floor,bumpless,stale,thermal,early}_*``,
       ``alloc_{directed,random,early}_*``
     - every published field against the unit model, step responses, limit
       below the floor sum, bumpless changes, stale telemetry, floors above
       caps, early ticks in every cycle of the limit pass and across the
       allocator pass
   * - guardband unit
     - ``agb_default``, ``agb_min``, ``agb_max``
     - every output against the unit model in every cycle, window edges,
       count saturation, every bound and clamp, steps up on the count and on
       a whole window of stretch, hold-down, every hold cause, configuration
       at ticks, reset in mid-operation, ticks in the busy cycle, random runs
   * - supervisor unit
     - ``safe_min``, ``safe_default``, ``safe_max``
     - every output against the unit model in every cycle at 4 x 1, 32 x 4
       and 64 x 8, each fault code from its cause or event, containment of
       core, rail and package faults, raise again after a clear, clear and
       raise together, fail-safe entry, exit and throttle, the log order of
       every fault raised in one cycle, pop of an empty log, write and pop on
       a full log, overflow saturation and clear, the disabled unit, reset in
       traffic and the first cycle after it, random runs
   * - regulator alert unit
     - ``valert_default``, ``valert_min``, ``valert_max``, ``valert_wide1``
     - every output against the unit model in every cycle, the latency at
       every filter setting with and without the extra synchronizer cycle,
       filter values outside 1 to 8, a glitch one cycle shorter than the
       filter, a rise in the tick cycle and in the cycle before it, the
       capture and the ceiling at ``lo``, the handoff after tick k + 2 with
       a busy, a raised and a faulted core, no handoff off normal targets
       (boot, ``en_vfseq``, fail-safe), a re-trip while tripped and in the
       hold, both timers, a disable by apply while tripped, reset with the
       alert high, a trip before bring-up handed off at the lowest point of
       the adopted table, random runs
   * - sequencer
     - ``vfseq_*`` (37 tests)
     - random agent latency, droop during a change, table commit during a
       decrease, missing and late acknowledges, a dead clock generator, reset
       bring-up, the need handshake with the sensor intake, increase spacing,
       lookups under table, offset and target changes
       and step, the boot and fail-safe floors, guardband offset steps
   * - top level
     - the 22 tests of ``dv/tests/top.mk`` (``top_plant_check`` is
       described under plant)
     - register smoke, reset in traffic, reset protection, reset from random
       flop values on eight seeds (``top_reset_start``), latency, vote,
       a code at, one below and one above every droop threshold of two
       sensors per rail, alone and with the vote at its edge (vote 1, 2, 3
       and one above the rail's sensor count, at 32 x 4 and 4 x 1), a droop
       forced and one from the plant in the first cycles after an increase
       that raised the need by 10 codes (at 4 x 1),
       sensor faults with ``SNS_BAD`` enabled, commanded step, droop during a
       frequency change, shadow write at the tick, missing acknowledges,
       reset with rails below the boot code, the edge interrupts
       ``SNS_BAD``, ``SNS_BLIND``, ``THERM_WARN``, ``THERM_HIGH``,
       ``THERM_CRIT``, ``THERM_FAULT``, ``ALLOC_INFEASIBLE`` and
       ``TEL_STALE`` each enabled on its own (``top_irq_edges``), the
       thermal filter stepped from codes 3, 1 and 0 to 1023 at shifts 7, 6
       and 5 (``top_therm_filter_step``), a V-F table whose top ratio is
       below the running cores committed at code 255, adopted only once the
       cores are at or below its cap (``top_table_top_ratio``), baselines
       taken in a droop at 4 x 1 followed by random droops once every sensor
       is warm, on eight seeds with no unstretched core-cycle above the
       table fmax of the die voltage (``top_warmup_droop_min``), the same
       at 32 x 4 with ``base_shift`` raised from 6 to 8 in the apply after
       the intake enable, where no sensor may turn warm within 1,023 passes
       of that apply (``top_warmup_shift_raise``), and a
       short sweep at 4 x 1, all compared with the model every cycle.
       ``make sweep`` runs the sweep in full at 4 x 1, 64 x 8, 64 x 1 and
       40 x 8 and the droop after an increase at 64 x 1, which left ``make
       test`` with the lm_top build of 64 x 1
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
       ``top_agb_commanded``, ``top_agb_stretch_rate``,
       ``top_guardband_ir_low``
     - stepping down on a quiet rail to the fused minimum, one core
       stretching every 40 cycles stepping the offset up, every hold cause
       (disable, every sensor off, every sensor warming up, regulator fault),
       a commanded 50 mV decrease and increase with no droop event, the
       stretch rate rising as the offset steps down, and a resonant run at
       100 MHz with the IR gain 20% low followed by three windows of the
       vector workload, in which every rail's offset must rise with no
       timing failure
   * - level 1 on Vnet
     - ``top_level1_sag``, ``top_level1_workload_step``,
       ``top_level1_apply_checks``, ``top_level1_dead_regulator``,
       ``top_level1_dead_regulator_reset_shift``,
       ``top_level1_no_telemetry``, ``top_level1_request_freeze``,
       ``top_owndrop_meter_off``, ``top_owndrop_workload_step``,
       ``top_owndrop_workload_step_min``, ``top_owndrop_estimate``,
       ``top_owndrop_estimate_min``
     - a static sag of about 6.5 codes held from just after a telemetry
       sample, with every sensor checked to stay below its level-1 release
       (level 1 asserts at the onset, the throttle ends within W plus its
       ramp with the sag still there, a deeper dip during the mask raises
       nothing, and a new droop after the telemetry has taken in the whole
       sag raises level 1 again), a step of every core from the idle to the vector workload
       at the acknowledge of the raise before an increase (the increase
       within the Sequencer document's bound, the level-2 thresholds within
       one code once two telemetry samples hold the step, and within one
       code of the shift of each sensor's measured residual after that), 20
       margin and window settings against checks 4, 5 and 27 to 29 with the
       active copies unchanged after each rejection, and a rail with a guardband of 8
       codes whose regulator takes a raise of 18 codes and neither moves
       nor acknowledges (at ``base_shift`` 4 and at the reset 6, droops
       before and after the request times out), or whose current telemetry
       stops before a 2-code sag,
       each with droops of 50 A injected afterwards (every droop below the
       level-2 threshold of before the fault and stretched, the thresholds
       within one code, no timing failure). After the regulator timeout the
       forced cores lower the need, so level 2 is expected at the baselines
       of before the fault plus K times the new need and its margin, within
       one code, and the later droops are sized to cross it and must be
       stretched. The sag test runs with the meter on. With the meter off at
       idle and then 100 intervals of the vector workload, every level-2
       threshold is at or above its value with the meter on, and 12 droops
       sized to cross the thresholds of the meter-on run are all stretched
       with no timing failure. A step from the idle to the vector workload
       just after a tick, with the meter on, at 32 x 4 and 4 x 1, leaves
       every level-2 threshold within one code once the own-drop estimates
       and two telemetry samples have landed and over the next 12 intervals.
       On the vector workload at ratio 100, at 32 x 4 and 4 x 1, the
       estimate of every core must be within 15% and half a sixteenth of a
       code of the plant's true drop unless the core returned a count at
       full scale, and the Fast path formula on the plant's true energy
       within 10% of it. A raise of rail 0 that its regulator follows and
       acknowledges on time, and a second one acknowledged 4,000 cycles after
       it has arrived, keep every baseline of the rail from the request to
       the acknowledge, while eight passes without a request move them. A
       dip of one sensor two codes below its level-1 assert throttles its
       core at ``throttle_l1`` during the normal ramp and raises nothing once
       the second request is open past its ramp, where a dip below level 2
       still stretches. The model leaves every baseline of the rail
       undecided in that run, so the freeze is checked on the block's reads
       alone
   * - own-drop timing
     - ``top_owndrop_step_timing``, ``top_owndrop_step_timing_min``,
       ``top_owndrop_vector_estimate``, ``top_owndrop_vector_estimate_min``
     - a step of every core from the idle to the vector workload in the
       middle of an interval, with every core's own drop read after each of
       eight passes and across each pass, checked against the estimate of
       its record, the published power against the plant's energy of the
       interval before its tick, and the published rail current against the
       latest telemetry valid up to the tick before, and the own drop on the
       vector workload against the estimate from the plant's energy, within
       2/16 of a code, with no activity count at full scale (Own-drop
       timing)
   * - new registers and apply
     - ``top_newregs``, ``top_regs_defer``, ``top_sensors_off_increase``,
       ``top_stagger``
     - reset values, checks 20 to 26 with their index, ``LOCK`` coverage,
       15 interrupt sources, a shadow write completing 0, 3, 7, 8 and 20
       cycles before the tick, ``COMMIT`` alone in the tick cycle, an
       increase on a rail with every sensor off, and a climb of every core
       from ratio 40 to 140 with a spacing of 64 and steps of 16, checked at
       the ports for spacing, step size and lowest index first
   * - plant
     - ``top_plant_check``, ``top_wrong_fuse``, ``top_wake_current``,
       ``top_current_step_short``, ``top_stagger_switch``,
       ``top_climb_vector``, ``top_guardband_short``
     - the plant against its own parameters (DC drop, resonance and a moved
       resonance, local drop of one looping core, sensor and thermal codes,
       telemetry, wake current only while granted, every activity count of
       an interval below full scale at ratio 255), the characterization
       against the die, a fused offset 100 mV low on one rail failing timing
       on that rail alone, the wake workload with the scheduler at its reset
       bucket (each rail's wake current rising over 1, 4, 16 and 64 cycles by
       no more than the bucket allows, no timing failure), all-core current
       steps up to the covered figure with switching clock generators, a
       climb of every core from ratio 40 to 140 under the compute workload
       with switching clock generators at bring-up and three times more with
       no timing failure, a climb from 40 to 140 and then to 164 under the
       vector workload with ``lm_agb`` on, every core within the bound of
       Increases under held droop in the V-F sequencer document, and the
       guardband target at 100 MHz (``top_guardband_short`` for its timing
       failures, invariant, harness and model checks, and
       ``top_guardband_short_target`` for its saving and quiet share, on the
       known-failing list against the 30 mV target and the quiet-rail bound)
   * - supervisor
     - ``top_safe_regs``, ``top_safe_vr_timeout``, ``top_safe_clk_timeout``,
       ``top_safe_tel_stale``, ``top_safe_therm``, ``top_safe_blind``,
       ``top_safe_unexpected_ack``, ``top_safe_wake_bound``,
       ``top_safe_raise_again``, ``top_safe_log_overflow``,
       ``top_safe_capping_silent_rail``, ``top_safe_dr7``,
       ``top_safe_reset``
     - reset values and access rules of the supervision registers, the
       19-bit interrupt enable and ``LOCK`` over ``SAFE`` only, then each
       watchdog fired with the block in traffic and the supervisor enabled:
       a regulator that never acknowledges a raise and then
       acknowledges late (rail fail-safe, fail-safe throttle and ratio on its
       cores only, the fail-safe floor held after the late acknowledge, log
       entry and interrupts, exit on the firmware clear with every increase
       at most ``incr_step`` and ``incr_spacing`` apart), a clock generator
       that never acknowledges (its core alone in fail-safe, the rest of the
       rail going down and up), telemetry withheld on one rail, a thermal
       code out of range, a stuck one and a critical one with their log
       order, every sensor of a rail bad, unexpected regulator and clock
       acknowledges in one cycle with their log order, a wait-bound
       violation on every rail, a clear with the cause present (raised and
       logged again, fail-safe held), more raises than the log holds and
       pops around the writes, 100 intervals of capping at 150 W and
       metering of the other rails with one rail's regulator silent, a table
       commit during a voltage decrease with one regulator silent and one
       late under a strict invariant on the table in use, and a reset with
       faults active followed by an access in the first cycle after it
   * - regulator alert
     - ``top_alert_rising_targets``, ``top_alert_dominant_core``,
       ``top_alert_loop_status``, ``top_alert_tick_cycle``,
       ``top_alert_glitch``, ``top_alert_every_rail``,
       ``top_alert_during_droop``, ``top_alert_during_increase``,
       ``top_alert_retrip``, ``top_alert_clk_noack``, ``top_alert_across_reset``,
       ``top_alert_first_cycle``, ``top_alert_stuck``,
       ``top_alert_handoff_timeout``, ``top_alert_disable_tripped``,
       ``top_alert_apply_checks``
     - the alert driven by the test through the harness, except in
       ``top_alert_dominant_core``, where a comparator on the plant's rail
       current drives it. A trip while rail 0 climbs behind a released
       current loop and one during a commanded increase, each with
       increases in flight (the published ceiling from the ratios
       acknowledged at the trip, no increase request from the trip to the
       end of the hold, one trip). A load step over the alert threshold with
       the package budget binding through ``pkg_max`` and one core of rail 0
       at twice the weight of the others (no increase on the rail through
       trip and hold, the rail's sum down by at least the step, one trip in
       40 more intervals of the load). ``LIM_RAIL_CEIL`` and the published
       ceiling at steps 0, 8 and 255 (reloaded in the pass after the tick
       of the trip's interval, held through trip and hold, then at most the
       rise bound per interval with ``curr_kp`` at 0). A filtered alert
       rising in the cycle before a tick and in the tick cycle, the second
       reloading one tick later. Pulses of N - 1 cycles without and N - 2
       with the extra synchronizer cycle at filters 2, 5 and 8 (no trip), and
       of N cycles (a trip). Every rail at once (each trips, hands off and
       releases through the ramp, ``ALERT_TRIP`` raised). An alert again
       while the rail is tripped and once more in the hold (a trip counted
       each time, the last reload from the ratios of the hold, the hold
       started again). An alert alone
       (no droop event) and during a plant droop. A clock generator that
       never acknowledges during the handoff at the lowest legal handoff
       timeout (the handoff completes after the clock timeout, one
       ``CLK_TIMEOUT`` and no rail fault). An alert held across a reset into
       the wait after it (the trip held until ``boot_done``, no
       ``HANDOFF``). An alert in the first cycle after reset (no trip while
       the block is disabled). A stuck alert (``ALERT_STUCK`` after more
       than ``stuck_timeout`` ticks, code 11, fail-safe, raised again by a
       clear with the alert high, the trip held until the last clear). A
       handoff that cannot complete with the current loop off
       (``HANDOFF`` after more than ``handoff_timeout`` ticks, code 12,
       the trip held until the clear). An apply that disables a tripped
       rail (trip cleared at the tick, release through the ramp, a new trip
       when enabled again), the release with ``en_droop`` low, and checks 30
       to 33 each alone with their legal boundaries, rejected whole. Every
       test is compared with the model every cycle, and all 16 pass on
       the shipped tree. ``top_alert_across_reset`` is the test that led
       to the lowest-point bound of the handoff (Regulator alert, Handoff)
   * - model comparison
     - ``model_*`` (23 tests)
     - the model alone on worked cases (the supervisor's records, fail-safe,
       log order, collisions and undecided causes among them, the level-1
       checks, the transient window and the table flags), the k+3
       pipeline latency, random
       configurations, random fast-path stimulus with level 1 on need and on
       Vnet (sags around the window, rails held by stale telemetry and a late
       regulator), random register traffic, late acknowledges, V-F tables
       committed while the sequencer runs, random alert pulses cycle by
       cycle, alert trips on random rails with the loops in control, and the
       alert registers through the ports
   * - target runs
     - ``target_latency``, ``target_capping``, ``target_limits``,
       ``target_windup``, ``target_metering``
     - the short versions of the target runs below, each failing when a
       figure is missed

CPU time of make test
~~~~~~~~~~~~~~~~~~~~~

A clean-clone CI run on 8 cores used 5,430 s of CPU for lint, elaboration,
``make test``, the mutants and ``make formal``. The clean-clone run of the
tree with the regulator alert, on 5 of 8 cores with an empty home folder
and so an empty compiler cache, used 3,722 s of CPU (GNU ``time`` over
``.ci/run``) and 1,169 s of wall time for 253 tests, 106 mutants and 7
proofs. We timed its largest parts one
at a time with GNU ``time``, each lm_top build from an empty build folder
and compiler cache, on a shared machine at a load average of about 20 on 8
cores. CPU is user plus system time.

.. list-table::
   :header-rows: 1

   * - Step
     - CPU
     - Wall time
   * - lm_top build at 32 x 4
     - 239 s
     - 407 s
   * - lm_top build at 64 x 8
     - 232 s
     - 320 s
   * - lm_top build at 64 x 1
     - 393 s
     - 612 s
   * - ``target_metering``
     - 193 s
     - 256 s
   * - ``target_capping``
     - 90 s
     - 115 s
   * - ``target_windup``
     - 77 s
     - 97 s
   * - ``top_climb_vector``
     - 53 s
     - 53 s
   * - ``target_limits``
     - 52 s
     - 54 s
   * - ``top_increase_droop_wide1``
     - 42 s
     - 61 s
   * - ``top_sweep_max``
     - 40 s
     - 59 s
   * - ``top_guardband_short`` (without the model)
     - 32 s
     - 44 s
   * - ``top_droop_freq_change``
     - 8 s
     - 17 s

``top_sweep_max`` and ``top_increase_droop_wide1`` now run in ``make
sweep``, which runs the sweep in full at 64 x 8 and builds 64 x 1 anyway, so
``make test`` no longer builds lm_top at 64 x 1. Each target keeps its short
run in ``make test``. That removes 475 s of the figures above, or somewhat
less, because in CI the compiler cache shares the Verilator run-time library
between the builds. The sum of 4,955 s gives at least 41 minutes on 2
cores. ``model_randcfg_max`` and ``model_fastrand_max`` were not timed.

The reference model now keeps up to 256 droop states per core, which costs
time in the runs under load. On the current tree ``target_capping`` took
104 s of CPU and ``target_windup`` 123 s, timed side by side under GNU time at
a load average of about 12, against the 90 s and 77 s above.

A clean-clone ``.ci/run`` of an earlier tree, with an empty ``HOME`` on all
8 cores of an otherwise quiet machine, then took 969 s under GNU
``time``: 387 s for lint, elaboration and 198 tests, then 88
mutants and 6 proofs. It used 3,841 s of CPU (3,533 s user, 308 s system),
so 2 cores need at least 32 minutes. A later clean-clone ``.ci/run``, of a
tree that adds the own-drop tests but not the later changes, ran while
layout and synthesis held about half of the machine. It took 1,928 s and 6,439 s of CPU (6,152 s
user, 287 s system), which on 2 cores would be at least 54 minutes. A
clean-clone run of the shipped tree (209 tests, 92 mutants, 6 proofs), with
layout and the figure runs at a load average of 4 to 17 on the same
machine, took 2,626 s and 6,964 s of CPU (6,610 s user, 354 s system), of
which 1,567 s of wall time went to lint, elaboration and the tests. A
second clean-clone run of the shipped tree, with the machine nearly quiet
(load average 2 to 5 beside it), took 1,736 s and 6,566 s of CPU (6,222 s
user, 344 s system), 598 s of it for lint, elaboration and the tests, so
most of the rise since the quiet run of 3,841 s is the new tests and
mutants rather than contention. On 2 cores that is at least 55 minutes.

An earlier clean-clone ``.ci/run``, of ``ef75225``, pinned to 2 of the 8 cores with
``taskset``, so that ``nproc`` gives 2 and make runs 2 jobs, with an empty
home folder and so an empty compiler cache, took 4,211 s. Lint,
elaboration and 254 tests took 3,110 s of it, and 106 mutants and 7 proofs
the other 1,101 s. Other work ran on the other cores, at a load average
of about 9 to 11 when sampled, and it was not kept off the two cores of the
run. The model
comparison of ``top_guardband_short`` and ``top_guardband_ir_low`` adds
about 53 s of CPU to the tests of that commit.

A clean-clone ``.ci/run`` of ``0eb8030``, whose RTL is the shipped RTL,
pinned the same way with an empty home folder, took 2,131 s: 1,340 s for
lint, elaboration and 260 tests (the two known failing among them), and
791 s for 106 mutants (94 killed, 10 equivalent, 2 waived) and 7 proofs.
The other six cores were nearly idle (load average 2 to 3 when sampled),
with one test build and run and a lint beside it. Later commits change one
test bound, the line numbers of four mutant rows and documents.

Targets
-------

``make latency``, ``make capping``, ``make limits``, ``make windup`` and
``make metering`` measure the requirement's figures on the plant, write them
to ``build/reports`` and fail when one is missed. Their short versions run in
``make test`` as ``target_latency``, ``target_capping``, ``target_limits``,
``target_windup`` and ``target_metering``. They check the same figures on a
quarter of the intervals (one round of crossings for latency), so a late
excursion that only a long phase shows is caught by the full run alone.

Every target run, short and full, is compared with the reference model in
every cycle (``--model``), and a mismatch fails the run like a missed figure.
The model roughly doubles the run time. ``target_capping`` took 62 s of CPU
time without it and 100 to 118 s with it on a loaded machine. On an
earlier tree the full runs with the model took 9 s (``make latency``), 371 s
(``make capping``), 258 s (``make metering``, with the voltage-law
bring-up), 461 s (``make limits``) and 381 s (``make windup``) of CPU time.
The runs of the shipped tree are under Figures of the shipped tree below.

The windup run used to report a voltage decrease of rail 3 in the cycle
after a droop cycle at interval 2847, where the model took two sensors as
surely below their level-1 thresholds and the block flagged one. The model
was wrong. It took a rail as not frozen (Fast Path, Freeze) whenever the
rail's droop state was undecided, so from interval 45 on it updated
baselines that the block had frozen, and by interval 2847 its thresholds on
rail 3 lay one code above the block's. The model now takes a visit whose
freeze is undecided both ways. It keeps each baseline as a range, forms the
lowest and highest thresholds from its ends, and predicts ``SNS_BASELINE``
only while the range is a single value. A sensor still warming up keeps
every state it may be in with a range of warm-up counts and the set of
shifts its count may have been set for. The range and the set are kept
apart, so a change of ``base_shift`` met by an undecided freeze leaves the
sensor undecided between warm-up and active for most of the new warm-up
(from about visit 257 after the baseline in the model's unit test, where
the block turns active at visit 1,033 or 1,034). This is safe but loose. While it may or may
not be active, its flags, the rail's vote threshold, ``ready``, ``blind``
and its ``warm`` status are taken as undecided. The windup run now reads one
rail's baselines in every interval, and the model compares those whose
range is a single value. In ``target_windup`` it left 4,148 register reads
unpredicted, against 9,804 before the need and rail-level changes of the
Reference model section.

The latency run crosses one sensor at a time on every core, then whole
rails, then all cores, 512 crossings in all.

Every loop run measures a step the same way. The step has settled at the
first interval from which every mean over 8 intervals stays inside the band
to the end of the phase, and the settling time counts the 8 intervals of
that first window. The band is 2% of the limit for power and current and
from 3 C below to 1 C above the limit for temperature. The mean after
settling must lie in the same band. Power is the plant's true package
energy per interval, current the plant's rail current and temperature the
plant's core temperature, each averaged over the interval.

Regulator alert
~~~~~~~~~~~~~~~

The harness drives ``vr_lm_alert`` itself. A rail's level comes from the
plant's comparator, or a test forces it low or high, or raises a pulse of a
given length in a given cycle over either. Each rising and falling edge of
that level reaches the port either in its own cycle or one cycle later, as
when the edge lands in the setup window of the first synchronizer flop. The
choice is drawn per edge from a fixed seed, and a test can also take it
always or never. The harness records the cycle of every edge before the
delay and whether it was delayed. ``top_alert_drive`` checks the drive
against that record for pulses of 1 to 12 cycles and a level held across a
reset, and ``top_alert_plant`` checks the comparator, its delay and its
hysteresis against a recomputation from the plant's currents.

``make alert`` runs both checks and then the two alert runs, each compared
with the reference model in every cycle. It writes the figures to
``build/alert/report.txt`` and fails when a run fails.

- The latency run (``alert_latency``) is made at 32 x 4 and at 64 x 1. With
  the loops on and a light load, each rail trips on its own after a random
  quiet gap, so the rises fall in every phase of the interval, and waits for
  the handoff and the release ramp before the next trip. It makes 24 trips
  per rail at every filter setting from 1 to 8 (12 at 64 x 1), with the
  throttle level changed with the filter. The latency of a core runs from
  the undelayed rise at the port to the first cycle its throttle output
  shows at least the alert level. The run fails when the latency of any core
  exceeds N + 4. It also fails when a latency differs from the count of the
  Regulator alert document, N + 3 for an edge taken in its own cycle and
  N + 4 for a delayed one, or when ``ALERT_TRIPS`` differs from the trips
  seen. The report gives the worst latency and the distribution per filter
  setting.
- The closed-loop run (``alert_closed_loop``) puts rail 0 on the compute
  workload at ratio 164 with the package limits lifted, an operating point
  at which the droop response throttles about 2% of the rail's core cycles.
  It measures the rail's mean current and the highest current the
  comparator sees over 50 intervals, sets the current limit 3% above the
  mean and the alert threshold 20% above the limit (hysteresis 8 A,
  comparator delay 32 cycles), and then steps a load onto the rail outside
  the cores that takes the sensed current 10 A over the threshold. The alert
  step is 16 ratio codes and the filter 1. The run passes when
  ``ALERT_TRIPS`` reads exactly one over the 200 intervals of the step, the
  trip has cleared, and neither ``ALERT_STUCK`` nor ``HANDOFF`` is set. The
  load then drops, and the current loop must release within 200 us. The
  shape can be changed with ``+alert_workload``, ``+alert_request``,
  ``+alert_guardband``, ``+alert_overshoot``, ``+alert_hysteresis``,
  ``+alert_delay``, ``+alert_filter`` and ``+alert_step``.

The current loop has released once it no longer limits the rail, that is
when the rail ceiling (``LIM_RAIL_CEIL``) is at or above the cores' request
and every core of the rail has its request as its allocation target. The
release time runs from the load drop to the end of the first interval from
which this holds in every interval up to the end of the 256 intervals of
the run.

``make alert`` passed on the shipped tree, with the model in every cycle
and no mismatch, and with the same figures as on ``6f6258a``, the first
integrated block. Every latency was exactly the document's count,
N + 3 for an edge taken in its own cycle and N + 4 for a delayed one, so the
worst latency equals the bound at every filter setting. Times are wall clock
on the shared machine.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Figures
     - Time
   * - ``alert_latency``, 32 x 4
     - pass
     - 96 trips per filter setting, worst N + 4 at every setting, trips at
       N + 3 and N + 4: 51/45, 42/54, 54/42, 54/42, 44/52, 47/49, 50/46,
       50/46 for filter 1 to 8, 52.6 million model checks
     - 37 s
   * - ``alert_latency``, 64 x 1
     - pass
     - 12 trips per filter setting, worst N + 4 at every setting, trips at
       N + 3 and N + 4: 6/6, 9/3, 6/6, 6/6, 8/4, 7/5, 6/6, 4/8
     - 211 s
   * - ``alert_closed_loop``, 32 x 4
     - pass
     - demand 93.8 A, limit 96.59 A, threshold 115.9 A, load step 31.4 A,
       one trip (interval 1 of the step, cleared at interval 4), none over
       the rest of the 200 intervals or the 256 after the drop, current
       within 2% of the limit from 89 us, released 19 us after the drop,
       47.2 million model checks
     - 31 s

The closed loop trips once only while the alert step takes off more
current than the load step put over the threshold. Runs without the model
on two seeds gave one trip at an overshoot of 8 and 10 A, two trips at
15 and 25 A, and at 12 A two trips on one seed and one on the other. At
5 A the droop response held the current under the threshold, so nothing
tripped. On the vector workload at the same ratio (``+alert_workload=vector``),
where the droop response throttles every core cycle of the rail before the
step, the run fails with the model agreeing in every cycle. The stepped
ratio takes the rail out of droop, its level-1 throttle ends, and the
current at the lower ratio crosses the threshold again as the alert
throttle ramps out. That run counted three trips during the step and a
fourth about 80 intervals after the load dropped, while the ceiling raised
the voltage and the frequency waited for the rail to leave droop. The
handoff waits for the stepped targets only, so the current loop has not
acted by the time the throttle leaves.

The size sweep raises the alert on every rail during the wait in which the
allocator bisects, one rail every 61 cycles, with the reset configuration.
Every rail must show the alert level on each of its cores within 5 cycles,
and at the end of the test count exactly one trip, with the trip cleared
and no alert fault. The sweep runs at 4 x 1, 64 x 8, 64 x 1 and 40 x 8, so
every rail of 1 and of 8 trips, and it runs the same number of cycles as
before. The status is read at the end because, read right after the wait,
the transfers moved the full-load window against the phase of the vector
workload, and at 64 x 8 the telemetry check then found the plant's mean
(110.5 A) and the telemetry (103.5 A) 6% apart, with every ratio and
voltage code of the block the same as in a run without the alert. The check
is sensitive to that phase, as Figures of the shipped tree notes for its
earlier form.

Figures of the shipped tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The target figures of this document and the README come from one round of
runs on commit ``ff625c7``, in which the sequencer status goes through its
own register stage and reads one cycle after the state it shows (V-F
sequencer, Status and events). The shipped RTL differs from it by the
intake's status stage, which moves the warm flags and the own drop in the
status by one cycle (Fast path, Status), and by file splits and renames
that eqy proves equal (Splits and renames). The round was ``make
latency``, ``capping``, ``windup``, ``limits``, ``metering``,
``guardband``, ``current_step``, ``sweep`` and ``formal-long``, each with
the settings, seeds and thresholds of its make fragment. Every figure of
these runs in the tables of this document and the README came out the same
as in the round before the register stage, to the last digit. The model
check counts and the times below changed. A few figures in the text,
which were from earlier trees (the voltage-law bring-up, the bursty and
idle metering errors and the windup peaks under Results, and the worst done
cycle at 64 x 8 under Test plan for work not yet done), now take the values
of this round. The full runs were compared with the reference model of
that commit, before the model's need bound and rail-level rules that now
check every core-cycle of the short capping and windup runs (Reference
model).

The mutants, ``make synth``, the layout and gate-level runs and CI ran on
the shipped RTL or on commits whose RTL differs from it only by whitespace
(Layout, Results). ``make guardband_sweep`` ran on commit ``619ba32``, and
``make coverage`` on the tree its section names, before both status
stages.

The runs went two at a time on 8 cores shared with layout runs and other
work, with one make job each, or two for ``make latency`` and ``make
guardband``, so that no more than three ran at once. The load average is
the mean of samples every 30 s over the run, with the lowest and highest
sample. The wall time of ``make latency`` includes the build of
``lm_top_tb`` at the default size, and its simulation took about 13 s.
That of ``make sweep`` includes the builds of its four sizes.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Wall time
     - Load average
     - Model checks
     - Timing failures
   * - ``make latency``
     - pass
     - 280 s
     - 19 (17 to 19)
     - 7.5 million
     - 0
   * - ``make capping``
     - pass
     - 493 s
     - 19 (17 to 20)
     - 270.2 million
     - 0
   * - ``make windup``
     - fail, current release at the documented gains and three corners
     - 569 s
     - 19 (18 to 20)
     - 259.0 million
     - 0
   * - ``make limits``
     - fail, four of fifteen current steps
     - 947 s
     - 20 (17 to 25)
     - 466.4 million
     - 0
   * - ``make metering``
     - pass
     - 481 s
     - 19 (17 to 25)
     - 226.0 million
     - 0
   * - ``make guardband``
     - fail, 30 mV missed at 50 MHz and on two rails at 100 MHz, quiet
       share over 5% on every rail
     - 872 s
     - 21 (17 to 25)
     - not compared
     - 0 in the adaptive runs and bounds
   * - ``make current_step``
     - pass
     - 92 s
     - 21 (20 to 22)
     - not compared
     - 2, at the first failing scale (0.94)
   * - ``make sweep``
     - pass at 4 x 1, 64 x 8, 64 x 1 and 40 x 8, and the droop after an
       increase at 64 x 1
     - 1,429 s
     - 17 (12 to 25)
     - 10.4 million, droop after an increase only
     - 0
   * - ``make formal-long``
     - pass, ``vfseq_legal`` bounded to depth 4
     - 314 s
     - 19 (17 to 19)
     - none
     - none

Every run compared with the model agreed with it in every cycle, with no
mismatch in any register read. Note that the model still takes the
sequencer status in the cycle of the state it shows, so a status read in the
cycle after a change can differ from it. No read in these runs did. The
windup run left 53,100 baseline reads unpredicted, because the model
predicts ``SNS_BASELINE`` only while its range is a single value (Targets).

The sweep's telemetry check averages the plant's current over every cycle,
as the telemetry does. With the earlier check, which took the current once
per interval at a fixed phase of the vector workload, the sweep failed on
``619ba32`` at 64 x 1 and 40 x 8.

Capping
~~~~~~~

The capping run uses a sustained window of 2^10 intervals, a burst window of
2^5, floors under half the limit and the vector workload, whose demand is
2.55 times the 250 W limit (``make capping``). The gains are those of the
tuning table in Limit Loops and Budget Allocator. Like the limits and windup
runs, the capping run programs a guardband of 14 codes with the own drop on
(Current, thermal and critical temperature). At the 12 codes of the other
tests the cores at ratio 164 sit below the level-2 release, and the full run
then settled in 542 to 800 us instead of within 200 us.

- In the sustained phases the burst limit is 1.2 times the sustained limit.
  The limit steps down and up by 10%, and the workload steps from idle to
  vector.
- In the burst phases the sustained limit is 700 W, above the demand, so only
  the burst loop binds at 250 W. The workload steps from idle to vector, and
  the burst limit steps down and up by 10%.

Every workload change, the first included, reaches the cores one after
another over about two intervals. Bring-up can end with the cores already at
their requested ratio (Fast path, Rail hold), and the same change on every
core in one cycle is then a current step that no response within the
latency ceilings covers. Burst overshoot is the peak of a 2^5-interval
window over the plant's power, above the burst limit. The window starts from
the unloaded die of the interval before the first workload. After a lowered
limit it counts from the interval in which the window first comes down to
the limit. The run also reads the
block's own window, budgets and trim every interval, so a run with
``--model`` checks each of them against the reference model.

Current, thermal and critical temperature
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The limits run lifts the package limits. As in the capping run, the vector
workload reaches the cores one after another after bring-up. Limit Loops
and Budget Allocator states no figure for the current loop, so it is held to
the capping figures (2% and 200 us). For the thermal loops we use the band
that document gives for its thermal unit test (1 C above, 3 C below) and the
capping settling time of 200 us, since no time is stated.

- Rail 0's current limit is set to 0.8 of its measured demand on the vector
  workload, then stepped down and up by 10%. The cores of the other rails
  must keep their requests.
- Every fourth core runs the vector workload and the others idle. The hot
  cores heat from a cool package against a 75 C limit, which then steps to
  70 C and back. The cool cores must keep their requests and stay below the
  limit.
- Core 0's thermal limit is lifted with the critical point lowered to 85 C.
  A checker follows the critical flag from the thermal code at the port and
  requires the emergency throttle level on ``lm_core_throttle`` three cycles
  after each code that holds the flag. ``THERM_CRIT`` and ``lm_irq`` must be
  raised, and no other core may reach the critical point.

The current loop uses the gains of the tuning table in Limit Loops and Budget
Allocator (kp 128, ki 384, for about 27 telemetry steps of 1/32 A per ratio
code). The full run then repeats the three current steps at the four corners
of 0.75 and 1.25 times each gain (kp 96 or 160 with ki 288 or 480), each
from the lifted limit after 100 intervals. The short run uses the
documented gains alone. No thermal tuning is documented, so the thermal
gains (kp 11000, ki 400) are placed for the plant's hot core, which moves about 0.3 C
per code through a 100 us pole.

The limits and windup runs program a guardband of 14 codes, where the other
tests keep 12. Their firmware programs the characterized own drop with the
meter on, so level 2 sits its margin above need at the core's own voltage,
and the guardband has to cover the rail's IR drop and the core's own drop
under their load. The regulator request holds need and the guardband only,
since ``lm_agb`` is off in these runs and its offset is 0. We traced both
runs at 12 codes with the own drop on, with a per-interval trace added for
the run and not kept:

- With the package limits lifted every core runs the vector workload at
  ratio 164. The rail's IR drop (about 5.3 codes at 132 A) and the core's
  own drop (1.6 to 1.8 codes) leave the cores 4.2 to 4.7 codes above need,
  between the level-2 assert margin of 4 and the release margin of 6 that
  the block reset to then, so a
  sensor that crosses once stays in droop until a stretch lifts its rail.
  Rail 0 alone stretched about 200,000 core cycles while its demand was
  measured, and the demand came out at 107.9 A instead of 132.4 A with the
  term off. With the current limit at 0.8 times that demand (86.3 A), the
  loop then held rail 0 at 84.5 A, 2.1% under the limit, for the last 40
  intervals of the first step, a mean of -2.58%.
- After the release of the sustained loop the cores sit at need 168 with no
  stretch, but 8.0 to 8.2 codes above need at their own voltage, on the
  level-1 assert of these runs (level 1 on need, 8 codes, release 10). The
  package power cycled between 240,000 and 245,000 nJ with a jump to
  273,000 to 283,000 nJ about every 13 intervals, and the 8-interval mean
  did not stay within 2%. A second trace that counted the throttle found
  4,048 of rail 0's 4,264 core cycles throttled in most intervals at need
  168, and every jump of the power came in an interval in which the
  throttle let go (997 to 3,284 cycles).

Before the own drop was programmed, each baseline learned its core's drop
and hid it, so at 12 codes the cores sat about 1.7 codes higher against
their thresholds at ratio 164 and 0.9 code higher at need 168. At 14 codes
the demand is 147.2 A and the cores sit 9.8 to 10 codes above need after
the sustained release. Both short runs then meet every target:

.. list-table::
   :header-rows: 1

   * - Step
     - Settling
     - Mean error
     - Target
   * - current 0.8 x demand, down 10%, up 10%
     - 51, 98 and 54 us
     - -0.08%, +1.30%, -0.10%
     - ``target_limits``
   * - sustained released, burst released
     - 50 and 62 us
     - +0.39%, +0.20%
     - ``target_windup``
   * - current released, thermal released
     - 72 and 41 us
     - +0.09%, -0.32%
     - ``target_windup``

The full runs of ``make limits`` and ``make windup`` were repeated on this
tree at 14 codes with the own drop on, and their figures are in the Results
table below. The current release of ``make windup`` still misses at the
documented gains and at three corners, as before. ``make limits`` misses
the 200 us settling on four of the fifteen current steps. The same run on
this tree with the own drop off misses too, at 12 codes on three of the
fifteen steps (210 us at the documented gains after the 10% step up, 381 us
and 305 us at two corners) and at 14 codes on the first step, which did not
settle in 400 us (stopped after five steps).

We traced the four misses of ``make limits`` at 14 codes with the own drop
on. A per-interval trace of rail 0 was added to the test and the reference
model for the run and not kept. It recorded the ceiling, the loop state and
flags, the sample and the lowest of three samples, the voltage code, the
core ratios and the plant's current, and the traced run gave the same
figures as the run without it. A second traced run without the model counted
the throttled core cycles of rail 0 in every interval. In ``make limits``
the block and the reference model agreed in every cycle (466.4 million
checks on ``ff625c7``), and both follow the rules of Limit Loops and Budget
Allocator, so the misses are not an RTL fault. The 8-interval mean leaves
the 2% band while the loop moves the rail from one V-F point to the next, not while it
rests on a point:

- At 0.8 of demand (120.75 A) rail 0 sits at code 216 (ceilings 149 to 151)
  up to 1.1% above the limit, or at code 213 (ceiling 148) 1.5 to 1.7% below
  it. The band reaches 0.78% above the limit and 1.55% below it, so neither
  point holds the loop for long. At 216 the current drifts past the top of
  the band as the package warms, or when a core that waited for the rail to
  leave droop reaches its target (138 to 151 at 87 us). The loop then chases
  down to 148, and at 213 it finds itself at or just past the lower edge and
  raises the ceiling again. At both points the throttle holds every core
  cycle of the rail. In the interval of each voltage increase it lets go
  while the thresholds follow the new code (for 2,356 of the 4,264 core
  cycles at 150 us), and the current reaches 130 to 136 A, 8 to 13% above
  the limit, which lifts the 8-interval mean by 1.1 to 1.8%. At the
  documented gains the loop went down and back three times, and the third
  return took the mean to +2.43% at 157 us (159 us). At kp 96 and ki 480 it
  went down and back three times from 197 us, and the last return took the
  mean to +2.29% at 365 us (367 us).
- After the 10% step down (108.69 A) the loop at the documented gains rested
  at code 201 (ceiling 125), 0.1 to 0.9% below the limit, with its state at
  125.12. From 281 us the throttle let go for 100 to 540 of the 4,264 core
  cycles in three intervals, the current rose by 1.7 to 3.8% at a fixed
  ratio and code, the lowest of three samples came out one telemetry step
  above the band (+0.81%), and the loop lowered its state to 124.85. The
  ceiling fell to 124 and the rail to code 198, where the lowest of three
  samples lay 3.5% below the limit, outside the band. The loop then
  integrated that error at its full gain for seven passes, because a
  published ceiling reaches the measured current four passes later and a
  rise passes the lowest of three samples two passes after that. The state
  rose by 5.0 codes where one was needed. The rail had left droop, so the
  ratio followed the ceiling to 129 at code 203, and the 8-interval mean
  reached +4.4% before the chase brought the ceiling back to 125 (312 us).
- At ki 480 the same overshoot runs both ways. After the 10% step down the
  ceiling swung between 122 to 124 and 129 to 131 (codes 198, 201 and 203)
  about every 23 intervals, until 236 us at kp 96 (245 us) and 275 us at kp
  160 (282 us). The last excursion at kp 160 came from the proportional term
  alone. The state rested at 125.02 with the current inside the band, and a
  measurement step of 12 telemetry steps moved it by 0.03 code across the
  boundary to 124 and back, so the rail went to code 198 and back to 201
  with one interval at 121.5 A.

Every step at ki 288 settles (156 us at most, at kp 96), and all four misses
are at ki 384 or 480. The gains of Limit Loops and Budget Allocator (Tuning)
are placed for 27 telemetry steps per ceiling code and four intervals of
delay. At these boundaries one ceiling code moves the rail by one V-F point
and the current by 1.7 to 2.3% of the limit (60 to 90 telemetry steps), and
a rise is seen six passes after the ceiling that caused it. Meeting the
target at ki 384 and 480 therefore needs a change of the loop's rules or of
its documented gains, and we made neither.

Saturation and release
~~~~~~~~~~~~~~~~~~~~~~

The windup run holds each loop in saturation for 400 intervals and then
releases it.

- Sustained and burst loops, each with its limit at 40 W, below the power of
  the floors. Every core must sit at its floor, the
  allocation must report infeasible with ``ALLOC_INFEASIBLE`` and
  ``lm_irq`` raised, the loop's budget must sit exactly one margin below the
  floor sum and, for the sustained loop, the trim must hold.
- Rail 0's current loop with a 1 A limit and the hot cores' thermal loops
  with a 35 C limit, below ambient. Their ceilings must be 0 over the second
  half of the hold. The full run holds and releases the current loop at the
  documented gains and then at each of the four corners above, one after
  the other, so every corner starts from a warmer package.

On release the output must move in the first pass, which shows that no
stored integral is being unwound, and the step must settle as above. The
package loops must also keep the burst window under 1.05 times the burst
limit. The short run (``target_windup``) holds each loop for 100 intervals
and releases the package and thermal loops for 100, but releases the current
loop for 256, so that it is held to the 200 us settling with a late
excursion in view. Each gain pair of the current loop has rows of its own in
the reports of ``make limits`` and ``make windup``.

Metering
~~~~~~~~

The metering run covers idle, compute, vector-heavy, bursty and resonant
workloads and compares the package estimate of every interval with the
plant's true energy over 320 intervals per workload. The meter is programmed
from a bench characterization of the die, and its voltage law from the
bring-up routine of Thermal intake and power meter (Bring-up of the voltage
law), which runs on the compute workload before the measured runs and reads
only the block's registers. Calibration moves a rail's gain by its mean
telemetry difference shifted by ``cal_step_shift`` once per window,
so each window removes a fraction of about ``P / (g x 2^cal_step_shift)`` of
the rail's error, with ``P`` the rail power in nJ and ``g`` the gain in
2^-14 steps. Each workload is calibrated for the number of windows that
brings the slowest rail below 1% of its starting error.

Results
~~~~~~~

All figures are from the default size on seed 1. A dash marks a step that
did not settle within its phase. Every row is from the shipped RTL, with the
own drop programmed by the tests and the loop runs at 14 codes (Figures of
the shipped tree).

.. list-table::
   :header-rows: 1

   * - Figure
     - Requirement
     - Measured
     - Target
   * - stretch and throttle latency, worst over 512 crossings on every core
     - 2 and 3 cycles
     - 2 and 3 cycles, level-1 throttle 3, no timing failure
     - ``make latency``
   * - mean power after settling, sustained phases, worst
     - within 2%
     - 0.02%
     - ``make capping``
   * - settling, sustained limit down, up, idle to vector
     - within 200 us
     - 16, 18, 67 us
     - ``make capping``
   * - burst window peak, sustained phases
     - under 1.05 of the burst limit
     - 0.927
     - ``make capping``
   * - settling, burst phases (idle to vector, limit down, limit up)
     - within 200 us
     - 51, 32, 17 us
     - ``make capping``
   * - burst window peak, burst phases
     - under 1.05 of the burst limit
     - 1.001, 1.004, 1.001
     - ``make capping``
   * - mean power after settling, burst phases
     - within 2%
     - -0.03%, 0.00%, 0.01%
     - ``make capping``
   * - rail current, settling at 0.8 of demand, down, up
     - within 200 us
     - 159, 312 (missed), 26 us
     - ``make limits``
   * - rail current, mean after settling
     - within 2%
     - +0.62%, -0.51%, +0.26%
     - ``make limits``
   * - rail current at the gain corners, settling at 0.8 of demand, down, up
     - within 200 us
     - kp 96, ki 288: 156, 29, 27 us; kp 96, ki 480: 367 (missed),
       245 (missed), 31 us; kp 160, ki 288: 60, 27, 27 us; kp 160, ki 480:
       56, 282 (missed), 53 us
     - ``make limits``
   * - rail current at the gain corners, mean after settling, worst
     - within 2%
     - -0.95% (kp 160, ki 480, 10% up)
     - ``make limits``
   * - hot-core temperature, settling at 75 C, 70 C, 75 C
     - within 200 us
     - 45, 72, 25 us
     - ``make limits``
   * - hot-core temperature, mean after settling
     - 3 C below to 1 C above
     - 75.01, 69.99, 74.99 C
     - ``make limits``
   * - cool cores
     - keep their requests
     - kept, 55.7 C at most
     - ``make limits``
   * - emergency throttle while critical
     - every critical cycle
     - 9 crossings, 81,027 cycles, none missed
     - ``make limits``
   * - state held in saturation (sustained, burst, current, thermal)
     - bounded by the tracking clamp and range
     - exact in every loop
     - ``make windup``
   * - settling after release (sustained, burst, current, thermal)
     - within 200 us
     - 59 us, 51 us, 329 us (missed), 41 us
     - ``make windup``
   * - current release at the gain corners (kp 96 with ki 288 and 480, then
       kp 160 with ki 288 and 480)
     - within 200 us
     - 247 us (missed), 388 us (missed), 91 us, 299 us (missed)
     - ``make windup``
   * - mean current after release, documented gains and corners
     - within 2%
     - -0.72%, -0.65%, +0.89%, -0.42%, +0.46%
     - ``make windup``
   * - burst window peak after release (sustained, burst)
     - under 1.05 of the burst limit
     - 0.834, 1.001
     - ``make windup``
   * - highest 8-interval mean after release (sustained, burst, current)
     - none stated
     - 1.065, 1.068 and 1.024 times the limit, and 1.020, 1.035, 1.015 and
       1.027 for the current loop at the corners
     - ``make windup``
   * - metering, worst interval (compute, vector, bursty, resonant, idle)
     - within 3%
     - 0.19%, 0.12%, 1.58%, 2.46%, 0.18%
     - ``make metering``
   * - metering, mean error on idle
     - none stated
     - -0.13%
     - ``make metering``

The burst loop now holds interval power at a setpoint formed from the
headroom of its window (Limit Loops and Budget Allocator, Burst setpoint). It
used to act on the window itself, a pole of 32 intervals, and with the
documented gains the window then peaked at 1.635 of the burst limit and the
step to heavy work did not settle in 600 us. The figures above are from the
new rule with the documented gains, which the reference model follows.

Four changes to the limit loops close the current steps and the releases
(Limit Loops and Budget Allocator, Rise bound and Current loop):

- The package and current loops raise their output by at most ``ki`` times
  1/8 of the setpoint per pass. Before, the burst loop released from below
  the floors raised its budget by a whole package margin per pass, the
  8-interval mean reached 2.39 times the burst limit and the window 1.070 of
  it.
- The current loop acts on the lowest of its last three samples. On the
  vector workload every change of a rail's voltage code gives a jump of
  about 12 A, often over two telemetry windows, which the loop would
  integrate. That moves the voltage again and keeps a limit cycle going that
  pushes the 8-interval mean out of the band.
- The current loop's dead band reaches 1/64 of its limit below it and 1/128
  above, and a loop that left the band above the limit chases through it
  down to 1/256. Frequency increases wait while the rail is in droop, so a
  higher ceiling mostly raises the voltage and the current moves in steps of
  about 1.5 to 2.5% at each V-F point. Without a dead band the integrator
  crept across a point and back. Without the chase a current that drifted up
  at a fixed ceiling (leakage warming, guardband steps) was held at the band
  edge until the jump of the next voltage change took the mean out.
- A current loop more than a quarter of its limit below it approaches its
  band. It integrates half its distance to the lower band edge until it is
  inside the band, and then acts at its full gain again.

Before the approach, on the tree before the area and guardband changes,
``make limits`` met every current step at the four corners, the slowest in
73 us. With the earlier rules (lower of two samples, a dead band of 1/64
on both sides and no chase) the documented pair met every step, but kp 128
and ki 256 took 210 us after the 10% step down, and kp 64 and ki 512 or
kp 192 and ki 384 took 311 and 321 us after the 10% step up.

With these rules, on an earlier tree at 12 codes, ``make limits`` met every
current step at the documented gains and at the four corners, the slowest
in 159 us (kp 96, ki 288, 0.8 of demand). On this tree it misses four steps
at 14 codes with the own drop on (Results table) and three at 12 codes with
it off (Current, thermal and critical temperature). The current release of
``make windup`` misses at the documented gains (369 us on the earlier tree,
329 us on this one) and at three corners, and meets 200 us only at one
corner (kp 96 and ki 288 before, kp 160 and ki 288 now). The approach removed the
overshoot of the ceiling that came before. The ceiling now stops close to
the point that holds the limit, and the first 8-interval peak is 1.015 to
1.035 of the limit (``make windup`` on ``ff625c7``) against 1.030 to 1.088
before the approach. What remains is the drift.
The hold at 1 A follows the package phases, so the package cools for 400
intervals and then warms again after the release. With the documented gains
the rail current at a fixed ceiling rose from 3.5% below the limit to 0.8%
above it in 110 intervals. Core 0 of rail 0 stays at ratio 132 while the
ceiling sits at 143 to 146, so the rail is held in droop and the ceiling
sets only its voltage. Each time the drift carries the current out of the
band above, the chase steps the voltage down one point, and the interval of
that change carries about 12% more current, which moves an 8-interval mean
by about 1.5%. From the top of the band that mean leaves the 2% band, and
the last such step came after 360 us. A step that leaves the 8-interval
mean inside 2% would have to start with the current at most about 0.4% above
the limit and end at least 2% below it, so the band would have to be narrower
than one V-F point, and the loop would then move between two points. We did
not find a rule of this loop that avoids both while the drift lasts. The
ceiling, voltage and ratio history above comes from a run of the windup test
without the model and with a per-interval trace added to the test for the
run and not kept. It ran the approach started at the rise bound, which gave
the same 369 us in ``make windup``.

The idle error of earlier runs was calibration that had not converged. On an
idle rail of about 3.5 W a window removes about 5% of the gain error, and
96 intervals left most of the error of the previous workload. With the
calibration sized as above the worst idle interval is 0.18% off.

The resonant run moves every core between ratios 80 and 140 every six
intervals, so the rails swing by about 165 mV. The die's energy per event
rises faster than the square of the voltage, and with the pure square one
gain per rail left errors of opposite sign at the two ends, 3.93% in the
worst interval. The meter now scales dynamic energy by ``v² (1 + s (v -
vref))`` with the slope found by the bring-up routine, and the worst
resonant interval is 2.46% (``make metering``). The routine spends 1,296
intervals on the compute workload before the measured runs. It finds
slopes of 59 to 64 (2^-16 per code, about 0.18 to 0.20 per volt), with
``vref`` 187 to 189, and leaves a gain spread of -0.082% to 0.114% between
the two ratios, against 2.65% to 2.90% with the pure square. The slope is
below the plant's short-circuit share of 0.3 per volt, which the routine
never reads, and we did not analyse the difference. The plant's energy law
is unchanged.
The bursty run stays at one ratio and is within 1.6%.

Guardband and current steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make guardband`` runs the resonant-droop workload of each resonance (50,
100 and 150 MHz) at ratio 120, with every rail's PDN at that resonance, each
resonance as its own run (``make -j3 guardband`` runs three at once). For
each, a fixed run with the droop response and ``lm_agb`` off bisects the
static guardband of every rail at once, each rail on its own failures, for
the smallest one whose 200 intervals record no timing failure, and measures
that again. An adaptive run with the same workload and seed then enables the
droop response and ``lm_agb`` at the reset guardband of 12 codes, fused
maximum 0 and each rail's fused minimum from the characterization below.
It keeps the reset droop configuration of the register map: level 2
asserting 4 codes above need and releasing at 5, a throttle ramp step of 64
cycles, level 1 on Vnet asserting 3 codes and releasing 1 code below the
quiet code with a window of 32 cycles, and the reset configuration of
``lm_agb`` (window 16, step 1, hold 4, targets 16 and 32, quiet gap 16,
residency 224). After 600 intervals it measures 200 more.

The target is met when every rail's mean die voltage is at least 30 mV below
the fixed run's with no timing failure in the adaptive run. The same run
also bounds the cost on a trimmed rail between bursts. Each loop of the
workload starts with its burst of 128 cycles, and a rail counts as between
bursts from 384 cycles after the burst plus the throttle's ramp out of
level 2 (7 steps of the ramp step) to the end of the loop. A core of the
rail may be stretched or throttled in at most 5% of those rail cycles.
Zero is not reachable, because every sensor has 0.4 code rms of noise and
the rate target of ``lm_agb`` accepts some mitigations by design. The report
``build/reports/guardband.txt`` gives the die and regulator means, the
lowest die voltage, the shares of core cycles throttled and stretched and
the share of quiet rail cycles in a level per rail and resonance.

``make test`` and ``make guardband`` compare every run of the test with the
reference model in every cycle. Each test gives two verdicts:

- The exit code carries the checks of the runs. These are no timing failure
  in the adaptive run, the port checker's invariant and handshake checks in
  every run and its timing-failure check in every run that does not measure
  timing failures, the RTL assertions and the agents' protocol errors of
  every run, each run completing its measurement, and the model's
  agreement.
- The saving and the quiet share of each rail form the target verdict,
  printed as ``PASS guardband_100_target`` or ``FAIL guardband_100_target``.

``make guardband`` fails on either. In ``make test`` the short run gives
two results, ``top_guardband_short`` from its exit code and
``top_guardband_short_target`` from its target verdict, so the listed miss
of the target cannot hide a failed check of the runs.

``top_guardband_short`` passes. Its fixed run made 43.7 million model
checks and its adaptive run 27.7 million, with no mismatch, and the
adaptive run recorded no timing failure. ``top_guardband_short_target``
fails as listed (28.7 to 28.8 mV saved, 6.7% to 12.4% of the quiet rail
cycles in a level). With the model the short run took 113 s of CPU against
80 s without it, on a shared machine.

``top_guardband_ir_low`` fails as listed, on its timing-failure checks
alone (``make build/results/top_guardband_ir_low.res``). The resonant run
records no timing failure and leaves every rail at offset -5. At the switch
to the vector workload 13 core-cycles fail in the first 3 cycles of the
vector phase, and over its three windows every rail's offset rises to -3 in
two steps. The model made 31.1 million checks with no mismatch. The run took
21 s of CPU with the model against 14 s without it, on a shared machine.

Before the judged runs, each resonance characterizes the fused minimum of
every rail. This is the adaptive run with the fused minimum open (-40, so
the guardband of 12 codes is the bound), on the same die with a stimulus
seed 1000 above the judged one, at the short lengths below. Each interval
counts at the offset read at its start. A rail's fused minimum is one code
above the highest offset at which it recorded a timing failure, or the
lowest offset it reached if it recorded none. ``make guardband_minimum``
runs the characterization on its own.

The same run then measures three bounds at the short lengths of
``top_guardband_short`` (20 intervals to settle, 60 to measure and 300 to
adapt):

- (b0) the adaptive run with a bench response in the plant. Each core also
  applies both levels from the cycle the block registers its sensor code,
  with no vote and no pipeline. Level 2 stretches for at least the stretch
  hold, the throttle takes the larger level's setting at once and ramps
  down as the block's does, and level 1 is masked after 32 cycles below its
  release as the Fast path document masks it. The thresholds follow the
  Fast path document's formulas from the baselines, needs, acknowledged
  codes and current telemetry, read through the status registers once per
  interval, since level 1 on Vnet moves with every telemetry sample. This
  is the droop response without latency (edge 0), with the same references
  and margins, a bench experiment that the product RTL has no switch for.
- (b1) the same bench response run on the code of the cycle before, so it
  acts one cycle after the block registers the code (edge 1), one cycle
  ahead of the block's stretch at edge 2.
- (c) the smallest static guardband with the droop response on and
  ``lm_agb`` off, bisected for no timing failure as the fixed run is, with
  the adaptive run's thresholds. A rail in droop keeps its higher code until
  the droop ends, so this run does not wait for the rails to settle and
  measures the voltage they hold. It is the lowest voltage any setting of
  ``lm_agb`` could hold with these thresholds.

``lm_agb`` follows the product path's mitigations in (b0) and (b1) as well,
so those runs land on the same offset as (a), and the figure that tells
them apart is each rail's timing failures over the run. An adaptive run with
level 1 on need and both levels at the level-2 margins is reported beside
them and not judged.

A fourth part of ``make guardband`` runs the vector and compute workloads
at ratio 120 on the PDN at 100 MHz, with the reset droop margins, level-1
setting and ``lm_agb`` configuration and the adaptive run's fuses, for 100
intervals to adapt and 60 to measure. It reports the shares of core cycles
throttled and stretched per rail and is not judged.

``make current_step`` sets the clock generators to switch at the request and
steps every core from the idle workload to a scaled vector workload in one
cycle, at ratio 120 with the droop response on. It climbs in scale steps of
0.02, five steps at each, until one fails. The step is the current the cores
demand, measured on the bench copy at the rails' code, so the block's own
throttle does not shrink it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Requirement
     - Measured
     - Target
   * - guardband saved, die mean per rail, 50 / 100 / 150 MHz, reset
       level-1 setting (on Vnet)
     - at least 30 mV, no timing failure
     - 24.1 to 24.6 mV, 29.1 to 34.1 mV and 38.9 to 39.0 mV, missed at 50
       MHz and on two rails at 100 MHz, with no timing failure, 28.9% to
       33.0% of core cycles throttled and 16.6% to 27.1% of the quiet rail
       cycles with a core stretched or throttled (bound 5%)
     - ``make guardband``
   * - largest all-core current step covered, switching clock generators
     - none stated
     - 100.6 A per rail (402 A), 0.92 of the vector workload, and 0.94 fails
     - ``make current_step``

The earlier ``resonant`` workload swung at 107 MHz without a pause, so it
excited only the 100 MHz PDN, and at 50 MHz the fixed run needed 3 codes,
little more than the IR drop. It also left no quiet time for the adaptive
guardband to take back. The resonant-droop workloads excite each resonance
in turn. Without the droop response their bursts take the die 62 to 77 mV
below its mean, and the fixed run needs 12 codes at 50 MHz, 13 or 14 at
100 MHz and 15 at 150 MHz. A calculation of the PDN alone with the swing of
about 48 A per rail between the two profiles gives about 60 mV at every
resonance. The rest comes from the cycle-to-cycle noise of the cores' whole
event counts, which rings a higher resonance more because its band is
wider.

The figures below are from ``make guardband`` on ``ff625c7`` (Figures of
the shipped tree), run without the model, and are the same, to the last
digit, as in the round before the register stage. The resonance figures were first measured on
the block with the placement sweep's setting as the reset value, before the
clock-gate bank of the register file, before the tests programmed the own
drop and before the plant prescaled its activity counts, and none of those
changes moved them. Those runs programmed level 2 at 4/5 before it became
the reset. The cost runs take the reset margins, so their level-2 release
moved from 6 to 5 and their shares changed.

The characterization gave a fused minimum of -6 on every rail at every
resonance, with no timing failure at any offset it reached. The bounds of
each resonance, as die voltage saved against the fixed run (``make
guardband``, range over the four rails). No run recorded a timing failure,
and every adaptive run ended at offset -5 on every rail.

.. list-table::
   :header-rows: 1

   * - Resonance
     - Fixed guardband
     - (a) adaptive
     - (b0) bench response at edge 0
     - (b1) bench response at edge 1
     - (c) static, droop response on
     - Level 1 on need at level 2 (reported)
   * - 50 MHz
     - 12 codes
     - 24.1 to 24.6 mV
     - 23.7 to 23.9 mV
     - 23.7 to 23.8 mV
     - 42.9 to 43.0 mV at 0 codes
     - 24.1 to 24.3 mV
   * - 100 MHz
     - 13 or 14 codes
     - 29.1 to 34.1 mV
     - 28.7 to 33.7 mV
     - 28.6 to 33.6 mV
     - 47.8 to 52.8 mV at 0 codes
     - 29.1 to 34.1 mV
   * - 150 MHz
     - 15 codes
     - 38.9 to 39.0 mV
     - 38.5 to 38.6 mV
     - 38.5 to 39.2 mV
     - 57.6 to 57.7 mV at 0 codes
     - 38.9 to 39.0 mV

The shares of core cycles, over the same measurements:

.. list-table::
   :header-rows: 1

   * - Run
     - Throttled
     - Stretched
   * - (a) adaptive, resonant-droop, 50 / 100 / 150 MHz
     - 28.9% to 33.0%
     - 1.0% to 2.4%
   * - (a) between bursts, share of quiet rail cycles
     - 16.6% to 27.1% with any response
     - 0.8% to 1.9%
   * - (b0) bench response at edge 0
     - 25.8% to 28.2%
     - 0.9% to 1.3%
   * - (b1) bench response at edge 1
     - 26.3% to 41.5%
     - 0.9% to 1.8%
   * - (c) static, droop response on, at 0 codes
     - 100%
     - 100%
   * - vector workload, reset configuration, 100 MHz PDN
     - 14.9% to 18.2%, offset -2
     - 0.3% to 0.4%
   * - compute workload, reset configuration, 100 MHz PDN
     - 16.3% to 38.9%, offset -5
     - 0.3% to 1.2%

What the runs show:

- Level 1 on Vnet no longer holds a trimmed rail, and the adaptive run now
  trims exactly as far as the run with level 1 at the level-2 margins (-5
  codes, the same figures to within 0.4 mV). The offset stops where the quiet die,
  12 - 5 = 7 codes above need less the IR drop, reaches the level-2 release
  5 codes above need. A saving of 30 mV at 50 MHz needs 6 codes, which puts
  the quiet die inside the level-2 band.
- (b0) is 0.3 to 0.7 mV below (a) at every resonance. Since ``lm_agb``
  follows the product path in (b0) too, both land on offset -5 and the equal
  saving says nothing about latency. The placement sweep below compares the
  timing failures instead.
- (c) at 0 codes throttles and stretches every core in every cycle, so the
  rail sits in droop and keeps its code. It bounds nothing a working
  configuration could reach.
- A rail trimmed to -5 between bursts is not quiet. In 16.6% to 27.1% of
  the quiet rail cycles a core is stretched or throttled, against the 5%
  bound, and in 0.8% to 1.9% one is stretched, which only level 2 does.
  The stretches show level 2
  asserting between bursts at offset -5, and the throttle ramp after each
  (7 x 64 cycles) accounts for much of the rest. The ports do not tell a
  level-1 throttle from the ramp.
- At 150 MHz the adaptive run of the tree before the request freeze
  recorded 3 timing failures, two on rail 2 at cycles 130,052 and 130,053
  (core 18 the first) and one on rail 3 at cycle 221,728. The harness names
  only the first failing core, which is why all three were once given to
  core 18. We ran the 150 MHz resonance alone with its fixed codes,
  without the bounds and with the failure trace (``make
  build/reports/guardband_150.txt GUARDBAND_ARGS="+gb_fixed=15,15,15,15
  +gb_bounds=0 +gb_trace"``), which gives the same three failures. Each
  falls in the first or second cycle of a burst (loop cycles 0 and 1). The
  die voltage of the rail falls about 40 mV in that one cycle (936 to
  895 mV on rail 2, 927 to 888 mV on rail 3), and every sensor of the rail
  is below its level-1 and level-2 asserts in the same cycle. The code
  reaches the input flop one cycle later and the stretch output two cycles
  after that, so no response within the latency ceilings reaches those
  cycles. No level-1 mask started in the whole run, and no sensor stayed
  below its level-1 release for more than 6 cycles, so the transient
  window is not the cause. The cause is the static margin left at offset
  -5. ``lm_agb`` sees mitigations and never failures, so it trims a
  150 MHz rail as far as the others, and the bench opens the fused minimum
  to -40. The fast path has no fault to fix here. The run with level 1 on
  need at the level-2 margins recorded none at the same offset, and we have
  not traced why.
- The 150 MHz run of the shipped block, which freezes tracking from every
  regulator request to its acknowledge, recorded no timing failure, with
  every rail again at offset -5 and 38.9 to 39.0 mV saved. In a run alone
  with the failure trace, its sensors spent more cycles below their level-1 release (21,394 to 28,990
  core cycles per rail against 17,916 to 19,185), the longest run was 39
  cycles, and rail 0 masked level 1 twice, outside the bursts. The cause
  above is not removed by this, since no response within the ceilings
  reaches the first cycle of a burst, so a run with other baselines or
  another seed can record such failures again.

``make -j3 guardband_sweep`` characterizes where level 2 can be placed. It
runs on two dies other than the judged one, silicon seeds 11 and 12
(``+gb_die``), each with V-F tables and a meter fit characterized on that
die. For every resonance each die first searches its own fixed baseline as
the fixed run does. Each setting of level 2 (assert and release 1/2, 2/3,
3/4 and 4/5 codes above need) and of the throttle ramp step (64 and 16
cycles) then runs the adaptive loop three times: the product path alone,
and with the bench response at edge 0 and at edge 1 added in the plant.
Every run keeps the reset level-1 setting and ``lm_agb`` configuration and
the fused minimum open, and uses the short lengths (300 intervals to adapt
and 60 to measure). A ramp step of 32 cycles was not run. ``lm_agb``
follows the product path's mitigations in every run, so the three responses
trim to the same offset, within a code, and save the same voltage to within
1.3 mV. The measure is each rail's timing failures over the whole run,
while adapting and while measuring. The report ``build/reports/guardband_sweep.txt`` gives
them with the offset, the saving against the die's fixed baseline and the
shares of each response.

The sweep ran on the shipped block (Figures of the shipped tree), two runs at
a time, in 3,695 s.

In the table the failures are summed over the eight rails of both dies,
with the number of rails that failed in parentheses. The saving is the
product path's range over the eight rails, and so are the offset and the
shares (throttled and stretched of all core cycles, quiet of the rail cycles
between bursts). The report gives the shares of the bench responses too,
which add their own throttle and stretch to the block's.

.. list-table::
   :header-rows: 1

   * - Level 2, ramp step
     - Resonance
     - Timing failures, product / edge 1 / edge 0
     - Offset
     - Saved
     - Throttled
     - Stretched
     - Quiet
   * - 1/2, 64 cycles
     - 50 MHz
     - 1297 (8) / 512 (8) / 1 (1)
     - -8
     - 34.6 to 44.2 mV
     - 29.2 to 34.9%
     - 2.2 to 2.6%
     - 25.5 to 34.2%
   * - 1/2, 64 cycles
     - 100 MHz
     - 1703 (8) / 1365 (8) / 586 (8)
     - -8
     - 39.6 to 54.0 mV
     - 29.7 to 36.8%
     - 1.0 to 1.7%
     - 23.0 to 31.1%
   * - 1/2, 64 cycles
     - 150 MHz
     - 1776 (8) / 1788 (8) / 895 (8)
     - -8
     - 44.4 to 58.9 mV
     - 31.4 to 38.6%
     - 1.0 to 1.5%
     - 27.3 to 34.9%
   * - 1/2, 16 cycles
     - 50 MHz
     - 1401 (8) / 576 (8) / 0
     - -8
     - 35.0 to 44.7 mV
     - 12.3 to 19.4%
     - 2.8 to 4.1%
     - 13.5 to 27.5%
   * - 1/2, 16 cycles
     - 100 MHz
     - 1772 (8) / 1464 (8) / 591 (8)
     - -9 to -8
     - 40.0 to 54.7 mV
     - 10.5 to 18.6%
     - 2.0 to 2.9%
     - 1.0 to 26.1%
   * - 1/2, 16 cycles
     - 150 MHz
     - 1956 (8) / 1927 (8) / 952 (8)
     - -9 to -8
     - 43.7 to 59.5 mV
     - 10.6 to 19.8%
     - 1.8 to 2.7%
     - 0.0 to 26.7%
   * - 2/3, 64 cycles
     - 50 MHz
     - 362 (7) / 58 (5) / 0
     - -7
     - 29.5 to 39.2 mV
     - 30.5 to 36.6%
     - 2.0 to 2.9%
     - 26.4 to 35.8%
   * - 2/3, 64 cycles
     - 100 MHz
     - 516 (8) / 494 (8) / 141 (8)
     - -7
     - 34.5 to 49.3 mV
     - 29.3 to 36.6%
     - 1.2 to 1.8%
     - 25.9 to 33.4%
   * - 2/3, 64 cycles
     - 150 MHz
     - 911 (8) / 913 (8) / 452 (8)
     - -7
     - 39.6 to 54.1 mV
     - 30.4 to 39.7%
     - 0.9 to 1.5%
     - 27.2 to 39.9%
   * - 2/3, 16 cycles
     - 50 MHz
     - 408 (8) / 82 (7) / 0
     - -7
     - 30.0 to 39.9 mV
     - 13.9 to 18.9%
     - 3.0 to 4.0%
     - 21.7 to 27.5%
   * - 2/3, 16 cycles
     - 100 MHz
     - 605 (8) / 554 (8) / 142 (8)
     - -7
     - 35.1 to 49.7 mV
     - 13.5 to 18.9%
     - 2.3 to 3.0%
     - 18.9 to 27.8%
   * - 2/3, 16 cycles
     - 150 MHz
     - 1003 (8) / 982 (8) / 497 (8)
     - -8 to -7
     - 38.8 to 54.1 mV
     - 10.4 to 22.9%
     - 1.8 to 3.3%
     - 1.0 to 28.0%
   * - 3/4, 64 cycles
     - 50 MHz
     - 17 (2) / 0 / 0
     - -6
     - 24.6 to 34.3 mV
     - 30.3 to 37.2%
     - 2.3 to 2.9%
     - 26.7 to 35.2%
   * - 3/4, 64 cycles
     - 100 MHz
     - 36 (3) / 35 (3) / 4 (1)
     - -6
     - 29.7 to 44.3 mV
     - 31.7 to 39.6%
     - 1.2 to 1.8%
     - 27.3 to 37.8%
   * - 3/4, 64 cycles
     - 150 MHz
     - 142 (7) / 138 (6) / 83 (8)
     - -6
     - 34.5 to 49.2 mV
     - 32.5 to 41.4%
     - 1.1 to 1.8%
     - 27.5 to 36.6%
   * - 3/4, 16 cycles
     - 50 MHz
     - 20 (4) / 2 (1) / 0
     - -6
     - 25.1 to 34.8 mV
     - 14.9 to 21.9%
     - 3.2 to 4.3%
     - 24.0 to 27.9%
   * - 3/4, 16 cycles
     - 100 MHz
     - 54 (5) / 50 (5) / 11 (3)
     - -6
     - 30.0 to 44.7 mV
     - 15.4 to 23.5%
     - 2.5 to 3.4%
     - 21.1 to 27.1%
   * - 3/4, 16 cycles
     - 150 MHz
     - 166 (8) / 209 (7) / 87 (7)
     - -7 to -6
     - 34.9 to 49.6 mV
     - 14.2 to 21.2%
     - 2.2 to 3.0%
     - 14.2 to 30.0%
   * - 4/5, 64 cycles
     - 50 MHz
     - 0 / 0 / 0
     - -5
     - 18.8 to 28.5 mV
     - 25.8 to 29.8%
     - 1.6 to 2.3%
     - 5.7 to 13.4%
   * - 4/5, 64 cycles
     - 100 MHz
     - 0 / 0 / 0
     - -5
     - 23.8 to 38.4 mV
     - 25.2 to 28.5%
     - 0.9 to 1.2%
     - 3.3 to 14.6%
   * - 4/5, 64 cycles
     - 150 MHz
     - 3 (1) / 4 (2) / 2 (2)
     - -5
     - 28.6 to 43.3 mV
     - 26.0 to 29.7%
     - 0.8 to 1.1%
     - 6.7 to 16.2%
   * - 4/5, 16 cycles
     - 50 MHz
     - 0 / 0 / 0
     - -5
     - 19.1 to 28.9 mV
     - 10.8 to 13.7%
     - 2.4 to 3.1%
     - 2.8 to 7.2%
   * - 4/5, 16 cycles
     - 100 MHz
     - 1 (1) / 1 (1) / 0
     - -5
     - 25.1 to 38.8 mV
     - 11.2 to 16.3%
     - 2.0 to 2.6%
     - 3.7 to 25.2%
   * - 4/5, 16 cycles
     - 150 MHz
     - 3 (1) / 13 (1) / 6 (3)
     - -5
     - 30.0 to 44.5 mV
     - 11.4 to 23.4%
     - 1.8 to 3.3%
     - 4.3 to 27.4%

What the sweep shows:

- No setting that saves 30 mV on every rail of both dies has a clean
  edge-1 response. At 50 MHz those settings are 1/2 with either ramp step
  and 2/3 with a step of 16, where edge 1 records 512, 576 and 82
  failures. At 100 and 150 MHz edge 1 fails about as often as the product
  path at every setting below 4/5. Edge 1 is clean where the product path
  is not only at 3/4 with a step of 64 at 50 MHz (0 failures against 17),
  which saves 24.6 to 34.3 mV. The sweep gives no ground for the one-cycle
  level-2 path.
- At 50 MHz edge 0 is clean at every placement but 1/2 with a step of 64
  (one failure), also where the product path records 362 to 1,401
  failures. At 100 and 150 MHz even edge 0 fails at every setting that
  saves 30 mV on every rail, from 6 failures (4/5 with a ramp step of 16
  at 150 MHz) to 952. There the first droop is not caught by any response,
  so the static margin above need decides, as the fused minimum below does
  per rail.
- Only level 2 at 4/5 is close to clean on the product path, with 0, 0
  and 3 failures at 50, 100 and 150 MHz for a ramp step of 64 cycles (0, 1
  and 3 for 16). It saves 18.8 to 28.5, 23.8 to 38.4 and 28.6 to 43.3 mV,
  so these dies miss the target at 50 and 100 MHz and on some rails at
  150 MHz. Each code of level 2 below that moves the offset one code
  further and adds failures at every resonance.
- Counts of a few failures vary with the run's trajectory, since a bench
  response changes the activity and the noise that follow. At 4/5 with a
  ramp step of 16 at 150 MHz edge 1 recorded 13 failures and the product
  path 3.
- A ramp step of 16 cycles lowers the throttled share at 4/5 (10.8% to
  23.4% against 25.2% to 29.8%), raises the stretched share from 0.8% to
  2.3% to 1.8% to 3.3%, and gives no fewer failures.
- The quiet-rail share is above the 5% bound on some rails at every
  setting. At 4/5 it is 2.8% to 16.2% with a ramp step of 64 and up to
  27.4% with 16, and at 3/4 and below it reaches 39.9%.

We propose one setting for all three resonances, chosen from dies 11 and 12
alone: level 2 asserting 4 and releasing 5 codes above need, the reset
level-1 setting (on Vnet, -3/-1, W 32), a throttle ramp step of 64 cycles
with the reset throttle levels and stretch hold, and the reset ``lm_agb``
configuration (targets 16 and 32, residency 224). The rate and residency
were not swept. It has the fewest failures of the sweep, and each rail's
fused minimum from the characterization of its die holds the rails that
still fail one code up. This setting is the reset value of the register map
(``SNS_MARGIN`` 0x05FF04FD, ``DROOP_CTRL`` 0x00400872), and ``make
guardband`` judges it on the default die.

``make guardband_minimum`` runs the fused-minimum characterization of
``make guardband`` on its own. On the judged die, at level 2 4/5 and a ramp
step of 64 cycles, on stimulus seed 1001, the shipped block reached -6 on
every rail at every resonance with no timing failure, so every fused
minimum is -6 (``make guardband``). The block before the request freeze
recorded one failure on rail 3 at -5 at 150 MHz, which gave that rail -4,
and its judged run on seed 1 failed twice on rail 2, which that
characterization did not see.

On this seed every rail stepped to -6 for a while before it returned to -5,
so the minimum of a rail that never failed lies below the offset where the
loop settles and does not bind. A failure at the settled offset is rare
(one in a run of 360 intervals on the earlier block), so one
characterization run per resonance does not find every rail that needs a
higher minimum.

We swept the level-1 setting of the adaptive run with the bench options of
``make guardband`` (``GUARDBAND_ARGS`` in ``dv/tests/guardband.mk``).
``+l1_window=W`` and ``+l1_margins=SET/RELEASE`` replace the reset setting,
``+gb_fixed`` measures the fixed run at the codes its search found (15 at 150
MHz, 14, 13, 13 and 14 at 100 MHz, 12 at 50 MHz) without repeating the
search, and ``+gb_bounds=0`` skips the bounds. The savings measured this way
are within 0.1 mV of the searched runs. The sweep ran on an earlier build of
the tracking freeze over the whole of every regulator request (Design
review, TL-1), with the RTL that the block now ships but before the later
changes of the tree. On that build the reset setting recorded no timing
failure at any resonance, where the runs above had 3 at 150 MHz. No setting of the sweep records a timing
failure and none meets the target, since each misses 30 mV at 50 MHz and on
rails 1 and 2 at 100 MHz and each fails the quiet check on every rail. The
window changes nothing. W = 32, 64, 128 and 255 gave the same figures to the
last digit for each pair of margins at each resonance. Each cell gives the
die voltage saved, the share of core cycles throttled and the share of
quiet rail cycles with a core stretched or throttled, over the four rails.

.. list-table::
   :header-rows: 1

   * - Level-1 margins, W 32 to 255
     - 50 MHz
     - 100 MHz
     - 150 MHz
   * - -3/-1 (reset)
     - 24.2 to 24.6 mV, 30.5% to 33.0%, 17.6% to 27.1%
     - 29.1 to 34.1 mV, 28.9% to 32.0%, 16.6% to 20.4%
     - 38.9 to 39.0 mV, 31.3% to 32.3%, 18.0% to 23.4%
   * - -2/-1
     - 24.1 to 24.3 mV, 28.6% to 33.8%, 18.3% to 20.9%
     - 29.1 to 34.3 mV, 28.9% to 31.4%, 17.0% to 24.3%
     - 38.9 to 39.0 mV, 31.4% to 33.8%, 21.1% to 26.5%
   * - -4/-2
     - 24.2 to 24.3 mV, 28.9% to 32.7%, 17.0% to 19.1%
     - 29.1 to 34.1 mV, 29.2% to 31.6%, 18.4% to 22.5%
     - 38.9 to 39.0 mV, 29.5% to 33.3%, 18.4% to 21.5%

With ``+gb_trace`` the adaptive run follows each sensor's run below its
level-1 release, with the thresholds read once per interval as the bench
response reads them, and prints the rail's history before a timing failure.
At the reset setting a run reached 32 cycles only on rail 0, twice at 150
and at 100 MHz and once at 50 MHz, never in a burst or in the 384 cycles of
ringing after it. The longest runs of the other rails were 10 to 27 cycles.
The mask after W does not act in these runs, which is why W changes
nothing, and with no failure left there was no masked flag to trace.
In one-off runs ``top_level1_sag`` passed with W = 32, 64, 128 and 255
(the throttle ends 164, 196, 260 and 387 cycles after the assert) and with
margins -4/-2. With -2/-1 it failed its check that rail 0 is quiet before the sag, since level
1 already throttles it.

The same runs on the block before level 1 took a reference (level 1 at 8
and 10 codes above need, the earlier reset) gave 4.1 to 4.4, 9.1 to 15.2 and
18.9 to 19.3 mV, with 25.3% to 34.8% of core cycles throttled, and (b0)
within 1.6 mV of (a). With that setting the vector workload throttled every core in
every cycle at the reset configuration.

A climb of every core from ratio 40 to 140 under the compute workload with
switching clock generators records no timing failure, at bring-up and after
it (``top_stagger_switch``). A one-off run of the same climb with
``incr_spacing`` at 0 recorded none either, because that step is below the
covered figure above, so the test does not show that the pacing is needed.
In one-off runs under the vector workload at ratio 140 and 164 every rail
held level-1 droop at the reset guardband once seven of its cores ran, and
the last core of each rail stayed at ratio 40 for over a millisecond, since
an increase waits for the end of droop. ``top_stagger_switch`` therefore
uses the compute workload, and ``top_climb_vector`` runs the vector
workload with ``lm_agb`` on, whose residency rule steps the offset up once a
window until the droop ends. Its first runs found that the steps did not
reach the regulator. The rail waited in its increase queue for the end of
the droop, an offset step is not a change of targets, so the queue was not
abandoned, and the acknowledged code stayed at 204 while the offset rose
from -2 to the fused maximum of 16. ``lm_vfseq`` now abandons a queue held
by droop when ``Vreq`` rises, as the V-F sequencer document gives under
Increases under held droop. With that, ``top_climb_vector`` passes. Every
core was at ratio 140 by the sample 17,279 cycles after the request (bound
183,120) with the offset raised from -2 to 2, and at 164 within 5,168
cycles (bound 157,536), with no timing failure and no model mismatch.

``top_droop_freq_change`` injects each of its droops under a clock request on
rail 0 that reaches the new target. In a staggered climb the earlier requests
raise the thresholds only to the need of their step ratio, while the rail
already sits at the voltage of the target. In a one-off run at the reset
stagger the level-2 thresholds then lay 34 codes below the sensor codes, and
the pulse took about 11 codes (54 mV), so only the droop during the regulator
raise crossed. With ``incr_step`` at 0 the first request of a climb is the
whole climb, which is what the test had used before.

Synthesis and layout
--------------------

Synthesis uses the settings in ``syn/config.mk`` and the constraints in
``syn/constraints.sdc``. The clock is 1,876 ps. Every port is given 30% of
the period outside the block for both input and output, with minimum delays
taken from the fast corner (Layout, Constraints). ``rst_n`` and
``test_mode`` are false paths, because the first only enters the reset
synchronizer and the second is held low in mission mode. The fuse ports are
false paths as well, because their values are loaded before reset is
released and stay until the next power-up. ``vr_lm_alert`` is asynchronous,
and its path to the first synchronizer flop is bound to a quarter of the
period on the data path alone, with no hold check (Layout, Constraints).
Before placement the reset tree is not buffered, so ``syn/sta.tcl`` also
drops the recovery and removal checks and the paths through the
synchronized reset, and times data pins only. The figures carry no wire
load and no clock skew.

``make pnr`` takes the same RTL, constraints and flow settings through
floorplan, placement, clock-tree synthesis, routing and the final report.
Only the size defines change, through ``LM_SIZE_DEFINES`` in
``syn/config.mk``. We lay out 8 cores on 2 rails with 8-bit sensors and 16
events of 16 bits (``PNR_SIZE=8x2``), because the default size synthesized to
267,665 cells in ``make synth`` (Architecture, Area accounting), far past what routes in the
24 GB of the machine we lay out on. After placement the reset tree is buffered, so
``syn/pnr_sta.tcl`` keeps the recovery and removal checks and the paths
through the synchronized reset. It reports the setup and hold checks of the
clock-gate enable pins on their own. After routing the parasitics are
extracted once by OpenRCX, and both corners use them. Before the clock tree
the clock is ideal, and from the clock tree on its latencies are propagated.

``make resetx`` simulates the synthesized netlist with the ASAP7 cell models
of the flow installation in Icarus. Every flop keeps its initial X, and
after the reset sequence every output port and every register address of
``sw/lm_regs.h`` at the laid-out size is read and checked for X, with the
active copies of the configuration (``dv/gate/register_list.py``).
Verilator had not finished reading the primitive tables of those models at
this size after 20 minutes, so for ``make gatesim`` yosys reads the cell functions from the
liberty files, flattens the routed netlist into them and writes plain
Verilog. The clock gate's liberty function is a statetable that yosys does
not read, so its function is written in ``dv/gate/lm_gate_icg.v``.

Formal proofs
-------------

``make formal`` runs SymbiYosys on small wrappers in ``dv/formal`` and prints
one line per proof with its result, whether it is bounded, and its depth.
Anything other than PASS fails the target: a failed or undecided proof, an
error, a proof that runs past 480 s, or a missing tool. The wrappers use the
product RTL unchanged, hold reset in the first cycle only and drive every
other input freely except where an assumption is listed below.

Yosys reads immediate assertions and a clocked ``assert property`` of one
expression, but not implications or sequences. Each property is therefore
written twice, once as a one-expression assertion in the wrapper and once as
concurrent SVA in the bound checker, which every simulation runs.

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Engine
     - Depth
     - Time
   * - ``didt_order``
     - 4 x 1, 8 requesters
     - smtbmc, yices
     - unbounded, k-induction at depth 4
     - 10 s
   * - ``safe_log``
     - 4 x 1, 28 pending flags, 16 entries
     - smtbmc, bitwuzla
     - unbounded, k-induction at depth 2
     - 21 s
   * - ``didt_wait_n2``
     - 4 x 4, 2 requesters on rail 0, narrowed configuration
     - abc pdr
     - unbounded
     - 14 s
   * - ``vfseq_bmc``
     - 4 x 1, ports of rail 0, reset V-F table, timeouts of 3 cycles or less
     - smtbmc, bitwuzla
     - bounded from reset, depth 24
     - 371 s
   * - ``didt_wait_n2_bmc``
     - 4 x 4, 2 requesters on rail 0
     - smtbmc, bitwuzla
     - bounded, depth 18
     - 91 s
   * - ``didt_wait_n8_bmc``
     - 4 x 1, 8 requesters
     - smtbmc, bitwuzla
     - bounded, depth 14
     - 79 s

The times are from one run of ``make formal`` with two proofs at a time,
which took about 4 minutes in all, except ``vfseq_bmc``. Its time is the
CPU time of a run of its own on a shared machine at a load average of about
24 on 8 cores, which took 40 minutes of wall time, and we have not timed the
whole target with it. ``make formal-long`` runs ``vfseq_legal``, bounded
from a legal state, to depth 4 (278 s of CPU). On ``ff625c7``, with the
status register stage, it passed again to depth 4 in 314 s of wall time and
188 s of process time at a load average of about 19 on 8 cores.

After the di/dt wrapper took its credit lemmas, the five proofs other than
``vfseq_bmc`` were run again one at a time, at a load average of about 20
on 8 cores, and passed with the depths above: ``didt_order`` in 48 s,
``safe_log`` in 63 s, ``didt_wait_n2`` in 34 s, ``didt_wait_n2_bmc`` in
264 s and ``didt_wait_n8_bmc`` in 307 s of wall time, 243 s of CPU in all.
The credit lemmas are removed in each of those tasks. ``vfseq_bmc`` on the
new lemma file passed to depth 24 in 40 s of CPU (93 s of wall time) on its
own.

With the two regulator alert faults in the supervisor (28 pending flags at
4 x 1, the alert codes after the core codes) ``safe_log`` passed again in
7 s of wall time, and ``vfseq_bmc`` with the alert hold as one more free
input passed to depth 24 in 17 s, both run with ``make formal`` and
``FORMAL_PROOFS`` set to the one or two proofs.

Di/dt scheduler
~~~~~~~~~~~~~~~

The wrapper watches rail 0 at its ports and keeps its own view of the order.
Each requester holds the set of waiting requesters ahead of it. At entry that
set is every request already waiting and every lower index entering in the
same cycle, and a requester leaves every set in its first cycle not waiting.
This is a different form from the age matrix and from the checker's entry
stamps.

The size 4 x 4 passes the size check of ``lm_pkg`` but is not one of the
size points of the Makefile. It gives the smallest rail, with 2 requesters.

We assume one legal configuration, constant for the whole trace, that passes
every term of the apply check in Di/dt Wake Scheduler (Wait and bound). The
enables, the clear commands and every request are free in every cycle.

``didt_order`` proves the following in every cycle.

- At most one grant rises on the rail.
- A grant rises only after an enabled cycle in which its request was eligible
  and no waiting request was ahead of it.
- The oldest eligible request is granted whenever the scheduler is enabled
  and the tokens cover its cost.
- The bucket follows its formula, a grant never costs more than the tokens of
  its cycle, so the tokens never go below zero, and a grant rises only when
  the bucket held its cost.
- While an eligible request waits in an enabled cycle, the whole refill is
  kept, so no token is lost to the capacity.

The wait proofs check that no waiting request's count of enabled cycles goes
past the wait bound ``B``.

- ``didt_wait_n2`` is unbounded at 2 requesters, for every legal
  configuration with ``capacity`` at most 15, ``refill`` and both costs at
  most 7 and ``B`` at most 31. Without the last term of the apply check it
  fails in 7 cycles, so the proof depends on that term as it should.
- ``didt_wait_n2_bmc`` and ``didt_wait_n8_bmc`` take the full 8-bit and
  10-bit ranges but are bounded. A request enters at the earliest in cycle 2
  after reset, so depth 18 searches every legal configuration with ``B`` up
  to 15 at 2 requesters, and depth 14 every one with ``B`` up to 11 at 8
  requesters. This includes the worst case of the apply check, with every
  requester raised at once into the empty bucket that reset leaves.

``didt_order`` runs at 4 x 1, so it proves the token budget (no grant
costs more than the bucket holds) for the 8 requesters of a full rail with
every legal configuration, unbounded. For the wait bound at 8 requesters we
have no unbounded result.

- abc pdr on the full legal ranges (``lm_didt.sby`` task ``wait_n8``) was
  at frame 12 after 20 minutes and was stopped. At 2 requesters with the
  full ranges (task ``wait_n2_full``) it was at frame 7 when it timed out
  after 10 minutes. The largest requester count that finishes in ten
  minutes is therefore 2, with the narrowed ranges of ``didt_wait_n2``.
- The deepest bounded run at 8 requesters from reset is depth 14
  (``didt_wait_n8_bmc``). A run to depth 40 had not finished step 14
  after 25 minutes on the shared machine.
- Task ``wait_n8_ind`` adds two lemmas for k-induction. For a request
  waiting in an enabled cycle with ``a`` requests ahead, ``n`` the count of
  the cycle and ``T`` the tokens, the slack ``s = B - L + 1 - n`` must cover
  ``a`` grant cycles (``s >= a``) and ``refill * s >= (a + 1) * C - T``.
  The base case passed to depth 3, and the induction step, with products
  of two free terms, had not finished after 28 minutes, so the lemmas are
  not proved.
- Task ``wait_n4`` is ``didt_wait_n2`` at 4 x 2, with 4 requesters and the
  same narrowed ranges. abc pdr was at frame 17 when it timed out after
  600 s, so 4 requesters do not finish in ten minutes even with the
  narrowed ranges. Task ``wait_n4_full`` takes the full ranges and was not
  run.
- Task ``wait_n8_credit`` replaces the count by a credit, so that no lemma
  multiplies two free terms. The credit of a waiting request starts at
  ``refill * (B - L)`` in its first counted cycle and falls by ``refill`` in
  each further one, and the wrapper keeps it as a running sum. With ``a``
  requests ahead, ``T`` the tokens and ``C`` the larger cost, the lemmas
  are ``credit >= (a + 1) * C - T`` and ``credit >= refill * (a - 1) + 1``,
  together with the count of a request being nonzero exactly when it waited
  in an enabled cycle before, the bucket being empty and no request held in
  the first cycle after reset, ``T >= C`` whenever ``refill >= C``, and
  ``refill * (B - L) >= refill * N``. The products left have a factor of at
  most 4 bits. The property is the wait bound in credit form, ``credit >=
  1 - refill``, which for a credit of ``refill * (B - L + 1 - n)`` is the
  same as ``n <= B - 1``. That equivalence is arithmetic on the wrapper's
  own counters and is argued here, not proved by the tool. An induction on
  ``credit == refill * (B - L + 1 - n)`` alone did not finish in 4 minutes
  with bitwuzla. The first two runs found induction counterexamples from
  unreachable states (a request waiting in the first cycle after reset, a
  nonzero count for a request that was not waiting), which the two lemmas
  on the count and on the first cycle now exclude. The third run passed
  the base case and left the induction step at depth 2 undecided after
  840 s.

These tasks are not in ``make formal`` or ``make formal-long``.

Supervisor log
~~~~~~~~~~~~~~

The wrapper joins ``lm_safe_pick`` and ``lm_safe_log`` as ``lm_safe`` does and
drives the raises, enable, stamp, pop and overflow clear freely. Any pattern
of raises is allowed, which is more than ``lm_safe_record`` can produce. A
flag is owed from the cycle after its raise until it is taken, and a raise
while it is owed merges into that entry, except in the cycle in which it is
taken (Supervision, Fault log). The log is compared with a ring buffer with a
head pointer.

``safe_log`` proves the following in every cycle.

- The pick register holds the lowest owed flag by code and index after every
  enabled cycle and holds its value after a disabled one, so each raise is
  written once unless merged.
- Every write either enters the log or steps the drop count, never both.
- ``log_count`` equals the ring's count.
- ``log_head`` equals the ring's oldest entry, or zero when empty, so entries
  leave in the order they were written and none is lost or repeated.
- ``log_overflow`` and ``log_drop`` follow the ring's drops, saturation at
  0xFFFF and the clear.

Sequencer invariant
~~~~~~~~~~~~~~~~~~~

The wrapper states the invariant of the Sequencer document on the ports of
``lm_vfseq`` at 4 x 1, so that the property and its environment stay valid
when the unit's internals change. It keeps its own regulator and
clock-generator agents. An acknowledge is assumed only where the Interface
document (Handshakes) allows one: a one-cycle pulse, at most one per
transfer, from the cycle after the request rises. A rail's code is known from
its first acknowledge and a core's ratio from its own first one. The safe code
is the lower of the last acknowledged code and the code of an open request,
a core's exposure is the larger of its ratio and the ratio of an open
request, and fmax is taken from the committed table with the fused offset.
For every core the wrapper asserts

- ``a_invariant``: while the rail's code and the core's ratio are known, the
  exposure is at most fmax of the safe code,
- ``a_invariant_open``: while the rail's code is known, the ratio of an open
  request is at most fmax of the safe code, also for a core whose ratio is
  not known yet. Induction needs this form.

The configuration and the fuses are constant over the trace and pass apply
checks 1 and 16 to 19. Within that the tables, guardband, code range, boot
and fail-safe codes, timeouts and fused offsets are free. Targets, forces,
the adaptive offset, ticks, droop, need, the supervisor's rail input and the
acknowledge timing are free in every cycle, so an acknowledge can come at
once, late or never. A table committed after bring-up is not covered.

Every reference to the unit's internals is in ``lm_vfseq_formal_lemmas.sv``
and in the port list that connects it, so only these need redoing when the
internals change. The lemmas are grouped by the state they name.

- Handshakes: the state and registered acknowledge of each
  ``lm_vfseq_hs`` against the wrapper's agents (the rise state is exactly
  the first request cycle, the registered acknowledge is the agent's pulse
  of the cycle before), and the unit's known code and ratios against the
  agents' own.
- Rail states: which states may hold a regulator transfer open, know the
  code, or carry the regulator fault, and the settle count.
- Table in use: the sequencer's own copy equals the committed table. This
  group and the table of the first lookup engine are the ones to change when
  the table in use comes from ``lm_regs``.
- Lookup results: every finished job of the two engines of
  ``lm_vfseq_plan`` holds the lookup of its own key, against a need and
  fmax lookup written in the lemma file from this document.
- Increase path: the step ratios latched for an increase are at most fmax
  of the safe code.

- ``vfseq_bmc`` (``make formal``) runs from reset with every table at its
  reset values and both timeouts at 3 cycles or less, to depth 24 (371 s of CPU).
- ``vfseq_legal`` (``make formal-long``) starts from an arbitrary legal
  state instead of reset, with every table and timeout free. The state
  passes every lemma and both invariants, and the rail is idle at a step
  boundary with no transfer open, no fault, both lookup engines between
  searches and no step ratios latched. The targets, the maximum trees, the
  stagger queue and every counter start free, and the settle windows of the
  rail must flush them before they are used. The lemmas are asserted in
  every later cycle as well. It passes to depth 4, that is 4 cycles from
  the legal state, in 278 s of CPU (650 s of wall time at a load average of
  about 20 on 8 cores). A first run without the rail-state group failed at
  step 3 from an idle rail whose code was not known, which bring-up never
  leaves, so that group was put back from the lemmas of the earlier
  sequencer. The earlier sequencer reached depth 7 in about 10 minutes of
  CPU, and deeper runs on the current one were not made.
- No unbounded proof was attempted on the current sequencer. The earlier
  k-induction at depth 12 failed on a lemma of an earlier stage, and the
  lemmas above do not yet tie the targets, the maximum trees and the
  stagger queue to the exposures, which an induction step would need.

Lemmas and twins
~~~~~~~~~~~~~~~~

To close the induction, the wrappers also assert lemmas that tie their models
to the design flops: the order sets against the age matrix (with order
totality and transitivity), the owed flags against the pending flags, and
each log entry against the ring. The lemmas are proved together with the
properties.

.. list-table::
   :header-rows: 1

   * - Wrapper assertion
     - Concurrent twin
   * - ``a_one_grant``, ``a_oldest_first``, ``a_oldest_served``
     - ``lm_didt_chk``: ``a_one_grant``, ``a_oldest_first``,
       ``a_oldest_served``
   * - ``a_tokens_step``, ``a_tokens_floor``, ``a_grant_cost``
     - ``lm_didt_chk``: ``a_tokens_step``, ``a_tokens_spent``,
       ``a_grant_tokens``
   * - ``a_tokens_kept``
     - ``lm_didt_chk``: ``a_tokens_kept`` (new)
   * - ``a_wait_bound``
     - ``lm_didt_chk``: ``a_wait_bound``
   * - ``a_invariant``, ``a_invariant_open`` (sequencer)
     - ``lm_vfseq_chk``: ``a_clk_invariant``, ``a_clk_invariant_open`` (new)
   * - ``a_pick_order``
     - ``lm_safe_pick_chk``: ``a_pick_lowest``, ``a_pick_hold``,
       ``a_pending_*``
   * - ``a_count_conserved``, ``a_head_order``
     - ``lm_safe_chk``: ``a_count_step``, ``a_head_order`` (new, with its own
       ring)
   * - ``a_write_accounted``, ``a_drop_pulse``, ``a_overflow_count``
     - ``lm_safe_chk``: ``a_write_accounted`` (new), ``a_drop_full``,
       ``a_overflow_*``

With the new twins in place, ``didt_min``, ``didt_default``, ``didt_wide1``,
``safe_min``, ``safe_default`` and ``safe_max`` pass.

To see that the proofs can fail, we ran them on copies of the RTL with one
line changed each. A bucket that grants one token short left ``didt_order``
undecided, an age matrix that ordered entries of one cycle wrongly failed it,
and an overflow counter that wraps left ``safe_log`` undecided. The target
counts each of these as a failure.

Not proved
~~~~~~~~~~

- The wait bound at 8 requesters past depth 14, at 2 requesters outside the
  narrowed ranges past depth 18, and across an apply that changes the
  configuration.
- A reset after the first cycle.
- The di/dt status (worst wait, grant count, violation flag), and the
  supervisor's records, raises and fail-safe outputs.
- The sequencer's invariant without a bound. From reset it is checked to
  depth 24 on the reset table with timeouts of 3 cycles or less, and from an
  idle legal state to depth 4 with every table and timeout free. A
  table committed after bring-up is not covered.
- Any size other than those in the table.

Tool notes
~~~~~~~~~~

``read_slang`` drops the ``anyconst`` attribute and knows neither
``$anyconst`` nor ``$onehot0``. The di/dt configuration is therefore an input
held by an assumption on its own history, and one-hot checks are written as
``(x & (x - 1)) == 0``. SymbiYosys takes the paths under ``[files]`` from its
working directory, so ``dv/formal/run.py`` starts it next to the ``.sby``
file.

Mutants
-------

``dv/mutants/table.csv`` holds one-line faults drawn with ``shuf`` over the
units, half in control logic, eight rows for each unit and twelve for snsif.
Rows whose lines are gone are moved to ``dropped.csv`` and a replacement is
drawn for their unit. ``make mutants`` applies each row to a copy and runs
its catching test. A survivor gets a new test or an equivalence proof by eqy,
recorded in the table, and at most two rows are waived with a reason.

Row 94 loaded the package margin of ``lm_limit`` in every busy step but step
1, and it survived because the configuration changes only at a tick. The
margin now loads at an apply and in the first cycle after reset, which is
when the configuration can change, so the line is gone. The 27 limit unit
tests, ``target_limits``, ``model_randcfg``, ``model_randcfg_seed2`` and
``model_pipeline`` pass with the change. Row 94 moved to ``dropped.csv``,
and row 107 was drawn for ``lm_limit`` in its place.

The V-F tables then left the configuration set of ``lm_regs``, and the line
of row 49 (the reset ratio of a table point) went with them. Row 49 moved
to ``dropped.csv`` and row 108 was drawn for ``lm_regs``. It survived
``regs_access_default``, the draw's default test, and ``regs_apply_default``
kills it, since that test applies configurations that fail one
release-margin check at a time. Row 85's text now also stands on a reset
line, so the row names its new line number.

The own-drop estimate (``lm_snsif_own``) and the rail hold of ``lm_snsif``
were added after the first draw, and no snsif row lay on them. We raised the
share of snsif from 8 to 12 and drew the four new rows with the draw kept to
those lines, two in ``lm_snsif_own.sv`` and two in the rail hold section of
``lm_snsif.sv``. Each has ``snsif_default`` as its catching test, the first
test of the unit, and each is killed by it. Row 110 needs more than one rail,
so it keeps the default size.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Failure seen
   * - 109
     - ``lm_snsif_own.sv:167``
     - the estimate store is written in every cycle except its write cycles
     - ``own_drop`` against the model, in the own-drop scenario
   * - 110
     - ``lm_snsif_own.sv:83``
     - the read pass stays on rail 0
     - ``own_drop`` against the model on the cores of rail 1
   * - 111
     - ``lm_snsif.sv:204``
     - a request that Vmodel has reached is never late
     - checker ``a_mask_hold_rule``
   * - 112
     - ``lm_snsif.sv:213``
     - a regulator fault alone no longer freezes tracking
     - checker ``a_mask_hold_within_track_hold``

Rows 111 and 112 stop at a checker assertion. We also ran both mutants with
assertion failures made non-fatal (``TB_NO_FATAL``), and the testbench then
fails them on its own checks. Row 111 raises level-1 flags on a rail held by
a late request (``hold`` scenario and level-1 flags against the model), and
row 112 moves the baselines of a rail in regulator fault (``hold`` and
``dead_ramp`` scenarios and baselines against the model). With row 111 in
place the ``dead_ramp`` check that a late request masks level 1 on Vnet
still passed, so that check alone is weak against this fault. The
transient-window mask may already cover those cycles, which was not
checked further.

The eight rows of ``lm_valert`` were drawn when its unit tests first passed,
with ``valert_default`` as the catching test. Row 113 moved to ``dropped.csv``
when its line went with the change of the fault causes to the timer value
before the tick's step. Row 128, drawn on the merged tree in its place, makes
the published caps need both the trip and the hold. Row 118 takes the
subtracting branch for a step equal to the rail maximum, and eqy proves it
equivalent at 4 x 1. ``make mutants UNITS=valert`` killed the other seven.

Mutant results
~~~~~~~~~~~~~~

``make mutants`` ran every row with two jobs after the four snsif rows were
added, and it passed: 92 rows, 82 killed, 8 proved equivalent and 2 waived.
It took 22 minutes on the shared machine. ``make mutants UNITS=snsif`` alone
gave 11 killed and row 76 proved equivalent.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Rows
     - Which
   * - killed
     - 82
     -
   * - proved equivalent by eqy (sat, depth 10)
     - 8
     - 17, 33, 56, 58, 76, 78, 84, 91
   * - waived as equivalent by reasoning
     - 2
     - 45, 107
   * - survived, no build, time-out
     - 0
     -

Row 33 is proved with ``keep_sum`` left out of the match as well as the
margin the line assigns, because the two branches of its select agree only
through that sum. The same proof fails with the constant changed to 2, which
is not equivalent.

Rows 45 and 107 are the two waivers allowed. Row 45 feeds unused items into
the allocator pipeline in its wait states, so it costs power but changes no
output, and eqy matches the pipeline flops it changes. Row 107 moves the rail
counters and the running maximum of ``lm_limit`` outside the thermal issues,
and each is set again before an update reads it. All nine limit tests at
4 x 1 and ``limit_random`` and ``limit_early`` at 32 x 4 pass with it. It
would show at the ports of ``lm_limit`` if the configuration changed within
a pass, so no proof at those ports can hold.

Clock-gate restructures
~~~~~~~~~~~~~~~~~~~~~~~

Four commits moved flops of ``lm_therm``, ``lm_pmeter`` and ``lm_alloc``
from hold multiplexers to clock gates. eqy cannot match a gated flop to an
enabled one, so ``dv/mutants/restructure.py`` compares each unit, or the
module that a commit changed, at its ports before and after the commit
instead (Mutation testing, Clock-gate restructures). A fifth commit moved the
per-element gates of ``lm_regs_cfg_write`` from hand-written
``lm_clk_gate`` instances to ``lm_clk_gate_bank``, with the same enables and
the same flops behind each gate. It changes that module alone, so the module
is compared instead of ``lm_regs``. A sixth commit gives the request code of
``lm_vfseq_plan`` a shallower structure for timing and moves no flop, and
the same script compares that module.

.. list-table::
   :header-rows: 1

   * - Commit
     - Unit
     - Result
   * - ``17d1100``
     - ``lm_therm``
     - proved, unbounded from reset, at 4 x 1 in 21 minutes
   * - ``50c24f2``
     - ``lm_pmeter`` calibration
     - proved at ``lm_pmeter_cal``, unbounded from reset, at 4 x 2 (10 s),
       32 x 4 (25 s) and 64 x 8 (78 s)
   * - ``d29a9d7``
     - ``lm_alloc``
     - proved, unbounded from reset, at 4 x 1 (17 s), 32 x 4 (43 s) and
       64 x 8 (199 s)
   * - ``64ca92e``
     - ``lm_pmeter`` post, MAC and hold stages
     - not proved. ``lm_pmeter_mac`` alone is proved, unbounded from reset,
       at 4 x 1 (4 s), 32 x 4 (7 s) and 64 x 8 (12 s)
   * - ``a82f1b8``
     - ``lm_regs_cfg_write``
     - proved, unbounded from reset with ``abc scorr; pdr``, at 4 x 1
       (20 s), 32 x 4 (108 s) and 64 x 8 (282 s)
   * - ``2b0ea07``
     - ``lm_vfseq_plan`` request code
     - proved, unbounded from reset with ``abc scorr; pdr``, at 8 x 2
       (8 s), 32 x 4 (12 s) and 64 x 8 (10 s)

The small sizes set ``-DLM_SENSOR_W=6 -DLM_NUM_EVENTS=8 -DLM_ACT_W=8``,
32 x 4 is the default size, 64 x 8 sets only the core and rail counts, and
8 x 2 is the laid-out size (Layout).
The times are wall-clock times on a loaded machine.

The ``lm_regs_cfg_write`` proofs start every flop at its reset value
(``--reset-start``), so abc can pair the flops of the two versions before
``pdr`` runs. ``abc pdr`` alone stopped at a 15-minute limit on the module at
4 x 1, and so did both engines on the whole of ``lm_regs``. A copy of the
change with the coefficient gates selected by the 6-bit entry index instead
of the 4-bit event index fails at step 2.

On ``lm_pmeter`` and ``lm_alloc`` abc did not finish. ``abc pdr`` stopped at
a 40-minute limit on ``lm_pmeter`` for ``50c24f2`` and at frame 40 in 15
minutes for ``64ca92e``, and on ``lm_alloc`` after 18 minutes. ``abc scorr;
pdr`` from the reset state reached frames 30, 25 and 90 in 14 to 15 minutes.
None of these runs found a counterexample. ``scorr`` pairs only flops that
are equal in every reachable state, and some flops of these units are not. A
stage gate held open for reset in the cycle after it can load data flops
that the earlier version holds, and the ``lm_alloc`` stage flops have no
reset.

The ``lm_pmeter_cal``, ``lm_pmeter_mac`` and ``lm_alloc`` proofs give the
solver the flop correspondence instead (``--lemmas``, with ``smtbmc`` and one
induction step). Every flop pair is asserted equal, and every flop with a
reset is asserted at its reset value while the gate reset is high. The data
flops that a gate held open for reset can load, and the ``lm_alloc`` stage
flops, are asserted equal only while the valid flag of their stage is set.
The lemmas are assertions, so a wrong one fails the proof. The ``lm_alloc``
and ``lm_pmeter_mac`` proofs also treat each multiplier as a free function
of its operands (``--mul-function``). Without it ``smtbmc`` has to compare
the multipliers of the two versions bit by bit, and it did not finish
within 10 minutes on ``lm_alloc`` or within a 350-second limit on
``lm_pmeter_mac`` at 4 x 1.

``50c24f2`` changes ``lm_pmeter`` only by connecting ``test_mode`` and
``gate_reset`` to ``lm_pmeter_cal``, so the module is compared, with
``gate_reset`` and ``start_q`` driven from flops as ``lm_pmeter`` drives
them. The new difference-sum gates clear a rail on ``start_q`` even when a
write to that rail falls in the same cycle. That is safe only because the
tick before ``start_q`` empties the pipeline, and the proof asserts it. With
``start_q`` left free, a rail write in the cycle of ``start_q`` is reached at
step 6, so the driver from the tick is needed. At 4 x 1 the module cannot be
compared at its ports, because with the walk idle ``mul_left`` and
``mul_right`` read rail 1 of a one-rail array, an undefined value that
``lm_pmeter`` samples only with ``mul_load``. It is proved at 4 x 2 instead.

``64ca92e`` also makes the core powers of ``lm_pmeter_post`` a shift
register. Until a pass has written every core, the shift register holds
other values than the indexed array before it, so the module's
``core_power_q`` output differs between the versions within a pass and no
flop correspondence covers it. The two agree only where ``lm_pmeter``
publishes the record after a full pass. The post stages and the gate of the
published record therefore have to be proved on the whole unit, with an
invariant that relates the shift register to the array through the number
of cores written in the pass, and that proof was not attempted.

Copies of the changes with a fault fail from reset, on the ports or on a
flop pair or invariant that no longer holds:

.. list-table::
   :header-rows: 1

   * - Module
     - Fault
     - Fails at
   * - ``lm_therm``
     - empty pass taken out of the flag gates' enable
     - step 13
   * - ``lm_pmeter_cal``
     - ``start_q`` taken out of the difference-sum clear
     - step 7
   * - ``lm_pmeter_cal``
     - stage 3 gate opened by the stage 1 valid flag
     - step 5
   * - ``lm_pmeter_mac``
     - accumulator gate opened by the count valid flag
     - step 7
   * - ``lm_alloc``
     - floor limit taken as the larger of floor and cap
     - step 4
   * - ``lm_alloc``
     - target zeros at the gate reset left out
     - step 2
   * - ``lm_vfseq_plan``
     - request above ``vmax`` taken as ``vmax`` instead of the larger of
       ``vmax`` and the registered terms
     - step 7

The post stages and published record of ``lm_pmeter`` are covered by the
unit, top-level and reference-model tests only.

Splits and renames
~~~~~~~~~~~~~~~~~~

A change that only moves logic into new submodules or renames local signals
is compared with eqy against an earlier commit by
``dv/mutants/compare.py``. Both versions are read with ``read_slang`` and
flattened, the clock gate is a black box, and the ``sat`` strategy proves
every partition by induction to depth 10. eqy pairs the nets of the two
versions by name. A renamed flop is paired through a ``gate-match`` line,
because a flop that is left unpaired inside a partition starts from any
value, and the induction fails on one that holds state for longer than the
depth. After a split, a net has one name in the old
version and several in the new one, one per level of hierarchy, and eqy
refuses a net with two matches. With ``--purge`` every net keeps a single
name after flattening, and one ``gate-match`` line takes the new instance
out of the names:

.. code-block:: text

    python3 dv/mutants/compare.py 8cc9f03 regs --purge \
      --match 'gate-match /(.*)u_(sense|power|vf)\.(.*)/ \1\3' \
      --defs "-DLM_NUM_CORES=8 -DLM_NUM_RAILS=2 -DLM_SENSOR_W=8 \
      -DLM_NUM_EVENTS=16 -DLM_ACT_W=16"

.. list-table::
   :header-rows: 1

   * - Change
     - Compared
     - Result at 8 x 2
   * - split of ``lm_regs_cfg_write`` into three submodules
     - ``lm_regs_cfg_write`` with ``--purge``
     - proved, 722 partitions, 81 s
   * - split of ``lm_regs_cfg_write`` into three submodules
     - ``lm_regs`` with ``--purge``
     - proved, 3,365 partitions, 604 s
   * - whole-word local names in ``lm_snsif`` and ``lm_snsif_own``
     - ``lm_snsif``, nine renamed nets paired
     - proved, 2,948 partitions, 254 s
   * - ``lm_vfseq_step`` split out of ``lm_vfseq_rail``, whole-word local
       names in ``rtl/vfseq``
     - ``lm_vfseq`` against ``ff625c7`` with ``--single-partition``,
       renamed nets from ``dv/mutants/renames/vfseq_split.txt``
     - proved by induction to depth 5, 343 s

The ``lm_vfseq`` comparison cuts the miter only at the ports, because a
net that crosses into the new module has a name on each side and eqy's
partitions cut at both names failed falsely on ``adopt``. A copy whose
settle count in ``lm_vfseq_step`` adds 0 instead of 1 fails the same
comparison, with its one partition unproved. Every other
comparison is against ``8cc9f03``. All ran at ``-DLM_NUM_CORES=8
-DLM_NUM_RAILS=2 -DLM_SENSOR_W=8 -DLM_NUM_EVENTS=16 -DLM_ACT_W=16``, with
two jobs on a loaded machine. A copy of the split that loads the warning
release level from the high release field fails on the partition of those
shadow bits. A copy that clocks the own-drop gates from the rail-gain word
stops at the partition step, because the old gate clock is left without a
driver, and eqy reports that as an error. No comparison was run at another
size.

Coverage
--------

``make coverage`` builds a coverage version of every testbench of ``make
test`` under ``build/cov``, with Verilator's line and user coverage
(``--coverage-line --coverage-user``). It then runs the whole test list of
``make test`` on them with the same seeds and plusargs, merges the data with
``verilator_coverage`` and prints line, branch and cover-point figures per
unit. The builds are kept, so a second run only rebuilds what changed. Each
binary writes its data from the final block of a small module bound into its
top (``dv/coverage``), and each test gets a data file of its own.

The runs are spread over ``COV_JOBS`` parallel jobs, 8 by default, in the
two passes of ``make test``: the lm_top and model binaries first, then the
tests with the long target runs at the head. Since every test writes its own
file, the split needs no bookkeeping, and ``verilator_coverage --write``
merges the files at the end. The construction code of the coverage builds is
compiled without optimization (``VL_OPT_SLOW=-O0``). At the default size it
holds the table of coverage points of lm_top as one function of about 6,500
calls, on which g++ at ``-O1`` was still busy after 21 minutes, and which
runs once per test. The di/dt unit model at 64 x 1 is compiled at ``-O0``
throughout in the coverage build, because g++ at ``-O1`` had not finished
its one file after 37 minutes of CPU.

We count the product RTL only, which is ``rtl/*/*.sv`` without the checkers
and binds. The testbench wrappers and the checkers are left out.

- A line is a source line inside a statement block, a case item or a branch
  arm of Verilator's line coverage. It is hit when any instance, at any size,
  ran it in any test.
- A branch is one arm of an ``if`` (the empty ``else`` included) or of a
  ``?:``, at one source position. All instances are counted together.
- Toggle, expression and state coverage are not counted. A continuous
  assignment without ``?:`` has no point, and neither has code in a generate
  branch that no build elaborates.

The target is 90% of lines and 90% of branches over the whole block. The run
fails when either total is below it, when a test fails that is not listed in
``dv/known_failing.txt``, when a test leaves no data, when a waiver no longer
points at its code or matches nothing, and when a cover point is missed
without a waiver. The known failing tests run to the end, so their data is
counted. ``model_unit`` has no RTL and ``top_guardband_short_target`` reads
the log of ``top_guardband_short``, so neither writes any.

Results
~~~~~~~

The figures below are from one ``make coverage`` run with ``COV_JOBS=6`` on
this tree, with the regulator alert, on a shared machine. It started from an
empty build folder, and its builds and runs took 617 s of wall time. CPU time
was not measured. Of the 254 tests of ``make test``, 253 passed and
``top_guardband_short`` failed as listed, with its data counted. With the one
exclusion below the run reported 99.1% of lines and 99.5% of branches, and
passed. All 84 cover points of the checkers were hit, the ten of
``lm_valert`` (trip, re-trip, trip in the hold, trip at a tick, handoff,
handoff past a faulted core, hold end, disable while tripped, stuck alert and
handoff timeout) and the new ones of ``lm_droop``, ``lm_vfseq``, ``lm_safe``,
``lm_limit``, ``lm_alloc`` and ``lm_regs`` among them. Every line and branch
arm of ``lm_valert`` was hit.

The exclusion is the reciprocal table of ``lm_snsif_own`` (the function
``reciprocal_table``, 7 lines and 2 branch arms). It is a constant function
that only sets the localparam ``RECIPROCAL``, so it is evaluated at
elaboration and no simulation runs its lines. The run before the alert gave
98.7% of lines and 99.3% of branches without it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines hit
     - Line coverage
     - Branch arms hit
     - Branch coverage
     - Waived points
   * - ``agb``
     - 86 of 86
     - 100.0%
     - 58 of 58
     - 100.0%
     - 0
   * - ``alloc``
     - 136 of 136
     - 100.0%
     - 56 of 56
     - 100.0%
     - 0
   * - ``didt``
     - 49 of 49
     - 100.0%
     - 44 of 44
     - 100.0%
     - 0
   * - ``droop``
     - 49 of 49
     - 100.0%
     - 44 of 44
     - 100.0%
     - 0
   * - ``lib``
     - 4 of 4
     - 100.0%
     - 10 of 10
     - 100.0%
     - 0
   * - ``limit``
     - 337 of 341
     - 98.8%
     - 102 of 104
     - 98.1%
     - 0
   * - ``pmeter``
     - 177 of 179
     - 98.9%
     - 266 of 268
     - 99.3%
     - 0
   * - ``regs``
     - 531 of 531
     - 100.0%
     - 278 of 278
     - 100.0%
     - 0
   * - ``safe``
     - 108 of 108
     - 100.0%
     - 60 of 60
     - 100.0%
     - 0
   * - ``snsif``
     - 317 of 320
     - 99.1%
     - 119 of 122
     - 97.5%
     - 9
   * - ``therm``
     - 69 of 71
     - 97.2%
     - 36 of 36
     - 100.0%
     - 0
   * - ``valert``
     - 125 of 125
     - 100.0%
     - 40 of 40
     - 100.0%
     - 0
   * - ``vfseq``
     - 407 of 418
     - 97.4%
     - 266 of 266
     - 100.0%
     - 0
   * - total
     - 2,395 of 2,417
     - 99.1%
     - 1,379 of 1,386
     - 99.5%
     - 9

The lines and branch arms not hit, by unit, and what would hit them, with
the line numbers of the run before the alert. The counts are the same in
both runs.

- ``limit``: the clamps of the error and of the term in ``lm_limit_pi``
  (lines 224 to 226 and 233 to 235), an error or a product past its clamp,
  which needs a setpoint and a measurement far apart with the largest gains.
- ``pmeter``: the clamps of the calibration gain (``lm_pmeter_cal`` lines 54
  to 56), a telemetry ratio outside the gain range, and the saturation of the
  missed-telemetry count at all ones (``lm_pmeter_tel`` line 53), telemetry
  withheld for 255 intervals.
- ``snsif``: the saturation of the range count (``lm_snsif`` line 119) and
  of the residual (``lm_snsif_track`` lines 379 and 380), a warm-up count
  already at 0 (line 423), the empty ``default`` of the phase case, whose
  other items cover every phase the counter reaches (line 314, unreachable),
  and the padding arm of the vote's adder tree (``lm_snsif`` line 56), taken
  only when the cores of a rail are not a power of two. ``make test`` builds
  the ``odd`` size only for the power meter unit.
- ``therm``: the saturation of the stuck count (``lm_therm`` lines 265 and
  266), a code held for 65,535 intervals.
- ``vfseq``: a pending table whose fmax at ``vmax`` is 0 (``lm_vfseq_rail``
  lines 187 and 188), the saturation of the lowest point's need
  (``lm_vfseq_plan`` lines 253 to 256), and the ``default`` items of cases
  that decode every state or issue kind (``lm_vfseq_hs`` line 83,
  ``lm_vfseq_step`` lines 141 to 143 and 348, unreachable).

The three sequencer cases that ``vfseq_vr_boot_timeout`` was written for
are now hit, and its own data file holds each of them: the regulator timeout
on the boot code, the unit disabled in the cycle of the bring-up issue, and
the unit disabled in the fail-safe preparation. The saturations in
``lm_limit_pi``, ``lm_pmeter``, ``lm_snsif`` and ``lm_therm`` have no test
yet.

The reciprocal table of ``lm_snsif_own`` is the only exclusion. Exclusions
go in ``dv/coverage_waivers.txt``, one per line with its file, line range,
the text that must still be on the first line, and the reason. An exclusion
removes every line and branch point on its lines. The scan bypass of the
reset synchronizer (``lm_rst_sync``, ``test_mode ? rst_n : sync_q[1]``) was
excluded once, and both arms are now run, because the harness holds
``test_mode`` high at time zero. Five product files have no points at all
(``lm_pkg``, ``lm_regs_pkg``, ``lm_regs_cfg_decode``, ``lm_clk_gate_bank``
and ``lm_top``), because they hold only declarations, instances and
continuous assignments.

In the coverage builds the six ``top_didt_*`` tests failed with
``lm_core_wake_gnt`` high at cycle 0. The cause was the reset at time zero
described at the start of this document. With ``+verilator+rand+reset+2``
the second synchronizer flop started low in the coverage builds and high in
the test builds, because the coverage counters change the sequence of random
initial values. The block reset then had no falling edge, the grant flops of
``lm_didt`` kept their random values until the first clock edge, and the
wake checker, which checks the grants from the first cycle of reset, saw
them. The harness now resets every flop before the first check in every
build. The RTL was not at fault.

Cover points
~~~~~~~~~~~~

The test plan above names scenarios, not cover points. We took the
scenarios that a checker can see at its own ports and wrote them as
``cover property`` in the checkers (``c_<name>``, in the ``COVER POINTS``
section of each ``lm_<unit>_chk.sv``). A point in a generate loop is hit
when any instance hits it.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Scenario
     - Cycles hit
   * - ``lm_droop_chk.c_rail_vote``
     - a rail vote asserts a droop level (vote)
     - 768367
   * - ``lm_droop_chk.c_protect_release``
     - reset protection released after bring-up
     - 118
   * - ``lm_droop_chk.c_droop_while_disabled``
     - a droop set while the droop response is off
     - 246
   * - ``lm_droop_core_chk.c_stretch_hold``
     - stretch held past level 2 by the minimum hold
     - 197852
   * - ``lm_droop_core_chk.c_ramp_dwell``
     - throttle ramp dwelling between release steps
     - 13292218
   * - ``lm_droop_core_chk.c_ramp_step_down``
     - one staged throttle release step
     - 336261
   * - ``lm_snsif_chk.c_rail_blind``
     - a blind rail with the intake on
     - 1625475
   * - ``lm_snsif_chk.c_sensor_bad``
     - a sensor marked bad (range or stuck)
     - 284386
   * - ``lm_snsif_chk.c_sensor_readmit``
     - a bad sensor cleared for re-admission
     - 256
   * - ``lm_snsif_chk.c_sensor_off``
     - a sensor turned off with the intake on
     - 190123
   * - ``lm_snsif_chk.c_request_freeze``
     - tracking frozen by a regulator request, rail not held
     - 838592
   * - ``lm_snsif_chk.c_own_mixed``
     - own-drop estimate valid on some cores only
     - 10209
   * - ``lm_snsif_chk.c_own_saturated``
     - own-drop estimate of core 0 at its maximum
     - 7505
   * - ``lm_therm_chk.c_critical``
     - critical temperature
     - 139073
   * - ``lm_therm_chk.c_fault``
     - a thermal sensor fault set
     - 2255
   * - ``lm_therm_chk.c_force``
     - thermal force to the sequencer
     - 173736
   * - ``lm_therm_chk.c_tick_busy``
     - tick while the thermal pass is busy (early tick)
     - 6
   * - ``lm_pmeter_chk.c_tick_busy``
     - tick while the meter is busy (early tick)
     - 16
   * - ``lm_pmeter_chk.c_gain_step``
     - a calibration step of a rail gain
     - 2800
   * - ``lm_limit_chk.c_tick_busy``
     - tick inside the limit pass (early tick)
     - 611
   * - ``lm_limit_chk.c_sustained_below_max``
     - sustained budget below the package maximum
     - 11241279
   * - ``lm_limit_chk.c_burst_binds``
     - burst budget below the sustained budget
     - 1964713
   * - ``lm_limit_chk.c_thermal_ceiling``
     - a thermal ceiling below the core maximum
     - 12380088
   * - ``lm_limit_pi_chk.c_track_low``
     - tracking clamp at the low end (saturation)
     - 93085
   * - ``lm_limit_pi_chk.c_track_high``
     - tracking clamp at the high end (saturation)
     - 965211
   * - ``lm_limit_pi_chk.c_chase_inside``
     - a current loop chasing inside its band
     - 59
   * - ``lm_limit_pi_chk.c_approach_halved``
     - an approach from below the band at half gain
     - 111795
   * - ``lm_limit_pi_chk.c_chase_ends``
     - a chase ending inside the band
     - 36
   * - ``lm_alloc_chk.c_infeasible``
     - budget below the floor sum
     - 939582
   * - ``lm_alloc_chk.c_tick_busy``
     - tick across the allocator pass (early tick)
     - 615
   * - ``lm_alloc_chk.c_floor_and_cap``
     - one core at its floor and one at its cap
     - 211527
   * - ``lm_vfseq_chk.c_droop_in_vr_request``
     - droop during a regulator request
     - 15572
   * - ``lm_vfseq_chk.c_droop_in_clk_request``
     - droop during a clock request
     - 10281
   * - ``lm_vfseq_chk.c_vr_ack``
     - regulator acknowledge
     - 4411
   * - ``lm_vfseq_chk.c_parallel_clk_requests``
     - clock handshakes of two or more cores at once
     - 274048
   * - ``lm_agb_chk.c_tick_busy``
     - tick in the busy cycle
     - 849
   * - ``lm_agb_chk.c_offset_at_min``
     - offset at the fused minimum
     - 31474036
   * - ``lm_agb_chk.c_offset_at_max``
     - offset at the fused maximum
     - 36157350
   * - ``lm_agb_chk.c_hold_blind``
     - hold on a blind rail
     - 9668567
   * - ``lm_agb_chk.c_hold_fault``
     - hold on a regulator fault
     - 304344
   * - ``lm_agb_chk.c_hold_safe``
     - hold from the supervisor
     - 307847
   * - ``lm_agb_chk.c_sag``
     - a freeze timeout (sag) in an unheld window at the tick
     - 403
   * - ``lm_didt_chk.c_violation``
     - wait-bound violation
     - 37
   * - ``lm_didt_chk.c_request_held``
     - waiting requests and no grant (bucket short)
     - 477151
   * - ``lm_didt_chk.c_all_request``
     - every request of a rail raised at once
     - 71221
   * - ``lm_regs_chk.c_pslverr``
     - PSLVERR
     - 19062
   * - ``lm_regs_chk.c_write_locked``
     - write while LOCK is set
     - 2564
   * - ``lm_regs_chk.c_apply_deferred``
     - apply deferred at the tick
     - 43
   * - ``lm_regs_chk.c_applied``
     - configuration applied
     - 770
   * - ``lm_regs_chk.c_interrupt``
     - interrupt asserted
     - 979889
   * - ``lm_regs_chk.c_table_adopt``
     - a pending V-F table adopted by the sequencer
     - 331
   * - ``lm_safe_chk.c_core_failsafe``
     - core fail-safe
     - 732237
   * - ``lm_safe_chk.c_rail_failsafe``
     - rail fail-safe
     - 594622
   * - ``lm_safe_chk.c_package_failsafe``
     - package fail-safe
     - 189979
   * - ``lm_safe_chk.c_log_drop``
     - fault dropped on a full log
     - 292984
   * - ``lm_safe_chk.c_log_overflow_saturated``
     - overflow count saturated
     - 63

Every point was hit in the run of the results above.

Layout
------

We lay out ``lm_top`` at 8 cores on 2 rails (``PNR_SIZE=8x2``) with the
stock OpenROAD flow on ASAP7, one unit at a time. ``make pnr PNR_UNIT=<unit>``
runs one unit through floorplan, placement, clock-tree synthesis, routing and
the final report, then times the routed netlist with its extracted
parasitics at the WC and BC corners. ``make pnr-units`` runs every unit, two
at a time and the largest first, and ``make pnr-summary`` prints one line
per unit and corner. Without ``PNR_UNIT``, ``make pnr`` lays out the whole
block, which is kept for a size that fits.

``make pnr`` fails on any of the following, and so do ``make pnr-stage``
(timing only), ``make pnr-units`` and ``make pnr-summary``:

- negative setup, hold, recovery or removal slack at either corner, or a
  clock-gate enable late by its lead (Constraints, below)
- a DRC violation of the detailed router. The route metrics, the router's
  DRC report and the violation count of its last pass in its log must
  agree.
- a net with loads and no extracted network (unrouted), or whose network
  does not reach every load (open), as OpenSTA's parasitic annotation
  report finds them on the extracted SPEF. Drivers of nets without loads
  (unused inputs, the dummy loads of the clock tree) are left out.
- a report or section that is missing or does not parse, a corner with no
  timed setup or hold path, or failing endpoints that do not match the
  worst slacks

The whole block at 8 x 2 does not fit the layout machine. Synthesis of the
shipped RTL gives 139,909 cells before placement, and an earlier run of the
whole block reached 171,676 cells with tie cells and hold buffers, took 2
hours to get through clock-tree synthesis on 3 cores and did not finish
routing. Routing takes about 18 GB for 60,000 cells on ASAP7 and manages
about 30,000 cells an hour, against 24 GB shared by the machine. The largest
unit at 8 x 2 has 32,708 cells.

.. list-table:: Units at 8 x 2 after synthesis (hierarchical, the synthesis of ``make resetx``)
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Port bits
   * - ``lm_regs``
     - 32,708
     - 5,567
     - 6,850
   * - ``lm_vfseq``
     - 23,586
     - 2,784
     - 2,855
   * - ``lm_pmeter``
     - 21,479
     - 2,886
     - 2,038
   * - ``lm_limit``
     - 19,501
     - 2,641
     - 1,469
   * - ``lm_snsif``
     - 14,171
     - 1,975
     - 1,031
   * - ``lm_alloc``
     - 8,134
     - 1,095
     - 586
   * - ``lm_safe``
     - 3,866
     - 622
     - 500
   * - ``lm_didt``
     - 3,788
     - 487
     - 211
   * - ``lm_droop``
     - 3,590
     - 486
     - 387
   * - ``lm_therm``
     - 3,466
     - 574
     - 398
   * - ``lm_agb``
     - 3,186
     - 399
     - 295
   * - ``lm_valert``
     - 2,428
     - 333
     - 428
   * - ``lm_top`` glue (reset synchronizer)
     - 6
     - 1
     - 

Constraints
~~~~~~~~~~~

A unit takes the flow settings of ``syn/config.mk`` and the constraints of
``syn/constraints.sdc``, with the following differences, which both files
state where they apply:

- A port of a unit that is also a port of ``lm_top`` keeps the budgets of
  ``lm_top``: 30% of the period outside on either side, with the 100 ps
  slow-corner allowance below on the maximum input delay.
- Every port, whichever unit it faces, takes the minimum delays below.
- A port that faces another unit is budgeted by what drives and receives
  it, and the two sides of every unit-to-unit net add up to the period.
  The budget is set on the data path and does not depend on either unit's
  clock tree (see below).
- A unit's ``rst_n`` is the output of the reset synchronizer, so it is
  timed as a registered input, and its recovery and removal checks cover
  the unit's whole reset tree. In ``lm_top`` the port is a false path and
  the checks start at the synchronizer.
- ``lm_regs`` has 6,850 port bits at 8 x 2, more than the die edge holds at
  45% utilization and the flow's pin spacing of two tracks. It is laid out
  at 16% utilization instead, whose perimeter holds about 7,700 pins at
  that spacing. Every other unit keeps the flow's pin spacing and 45%.

A registered unit output (suffix ``_q`` or a stage suffix) leaves the
driving unit only its clock-to-output and the wire to the pin. The one
unregistered unit-to-unit net, the sequencer's open regulator request
``vfseq_snsif_busy``, is split evenly. ``make synth`` of the whole block at the default size
stays the check of the real paths.

.. list-table:: Setup budgets of unit-to-unit nets (period 1876 ps)
   :header-rows: 1

   * - Net
     - Driving unit, launch clock pin to port
     - Receiving unit, port to data pin with setup
   * - Registered output, and a unit's ``rst_n``
     - 20% (375.2 ps)
     - 80% (1500.8 ps)
   * - Unregistered output
     - 50% (938 ps)
     - 50% (938 ps)
   * - Into a clock-gate enable
     -
     - as above, less the gate lead of 400 ps

We assume that the chip clock tree is balanced between neighbouring units,
so the flop that launches a unit-to-unit net and the flop that captures it
are clocked at the same time. The constraints state this once. On each side
the port delay holds the other unit's share, and ``set_max_delay
-ignore_clock_latency`` of one period, from the unit's inputs and to its
outputs, replaces the setup check. An output is therefore timed from the
clock pin of its launch flop, and an input up to the data pin of its
capture flop, whatever the insertion delay of either tree. Before
clock-tree synthesis the clock is ideal and the budgets are the same.

A clock gate sits near the root of the unit's tree, so it samples its
enable earlier than the unit's flops, with which the neighbouring launch
flop is balanced. The paths from unit inputs to gate enables are given the
period less a gate lead of 400 ps, about the largest lead we have seen at
WC (392.8 ps in ``lm_regs`` and 403.6 ps in ``lm_pmeter`` after global
routing, 305.9 ps in the routed ``lm_therm``). For every gate whose enable
is reached from a unit input, ``make pnr`` writes the gate's WC clock
arrival, the latest WC clock arrival at the unit's flops and the worst
setup slack from the unit inputs. Where the gate leads the flops by more
than 400 ps, the report takes the excess off that slack and fails if the
result is negative.

The flow writes the constraints with ``write_sdc`` after each stage and
reads them back in the next one. The procedures and variables of
``syn/constraints.sdc`` are not kept, but the exceptions are, as three
``set_max_delay -ignore_clock_latency`` commands on lists of ports and of
gate enable pins. We applied ``syn/constraints.sdc`` to the routed
``lm_therm``, ``lm_snsif``, ``lm_vfseq`` and ``lm_valert`` and wrote it out,
and each file matches the unit's ``6_final.sdc`` but for the
``set_propagated_clock`` line that the flow adds. ``syn/pnr_sta.tcl`` reads
``syn/constraints.sdc`` itself on the routed netlist.

The outside launch flop sits on the same chip clock tree as ours, so its
edge reaches our port about one insertion delay late, and the input delays
carry that lateness as an allowance. Without it the input delays are taken
from the ideal edge while our capture flops see the propagated one, and the
flow pads every input with hold buffers that then cost the setup budget. A
run of the whole block put 27 hold buffers on ``apb_psel`` of ``lm_regs``
and missed WC setup by 17.6 ps on that path. The maximum input delay of a
port of ``lm_top`` takes a slow-corner allowance of 100 ps, below our WC
insertion delay to the earliest flop of every routed unit (120.0 ps in
``lm_valert``, 164.0 ps in ``lm_vfseq``, 164.6 ps in ``lm_snsif``).

The outside flop's clock comes earliest and its clock-to-output is shortest
at the fast corner, so the minimum delays take BC figures, from the BC
Liberty files of the platform and from our routed trees:

.. list-table:: Minimum delays of every port, in ps
   :header-rows: 1

   * - Figure
     - Value
     - Source
   * - hold allowance
     - 60
     - the shortest capturing tree at BC, 63.5 ps to the earliest flop of
       the routed ``lm_valert`` (65.1 to 162.9 ps in the eight other
       routed units), rounded down
   * - outside clock-to-output
     - 32
     - the fastest flop of the library at BC, 32.2 ps (``DFFHQNx1``, CLK to
       QN at 5 ps clock slew and 0.72 fF), rounded down
   * - outside hold time
     - 20
     - the largest hold time of the rising-edge flops at BC with clock and
       data slews up to 40 ps, 18.3 ps (``DFFASRHQNx1``), rounded up
   * - minimum input delay
     - 92
     - clock-to-output plus the allowance
   * - minimum output delay
     - -80
     - hold time plus the allowance, negated, because the outside capture
       flop's edge comes the allowance late as well

The allowance holds while the chip tree to the neighbouring flop is at
least as long as the shortest of ours at BC. The minimum delays are the
same at both corners, and our trees are longer at WC (120.0 to 136.7 ps in
``lm_valert``), so the flow also pads inputs for WC hold, where the later
edge and slower clock-to-output of the outside flop are not credited. On
an output the check takes the outside capture flop as clocked the
allowance after the edge, while a balanced tree clocks it with our launch
flop, which is later. The path then keeps at least the clock-to-output of
our flop, which exceeds the outside hold time.

A WC figure would take our shortest tree at WC (120.0 ps to the earliest
flop of ``lm_valert``) and the WC clock-to-output of ``DFFHQNx1`` (68.9 ps
at the same slew and load), 188 ps in all. Timed at WC with that minimum
input delay, the routed ``lm_therm`` and ``lm_valert`` gain up to 96 ps of
hold slack on every input path (worst hold 48.3 ps and 67.3 ps) and keep
every setup slack. The constraints cannot give it. OpenSTA 3.1 keeps one
set of constraints per mode, and the flow times both corners in one mode.
``set_input_delay`` takes no corner, a second mode declared inside the
constraints the flow reads crashes both ``sta`` and ``openroad``, and
``write_sdc``, with which the flow passes the constraints between stages,
writes one mode only. ``-reference_pin`` on a clock pin makes the minimum
delay follow that pin's latency at each corner, but it moves the maximum
delay of the port onto the same pin. Most of the padding of ``lm_therm``
comes from its tree. Its input capture flops sit behind about 210 ps of clock buffers (about 352 ps from the root at WC), so its
inputs would need about 160 ps of padding even at 188 ps.

``vr_lm_alert`` is asynchronous to ``clk`` and enters only the first flop
of its rail's synchronizer in ``lm_valert``. The throttle bound of N + 4
cycles (Regulator alert, Filter and trip) counts from the edge at the port
and holds while the edge reaches that flop within a period. The port has
no input delay, and ``set_max_delay -ignore_clock_latency`` bounds its
path to the flop, setup included, to a quarter of the period (469 ps). The
path is left out of the hold check, since an asynchronous input has no
hold relation to the clock. ``make pnr`` writes the path at each corner to
``alert_paths.rpt`` of its timing folder.

``make pnr-port-hold`` checks the allowance on a routed unit. It times the
paths from one input port (``PNR_HOLD_PORT``, by default ``apb_psel`` of
``PNR_HOLD_UNIT=lm_regs``) at WC and BC with the routed netlist and its
extracted parasitics, takes the allowance from the constraints, and counts
the hold buffers the flow inserted in the port's fan-out (OpenROAD names
them ``hold<n>``). The check fails unless every path from the port meets
hold and setup at both corners and the earliest capture flop at BC is
clocked no sooner than the allowance, as the constraints state. It also
prints the earliest clock arrival at any flop of the unit. A
clock-gate enable is captured near the root of the tree, so it is left out
of that comparison. The target also reports the worst hold slack with the
outside flop clocked at the same time as each capture flop, which is what
the paths keep if the chip tree to the neighbouring flop is no longer than
our own.

No routed ``lm_regs`` exists under the present constraints, so the
``apb_psel`` allowance is not confirmed after routing. We ran the check on
the unit-to-unit inputs with the most hold buffers and on the chip inputs of
``lm_therm`` and ``lm_snsif``:

.. list-table:: ``make pnr-port-hold PNR_HOLD_UNIT=<unit> PNR_HOLD_PORT=<port>``, slacks and clock arrivals in ps, WC / BC
   :header-rows: 1

   * - Unit, port
     - Endpoints
     - Hold WNS
     - Setup WNS
     - Capture flop clock
     - Earliest flop of the unit
     - Hold WNS at zero skew
     - Hold buffers in fan-out
   * - ``lm_therm``, ``therm_lm_code``
     - 160
     - 6.5 / 31.3
     - 998.8 / 1126.0
     - 337.2 to 355.1 / 175.4 to 187.6
     - 314.3 / 162.9
     - 297.5 / 156.1
     - 952
   * - ``lm_snsif``, ``regs_snsif_cfg_q``
     - 498
     - 30.7 / 38.5
     - 342.0 / 765.4
     - 195.0 to 207.5 / 116.1 to 127.6
     - 164.6 / 95.3
     - 171.8 / 98.2
     - 601
   * - ``lm_snsif``, ``sns_lm_code``
     - 64
     - 50.3 / 43.3
     - 1156.0 / 1213.0
     - 202.4 to 207.5 / 122.3 to 127.3
     - 164.6 / 95.3
     - 194.0 / 106.5
     - 444
   * - ``lm_vfseq``, ``regs_vfseq_cfg_q``
     - 732
     - 35.2 / 42.5
     - 62.6 / 775.2
     - 173.7 to 195.3 / 103.8 to 123.0
     - 164.0 / 98.1
     - 151.9 / 89.8
     - 130
   * - ``lm_vfseq``, ``alloc_vfseq_pub_q``
     - 64
     - 29.3 / 35.2
     - 1295.0 / 1402.0
     - 177.1 to 186.3 / 107.6 to 115.7
     - 164.0 / 98.1
     - 148.7 / 84.0
     - 237
   * - ``lm_alloc``, ``regs_alloc_cfg_q``
     - 128
     - 16.2 / 39.1
     - 678.2 / 1116.0
     - 331.4 to 341.5 / 172.9 to 183.5
     - 295.3 / 157.2
     - 291.4 / 157.4
     - 1,335
   * - ``lm_safe``, ``regs_units_tick_q``
     - 46
     - 47.9 / 61.8
     - 1011.0 / 1264.0
     - 148.7 to 152.3 / 78.9 to 82.6
     - 131.5 / 70.1
     - 140.0 / 84.3
     - 5
   * - ``lm_agb``, ``regs_units_tick_q``
     - 252
     - 39.9 / 60.2
     - 505.9 / 1027.0
     - 175.1 to 212.4 / 89.4 to 114.5
     - 160.6 / 83.5
     - 110.3 / 69.7
     - 4
   * - ``lm_didt``, ``regs_units_ctrl_q``
     - 280
     - 62.3 / 70.5
     - 735.6 / 1138.0
     - 135.8 to 142.5 / 70.1 to 77.0
     - 124.0 / 65.1
     - 142.5 / 85.6
     - 0
   * - ``lm_droop``, ``snsif_droop_set_s1``
     - 256
     - 15.3 / 46.2
     - 790.2 / 1156.0
     - 148.6 to 163.7 / 77.3 to 87.7
     - 132.7 / 70.5
     - 115.8 / 68.6
     - 0

Every run passed. The four other inputs of ``lm_therm``, the open request
``vfseq_snsif_busy`` of ``lm_snsif`` and ``limit_alloc_pub_q`` of
``lm_alloc`` pass as well. On
``vr_lm_alert``, whose hold check the constraints cut, the check fails for
lack of a hold path. ``alert_paths.rpt`` gives that path 19.6 ps at WC and
10.3 ps at BC against the bound of 469 ps, through one input buffer to the
first synchronizer flop. A copy of the constraints without the hold cut
gives it -136.0 ps of hold slack at WC, so the cut is what removes the
check.

Results
~~~~~~~

Nine units routed and passed at 8 x 2 under the constraints above with
``make pnr PNR_UNIT=<unit>``, two to four flow runs side by side of two to
four cores each, on a machine shared with other work at a load average of 7
to 10 on 8 cores. Every row is the report of ``make pnr`` on the shipped
RTL. The eight units other than ``lm_snsif`` were laid out twice, first on
earlier commits whose RTL of those units is the same or differs by
whitespace, and again on the shipped RTL for the gate-level runs below,
with the same cells and slacks both times. Their flow times and peak
memory are those of the first runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Cells
     - Flow time
     - Peak memory
   * - ``lm_vfseq``
     - 62.6
     - 29.3
     - 255.0
     - 31.7
     - 28,342
     - 3,723 s from floorplan
     - 9.0 GB
   * - ``lm_snsif``
     - 180.4
     - 30.7
     - 286.4
     - 18.2
     - 18,170
     - 1,181 s from floorplan
     - 6.8 GB
   * - ``lm_therm``
     - 191.4
     - 6.5
     - 292.8
     - 21.8
     - 6,240
     - 7,620 s
     - 1.9 GB
   * - ``lm_safe``
     - 157.9
     - 13.1
     - 274.8
     - 32.0
     - 5,387
     - 1,596 s
     - 2.1 GB
   * - ``lm_droop``
     - 183.2
     - 10.5
     - 286.1
     - 30.6
     - 4,768
     - 1,352 s
     - 1.9 GB
   * - ``lm_didt``
     - 143.4
     - 5.2
     - 267.5
     - 38.2
     - 4,452
     - 1,550 s
     - 2.7 GB
   * - ``lm_agb``
     - 136.7
     - 7.3
     - 268.9
     - 39.3
     - 4,041
     - 1,352 s
     - 1.8 GB
   * - ``lm_valert``
     - 145.3
     - 7.4
     - 267.6
     - 31.1
     - 3,275
     - 842 s
     - 1.7 GB
   * - ``lm_alloc``
     - 217.4
     - 8.7
     - 304.0
     - 18.8
     - 11,531
     - 1,870 s from clock-tree synthesis
     - 3.3 GB

Slacks are in ps. Every unit routed with no DRC violation and no unrouted
or open net. Setup and hold TNS are 0 in every row, recovery and removal
slacks are positive (least removal 5.2 ps in ``lm_didt`` at WC), and every
clock-gate enable reached from a unit input keeps its lead (largest lead
313.6 ps, ``u_clk_gate`` of ``lm_alloc``).

``lm_alloc`` ran from clock-tree synthesis on, after the synthesis and
placement of the same run, whose clock-tree synthesis had stopped on the
buffer cap below. The flow time of ``lm_vfseq`` counts from floorplan. Its repair steps aim at
30 ps of setup slack (``syn/config.mk``), because a run of the same netlist
without that margin kept only 6.7 ps of WC setup slack after clock-tree
synthesis (``make pnr-stage PNR_STAGE=4_cts``) and 3.8 ps after global
routing (the repair's report) on the paths from the V-F table words
(``regs_vfseq_table_q``) to the rail targets. Detailed routing took 4.2 ps
off the worst slack of ``lm_therm``.

``lm_therm`` takes 1,271 hold buffers after clock-tree synthesis
(Constraints), up to 12 on one path from its sensor codes, past the flow's default cap of 20% of the cells, so its
repair runs in a hook with a cap of 60% (``syn/cts_repair.tcl``).
``lm_snsif`` takes 1,488. With the default cap the repair of ``lm_alloc``
stops at -100.9 ps on its operand flops with 1,834 buffers and the flow
fails, so it takes the same hook, with which it takes 2,386.

``lm_limit`` routed with no DRC violation and no unrouted or open net
(25,422 cells, 5,565 s, 6.6 GB), with WC setup +46.1 ps and BC setup +298.7
ps and hold +22.6 ps, but misses WC hold by 0.9 ps on one endpoint, from
``therm_limit_pub_q[91]`` to ``gen_therm[4].prev_q[3]``, so ``make pnr``
fails on it. After global routing the same run missed WC hold by up to 0.5
ps on three endpoints (``make pnr-stage PNR_STAGE=5_1_grt``), none of them
that one. ``lm_pmeter`` has no routed layout under these constraints. Its
flow run was still in detailed routing when we stopped it, and after global
routing it meets setup and hold at both corners (WC setup +29.0 ps, hold
+3.3 ps). The last routed layouts of both, under the earlier minimum delays
(193.8 ps on every input, 0 on every output) and from RTL before the
thermal, sequencer and intake changes of this tree, had no DRC violation and
no negative slack, and their netlists are not kept. ``lm_regs`` has never
finished routing. A layout of it under the earlier minimum delays reached
global routing, where timing under the present budgets gives -39.5 ps WC
setup on the path from ``droop_regs_throttle_s3`` into a residency counter
through 18 hold buffers. In their layouts under the earlier minimum delays,
detailed routing of ``lm_pmeter`` and ``lm_limit`` took about 80 minutes in
6 to 8 GB, and three large units in detailed routing at once do not fit the
24 GB of the machine.

To show that the budgets are enforced, we timed a routed ``lm_agb`` of the
earlier minimum delays at WC with ``syn/pnr_sta.tcl`` and deliberately wrong
shares. With a driving share of 5 ps, all 131 of its unit-to-unit output
bits fail, the worst by 332.0 ps. With a receiving share of 5 ps, 580
endpoints fail. With a gate lead of 1871 ps, the path from
``regs_units_tick_q`` to the enable of ``u_clk_gate`` fails by 490.8 ps. The
same gate lead on a routed ``lm_therm`` makes the layout report fail on its
gate enables.

Gate level
~~~~~~~~~~

``make gatesim`` runs ``gate_smoke`` under the C++ harness on an ``lm_top``
assembled from the RTL of ``lm_top`` and the routed netlist of every unit
that has one, each flattened by yosys into the cell functions of the
liberty files. A unit with no routed netlist stays RTL. ``gate_smoke_rtl``
runs the same test on the RTL at 8 x 2 for comparison.

``make resetx`` runs Icarus from X with the ASAP7 cell models on the
synthesized block at 8 x 2 (hierarchical, as ``make synth`` writes it), in
which the routed netlist of every routed unit takes the place of that
unit's synthesized module. The glue of ``lm_top`` (the reset synchronizer)
is synthesized and not laid out. Every output and every register read must
be free of X after reset.

Both targets take the routed units from ``PNR_ROUTED_DIR``, which is the
size folder of the same build (``build/pnr_8x2``) unless it names that of
another copy of the repository, such as one whose layout run is still
going. A unit counts as routed once its flow run has written the extracted
parasitics, which the flow writes after the final netlist, so a netlist
that is still being written is never taken. Before it builds, each target
prints one line per unit, with the netlist it takes or, for a unit that is
not routed, that the unit stays RTL (synthesized under ``make resetx``) and
which file is missing, and then the number of units taken from layout.
Every netlist taken is recorded by path and checksum, so a run against
another folder rebuilds what changed.

We ran both targets on the shipped tree with ``PNR_ROUTED_DIR`` pointing at
the layout run above. The units without a layout under the present
constraints stay RTL (synthesized under ``make resetx``):

.. list-table::
   :header-rows: 1

   * - Run
     - Units from layout
     - Result
   * - ``gate_smoke_rtl`` (in ``make gatesim``)
     - none, RTL at 8 x 2
     - PASS, 220,211 checks and 3,708,930 model checks with no mismatch
   * - ``gate_smoke`` (in ``make gatesim``)
     - the nine routed units above
     - PASS, with the same counts
   * - ``make resetx``
     - the same nine
     - PASS, no output at X after reset, 585 register reads with no X and no
       missing ``apb_pready`` (23 answered with ``apb_pslverr``)

``gate_smoke`` keeps ``vr_lm_alert`` low, so no trip runs at gate level.
``lm_regs``, ``lm_pmeter`` and ``lm_limit`` stay RTL, so these runs are a
partial check of the block's netlists. Run by hand on seed 1, ``gate_smoke``
also passes at 32 x 4 (239,871 checks, 14,607,444 model checks with no
mismatch) and fails two checks at 4 x 1, where RTL and model agree. There
the stuck check takes the quiet 6-bit sensor of core 1 as stuck (the plant's
noise is a tenth of a code), so that core never sees the droop of the test.
No target runs the test at either size.

Test plan for work not yet done
-------------------------------

- An interval overrun at the top level. No legal configuration overruns
  (the worst done cycle at 64 x 8 is 281, of ``lm_pmeter`` in ``make
  sweep``, against the minimum interval of 384), so the supervisor's
  ``OVERRUN`` code and the package fail-safe are covered by the unit
  testbench of ``lm_safe`` alone.

Not run yet
-----------

Most of the new top-level tests above run at the default size only (32
cores on 4 rails). Four of the own-drop tests, ``top_threshold_edges`` and
``top_increase_droop`` also run at 4 x 1, and ``top_increase_droop`` at
64 x 1 in ``make sweep``. The results below are from the runs named with
them, not from one run of the whole list. ``top_guardband_short_target`` is
listed in ``dv/known_failing.txt`` with its reason, and the known issues of
the README give the figures. ``target_windup``
passes, with the current loop released for 256 intervals.

The level-1 tests ran against the block with level 1 on Vnet and the
reference model of the same change, on seed 1 at the default size, each
compared with the model every cycle with no mismatch. ``top_level1_sag``, ``top_level1_workload_step``,
``top_level1_apply_checks`` and ``top_level1_no_telemetry`` pass. In the sag
test level 1 rose 19 cycles after the onset and the throttle ended 161
cycles after that with the sag held. In the workload step the first
increase of each rail came 125 to 234 cycles after the step and its
acknowledge, within the bound of 523, and the largest level-2 threshold
change was 1 code. Both dead-regulator tests pass on the shipped block,
which freezes tracking from every regulator request to its acknowledge
(Design review, TL-1): after six droops of 50 A, all stretched, the need was
still 171 and every level-2 threshold within one code of its value before
the fault, and after the regulator timeout the forced cores lowered the need
to 140 and level 2 followed it on the baselines of before the fault within
one code (core 0 from 162 to 131). The four later droops, of 399 A at
``base_shift`` 4 and 387 A at the reset 6 so that they cross that threshold,
were all stretched, with no timing failure and no model mismatch. On the
block before this freeze, which held the rail only once Vmodel had reached
the request, the two tests failed with 0 and 7 of 10 droops stretched.

The same tests on the block before the level-1 change fail (thresholds 17
to 18 codes low in the dead-regulator test, 2 codes low with telemetry
missing, increases waiting 895 to 2,108 cycles after the step).

A first build of the same freeze failed ``target_capping`` with 24 timing
failures on the eight cores of rail 1 in cycles 24,486 to 24,488. We ran it
again with rail 1 printed every cycle from the end of bring-up. That build already kept the level-1 mask to its own causes, so a
mask widened to every request was not the cause. Warm-up updates wait for
the acknowledge of each bring-up ramp, and bring-up (reset protection off
and the sensors warm) ended at cycle 24,485 instead of 17,453. By then the
cores were at their requested ratio of 164 with no load, where on the
block before they were at ratio 40 with rail 1 still ramping. The test then
started the vector workload on all 32 cores in one cycle, and the die
voltage of rail 1 was 989 mV in that first cycle against 1,090 mV at the
regulator. The failures fall in the three cycles before the first stretch.
With the workload brought in core by core, as the test does for every later
change, the same build recorded no timing failure, and its own burst window,
primed from that first loaded interval, then peaked at 1.531 of the burst
limit against 0.833 for the block's window. The test now also starts that
window from the unloaded die. The capping test with both changes passes on
the block before the freeze (initial phase settled in 72 us, burst window
0.833) and on the shipped block (56 us, 0.833), with no timing failure.
``target_limits`` and ``target_windup``, which started the vector workload
on every core at once after bring-up too, then failed on the shipped block
with 3 timing failures each in cycles 24,489 to 24,491, and pass with the
workload brought in core by core.

On the block with tracking held on every open request,
``top_level1_workload_step`` failed on seed 1 with the level-2 threshold of
core 0 2 codes below its value before the step, read at the same need 12
intervals after the step. The hold is not the cause, since rail 0 opens no
request from the acknowledge at which the step is made to the last read. On
the vector workload every sensor's residual against Vnet falls by 1.2 to 1.5
codes and stays there with the telemetry landed, because Vnet holds neither
a core's drop across its local resistance nor the ripple below the rail's
mean, and the baseline tracks that drop as the Fast path document writes it.
The tracking time-constant rule covers only the rail's IR drop until the
next telemetry. On the tree before the split the baseline of core 0 fell by
253/256 of a code over the same reads against 294/256 after it, from a
baseline 25/256 of a code lower before the step, so its threshold went from
162 to 161 there and from 163 to 161 here. The test now checks the
thresholds within one code once two telemetry samples and a refresh pass
have followed the step, and afterwards within one code of the range between
their value before the step and the shift of the measured residual. It
passes, with at most 1 code at the first check and core 0 at 161 to 163
against 163 before with its residual 1.37 codes lower. ``top_level1_sag``,
``top_threshold_edges``, ``model_fastvnet`` and ``snsif_default`` pass on
the same tree. On that tree ``top_level1_dead_regulator`` still expected
level 2 at its threshold of before the fault after the regulator timeout,
and failed with 7 of 10 droops stretched. With the expectation described
above it passed there.

Against the same block and model, on seed 1, ``top_latency_short``,
``target_latency``, ``top_threshold_edges``, ``top_threshold_edges_min``,
``top_droop_freq_change``, ``top_increase_droop_min``,
``top_increase_droop_wide1``, ``target_capping``, ``top_stagger``,
``top_stagger_switch`` and ``top_climb_vector`` pass. Their firmware keeps
level 1 on need at 8 and 10 codes, which it now writes to ``SNS_L1`` as
well, since the reset level 1 on Vnet rejects those margins.
``top_guardband_ir_low`` fails with timing failures at the switch to the
vector workload (Guardband and current steps).
``make guardband`` ran three times on the block with level 1 on Vnet
as it changed, with the same figures each time. With clock generators that switch at the request,
``top_stagger_switch`` records no timing failure at the stagger reset values,
but it records none without the stagger either.

The thirteen supervisor tests pass against the block with ``lm_safe`` wired
in ``lm_top``, each compared with the model every cycle, on seed 1 at the
default size only. Each simulates 50 to 250 us. In
``top_safe_capping_silent_rail`` the mean package power over the last 100
intervals is 150,079 nJ against the 150,000 nJ limit (+0.05%), and the worst
interval meter error of rails 1 to 3 is 0.11%. To see that the comparison
can fail, two one-line changes were made to a copy of the model and run
against the block before it reached this branch. With the pick register left
out, ``top_safe_unexpected_ack`` and ``top_safe_log_overflow`` fail on the
cycle of ``lm_irq``. With the fail-safe derived from the records alone,
``top_safe_raise_again`` fails on the throttle of the cleared core.

Layout has been run unit by unit at 8 x 2, and nine of twelve units are
routed and pass under the present minimum delays. ``lm_limit`` is routed but
misses WC hold by 0.9 ps, and ``lm_regs`` and ``lm_pmeter`` are not routed
(see Layout). Formal proofs cover only the units and sizes under Formal
proofs. ``make coverage`` ran to the end on the RTL before the thermal,
sequencer and intake fixes of this tree and passed (see Coverage).

Own-drop timing
---------------

We measured when the own drop and the IR term take a load step, and the
estimate at 4 x 1, with ``top_owndrop_step_timing`` and
``top_owndrop_vector_estimate`` at 32 x 4 and at 4 x 1 (``_min``). Each ran on
seed 1 with every core at ratio 100, the characterized gain and the meter
on, compared with the model every cycle with no mismatch. In the step test
every core goes from the idle to the vector workload 266 cycles after a tick
(tick j). After each tick from j-1 to j+6 the test reads every published
core power, interval mean and rail current, and every own drop once the pass
has ended. It also reads own drops across each pass, in the last cycle
before a core's write and in the first after it. Every own drop equals the
estimate of Fast path, Own drop, from the record of its tick, and every
published current equals the latest telemetry valid up to the tick before,
as the Power meter document gives it. The reference model follows the
documents on all three points, and we left it unchanged.

The estimate follows the meter, and the record of tick k+1 holds the
interval that ends at tick k. Every core's published power, as a share of
the step, lies within 0.01 (32 x 4) and 0.03 (4 x 1) of the plant's share
in the interval before its tick, and a lag of one tick fits every core
best. The droop response throttles the cores after the step, so the
plant's load itself rises over several intervals. Times are counted from the step, core 0:

.. list-table::
   :header-rows: 1

   * - Event
     - 32 x 4
     - 4 x 1
   * - estimate first moves (record of tick j+2)
     - 1.51 intervals
     - 1.51 intervals
   * - share of the step in that record, meter and plant
     - 0.21 and 0.21
     - 0.48 and 0.46
   * - estimate takes the first whole loaded interval (tick j+3)
     - 2.51 intervals
     - 2.51 intervals
   * - first telemetry valid after the step, published
     - 0.67, 2.50 intervals
     - 0.67, 2.50 intervals
   * - first valid of a window wholly after the step, published
     - 1.67, 3.50 intervals
     - 1.67, 3.50 intervals

A core's estimate is written in cycle T+5+c of the tick that publishes the
interval, so the estimate takes the first interval wholly after a step in
the middle of an interval 2.5 intervals and 5+c cycles after the step. The
Fast path document (Tracking time constant) gave the lag as up to two
intervals, which holds only for a step at a tick, and now states the rule
measured here: two to three intervals, so the tracking rule of 16 intervals
lets the baseline take up to 1 - e^(-3/16), about a sixth of the step.

The IR term takes the current of the latest valid up to the tick before the
one that published it, so a valid reaches Vnet one to two intervals after
it arrives. The plant's regulator averages over its own window of 533
cycles and raises the valid 100 cycles after the window ends, 91 cycles
after a tick at this phase, so each valid waits 1.83 intervals. A step 8
cycles after a tick, as ``top_owndrop_workload_step`` makes it, had two
changes of every published current 2,142 cycles (4.0 intervals) after the
step at 32 x 4 and 1,594 cycles at 4 x 1. These figures follow the Power
meter document. The Fast path document (Tracking time constant) now gives
the one to two intervals from a valid to Vnet and notes that the
regulator's window and latency add to them.

On the vector workload ``top_owndrop_vector_estimate`` and
``top_owndrop_vector_estimate_min`` compare each core's own drop with the
estimate that the documented computation gives from the plant's energy of
the same intervals. At 4 x 1 the cores' 8-bit counters prescale the clock
by 32 and every other event by 64 (Plant), and the bench fit, which reads
the counts as the cores count them, scales the coefficients for
``dyn_shift`` 20 instead of 24:

.. list-table::
   :header-rows: 1

   * - Figure
     - 32 x 4
     - 4 x 1
   * - counts at full scale in the snapshots read
     - 0 of 15,872
     - 0 of 992
   * - published power against the plant's core energy
     - 0.94 to 1.05
     - 0.96 to 1.05
   * - rail 0 meter gain after calibration
     - 0x3dfe
     - 0x3e99
   * - own drop
     - 18/16 on every core
     - 16/16 on every core
   * - estimate from the plant's energy
     - 17/16 to 19/16
     - 15/16 to 17/16

Every own drop equals the estimate of its record, and the model agrees with
every published power. Before the plant prescaled, 988 of the 992 counts
read at 4 x 1 were 255, the published power was 0.30 to 0.33 of the
plant's energy and the own drop was 5/16 of a code. The documents gave no
range for a count then, and the Interface document, under the activity
counts, now requires that a count never reach full scale within the longest
interval at the highest ratio.

Known issues in detail
----------------------

This section holds the detail of the known issues of the README that no
other section gives.


- ``top_plant_check`` runs at the default size only. Run by hand at 4 x 1
  on seed 1, it fails three of its plant checks, before and after the count
  prescale: table point 16 of rail 0 (code 172) is not within one code of
  the margin over the slowest core, the looping core's local drop of
  0.50 mV fails its bound of more than 0.5 mV, and that core's sensor reads
  42.46 codes against 42.15 for its neighbour where it should read lower.
  These checks were written for the default die and were not adapted to the
  smaller one.
- One early run of ``gate_smoke`` at 8 x 2 (vector workload at ratio 164
  with single-core level-2 droops forced) read ``SNS_BASELINE(0)`` as
  0xfffff067 where the reference model expected 0xffffeff9. Which side was
  wrong was not decided. The model has since kept a baseline as a range
  while the rail's freeze is undecided, which was the cause of an earlier
  open mismatch of ``make windup``, and the committed test makes its droops
  before the heavy load.
- The unit testbenches' own models were written with their units, not
  independently of them. The top-level reference model was written from the
  documents alone, except for the current-loop approach of ``lm_limit`` in
  this release, whose document, model and RTL were changed together, in that
  order.
- slang's unused-port and unused-but-set-variable warnings are waived for
  the whole design, because slang cannot waive them per signal. Verilator
  waives the same signals by name.
- A V-F table that its rail cannot adopt keeps that rail's table words
  refused to writes until an apply raises ``vmax`` so that the table fits,
  the unit is enabled, or the block is reset (Sequencer document, Table
  changes). The table adoption also costs ``lm_regs`` about 2,000 cells of
  buffers on the 2,048-bit shadow-table port.
- A sensor's baseline is tracked against its core's own voltage, with the
  own drop estimated from the meter (Fast path, Own drop). With the meter on,
  the estimate under the vector workload at ratio 100 is 18/16 of a code on
  every core, and a step from the idle to the vector workload leaves every
  level-2 threshold within one code (``top_owndrop_workload_step``). The
  ripple below the rail's mean that a sensor reading the lowest voltage of a
  cycle sees is still not held. With the meter off every level on need sits
  higher by the worst-case drop less the true one.
