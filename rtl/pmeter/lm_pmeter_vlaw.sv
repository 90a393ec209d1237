// Per-rail voltage factor of dynamic energy, computed once at the start of each pass.

module lm_pmeter_vlaw
  import lm_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   flush,
    input  logic                                   read_start,
    input  logic [NUM_RAILS-1:0][    VMODEL_W-1:0] vfseq_pmeter_vmean_q,
    input  logic [NUM_RAILS-1:0][VLAW_SLOPE_W-1:0] vlaw_slope,
    input  logic [NUM_RAILS-1:0][     VCODE_W-1:0] vlaw_vref,
    output logic [NUM_RAILS-1:0][    VSCALE_W-1:0] vscale_q
);

  localparam int unsigned VSQ_W = 2 * VMODEL_W;
  localparam int unsigned VSQ_FRAC = 2 * VMODEL_FRAC;
  localparam int unsigned DV_W = VMODEL_W + 1;
  localparam int unsigned TERM_W = VLAW_SLOPE_W + DV_W;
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
  logic                  walk_active_q;
  logic                  walk_active;
  logic [RAIL_IDX_W-1:0] walk_rail_q;
  logic                  walk_last;

  // The tick that raises read_start in the next cycle has already cleared
  // the rail count.
  assign walk_active = read_start || walk_active_q;
  assign walk_last   = walk_rail_q == RAIL_IDX_W'(NUM_RAILS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_rail_q   <= '0;
    end else if (flush) begin
      walk_active_q <= 1'b0;
      walk_rail_q   <= '0;
    end else if (walk_active) begin
      walk_active_q <= !walk_last;
      walk_rail_q   <= walk_last ? '0 : walk_rail_q + 1'b1;
    end
  end

  // STAGE 1 OPERANDS
  tag_t                           tag1_q;
  logic        [    VMODEL_W-1:0] volt1_q;
  logic signed [VLAW_SLOPE_W-1:0] slope1_q;
  logic        [     VCODE_W-1:0] vref1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag1_q   <= '0;
      volt1_q  <= '0;
      slope1_q <= '0;
      vref1_q  <= '0;
    end else begin
      tag1_q.valid <= walk_active && !flush;
      if (walk_active) begin
        tag1_q.rail <= walk_rail_q;
        volt1_q     <= vfseq_pmeter_vmean_q[walk_rail_q];
        slope1_q    <= $signed(vlaw_slope[walk_rail_q]);
        vref1_q     <= vlaw_vref[walk_rail_q];
      end
    end
  end

  // STAGE 2 SQUARE AND OFFSET
  tag_t                           tag2_q;
  logic        [    VSCALE_W-1:0] vsq2_q;
  logic signed [        DV_W-1:0] dv2_q;
  logic signed [VLAW_SLOPE_W-1:0] slope2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag2_q   <= '0;
      vsq2_q   <= '0;
      dv2_q    <= '0;
      slope2_q <= '0;
    end else begin
      if (tag1_q.valid) begin
        tag2_q   <= tag1_q;
        vsq2_q   <= VSCALE_W'((VSQ_W'(volt1_q) * VSQ_W'(volt1_q)) >> VSQ_FRAC);
        dv2_q    <= $signed({1'b0, volt1_q}) - $signed({1'b0, vref1_q, VMODEL_FRAC'(0)});
        slope2_q <= slope1_q;
      end
      tag2_q.valid <= tag1_q.valid && !flush;
    end
  end

  // STAGE 3 SLOPE PRODUCT
  tag_t                       tag3_q;
  logic        [VSCALE_W-1:0] vsq3_q;
  logic signed [  TERM_W-1:0] term3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag3_q  <= '0;
      vsq3_q  <= '0;
      term3_q <= '0;
    end else begin
      if (tag2_q.valid) begin
        tag3_q  <= tag2_q;
        vsq3_q  <= vsq2_q;
        term3_q <= TERM_W'(slope2_q) * TERM_W'(dv2_q);
      end
      tag3_q.valid <= tag2_q.valid && !flush;
    end
  end

  // STAGE 4 LAW FACTOR
  // The factor is clamped to [0, 2 - 2^-15], which no slope in range reaches
  // inside the operating voltages.
  logic signed [LAW_SUM_W-1:0] law_sum;
  logic        [    LAW_W-1:0] law_clamped;

  assign law_sum = LAW_ONE + LAW_SUM_W'(term3_q >>> TERM_SHIFT);
  assign law_clamped = (law_sum < 0) ? '0 : (law_sum > LAW_MAX) ? '1 : LAW_W'($unsigned(law_sum));

  tag_t                tag4_q;
  logic [VSCALE_W-1:0] vsq4_q;
  logic [   LAW_W-1:0] law4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag4_q <= '0;
      vsq4_q <= '0;
      law4_q <= '0;
    end else begin
      if (tag3_q.valid) begin
        tag4_q <= tag3_q;
        vsq4_q <= vsq3_q;
        law4_q <= law_clamped;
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
        scaled5_q <= SCALED_W'(vsq4_q) * SCALED_W'(law4_q);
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
