// Assertions on the fast response latency, reset protection, rail state and counters.

module lm_droop_chk
  import lm_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  droop_en,
    input logic                                  protect_q,
    input logic [THROTTLE_W-1:0]                 throttle_l1,
    input logic [THROTTLE_W-1:0]                 throttle_l2,
    input logic [ NUM_CORES-1:0][NUM_LEVELS-1:0] set_s1,
    input logic [ NUM_RAILS-1:0][NUM_LEVELS-1:0] rail_set_s1,
    input logic [ NUM_CORES-1:0][THROTTLE_W-1:0] therm_level_q,
    input logic [ NUM_CORES-1:0][THROTTLE_W-1:0] safe_level_q,
    input logic [ NUM_RAILS-1:0][THROTTLE_W-1:0] alert_level_q,
    input logic [ NUM_CORES-1:0]                 stretch_s2,
    input logic [ NUM_CORES-1:0][THROTTLE_W-1:0] throttle_s3,
    input logic [ NUM_RAILS-1:0]                 rail_droop_q,
    input logic [ NUM_RAILS-1:0][   COUNT_W-1:0] l1_events_q,
    input logic [ NUM_RAILS-1:0][   COUNT_W-1:0] l2_events_q,
    input logic [ NUM_RAILS-1:0][   COUNT_W-1:0] stretch_cycles_q
);

  // History terms are explicit checker flops, and every property is a
  // same-cycle implication on them.

  // HISTORY
  logic [1:0] past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= '0;
    end else begin
      past_valid_q <= {past_valid_q[0], 1'b1};
    end
  end

  logic [ NUM_CORES-1:0][NUM_LEVELS-1:0] asserted;
  logic [ NUM_CORES-1:0][NUM_LEVELS-1:0] asserted_q;
  logic [ NUM_CORES-1:0][NUM_LEVELS-1:0] asserted_q2;
  logic [THROTTLE_W-1:0]                 throttle_l1_q;
  logic [THROTTLE_W-1:0]                 throttle_l1_q2;
  logic [THROTTLE_W-1:0]                 throttle_l2_q;
  logic [THROTTLE_W-1:0]                 throttle_l2_q2;
  logic [ NUM_CORES-1:0][THROTTLE_W-1:0] therm_past_q;
  logic [ NUM_CORES-1:0][THROTTLE_W-1:0] safe_past_q;
  logic [ NUM_RAILS-1:0][THROTTLE_W-1:0] alert_past_q;
  logic                                  protect_past_q;
  logic [ NUM_RAILS-1:0]                 rail_assert_q;
  logic                                  disabled_q;
  logic [ NUM_RAILS-1:0][   COUNT_W-1:0] l1_past_q;
  logic [ NUM_RAILS-1:0][   COUNT_W-1:0] l2_past_q;
  logic [ NUM_RAILS-1:0][   COUNT_W-1:0] stretch_past_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      asserted[c] = {NUM_LEVELS{droop_en}} & (set_s1[c] | rail_set_s1[c/CORES_PER_RAIL]);
    end
  end

  always_ff @(posedge clk) begin
    asserted_q     <= asserted;
    asserted_q2    <= asserted_q;
    throttle_l1_q  <= throttle_l1;
    throttle_l1_q2 <= throttle_l1_q;
    throttle_l2_q  <= throttle_l2;
    throttle_l2_q2 <= throttle_l2_q;
    therm_past_q   <= therm_level_q;
    safe_past_q    <= safe_level_q;
    alert_past_q   <= alert_level_q;
    protect_past_q <= protect_q;
    disabled_q     <= !droop_en;
    l1_past_q      <= l1_events_q;
    l2_past_q      <= l2_events_q;
    stretch_past_q <= stretch_cycles_q;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rail_assert_q[r] <= droop_en && (rail_set_s1[r] != '0);
    end
  end

  // RESET PROTECTION
  logic throttle_all_max;

  always_comb begin
    throttle_all_max = 1'b1;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (throttle_s3[c] != THROTTLE_MAX) begin
        throttle_all_max = 1'b0;
      end
    end
  end

  a_protect_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q[0] && protect_past_q |-> (stretch_s2 == '1) && throttle_all_max);

  a_protect_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q[0] && !protect_past_q |-> !protect_q);

  // PER CORE
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    a_stretch_two_edges :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] && asserted_q[c][1] |-> stretch_s2[c]);

    a_throttle_l1_three_edges :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[1] && asserted_q2[c][0] |-> throttle_s3[c] >= throttle_l1_q2);

    a_throttle_l2_three_edges :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[1] && asserted_q2[c][1] |-> throttle_s3[c] >= throttle_l2_q2);

    a_throttle_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] |-> throttle_s3[c] >= therm_past_q[c] && throttle_s3[c] >= safe_past_q[c]);
  end

  // REGULATOR ALERT
  // The alert level reaches the output flop one edge after its own flop.
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_alert
    localparam int unsigned RAIL = c / CORES_PER_RAIL;

    a_alert_one_edge :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] |-> throttle_s3[c] >= alert_past_q[RAIL]);
  end

  // PER RAIL
  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_rail
    a_rail_droop_vote :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] && rail_assert_q[r] |-> rail_droop_q[r]);

    a_rail_droop_off :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] && disabled_q |-> !rail_droop_q[r]);

    a_counter_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] |-> (l1_events_q[r] - l1_past_q[r]) <= 1
        && (l2_events_q[r] - l2_past_q[r]) <= 1
        && (stretch_cycles_q[r] - stretch_past_q[r]) <= 1);
  end

  // COVER POINTS
  c_alert_level :
  cover property (@(posedge clk) disable iff (!rst_n)
      past_valid_q[0] && !protect_past_q && alert_past_q != '0);

  c_alert_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      past_valid_q[0] && !protect_past_q && alert_past_q != '0 && alert_level_q == '0);

  c_alert_droop_off :
  cover property (@(posedge clk) disable iff (!rst_n)
      past_valid_q[0] && disabled_q && alert_past_q != '0);

  c_alert_in_droop :
  cover property (@(posedge clk) disable iff (!rst_n)
      past_valid_q[0] && alert_past_q != '0 && rail_assert_q != '0);

  c_rail_vote :
  cover property (@(posedge clk) disable iff (!rst_n) past_valid_q[0] && rail_assert_q != '0);

  c_protect_release :
  cover property (@(posedge clk) disable iff (!rst_n) past_valid_q[0] && protect_past_q && !protect_q);

  c_droop_while_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) past_valid_q[0] && disabled_q && rail_set_s1 != '0);

endmodule
