// Assertions on the budget allocator, bound into lm_alloc.

module lm_alloc_chk
  import lm_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       regs_units_tick_q,
    input logic          [NUM_CORES-1:0][RATIO_W-1:0] floor,
    input logic          [NUM_CORES-1:0][RATIO_W-1:0] cap,
    input logic          [NUM_CORES-1:0][RATIO_W-1:0] alert_cap,
    input logic          [ BUDGET_W-1:0]              budget,
    input lm_alloc_pub_t                              alloc_units_pub_q,
    input logic                                       alloc_regs_busy_q,
    input logic                                       pass_start,
    input logic                                       enable,
    input logic          [NUM_CORES-1:0][RATIO_W-1:0] target_q,
    input logic          [ BUDGET_W-1:0]              result_sum_q,
    input logic                                       infeasible_q
);

  logic pass_seen_q;
  logic pass_enabled_q;
  logic [BUDGET_W-1:0] target_sum;
  logic [NUM_CORES-1:0][RATIO_W-1:0] upper;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      upper[c] = (alert_cap[c] < cap[c]) ? alert_cap[c] : cap[c];
    end
  end

  // PASS MODE
  // Targets after a reset come from no pass, so their bounds are not checked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_seen_q    <= 1'b0;
      pass_enabled_q <= 1'b0;
    end else if (pass_start) begin
      pass_seen_q    <= 1'b1;
      pass_enabled_q <= enable;
    end
  end

  always_comb begin
    target_sum = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      target_sum = target_sum + BUDGET_W'(target_q[c]);
    end
  end

  // PASS TIMING
  // Unit testbenches that drive early ticks on purpose run with +lm_early_ticks.
  logic early_ticks;

  initial early_ticks = $test$plusargs("lm_early_ticks");

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || early_ticks)
    regs_units_tick_q |-> !alloc_regs_busy_q);

  a_busy_after_tick :
  assert property (@(posedge clk) disable iff (!rst_n) regs_units_tick_q |=> alloc_regs_busy_q);

  a_overrun_holds_pub :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_units_tick_q && alloc_regs_busy_q |=> $stable(
      alloc_units_pub_q
  ));

  a_pub_only_at_tick :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      regs_units_tick_q
  ) |-> $stable(
      alloc_units_pub_q
  ));

  // RESULT
  // A pass cut short by a tick leaves part of its targets written, so the
  // result is checked at the ticks that end a complete pass.
  a_sum_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_units_tick_q && !alloc_regs_busy_q |-> result_sum_q == target_sum);

  a_sum_in_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_units_tick_q && !alloc_regs_busy_q && pass_enabled_q && !infeasible_q
      |-> result_sum_q <= budget);

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    a_target_bounds :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_units_tick_q && !alloc_regs_busy_q && pass_seen_q |-> target_q[c] <= upper[c]
        && (target_q[c] >= floor[c] || target_q[c] == upper[c]));

    a_alert_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_units_tick_q && !alloc_regs_busy_q && pass_seen_q |-> target_q[c] <= alert_cap[c]);
  end

  // COVER POINTS
  logic at_floor;
  logic at_cap;
  logic alert_below_floor;

  always_comb begin
    at_floor = 1'b0;
    at_cap = 1'b0;
    alert_below_floor = 1'b0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (floor[c] < upper[c] && target_q[c] == floor[c]) begin
        at_floor = 1'b1;
      end
      if (floor[c] < upper[c] && target_q[c] == upper[c]) begin
        at_cap = 1'b1;
      end
      if (alert_cap[c] < floor[c] && alert_cap[c] < cap[c] && target_q[c] == alert_cap[c]) begin
        alert_below_floor = 1'b1;
      end
    end
  end

  c_infeasible :
  cover property (@(posedge clk) disable iff (!rst_n) enable && infeasible_q);

  c_tick_busy :
  cover property (@(posedge clk) disable iff (!rst_n) regs_units_tick_q && alloc_regs_busy_q);

  c_floor_and_cap :
  cover property (@(posedge clk) disable iff (!rst_n) enable && !alloc_regs_busy_q && at_floor && at_cap);

  c_alert_below_floor :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_units_tick_q && !alloc_regs_busy_q && pass_enabled_q && alert_below_floor);

endmodule
