// V-F table in use of one rail, its lookups and the rail voltage target.

module lm_vfseq_plan
  import lm_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   pipe_en,
    input  logic                                   tick,
    input  logic                                   table_load,
    input  logic [     VF_POINTS-1:0][RATIO_W-1:0] cfg_vf_ratio,
    input  logic [     VF_POINTS-1:0][VCODE_W-1:0] cfg_vf_vcode,
    input  logic [      OFFSET_W-1:0]              fuse_vf_offset,
    input  logic [       VCODE_W-1:0]              guardband,
    input  logic [      OFFSET_W-1:0]              agb_offset,
    input  logic [      OFFSET_W-1:0]              fuse_agb_max,
    input  logic [       VCODE_W-1:0]              vmin,
    input  logic [       VCODE_W-1:0]              vmax,
    input  logic [       VCODE_W-1:0]              failsafe_vcode,
    input  logic                                   safe_rail,        // supervisor fail-safe
    input  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] run_target,
    input  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] core_reach,
    input  logic [       VCODE_W-1:0]              vcode_safe,
    output logic [     VF_POINTS-1:0][RATIO_W-1:0] use_ratio_q,
    output logic                                   table_pending_q,
    output logic                                   tick_guard_done,
    output logic [       VCODE_W-1:0]              need_q,           // need of the reach
    output logic [       VCODE_W-1:0]              need_new_q,       // same, pending table
    output logic [       VCODE_W-1:0]              vcode_target_q,
    output logic [       VCODE_W-1:0]              vreq_q,
    output logic [       VCODE_W-1:0]              base_floor_q,     // boot and fail-safe floor
    output logic [       RATIO_W-1:0]              fmax_safe_q,
    output logic [       RATIO_W-1:0]              fmax_new_vmax_q
);

  localparam int unsigned CPR = CORES_PER_RAIL;
  localparam int unsigned TICK_GUARD = 16;
  localparam int unsigned TICK_GUARD_W = 5;
  localparam int unsigned VSUM_W = VCODE_W + 3;

  logic        [   VF_POINTS-1:0][VCODE_W-1:0] use_vcode_q;
  logic        [    OFFSET_W-1:0]              use_offset_q;
  logic                                        use_loaded_q;
  logic                                        table_differs;
  logic        [TICK_GUARD_W-1:0]              since_tick_q;
  logic        [     RATIO_W-1:0]              reach_max_q;
  logic        [     RATIO_W-1:0]              target_max_q;
  logic        [     VCODE_W-1:0]              need_target_q;
  logic signed [      VSUM_W-1:0]              guard_sum;
  logic signed [      VSUM_W-1:0]              guard_total;
  logic signed [      VSUM_W-1:0]              vt_sum;
  logic signed [      VSUM_W-1:0]              floor_guarded;
  logic signed [      VSUM_W-1:0]              floor_sum;
  logic        [     VCODE_W-1:0]              floor_code;
  logic        [     VCODE_W-1:0]              vreq_d;
  logic        [     VCODE_W-1:0]              vt_clamped;
  logic        [     VCODE_W-1:0]              vt_raise;
  logic        [     VCODE_W-1:0]              vt_d;
  logic signed [      VSUM_W-1:0]              lowest_sum;
  logic        [     VCODE_W-1:0]              lowest_need_q;
  logic signed [      VSUM_W-1:0]              base_sum;
  logic        [     VCODE_W-1:0]              base_floor_d;
  logic        [     VCODE_W-1:0]              safe_code;
  logic        [     VCODE_W-1:0]              safe_floor_d;
  logic        [     VCODE_W-1:0]              safe_floor_q;
  logic        [     VCODE_W-1:0]              vreq_normal;

  // TABLE IN USE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_ratio_q  <= '0;
      use_vcode_q  <= '0;
      use_offset_q <= '0;
    end else if (table_load) begin
      use_ratio_q  <= cfg_vf_ratio;
      use_vcode_q  <= cfg_vf_vcode;
      use_offset_q <= fuse_vf_offset;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_loaded_q <= 1'b0;
    end else if (table_load) begin
      use_loaded_q <= 1'b1;
    end
  end

  assign table_differs = (cfg_vf_ratio != use_ratio_q) || (cfg_vf_vcode != use_vcode_q)
                      || (fuse_vf_offset != use_offset_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_pending_q <= 1'b0;
    end else begin
      table_pending_q <= use_loaded_q && !table_load && table_differs;
    end
  end

  // The committed table changes at the edge after a tick, and the adoption
  // compare is a few stages deep, so adoption waits out a guard after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_tick_q <= '0;
    end else if (tick) begin
      since_tick_q <= '0;
    end else if (!tick_guard_done) begin
      since_tick_q <= since_tick_q + 1'b1;
    end
  end

  assign tick_guard_done = (since_tick_q == TICK_GUARD_W'(TICK_GUARD));

  // NEED OF THE REACH
  lm_vfseq_max #(
      .NUM_IN(CPR)
  ) u_reach_max (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_en (pipe_en),
      .ratio_in(core_reach),
      .max_q   (reach_max_q)
  );

  lm_vfseq_need u_need_run (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .vf_ratio (use_ratio_q),
      .vf_vcode (use_vcode_q),
      .vf_offset(use_offset_q),
      .ratio    (reach_max_q),
      .need_q   (need_q)
  );

  lm_vfseq_need u_need_new (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .vf_ratio (cfg_vf_ratio),
      .vf_vcode (cfg_vf_vcode),
      .vf_offset(fuse_vf_offset),
      .ratio    (reach_max_q),
      .need_q   (need_new_q)
  );

  // RAIL TARGET
  lm_vfseq_max #(
      .NUM_IN(CPR)
  ) u_target_max (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_en (pipe_en),
      .ratio_in(run_target),
      .max_q   (target_max_q)
  );

  lm_vfseq_need u_need_target (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .vf_ratio (use_ratio_q),
      .vf_vcode (use_vcode_q),
      .vf_offset(use_offset_q),
      .ratio    (target_max_q),
      .need_q   (need_target_q)
  );

  // The adaptive offset can take the sum below zero for the interval after an
  // apply lowers the static guardband, so the sum is floored at zero.
  assign guard_sum   = $signed({3'b000, guardband}) + VSUM_W'($signed(agb_offset));
  assign guard_total = guard_sum[VSUM_W-1] ? $signed({VSUM_W{1'b0}}) : guard_sum;
  assign vt_sum      = $signed({3'b000, need_target_q}) + guard_total;

  always_comb begin
    if (vt_sum < $signed({3'b000, vmin})) begin
      vt_clamped = vmin;
    end else if (vt_sum > $signed({3'b000, vmax})) begin
      vt_clamped = vmax;
    end else begin
      vt_clamped = vt_sum[VCODE_W-1:0];
    end
    vt_raise = (need_new_q < vmax) ? need_new_q : vmax;
    vt_d     = (table_pending_q && (vt_raise > vt_clamped)) ? vt_raise : vt_clamped;
  end

  // RAIL FLOOR
  // The floor carries the guardband too, up to vmax, so a rail held up by a
  // timed-out core keeps its margin to the thresholds. It never goes below
  // the need of the reach.
  assign floor_guarded = $signed({3'b000, need_q}) + $signed({3'b000, guardband});
  assign floor_sum     = floor_guarded + VSUM_W'($signed(agb_offset));

  always_comb begin
    if (floor_sum > $signed({3'b000, vmax})) begin
      floor_code = vmax;
    end else if (floor_sum < $signed({3'b000, need_q})) begin
      floor_code = need_q;
    end else begin
      floor_code = floor_sum[VCODE_W-1:0];
    end
    if (need_q > floor_code) begin
      floor_code = need_q;
    end
    vreq_normal = (floor_code > vcode_target_q) ? floor_code : vcode_target_q;
    vreq_d      = (safe_floor_q > vreq_normal) ? safe_floor_q : vreq_normal;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vcode_target_q <= '0;
      vreq_q         <= '0;
    end else if (pipe_en) begin
      vcode_target_q <= vt_d;
      vreq_q         <= vreq_d;
    end
  end

  // BASE FLOOR
  // The need of the lowest ratio is that of point 0, because the table is
  // non-decreasing and lo is the ratio of point 0.
  assign lowest_sum = $signed({3'b000, use_vcode_q[0]}) + VSUM_W'($signed(use_offset_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lowest_need_q <= '0;
    end else if (pipe_en) begin
      if (lowest_sum < 0) begin
        lowest_need_q <= '0;
      end else if (lowest_sum > $signed(VSUM_W'({VCODE_W{1'b1}}))) begin
        lowest_need_q <= '1;
      end else begin
        lowest_need_q <= lowest_sum[VCODE_W-1:0];
      end
    end
  end

  assign base_sum = $signed(
      {3'b000, lowest_need_q}
  ) + $signed(
      {3'b000, guardband}
  ) + VSUM_W'($signed(
      fuse_agb_max
  ));

  always_comb begin
    if (base_sum > $signed({3'b000, vmax})) begin
      base_floor_d = vmax;
    end else if (base_sum < $signed({3'b000, lowest_need_q})) begin
      base_floor_d = lowest_need_q;
    end else begin
      base_floor_d = base_sum[VCODE_W-1:0];
    end
    if (lowest_need_q > base_floor_d) begin
      base_floor_d = lowest_need_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_floor_q <= '0;
    end else if (pipe_en) begin
      base_floor_q <= base_floor_d;
    end
  end

  // SUPERVISOR FLOOR
  // A rail in supervisor fail-safe requests at least the fail-safe code,
  // floored by the base floor and capped at vmax. It is registered so the
  // request code keeps the depth of the normal target.
  always_comb begin
    safe_code    = (failsafe_vcode > base_floor_q) ? failsafe_vcode : base_floor_q;
    safe_floor_d = '0;
    if (safe_rail) begin
      safe_floor_d = (safe_code < vmax) ? safe_code : vmax;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      safe_floor_q <= '0;
    end else if (pipe_en) begin
      safe_floor_q <= safe_floor_d;
    end
  end

  // FREQUENCY LIMITS
  lm_vfseq_fmax u_fmax_safe (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .vf_ratio (use_ratio_q),
      .vf_vcode (use_vcode_q),
      .vf_offset(use_offset_q),
      .vcode    (vcode_safe),
      .fmax_q   (fmax_safe_q)
  );

  lm_vfseq_fmax u_fmax_new (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .vf_ratio (cfg_vf_ratio),
      .vf_vcode (cfg_vf_vcode),
      .vf_offset(fuse_vf_offset),
      .vcode    (vmax),
      .fmax_q   (fmax_new_vmax_q)
  );

endmodule
