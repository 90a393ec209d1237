Adaptive guardband
==================

``lm_agb`` trims the voltage guardband of each rail to the droops the rail
actually sees. It counts the clock-stretch starts of the rail over a window
of control intervals and, at the end of the window, moves a signed offset by
one step. Few stretches lower the offset and many raise it. ``lm_vfseq`` adds
the offset to the static guardband of the rail in every voltage target, so a
quiet rail runs at a lower voltage and a noisy one gets its margin back.

The counting runs every cycle on the ungated clock, with an explicit enable on
every flop. The window decision is made in the tick cycle and registered at
the edge that ends it, behind a clock gate that is open only in the tick
cycle. The offset sits at the fused maximum whenever the rail cannot be
trusted to report its droops.

Every value in this document is exact. Offsets and fuses are signed two's
complement voltage codes, the guardband is an unsigned voltage code, and the
arithmetic on them is signed with 10-bit intermediates, so no sum or
difference below wraps.

Timing conventions
------------------

We call the cycle in which ``regs_units_tick_q`` is high ``T``. An interval is
the cycles from the one after the previous tick up to and including ``T``, so
a pulse in the tick cycle belongs to the interval that ``T`` ends. The active
configuration changes at the edge that ends ``T``. The unit reads
``regs_agb_cfg_q``, ``regs_agb_guardband_q`` and the enables as they stand in
the cycle a rule uses them, which for the window decision is ``T``. A
configuration applied at one tick is therefore used at the next tick, whether
or not that tick ends a window. The fuse ports are static after reset.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``test_mode``
     - in
     - 1
     - opens the clock gate
   * - ``regs_units_tick_q``
     - in
     - 1
     - tick, the window decision is taken here
   * - ``regs_units_applied_q``
     - in
     - 1
     - loads the lower bound of the offset after an apply
   * - ``regs_units_ctrl_q``
     - in
     - ``lm_ctrl_cfg_t``
     - ``en_block``, ``en_agb``
   * - ``regs_agb_cfg_q``
     - in
     - ``lm_agb_cfg_t``
     - window, targets, step and hold
   * - ``regs_agb_guardband_q``
     - in
     - rails x 8
     - static guardband of each rail (``regs_vfseq_cfg_q.guardband``)
   * - ``fuse_lm_agb_min``, ``fuse_lm_agb_max``
     - in
     - rails x 8, signed
     - fused bounds of the offset
   * - ``droop_agb_mitig_q``
     - in
     - rails
     - a core of the rail starts a stretch, one-cycle pulse
   * - ``droop_agb_stretch_q``
     - in
     - rails
     - a core of the rail is stretching
   * - ``snsif_agb_blind_q``
     - in
     - rails
     - no sensor of the rail is enabled and warm (``snsif_regs_stat_q.blind``)
   * - ``vfseq_agb_fault_q``
     - in
     - rails
     - regulator fault (``vfseq_regs_stat_q.vr_fault``)
   * - ``safe_agb_hold_q``
     - in
     - rails
     - rail in fail-safe, from the supervisor
   * - ``agb_vfseq_offset_q``
     - out
     - rails x 8, signed
     - offset added to the static guardband by ``lm_vfseq``
   * - ``agb_regs_stat_q``
     - out
     - ``lm_agb_stat_t``
     - status per rail
   * - ``agb_regs_busy_q``
     - out
     - 1
     - high in the cycle after every tick that is taken

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Reset
     - Meaning
   * - ``window``
     - 8
     - 16
     - intervals per window
   * - ``low_target``
     - 16
     - 2
     - a window with fewer stretch starts may step down
   * - ``high_target``
     - 16
     - 16
     - a window with more stretch starts steps up
   * - ``step``
     - 4
     - 1
     - voltage codes per step
   * - ``hold``
     - 8
     - 4
     - windows without a step down after a step up

``lm_regs`` rejects an apply with ``window`` = 0 or ``low_target`` above
``high_target``. The unit still has a defined result for both. With
``window`` = 0 every tick ends a window.

Counting
--------

Each rail keeps three terms of the window in progress. All of them are
updated at the end of every cycle ``t``:

- ``count``, 16 bits, adds one when ``droop_agb_mitig_q[r](t)`` is high and
  saturates at 65535;
- ``stretch_all`` is cleared by any cycle in which
  ``droop_agb_stretch_q[r](t)`` is low, so at a window end it is the AND of the
  stretch input over every cycle of the window;
- ``hold_seen`` is set by any cycle in which the rail is held (see Hold
  causes).

A pulse in the tick cycle that ends a window is counted in that window, and a
pulse in the cycle after it is counted in the next one. A rail that stretches
through a whole window has no stretch start to count, which is why
``stretch_all`` is taken as a count over the high target.

Window decision
---------------

At every tick each rail is first checked for a hold. ``held`` is
``hold_seen`` including the tick cycle itself. A held rail takes the hold
values below and nothing else happens to it at that tick. For a rail that is
not held, ``count`` and ``stretch_all`` include the tick cycle, and
``position`` counts the intervals of the window so far:

.. code-block:: text

   lo        = max(fuse_min[r], -guardband[r])
   lo        = fuse_max[r] if lo > fuse_max[r]
   end       = position + 1 >= window
   up        = stretch_all | (count > high_target)
   down      = !up & (count < low_target) & (holddown == 0)

At a window end (``end``):

.. code-block:: text

   up:       offset' = min(offset + step, fuse_max[r])   holddown' = hold
   down:     offset' = max(offset - step, lo)            holddown' = max(holddown - 1, 0)
   neither:  offset' = offset                            holddown' = max(holddown - 1, 0)
   then      offset' = max(offset', lo)
   count status = count,  count' = 0,  stretch_all' = 1,  position' = 0

At a tick that does not end the window, ``position' = position + 1`` and
``offset' = max(offset, lo)``, while ``count``, ``stretch_all`` and
``holddown`` carry on.

The window ends at the tick at which ``position + 1`` reaches ``window``. We
compare with at least rather than equal, so a window shortened by an apply
below the intervals it has already run ends at the next tick instead of
running on until the 8-bit position wraps.

A rail steps at most once per window and by at most ``step`` codes. The
hold-down counter keeps a rail that just stepped up from stepping down for the
next ``hold`` windows, and a window with a count from ``low_target`` to
``high_target`` moves nothing.

Bounds
------

The offset stays within ``[lo, fuse_max]`` at every tick:

- a step up stops at ``fuse_max`` and a step down at ``lo``, and a step that
  would pass either bound stops on it;
- ``lo`` is never below minus the guardband, so the total guardband (static
  guardband plus offset) is never negative, unless ``fuse_max`` itself is
  below minus the guardband;
- when ``fuse_min`` or minus the guardband is above ``fuse_max``, ``lo`` is
  ``fuse_max`` and the offset stays there.

An apply that lowers the guardband can lift ``lo`` above the offset. The unit
raises the offset to the new ``lo`` at the next tick, whether or not that
tick ends a window, and does not count the raise as a step. For the one
interval between the apply and that tick the sequencer sees the new static
guardband with the old offset. The sum can then be negative, and the
sequencer floors it at zero in its target.

Hold causes
-----------

A rail is held in a cycle when any of these is true:

.. list-table::
   :header-rows: 1

   * - Cause
     - Signal
   * - feature disabled
     - ``en_block`` or ``en_agb`` of ``regs_units_ctrl_q`` low, every rail
   * - blind rail
     - ``snsif_agb_blind_q[r]``
   * - regulator fault
     - ``vfseq_agb_fault_q[r]``
   * - fail-safe
     - ``safe_agb_hold_q[r]``

A rail held in any cycle of an interval, the tick cycle included, takes these
values at the tick that ends the interval:

.. code-block:: text

   offset' = fuse_max[r]   position' = 0   count' = 0   stretch_all' = 1
   holddown' = 0           frozen = 1

The count status and the step counts keep their values. The
first interval without a hold starts a fresh window from the fused maximum,
and ``frozen`` is 0 after the tick that ends it. So a single cycle of hold
anywhere in an interval costs the rail its window and its offset.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Value
   * - ``offset[r]``
     - 8, signed
     - equals ``agb_vfseq_offset_q[r]``
   * - ``count[r]``
     - 16
     - ``count`` of the last window that ended, written at its end
   * - ``steps_up[r]``
     - 16
     - window ends that decided up and raised the offset, wrapping
   * - ``steps_down[r]``
     - 16
     - window ends that decided down and lowered the offset, wrapping
   * - ``frozen[r]``
     - 1
     - the last tick found the rail held

A step clamped so far that the offset does not move is not counted, and
neither is a raise to ``lo``.

Publish timing and clock gate
-----------------------------

The offset, the window position, the hold-down counter and the status are
registered on a gated clock. ``lm_clk_gate`` opens it in the tick cycle, so
these flops change only at the edge that ends ``T`` and the new values are
seen from ``T+1``. The gate is also open during reset and in the first cycle
after it, held by a flop on the ungated clock, so both terms of the enable are
flop outputs and the reset stays off the enable path. ``agb_regs_busy_q`` is
high in ``T+1`` only, which is the done cycle of the unit, and is low in every
tick cycle as long as ticks are at least two cycles apart.

``count``, ``stretch_all`` and ``hold_seen`` are on the ungated clock. Each
flop is enabled only in a cycle that can change it (a pulse, a cycle without
stretch, a held cycle, or a tick).

The lower bound ``lo`` of each rail depends only on the fuses and the active
guardband, so it is registered on the ungated clock in the first cycle after
reset and in every cycle in which ``regs_units_applied_q`` is high. It is
therefore settled long before the next tick, and the value it holds at a tick
is the ``lo`` of the rules above. The tick-cycle path then runs from the
count flop through the 16-bit target compares and the candidate select into
the offset and step-count flops, with both candidates clamped in parallel
with the compares. In ``make synth`` the worst register data pin of the unit
has +156.4 ps, and its clock-gate enable is not within a tenth of the period.

Overrun
-------

A tick in ``T+1``, while busy is high, is an overrun. The unit has no pass to
drop, since it decides within the tick cycle, so it does not take that tick:

- offset, window position, hold-down and status keep their values;
- ``count``, ``stretch_all`` and ``hold_seen`` carry on as in any other cycle,
  so a pulse or a held cycle in ``T+1`` belongs to the interval that runs on to
  the next tick;
- busy is low in ``T+2``, so a further tick in ``T+2`` is taken as usual.

Taking the tick would close a one-cycle interval, which has had no time to
count and could step the offset down. ``lm_regs`` never ticks twice in a row,
so only the unit testbench reaches this case.

Reset
-----

The fuse ports are not constants, so the offset flop resets to 0 and loads
``fuse_max[r]`` at the edge that ends the first cycle after reset. The offset
therefore reads 0 during reset and in that first cycle, and ``fuse_max[r]``
from the second cycle on. ``lm_vfseq`` is still in its wait after reset then.

.. list-table::
   :header-rows: 1

   * - State
     - Reset value
   * - ``offset``
     - 0, then ``fuse_max[r]`` from the second cycle
   * - ``position``, ``holddown``, ``count``
     - 0
   * - ``stretch_all``, ``hold_seen``
     - 1
   * - ``frozen``
     - 1
   * - count status, ``steps_up``, ``steps_down``
     - 0
   * - ``agb_regs_busy_q``
     - 0

``hold_seen`` is 1 from reset, so the interval in which reset ends counts as
held and the first window starts after the first tick.

Use in the sequencer
--------------------

``lm_vfseq`` adds the offset to the static guardband in its voltage target and
floor, and takes a change of it at the rail's next step boundary like a
change of target. The V-F sequencer document gives the rules under Rail
voltage target and Adaptive guardband offset. A step of the offset is a
voltage move and keeps the normal order.

- A step up raises ``Vreq``. A voltage decrease that is open when it arrives
  is not cut short. The rail waits for its acknowledge, requests no frequency
  increase in the rest of that step, and sends the raised code in the
  decrease phase of the next step, so the voltage rises before any frequency
  increase.
- A step down lowers ``Vreq`` and goes out only in the voltage decrease phase.
  That is after every frequency decrease of the step has been acknowledged or
  has timed out, and in the first cycle after a cycle without rail droop. A
  rail in droop keeps its higher code until the droop ends.

The offset never takes a rail below ``need_run``, because the sequencer's
floor and its safe-voltage invariant do not include the guardband. The boot
and fail-safe codes use ``fuse_lm_agb_max`` rather than the offset, so they do
not depend on the state of this unit.

Thresholds and targets
----------------------

The offset settles where the rail's droops start stretches at the target
rate, so the droop thresholds, not the unit, set how far a rail comes down.
We keep these rules for firmware that enables the unit:

- The level-1 margins should not be above the level-2 ones. A rail trimmed
  to its level-2 thresholds otherwise sits inside the level-1 band, where it
  is throttled without a stretch, the unit counts nothing and every voltage
  decrease waits for the droop to end.
- ``low_target`` must be above the stretch starts that the workload's own
  droops cause at any guardband, or the offset never leaves the fused
  maximum. ``high_target`` bounds the stretch rate that is accepted.
- The level-2 assert margin must cover the fall of a droop in the three
  cycles from the sensor sample to the stretch. A droop that falls faster is
  never stretched, and the static guardband plus the offset must cover it.

Checks
------

The bound checker ``lm_agb_chk`` holds these rules as concurrent assertions,
each on every rail:

- the offset is never above ``fuse_max``, sits at ``fuse_max`` from the load
  after reset to the first tick, and is never below the ``lo`` of the last
  tick;
- guardband plus offset is not negative, unless the offset is at ``fuse_max``;
- the offset and the whole status change only in the cycle after a tick, and
  the status offset equals the output;
- a rail frozen by the last tick has the offset at ``fuse_max``, a hold seen
  in the interval freezes the rail, and an interval without one unfreezes it;
- outside a window end the offset can only be raised to ``lo``, and at a
  window end it moves by at most ``step`` codes or to ``lo``;
- ``steps_up`` and ``steps_down`` move only at a window end, by one, never
  both, and in the direction the offset moved;
- busy is high exactly in the cycle after each tick that is taken, and low in
  every tick cycle (``a_no_overrun``, turned off by ``+lm_early_ticks`` in the
  unit testbench, which overruns on purpose).

The checker keeps its own copy of the window position and hold flags, taken
from the unit's inputs.

Unit testbench
--------------

The C++ testbench in ``dv/unit/agb`` runs the unit next to a cycle model
written from this document and compares the offset, every status field and
busy in every cycle, including the cycles in reset. The bound checker is on,
the initial state is random (``+verilator+rand+reset+2``) and the seeds are
fixed. Intervals are 20 cycles in the directed tests and 4 to 60 cycles in
the random test.

The directed tests are these:

- window edges, with pulses in the first and last cycle of an interval and of
  a window, in the tick cycles and in every cycle of an interval;
- count saturation over a window of 255 intervals of 300 cycles;
- steps down to ``fuse_min``, to minus the guardband, with ``lo`` above
  ``fuse_max``, with ``fuse_max`` below minus the guardband, with the widest
  bounds and largest step, and with a zero step;
- steps up on a count over ``high_target`` and not on one equal to it, on a
  whole window of stretch and not on a window missing one cycle of it, the
  hold-down after a step up and the clamp at ``fuse_max``;
- each hold cause for one cycle in the middle of a window, in a tick cycle
  and over several intervals, with the restart from ``fuse_max``;
- configuration applied at ticks in the middle of a window, a window
  shortened below its position, new targets and step, a lowered guardband
  and a new hold;
- a reset in the middle of an interval after several steps;
- a tick in the busy cycle, with a pulse in it that must count in the window
  that runs on, and three ticks in a row, of which the first and the third are
  taken.

The random test then draws fuses, configurations applied at ticks, interval
lengths, pulse rates, stretch runs, every hold cause, ``test_mode``, resets
and, after 3% of the ticks, a second tick in the busy cycle. The run fails
unless every kind of step, clamp, hold, raise, stretch step, hold-down block
and saturation was reached at least once, and unless more than 100 ticks fell
in a busy cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Cores x rails
     - Random cycles
     - Seed
   * - ``agb_default``
     - 32 x 4
     - 300000
     - 5
   * - ``agb_min``
     - 4 x 1
     - 300000
     - 17
   * - ``agb_max``
     - 64 x 8
     - 300000
     - 29

Results
-------

The three tests pass (``make build/results/agb_default.res`` and likewise for
``agb_min`` and ``agb_max``). They were also run against three one-line
faults in the unit, a compare of ``count`` at or above the high target, no
raise to ``lo`` and a ``stretch_all`` that is not restarted at a window end.
Each fault was caught by the model comparison, and the missing raise also
by ``a_offset_above_lo``.

The top-level tests run the unit inside ``lm_top`` against the reference
model and the plant. ``top_agb_quiet_down``, ``top_agb_stretch_up``,
``top_agb_commanded`` and ``top_agb_stretch_rate`` pass. ``top_agb_hold`` is
listed in ``dv/known_failing.txt``. Its one mismatch is the regulator-fault
bit of ``RAIL_FLAGS`` read just after the late acknowledge, which the
sequencer drives, while the guardband fields of every read agree with the
model.

Guardband target
~~~~~~~~~~~~~~~~

``make guardband`` compares the unit with the smallest fixed guardband that
records no timing failure, on the resonant-droop workload at 50, 100 and
150 MHz. The runs are described in Verification, under Guardband and
current steps. Both droop levels assert 4 codes above need and release at
5, and the unit runs a window of 16 intervals with both targets at 32, step
1 and hold 4.

.. list-table::
   :header-rows: 1

   * - Resonance
     - Fixed guardband
     - Offset at the end
     - Die voltage saved
     - Timing failures
   * - 50 MHz
     - 12 codes
     - -5 or -6
     - 21.9 to 24.4 mV
     - 0
   * - 100 MHz
     - 13 or 14 codes
     - -5
     - 29.1 to 34.1 mV
     - 0
   * - 150 MHz
     - 15 codes
     - -5
     - 38.8 to 39.0 mV
     - 0

The target of 30 mV on every rail is met at 150 MHz only.
``top_guardband_short``, the 100 MHz case with shorter runs, saves 28.5 mV
and is listed in ``dv/known_failing.txt``. The first droop of each burst
falls about 30 mV before the stretch can start and is never stretched, so
the adaptive rail keeps a static margin for it, and its quiet die voltage
must stay above the level-2 release threshold. Both limits hold the offset
near -5, while the fixed run at 50 MHz needs only 12 codes.
