Supervision
===========

``lm_safe`` watches the other units for faults, keeps a sticky record of each
one, forces the affected cores and rails into fail-safe, and writes every
raised fault into a 16-entry log that firmware reads through ``lm_regs``. It
runs at cycle rate on the ungated clock.

The unit has three parts:

- ``lm_safe_record`` holds the fault records, decides raises and clears, and
  derives the fail-safe flags and the registered outputs.
- ``lm_safe_pick`` holds one pending flag per fault code and index and takes
  one of them per cycle, lowest code first and then lowest index.
- ``lm_safe_log`` is the log itself, a FIFO of 16 entries in flops, with its
  count and overflow counter.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``regs_units_tick_q``
     - in
     - 1
     - last cycle of the interval, for the overrun check
   * - ``regs_units_stamp_q``
     - in
     - 32
     - interval count, written into each log entry
   * - ``regs_units_ctrl_q``
     - in
     - ``lm_ctrl_cfg_t``
     - ``en_block`` and ``en_safe``
   * - ``regs_units_safe_cfg_q``
     - in
     - ``lm_safe_cfg_t``
     - ``failsafe_throttle``
   * - ``regs_safe_cmd_q``
     - in
     - ``lm_safe_cmd_t``
     - record clears, ``log_pop`` and ``overflow_clr``, one-cycle pulses
   * - ``regs_safe_sensor_off_q``
     - in
     - cores
     - ``regs_snsif_cfg_q.sensor_off``
   * - ``snsif_safe_bad_q``
     - in
     - cores
     - ``snsif_regs_stat_q.bad``
   * - ``therm_safe_pub_q``
     - in
     - ``lm_therm_pub_t``
     - ``fault`` and ``crit`` per core
   * - ``pmeter_safe_stale_q``
     - in
     - rails
     - ``pmeter_units_pub_q.tel_stale``
   * - ``vfseq_safe_evt_q``
     - in
     - ``lm_vfseq_evt_t``
     - ``vr_unexpected_ack`` and ``clk_unexpected_ack``
   * - ``vfseq_safe_vr_fault_q``
     - in
     - rails
     - ``vfseq_units_vr_fault_q``
   * - ``vfseq_safe_clk_fault_q``
     - in
     - cores
     - ``vfseq_safe_clk_fault_q`` of ``lm_vfseq``
   * - ``didt_safe_flag_q``
     - in
     - rails
     - ``didt_regs_stat_q.violation``
   * - ``valert_safe_stuck_q``, ``valert_safe_handoff_q``
     - in
     - rails each
     - stuck regulator alert and handoff timeout of ``lm_valert``
   * - ``therm_safe_busy_q``, ``pmeter_safe_busy_q``, ``limit_safe_busy_q``,
       ``alloc_safe_busy_q``, ``agb_safe_busy_q``
     - in
     - 1 each
     - busy flags of the interval-rate units
   * - ``safe_droop_level_q``
     - out
     - cores x 3
     - fail-safe throttle level
   * - ``safe_vfseq_force_q``
     - out
     - cores
     - core in fail-safe, forced no higher than the fail-safe ratio
   * - ``safe_vfseq_rail_q``
     - out
     - rails
     - rail in fail-safe, voltage held at least at the fail-safe code
   * - ``safe_agb_hold_q``
     - out
     - rails
     - rail in fail-safe, guardband offset held
   * - ``safe_regs_stat_q``
     - out
     - ``lm_safe_stat_t``
     - records, fail-safe flags, raise pulse, log head, count and overflow

Every output is a flop output. ``safe_vfseq_force_q`` and ``safe_vfseq_rail_q``
are the same flops as ``core_failsafe`` and ``rail_failsafe`` in the status,
and ``safe_agb_hold_q`` equals ``safe_vfseq_rail_q``.

Faults
------

Each fault has a code, which is also its logging priority, a scope and an
index within the scope. A fault is either a level cause, which can stay high
for many cycles, or an event, which is a single-cycle condition.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Scope, record bit
     - Index
     - Cause
     - Response
   * - 1
     - ``OVERRUN``
     - package, bit u
     - unit u
     - event, ``regs_units_tick_q`` high while the busy flag of unit u is
       high (0 therm, 1 pmeter, 2 limit, 3 alloc, 4 agb)
     - package fail-safe
   * - 2
     - ``VR_TIMEOUT``
     - rail, bit 0
     - rail r
     - level, ``vfseq_safe_vr_fault_q[r]``
     - rail fail-safe
   * - 3
     - ``TEL_STALE``
     - rail, bit 1
     - rail r
     - level, ``pmeter_safe_stale_q[r]``
     - record and log
   * - 4
     - ``BLIND``
     - rail, bit 2
     - rail r
     - level, at least one sensor of the rail has ``sensor_off`` low and
       every such sensor has ``bad`` set
     - record and log
   * - 5
     - ``WAKE_BOUND``
     - rail, bit 3
     - rail r
     - level, ``didt_safe_flag_q[r]``
     - rail fail-safe
   * - 6
     - ``VR_ACK``
     - rail, bit 4
     - rail r
     - event, ``vfseq_safe_evt_q.vr_unexpected_ack[r]``
     - record and log
   * - 7
     - ``CLK_TIMEOUT``
     - core, bit 0
     - core c
     - level, ``vfseq_safe_clk_fault_q[c]``
     - core fail-safe
   * - 8
     - ``THERM``
     - core, bit 1
     - core c
     - level, ``therm_safe_pub_q.fault[c]``
     - core fail-safe
   * - 9
     - ``CRIT``
     - core, bit 2
     - core c
     - level, ``therm_safe_pub_q.crit[c]``
     - record and log
   * - 10
     - ``CLK_ACK``
     - core, bit 3
     - core c
     - event, ``vfseq_safe_evt_q.clk_unexpected_ack[c]``
     - record and log
   * - 11
     - ``ALERT_STUCK``
     - rail, bit 5
     - rail r
     - level, ``valert_safe_stuck_q[r]``
     - rail fail-safe
   * - 12
     - ``HANDOFF``
     - rail, bit 6
     - rail r
     - level, ``valert_safe_handoff_q[r]``
     - rail fail-safe

The faults that are only recorded already have a response elsewhere:
``lm_limit`` lowers the ceiling of a rail with stale telemetry, ``lm_agb``
holds the offset of a blind rail, ``lm_therm`` throttles and forces a
critical core, and an unexpected acknowledge is ignored by ``lm_vfseq``.
The ``THERM`` and ``WAKE_BOUND`` causes are themselves sticky in ``lm_therm``
and ``lm_didt``, so firmware clears them there (``THERM_FAULT_CLR``,
``DIDT_CLR``) before it clears the record here.

The two alert faults come from ``lm_valert`` (Regulator alert, Timers and
faults). ``ALERT_STUCK`` is high while a rail's filtered alert has stayed
high past ``stuck_timeout`` intervals, and ``HANDOFF`` while a tripped rail
has waited more than ``handoff_timeout`` intervals for its handoff with some
core still not done. They take the codes after the core faults, so the codes
1 to 10 keep their meaning, and they are answered as a regulator timeout is.
The rail goes to the fail-safe ratio and code, its cores take the fail-safe
throttle, and ``lm_agb`` holds its offset. Both causes are levels, so a clear
with the cause still present raises the fault again, as for any level cause.
For ``HANDOFF`` that cause is a core that the sequencer still waits for. The
rail in fail-safe does not follow normal targets, so its trip stays set in
``lm_valert`` until firmware clears the fault.

The overrun check is the one ``lm_regs`` uses for its ``OVERRUN`` register,
with ``lm_agb`` added as unit 4.

Timing conventions
------------------

We call the cycle in which a cause or event is high at the ``lm_safe`` input
cycle ``t``. A flop written at the end of cycle ``t`` reads its new value from
cycle ``t+1``. The unit is enabled in a cycle in which ``en_block`` and
``en_safe`` are both high, and every rule reads the enables, the configuration
and the commands as they stand in the cycle the rule uses them.

Records
-------

A fault is raised in an enabled cycle in which its cause or event is high
and its record bit is low. The raise sets the record bit at the end of the
cycle, sets the pending flag of its code and index, and drives
``stat.raise`` high in the next cycle. ``stat.raise`` is high for one cycle
for any number of raises in the same cycle. A cause that stays high with its
bit set raises nothing more, and an event while its bit is set is not
recorded again.

A clear pulse (``core_clr[c][k]``, ``rail_clr[r][k]``, ``pkg_clr[u]``) high in
cycle ``t`` clears the bit at the end of ``t``. If the cause is still high, the
bit reads 0 in ``t+1``, is raised again in ``t+1`` and reads 1 from ``t+2``,
with a new pending flag and a new ``stat.raise`` pulse in ``t+2``. A clear of
a bit that is low does nothing, so a raise and a clear of the same bit in one
cycle leave the bit set.

Fail-safe
---------

The flags are derived while the unit is enabled. In the rules below a bit
counts as set when its record bit is set or when it is raised in the same
cycle:

- The package is in fail-safe while any ``OVERRUN`` bit is set.
- Rail ``r`` is in fail-safe while its ``VR_TIMEOUT``, ``WAKE_BOUND``,
  ``ALERT_STUCK`` or ``HANDOFF`` bit is set, or the package is in fail-safe.
- Core ``c`` is in fail-safe while its ``CLK_TIMEOUT`` or ``THERM`` bit is set,
  or its rail ``c / CORES_PER_RAIL`` is in fail-safe.

The flags and the outputs are registered in one step from the records and
raises of cycle ``t``:

.. list-table::
   :header-rows: 1

   * - Output in cycle ``t+1``
     - Value, from cycle ``t``
   * - ``stat.pkg_failsafe``
     - package in fail-safe and enabled
   * - ``stat.rail_failsafe[r]``, ``safe_vfseq_rail_q[r]``,
       ``safe_agb_hold_q[r]``
     - rail ``r`` in fail-safe and enabled
   * - ``stat.core_failsafe[c]``, ``safe_vfseq_force_q[c]``
     - core ``c`` in fail-safe and enabled
   * - ``safe_droop_level_q[c]``
     - ``failsafe_throttle`` when core ``c`` is in fail-safe and enabled,
       otherwise 0

A cause high in cycle ``t`` therefore sets its record bit and the fail-safe
flags and outputs together, from cycle ``t+1``. A fail-safe ends when
firmware clears the last bit that holds it. A clear in cycle ``t`` of a bit
whose cause is gone drops the record bit in ``t+1`` and the flags and outputs
in ``t+2``.

The raise is counted in because a cleared bit whose cause is still high reads
0 for one cycle before it is raised again. A derivation from the records
alone would release the force and the rail hold for that one cycle, and the
sequencer could start a transfer in it. With the raise
included the flags stay high across such a clear and only the record bit
drops for one cycle. This makes the entry one cycle earlier than a
derivation from the records alone.

Note that the enable also gates the rail and package flags, not only the
cores, so no output forces anything while the unit is disabled.
``lm_droop`` takes the largest of its own, the thermal and the fail-safe
throttle levels. The Sequencer document gives the response of ``lm_vfseq``
to a forced core and a rail in fail-safe.

Fault log
---------

Each entry is an ``lm_fault_entry_t``: the stamp (32 bits), the code (4 bits)
and the index (6 bits). ``stat.log_head`` is the oldest entry and reads zero
when the log is empty, and ``stat.log_count`` is the number of entries, 0 to
16.

Raises reach the log through the pending flags, one per code and index
(``5 + 7 x NUM_RAILS + 4 x NUM_CORES`` flags, 161 at 32 x 4 and 317 at
64 x 8). The picker keeps one lowest-set tree per code. The rail record bits
0 to 4 feed codes 2 to 6 and bits 5 and 6 codes 11 and 12, so the group of
each record bit is chosen for its code and the tree over the groups stays in
code order. In every enabled cycle the picker takes the pending flag with the
lowest code and, within that code, the lowest index, clears it and places it
in a pick register. In the next enabled cycle the pick register is written
into the log with the value of ``regs_units_stamp_q`` in that cycle. The log
therefore sees:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - ``t``
     - cause high, raise
   * - ``t+1``
     - record bit and pending flag read 1, the picker takes the flag if it is
       the lowest pending one
   * - ``t+2``
     - write cycle, stamp taken from ``regs_units_stamp_q``
   * - ``t+3``
     - entry in the log, ``log_count`` stepped, ``log_head`` shows it if the
       log was empty

With several flags pending the picker takes one per enabled cycle. When a
set of faults is raised together in cycle ``t``, with nothing else pending
and the unit enabled throughout, the ``n``-th of them in order (from 0) is
written in ``t+2+n``. A raise of a lower code meanwhile goes ahead of the
flags still pending.

We register the pick so that the lowest-set tree over up to 317 flags and
the log write never share a path. The extra cycle costs latency only, not
throughput. The remaining loop runs from the pending flags through the two
lowest-set trees and the decode of the taken flag back into the pending
flags. ``make safe-depth`` maps ``lm_safe`` alone to two-input gates with
Yosys and ``abc``, and its longest flop-to-flop path is that loop, 26 gates at
32 x 4 and 28 at 64 x 8. The paths of ``lm_didt`` measured the same way are
28 to 33 gates, so we do not pipeline the pick further. The unit has not
been synthesized to ASAP7 or timed.

A pending flag stands for its code and index, not for one raise. A raise
whose flag is still pending is merged into it and gives one entry. A raise in
the cycle in which the picker takes the same flag sets it again, so that
fault is logged twice.

Pop, full and overflow
~~~~~~~~~~~~~~~~~~~~~~

A ``log_pop`` pulse in cycle ``t`` removes the head at the end of ``t``, so the
next entry is the head from ``t+1``. A pop of an empty log does nothing.

In a write cycle the entry is written when the log is not full, or when it is
full and a pop is in the same cycle, in which case both take effect and
nothing is lost. A write to a full log without a pop is dropped. A drop
steps ``log_overflow``, which saturates at 0xFFFF, and drives
``stat.log_drop`` high for one cycle, both from the next cycle.
``overflow_clr`` clears ``log_overflow`` at the end of its cycle, but a drop
in the same cycle wins and the counter becomes 1.

The log is a shifting FIFO of 16 entries of 42 bits in flops, with entry 0
as the head. A pop shifts every entry down by one and shifts zero in at the
top, and a write goes into the first free entry after any shift. Entries at
and above the count are always zero.

Disabled
--------

In a cycle in which the unit is disabled:

- no fault is raised and no overrun is seen;
- the picker takes no flag, the pick register holds, and nothing is written
  or dropped, so pending faults wait and are written with the stamp of a
  later enabled cycle;
- records, pending flags, log and overflow counter hold, but clears, pops
  and ``overflow_clr`` act as usual;
- the fail-safe flags and outputs are low in the next cycle.

Collisions
----------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - clear and raise of the same bit in one cycle (the bit is low)
     - the raise wins, the bit reads 1 in the next cycle and the fault is
       logged
   * - clear of a set bit whose cause is still high
     - the bit reads 0 for one cycle, is raised again and logged again, and
       the fail-safe it holds does not drop
   * - event in the cycle in which its set bit is cleared
     - not recorded, as for any event while the bit is set
   * - raise while the fault's pending flag is still set
     - merged, one entry
   * - raise in the cycle in which the picker takes the same flag
     - the flag stays set and the fault is logged again
   * - write and pop in one cycle
     - both take effect, also when the log is full
   * - write and pop in one cycle with the log empty
     - the pop does nothing and the entry becomes the head
   * - write to a full log without a pop
     - dropped, ``log_overflow`` steps and ``log_drop`` pulses
   * - drop and ``overflow_clr`` in one cycle
     - ``log_overflow`` becomes 1
   * - many faults raised in one cycle
     - logged one per enabled cycle in code order, then index order

Reset
-----

``rst_n`` is the active-low asynchronous reset. It clears the records, the
pending flags, the pick register, the log, the count, the overflow counter,
the raise and drop pulses and every output, so in the first cycle after reset
``safe_regs_stat_q`` and the outputs are all zero. A cause high in that cycle
with the unit enabled is raised as in any other cycle. ``en_safe`` and
``en_block`` reset low in ``lm_regs``, so at the top level nothing is raised
until firmware enables the unit.

Checks
------

The bound checker ``lm_safe_chk`` keeps its own past values and asserts:

- ``log_count`` never exceeds 16 and moves by the writes and effective pops
  of the previous cycle.
- A drop happens only on a write to a full log without a pop, and
  ``log_overflow`` steps by one on a drop, saturates at 0xFFFF and clears
  only on ``overflow_clr`` without a drop.
- The head changes only after a pop or after a write to an empty log, and
  reads zero when the log is empty.
- A record bit sets only on a raise of an enabled cycle and clears only on
  its clear pulse.
- The fail-safe flags and outputs equal the derivation from the records,
  raises, enable and throttle of the previous cycle, and all are low after a
  disabled cycle.

The checker also holds cover points for a raise of ``ALERT_STUCK``, a raise
of ``HANDOFF`` and a clear of either that meets its cause.

A second checker, ``lm_safe_pick_chk``, sits on the picker. It maps every
record bit to its code from the package constants, searches the pending flags
in code and index order and asserts that every enabled cycle
takes exactly the lowest flag into the pick register, that a disabled cycle
leaves the pick register as it was, and that a pending flag clears only when
it is taken and stays set when it is raised.

Testbench
---------

The unit testbench in ``dv/unit/safe`` drives ``lm_safe`` through a flat
wrapper at 4 x 1, 32 x 4 and 64 x 8 with random initial state, fixed seeds and
the checker bound. Its model is written from this document and compares every
output in every cycle. Directed scenarios cover each fault code, the
containment of core, rail and package faults, raise after a clear, clear and
raise together, fail-safe entry and exit with the throttle value, the two
alert faults (response on their own rail only, sticky, logged with code and
rail index, raised again by a clear with the cause present, both in one
cycle logged in code order), log order with every fault raised in one cycle, pop of an empty log, write and pop with
the log full, overflow with its saturation and clear, the disabled unit, and
a reset in the middle of traffic. A random phase then drives all inputs at
several fault rates. The tests are ``safe_min``, ``safe_default`` and
``safe_max``.
