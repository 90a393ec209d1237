// Flat-port harness around the regulator alert unit for the C++ testbench.

module tb_valert_top
  import lm_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      tick,
    input  logic                                      en_block,
    input  logic                                      en_vfseq,
    input  logic [     NUM_RAILS-1:0]                 enable,
    input  logic [ALERT_FILTER_W-1:0]                 filter,
    input  logic [    THROTTLE_W-1:0]                 level,
    input  logic [       RATIO_W-1:0]                 step,
    input  logic [  ALERT_HOLD_W-1:0]                 hold,
    input  logic [ ALERT_TIMER_W-1:0]                 stuck_timeout,
    input  logic [ ALERT_TIMER_W-1:0]                 handoff_timeout,
    input  logic [     NUM_RAILS-1:0]                 alert,
    input  logic [     NUM_RAILS-1:0][   RATIO_W-1:0] lo,
    input  logic [     NUM_CORES-1:0][   RATIO_W-1:0] ratio,
    input  logic [     NUM_CORES-1:0]                 clk_busy,
    input  logic [     NUM_CORES-1:0]                 clk_fault,
    input  logic                                      boot_done,
    input  logic [     NUM_RAILS-1:0]                 safe_rail,
    output logic [     NUM_RAILS-1:0][THROTTLE_W-1:0] level_out,
    output logic [     NUM_RAILS-1:0]                 hold_out,
    output logic [     NUM_RAILS-1:0]                 pub_reload,
    output logic [     NUM_RAILS-1:0]                 pub_freeze,
    output logic [     NUM_RAILS-1:0][   RATIO_W-1:0] pub_ceiling,
    output logic [     NUM_CORES-1:0][   RATIO_W-1:0] pub_cap,
    output logic [     NUM_RAILS-1:0]                 stuck,
    output logic [     NUM_RAILS-1:0]                 handoff,
    output logic [     NUM_RAILS-1:0]                 stat_alert,
    output logic [     NUM_RAILS-1:0]                 stat_filtered,
    output logic [     NUM_RAILS-1:0]                 stat_trip,
    output logic [     NUM_RAILS-1:0]                 stat_hold,
    output logic [     NUM_RAILS-1:0]                 stat_trip_pulse
);

  lm_ctrl_cfg_t    ctrl;
  lm_valert_cfg_t  cfg;
  lm_vfseq_stat_t  vfseq_stat;
  lm_valert_pub_t  pub;
  lm_valert_stat_t stat;

  always_comb begin
    ctrl                 = '0;
    ctrl.en_block        = en_block;
    ctrl.en_vfseq        = en_vfseq;
    cfg.enable           = enable;
    cfg.filter           = filter;
    cfg.level            = level;
    cfg.step             = step;
    cfg.hold             = hold;
    cfg.stuck_timeout    = stuck_timeout;
    cfg.handoff_timeout  = handoff_timeout;
    vfseq_stat           = '0;
    vfseq_stat.ratio     = ratio;
    vfseq_stat.clk_busy  = clk_busy;
    vfseq_stat.clk_fault = clk_fault;
    vfseq_stat.boot_done = boot_done;
  end

  assign pub_reload      = pub.reload;
  assign pub_freeze      = pub.freeze;
  assign pub_ceiling     = pub.ceiling;
  assign pub_cap         = pub.cap;
  assign stat_alert      = stat.alert;
  assign stat_filtered   = stat.filtered;
  assign stat_trip       = stat.trip;
  assign stat_hold       = stat.hold;
  assign stat_trip_pulse = stat.trip_pulse;

  lm_valert u_valert (
      .clk                  (clk),
      .rst_n                (rst_n),
      .vr_lm_alert          (alert),
      .regs_units_tick_q    (tick),
      .regs_units_ctrl_q    (ctrl),
      .regs_valert_cfg_q    (cfg),
      .regs_valert_lo_q     (lo),
      .vfseq_valert_stat_q  (vfseq_stat),
      .safe_valert_rail_q   (safe_rail),
      .valert_droop_level_q (level_out),
      .valert_vfseq_hold_q  (hold_out),
      .valert_units_pub_q   (pub),
      .valert_safe_stuck_q  (stuck),
      .valert_safe_handoff_q(handoff),
      .valert_regs_stat_q   (stat)
  );

endmodule
