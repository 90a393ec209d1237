// Per-core voltage scaling, leakage interpolation, gain and rail sums.

module lm_pmeter_post
  import lm_pkg::*;
#(
    parameter int unsigned ACC_W = 32
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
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

  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic                  rail_first;
    logic [CORE_IDX_W-1:0] core;
    logic [RAIL_IDX_W-1:0] rail;
  } tag_t;

  function automatic leak_idx_t next_point(leak_idx_t point);
    return (point == leak_idx_t'(LEAK_POINTS - 1)) ? point : point + 1'b1;
  endfunction

  // STAGE 1 OPERANDS
  tag_t                tag1_q;
  logic [   ACC_W-1:0] energy1_q;
  logic [VMODEL_W-1:0] volt1_q;
  logic [  TEMP_W-1:0] temp1_q;
  logic [  GAIN_W-1:0] gain1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag1_q    <= '0;
      energy1_q <= '0;
      volt1_q   <= '0;
      temp1_q   <= '0;
      gain1_q   <= '0;
    end else begin
      tag1_q.valid <= stream_valid && !flush;
      if (stream_valid) begin
        tag1_q.first      <= stream_first;
        tag1_q.last       <= stream_last;
        tag1_q.rail_first <= stream_rail_first;
        tag1_q.core       <= stream_core;
        tag1_q.rail       <= stream_rail;
        energy1_q         <= stream_energy;
        volt1_q           <= vfseq_pmeter_vmean_q[stream_rail];
        temp1_q           <= therm_pmeter_temp_q[stream_core];
        gain1_q           <= gain_applied_q[stream_rail];
      end
    end
  end

  // STAGE 2 VOLTAGE FACTOR AND TABLE READ
  leak_idx_t volt_lo;
  leak_idx_t volt_hi;
  leak_idx_t temp_lo;
  leak_idx_t temp_hi;

  assign volt_lo = volt1_q[VMODEL_W-1-:LEAK_IDX_W];
  assign temp_lo = temp1_q[TEMP_W-1-:LEAK_IDX_W];
  assign volt_hi = next_point(volt_lo);
  assign temp_hi = next_point(temp_lo);

  // Table corners, named temperature then voltage
  logic [LEAK_W-1:0] leak_ll;
  logic [LEAK_W-1:0] leak_lh;
  logic [LEAK_W-1:0] leak_hl;
  logic [LEAK_W-1:0] leak_hh;

  assign leak_ll = leak[{temp_lo, volt_lo}];
  assign leak_lh = leak[{temp_lo, volt_hi}];
  assign leak_hl = leak[{temp_hi, volt_lo}];
  assign leak_hh = leak[{temp_hi, volt_hi}];

  tag_t                        tag2_q;
  logic        [    ACC_W-1:0] energy2_q;
  logic        [ VSCALE_W-1:0] vsq2_q;
  logic        [   LEAK_W-1:0] leak_ll2_q;
  logic        [   LEAK_W-1:0] leak_hl2_q;
  logic signed [  LDIFF_W-1:0] vdiff_lo2_q;
  logic signed [  LDIFF_W-1:0] vdiff_hi2_q;
  logic        [  VFRAC_W-1:0] vfrac2_q;
  logic        [  TFRAC_W-1:0] tfrac2_q;
  logic        [   GAIN_W-1:0] gain2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag2_q      <= '0;
      energy2_q   <= '0;
      vsq2_q      <= '0;
      leak_ll2_q  <= '0;
      leak_hl2_q  <= '0;
      vdiff_lo2_q <= '0;
      vdiff_hi2_q <= '0;
      vfrac2_q    <= '0;
      tfrac2_q    <= '0;
      gain2_q     <= '0;
    end else begin
      if (tag1_q.valid) begin
        tag2_q <= tag1_q;
        energy2_q <= energy1_q;
        vsq2_q <= vscale_q[tag1_q.rail];
        leak_ll2_q <= leak_ll;
        leak_hl2_q <= leak_hl;
        vdiff_lo2_q <= $signed({1'b0, leak_lh}) - $signed({1'b0, leak_ll});
        vdiff_hi2_q <= $signed({1'b0, leak_hh}) - $signed({1'b0, leak_hl});
        vfrac2_q <= volt1_q[VFRAC_W-1:0];
        tfrac2_q <= temp1_q[TFRAC_W-1:0];
        gain2_q <= gain1_q;
      end
      tag2_q.valid <= tag1_q.valid && !flush;
    end
  end

  // STAGE 3 PRODUCTS
  tag_t                      tag3_q;
  logic        [ PART_W-1:0] dyn_hi3_q;
  logic        [ PART_W-1:0] dyn_lo3_q;
  logic signed [VSTEP_W-1:0] vstep_lo3_q;
  logic signed [VSTEP_W-1:0] vstep_hi3_q;
  logic        [ LEAK_W-1:0] leak_ll3_q;
  logic        [ LEAK_W-1:0] leak_hl3_q;
  logic        [TFRAC_W-1:0] tfrac3_q;
  logic        [ GAIN_W-1:0] gain3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag3_q      <= '0;
      dyn_hi3_q   <= '0;
      dyn_lo3_q   <= '0;
      vstep_lo3_q <= '0;
      vstep_hi3_q <= '0;
      leak_ll3_q  <= '0;
      leak_hl3_q  <= '0;
      tfrac3_q    <= '0;
      gain3_q     <= '0;
    end else begin
      if (tag2_q.valid) begin
        tag3_q      <= tag2_q;
        dyn_hi3_q   <= energy2_q[ACC_W-1-:HALF_W] * vsq2_q;
        dyn_lo3_q   <= energy2_q[HALF_W-1:0] * vsq2_q;
        vstep_lo3_q <= VSTEP_W'(vdiff_lo2_q) * VSTEP_W'($signed({1'b0, vfrac2_q}));
        vstep_hi3_q <= VSTEP_W'(vdiff_hi2_q) * VSTEP_W'($signed({1'b0, vfrac2_q}));
        leak_ll3_q  <= leak_ll2_q;
        leak_hl3_q  <= leak_hl2_q;
        tfrac3_q    <= tfrac2_q;
        gain3_q     <= gain2_q;
      end
      tag3_q.valid <= tag2_q.valid && !flush;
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
      tag4_q     <= '0;
      dyn4_q     <= '0;
      leak_lo4_q <= '0;
      leak_hi4_q <= '0;
      tfrac4_q   <= '0;
      gain4_q    <= '0;
    end else begin
      if (tag3_q.valid) begin
        tag4_q     <= tag3_q;
        dyn4_q     <= (DYN_W'(dyn_hi3_q) << HALF_W) + DYN_W'(dyn_lo3_q);
        leak_lo4_q <= leak_lo_sum;
        leak_hi4_q <= leak_hi_sum;
        tfrac4_q   <= tfrac3_q;
        gain4_q    <= gain3_q;
      end
      tag4_q.valid <= tag3_q.valid && !flush;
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
      tag5_q     <= '0;
      dyn5_q     <= '0;
      tdiff5_q   <= '0;
      leak_lo5_q <= '0;
      tfrac5_q   <= '0;
      gain5_q    <= '0;
    end else begin
      if (tag4_q.valid) begin
        tag5_q     <= tag4_q;
        dyn5_q     <= (dyn_shifted[DYN_W-1:POWER_W] != '0) ? POWER_MAX : dyn_shifted[POWER_W-1:0];
        tdiff5_q   <= $signed({1'b0, leak_hi4_q}) - $signed({1'b0, leak_lo4_q});
        leak_lo5_q <= leak_lo4_q;
        tfrac5_q   <= tfrac4_q;
        gain5_q    <= gain4_q;
      end
      tag5_q.valid <= tag4_q.valid && !flush;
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
      tag6_q     <= '0;
      dyn6_q     <= '0;
      tstep6_q   <= '0;
      leak_lo6_q <= '0;
      gain6_q    <= '0;
    end else begin
      if (tag5_q.valid) begin
        tag6_q     <= tag5_q;
        dyn6_q     <= dyn5_q;
        tstep6_q   <= TSTEP_W'(tdiff5_q) * TSTEP_W'($signed({1'b0, tfrac5_q}));
        leak_lo6_q <= leak_lo5_q;
        gain6_q    <= gain5_q;
      end
      tag6_q.valid <= tag5_q.valid && !flush;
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
      tag7_q  <= '0;
      dyn7_q  <= '0;
      leak7_q <= '0;
      gain7_q <= '0;
    end else begin
      if (tag6_q.valid) begin
        tag7_q  <= tag6_q;
        dyn7_q  <= dyn6_q;
        leak7_q <= leak_sum;
        gain7_q <= gain6_q;
      end
      tag7_q.valid <= tag6_q.valid && !flush;
    end
  end

  // STAGE 8 CORE ESTIMATE
  logic [ESUM_W-1:0] estimate_sum;

  assign estimate_sum = ESUM_W'(dyn7_q) + ESUM_W'(leak7_q);

  tag_t               tag8_q;
  logic [POWER_W-1:0] estimate8_q;
  logic [ GAIN_W-1:0] gain8_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag8_q      <= '0;
      estimate8_q <= '0;
      gain8_q     <= '0;
    end else begin
      if (tag7_q.valid) begin
        tag8_q      <= tag7_q;
        estimate8_q <= estimate_sum[POWER_W] ? POWER_MAX : estimate_sum[POWER_W-1:0];
        gain8_q     <= gain7_q;
      end
      tag8_q.valid <= tag7_q.valid && !flush;
    end
  end

  // STAGE 9 GAIN PRODUCTS
  tag_t               tag9_q;
  logic [GPART_W-1:0] gain_hi9_q;
  logic [GPART_W-1:0] gain_lo9_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag9_q     <= '0;
      gain_hi9_q <= '0;
      gain_lo9_q <= '0;
    end else begin
      if (tag8_q.valid) begin
        tag9_q     <= tag8_q;
        gain_hi9_q <= GPART_W'(estimate8_q[POWER_W-1-:GSPLIT_W]) * GPART_W'(gain8_q);
        gain_lo9_q <= GPART_W'(estimate8_q[GSPLIT_W-1:0]) * GPART_W'(gain8_q);
      end
      tag9_q.valid <= tag8_q.valid && !flush;
    end
  end

  // STAGE 10 GAIN SUM
  tag_t               tag10_q;
  logic [GPROD_W-1:0] gained10_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag10_q    <= '0;
      gained10_q <= '0;
    end else begin
      if (tag9_q.valid) begin
        tag10_q    <= tag9_q;
        gained10_q <= (GPROD_W'(gain_hi9_q) << GSPLIT_W) + GPROD_W'(gain_lo9_q);
      end
      tag10_q.valid <= tag9_q.valid && !flush;
    end
  end

  // STAGE 11 CORE POWER
  logic [GPROD_W-1:0] gained_shifted;

  assign gained_shifted = gained10_q >> GAIN_FRAC;

  tag_t               tag11_q;
  logic [POWER_W-1:0] power11_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag11_q   <= '0;
      power11_q <= '0;
    end else begin
      if (tag10_q.valid) begin
        tag11_q <= tag10_q;
        power11_q <= (gained_shifted[GPROD_W-1:POWER_W] != '0) ? POWER_MAX
            : gained_shifted[POWER_W-1:0];
      end
      tag11_q.valid <= tag10_q.valid && !flush;
    end
  end

  // STAGE 12 RAIL AND PACKAGE SUMS
  logic [ESUM_W-1:0] rail_sum;
  logic [ESUM_W-1:0] pkg_sum;

  assign rail_sum = ESUM_W'(rail_power_q[tag11_q.rail]) + ESUM_W'(power11_q);
  assign pkg_sum  = ESUM_W'(pkg_power_q) + ESUM_W'(power11_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_power_q <= '0;
      rail_power_q <= '0;
      pkg_power_q  <= '0;
    end else if (tag11_q.valid) begin
      core_power_q[tag11_q.core] <= power11_q;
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
