// Sequencer of one rail, with its targets, handshakes and increase queue.

module lm_vfseq_rail
  import lm_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   run,                    // reset wait over
    input  logic                                   enable,
    input  logic                                   tick,
    input  logic                                   target_load,
    input  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] alloc_target,
    input  logic [CORES_PER_RAIL-1:0]              core_force,
    input  logic [     VF_POINTS-1:0][RATIO_W-1:0] cfg_vf_ratio,
    input  logic [     VF_POINTS-1:0][VCODE_W-1:0] cfg_vf_vcode,
    input  logic [     VF_POINTS-1:0][RATIO_W-1:0] shadow_vf_ratio,
    input  logic [     VF_POINTS-1:0][VCODE_W-1:0] shadow_vf_vcode,
    input  logic                                   shadow_pending,
    input  logic [      OFFSET_W-1:0]              fuse_vf_offset,
    input  logic [       VCODE_W-1:0]              guardband,
    input  logic [      OFFSET_W-1:0]              agb_offset,
    input  logic [      OFFSET_W-1:0]              fuse_agb_max,
    input  logic [       VCODE_W-1:0]              vmin,
    input  logic [       VCODE_W-1:0]              vmax,
    input  logic [       VCODE_W-1:0]              boot_vcode,
    input  logic [        SLEW_W-1:0]              slew,
    input  logic [  WAIT_STAMP_W-1:0]              stamp_next,
    input  logic [  WAIT_STAMP_W-1:0]              vr_stamp_limit,
    input  logic [  WAIT_STAMP_W-1:0]              clk_stamp_limit,
    input  logic [       CYCLE_W-1:0]              incr_spacing,
    input  logic [       RATIO_W-1:0]              incr_step,
    input  logic [       RATIO_W-1:0]              failsafe_ratio,
    input  logic [       VCODE_W-1:0]              failsafe_vcode,
    input  logic                                   safe_rail,
    input  logic                                   rail_droop,
    input  logic                                   alert_hold,             // no frequency increase
    input  logic [       VCODE_W-1:0]              snsif_need,
    input  logic [CORES_PER_RAIL-1:0]              clk_lm_ack,
    input  logic                                   vr_lm_ack,
    output logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] lm_clk_ratio,
    output logic [CORES_PER_RAIL-1:0]              lm_clk_req,
    output logic [       VCODE_W-1:0]              lm_vr_code,
    output logic [        SLEW_W-1:0]              lm_vr_slew,
    output logic                                   lm_vr_req,
    output logic                                   vr_take,
    output logic                                   volt_known_q,
    output logic                                   boot_load,
    output logic [       VCODE_W-1:0]              need_q,
    output logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] core_ratio_q,
    output logic [CORES_PER_RAIL-1:0]              core_busy,
    output logic [CORES_PER_RAIL-1:0]              core_fault_q,
    output logic [       VCODE_W-1:0]              vcode_ack_q,
    output logic [       VCODE_W-1:0]              vcode_safe,
    output logic [       VCODE_W-1:0]              vcode_target_q,
    output logic                                   vr_busy,
    output logic                                   vr_fault_q,
    output logic                                   table_pending_q,
    output logic                                   table_load_q,           // strobe of the adoption
    output logic                                   freq_ready_q,
    output logic                                   boot_done_q,
    output logic                                   event_vr_timeout_q,
    output logic                                   event_vr_unexpected_q,
    output logic [CORES_PER_RAIL-1:0]              event_clk_timeout_q,
    output logic [CORES_PER_RAIL-1:0]              event_clk_unexpected_q
);

  // TABLE IN USE
  logic                                   table_load;
  logic                                   tick_guard_done;
  logic [       RATIO_W-1:0]              lowest_ratio;
  logic [       RATIO_W-1:0]              top_ratio;
  logic [       RATIO_W-1:0]              effective_failsafe_ratio;

  // TARGETS
  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] tick_target_q;
  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] target_d;
  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] target_q;
  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] run_target_q;
  logic                                   run_target_en;
  logic [       RATIO_W-1:0]              target_cap;
  logic [       RATIO_W-1:0]              forced_cap;
  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] core_cap;
  logic                                   target_diff;
  logic                                   target_diff_q;

  // CORES
  logic [CORES_PER_RAIL-1:0]              core_issue;
  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] core_issue_ratio;
  logic [CORES_PER_RAIL-1:0]              core_idle;
  logic [CORES_PER_RAIL-1:0]              core_awaited;
  logic [CORES_PER_RAIL-1:0]              core_known_q;
  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] core_exposure;
  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] core_reach;
  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] desired_d;
  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] desired_q;
  logic                                   desired_valid_q;
  logic                                   desired_load;
  logic                                   desired_clear;
  logic [CORES_PER_RAIL-1:0]              target_below;
  logic [CORES_PER_RAIL-1:0]              target_equal;
  logic [CORES_PER_RAIL-1:0]              decrease_set;
  logic [CORES_PER_RAIL-1:0]              increase_set;
  logic [CORES_PER_RAIL-1:0]              failsafe_set;
  logic                                   any_awaited;
  logic [CORES_PER_RAIL-1:0]              core_live;
  logic                                   any_live;

  // INCREASE QUEUE
  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] step_cap;
  logic [CORES_PER_RAIL-1:0]              up_issue;
  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] up_ratio;
  logic                                   queue_clear;
  logic                                   queue_busy;
  logic                                   send_allow;
  logic                                   up_held;

  // LOOKUPS
  logic [       VCODE_W-1:0]              need_new_q;
  logic [       RATIO_W-1:0]              fmax_safe_q;
  logic [       RATIO_W-1:0]              fmax_new_vmax_q;
  logic                                   fmax_new_found_q;
  logic                                   need_new_found_q;
  logic [       VCODE_W-1:0]              vreq_q;
  logic [       VCODE_W-1:0]              base_floor_q;
  logic                                   need_valid;
  logic                                   need_new_valid;
  logic                                   lookup_ready;
  logic                                   pipe_en;

  // REGULATOR
  logic                                   vr_issue;
  logic [       VCODE_W-1:0]              vr_issue_code;
  logic [SLEW_W+VCODE_W-1:0]              vr_data_q;
  logic                                   vr_late;

  assign pipe_en = run;

  // TABLE AND TARGET DATAPATH
  assign effective_failsafe_ratio = (failsafe_ratio > lowest_ratio) ? failsafe_ratio : lowest_ratio;

  lm_vfseq_plan u_plan (
      .clk             (clk),
      .rst_n           (rst_n),
      .pipe_en         (pipe_en),
      .tick            (tick),
      .table_load      (table_load),
      .cfg_vf_ratio    (cfg_vf_ratio),
      .cfg_vf_vcode    (cfg_vf_vcode),
      .shadow_vf_ratio (shadow_vf_ratio),
      .shadow_vf_vcode (shadow_vf_vcode),
      .shadow_pending  (shadow_pending),
      .fuse_vf_offset  (fuse_vf_offset),
      .guardband       (guardband),
      .agb_offset      (agb_offset),
      .fuse_agb_max    (fuse_agb_max),
      .vmin            (vmin),
      .vmax            (vmax),
      .failsafe_vcode  (failsafe_vcode),
      .safe_rail       (safe_rail),
      .run_target      (run_target_q),
      .core_reach      (core_reach),
      .vcode_safe      (vcode_safe),
      .lowest_ratio    (lowest_ratio),
      .top_ratio       (top_ratio),
      .table_pending_q (table_pending_q),
      .table_load_q    (table_load_q),
      .tick_guard_done (tick_guard_done),
      .need_q          (need_q),
      .need_new_q      (need_new_q),
      .vcode_target_q  (vcode_target_q),
      .vreq_q          (vreq_q),
      .base_floor_q    (base_floor_q),
      .fmax_safe_q     (fmax_safe_q),
      .fmax_new_vmax_q (fmax_new_vmax_q),
      .fmax_new_found_q(fmax_new_found_q),
      .need_new_found_q(need_new_found_q),
      .need_valid      (need_valid),
      .need_new_valid  (need_new_valid),
      .lookup_ready    (lookup_ready)
  );

  // CORE TARGETS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_target_q <= '0;
    end else if (target_load) begin
      tick_target_q <= alloc_target;
    end
  end

  always_comb begin
    if (!table_pending_q) begin
      target_cap = top_ratio;
    end else if (!fmax_new_found_q) begin
      target_cap = lowest_ratio;
    end else if (fmax_new_vmax_q < top_ratio) begin
      target_cap = fmax_new_vmax_q;
    end else begin
      target_cap = top_ratio;
    end
  end

  // The fail-safe ratio is at least the lowest ratio, so a force folds into
  // the cap of the core and each target takes two compares.
  assign forced_cap = (effective_failsafe_ratio < target_cap) ? effective_failsafe_ratio : target_cap;

  always_comb begin
    for (int unsigned c = 0; c < CORES_PER_RAIL; c++) begin
      core_cap[c] = (core_force[c] || vr_fault_q) ? forced_cap : target_cap;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CORES_PER_RAIL; c++) begin
      target_d[c] = (tick_target_q[c] < lowest_ratio) ? lowest_ratio : tick_target_q[c];
      if (target_d[c] > core_cap[c]) begin
        target_d[c] = core_cap[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= '0;
    end else if (pipe_en) begin
      target_q <= target_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_target_q <= '0;
    end else if (run_target_en) begin
      run_target_q <= target_q;
    end
  end

  assign target_diff = (target_q != run_target_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_diff_q <= 1'b0;
    end else begin
      target_diff_q <= target_diff;
    end
  end

  // CLOCK HANDSHAKES
  for (genvar c = 0; c < CORES_PER_RAIL; c++) begin : gen_core
    lm_vfseq_core u_core (
        .clk               (clk),
        .rst_n             (rst_n),
        .discard           (!run),
        .rail_issue        (core_issue[c]),
        .rail_ratio        (core_issue_ratio[c]),
        .failsafe_ratio    (effective_failsafe_ratio),
        .top_ratio         (top_ratio),
        .stamp_next        (stamp_next),
        .clk_stamp_limit   (clk_stamp_limit),
        .clk_lm_ack        (clk_lm_ack[c]),
        .lm_clk_req        (lm_clk_req[c]),
        .lm_clk_ratio      (lm_clk_ratio[c]),
        .core_idle         (core_idle[c]),
        .core_awaited      (core_awaited[c]),
        .core_live         (core_live[c]),
        .core_busy         (core_busy[c]),
        .core_fault_q      (core_fault_q[c]),
        .core_known_q      (core_known_q[c]),
        .core_ratio_q      (core_ratio_q[c]),
        .core_exposure     (core_exposure[c]),
        .event_timeout_q   (event_clk_timeout_q[c]),
        .event_unexpected_q(event_clk_unexpected_q[c])
    );
  end

  assign any_awaited = |core_awaited;
  assign any_live    = |core_live;

  // CORE SETS
  always_comb begin
    for (int unsigned c = 0; c < CORES_PER_RAIL; c++) begin
      target_below[c] = (run_target_q[c] < core_ratio_q[c]);
      target_equal[c] = (run_target_q[c] == core_ratio_q[c]);
      decrease_set[c] = core_idle[c] && core_known_q[c] && target_below[c];
      increase_set[c]      = core_idle[c] && core_known_q[c] && !target_below[c] && !target_equal[c]
                     && (core_ratio_q[c] < fmax_safe_q);
      failsafe_set[c] = core_idle[c] && (core_ratio_q[c] > effective_failsafe_ratio);
    end
  end

  // STEP RATIOS
  always_comb begin
    for (int unsigned c = 0; c < CORES_PER_RAIL; c++) begin
      desired_d[c] = (run_target_q[c] < fmax_safe_q) ? run_target_q[c] : fmax_safe_q;
      if (step_cap[c] < desired_d[c]) begin
        desired_d[c] = step_cap[c];
      end
      if (!increase_set[c]) begin
        desired_d[c] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desired_q <= '0;
    end else if (desired_load) begin
      desired_q <= desired_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desired_valid_q <= 1'b0;
    end else if (desired_load) begin
      desired_valid_q <= 1'b1;
    end else if (desired_clear) begin
      desired_valid_q <= 1'b0;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CORES_PER_RAIL; c++) begin
      core_reach[c] = (desired_valid_q && (desired_q[c] > core_exposure[c]))
                    ? desired_q[c] : core_exposure[c];
    end
  end

  // INCREASE QUEUE
  // A need still being looked up holds the queue like a need not yet covered.
  // The alert hold stops increases only, so it stays out of the voltage steps.
  assign up_held = rail_droop || alert_hold || !need_valid || (snsif_need < need_q);

  lm_vfseq_stagger u_stagger (
      .clk         (clk),
      .rst_n       (rst_n),
      .incr_spacing(incr_spacing),
      .incr_step   (incr_step),
      .queue_load  (desired_load),
      .queue_init  (increase_set),
      .queue_clear (queue_clear),
      .send_allow  (send_allow),
      .core_idle   (core_idle),
      .core_ratio  (core_ratio_q),
      .desired     (desired_q),
      .target      (target_q),
      .step_cap    (step_cap),
      .up_issue    (up_issue),
      .up_ratio    (up_ratio),
      .queue_busy  (queue_busy)
  );

  // REGULATOR HANDSHAKE
  lm_vfseq_hs #(
      .DATA_W(SLEW_W + VCODE_W)
  ) u_vr_hs (
      .clk               (clk),
      .rst_n             (rst_n),
      .discard           (!run),
      .issue             (vr_issue),
      .issue_data        ({slew, vr_issue_code}),
      .stamp_next        (stamp_next),
      .stamp_limit       (vr_stamp_limit),
      .agent_ack         (vr_lm_ack),
      .req_q             (lm_vr_req),
      .data_q            (vr_data_q),
      .busy              (vr_busy),
      .late              (vr_late),
      .take              (vr_take),
      .event_timeout_q   (event_vr_timeout_q),
      .event_unexpected_q(event_vr_unexpected_q)
  );

  assign lm_vr_code = vr_data_q[VCODE_W-1:0];
  assign lm_vr_slew = vr_data_q[SLEW_W+VCODE_W-1:VCODE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vcode_ack_q  <= '0;
      volt_known_q <= 1'b0;
    end else if (vr_take) begin
      vcode_ack_q  <= lm_vr_code;
      volt_known_q <= 1'b1;
    end
  end

  assign vcode_safe = !volt_known_q ? '0
                    : (vr_busy && (lm_vr_code < vcode_ack_q)) ? lm_vr_code
                    : vcode_ack_q;

  // STEP ORDER
  lm_vfseq_step u_step (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .run                     (run),
      .enable                  (enable),
      .rail_droop              (rail_droop),
      .table_pending_q         (table_pending_q),
      .tick_guard_done         (tick_guard_done),
      .lookup_ready            (lookup_ready),
      .need_new_valid          (need_new_valid),
      .need_new_q              (need_new_q),
      .need_new_found_q        (need_new_found_q),
      .need_q                  (need_q),
      .vreq_q                  (vreq_q),
      .base_floor_q            (base_floor_q),
      .failsafe_vcode          (failsafe_vcode),
      .boot_vcode              (boot_vcode),
      .vcode_ack_q             (vcode_ack_q),
      .vcode_safe              (vcode_safe),
      .vr_busy                 (vr_busy),
      .vr_late                 (vr_late),
      .target_diff             (target_diff),
      .target_diff_q           (target_diff_q),
      .run_target              (run_target_q),
      .lowest_ratio            (lowest_ratio),
      .effective_failsafe_ratio(effective_failsafe_ratio),
      .core_idle               (core_idle),
      .decrease_set            (decrease_set),
      .increase_set            (increase_set),
      .failsafe_set            (failsafe_set),
      .any_awaited             (any_awaited),
      .any_live                (any_live),
      .up_issue                (up_issue),
      .up_ratio                (up_ratio),
      .up_held                 (up_held),
      .queue_busy              (queue_busy),
      .core_issue              (core_issue),
      .core_issue_ratio        (core_issue_ratio),
      .vr_issue                (vr_issue),
      .vr_issue_code           (vr_issue_code),
      .desired_load            (desired_load),
      .desired_clear           (desired_clear),
      .queue_clear             (queue_clear),
      .send_allow              (send_allow),
      .table_load              (table_load),
      .boot_load               (boot_load),
      .run_target_en           (run_target_en),
      .vr_fault_q              (vr_fault_q),
      .freq_ready_q            (freq_ready_q),
      .boot_done_q             (boot_done_q)
  );

endmodule
