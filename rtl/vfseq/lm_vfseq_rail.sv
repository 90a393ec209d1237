// Sequencer of one rail, its regulator handshake and its cores' clock handshakes.

module lm_vfseq_rail
  import lm_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   run,                  // reset wait over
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
    output logic                                   table_load,           // adopt the new table
    output logic                                   freq_ready_q,
    output logic                                   boot_done_q,
    output logic                                   evt_vr_timeout_q,
    output logic                                   evt_vr_unexpected_q,
    output logic [CORES_PER_RAIL-1:0]              evt_clk_timeout_q,
    output logic [CORES_PER_RAIL-1:0]              evt_clk_unexpected_q
);

  localparam int unsigned CPR = CORES_PER_RAIL;
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned SETTLE_W = 4;

  typedef enum logic [3:0] {
    RAIL_OFF,
    RAIL_BOOT_LOAD,
    RAIL_BOOT_ISSUE,
    RAIL_BOOT_FREQ,
    RAIL_BOOT_SETTLE,
    RAIL_BOOT_VOLT,
    RAIL_IDLE,
    RAIL_DOWN,
    RAIL_VDOWN_PREP,
    RAIL_VDOWN,
    RAIL_UP_PREP,
    RAIL_UP_NEED,
    RAIL_UP,
    RAIL_VR_HOLD,
    RAIL_FS_PREP,
    RAIL_FS_VOLT
  } rail_state_e;

  typedef enum logic [2:0] {
    ISSUE_NONE,
    ISSUE_LOWEST,
    ISSUE_DOWN,
    ISSUE_FAILSAFE,
    ISSUE_UP
  } issue_kind_e;

  rail_state_e                                   state_q;
  rail_state_e                                   state_d;
  issue_kind_e                                   issue_kind;

  // TABLE IN USE
  logic                                          tick_guard_done;
  logic                                          pending_start_q;
  logic                                          pending_rose;
  logic        [       RATIO_W-1:0]              lowest_ratio;
  logic        [       RATIO_W-1:0]              top_ratio;
  logic        [       RATIO_W-1:0]              fs_ratio;

  // TARGETS
  logic        [           CPR-1:0][RATIO_W-1:0] tick_target_q;
  logic        [           CPR-1:0][RATIO_W-1:0] target_d;
  logic        [           CPR-1:0][RATIO_W-1:0] target_q;
  logic        [           CPR-1:0][RATIO_W-1:0] run_target_q;
  logic                                          run_target_en;
  logic        [       RATIO_W-1:0]              target_cap;
  logic        [       RATIO_W-1:0]              forced_cap;
  logic        [           CPR-1:0][RATIO_W-1:0] core_cap;
  logic                                          target_diff;
  logic                                          target_diff_q;

  // CORES
  logic        [           CPR-1:0]              core_issue;
  logic        [           CPR-1:0][RATIO_W-1:0] core_issue_ratio;
  logic        [           CPR-1:0]              core_idle;
  logic        [           CPR-1:0]              core_awaited;
  logic        [           CPR-1:0]              core_known_q;
  logic        [           CPR-1:0][RATIO_W-1:0] core_exposure;
  logic        [           CPR-1:0][RATIO_W-1:0] core_reach;
  logic        [           CPR-1:0][RATIO_W-1:0] desired_d;
  logic        [           CPR-1:0][RATIO_W-1:0] desired_q;
  logic                                          desired_valid_q;
  logic                                          desired_load;
  logic                                          desired_clear;
  logic        [           CPR-1:0]              target_below;
  logic        [           CPR-1:0]              target_equal;
  logic        [           CPR-1:0]              dec_set;
  logic        [           CPR-1:0]              inc_set;
  logic        [           CPR-1:0]              failsafe_set;
  logic                                          any_awaited;
  logic        [           CPR-1:0]              core_live;
  logic                                          any_live;

  // INCREASE QUEUE
  logic        [           CPR-1:0][RATIO_W-1:0] step_cap;
  logic        [           CPR-1:0]              up_issue;
  logic        [           CPR-1:0][RATIO_W-1:0] up_ratio;
  logic                                          queue_clear;
  logic                                          queue_busy;
  logic                                          send_allow;
  logic                                          up_held;
  logic                                          raise_first;

  // LOOKUPS
  logic        [       VCODE_W-1:0]              need_new_q;
  logic        [       RATIO_W-1:0]              fmax_safe_q;
  logic        [       RATIO_W-1:0]              fmax_new_vmax_q;
  logic        [       VCODE_W-1:0]              vreq_q;
  logic        [       VCODE_W-1:0]              base_floor_q;
  logic                                          need_valid;
  logic                                          need_new_valid;
  logic                                          lookup_ready;
  logic                                          pipe_en;

  // REGULATOR
  logic                                          vr_issue;
  logic        [       VCODE_W-1:0]              vr_issue_code;
  logic        [SLEW_W+VCODE_W-1:0]              vr_data_q;
  logic                                          vr_late;
  logic                                          vr_fault_set;
  logic                                          vr_fault_clear;
  logic        [       VCODE_W-1:0]              failsafe_code;
  logic        [       VCODE_W-1:0]              boot_code;

  // STEP CONTROL
  logic        [      SETTLE_W-1:0]              settle_q;
  logic                                          settle_clear;
  logic                                          settled;
  logic                                          adopt;
  logic                                          leave_step;

  assign pipe_en    = run;

  // TABLE AND TARGET DATAPATH
  assign table_load = (state_q == RAIL_BOOT_LOAD) || adopt;
  assign fs_ratio   = (failsafe_ratio > lowest_ratio) ? failsafe_ratio : lowest_ratio;

  lm_vfseq_plan u_plan (
      .clk            (clk),
      .rst_n          (rst_n),
      .pipe_en        (pipe_en),
      .tick           (tick),
      .table_load     (table_load),
      .cfg_vf_ratio   (cfg_vf_ratio),
      .cfg_vf_vcode   (cfg_vf_vcode),
      .shadow_vf_ratio(shadow_vf_ratio),
      .shadow_vf_vcode(shadow_vf_vcode),
      .shadow_pending (shadow_pending),
      .fuse_vf_offset (fuse_vf_offset),
      .guardband      (guardband),
      .agb_offset     (agb_offset),
      .fuse_agb_max   (fuse_agb_max),
      .vmin           (vmin),
      .vmax           (vmax),
      .failsafe_vcode (failsafe_vcode),
      .safe_rail      (safe_rail),
      .run_target     (run_target_q),
      .core_reach     (core_reach),
      .vcode_safe     (vcode_safe),
      .lowest_ratio   (lowest_ratio),
      .top_ratio      (top_ratio),
      .table_pending_q(table_pending_q),
      .tick_guard_done(tick_guard_done),
      .need_q         (need_q),
      .need_new_q     (need_new_q),
      .vcode_target_q (vcode_target_q),
      .vreq_q         (vreq_q),
      .base_floor_q   (base_floor_q),
      .fmax_safe_q    (fmax_safe_q),
      .fmax_new_vmax_q(fmax_new_vmax_q),
      .need_valid     (need_valid),
      .need_new_valid (need_new_valid),
      .lookup_ready   (lookup_ready)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_start_q <= 1'b0;
    end else if (state_q == RAIL_IDLE) begin
      pending_start_q <= table_pending_q;
    end
  end

  assign pending_rose = table_pending_q && !pending_start_q;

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
    end else if (fmax_new_vmax_q == '0) begin
      target_cap = lowest_ratio;
    end else if (fmax_new_vmax_q < top_ratio) begin
      target_cap = fmax_new_vmax_q;
    end else begin
      target_cap = top_ratio;
    end
  end

  // The fail-safe ratio is at least the lowest ratio, so a force folds into
  // the cap of the core and each target takes two compares.
  assign forced_cap = (fs_ratio < target_cap) ? fs_ratio : target_cap;

  always_comb begin
    for (int unsigned c = 0; c < CPR; c++) begin
      core_cap[c] = (core_force[c] || vr_fault_q) ? forced_cap : target_cap;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CPR; c++) begin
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

  assign run_target_en = (state_q == RAIL_IDLE) || (state_q == RAIL_OFF);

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
  for (genvar c = 0; c < CPR; c++) begin : gen_core
    lm_vfseq_core u_core (
        .clk             (clk),
        .rst_n           (rst_n),
        .discard         (!run),
        .rail_issue      (core_issue[c]),
        .rail_ratio      (core_issue_ratio[c]),
        .failsafe_ratio  (fs_ratio),
        .top_ratio       (top_ratio),
        .stamp_next      (stamp_next),
        .clk_stamp_limit (clk_stamp_limit),
        .clk_lm_ack      (clk_lm_ack[c]),
        .lm_clk_req      (lm_clk_req[c]),
        .lm_clk_ratio    (lm_clk_ratio[c]),
        .core_idle       (core_idle[c]),
        .core_awaited    (core_awaited[c]),
        .core_live       (core_live[c]),
        .core_busy       (core_busy[c]),
        .core_fault_q    (core_fault_q[c]),
        .core_known_q    (core_known_q[c]),
        .core_ratio_q    (core_ratio_q[c]),
        .core_exposure   (core_exposure[c]),
        .evt_timeout_q   (evt_clk_timeout_q[c]),
        .evt_unexpected_q(evt_clk_unexpected_q[c])
    );
  end

  assign any_awaited = |core_awaited;
  assign any_live    = |core_live;

  // CORE SETS
  always_comb begin
    for (int unsigned c = 0; c < CPR; c++) begin
      target_below[c] = (run_target_q[c] < core_ratio_q[c]);
      target_equal[c] = (run_target_q[c] == core_ratio_q[c]);
      dec_set[c] = core_idle[c] && core_known_q[c] && target_below[c];
      inc_set[c]      = core_idle[c] && core_known_q[c] && !target_below[c] && !target_equal[c]
                     && (core_ratio_q[c] < fmax_safe_q);
      failsafe_set[c] = core_idle[c] && (core_ratio_q[c] > fs_ratio);
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CPR; c++) begin
      case (issue_kind)
        ISSUE_LOWEST: begin
          core_issue[c]       = core_idle[c];
          core_issue_ratio[c] = lowest_ratio;
        end
        ISSUE_DOWN: begin
          core_issue[c]       = dec_set[c];
          core_issue_ratio[c] = run_target_q[c];
        end
        ISSUE_FAILSAFE: begin
          core_issue[c]       = failsafe_set[c];
          core_issue_ratio[c] = fs_ratio;
        end
        ISSUE_UP: begin
          core_issue[c]       = up_issue[c];
          core_issue_ratio[c] = up_ratio[c];
        end
        ISSUE_NONE: begin
          core_issue[c]       = 1'b0;
          core_issue_ratio[c] = run_target_q[c];
        end
        default: begin
          core_issue[c]       = 1'b0;
          core_issue_ratio[c] = run_target_q[c];
        end
      endcase
    end
  end

  // STEP RATIOS
  always_comb begin
    for (int unsigned c = 0; c < CPR; c++) begin
      desired_d[c] = (run_target_q[c] < fmax_safe_q) ? run_target_q[c] : fmax_safe_q;
      if (step_cap[c] < desired_d[c]) begin
        desired_d[c] = step_cap[c];
      end
      if (!inc_set[c]) begin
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
    for (int unsigned c = 0; c < CPR; c++) begin
      core_reach[c] = (desired_valid_q && (desired_q[c] > core_exposure[c]))
                    ? desired_q[c] : core_exposure[c];
    end
  end

  // INCREASE QUEUE
  // A need still being looked up holds the queue like a need not yet covered.
  assign up_held = rail_droop || !need_valid || (snsif_need < need_q);

  lm_vfseq_stagger u_stagger (
      .clk         (clk),
      .rst_n       (rst_n),
      .incr_spacing(incr_spacing),
      .incr_step   (incr_step),
      .queue_load  (desired_load),
      .queue_init  (inc_set),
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
      .clk             (clk),
      .rst_n           (rst_n),
      .discard         (!run),
      .issue           (vr_issue),
      .issue_data      ({slew, vr_issue_code}),
      .stamp_next      (stamp_next),
      .stamp_limit     (vr_stamp_limit),
      .agent_ack       (vr_lm_ack),
      .req_q           (lm_vr_req),
      .data_q          (vr_data_q),
      .busy            (vr_busy),
      .late            (vr_late),
      .take            (vr_take),
      .evt_timeout_q   (evt_vr_timeout_q),
      .evt_unexpected_q(evt_vr_unexpected_q)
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

  always_comb begin
    failsafe_code = (need_q > failsafe_vcode) ? need_q : failsafe_vcode;
    if (base_floor_q > failsafe_code) begin
      failsafe_code = base_floor_q;
    end
    boot_code = (need_q > boot_vcode) ? need_q : boot_vcode;
    if (base_floor_q > boot_code) begin
      boot_code = base_floor_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vr_fault_q <= 1'b0;
    end else if (vr_fault_set) begin
      vr_fault_q <= 1'b1;
    end else if (vr_fault_clear) begin
      vr_fault_q <= 1'b0;
    end
  end

  // SETTLE COUNTER
  assign settled = (settle_q == SETTLE_W'(SETTLE_CYCLES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_clear || (state_d != state_q)) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // SEQUENCER
  assign leave_step  = target_diff_q || pending_rose;
  assign raise_first = (vreq_q > vcode_ack_q);

  always_comb begin
    state_d        = state_q;
    issue_kind     = ISSUE_NONE;
    vr_issue       = 1'b0;
    vr_issue_code  = vreq_q;
    vr_fault_set   = vr_late && !vr_fault_q;
    vr_fault_clear = 1'b0;
    settle_clear   = 1'b0;
    desired_load   = 1'b0;
    desired_clear  = 1'b0;
    queue_clear    = 1'b0;
    send_allow     = 1'b0;
    adopt          = 1'b0;
    boot_load      = 1'b0;
    case (state_q)
      RAIL_OFF: begin
        if (run && enable) begin
          state_d   = RAIL_BOOT_LOAD;
          boot_load = 1'b1;
        end
      end
      RAIL_BOOT_LOAD: begin
        state_d = RAIL_BOOT_ISSUE;
      end
      RAIL_BOOT_ISSUE: begin
        if (enable) begin
          issue_kind = ISSUE_LOWEST;
          state_d    = RAIL_BOOT_FREQ;
        end
      end
      RAIL_BOOT_FREQ: begin
        if (!any_awaited) begin
          state_d = RAIL_BOOT_SETTLE;
        end
      end
      RAIL_BOOT_SETTLE: begin
        if (settled && enable && lookup_ready) begin
          vr_issue      = 1'b1;
          vr_issue_code = boot_code;
          state_d       = RAIL_BOOT_VOLT;
        end
      end
      RAIL_BOOT_VOLT: begin
        if (vr_late) begin
          state_d = RAIL_VR_HOLD;
        end else if (!vr_busy) begin
          state_d = RAIL_IDLE;
        end
      end
      RAIL_IDLE: begin
        settle_clear = target_diff || target_diff_q;
        if (settled && enable) begin
          if (table_pending_q && tick_guard_done && need_new_valid && (need_new_q <= vcode_safe)
              && !vr_busy) begin
            adopt        = 1'b1;
            settle_clear = 1'b1;
          end else if (lookup_ready && ((|dec_set) || (|inc_set) || (vreq_q != vcode_ack_q))) begin
            issue_kind = ISSUE_DOWN;
            vr_issue   = (vreq_q > vcode_safe);
            state_d    = RAIL_DOWN;
          end
        end
      end
      RAIL_DOWN: begin
        if (vr_late) begin
          state_d = RAIL_VR_HOLD;
        end else if (!any_awaited && !vr_busy) begin
          state_d = RAIL_VDOWN_PREP;
        end
      end
      RAIL_VDOWN_PREP: begin
        if (settled && lookup_ready) begin
          if (leave_step) begin
            state_d = RAIL_IDLE;
          end else if (vreq_q < vcode_ack_q) begin
            // A fail-safe request of a core that recovers from a clock fault
            // is a frequency decrease too, so it holds the voltage decrease.
            if (enable && !rail_droop && !any_live) begin
              vr_issue = 1'b1;
              state_d  = RAIL_VDOWN;
            end
          end else begin
            state_d = RAIL_UP_PREP;
          end
        end
      end
      RAIL_VDOWN: begin
        if (vr_late) begin
          state_d = RAIL_VR_HOLD;
        end else if (!vr_busy) begin
          state_d = RAIL_UP_PREP;
        end
      end
      RAIL_UP_PREP: begin
        if (settled && lookup_ready) begin
          if (leave_step || !(|inc_set) || raise_first) begin
            state_d = RAIL_IDLE;
          end else begin
            desired_load = 1'b1;
            state_d      = RAIL_UP_NEED;
          end
        end
      end
      RAIL_UP_NEED: begin
        if (settled) begin
          if (!queue_busy) begin
            desired_clear = 1'b1;
            state_d       = RAIL_UP;
          end else if ((leave_step || raise_first) && up_held) begin
            // A raise of Vreq while droop holds the queue is an offset step
            // up, which may be what ends the droop, so the queue is abandoned
            // and the raise goes out at the boundary.
            desired_clear = 1'b1;
            queue_clear   = 1'b1;
            state_d       = RAIL_UP;
          end else begin
            issue_kind = ISSUE_UP;
            send_allow = enable && !up_held;
          end
        end
      end
      RAIL_UP: begin
        if (!any_awaited) begin
          state_d = RAIL_IDLE;
        end
      end
      RAIL_VR_HOLD: begin
        if (enable) begin
          issue_kind = ISSUE_FAILSAFE;
        end
        if (!vr_busy) begin
          state_d = RAIL_FS_PREP;
        end
      end
      RAIL_FS_PREP: begin
        if (enable) begin
          issue_kind = ISSUE_FAILSAFE;
        end
        settle_clear = any_awaited || (|failsafe_set);
        // The settle count sees a new fail-safe decrease a cycle late, so the
        // code also waits for the clock requests of this very cycle.
        if (settled && enable && lookup_ready && !any_live && !(|failsafe_set)) begin
          if (failsafe_code == vcode_ack_q) begin
            vr_fault_clear = 1'b1;
            state_d        = RAIL_IDLE;
          end else if ((failsafe_code > vcode_ack_q) || !rail_droop) begin
            vr_issue      = 1'b1;
            vr_issue_code = failsafe_code;
            state_d       = RAIL_FS_VOLT;
          end
        end
      end
      RAIL_FS_VOLT: begin
        if (vr_late) begin
          state_d = RAIL_VR_HOLD;
        end else if (!vr_busy) begin
          vr_fault_clear = 1'b1;
          state_d        = RAIL_IDLE;
        end
      end
      default: state_d = RAIL_OFF;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RAIL_OFF;
    end else begin
      state_q <= state_d;
    end
  end

  // BRING-UP FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_ready_q <= 1'b0;
      boot_done_q  <= 1'b0;
    end else begin
      if (state_q == RAIL_BOOT_SETTLE) begin
        freq_ready_q <= 1'b1;
      end
      if (state_q == RAIL_IDLE) begin
        boot_done_q <= 1'b1;
      end
    end
  end

endmodule
