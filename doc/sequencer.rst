V-F sequencer
=============

``lm_vfseq`` moves every core's clock ratio and every rail's regulator code
toward the targets of the allocator while keeping each core below the
frequency that its rail's voltage supports. Each rail has its own sequencer,
which runs steps of frequency decreases, voltage moves and frequency
increases in a fixed order. Each core has its own clock handshake, so all
cores of a rail change ratio in parallel. The unit also keeps a modelled rail
voltage for ``lm_snsif`` and ``lm_pmeter``, and tells ``lm_snsif`` which need
code its thresholds must cover.

The specification is written at transaction level. It states which requests
are legal at any moment, the values they carry, the order they come in and
the state the unit settles to. Cycle timing is exact for the handshakes, the
events, the wait after reset, the loading of targets, the modelled voltage and
its mean. Elsewhere a bound is given.

Conventions
-----------

We call the cycle in which ``regs_units_tick_q`` is high ``T``. The active
configuration changes at the edge that ends ``T``. The unit is enabled when
``en_block`` and ``en_vfseq`` of ``regs_units_ctrl_q`` are both set.

Core ``c`` sits on rail ``r(c) = c / CORES_PER_RAIL``. Ratios and codes are
unsigned 8-bit values. ``fuse_lm_vf_offset``, ``agb_vfseq_offset_q`` and
``fuse_lm_agb_max`` are signed two's complement. ``sat8(x)`` is ``x`` limited
to ``[0, 255]``.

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
     - last cycle of the interval, targets are taken here
   * - ``regs_units_ctrl_q``
     - in
     - ``lm_ctrl_cfg_t``
     - ``en_block``, ``en_vfseq``, ``en_alloc``
   * - ``regs_vfseq_cfg_q``
     - in
     - ``lm_vfseq_cfg_t``
     - guardband, code range, boot code, slew, timeouts, mean, increase
       spacing and step
   * - ``regs_vfseq_table_q``
     - in
     - ``lm_vfseq_table_t``
     - V-F tables in use, shadow V-F tables and the rails whose table is
       pending in the register file
   * - ``regs_units_safe_cfg_q``
     - in
     - ``lm_safe_cfg_t``
     - ``failsafe_ratio``, ``failsafe_vcode``
   * - ``alloc_vfseq_pub_q``
     - in
     - ``lm_alloc_pub_t``
     - per-core ``target``
   * - ``agb_vfseq_offset_q``
     - in
     - rails x 8, signed
     - adaptive guardband offset
   * - ``fuse_lm_vf_offset``
     - in
     - rails x 8, signed
     - fused V-F offset
   * - ``fuse_lm_agb_max``
     - in
     - rails x 8, signed
     - fused maximum of the adaptive guardband offset, static after reset
   * - ``therm_vfseq_force_q``, ``safe_vfseq_force_q``
     - in
     - cores
     - lower-only force to the fail-safe ratio
   * - ``safe_vfseq_rail_q``
     - in
     - rails
     - the rail is in supervisor fail-safe, raise its request code to the
       fail-safe code
   * - ``droop_units_rail_droop_q``
     - in
     - rails
     - the rail is in droop
   * - ``valert_vfseq_hold_q``
     - in
     - rails
     - the rail is tripped by its regulator alert or in its hold, no frequency
       increase
   * - ``snsif_vfseq_need_q``
     - in
     - rails x 8
     - need code that every threshold of the rail on need was computed with
   * - ``lm_clk_ratio``, ``lm_clk_req``, ``clk_lm_ack``
     - out, out, in
     - cores x 8, cores, cores
     - clock-generator handshake
   * - ``lm_vr_code``, ``lm_vr_slew``, ``lm_vr_req``, ``vr_lm_ack``
     - out, out, out, in
     - rails x 8, rails x 3, rails, rails
     - regulator handshake
   * - ``vfseq_snsif_vmodel_q``
     - out
     - rails x 12, u8.4
     - modelled voltage
   * - ``vfseq_snsif_valid_q``
     - out
     - rails
     - the rail's acknowledged code and modelled voltage are known
   * - ``vfseq_snsif_need_q``
     - out
     - rails x 8
     - need of the highest ratio the rail may run or is about to request
   * - ``vfseq_pmeter_vmean_q``
     - out
     - rails x 12, u8.4
     - interval mean of the modelled voltage
   * - ``vfseq_droop_ready_q``
     - out
     - 1
     - bring-up of the core ratios is finished
   * - ``vfseq_regs_stat_q``
     - out
     - ``lm_vfseq_stat_t``
     - status for ``lm_regs``, one cycle after the state it shows
   * - ``vfseq_units_vr_fault_q``
     - out
     - rails
     - regulator fault, for ``lm_snsif``, ``lm_agb`` and ``lm_safe``
   * - ``vfseq_safe_clk_fault_q``
     - out
     - cores
     - clock-generator fault
   * - ``vfseq_snsif_busy``
     - out
     - rails
     - a regulator request is open, not registered
   * - ``vfseq_snsif_req_q``
     - out
     - rails x 8
     - code of the open or last regulator request, equal to ``lm_vr_code``
   * - ``vfseq_units_evt_q``
     - out
     - ``lm_vfseq_evt_t``
     - one-cycle event pulses
   * - ``vfseq_regs_adopt_q``
     - out
     - rails
     - the rail adopted its new table in the cycle before

V-F table, need and fmax
------------------------

Each rail has 32 points ``(vf_ratio[r][i], vf_vcode[r][i])``, point 0 lowest.
The register checks make both columns non-decreasing from point 0 to point 31.

The sequencer keeps no copy of a table. The register file holds two tables
per rail, and both reach the unit on ``regs_vfseq_table_q`` together with
the register file's pending flag of each rail. The active copy is the table
in use. The shadow copy is the one firmware writes. An apply that takes a newly written table
leaves the active copy as it is and makes the rail pending instead (Interface
document, V-F table adoption). From then on the rail's shadow words are the
new table, and firmware cannot write them until the rail has adopted them.

The rail adopts under the rule of the section on table changes. It decides
an adoption in cycle ``t`` and raises ``vfseq_regs_adopt_q[r]`` in ``t+1``.
If the register file holds the rail pending in ``t+1``, it copies the rail's
32 shadow words into the active copy at the end of that cycle. The sequencer
uses the new table of cycle ``t+1`` from ``t+1`` on, and the active copy,
which then holds the same words, from ``t+2``. An adoption after bring-up is
never in a tick cycle, so the register file's pending flag in ``t+1`` is the
one of ``t``. The load of bring-up can be in a tick cycle, and if the apply
of that tick makes the rail pending, the rail starts on the table that apply
committed. The fused offset is the
one part of the table state that the sequencer keeps. It captures
``fuse_lm_vf_offset[r]`` as ``off[r]`` (8 bits a rail) at each adoption, and
a fused offset that differs from ``off[r]`` is adopted under the same rule.

The new table of a rail is its shadow table while the register file holds the
rail pending, and the table in use otherwise, which is the case when only the
fused offset differs. It is always taken with the current fused offset.

The need code of point ``i`` is ``pneed[r][i] = sat8(vf_vcode[r][i] +
off[r])``. For a ratio ``x``:

- ``need(x)`` is ``pneed`` of the lowest point with ``vf_ratio >= x``. It has
  no point when ``x`` is above the table's top ratio.
- ``fmax(V)`` is ``vf_ratio`` of the highest point with ``pneed <= V``. It has
  no point when even point 0 needs more than ``V``.

``lo[r] = vf_ratio[r][0]`` and ``hi[r] = vf_ratio[r][31]`` of the table in
use.

A lookup that finds no point gives no code and no ratio. Each result carries
a found flag, and the sequencer never compares a result without a point
with a code or a ratio. Each case is handled as follows.

- ``fmax(Vs)`` without a point allows no frequency increase.
- ``need(M)`` and ``need(max T[c])`` on the table in use always find a point,
  because the targets are capped at ``hi[r]``, an unknown ratio counts at
  ``hi[r]`` and a table is adopted only when a point of it reaches ``M[r]``.
  ``need_run``, the floors, the boot and fail-safe codes and
  ``vfseq_snsif_need_q`` therefore always come from a point of the table.
- ``need_new(M)`` without a point neither raises ``Vt`` nor allows an
  adoption (Table changes).
- ``fmax_new(vmax)`` without a point caps the targets at ``lo[r]`` (Core
  targets).

Lookups
-------

A rail needs its lookups only when a target, an acknowledge, a table or an
offset changes, so each rail does them serially. It has two lookup engines,
one on the table in use and one on the new table with the current fused
offset. An engine finds a point by binary search, which relies on both
columns being non-decreasing, and takes 6 cycles for one lookup.

.. list-table::
   :header-rows: 1

   * - Engine
     - Results
   * - table in use
     - ``fmax(Vs)``, ``need(M)``, ``need(max T[c])``
   * - new table
     - ``need_new(M)``, ``fmax_new(vmax)``

A result is valid while its input and its table are the ones it was computed
with. A change of either makes it stale in the same cycle, and each engine
serves its stale results in turn. A result is valid again at most 24 cycles
after the last change of its input or its table. ``M`` and ``max T[c]`` reach
the engine through a two-stage maximum, so ``need(M)`` is valid at most 26
cycles after the last change of ``M``. The results on the new table are
stale from the cycle after every tick and valid again from ``T + 15`` when
nothing else changes. The new table changes only in the cycle after a tick,
when a rail becomes pending, and at a change of the fused offset. The shadow
words of a rail that is not pending may change at any time, but the new table
is then the table in use.

The sequencer takes no decision on a stale result. A step is not started, a
phase does not go on, and the boot and fail-safe codes are not requested until
every result in use has been valid for the last two cycles, which covers the
registered targets and request code. The results on the new table are
in use only while a table is pending. An increase request waits for
``need(M)`` to be valid as it waits for ``snsif_vfseq_need_q``, and an
adoption waits for ``need_new(M)``. While ``need(M)`` is stale,
``vfseq_snsif_need_q`` holds its last value. At an adoption ``need(M)`` takes
the value of ``need_new(M)``, so the need output follows the adopted table
from the next cycle.

Core targets
------------

In the cycle after every tick (``T+1``), if the unit is enabled and
``en_alloc`` is set in that cycle, each core's tick target is loaded from
``alloc_vfseq_pub_q.target[c]``, which then holds the record the allocator
published at the tick. Targets allocated by tick ``k`` are therefore taken at
tick ``k``. Otherwise the tick target keeps its value. It is 0 after reset, so
the cores stay at the lowest ratio until the allocator runs. Tick targets are
also loaded during the wait after reset and during bring-up, and the first
step after bring-up works on the targets in force when it starts.

The effective fail-safe ratio is ``F[r] = max(failsafe_ratio, lo[r])``. A core
is forced while ``therm_vfseq_force_q[c]`` or ``safe_vfseq_force_q[c]`` is
high, or while its rail has a regulator fault. The core target, evaluated
every cycle, is

- ``t = tick target``, then ``t = min(t, F[r])`` if forced,
- ``T[c] = min(max(t, lo[r]), cap[r])``.

``cap[r]`` is ``hi[r]``, except while a new table is pending on the rail. It
is then ``min(hi[r], fmax_new(vmax))`` under the pending table, or ``lo[r]``
when no point of the pending table needs at most ``vmax``. A force
therefore only lowers a core. It takes effect at the next step boundary like
any other change of target.

Rail voltage target
-------------------

``M[r]`` is the largest exposure on the rail. A core's exposure is its known
ratio when no handshake is open, the larger of the known and requested ratios
while one is open or timed out, and ``hi[r]`` while its ratio is unknown after
reset. ``need_run[r] = need(M[r])`` under the table in use, extended by the
increases about to be requested (see below).

The rail target is

- ``Vt = min(max(need(max T[c]) + max(guardband[r] + agb_vfseq_offset_q[r], 0),
  vmin), vmax)``, computed without overflow in signed arithmetic,
- ``Vt = max(Vt, min(need_new(M[r]), vmax))`` while a new table is pending
  and a point of it reaches ``M[r]``, where ``need_new`` uses the pending
  table and the current fuse value,
- ``Vf = max(need_run[r], min(need_run[r] + guardband[r] +
  agb_vfseq_offset_q[r], vmax))``, the floor,
- ``Vreq = max(Vt, Vf)``.

The sum of the static guardband and the adaptive offset is floored at zero
in ``Vt``. An apply that lowers ``guardband[r]`` reaches the sequencer an
interval before ``lm_agb`` can raise its offset to the new lower bound, and
the floor keeps the target from dropping below the need in that interval.

``Vreq`` is the code of every normal regulator request. The floor covers
cores whose ratio is above their target, in particular cores whose clock
generator has timed out, and carries the guardband so that such a rail keeps
its margin to the droop thresholds. It is placed above ``vmax`` if
``need_run`` is, because it keeps the invariant.

The boot code and the fail-safe code are floored by the base floor instead,

- ``Vb = max(need(lo[r]), min(need(lo[r]) + guardband[r] +
  fuse_lm_agb_max[r], vmax))``, computed without overflow in signed
  arithmetic under the table in use.

It carries the whole guardband at the lowest table ratio, the static
guardband and the largest adaptive offset the fuses allow, so a rail coming
out of reset or out of a regulator fault keeps its margin to the droop
thresholds whatever offset ``lm_agb`` holds at that moment.

While ``safe_vfseq_rail_q[r]`` is high the rail is in supervisor fail-safe,
and its request code is raised to the fail-safe code,

- ``Vreq = max(Vreq_n, min(max(failsafe_vcode, Vb), vmax))``,

where ``Vreq_n`` is ``max(Vt, Vf)`` as above, computed with the core targets
as they are, forces included. ``Vt`` and the ``vcode_target`` status do not
include the fail-safe code. The raised ``Vreq`` is a voltage move like any
other. It goes out at the next step boundary, in the decrease phase together
with the frequency decreases of that step, and no frequency increase of the
rail is requested before it is acknowledged. When the input falls, ``Vreq``
returns to ``Vreq_n`` and the decrease waits for the frequency decreases and
for a cycle without droop as usual.

``Vreq`` follows a change of ``safe_vfseq_rail_q[r]`` two cycles later (the
input in cycle ``t`` is in ``Vreq`` from ``t+2``), and the step starts
within the usual bound. The input does not hold frequency increases by
itself. ``lm_safe`` forces every core of a rail in fail-safe through
``safe_vfseq_force_q``, so their targets are at most ``F[r]``, and any
increase stays under ``fmax(Vs)``. Bring-up and the regulator fault keep
their own boot and fail-safe codes, and the raised ``Vreq`` applies from the
first normal step after them.

Safe voltage and the invariant
------------------------------

The safe voltage ``Vs[r]`` is the last acknowledged code while no regulator
request is open. While a request is open or timed out it is the lower of the
last acknowledged code and the requested code. Until the first acknowledge
after reset the rail's voltage is unknown.

The invariant is that for every core whose ratio is known, on a rail whose
voltage is known, the exposure of the core is at most ``fmax(Vs)`` under the
table in use. The guardband and the adaptive offset are outside the
invariant. The sequencer keeps it as follows.

- Frequency decreases are always allowed.
- A frequency increase is requested only up to ``fmax(Vs)``.
- A voltage decrease is requested only to a code at least ``Vf``, which is at
  least ``need_run``.
- A new table is adopted only when a point of it reaches ``M`` and
  ``need_new(M) <= Vs``.

Normal sequencing
-----------------

A rail is at a step boundary when it has no request of its own open and it
has not committed to a request. At a boundary it latches the current core
targets and compares them with the state of its cores and regulator. The rail
has work when one of these holds:

- some core that is idle has ``T[c]`` below its ratio,
- ``Vreq`` differs from the acknowledged code,
- some idle core has ``T[c]`` above its ratio and below ``fmax(Vs)``,
- a new table is pending and can be adopted.

A table adoption is done first, on its own, and the rail is at a boundary
again. Otherwise the rail runs one step of three phases.

1. Decrease phase. In one cycle the rail requests ``T[c]`` on every idle core
   whose ratio is above it. If ``Vreq`` is above the safe voltage the
   regulator request goes out in the same cycle. The phase ends when every
   clock request of the phase is acknowledged or has timed out and the
   regulator request, if any, is acknowledged.
2. Voltage decrease. ``Vreq`` is evaluated again with the lowered ratios. If
   it is below the acknowledged code, the regulator request for it goes out
   in the first cycle after a cycle in which ``droop_units_rail_droop_q`` was
   low, once no clock request of the rail is open without having timed out,
   and the phase ends on its acknowledge. Otherwise the phase is skipped. The
   open request can only be the fail-safe request of a core that recovers
   from a clock fault.
3. Increase phase. If ``Vreq`` is above the acknowledged code the phase is
   skipped and the step ends, so that a raise which came up during the step
   is requested before any increase. Otherwise, for every idle core whose
   ratio is below its target, the step ratio is ``d[c] = min(T[c], fmax(Vs),
   ratio + incr_step)``, where the last term saturates at 255 and is left out
   when ``incr_step`` is 0. The cores whose step ratio is above their ratio
   form the queue of the phase. If the queue is empty the step ends.
   Otherwise ``vfseq_snsif_need_q`` is raised to cover the step ratios and
   the queue is served as described under staggered increases. The phase
   ends when the queue is empty and every request of the phase is
   acknowledged or has timed out.

The rail is at a boundary again after the step, and also while it waits for
the end of a droop before a voltage decrease and while it waits for the need
or the end of a droop before increases. If the targets change during such a
wait, or a table becomes pending, the rail leaves the step and starts over
with the new targets. A new target therefore replaces the pending one at the
next boundary and never cuts a handshake short.

A step is started within 32 cycles of the rail being at a boundary with work
and stable inputs. Each wait between two phases lasts at most 32 cycles beyond
the droop and need conditions and the handshakes. Both bounds are set by the
lookups, which are valid again 26 cycles after their inputs settle and are
then held for two cycles.

``vfseq_snsif_need_q[r]`` is ``need`` of the larger of ``M[r]`` and the
step ratios of the queued cores (from the cycle they are computed until the
queue is empty or abandoned). It lags a change of ``M`` by at most 26 cycles
and rises before an increase goes out. It is also ``need_run``.

Staggered increases
-------------------

A frequency increase raises the current of the rail at once when the clock
generator switches at the request, which the interface allows. We therefore
pace increases per rail, so that a rail never takes its whole frequency step
as one current step. Two fields of ``regs_vfseq_cfg_q`` set the pace.

.. list-table::
   :header-rows: 1

   * - Field
     - Reset
     - Meaning
   * - ``incr_spacing``
     - 32
     - least number of cycles between two increase requests of a rail, 0 for
       no spacing
   * - ``incr_step``
     - 32
     - largest ratio increase of one request, 0 for no limit

An increase request is a clock request whose ratio is above the core's known
ratio. The queue of an increase phase is served as follows.

- A request goes out only while the unit is enabled, in a cycle that follows
  a cycle in which the rail was not in droop at either level, its alert hold
  was low, ``need(M)`` was valid and ``snsif_vfseq_need_q[r]`` was at least
  ``vfseq_snsif_need_q[r]``. Only the levels on need take part in this
  refresh rule. Level 2 is always on need, and a level-1 threshold on Vnet
  does not depend on need.
- With ``incr_spacing`` at 0 every queued core requests in the first such
  cycle, all together.
- With a nonzero ``incr_spacing`` one core requests at a time, lowest core
  index first. Two increase requests of a rail rise at least
  ``incr_spacing`` cycles apart, counted from rise to rise with
  ``incr_spacing`` as configured in the cycle before the later rise.
- The spacing counts from the last increase request of the rail, whichever
  step, wait or fault lies in between. After reset there is no earlier
  request, so the first increase is not held.
- The ratio requested for a queued core is ``min(d[c], T[c], ratio +
  incr_step)``, with ``incr_step`` as configured in the cycle before the
  request rises and ``T[c]`` as it stood one cycle earlier. A core for which
  this is not above its ratio leaves the queue without a request. The next
  core still counts its spacing from the last request that went out.
- The unit takes two cycles per queued core, so a spacing of 1 gives
  requests two cycles apart. After the first request of a phase, each
  request rises at most 2 cycles after the first cycle in which the
  spacing, the droop, the need and the enable allow it, plus 2 cycles for
  every queued core before it that left the queue without a request.

Decreases are never spaced or split. This covers the decrease phase, the
bring-up requests to ``lo[r]`` and the fail-safe requests, and none of them
moves the spacing count.

A core that is more than ``incr_step`` below its target climbs over several
steps, one request per step. Each step passes a boundary, where new targets,
the voltage and a pending table are taken up before the next increase.

A droop in the middle of a climb holds the queue. Requests already out
complete, and no request rises in the cycle after a droop cycle. When the
droop ends the queue resumes where it stopped, with the spacing still
counted from the last request before the droop.

A change of targets, or a table that becomes pending, in the middle of a
climb is handled as follows.

- While the queue is held by a droop, the alert hold or the need, the rail
  abandons the queue in the first such cycle, waits for its open requests and starts over
  at the boundary with the new targets. Decreases are therefore served
  during a long droop.
- Otherwise the queue goes on. Each queued core's request is limited to its
  new target as given above, and the new targets are latched at the next
  boundary. We do not restart the queue here, because on a large rail with
  targets changing at every tick the cores with a high index would then
  never be served. A lowered target or a force waits for the rest of the
  queue, about ``incr_spacing`` cycles per queued core plus the handshakes.

After reset bring-up every core sits at ``lo[r]``, and its climb to the
targets is made of normal steps under the same spacing and step. After a
fail-safe exit, once ``vr_fault[r]`` has cleared, the cores climb back from
at most ``F[r]`` in the same way.

We chose the reset values from the power-delivery network, because the plant
with clock generators that switch at the request could not be run yet.

- The rail PDN resonates between 50 and 150 MHz, a period of 3.6 to 10.7
  cycles at 533 MHz. A spacing of 32 cycles (60 ns) is three periods at the
  lowest resonance and about six ring-down time constants of the plant's
  rail (``2L/R`` = 10 ns), so the ring of one request has died out before
  the next current step arrives and the steps do not add up.
- A step of 32 ratio codes (800 MHz) is about a seventh of the default
  table's range of 8 to 225. One request therefore changes the current of
  one core by at most a seventh of its swing, and an increase of a whole
  default rail of eight cores from ``lo`` to ``hi`` is split into 56
  requests.
- The cost is climb time. That full climb takes seven steps of eight
  requests, at least 7 x 8 x 32 = 1,792 cycles (3.4 us) plus the
  handshakes, and at 64 cores on one rail 7 x 64 x 32 = 14,336 cycles
  (27 us). A target change of a tenth of the range takes one step.

We have not run the plant to confirm that these values give no timing
failure with the full default workload.

Increases under held droop
--------------------------

An increase request waits for a cycle after a cycle without rail droop at
either level, so a rail that holds droop holds every increase of its cores.

A sag that holds level 1 on Vnet (a load step before its telemetry) ends
within a bounded time of its own. Every level-1 flag on Vnet is masked after
W cycles below its release, the Vnet freeze ends after W cycles, a
need-level freeze after ``freeze_max`` cycles, and one threshold refresh
pass of ``6N + 11`` cycles (Fast path document) then rewrites every
threshold from the baseline and Vnet in use. We therefore bound the wait for
such a sag by

.. code-block:: text

   max(freeze_max, W) + 6N + 11

cycles from the cycle in which the last of its sensors falls below the
level-1 release, with ``N`` the number of sensors. A level-1 flag that
rises again on a new droop starts a new window, and the wait is then set by
the droops themselves.

For droop at a level on need the residency rule bounds the wait. With ``lm_agb``
enabled and the rail not held, the residency rule of the adaptive guardband
steps the offset up by ``step`` at every window end at which the rail was in
droop at a level on need for more than ``residency / 256`` of the window. Each step raises
``Vreq``. While droop holds the increase queue, a raise of ``Vreq`` abandons
the queue as a change of targets does, the rail waits for its open requests,
and the raised code goes out at the boundary, since droop holds no voltage
increase. With ``o`` the offset when the droop begins, an increase therefore
waits at most

.. code-block:: text

   (ceil((fuse_max - o) / step) + 1) * window * interval_cycles

cycles for the droop to end, plus the regulator move of each step, as long
as the rail leaves droop at the fused maximum. The extra window is the one in
progress when the droop begins. A rail that still holds droop at the fused
maximum waits for the droop itself, so the fused maximum has to cover the
heaviest workload's droop. Once the droop ends the queue resumes with the
spacing of Staggered increases.

``top_climb_vector`` checks the bound. Every core runs the vector workload
with switching clock generators, and climbs from ratio 40 to 140 and then to
164 with ``lm_agb`` at its reset configuration, fused offsets from -12 to 16
and the reset guardband. Every core must reach its target within the bound
above plus the climb at the reset pacing and 20,000 cycles, with no timing
failure.

Increases under the alert hold
------------------------------

``valert_vfseq_hold_q[r]`` is high while rail ``r`` is tripped by its
regulator alert and for the hold intervals after the trip clears (Regulator
alert, Sequencer). It holds the increase queue of the rail exactly as a
droop does, and nothing else. Requests already out complete, no increase
request rises in the cycle after a hold cycle, and a climb that was held
resumes at the next queued core with the spacing still counted from the last
request. A change of targets during the hold abandons the queue, so the
decreases of the new targets are served at once.

Unlike a droop, the hold does not delay a voltage decrease, a fail-safe
voltage step, a table adoption or the bring-up. The trip itself lowers the
rail's targets through the current loop, and the rail should take the lower
voltage that goes with them. The hold ends after the handoff, which waits for
the rail's cores to acknowledge the stepped targets, so an increase after it
starts from ratios at or below the reloaded ceiling.

Table changes
-------------

A table is pending on a rail while the register file holds the rail pending
or ``fuse_lm_vf_offset`` of the rail differs from ``off[r]``, except in the
cycle after an adoption. While it is
pending the rail caps its targets as given above and raises its voltage
target to the new need of its current ratios. It adopts the new table and
offset at a boundary, in one cycle, when a point of the new table reaches
``M[r]`` and ``need_new(M[r]) <= Vs[r]``, with ``need_new(M[r])`` valid, and
not in the first 16 cycles after a tick, by which time the lookups on the
new table have been redone. Adoption is therefore only delayed by the
voltage raise or by the cores coming down.

A new table whose top ratio is below ``M[r]`` has no need there, so the rail
neither raises ``Vt`` for it nor adopts it, whatever ``Vs[r]`` is. The cap
takes the cores down to at most ``fmax_new(vmax)``, which a point of the new
table reaches, and the rail adopts once they are there and the voltage
covers them.
If even the lowest point of the new table needs more than ``vmax``, the table
stays pending and the old one stays in use. Firmware cannot write the shadow
words of a pending rail, so such a table stays pending until an apply raises
``vmax`` or the block is reset. ``table_pending`` in the status shows the
state. An apply at tick ``T`` that makes a rail pending sets
``table_pending`` from ``T + 3``.

Adoption is allowed in a cycle in which the unit is enabled, the table is
pending, the rail is between steps with no request of its own open, no
regulator fault and no wait under way, the cycle is ``T + 17`` or later for
the last tick ``T``, and a point of the new table reaches ``M[r]`` with
``need_new(M[r]) <= Vs[r]``. If adoption stays allowed, with
``M[r]``, ``Vs[r]`` and the core targets unchanged, from cycle ``t`` on, the
rail adopts in cycle ``t + 32`` at the latest. A tick cycle is never one in
which adoption is allowed.

For an adoption in cycle ``a`` the visible cycles are these.

- The new table and offset are in use from ``a+1``.
- ``vfseq_regs_adopt_q[r]`` is high in ``a+1``, and in no other cycle except
  the one after the table load of bring-up.
- The register file's pending flag is still high in ``a+1`` and low from
  ``a+2``. The active read-back returns the new table from ``a+2``, and the
  rail's shadow words can be written from then on.
- ``table_pending`` of the rail is low from ``a+1`` in the unit and from
  ``a+2`` in the status.

The register file's pending flag in ``a+1`` starts no second adoption, no
flush or restart of the lookups and no pending state of the rail.

Adaptive guardband offset
-------------------------

``agb_vfseq_offset_q`` enters ``Vt`` and ``Vf`` like the static guardband,
and a change of it is taken at the next boundary like a change of target.
A step of the offset is a voltage move and follows the normal order.

- A step up raises ``Vreq``. If it comes while a voltage decrease is open,
  the open request is not cut short. The rail waits for its acknowledge, then
  skips the increase phase of that step because ``Vreq`` is above the
  acknowledged code, and requests the raised ``Vreq`` in the decrease phase
  of the next step. No frequency increase is requested between the
  acknowledge of the decrease and the acknowledge of the raise.
- A step down lowers ``Vreq``. It is requested only in the voltage-decrease
  phase, so after the frequency decreases of the step are acknowledged or
  timed out, and in the first cycle after a cycle without droop. While the
  rail is in droop it waits, and a change of targets during the wait starts
  the step over, so frequency decreases are still served.

The boot and fail-safe codes use ``fuse_lm_agb_max`` instead of the offset, so
they do not depend on the state of ``lm_agb``.

Handshakes
----------

Each regulator and each clock generator has at most one transfer in flight.
The request rises with its code and slew (or ratio) and all of them are held
until the acknowledge. The slew field is ``regs_vfseq_cfg_q.slew`` as it stood
in the cycle before the request rose.

Acknowledges are registered at the input. An acknowledge is taken when it is
high in a cycle in which the request is high and the acknowledge of the
transfer has not been taken yet. If the acknowledge is high in cycle ``t``, the
request is still high in ``t+1`` and low from ``t+2``. The next request on the
same port rises in ``t+3`` at the earliest. Any other high acknowledge is
unexpected. It is ignored and pulses ``clk_unexpected_ack[c]`` or
``vr_unexpected_ack[r]`` in ``vfseq_units_evt_q`` in cycle ``t+2``, except
during the wait after reset, where it is dropped without report. The timeout
events are registered the same way and pulse in the cycle after the timeout.

A transfer whose request rises in cycle ``s`` times out in the first cycle
``s + k`` for which the acknowledge was low in cycles ``s`` to ``s + k - 1`` and
``k`` is at least the timeout (``vr_timeout`` or ``clk_timeout``) as
configured in that cycle. With a steady configuration this is cycle
``s + timeout``. The timeout pulses ``vr_timeout[r]`` or ``clk_timeout[c]`` once. The
request stays high with its code, so that a late acknowledge pairs with it and
with nothing else.

The fault flags rise one cycle after the event. For a transfer that times out
in cycle ``s + k``, the event pulses in ``s + k + 1`` and the flag is high on
``vfseq_units_vr_fault_q[r]`` or ``vfseq_safe_clk_fault_q[c]`` from
``s + k + 2``. The status shows every flag a cycle later. A
regulator fault rises in that cycle even when the late acknowledge is high in
``s + k``. A clock transfer whose late acknowledge is high in ``s + k`` sets
``clk_fault[c]`` in ``s + k + 2`` only if the acknowledged ratio is above
``F[r]``, for the fail-safe request described below, and leaves it low
otherwise.

A fault flag falls two cycles after the acknowledge that ends it for a clock
and three cycles after it for a regulator. If that acknowledge is high in
cycle ``a``, the clock fault port is low from ``a + 2`` and the regulator
fault port from ``a + 3``.

Regulator timeout
-----------------

A regulator timeout sets ``vr_fault[r]``. While it is set every core of the
rail is forced, so the rail takes its cores to ``min(ratio, F[r])``, and no
frequency increase is requested. The safe voltage stays the lower of the last
acknowledged and the requested codes. When the late acknowledge comes, the
rail waits for the open clock decreases of the cores it still waits for,
and for the fail-safe request of any core that recovers from a clock fault,
and requests the fail-safe code ``max(failsafe_vcode, need_run, Vb)`` (after a
cycle without droop if that is a decrease, and only while the unit is
enabled). A core whose own clock handshake has timed out is not waited for,
as described below, and its exposure stays in ``need_run``. The base floor
``Vb`` keeps the whole guardband at the lowest ratio, so a rail recovering
from a fault is not left at the bare need. ``vr_fault[r]`` clears when
that request is acknowledged, or at
once when the code equals the acknowledged one, and normal sequencing resumes.
If the fail-safe request times out in turn the fault stays and the same rule
repeats.

Clock-generator timeout
-----------------------

A clock timeout sets ``clk_fault[c]``. The core leaves the set of
acknowledges its rail waits for, so the rest of the rail keeps sequencing,
but its exposure (the larger of its old and new ratios) stays in ``M[r]`` and
so in the voltage floor. The rail issues nothing to the core until the
fault clears. If the late acknowledge comes, the core's ratio becomes the
requested one. If that is above ``F[r]``, the core at once requests ``F[r]``,
and ``clk_fault[c]`` clears on its acknowledge. Otherwise it clears with the
late acknowledge. This fail-safe request goes out even when the unit is
disabled, because it only lowers the core.

Modelled voltage
----------------

Each rail keeps ``vm[r]``, a code with 16 fraction bits. In every cycle in
which the rail's regulator request is high, ``vm`` moves toward the requested
code by ``slew_step`` (2^-16 code per LSB) and stops at the code. In a cycle
in which an acknowledge is taken it is set to the requested code instead. In
any other cycle it holds. The change is visible in the next cycle.
``vfseq_snsif_vmodel_q[r]`` is ``floor(vm / 2^12)``, u8.4. At the start of
bring-up ``vm`` is set to ``boot_vcode``. After reset it is 0.

``vfseq_snsif_valid_q[r]`` is low from reset and rises in the cycle after the
first acknowledge taken on the rail's regulator port, which is the
acknowledge of the boot code (or its late acknowledge). From then on the
acknowledged code and ``vm`` are known. It stays high until the next reset.

The interval mean samples ``vfseq_snsif_vmodel_q`` in the cycles ``T+1 +
k * vmean_spacing`` for ``k = 0 .. 2^vmean_log2 - 1`` that lie in the
interval, the tick cycle included. A spacing of 0 counts as 1. At the tick the
sum of the samples shifted right by ``vmean_log2`` is published on
``vfseq_pmeter_vmean_q``. Sampling stops once ``2^vmean_log2`` samples are
taken, with ``vmean_log2`` and ``vmean_spacing`` read in each cycle. If the
count at the tick is not ``2^vmean_log2``, because the interval was too short
or the setting changed during it, the published value is
``vfseq_snsif_vmodel_q`` of the tick cycle instead. The register checks rule
out a short interval for a configuration committed before the interval
started. The first interval after reset starts in the first cycle out of
reset.

Reset and bring-up
------------------

During reset every request is low and every acknowledge is ignored. After
reset the unit waits ``W = max(vr_timeout, clk_timeout)`` cycles, as
configured in the first cycle out of reset. An acknowledge that is high in one
of the first ``W`` cycles out of reset is dropped without a report, because a
transfer cut off by the reset may still complete. From cycle ``W`` on (counting
the first cycle out of reset as 0) acknowledges are handled as usual. Every
core ratio and rail voltage is unknown at this point.

When the wait is over and the unit is enabled, each rail adopts its new
table without conditions (raising ``vfseq_regs_adopt_q[r]`` for one cycle),
captures the fused offset and runs its bring-up. Until then the sequencer
reads every point of the table in use and ``off[r]`` as zero, so
``vfseq_snsif_need_q`` is 0.

1. Every core of the rail requests ``lo[r]``. The rail waits until each has
   acknowledged or timed out.
2. The rail requests the boot code ``max(boot_vcode, need_run, Vb)`` and
   waits for the acknowledge. With every core known ``need_run`` is
   ``need(lo)``, and a core that timed out counts at ``hi[r]``.
3. The rail then follows normal targets.

``vfseq_droop_ready_q`` rises once every rail has finished step 1, and stays
high until reset. ``boot_done`` in the status rises once every rail has
finished step 2. A regulator timeout in step 2 is handled as in normal
operation, and the rail is done once the fail-safe code is acknowledged.

Enables
-------

While the unit is disabled no new request is issued, except the clock
fail-safe request after a late acknowledge. Open transfers complete, time out
and take late acknowledges as usual, the modelled voltage and its mean run,
and targets are not taken. Bring-up does not start before the unit is
enabled. When the unit is enabled again it continues from where it stopped.

Status and events
-----------------

The status struct goes through a register stage of its own in the unit, so
every field reads exactly one cycle after the state it shows, and the fields
of one status word all come from the same cycle. ``lm_snsif``, ``lm_agb`` and
``lm_safe`` do not use the status. They take the faults, the open regulator
request and its code from their own ports, without that cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``ratio[c]``
     - ratio of the last acknowledged clock transfer, 0 until the first
   * - ``clk_busy[c]``
     - a clock request is open, timed out or not
   * - ``clk_fault[c]``
     - the clock transfer timed out and the core has not recovered
   * - ``vcode_ack[r]``
     - last acknowledged code, 0 until the first
   * - ``vcode_req[r]``
     - code of the open or last regulator request
   * - ``vcode_safe[r]``
     - safe voltage, 0 while unknown
   * - ``vcode_target[r]``
     - ``Vt`` for the targets the rail is working on
   * - ``need[r]``
     - ``vfseq_snsif_need_q[r]``
   * - ``vmodel[r]``, ``vmean[r]``
     - the two output ports
   * - ``vr_busy[r]``
     - a regulator request is open, timed out or not. It is high in the cycle
       after each cycle in which ``lm_vr_req[r]`` is high, so it falls three
       cycles after the acknowledge is high at the port
   * - ``vr_fault[r]``
     - the regulator timed out and the rail has not recovered
   * - ``table_pending[r]``
     - a committed table or fuse offset is not yet in use
   * - ``boot_done``
     - every rail has finished bring-up

.. list-table::
   :header-rows: 1

   * - Event
     - Pulse
   * - ``vr_timeout[r]``, ``clk_timeout[c]``
     - one cycle, in the cycle after the timeout
   * - ``vr_unexpected_ack[r]``, ``clk_unexpected_ack[c]``
     - one cycle for each unexpected acknowledge

Checker
-------

``lm_vfseq_chk`` is bound to the unit and checks in every cycle:

- every known core's exposure is at most ``fmax(Vs)`` of its rail under the
  table in use, once the rail's voltage is known,
- ratio, code and slew are stable while a request is high and unacknowledged,
- a request is low from the second cycle after its acknowledge,
- the rail issues a clock request only to a core with no transfer open,
- a clock increase request does not rise in the cycle after one in which
  the rail was in droop, and a voltage decrease likewise,
- a clock increase request does not rise in the cycle after one in which
  the rail's alert hold was high,
- a clock increase request rises only when ``snsif_vfseq_need_q`` of the
  previous cycle covers the need of the new ratio,
- while ``incr_spacing`` of the previous cycle is nonzero, at most one
  increase request of a rail rises in a cycle, and none rises fewer than
  ``incr_spacing`` cycles after the previous one,
- while ``incr_step`` of the previous cycle is nonzero, no increase request
  is above the core's known ratio plus ``incr_step``,
- every lookup result that the rail holds valid, with its found flag, equals
  the lookup over the whole table for the input of that cycle,
- every valid need lookup on the table in use has found a point,
- the new table of a rail does not change while the register file holds the
  rail pending,
- after bring-up, a rail adopts only while ``table_pending[r]`` is high,
- the active copy after a cycle with ``vfseq_regs_adopt_q[r]`` high is the
  new table of that cycle, which the rail took in it,
- in a cycle with ``vfseq_regs_adopt_q[r]`` high the rail does not adopt
  again, and ``table_pending[r]`` is low in the next cycle.

``lm_vfseq_stat_chk`` is bound to the top of the unit. It checks that the
faults, the open request, the requested code and the need in the status
equal the unit's ports of the cycle before, and that the safe code of a
status word follows from its own acknowledged and requested codes.

Unit testbench
--------------

The testbench in ``dv/unit/vfseq`` drives ``lm_vfseq`` from C++ with a
clock-generator agent per core and a regulator agent per rail, each
acknowledging after a random latency. The agents keep their state across a
block reset. The testbench checks the invariant on the agents' own state (the
larger of old and new ratio against ``fmax`` of the lower of the last reached
and requested codes), the handshake rules, the droop, alert hold and need rules of every
increase and voltage decrease, the modelled voltage and its mean cycle by
cycle, every event pulse, the bring-up order and the settled state computed
from this specification. The table in use is taken to change when
``table_pending`` falls, and at that cycle the ratios must already fit the new
table. The bound checker runs in every test.

The testbench also stands in for the register file's part of the table
adoption. It drives the active and shadow tables and the pending flags, makes
a rail with written words pending at a commit, refuses a commit to a rail that
is pending, and copies the shadow words into the active copy on an adopt
pulse of a pending rail. When ``table_pending`` falls, the active copy must
be the table committed and the adopt pulse must have been high in the cycle
before. A rail that the register file holds pending must
report ``table_pending`` in the status from the third cycle after the tick, and an adopt
pulse of a rail that does not report it is allowed once per reset, at
bring-up. ``vfseq_random``, ``vfseq_lookup_table`` and
``vfseq_lookup_offset`` also write stray values into the shadow words of
rails that are not pending now and then, which the sequencer must not look
at, and write the committed words back before the next commit, so the rail
becomes pending with its table unchanged.

Every increase is also checked against the pacing rules. It must lie within
``incr_step`` of the core's ratio and at least ``incr_spacing`` cycles after
the previous increase of the rail. An increase to a core at or below the
index of the previous one starts a new phase, so no increase of the rail may
then be open unless it has timed out. While a test holds its targets steady
and taken, every increase must equal the step ratio
``min(T[c], fmax(Vs), ratio + incr_step)`` computed from the agents' state.
The tests written before the stagger run with ``incr_spacing`` and
``incr_step`` at 0, and ``vfseq_random`` draws both, with each left at 0 now
and then.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``vfseq_random``
     - random targets, forces, guardbands, fused offset maxima, droops, need
       lag, table commits, late agents, spurious acknowledges, mean settings,
       spacings and steps on every rail at once
   * - ``vfseq_random_min``, ``vfseq_random_max``, ``vfseq_random_wide1``
     - the same at 4 cores on 1 rail, 64 cores on 8 rails and 64 cores on 1
       rail
   * - ``vfseq_droop``
     - a droop on every rail while increases are in flight, decreases during
       the droop
   * - ``vfseq_table``
     - a table that needs more voltage committed while every rail has a
       voltage decrease in flight, with targets rising again
   * - ``vfseq_vr_never``, ``vfseq_vr_late``
     - a regulator acknowledge that never comes, and one that comes late
   * - ``vfseq_clk_dead``
     - one clock generator that never acknowledges while its rail goes down
       and up
   * - ``vfseq_reset``
     - a reset with rails below the boot code and clock transfers cut off,
       then enable
   * - ``vfseq_reset_wait``
     - acknowledges in the last cycle of the wait after reset and in the first
       cycle after it
   * - ``vfseq_need``
     - the sensor intake holds its need low while targets rise
   * - ``vfseq_enable``
     - targets changed while the unit is disabled
   * - ``vfseq_saturate``
     - tables whose upper points saturate at code 255, cores sent to the top
       ratio
   * - ``vfseq_tick_target``
     - the allocator record changes at the tick and is taken at that tick
   * - ``vfseq_raise``
     - targets beyond ``fmax`` of the safe voltage, where every increase must
       wait for the raised code
   * - ``vfseq_wait_targets``
     - targets changed at every tick of a long wait after reset, where every
       increase after bring-up must go to the target in force
   * - ``vfseq_stagger_spacing``
     - climbs from the lowest ratio at spacings of 20, 1, 0 and 7, one
       request per core in index order with gaps of ``max(incr_spacing, 2)``
       to ``incr_spacing + 2`` cycles, or all in one cycle at 0
   * - ``vfseq_stagger_step``
     - climbs of 92 to 120 ratio codes at a step of 12, split into exactly
       the number of requests the step gives
   * - ``vfseq_stagger_droop``
     - a droop in the middle of a phase, after which the next core in index
       order is served, then a droop and lowered targets in the middle of a
       phase, where the decreases must be served during the droop
   * - ``vfseq_stagger_target``
     - a force on the upper cores of every rail in the middle of a phase,
       which must go on with the next core and skip the forced ones
   * - ``vfseq_stagger_bringup``
     - spacing and step set from reset, bring-up requests all in one cycle per
       rail, then a paced climb to the targets
   * - ``vfseq_floors``
     - boot codes decided by the base floor, by the need, by ``vmax`` and by
       ``boot_vcode``, then a regulator timeout whose fail-safe code is
       decided by the base floor, and the paced climb after the fail-safe exit
   * - ``vfseq_agb_raise``
     - an offset step up while every rail has a voltage decrease open, where
       no increase may rise before the raise is acknowledged
   * - ``vfseq_agb_raise_held``
     - an offset step up while a droop holds a staggered climb, where the
       queue is abandoned and the raise goes out during the droop with no
       increase
   * - ``vfseq_agb_lower``
     - an offset step down and lowered targets during a droop, where the
       voltage decrease waits for the droop to end and for the clock
       decreases
   * - ``vfseq_safe_rail``
     - supervisor fail-safe raised on half of the rails in the middle of a
       climb, with and without the forces of their cores, then dropped.
       The request code must equal the fail-safe ``Vreq``, the raise must go
       out with or after the frequency decreases and before any later
       increase, and the rails must settle back on their normal targets
   * - ``vfseq_lookup_table``
     - tables and fused offsets committed under traffic on every rail in
       turn, then tables that the voltage covers committed to quiet rails,
       where ``table_pending`` must be low 49 cycles after the tick at the
       latest
   * - ``vfseq_lookup_offset``
     - adaptive offsets and guardbands stepped at arbitrary cycles during
       climbs and falls, and fused offsets committed at ticks
   * - ``vfseq_lookup_target``
     - forces toggled every 1 to 12 cycles, so targets change while lookups
       of the earlier targets run
   * - ``vfseq_adopt_refuse``
     - a raised table committed to every rail while the regulators answer
       after three intervals, then a second table committed while the first
       is pending. The second commit is refused, the rails must adopt exactly
       the first, and the second is adopted once committed again
   * - ``vfseq_adopt_stray``
     - stray shadow words on every rail while only the fused offsets change,
       which must be adopted with the tables in use, then a commit that makes
       the rails with written-back words pending with their tables unchanged
   * - ``vfseq_adopt_top``
     - a table whose top ratio (170) is below the running cores (225)
       committed to a rail at code 255, where the cores must come down to
       the cap before the rail adopts it
   * - ``vfseq_late_agents``
     - a regulator and a clock generator that answer every request after its
       timeout while targets move, where both must keep timing out, then
       settle once they answer in time
   * - ``vfseq_vr_down_timeout``
     - a regulator that stops answering during a voltage decrease of rail 0,
       the unit disabled and enabled every 7 cycles while the rail is held,
       then a late acknowledge, after which the rails settle on their targets
   * - ``vfseq_enable_bringup``
     - the enable dropped at random in half of the cycles of bring-up, then
       a climb to random targets
   * - ``vfseq_failsafe_droop``
     - a regulator timeout in an increase, then a droop on rail 0 when the
       late acknowledge comes, where the fail-safe voltage decrease waits for
       the end of the droop
   * - ``vfseq_vr_boot_timeout``
     - a regulator silent on the boot code of rail 0, the enable dropped in
       the cycle after bring-up starts and toggled every 5 cycles after the
       late acknowledge, then a climb to random targets
   * - ``vfseq_alert_hold``
     - the alert hold on every rail while increases are in flight, where no
       increase may rise during the hold, frequency and voltage decreases
       must be served during it and raised targets wait for its end
   * - ``vfseq_alert_stagger``
     - the alert hold on rail 0 in the middle of a staggered climb, where the
       other rails climb on and rail 0 resumes at the next core
   * - ``vfseq_alert_random``
     - ``vfseq_random`` with the alert hold raised and dropped on every rail,
       with at least one voltage decrease right after a hold cycle

Every test runs on a fixed seed from random initial state in ``make test``.
