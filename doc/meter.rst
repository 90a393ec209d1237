Thermal intake and power meter
==============================

``lm_therm`` and ``lm_pmeter`` are the two interval-rate units that turn
sensor readings into per-interval records. Each one runs a pass once per
interval behind its own clock gate and loads its published record at the next
tick. The parts that must react within cycles (telemetry capture, the
critical-temperature compare and the activity snapshot strobe) run on the
ungated clock.

Every value in this document is exact. Integer division is written
``floor(x / 2^n)`` and rounds toward minus infinity, which is an arithmetic
right shift. ``sat24(x)`` is ``min(x, 2^24 - 1)`` for a non-negative ``x``.
Widths and formats are those of ``lm_pkg``.

Timing conventions
------------------

We call the cycle in which ``regs_units_tick_q`` is high ``T``. The active
configuration and the enables change at the clock edge that ends ``T``, so the
values seen in cycle ``T+1`` hold for the whole interval. A pass always begins
in cycle ``T+1`` and uses the configuration seen in that cycle. The records
that other units publish at the tick (``therm_pmeter_pub_q`` and
``vfseq_pmeter_vmean_q``) are likewise read as they stand from ``T+1`` to the
next tick.

The record published at tick ``k+1`` is the result of the pass that began
after tick ``k``. A published record changes only at the edge that ends a tick
cycle. After reset every record and output is zero, so the first tick after
reset publishes an all-zero record except where stated.

Both units raise their busy flag (``therm_regs_busy_q``,
``pmeter_regs_busy_q``) in cycle ``T+1`` at every tick, enabled or not, and
lower it after the last cycle of the pass. The done cycle of a pass is its
last busy cycle, counted from ``T``. A disabled unit runs an empty pass that is
done in cycle ``T+1``. Busy is low in every tick cycle as long as
``interval_cycles`` is above the worst done cycle. A tick that finds a unit
busy is an overrun. It publishes nothing and starts a new pass, as the
Architecture document describes under Interval pipeline, and the Overrun
sections below give what each unit keeps of the dropped pass.

The worst done cycle must stay below ``INTERVAL_CYCLES_MIN`` (384) at every
size. The measured values are listed under Results.

A unit is enabled when ``en_block`` and its own enable (``en_therm``,
``en_pmeter``) are both set in ``regs_units_ctrl_q``.

Thermal intake
--------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``therm_lm_code``
     - in
     - cores x 10
     - thermal code, registered every cycle
   * - ``regs_units_tick_q``
     - in
     - 1
     - tick
   * - ``regs_units_ctrl_q``
     - in
     - ``lm_ctrl_cfg_t``
     - ``en_block``, ``en_therm``
   * - ``regs_therm_cfg_q``
     - in
     - ``lm_therm_cfg_t``
     - filter, trip, range and stuck settings
   * - ``regs_therm_cmd_q``
     - in
     - ``lm_therm_cmd_t``
     - ``fault_clr``, a one-cycle pulse per core
   * - ``test_mode``
     - in
     - 1
     - opens the clock gate
   * - ``therm_units_pub_q``
     - out
     - ``lm_therm_pub_t``
     - published record
   * - ``therm_droop_level_q``
     - out
     - cores x 3
     - emergency throttle level
   * - ``therm_vfseq_force_q``
     - out
     - cores
     - fail-safe ratio force
   * - ``therm_regs_busy_q``
     - out
     - 1
     - pass in progress

Sampling and filter
~~~~~~~~~~~~~~~~~~~

The unit samples every core's code as it stands on ``therm_lm_code`` in the
tick cycle ``T``. The pass visits the cores in ascending order on one shared
datapath, one core per cycle, and each core's result depends only on its own
state.

Each core keeps a filtered temperature ``f`` (u10.4, 14 bits) and an
initialized flag. With ``x = code * 16`` and ``s = filt_shift``:

- If the core is not initialized, ``f = x`` and the core becomes initialized.
- Otherwise, with ``d = x - f`` (signed) and ``r = 2^(s-1)`` for ``s > 0`` and
  ``r = 0`` for ``s = 0``, the new value is ``f + floor((d + r) / 2^s)``.

The result always lies between the old ``f`` and ``x``, so it needs no
saturation. Every sample is filtered, including one that raises a fault.
The published ``temp`` is the new ``f``.

Trip points
~~~~~~~~~~~

The warn and high flags are updated in the pass from the new ``f``. For each
level, with ``set`` and ``clr`` the 10-bit codes ``warn_set``/``warn_clr`` or
``high_set``/``high_clr``:

- if ``f >= set * 16`` the flag is set;
- otherwise, if ``f < clr * 16`` the flag is cleared;
- otherwise it holds.

The published ``warn`` and ``high`` bits are the new flags.

Critical temperature
~~~~~~~~~~~~~~~~~~~~

The critical compare runs every cycle on the registered raw code, without the
filter. A code presented on ``therm_lm_code`` in cycle ``t`` is in the input
flop in cycle ``t+1``. The critical flag then updates at the edge that ends
``t+1``:

- set if ``code >= crit_set``;
- otherwise cleared if ``code < crit_clr``;
- otherwise held.

``therm_droop_level_q`` for a core is ``emerg_throttle`` while its critical
flag is set and zero otherwise. It changes in the same cycle as the flag, so
the latency from the code port to ``therm_droop_level_q`` is exactly two
cycles, for both raise and release. While the flag stays set, an
``emerg_throttle`` applied at tick ``T`` is on ``therm_droop_level_q`` from
``T+2``. The published ``crit`` bit is the critical
flag as it stands in the tick cycle.

Faults
~~~~~~

A core's sample raises its fault flag when either holds:

- the code is outside ``[range_lo, range_hi]``;
- ``stuck_intervals`` is not zero and the core's stuck count is at least
  ``stuck_intervals``.

The stuck count is the number of consecutive samples equal to the sample
before them. It is zero for the first sample after initialization, one more
(saturating at 65535) for a sample equal to the previous one, and zero for a
different one. So ``stuck_intervals = N`` raises the fault on the (N+1)th
identical sample in a row.

The pass evaluates core ``c`` in cycle ``T+4+c``, so a new fault of that core
is seen on the flag and on ``therm_vfseq_force_q`` from cycle ``T+5+c``. The
flag is sticky.
A ``fault_clr`` pulse clears it from the following cycle, unless the pass sets
it in the same cycle, in which case the set wins. A cleared fault whose cause is
still present is raised again by the next pass. The published ``fault`` bit is
the flag as it stands in the tick cycle.

``therm_vfseq_force_q`` for a core is high while its critical flag or its
fault flag is set. It follows the critical flag with the same two-cycle
latency and follows the fault flag in the same cycle.

Disabled
~~~~~~~~

While the unit is disabled the critical and fault flags, the emergency level
and the force are held at zero in every cycle. The empty pass clears every
core's initialized flag, stuck count and trip flags, so the first pass after
enabling starts from the first sample again. A tick that follows an empty pass
publishes an all-zero record.

Overrun
~~~~~~~

A tick in a busy cycle ``T+e`` drops the pass and empties its pipeline. The
whole record holds, ``crit`` and ``fault`` included, and the new pass filters
the codes sampled at that tick. Since core ``c`` is written in cycle
``T+4+c``, what the dropped pass leaves is:

- cores ``0`` to ``e-4`` keep their new filter, trip flags, stuck count and
  any fault the pass raised for them;
- every other core keeps its old state, and a fault the pass would have found
  for it is not raised.

Each core's state is written in one cycle, so a core has either taken one more
sample or none. An empty pass clears its flags in ``T+1``, so a dropped empty
pass has always done so.

Power meter
-----------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``regs_units_tick_q``
     - in
     - 1
     - tick
   * - ``regs_units_ctrl_q``
     - in
     - ``lm_ctrl_cfg_t``
     - ``en_block``, ``en_pmeter``, ``en_cal``
   * - ``regs_pmeter_cfg_q``
     - in
     - ``lm_pmeter_cfg_t``
     - coefficients, leakage table, shifts, gains, calibration
   * - ``lm_core_act_snap``
     - out
     - 1
     - snapshot strobe, the tick itself
   * - ``lm_core_act_idx``
     - out
     - ``EVENT_IDX_W``
     - event index, broadcast
   * - ``core_lm_act_count``
     - in
     - cores x ``ACT_W``
     - snapshot count for the previous cycle's index
   * - ``vr_lm_tel_valid``
     - in
     - rails
     - telemetry valid
   * - ``vr_lm_tel_volt``, ``vr_lm_tel_curr``
     - in
     - rails x 16
     - telemetry voltage (1/32 mV) and current (1/32 A)
   * - ``vfseq_pmeter_vmean_q``
     - in
     - rails x 12
     - interval-mean modelled voltage, u8.4
   * - ``therm_pmeter_pub_q``
     - in
     - ``lm_therm_pub_t``
     - filtered temperature per core
   * - ``test_mode``
     - in
     - 1
     - opens the clock gate
   * - ``pmeter_units_pub_q``
     - out
     - ``lm_pmeter_pub_t``
     - published record
   * - ``pmeter_regs_busy_q``
     - out
     - 1
     - pass in progress

Activity read
~~~~~~~~~~~~~

``lm_core_act_snap`` is ``regs_units_tick_q`` passed straight through, so it
is a flop output that is high in the tick cycle. The meter uses
``NUM_MACS`` MACs (``lm_pkg::NUM_MACS``) and reads the cores in
``G = ceil(NUM_CORES / NUM_MACS)`` groups. Group ``g`` holds the cores
``g * NUM_MACS + m`` for ``m = 0 .. NUM_MACS-1`` that exist.

When the meter is enabled, ``lm_core_act_idx`` is ``n mod NUM_EVENTS`` in
cycle ``T+1+n`` for ``n = 0 .. G * NUM_EVENTS - 1``, so it walks the events
0 to ``NUM_EVENTS-1`` once per group. It is zero in every other cycle. The
count that MAC ``m`` uses for event ``e`` of group ``g`` is core
``g * NUM_MACS + m``'s ``core_lm_act_count`` in the cycle after the index
showed ``e`` for that group.

.. list-table:: Read pass length
   :header-rows: 1

   * - Size (cores, events)
     - ``NUM_MACS``
     - Groups
     - Index cycles
   * - 4, 8
     - 2
     - 2
     - 16
   * - 32, 16
     - 2
     - 16
     - 256
   * - 40, 16
     - 3
     - 14
     - 224
   * - 64, 16
     - 4
     - 16
     - 256

Dynamic energy
~~~~~~~~~~~~~~

Each MAC multiplies the 12-bit coefficient ``coef[e]`` by the count and adds
the products of one core's events in the order ``e = 0 .. NUM_EVENTS-1``. The
sum

``A_c = sum over e of coef[e] * count_c[e]``

fits in 32 bits at every size, so it is exact and needs no saturation.

The rail's voltage factor comes from its interval mean ``v`` (u8.4), its
slope ``s`` (``vlaw_slope``, signed 12 bits, 2^-16 per voltage code) and its
reference ``vref`` (``vlaw_vref``, a voltage code). It is the square of the
voltage times ``1 + s (v - vref)``, both as integers:

- ``vsq = floor(v * v / 2^8)``, 16 bits, in squared voltage codes;
- ``d = v - vref * 16``, 13 bits signed, in 1/16 of a code;
- ``law = clamp(2^15 + floor(s * d / 2^5), 0, 2^16 - 1)``, u1.15, where
  ``s * d`` is the full 25-bit signed product in 2^-20;
- ``vscale = min(floor(vsq * law / 2^15), 2^16 - 1)``.

With ``s = 0`` the law is exactly ``2^15`` and ``vscale = vsq``, the pure
square, which is the reset behaviour. The clamps act only when
``s (v - vref)`` comes near -1 or +1, and the saturation only when the scaled
square passes 2^16 - 1 (a law of 1.24 at 1.15 V, where the square is 52,900).
None of them is reached at the slopes found on the die, and the unit
testbench drives all three on purpose. The core's dynamic energy is

``dyn_c = sat24(floor(A_c * vscale / 2^dyn_shift))``

where ``A_c * vscale`` is the full 48-bit product.

Leakage
~~~~~~~

Leakage is interpolated in the 8 x 8 table ``leak``, where ``L[t][u]`` is entry
``t * 8 + u``. Voltage point ``u`` sits at code ``32 * u`` and temperature point
``t`` at thermal code ``128 * t``. The voltage is the rail's ``v`` (12 bits,
u8.4) and the temperature is the core's ``temp`` (14 bits, u10.4) from
``therm_pmeter_pub_q``:

.. list-table::
   :header-rows: 1

   * - Term
     - Bits
     - Range
   * - voltage index ``u0``
     - ``v[11:9]``
     - 0 to 7
   * - voltage fraction ``fv``
     - ``v[8:0]``
     - 0 to 511
   * - temperature index ``t0``
     - ``temp[13:11]``
     - 0 to 7
   * - temperature fraction ``ft``
     - ``temp[10:0]``
     - 0 to 2047

With ``u1 = min(u0 + 1, 7)`` and ``t1 = min(t0 + 1, 7)``, so the top point
holds flat:

- ``a0 = L[t0][u0] + floor((L[t0][u1] - L[t0][u0]) * fv / 2^9)``
- ``a1 = L[t1][u0] + floor((L[t1][u1] - L[t1][u0]) * fv / 2^9)``
- ``leak_c = a0 + floor((a1 - a0) * ft / 2^11)``

Every intermediate lies between its two table points, so ``leak_c`` fits in
16 bits. The differences are signed.

Core, rail and package power
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The core's estimate before gain is ``e_c = sat24(dyn_c + leak_c)``. With ``g``
the gain applied to the core's rail (u2.14):

- ``core_power_c = sat24(floor(e_c * g / 2^14))``
- ``rail_power_r = sat24(sum of core_power_c over the cores of rail r)``
- ``pkg_power = sat24(sum of core_power_c over all cores)``

The rail and package figures are sums of the gained core figures, so without
saturation the package equals the sum of the rails and each rail the sum of its
cores. The unit of every power field is 1 nJ per interval (1 mW at 1 us).

Telemetry
~~~~~~~~~

Telemetry is captured on the ungated clock. Each rail keeps the voltage and
current of its latest ``vr_lm_tel_valid`` cycle, zero after reset. At tick
``k`` the meter samples, per rail:

- the latest captured voltage and current, including a valid in the tick
  cycle itself;
- whether any valid arrived in the interval that ends at the tick, that is
  in cycles ``T_(k-1)+1`` to ``T_k``.

A per-rail miss count, zero after reset, becomes zero after an interval with a
valid and one more (saturating at 255) after one without. The rail is stale for the pass after
tick ``k`` when ``tel_timeout`` is not zero and the miss count is at least
``tel_timeout``. So with ``tel_timeout = N`` the rail goes stale after N whole
intervals without a valid.

The record published at tick ``k+1`` carries the current sampled at tick ``k``
in ``rail_curr`` and the stale flag of that pass in ``tel_stale``, whether or
not the meter is enabled.

Telemetry power is ``p_r = floor(volt * curr / 2^10)``, a 22-bit value in mW,
which is nJ per interval at 1 us. The current LSB of 1/32 A gives a full scale
of 2,048 A, so a rail of 64 cores at full load (about 1,050 A on the plant)
does not clip. Rail current in the published record, in ``PM_RAIL_TEL`` and
in ``curr_limit`` uses the same LSB.

Gain calibration
~~~~~~~~~~~~~~~~

A gain is legal in ``[0x2000, 0x7FFF]`` (0.5 to just under 2.0), and
``clampg`` clamps a value into that range. Each rail has a gain register
(reset to 0x4000), a signed 40-bit difference sum, and a taint flag. One
window count is shared by all rails. The sums, flags and count reset to zero.

When the meter is enabled with ``en_cal`` set, the pass applies the rail's gain
register. After the powers are known it updates every rail as follows:

1. ``diff_r = diff_r + p_r - rail_power_r``, with ``rail_power_r`` the
   published (gained, saturated) value of this pass.
2. The taint flag is set if the rail is stale in this pass.
3. If the window count is at least ``2^cal_log2 - 1`` this pass ends the
   window. Every rail that is not tainted gets
   ``gain = clampg(gain + floor(diff_r / 2^(cal_log2 + cal_step_shift)))``.
   Then every ``diff_r``, every taint flag and the window count are cleared.
4. Otherwise the window count goes up by one.

A new gain is first applied in the pass after the one that computed it.
Comparing sums over a window of ``2^cal_log2`` intervals absorbs the
telemetry latency, and the step is the mean difference per interval shifted by
``cal_step_shift``. A stale rail keeps its gain.

When the meter is disabled or ``en_cal`` is clear, the pass applies
``clampg(gain_init_r)``, loads it into the gain register, and clears the
difference sums, the taint flags and the window count. Calibration therefore
always starts from ``gain_init``.

The published ``gain`` is the gain applied to the powers of the same record.

Disabled
~~~~~~~~

A disabled meter leaves ``lm_core_act_idx`` at zero and publishes zero for
every power field. Its record still carries ``rail_curr``, ``tel_stale`` and
``gain = clampg(gain_init)`` as described above.

Overrun
~~~~~~~

A tick in a busy cycle drops the pass and empties the read walk, the MAC,
post-processing and calibration stages. The whole record holds, ``rail_curr``,
``tel_stale`` and ``gain`` included. The snapshot strobe, the telemetry
samples and the miss counts act at that tick as at any other, and the new pass
reads the new snapshot with ``lm_core_act_idx`` from zero in the next cycle.

The powers of the dropped pass are working values that the new pass writes
again. The calibration state is not. The dropped pass may have added its
difference to some rails and not others, and written some gains of a window
end, while the window count moves only after the last rail. So when
calibration was on in the tick cycle, the tick sets the taint flag of every
rail:

- calibration writes due up to and including the tick cycle are made;
- the window count holds unless its own write fell in the tick cycle;
- the next window end steps no gain, and clears every sum, taint flag and the
  count.

A new gain is never taken from a window that a dropped pass has touched, and
no rail steps twice for one window.

Implementation
--------------

Both units are built for 533 MHz on ASAP7. Every multiplier sits alone in its
stage with registered operands, and no stage holds more than one adder of 32
bits or less. Everything that runs once per interval is clocked through the
unit's own ``lm_clk_gate``, enabled by the tick, by busy and by a flop that is
set through reset and for the first cycle after it. The enable has no other
term, so the reset stays off the enable path. In simulation a reset that is
low from time zero has no falling edge, and the gated flops then take it at
the second clock edge, after the flop has opened the gate.

The thermal pass is a four-stage pipeline on one datapath (read, step with
rounding, filter add, trip compare and write-back) that takes one core per
cycle. The input flops, critical flags, fault flags and their outputs are on
the ungated clock.

The sample bank, the per-core state and the published record sit behind
gates of their own below the unit gate, so their flops carry no hold
multiplexer. The sample bank is loaded at the tick and moves down by one
core at every issue, so the issued core is always read from its first entry.
Each core's state has two gates. One opens at the core's write-back for its
temperature and previous code. The other opens at the write-back and at an
empty pass for its initialized flag, trip flags and stuck count, and an empty
pass writes zeros through it. The two cases never fall in one cycle, because
the tick before an empty pass has emptied the pipeline. The gates are open
while the unit gate is held open for reset, and in that cycle the flags are
written with zeros, so no core leaves reset initialized.

The meter is split into five modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Clock
     - Work
   * - ``lm_pmeter_mac``
     - gated
     - index walk, count select, ``NUM_MACS`` 12 x ``ACT_W`` multipliers,
       32-bit accumulators, hold bank and the core stream, one core every
       second cycle
   * - ``lm_pmeter_vlaw``
     - gated
     - one rail every second cycle from ``T+1``, six stages (operands,
       multiplier operands, 13 x 13 signed product for the square and then
       the slope product, law clamp, 16 x 16 scale product, saturate and
       write), a ``vscale`` register per rail
   * - ``lm_pmeter_post``
     - gated
     - twelve stages, each holding a core for two cycles (voltage factor
       and one table row per cycle, 32 x 16 product as two 16 x 16 halves
       and the two voltage steps on one multiplier each, shift and saturate,
       leakage steps, gain product as two 12 x 16 halves on one multiplier,
       rail and package sums)
   * - ``lm_pmeter_tel``
     - both
     - telemetry capture and miss counts on the ungated clock, tick samples
       on the gated clock
   * - ``lm_pmeter_cal``
     - gated
     - one rail per cycle, telemetry product, 40-bit difference sum as two
       20-bit halves, shift, clamp and gain write

The 16 x 16 multiplier and its operand flops sit in ``lm_pmeter`` and serve
both ``lm_pmeter_vlaw`` (scale product) and ``lm_pmeter_cal`` (telemetry
product).

The voltage factor depends on the rail alone, so it is computed once per
rail at the start of the pass rather than once per core. Rail ``r`` is
written at the edge that ends ``T+7+2r``, and its first core reaches the
post stages no earlier than ``T+NUM_EVENTS+6+2r``, so every factor is ready
with at least ``NUM_EVENTS - 2`` cycles to spare and the pass is no longer.
The last factor is written by ``T+21`` and calibration starts after the
post stages, so the two never use the shared multiplier in the same cycle
(``a_shared_multiplier``).

We copy the accumulators into the hold bank when a group finishes, because
the next group's first product lands in them one cycle later. The bank drains
in ``2 x NUM_MACS`` cycles, which is less than ``NUM_EVENTS`` at every size.

The cores arrive at the post stages at most once every second cycle, so the
stages that split a product in two (stages 3 and 9) run both halves on one
multiplier, the first half in the first cycle and the second in the next,
and stage 2 reads the lower temperature row of the leakage table in the
first cycle and the upper row in the second. Each multiplier still has
registered operands and a stage of its own. Stages 3 and 9 pass the core
on after their second cycle.

Inside the unit gate, the flops that are written together have gates of
their own, so they carry no hold multiplexer (ASAP7 has no flop with an
enable):

- the data flops of each post stage, of the count, product, accumulator
  and hold stages of ``lm_pmeter_mac`` and of each calibration stage,
  opened by the valid flag that loads them (post stages 2, 3, 8 and 9 have
  one gate for each cycle of the core, and one for the flops written in
  both);
- the difference sum of each rail, opened by the rail's write and by a pass
  with calibration off, which writes zeros;
- the core powers, a shift register that the stream moves by one core,
  together with the rail and package sums;
- the published record of ``lm_pmeter``, opened at a tick that finds the
  unit idle.

The cores reach the last stage in order from core 0, so a full pass leaves
core ``c`` at index ``c`` of the shift register. A pass cut short by a tick
leaves it out of order, but such a pass is never published, and the next full
pass shifts every core in again. The tags and valid flags stay on the unit
clock. Every gate is also open while the unit gate is held open for reset,
so the gated flops take a reset that has no falling edge in the same way.

Checks
------

The bound checkers ``lm_therm_chk`` and ``lm_pmeter_chk`` hold these rules as
concurrent assertions:

- busy is low in every tick cycle (``a_no_overrun``, turned off by
  ``+lm_early_ticks`` in the unit testbenches, which overrun on purpose);
- busy is high in the cycle after every tick;
- the published record changes only at the edge that ends a tick cycle, and
  not at a tick that finds the unit busy;
- ``lm_core_act_idx`` is zero outside the read pass, steps by one modulo
  ``NUM_EVENTS`` inside it, and is zero in the cycle after every tick;
- the core stream never presents a core in two consecutive cycles
  (``a_stream_spacing``);
- the emergency level and force follow the critical flag and are zero while the
  thermal unit is disabled;
- every gain register stays within ``[0x2000, 0x7FFF]``;
- the post stages read a rail's voltage factor only after the pass has
  written it (``a_vscale_before_use``), and the factors are written only
  while the meter is busy;
- the voltage law and calibration never load the shared multiplier in the
  same cycle (``a_shared_multiplier``).

Results
-------

The unit testbenches run every pass with ``interval_cycles`` at its legal
minimum of 384 and record the last busy cycle after each tick. The worst
values over the run are listed below in cycles after the tick.

Both testbenches end with early ticks, each followed by normal passes, and
check the held record, busy in the tick cycle and every later record against
their own models. ``lm_therm`` gets one in ``T+1``, one in the middle of the
pass and one in its last busy cycle. ``lm_pmeter`` gets one in ``T+1`` and
one in the middle of the read walk with calibration on (the tainted window is
then seen in the later gains), and one in the middle of the read walk and one
eight cycles after it, with the last group in the stream and the
post-processing stages, with calibration off. An early tick inside the
calibration stages is not tested, because the testbench cannot tell from
this document which rails the pass has reached.

.. list-table::
   :header-rows: 1

   * - Size (cores x rails, events x count bits)
     - ``lm_therm``
     - ``lm_pmeter``
   * - 4 x 1, 8 x 8
     - 7
     - 43
   * - 32 x 4, 16 x 16
     - 35
     - 286
   * - 40 x 8, 16 x 16
     - 43
     - 256
   * - 64 x 1, 16 x 16
     - 67
     - 287
   * - 64 x 8, 16 x 16
     - 67
     - 294

``make test`` runs ``therm_default``, ``therm_max``, ``pmeter_min``,
``pmeter_default``, ``pmeter_max`` and ``pmeter_odd``. It has no unit test
of ``lm_therm`` at 4 x 1, 40 x 8 or 64 x 1, or of ``lm_pmeter`` at 64 x 1,
and ``make sweep`` reports the worst done cycle of both units at those
sizes from ``DONE_CYCLE``.

The thermal pass takes ``NUM_CORES + 3`` cycles. The meter pass is the read
walk of ``G * NUM_EVENTS`` cycles, four cycles of MAC pipeline, the stream of
the last group at two cycles per core, fourteen cycles of post-processing
and, with calibration on, one cycle per rail plus six.

Accuracy against the die
~~~~~~~~~~~~~~~~~~~~~~~~

With slope zero the meter scales dynamic energy by the square of the
interval-mean modelled voltage, which is the regulator's side of the rail.
The die's energy per event rises faster than V² because of the
short-circuit share, about as V^2.3 near 0.9 V on the plant, and follows
the die voltage, which sits below the modelled voltage by the IR drop and
ripples with the load. The plant's
energy law is a fair model of silicon, so the error lies with the meter. One
gain per rail fits one voltage, and a rail that moves between two voltages
keeps errors of opposite sign at the two ends.

With slope zero we traced the resonant workload alone, which moves every
core between ratios 80 and 140 every six intervals (``make metering``
restricted to that workload, with temporary plant switches):

- The error follows the rail voltage almost linearly, from +1.4% at a die
  mean of 855 mV to -2.7% at 1,015 mV.
- The die mean stays 9 to 11 mV below the modelled mean over the whole swing,
  so the DC drop is a near-constant factor that the gain absorbs.
- The short-circuit share alone predicts a spread of 4.7% over that swing,
  about what is seen (4.1%).
- With the short-circuit share removed from the plant and the bench fit
  repeated, the worst interval is 2.25% instead of 3.78%. The rest was not
  analysed further.

The voltage law (Dynamic energy) closes most of this. A slope per rail
turns the square into ``v² (1 + s (v - vref))``, and the gain calibration
absorbs the rest, so the law only has to make one gain fit both ends of the
swing. The slope comes from the part itself, as below.

Bring-up of the voltage law
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Firmware finds each rail's slope with the block's own registers and the
regulator telemetry that calibration already uses. It runs once after the
V-F tables, coefficients and leakage table are programmed, with calibration
on and one steady workload on every core (``compute`` in the test
environment). A point is measured as follows:

- Every core is requested at one ratio and the rails settle for two
  calibration windows.
- Calibration then runs until the slowest rail keeps 0.2% of its gain error.
  A window removes about ``P / (g x 2^cal_step_shift)`` of it, with ``P``
  from ``PM_RAIL_POWER`` and the gain ``g`` from ``PM_RAIL_TEL``, which sets
  the number of windows.
- The gain and the ``vmean`` field of ``VF_RAIL_VMODEL`` are averaged over
  four more windows.

Each slope setting is measured at a low ratio (80) and a high one (140),
and its spread is ``g_high / g_low - 1``, which is zero when the law
follows the die. The routine measures three settings:

1. Slope zero. Each rail's ``vref`` is then set to its two mean voltages'
   midpoint, rounded to a code.
2. The slope that would cancel the spread if the whole estimate followed
   the law, ``s' = (R - 1) / (d_high - R d_low)`` with
   ``R = (1 + spread) (1 + s d_high) / (1 + s d_low)`` and ``d`` the mean
   voltage less ``vref`` in codes. Leakage does not follow the law, so this
   step falls short.
3. The secant through the first two settings. This setting is kept, and its
   measured spread is the check (below 0.5% on every rail).

Every slope is rounded to the 2^-16 step and clamped to the 12-bit range.
The routine never reads the plant's parameters.

On the plant at the default size, seed 1 (``make metering``), the routine
takes 1,296 intervals and gives these gain spreads:

.. list-table::
   :header-rows: 1

   * - Setting
     - Slope (2^-16 per code)
     - Spread, rails 0 to 3
   * - 1
     - 0
     - 2.613%, 2.614%, 2.804%, 2.637%
   * - 2
     - 50, 51, 52, 50
     - 0.446%, 0.384%, 0.391%, 0.422%
   * - 3
     - 60 on every rail
     - 0.005%, -0.021%, 0.017%, -0.033%

The references are 189, 188, 189 and 187. With the kept law the worst
resonant interval is 2.30% instead of 3.93%. The other workloads and their
figures are in Verification (Metering).

