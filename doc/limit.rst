Limit Loops and Budget Allocator
================================

``lm_limit`` turns the measured package power, rail currents and core
temperatures into a package budget and a ratio cap per core. ``lm_alloc``
spreads that budget over the cores by water-filling on firmware weights. Both
are interval-rate units. A pass starts in the cycle after ``regs_units_tick_q``
(tick k), reads only values published at tick k and the active configuration,
raises its busy flag until it is done, and its results are published at tick
k+1. Each unit sits behind its own ``lm_clk_gate``, enabled by busy, the tick
or a flop that is set through reset and for the first cycle after it, and
forced open by ``test_mode``. The gate is open during reset because a reset
that is low from power-up has no falling edge in simulation, and the flops
behind the gate then take their reset values only on a clock edge, the second
one after time zero. The reset itself is kept off the enable path.

All frequency quantities are ratio codes and a budget is a sum of ratio codes.
Every computation below is exact integer arithmetic unless a shift is named.
A right shift of a signed value is arithmetic, so it rounds toward minus
infinity. ``sat16(x)``, ``sat24(x)`` and ``sat34(x)`` clamp ``x`` to the range
of a signed integer of that many bits, for example [-2^23, 2^23 - 1] for
``sat24``. ``clamp(x, a, b)`` is ``min(max(x, a), b)``.

The configuration used by the pass started at tick k is the configuration
active in the interval after tick k, that is the one applied at tick k if an
apply happened there. It stays unchanged until tick k+1, when it is also used
to form the published record.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Unit
     - Dir
     - Type
     - Use
   * - ``clk``, ``rst_n``, ``test_mode``
     - both
     - in
     - 1 each
     - clock, asynchronous reset, clock-gate override
   * - ``regs_units_tick_q``
     - both
     - in
     - 1
     - starts a pass, loads the published record
   * - ``regs_units_applied_q``
     - ``lm_limit``
     - in
     - 1
     - holds the trim for one pass after an apply, loads the package margin
   * - ``regs_units_ctrl_q``
     - both
     - in
     - ``lm_ctrl_cfg_t``
     - ``en_block``, ``en_limit``, ``en_alloc``
   * - ``regs_limit_cfg_q``
     - ``lm_limit``
     - in
     - ``lm_limit_cfg_t``
     - limits, gains, margins, caps
   * - ``regs_units_safe_cfg_q``
     - ``lm_limit``
     - in
     - ``lm_safe_cfg_t``
     - ``failsafe_ratio``
   * - ``pmeter_limit_pub_q``
     - ``lm_limit``
     - in
     - ``lm_pmeter_pub_t``
     - ``pkg_power``, ``rail_curr``, ``tel_stale``
   * - ``therm_limit_pub_q``
     - ``lm_limit``
     - in
     - ``lm_therm_pub_t``
     - ``temp``
   * - ``alloc_limit_pub_q``
     - ``lm_limit``
     - in
     - ``lm_alloc_pub_t``
     - ``target``, ``sum``
   * - ``valert_limit_pub_q``
     - ``lm_limit``
     - in
     - ``lm_valert_pub_t``
     - ``reload``, ``freeze``, ``ceiling``
   * - ``limit_units_pub_q``
     - ``lm_limit``
     - out
     - ``lm_limit_pub_t``
     - published budget, caps and loop states
   * - ``limit_regs_busy_q``
     - ``lm_limit``
     - out
     - 1
     - pass in progress
   * - ``regs_alloc_cfg_q``
     - ``lm_alloc``
     - in
     - ``lm_alloc_cfg_t``
     - ``weight``, ``floor``
   * - ``limit_alloc_pub_q``
     - ``lm_alloc``
     - in
     - ``lm_limit_pub_t``
     - ``budget``, ``cap``
   * - ``valert_alloc_cap_q``
     - ``lm_alloc``
     - in
     - ``NUM_CORES`` x 8
     - alert cap of each core, all ones when not capped
   * - ``alloc_units_pub_q``
     - ``lm_alloc``
     - out
     - ``lm_alloc_pub_t``
     - published targets, level, sum, infeasible flag
   * - ``alloc_regs_busy_q``
     - ``lm_alloc``
     - out
     - 1
     - pass in progress

Limit loops
-----------

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Note
   * - ``sust_kp``, ``sust_ki``, ``trim_ki``, ``burst_kp``, ``burst_ki``,
       ``curr_kp``, ``curr_ki``, ``therm_kp``, ``therm_ki``
     - unsigned 16 bits, value = field x 2^-16
     - output units per input unit per interval
   * - loop state ``u``
     - unsigned 32 bits, value = field x 2^-16
     - the loop output with 16 fraction bits
   * - EWMA state ``S``
     - unsigned 44 bits, value = field x 2^-20
     - power in nJ per interval
   * - ``trim``
     - signed 25 bits, integer nJ per interval
     - published as is
   * - error ``e`` and measurement step ``dm`` of a PI loop
     - signed 24 bits after ``sat24``
     -
   * - ``rail_curr``, ``curr_limit``
     - unsigned 16 bits, 1/32 A
     - full scale 2,048 A
   * - products ``ki x e`` and ``kp x dm``
     - signed 34 bits after ``sat34``
     - value x 2^-16
   * - trim error ``e_t``
     - signed 16 bits after ``sat16``
     -
   * - package margin ``M_pkg``
     - unsigned 16 bits
     - ``min(aw_margin x NUM_CORES, 65535)``

The gains carry 16 fraction bits because a package loop needs gains near
0.002 codes per nJ.

Loops
~~~~~

Every loop except the trim is the same PI update in velocity form with the
proportional term on the measurement. Its state ``u`` is the loop output
itself, so saturation and anti-windup act on one register.

.. list-table::
   :header-rows: 1

   * - Loop
     - Measurement ``m``
     - Setpoint ``s``
     - Gains
     - Applied ``A``
     - Margin ``M``
     - Range ``R``
   * - thermal, core c
     - ``temp[c]`` (u10.4)
     - ``temp_limit[c] x 16``
     - ``therm_kp``, ``therm_ki``
     - ``target[c]``
     - ``aw_margin``
     - 255
   * - current, rail r
     - lowest of ``rail_curr[r]`` and the samples of the two previous passes
     - ``curr_limit[r]``
     - ``curr_kp``, ``curr_ki``
     - max of ``target[c]`` over the cores of rail r
     - ``aw_margin``
     - 255
   * - burst
     - ``pkg_power``
     - ``s_b`` of this pass
     - ``burst_kp``, ``burst_ki``
     - alloc ``sum``
     - ``M_pkg``
     - ``pkg_max``
   * - sustained
     - ``pkg_power``
     - ``sust_limit + trim`` of this pass
     - ``sust_kp``, ``sust_ki``
     - alloc ``sum``
     - ``M_pkg``
     - ``pkg_max``

The thermal setpoint scales the thermal code of ``temp_limit`` to the u10.4
format of ``temp``, so both count 1/128 C. ``target`` and ``sum`` come from
``alloc_limit_pub_q``.

The update of one loop, with ``m_prev`` the measurement the loop used in its
previous pass, is:

#. ``d = s - m`` and ``dm = sat24(m - m_prev)``.
#. ``e = 0`` if ``-a < d < b`` and the loop is not chasing. Otherwise
   ``e = sat24(d)`` if ``d < b``, and ``e = sat24(min(q, r))`` with the rise
   error ``q`` if ``d >= b``.
#. ``u1 = u + sat34(ki x e) - sat34(kp x dm)``, exact, as a signed value.
#. ``u2 = clamp(u1, (A - M) x 2^16, (A + M) x 2^16)``, the tracking clamp.
#. ``u3 = clamp(u2, 0, R x 2^16)``, the saturation.
#. ``u = u3`` and ``m_prev = m``. A current loop also sets its chase flag
   ``h`` when ``e < 0`` and clears it otherwise, and sets its approach flag
   ``g`` when it is approaching and clears it otherwise. The loop output is
   ``u3 >> 16``.

The rise bound is ``r = floor(s / 8)`` for the current, burst and sustained
loops. The thermal loops have no rise bound (``r = d``). The dead band of a
current loop reaches ``b = floor(s / 64)`` below the setpoint and
``a = floor(s / 128)`` above it, and the other loops have none
(``a = b = 0``). A current loop is approaching when ``d >= b`` and either
``g`` is set or ``d > t``, with the approach threshold ``t = floor(s / 4)``.
The rise error of an approaching loop is
``q = floor((d - b) / 2)``, half its distance to the lower edge of its band,
and that of every other loop is ``q = d``. ``d - b`` is never negative where
``q`` is used, so the halving is a right shift of a non-negative 27-bit
value. A current loop is chasing when ``h`` is set and
``d < -c``, with the settle margin ``c = floor(s / 256)``. The other loops
never chase, and with no dead band they need not. ``r``, ``t``,
``a``, ``b`` and ``c`` are 0 when ``s`` is not positive, where ``d`` cannot
be positive either. ``A - M`` can be negative and ``A + M`` can exceed
``R``. The tracking clamp comes first, so when ``A - M`` is above ``R`` the
state settles at ``R x 2^16``.

The tracking clamp keeps every output within the margin of what was actually
applied, above and below. A loop that is not in control therefore waits one
margin above the applied value, and a loop held up by floors (a limit below
the floor sum) waits one margin below it. Both take over in the next pass
when conditions change.

Rise bound
~~~~~~~~~~

The rise bound limits how fast a package or current loop raises its output
while the measurement is far below the setpoint, as after a release from
below the floors or from a ceiling of 0. The output then climbs by at most
``ki x s / 8 x 2^-16`` per pass, which the four intervals from a published
value to its measurement can follow. A fall is never bounded, so a sudden rise of power is cut as fast as
before. Without the bound the burst loop released from below the floors
raised its budget by a whole package margin per pass. Power reached 2.39
times the burst limit in an 8-interval mean and the 2^5 window peaked at
1.070 of the limit (``make windup``).

The bound also slows a loop that is not in control while it follows a rising
applied value from one margin above it, and the thermal loops are left out
for that reason. With small gains, a thermal loop far below its limit would
otherwise hold back frequency increases. At ki 32 and a limit of 87.5 C it would have
climbed 0.68 codes per pass instead of 3.1, and ``model_pipeline`` found the
targets still climbing after its 40 intervals of settling. A core heats far
more slowly than the ceiling moves, so the thermal loop has no release
overshoot to bound.

Current loop
~~~~~~~~~~~~

The current loop differs from the others in four ways, all because of how
rail current moves on a loaded rail:

- It acts on the lowest of this pass's ``rail_curr[r]`` and the samples of
  the two previous passes. Each change of a rail's voltage code lets its
  current jump by about 12% while the droop thresholds follow, and the jump
  often spans two telemetry windows. The loop sees it when it is already
  over, and integrating it only moves the voltage again, which starts the
  next jump. A real rise of current is seen up to two passes later.
- Its dead band reaches ``s / 64`` below the setpoint and ``s / 128``
  above it. The rail's frequency increases wait while the rail is in droop,
  so a higher ceiling mostly raises the rail voltage, and the current then
  moves in steps of about 1.5 to 2.5% at each V-F point. The band is 2.3%
  wide, so the loop can rest on one point. It lies low because the jump at a
  voltage change always raises the current, and so does the drift at a
  fixed ceiling (leakage warming), so the 8-interval mean runs above the
  level that the loop measures.
- A loop that left its band above the setpoint chases. It keeps lowering its
  output inside the band until its error is within ``s / 256`` or changes
  sign, so it crosses to the V-F point below the setpoint and rests there.
  Without the chase the integrator stopped as soon as it was back inside the
  band, the drift held the current at the band edge, and the jump of the
  next voltage change took the 8-interval mean out of the 2% band. A loop
  below its band does not chase. While the rail is in droop a rising ceiling
  raises the voltage and not yet the frequency, so a ceiling driven on
  through the band can run ahead of the running ratio, and the frequency
  then catches up in one step when the rail leaves droop.
- A loop that finds itself more than a quarter of its setpoint below it,
  as after a release from a ceiling of 0, approaches its band. It aims at
  the lower edge of the band instead of the setpoint and integrates half
  the distance to it, until it is inside the band. It climbs at the rise
  bound until it is
  about a quarter of the setpoint below the limit, then slows in proportion
  to the distance left and enters the band from below. A published ceiling
  reaches the measured current four passes later, and the lowest of three
  samples shows a rising current up to two passes after that. When the
  loop integrated its whole error up to the setpoint, the ceiling ran 10 to
  15 codes past the point that holds the limit during those six passes. It
  then had to come down one voltage point at a time at errors of 1 to 2%,
  each point with its own jump, while the warming package drove the current
  up, and the release took up to 324 us to settle. Once inside the band the
  loop acts at its full gain again. At half gain a loop resting on the
  lower band edge followed a current that drifted down (a cooling package)
  too slowly, and left the 2% band before it had raised the voltage by one
  point. A rise of current is cut at the full gain in either case. The
  threshold lies above the 10% limit steps of ``make limits``. With the
  approach started at the rise bound instead, the step up of 10% at the
  lower setpoint sometimes started it too, and at kp 96 and ki 288 the
  current then drifted through the band and settled only after 363 us.

Regulator alert
~~~~~~~~~~~~~~~

``lm_valert`` publishes a ``reload``, a ``freeze`` and a ``ceiling`` entry
per rail at every tick (Regulator alert, Published record), and the pass that
follows reads them. They change the current loop of that rail only, in what
its update tracks and in what is written back.

- With ``reload[r]`` set the pass makes no PI update for rail r. When the
  loop output ``u >> 16`` is above ``ceiling[r]`` the state is loaded with
  ``ceiling[r] x 2^16`` and the chase and approach flags are cleared.
  Otherwise the state and both flags are kept, so a reload never raises the
  ceiling.
- With ``freeze[r]`` set and ``reload[r]`` clear the update runs with
  ``A = ceiling[r]`` in place of the highest target of the rail, so the
  tracking window is centred on the reloaded value. The new state is the
  lower of ``u3`` and the old ``u``. The ceiling can fall inside the window
  but never rises, because the telemetry of throttled intervals understates
  the load.
- In both cases ``m_prev`` and the two previous samples move on as in any
  enabled pass, so the first update after a reload takes its measurement step
  from the reload pass.
- A stale rail takes the fail-safe ceiling as before, which overrides both
  rules.

A state that a reload left below ``ceiling[r] - aw_margin`` stays where it is
through the freeze, since the tracking clamp could only raise it. A state
above ``ceiling[r] + aw_margin``, as after a stale pass with a high fail-safe
ratio, falls to that edge in the next frozen pass. Once ``freeze[r]`` is
clear the loop runs as before, and the rise bound limits how fast the ceiling
climbs back.

EWMAs
~~~~~

Both windows filter ``pkg_power`` (``P``) with the same rule and their own
shift (``sust_shift`` up to 20, ``burst_shift`` up to 12)::

    S = S + (((P << 20) - S) >>> shift)

The difference is a signed 45-bit value. The new state always lies between the
old state and ``P << 20``, so no saturation is needed. The published
``sust_ewma`` and ``burst_ewma`` are ``S >> 20`` of the new states, and the
burst setpoint of the same pass is formed from this ``burst_ewma``.

Burst setpoint
~~~~~~~~~~~~~~

The burst loop holds interval power at a setpoint ``s_b`` that closes a fixed
fraction of the headroom left in the burst window. With ``E = burst_ewma`` of
this pass, all values exact signed integers::

    h   = burst_limit - E
    k   = max(burst_shift - 5, 0)
    s_b = clamp(E + h x 2^k, 0, 2^24 - 1)

Power held at ``s_b`` moves the window by ``h x 2^(k - burst_shift)`` in one
interval, which is 1/32 of the headroom for ``burst_shift`` of 5 or more.
For those shifts the window approaches ``burst_limit`` from either side with a
time constant of 32 intervals and never needs to cross it. While the window is low
the loop grants power above ``burst_limit``, and once the window is above the
limit the setpoint falls below it to pull the window back. For
``burst_shift`` of 5 or less ``k`` is zero and ``s_b`` equals ``burst_limit``,
so the loop holds interval power at the limit as the sustained loop does.

We do not use ``k = burst_shift``, the largest power that keeps the next
window value at the limit. The budget reaches the metered power about four
intervals later, and an activity step at fixed targets can double the power
before the loop has cut the budget. The excess of those intervals has to fit
in the headroom left by the setpoint. With a time constant of 16 intervals
(``k = burst_shift - 4``) the 2^5 window of ``target_capping`` still peaked at
1.085 of the burst limit after the step to heavy work, against 0.999 with the
rule above.

Gains alone do not meet the target. With the loop still acting on the window
and ``burst_kp`` raised to 2048, every step of ``target_capping`` settled but
the window peaked at 1.116 of the burst limit after the step to heavy work.

Trim
~~~~

The outer loop of the sustained cascade is an integrator in nJ::

    e_t  = sat16(sust_limit - sust_ewma)
    trim = clamp(trim + ((trim_ki x e_t) >>> 16), -trim_range, trim_range)

``sust_ewma`` is the value of this pass. The trim integrates only when the
sustained update of the previous pass was unclamped, that is when its ``u3``
equalled its ``u1``, and no configuration was applied at the tick that
started this pass (``regs_units_applied_q`` high in the first cycle of the
pass). Otherwise the increment is zero and only the clamp is applied. A held
trim keeps the outer loop from winding up while the burst loop, the package
maximum, low demand or the floors set the budget.

Power above the sustained limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sustained window does not let package power run above the sustained
limit while the window average is below it. The inner loop holds the power of
every interval, ``pkg_power``, at ``sust_limit + trim``, and the window acts
only through the trim, which stays within ``trim_range`` of zero. Once the
inner loop has settled, the mean interval power is therefore within
``trim_range`` of ``sust_limit`` whatever the window holds. With
``trim_range`` at 2% of ``sust_limit``, as in the tuning below, settled power
never runs more than 2% above the limit.

A burst above the sustained limit is never granted, so the burst loop binds
only where ``burst_limit`` is below ``sust_limit + trim``. Interval power can
run above ``burst_limit`` while the burst window is below it, by up to
``2^k`` times the headroom of the window.

We measure settling on interval power in both cases. A step has settled once
the mean package power over every 8 intervals stays within 2% of the limit
that binds, ``sust_limit`` for the sustained loop and ``burst_limit`` for the
burst loop.

Order of a pass
~~~~~~~~~~~~~~~

Within a pass the results are as if the steps ran in this order:

#. both EWMAs,
#. the trim and the burst setpoint,
#. the thermal loops, core 0 first,
#. the current loops, rail 0 first,
#. the burst loop,
#. the sustained loop.

Loops share no state except that the burst setpoint uses the new
``burst_ewma`` and the sustained loop uses the new ``trim``. The order
therefore matters only for those two.

Telemetry and enable
~~~~~~~~~~~~~~~~~~~~

The loops run when ``en_block`` and ``en_limit`` are both set. Otherwise a pass
sets every state to its reset value and ends.

.. list-table::
   :header-rows: 1

   * - State
     - Reset and disabled value
   * - ``u`` of the sustained and burst loops
     - 65535 x 2^16
   * - ``u`` of the current and thermal loops
     - 255 x 2^16
   * - ``trim``, both ``S``, every ``m_prev``, each rail's two previous
       samples, chase flag and approach flag
     - 0
   * - primed flag, sustained-unclamped flag
     - 0

The ``m_prev`` of a thermal loop is neither reset nor cleared in the
hardware, because a pass that finds the primed flag clear does not read it.
The published record is the same either way.

The first enabled pass after reset or after a disabled pass finds the primed
flag clear. It loads both EWMAs with ``P << 20`` instead of filtering, uses
``dm = 0`` in every loop and ``rail_curr[r]`` alone as the current
measurement, loads both previous samples of each rail with ``rail_curr[r]``,
holds the trim (the unclamped flag is clear), and
sets the primed flag. Every loop then starts from its reset state, which the
tracking clamp pulls to one margin above the applied value at once.

When ``tel_stale[r]`` is set in ``pmeter_limit_pub_q`` the current loop of rail r
is not run. Its state is set to ``failsafe_ratio x 2^16``, its ``m_prev`` to
``rail_curr[r]`` and its chase and approach flags are cleared, so the rail ceiling is the
fail-safe ratio and the loop resumes from it without a proportional kick once
telemetry returns. The previous samples move on with ``m_prev`` in every
enabled pass, stale or not. A stale rail
has no effect while the loops are disabled.

Bumpless change
~~~~~~~~~~~~~~~

Because the proportional term acts on the change of the measurement, a change
of ``kp`` at an apply scales only future measurement steps, and a change of
``ki``, of a limit or of ``burst_shift`` changes only the integral step of
the next pass. No loop output steps at an apply, so no integrator correction
is needed. The integral
step of one pass is at most ``sat34(ki x 2^23) x 2^-16``.

Published record
~~~~~~~~~~~~~~~~

At every tick ``limit_units_pub_q`` is loaded from the loop states as they
stand, using the configuration active in the tick cycle. It resets to zero.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``sust_budget``, ``burst_budget``
     - ``u >> 16`` of the loop
   * - ``budget``
     - ``min(sust_budget, burst_budget, pkg_max)``
   * - ``rail_ceil[r]``
     - ``u >> 16`` of the current loop of rail r
   * - ``therm_ceil[c]``
     - ``u >> 16`` of the thermal loop of core c
   * - ``cap[c]``
     - ``min(therm_ceil[c], rail_ceil[rail of c], core_max[c], request[c])``
   * - ``trim``
     - the trim
   * - ``sust_ewma``, ``burst_ewma``
     - ``S >> 20`` of each window

With the loops disabled this gives ``budget = pkg_max`` and
``cap[c] = min(core_max[c], request[c])``. The budget is the lowest of the
package limits and each cap the lowest of the core limits, so the lowest
allowed value always wins.

Tuning
~~~~~~

For a package of 32 cores at about 160 codes per core and about 60 nJ per
interval per code, the sustained loop sees a gain of about 60 nJ per budget
code and four intervals of delay from a published budget to the power it
meters. The values below settle a 10% limit step in about 20 intervals in a
plant with that gain and delay, well inside 200 intervals. The 24-bit error
range matters after a change of activity at fixed targets. Power can then
jump to twice the limit, and a 16-bit error would cap the integral step at
about 64 codes per interval and let the burst window overshoot. Other packages scale
``sust_ki`` and ``burst_ki`` with the inverse of their nJ per code.

A rail of eight cores on heavy work moves about 0.86 A, or 27 telemetry
steps, per ceiling code on average, with the same four intervals of delay,
but in steps of one V-F point. The gains set how fast the current loop moves
between points, while the dead band, the chase and the approach decide where
it rests. Near the boundary of two V-F points one ceiling code moves the
current by 60 to 90 telemetry steps, and a rise is seen six passes after the
ceiling that caused it, so the loop can overshoot by several codes there.
``make limits`` misses the 200 us settling on four of its fifteen current
steps, all at ki 384 or 480, and meets every step at ki 288. The release
from a ceiling of 0 in ``make windup`` settles within 200 us only at kp 160
and ki 288 (Verification, Current, thermal and critical temperature).
Other rails scale both gains with the inverse of their steps per code.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``sust_kp``, ``sust_ki``
     - 64, 128
   * - ``burst_kp``, ``burst_ki``
     - 64, 128
   * - ``curr_kp``, ``curr_ki``
     - 128, 384
   * - ``trim_ki``, ``trim_range``
     - 1, 2% of ``sust_limit``
   * - ``aw_margin``
     - 16

Budget allocator
----------------

For each core ``hi[c] = min(cap[c], alert_cap[c])`` and
``lo[c] = min(floor[c], hi[c])``, so a floor never lifts a core above its cap.
``alert_cap[c]`` is ``valert_alloc_cap_q[c]``, the ratio the core had
acknowledged at the trip of its rail while the rail is tripped or in its hold,
and all ones otherwise. Like the current and thermal ceilings, which reach the
allocator through ``cap``, the alert cap wins over the floor. Budget freed on
one core of a tripped rail therefore cannot raise another core of that rail. With weight ``w[c]`` and a 16-bit level
``L``::

    share[c](L) = (w[c] x L) >> 8
    t[c](L)     = clamp(share[c](L), lo[c], hi[c])
    sum(L)      = t[0](L) + ... + t[NUM_CORES-1](L)

``sum(L)`` never decreases as ``L`` grows. With budget ``B`` the pass first
forms ``sum_lo`` (every core at ``lo``) and ``sum_hi`` (every core at ``hi``),
then takes the first matching row.

.. list-table::
   :header-rows: 1

   * - Case
     - ``target[c]``
     - ``level``
     - ``infeasible``
   * - ``en_block`` and ``en_alloc`` not both set
     - ``hi[c]``
     - 0
     - 0
   * - ``sum_lo > B``
     - ``lo[c]``
     - 0
     - 1
   * - ``sum_hi <= B``
     - ``hi[c]``
     - 65535
     - 0
   * - otherwise
     - ``t[c](L)``
     - ``L``
     - 0

In the last row ``L`` is the largest level with ``sum(L) <= B``, found by
bisection from the most significant bit: starting from ``L = 0``, for bit 15
down to bit 0 the trial ``L | 2^bit`` is kept when its sum does not exceed
``B``. ``sum(0) = sum_lo <= B`` holds there, so the result is exact. The
published ``sum`` is the sum of the published targets in every row, and
``alloc_units_pub_q`` resets to zero.

A core of weight zero stays at ``lo`` unless every cap fits, and cores of equal
weight and equal bounds get equal targets.

Hardware
--------

``lm_limit`` runs its ``N = NUM_CORES + NUM_RAILS + 2`` PI updates on one
pipelined datapath that accepts one update per cycle, in the order of the
pass above. Each product is formed from two 16 x 12 partial products of the
high and low halves of the 24-bit operand, and the two pairs of multipliers
sit alone in their stages with registered operands. An update is written back
eight cycles after it is issued. The saturation stage also applies the
dead band, the chase and the rise bound, which the stage before it forms from
the setpoint, and the chase and approach flags travel with the update to its
write-back. The stage before it also forms the rise error of an approaching
loop as one sum of three terms (``s - m - b``), so no two adders sit in
series. Every update carries its loop kind, and each stage selects the gain,
margin or range it needs from the configuration, which holds still through
the pass. The EWMAs, the trim and the burst setpoint are formed by a short
prelude while the thermal updates run. The maximum target of each rail is a
running maximum over its cores as their thermal updates issue, one target a
cycle, and it is complete before the rail's own update issues. The EWMA state update is split over two stages and the new
windows are ready in cycle 5. The burst setpoint takes three more stages
(headroom, shift, then add and clamp), so the burst update issues in cycle
``max(N - 1, 8)``. The shifted headroom is saturated to a signed 26-bit value
before the add, which leaves the clamped setpoint unchanged. The sustained
update waits for the trim, which is ready after cycle 9, so it issues in cycle
``max(N, 10)``.

The alert changes no stage of the datapath. The operand select takes
``ceiling[r]`` as the applied value of a frozen rail, and the write-back of a
current loop picks the PI result, the old state or the reloaded value. The
write-back index selects one old state and one record entry, so the unit has
one state compare for the freeze and one ratio compare for the reload,
whatever the number of rails. The record is loaded at the tick and holds
through the pass, so the write-back reads the same entry as the issue.

The stage registers of the PI datapath, of the EWMA steps and of the trim
and burst setpoint are loaded in every cycle of the pass without an enable.
Each is read only in the cycle after it is formed, the PI stages only while
their valid bit is set, and their inputs hold still through the pass. The
state of each thermal loop and each current loop sits behind a clock gate of
its own, opened for the loop's write-back, for a disabled pass and in the
first cycle after reset. All cores therefore share one data input and no
flop of the state needs an enable multiplexer. A ceiling never exceeds 255,
so the state of a thermal or current loop is held in 24 bits.

``lm_alloc`` evaluates eight cores per cycle with eight 8 x 16 multipliers.
A clamp stage also adds the lanes in pairs, the next stage adds the pairs, and
an accumulator adds the groups. One trial of the bisection is a sweep of
``G = ceil(NUM_CORES / 8)`` groups, and the next trial starts in the cycle
after the decision on the last one. A pass spends one cycle on the enables,
sweeps once for ``sum_lo`` and once for ``sum_hi``, 16 times for the bisection
in the last case of the table, and once more to write the targets.

Inside the unit gate of ``lm_alloc``, the flops that are written together
have gates of their own instead of hold multiplexers: each of the four
pipeline stages, each group of eight targets (opened by the final sweep of
that group) and the published record. The operand select picks a group's
caps, alert caps and floors, and the three compares of a lane (alert cap
against cap, each of them against the floor) run side by side, so both bounds
are one compare deep. The target gates are also open while the unit gate is held
open for reset, and the targets then take zeros, because the pipeline flops
have no reset.

Overrun
~~~~~~~

A tick that finds either unit busy drops its pass and starts a new one in the
next cycle, and the unit's record holds at that tick (Architecture, Interval
pipeline). The step count of ``lm_limit`` starts again at 1, so with cycle 1
the first cycle after the tick that started the dropped pass, its state is
written as follows:

.. list-table::
   :header-rows: 1

   * - State
     - Written at the end of cycle
   * - both ``S``
     - 4
   * - ``trim``
     - 8
   * - ``u`` and ``m_prev`` of the thermal loop of core c
     - c + 9
   * - ``u``, ``m_prev``, chase and approach flags and both previous samples of the
       current loop of rail r
     - ``NUM_CORES`` + r + 9
   * - ``u`` and ``m_prev`` of the burst loop
     - ``max(N - 1, 8)`` + 8
   * - ``u``, ``m_prev`` and the unclamped flag of the sustained loop, and
       the primed flag
     - ``max(N, 10)`` + 8

A dropped pass keeps the writes due up to and including the tick cycle and
makes no other. ``m_prev`` is written with ``u``, eight cycles after the
update is issued, and an update of the dropped pass that comes back after the
tick is discarded. No update of the new pass comes back before its cycle 9,
so the two cannot be confused. An apply at the tick that started the dropped
pass has cleared the unclamped flag in cycle 1, and the flag stays clear.

``lm_alloc`` keeps no state from one pass to the next. Its targets, level,
sum and infeasible flag are working values that every pass writes again
before its end, so a dropped pass leaves nothing behind once the new one is
done.

Busy cycles
~~~~~~~~~~~

The busy flag rises in the cycle after the tick and stays high for the
number of cycles below.

.. list-table::
   :header-rows: 1

   * - Unit and case
     - Busy cycles
   * - ``lm_limit`` enabled
     - ``max(N, 10) + 8``
   * - ``lm_limit`` disabled
     - 1
   * - ``lm_alloc`` bisection
     - ``19 G + 91``
   * - ``lm_alloc`` budget below the floors or every cap fits
     - ``3 G + 11``
   * - ``lm_alloc`` disabled
     - ``G + 6``

.. list-table::
   :header-rows: 1

   * - Cores x rails
     - ``lm_limit``
     - ``lm_alloc`` worst case
   * - 4 x 1
     - 18
     - 110
   * - 32 x 4
     - 46
     - 167
   * - 40 x 8
     - 58
     - 186
   * - 64 x 1
     - 75
     - 243
   * - 64 x 8
     - 82
     - 243

Both units are well inside ``INTERVAL_CYCLES_MIN`` (384) at every size.

Assertions
----------

The bound checkers ``lm_limit_chk``, ``lm_limit_pi_chk`` and ``lm_alloc_chk``
hold these properties:

- busy is low in every tick cycle, so a pass never overruns
  (``a_no_overrun``, turned off by ``+lm_early_ticks`` in the early-tick
  tests),
- busy is high in the cycle after every tick, and a tick that finds the unit
  busy leaves its record unchanged,
- ``budget <= pkg_max``, and each ``cap[c]`` is at most ``core_max[c]``,
  ``request[c]`` and its two ceilings,
- every loop state written lies within its saturation range and, for the PI
  loops, within its tracking window or at the range limit,
- an update integrates an error inside the dead band only while chasing, an
  error it integrates is negative exactly when ``d`` is and positive only
  when ``d`` is, and the chase flag it writes back is set exactly when that
  error is negative,
- only a current loop with ``d >= b`` approaches, every current loop with
  ``d > t`` approaches, and an approaching loop integrates an error between 0
  and half of ``d - b``,
- ``-trim_range <= trim <= trim_range``,
- each published target lies in ``[lo[c], hi[c]]`` of its pass,
- the published ``sum`` is the sum of the targets, and at most the budget
  unless ``infeasible`` is set or the allocator is disabled,
- a published record changes only in the cycle after a tick,
- a reload never raises the state of a current loop, and leaves it at or
  below ``ceiling[r]`` unless it kept the old state
  (``a_reload_never_raises``), and the state of a frozen loop never rises
  (``a_frozen_never_rises``), both except on a stale rail,
- no published target is above its alert cap (``a_alert_cap``).

Cover points mark a reload that lowers a ceiling, a frozen update, a reload
on a stale rail and a target held at an alert cap below its floor.

The state bounds of the package loops and the trim, and the target and sum
properties, are checked at the ticks that end a complete pass. A dropped pass
can leave a state formed under the configuration of an earlier pass, and part
of its targets written.

Unit testbench
--------------

The testbench in ``dv/unit/limit`` joins both units as in ``lm_top`` and can
drive either unit's input record directly in place of the other. A C++
reference written from this document predicts every field of both published
records, and the testbench compares them at every tick. It also checks the
busy cycles against the table above, with random initial state and the bound
checkers on. The closed-loop scenarios use a plant whose package power is
60 nJ per interval per code of the targets published two ticks before, with
0.5% noise, a rail current proportional to the rail's targets, and a
first-order thermal model per core.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``limit_random``
     - random configurations, enables, applies, stale rails and direct
       drive, every published value exact
   * - ``limit_capping``
     - 10% limit steps down and up, a light-to-heavy request step and an
       idle-to-vector activity step at fixed requests settle within 200
       intervals, average within 2% of the limit, and keep the burst window
       under 105% of the burst limit
   * - ``limit_burst``
     - with the burst limit at half the full power and the sustained limit
       above demand, a light-to-heavy request step and 10% burst limit steps
       down and up settle within 200 intervals, average within 2% of the
       burst limit, and keep the burst window under 105% of it
   * - ``limit_floor``
     - a limit below the floor sum is held with the allocation infeasible and
       the sustained loop within its tracking window, then recovers
   * - ``limit_bumpless``
     - gain and limit changes move the budget by no more than the integral
       and measurement terms of one pass
   * - ``limit_stale``
     - a stale rail publishes the fail-safe ceiling and resumes from it
   * - ``limit_current``
     - driven rail samples: the dead band holds the ceiling from inside, a
       loop that left it above the setpoint chases through it to the settle
       margin, one below it stops at the band, a jump of two samples is not
       integrated, and a loop more than a quarter of its limit below it
       approaches the band edge and holds one below it until it is inside
   * - ``limit_thermal``
     - hot cores settle within 1 C above and 3 C below their limit
   * - ``alloc_directed``
     - budget below the floors, floors above caps, caps that fit exactly or
       miss by one code, equal and zero weights, budgets on a level boundary
   * - ``alloc_random``
     - random weights, floors, caps and budgets, with the level checked to be
       the largest that fits
   * - ``limit_early``
     - a tick in every cycle of the limit pass and one past it, three times
       each, with random configurations and inputs, each followed by two
       normal passes; the model keeps the writes listed under Overrun
   * - ``alloc_early``
     - a tick in each of the first 20 cycles of the allocator pass and at
       random cycles up to one past the longest pass, on random cases, each
       followed by a normal pass
   * - ``limit_alert``
     - at ``aw_margin`` 0, 4 and 65535 and an alert step of 0, 8 and 255
       (``R`` at the bottom of the range): the reload gives the lower of
       ``R`` and the old ceiling, frozen passes never raise it and stop at
       ``R - aw_margin``, a second reload and one whose ``R`` lies above the
       ceiling, a reload on a stale rail, and the release, which climbs by no
       more than the rise bound per pass
   * - ``limit_alert_random``
     - random configurations and inputs with random ``reload``, ``freeze``
       and ``ceiling`` entries and resets within a pass, every published value
       exact
   * - ``alloc_alert``
     - alert caps below the floor, of zero, between floor and cap, above the
       cap and all ones, at three budgets, a disabled allocator, and random
       cases; a cap at or above ``cap[c]`` leaves the allocation unchanged

Each test runs at 4 x 1, 32 x 4 and 64 x 8 on a fixed seed.

.. list-table::
   :header-rows: 1

   * - Settling, intervals
     - 4 x 1
     - 32 x 4
     - 64 x 8
   * - 10% down
     - 16
     - 17
     - 16
   * - 10% up
     - 16
     - 16
     - 16
   * - light to heavy requests
     - 26
     - 26
     - 26
   * - idle to vector activity
     - 25
     - 25
     - 25
   * - limit raised above the floors
     - 27
     - 28
     - 27
   * - burst, light to heavy requests
     - 24
     - 24
     - 24
   * - burst limit 10% down
     - 16
     - 17
     - 17
   * - burst limit 10% up
     - 16
     - 17
     - 16

The burst window peaks at 1.001 of the burst limit in every ``limit_burst``
step. With the burst loop acting on the window, as before the burst setpoint
was introduced, the same test at 32 x 4 settled the light-to-heavy step in
362 intervals with the window at 1.293 of the limit.
