// Droop-sensor intake with health checks, crossing flags and per-rail votes.

module lm_snsif
  import lm_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           test_mode,
    input  logic           [NUM_CORES-1:0][  SENSOR_W-1:0] sns_lm_code,
    input  lm_ctrl_cfg_t                                   regs_units_ctrl_q,
    input  logic                                           regs_units_tick_q,
    input  lm_snsif_cfg_t                                  regs_snsif_cfg_q,
    input  lm_snsif_cmd_t                                  regs_snsif_cmd_q,
    input  logic           [NUM_RAILS-1:0][  VMODEL_W-1:0] vfseq_snsif_vmodel_q,
    input  logic           [NUM_RAILS-1:0]                 vfseq_snsif_valid_q,
    input  logic           [NUM_RAILS-1:0][   VCODE_W-1:0] vfseq_snsif_need_q,
    input  lm_pmeter_pub_t                                 pmeter_snsif_pub_q,
    input  logic                                           pmeter_snsif_busy_q,
    input  logic           [NUM_RAILS-1:0][  VMODEL_W-1:0] vfseq_snsif_vmean_q,
    input  logic           [NUM_RAILS-1:0]                 vfseq_snsif_fault_q,
    input  logic           [NUM_RAILS-1:0]                 vfseq_snsif_busy,
    input  logic           [NUM_RAILS-1:0][   VCODE_W-1:0] vfseq_snsif_req_q,
    output logic           [NUM_CORES-1:0][NUM_LEVELS-1:0] snsif_droop_set_s1,
    output logic           [NUM_CORES-1:0][NUM_LEVELS-1:0] snsif_droop_hold_s1,
    output logic           [NUM_RAILS-1:0][NUM_LEVELS-1:0] snsif_droop_rail_set_s1,
    output logic           [NUM_RAILS-1:0][NUM_LEVELS-1:0] snsif_droop_rail_hold_s1,
    output logic                                           snsif_droop_ready_q,
    output logic           [NUM_RAILS-1:0][   VCODE_W-1:0] snsif_vfseq_need_q,
    output logic           [NUM_RAILS-1:0]                 snsif_agb_timeout_q,
    output logic           [NUM_RAILS-1:0]                 snsif_agb_droop_q,
    output lm_snsif_stat_t                                 snsif_regs_stat_q
);

  localparam int unsigned BASE_W = SENSOR_W + 9;
  localparam int unsigned THR_W = SENSOR_W + 1;
  localparam int unsigned RANGE_CNT_W = 8;
  localparam int unsigned WINDOW_W = CYCLE_W;
  localparam int unsigned NEED_GROUP = 8;
  localparam int unsigned RUN_W = 8;  // level-1 run count, the apply check keeps W within it
  localparam int unsigned POP_LEVELS = (CORES_PER_RAIL > 2) ? $clog2(CORES_PER_RAIL) : 1;
  localparam int unsigned POP_N = 1 << POP_LEVELS;
  localparam int unsigned NEED_GROUPS = (CORES_PER_RAIL + NEED_GROUP - 1) / NEED_GROUP;

  typedef enum logic [1:0] {
    ST_ACQUIRE = 2'b00,
    ST_WARMUP  = 2'b01,
    ST_ACTIVE  = 2'b11
  } sensor_state_e;

  // Balanced popcount tree
  function automatic logic [VOTE_W-1:0] count_ones(input logic [CORES_PER_RAIL-1:0] bits);
    logic [POP_N-1:0][VOTE_W-1:0] sum;
    for (int unsigned i = 0; i < POP_N; i++) begin
      sum[i] = '0;
      if (i < CORES_PER_RAIL) begin
        sum[i][0] = bits[i];
      end
    end
    for (int unsigned level = 0; level < POP_LEVELS; level++) begin
      for (int unsigned i = 0; i < (POP_N >> (level + 1)); i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    return sum[0];
  endfunction

  lm_snsif_cfg_t cfg;
  logic          intake_en;

  assign cfg       = regs_snsif_cfg_q;
  assign intake_en = regs_units_ctrl_q.en_block && regs_units_ctrl_q.en_droop;

  // INPUT FLOPS
  // The input flop samples every cycle because it defines edge 0 of the
  // crossing latency. Its previous value feeds the stuck check.
  logic [NUM_CORES-1:0][SENSOR_W-1:0] code_s0;
  logic [NUM_CORES-1:0][SENSOR_W-1:0] code_prev_q;

  always_ff @(posedge clk) begin
    code_s0     <= sns_lm_code;
    code_prev_q <= code_s0;
  end

  // ADMISSION
  logic [NUM_CORES-1:0] admitted;
  logic [NUM_CORES-1:0] enabled;
  logic [NUM_CORES-1:0] in_range;
  logic [NUM_CORES-1:0] bad_q;

  always_comb begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      admitted[s] = intake_en && !cfg.sensor_off[s] && vfseq_snsif_valid_q[s/CORES_PER_RAIL];
      enabled[s]  = admitted[s] && !bad_q[s];
      in_range[s] = (code_s0[s] >= cfg.range_lo) && (code_s0[s] <= cfg.range_hi);
    end
  end

  // RANGE CHECK
  logic [  NUM_CORES-1:0][RANGE_CNT_W-1:0] range_count_q;
  logic [  NUM_CORES-1:0]                  range_fault;
  logic [RANGE_CNT_W-1:0]                  range_last;

  assign range_last = (cfg.range_limit != '0) ? cfg.range_limit - 1'b1 : '0;

  always_comb begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      range_fault[s] = enabled[s] && !in_range[s] && (range_count_q[s] >= range_last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_count_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_CORES; s++) begin
        if (!enabled[s] || in_range[s]) begin
          range_count_q[s] <= '0;
        end else if (range_count_q[s] != '1) begin
          range_count_q[s] <= range_count_q[s] + 1'b1;
        end
      end
    end
  end

  // STUCK CHECK
  logic [ WINDOW_W-1:0] window_count_q;
  logic                 window_on;
  logic                 window_end;
  logic [NUM_CORES-1:0] changed_q;
  logic [NUM_CORES-1:0] changed_now;
  logic [NUM_CORES-1:0] stuck_fault;

  assign window_on  = intake_en && (cfg.stuck_window != '0);
  assign window_end = window_on && (window_count_q >= cfg.stuck_window - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
    end else if (!window_on || window_end) begin
      window_count_q <= '0;
    end else begin
      window_count_q <= window_count_q + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      changed_now[s] = changed_q[s] || (code_s0[s] != code_prev_q[s]);
      stuck_fault[s] = enabled[s] && window_end && !changed_now[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      changed_q <= '1;
    end else begin
      for (int unsigned s = 0; s < NUM_CORES; s++) begin
        if (!enabled[s]) begin
          changed_q[s] <= 1'b1;
        end else if (window_end) begin
          changed_q[s] <= 1'b0;
        end else begin
          changed_q[s] <= changed_now[s];
        end
      end
    end
  end

  // BAD FLAGS
  logic [NUM_CORES-1:0] bad_d;

  always_comb begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      if (regs_snsif_cmd_q.bad_clr[s]) begin
        bad_d[s] = 1'b0;
      end else begin
        bad_d[s] = bad_q[s] || range_fault[s] || stuck_fault[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q <= '0;
    end else begin
      bad_q <= bad_d;
    end
  end

  // RAIL HOLD
  // Tracking waits for the acknowledge of every regulator request, because
  // Vmodel ramps whether or not the regulator follows. The level-1 mask on
  // Vnet keeps to a fault, a request past its ramp and stale telemetry, so
  // that a normal ramp still sees transients. Neither hold counts toward the
  // freeze limit or its timeout.
  logic [NUM_RAILS-1:0] track_held_q;
  logic [NUM_RAILS-1:0] held_q;
  logic [NUM_RAILS-1:0] request_late;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      request_late[r] = vfseq_snsif_busy[r]
          && (vfseq_snsif_vmodel_q[r] == {vfseq_snsif_req_q[r], {(VMODEL_W - VCODE_W) {1'b0}}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_held_q <= '0;
      held_q       <= '0;
    end else begin
      track_held_q <= vfseq_snsif_fault_q | pmeter_snsif_pub_q.tel_stale | vfseq_snsif_busy;
      held_q       <= vfseq_snsif_fault_q | pmeter_snsif_pub_q.tel_stale | request_late;
    end
  end

  // RAIL LEVELS
  // Copy of the rail level bits of lm_droop, from the same vote flags, so
  // that tracking can tell a level on need from a level on Vnet.
  logic [NUM_RAILS-1:0][NUM_LEVELS-1:0] rail_level_q;
  logic [NUM_RAILS-1:0][NUM_LEVELS-1:0] rail_level_d;
  logic [NUM_RAILS-1:0]                 need_droop;
  logic [NUM_RAILS-1:0]                 vnet_droop;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
        rail_level_d[r][l] = intake_en && (snsif_droop_rail_set_s1[r][l]
            || (rail_level_q[r][l] && snsif_droop_rail_hold_s1[r][l]));
      end
      need_droop[r] = rail_level_q[r][1] || (rail_level_q[r][0] && !cfg.l1_ref);
      vnet_droop[r] = rail_level_q[r][0] && cfg.l1_ref;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rail_level_q      <= '0;
      snsif_agb_droop_q <= '0;
    end else begin
      rail_level_q <= rail_level_d;
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        snsif_agb_droop_q[r] <= rail_level_d[r][1] || (rail_level_d[r][0] && !cfg.l1_ref);
      end
    end
  end

  // OWN DROP
  logic [NUM_CORES-1:0][OWN_DROP_W-1:0] own_drop;
  logic [NUM_CORES-1:0]                 own_valid_q;
  logic                                 meter_on;

  assign meter_on = regs_units_ctrl_q.en_block && regs_units_ctrl_q.en_pmeter;

  lm_snsif_own u_own (
      .clk        (clk),
      .rst_n      (rst_n),
      .meter_on   (meter_on),
      .tick       (regs_units_tick_q),
      .meter_busy (pmeter_snsif_busy_q),
      .core_power (pmeter_snsif_pub_q.core_power),
      .vmean      (vfseq_snsif_vmean_q),
      .own_gain   (cfg.own_gain),
      .own_worst  (cfg.own_worst),
      .own_drop   (own_drop),
      .own_valid_q(own_valid_q)
  );

  // SHARED DATAPATH
  logic                                                      visit_write;
  logic          [CORE_IDX_W-1:0]                            visit_sensor;
  logic          [           1:0]                            visit_state;
  logic          [ NUM_CORES-1:0][           1:0]            state_bits;
  logic          [ NUM_CORES-1:0][    BASE_W-1:0]            baseline_q;
  logic          [ NUM_CORES-1:0][NUM_LEVELS-1:0][THR_W-1:0] thr_set_q;
  logic          [ NUM_CORES-1:0][NUM_LEVELS-1:0][THR_W-1:0] thr_rel_q;
  logic          [ NUM_CORES-1:0][   VCODE_W-1:0]            need_used_q;
  logic          [ NUM_RAILS-1:0][     TEL_W-1:0]            rail_curr;
  sensor_state_e [ NUM_CORES-1:0]                            state_q;

  assign rail_curr = pmeter_snsif_pub_q.rail_curr;

  always_comb begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      state_bits[s] = state_q[s];
    end
  end

  lm_snsif_track u_track (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_mode      (test_mode),
      .intake_en      (intake_en),
      .freeze_max     (cfg.freeze_max),
      .l1_ref         (cfg.l1_ref),
      .l1_window      (cfg.l1_window),
      .k_gain         (cfg.k_gain),
      .ir_gain        (cfg.ir_gain),
      .margin_set     (cfg.margin_set),
      .margin_rel     (cfg.margin_rel),
      .base_shift     (cfg.base_shift),
      .warmup         (cfg.warmup),
      .vmodel         (vfseq_snsif_vmodel_q),
      .need           (vfseq_snsif_need_q),
      .rail_curr      (rail_curr),
      .own_drop       (own_drop),
      .need_droop     (need_droop),
      .vnet_droop     (vnet_droop),
      .rail_held      (track_held_q),
      .code_s0        (code_s0),
      .sensor_in_range(in_range),
      .sensor_state   (state_bits),
      .sensor_enabled (enabled),
      .visit_write    (visit_write),
      .visit_sensor   (visit_sensor),
      .visit_state    (visit_state),
      .baseline_q     (baseline_q),
      .thr_set_q      (thr_set_q),
      .thr_rel_q      (thr_rel_q),
      .need_used_q    (need_used_q),
      .timeout_q      (snsif_agb_timeout_q)
  );

  // SENSOR STATE
  sensor_state_e [NUM_CORES-1:0] state_d;

  always_comb begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      if (!admitted[s] || bad_d[s]) begin
        state_d[s] = ST_ACQUIRE;
      end else if (visit_write && visit_sensor == CORE_IDX_W'(s)) begin
        state_d[s] = sensor_state_e'(visit_state);
      end else begin
        state_d[s] = state_q[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NUM_CORES; s++) begin
        state_q[s] <= ST_ACQUIRE;
      end
    end else begin
      state_q <= state_d;
    end
  end

  // COUNTED SENSORS
  // A sensor votes from its second active cycle. The vote threshold is then
  // registered from the active sensors of the cycle before, which always
  // include the counted ones, so the threshold is never too low.
  logic [NUM_CORES-1:0] active;
  logic [NUM_CORES-1:0] active_prev_q;
  logic [NUM_CORES-1:0] counted;

  always_comb begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      active[s] = (state_q[s] == ST_ACTIVE);
    end
  end

  assign counted = active & active_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_prev_q <= '0;
    end else begin
      active_prev_q <= active;
    end
  end

  // CROSSING FLAGS
  logic [NUM_CORES-1:0][NUM_LEVELS-1:0] set_raw;
  logic [NUM_CORES-1:0][NUM_LEVELS-1:0] hold_raw;
  logic [NUM_CORES-1:0][NUM_LEVELS-1:0] set_d;
  logic [NUM_CORES-1:0][NUM_LEVELS-1:0] hold_d;
  logic [NUM_CORES-1:0]                 masked;

  always_comb begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
        set_raw[s][l]  = counted[s] && in_range[s] && (THR_W'(code_s0[s]) < thr_set_q[s][l]);
        hold_raw[s][l] = counted[s] && in_range[s] && (THR_W'(code_s0[s]) < thr_rel_q[s][l]);
      end
    end
  end

  // TRANSIENT WINDOW
  // A level-1 run on Vnet that reaches W cycles below the release is masked
  // until the code is back above it.
  logic [NUM_CORES-1:0][RUN_W-1:0] run_q;
  logic [NUM_CORES-1:0]            run_full;
  logic                            window_wide;

  assign window_wide = cfg.l1_window[CYCLE_W-1:RUN_W] != '0;

  always_comb begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      run_full[s] = !window_wide && (run_q[s] >= cfg.l1_window[RUN_W-1:0]);
      masked[s]   = cfg.l1_ref && (run_full[s] || held_q[s/CORES_PER_RAIL]);
      set_d[s]    = {set_raw[s][1], set_raw[s][0] && !masked[s]};
      hold_d[s]   = {hold_raw[s][1], hold_raw[s][0] && !masked[s]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_CORES; s++) begin
        if (!hold_raw[s][0]) begin
          run_q[s] <= '0;
        end else if (run_q[s] != '1) begin
          run_q[s] <= run_q[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snsif_droop_set_s1  <= '0;
      snsif_droop_hold_s1 <= '0;
    end else begin
      snsif_droop_set_s1  <= set_d;
      snsif_droop_hold_s1 <= hold_d;
    end
  end

  // RAIL VOTES
  // The vote threshold is kept as the bias 2^VOTE_W - vote, so the edge-1
  // compare is the carry out of the popcount tree plus a ready constant.
  logic [NUM_RAILS-1:0][    VOTE_W-1:0] vote_bias_q;
  logic [NUM_RAILS-1:0][    VOTE_W-1:0] vote_bias_d;
  logic [NUM_RAILS-1:0][NUM_LEVELS-1:0] rail_set_d;
  logic [NUM_RAILS-1:0][NUM_LEVELS-1:0] rail_hold_d;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      logic [CORES_PER_RAIL-1:0] active_rail;
      logic [        VOTE_W-1:0] healthy;
      logic [        VOTE_W-1:0] vote_min;
      logic [        VOTE_W-1:0] vote_effective;
      active_rail    = active[r*CORES_PER_RAIL+:CORES_PER_RAIL];
      healthy        = count_ones(active_rail);
      vote_min       = (cfg.vote < healthy) ? cfg.vote : healthy;
      vote_effective = (vote_min == '0) ? VOTE_W'(1'b1) : vote_min;
      vote_bias_d[r] = ~vote_effective + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_bias_q <= '1;
    end else begin
      vote_bias_q <= vote_bias_d;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
        logic [CORES_PER_RAIL-1:0] set_rail;
        logic [CORES_PER_RAIL-1:0] hold_rail;
        logic [          VOTE_W:0] set_total;
        logic [          VOTE_W:0] hold_total;
        for (int unsigned i = 0; i < CORES_PER_RAIL; i++) begin
          set_rail[i]  = set_d[r*CORES_PER_RAIL+i][l];
          hold_rail[i] = hold_d[r*CORES_PER_RAIL+i][l];
        end
        set_total         = {1'b0, count_ones(set_rail)} + {1'b0, vote_bias_q[r]};
        hold_total        = {1'b0, count_ones(hold_rail)} + {1'b0, vote_bias_q[r]};
        rail_set_d[r][l]  = set_total[VOTE_W];
        rail_hold_d[r][l] = hold_total[VOTE_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snsif_droop_rail_set_s1  <= '0;
      snsif_droop_rail_hold_s1 <= '0;
    end else begin
      snsif_droop_rail_set_s1  <= rail_set_d;
      snsif_droop_rail_hold_s1 <= rail_hold_d;
    end
  end

  // BLIND RAILS AND READY
  // A rail is blind until one of its sensors is enabled and active, so a
  // rail still warming up and a disabled intake both count as blind.
  logic [NUM_RAILS-1:0] blind_q;
  logic [NUM_CORES-1:0] warming;
  logic [NUM_CORES-1:0] seeing;

  always_comb begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      warming[s] = enabled[s] && !active[s];
      seeing[s]  = enabled[s] && active[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blind_q             <= '1;
      snsif_droop_ready_q <= 1'b0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        blind_q[r] <= (seeing[r*CORES_PER_RAIL+:CORES_PER_RAIL] == '0);
      end
      snsif_droop_ready_q <= (warming == '0) && (vfseq_snsif_valid_q == '1);
    end
  end

  // NEED REPORT
  // Two-stage minimum tree, groups of eight sensors first. A sensor that is
  // not enabled enters as the largest code.
  function automatic logic [VCODE_W-1:0] min_of_eight(
      input logic [NEED_GROUP-1:0][VCODE_W-1:0] value);
    logic [NEED_GROUP-1:0][VCODE_W-1:0] low;
    low = value;
    for (int unsigned level = 0; level < 3; level++) begin
      for (int unsigned i = 0; i < (NEED_GROUP >> (level + 1)); i++) begin
        low[i] = (low[2*i+1] < low[2*i]) ? low[2*i+1] : low[2*i];
      end
    end
    return low[0];
  endfunction

  logic [NUM_RAILS-1:0][NEED_GROUPS-1:0][VCODE_W-1:0] group_min_q;
  logic [NUM_RAILS-1:0][NEED_GROUPS-1:0]              group_any_q;
  logic [NUM_RAILS-1:0][    VCODE_W-1:0]              need_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_min_q <= '0;
      group_any_q <= '0;
      need_in_q   <= '0;
    end else begin
      need_in_q <= vfseq_snsif_need_q;
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        for (int unsigned g = 0; g < NEED_GROUPS; g++) begin
          logic [NEED_GROUP-1:0][VCODE_W-1:0] value;
          logic [NEED_GROUP-1:0]              present;
          for (int unsigned i = 0; i < NEED_GROUP; i++) begin
            int unsigned pos;
            pos        = g * NEED_GROUP + i;
            value[i]   = '1;
            present[i] = 1'b0;
            if (pos < CORES_PER_RAIL) begin
              present[i] = enabled[r*CORES_PER_RAIL+pos];
              if (present[i]) begin
                value[i] = need_used_q[r*CORES_PER_RAIL+pos];
              end
            end
          end
          group_min_q[r][g] <= min_of_eight(value);
          group_any_q[r][g] <= (present != '0);
        end
      end
    end
  end

  // A rail with no enabled sensor has no threshold to wait for, so its need
  // bypasses the tree and is reported one cycle after it arrives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snsif_vfseq_need_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        logic [NEED_GROUP-1:0][VCODE_W-1:0] value;
        for (int unsigned g = 0; g < NEED_GROUP; g++) begin
          value[g] = (g < NEED_GROUPS) ? group_min_q[r][g] : '1;
        end
        if (enabled[r*CORES_PER_RAIL+:CORES_PER_RAIL] == '0) begin
          snsif_vfseq_need_q[r] <= vfseq_snsif_need_q[r];
        end else if (group_any_q[r] != '0) begin
          snsif_vfseq_need_q[r] <= min_of_eight(value);
        end else begin
          snsif_vfseq_need_q[r] <= need_in_q[r];
        end
      end
    end
  end

  // STATUS
  // The own drop picks the worst case from the configuration and the warm
  // flags decode the sensor state, so both pass a register stage before the
  // status port and read one cycle after the state they show.
  logic [NUM_CORES-1:0][OWN_DROP_W-1:0] status_own_drop_q;
  logic [NUM_CORES-1:0]                 status_own_valid_q;
  logic [NUM_CORES-1:0]                 status_warm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_own_drop_q  <= '0;
      status_own_valid_q <= '0;
      status_warm_q      <= '0;
    end else begin
      status_own_drop_q  <= own_drop;
      status_own_valid_q <= own_valid_q;
      status_warm_q      <= active;
    end
  end

  always_comb begin
    snsif_regs_stat_q.bad       = bad_q;
    snsif_regs_stat_q.blind     = blind_q;
    snsif_regs_stat_q.own_drop  = status_own_drop_q;
    snsif_regs_stat_q.own_valid = status_own_valid_q;
    snsif_regs_stat_q.warm      = status_warm_q;
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      snsif_regs_stat_q.baseline[s] = baseline_q[s];
    end
  end

endmodule
