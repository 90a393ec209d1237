// Flat-port harness around the sensor intake for the C++ testbench.

module tb_snsif_top
  import lm_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [ NUM_CORES-1:0][  SENSOR_W-1:0] code,
    input  logic                                  en_block,
    input  logic                                  en_droop,
    input  logic [    VOTE_W-1:0]                 vote,
    input  logic [           3:0]                 base_shift,
    input  logic [   CYCLE_W-1:0]                 freeze_max,
    input  logic [   CYCLE_W-1:0]                 warmup,
    input  logic [  SENSOR_W-1:0]                 range_lo,
    input  logic [  SENSOR_W-1:0]                 range_hi,
    input  logic [           7:0]                 range_limit,
    input  logic [   CYCLE_W-1:0]                 stuck_window,
    input  logic [NUM_LEVELS-1:0][   VCODE_W-1:0] margin_set,
    input  logic [NUM_LEVELS-1:0][   VCODE_W-1:0] margin_rel,
    input  logic                                  l1_ref,
    input  logic [   CYCLE_W-1:0]                 l1_window,
    input  logic [ NUM_CORES-1:0]                 sensor_off,
    input  logic [ NUM_RAILS-1:0][   KGAIN_W-1:0] k_gain,
    input  logic [ NUM_RAILS-1:0][  IRGAIN_W-1:0] ir_gain,
    input  logic [ NUM_CORES-1:0]                 bad_clr,
    input  logic [ NUM_RAILS-1:0][  VMODEL_W-1:0] vmodel,
    input  logic [ NUM_RAILS-1:0]                 vmodel_valid,
    input  logic [ NUM_RAILS-1:0][   VCODE_W-1:0] need,
    input  logic [ NUM_RAILS-1:0][     TEL_W-1:0] rail_curr,
    input  logic [ NUM_RAILS-1:0]                 tel_stale,
    input  logic [ NUM_RAILS-1:0]                 vr_fault,
    input  logic [ NUM_RAILS-1:0]                 vr_busy,
    input  logic [ NUM_RAILS-1:0][   VCODE_W-1:0] vr_req,
    input  logic                                  en_pmeter,
    input  logic                                  tick,
    input  logic                                  meter_busy,
    input  logic [ NUM_CORES-1:0][   POWER_W-1:0] core_power,
    input  logic [ NUM_RAILS-1:0][  VMODEL_W-1:0] vmean,
    input  logic [ NUM_RAILS-1:0][OWN_GAIN_W-1:0] own_gain,
    input  logic [ NUM_RAILS-1:0][OWN_DROP_W-1:0] own_worst,
    output logic [ NUM_CORES-1:0][NUM_LEVELS-1:0] set_s1,
    output logic [ NUM_CORES-1:0][NUM_LEVELS-1:0] hold_s1,
    output logic [ NUM_RAILS-1:0][NUM_LEVELS-1:0] rail_set_s1,
    output logic [ NUM_RAILS-1:0][NUM_LEVELS-1:0] rail_hold_s1,
    output logic                                  ready,
    output logic [ NUM_RAILS-1:0][   VCODE_W-1:0] need_out,
    output logic [ NUM_RAILS-1:0]                 timeout,
    output logic [ NUM_RAILS-1:0]                 agb_droop,
    output logic [ NUM_CORES-1:0]                 stat_bad,
    output logic [ NUM_CORES-1:0]                 stat_warm,
    output logic [ NUM_RAILS-1:0]                 stat_blind,
    output logic [ NUM_CORES-1:0][  SENSOR_W+8:0] stat_baseline,
    output logic [ NUM_CORES-1:0][OWN_DROP_W-1:0] stat_own_drop,
    output logic [ NUM_CORES-1:0]                 stat_own_valid
);

  lm_ctrl_cfg_t   ctrl;
  lm_snsif_cfg_t  cfg;
  lm_snsif_cmd_t  cmd;
  lm_pmeter_pub_t pub;
  lm_snsif_stat_t stat;

  always_comb begin
    ctrl             = '0;
    ctrl.en_block    = en_block;
    ctrl.en_droop    = en_droop;
    ctrl.en_pmeter   = en_pmeter;
    cfg.vote         = vote;
    cfg.base_shift   = base_shift;
    cfg.freeze_max   = freeze_max;
    cfg.warmup       = warmup;
    cfg.range_lo     = range_lo;
    cfg.range_hi     = range_hi;
    cfg.range_limit  = range_limit;
    cfg.stuck_window = stuck_window;
    cfg.margin_set   = margin_set;
    cfg.margin_rel   = margin_rel;
    cfg.l1_ref       = l1_ref;
    cfg.l1_window    = l1_window;
    cfg.sensor_off   = sensor_off;
    cfg.k_gain       = k_gain;
    cfg.ir_gain      = ir_gain;
    cfg.own_gain     = own_gain;
    cfg.own_worst    = own_worst;
    cmd.bad_clr      = bad_clr;
    pub              = '0;
    pub.rail_curr    = rail_curr;
    pub.tel_stale    = tel_stale;
    pub.core_power   = core_power;
  end

  assign stat_bad       = stat.bad;
  assign stat_warm      = stat.warm;
  assign stat_blind     = stat.blind;
  assign stat_baseline  = stat.baseline;
  assign stat_own_drop  = stat.own_drop;
  assign stat_own_valid = stat.own_valid;

  lm_snsif u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .test_mode               (1'b0),
      .sns_lm_code             (code),
      .regs_units_ctrl_q       (ctrl),
      .regs_units_tick_q       (tick),
      .regs_snsif_cfg_q        (cfg),
      .regs_snsif_cmd_q        (cmd),
      .vfseq_snsif_vmodel_q    (vmodel),
      .vfseq_snsif_valid_q     (vmodel_valid),
      .vfseq_snsif_need_q      (need),
      .pmeter_snsif_pub_q      (pub),
      .pmeter_snsif_busy_q     (meter_busy),
      .vfseq_snsif_vmean_q     (vmean),
      .vfseq_snsif_fault_q     (vr_fault),
      .vfseq_snsif_busy        (vr_busy),
      .vfseq_snsif_req_q       (vr_req),
      .snsif_droop_set_s1      (set_s1),
      .snsif_droop_hold_s1     (hold_s1),
      .snsif_droop_rail_set_s1 (rail_set_s1),
      .snsif_droop_rail_hold_s1(rail_hold_s1),
      .snsif_droop_ready_q     (ready),
      .snsif_vfseq_need_q      (need_out),
      .snsif_agb_timeout_q     (timeout),
      .snsif_agb_droop_q       (agb_droop),
      .snsif_regs_stat_q       (stat)
  );

endmodule
