// Assertions for the power meter.

module lm_pmeter_chk
  import lm_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         regs_units_tick_q,
    input logic                                         lm_core_act_snap,
    input logic           [EVENT_IDX_W-1:0]             lm_core_act_idx,
    input lm_pmeter_pub_t                               pmeter_units_pub_q,
    input logic                                         pmeter_regs_busy_q,
    input logic                                         read_active,
    input logic                                         serial_active_q,
    input logic                                         serial_load,
    input logic                                         stream_valid,
    input logic           [  NUM_RAILS-1:0][GAIN_W-1:0] gain_q,
    input logic                                         vscale_write,
    input logic           [ RAIL_IDX_W-1:0]             vscale_rail,
    input logic                                         vlaw_mul_load,
    input logic                                         cal_mul_load,
    input logic                                         post_take,
    input logic           [ RAIL_IDX_W-1:0]             post_rail
);

  localparam logic [GAIN_W-1:0] GAIN_MIN = 16'h2000;
  localparam logic [GAIN_W-1:0] GAIN_MAX = 16'h7fff;
  localparam logic [EVENT_IDX_W-1:0] EVENT_LAST = EVENT_IDX_W'(NUM_EVENTS - 1);

  // INTERVAL PASS
  // Unit testbenches that drive early ticks on purpose run with +lm_early_ticks.
  logic early_ticks;

  initial early_ticks = $test$plusargs("lm_early_ticks");

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || early_ticks)
    regs_units_tick_q |-> !pmeter_regs_busy_q);

  a_busy_after_tick :
  assert property (@(posedge clk) disable iff (!rst_n) regs_units_tick_q |=> pmeter_regs_busy_q);

  a_overrun_holds_pub :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_units_tick_q && pmeter_regs_busy_q |=> $stable(
      pmeter_units_pub_q
  ));

  a_pub_only_at_tick :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_units_tick_q |=> $stable(
      pmeter_units_pub_q
  ));

  a_read_inside_pass :
  assert property (@(posedge clk) disable iff (!rst_n) read_active |-> pmeter_regs_busy_q);

  // ACTIVITY PORT
  a_snap_is_tick :
  assert property (@(posedge clk) disable iff (!rst_n) lm_core_act_snap == regs_units_tick_q);

  a_idx_rests_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !read_active |-> lm_core_act_idx == '0);

  a_idx_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_active && !regs_units_tick_q && lm_core_act_idx != EVENT_LAST
    |=> lm_core_act_idx == $past(
      lm_core_act_idx
  ) + 1'b1);

  a_idx_wraps :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_active && lm_core_act_idx == EVENT_LAST |=> lm_core_act_idx == '0);

  a_idx_restarts :
  assert property (@(posedge clk) disable iff (!rst_n) regs_units_tick_q |=> lm_core_act_idx == '0);

  // CORE STREAM
  a_stream_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !(serial_load && serial_active_q));

  // Two cycles per core
  a_stream_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) stream_valid |=> !stream_valid);

  // VOLTAGE LAW
  // The post stages read a rail's factor only after this pass has written it.
  logic [NUM_RAILS-1:0] vscale_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vscale_written_q <= '0;
    end else if (regs_units_tick_q) begin
      vscale_written_q <= '0;
    end else if (vscale_write) begin
      vscale_written_q[vscale_rail] <= 1'b1;
    end
  end

  a_vscale_before_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    post_take && !regs_units_tick_q |-> vscale_written_q[post_rail]);

  a_shared_multiplier :
  assert property (@(posedge clk) disable iff (!rst_n) !(vlaw_mul_load && cal_mul_load));

  a_vscale_inside_pass :
  assert property (@(posedge clk) disable iff (!rst_n) vscale_write |-> pmeter_regs_busy_q);

  // GAINS
  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_rail
    a_gain_range :
    assert property (@(posedge clk) disable iff (!rst_n) gain_q[r] >= GAIN_MIN && gain_q[r] <= GAIN_MAX);

    a_pub_gain_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      pmeter_units_pub_q.gain[r] == '0
          || (pmeter_units_pub_q.gain[r] >= GAIN_MIN && pmeter_units_pub_q.gain[r] <= GAIN_MAX));
  end

  // COVER POINTS
  logic                             cover_valid_q;
  logic [NUM_RAILS-1:0][GAIN_W-1:0] gain_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_valid_q <= 1'b0;
    end else begin
      cover_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    gain_past_q <= gain_q;
  end

  c_tick_busy :
  cover property (@(posedge clk) disable iff (!rst_n) regs_units_tick_q && pmeter_regs_busy_q);

  c_gain_step :
  cover property (@(posedge clk) disable iff (!rst_n) cover_valid_q && gain_q != gain_past_q);

endmodule
