Interface
=========

``lm_top`` has one clock, ``clk`` at 533 MHz, and every port but
``vr_lm_alert`` is synchronous to it. The agents outside the block are assumed
to be synchronized to ``clk`` before they reach these ports. ``vr_lm_alert``
is asynchronous, and each rail's bit passes a two-flop synchronizer inside
the block (Regulator alert, Design). Vectors indexed by core run from core 0
in the least significant element, and likewise for rails.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - block clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released through a two-flop
       synchronizer
   * - ``test_mode``
     - in
     - 1
     - opens every clock gate and bypasses the reset synchronizer
   * - ``apb_paddr``
     - in
     - 16
     - APB4 byte address
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_pwdata``
     - in
     - 32
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     - write strobes
   * - ``apb_pprot``
     - in
     - 3
     - protection type, ignored
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pready``
     - out
     - 1
     - transfer done
   * - ``apb_pslverr``
     - out
     - 1
     - transfer error
   * - ``lm_irq``
     - out
     - 1
     - interrupt, level, high while any enabled status bit is set
   * - ``sns_lm_code``
     - in
     - cores x ``SENSOR_W``
     - droop-sensor code, a new sample every cycle, smaller is lower voltage
   * - ``lm_core_throttle``
     - out
     - cores x 3
     - issue-throttle level, 0 is unthrottled
   * - ``lm_core_stretch``
     - out
     - cores
     - clock-stretch request
   * - ``core_lm_wake_req``
     - in
     - cores x 2
     - wake request, element 0 the vector unit and 1 the matrix unit
   * - ``lm_core_wake_gnt``
     - out
     - cores x 2
     - wake grant
   * - ``lm_core_act_snap``
     - out
     - 1
     - activity snapshot strobe, high in the last cycle of every interval
   * - ``lm_core_act_idx``
     - out
     - log2 ``NUM_EVENTS``
     - activity count index, broadcast to every core
   * - ``core_lm_act_count``
     - in
     - cores x ``ACT_W``
     - snapshot count selected by the index of the previous cycle
   * - ``lm_clk_ratio``
     - out
     - cores x 8
     - clock-generator ratio, held while the request is high
   * - ``lm_clk_req``
     - out
     - cores
     - clock-generator request
   * - ``clk_lm_ack``
     - in
     - cores
     - clock-generator acknowledge, a one-cycle pulse once the new ratio runs
   * - ``therm_lm_code``
     - in
     - cores x 10
     - thermal code, held by the sensor between its updates
   * - ``lm_vr_code``
     - out
     - rails x 8
     - regulator voltage code, held while the request is high
   * - ``lm_vr_slew``
     - out
     - rails x 3
     - regulator slew field, held while the request is high
   * - ``lm_vr_req``
     - out
     - rails
     - regulator request
   * - ``vr_lm_ack``
     - in
     - rails
     - regulator acknowledge, a one-cycle pulse once the output has reached
       the code
   * - ``vr_lm_tel_valid``
     - in
     - rails
     - telemetry valid, one cycle, about once per interval
   * - ``vr_lm_tel_volt``
     - in
     - rails x 16
     - telemetry voltage, 1/32 mV per LSB, read when valid
   * - ``vr_lm_tel_curr``
     - in
     - rails x 16
     - telemetry current, 1/32 A per LSB, read when valid
   * - ``vr_lm_alert``
     - in
     - rails
     - regulator over-current alert, a level, active high, asynchronous
   * - ``fuse_lm_vf_offset``
     - in
     - rails x 8
     - signed voltage-code offset added to every V-F table point, static
       after reset
   * - ``fuse_lm_agb_min``, ``fuse_lm_agb_max``
     - in
     - rails x 8
     - signed bounds of the adaptive guardband offset, static after reset

Handshakes
----------

The regulator and clock-generator ports use request and acknowledge with one
transfer in flight per agent. The block raises the request with the code (or
ratio) and slew and holds all of them until the acknowledge, a one-cycle pulse
that may come in the cycle after the request at the earliest. The
acknowledge is registered at the port, so the request is still high in the
cycle after the acknowledge and low from the cycle after that. The next
request of the same agent rises one cycle later at the earliest. An
acknowledge with no request in flight is ignored and reported as an
unexpected acknowledge. While a clock generator changes ratio it runs at no
more than the larger of the old and new ratios.

The slew field is passed to the regulator as programmed, and its meaning is
the regulator's. The block's modelled voltage moves by ``slew_step`` per cycle
while a request is open, so firmware programs ``slew_step`` to match the
regulator's rate for the chosen field. Our plant takes field ``s`` as
1.25 mV/us x 2^s, which is 20 mV/us at ``s`` = 4. The sensor baselines of a
rail are not tracked from each regulator request to its acknowledge, the
whole ramp included (Fast path, Rail hold).

Activity counts are kept by the cores. In the cycle in which
``lm_core_act_snap`` is high the cores copy their running counts into a
snapshot and clear the running counts. During the interval the block drives an
event number on ``lm_core_act_idx`` and each core returns that snapshot count
on ``core_lm_act_count`` in the next cycle. A count must not reach full scale
(2^``LM_ACT_W`` - 1) within the longest interval at the highest ratio, so a
core with narrow counts prescales its events and the meter coefficients
absorb the prescale. A saturated count makes the meter, and the own drop
estimated from it, read low.

Registers
---------

``lm_regs`` is an APB4 slave with 32-bit data and a 16-bit byte address. Every
transfer takes exactly one wait state. A transfer has its setup cycle, a first
access cycle with ``apb_pready`` low and a second access cycle with
``apb_pready`` high. A read returns the contents of the register as they are
in the first access cycle. A write takes effect at the end of the second
access cycle, which is the cycle in which the write completes, and is visible
from the next cycle. ``apb_pprot`` is ignored.

The slave starts a transfer in any idle cycle in which ``apb_psel`` is high,
whatever ``apb_penable`` is. A master that was left waiting in the access
phase by a reset therefore sees its transfer served in full after the reset.

A transfer completes with ``apb_pslverr`` high, and changes nothing, when:

- the address is not a register of the map below, including a misaligned
  address, a per-core register at or above ``NUM_CORES``, a per-rail register
  at or above ``NUM_RAILS``, an event coefficient at or above ``NUM_EVENTS``
  and a bit-map word at or above ``NUM_CORES / 32`` rounded up;
- a write goes to a read-only register, which includes every active copy;
- a write has ``apb_pstrb`` other than ``4'b1111``;
- a write goes to a register made read-only by ``LOCK``;
- a write goes to a shadow ``VF_TABLE`` word of a rail whose table is
  pending in the first access cycle, or becomes pending at the end of it (V-F
  table adoption).

An errored read returns zero. A read of a write-only command register returns
zero and is not an error. Bits of a register that are not part of a field read
as zero and ignore writes. Fields whose width follows a size parameter (the
sensor range and the alert enables) are that wide, and the bits above read
as zero. The bits of ``SNS_OFF``, ``SNS_BAD_CLR`` and ``THERM_FAULT_CLR`` for
a sensor or core at or above ``NUM_CORES`` read as zero and ignore writes.

Register map
~~~~~~~~~~~~

Access types are RO (read only), RW, RWL (read and write until ``LOCK`` is
set), W1C (write 1 to clear), WO (write 1 to pulse, reads zero), W1S (write
once, then read only) and RWC (read, any write clears). Arrays are per core
``c``, rail ``r``, event ``e``, leakage entry ``i``, unit ``u`` or bit-map word
``w`` at the given base plus four times the index. The register header
``sw/lm_regs.h`` gives every address, field, reset value and access type in
this table.

.. list-table:: Global registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4C4D0001
     - block identifier
   * - 0x0004
     - ``PARAM``
     - RO
     - build
     - ``NUM_CORES`` [7:0], ``NUM_RAILS`` [11:8], ``SENSOR_W`` [15:12],
       ``NUM_EVENTS`` [20:16], ``ACT_W`` [28:24]
   * - 0x0008
     - ``COMMIT``
     - RW
     - 0
     - ``GO`` [0], write 1 to request an apply, reads 1 while the request is
       pending
   * - 0x000C
     - ``APPLY_STATUS``
     - RO
     - 0
     - ``CHECK`` [7:0], ``INDEX`` [15:8], ``COUNT`` [31:16]
   * - 0x0010
     - ``LOCK``
     - W1S
     - 0
     - ``LOCK`` [0]
   * - 0x0014
     - ``CYCLE``
     - RO
     - 0
     - cycle in the interval [15:0]
   * - 0x0018
     - ``STAMP``
     - RO
     - 0
     - ticks since reset [31:0]
   * - 0x0020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt sources [19:0], see Interrupts
   * - 0x0024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per source [19:0]
   * - 0x0028
     - ``OVERRUN``
     - W1C
     - 0
     - ``THERM`` [0], ``PMETER`` [1], ``LIMIT`` [2], ``ALLOC`` [3]
   * - 0x0030 + 4u
     - ``DONE_CYCLE(u)``
     - RWC
     - 0
     - worst done cycle [15:0], u is 0 therm, 1 pmeter, 2 limit, 3 alloc
   * - 0x0040 + 4w
     - ``SNS_BAD_CLR(w)``
     - WO
     - 0
     - bit i clears the bad mark of sensor 32w + i
   * - 0x0048 + 4w
     - ``THERM_FAULT_CLR(w)``
     - WO
     - 0
     - bit i clears the thermal fault of core 32w + i
   * - 0x0050
     - ``DIDT_CLR``
     - WO
     - 0
     - ``violation_clr`` [7:0] and ``worst_clr`` [15:8], bit r for rail r

Every configuration register has a shadow copy at the address below and an
active copy, read only, at the address plus 0x4000. The fields are those of
the ``lm_pkg`` records driven on ``regs_<unit>_cfg_q``, ``regs_units_ctrl_q``
and ``regs_units_safe_cfg_q``, which include ``regs_didt_cfg_q``,
``regs_agb_cfg_q`` and ``regs_valert_cfg_q``.

.. list-table:: Configuration registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0100
     - ``CTRL``
     - RW
     - 0
     - ``en_block`` [0], ``en_droop`` [1], ``en_therm`` [2], ``en_pmeter``
       [3], ``en_cal`` [4], ``en_limit`` [5], ``en_alloc`` [6], ``en_vfseq``
       [7], ``en_agb`` [8], ``en_didt`` [9], ``en_safe`` [10]
   * - 0x0104
     - ``INTERVAL``
     - RW
     - 0x00000215
     - ``interval_cycles`` [15:0]
   * - 0x0110
     - ``SNS_CTRL``
     - RW
     - 0x00100002 with ``base_shift`` by size, 0x00100602 at 32 cores
     - ``vote`` [6:0], ``base_shift`` [11:8], ``range_limit`` [23:16]
   * - 0x0114
     - ``SNS_TIME``
     - RW
     - 0x01000400
     - ``freeze_max`` [15:0], the limit of the freeze by a droop at a level
       on need, which a regulator request does not count toward (Fast path,
       Freeze), ``warmup`` [31:16], the least warm-up count at admission,
       which the intake raises to ``2^(base_shift + 2)``. A warm-up update
       at a changed ``base_shift`` raises the count left to that floor
       (Fast path, Sensor states)
   * - 0x0118
     - ``SNS_RANGE``
     - RW
     - ``range_hi`` all ones
     - ``range_lo`` [SENSOR_W-1:0], ``range_hi`` [SENSOR_W+15:16]
   * - 0x011C
     - ``SNS_STUCK``
     - RW
     - 0x00001000
     - ``stuck_window`` [15:0]
   * - 0x0120
     - ``SNS_MARGIN``
     - RW
     - 0x05FF04FD
     - ``margin_set[0]`` [7:0], ``margin_set[1]`` [15:8], ``margin_rel[0]``
       [23:16], ``margin_rel[1]`` [31:24], each signed
   * - 0x0124
     - ``SNS_L1``
     - RW
     - 0x00200001
     - ``l1_ref`` [0], the level-1 reference (0 need, 1 Vnet, Fast path,
       Rail levels), ``l1_window`` [31:16], the transient window W in cycles
   * - 0x0128 + 4w
     - ``SNS_OFF(w)``
     - RW
     - 0
     - bit i is ``sensor_off[32w + i]``
   * - 0x0140 + 4r
     - ``SNS_RAIL(r)``
     - RW
     - 0x00000100
     - ``k_gain[r]`` [9:0], ``ir_gain[r]`` [27:16]
   * - 0x0160 + 4r
     - ``SNS_OWN(r)``
     - RW
     - 0x00000000
     - ``own_gain[r]`` [11:0], the local-resistance gain H of the own drop
       (Fast path, Own drop), ``own_worst[r]`` [23:16], the worst-case own
       drop in u4.4 voltage codes
   * - 0x0180
     - ``DROOP_CTRL``
     - RW
     - 0x00400872
     - ``throttle_l1`` [2:0], ``throttle_l2`` [6:4], ``stretch_hold``
       [15:8], ``ramp_dwell`` [31:16]
   * - 0x01C0
     - ``THERM_CTRL``
     - RW
     - 0x20000062
     - ``filt_shift`` [2:0], ``emerg_throttle`` [6:4], ``stuck_intervals``
       [31:16]
   * - 0x01C4
     - ``THERM_WARN``
     - RW
     - 0x029402A8
     - ``warn_set`` [9:0], ``warn_clr`` [25:16]
   * - 0x01C8
     - ``THERM_HIGH``
     - RW
     - 0x02E402F8
     - ``high_set`` [9:0], ``high_clr`` [25:16]
   * - 0x01CC
     - ``THERM_CRIT``
     - RW
     - 0x03200348
     - ``crit_set`` [9:0], ``crit_clr`` [25:16]
   * - 0x01D0
     - ``THERM_RANGE``
     - RW
     - 0x03E80008
     - ``range_lo`` [9:0], ``range_hi`` [25:16]
   * - 0x0200
     - ``PM_CTRL``
     - RW
     - 0x00044408
     - ``dyn_shift`` [4:0], ``cal_log2`` [11:8], ``cal_step_shift`` [15:12],
       ``tel_timeout`` [23:16]
   * - 0x0220 + 4r
     - ``PM_GAIN_INIT(r)``
     - RW
     - 0x00004000
     - ``gain_init[r]`` [15:0]
   * - 0x0240 + 4e
     - ``PM_COEF(e)``
     - RW
     - 0x00000100
     - ``coef[e]`` [11:0]
   * - 0x0280 + 4r
     - ``PM_VLAW(r)``
     - RW
     - 0x00B40000
     - ``vlaw_slope[r]`` [11:0] (signed, 2^-16 per voltage code),
       ``vlaw_vref[r]`` [23:16] (voltage code)
   * - 0x0300 + 4i
     - ``PM_LEAK(i)``
     - RW
     - 16 (i + 1)
     - ``leak[i]`` [15:0], i is temperature point x 8 + voltage point
   * - 0x0400
     - ``LIM_SUST_LIMIT``
     - RW
     - 0x000186A0
     - ``sust_limit`` [23:0]
   * - 0x0404
     - ``LIM_BURST_LIMIT``
     - RW
     - 0x0001D4C0
     - ``burst_limit`` [23:0]
   * - 0x0408
     - ``LIM_SHIFT``
     - RW
     - 0x0000050A
     - ``sust_shift`` [4:0], ``burst_shift`` [11:8]
   * - 0x040C
     - ``LIM_SUST_GAIN``
     - RW
     - 0x00100040
     - ``sust_kp`` [15:0], ``sust_ki`` [31:16]
   * - 0x0410
     - ``LIM_TRIM_KI``
     - RW
     - 0x00000004
     - ``trim_ki`` [15:0]
   * - 0x0414
     - ``LIM_TRIM_RANGE``
     - RW
     - 0x00002710
     - ``trim_range`` [23:0]
   * - 0x0418
     - ``LIM_BURST_GAIN``
     - RW
     - 0x00100040
     - ``burst_kp`` [15:0], ``burst_ki`` [31:16]
   * - 0x041C
     - ``LIM_CURR_GAIN``
     - RW
     - 0x00100040
     - ``curr_kp`` [15:0], ``curr_ki`` [31:16]
   * - 0x0420
     - ``LIM_THERM_GAIN``
     - RW
     - 0x00100040
     - ``therm_kp`` [15:0], ``therm_ki`` [31:16]
   * - 0x0424
     - ``LIM_PKG``
     - RW
     - 0xFFFF0040
     - ``aw_margin`` [15:0], ``pkg_max`` [31:16]
   * - 0x0440 + 4r
     - ``LIM_CURR_LIMIT(r)``
     - RW
     - 0x00000800
     - ``curr_limit[r]`` [15:0], 1/32 A, reset 64 A
   * - 0x0500 + 4c
     - ``LIM_CORE(c)``
     - RW
     - 0xE1E102D0
     - ``temp_limit[c]`` [9:0], ``core_max[c]`` [23:16], ``request[c]``
       [31:24]
   * - 0x0600 + 4c
     - ``ALLOC_CORE(c)``
     - RW
     - 0x00000810
     - ``weight[c]`` [7:0], ``floor[c]`` [15:8]
   * - 0x0700 + 4r
     - ``VF_GUARD(r)``
     - RWL
     - 0x0000000C
     - ``guardband[r]`` [7:0]
   * - 0x0720
     - ``VF_VRANGE``
     - RWL
     - 0x00A0E664
     - ``vmin`` [7:0], ``vmax`` [15:8], ``boot_vcode`` [23:16]
   * - 0x0724
     - ``VF_SLEW``
     - RW
     - 0x01000002
     - ``slew`` [2:0], ``slew_step`` [31:16]
   * - 0x0728
     - ``VF_TIMEOUT``
     - RW
     - 0x10004000
     - ``vr_timeout`` [15:0], ``clk_timeout`` [31:16]
   * - 0x072C
     - ``VF_VMEAN``
     - RW
     - 0x00040020
     - ``vmean_spacing`` [15:0], ``vmean_log2`` [19:16]
   * - 0x0730
     - ``VF_STAGGER``
     - RW
     - 0x00200020
     - ``incr_spacing`` [15:0], ``incr_step`` [23:16]
   * - 0x0780
     - ``SAFE``
     - RWL
     - 0x0004B428
     - ``failsafe_ratio`` [7:0], ``failsafe_vcode`` [15:8],
       ``failsafe_throttle`` [18:16]
   * - 0x0800 + 0x80r + 4p
     - ``VF_TABLE(r, p)``
     - RWL
     - ratio 8 + 7p, code 120 + 3p
     - ``vf_ratio[r][p]`` [7:0], ``vf_vcode[r][p]`` [15:8], p from 0 to 31,
       the active copy is the table in use
   * - 0x0C00
     - ``DIDT_BUCKET``
     - RW
     - 0x00000420
     - ``capacity`` [7:0], ``refill`` [15:8]
   * - 0x0C04
     - ``DIDT_COST``
     - RW
     - 0x00001008
     - ``cost[0]`` (vector) [7:0], ``cost[1]`` (matrix) [15:8]
   * - 0x0C08
     - ``DIDT_BOUND``
     - RW
     - build, 0x00000050 at the default size
     - ``wait_bound`` [9:0]
   * - 0x0C40
     - ``AGB_WINDOW``
     - RWL
     - 0x00040110
     - ``window`` [7:0], ``step`` [11:8], ``hold`` [23:16]
   * - 0x0C44
     - ``AGB_TARGET``
     - RWL
     - 0x00200010
     - ``low_target`` [15:0], ``high_target`` [31:16]
   * - 0x0C48
     - ``AGB_BURST``
     - RWL
     - 0x0000E010
     - ``quiet_gap`` [7:0], ``residency`` [15:8]
   * - 0x0C80
     - ``ALERT_ENABLE``
     - RWL
     - one bit per rail set, 0x0000000F at the default size
     - ``enable`` [NUM_RAILS-1:0], bit r for rail r
   * - 0x0C84
     - ``ALERT_RESPONSE``
     - RW
     - 0x00040401
     - ``filter`` [3:0] in cycles, ``level`` [10:8], ``step`` [23:16]
   * - 0x0C88
     - ``ALERT_HOLD``
     - RW
     - 0x00000008
     - ``hold`` [7:0] in intervals
   * - 0x0C8C
     - ``ALERT_TIMEOUT``
     - RW
     - 0x001003E8
     - ``stuck_timeout`` [15:0], ``handoff_timeout`` [31:16], both in
       intervals

Status registers are read only unless noted. A read returns the value present
on the status input of ``lm_regs`` in the first access cycle. Narrow fields
are zero-extended, and the signed baseline and trim are sign-extended to 32
bits. The guardband ``offset`` is the one signed field that is not extended,
and bits [15:8] of ``AGB_RAIL(r)`` read zero. The sequencer registers its
status before ``lm_regs``, so a vfseq field marked one cycle late below
shows the sequencer's state of the cycle before the first access cycle
(V-F sequencer document, Status and events). The intake does the same for
its warm flags and own drop (Fast path, Status). The flags of
``ALERT_RAIL(r)`` are flops of ``lm_valert`` (Regulator alert, Unit ports),
and its ceiling is that of the record ``lm_valert`` published at the last
tick.

.. list-table:: Status registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields and source
   * - 0x8000
     - ``PM_PKG_POWER``
     - RO
     - ``pkg_power`` [23:0]
   * - 0x8004
     - ``LIM_BUDGET``
     - RO
     - ``budget`` [15:0]
   * - 0x8008
     - ``LIM_SUB_BUDGET``
     - RO
     - ``sust_budget`` [15:0], ``burst_budget`` [31:16]
   * - 0x800C
     - ``LIM_TRIM``
     - RO
     - ``trim``, signed
   * - 0x8010
     - ``LIM_SUST_EWMA``
     - RO
     - ``sust_ewma`` [23:0]
   * - 0x8014
     - ``LIM_BURST_EWMA``
     - RO
     - ``burst_ewma`` [23:0]
   * - 0x8018
     - ``ALLOC_LEVEL``
     - RO
     - ``level`` [15:0], ``sum`` [31:16]
   * - 0x801C
     - ``PKG_FLAGS``
     - RO
     - ``alloc infeasible`` [0], ``vfseq boot_done`` [1] (one cycle late, its
       first cycle in V-F sequencer, Reset and bring-up)
   * - 0x8020, 0x8024
     - ``ENERGY_PKG_LO``, ``ENERGY_PKG_HI``
     - RO
     - package energy [31:0] and [63:32]
   * - 0x8100 + 4c
     - ``CORE_FLAGS(c)``
     - RO
     - snsif ``bad`` [0], ``warm`` [1], therm ``warn`` [2], ``high`` [3],
       ``crit`` [4], ``fault`` [5], vfseq ``clk_busy`` [6], ``clk_fault`` [7]
       (``warm`` and the vfseq bits one cycle late)
   * - 0x8200 + 4c
     - ``SNS_BASELINE(c)``
     - RO
     - ``baseline[c]``, signed, 8 fraction bits
   * - 0x8300 + 4c
     - ``THERM_TEMP(c)``
     - RO
     - ``temp[c]`` [13:0]
   * - 0x8400 + 4c
     - ``PM_CORE_POWER(c)``
     - RO
     - ``core_power[c]`` [23:0]
   * - 0x8500 + 4c
     - ``CORE_RATIO(c)``
     - RO
     - limit ``cap`` [7:0], limit ``therm_ceil`` [15:8], alloc ``target``
       [23:16], vfseq ``ratio`` [31:24] (one cycle late)
   * - 0x8600 + 4c
     - ``RESID(c)``
     - RWC
     - throttle residency [31:0]
   * - 0x8800 + 4r
     - ``RAIL_FLAGS(r)``
     - RO
     - snsif ``blind`` [0], droop ``rail_droop`` [1], pmeter ``tel_stale``
       [2], vfseq ``vr_busy`` [3], ``vr_fault`` [4], ``table_pending`` [5]
       (vfseq bits one cycle late), didt ``violation`` [6], agb ``frozen`` [7]
   * - 0x8820 + 4r
     - ``DROOP_L1_EVENTS(r)``
     - RO
     - ``l1_events[r]``
   * - 0x8840 + 4r
     - ``DROOP_L2_EVENTS(r)``
     - RO
     - ``l2_events[r]``
   * - 0x8860 + 4r
     - ``DROOP_STRETCH_CYCLES(r)``
     - RO
     - ``stretch_cycles[r]``
   * - 0x8880 + 4r
     - ``PM_RAIL_POWER(r)``
     - RO
     - ``rail_power[r]`` [23:0]
   * - 0x88A0 + 4r
     - ``PM_RAIL_TEL(r)``
     - RO
     - ``rail_curr[r]`` [15:0] (1/32 A), ``gain[r]`` [31:16]
   * - 0x88C0 + 4r
     - ``VF_RAIL_VCODE(r)``
     - RO
     - vfseq ``vcode_ack`` [7:0], ``vcode_req`` [15:8], ``vcode_safe``
       [23:16], ``vcode_target`` [31:24] (one cycle late)
   * - 0x88E0 + 4r
     - ``VF_RAIL_NEED(r)``
     - RO
     - vfseq ``need[r]`` [7:0] (one cycle late)
   * - 0x8900 + 4r
     - ``LIM_RAIL_CEIL(r)``
     - RO
     - ``rail_ceil[r]`` [7:0]
   * - 0x8920 + 4r
     - ``VF_RAIL_VMODEL(r)``
     - RO
     - vfseq ``vmodel[r]`` [11:0], ``vmean[r]`` [27:16] (one cycle late)
   * - 0x8940 + 4r
     - ``ENERGY_RAIL_LO(r)``
     - RO
     - rail energy [31:0]
   * - 0x8960 + 4r
     - ``ENERGY_RAIL_HI(r)``
     - RO
     - rail energy [63:32]
   * - 0x8980 + 4r
     - ``DIDT_RAIL_WAIT(r)``
     - RO
     - didt ``worst_wait[r]`` [9:0], ``tokens[r]`` [23:16]
   * - 0x89A0 + 4r
     - ``DIDT_RAIL_GRANTS(r)``
     - RO
     - didt ``grants[r]`` [31:0]
   * - 0x89C0 + 4r
     - ``AGB_RAIL(r)``
     - RO
     - agb ``offset[r]`` [7:0], signed, ``count[r]`` [31:16]
   * - 0x89E0 + 4r
     - ``AGB_RAIL_STEPS(r)``
     - RO
     - agb ``steps_up[r]`` [15:0], ``steps_down[r]`` [31:16]
   * - 0x8A00 + 4c
     - ``SAFE_CORE(c)``
     - W1C [3:0], RO [8]
     - ``core_fault[c]`` [3:0], ``core_failsafe[c]`` [8]
   * - 0x8B00 + 4r
     - ``SAFE_RAIL(r)``
     - W1C [6:0], RO [8]
     - ``rail_fault[r]`` [6:0], ``rail_failsafe[r]`` [8]
   * - 0x8B20
     - ``SAFE_PKG``
     - W1C [4:0], RO [8]
     - ``pkg_fault`` [4:0], ``pkg_failsafe`` [8]
   * - 0x8B24
     - ``SAFE_LOG_STAMP``
     - RO
     - ``log_head.stamp``
   * - 0x8B28
     - ``SAFE_LOG_ENTRY``
     - RO
     - ``log_head.code`` [3:0], ``log_head.index`` [13:8], ``log_count``
       [20:16]
   * - 0x8B2C
     - ``SAFE_LOG_POP``
     - WO
     - ``POP`` [0], reads zero
   * - 0x8B30
     - ``SAFE_LOG_OVERFLOW``
     - RWC
     - ``log_overflow`` [15:0]
   * - 0x8C00 + 4c
     - ``SNS_OWN_DROP(c)``
     - RO
     - snsif ``own_drop[c]`` [7:0] (u4.4), ``own_valid[c]`` [8] (one cycle
       late)
   * - 0x8D00 + 4r
     - ``ALERT_RAIL(r)``
     - RO
     - valert ``alert`` [0] (synchronized), ``filtered`` [1], ``trip`` [2],
       ``hold`` [3], published ``ceiling[r]`` [15:8]
   * - 0x8D20 + 4r
     - ``ALERT_TRIPS(r)``
     - RWC
     - trips of rail r [15:0], saturating at 0xFFFF

The supervision registers from 0x8A00 show ``safe_regs_stat_q``, the record
published by ``lm_safe``. The fault bits of ``SAFE_CORE(c)`` are, from bit 0,
``CLK_TIMEOUT``, ``THERM``, ``CRIT`` and ``CLK_ACK``. Those of
``SAFE_RAIL(r)`` are ``VR_TIMEOUT``, ``TEL_STALE``, ``BLIND``, ``WAKE_BOUND``,
``VR_ACK``, ``ALERT_STUCK`` and ``HANDOFF``, and those of ``SAFE_PKG`` are
the overruns of therm, pmeter, limit, alloc and agb. Bit 8 of each is the fail-safe state. It is read only,
and a write to it is ignored without ``apb_pslverr``. ``SAFE_LOG_STAMP`` and
``SAFE_LOG_ENTRY`` show the oldest entry of the fault log and read zero when
the log is empty. Each entry carries its fault code and the core, rail or
unit index.

.. list-table:: Fault codes
   :header-rows: 1

   * - Code
     - Name
     - Index
   * - 1
     - ``OVERRUN``
     - unit, 0 therm to 4 agb
   * - 2
     - ``VR_TIMEOUT``
     - rail
   * - 3
     - ``TEL_STALE``
     - rail
   * - 4
     - ``BLIND``
     - rail
   * - 5
     - ``WAKE_BOUND``
     - rail
   * - 6
     - ``VR_ACK``
     - rail
   * - 7
     - ``CLK_TIMEOUT``
     - core
   * - 8
     - ``THERM``
     - core
   * - 9
     - ``CRIT``
     - core
   * - 10
     - ``CLK_ACK``
     - core
   * - 11
     - ``ALERT_STUCK``
     - rail
   * - 12
     - ``HANDOFF``
     - rail

The reset values are chosen for a working block at the default size with
every feature off. Each V-F table is monotonic with point p at ratio 8 + 7p
and code 120 + 3p, and the fail-safe point (ratio 40, code 180) lies inside
the voltage range of 100 to 230. Level 2 asserts 4 codes above need and
releases at 5, the setting that the placement sweep chose on two dies other
than the judged one (Verification, Guardband and current steps). The
guardband of 12 codes is above that release, so a lightly loaded rail that holds its target
voltage sits above its level-2 thresholds. Level 1 is on Vnet at reset,
asserting 3 codes and releasing 1 code below each sensor's quiet code, with
a window of 32 cycles. The Fast path document gives the reasons for these values. The
reset ``base_shift`` is the smallest value of at least 6 that keeps the
tracking time constant at 16 intervals or more (Fast path, Tracking time
constant), which is 9 at 4 and 5 cores, 8 at 6 to 11, 7 at 12 to 22 and 6
from 23 cores up. ``own_gain`` and ``own_worst`` reset
to 0, so the own drop is off until firmware programs the values of its die's
characterization, as it does the IR gain. With a programmed gain, level 2
sits its margin above need at the core's own voltage, so the guardband must
cover the rail's IR drop and the core's own drop at the heaviest load the
rail runs, as well as the level-2 release margin (Verification, Current,
thermal and critical temperature). The meter's reset slope of zero leaves
dynamic energy scaled by the pure square of the voltage, whatever the
reference. The status registers hold whatever their source drives.

The di/dt reset values (capacity 32, refill 4, vector cost 8, matrix cost 16)
pass checks 20 to 22 at every size. The reset ``wait_bound`` depends on the
number of requesters on a rail, N = 2 x ``NUM_CORES`` / ``NUM_RAILS``. It is
2 + 4N rounded up to a multiple of 16, the smallest bound that passes checks
23 and 24 with these costs, rounded up. That is 80 at the default size, 48
at 4 cores on one rail and 528 at 64 cores on one rail. The stagger reset
(``incr_spacing`` 32, ``incr_step`` 32) is chosen by the sequencer notes
from the power-delivery network.

The alert is enabled on every rail at reset, and acts once ``en_block`` is
set. Its reset filter of one cycle gives the latency bound of 5 cycles, and
the hold of 8 intervals is twice the telemetry lag. The handoff timeout of
16 intervals passes check 33 with the reset ``clk_timeout`` at every legal
``interval_cycles``, since 13 x 384 is above 4096.

Timebase
~~~~~~~~

``CYCLE`` counts from 0 in the first cycle after reset and after each tick.
``regs_units_tick_q`` is high in the cycle in which ``CYCLE`` equals the active
``interval_cycles`` minus one, and ``CYCLE`` returns to 0 in the next cycle.
The tick runs from reset whether the block is enabled or not, so the first
tick after reset comes in cycle 532. ``STAMP`` and ``regs_units_stamp_q``
count the ticks since reset and step at the end of each tick cycle. A new
``interval_cycles`` applied at a tick sets the length of the interval that
starts after that tick.

Apply and COMMIT
~~~~~~~~~~~~~~~~

Firmware writes the shadow copy, and reads return the shadow value. Writing 1
to ``COMMIT.GO`` sets the pending flag, and a ``COMMIT`` written in the tick
cycle itself counts. The legality check is a pipeline of
``APPLY_CHECK_CYCLES`` = 8 cycles that runs on the shadow registers, so the
apply at a tick uses the check of the shadow set as it stood eight cycles
earlier. To keep the apply atomic, it is deferred while that result could be
stale.

- A shadow write is a write to a configuration register at its shadow
  address that completes without ``apb_pslverr``. Writes to ``COMMIT``,
  ``LOCK``, the command registers, the interrupt and counter registers and
  refused writes are not shadow writes.
- If a shadow write completes in the tick cycle T or in any of the seven
  cycles before it (T - 7 to T), the apply is deferred. Nothing is applied or
  rejected at that tick, ``APPLY_STATUS`` holds, no interrupt is raised and
  the pending flag stays set for the next tick.
- A shadow write that completes in T - 8 or earlier is checked and applied at
  T. A ``COMMIT`` alone never defers an apply.

When the apply is not deferred, the whole shadow set is checked against the
list below. It holds every shadow write that completed before the apply,
since none completed in the last eight cycles.

- If every check passes, every active register takes its shadow value at the
  end of the tick cycle, except the ``VF_TABLE`` words, which follow the
  rules of V-F table adoption below. ``APPLY_STATUS.CHECK`` and ``INDEX`` become 0,
  ``APPLY_STATUS.COUNT`` steps by one (wrapping), ``IRQ_STATUS.APPLY_DONE`` is
  set and ``regs_units_applied_q`` is high in the next cycle.
- If any check fails, no active register changes. ``CHECK`` names the first
  failing check (the lowest number), ``INDEX`` its element where the check is
  per element and 0 otherwise, ``COUNT`` holds, and
  ``IRQ_STATUS.APPLY_REJECT`` is set.

The pending flag clears at that tick either way, and stays set only across a
deferred tick. A write of 0 to ``COMMIT`` does nothing, and a write of 1 while
pending leaves it pending. A write that completes in the cycle after a tick
waits for the next ``COMMIT``. Writes are never checked when they are made.

Note that this changes an outcome of earlier releases, where a shadow write
completing in the tick cycle was taken by the apply at that tick. Such a
write now defers the apply by one interval, and it is applied at the next
tick that is not deferred, together with any later write.

.. list-table:: Apply checks
   :header-rows: 1

   * - Check
     - Name
     - The apply is rejected unless
   * - 1
     - ``INTERVAL``
     - ``interval_cycles`` >= 384
   * - 2
     - ``SNS_VOTE``
     - ``vote`` >= 1
   * - 3
     - ``SNS_RANGE``
     - snsif ``range_lo`` < ``range_hi``
   * - 4
     - ``SNS_MARGIN_REL``
     - ``margin_rel[l]`` >= ``margin_set[l]`` for l = 0 and 1, INDEX = l
   * - 5
     - ``SNS_MARGIN_ORDER``
     - ``margin_set[0]`` >= ``margin_set[1]``, checked only with ``l1_ref``
       = 0
   * - 6
     - ``DROOP_L1``
     - ``throttle_l1`` >= 1
   * - 7
     - ``DROOP_ORDER``
     - ``throttle_l2`` >= ``throttle_l1``
   * - 8
     - ``THERM_WARN_HYST``
     - ``warn_clr`` <= ``warn_set``
   * - 9
     - ``THERM_HIGH_HYST``
     - ``high_clr`` <= ``high_set``
   * - 10
     - ``THERM_CRIT_HYST``
     - ``crit_clr`` <= ``crit_set``
   * - 11
     - ``THERM_TRIP_ORDER``
     - ``warn_set`` <= ``high_set`` <= ``crit_set``
   * - 12
     - ``THERM_RANGE``
     - therm ``range_lo`` < ``range_hi``
   * - 13
     - ``PM_GAIN_INIT``
     - 0x2000 <= ``gain_init[r]`` <= 0x7FFF for every rail, INDEX = r
   * - 14
     - ``LIM_SUST_SHIFT``
     - ``sust_shift`` <= 20
   * - 15
     - ``LIM_BURST_SHIFT``
     - ``burst_shift`` <= 12
   * - 16
     - ``VF_BOOT``
     - ``vmin`` <= ``boot_vcode`` <= ``vmax``
   * - 17
     - ``VF_TABLE``
     - every rail's table is non-decreasing in ratio and in code from point
       0 to 31, INDEX = 32 r + p for the first point p that is below point
       p - 1 (rails in order, then points)
   * - 18
     - ``VF_VMEAN``
     - ``vmean_spacing`` >= 1 and ``vmean_spacing`` x 2^``vmean_log2`` <=
       ``interval_cycles``
   * - 19
     - ``SAFE_VCODE``
     - ``vmin`` <= ``failsafe_vcode`` <= ``vmax``
   * - 20
     - ``DIDT_REFILL``
     - ``refill`` >= 1
   * - 21
     - ``DIDT_COST``
     - ``cost[k]`` >= 1 for k = 0 and 1, INDEX = k
   * - 22
     - ``DIDT_CAPACITY``
     - ``capacity`` >= C + ``refill`` - 1
   * - 23
     - ``DIDT_BOUND``
     - ``wait_bound`` >= L and ``wait_bound`` - L >= N
   * - 24
     - ``DIDT_RATE``
     - (``wait_bound`` - L) x ``refill`` >= N x C
   * - 25
     - ``AGB_WINDOW``
     - ``window`` >= 1
   * - 26
     - ``AGB_TARGET``
     - ``low_target`` <= ``high_target``
   * - 27
     - ``SNS_L2_MARGIN``
     - ``margin_set[1]`` >= 0 and ``margin_rel[1]`` >= 0
   * - 28
     - ``SNS_L1_VNET``
     - with ``l1_ref`` = 1, ``margin_set[0]`` < ``margin_rel[0]`` < 0
   * - 29
     - ``SNS_L1_WINDOW``
     - ``l1_window`` <= 255
   * - 30
     - ``ALERT_FILTER``
     - 1 <= ``filter`` <= 8
   * - 31
     - ``ALERT_HOLD``
     - ``hold`` >= 4, the intervals of throttled telemetry that the current
       loop still sees after the throttle ends
   * - 32
     - ``ALERT_STUCK``
     - ``stuck_timeout`` >= 1
   * - 33
     - ``ALERT_HANDOFF``
     - ``handoff_timeout`` >= 3 and (``handoff_timeout`` - 3) x
       ``interval_cycles`` >= ``clk_timeout``

In checks 22 to 24, C is the larger of ``cost[0]`` and ``cost[1]``, L is the
grant latency ``DIDT_LATENCY`` = 2 and N is the number of requesters on a
rail, 2 x ``NUM_CORES`` / ``NUM_RAILS``. The arithmetic is exact, with no
wrap. For example, with 16 requesters, costs of 10, a capacity of 10, a
refill of 3 and ``wait_bound`` = 56, the apply is rejected with
``DIDT_CAPACITY``, and a capacity of 12 makes it legal.

Check 33 is exact as well. At the reset ``interval_cycles`` of 533 and
``clk_timeout`` of 4096, a ``handoff_timeout`` of 11 is legal and 10 is
rejected (8 x 533 = 4264 and 7 x 533 = 3731). The three intervals are those
until the stepped targets are taken (Regulator alert, Timers and faults).

The four margins are compared as signed 8-bit values in checks 4, 5, 27 and
28. Level 2 is never placed below need. With level 1 on need, checks 4, 5
and 27 keep both level-1 margins at or above zero as well, and check 28 does
not apply. With level 1 on Vnet, check 5 does not apply and check 28 keeps
level 1 below the quiet code with its assert below its release. For example,
``l1_ref`` = 1 with ``margin_set[0]`` = -3 and ``margin_rel[0]`` = -1 is
legal, and ``margin_rel[0]`` = 0 or ``margin_set[0]`` = ``margin_rel[0]`` =
-2 is rejected with check 28. Check 29 follows the width of the per-sensor
run count of the Fast path document.

The limits ``base_shift`` <= 15 and ``filt_shift`` <= 7 hold by the width of
their fields and need no check. Every check uses the shadow values, so
``VF_VMEAN`` compares against the new ``interval_cycles``.

V-F table adoption
~~~~~~~~~~~~~~~~~~

The sequencer may take a new V-F table only once the rail's voltage covers
it (Sequencer document, Table changes), so an apply does not copy a table
into the active copy. The active ``VF_TABLE`` words of a rail are the table
in use, and a new table waits in the shadow words until the sequencer adopts
it. Each rail has two flags for this, which firmware cannot read directly.

- ``table_dirty[r]`` is set by every shadow write to a ``VF_TABLE`` word of
  rail r, whatever the value written, and cleared when the rail becomes
  pending.
- At an apply whose checks pass, every rail with ``table_dirty`` set becomes
  pending (``table_pending[r]`` of the register file) instead of taking its
  shadow words, and its dirty flag clears. The other registers are applied as
  usual. A deferred or rejected apply leaves both flags as they are. The
  apply check still covers the whole shadow table, pending rails included.
- While a rail is pending, its shadow words are the table the sequencer will
  adopt. A write to any of them completes with ``apb_pslverr`` and changes
  nothing, so the table adopted is exactly the one committed. Such a write is
  not a shadow write and does not defer an apply. The decision is taken in
  the first access cycle, and a rail that becomes pending at the end of that
  cycle counts as pending.
- When the sequencer adopts in cycle ``a``, it raises ``vfseq_regs_adopt_q[r]``
  in ``a+1`` for one cycle. If the rail is pending in ``a+1``, its 32 shadow
  words are copied into the active copy at the end of that cycle and the
  pending flag falls. An adopt of a rail that is not pending copies nothing,
  which is the case at an adoption of a new fused offset alone and at a
  bring-up with no table pending.

From ``a+2`` the active read-back returns the new table and the rail's
shadow words can be written again. ``table_pending`` in ``RAIL_FLAGS(r)``,
which the sequencer drives, is low from ``a+2`` too. ``table_pending`` in
the status is also high while a fused offset waits for adoption, and it
rises in the third cycle after the tick that makes a rail pending. A rail
whose sequencer is disabled or cannot adopt (the lowest point of the new
table needs more than ``vmax``) stays pending, and its table words cannot be
written until it adopts.

LOCK
~~~~

Writing 1 to ``LOCK`` sets it until reset, and a write of 0 while it is clear
does nothing. Once it is set, every write to ``LOCK``, ``SAFE``,
``VF_TABLE``, ``VF_GUARD``, ``VF_VRANGE``, ``AGB_WINDOW``, ``AGB_TARGET``,
``AGB_BURST`` and ``ALERT_ENABLE`` completes with ``apb_pslverr`` and
changes nothing. The shadow and the active copies of ``SAFE`` (0x0780) are covered, and the supervision
registers from 0x8A00 are not, so firmware can still clear faults and read
the fault log. The droop margins and ``SNS_L1`` are not covered, since they
place the droop response relative to the rail and move no voltage. ``LOCK``
only blocks APB writes, so shadow values written before it was set are still
applied by the next ``COMMIT``.

Commands
~~~~~~~~

A write of 1 to bit i of ``SNS_BAD_CLR(w)`` drives
``regs_snsif_cmd_q.bad_clr[32w + i]`` high for one cycle, the cycle after the
write completes. ``THERM_FAULT_CLR(w)`` drives
``regs_therm_cmd_q.fault_clr`` in the same way.

A write of 1 to bit k of ``SAFE_CORE(c)``, ``SAFE_RAIL(r)`` or ``SAFE_PKG``
drives bit k of ``regs_safe_cmd_q.core_clr[c]``, ``rail_clr[r]`` or
``pkg_clr`` high for one cycle, the cycle after the write completes, like the
other commands. A write with bit 0 set to ``SAFE_LOG_POP`` drives
``regs_safe_cmd_q.log_pop`` in the same way, and a write with bit 0 clear
does nothing. Any write to ``SAFE_LOG_OVERFLOW`` drives
``regs_safe_cmd_q.overflow_clr``, whatever its data. The register file keeps
none of these values itself. ``lm_safe`` clears the record bit, removes the
head of the log or clears the counter at the end of the pulse cycle, and a
clear of a fault whose cause is still present is followed by a new raise and
a new log entry (Supervision document). These writes are not shadow writes
and ``LOCK`` does not cover them.

A write of 1 to bit r of ``DIDT_CLR`` drives
``regs_didt_cmd_q.violation_clr[r]`` high for one cycle, the cycle after the
write completes, and bit 8 + r drives ``regs_didt_cmd_q.worst_clr[r]`` in the
same way. Bits of rails at or above ``NUM_RAILS`` are ignored. A cleared
violation that is still present is set again in the next cycle, so its
``RAIL_FLAGS`` bit is low for one cycle and ``IRQ_STATUS.DIDT_VIOLATION``
is set again by the new rising edge.

Counters
~~~~~~~~

Energy is accumulated in 64 bits per rail and for the package. In the cycle
after each tick (``CYCLE`` = 0) the ``rail_power`` and ``pkg_power`` values on
``pmeter_regs_pub_q``, which are the energies of one interval, are added, and
both halves of each accumulator change together at the end of the cycle with
``CYCLE`` = 1. The accumulators wrap and are cleared only by reset. Reading a
``LO`` word copies the high word of the same accumulator into its own
snapshot, and the matching ``HI`` address returns that snapshot, so reading LO
then HI gives one consistent 64-bit value. ``HI`` returns 0 until its ``LO``
has been read.

``RESID(c)`` counts the cycles in which ``lm_core_throttle`` of core c is not
zero, wraps at 2^32, and is cleared by any write.

``ALERT_TRIPS(r)`` counts the cycles in which ``trip_pulse[r]`` of
``valert_regs_stat_q`` is high, which is once per trip of rail r, re-trips
included. It stops at 0xFFFF and is cleared by any write.

After reset the counters start in the first cycle after reset, the cycle in
which ``CYCLE`` is 0. The throttle outputs are already at the deepest level
while the reset synchronizer still holds the block in reset, but the counters
are held in reset with it and do not count those cycles. The outputs stay at
that level until the reset protection ends, so ``RESID(c)`` read after
bring-up is the number of cycles from the first cycle after reset to the last
protected cycle, plus every cycle in which core c was throttled since.

For each of therm, pmeter, limit and alloc, a busy flag still high in a tick
cycle sets that unit's ``OVERRUN`` bit and ``IRQ_STATUS.OVERRUN``. The done
cycle of a unit is the value of ``CYCLE`` in the first cycle in which its busy
flag is low after being high. ``DONE_CYCLE(u)`` holds the largest done cycle
since reset or since it was last written, and any write clears it.
``lm_agb`` has no overrun bit or done cycle. Its busy flag is high only in
the cycle after each tick, so it cannot overrun with ticks at least two cycles
apart, which every legal ``interval_cycles`` gives, and its done cycle would
always be 1. The done-cycle array has no fifth address (0x0040 is
``SNS_BAD_CLR(0)``). What each unit does at a tick that finds it busy is given
in the Architecture document under Interval pipeline.

Interrupts
~~~~~~~~~~

A source sets its ``IRQ_STATUS`` bit in the cycle after the event is seen at
the input of ``lm_regs``. ``lm_irq`` is a flop of the OR of ``IRQ_STATUS`` and
``IRQ_ENABLE``, so it follows both by one cycle. Edge sources compare each
input bit with its value in the previous cycle, and the previous value is 0
after reset. The one exception is ``blind``, whose previous value is 1 after
reset, because every rail is blind from reset until one of its sensors is
warm. ``SNS_BLIND`` is therefore set when a rail that has left the blind
state becomes blind again, and not by every reset.

.. list-table:: Interrupt sources
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``APPLY_REJECT``
     - an apply is rejected
   * - 1
     - ``APPLY_DONE``
     - an apply is taken
   * - 2
     - ``OVERRUN``
     - any ``OVERRUN`` bit is set
   * - 3
     - ``THERM_WARN``
     - ``warn`` rises on any core
   * - 4
     - ``THERM_HIGH``
     - ``high`` rises on any core
   * - 5
     - ``THERM_CRIT``
     - ``crit`` rises on any core
   * - 6
     - ``THERM_FAULT``
     - ``fault`` rises on any core
   * - 7
     - ``SNS_BAD``
     - ``bad`` rises on any sensor
   * - 8
     - ``SNS_BLIND``
     - ``blind`` rises on any rail
   * - 9
     - ``VR_TIMEOUT``
     - ``vfseq_regs_evt_q.vr_timeout`` is high on any rail
   * - 10
     - ``CLK_TIMEOUT``
     - ``vfseq_regs_evt_q.clk_timeout`` is high on any core
   * - 11
     - ``UNEXPECTED_ACK``
     - ``vr_unexpected_ack`` or ``clk_unexpected_ack`` is high on any element
   * - 12
     - ``ALLOC_INFEASIBLE``
     - alloc ``infeasible`` rises
   * - 13
     - ``TEL_STALE``
     - ``tel_stale`` rises on any rail
   * - 14
     - ``DIDT_VIOLATION``
     - didt ``violation`` rises on any rail
   * - 15
     - ``FAULT``
     - ``safe_regs_stat_q.raise`` is high
   * - 16
     - ``LOG_NOT_EMPTY``
     - ``log_count`` rises from 0
   * - 17
     - ``LOG_OVERFLOW``
     - ``log_drop`` is high
   * - 18
     - ``FAILSAFE``
     - ``core_failsafe`` rises on any core
   * - 19
     - ``ALERT_TRIP``
     - ``trip_pulse`` is high on any rail

``LOG_NOT_EMPTY`` compares ``log_count`` being nonzero with the previous
cycle, so a count that steps from 1 to 2 raises nothing, and a log emptied by
pops raises it again with its next entry. The fail-safe state of a rail or of
the package reaches ``FAILSAFE`` through the cores it forces.

Reset
~~~~~

While ``rst_n`` of ``lm_regs`` is low, ``apb_pready``, ``apb_pslverr``,
``lm_irq``, the tick, the applied flag and every command pulse are low and no
transfer is accepted. Reset returns every shadow and active register to the
reset value in the map, clears ``LOCK``, the pending flag, ``APPLY_STATUS``,
``IRQ_STATUS``, ``IRQ_ENABLE``, ``OVERRUN``, ``DONE_CYCLE``, the table
dirty and pending flags of every rail, the energy
accumulators and snapshots, the residency and trip counters, ``CYCLE`` and
``STAMP``. A transfer cut off by reset has no effect. A transfer whose setup cycle is the
first cycle after reset completes normally, and so does a transfer whose
``apb_psel`` the master still holds after the reset, which the slave takes as
a new transfer and completes two cycles later.

Collisions
~~~~~~~~~~

Only one APB transfer is in flight, so the cases below are the only ones in
which firmware and hardware meet on one register in one cycle.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``IRQ_STATUS`` or ``OVERRUN`` write of 1 completing in the cycle in
       which that source fires
     - the bit stays set
   * - ``RESID(c)`` write completing in a cycle in which core c is throttled
     - the counter becomes 1, otherwise 0
   * - ``ALERT_TRIPS(r)`` write completing in a cycle in which
       ``trip_pulse[r]`` is high
     - the counter becomes 1, otherwise 0
   * - ``DONE_CYCLE(u)`` write completing in the done cycle of unit u
     - the register becomes that done cycle
   * - shadow write completing in the tick cycle of a pending apply, or in
       any of the seven cycles before it
     - the apply is deferred to the next tick with the pending flag set, and
       that write is taken then
   * - ``COMMIT`` written in a tick cycle, with no shadow write in that cycle
       or the seven before it
     - applied at that tick
   * - ``COMMIT`` written in a tick cycle after a shadow write in the last
       eight cycles
     - deferred, applied at the next tick
   * - shadow write or ``COMMIT`` completing in the cycle after a tick
     - waits for the next tick
   * - ``bad_clr`` of a sensor high at ``lm_snsif`` in the cycle of a range
       or stuck fault of that sensor
     - the clear wins and the bad mark is low after that cycle, and the next
       fault sets it again (Fast path, Range and stuck checks)
   * - ``fault_clr`` of a core high at ``lm_therm`` in the cycle in which the
       pass sets that core's fault
     - the set wins and the fault stays set (Thermal intake and power meter,
       Faults)
   * - ``violation_clr[r]`` high at ``lm_didt`` in the cycle in which rail r
       sets its violation flag
     - the set wins and the flag is high after that cycle, and
       ``IRQ_STATUS.DIDT_VIOLATION`` follows the flag's edges as usual
   * - ``worst_clr[r]`` high at ``lm_didt`` in the cycle in which a grant on
       rail r is decided
     - ``worst_wait[r]`` becomes the wait of that grant, otherwise 0
   * - ``LOCK`` set while an apply is pending
     - the apply goes ahead with the shadow values
   * - write to a shadow ``VF_TABLE`` word of rail r whose first access
       cycle or completion cycle is a cycle with ``vfseq_regs_adopt_q[r]``
       high
     - the rail is pending in the first access cycle, so the write completes
       with ``apb_pslverr`` and changes nothing, and the adoption copies the
       words as committed
   * - write to a shadow ``VF_TABLE`` word of rail r whose first access
       cycle is the tick cycle of an apply that makes rail r pending
     - the write completes with ``apb_pslverr`` and changes nothing
   * - shadow ``VF_TABLE`` write completing in the tick cycle of a pending
       apply, or in any of the seven cycles before it
     - the apply is deferred as for any shadow write, the rail stays dirty
       and becomes pending at the next apply that passes
   * - ``core_clr``, ``rail_clr`` or ``pkg_clr`` high at ``lm_safe`` for a
       bit in the cycle in which that bit is raised
     - the raise wins, the bit stays set and the raise is logged
   * - ``log_pop`` high at ``lm_safe`` in a cycle in which a fault is raised
     - the head is removed, and the raised fault is logged as usual
   * - ``log_pop`` high at ``lm_safe`` in the cycle of a log write with the log
       full
     - both take effect, the count stays at 16 and nothing is dropped
   * - log write with the log full and no ``log_pop``
     - the entry is dropped, ``log_overflow`` steps (saturating at 0xFFFF)
       and ``log_drop`` pulses, which sets ``IRQ_STATUS.LOG_OVERFLOW``
   * - ``overflow_clr`` high at ``lm_safe`` in the cycle of a drop
     - ``log_overflow`` becomes 1
   * - energy ``LO`` read in the cycle in which the accumulator changes
     - the read and its snapshot both see the old 64-bit value
