Fast path
=========

``lm_snsif`` and ``lm_droop`` turn the droop-sensor codes into the per-core
stretch and throttle outputs. Every sensor code is registered at its input
flop, compared every cycle with four registered thresholds of its own, and the
comparison results are registered one edge later as per-sensor set and hold
flags and per-rail vote flags. ``lm_droop`` keeps the per-core droop state,
registers the stretch outputs at the next edge and the throttle outputs one
edge after that. The thresholds themselves move slowly. One shared datapath
visits the sensors in turn, updates each sensor's baseline and rewrites its
thresholds.

Every value in this document is exact. ``floor(x / 2^n)`` rounds toward minus
infinity and is an arithmetic right shift. ``clamp(x, a, b)`` is
``min(max(x, a), b)``. Widths are those of ``lm_pkg``, ``N`` is ``NUM_CORES``
and rail ``r`` holds cores ``r * CORES_PER_RAIL`` to
``(r + 1) * CORES_PER_RAIL - 1``. Sensor ``s`` belongs to core ``s``.

Timing conventions
------------------

``x(t)`` is the value of a signal during cycle ``t``. A flop written "at the
end of cycle ``t``" shows its new value from cycle ``t+1``. Inputs from other
units are flop outputs and are used as they stand in the cycle named.
Configuration is read from ``regs_snsif_cfg_q``, ``regs_droop_cfg_q`` and
``regs_units_ctrl_q`` in the cycle in which the rule below uses it.

The input flop gives ``code(t) = sns_lm_code(t-1)``. It samples in every
cycle, enabled or not, and it is edge 0 of the fast path.

The sensor intake is enabled in cycle ``t`` when ``en_block`` and ``en_droop``
are both set (``intake_en(t)``). ``lm_droop`` uses the same condition
(``droop_en(t)``).

Formats
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Format
   * - sensor code, ``range_lo``, ``range_hi``
     - ``SENSOR_W``
     - unsigned integer, smaller is lower voltage
   * - ``k_gain`` (K)
     - 10
     - u2.8, sensor codes per voltage code
   * - ``ir_gain`` (G)
     - 12
     - unsigned, IR drop in u8.4 voltage codes per 2^16 current LSBs
   * - ``rail_curr`` (I)
     - 16
     - unsigned, 1/32 A
   * - Vmodel, IR drop, Vnet
     - 12
     - u8.4 voltage code
   * - need, ``margin_set``, ``margin_rel``
     - 8
     - voltage code
   * - KV (product K x Vnet, rounded)
     - 18
     - u10.8 sensor code
   * - residual, baseline
     - ``SENSOR_W + 9``
     - signed two's complement, 8 fraction bits
   * - threshold offset
     - 19
     - u11.8 sensor code
   * - threshold
     - ``SENSOR_W + 1``
     - unsigned integer, 0 to ``2^SENSOR_W``
   * - warm-up count
     - 16
     - baseline updates still to go
   * - out-of-range count
     - 8
     - consecutive out-of-range samples, saturating at 255

Sensor intake
-------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - ``test_mode``
     - in
     - 1
     - opens every clock gate
   * - ``sns_lm_code``
     - in
     - cores x ``SENSOR_W``
     - sensor codes, registered at the input flop
   * - ``regs_units_ctrl_q``
     - in
     - ``lm_ctrl_cfg_t``
     - ``en_block``, ``en_droop``
   * - ``regs_snsif_cfg_q``
     - in
     - ``lm_snsif_cfg_t``
     - active configuration
   * - ``regs_snsif_cmd_q``
     - in
     - ``lm_snsif_cmd_t``
     - ``bad_clr`` pulses
   * - ``vfseq_snsif_vmodel_q``
     - in
     - rails x 12
     - Vmodel per rail
   * - ``vfseq_snsif_valid_q``
     - in
     - rails
     - the rail's Vmodel is known, admits its sensors
   * - ``vfseq_snsif_need_q``
     - in
     - rails x 8
     - need per rail
   * - ``pmeter_snsif_pub_q``
     - in
     - ``lm_pmeter_pub_t``
     - ``rail_curr`` only
   * - ``droop_snsif_rail_droop_q``
     - in
     - rails
     - rail droop state, freezes tracking
   * - ``snsif_droop_set_s1``, ``snsif_droop_hold_s1``
     - out
     - cores x 2
     - per-sensor flags, edge 1
   * - ``snsif_droop_rail_set_s1``, ``snsif_droop_rail_hold_s1``
     - out
     - rails x 2
     - per-rail vote flags, edge 1
   * - ``snsif_droop_ready_q``
     - out
     - 1
     - no enabled sensor is acquiring or warming up
   * - ``snsif_vfseq_need_q``
     - out
     - rails x 8
     - need the rail's thresholds were computed with
   * - ``snsif_agb_timeout_q``
     - out
     - rails
     - the rail's freeze ran out with the rail still in droop, one-cycle pulse
   * - ``snsif_regs_stat_q``
     - out
     - ``lm_snsif_stat_t``
     - bad, warm, blind and baseline

Level index 0 is level 1 (shallow) and index 1 is level 2 (deep) in every
per-level vector.

Sensor states
~~~~~~~~~~~~~

Each sensor has a state, a sticky ``bad`` flag, a baseline ``B``, a warm-up
count ``W``, four thresholds ``Tset[l]`` and ``Trel[l]``, and the need
``U`` its thresholds were last computed with. After reset the state is
``ACQUIRE``, ``bad`` is 0, and ``B``, ``W``, the thresholds and ``U`` are 0.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - ``ACQUIRE``
     - no baseline yet, the next in-range visit takes one
   * - ``WARMUP``
     - baseline tracking, flags still suppressed
   * - ``ACTIVE``
     - flags and votes enabled (reported as ``warm``)

A sensor is admitted in cycle ``t`` when ``intake_en(t)`` is set, its
``sensor_off`` bit is clear and ``vfseq_snsif_valid_q`` is set for its rail.
It is enabled when it is admitted and its ``bad`` flag is clear. The valid bit
keeps a rail's sensors out until its modelled voltage is known after reset, so
no baseline is taken against a meaningless Vmodel. The state is forced to ``ACQUIRE`` at the end of every
cycle in which the sensor is not admitted or in which ``bad`` is set at that
edge, and this takes precedence over a visit's write. So every admission
(reset, block or intake enable, rail valid, ``sensor_off`` cleared, ``bad``
cleared) starts from ``ACQUIRE``, takes the first in-range residual as its
baseline and warms up again. Otherwise the state changes only
when a visit writes it.

Range and stuck checks
~~~~~~~~~~~~~~~~~~~~~~

A code is out of range when ``code < range_lo`` or ``code > range_hi``. Both
checks run every cycle on the input flop, for every sensor that is enabled in
that cycle.

- The out-of-range count of an enabled sensor counts consecutive
  out-of-range codes and is zeroed by an in-range code. It is zero while the
  sensor is not enabled. A range fault is raised in cycle ``t`` when the code
  is out of range and count + 1 >= ``range_limit`` (so 0 and 1 both fault on
  the first out-of-range code).
- A shared window counter runs from 0 to ``stuck_window`` - 1 while the
  intake is enabled and ``stuck_window`` is not zero, and is zero otherwise.
  The window ends in a cycle in which the counter is at least
  ``stuck_window`` - 1, and the counter is zero in the next cycle. Each
  sensor has a sticky changed bit, set in any cycle in which
  ``code(t) != code(t-1)``. At a window end an enabled sensor whose changed bit
  (including a change in that cycle) is still clear raises a stuck fault. The
  changed bit is cleared at the window end, and it is held at 1 while the
  sensor is not enabled and after reset, so the partial window after an
  admission can never raise a stuck fault.

``bad`` is set at the end of a cycle with a range or stuck fault and stays
set until ``bad_clr`` for that sensor is high. A clear wins over a fault in the
same cycle. A fault whose cause is still present is raised again by the next
out-of-range code or window end.

Shared datapath
~~~~~~~~~~~~~~~

The datapath starts one visit every 6 cycles and visits sensors 0 to N - 1 in
order, so a sensor is visited every ``6 * N`` cycles. While the intake is
disabled the schedule is held at sensor 0 and every visit in flight is
dropped. In the first enabled cycle ``T0`` the visit of sensor 0 starts, and
visit ``k`` after it starts in cycle ``T = T0 + 6k`` for sensor ``k mod N``.

A visit of sensor ``s`` on rail ``r`` that starts in cycle ``T`` uses these
values:

- from cycle ``T``: Vmodel ``V = vfseq_snsif_vmodel_q[r]``,
  ``I = rail_curr[r]``, ``need = vfseq_snsif_need_q[r]``, ``K = k_gain[r]``,
  ``G = ir_gain[r]``, ``margin_set`` and ``margin_rel``;
- from cycle ``T+5``: ``code`` of sensor ``s``, the sensor's state, ``B`` and
  ``W``, ``range_lo``, ``range_hi``, ``base_shift``, ``warmup``, and the freeze
  flag of rail ``r``.

The visit writes at the end of cycle ``T+11``, so its results are seen from
cycle ``T+12``. It writes only if the sensor is enabled in every cycle from
``T+5`` to ``T+11``.

The IR drop and the residual are:

.. code-block:: text

   IR   = floor(G * I / 2^16)                       u8.4
   Vnet = V - IR if V >= IR, else 0                 u8.4
   KV   = floor((K * Vnet + 8) / 2^4)               u10.8, rounded half up
   res  = clamp(code * 2^8 - KV, -2^(SENSOR_W+8), 2^(SENSOR_W+8) - 1)

With the current LSB of 1/32 A and a voltage code of 5 mV, a rail resistance
of R ohms is programmed as ``G = R * 100 * 2^16`` (1,311 for 0.2 mOhm).

A visit updates the baseline when the code is in range and the rail is not
frozen (``upd``). The update depends on the state seen at ``T+5``:

.. list-table::
   :header-rows: 1

   * - State
     - With ``upd``
     - Without ``upd``
   * - ``ACQUIRE``
     - ``B' = res``, ``W' = warmup``, state ``ACTIVE`` if ``warmup`` is 0,
       else ``WARMUP``
     - unchanged
   * - ``WARMUP``
     - ``B' = ewma(B, res)``, ``W' = max(W - 1, 0)``, state ``ACTIVE`` if
       ``W <= 1``
     - unchanged
   * - ``ACTIVE``
     - ``B' = ewma(B, res)``
     - unchanged

So ``warmup`` counts the baseline updates that follow the one that took the
baseline.

With ``n = base_shift`` the EWMA rounds half up:

.. code-block:: text

   d         = res - B                              SENSOR_W + 10 bits, signed
   ewma(B,r) = B + floor((d + h) / 2^n)             h = 2^(n-1), or 0 when n = 0

The result always lies between ``B`` and ``res``, so no saturation is needed.

Every written visit also rewrites all four thresholds from the baseline it
writes (``B'``, which is ``B`` when there was no update) and records
``U' = need``. This happens in every state and whether or not the code was in
range or the rail frozen, so a change of need reaches every enabled sensor
within one pass:

.. code-block:: text

   Tset[l] = clamp(floor((B' + K * (need + margin_set[l])) / 2^8), 0, 2^SENSOR_W)
   Trel[l] = clamp(floor((B' + K * (need + margin_rel[l])) / 2^8), 0, 2^SENSOR_W)

``need + margin`` is a 9-bit sum and ``K * (need + margin)`` a 19-bit u11.8
value, so neither saturates.

Each sensor's baseline, warm-up count, thresholds and ``U`` are written only by
its visits. They sit behind a clock gate of their own, open in the cycle of the
sensor's write, and take the write data without a multiplexer. As in the
interval-rate units, every gate is also held open through reset and the first
cycle after it, when the write data is zero, so the stores take their reset
values on a clock edge even when the reset has no falling edge in simulation.
With ``test_mode`` high every gate is open and the stores load the write data
in every cycle.

Freeze
~~~~~~

Each rail counts the cycles it has been in droop. The count is
``droop_snsif_rail_droop_q[r]`` ? count + 1 : 0 at every edge, saturating at
``2^16 - 1``, and zero after reset. The rail is frozen in cycle ``t`` when
``droop_snsif_rail_droop_q[r](t)`` is set and its count is below
``freeze_max``. So a droop freezes the baselines of its rail for at most
``freeze_max`` cycles, and ``freeze_max`` = 0 disables freezing.

``snsif_agb_timeout_q[r](t+1)`` is set when the rail was frozen in cycle
``t-1`` and is in droop but no longer frozen in cycle ``t``. It is one pulse
per droop that outlasts ``freeze_max``, and zero after reset. The adaptive
guardband takes it as a sag that tracking is about to absorb and raises the
rail's offset at the next tick.

Flags and votes
~~~~~~~~~~~~~~~

A sensor is counted in cycle ``t`` when its state is ``ACTIVE`` in cycle
``t`` and in cycle ``t-1``, so a sensor votes from its second active cycle.
Each flag is written at the end of cycle ``t`` from the code of that cycle:

.. code-block:: text

   set[s][l]  = counted(s) & in_range(code) & (code < Tset[s][l])
   hold[s][l] = counted(s) & in_range(code) & (code < Trel[s][l])

``snsif_droop_set_s1[s][l](t+1)`` is ``set[s][l]`` of cycle ``t`` and likewise
for hold. A bad sensor is never counted, and an out-of-range code never sets a
flag.

The vote threshold of rail ``r`` is registered from the cycle before, which
keeps the popcount compare at edge 1 short:

.. code-block:: text

   active[r](t)   = number of sensors of rail r whose state is ACTIVE in cycle t
   vote_eff[r](t) = max(1, min(vote(t-1), active[r](t-1)))

Every sensor counted in cycle ``t`` was active in ``t-1``, so ``vote_eff``
is never below ``min(vote, counted sensors)``. A sensor that drops out raises
the threshold for one cycle at most, and one that joins never lowers it.

``snsif_droop_rail_set_s1[r][l](t+1)`` is set when the number of sensors of
rail ``r`` with ``set[s][l]`` in cycle ``t`` is at least ``vote_eff[r](t)``,
and likewise for hold. A rail with no counted sensor therefore never votes.
With ``vote`` = 2 and two or more counted sensors a single sensor cannot raise
the rail flags.

Blind rails
~~~~~~~~~~~

A rail sees in cycle ``t`` when at least one of its sensors is enabled and
``ACTIVE`` in that cycle, that is admitted, not bad and warmed up. A rail is
blind when it does not see, and ``blind[r](t+1)`` is that condition in cycle
``t``. So a rail is blind while every sensor of the rail is bad, switched off,
still in ``ACQUIRE`` or ``WARMUP``, or not admitted because its valid bit is
low, and every rail is blind while the intake is disabled. ``blind`` is 1
from reset. A blind rail never votes and its cores get no droop response
from the sensors.

The adaptive guardband holds a blind rail's offset at the fused maximum, which
is why a rail in warm-up counts as blind.

Need reporting
~~~~~~~~~~~~~~

A rail with an enabled sensor reports the need of its thresholds through a
pipelined minimum tree, two cycles behind. A rail with no enabled sensor has
no threshold in use, so it reports the sequencer's need one cycle behind and
an increase never waits on it. For rail ``r``:

- when no sensor of the rail is enabled in cycle ``t``,
  ``snsif_vfseq_need_q[r](t+1)`` is ``vfseq_snsif_need_q[r](t)``;
- otherwise it is the smallest ``U`` over the sensors of the rail that are
  enabled in cycle ``t-1``, or ``vfseq_snsif_need_q[r](t-1)`` when none was
  enabled in ``t-1``.

A sensor in ``ACQUIRE`` or ``WARMUP`` is included, so the reported value is
never above the need of any threshold that can raise a flag. A sensor that
was enabled in ``t-1`` and is not in ``t`` can be left out of the value of
``t+1``, which is safe because it is in ``ACQUIRE`` from ``t+1`` and raises
no flag until a visit has rewritten its thresholds.

After ``vfseq_snsif_need_q[r]`` changes in cycle ``t0``, every enabled sensor
of the rail has been rewritten with it by cycle ``t0 + 6N + 11`` and the
reported value follows by cycle ``t0 + 6N + 13``, as long as no sensor drops
its visit.

Ready
~~~~~

``snsif_droop_ready_q(t+1)`` is set when every bit of
``vfseq_snsif_valid_q`` is set in cycle ``t`` and no sensor that is enabled in
cycle ``t`` is in ``ACQUIRE`` or ``WARMUP``. It is 0 after reset, so the reset
protection of ``lm_droop`` lasts at least until every rail is valid. With the
intake disabled it follows the valid bits alone.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``bad[s]``
     - sticky bad flag
   * - ``warm[s]``
     - state is ``ACTIVE``
   * - ``blind[r]``
     - blind rail, as above
   * - ``baseline[s]``
     - ``B``, signed with 8 fraction bits

Fast response
-------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - ``regs_units_ctrl_q``
     - in
     - ``lm_ctrl_cfg_t``
     - ``en_block``, ``en_droop``
   * - ``regs_droop_cfg_q``
     - in
     - ``lm_droop_cfg_t``
     - throttle levels, stretch hold, ramp dwell
   * - ``snsif_droop_*_s1``
     - in
     - as above
     - set, hold and vote flags
   * - ``snsif_droop_ready_q``, ``vfseq_droop_ready_q``
     - in
     - 1 each
     - end of the reset protection
   * - ``therm_droop_level_q``, ``safe_droop_level_q``
     - in
     - cores x 3
     - thermal emergency and fail-safe throttle levels
   * - ``lm_core_stretch``
     - out
     - cores
     - stretch request, edge 2
   * - ``lm_core_throttle``
     - out
     - cores x 3
     - throttle level, edge 3
   * - ``droop_units_rail_droop_q``
     - out
     - rails
     - rail droop state from the vote
   * - ``droop_agb_mitig_q``
     - out
     - rails
     - a core of the rail starts a stretch
   * - ``droop_agb_stretch_q``
     - out
     - rails
     - a core of the rail is stretching
   * - ``droop_regs_stat_q``
     - out
     - ``lm_droop_stat_t``
     - event counters and rail droop state

Core droop state
~~~~~~~~~~~~~~~~

All rules in this section give the next value at the end of cycle ``t`` from
values in cycle ``t``. When ``droop_en`` is clear, every core and rail state
below, the ramp and the stretch timers go to zero. The counters keep their
values.

Core ``c`` on rail ``r`` has one droop bit per level. It is set by the core's
own set flag or by the rail's set flag, and held while either hold flag is
set:

.. code-block:: text

   lv'[c][l] = droop_en & (set[c][l] | rail_set[r][l]
                           | (lv[c][l] & (hold[c][l] | rail_hold[r][l])))

So a single healthy sensor reaches its own core whatever ``vote`` is, and the
vote carries the response to the rest of the rail.

Stretch
~~~~~~~

Level 2 raises stretch. A stretch lasts at least ``stretch_hold`` cycles (at
least one) and ends in the first cycle in which both the level-2 bit is clear
and the hold time has run out. With ``str`` the core stretch bit and ``left``
an 8-bit timer:

.. code-block:: text

   if !str:  str' = lv'[c][1]
             left' = lv'[c][1] ? max(stretch_hold - 1, 0) : 0
   else:     str' = lv'[c][1] | (left != 0)
             left' = max(left - 1, 0)

Throttle ramp
~~~~~~~~~~~~~

The target level is ``tgt = max(lv'[c][0] ? throttle_l1 : 0,
lv'[c][1] ? throttle_l2 : 0)``. A rise is a cycle in which either level bit
goes from 0 to 1. With ``thr`` the droop throttle level and ``dwell`` a 16-bit
counter:

.. code-block:: text

   if tgt >= thr or rise:            thr' = max(tgt, thr),  dwell' = 0
   else if dwell + 1 >= ramp_dwell:  thr' = thr - 1,        dwell' = 0
   else:                             thr' = thr,            dwell' = dwell + 1

So the level jumps up at once, and on release it steps down by one every
``ramp_dwell`` cycles (every cycle when ``ramp_dwell`` is 0 or 1) until it
reaches the target. A new assert restarts the dwell.

Output stage
~~~~~~~~~~~~

The reset protection flag ``prot`` is 1 after reset and clears at the end of
the first cycle in which ``vfseq_droop_ready_q`` and ``snsif_droop_ready_q``
are both high. It then stays clear until the next reset, whatever the enables
do.

.. code-block:: text

   lm_core_stretch[c](t+1)  = prot(t) | str'[c]                  edge 2
   lm_core_throttle[c](t+1) = prot(t) ? 7 :                       edge 3
                              max(thr[c](t), therm_droop_level_q[c](t),
                                  safe_droop_level_q[c](t))

A code crossing an assert threshold at the input flop in cycle ``t`` sets the
flag in ``t+1``, the stretch output in ``t+2`` and the throttle output in
``t+3``. Both outputs are 1 and 7 from reset until the protection ends.

Rail state and outputs to the guardband loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rail has its own level bits that follow the votes alone:

.. code-block:: text

   rl'[r][l] = droop_en & (rail_set[r][l] | (rl[r][l] & rail_hold[r][l]))
   droop_units_rail_droop_q[r](t+1) = rl'[r][0] | rl'[r][1]
   droop_agb_stretch_q[r](t+1)      = OR over cores c of r of str'[c]
   droop_agb_mitig_q[r](t+1)        = OR over cores c of r of (str'[c] & !str[c])

``droop_agb_stretch_q`` and ``droop_agb_mitig_q`` see only droop stretches, not
the reset protection.

Counters
~~~~~~~~

Each rail has three 32-bit counters that wrap and reset to zero. With
``any[r][l](t+1) = OR over cores c of r of lv'[c][l]``:

.. list-table::
   :header-rows: 1

   * - Counter
     - Adds one at the end of cycle ``t`` when
   * - ``l1_events[r]``
     - ``any[r][0](t)`` and not ``any[r][0](t-1)``
   * - ``l2_events[r]``
     - ``any[r][1](t)`` and not ``any[r][1](t-1)``
   * - ``stretch_cycles[r]``
     - ``droop_agb_stretch_q[r](t)``

An event is therefore the start of a period in which at least one core of the
rail holds that level. ``any`` is zero after reset. ``rail_droop`` in the
status record equals ``droop_units_rail_droop_q``.

Checks
------

Bound checker modules hold these properties as concurrent assertions:

- a set flag and a counted sensor give stretch two cycles after the input
  flop (level 2) and a throttle at least ``throttle_l1`` or ``throttle_l2``
  three cycles after it;
- no flag of a bad, not counted or out-of-range sensor, and no rail flag on a
  rail with no counted sensor or on a blind rail;
- ``blind`` follows the rule above, the reported need covers every sensor that
  was enabled two cycles before on a rail that had an enabled sensor one
  cycle before, and a rail with no enabled sensor reports the sequencer's need
  one cycle later;
- the rail flags match the vote count against ``vote_eff``;
- the throttle ramp steps down by at most one level per cycle, and only
  after the dwell;
- a stretch lasts at least ``stretch_hold`` cycles, and the outputs are 1 and
  7 while the reset protection is on.

Unit testbenches
----------------

Both units have a C++ Verilator testbench with a cycle model written from
this document. The model and the unit run side by side, and every output
(flags, votes, need, ready, status, stretch, throttle, rail outputs and
counters) is compared in every cycle. The bound checkers are on, the initial
state is random (``+verilator+rand+reset+2``) and the seeds are fixed.

The ``lm_snsif`` testbench drives a simple sensor plant (code = K x (Vmodel
- IR drop) + offset + noise, with droops per sensor and per rail, and stuck,
high and low faults) and forms the rail droop input from the vote flags the
way ``lm_droop`` does. Its directed parts are baseline convergence and a
commanded voltage step without a droop flag, thresholds and votes, need
propagation against the bound above, range and stuck faults with
re-admission and warm-up, vote clamping and a blind rail, IR compensation,
the rail valid bits, blind rails in warm-up, with every sensor off or bad and
with the intake disabled, and the one-cycle need of a rail with every sensor
off, bad or not yet valid. A random part then changes the configuration, enables,
need, current, Vmodel, faults and clears, with resets in between.

The ``lm_droop`` testbench covers the reset protection, the two- and
three-edge latency on every core, hysteresis through own and rail hold flags,
the exact ramp timing, the stretch hold, the counters and a reset in the
middle of a droop, followed by a random part.

.. list-table::
   :header-rows: 1

   * - Test
     - Cores
     - Rails
     - Code width
     - Random cycles
   * - ``snsif_default``
     - 32
     - 4
     - 8
     - 120000
   * - ``snsif_min``
     - 4
     - 1
     - 6
     - 120000
   * - ``snsif_wide1``
     - 64
     - 1
     - 8
     - 25000
   * - ``snsif_max``
     - 64
     - 8
     - 10
     - 25000
   * - ``droop_default``
     - 32
     - 4
     - 8
     - 80000
   * - ``droop_min``
     - 4
     - 1
     - 6
     - 80000
   * - ``droop_max``
     - 64
     - 8
     - 10
     - 80000
