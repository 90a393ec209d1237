Design review
=============

The plan was reviewed before design work by people who had no part in it
and were given only the requirements and the plan. They worked concrete cases
through it and reported faults they could show. A second review of the plan
followed, with six more cases. Every fault in the first three tables (First
review, Second review and Review of the revision) held for the plan as
written and was fixed in the plan or the design before the RTL. The later
sections say how their rows were dealt with.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Starting ``lm_limit`` after ``lm_pmeter`` in the same interval made
       every interval overrun at 64 cores and 8 rails. The MAC count was also
       rounded down, so 40 cores of 16 events took 320 cycles to read.
     - high
     - Every interval unit starts at the tick from published values, so
       activity reaches the sequencer at tick k+3. The MAC count rounds up.
       ``lm_limit`` is pipelined.
     - ``model_pipeline`` (tick k+3 latency). ``make sweep`` at 4 x 1, 64 x 8,
       64 x 1 and 40 x 8 (each unit's worst done cycle below 384, no
       overrun). ``limit_random_64x8`` and ``alloc_random_64x8`` (the busy
       length of every pass against the specified count). ``pmeter_max`` and
       ``pmeter_odd`` (no busy flag at a normal tick, worst done cycle
       printed but not compared)
   * - DR-2
     - A baseline that followed the rail's DC voltage moved the thresholds
       with every guardband step, so the guardband loop had no feedback, and
       commanded decreases raised false droops.
     - high
     - The baseline tracks the residual of the code after the modelled
       voltage is taken out, and thresholds sit a fixed voltage above need.
     - ``top_commanded_step`` (a 50 mV decrease and increase, no droop
       event). ``top_agb_commanded`` (the same with ``lm_agb`` enabled).
       ``top_agb_stretch_rate`` (the stretch rate rises as the offset steps
       down). ``make guardband``, which misses its 30 mV figure at 50 and
       100 MHz (Verification, Guardband and current steps)
   * - DR-3
     - Settling measured on the 2^10-interval window cannot meet 200 us for a
       10% step.
     - high
     - The sustained loop is a cascade, an inner PI on interval power and an
       outer trim on the window error. Settling is measured on power averaged
       over 8 intervals.
     - ``make capping``, and ``limit_capping_*`` at unit level
   * - DR-4
     - Metering at the acknowledged code misses the voltage a slewing rail
       really ran at, by about 14% in V² for a 10-code slew.
     - high
     - The meter scales by the interval mean of the modelled voltage for the
       same interval as the activity.
     - ``make metering`` (resonant workload with frequent voltage moves, worst interval)
   * - DR-5
     - The di/dt apply check ignored the capacity and the one grant per
       cycle, so a rail could hang or break its wait bound.
     - high
     - The apply checks refill, capacity, the bound against the requester
       count and the bound times refill against the requester count times
       the cost.
     - ``regs_didt_agb_*`` (each di/dt check rejects an apply whole).
       ``didt_min``, ``didt_default``, ``didt_wide1`` (every requester raised
       in one cycle at the legal edge, worst wait within the bound, tokens in
       range). ``top_didt_burst`` (all 32 cores, both units, buckets empty and
       full, with the harness's token-budget checker)
   * - DR-6
     - With a vote of two, one crossing sensor gave no stretch, and two
       crossings a cycle apart gave stretch at cycle 3.
     - high
     - A core's droop state is set by its own healthy crossing or by the rail
       vote.
     - ``make latency`` and ``top_latency_short`` (one sensor at a time on
       every core). ``top_vote``. ``top_threshold_edges`` and
       ``top_threshold_edges_min`` (a code one below a threshold reaches its
       own core, the vote at its edge carries the rail)
   * - DR-7
     - During a voltage decrease in flight or timed out, the sequencer
       trusted the old acknowledged code, so a table change or fail-safe raise
       could put cores above what the rail supports. A retry under a held
       request mispaired a late acknowledge.
     - high
     - The safe voltage is the lower of the acknowledged and requested codes
       while a request is open. A timed-out request stays held and cores only
       go down.
     - ``vfseq_table`` (table commit during a voltage decrease), ``vfseq_vr_never``, ``vfseq_vr_late``, ``top_vr_noack``, ``top_safe_vr_timeout`` (a regulator that never acknowledges, then late, with the supervisor on), ``top_safe_dr7`` (a table commit during a voltage decrease at the top level with one regulator silent and one late, under a strict invariant on the table in use), with the invariant checker on
   * - DR-8
     - One clock generator that never acknowledged stopped all sequencing on
       its rail.
     - high
     - A timed-out core leaves the set the rail waits for, and its need stays
       a floor on the rail voltage.
     - ``vfseq_clk_dead``, ``top_clk_noack``, ``top_safe_clk_timeout`` (the same with the supervisor on, the stuck core alone in fail-safe)
   * - DR-9
     - After a reset in mid-traffic the block assumed the boot point, and a
       stale acknowledge paired with the first new request.
     - high
     - After reset the block waits one handshake timeout and drops every
       acknowledge, then takes every core to the lowest ratio, then the rail
       to the boot code.
     - ``vfseq_reset``, ``vfseq_reset_wait``, ``top_reset_low_rails``, ``top_reset_traffic`` (APB access in the first cycle after reset)
   * - DR-10
     - Anti-windup clamped only from above, so a limit below the floor sum ran
       the integrator down and it stayed there after the limit was raised.
     - medium
     - Tracking clamp on both sides of the applied value.
     - ``limit_floor_4x1``, ``limit_floor_32x4``, ``limit_floor_64x8``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - The baseline absorbed the rail's IR drop. At 50 A through 0.6 mOhm the
       level-2 threshold sat 30 mV lower than planned, so a droop below need
       raised no stretch and the guardband loop saw too few stretches.
     - high
     - The residual subtracts a programmed per-rail resistance times the
       telemetry current from the modelled voltage.
     - ``snsif_*`` (IR compensation scenario against the unit model)
   * - SR-2
     - A block reset dropped stretch while the regulators and clock
       generators kept a reduced guardband, so a droop after reset went
       unmitigated.
     - high
     - Stretch resets asserted and throttle to its deepest level, held until
       every core has acknowledged the lowest ratio and no sensor is warming
       up. Sensors are admitted only once the rail's modelled voltage is
       known.
     - ``top_reset_protect``, ``droop_*`` (protection hold), ``snsif_*`` (admission waits for a known voltage)
   * - SR-3
     - A core could reach a higher frequency before the shared datapath had
       raised its rail's thresholds.
     - high
     - The sequencer raises the need first and issues the increase only once
       the sensor intake reports that every threshold of the rail uses it.
     - ``vfseq_need``, ``snsif_*`` (need reported after the refresh), ``top_droop_freq_change``, ``top_increase_droop_min`` and the same run at 64 x 1 in ``make sweep`` (a code one below the new level-2 threshold, forced in the cycle the first increase rises, stretches every core of the rail)
   * - SR-4
     - A floor above a thermal or current ceiling made the infeasible rule
       and the caps-fit rule both apply, and the floor could override the
       limit.
     - high
     - The lower bound is the floor clamped to the cap, in the bisection and
       in both special cases.
     - ``alloc_directed_*`` (floors above caps, with a tight budget)
   * - SR-5
     - The guardband loop counted only rail votes, so single-core droops and
       continuous stretching counted zero and the voltage was lowered.
     - high
     - Any core starting a stretch counts, and a stretch lasting a whole
       window counts as over the high target.
     - ``agb_default``, ``agb_min``, ``agb_max`` (single-core starts counted,
       a rail stretching for a whole window steps up). ``top_agb_stretch_up``,
       ``top_agb_stretch_rate``
   * - SR-6
     - The di/dt apply check accepted a capacity at which the bucket loses
       tokens to saturation, so the wait bound broke.
     - high
     - The apply also requires the capacity to be at least the larger cost
       plus the refill minus one.
     - ``regs_didt_agb_default`` (16 requesters, cost 10, refill 3, B - L = 54:
       capacity 10 rejected, 12 accepted). ``top_didt_review`` (the accepted
       set meets its bound with every requester raised at once)

Review of the revision
----------------------

The revision of the plan for the guardband, the meter's voltage law and the
area budget was reviewed once more, against the requirements and the whole
plan. The rows below are the faults shown, each fixed in the revision.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV-1
     - The first draft cut the stretch to one cycle to recover the missing
       guardband, but the first droop bottoms before even a two-cycle
       response at 100 and 150 MHz, and the saving rising with the resonance
       is not a latency effect.
     - high
     - Three bounds are measured per resonance first (the adaptive run, the
       same with a stretch at the sensor sample in the plant, and the best
       static guardband with the droop response on), and the change follows
       what they show limits the figure.
     - the bound runs in ``make guardband`` and the guardband target run
   * - RV-2
     - With need and fmax from a serial lookup, an increase that raised the
       need by 10 codes could go out once the voltage was acknowledged, with
       the thresholds still at the old need for 35 to 85 cycles, so a droop
       of the increase's own current step crossed nothing and failed timing.
     - high
     - A frequency increase is issued only after ``lm_snsif`` has refreshed
       every threshold of the rail for the new need.
     - ``top_increase_droop_min`` and its run at 64 x 1 in ``make sweep``
       (need raised by 10 codes at 4 x 1 and 64 x 1, every sensor one below the new
       level-2 threshold in the cycle the first increase request rises, every
       core stretched two cycles later, then a plant droop at a second
       increase with no timing failure)
   * - RV-3
     - A heavy phase holds the die 20 mV below the regulator. Level 1 holds,
       the baseline freeze times out, tracking absorbs the sag, the
       thresholds sit 20 mV low and the droops they then catch fail timing.
     - high
     - A freeze timeout with the rail still in droop counts as a full-window
       hold in ``lm_agb``, which steps up at the next tick, before tracking
       resumes.
     - ``top_guardband_ir_low`` (resonant run with the IR gain 20% low, then
       a vector phase, where the offset must rise with no timing failure),
       which fails as Verification, Guardband and current steps gives. ``agb_*``
       (a timeout in droop steps up). ``snsif_*`` (the timeout pulse)
   * - RV-4
     - Counting level-1 and level-2 edges counts a deep droop twice and makes
       ``lm_agb`` regulate the throttle rate. A rail in level 1 for all but
       one cycle of a window counts one edge and steps down.
     - medium
     - The rate count takes level-2 starts once per burst and re-arms after a
       quiet gap. Level 1 is seen through a residency count of the cycles in
       droop.
     - ``agb_default``, ``agb_min``, ``agb_max`` (a deep droop counts once, a
       burst of rings counts once, a window held but for one cycle steps
       up). ``top_climb_vector``
   * - RV-5
     - A budget of 160,000 cells left 118,000 for logic against 289,000 in
       the block. ASAP7 has no enable flop, so about 42,000 enabled flops
       carry as many multiplexers, and staging the read multiplexer saves
       nothing.
     - medium
     - A budget of 200,000 cells, ``lm_vfseq`` at most 30,000 and
       ``lm_regs`` at most 60,000, with the enable multiplexers counted as a
       fixed cost, an accounting per unit, and layout at the largest sweep
       point that routes on the machine.
     - ``make synth`` (prints the budget and the per-unit table and fails
       over budget, as it does at 267,665 cells). ``make pnr`` unit by unit
       at the laid-out size, where nine of twelve units are routed under the present constraints with no DRC violation and no negative slack (Verification, Layout)

Review of the droop-onset revision
----------------------------------

The revision that puts level 1 on the rail's own modelled voltage was
reviewed once more, against the requirements and the whole plan. The rows
below are the faults shown, each fixed in the revision.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV-6
     - With level 1 on Vnet, a burst shorter than an interval adds a static
       IR sag that Vnet, updated from telemetry once per interval, does not
       show. Level 1 then holds through the burst and through every increase
       until the next telemetry, throttling the rail and blocking its
       increases.
     - high
     - A level-1 flag on Vnet asserted for W consecutive cycles is masked
       until its code returns above the release threshold. Masked, it raises
       no throttle, no rail droop and no freeze.
     - ``top_level1_sag`` (level 1 asserts at the onset, the throttle ends
       within W and its ramp with the sag held, a deeper dip while masked
       raises nothing, a new droop after the next telemetry raises level 1
       again). ``snsif_*`` (mask after exactly W, unmask on release). The
       throttled shares in ``make guardband``
   * - RV-7
     - A step from light to heavy load sags the rail 3 codes until telemetry
       lands. Level 1 holds past the freeze limit, tracking absorbs the sag,
       and level 2 asserts up to 2 codes late for a tracking time constant.
       The freeze-timeout step-up also fires on a level that says nothing
       about the guardband.
     - critical
     - Only droop at a level on need freezes tracking for the long limit and
       takes the timeout step-up. Level 1 on Vnet freezes for at most W. The
       tracking time constant must be long against the telemetry lag (Fast
       path document).
     - ``top_level1_workload_step`` (level-2 thresholds within one code once
       telemetry has landed, the increase-wait bound of the Sequencer
       document, no timing failure). ``snsif_*`` (Vnet freeze at most W).
       ``agb_*`` (residency and timeout on need levels only)
   * - RV-8
     - Level 1 moved to Vnet with a positive margin never releases, so the
       rail can only lower its frequency. Level 2 on Vnet would leave no
       threshold tied to need.
     - high
     - Level 2 is always on need. An apply with level 1 on Vnet is rejected
       unless its assert margin is below its release margin and both are
       negative, and level-2 margins must not be negative.
     - ``top_level1_apply_checks`` (20 settings against checks 4, 5 and 27
       to 29, each illegal one rejected whole, the legal edges accepted).
       ``regs_didt_agb_*`` (the level-reference and window checks)
   * - RV-9
     - A regulator request that is never acknowledged leaves Vmodel at the
       requested code while the rail stays put, and tracking absorbs the
       error into the level-2 thresholds. Missing telemetry does the same
       through a stale IR term.
     - high
     - Tracking is frozen on a rail with a regulator fault, a regulator
       request open (from the request to its acknowledge) or its current
       telemetry missing. Level 1 on Vnet is masked on a fault, a request
       open past its expected ramp or missing telemetry. Row TL-1 below
       gives the case that moved the freeze to the whole request.
     - ``top_level1_dead_regulator``, ``top_level1_dead_regulator_reset_shift``
       and ``top_level1_no_telemetry`` (droops injected afterwards, every
       one stretched, thresholds unchanged, no timing failure). ``snsif_*``
       (the hold causes of both rules)

Review of the level-2 placement revision
----------------------------------------

The revision that tracks every sensor against its core's own voltage and
characterizes the level-2 placement was reviewed once more, against the
requirements and the whole plan. The rows below are the faults shown. Rows
RV-12 and RV-13 are built. Rows RV-10, RV-11 and RV-14 are rules of the
characterization, and the Verification document gives what its runs found.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV-10
     - At the floor with level 2 at 2/3 codes, every legal level-1 assert
       on Vnet lies below level 2, so a fall-rate trigger armed below the
       level-1 assert arms after level 2 and gains nothing.
     - high
     - A fall-rate trigger, if built, arms at or below the sensor's own
       quiet code less its own programmed step. It is built only if a
       one-cycle level-2 path is built and still falls short.
     - Not built. ``make guardband_sweep``, run on the block before the
       request freeze, found no setting that saves 30 mV with a clean edge-1
       response, so neither the one-cycle path nor the trigger was built
   * - RV-11
     - One level-2 setting trims every rail to the same floor. At 150 MHz
       the first droop bottoms before an edge-2 stretch, and ``lm_agb``
       counts one start per burst however deep, so it never backs off.
     - high
     - Each rail's fused minimum comes from an adaptive run with the
       minimum open on the bench copy of its die, with its own seed, one
       code above the highest offset with a timing failure.
     - ``make guardband_minimum`` (per-rail minimums) and the judged run of
       ``make guardband``, which recorded timing failures at 150 MHz on the
       block before the request freeze and none on the block with it
       (Verification, Guardband and current steps)
   * - RV-12
     - The meter is disabled or stops publishing while the cores idle, so
       the own-drop term holds near 0. Under the vector workload the
       baseline then absorbs the core's own drop and level 2 asserts about
       half a code above the core's own voltage.
     - high
     - While the meter is off or a core's estimate is not valid, the term
       takes a programmed per-rail worst-case drop, so level 2 can only
       assert early (Fast path, Own drop).
     - ``top_owndrop_meter_off`` (level-2 thresholds at or above their
       meter-on values, every droop stretched, no timing failure).
       ``snsif_*`` (worst case from reset, with the meter off and after an
       overrun)
   * - RV-13
     - The meter publishes interval k-1 at tick k+1, so the own drop trails
       a load step by two to three intervals. At 4 x 1 the tracking time
       constant of the reset ``base_shift`` was 1,536 cycles, and a step
       put half the own drop into level 2 before the estimate landed.
     - medium
     - The reset ``base_shift`` scales with the core count, so the reset
       tracking time constant is at least 16 intervals at every size
       (Fast path, Tracking time constant).
     - ``top_owndrop_workload_step`` and ``top_owndrop_workload_step_min``
       (thresholds within one code once the estimates land, no timing
       failure, at 32 x 4 and 4 x 1). ``top_owndrop_step_timing`` and
       ``top_owndrop_step_timing_min`` (the cycle at which a step inside an
       interval reaches the estimate and the published rail current)
   * - RV-14
     - The rule built the one-cycle level-2 path where the edge-0 bench
       response was clean and the product path was not. That shows that
       two cycles matter, not that one is enough.
     - medium
     - The sweep adds a bench response delayed to edge 1, and the one-cycle
       path is built only where that response is clean at a setting that
       reaches the target.
     - ``make guardband_sweep`` (product path, edge 0 and edge 1 per
       setting and resonance on two dies other than the judged one)

Review of the regulator alert
-----------------------------

The plan for the fast regulator alert was reviewed against the requirements
and the whole plan before the RTL. The rows below are the faults shown, each
fixed in the plan and built as the Regulator alert document describes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV-15
     - The reload took the highest target on the rail. A rail running at 30
       with targets of 36 and 40 on their way and a step of 4 was reloaded to
       32. The sequencer still raised the rail to 36 and 40 before the
       stepped targets arrived, the handoff completed at 32, and the rail
       left the trip faster than it entered it and tripped again.
     - high
     - The reload starts from the highest ratio acknowledged on the rail at
       the trip, less the step. A tripped rail or a rail in its hold issues
       no frequency increase, and the handoff compares each core with the
       reloaded ceiling.
     - ``top_alert_rising_targets`` (rail 0 released from a current limit
       that held it at its lowest ratio, the alert while increases are in
       flight, the published ceiling from the acknowledged ratios, no
       increase request from the trip to the end of the hold, one trip, the
       invariant checker and the model on). ``top_alert_during_increase``
   * - RV-16
     - With the package budget binding on four cores of weights 2, 1, 1 and
       1 (targets 48, 24, 24 and 24), a rail ceiling of 40 let water-filling
       refill the other three to 26. The rail's sum fell by 1.7% instead of
       6.7%, and three trips were needed to bring the current down.
     - high
     - Through trip and hold every core of the rail is capped at the lower
       of its own ratio acknowledged at the trip and the rail ceiling.
     - ``top_alert_dominant_core`` (budget binding through ``pkg_max`` with
       one core of weight 2 on rail 0, a load step over the alert threshold
       of a comparator on the plant's current, no increase on the rail from
       the trip to the end of the hold, the rail's sum down by at least the
       step, one trip over 40 more intervals of the load).
       ``alloc_alert_*`` (the cap against floors and caps)
   * - RV-17
     - An anti-windup margin of 4 under a step of 8 either swallowed half of
       the step or pulled the integrator back up in the next pass. The
       telemetry of throttled intervals also let the loop climb to the
       reloaded value plus its margin during the hold, so the ceiling rose by
       the margin when the hold ended and the rail tripped again.
     - high
     - Through trip and hold the band is centred on the reloaded value and
       upward integration is frozen, until the telemetry lag after the
       throttle has passed. An apply rejects a hold shorter than that lag.
       After the hold the loop rises by at most its rise bound per interval.
     - ``limit_alert_*`` and ``limit_alert_random_*`` (reload, band and
       freeze at the margin and step extremes). ``top_alert_loop_status``
       (``LIM_RAIL_CEIL`` and the published ceiling at steps 0, 8 and 255
       and margins 0 and 16, held through trip and hold, then at most the
       rise bound per interval). ``top_alert_apply_checks`` (check 31).
       The closed-loop run of ``make alert``
   * - RV-18
     - A clock generator that never acknowledges during the handoff is
       timed out by the sequencer and left waiting for a late acknowledge,
       so a condition of no clock handshake open never held. The handoff
       timeout then turned a core fault into a rail fault, sent every core
       of the rail to the fail-safe ratio under the alert throttle, and was
       raised again after every clear. An alert held across a reset hit the
       same timeout during the bring-up.
     - high
     - The handoff waits only for the cores that the sequencer still waits
       for. The handoff timer runs only while the rail follows normal
       targets. An apply rejects a handoff timeout below three intervals
       plus the clock-handshake timeout.
     - ``top_alert_clk_noack`` (one clock generator of rail 0 silent, the
       handoff complete on the other cores after the clock timeout, a
       ``CLK_TIMEOUT`` core fault and nothing else, at the lowest legal
       handoff timeout). ``top_alert_across_reset`` (alert high through a
       reset and the wait after it, no ``HANDOFF`` fault). Its trip in the
       wait after reset reloads to the lowest ratio of the reset table, 8,
       below every ratio of the adopted table, so the handoff also counts a
       core at the lowest point of its table in use as done (Regulator
       alert, Handoff). ``valert_*`` (the lowest-point case).
       ``top_alert_apply_checks`` (check 33 at its boundary)
   * - RV-19
     - The latency of 4 cycles left out an alert edge that lands in the
       setup window of the first synchronizer flop and is seen one edge
       later.
     - medium
     - The bound is N + 4 cycles for a filter of N, 5 at the reset filter,
       measured from the undelayed edge at the port. The harness adds the
       extra cycle at random to each edge.
     - The latency run of ``make alert`` (every core of every rail, every
       filter setting, from the undelayed edge)

Faults found in simulation
--------------------------

The row below was shown by top-level tests after the RTL. Its fix is in the
shipped block.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TL-1
     - A raise whose regulator neither moves nor acknowledges ramps Vmodel
       18 codes above a rail that stays put. The rail was held only once
       Vmodel had reached the request, so tracking learned the growing
       error during the ramp. At ``base_shift`` 4 the level-2 thresholds fell
       5 to 6 codes and none of 10 droops below the earlier thresholds was
       stretched. At the reset ``base_shift`` of 6 they fell 2 codes and 7 of
       10 were stretched.
     - high
     - Tracking is frozen from every regulator request to its acknowledge
       (Fast path, Rail hold). The freeze counts toward neither the freeze
       limit nor the freeze timeout that steps ``lm_agb`` up, and the
       level-1 mask keeps its own causes. A first build of this rule failed
       ``target_capping`` with 24 timing failures on rail 1 in cycles 24,486
       to 24,488. That build already kept the mask apart, so the mask was
       not the cause. Warm-up waits for the acknowledge of the bring-up
       ramps, which moved the end of bring-up from cycle 17,453 to 24,485,
       when the cores had reached their requested ratio. The test then
       started the vector workload on all 32 cores in one cycle, and the die
       voltage of rail 1 was 989 mV in that first cycle against 1,090 mV at
       the regulator, before any stretch could act.
       The test now brings the first workload in core by core, as it does
       every later change, and starts its own burst window from the unloaded
       die rather than from the first loaded interval. The limits test
       started its workload the same way and now brings it in core by core
       too.
     - ``top_level1_dead_regulator`` and
       ``top_level1_dead_regulator_reset_shift`` (10 of 10 droops
       stretched, level 2 following the forced need on the baselines of
       before the fault, no timing failure). ``snsif_*`` (a dead ramp, a
       normal ramp, and a level-2 droop inside a request that times out
       ``freeze_max`` + 1 cycles after it starts). The bound checker of
       ``lm_snsif`` with its own need-level count and timeout, in every run.
       ``target_capping``,
       ``target_limits`` and ``target_windup``. After the regulator
       timeout the forced cores lower the rail's need from 171 to 140, and
       level 2 moves down with it by K times the need change (Fast path,
       Shared datapath), so the tests expect the baselines of before the
       fault at the new need and size the four later droops to cross that
       threshold.
