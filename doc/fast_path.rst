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

Level 2 is placed a signed margin above the rail's need. Level 1 is placed
either the same way or a signed margin from the core's net voltage Vcore,
which is the voltage the baseline is tracked against. Vcore is the rail's net
modelled voltage Vnet less the drop across the core's own supply resistance,
estimated from the meter's published core power. We keep the name level 1 on
Vnet for this reference (``l1_ref`` = 1). With level 1 on
Vnet it asserts when a sensor's code falls below its own tracked quiet code,
wherever the adaptive guardband has put the rail, and it is a detector of
transients. A level-1 flag on Vnet that holds for a programmed window is
masked until the code recovers, since a load step inside an interval sags the
rail by an IR drop that Vnet only learns from the next telemetry.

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
   * - Vmodel, ``vmean``, IR drop, Vnet, Vcore
     - 12
     - u8.4 voltage code
   * - ``own_gain`` (H)
     - 12
     - unsigned, own drop per unit of interval energy over voltage
   * - ``own_worst``, own drop
     - 8
     - u4.4 voltage code
   * - ``core_power`` (P)
     - 24
     - unsigned, 1 nJ per interval
   * - reciprocal ``q``
     - 12
     - unsigned, 2^18 over a voltage code
   * - need
     - 8
     - unsigned voltage code
   * - ``margin_set``, ``margin_rel``
     - 8
     - signed two's complement voltage code
   * - ``l1_ref``
     - 1
     - level-1 reference, 0 need, 1 Vnet
   * - ``l1_window`` (W)
     - 16
     - cycles, legal up to 255
   * - level-1 run count
     - 8
     - consecutive cycles below the level-1 release, saturating at 255
   * - KV (product K x Vcore, rounded)
     - 18
     - u10.8 sensor code
   * - residual, baseline
     - ``SENSOR_W + 9``
     - signed two's complement, 8 fraction bits
   * - threshold offset
     - 20
     - signed, 8 fraction bits
   * - threshold
     - ``SENSOR_W + 1``
     - unsigned integer, 0 to ``2^SENSOR_W``
   * - warm-up count
     - 18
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
     - ``en_block``, ``en_droop``, ``en_pmeter``
   * - ``regs_units_tick_q``
     - in
     - 1
     - interval tick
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
     - ``rail_curr``, ``tel_stale`` and ``core_power``
   * - ``pmeter_snsif_busy_q``
     - in
     - 1
     - meter pass in progress (``pmeter_regs_busy_q``)
   * - ``vfseq_snsif_vmean_q``
     - in
     - rails x 12
     - interval-mean modelled voltage (``vfseq_pmeter_vmean_q``)
   * - ``vfseq_snsif_fault_q``
     - in
     - rails
     - regulator fault (``vfseq_units_vr_fault_q``)
   * - ``vfseq_snsif_busy``
     - in
     - rails
     - regulator request open, not registered in ``lm_vfseq``
   * - ``vfseq_snsif_req_q``
     - in
     - rails x 8
     - requested code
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
     - the rail's need-level freeze ran out with the rail still in droop at a
       level on need, one-cycle pulse
   * - ``snsif_agb_droop_q``
     - out
     - rails
     - the rail is in droop at a level on need
   * - ``snsif_regs_stat_q``
     - out
     - ``lm_snsif_stat_t``
     - bad, warm, blind, baseline and own drop

Level index 0 is level 1 (shallow) and index 1 is level 2 (deep) in every
per-level vector.

Sensor states
~~~~~~~~~~~~~

Each sensor has a state, a sticky ``bad`` flag, a baseline ``B``, a warm-up
count ``W`` and the shift ``N`` it was set for, four thresholds ``Tset[l]``
and ``Trel[l]``, and the need ``U`` its thresholds were last computed with.
After reset the state is ``ACQUIRE``, ``bad`` is 0, and ``B``, ``W``, ``N``,
the thresholds and ``U`` are 0.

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

At a constant ``base_shift`` the warm-up lasts
``max(warmup, 2^(base_shift + 2))`` baseline updates (Shared datapath). A
droop present when the baseline is taken leaves the baseline only through
the EWMA, which keeps ``(1 - 2^-n)`` of it per update at ``n = base_shift``,
and ``(1 - 2^-n)^(2^(n+2))`` is below ``e^-4`` for every ``n``. So at most
``e^-4`` (1.8%) of the droop, plus ``2^(n-1)`` of rounding in the units of
``B``, is left when the sensor's flags start to count, whatever ``warmup``
is programmed. With the reset ``base_shift`` of 6 at 32 cores the floor
equals the reset ``warmup`` of 256.

Firmware may change ``base_shift`` while sensors warm up. A warm-up update at
a shift other than ``N`` first raises ``W`` to at least ``2^(base_shift + 2)``
and then counts, so a sensor turns ``ACTIVE`` only after at least
``2^(n+2)`` updates at the shift ``n`` it last changed to. The bound above
therefore holds for the shift the sensor tracks with, under any sequence of
shifts.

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

Own drop
~~~~~~~~

A core's current flows through its own supply resistance, so the core sits
below the rail's Vnet by a drop that grows with its load. Under sustained
heavy load a baseline tracked against Vnet learns that drop and the level-2
margin over the core's own voltage shrinks by it. The unit therefore keeps an
own drop ``own[c]`` per core, and every sensor is tracked against its core's
net voltage (Shared datapath).

The estimate is the core's current times a programmed per-rail gain. The
current is the meter's published core power over the rail's interval-mean
modelled voltage, and the divide is replaced by a constant table of
reciprocals with 64 entries, indexed by ``v[11:6]`` of the u8.4 voltage
``v``, so one entry covers 4 voltage codes:

.. code-block:: text

   Q[i] = round(2^17 / (2i + 1))          i = 16 .. 63, no ties as 2i + 1 is odd
   Q[i] = Q[16] = 3972                    i = 0 .. 15
   q    = Q[v[11:6]]                      1,032 to 3,972

So ``q`` is 2^18 over the middle code of the entry. Below 64 codes (0.32 V)
every voltage reads the entry of 64 codes, which overestimates the current,
so a rail whose interval mean is still zero after reset errs on the safe
side. For core ``c`` on rail ``r``, with ``P = core_power[c]``,
``v = vfseq_snsif_vmean_q[r]`` and ``H = own_gain[r]``:

.. code-block:: text

   X   = floor(P * q / 2^12)                            24 bits, exact
   est = min(floor((X * H + 2^15) / 2^16), 255)         u4.4, rounded half up

``P * q`` is below 2^36, so ``X`` needs no saturation, and the estimate
saturates at 255 (15.9375 codes). ``est`` is about ``P * H / (vcode * 2^10)``
with ``vcode`` the voltage in codes. With 5 mV per code, power in nJ per
interval and an interval of ``interval_cycles`` cycles at 533 MHz, a local
resistance of R ohms is programmed as

.. code-block:: text

   H = round(R * 655360 * 533 / interval_cycles)

which is 328 for 0.5 mOhm at the reset interval. ``H`` = 0 makes every
estimate zero. The estimate follows the meter's core power, so a core whose
activity counts saturate within an interval has its drop underestimated as
well as its power.

A publish of the meter is a tick cycle ``T`` in which the meter is not busy,
and the record it loads is seen from ``T+1``. It is fresh when the meter is on
in ``T``:

.. code-block:: text

   meter_on(t) = en_block(t) & en_pmeter(t)
   publish(t)  = regs_units_tick_q(t) & !pmeter_snsif_busy_q(t)
   fresh(t)    = publish(t) & meter_on(t)

The configuration and the enables change only at the end of a tick cycle, so
a fresh publish always loads the record of a pass the meter ran enabled. A
fresh publish in cycle ``T`` starts a pass. The pass reads core ``c`` in cycle
``T+1+c`` for ``c = 0 .. N-1``, with ``P``, ``v`` and ``H`` as they stand in
that cycle, and writes ``est[c]`` at the end of cycle ``T+4+c``. A tick in any
cycle after ``T`` stops the pass, so a core is written only if no tick falls
in cycles ``T+1`` to ``T+4+c``. A fresh publish in that tick starts a new pass
from core 0. With ``interval_cycles`` at or above 384 no tick falls inside a
pass at any size.

A core's estimate is valid from its first write after a fresh publish for as
long as the meter stays on and publishes at every tick. With ``wr[c](t)`` the
write of ``est[c]`` at the end of cycle ``t``:

.. code-block:: text

   valid'[c] = meter_on(t) & !(regs_units_tick_q(t) & pmeter_snsif_busy_q(t))
               & (valid[c] | wr[c](t))
   own[c](t) = valid[c](t) ? est[c](t) : own_worst[r](t)

``est`` and ``valid`` are zero after reset. So a core takes the programmed
worst-case drop of its rail from reset until the first pass after the meter
is enabled has written it, in every cycle in which the meter is off, and from
a tick that finds the meter busy (an overrun, which publishes nothing) until
its next write. Since ``own_worst`` is at or above the drop of the workloads
the rail is characterized for, a baseline tracked against it sits higher than
one tracked against the true drop, and level 2 can only assert early.

``lm_snsif_own`` runs the pass in four stages of one core each: the read
(core power, interval mean, table entry and gain), the 24 x 12 current
product, the 24 x 12 drop product, and the round, saturate and write. Each
multiplier has registered operands and a stage of its own. The estimates and
valid bits are 9 flops per core with explicit enables. The tracker takes the
visit's ``own`` with its rail operands, forms Vmodel less ``D`` in the
visit's second cycle and subtracts the IR drop when its product lands, so
Vcore costs one 13-bit subtract ahead of the existing one and a visit still
starts every six cycles. Its cells in ``make synth`` are given in
Architecture, Area accounting.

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
  ``G = ir_gain[r]``, the own drop ``D = own[s]``, ``margin_set``,
  ``margin_rel`` and ``l1_ref``;
- from cycle ``T+5``: ``code`` of sensor ``s``, the sensor's state, ``B``,
  ``W`` and ``N``, ``range_lo``, ``range_hi``, ``base_shift``, ``warmup``,
  and the freeze flag of rail ``r``.

The visit writes at the end of cycle ``T+11``, so its results are seen from
cycle ``T+12``. It writes only if the sensor is enabled in every cycle from
``T+5`` to ``T+11``.

The IR drop, the core's net voltage and the residual are:

.. code-block:: text

   IR    = floor(G * I / 2^16)                      u8.4
   Vnet  = V - IR if V >= IR, else 0                u8.4
   Vcore = Vnet - D if Vnet >= D, else 0            u8.4, D is u4.4
   KV    = floor((K * Vcore + 8) / 2^4)             u10.8, rounded half up
   res   = clamp(code * 2^8 - KV, -2^(SENSOR_W+8), 2^(SENSOR_W+8) - 1)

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
     - ``B' = res``, ``W' = max(warmup, 2^(base_shift + 2))``,
       ``N' = base_shift``, state ``WARMUP``
     - unchanged
   * - ``WARMUP``
     - ``B' = ewma(B, res)``, ``W' = max(C - 1, 0)``, ``N' = base_shift``,
       state ``ACTIVE`` if ``C <= 1``
     - unchanged
   * - ``ACTIVE``
     - ``B' = ewma(B, res)``
     - unchanged

Here ``C = max(W, 2^(base_shift + 2))`` when ``base_shift`` differs from
``N``, and ``C = W`` otherwise. So ``W'`` counts the baseline updates still
to go, and the sensor turns ``ACTIVE`` with the last of them. At a constant
shift these are the updates that follow the one that took the baseline. The
floor of ``2^(base_shift + 2)`` bounds the share of a droop at admission
that the baseline keeps (Sensor states), and raising
``W`` to it at a change of shift keeps that bound for the new shift. The
floor and the maximum with ``warmup`` are formed once for all sensors, from
the ``base_shift`` and ``warmup`` of cycle ``T+5``, and reach ``2^17`` at
``base_shift`` 15. A later change of ``warmup`` does not alter a count
already loaded.

With ``n = base_shift`` the EWMA rounds half up:

.. code-block:: text

   d         = res - B                              SENSOR_W + 10 bits, signed
   ewma(B,r) = B + floor((d + h) / 2^n)             h = 2^(n-1), or 0 when n = 0

The result always lies between ``B`` and ``res``, so no saturation is needed.

Every written visit also rewrites all four thresholds from the baseline it
writes (``B'``, which is ``B`` when there was no update) and records
``U' = need``. This happens in every state and whether or not the code was in
range or the rail frozen, so a change of need or of Vcore reaches every enabled
sensor within one pass. Each threshold is the baseline plus K times the sum
of its reference and its signed margin. The reference of level 2 is always
the need. The reference of level 1 is the need when ``l1_ref`` is 0 and Vcore
when it is 1, and for Vcore the visit's own rounded product ``KV`` stands for
``K * Vcore``:

.. code-block:: text

   off(ref, m) = K * (need + m)                     ref = need
               = KV + K * m                         ref = Vcore
   Tset[0] = clamp(floor((B' + off(l1_ref, margin_set[0])) / 2^8), 0, 2^SENSOR_W)
   Trel[0] = clamp(floor((B' + off(l1_ref, margin_rel[0])) / 2^8), 0, 2^SENSOR_W)
   Tset[1] = clamp(floor((B' + off(need, margin_set[1])) / 2^8), 0, 2^SENSOR_W)
   Trel[1] = clamp(floor((B' + off(need, margin_rel[1])) / 2^8), 0, 2^SENSOR_W)

The margins are signed, ``need + m`` is a 10-bit signed sum and every offset
fits a 20-bit signed value with 8 fraction bits, so nothing saturates before
the clamp. Since ``B'`` tracks ``code * 2^8 - KV``, ``B' + KV`` is the
sensor's quiet code with 8 fraction bits, and a level on Vnet sits ``K * m``
from it. ``U`` is recorded whatever the reference, and it covers level 2 in
every case.

Each sensor's baseline, warm-up count and its shift, thresholds and ``U``
are written only by its visits. They sit behind a clock gate of their own, open in the cycle of the
sensor's write, and take the write data without a multiplexer. As in the
interval-rate units, every gate is also held open through reset and the first
cycle after it, when the write data is zero, so the stores take their reset
values on a clock edge even when the reset has no falling edge in simulation.
With ``test_mode`` high every gate is open and the stores load the write data
in every cycle.

Rail levels
~~~~~~~~~~~

The unit keeps its own copy of the rail level bits of ``lm_droop``, formed
from its vote flags by the same rule, so that tracking can tell the levels
apart:

.. code-block:: text

   rl'[r][l] = intake_en & (snsif_droop_rail_set_s1[r][l]
                            | (rl[r][l] & snsif_droop_rail_hold_s1[r][l]))

``rl`` is zero after reset and equals the level bits of ``lm_droop`` in every
cycle. A level is on need when it is level 2, or level 1 with ``l1_ref`` = 0:

.. code-block:: text

   need_droop[r](t) = rl[r][1] | (rl[r][0] & !l1_ref)
   vnet_droop[r](t) = rl[r][0] & l1_ref
   snsif_agb_droop_q[r](t+1) = rl'[r][1] | (rl'[r][0] & !l1_ref(t))

``snsif_agb_droop_q`` therefore rises and falls in the same cycles as
``droop_units_rail_droop_q`` when level 1 is on need, and follows level 2
alone when it is on Vnet. It is zero after reset.

Rail hold
~~~~~~~~~

A rail's modelled voltage is not its voltage while the regulator is in
fault, while a request is open, or while its current telemetry is missing,
and the baseline would then learn the error into the level-2 thresholds.
During a ramp Vmodel is the commanded voltage, which is the rail's only if
the regulator follows, so tracking is frozen from every regulator request to
its acknowledge, the whole ramp included. The level-1 mask keeps its own
causes and is not widened to every request. Level 1 on Vnet is masked only
on a fault, on stale telemetry and once the request is open past its
expected ramp, so it keeps detecting transients during a normal ramp. A
request is open past its expected ramp when it is still open once Vmodel,
which ramps at the commanded slew, has reached the requested code:

.. code-block:: text

   late[r](t)        = vfseq_snsif_busy[r] & (vfseq_snsif_vmodel_q[r] == vfseq_snsif_req_q[r] * 2^4)
   track_held[r](t+1) = vfseq_snsif_fault_q[r](t) | vfseq_snsif_busy[r](t) | tel_stale[r](t)
   held[r](t+1)       = vfseq_snsif_fault_q[r](t) | late[r](t) | tel_stale[r](t)

``vfseq_snsif_busy[r]`` is high in exactly the cycles in which
``lm_vr_req[r]`` is high, and while it is high ``vfseq_snsif_req_q[r]``
equals ``lm_vr_code[r]`` of the same cycle. ``track_held`` and ``held`` are
zero after reset, and ``held`` is never set without ``track_held``. While ``track_held`` is set the rail is frozen
(Freeze). While ``held`` is set every level-1 flag of the rail on Vnet is
masked (Transient window). Both hold for either reference. A sensor in
``ACQUIRE`` or ``WARMUP`` also needs an unfrozen rail to move on. At bring-up
the rail valid bit already keeps a rail's sensors out until the boot code is
acknowledged, and a request that opens before a sensor is warm delays its
warm-up to the acknowledge, so the reset protection of ``lm_droop`` lasts
correspondingly longer and can end with the cores already at their requested
ratio. A rail whose requests follow each other without a gap is never
tracked, and its baselines keep the values of the last quiet visit.

Freeze
~~~~~~

Each rail counts the cycles it has been in droop at a level on need, and
separately the cycles it has been in level-1 droop on Vnet:

.. code-block:: text

   need_count' = need_droop ? min(need_count + 1, 2^16 - 1) : 0
   vnet_count' = vnet_droop ? min(vnet_count + 1, 255) : 0
   frozen_need[r](t) = need_droop & (need_count < freeze_max)
   frozen_vnet[r](t) = vnet_droop & (vnet_count < W)
   frozen[r](t)      = frozen_need | frozen_vnet | track_held

Both counts are zero after reset. So a droop at a level on need freezes the
baselines of its rail for at most ``freeze_max`` cycles, and ``freeze_max`` =
0 disables that freeze. Level-1 droop on Vnet freezes them for at most W
cycles, and less when the flags that hold it are masked first.
``track_held`` freezes them for as long as it lasts. It takes no part in
either count, so a request neither uses up the freeze limit of a droop at a
level on need nor raises the timeout below. With W above 255 the Vnet freeze
has no limit of its own and ends with the droop.

``snsif_agb_timeout_q[r](t+1)`` is set when ``frozen_need`` was set in cycle
``t-1`` and in cycle ``t`` the rail is in droop at a level on need but
``frozen_need`` is clear. It is one pulse per need-level droop that outlasts
``freeze_max``, and zero after reset. The adaptive guardband takes it as a
sag that tracking is about to absorb and raises the rail's offset at the next
tick. Level 1 on Vnet never raises it, because it says nothing about the
guardband. The pulse depends on ``frozen_need`` alone, so a need-level droop
that outlasts ``freeze_max`` during a request still raises it, although
tracking resumes only at the acknowledge.

Tracking time constant
~~~~~~~~~~~~~~~~~~~~~~

A load step inside an interval changes two terms of Vcore late. The IR term
takes the current of the latest telemetry valid up to the tick before the one
that publishes it, so a valid reaches Vnet one to two intervals after it
arrives, and the regulator's own averaging window and latency come on top of
that. The own drop follows the meter, which publishes interval k-1 at tick
k+1. For a step inside the interval that ends at tick k, a core's ``own``
first moves in cycle T(k+1)+5+c and holds the first wholly loaded interval
from T(k+2)+5+c, two to three intervals after the step. Until both terms have
landed the baseline sees the step as a change of the sensor's offset. We
require the tracking time constant, ``2^base_shift`` visits of ``6N`` cycles
each, to be at least 16 intervals of the reset ``interval_cycles`` (8,528
cycles), so that the baseline has taken at most about a sixth of a step
(1 - e^(-3/16)) by the time the own drop lands. The reset
``base_shift`` is the smallest ``n`` >= 6 with ``2^n * 6N >= 16 * 533``:

.. list-table::
   :header-rows: 1

   * - Cores
     - Reset ``base_shift``
     - Time constant (cycles)
     - Intervals of 533 cycles
   * - 4
     - 9
     - 12,288
     - 23.1
   * - 8
     - 8
     - 12,288
     - 23.1
   * - 12
     - 7
     - 9,216
     - 17.3
   * - 16
     - 7
     - 12,288
     - 23.1
   * - 24
     - 6
     - 9,216
     - 17.3
   * - 32
     - 6
     - 12,288
     - 23.1
   * - 64
     - 6
     - 24,576
     - 46.1

The apply check does not enforce the rule. Firmware that programs a smaller
``base_shift``, or lengthens the interval without raising it, takes on the
lag, and a share of every load step then moves into the level-2 thresholds
until the baseline has tracked it back out.

Level-1 reset values
~~~~~~~~~~~~~~~~~~~~

At reset level 1 is on Vnet, asserts 3 codes below the quiet code and
releases 1 code below it, with W = 32 cycles. We chose them as follows.

- With both levels a fixed margin above need, a rail that the adaptive
  guardband trims by 30 mV sits inside its level-1 band and is throttled in
  about a third of its cycles. On Vnet the level moves with the rail, so a
  quiet trimmed rail is in neither level.
- The plant's sensor noise is 0.4 codes rms. An assert 3 codes below the
  quiet code, plus up to one code of rounding, is more than seven standard
  deviations away, so noise alone does not raise level 1. The first droop of
  a resonant burst falls about 6 codes, so it crosses the assert on its way
  down, some cycles before it crosses a level-2 assert placed just above
  need.
- A release 1 code below the quiet code ends the run at every peak of a
  ringing droop, so each trough starts a new window.
- W of 32 cycles is three periods of the lowest resonance (50 MHz, 10.7
  cycles a period) and longer than any trough of it, so a ringing droop is
  never masked. A static sag lasts until the next telemetry, up to an
  interval and more, and is masked after 60 ns. The window also bounds the
  Vnet freeze and the increase wait of the Sequencer document.

These values were set from the workload figures above. Their sweep on the
guardband bench is given in Verification, Guardband and current steps.

Cost
~~~~

The transient window adds one 8-bit run count per sensor, and the freeze
rules add an 8-bit Vnet count, two level bits and two hold bits per rail. The
signed margins widen the shared multiplier to 16 x 17 bits signed, and the
two level-1 offsets on Vnet take one 20-bit add each when they are stored.
A generic-gate synthesis of ``lm_snsif`` alone at the default size (yosys
``synth`` and ``abc`` to simple gates, no liberty) gives 25,603 cells and
4,503 flops, against 22,510 cells and 4,191 flops before the change, with
one hold bit per rail. The generic-gate synthesis was not repeated for the
second hold bit, and ``make synth`` of the whole block gives the unit's
cells (Architecture, Area accounting).

Flags and votes
~~~~~~~~~~~~~~~

A sensor is counted in cycle ``t`` when its state is ``ACTIVE`` in cycle
``t`` and in cycle ``t-1``, so a sensor votes from its second active cycle.
Each flag is written at the end of cycle ``t`` from the code of that cycle:

.. code-block:: text

   raw_set[s][l]  = counted(s) & in_range(code) & (code < Tset[s][l])
   raw_hold[s][l] = counted(s) & in_range(code) & (code < Trel[s][l])
   set[s][1]      = raw_set[s][1]
   hold[s][1]     = raw_hold[s][1]
   set[s][0]      = raw_set[s][0] & !masked(s)
   hold[s][0]     = raw_hold[s][0] & !masked(s)

``snsif_droop_set_s1[s][l](t+1)`` is ``set[s][l]`` of cycle ``t`` and likewise
for hold. A bad sensor is never counted, and an out-of-range code never sets a
flag. Level 2 is never masked.

Transient window
~~~~~~~~~~~~~~~~

Each sensor counts the consecutive cycles in which its code has been below
its level-1 release threshold, whatever the reference:

.. code-block:: text

   run'[s]   = raw_hold[s][0] ? min(run[s] + 1, 255) : 0
   masked(s) = l1_ref & ((run[s] >= W) | held[r])

``run`` is zero after reset. Every level-1 assert of a sensor lies inside
such a run, since an assert threshold is never above its release threshold
with legal margins. A sensor whose code goes below its level-1 release in
cycle ``t0`` and stays there therefore raises level-1 flags on Vnet in
cycles ``t0 + 1`` to ``t0 + W`` at most, and none from ``t0 + W + 1``. The
mask ends with the run, in the first cycle in which the code is back at or
above the release threshold (or the sensor is no longer counted or in
range), and the next cycle below the release starts a new window. A masked
flag raises no throttle, takes no part in the rail vote, so it holds no rail
droop and no freeze. ``l1_ref`` = 0 masks nothing. W = 0 masks every level-1
flag on Vnet, and with W above 255 (which the apply check rejects) nothing
is masked by the window.

Votes
~~~~~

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
never above the need of any threshold that can raise a flag. Only the levels
on need take part in this rule. A level-1 threshold on Vnet does not depend
on need, and ``U`` then stands for the level-2 thresholds alone. A sensor that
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
     - state was ``ACTIVE`` in the cycle before
   * - ``blind[r]``
     - blind rail, as above
   * - ``baseline[s]``
     - ``B``, signed with 8 fraction bits
   * - ``own_drop[s]``
     - ``own[s]`` of the cycle before, the own drop in use, u4.4
   * - ``own_valid[s]``
     - ``valid[s]`` of the cycle before, the estimate is in use

The warm flags and the own drop are formed by logic (a state decode and the
choice between the estimate and the configured worst case), so they pass a
register stage before the status port and show the cycle before. The other
fields are flops of the intake and show the current cycle.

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
   * - ``valert_droop_level_q``
     - in
     - rails x 3
     - regulator alert throttle level of each rail, 0 when not tripped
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
below and the stretch timers go to zero, and the ramp follows the alert level
alone (Throttle ramp). The counters keep their values.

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

The target level takes the regulator alert level ``al[r] =
valert_droop_level_q[r](t)`` of the core's rail beside the two droop levels,
``tgt = max(lv'[c][0] ? throttle_l1 : 0, lv'[c][1] ? throttle_l2 : 0,
al[r])``. A rise is a cycle in which either level bit goes from 0 to 1. With
``thr`` the throttle ramp level, ``dwell`` a 16-bit counter and ``den`` the
value of ``droop_en`` in the cycle before (0 after reset):

.. code-block:: text

   if !droop_en and den:             thr' = al[r],          dwell' = 0
   else if tgt >= thr or rise:       thr' = max(tgt, thr),  dwell' = 0
   else if dwell + 1 >= ramp_dwell:  thr' = thr - 1,        dwell' = 0
   else:                             thr' = thr,            dwell' = dwell + 1

So the level jumps up at once, and on release it steps down by one every
``ramp_dwell`` cycles (every cycle when ``ramp_dwell`` is 0 or 1) until it
reaches the target. A new assert restarts the dwell.

The alert level enters the ramp so that a cleared trip leaves the same way
as a droop. While the rail is tripped the ramp is held at least at the alert
level, and when the level input falls to 0 the ramp starts from it and steps
down. The ramp also runs while ``droop_en`` is clear. The level bits are then
zero, so the target is the alert level alone. Only the first cycle with
``droop_en`` clear loads the ramp with the alert level, which drops a droop
level at once, as before, and keeps the alert level. A trip whose ramp is
still stepping down in that cycle loses the rest of its ramp. The enables
change only at an apply, so we accept this.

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
                                  safe_droop_level_q[c](t), al[r](t))

A code crossing an assert threshold at the input flop in cycle ``t`` sets the
flag in ``t+1``, the stretch output in ``t+2`` and the throttle output in
``t+3``. Both outputs are 1 and 7 from reset until the protection ends. An
alert level in its flop in cycle ``t`` is at the throttle output of every
core of the rail in ``t+1``.

Rail state and outputs to the guardband loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rail has its own level bits that follow the votes alone:

.. code-block:: text

   rl'[r][l] = droop_en & (rail_set[r][l] | (rl[r][l] & rail_hold[r][l]))
   droop_units_rail_droop_q[r](t+1) = rl'[r][0] | rl'[r][1]
   droop_agb_stretch_q[r](t+1)      = OR over cores c of r of str'[c]
   droop_agb_mitig_q[r](t+1)        = OR over cores c of r of (str'[c] & !str[c])

``droop_agb_stretch_q`` and ``droop_agb_mitig_q`` see only droop stretches, not
the reset protection. The regulator alert is not a droop event. It reaches
neither the level bits, the stretch, the rail state, these outputs nor the
counters below.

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
- a masked level-1 flag raises nothing: with level 1 on Vnet no sensor flag
  is set at edge 1 from a cycle in which the sensor was masked;
- level 2 is always on need: the level-2 thresholds a visit writes equal the
  need formula from the written baseline and ``U``, whatever ``l1_ref`` is,
  checked for the visits during which K and the margins did not change;
- level 1 on Vnet freezes tracking for at most W cycles: no rail is frozen by
  ``frozen_vnet`` in a cycle after W consecutive cycles of it, and the
  timeout pulse comes only from droop at a level on need;
- ``held`` and ``track_held`` each follow their rule, ``held`` is never set
  without ``track_held``, and a visit that takes its sensor operands while
  its rail is ``track_held`` writes back the baseline it read;
- the request freeze stays out of the freeze limit: the need-level count
  equals the checker's own count of consecutive cycles of droop at a level
  on need, and the timeout pulse equals the one formed from that count;
- the own drop in use is the rail's ``own_worst`` whenever the core's
  estimate is not valid and the estimate otherwise, no estimate is valid in a
  cycle after one with the meter off, and the Vcore a visit multiplies by K
  is Vnet less the visit's own drop, clamped at zero, so it never exceeds
  Vnet and never lies more than 255/16 codes below it;
- the throttle ramp steps down by at most one level per cycle, and only
  after the dwell;
- a core's throttle output is at least its rail's alert level of the cycle
  before, and the ramp never sits below that level, whatever the enables;
- a stretch lasts at least ``stretch_hold`` cycles, and the outputs are 1 and
  7 while the reset protection is on.

Unit testbenches
----------------

Both units have a C++ Verilator testbench with a cycle model written from
this document. The model and the unit run side by side, and every output
(flags, votes, need, ready, status, stretch, throttle, rail outputs and
counters) is compared in every cycle. The bound checkers are on, the initial
state is random (``+verilator+rand+reset+2``) and the seeds are fixed.

The ``lm_snsif`` testbench drives a simple sensor plant (code = K x (Vmodel -
IR drop) + offset + noise, with droops per sensor and per rail, and stuck,
high and low faults). Its directed parts are baseline convergence and a
commanded voltage step without a droop flag, thresholds and votes, need
propagation against the bound above, range and stuck faults with
re-admission and warm-up, vote clamping and a blind rail, IR compensation,
the rail valid bits, blind rails in warm-up, with every sensor off or bad and
with the intake disabled, and the one-cycle need of a rail with every sensor
off, bad or not yet valid. For level 1 on Vnet it adds the mask after
exactly W cycles below the release, the unmask on release and a new assert
on the next droop, the freeze limits of both kinds and the timeout pulse of
need-level droop only, the hold of a rail by a regulator fault, a request
past its ramp and stale telemetry, and a ramp of 18 codes whose regulator
never follows. There the baselines stay unchanged from the first visit
after the request through the ramp, the late request and the fault, level 1
on Vnet is masked once Vmodel has reached the request, a droop one code
below the earlier level-2 assert sets level 2, and tracking resumes when the
fault clears. A normal request acknowledged on time raises level 1 on Vnet
during its ramp. A request open within its ramp raises no timeout however
long it lasts, and a level-2 droop inside it times out ``freeze_max`` + 1
cycles after the rail enters droop, as it does without a request. The
testbench also covers the level-1 thresholds of both
references with negative margins. For the own drop it checks the estimate of every core against an
independent computation of the formulas above at corner powers, voltages and
gains (zero power, the largest power, voltages below 64 codes and at the top
of the table, saturation at 255), the worst-case drop from reset, with the
meter off and after an overrun, the write order of a pass and a pass cut short
by a tick, and the level-2 thresholds of a loaded core with the estimate and
with the worst-case drop in use. A random part then changes the configuration, enables,
need, current, Vmodel, core power, interval mean, ticks, meter busy and enable,
faults and clears, with resets in between.

The ``lm_droop`` testbench covers the reset protection, the two- and
three-edge latency on every core, hysteresis through own and rail hold flags,
the exact ramp timing, the stretch hold, the counters and a reset in the
middle of a droop. For the alert level it covers the one-edge latency on
every core of each rail and on every rail at once, with no droop event, the
release ramp from the alert level with ``en_droop`` set and clear, an alert
under a deeper droop, the droop response switched off above an alert level,
and an alert under the reset protection. A random part follows, with alert
levels raised and dropped per rail.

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
