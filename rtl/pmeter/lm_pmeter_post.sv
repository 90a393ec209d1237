// Per-core voltage scaling, leakage interpolation, gain and rail sums.

module lm_pmeter_post
  import lm_pkg::*;
#(
    parameter int unsigned ACC_W = 32
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             test_mode,
    input  logic                                             gate_reset,
    input  logic                                             flush,
    input  logic                                             stream_valid,
    input  logic                                             stream_first,
    input  logic                                             stream_last,
    input  logic                                             stream_rail_first,
    input  logic [             CORE_IDX_W-1:0]               stream_core,
    input  logic [             RAIL_IDX_W-1:0]               stream_rail,
    input  logic [                  ACC_W-1:0]               stream_energy,
    input  logic [              NUM_RAILS-1:0][VMODEL_W-1:0] vfseq_pmeter_vmean_q,
    input  logic [              NUM_RAILS-1:0][VSCALE_W-1:0] vscale_q,
    input  logic [              NUM_CORES-1:0][  TEMP_W-1:0] therm_pmeter_temp_q,
    input  logic [LEAK_POINTS*LEAK_POINTS-1:0][  LEAK_W-1:0] leak,
    input  logic [                        4:0]               dyn_shift,
    input  logic [              NUM_RAILS-1:0][  GAIN_W-1:0] gain_applied_q,
    output logic [              NUM_CORES-1:0][ POWER_W-1:0] core_power_q,
    output logic [              NUM_RAILS-1:0][ POWER_W-1:0] rail_power_q,
    output logic [                POWER_W-1:0]               pkg_power_q,
    output logic                                             post_done_q
);

  localparam int unsigned HALF_W = ACC_W / 2;
  localparam int unsigned DYN_W = ACC_W + VSCALE_W;
  localparam int unsigned PART_W = HALF_W + VSCALE_W;
  localparam int unsigned LEAK_IDX_W = $clog2(LEAK_POINTS);
  localparam int unsigned VFRAC_W = VMODEL_W - LEAK_IDX_W;
  localparam int unsigned TFRAC_W = TEMP_W - LEAK_IDX_W;
  localparam int unsigned LDIFF_W = LEAK_W + 1;
  localparam int unsigned VSTEP_W = LDIFF_W + VFRAC_W + 1;
  localparam int unsigned TSTEP_W = LDIFF_W + TFRAC_W + 1;
  localparam int unsigned ESUM_W = POWER_W + 1;
  localparam int unsigned GSPLIT_W = POWER_W / 2;
  localparam int unsigned GPART_W = GSPLIT_W + GAIN_W;
  localparam int unsigned GPROD_W = POWER_W + GAIN_W + 1;
  localparam int unsigned GAIN_FRAC = 14;
  localparam logic [POWER_W-1:0] POWER_MAX = '1;

  typedef logic [LEAK_IDX_W-1:0] leak_idx_t;
  typedef logic [LEAK_POINTS-1:0][LEAK_POINTS-1:0][LEAK_W-1:0] leak_table_t;  // temperature, voltage

  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic                  rail_first;
    logic [RAIL_IDX_W-1:0] rail;
  } tag_t;

  function automatic leak_idx_t next_point(leak_idx_t point);
    return (point == leak_idx_t'(LEAK_POINTS - 1)) ? point : point + 1'b1;
  endfunction

  // CLOCK GATES
  // The data flops of each stage sit behind a gate opened by the valid flag
  // that loads them, and the tags stay on the unit clock. Every gate is also
  // open through reset and the cycle after it, so that the gated flops take a
  // reset that has no falling edge.
  localparam int unsigned GATE_S1 = 0;
  localparam int unsigned GATE_S2_FIRST = 1;
  localparam int unsigned GATE_S2_BOTH = 2;
  localparam int unsigned GATE_S3_FIRST = 3;
  localparam int unsigned GATE_S3_SECOND = 4;
  localparam int unsigned GATE_S4 = 5;
  localparam int unsigned GATE_S5 = 6;
  localparam int unsigned GATE_S6 = 7;
  localparam int unsigned GATE_S7 = 8;
  localparam int unsigned GATE_S8_FIRST = 9;
  localparam int unsigned GATE_S8_BOTH = 10;
  localparam int unsigned GATE_S9_FIRST = 11;
  localparam int unsigned GATE_S9_SECOND = 12;
  localparam int unsigned GATE_S10 = 13;
  localparam int unsigned GATE_S11 = 14;
  localparam int unsigned GATE_OUT = 15;
  localparam int unsigned NUM_GATES = 16;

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

  // STAGE 1 OPERANDS
  // A core arrives every second cycle at most, so each stage holds its
  // registers for two cycles. Stages 2, 3 and 9 use the second cycle for the
  // other half of their work on the same core.
  tag_t                tag1_q;
  logic                second1_q;
  logic [   ACC_W-1:0] energy1_q;
  logic [VMODEL_W-1:0] volt1_q;
  logic [  TEMP_W-1:0] temp1_q;
  logic [  GAIN_W-1:0] gain1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag1_q    <= '0;
      second1_q <= 1'b0;
    end else begin
      tag1_q.valid <= stream_valid && !flush;
      second1_q    <= tag1_q.valid && !flush;
      if (stream_valid) begin
        tag1_q.first      <= stream_first;
        tag1_q.last       <= stream_last;
        tag1_q.rail_first <= stream_rail_first;
        tag1_q.rail       <= stream_rail;
      end
    end
  end

  assign stage_en[GATE_S1] = stream_valid;

  always_ff @(posedge stage_clk[GATE_S1] or negedge rst_n) begin
    if (!rst_n) begin
      energy1_q <= '0;
      volt1_q   <= '0;
      temp1_q   <= '0;
      gain1_q   <= '0;
    end else begin
      energy1_q <= stream_energy;
      volt1_q   <= vfseq_pmeter_vmean_q[stream_rail];
      temp1_q   <= therm_pmeter_temp_q[stream_core];
      gain1_q   <= gain_applied_q[stream_rail];
    end
  end

  // STAGE 2 VOLTAGE FACTOR AND TABLE READ
  // The first cycle reads the lower temperature row and the second the upper
  // one, each as a pair of neighbouring voltage points.
  leak_idx_t                                 volt_lo;
  leak_idx_t                                 volt_hi;
  leak_idx_t                                 temp_lo;
  leak_idx_t                                 temp_row;
  leak_table_t                               leak_table;
  logic        [LEAK_POINTS-1:0][LEAK_W-1:0] leak_row;
  logic        [     LEAK_W-1:0]             leak_base;
  logic        [     LEAK_W-1:0]             leak_next;

  assign volt_lo = volt1_q[VMODEL_W-1-:LEAK_IDX_W];
  assign temp_lo = temp1_q[TEMP_W-1-:LEAK_IDX_W];
  assign volt_hi = next_point(volt_lo);
  assign temp_row = second1_q ? next_point(temp_lo) : temp_lo;
  assign leak_table = leak_table_t'(leak);
  assign leak_row = leak_table[temp_row];
  assign leak_base = leak_row[volt_lo];
  assign leak_next = leak_row[volt_hi];

  tag_t                       tag2_q;
  logic                       second2_q;
  logic        [  HALF_W-1:0] energy_half2_q;  // upper half, then lower half
  logic        [VSCALE_W-1:0] vsq2_q;
  logic        [  LEAK_W-1:0] leak_base2_q;  // lower row, then upper row
  logic signed [ LDIFF_W-1:0] vdiff2_q;
  logic        [ VFRAC_W-1:0] vfrac2_q;
  logic        [ TFRAC_W-1:0] tfrac2_q;
  logic        [  GAIN_W-1:0] gain2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag2_q    <= '0;
      second2_q <= 1'b0;
    end else begin
      if (tag1_q.valid) begin
        tag2_q <= tag1_q;
      end
      tag2_q.valid <= tag1_q.valid && !flush;
      second2_q    <= tag2_q.valid && !flush;
    end
  end

  assign stage_en[GATE_S2_FIRST] = tag1_q.valid;
  assign stage_en[GATE_S2_BOTH]  = tag1_q.valid || second1_q;

  always_ff @(posedge stage_clk[GATE_S2_FIRST] or negedge rst_n) begin
    if (!rst_n) begin
      vsq2_q   <= '0;
      vfrac2_q <= '0;
      tfrac2_q <= '0;
      gain2_q  <= '0;
    end else begin
      vsq2_q   <= vscale_q[tag1_q.rail];
      vfrac2_q <= volt1_q[VFRAC_W-1:0];
      tfrac2_q <= temp1_q[TFRAC_W-1:0];
      gain2_q  <= gain1_q;
    end
  end

  always_ff @(posedge stage_clk[GATE_S2_BOTH] or negedge rst_n) begin
    if (!rst_n) begin
      energy_half2_q <= '0;
      leak_base2_q   <= '0;
      vdiff2_q       <= '0;
    end else begin
      energy_half2_q <= tag1_q.valid ? energy1_q[ACC_W-1-:HALF_W] : energy1_q[HALF_W-1:0];
      leak_base2_q   <= leak_base;
      vdiff2_q       <= $signed({1'b0, leak_next}) - $signed({1'b0, leak_base});
    end
  end

  // STAGE 3 PRODUCTS
  // One multiplier of each kind, upper energy half and lower row in the
  // first cycle, lower energy half and upper row in the second.
  tag_t                      tag3_q;
  logic        [ PART_W-1:0] dyn_hi3_q;
  logic        [ PART_W-1:0] dyn_lo3_q;
  logic signed [VSTEP_W-1:0] vstep_lo3_q;
  logic signed [VSTEP_W-1:0] vstep_hi3_q;
  logic        [ LEAK_W-1:0] leak_ll3_q;
  logic        [ LEAK_W-1:0] leak_hl3_q;
  logic        [TFRAC_W-1:0] tfrac3_q;
  logic        [ GAIN_W-1:0] gain3_q;
  logic        [ PART_W-1:0] dyn_product;
  logic signed [VSTEP_W-1:0] vstep_product;

  assign dyn_product   = PART_W'(energy_half2_q) * PART_W'(vsq2_q);
  assign vstep_product = VSTEP_W'(vdiff2_q) * VSTEP_W'($signed({1'b0, vfrac2_q}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag3_q <= '0;
    end else begin
      if (second2_q) begin
        tag3_q <= tag2_q;
      end
      tag3_q.valid <= second2_q && !flush;
    end
  end

  assign stage_en[GATE_S3_FIRST]  = tag2_q.valid;
  assign stage_en[GATE_S3_SECOND] = second2_q;

  always_ff @(posedge stage_clk[GATE_S3_FIRST] or negedge rst_n) begin
    if (!rst_n) begin
      dyn_hi3_q   <= '0;
      vstep_lo3_q <= '0;
      leak_ll3_q  <= '0;
    end else begin
      dyn_hi3_q   <= dyn_product;
      vstep_lo3_q <= vstep_product;
      leak_ll3_q  <= leak_base2_q;
    end
  end

  always_ff @(posedge stage_clk[GATE_S3_SECOND] or negedge rst_n) begin
    if (!rst_n) begin
      dyn_lo3_q   <= '0;
      vstep_hi3_q <= '0;
      leak_hl3_q  <= '0;
      tfrac3_q    <= '0;
      gain3_q     <= '0;
    end else begin
      dyn_lo3_q   <= dyn_product;
      vstep_hi3_q <= vstep_product;
      leak_hl3_q  <= leak_base2_q;
      tfrac3_q    <= tfrac2_q;
      gain3_q     <= gain2_q;
    end
  end

  // STAGE 4 COMBINE
  logic signed [VSTEP_W-1:0] vstep_lo_shifted;
  logic signed [VSTEP_W-1:0] vstep_hi_shifted;
  logic        [ LEAK_W-1:0] leak_lo_sum;
  logic        [ LEAK_W-1:0] leak_hi_sum;

  assign vstep_lo_shifted = vstep_lo3_q >>> VFRAC_W;
  assign vstep_hi_shifted = vstep_hi3_q >>> VFRAC_W;
  assign leak_lo_sum = LEAK_W'($unsigned(VSTEP_W'($signed({1'b0, leak_ll3_q})) + vstep_lo_shifted));
  assign leak_hi_sum = LEAK_W'($unsigned(VSTEP_W'($signed({1'b0, leak_hl3_q})) + vstep_hi_shifted));

  tag_t               tag4_q;
  logic [  DYN_W-1:0] dyn4_q;
  logic [ LEAK_W-1:0] leak_lo4_q;
  logic [ LEAK_W-1:0] leak_hi4_q;
  logic [TFRAC_W-1:0] tfrac4_q;
  logic [ GAIN_W-1:0] gain4_q;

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
      dyn4_q     <= '0;
      leak_lo4_q <= '0;
      leak_hi4_q <= '0;
      tfrac4_q   <= '0;
      gain4_q    <= '0;
    end else begin
      dyn4_q     <= (DYN_W'(dyn_hi3_q) << HALF_W) + DYN_W'(dyn_lo3_q);
      leak_lo4_q <= leak_lo_sum;
      leak_hi4_q <= leak_hi_sum;
      tfrac4_q   <= tfrac3_q;
      gain4_q    <= gain3_q;
    end
  end

  // STAGE 5 SHIFT AND TEMPERATURE STEP
  logic [DYN_W-1:0] dyn_shifted;

  assign dyn_shifted = dyn4_q >> dyn_shift;

  tag_t                      tag5_q;
  logic        [POWER_W-1:0] dyn5_q;
  logic signed [LDIFF_W-1:0] tdiff5_q;
  logic        [ LEAK_W-1:0] leak_lo5_q;
  logic        [TFRAC_W-1:0] tfrac5_q;
  logic        [ GAIN_W-1:0] gain5_q;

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
      dyn5_q     <= '0;
      tdiff5_q   <= '0;
      leak_lo5_q <= '0;
      tfrac5_q   <= '0;
      gain5_q    <= '0;
    end else begin
      dyn5_q     <= (dyn_shifted[DYN_W-1:POWER_W] != '0) ? POWER_MAX : dyn_shifted[POWER_W-1:0];
      tdiff5_q   <= $signed({1'b0, leak_hi4_q}) - $signed({1'b0, leak_lo4_q});
      leak_lo5_q <= leak_lo4_q;
      tfrac5_q   <= tfrac4_q;
      gain5_q    <= gain4_q;
    end
  end

  // STAGE 6 TEMPERATURE PRODUCT
  tag_t                      tag6_q;
  logic        [POWER_W-1:0] dyn6_q;
  logic signed [TSTEP_W-1:0] tstep6_q;
  logic        [ LEAK_W-1:0] leak_lo6_q;
  logic        [ GAIN_W-1:0] gain6_q;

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
      dyn6_q     <= '0;
      tstep6_q   <= '0;
      leak_lo6_q <= '0;
      gain6_q    <= '0;
    end else begin
      dyn6_q     <= dyn5_q;
      tstep6_q   <= TSTEP_W'(tdiff5_q) * TSTEP_W'($signed({1'b0, tfrac5_q}));
      leak_lo6_q <= leak_lo5_q;
      gain6_q    <= gain5_q;
    end
  end

  // STAGE 7 LEAKAGE
  logic signed [TSTEP_W-1:0] tstep_shifted;
  logic        [ LEAK_W-1:0] leak_sum;

  assign tstep_shifted = tstep6_q >>> TFRAC_W;
  assign leak_sum = LEAK_W'($unsigned(TSTEP_W'($signed({1'b0, leak_lo6_q})) + tstep_shifted));

  tag_t               tag7_q;
  logic [POWER_W-1:0] dyn7_q;
  logic [ LEAK_W-1:0] leak7_q;
  logic [ GAIN_W-1:0] gain7_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag7_q <= '0;
    end else begin
      if (tag6_q.valid) begin
        tag7_q <= tag6_q;
      end
      tag7_q.valid <= tag6_q.valid && !flush;
    end
  end

  assign stage_en[GATE_S7] = tag6_q.valid;

  always_ff @(posedge stage_clk[GATE_S7] or negedge rst_n) begin
    if (!rst_n) begin
      dyn7_q  <= '0;
      leak7_q <= '0;
      gain7_q <= '0;
    end else begin
      dyn7_q  <= dyn6_q;
      leak7_q <= leak_sum;
      gain7_q <= gain6_q;
    end
  end

  // STAGE 8 CORE ESTIMATE
  logic [ESUM_W-1:0] estimate_sum;

  assign estimate_sum = ESUM_W'(dyn7_q) + ESUM_W'(leak7_q);

  tag_t                tag8_q;
  logic                second8_q;
  logic [GSPLIT_W-1:0] estimate_half8_q;  // upper half, then lower half
  logic [GSPLIT_W-1:0] estimate_low8_q;
  logic [  GAIN_W-1:0] gain8_q;
  logic [ POWER_W-1:0] estimate;

  assign estimate = estimate_sum[POWER_W] ? POWER_MAX : estimate_sum[POWER_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag8_q    <= '0;
      second8_q <= 1'b0;
    end else begin
      if (tag7_q.valid) begin
        tag8_q <= tag7_q;
      end
      tag8_q.valid <= tag7_q.valid && !flush;
      second8_q    <= tag8_q.valid && !flush;
    end
  end

  assign stage_en[GATE_S8_FIRST] = tag7_q.valid;
  assign stage_en[GATE_S8_BOTH]  = tag7_q.valid || tag8_q.valid;

  always_ff @(posedge stage_clk[GATE_S8_FIRST] or negedge rst_n) begin
    if (!rst_n) begin
      estimate_low8_q <= '0;
      gain8_q         <= '0;
    end else begin
      estimate_low8_q <= estimate[GSPLIT_W-1:0];
      gain8_q         <= gain7_q;
    end
  end

  always_ff @(posedge stage_clk[GATE_S8_BOTH] or negedge rst_n) begin
    if (!rst_n) begin
      estimate_half8_q <= '0;
    end else begin
      estimate_half8_q <= tag7_q.valid ? estimate[POWER_W-1-:GSPLIT_W] : estimate_low8_q;
    end
  end

  // STAGE 9 GAIN PRODUCTS
  // One multiplier, upper half in the first cycle and lower half in the second
  tag_t               tag9_q;
  logic [GPART_W-1:0] gain_hi9_q;
  logic [GPART_W-1:0] gain_lo9_q;
  logic [GPART_W-1:0] gain_product;

  assign gain_product = GPART_W'(estimate_half8_q) * GPART_W'(gain8_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag9_q <= '0;
    end else begin
      if (second8_q) begin
        tag9_q <= tag8_q;
      end
      tag9_q.valid <= second8_q && !flush;
    end
  end

  assign stage_en[GATE_S9_FIRST]  = tag8_q.valid;
  assign stage_en[GATE_S9_SECOND] = second8_q;

  always_ff @(posedge stage_clk[GATE_S9_FIRST] or negedge rst_n) begin
    if (!rst_n) begin
      gain_hi9_q <= '0;
    end else begin
      gain_hi9_q <= gain_product;
    end
  end

  always_ff @(posedge stage_clk[GATE_S9_SECOND] or negedge rst_n) begin
    if (!rst_n) begin
      gain_lo9_q <= '0;
    end else begin
      gain_lo9_q <= gain_product;
    end
  end

  // STAGE 10 GAIN SUM
  tag_t               tag10_q;
  logic [GPROD_W-1:0] gained10_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag10_q <= '0;
    end else begin
      if (tag9_q.valid) begin
        tag10_q <= tag9_q;
      end
      tag10_q.valid <= tag9_q.valid && !flush;
    end
  end

  assign stage_en[GATE_S10] = tag9_q.valid;

  always_ff @(posedge stage_clk[GATE_S10] or negedge rst_n) begin
    if (!rst_n) begin
      gained10_q <= '0;
    end else begin
      gained10_q <= (GPROD_W'(gain_hi9_q) << GSPLIT_W) + GPROD_W'(gain_lo9_q);
    end
  end

  // STAGE 11 CORE POWER
  logic [GPROD_W-1:0] gained_shifted;

  assign gained_shifted = gained10_q >> GAIN_FRAC;

  tag_t               tag11_q;
  logic [POWER_W-1:0] power11_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag11_q <= '0;
    end else begin
      if (tag10_q.valid) begin
        tag11_q <= tag10_q;
      end
      tag11_q.valid <= tag10_q.valid && !flush;
    end
  end

  assign stage_en[GATE_S11] = tag10_q.valid;

  always_ff @(posedge stage_clk[GATE_S11] or negedge rst_n) begin
    if (!rst_n) begin
      power11_q <= '0;
    end else begin
      power11_q <= (gained_shifted[GPROD_W-1:POWER_W] != '0) ? POWER_MAX
          : gained_shifted[POWER_W-1:0];
    end
  end

  // STAGE 12 RAIL AND PACKAGE SUMS
  logic [ESUM_W-1:0] rail_sum;
  logic [ESUM_W-1:0] pkg_sum;

  assign rail_sum = ESUM_W'(rail_power_q[tag11_q.rail]) + ESUM_W'(power11_q);
  assign pkg_sum = ESUM_W'(pkg_power_q) + ESUM_W'(power11_q);

  // The cores arrive in order, so the core powers are a shift register that
  // every core moves by one. A full pass leaves core c at index c, and a pass
  // cut short is never published.
  assign stage_en[GATE_OUT] = tag11_q.valid;

  always_ff @(posedge stage_clk[GATE_OUT] or negedge rst_n) begin
    if (!rst_n) begin
      core_power_q <= '0;
      rail_power_q <= '0;
      pkg_power_q  <= '0;
    end else begin
      for (int unsigned c = 0; c + 1 < NUM_CORES; c++) begin
        core_power_q[c] <= core_power_q[c+1];
      end
      core_power_q[NUM_CORES-1] <= power11_q;
      if (tag11_q.rail_first) begin
        rail_power_q[tag11_q.rail] <= power11_q;
      end else begin
        rail_power_q[tag11_q.rail] <= rail_sum[POWER_W] ? POWER_MAX : rail_sum[POWER_W-1:0];
      end
      if (tag11_q.first) begin
        pkg_power_q <= power11_q;
      end else begin
        pkg_power_q <= pkg_sum[POWER_W] ? POWER_MAX : pkg_sum[POWER_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_done_q <= 1'b0;
    end else begin
      post_done_q <= tag11_q.valid && tag11_q.last && !flush;
    end
  end

endmodule
