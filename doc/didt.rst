Di/dt wake scheduler
====================

``lm_didt`` decides when the vector and matrix units of the cores may wake.
Waking a unit is a current step on its rail, so each rail keeps a token bucket
that refills at a fixed rate, and a wake is granted only when the bucket holds
its cost. Requests of a rail are served oldest first, one per cycle at most,
and a request that has waited longer than a programmed bound is reported.

The unit runs at cycle rate on the ungated clock. Each rail is one
``lm_didt_rail`` slice with its input and grant flops, an age matrix
(``lm_didt_age``), a token bucket (``lm_didt_bucket``), a wait counter per
requester and its status. Rails share only the configuration and the enable.

Requesters
----------

A rail with ``CORES_PER_RAIL`` cores has ``N = WAKE_PER_RAIL = 2 x
CORES_PER_RAIL`` requesters. Requester ``i = 2c + k`` of a rail is wake kind
``k`` of the rail's core ``c``, where kind 0 is the vector unit and kind 1 the
matrix unit, and ``c`` counts the cores of the rail from 0. Core ``c`` of the
block sits on rail ``c / CORES_PER_RAIL``. The index is used only to order
requests that enter in the same cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``regs_units_ctrl_q``
     - in
     - ``lm_ctrl_cfg_t``
     - ``en_block`` and ``en_didt``
   * - ``regs_didt_cfg_q``
     - in
     - ``lm_didt_cfg_t``
     - ``capacity``, ``refill``, ``cost[k]``, ``wait_bound``
   * - ``regs_didt_cmd_q``
     - in
     - ``lm_didt_cmd_t``
     - ``violation_clr`` and ``worst_clr`` per rail, one-cycle pulses
   * - ``core_lm_wake_req``
     - in
     - cores x 2
     - wake request, level, element 0 vector and 1 matrix
   * - ``lm_core_wake_gnt``
     - out
     - cores x 2
     - wake grant, a flop output
   * - ``didt_regs_stat_q``
     - out
     - ``lm_didt_stat_t``
     - tokens, worst wait, grant count and violation flag per rail
   * - ``didt_safe_violation_q``
     - out
     - rails
     - one-cycle pulse in the first cycle a rail's violation flag reads 1

Timing conventions
------------------

We number the clock edges from the one that samples a request into the input
flop, which is edge 0, and call the cycle that follows edge ``n`` cycle
``n``. A request is waiting in a cycle in which its input flop is high and its
grant flop is low. The scheduler is enabled in a cycle in which ``en_block``
and ``en_didt`` are both high. Every rule below reads the configuration, the
enables and the commands as they stand in the cycle the rule uses them.

Normal operation
----------------

A request enters its rail's age order in the first cycle it is waiting. It
can be chosen from the next cycle on, so a request sampled at edge 0 enters in
cycle 0 and is first considered in cycle 1.

In every cycle each rail considers the oldest request that entered in an
earlier cycle and is still waiting. If the scheduler is enabled and the
bucket holds at least the cost of that request's kind, the request is granted,
its grant flop rises at the next edge and the cost is taken from the bucket.
Otherwise no request of the rail is granted in that cycle, whatever the costs
of the younger ones. A request that finds tokens at once therefore sees its
grant rise at edge 2, which is the grant latency ``L = DIDT_LATENCY = 2`` of
``lm_pkg``.

The grant stays high while the request stays high. When the input flop shows
the request low, the grant falls at the next edge (the release). No token is
returned at a release.

Age order
---------

Requests are ordered by the cycle in which they entered. Requests that enter
in the same cycle are ordered by requester index, lower first. A younger
request never passes an older one, so a matrix wake at the head of the order
holds back a vector wake behind it until the bucket covers the matrix cost.

The order is kept as an age matrix with one flop per pair of requesters,
``N (N - 1) / 2`` flops per rail. The bit of pair ``(i, j)`` with ``i > j`` is
set when ``j`` entered before ``i``. A requester that enters sets the bits of
its pairs to say it is younger than every other requester, except that a pair
of requesters entering together is set by index. A bit is written only in a
cycle in which one of its two requesters enters, and its value matters only
while both wait. The oldest request is the eligible one with no eligible
request ahead of it, which is an AND-NOR over one matrix row.

Bucket
------

Each rail's bucket holds an integer number of tokens in ``[0, capacity]``.
Its value in a cycle is ``tokens = min(register, capacity)``, and the grant
decision of the cycle uses it before that cycle's refill. At the end of every
cycle::

    register' = min(capacity, tokens - (granted ? cost[k] : 0) + refill)

where ``k`` is the kind of the request granted in the cycle. The bucket
refills in every cycle out of reset, with the scheduler enabled or not, and
resets to 0.

The ``min`` with ``capacity`` on the register matters only after an apply that
lowers ``capacity`` below the register. The bucket then counts as full at the
new capacity from the first cycle the new configuration is active, the grant
decision of that cycle uses the clamped value, and the register follows at
the edge that ends it. In that one cycle the tokens status still shows the
register.

Special cases
-------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - request withdrawn before its grant
     - it leaves the order in the first cycle its input flop is low, with no
       grant and no token taken
   * - request raised again in the cycle after its release, or after any
       cycle low
     - a new request, youngest in the order, that pays its cost again
   * - request and disable in the same cycle
     - the request enters the order and is not granted until the scheduler
       is enabled
   * - disable while requests wait
     - no new grant, grants already high stay high until their request
       falls, waiting requests keep their order and at enable the oldest is
       served first
   * - enable with requests already waiting
     - they are served in the order they entered, from the first enabled
       cycle
   * - block reset
     - every grant falls with the assertion of ``rst_n``, and the input
       flops, age matrix, wait counters, bucket and status reset, so no
       request is seen before the first edge after reset
   * - first cycles after reset
     - ``en_didt`` resets low in ``lm_regs``, so requests raised at once
       enter the order and wait until firmware enables the scheduler
   * - apply that lowers ``capacity`` below the tokens
     - the bucket reads the new capacity from the first cycle of the new
       configuration
   * - apply that changes costs, refill or bound
     - the new values are used from the first cycle they are active, and
       wait counters keep running

Wait and bound
--------------

Each requester has a 10-bit wait counter. It reads 1 in the first enabled
cycle in which the request waits, which is the cycle the request enters or,
after a disable, the first enabled cycle. It steps by one in every further
enabled cycle in which the request still waits and saturates at 1023. A
cycle in which the scheduler is disabled restarts it, so time spent disabled
counts neither toward the wait nor toward a violation.

The wait of a granted request is its counter in the cycle its grant is
decided, which is the number of cycles from its entry (or from the enable)
up to the edge at which its grant rises. A request granted at once has a wait
of ``L = 2``.

``lm_regs`` rejects a whole apply unless every term below holds, with
``N`` the requesters of a rail, ``L = 2``, ``cmax = max(cost[0], cost[1])``
and ``B = wait_bound``:

- ``refill >= 1``, because an empty bucket that never refills would hold a
  request forever.
- ``cost[k] >= 1``, because a kind that costs nothing wakes once per cycle
  whatever the bucket holds.
- ``capacity >= cmax + refill - 1``. While a request waits the bucket holds
  less than its cost, at most ``cmax - 1``, so one refill always fits and no
  token is lost to the capacity during a wait. It also makes every cost
  payable.
- ``B >= L``, because no grant can rise sooner than ``L`` cycles.
- ``B - L >= N``, because at most one grant per cycle is made, and a request
  can have ``N - 1`` requests ahead of it.
- ``(B - L) x refill >= N x cmax``, because that request and the ones ahead
  of it can need ``N x cmax`` tokens from an empty bucket that gains
  ``refill`` per cycle.

Under a legal configuration a request whose last ``N - 1`` predecessors all
cost ``cmax`` is decided in cycle ``ceil(N x cmax / refill)`` after entering
from an empty bucket (cycle ``N`` when ``refill >= cmax``), so its wait is
that plus one, and stays at least one cycle under ``B``. The same holds from
an enable or from an apply, when every waiting request is already eligible.

Status and violation
--------------------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``tokens[r]``
     - 8
     - the bucket register
   * - ``worst_wait[r]``
     - 10
     - largest wait of a request granted since reset or since the last
       ``worst_clr``
   * - ``grants[r]``
     - 32
     - grants since reset, wrapping
   * - ``violation[r]``
     - 1
     - sticky, a waiting request's counter went above ``B`` while enabled

``grants`` and ``worst_wait`` take a grant at the edge at which its output
rises. A ``worst_clr`` pulse sets ``worst_wait`` to the wait of a grant
decided in the same cycle, or to 0 when there is none.

The violation flag sets at the end of an enabled cycle in which any waiting
request of the rail has a counter above ``B``. A request whose wait is
``B + 1`` therefore sets the flag at the same edge as its grant rises. A
``violation_clr`` pulse clears a set flag at the end of its cycle even if the
cause is still there, and the flag then sets again at the end of the next
cycle. A clear in a cycle in which the flag is low has no effect, so it never
hides a violation that sets in that cycle. ``didt_safe_violation_q[r]`` is
high in the first cycle the flag reads 1.

The counters of the waiting requests of a rail all restart at an enable, and
otherwise each restarts at its entry, so the oldest eligible request always
holds the largest count. The hardware therefore compares only the count of
the oldest request, which it selects for ``worst_wait`` anyway, with ``B``.
A request in its entry cycle has a count of zero, which is above the bound
only when ``B`` is zero. The flag is the same as with one compare per
requester.

A wait counter does not restart at an apply. An apply that lowers ``B``, or
that slows the bucket while requests wait, can therefore set the flag for a
request that entered under the earlier configuration.

For example, take an apply at the tick in cycle T that lowers ``B`` below the
counter of a waiting request. The new ``B`` is active in cycle T + 1, so the
flag sets at the end of T + 1 and reads 1 from T + 2, which is also the cycle
of ``didt_safe_violation_q``. ``lm_regs`` sees the rise in T + 2, so
``IRQ_STATUS.DIDT_VIOLATION`` is set from T + 3, and with the source enabled
``lm_irq`` rises in T + 4.

Timing
------

Three paths set the cycle. The first runs from the matrix and the input
flops through the AND-NOR of the oldest request, the grant and an OR over the
rail into the select of the next bucket value. The second runs from the
bucket register and the configuration through the sums of the next value.
Each overflow past ``capacity`` is the sign of its own wider sum and the
clamped and unclamped cases are computed side by side, so no compare waits
for an adder. The third selects the wait of the oldest request, before the
grant is known, and compares it with the worst wait. The 32-bit grant count
is the only add of its stage.

``make didt-depth`` maps ``lm_didt`` alone to two-input gates with Yosys and
``abc`` and reports its longest flop-to-flop path. At 32 x 4 (16 requesters
per rail) that path is the 32-bit grant counter, 31 gates, and without the
counters it is 28 gates, from the bucket register through the next-value sums
back into it. At 64 x 1 (128 requesters) it is 33 gates, from the grant flops
through the oldest-request select and its wait into the worst-wait status.
Its ASAP7 cells and flops from ``make synth`` are given in Architecture,
Area accounting, within the block's slow-corner timing before placement.

Checks
------

The bound checker ``lm_didt_chk`` sits on every rail and keeps its own
request flops, wait counters and entry stamps. It asserts:

- The bucket register follows the formula above and never exceeds the
  capacity under which it was computed, and a grant never costs more than
  the tokens of its cycle.
- At most one grant rises per rail per cycle, only while enabled, only for a
  request seen at the input flop in the two cycles before, and only with the
  tokens of the previous cycle covering the cost.
- The granted request is the oldest eligible one by entry cycle and index,
  and the oldest one is granted whenever the scheduler is enabled and the
  tokens cover it.
- A grant stays high while its request does and falls one edge after the
  request falls, and every grant is low during reset.
- Under a legal configuration every waiting request is granted within
  ``B``. The checker's own count restarts at entry, at enable and at an
  apply.
- The grant count steps by at most one, and the violation flag, its clear
  and its pulse follow the rules above.

Unit testbench
--------------

``dv/unit/didt`` drives ``lm_didt`` from C++ against its own cycle model,
written from this document with an ordered list per rail and entry cycles
rather than a matrix and counters, and compares every grant and status field
in every cycle. It runs with random initial state and assertions on. Each
test runs the directed cases and then random traffic on a fixed seed.

- Latency, hold and release on a spread of requesters.
- A request withdrawn before its grant, and one withdrawn for a single cycle.
- A request released and raised again in the next cycle behind a waiting one.
- A request raised with a disable, requests entering while disabled, a long
  disable with no violation, enable with requests up and a disable with
  grants held.
- A capacity lowered below the bucket, also in a decision cycle.
- A violation at the bound, clears in the cycle it appears and while it
  stays, and the worst wait and its clear.
- Every requester raising in one cycle at the smallest legal configuration
  for four cost and refill pairs, from an empty and a full bucket, checking
  every wait at the ports against ``B`` and the tokens against capacity.
- The review case (capacity 12, cost 10, refill 3, ``B - L = 54``, 16
  requesters).
- A reset in mid-traffic with requests in the first cycle after it.
- A capacity below the cost, which holds a request for over 1,100 cycles,
  so its wait counter stops at 1,023. The grant that follows reports a wait
  of 1,023 and the worst wait holds that value.
- Random traffic with requests held and withdrawn, enables toggled, legal
  configurations applied, clears and resets.

.. list-table:: Results of ``make build/results/didt_<size>.res``
   :header-rows: 1

   * - Test
     - Size
     - Random cycles
     - Result
   * - ``didt_min``
     - 4 cores x 1 rail, N = 8
     - 200,000
     - pass
   * - ``didt_default``
     - 32 x 4, N = 16
     - 200,000
     - pass
   * - ``didt_wide1``
     - 64 x 1, N = 128
     - 60,000
     - pass

The worst waits seen at the ports with every requester raised at once, from
an empty bucket, at the smallest legal bound:

.. list-table::
   :header-rows: 1

   * - Costs, refill
     - ``didt_min`` (wait, bound)
     - ``didt_default``
     - ``didt_wide1``
   * - 7 and 7, 3
     - 20, 21
     - 39, 40
     - 300, 301
   * - 3 and 5, 6
     - 9, 10
     - 17, 18
     - 129, 130
   * - 8 and 16, 4
     - 25, 34
     - 49, 66
     - 385, 514
   * - review case
     - 28, 56 (8 requesters)
     - 55, 56
     - 55, 56 (16 requesters)

Random traffic sets the violation flag a few times in each run (3, 13 and 4
times). Each of these follows an apply made while requests waited, because
the checker's wait bound, whose count restarts at an apply, never fails.
