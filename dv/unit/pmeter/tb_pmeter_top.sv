// Flat-port harness around the power meter for the C++ testbench.

module tb_pmeter_top
  import lm_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 test_mode,
    input  logic                                                 tick,
    input  logic                                                 en_block,
    input  logic                                                 en_pmeter,
    input  logic                                                 en_cal,
    input  logic [             NUM_EVENTS-1:0][      COEF_W-1:0] coef,
    input  logic [LEAK_POINTS*LEAK_POINTS-1:0][      LEAK_W-1:0] leak,
    input  logic [                        4:0]                   dyn_shift,
    input  logic [              NUM_RAILS-1:0][      GAIN_W-1:0] gain_init,
    input  logic [              NUM_RAILS-1:0][VLAW_SLOPE_W-1:0] vlaw_slope,
    input  logic [              NUM_RAILS-1:0][     VCODE_W-1:0] vlaw_vref,
    input  logic [                        3:0]                   cal_log2,
    input  logic [                        3:0]                   cal_step_shift,
    input  logic [                        7:0]                   tel_timeout,
    output logic                                                 act_snap,
    output logic [            EVENT_IDX_W-1:0]                   act_idx,
    input  logic [              NUM_CORES-1:0][       ACT_W-1:0] act_count,
    input  logic [              NUM_RAILS-1:0]                   tel_valid,
    input  logic [              NUM_RAILS-1:0][       TEL_W-1:0] tel_volt,
    input  logic [              NUM_RAILS-1:0][       TEL_W-1:0] tel_curr,
    input  logic [              NUM_RAILS-1:0][    VMODEL_W-1:0] vmean,
    input  logic [              NUM_CORES-1:0][      TEMP_W-1:0] temp,
    output logic [              NUM_CORES-1:0][     POWER_W-1:0] core_power,
    output logic [              NUM_RAILS-1:0][     POWER_W-1:0] rail_power,
    output logic [                POWER_W-1:0]                   pkg_power,
    output logic [              NUM_RAILS-1:0][       TEL_W-1:0] rail_curr,
    output logic [              NUM_RAILS-1:0]                   tel_stale,
    output logic [              NUM_RAILS-1:0][      GAIN_W-1:0] gain,
    output logic                                                 busy
);

  lm_ctrl_cfg_t   ctrl;
  lm_pmeter_cfg_t cfg;
  lm_therm_pub_t  therm_pub;
  lm_pmeter_pub_t pub;

  always_comb begin
    ctrl               = '0;
    ctrl.en_block      = en_block;
    ctrl.en_pmeter     = en_pmeter;
    ctrl.en_cal        = en_cal;
    cfg.coef           = coef;
    cfg.leak           = leak;
    cfg.dyn_shift      = dyn_shift;
    cfg.gain_init      = gain_init;
    cfg.vlaw_slope     = vlaw_slope;
    cfg.vlaw_vref      = vlaw_vref;
    cfg.cal_log2       = cal_log2;
    cfg.cal_step_shift = cal_step_shift;
    cfg.tel_timeout    = tel_timeout;
    therm_pub          = '0;
    therm_pub.temp     = temp;
  end

  assign core_power = pub.core_power;
  assign rail_power = pub.rail_power;
  assign pkg_power  = pub.pkg_power;
  assign rail_curr  = pub.rail_curr;
  assign tel_stale  = pub.tel_stale;
  assign gain       = pub.gain;

  lm_pmeter u_pmeter (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_mode           (test_mode),
      .regs_units_tick_q   (tick),
      .regs_units_ctrl_q   (ctrl),
      .regs_pmeter_cfg_q   (cfg),
      .lm_core_act_snap    (act_snap),
      .lm_core_act_idx     (act_idx),
      .core_lm_act_count   (act_count),
      .vr_lm_tel_valid     (tel_valid),
      .vr_lm_tel_volt      (tel_volt),
      .vr_lm_tel_curr      (tel_curr),
      .vfseq_pmeter_vmean_q(vmean),
      .therm_pmeter_pub_q  (therm_pub),
      .pmeter_units_pub_q  (pub),
      .pmeter_regs_busy_q  (busy)
  );

endmodule
