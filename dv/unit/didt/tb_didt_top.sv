// Flat-port harness around the di/dt wake scheduler for the C++ testbench.

module tb_didt_top
  import lm_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               en_block,
    input  logic                               en_didt,
    input  logic [  TOKEN_W-1:0]               capacity,
    input  logic [  TOKEN_W-1:0]               refill,
    input  logic [  TOKEN_W-1:0]               cost_vector,
    input  logic [  TOKEN_W-1:0]               cost_matrix,
    input  logic [   WAIT_W-1:0]               wait_bound,
    input  logic [NUM_RAILS-1:0]               violation_clr,
    input  logic [NUM_RAILS-1:0]               worst_clr,
    input  logic [NUM_CORES-1:0][NUM_WAKE-1:0] wake_req,
    output logic [NUM_CORES-1:0][NUM_WAKE-1:0] wake_gnt,
    output logic [NUM_RAILS-1:0][ TOKEN_W-1:0] tokens,
    output logic [NUM_RAILS-1:0][  WAIT_W-1:0] worst_wait,
    output logic [NUM_RAILS-1:0][ COUNT_W-1:0] grants,
    output logic [NUM_RAILS-1:0]               violation,
    output logic [NUM_RAILS-1:0]               violation_pulse
);

  lm_ctrl_cfg_t  ctrl;
  lm_didt_cfg_t  cfg;
  lm_didt_cmd_t  cmd;
  lm_didt_stat_t stat;

  always_comb begin
    ctrl              = '0;
    ctrl.en_block     = en_block;
    ctrl.en_didt      = en_didt;
    cfg.capacity      = capacity;
    cfg.refill        = refill;
    cfg.cost[0]       = cost_vector;
    cfg.cost[1]       = cost_matrix;
    cfg.wait_bound    = wait_bound;
    cmd.violation_clr = violation_clr;
    cmd.worst_clr     = worst_clr;
  end

  assign tokens     = stat.tokens;
  assign worst_wait = stat.worst_wait;
  assign grants     = stat.grants;
  assign violation  = stat.violation;

  lm_didt u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_units_ctrl_q    (ctrl),
      .regs_didt_cfg_q      (cfg),
      .regs_didt_cmd_q      (cmd),
      .core_lm_wake_req     (wake_req),
      .lm_core_wake_gnt     (wake_gnt),
      .didt_regs_stat_q     (stat),
      .didt_safe_violation_q(violation_pulse)
  );

endmodule
