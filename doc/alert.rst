Regulator alert
===============

Each rail's regulator raises ``vr_lm_alert[r]`` while its output current is
above its own fast over-current threshold. We answer within a few cycles with
a throttle level on every core of the rail, then lower the rail's frequency
through the current loop, so the throttle can leave without a second trip.
``lm_valert`` holds the synchronizers, the filters, the trip state, the
handoff and the timers. ``lm_droop``, ``lm_limit``, ``lm_alloc``,
``lm_vfseq``, ``lm_safe`` and ``lm_regs`` each take a small part, described
below with the unit that does it.

Design
------

``vr_lm_alert`` is the only asynchronous input of the block. Every other
port stays synchronous to ``clk``. Each rail has its own two-flop
synchronizer (``lm_sync`` in ``rtl/lib``), reset to 0, and the rest of the
unit runs on the synchronized level.

A rail is active while ``en_block`` and its bit of ``enable`` are both set.
An inactive rail holds every state below at its reset value, except the
synchronizer, which keeps running so the status shows the port.

Filter and trip
~~~~~~~~~~~~~~~

The filter counts consecutive cycles of the synchronized alert. The filtered
alert is high in the cycle in which the synchronized alert has been high for
``filter`` consecutive cycles (1 to 8, reset 1), and in every later cycle in
which it is still high. A ``filter`` outside 1 to 8, which an apply
rejects, acts as the nearest legal value. A trip is the rise of the filtered alert on an active
rail. It sets the rail's trip flop at the end of that cycle, and the rail's
throttle level register at the same edge, so every core of the rail shows
``level`` at ``lm_core_throttle`` one cycle later.

With the alert first high at the port in cycle t, the first synchronizer flop
shows it in cycle t + 1, or t + 2 when the edge fell in its setup window. The
throttle output of every core of the rail then shows the level by cycle
t + N + 4, N being ``filter``. The bound is N + 4 cycles, 5 at reset.

A glitch that the synchronizer sees for fewer than N cycles trips nothing.
A filtered alert that falls and rises again while the rail is still tripped
is a new trip (the re-trip below).

The trip belongs to the interval in which the trip flop is first high. A
filtered alert that rises in a tick cycle therefore trips in the next
interval.

Throttle and release
~~~~~~~~~~~~~~~~~~~~

``valert_droop_level_q[r]`` is ``level`` while the rail is tripped and 0
otherwise. While the rail stays tripped it follows ``level`` of the active
configuration, so a value applied at tick ``T`` is on
``valert_droop_level_q[r]`` from ``T + 2``. A raised value reaches the
throttle outputs in ``T + 3``, and a lowered one leaves through the release
ramp. ``lm_droop`` puts it into each core's output maximum beside the
thermal-emergency and fail-safe levels, and also into the target of the
staged release ramp. When the trip clears, the ramp starts from the alert
level and steps down by one every ``ramp_dwell`` cycles, as after a droop.
The ramp also runs with ``en_droop`` low. The droop levels are then off, the
first cycle with ``en_droop`` clear loads the ramp with the alert level, and
from then on the ramp follows the alert level alone (Fast path, Throttle
ramp). The alert is not a droop event. It
does not reach ``rail_droop``, the droop event counters, the stretch or
``lm_agb``.

Trip capture
~~~~~~~~~~~~

At a trip, ``lm_valert`` captures, for each core c of the rail, the ratio
shown by ``vfseq_regs_stat_q.ratio[c]`` in the trip cycle, as ``A[c]``, and
the lowest ratio of the rail's table in use, ``lo[r] = vf_ratio[r][0]`` of
the active table. The reloaded ceiling is

``R[r] = max(max over the rail's cores of A[c] - step, lo[r])``

with the subtraction saturating at 0. A re-trip captures again.

Published record
~~~~~~~~~~~~~~~~

``valert_units_pub_q`` is loaded at every tick, like the records of the
interval-rate units, and holds for the next interval.

.. list-table::
   :header-rows: 1

   * - Field
     - Value published at tick k
   * - ``reload[r]``
     - 1 if a trip of rail r belongs to interval k
   * - ``freeze[r]``
     - 1 if rail r is tripped or in its hold in the tick cycle
   * - ``ceiling[r]``
     - ``R[r]`` of the last capture (0 after reset)
   * - ``cap[c]``
     - ``A[c]`` while the core's rail has ``freeze`` set, all ones otherwise

``lm_limit`` and ``lm_alloc`` read the record in their passes after tick k.

Current loop
~~~~~~~~~~~~

In its pass after tick k, ``lm_limit`` treats a rail with ``reload[r]`` set
by loading the rail's current-loop state so that its output, the rail
ceiling, is ``ceiling[r]`` (integer part ``ceiling[r]``, fraction 0, the
chase and approach flags cleared), or leaves the state as it is when its
output is already at or below ``ceiling[r]``, so a trip never raises the
ceiling. No PI update is made for that rail in that pass, but the loop's
stored measurements (the previous and the two raw samples) are taken from the
pass as in any other, so the next update sees no stale step. The rail ceiling
published at tick k + 1 is then the lower of ``R[r]`` and the ceiling before
the trip.

In a pass with ``freeze[r]`` set and ``reload[r]`` clear, the rail's PI update
runs with two changes. The anti-windup window is centred on ``ceiling[r]``
(from ``ceiling[r] - aw_margin`` to ``ceiling[r] + aw_margin``) in place of
the highest target on the rail, and the new state is the lower of the
computed state and the old state, so the ceiling can fall but not rise. The
window also bounds the fall, so one frozen pass never takes the state below
``ceiling[r] - aw_margin``.

A rail whose telemetry is stale takes the fail-safe ceiling as before, which
overrides both rules. Once ``freeze[r]`` is clear the loop runs as before,
and its rise bound limits how fast the ceiling climbs back.

Allocation
~~~~~~~~~~

``lm_alloc`` takes each core's upper bound as the lower of the limit's
``cap[c]`` and ``valert_alloc_cap_q[c]``. As with the current and thermal
ceilings, this bound wins over the core's floor, because the lower bound of a
core is ``min(floor, upper bound)``. So water-filling cannot give budget freed
on one core of a tripped rail to another core of that rail. With the
allocator disabled, a core's target is this same upper bound.

Sequencer
~~~~~~~~~

``valert_vfseq_hold_q[r]`` is high while the rail is tripped or in its hold.
``lm_vfseq`` issues no frequency increase on such a rail, as in droop.
Decreases, voltage steps, table adoption, the fail-safe requests and the
bring-up are unchanged, and a voltage decrease does not wait for the hold.

Handoff
~~~~~~~

The trip clears at the end of a cycle in which all of the following hold:

- the filtered alert is low;
- the third tick after the last trip has passed, that is, tick k + 2 for a
  trip of interval k, when ``lm_vfseq`` has taken the stepped targets;
- the rail followed normal targets in the cycle before: ``boot_done`` of the
  sequencer status set, ``en_vfseq`` set and ``safe_vfseq_rail_q[r]`` low;
- every core of the rail was done in the cycle before, where core c is done
  when ``vfseq_regs_stat_q.clk_fault[c]`` is set, or when ``clk_busy[c]`` is
  clear and ``ratio[c] <= max(ceiling[r], lo[r])``, with ``ceiling[r]`` of
  the published record and ``lo[r]`` of the table in use in that cycle.

A core never runs below ``lo[r]``, so a core at the lowest point of its table
is done. This matters for a trip before bring-up. Its captured ratios are 0
and ``lo[r]`` comes from the reset table, while the cores come up at the
lowest point of the table that the rail adopts at bring-up.

The per-core compare and the AND over the rail are registered, because a rail
can hold 64 cores. The normal-targets term is registered with them, so both
describe the same cycle. The trip therefore clears one cycle after the
sequencer status first shows every core done on a rail that follows normal
targets, and the handoff cause below uses the same registered done term.

A core already timed out as a core fault is not waited for. It stays bounded
by its voltage floor and the fail-safe rule. When the trip clears the hold
counter is loaded with ``hold``, and it counts down by one at every tick. The
rail is in its hold while the counter is not zero. A trip during the hold
clears the counter, and the counter is loaded again when that trip clears.

Timers and faults
~~~~~~~~~~~~~~~~~

Both timers count ticks, saturate at 65535 and belong to active rails only.

- The stuck timer counts ticks at which the filtered alert is high, and is
  cleared in any cycle in which it is low. ``valert_safe_stuck_q[r]`` is high
  while the filtered alert is high and the timer is above
  ``stuck_timeout``.
- The handoff timer counts ticks at which the rail is tripped, its filtered
  alert is low and it follows normal targets. It is cleared at a trip and
  when the trip clears. ``valert_safe_handoff_q[r]`` is high while the rail
  is tripped, the timer is above ``handoff_timeout`` and some core of the
  rail was not done in the cycle before.

Both causes are flops of the condition in the cycle before, taken with the
timer value held in that cycle, so a cause rises one cycle after the tick
that steps its timer past the timeout.

``lm_safe`` records them as the rail faults ``ALERT_STUCK`` and ``HANDOFF``,
logs them with codes 11 and 12 and the rail index, and answers both as it
answers a regulator timeout: the rail goes to the fail-safe ratio, its cores
take the fail-safe throttle, and ``lm_agb`` holds the rail. The faults are
sticky, and a cleared fault whose cause is present is raised again, so the
re-raise cause of ``HANDOFF`` is a core that the sequencer still waits for.
While either fault is set the rail does not follow normal targets, so the
trip stays set until firmware clears the fault.

Since a timer counts ticks, a timeout of T means at least T whole intervals.
The handoff timer runs only while the rail follows normal targets, so the wait
after reset and the bring-up do not count. An apply rejects a handoff timeout
whose T intervals do not cover the three ticks of the stepped targets and a
clock-handshake timeout (check ``ALERT_HANDOFF``), so a clock generator that
never acknowledges is timed out as a core fault before the handoff times out.

Enable and apply
~~~~~~~~~~~~~~~~

The configuration is shadowed and applied at a tick like every other, and
``lm_valert`` sees the new values from the cycle after the tick. An apply that
clears the enable of a tripped rail clears the trip, the hold, the filter, the
captures and both timers at the end of that cycle, and the throttle leaves
through the ramp. The published record still shows the rail's freeze and caps
until the next tick. The rail's current loop continues from where it stands.

Registers
~~~~~~~~~

The alert's registers, with fault bits 5 and 6 of ``SAFE_RAIL(r)``, are
listed in the Interface document under Register map, and its apply checks 30
to 33 and interrupt source 19 under Apply and COMMIT and Interrupts.

Unit ports
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``vr_lm_alert[r]``
     - in
     - asynchronous alert, one per rail
   * - ``regs_units_tick_q``, ``regs_units_ctrl_q``
     - in
     - tick and global enables
   * - ``regs_valert_cfg_q``
     - in
     - applied configuration
   * - ``regs_valert_lo_q[r]``
     - in
     - ``vf_ratio[r][0]`` of the active table
   * - ``vfseq_valert_stat_q``
     - in
     - the sequencer status (``ratio``, ``clk_busy``, ``clk_fault``,
       ``boot_done``), one cycle late
   * - ``safe_valert_rail_q[r]``
     - in
     - the rail's fail-safe force
   * - ``valert_droop_level_q[r]``
     - out
     - alert throttle level, a flop
   * - ``valert_vfseq_hold_q[r]``
     - out
     - no frequency increase, a flop
   * - ``valert_units_pub_q``
     - out
     - published record, loaded at the tick
   * - ``valert_safe_stuck_q[r]``, ``valert_safe_handoff_q[r]``
     - out
     - fault causes, flops
   * - ``valert_regs_stat_q``
     - out
     - ``alert``, ``filtered``, ``trip``, ``hold`` and ``trip_pulse``, flops

``trip_pulse[r]`` is high in the cycle after each trip, which for a trip of
an untripped rail is the first cycle of the trip flop, so it is high for one
cycle per trip, a re-trip included.
``alert`` is the second synchronizer flop, ``filtered`` the filtered alert of
the previous cycle, ``trip`` the trip flop and ``hold`` the hold state.
