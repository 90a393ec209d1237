// Flat-port harness around the supervisor for the C++ testbench.

module tb_safe_top
  import lm_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           en_block,
    input  logic                                           en_safe,
    input  logic                                           tick,
    input  logic [       STAMP_W-1:0]                      stamp,
    input  logic [    THROTTLE_W-1:0]                      failsafe_throttle,
    input  logic [     NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_clr,
    input  logic [     NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_clr,
    input  logic [    SAFE_UNITS-1:0]                      pkg_clr,
    input  logic                                           log_pop,
    input  logic                                           overflow_clr,
    input  logic [     NUM_CORES-1:0]                      sensor_off,
    input  logic [     NUM_CORES-1:0]                      sensor_bad,
    input  logic [     NUM_CORES-1:0]                      therm_fault,
    input  logic [     NUM_CORES-1:0]                      therm_crit,
    input  logic [     NUM_CORES-1:0]                      therm_warn,
    input  logic [     NUM_RAILS-1:0]                      tel_stale,
    input  logic [     NUM_RAILS-1:0]                      vr_timeout_evt,
    input  logic [     NUM_CORES-1:0]                      clk_timeout_evt,
    input  logic [     NUM_RAILS-1:0]                      vr_ack_evt,
    input  logic [     NUM_CORES-1:0]                      clk_ack_evt,
    input  logic [     NUM_RAILS-1:0]                      vr_fault,
    input  logic [     NUM_CORES-1:0]                      clk_fault,
    input  logic [     NUM_RAILS-1:0]                      didt_flag,
    input  logic [     NUM_RAILS-1:0]                      alert_stuck,
    input  logic [     NUM_RAILS-1:0]                      alert_handoff,
    input  logic [    SAFE_UNITS-1:0]                      busy,
    output logic [     NUM_CORES-1:0][     THROTTLE_W-1:0] droop_level,
    output logic [     NUM_CORES-1:0]                      vfseq_force,
    output logic [     NUM_RAILS-1:0]                      vfseq_rail,
    output logic [     NUM_RAILS-1:0]                      agb_hold,
    output logic [     NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_fault,
    output logic [     NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_fault,
    output logic [    SAFE_UNITS-1:0]                      pkg_fault,
    output logic [     NUM_CORES-1:0]                      core_failsafe,
    output logic [     NUM_RAILS-1:0]                      rail_failsafe,
    output logic                                           pkg_failsafe,
    output logic                                           raise,
    output logic [       STAMP_W-1:0]                      head_stamp,
    output logic [  FAULT_CODE_W-1:0]                      head_code,
    output logic [ FAULT_INDEX_W-1:0]                      head_index,
    output logic [   LOG_COUNT_W-1:0]                      log_count,
    output logic [LOG_OVERFLOW_W-1:0]                      log_overflow,
    output logic                                           log_drop
);

  lm_ctrl_cfg_t  ctrl;
  lm_safe_cfg_t  cfg;
  lm_safe_cmd_t  cmd;
  lm_therm_pub_t therm;
  lm_vfseq_evt_t evt;
  lm_safe_stat_t stat;

  // Warn and high follow an input of their own and the timeout events are
  // driven, so a read of the wrong field shows up as a mismatch.
  always_comb begin
    ctrl                   = '0;
    ctrl.en_block          = en_block;
    ctrl.en_safe           = en_safe;
    ctrl.en_droop          = 1'b1;
    ctrl.interval_cycles   = CYCLE_W'(INTERVAL_CYCLES_RESET);
    cfg                    = '0;
    cfg.failsafe_throttle  = failsafe_throttle;
    cfg.failsafe_ratio     = RATIO_W'(40);
    cfg.failsafe_vcode     = VCODE_W'(180);
    cmd.core_clr           = core_clr;
    cmd.rail_clr           = rail_clr;
    cmd.pkg_clr            = pkg_clr;
    cmd.log_pop            = log_pop;
    cmd.overflow_clr       = overflow_clr;
    therm                  = '0;
    therm.fault            = therm_fault;
    therm.crit             = therm_crit;
    therm.warn             = therm_warn;
    therm.high             = therm_warn;
    evt.vr_timeout         = vr_timeout_evt;
    evt.clk_timeout        = clk_timeout_evt;
    evt.vr_unexpected_ack  = vr_ack_evt;
    evt.clk_unexpected_ack = clk_ack_evt;
  end

  lm_safe u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_units_tick_q     (tick),
      .regs_units_stamp_q    (stamp),
      .regs_units_ctrl_q     (ctrl),
      .regs_units_safe_cfg_q (cfg),
      .regs_safe_cmd_q       (cmd),
      .regs_safe_sensor_off_q(sensor_off),
      .snsif_safe_bad_q      (sensor_bad),
      .therm_safe_pub_q      (therm),
      .pmeter_safe_stale_q   (tel_stale),
      .vfseq_safe_evt_q      (evt),
      .vfseq_safe_vr_fault_q (vr_fault),
      .vfseq_safe_clk_fault_q(clk_fault),
      .didt_safe_flag_q      (didt_flag),
      .valert_safe_stuck_q   (alert_stuck),
      .valert_safe_handoff_q (alert_handoff),
      .therm_safe_busy_q     (busy[0]),
      .pmeter_safe_busy_q    (busy[1]),
      .limit_safe_busy_q     (busy[2]),
      .alloc_safe_busy_q     (busy[3]),
      .agb_safe_busy_q       (busy[4]),
      .safe_droop_level_q    (droop_level),
      .safe_vfseq_force_q    (vfseq_force),
      .safe_vfseq_rail_q     (vfseq_rail),
      .safe_agb_hold_q       (agb_hold),
      .safe_regs_stat_q      (stat)
  );

  assign core_fault    = stat.core_fault;
  assign rail_fault    = stat.rail_fault;
  assign pkg_fault     = stat.pkg_fault;
  assign core_failsafe = stat.core_failsafe;
  assign rail_failsafe = stat.rail_failsafe;
  assign pkg_failsafe  = stat.pkg_failsafe;
  assign raise         = stat.raise;
  assign head_stamp    = stat.log_head.stamp;
  assign head_code     = stat.log_head.code;
  assign head_index    = stat.log_head.index;
  assign log_count     = stat.log_count;
  assign log_overflow  = stat.log_overflow;
  assign log_drop      = stat.log_drop;

endmodule
