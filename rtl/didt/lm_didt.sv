// Di/dt wake scheduler that grants vector and matrix unit wakes per rail from a token bucket.

module lm_didt
  import lm_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  lm_ctrl_cfg_t                                regs_units_ctrl_q,
    input  lm_didt_cfg_t                                regs_didt_cfg_q,
    input  lm_didt_cmd_t                                regs_didt_cmd_q,
    input  logic          [NUM_CORES-1:0][NUM_WAKE-1:0] core_lm_wake_req,
    output logic          [NUM_CORES-1:0][NUM_WAKE-1:0] lm_core_wake_gnt,
    output lm_didt_stat_t                               didt_regs_stat_q,
    output logic          [NUM_RAILS-1:0]               didt_safe_violation_q
);

  logic didt_en;

  assign didt_en = regs_units_ctrl_q.en_block && regs_units_ctrl_q.en_didt;

  // REQUESTER ORDER
  // Requester 2c + k of a rail is wake kind k of the rail's core c.
  logic [NUM_RAILS-1:0][WAKE_PER_RAIL-1:0] rail_req;
  logic [NUM_RAILS-1:0][WAKE_PER_RAIL-1:0] rail_gnt;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      for (int unsigned c = 0; c < CORES_PER_RAIL; c++) begin
        for (int unsigned k = 0; k < NUM_WAKE; k++) begin
          rail_req[r][c*NUM_WAKE+k]               = core_lm_wake_req[r*CORES_PER_RAIL+c][k];
          lm_core_wake_gnt[r*CORES_PER_RAIL+c][k] = rail_gnt[r][c*NUM_WAKE+k];
        end
      end
    end
  end

  // RAILS
  logic [NUM_RAILS-1:0][TOKEN_W-1:0] tokens_q;
  logic [NUM_RAILS-1:0][ WAIT_W-1:0] worst_wait_q;
  logic [NUM_RAILS-1:0][COUNT_W-1:0] grants_q;
  logic [NUM_RAILS-1:0]              violation_q;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_rail
    lm_didt_rail u_rail (
        .clk             (clk),
        .rst_n           (rst_n),
        .didt_en         (didt_en),
        .cfg             (regs_didt_cfg_q),
        .violation_clr   (regs_didt_cmd_q.violation_clr[r]),
        .worst_clr       (regs_didt_cmd_q.worst_clr[r]),
        .core_lm_wake_req(rail_req[r]),
        .lm_core_wake_gnt(rail_gnt[r]),
        .tokens_q        (tokens_q[r]),
        .worst_wait_q    (worst_wait_q[r]),
        .grants_q        (grants_q[r]),
        .violation_q     (violation_q[r]),
        .violation_set_q (didt_safe_violation_q[r])
    );
  end

  // STATUS
  assign didt_regs_stat_q.tokens     = tokens_q;
  assign didt_regs_stat_q.worst_wait = worst_wait_q;
  assign didt_regs_stat_q.grants     = grants_q;
  assign didt_regs_stat_q.violation  = violation_q;

endmodule
