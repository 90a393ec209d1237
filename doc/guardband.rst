Adaptive guardband
==================

``lm_agb`` trims the voltage guardband of each rail to the droops the rail
actually sees. Over a window of control intervals it counts the droop bursts
that start a clock stretch and the cycles the rail spends in droop, and at
the end of the window it moves a signed offset by one step. A window with
few bursts lowers the offset. Many bursts, a rail held in droop for most of
the window, or a droop that outlasts the baseline freeze of the sensors
raise it. ``lm_vfseq`` adds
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
   * - ``droop_agb_droop_q``
     - in
     - rails
     - the rail is in droop at either level (``droop_units_rail_droop_q``)
   * - ``snsif_agb_droop_q``
     - in
     - rails
     - the rail is in droop at a level on need (Fast path document)
   * - ``snsif_agb_blind_q``
     - in
     - rails
     - no sensor of the rail is enabled and warm (``snsif_regs_stat_q.blind``)
   * - ``snsif_agb_timeout_q``
     - in
     - rails
     - the need-level baseline freeze of the rail ran out with the rail still
       in droop at a level on need, one-cycle pulse
   * - ``vfseq_agb_fault_q``
     - in
     - rails
     - regulator fault (``vfseq_units_vr_fault_q``)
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
     - 16
     - a window with fewer counted bursts may step down
   * - ``high_target``
     - 16
     - 32
     - a window with more counted bursts steps up
   * - ``step``
     - 4
     - 1
     - voltage codes per step
   * - ``hold``
     - 8
     - 4
     - windows without a step down after a step up
   * - ``quiet_gap``
     - 8
     - 16
     - cycles out of droop that re-arm the burst count
   * - ``residency``
     - 8
     - 224
     - share of a window in droop at a level on need or in stretch, in
       1/256, above which the window steps up

``quiet_gap`` and ``residency`` are in ``AGB_BURST``, the other fields in
``AGB_WINDOW`` and ``AGB_TARGET``. The reset ``quiet_gap`` of 16 cycles is
longer than one period of a 50 MHz ring (10.7 cycles), so the rings of one
burst are one start down to that resonance.

``lm_regs`` rejects an apply with ``window`` = 0 or ``low_target`` above
``high_target``. The unit still has a defined result for both. With
``window`` = 0 every tick ends a window.

Counting
--------

Each rail keeps six terms of the window in progress. All of them are
updated at the end of every cycle ``t``, with ``quiet(t)`` true when both
``droop_agb_droop_q[r](t)`` and ``droop_agb_stretch_q[r](t)`` are low, and
``need_quiet(t)`` true when both ``snsif_agb_droop_q[r](t)`` and
``droop_agb_stretch_q[r](t)`` are low:

- ``count``, 16 bits, adds one for a burst start and saturates at 65535. A
  burst start is a cycle with ``droop_agb_mitig_q[r](t)`` high while
  ``armed`` is set;
- ``armed`` is cleared by a burst start and set at the end of any cycle in
  which ``quiet(t)`` holds and the quiet run (below) plus one is at least
  ``quiet_gap``, or in every cycle when ``quiet_gap`` is 0. With
  ``quiet_gap`` 0 a burst start leaves ``armed`` set, so every mitigation
  pulse is a start;
- the quiet run counts the consecutive ``quiet`` cycles before ``t``,
  saturating at 255, and is cleared by a cycle that is not quiet;
- ``balance``, signed and wide enough never to wrap, adds ``256 - residency``
  in a cycle that is not ``need_quiet`` and subtracts ``residency`` in a
  ``need_quiet`` cycle;
- ``sag`` is set by a cycle with ``snsif_agb_timeout_q[r](t)`` high;
- ``hold_seen`` is set by any cycle in which the rail is held (see Hold
  causes).

``armed`` and the quiet run are not tied to the window. They run on through
ticks, holds and window ends, and ``armed`` is 1 after reset. The other terms
restart at every window end and every held tick.

A droop that takes the rail into level 1, then level 2 and back is one
start, because level-1 droop is not quiet, and a ring that releases and
raises the stretch inside one burst is one start as long as its gaps are
shorter than ``quiet_gap``. Level-1 droop is never counted as a start, so a
deep droop is not counted twice and the unit does not regulate the rate of
level-1 throttling. A rail that sits in droop, or a core that stretches
without end, starts nothing, and the balance is what sees it. At a window
end the balance is above zero exactly when the cycles that were not
``need_quiet`` are more than ``residency / 256`` of the window's cycles, tick
cycle included, so a window held in droop for all but one cycle passes any
``residency`` below 256 once it is longer than 256 cycles.

The balance counts only droop at a level on need, that is level 2, and level
1 while it is placed on need. A level on Vnet follows the rail wherever the
offset puts it and says nothing about the guardband, so its droop never
steps the offset up. It still re-arms the rate count as before, because the
re-arm uses ``quiet``.

A need-level baseline freeze that runs out while the rail is still in droop
at a level on need means the droop is a sag that tracking is about to take into the thresholds. The unit
treats it as a window held in droop and steps up at the next tick, without
waiting for the window to end, so the voltage rises before the baselines
have absorbed the sag.

A pulse in the tick cycle that ends a window is counted in that window, and a
pulse in the cycle after it is counted in the next one.

Window decision
---------------

At every tick each rail is first checked for a hold. ``held`` is
``hold_seen`` including the tick cycle itself. A held rail takes the hold
values below and nothing else happens to it at that tick. For a rail that is
not held, ``count``, ``balance`` and ``sag`` include the tick cycle, and
``position`` counts the intervals of the window so far:

.. code-block:: text

   lo        = max(fuse_min[r], -guardband[r])
   lo        = fuse_max[r] if lo > fuse_max[r]
   end       = (position + 1 >= window) | sag
   up        = sag | (balance > 0) | (count > high_target)
   down      = !up & (count < low_target) & (holddown == 0)

At a window end (``end``):

.. code-block:: text

   up:       offset' = min(offset + step, fuse_max[r])   holddown' = hold
   down:     offset' = max(offset - step, lo)            holddown' = max(holddown - 1, 0)
   neither:  offset' = offset                            holddown' = max(holddown - 1, 0)
   then      offset' = max(offset', lo)
   count status = count,  count' = 0,  balance' = 0,  sag' = 0,  position' = 0

At a tick that does not end the window, ``position' = position + 1`` and
``offset' = max(offset, lo)``, while ``count``, ``balance`` and ``holddown``
carry on.

The window ends at the tick at which ``position + 1`` reaches ``window``. We
compare with at least rather than equal, so a window shortened by an apply
below the intervals it has already run ends at the next tick instead of
running on until the 8-bit position wraps.

A rail steps at most once per window and by at most ``step`` codes. The
hold-down counter keeps a rail that just stepped up from stepping down for the
next ``hold`` windows, and a window with a count from ``low_target`` to
``high_target`` and a droop share at or below ``residency`` moves nothing.

The balance decides the tick cycle with two compares of the registered
balance in parallel, against ``-(256 - residency)`` and against
``residency``, selected by whether that cycle is ``need_quiet``, so the tick path has
no adder in front of the compare.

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

   offset' = fuse_max[r]   position' = 0   count' = 0   balance' = 0
   sag' = 0                holddown' = 0   frozen = 1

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

``count``, ``armed``, the quiet run, ``balance``, ``sag`` and ``hold_seen``
are on the ungated clock. Each flop is enabled only in a cycle that can
change it (a counted start, a re-arm, a droop cycle or a nonzero
``residency``, a timeout pulse, a held cycle, or a tick).

The lower bound ``lo`` of each rail depends only on the fuses and the active
guardband, so it is registered on the ungated clock in the first cycle after
reset and in every cycle in which ``regs_units_applied_q`` is high. It is
therefore settled long before the next tick, and the value it holds at a tick
is the ``lo`` of the rules above. The tick-cycle path then runs from the
count and balance flops through the 16-bit target compares and the 34-bit
balance compares and the candidate select into the offset and step-count
flops, with both candidates clamped in parallel with the compares. The
figure of ``make synth`` on main (+156.4 ps on the worst register data pin
of the unit) was taken before the balance compares were added and has not
been measured again.

Overrun
-------

A tick in ``T+1``, while busy is high, is an overrun. The unit has no pass to
drop, since it decides within the tick cycle, so it does not take that tick:

- offset, window position, hold-down and status keep their values;
- ``count``, ``balance``, ``sag``, ``armed`` and ``hold_seen`` carry on as in
  any other cycle,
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
   * - ``position``, ``holddown``, ``count``, quiet run, ``balance``
     - 0
   * - ``sag``
     - 0
   * - ``armed``, ``hold_seen``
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

The offset settles where the rail's bursts start stretches at the target
rate and its droop share stays at or below ``residency``, so the droop
thresholds, not the unit, set how far a rail comes down. We keep these rules
for firmware that enables the unit:

- With level 1 on need, a rail trimmed into its level-1 band holds level 1,
  and the residency rule steps it back up. With level-1 margins of 8 and 10
  codes above need the rail's quiet voltage stays near the level-1 release,
  about 2 codes below the smallest fixed guardband on the resonant-droop
  workload. Level 1 on Vnet, the reset, follows the rail, so a quiet trimmed
  rail is in neither level and only level 2 limits the trim.
- ``low_target`` must be above the bursts that the workload's own droops
  start at any guardband, or the offset never leaves the fused maximum. The
  resonant-droop workload bursts four times in a window of 16 intervals and
  counts 1 to 10 starts a window, so the earlier reset targets of 2 and 16
  held the offset at the fused maximum. The reset targets are 16 and 32. A
  rail with up to one burst an interval steps down, and one with more than
  two an interval steps up.
- ``residency`` at 224 accepts a rail in droop for up to seven eighths of a
  window, which the bursts alone do not reach, and steps up a rail held in
  droop, which holds every frequency increase of its cores.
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
- a freeze timeout seen in the interval of a rail that is not held ends the
  window at that tick and raises the offset, unless it is at ``fuse_max`` or
  the step is zero (``a_sag_steps_up``);
- busy is high exactly in the cycle after each tick that is taken, and low in
  every tick cycle (``a_no_overrun``, turned off by ``+lm_early_ticks`` in the
  unit testbench, which overruns on purpose).

The checker keeps its own copy of the window position, the hold flags and
the timeout flags, taken from the unit's inputs.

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
  whole window of stretch and not on a window missing one cycle of it at a
  ``residency`` of 255, the hold-down after a step up and the clamp at
  ``fuse_max``;
- a deep droop (droop, a stretch start inside it, droop again) counted once,
  a burst of ten rings with gaps of 6 quiet cycles counted once, gaps one
  cycle short of ``quiet_gap`` not re-arming and gaps of ``quiet_gap``
  re-arming, and every start counted at a ``quiet_gap`` of 0;
- a window held in droop but for its first cycle or its tick cycle stepping
  up at a ``residency`` of 224, a droop share equal to the residency not
  stepping up and one cycle more stepping up, and a single droop cycle
  stepping up at a ``residency`` of 0;
- a window held in droop at a level on Vnet alone (``droop_agb_droop_q``
  high, ``snsif_agb_droop_q`` low) not stepping up at any ``residency``,
  while the same droop still delays the re-arm of the rate count;
- a freeze timeout in droop in the middle of a window stepping up at the
  next tick, with the hold-down after it, a timeout on a rail held at the
  same tick taking the fused maximum, and a timeout in the tick cycle;
- each hold cause for one cycle in the middle of a window, in a tick cycle
  and over several intervals, with the restart from ``fuse_max``;
- configuration applied at ticks in the middle of a window, a window
  shortened below its position, new targets and step, a lowered guardband
  and a new hold;
- a reset in the middle of an interval after several steps;
- a tick in the busy cycle, with a pulse in it that must count in the window
  that runs on, and three ticks in a row, of which the first and the third are
  taken.

The random test then draws fuses, configurations applied at ticks (with
``quiet_gap`` and ``residency``), interval lengths, pulse rates, stretch
runs, droop rates, timeouts, every hold cause, ``test_mode``, resets and,
after 3% of the ticks, a second tick in the busy cycle. The run fails unless
every kind of step, clamp, hold, raise, residency step, timeout window end,
start that found the count disarmed, hold-down block and saturation was
reached at least once, and unless more than 100 ticks fell in a busy
cycle.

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
``agb_min`` and ``agb_max``). Before the burst and residency rules they were
also run against three one-line faults in the unit, a compare of ``count``
at or above the high target, no raise to ``lo`` and a stretch term that is
not restarted at a window end. Each fault was caught by the model
comparison, and the missing raise also by ``a_offset_above_lo``. The rules
were then checked the same way with ``agb_default`` against three more: a
count that never disarms, a residency compare at or above the share, and a
freeze timeout that does not end the window. Each was caught by the model
comparison and by a directed test (a burst of rings counts once, a share
equal to the residency does not step up, a freeze timeout in droop steps up
at the next tick).

The top-level tests run the unit inside ``lm_top`` against the reference
model and the plant. ``top_agb_quiet_down``, ``top_agb_stretch_up``,
``top_agb_hold``, ``top_agb_commanded`` and ``top_agb_stretch_rate`` pass with
the burst and residency rules, each run on its own with
``make build/results/NAME.res``. ``top_guardband_ir_low`` fails on its
timing checks alone. With the IR gain 20% low the resonant run leaves every
rail at offset -5, and the one-cycle step into the vector phase fails timing
on 13 core-cycles in its first 3 cycles, before the stretch, after which
every rail's offset rises to -3 in two steps. ``top_climb_vector`` passes
(Verification, Guardband and current steps).

Guardband target
~~~~~~~~~~~~~~~~

``make guardband`` compares the unit with the smallest fixed guardband that
records no timing failure, on the resonant-droop workload at 50, 100 and
150 MHz. The runs and their bounds are described in Verification, under
Guardband and current steps, which also gives the tree the figures below
were measured on. The droop response and the unit keep their
reset configuration, with level 2 asserting 4 codes above need and
releasing at 5.

.. list-table::
   :header-rows: 1

   * - Resonance
     - Fixed guardband
     - Offset at the end
     - Die voltage saved
     - Throttled core cycles
     - Timing failures
   * - 50 MHz
     - 12 codes
     - -5
     - 24.1 to 24.6 mV
     - 30.5% to 33.0%
     - 0
   * - 100 MHz
     - 13 or 14 codes
     - -5
     - 29.1 to 34.1 mV
     - 28.9% to 32.0%
     - 0
   * - 150 MHz
     - 15 codes
     - -5
     - 38.9 to 39.0 mV
     - 31.3% to 32.3%
     - 0

The target of 30 mV on every rail is missed at 50 MHz and on rails 1 and 2
at 100 MHz. Every rail ends at offset -5, where the quiet die reaches the
level-2 release, and a core is stretched or throttled in 16.6% to 27.1% of
the quiet rail cycles against the 5% bound. ``top_guardband_short``, the
100 MHz case with shorter runs, saves 28.7 to 28.8 mV with no timing
failure, and its target result (``top_guardband_short_target``) is listed
in ``dv/known_failing.txt``. With level 1 on need at the level-2 margins the
same runs save within 0.4 mV of these figures, because level 1 on Vnet
follows the rail and a quiet trimmed rail is in neither level.
