// Flat-port harness around the fast response for the C++ testbench.

module tb_droop_top
  import lm_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  en_block,
    input  logic                                  en_droop,
    input  logic [THROTTLE_W-1:0]                 throttle_l1,
    input  logic [THROTTLE_W-1:0]                 throttle_l2,
    input  logic [           7:0]                 stretch_hold,
    input  logic [   CYCLE_W-1:0]                 ramp_dwell,
    input  logic [ NUM_CORES-1:0][NUM_LEVELS-1:0] set_s1,
    input  logic [ NUM_CORES-1:0][NUM_LEVELS-1:0] hold_s1,
    input  logic [ NUM_RAILS-1:0][NUM_LEVELS-1:0] rail_set_s1,
    input  logic [ NUM_RAILS-1:0][NUM_LEVELS-1:0] rail_hold_s1,
    input  logic                                  snsif_ready,
    input  logic                                  vfseq_ready,
    input  logic [ NUM_CORES-1:0][THROTTLE_W-1:0] therm_level,
    input  logic [ NUM_CORES-1:0][THROTTLE_W-1:0] safe_level,
    input  logic [ NUM_RAILS-1:0][THROTTLE_W-1:0] alert_level,
    output logic [ NUM_CORES-1:0]                 stretch,
    output logic [ NUM_CORES-1:0][THROTTLE_W-1:0] throttle,
    output logic [ NUM_RAILS-1:0]                 rail_droop,
    output logic [ NUM_RAILS-1:0]                 mitig,
    output logic [ NUM_RAILS-1:0]                 rail_stretch,
    output logic [ NUM_RAILS-1:0][   COUNT_W-1:0] l1_events,
    output logic [ NUM_RAILS-1:0][   COUNT_W-1:0] l2_events,
    output logic [ NUM_RAILS-1:0][   COUNT_W-1:0] stretch_cycles,
    output logic [ NUM_RAILS-1:0]                 stat_rail_droop
);

  lm_ctrl_cfg_t   ctrl;
  lm_droop_cfg_t  cfg;
  lm_droop_stat_t stat;

  always_comb begin
    ctrl             = '0;
    ctrl.en_block    = en_block;
    ctrl.en_droop    = en_droop;
    cfg.throttle_l1  = throttle_l1;
    cfg.throttle_l2  = throttle_l2;
    cfg.stretch_hold = stretch_hold;
    cfg.ramp_dwell   = ramp_dwell;
  end

  assign l1_events       = stat.l1_events;
  assign l2_events       = stat.l2_events;
  assign stretch_cycles  = stat.stretch_cycles;
  assign stat_rail_droop = stat.rail_droop;

  lm_droop u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_units_ctrl_q       (ctrl),
      .regs_droop_cfg_q        (cfg),
      .snsif_droop_set_s1      (set_s1),
      .snsif_droop_hold_s1     (hold_s1),
      .snsif_droop_rail_set_s1 (rail_set_s1),
      .snsif_droop_rail_hold_s1(rail_hold_s1),
      .snsif_droop_ready_q     (snsif_ready),
      .vfseq_droop_ready_q     (vfseq_ready),
      .therm_droop_level_q     (therm_level),
      .safe_droop_level_q      (safe_level),
      .valert_droop_level_q    (alert_level),
      .lm_core_stretch         (stretch),
      .lm_core_throttle        (throttle),
      .droop_units_rail_droop_q(rail_droop),
      .droop_agb_mitig_q       (mitig),
      .droop_agb_stretch_q     (rail_stretch),
      .droop_regs_stat_q       (stat)
  );

endmodule
