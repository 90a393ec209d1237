// Assertions on the supervisor records, fail-safe outputs and fault log.

module lm_safe_chk
  import lm_pkg::*;
(
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      safe_en,
    input lm_safe_cfg_t                                              regs_units_safe_cfg_q,
    input lm_safe_cmd_t                                              regs_safe_cmd_q,
    input logic            [       STAMP_W-1:0]                      regs_units_stamp_q,
    input logic            [     NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_cause,
    input logic            [     NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_cause,
    input logic            [    SAFE_UNITS-1:0]                      pkg_cause,
    input logic            [     NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_fault_q,
    input logic            [     NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_fault_q,
    input logic            [    SAFE_UNITS-1:0]                      pkg_fault_q,
    input logic                                                      raise_q,
    input logic            [     NUM_CORES-1:0]                      core_failsafe_q,
    input logic            [     NUM_RAILS-1:0]                      rail_failsafe_q,
    input logic                                                      pkg_failsafe_q,
    input logic            [     NUM_CORES-1:0][     THROTTLE_W-1:0] core_level_q,
    input logic                                                      pick_valid_q,
    input logic            [  FAULT_CODE_W-1:0]                      pick_code_q,
    input logic            [ FAULT_INDEX_W-1:0]                      pick_index_q,
    input lm_fault_entry_t                                           log_head_q,
    input logic            [   LOG_COUNT_W-1:0]                      log_count_q,
    input logic            [LOG_OVERFLOW_W-1:0]                      log_overflow_q,
    input logic                                                      log_drop_q
);

  localparam logic [LOG_COUNT_W-1:0] LOG_FULL = LOG_COUNT_W'(LOG_DEPTH);

  // HISTORY
  logic past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // LOG EXPECTATION
  logic            write_now;
  logic            drop_now;
  logic            shift_now;
  lm_fault_entry_t write_entry;

  assign write_now         = safe_en && pick_valid_q && (log_count_q != LOG_FULL || regs_safe_cmd_q.log_pop);
  assign drop_now = safe_en && pick_valid_q && log_count_q == LOG_FULL && !regs_safe_cmd_q.log_pop;
  assign shift_now = regs_safe_cmd_q.log_pop && log_count_q != '0;
  assign write_entry.stamp = regs_units_stamp_q;
  assign write_entry.code = pick_code_q;
  assign write_entry.index = pick_index_q;

  logic                                 write_past_q;
  logic                                 drop_past_q;
  logic                                 shift_past_q;
  logic                                 clr_past_q;
  logic            [   LOG_COUNT_W-1:0] count_past_q;
  logic            [LOG_OVERFLOW_W-1:0] overflow_past_q;
  lm_fault_entry_t                      head_past_q;
  lm_fault_entry_t                      entry_past_q;

  always_ff @(posedge clk) begin
    write_past_q    <= write_now;
    drop_past_q     <= drop_now;
    shift_past_q    <= shift_now;
    clr_past_q      <= regs_safe_cmd_q.overflow_clr;
    count_past_q    <= log_count_q;
    overflow_past_q <= log_overflow_q;
    head_past_q     <= log_head_q;
    entry_past_q    <= write_entry;
  end

  // LOG COUNT
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) log_count_q <= LOG_FULL);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q |-> log_count_q == count_past_q + LOG_COUNT_W'(write_past_q)
          - LOG_COUNT_W'(shift_past_q));

  a_write_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid_q |-> pick_code_q >= FAULT_OVERRUN && pick_code_q <= FAULT_HANDOFF);

  // DROP AND OVERFLOW
  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> log_drop_q == drop_past_q);

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_now |-> log_count_q == LOG_FULL && !regs_safe_cmd_q.log_pop);

  a_overflow_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && drop_past_q && !clr_past_q && overflow_past_q != '1
      |-> log_overflow_q == overflow_past_q + 1'b1);

  a_overflow_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && overflow_past_q == '1 && !clr_past_q |-> log_overflow_q == '1);

  a_overflow_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && clr_past_q |-> log_overflow_q == (drop_past_q ? 1 : 0));

  a_overflow_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && !drop_past_q && !clr_past_q |-> log_overflow_q == overflow_past_q);

  // HEAD
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && !shift_past_q && !(write_past_q && count_past_q == '0)
      |-> log_head_q == head_past_q);

  a_head_first_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && write_past_q && count_past_q == '0 |-> log_head_q == entry_past_q);

  a_head_empty :
  assert property (@(posedge clk) disable iff (!rst_n) log_count_q == '0 |-> log_head_q == '0);

  // LOG ORDER
  // A ring of the accepted entries, so every pop must show the next one
  // written, with none lost, repeated or reordered.
  localparam int unsigned SLOT_W = $clog2(LOG_DEPTH);

  lm_fault_entry_t [  LOG_DEPTH-1:0] ring_q;
  logic            [     SLOT_W-1:0] ring_head_q;
  logic            [LOG_COUNT_W-1:0] ring_count_q;
  logic                              ring_request;
  logic                              ring_accept;
  logic                              ring_pop;
  logic            [     SLOT_W-1:0] ring_tail;
  lm_fault_entry_t                   ring_head;

  assign ring_request = safe_en && pick_valid_q;
  assign ring_pop     = regs_safe_cmd_q.log_pop && ring_count_q != '0;
  assign ring_accept  = ring_request && (ring_count_q != LOG_FULL || regs_safe_cmd_q.log_pop);
  assign ring_tail    = ring_head_q + SLOT_W'(ring_count_q);
  assign ring_head    = (ring_count_q == '0) ? '0 : ring_q[ring_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head_q  <= '0;
      ring_count_q <= '0;
    end else begin
      if (ring_pop) begin
        ring_head_q <= ring_head_q + 1'b1;
      end
      ring_count_q <= ring_count_q + LOG_COUNT_W'(ring_accept) - LOG_COUNT_W'(ring_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (ring_accept) begin
      ring_q[ring_tail] <= write_entry;
    end
  end

  logic request_past_q;

  always_ff @(posedge clk) begin
    request_past_q <= ring_request;
  end

  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_count_q == ring_count_q && log_head_q == ring_head);

  a_write_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && request_past_q
      |-> (log_count_q + LOG_COUNT_W'(shift_past_q) == count_past_q + 1'b1) != log_drop_q);

  // RECORDS
  logic                                               en_past_q;
  logic         [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_cause_past_q;
  logic         [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_cause_past_q;
  logic         [SAFE_UNITS-1:0]                      pkg_cause_past_q;
  logic         [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_fault_past_q;
  logic         [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_fault_past_q;
  logic         [SAFE_UNITS-1:0]                      pkg_fault_past_q;
  lm_safe_cmd_t                                       cmd_past_q;
  logic         [THROTTLE_W-1:0]                      throttle_past_q;

  always_ff @(posedge clk) begin
    en_past_q         <= safe_en;
    core_cause_past_q <= core_cause;
    rail_cause_past_q <= rail_cause;
    pkg_cause_past_q  <= pkg_cause;
    core_fault_past_q <= core_fault_q;
    rail_fault_past_q <= rail_fault_q;
    pkg_fault_past_q  <= pkg_fault_q;
    cmd_past_q        <= regs_safe_cmd_q;
    throttle_past_q   <= regs_units_safe_cfg_q.failsafe_throttle;
  end

  logic [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_expect;
  logic [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_expect;
  logic [SAFE_UNITS-1:0]                      pkg_expect;
  logic                                       raise_expect;

  always_comb begin
    raise_expect = 1'b0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned k = 0; k < SAFE_CORE_KINDS; k++) begin
        core_expect[c][k] = core_fault_past_q[c][k] ? !cmd_past_q.core_clr[c][k]
            : en_past_q && core_cause_past_q[c][k];
        raise_expect = raise_expect || (core_expect[c][k] && !core_fault_past_q[c][k]);
      end
    end
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      for (int unsigned k = 0; k < SAFE_RAIL_KINDS; k++) begin
        rail_expect[r][k] = rail_fault_past_q[r][k] ? !cmd_past_q.rail_clr[r][k]
            : en_past_q && rail_cause_past_q[r][k];
        raise_expect = raise_expect || (rail_expect[r][k] && !rail_fault_past_q[r][k]);
      end
    end
    for (int unsigned u = 0; u < SAFE_UNITS; u++) begin
      pkg_expect[u] = pkg_fault_past_q[u] ? !cmd_past_q.pkg_clr[u] : en_past_q && pkg_cause_past_q[u];
      raise_expect = raise_expect || (pkg_expect[u] && !pkg_fault_past_q[u]);
    end
  end

  a_core_record :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> core_fault_q == core_expect);

  a_rail_record :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> rail_fault_q == rail_expect);

  a_pkg_record :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> pkg_fault_q == pkg_expect);

  a_raise_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> raise_q == raise_expect);

  // FAIL-SAFE
  logic                                 pkg_hold;
  logic [NUM_RAILS-1:0]                 rail_hold;
  logic [NUM_CORES-1:0]                 core_hold;
  logic [NUM_CORES-1:0][THROTTLE_W-1:0] level_expect;

  // A flag holds for a record bit set in the previous cycle or for a cause
  // seen in it while enabled.
  always_comb begin
    pkg_hold = en_past_q && ((pkg_fault_past_q | pkg_cause_past_q) != '0);
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rail_hold[r] = pkg_hold || (en_past_q
          && (rail_fault_past_q[r][RAIL_FAULT_VR_TIMEOUT] || rail_fault_past_q[r][RAIL_FAULT_WAKE_BOUND]
          || rail_cause_past_q[r][RAIL_FAULT_VR_TIMEOUT] || rail_cause_past_q[r][RAIL_FAULT_WAKE_BOUND]
          || rail_fault_past_q[r][RAIL_FAULT_ALERT_STUCK] || rail_fault_past_q[r][RAIL_FAULT_HANDOFF]
          || rail_cause_past_q[r][RAIL_FAULT_ALERT_STUCK] || rail_cause_past_q[r][RAIL_FAULT_HANDOFF]));
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_hold[c] = rail_hold[rail_of_core(c)] ||
          (en_past_q && (core_fault_past_q[c][CORE_FAULT_CLK_TIMEOUT] || core_fault_past_q[c][
                         CORE_FAULT_THERM] || core_cause_past_q[c][CORE_FAULT_CLK_TIMEOUT] ||
                         core_cause_past_q[c][CORE_FAULT_THERM]));
      level_expect[c] = core_hold[c] ? throttle_past_q : '0;
    end
  end

  a_pkg_failsafe :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> pkg_failsafe_q == pkg_hold);

  a_rail_failsafe :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> rail_failsafe_q == rail_hold);

  a_core_failsafe :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> core_failsafe_q == core_hold);

  a_core_level :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> core_level_q == level_expect);

  a_disabled_no_force :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && !en_past_q |-> !pkg_failsafe_q && rail_failsafe_q == '0
          && core_failsafe_q == '0 && core_level_q == '0);

  // A reset that is low from time zero has no falling edge in simulation, so
  // the output flops take it at the first clock edge. The check therefore
  // starts at the second edge of a reset.
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> core_failsafe_q == '0
      && rail_failsafe_q == '0 && !pkg_failsafe_q && core_level_q == '0 && log_count_q == '0);

  // COVER POINTS
  c_core_failsafe :
  cover property (@(posedge clk) disable iff (!rst_n) core_failsafe_q != '0);

  c_rail_failsafe :
  cover property (@(posedge clk) disable iff (!rst_n) rail_failsafe_q != '0);

  // Regulator alert faults, and a clear that meets its cause still present
  logic alert_stuck_raise;
  logic handoff_raise;
  logic alert_reraise;

  always_comb begin
    alert_stuck_raise = 1'b0;
    handoff_raise     = 1'b0;
    alert_reraise     = 1'b0;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      alert_stuck_raise = alert_stuck_raise
          || (rail_fault_q[r][RAIL_FAULT_ALERT_STUCK] && !rail_fault_past_q[r][RAIL_FAULT_ALERT_STUCK]);
      handoff_raise = handoff_raise
          || (rail_fault_q[r][RAIL_FAULT_HANDOFF] && !rail_fault_past_q[r][RAIL_FAULT_HANDOFF]);
      for (int unsigned k = RAIL_FAULT_ALERT_STUCK; k <= RAIL_FAULT_HANDOFF; k++) begin
        alert_reraise = alert_reraise || (safe_en && cmd_past_q.rail_clr[r][k]
            && rail_fault_past_q[r][k] && !rail_fault_q[r][k] && rail_cause[r][k]);
      end
    end
  end

  c_alert_stuck_fault :
  cover property (@(posedge clk) disable iff (!rst_n) past_valid_q && alert_stuck_raise);

  c_handoff_fault :
  cover property (@(posedge clk) disable iff (!rst_n) past_valid_q && handoff_raise);

  c_alert_fault_reraise :
  cover property (@(posedge clk) disable iff (!rst_n) past_valid_q && alert_reraise);

  c_package_failsafe :
  cover property (@(posedge clk) disable iff (!rst_n) pkg_failsafe_q);

  c_log_drop :
  cover property (@(posedge clk) disable iff (!rst_n) log_drop_q);

  c_log_overflow_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) log_overflow_q == '1);

endmodule
