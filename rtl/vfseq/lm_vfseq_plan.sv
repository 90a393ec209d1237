// Lookups on the V-F tables of one rail and the rail voltage target.

module lm_vfseq_plan
  import lm_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   pipe_en,
    input  logic                                   tick,
    input  logic                                   table_load,
    input  logic [     VF_POINTS-1:0][RATIO_W-1:0] cfg_vf_ratio,      // table in use
    input  logic [     VF_POINTS-1:0][VCODE_W-1:0] cfg_vf_vcode,
    input  logic [     VF_POINTS-1:0][RATIO_W-1:0] shadow_vf_ratio,   // new table while pending
    input  logic [     VF_POINTS-1:0][VCODE_W-1:0] shadow_vf_vcode,
    input  logic                                   shadow_pending,
    input  logic [      OFFSET_W-1:0]              fuse_vf_offset,
    input  logic [       VCODE_W-1:0]              guardband,
    input  logic [      OFFSET_W-1:0]              agb_offset,
    input  logic [      OFFSET_W-1:0]              fuse_agb_max,
    input  logic [       VCODE_W-1:0]              vmin,
    input  logic [       VCODE_W-1:0]              vmax,
    input  logic [       VCODE_W-1:0]              failsafe_vcode,
    input  logic                                   safe_rail,         // supervisor fail-safe
    input  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] run_target,
    input  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] core_reach,
    input  logic [       VCODE_W-1:0]              vcode_safe,
    output logic [       RATIO_W-1:0]              lowest_ratio,
    output logic [       RATIO_W-1:0]              top_ratio,
    output logic                                   table_pending_q,
    output logic                                   table_load_q,
    output logic                                   tick_guard_done,
    output logic [       VCODE_W-1:0]              need_q,            // need of the reach
    output logic [       VCODE_W-1:0]              need_new_q,        // same, pending table
    output logic [       VCODE_W-1:0]              vcode_target_q,
    output logic [       VCODE_W-1:0]              vreq_q,
    output logic [       VCODE_W-1:0]              base_floor_q,      // boot and fail-safe floor
    output logic [       RATIO_W-1:0]              fmax_safe_q,
    output logic [       RATIO_W-1:0]              fmax_new_vmax_q,
    output logic                                   fmax_new_found_q,
    output logic                                   need_new_found_q,
    output logic                                   need_valid,        // need_q is up to date
    output logic                                   need_new_valid,    // need_new_q is up to date
    output logic                                   lookup_ready       // every lookup in use settled
);
  localparam int unsigned TICK_GUARD = 16;
  localparam int unsigned TICK_GUARD_W = 5;
  localparam int unsigned CODE_SUM_W = VCODE_W + 3;
  localparam int unsigned READY_CYCLES = 2;
  localparam int unsigned READY_W = 2;

  // Lookup jobs of both engines
  localparam int unsigned USE_FMAX_SAFE = 0;
  localparam int unsigned USE_NEED_REACH = 1;
  localparam int unsigned USE_NEED_TARGET = 2;
  localparam int unsigned USE_JOBS = 3;
  localparam int unsigned NEW_FMAX_VMAX = 0;
  localparam int unsigned NEW_NEED_REACH = 1;
  localparam int unsigned NEW_JOBS = 2;

  logic        [   VF_POINTS-1:0][RATIO_W-1:0] use_ratio;
  logic        [   VF_POINTS-1:0][VCODE_W-1:0] use_vcode;
  logic        [    OFFSET_W-1:0]              use_offset_q;
  logic                                        use_loaded_q;
  logic        [   VF_POINTS-1:0][RATIO_W-1:0] new_ratio;
  logic        [   VF_POINTS-1:0][VCODE_W-1:0] new_vcode;
  logic        [     VCODE_W-1:0]              lowest_vcode;
  logic                                        table_differs;
  logic        [TICK_GUARD_W-1:0]              since_tick_q;
  logic        [     RATIO_W-1:0]              reach_max_q;
  logic        [     RATIO_W-1:0]              target_max_q;
  logic        [     VCODE_W-1:0]              need_target_q;
  logic signed [  CODE_SUM_W-1:0]              guard_sum;
  logic signed [  CODE_SUM_W-1:0]              guard_total;
  logic signed [  CODE_SUM_W-1:0]              vt_sum;
  logic signed [  CODE_SUM_W-1:0]              floor_sum;
  logic        [     VCODE_W-1:0]              others_max;
  logic        [     VCODE_W-1:0]              others_vmax;
  logic        [     VCODE_W-1:0]              vreq_d;
  logic        [     VCODE_W-1:0]              vt_clamped;
  logic        [     VCODE_W-1:0]              vt_raise;
  logic        [     VCODE_W-1:0]              vt_d;
  logic signed [  CODE_SUM_W-1:0]              lowest_sum;
  logic        [     VCODE_W-1:0]              lowest_need_q;
  logic signed [  CODE_SUM_W-1:0]              base_sum;
  logic        [     VCODE_W-1:0]              base_floor_d;
  logic        [     VCODE_W-1:0]              safe_code;
  logic        [     VCODE_W-1:0]              safe_floor_d;
  logic        [     VCODE_W-1:0]              safe_floor_q;

  logic        [    OFFSET_W-1:0]              fuse_offset_q;
  logic                                        tick_seen_q;
  logic                                        new_flush;
  logic        [    USE_JOBS-1:0][RATIO_W-1:0] use_key;
  logic        [    USE_JOBS-1:0][RATIO_W-1:0] use_result_q;
  logic        [    USE_JOBS-1:0]              use_found_q;
  logic        [    USE_JOBS-1:0]              use_valid;
  logic        [    USE_JOBS-1:0]              use_load;
  logic        [    NEW_JOBS-1:0][RATIO_W-1:0] new_key;
  logic        [    NEW_JOBS-1:0][RATIO_W-1:0] new_result_q;
  logic        [    NEW_JOBS-1:0]              new_found_q;
  logic        [    NEW_JOBS-1:0]              new_valid;
  logic                                        all_valid;
  logic                                        fmax_safe_valid;
  logic                                        need_target_valid;
  logic                                        fmax_new_valid;
  logic                                        need_found_q;
  logic                                        need_target_found_q;
  logic        [     READY_W-1:0]              ready_count_q;

  // TABLE IN USE
  // The active copy of the register file is the table in use. Only the fused
  // offset is captured here, at each adoption.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_offset_q <= '0;
    end else if (table_load) begin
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

  // Until bring-up adopts a table the rail reads the table in use as zero.
  always_comb begin
    use_ratio = '0;
    use_vcode = '0;
    if (use_loaded_q) begin
      use_ratio = cfg_vf_ratio;
      use_vcode = cfg_vf_vcode;
    end
  end

  // The register file copies the new table at the end of the cycle after a
  // load. The lookups are flushed in that cycle and restart on the copy, so
  // only the ends of the table come from the new table there.
  always_comb begin
    lowest_ratio = use_ratio[0];
    top_ratio    = use_ratio[VF_POINTS-1];
    lowest_vcode = use_vcode[0];
    if (table_load_q) begin
      lowest_ratio = new_ratio[0];
      top_ratio    = new_ratio[VF_POINTS-1];
      lowest_vcode = new_vcode[0];
    end
  end

  // NEW TABLE
  // A fused offset that differs on a rail with no table pending is adopted
  // with the table in use.
  always_comb begin
    new_ratio = cfg_vf_ratio;
    new_vcode = cfg_vf_vcode;
    if (shadow_pending) begin
      new_ratio = shadow_vf_ratio;
      new_vcode = shadow_vf_vcode;
    end
  end
  assign table_differs = shadow_pending || (fuse_vf_offset != use_offset_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_pending_q <= 1'b0;
    end else begin
      table_pending_q <= use_loaded_q && !table_load && !table_load_q && table_differs;
    end
  end

  // A table becomes pending at the edge after a tick, and its lookups take a
  // few passes of the engine, so adoption waits out a guard after it. No
  // rail adopts in a tick cycle, because an apply there can make it pending
  // with words that the adoption strobe of the next cycle would copy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_tick_q <= '0;
    end else if (tick) begin
      since_tick_q <= '0;
    end else if (!tick_guard_done) begin
      since_tick_q <= since_tick_q + 1'b1;
    end
  end

  assign tick_guard_done = !tick && (since_tick_q == TICK_GUARD_W'(TICK_GUARD));

  // NEED OF THE REACH
  lm_vfseq_max #(
      .NUM_IN(CORES_PER_RAIL)
  ) u_reach_max (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_en (pipe_en),
      .ratio_in(core_reach),
      .max_q   (reach_max_q)
  );

  // RAIL TARGET
  lm_vfseq_max #(
      .NUM_IN(CORES_PER_RAIL)
  ) u_target_max (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_en (pipe_en),
      .ratio_in(run_target),
      .max_q   (target_max_q)
  );

  // The adaptive offset can take the sum below zero for the interval after an
  // apply lowers the static guardband, so the sum is floored at zero.
  assign guard_sum   = $signed({3'b000, guardband}) + CODE_SUM_W'($signed(agb_offset));
  assign guard_total = guard_sum[CODE_SUM_W-1] ? $signed({CODE_SUM_W{1'b0}}) : guard_sum;
  assign vt_sum      = $signed({3'b000, need_target_q}) + guard_total;

  always_comb begin
    if (vt_sum < $signed({3'b000, vmin})) begin
      vt_clamped = vmin;
    end else if (vt_sum > $signed({3'b000, vmax})) begin
      vt_clamped = vmax;
    end else begin
      vt_clamped = vt_sum[VCODE_W-1:0];
    end
    // No raise while no point of the new table reaches the reach, since the
    // cores come down to the cap first.
    vt_raise = (need_new_q < vmax) ? need_new_q : vmax;
    vt_d     = vt_clamped;
    if (table_pending_q && need_new_found_q && (vt_raise > vt_clamped)) begin
      vt_d = vt_raise;
    end
  end

  // RAIL FLOOR
  // The floor carries the guardband too, up to vmax, so a rail held up by a
  // timed-out core keeps its margin to the thresholds. It never goes below
  // the need of the reach. The request is the largest of the floor, the
  // target and the supervisor floor. The floor is max(need, min(vmax, sum)),
  // so the request is max(others, min(vmax, sum)) with others the registered
  // terms. That takes the sum through two compares side by side and one
  // select, in parallel with the maximum of the registered terms.
  assign floor_sum = $signed(
      {3'b000, need_q}
  ) + $signed(
      {3'b000, guardband}
  ) + CODE_SUM_W'($signed(
      agb_offset
  ));

  always_comb begin
    others_max = (vcode_target_q > need_q) ? vcode_target_q : need_q;
    if (safe_floor_q > others_max) begin
      others_max = safe_floor_q;
    end
    others_vmax = (vmax > others_max) ? vmax : others_max;
    if (floor_sum > $signed({3'b000, vmax})) begin
      vreq_d = others_vmax;
    end else if (floor_sum > $signed({3'b000, others_max})) begin
      vreq_d = floor_sum[VCODE_W-1:0];
    end else begin
      vreq_d = others_max;
    end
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
  assign lowest_sum = $signed({3'b000, lowest_vcode}) + CODE_SUM_W'($signed(use_offset_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lowest_need_q <= '0;
    end else if (pipe_en) begin
      if (lowest_sum < 0) begin
        lowest_need_q <= '0;
      end else if (lowest_sum > $signed(CODE_SUM_W'({VCODE_W{1'b1}}))) begin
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
  ) + CODE_SUM_W'($signed(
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

  // LOOKUPS
  // Each table has one engine that serves its lookups in turn. A result is
  // used only while it is valid, and the sequencer waits otherwise.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_load_q  <= 1'b0;
      fuse_offset_q <= '0;
      tick_seen_q   <= 1'b0;
    end else begin
      table_load_q  <= table_load;
      fuse_offset_q <= fuse_vf_offset;
      tick_seen_q   <= tick;
    end
  end

  always_comb begin
    use_key                  = '0;
    use_key[USE_FMAX_SAFE]   = vcode_safe;
    use_key[USE_NEED_REACH]  = reach_max_q;
    use_key[USE_NEED_TARGET] = target_max_q;
    new_key                  = '0;
    new_key[NEW_FMAX_VMAX]   = vmax;
    new_key[NEW_NEED_REACH]  = reach_max_q;
  end

  // The table in use changes in the cycle after a load. An adoption takes
  // the need of the reach from the new table, where it was valid, so
  // the need output keeps up with the adopted table.
  always_comb begin
    use_load                 = '0;
    use_load[USE_NEED_REACH] = table_load_q && new_valid[NEW_NEED_REACH];
  end

  lm_vfseq_lookup #(
      .NUM_JOBS(USE_JOBS),
      .JOB_FMAX(USE_JOBS'(1 << USE_FMAX_SAFE))
  ) u_use_lookup (
      .clk       (clk),
      .rst_n     (rst_n),
      .pipe_en   (pipe_en),
      .flush     (table_load_q),
      .vf_ratio  (use_ratio),
      .vf_vcode  (use_vcode),
      .vf_offset (use_offset_q),
      .job_key   (use_key),
      .load      (use_load),
      .load_key  (new_key[NEW_NEED_REACH]),
      .load_value(new_result_q[NEW_NEED_REACH]),
      .load_found(new_found_q[NEW_NEED_REACH]),
      .result_q  (use_result_q),
      .found_q   (use_found_q),
      .valid     (use_valid)
  );

  // The new table changes only at the edge after a tick, where a rail becomes
  // pending, and the fused offset at any edge. An adoption leaves its words
  // as they were, since the active copy takes the shadow words.
  assign new_flush = tick_seen_q || (fuse_vf_offset != fuse_offset_q);

  lm_vfseq_lookup #(
      .NUM_JOBS(NEW_JOBS),
      .JOB_FMAX(NEW_JOBS'(1 << NEW_FMAX_VMAX))
  ) u_new_lookup (
      .clk       (clk),
      .rst_n     (rst_n),
      .pipe_en   (pipe_en),
      .flush     (new_flush),
      .vf_ratio  (new_ratio),
      .vf_vcode  (new_vcode),
      .vf_offset (fuse_vf_offset),
      .job_key   (new_key),
      .load      ('0),
      .load_key  ('0),
      .load_value('0),
      .load_found(1'b0),
      .result_q  (new_result_q),
      .found_q   (new_found_q),
      .valid     (new_valid)
  );

  assign fmax_safe_q = use_result_q[USE_FMAX_SAFE];
  assign need_q = use_result_q[USE_NEED_REACH];
  assign need_target_q = use_result_q[USE_NEED_TARGET];
  assign fmax_new_vmax_q = new_result_q[NEW_FMAX_VMAX];
  assign need_new_q = new_result_q[NEW_NEED_REACH];
  assign need_found_q = use_found_q[USE_NEED_REACH];
  assign need_target_found_q = use_found_q[USE_NEED_TARGET];
  assign fmax_new_found_q = new_found_q[NEW_FMAX_VMAX];
  assign need_new_found_q = new_found_q[NEW_NEED_REACH];
  assign fmax_safe_valid = use_valid[USE_FMAX_SAFE];
  assign need_valid = use_valid[USE_NEED_REACH];
  assign need_target_valid = use_valid[USE_NEED_TARGET];
  assign fmax_new_valid = new_valid[NEW_FMAX_VMAX];
  assign need_new_valid = new_valid[NEW_NEED_REACH];

  // READY
  // The registered targets and request code trail the results by up to two
  // cycles, so the sequencer decides once every lookup has been valid that long.
  assign all_valid = fmax_safe_valid && need_valid && need_target_valid
                  && ((fmax_new_valid && need_new_valid) || !table_pending_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_count_q <= '0;
    end else if (!all_valid) begin
      ready_count_q <= '0;
    end else if (ready_count_q != READY_W'(READY_CYCLES)) begin
      ready_count_q <= ready_count_q + 1'b1;
    end
  end

  assign lookup_ready = all_valid && (ready_count_q == READY_W'(READY_CYCLES));

endmodule
