// Assertions on the guardband offset bounds, step size, publish timing and holds.

module lm_agb_chk
  import lm_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       regs_units_tick_q,
    input lm_ctrl_cfg_t                               regs_units_ctrl_q,
    input logic         [          7:0]               window,
    input logic         [          3:0]               step,
    input logic         [NUM_RAILS-1:0][ VCODE_W-1:0] regs_agb_guardband_q,
    input logic         [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_lm_agb_min,
    input logic         [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_lm_agb_max,
    input logic         [NUM_RAILS-1:0]               snsif_agb_blind_q,
    input logic         [NUM_RAILS-1:0]               vfseq_agb_fault_q,
    input logic         [NUM_RAILS-1:0]               safe_agb_hold_q,
    input logic         [NUM_RAILS-1:0]               snsif_agb_timeout_q,
    input logic         [NUM_RAILS-1:0][OFFSET_W-1:0] agb_vfseq_offset_q,
    input lm_agb_stat_t                               agb_regs_stat_q,
    input logic                                       agb_regs_busy_q,
    input logic                                       loaded_q
);

  // Every history term is an explicit checker flop and every property a
  // same-cycle implication, as in the other checkers, because Verilator
  // mis-samples generate-local signals on the left of |=>.

  localparam int unsigned WIDE_W = OFFSET_W + 2;

  typedef logic signed [WIDE_W-1:0] wide_t;

  logic enable;
  logic taken;

  assign enable = regs_units_ctrl_q.en_block && regs_units_ctrl_q.en_agb;

  // Ticks outside the busy cycle
  assign taken  = regs_units_tick_q && !agb_regs_busy_q;

  // HISTORY
  logic                                       tick_q;
  logic                                       loaded_past_q;
  logic                                       tick_seen_q;
  logic         [NUM_RAILS-1:0]               hold_seen_q;
  logic         [NUM_RAILS-1:0]               hold_at_tick_q;
  logic         [NUM_RAILS-1:0]               sag_seen_q;
  logic         [NUM_RAILS-1:0]               sag_at_tick_q;
  wide_t        [NUM_RAILS-1:0]               lo_q;
  logic         [NUM_RAILS-1:0][ VCODE_W-1:0] guardband_q;
  logic         [          3:0]               step_q;
  logic         [NUM_RAILS-1:0][         7:0] position_q;
  logic         [NUM_RAILS-1:0]               window_end_q;
  logic         [NUM_RAILS-1:0][OFFSET_W-1:0] offset_past_q;
  lm_agb_stat_t                               stat_past_q;
  logic         [NUM_RAILS-1:0]               hold_now;
  wide_t        [NUM_RAILS-1:0]               lo;
  logic         [NUM_RAILS-1:0]               window_end;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      wide_t min_wide;
      wide_t max_wide;
      wide_t floor_wide;
      wide_t lo_wide;
      hold_now[r] = !enable || snsif_agb_blind_q[r] || vfseq_agb_fault_q[r] || safe_agb_hold_q[r];
      min_wide = WIDE_W'($signed(fuse_lm_agb_min[r]));
      max_wide = WIDE_W'($signed(fuse_lm_agb_max[r]));
      floor_wide = -$signed({2'b00, regs_agb_guardband_q[r]});
      lo_wide = (min_wide > floor_wide) ? min_wide : floor_wide;
      lo[r] = (lo_wide > max_wide) ? max_wide : lo_wide;
      window_end[r] = 9'(position_q[r]) + 9'd1 >= 9'(window) || sag_seen_q[r] || snsif_agb_timeout_q[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q         <= 1'b0;
      loaded_past_q  <= 1'b0;
      tick_seen_q    <= 1'b0;
      hold_seen_q    <= '1;
      hold_at_tick_q <= '0;
      sag_seen_q     <= '0;
      sag_at_tick_q  <= '0;
      lo_q           <= '0;
      guardband_q    <= '0;
      step_q         <= '0;
      position_q     <= '0;
      window_end_q   <= '0;
      offset_past_q  <= '0;
      stat_past_q    <= '0;
    end else begin
      tick_q        <= taken;
      loaded_past_q <= loaded_q;
      offset_past_q <= agb_vfseq_offset_q;
      stat_past_q   <= agb_regs_stat_q;
      if (taken) begin
        tick_seen_q    <= 1'b1;
        hold_seen_q    <= '0;
        hold_at_tick_q <= hold_seen_q | hold_now;
        sag_seen_q     <= '0;
        sag_at_tick_q  <= (sag_seen_q | snsif_agb_timeout_q) & ~(hold_seen_q | hold_now);
        lo_q           <= lo;
        guardband_q    <= regs_agb_guardband_q;
        step_q         <= step;
        for (int unsigned r = 0; r < NUM_RAILS; r++) begin
          window_end_q[r] <= !(hold_seen_q[r] || hold_now[r]) && window_end[r];
          if (hold_seen_q[r] || hold_now[r] || window_end[r]) begin
            position_q[r] <= '0;
          end else begin
            position_q[r] <= position_q[r] + 1'b1;
          end
        end
      end else begin
        hold_seen_q <= hold_seen_q | hold_now;
        sag_seen_q  <= sag_seen_q | snsif_agb_timeout_q;
      end
    end
  end

  // BUSY
  a_busy_after_tick :
  assert property (@(posedge clk) disable iff (!rst_n) agb_regs_busy_q == tick_q);

  // Unit testbenches that drive early ticks on purpose run with +lm_early_ticks.
  logic early_ticks;

  initial early_ticks = $test$plusargs("lm_early_ticks");

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || early_ticks)
    regs_units_tick_q |-> !agb_regs_busy_q);

  // PUBLISH TIMING
  a_offset_only_after_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      loaded_past_q && !tick_q |-> agb_vfseq_offset_q == offset_past_q);

  a_stat_only_after_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      loaded_past_q && !tick_q |-> agb_regs_stat_q == stat_past_q);

  a_status_offset :
  assert property (@(posedge clk) disable iff (!rst_n) agb_regs_stat_q.offset == agb_vfseq_offset_q);

  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_rail
    wide_t offset;
    wide_t offset_past;
    wide_t max_wide;
    wide_t total;
    wide_t delta;
    logic  steps_up_moved;
    logic  steps_down_moved;

    assign offset           = WIDE_W'($signed(agb_vfseq_offset_q[r]));
    assign offset_past      = WIDE_W'($signed(offset_past_q[r]));
    assign max_wide         = WIDE_W'($signed(fuse_lm_agb_max[r]));
    assign total            = offset + $signed({2'b00, guardband_q[r]});
    assign delta            = (offset > offset_past) ? offset - offset_past : offset_past - offset;
    assign steps_up_moved   = agb_regs_stat_q.steps_up[r] != stat_past_q.steps_up[r];
    assign steps_down_moved = agb_regs_stat_q.steps_down[r] != stat_past_q.steps_down[r];

    // BOUNDS
    a_offset_below_max :
    assert property (@(posedge clk) disable iff (!rst_n) loaded_q |-> offset <= max_wide);

    a_offset_at_max_before_tick :
    assert property (@(posedge clk) disable iff (!rst_n)
        loaded_q && !tick_seen_q |-> offset == max_wide);

    a_offset_above_lo :
    assert property (@(posedge clk) disable iff (!rst_n) tick_seen_q |-> offset >= $signed(
        lo_q[r]
    ));

    // The total may only be negative when the fused maximum itself is below
    // minus the guardband, because lo never passes the fused maximum.
    a_total_not_negative :
    assert property (@(posedge clk) disable iff (!rst_n)
        tick_seen_q |-> total >= 0 || offset == max_wide);

    // HOLD
    a_held_at_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        loaded_q && agb_regs_stat_q.frozen[r] |-> offset == max_wide);

    a_hold_freezes :
    assert property (@(posedge clk) disable iff (!rst_n)
        tick_q && hold_at_tick_q[r] |-> agb_regs_stat_q.frozen[r]);

    a_no_hold_releases :
    assert property (@(posedge clk) disable iff (!rst_n)
        tick_q && !hold_at_tick_q[r] |-> !agb_regs_stat_q.frozen[r]);

    // STEPS
    // Outside a window end the offset may only be lifted to a raised lo.
    a_step_only_at_window_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        tick_q && !hold_at_tick_q[r] && !window_end_q[r]
        |-> offset == offset_past || offset == $signed(
        lo_q[r]
    ));

    a_step_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        tick_q && !hold_at_tick_q[r]
        |-> delta <= $signed(
        {{(WIDE_W - 4) {1'b0}}, step_q}
    ) || offset == $signed(
        lo_q[r]
    ));

    a_one_step_per_window :
    assert property (@(posedge clk) disable iff (!rst_n) !(steps_up_moved && steps_down_moved));

    a_step_counted_at_window_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        steps_up_moved || steps_down_moved |-> tick_q && window_end_q[r]);

    a_step_up_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        steps_up_moved |-> offset > offset_past
        && agb_regs_stat_q.steps_up[r] == stat_past_q.steps_up[r] + 1'b1);

    // A freeze timeout in droop raises the offset at the next tick unless it
    // is already at the fused maximum or the step is zero.
    a_sag_steps_up :
    assert property (@(posedge clk) disable iff (!rst_n)
        tick_q && sag_at_tick_q[r] |-> offset > offset_past || offset == max_wide || step_q == '0);

    a_step_down_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        steps_down_moved |-> offset < offset_past
        && agb_regs_stat_q.steps_down[r] == stat_past_q.steps_down[r] + 1'b1);
  end

  // COVER POINTS
  c_tick_busy :
  cover property (@(posedge clk) disable iff (!rst_n) regs_units_tick_q && agb_regs_busy_q);

  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_cover_rail
    c_offset_at_min :
    cover property (@(posedge clk) disable iff (!rst_n)
        loaded_q && !safe_agb_hold_q[r] && agb_vfseq_offset_q[r] == fuse_lm_agb_min[r]);

    c_offset_at_max :
    cover property (@(posedge clk) disable iff (!rst_n)
        loaded_q && !safe_agb_hold_q[r] && agb_vfseq_offset_q[r] == fuse_lm_agb_max[r]);

    c_hold_blind :
    cover property (@(posedge clk) disable iff (!rst_n) loaded_q && snsif_agb_blind_q[r]);

    c_hold_fault :
    cover property (@(posedge clk) disable iff (!rst_n) loaded_q && vfseq_agb_fault_q[r]);

    c_sag :
    cover property (@(posedge clk) disable iff (!rst_n) tick_q && sag_at_tick_q[r]);

    c_hold_safe :
    cover property (@(posedge clk) disable iff (!rst_n) loaded_q && safe_agb_hold_q[r]);
  end

endmodule
