// Flat-port harness around the thermal intake for the C++ testbench.

module tb_therm_top
  import lm_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  test_mode,
    input  logic [ NUM_CORES-1:0][   THERM_W-1:0] therm_lm_code,
    input  logic                                  tick,
    input  logic                                  en_block,
    input  logic                                  en_therm,
    input  logic [           2:0]                 filt_shift,
    input  logic [   THERM_W-1:0]                 warn_set,
    input  logic [   THERM_W-1:0]                 warn_clr,
    input  logic [   THERM_W-1:0]                 high_set,
    input  logic [   THERM_W-1:0]                 high_clr,
    input  logic [   THERM_W-1:0]                 crit_set,
    input  logic [   THERM_W-1:0]                 crit_clr,
    input  logic [   THERM_W-1:0]                 range_lo,
    input  logic [   THERM_W-1:0]                 range_hi,
    input  logic [   CYCLE_W-1:0]                 stuck_intervals,
    input  logic [THROTTLE_W-1:0]                 emerg_throttle,
    input  logic [ NUM_CORES-1:0]                 fault_clr,
    output logic [ NUM_CORES-1:0][    TEMP_W-1:0] pub_temp,
    output logic [ NUM_CORES-1:0]                 pub_warn,
    output logic [ NUM_CORES-1:0]                 pub_high,
    output logic [ NUM_CORES-1:0]                 pub_crit,
    output logic [ NUM_CORES-1:0]                 pub_fault,
    output logic [ NUM_CORES-1:0][THROTTLE_W-1:0] level,
    output logic [ NUM_CORES-1:0]                 force_fs,
    output logic                                  busy
);

  lm_ctrl_cfg_t  ctrl;
  lm_therm_cfg_t cfg;
  lm_therm_cmd_t cmd;
  lm_therm_pub_t pub;

  always_comb begin
    ctrl                = '0;
    ctrl.en_block       = en_block;
    ctrl.en_therm       = en_therm;
    cfg.filt_shift      = filt_shift;
    cfg.warn_set        = warn_set;
    cfg.warn_clr        = warn_clr;
    cfg.high_set        = high_set;
    cfg.high_clr        = high_clr;
    cfg.crit_set        = crit_set;
    cfg.crit_clr        = crit_clr;
    cfg.range_lo        = range_lo;
    cfg.range_hi        = range_hi;
    cfg.stuck_intervals = stuck_intervals;
    cfg.emerg_throttle  = emerg_throttle;
    cmd.fault_clr       = fault_clr;
  end

  assign pub_temp  = pub.temp;
  assign pub_warn  = pub.warn;
  assign pub_high  = pub.high;
  assign pub_crit  = pub.crit;
  assign pub_fault = pub.fault;

  lm_therm u_therm (
      .clk                (clk),
      .rst_n              (rst_n),
      .test_mode          (test_mode),
      .therm_lm_code      (therm_lm_code),
      .regs_units_tick_q  (tick),
      .regs_units_ctrl_q  (ctrl),
      .regs_therm_cfg_q   (cfg),
      .regs_therm_cmd_q   (cmd),
      .therm_units_pub_q  (pub),
      .therm_droop_level_q(level),
      .therm_vfseq_force_q(force_fs),
      .therm_regs_busy_q  (busy)
  );

endmodule
