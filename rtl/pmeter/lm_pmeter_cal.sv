// Per-rail gain calibration against regulator telemetry power.

module lm_pmeter_cal
  import lm_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              test_mode,
    input  logic                              gate_reset,
    input  logic                              flush,
    input  logic                              taint,
    input  logic                              start_q,
    input  logic                              cal_on,
    input  logic                              cal_start,
    input  logic [NUM_RAILS-1:0][ GAIN_W-1:0] gain_init,
    input  logic [          3:0]              cal_log2,
    input  logic [          3:0]              cal_step_shift,
    input  logic [NUM_RAILS-1:0][POWER_W-1:0] rail_power_q,
    input  logic [NUM_RAILS-1:0][  TEL_W-1:0] volt_sample_q,
    input  logic [NUM_RAILS-1:0][  TEL_W-1:0] curr_sample_q,
    input  logic [NUM_RAILS-1:0]              stale_sample_q,
    output logic                              mul_load,
    output logic [    TEL_W-1:0]              mul_left,
    output logic [    TEL_W-1:0]              mul_right,
    input  logic [  2*TEL_W-1:0]              mul_product,
    output logic [NUM_RAILS-1:0][ GAIN_W-1:0] gain_applied_q,
    output logic                              cal_done
);

  localparam int unsigned DIFF_W = 40;
  localparam int unsigned DIFF_HALF_W = DIFF_W / 2;
  localparam int unsigned TEL_PROD_W = 2 * TEL_W;
  localparam int unsigned TEL_SHIFT = 10;  // 1/32 mV x 1/32 A to mW
  localparam int unsigned TEL_POWER_W = TEL_PROD_W - TEL_SHIFT;
  localparam int unsigned ERR_W = POWER_W + 2;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned STEP_W = GAIN_W + 3;  // signed gain step before the clamp
  localparam logic [GAIN_W-1:0] GAIN_MIN = 16'h2000;
  localparam logic [GAIN_W-1:0] GAIN_MAX = 16'h7fff;
  localparam logic [GAIN_W-1:0] GAIN_ONE = 16'h4000;

  typedef logic [RAIL_IDX_W-1:0] rail_idx_t;

  logic [NUM_RAILS-1:0][GAIN_W-1:0] gain_q;

  typedef struct packed {
    logic      valid;
    logic      last;
    rail_idx_t rail;
    logic      taint;
  } tag_t;

  function automatic logic [GAIN_W-1:0] clamp_gain(logic [GAIN_W-1:0] gain);
    if (gain < GAIN_MIN) begin
      return GAIN_MIN;
    end else if (gain > GAIN_MAX) begin
      return GAIN_MAX;
    end
    return gain;
  endfunction

  // CLOCK GATES
  // The data flops of each stage sit behind a gate opened by the valid flag
  // that loads them, and the tags stay on the unit clock. Every gate is also
  // open while the unit gate is held open for reset.
  localparam int unsigned GATE_S1 = 0;
  localparam int unsigned GATE_S2 = 1;
  localparam int unsigned GATE_S3 = 2;
  localparam int unsigned GATE_S4 = 3;
  localparam int unsigned GATE_S5 = 4;
  localparam int unsigned GATE_S6 = 5;
  localparam int unsigned NUM_GATES = 6;

  logic [NUM_GATES-1:0] stage_en;
  logic [NUM_GATES-1:0] stage_clk;

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_GATES)
  ) u_stage_gates (
      .clk       (clk),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (stage_en),
      .clk_gated (stage_clk)
  );

  // RAIL WALK
  logic                     walk_active_q;
  rail_idx_t                walk_rail_q;
  logic                     walk_valid;
  rail_idx_t                walk_rail;
  logic                     walk_last;
  logic                     window_end_q;
  logic      [WINDOW_W-1:0] window_q;
  logic      [WINDOW_W-1:0] window_len;

  assign walk_valid = cal_start || walk_active_q;
  assign walk_rail  = cal_start ? '0 : walk_rail_q;
  assign walk_last  = walk_rail == rail_idx_t'(NUM_RAILS - 1);
  assign window_len = (WINDOW_W'(1'b1) << cal_log2) - WINDOW_W'(1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_rail_q   <= '0;
    end else if (flush) begin
      walk_active_q <= 1'b0;
    end else if (walk_valid) begin
      walk_active_q <= !walk_last;
      walk_rail_q   <= walk_rail + 1'b1;
    end
  end

  // STAGE 1 READ
  // Voltage and current go to the operand flops of the 16 x 16 multiplier
  // that the voltage law uses at the start of the pass.
  logic [NUM_RAILS-1:0][DIFF_W-1:0] diff_q;
  logic [NUM_RAILS-1:0]             taint_q;

  tag_t                             tag1_q;
  logic [  POWER_W-1:0]             power1_q;

  assign mul_load  = walk_valid;
  assign mul_left  = volt_sample_q[walk_rail];
  assign mul_right = curr_sample_q[walk_rail];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag1_q <= '0;
    end else begin
      tag1_q.valid <= walk_valid && !flush;
      if (walk_valid) begin
        tag1_q.last  <= walk_last;
        tag1_q.rail  <= walk_rail;
        tag1_q.taint <= taint_q[walk_rail] || stale_sample_q[walk_rail];
      end
    end
  end

  assign stage_en[GATE_S1] = walk_valid;

  always_ff @(posedge stage_clk[GATE_S1] or negedge rst_n) begin
    if (!rst_n) begin
      power1_q <= '0;
    end else begin
      power1_q <= rail_power_q[walk_rail];
    end
  end

  // STAGE 2 TELEMETRY PRODUCT
  tag_t                   tag2_q;
  logic [TEL_POWER_W-1:0] tel_power2_q;
  logic [    POWER_W-1:0] power2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag2_q <= '0;
    end else begin
      if (tag1_q.valid) begin
        tag2_q <= tag1_q;
      end
      tag2_q.valid <= tag1_q.valid && !flush;
    end
  end

  assign stage_en[GATE_S2] = tag1_q.valid;

  always_ff @(posedge stage_clk[GATE_S2] or negedge rst_n) begin
    if (!rst_n) begin
      tel_power2_q <= '0;
      power2_q     <= '0;
    end else begin
      tel_power2_q <= TEL_POWER_W'(mul_product >> TEL_SHIFT);
      power2_q     <= power1_q;
    end
  end

  // STAGE 3 ERROR
  tag_t                    tag3_q;
  logic signed [ERR_W-1:0] error3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag3_q <= '0;
    end else begin
      if (tag2_q.valid) begin
        tag3_q <= tag2_q;
      end
      tag3_q.valid <= tag2_q.valid && !flush;
    end
  end

  assign stage_en[GATE_S3] = tag2_q.valid;

  always_ff @(posedge stage_clk[GATE_S3] or negedge rst_n) begin
    if (!rst_n) begin
      error3_q <= '0;
    end else begin
      error3_q <= $signed(ERR_W'(tel_power2_q)) - $signed(ERR_W'(power2_q));
    end
  end

  // STAGE 4 DIFFERENCE SUM, LOW HALF
  logic [DIFF_HALF_W:0] diff_low_sum;

  assign diff_low_sum = {1'b0, diff_q[tag3_q.rail][DIFF_HALF_W-1:0]}
      + {1'b0, DIFF_HALF_W'(error3_q)};

  tag_t                   tag4_q;
  logic [  DIFF_HALF_W:0] diff_low4_q;
  logic [DIFF_HALF_W-1:0] diff_high4_q;
  logic [DIFF_HALF_W-1:0] error_high4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag4_q <= '0;
    end else begin
      if (tag3_q.valid) begin
        tag4_q <= tag3_q;
      end
      tag4_q.valid <= tag3_q.valid && !flush;
    end
  end

  assign stage_en[GATE_S4] = tag3_q.valid;

  always_ff @(posedge stage_clk[GATE_S4] or negedge rst_n) begin
    if (!rst_n) begin
      diff_low4_q   <= '0;
      diff_high4_q  <= '0;
      error_high4_q <= '0;
    end else begin
      diff_low4_q   <= diff_low_sum;
      diff_high4_q  <= diff_q[tag3_q.rail][DIFF_W-1-:DIFF_HALF_W];
      error_high4_q <= DIFF_HALF_W'($unsigned(error3_q >>> DIFF_HALF_W));
    end
  end

  // STAGE 5 DIFFERENCE SUM, HIGH HALF
  logic [DIFF_HALF_W-1:0] diff_high_sum;
  logic [     DIFF_W-1:0] diff_new;

  assign diff_high_sum = diff_high4_q + error_high4_q + DIFF_HALF_W'(diff_low4_q[DIFF_HALF_W]);
  assign diff_new = {diff_high_sum, diff_low4_q[DIFF_HALF_W-1:0]};

  tag_t                     tag5_q;
  logic signed [DIFF_W-1:0] diff5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag5_q <= '0;
    end else begin
      if (tag4_q.valid) begin
        tag5_q <= tag4_q;
      end
      tag5_q.valid <= tag4_q.valid && !flush;
    end
  end

  assign stage_en[GATE_S5] = tag4_q.valid;

  always_ff @(posedge stage_clk[GATE_S5] or negedge rst_n) begin
    if (!rst_n) begin
      diff5_q <= '0;
    end else begin
      diff5_q <= $signed(diff_new);
    end
  end

  // STAGE 6 STEP
  logic        [       4:0] step_shift;
  logic signed [DIFF_W-1:0] step_full;

  assign step_shift = {1'b0, cal_log2} + {1'b0, cal_step_shift};
  assign step_full  = diff5_q >>> step_shift;

  tag_t                     tag6_q;
  logic signed [STEP_W-1:0] step6_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag6_q <= '0;
    end else begin
      if (tag5_q.valid) begin
        tag6_q <= tag5_q;
      end
      tag6_q.valid <= tag5_q.valid && !flush;
    end
  end

  assign stage_en[GATE_S6] = tag5_q.valid;

  always_ff @(posedge stage_clk[GATE_S6] or negedge rst_n) begin
    if (!rst_n) begin
      step6_q <= '0;
    end else if (step_full > $signed(DIFF_W'(GAIN_MAX))) begin
      step6_q <= $signed(STEP_W'(GAIN_MAX));
    end else if (step_full < -$signed(DIFF_W'(GAIN_MAX))) begin
      step6_q <= -$signed(STEP_W'(GAIN_MAX));
    end else begin
      step6_q <= STEP_W'(step_full);
    end
  end

  // GAIN UPDATE
  logic signed [STEP_W-1:0] gain_sum;
  logic        [GAIN_W-1:0] gain_next;

  assign gain_sum = $signed(STEP_W'(gain_q[tag6_q.rail])) + step6_q;

  always_comb begin
    if (gain_sum < $signed(STEP_W'(GAIN_MIN))) begin
      gain_next = GAIN_MIN;
    end else if (gain_sum > $signed(STEP_W'(GAIN_MAX))) begin
      gain_next = GAIN_MAX;
    end else begin
      gain_next = GAIN_W'($unsigned(gain_sum));
    end
  end

  assign cal_done = tag6_q.valid && tag6_q.last;

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_end_q <= 1'b0;
    end else if (cal_start) begin
      window_end_q <= window_q >= window_len;
    end
  end

  // Each rail's difference sum sits behind a gate of its own, opened by the
  // rail's write and by a pass with calibration off, which clears every sum.
  // The two never fall in one cycle, because the tick before the pass has
  // emptied the pipeline. The sums also take zeros in the cycle after reset.
  logic                 diff_clear;
  logic [   DIFF_W-1:0] diff_d;
  logic [NUM_RAILS-1:0] diff_write;
  logic [NUM_RAILS-1:0] diff_clk;

  assign diff_clear = start_q || window_end_q || gate_reset;
  assign diff_d     = diff_clear ? '0 : $unsigned(diff5_q);

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      diff_write[r] = (tag5_q.valid && tag5_q.rail == rail_idx_t'(r)) || (start_q && !cal_on);
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_diff_gates (
      .clk       (clk),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (diff_write),
      .clk_gated (diff_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_diff
    logic [DIFF_W-1:0] diff_rail_q;

    always_ff @(posedge diff_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        diff_rail_q <= '0;
      end else begin
        diff_rail_q <= diff_d;
      end
    end

    assign diff_q[r] = diff_rail_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        gain_q[r] <= GAIN_ONE;
      end
      gain_applied_q <= '0;
      taint_q        <= '0;
      window_q       <= '0;
    end else begin
      if (start_q) begin
        for (int unsigned r = 0; r < NUM_RAILS; r++) begin
          gain_applied_q[r] <= cal_on ? gain_q[r] : clamp_gain(gain_init[r]);
          if (!cal_on) begin
            gain_q[r] <= clamp_gain(gain_init[r]);
          end
        end
        if (!cal_on) begin
          taint_q  <= '0;
          window_q <= '0;
        end
      end else begin
        if (tag5_q.valid) begin
          taint_q[tag5_q.rail] <= window_end_q ? 1'b0 : tag5_q.taint;
        end
        if (tag6_q.valid && window_end_q && !tag6_q.taint) begin
          gain_q[tag6_q.rail] <= gain_next;
        end
        if (cal_done) begin
          window_q <= window_end_q ? '0 : window_q + 1'b1;
        end
      end

      // A pass cut short by a tick may have summed some rails and not others.
      if (taint) begin
        taint_q <= '1;
      end
    end
  end

endmodule
