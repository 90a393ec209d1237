// Assertions on the alert trip latency, handoff, hold, published caps and fault causes.

module lm_valert_chk
  import lm_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              tick,
    input logic           [ NUM_RAILS-1:0]                   active,
    input logic                                              en_vfseq,
    input logic           [ NUM_RAILS-1:0]                   safe_rail,
    input lm_vfseq_stat_t                                    vfseq_stat,
    input logic           [THROTTLE_W-1:0]                   level,
    input logic           [ NUM_RAILS-1:0]                   filtered,
    input logic           [ NUM_RAILS-1:0]                   trip_q,
    input logic           [ NUM_RAILS-1:0][ALERT_HOLD_W-1:0] hold_q,
    input logic           [ NUM_RAILS-1:0][  THROTTLE_W-1:0] level_q,
    input logic           [ NUM_RAILS-1:0]                   vfseq_hold_q,
    input lm_valert_pub_t                                    pub_q,
    input logic           [ NUM_RAILS-1:0]                   stuck_q,
    input logic           [ NUM_RAILS-1:0]                   handoff_q
);

  // History terms are explicit checker flops, and every property is a
  // same-cycle implication on them.

  logic           [ NUM_RAILS-1:0]      rise;
  logic           [ NUM_RAILS-1:0]      normal;
  logic           [ NUM_RAILS-1:0]      rail_done;
  logic           [ NUM_RAILS-1:0]      handoff_ready;

  // HISTORY
  logic                                 past_valid_q;
  logic                                 tick_q;
  logic           [ NUM_RAILS-1:0]      filtered_past_q;
  logic           [ NUM_RAILS-1:0]      rise_q;
  logic           [ NUM_RAILS-1:0]      trip_past_q;
  logic           [ NUM_RAILS-1:0]      active_past_q;
  logic           [ NUM_RAILS-1:0]      done_q;
  logic           [ NUM_RAILS-1:0]      ready_q;
  logic           [ NUM_RAILS-1:0]      hold_past_q;
  logic           [ NUM_RAILS-1:0][1:0] ticks_q;
  logic           [THROTTLE_W-1:0]      level_past_q;
  lm_valert_pub_t                       pub_past_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rise[r]      = filtered[r] && !filtered_past_q[r];
      normal[r]    = vfseq_stat.boot_done && en_vfseq && !safe_rail[r];
      rail_done[r] = 1'b1;
      for (int unsigned i = 0; i < CORES_PER_RAIL; i++) begin
        if (!vfseq_stat.clk_fault[r*CORES_PER_RAIL+i] && (vfseq_stat.clk_busy[r*CORES_PER_RAIL+i]
            || vfseq_stat.ratio[r*CORES_PER_RAIL+i] > pub_q.ceiling[r])) begin
          rail_done[r] = 1'b0;
        end
      end
      handoff_ready[r] = !filtered[r] && ticks_q[r] == 2'd3 && normal[r] && done_q[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q    <= 1'b0;
      tick_q          <= 1'b0;
      filtered_past_q <= '0;
      rise_q          <= '0;
      trip_past_q     <= '0;
      active_past_q   <= '0;
      done_q          <= '0;
      ready_q         <= '0;
      hold_past_q     <= '0;
      ticks_q         <= '0;
      level_past_q    <= '0;
      pub_past_q      <= '0;
    end else begin
      past_valid_q    <= 1'b1;
      tick_q          <= tick;
      filtered_past_q <= filtered;
      rise_q          <= rise & active;
      trip_past_q     <= trip_q;
      active_past_q   <= active;
      done_q          <= rail_done;
      ready_q         <= handoff_ready;
      level_past_q    <= level;
      pub_past_q      <= pub_q;
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        hold_past_q[r] <= hold_q[r] != '0;
        if (rise[r]) begin
          ticks_q[r] <= '0;
        end else if (tick && ticks_q[r] != 2'd3) begin
          ticks_q[r] <= ticks_q[r] + 1'b1;
        end
      end
    end
  end

  // PER RAIL
  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_rail
    a_trip_to_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && rise_q[r] && active[r] |-> trip_q[r] && level_q[r] == level_past_q);

    a_level_only_tripped :
    assert property (@(posedge clk) disable iff (!rst_n) level_q[r] != '0 |-> trip_q[r]);

    a_level_tripped :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && trip_q[r] |-> level_q[r] == level_past_q);

    a_trip_clears_on_handoff :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && trip_past_q[r] && active_past_q[r] && !trip_q[r] |-> ready_q[r]);

    a_trip_needs_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && !active_past_q[r] |-> !trip_q[r]);

    a_hold_output :
    assert property (@(posedge clk) disable iff (!rst_n)
        vfseq_hold_q[r] == (trip_q[r] || hold_q[r] != '0));

    a_causes_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && !active_past_q[r] |-> !stuck_q[r] && !handoff_q[r]);

    a_stuck_filtered :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && stuck_q[r] |-> filtered_past_q[r]);

    a_handoff_tripped :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && handoff_q[r] |-> trip_past_q[r]);

    a_caps_outside_freeze :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pub_q.freeze[r] |-> pub_q.cap[r*CORES_PER_RAIL+:CORES_PER_RAIL] == '1);

    c_trip :
    cover property (@(posedge clk) disable iff (!rst_n) rise[r] && active[r] && !trip_q[r]);

    c_retrip :
    cover property (@(posedge clk) disable iff (!rst_n) rise[r] && active[r] && trip_q[r]);

    c_trip_in_hold :
    cover property (@(posedge clk) disable iff (!rst_n) rise[r] && active[r] && hold_q[r] != '0);

    c_trip_at_tick :
    cover property (@(posedge clk) disable iff (!rst_n) rise[r] && active[r] && tick);

    c_handoff :
    cover property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && trip_past_q[r] && active[r] && !trip_q[r]);

    c_handoff_core_fault :
    cover property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && trip_past_q[r] && active[r] && !trip_q[r]
        && vfseq_stat.clk_fault[r*CORES_PER_RAIL+:CORES_PER_RAIL] != '0);

    c_hold_end :
    cover property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && hold_past_q[r] && hold_q[r] == '0 && !trip_q[r]);

    c_disable_tripped :
    cover property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && trip_past_q[r] && !active[r]);

    c_stuck :
    cover property (@(posedge clk) disable iff (!rst_n) stuck_q[r]);

    c_handoff_timeout :
    cover property (@(posedge clk) disable iff (!rst_n) handoff_q[r]);
  end

  // PUBLISHED RECORD
  a_pub_at_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && !tick_q |-> pub_q == pub_past_q);

endmodule
