// Per-rail voltage factor of dynamic energy, computed once at the start of each pass.

module lm_pmeter_vlaw
  import lm_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    flush,
    input  logic                                    read_start,
    input  logic [ NUM_RAILS-1:0][    VMODEL_W-1:0] vfseq_pmeter_vmean_q,
    input  logic [ NUM_RAILS-1:0][VLAW_SLOPE_W-1:0] vlaw_slope,
    input  logic [ NUM_RAILS-1:0][     VCODE_W-1:0] vlaw_vref,
    output logic                                    mul_load,
    output logic [  VSCALE_W-1:0]                   mul_left,
    output logic [  VSCALE_W-1:0]                   mul_right,
    input  logic [2*VSCALE_W-1:0]                   mul_product,
    output logic [ NUM_RAILS-1:0][    VSCALE_W-1:0] vscale_q
);

  localparam int unsigned VSQ_FRAC = 2 * VMODEL_FRAC;
  localparam int unsigned MUL_W = VMODEL_W + 1;  // signed operands of the shared multiplier
  localparam int unsigned PROD_W = 2 * MUL_W;
  localparam int unsigned TERM_W = VLAW_SLOPE_W + MUL_W;
  localparam int unsigned TERM_SHIFT = 5;  // 2^-20 to 2^-15
  localparam int unsigned LAW_W = 16;  // u1.15
  localparam int unsigned LAW_FRAC = 15;
  localparam int unsigned LAW_SUM_W = TERM_W + 1;
  localparam int unsigned SCALED_W = VSCALE_W + LAW_W;
  localparam logic signed [LAW_SUM_W-1:0] LAW_ONE = LAW_SUM_W'(1 << LAW_FRAC);
  localparam logic signed [LAW_SUM_W-1:0] LAW_MAX = LAW_SUM_W'((1 << LAW_W) - 1);
  localparam logic [VSCALE_W-1:0] VSCALE_MAX = '1;

  typedef struct packed {
    logic                  valid;
    logic [RAIL_IDX_W-1:0] rail;
  } tag_t;

  // RAIL WALK
  // One rail every second cycle, so that the square and the slope product
  // share one multiplier.
  logic                  walk_active_q;
  logic                  walk_active;
  logic                  walk_second_q;
  logic                  walk_issue;
  logic [RAIL_IDX_W-1:0] walk_rail_q;
  logic                  walk_last;

  // The tick that raises read_start in the next cycle has already cleared
  // the rail count.
  assign walk_active = read_start || walk_active_q;
  assign walk_issue  = walk_active && !walk_second_q;
  assign walk_last   = walk_rail_q == RAIL_IDX_W'(NUM_RAILS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_second_q <= 1'b0;
      walk_rail_q   <= '0;
    end else if (flush) begin
      walk_active_q <= 1'b0;
      walk_second_q <= 1'b0;
      walk_rail_q   <= '0;
    end else if (walk_issue) begin
      walk_active_q <= 1'b1;
      walk_second_q <= 1'b1;
    end else if (walk_active) begin
      walk_active_q <= !walk_last;
      walk_second_q <= 1'b0;
      walk_rail_q   <= walk_last ? '0 : walk_rail_q + 1'b1;
    end
  end

  // STAGE 1 OPERANDS
  tag_t                           tag1_q;
  logic                           second1_q;
  logic        [    VMODEL_W-1:0] volt1_q;
  logic signed [VLAW_SLOPE_W-1:0] slope1_q;
  logic        [     VCODE_W-1:0] vref1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag1_q    <= '0;
      second1_q <= 1'b0;
      volt1_q   <= '0;
      slope1_q  <= '0;
      vref1_q   <= '0;
    end else begin
      tag1_q.valid <= walk_issue && !flush;
      second1_q    <= tag1_q.valid && !flush;
      if (walk_issue) begin
        tag1_q.rail <= walk_rail_q;
        volt1_q     <= vfseq_pmeter_vmean_q[walk_rail_q];
        slope1_q    <= $signed(vlaw_slope[walk_rail_q]);
        vref1_q     <= vlaw_vref[walk_rail_q];
      end
    end
  end

  // STAGE 2 MULTIPLIER OPERANDS
  // The voltage twice in the first cycle, the slope and the offset in the
  // second.
  tag_t                    tag2_q;
  logic                    second2_q;
  logic signed [MUL_W-1:0] left2_q;
  logic signed [MUL_W-1:0] right2_q;
  logic signed [MUL_W-1:0] volt_operand;

  assign volt_operand = $signed({1'b0, volt1_q});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag2_q    <= '0;
      second2_q <= 1'b0;
      left2_q   <= '0;
      right2_q  <= '0;
    end else begin
      if (tag1_q.valid) begin
        tag2_q   <= tag1_q;
        left2_q  <= volt_operand;
        right2_q <= volt_operand;
      end else if (second1_q) begin
        left2_q  <= MUL_W'(slope1_q);
        right2_q <= volt_operand - $signed({1'b0, vref1_q, VMODEL_FRAC'(0)});
      end
      tag2_q.valid <= tag1_q.valid && !flush;
      second2_q    <= tag2_q.valid && !flush;
    end
  end

  // STAGE 3 SQUARE, THEN SLOPE PRODUCT
  tag_t                       tag3_q;
  logic        [VSCALE_W-1:0] vsq3_q;
  logic signed [  TERM_W-1:0] term3_q;
  logic signed [  PROD_W-1:0] product;

  assign product = PROD_W'(left2_q) * PROD_W'(right2_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag3_q  <= '0;
      vsq3_q  <= '0;
      term3_q <= '0;
    end else begin
      if (tag2_q.valid) begin
        vsq3_q <= VSCALE_W'($unsigned(product >>> VSQ_FRAC));
      end
      if (second2_q) begin
        tag3_q  <= tag2_q;
        term3_q <= TERM_W'(product);
      end
      tag3_q.valid <= second2_q && !flush;
    end
  end

  // STAGE 4 LAW FACTOR
  // The factor is clamped to [0, 2 - 2^-15]. Only slopes far above those of
  // bring-up reach the clamp inside the operating voltages.
  logic signed [LAW_SUM_W-1:0] law_sum;
  logic        [    LAW_W-1:0] law_clamped;

  assign law_sum = LAW_ONE + LAW_SUM_W'(term3_q >>> TERM_SHIFT);
  assign law_clamped = (law_sum < 0) ? '0 : (law_sum > LAW_MAX) ? '1 : LAW_W'($unsigned(law_sum));

  // The square and the factor go to the operand flops of the 16 x 16
  // multiplier that calibration uses at the end of the pass.
  tag_t tag4_q;

  assign mul_load  = tag3_q.valid;
  assign mul_left  = vsq3_q;
  assign mul_right = law_clamped;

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

  // STAGE 5 SCALE PRODUCT
  tag_t                tag5_q;
  logic [SCALED_W-1:0] scaled5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag5_q    <= '0;
      scaled5_q <= '0;
    end else begin
      if (tag4_q.valid) begin
        tag5_q    <= tag4_q;
        scaled5_q <= mul_product;
      end
      tag5_q.valid <= tag4_q.valid && !flush;
    end
  end

  // STAGE 6 SATURATE AND WRITE
  logic [SCALED_W-1:0] scaled_shifted;

  assign scaled_shifted = scaled5_q >> LAW_FRAC;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vscale_q <= '0;
    end else if (tag5_q.valid) begin
      vscale_q[tag5_q.rail] <= (scaled_shifted[SCALED_W-1:VSCALE_W] != '0) ? VSCALE_MAX
          : scaled_shifted[VSCALE_W-1:0];
    end
  end

endmodule
