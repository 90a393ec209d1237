// Flat-port harness around the adaptive guardband for the C++ testbench.

module tb_agb_top
  import lm_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    test_mode,
    input  logic                                    tick,
    input  logic                                    applied,
    input  logic                                    en_block,
    input  logic                                    en_agb,
    input  logic [            7:0]                  window,
    input  logic [AGB_COUNT_W-1:0]                  low_target,
    input  logic [AGB_COUNT_W-1:0]                  high_target,
    input  logic [            3:0]                  step,
    input  logic [            7:0]                  hold,
    input  logic [            7:0]                  quiet_gap,
    input  logic [            7:0]                  residency,
    input  logic [  NUM_RAILS-1:0][    VCODE_W-1:0] guardband,
    input  logic [  NUM_RAILS-1:0][   OFFSET_W-1:0] fuse_min,
    input  logic [  NUM_RAILS-1:0][   OFFSET_W-1:0] fuse_max,
    input  logic [  NUM_RAILS-1:0]                  mitig,
    input  logic [  NUM_RAILS-1:0]                  stretch,
    input  logic [  NUM_RAILS-1:0]                  droop,
    input  logic [  NUM_RAILS-1:0]                  need_droop,
    input  logic [  NUM_RAILS-1:0]                  blind,
    input  logic [  NUM_RAILS-1:0]                  timeout,
    input  logic [  NUM_RAILS-1:0]                  fault,
    input  logic [  NUM_RAILS-1:0]                  safe,
    output logic [  NUM_RAILS-1:0][   OFFSET_W-1:0] offset,
    output logic [  NUM_RAILS-1:0][   OFFSET_W-1:0] stat_offset,
    output logic [  NUM_RAILS-1:0][AGB_COUNT_W-1:0] stat_count,
    output logic [  NUM_RAILS-1:0][AGB_COUNT_W-1:0] stat_steps_up,
    output logic [  NUM_RAILS-1:0][AGB_COUNT_W-1:0] stat_steps_down,
    output logic [  NUM_RAILS-1:0]                  stat_frozen,
    output logic                                    busy
);

  lm_ctrl_cfg_t ctrl;
  lm_agb_cfg_t  cfg;
  lm_agb_stat_t stat;

  always_comb begin
    ctrl            = '0;
    ctrl.en_block   = en_block;
    ctrl.en_agb     = en_agb;
    cfg.window      = window;
    cfg.low_target  = low_target;
    cfg.high_target = high_target;
    cfg.step        = step;
    cfg.hold        = hold;
    cfg.quiet_gap   = quiet_gap;
    cfg.residency   = residency;
  end

  assign stat_offset     = stat.offset;
  assign stat_count      = stat.count;
  assign stat_steps_up   = stat.steps_up;
  assign stat_steps_down = stat.steps_down;
  assign stat_frozen     = stat.frozen;

  lm_agb u_agb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_mode           (test_mode),
      .regs_units_tick_q   (tick),
      .regs_units_applied_q(applied),
      .regs_units_ctrl_q   (ctrl),
      .regs_agb_cfg_q      (cfg),
      .regs_agb_guardband_q(guardband),
      .fuse_lm_agb_min     (fuse_min),
      .fuse_lm_agb_max     (fuse_max),
      .droop_agb_mitig_q   (mitig),
      .droop_agb_stretch_q (stretch),
      .droop_agb_droop_q   (droop),
      .snsif_agb_droop_q   (need_droop),
      .snsif_agb_blind_q   (blind),
      .snsif_agb_timeout_q (timeout),
      .vfseq_agb_fault_q   (fault),
      .safe_agb_hold_q     (safe),
      .agb_vfseq_offset_q  (offset),
      .agb_regs_stat_q     (stat),
      .agb_regs_busy_q     (busy)
  );

endmodule
