// Assertions for the thermal intake.

module lm_therm_chk
  import lm_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic          [ NUM_CORES-1:0][   THERM_W-1:0] therm_lm_code,
    input logic                                           regs_units_tick_q,
    input lm_ctrl_cfg_t                                   regs_units_ctrl_q,
    input logic          [   THERM_W-1:0]                 crit_set,
    input logic          [   THERM_W-1:0]                 crit_clr,
    input logic          [THROTTLE_W-1:0]                 emerg_throttle,
    input lm_therm_cmd_t                                  regs_therm_cmd_q,
    input lm_therm_pub_t                                  therm_units_pub_q,
    input logic          [ NUM_CORES-1:0][THROTTLE_W-1:0] therm_droop_level_q,
    input logic          [ NUM_CORES-1:0]                 therm_vfseq_force_q,
    input logic                                           therm_regs_busy_q,
    input logic          [ NUM_CORES-1:0]                 crit_q,
    input logic          [ NUM_CORES-1:0]                 fault_q,
    input logic          [ NUM_CORES-1:0]                 fault_set
);

  logic enable;

  assign enable = regs_units_ctrl_q.en_block && regs_units_ctrl_q.en_therm;

  // INTERVAL PASS
  // Unit testbenches that drive early ticks on purpose run with +lm_early_ticks.
  logic early_ticks;

  initial early_ticks = $test$plusargs("lm_early_ticks");

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || early_ticks)
    regs_units_tick_q |-> !therm_regs_busy_q);

  a_busy_after_tick :
  assert property (@(posedge clk) disable iff (!rst_n) regs_units_tick_q |=> therm_regs_busy_q);

  a_overrun_holds_pub :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_units_tick_q && therm_regs_busy_q |=> $stable(
      therm_units_pub_q
  ));

  a_pub_only_at_tick :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_units_tick_q |=> $stable(
      therm_units_pub_q
  ));

  // DISABLED
  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !enable |=> crit_q == '0 && fault_q == '0 && therm_droop_level_q == '0
        && therm_vfseq_force_q == '0);

  // CRITICAL LATENCY
  logic [NUM_CORES-1:0] code_above_set;
  logic [NUM_CORES-1:0] code_below_clr;
  logic [NUM_CORES-1:0][THROTTLE_W-1:0] level_expected;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      code_above_set[c] = therm_lm_code[c] >= crit_set;
      code_below_clr[c] = therm_lm_code[c] < crit_clr && !code_above_set[c];
      level_expected[c] = crit_q[c] ? emerg_throttle : '0;
    end
  end

  a_crit_raise :
  assert property (@(posedge clk) disable iff (!rst_n)
    enable && !regs_units_tick_q && code_above_set != '0
    |-> ##2 (crit_q & $past(
      code_above_set, 2
  )) == $past(
      code_above_set, 2
  ));

  a_crit_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    enable && !regs_units_tick_q && code_below_clr != '0
    |-> ##2 (crit_q & $past(
      code_below_clr, 2
  )) == '0);

  // The level is registered with the throttle setting of the cycle before.
  a_level_follows_crit :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      emerg_throttle
  ) |-> therm_droop_level_q == level_expected);

  a_force_follows_flags :
  assert property (@(posedge clk) disable iff (!rst_n) therm_vfseq_force_q == (crit_q | fault_q));

  // FAULTS
  a_fault_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fault_q & regs_therm_cmd_q.fault_clr & ~fault_set) != '0
    |=> (fault_q & $past(
      fault_q & regs_therm_cmd_q.fault_clr & ~fault_set
  )) == '0);

  a_fault_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) enable |=> (fault_q & $past(
      fault_q & ~regs_therm_cmd_q.fault_clr
  )) == $past(
      fault_q & ~regs_therm_cmd_q.fault_clr
  ));

  // COVER POINTS
  c_critical :
  cover property (@(posedge clk) disable iff (!rst_n) crit_q != '0);

  c_fault :
  cover property (@(posedge clk) disable iff (!rst_n) fault_set != '0);

  c_force :
  cover property (@(posedge clk) disable iff (!rst_n) therm_vfseq_force_q != '0);

  c_tick_busy :
  cover property (@(posedge clk) disable iff (!rst_n) regs_units_tick_q && therm_regs_busy_q);

endmodule
