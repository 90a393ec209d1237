// Assertions on the sensor intake flags, votes, health and need report.

module lm_snsif_chk
  import lm_pkg::*;
#(
    localparam int unsigned THR_W = SENSOR_W + 1
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             intake_en,
    input logic [ NUM_CORES-1:0][  SENSOR_W-1:0]            code_s0,
    input logic [ NUM_CORES-1:0][           1:0]            state_bits,
    input logic [ NUM_CORES-1:0]                            bad_q,
    input logic [ NUM_CORES-1:0]                            enabled,
    input logic [  SENSOR_W-1:0]                            range_lo,
    input logic [  SENSOR_W-1:0]                            range_hi,
    input logic [ NUM_CORES-1:0]                            sensor_off,
    input logic [ NUM_RAILS-1:0]                            rail_valid,
    input logic [    VOTE_W-1:0]                            vote,
    input logic [ NUM_CORES-1:0]                            bad_clr,
    input logic [ NUM_CORES-1:0][NUM_LEVELS-1:0][THR_W-1:0] thr_set_q,
    input logic [ NUM_CORES-1:0][NUM_LEVELS-1:0][THR_W-1:0] thr_rel_q,
    input logic [ NUM_CORES-1:0][   VCODE_W-1:0]            need_used_q,
    input logic                                             visit_write,
    input logic [CORE_IDX_W-1:0]                            visit_sensor,
    input logic [ NUM_RAILS-1:0]                            blind_q,
    input logic [ NUM_CORES-1:0][NUM_LEVELS-1:0]            set_s1,
    input logic [ NUM_CORES-1:0][NUM_LEVELS-1:0]            hold_s1,
    input logic [ NUM_RAILS-1:0][NUM_LEVELS-1:0]            rail_set_s1,
    input logic [ NUM_RAILS-1:0][NUM_LEVELS-1:0]            rail_hold_s1,
    input logic [ NUM_RAILS-1:0][   VCODE_W-1:0]            need_in,
    input logic [ NUM_RAILS-1:0][   VCODE_W-1:0]            need_q,
    input logic                                             l1_ref,
    input logic [   CYCLE_W-1:0]                            l1_window,
    input logic [ NUM_RAILS-1:0][   KGAIN_W-1:0]            k_gain,
    input logic [NUM_LEVELS-1:0][   VCODE_W-1:0]            margin_set,
    input logic [NUM_LEVELS-1:0][   VCODE_W-1:0]            margin_rel,
    input logic [ NUM_CORES-1:0][  SENSOR_W+8:0]            baseline_q,
    input logic [ NUM_CORES-1:0]                            masked,
    input logic [ NUM_RAILS-1:0]                            need_droop,
    input logic [ NUM_RAILS-1:0]                            frozen_vnet,
    input logic [ NUM_RAILS-1:0]                            timeout_q,
    input logic [ NUM_RAILS-1:0]                            vr_fault,
    input logic [ NUM_RAILS-1:0]                            vr_busy,
    input logic [ NUM_RAILS-1:0]                            tel_stale,
    input logic [ NUM_RAILS-1:0]                            track_held_q,
    input logic [ NUM_RAILS-1:0]                            held_q,
    input logic                                             slot_end,
    input logic [CORE_IDX_W-1:0]                            next_sensor,
    input logic [RAIL_IDX_W-1:0]                            next_rail,
    input logic [ NUM_RAILS-1:0][  VMODEL_W-1:0]            vmodel,
    input logic [ NUM_RAILS-1:0][   VCODE_W-1:0]            vr_req,
    input logic [   CYCLE_W-1:0]                            freeze_max,
    input logic [ NUM_RAILS-1:0][   CYCLE_W-1:0]            freeze_count,
    input logic                                             meter_on,
    input logic [ NUM_RAILS-1:0][OWN_DROP_W-1:0]            own_worst,
    input logic [ NUM_CORES-1:0][OWN_DROP_W-1:0]            own_drop,
    input logic [ NUM_CORES-1:0]                            own_valid_q,
    input logic [ NUM_CORES-1:0][OWN_DROP_W-1:0]            own_estimate_q,
    input logic [           2:0]                            track_phase,
    input logic [  VMODEL_W-1:0]                            track_vmodel,
    input logic [  VMODEL_W-1:0]                            track_ir_drop,
    input logic [OWN_DROP_W-1:0]                            track_own_drop,
    input logic [  VMODEL_W-1:0]                            track_vcore_q
);

  // Every history term is an explicit checker flop and every property a
  // same-cycle implication. Verilator 5.052 mis-samples generate-local
  // signals on the left of |=>, so the temporal operators are not used.

  localparam logic [1:0] ST_ACTIVE = 2'b11;
  localparam int unsigned OWN_DROP_MAX = (1 << OWN_DROP_W) - 1;

  function automatic logic [VOTE_W-1:0] count_ones(input logic [CORES_PER_RAIL-1:0] bits);
    logic [VOTE_W-1:0] total;
    total = '0;
    for (int unsigned i = 0; i < CORES_PER_RAIL; i++) begin
      total = total + {{(VOTE_W - 1) {1'b0}}, bits[i]};
    end
    return total;
  endfunction

  // HISTORY
  logic [1:0] past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= '0;
    end else begin
      past_valid_q <= {past_valid_q[0], 1'b1};
    end
  end

  // PER SENSOR
  logic [NUM_CORES-1:0] active;
  logic [NUM_CORES-1:0] active_prev_q;
  logic [NUM_CORES-1:0] counted;
  logic [NUM_CORES-1:0] in_range;
  logic [NUM_CORES-1:0] in_range_q;
  logic [NUM_CORES-1:0] healthy_q;
  logic [NUM_CORES-1:0] silenced_q;
  logic [NUM_CORES-1:0] bad_kept_q;
  logic [NUM_CORES-1:0] enabled_q;
  logic [NUM_CORES-1:0] enabled_q2;
  logic [NUM_CORES-1:0][VCODE_W-1:0] need_used_q1;
  logic [NUM_CORES-1:0][VCODE_W-1:0] need_used_q2;
  logic [NUM_CORES-1:0][NUM_LEVELS-1:0] cross_set_q;
  logic [NUM_CORES-1:0][NUM_LEVELS-1:0] cross_rel_q;

  always_comb begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      active[s]   = (state_bits[s] == ST_ACTIVE);
      counted[s]  = active[s] && active_prev_q[s];
      in_range[s] = (code_s0[s] >= range_lo) && (code_s0[s] <= range_hi);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_prev_q <= '0;
    end else begin
      active_prev_q <= active;
    end
  end

  always_ff @(posedge clk) begin
    in_range_q <= in_range;
    healthy_q  <= counted & in_range & ~bad_q;
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      silenced_q[s] <= !intake_en || sensor_off[s] || !rail_valid[s/CORES_PER_RAIL];
    end
    bad_kept_q   <= bad_q & ~bad_clr;
    enabled_q    <= enabled;
    enabled_q2   <= enabled_q;
    need_used_q1 <= need_used_q;
    need_used_q2 <= need_used_q1;
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
        cross_set_q[s][l] <= counted[s] && in_range[s] && (THR_W'(code_s0[s]) < thr_set_q[s][l]);
        cross_rel_q[s][l] <= counted[s] && in_range[s] && (THR_W'(code_s0[s]) < thr_rel_q[s][l]);
      end
    end
  end

  // LEVEL 1 ON VNET
  // The flag of cycle t+1 was formed with the reference and window of cycle
  // t. flag_run counts the consecutive level-1 hold flags on Vnet seen at the
  // output, which may never pass the window.
  localparam int unsigned RUN_MAX = 255;
  localparam int unsigned CFG_SETTLED = 13;

  logic [ NUM_CORES-1:0]              masked_q;
  logic                               ref_q;
  logic [   CYCLE_W-1:0]              window_q;
  logic [ NUM_CORES-1:0][        8:0] flag_run;
  logic [ NUM_CORES-1:0][        8:0] flag_run_q;
  logic [ NUM_CORES-1:0]              written_q;
  logic [           3:0]              cfg_age_q;
  logic [ NUM_RAILS-1:0][KGAIN_W-1:0] k_gain_q;
  logic [NUM_LEVELS-1:0][VCODE_W-1:0] margin_set_q;
  logic [NUM_LEVELS-1:0][VCODE_W-1:0] margin_rel_q;

  function automatic logic [THR_W-1:0] need_threshold(
      input logic [SENSOR_W+8:0] base, input logic [KGAIN_W-1:0] gain,
      input logic [VCODE_W-1:0] need, input logic [VCODE_W-1:0] margin);
    logic signed [31:0] sum;
    logic signed [31:0] whole;
    sum   = 32'($signed(base)) + $signed({22'd0, gain}) * (32'(need) + 32'($signed(margin)));
    whole = sum >>> 8;
    if (whole < 0) begin
      return '0;
    end else if (whole > $signed(32'(1 << SENSOR_W))) begin
      return THR_W'(1 << SENSOR_W);
    end
    return THR_W'(whole);
  endfunction

  always_comb begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      flag_run[s] = (hold_s1[s][0] && ref_q) ? flag_run_q[s] + 1'b1 : '0;
      if (flag_run[s] > 9'(RUN_MAX + 1)) begin
        flag_run[s] = 9'(RUN_MAX + 1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_run_q <= '0;
      written_q  <= '0;
      cfg_age_q  <= '0;
    end else begin
      flag_run_q <= flag_run;
      for (int unsigned s = 0; s < NUM_CORES; s++) begin
        written_q[s] <= visit_write && visit_sensor == CORE_IDX_W'(s);
      end
      if (k_gain != k_gain_q || margin_set != margin_set_q || margin_rel != margin_rel_q) begin
        cfg_age_q <= '0;
      end else if (cfg_age_q != '1) begin
        cfg_age_q <= cfg_age_q + 1'b1;
      end
    end
  end

  // The visit took K and the margins 13 cycles before the compare, which
  // holds only while they have not changed since.
  logic cfg_settled;

  assign cfg_settled = cfg_age_q >= CFG_SETTLED && k_gain == k_gain_q
      && margin_set == margin_set_q && margin_rel == margin_rel_q;

  // The stores sit on gated clocks, so the written values are copied here
  // one cycle after the write and compared from those copies.
  logic [NUM_CORES-1:0]               written_q2;
  logic [NUM_CORES-1:0][   THR_W-1:0] thr2_set_q;
  logic [NUM_CORES-1:0][   THR_W-1:0] thr2_rel_q;
  logic [NUM_CORES-1:0][SENSOR_W+8:0] base_write_q;
  logic [NUM_CORES-1:0][ VCODE_W-1:0] need_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q2 <= '0;
    end else begin
      written_q2 <= written_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      thr2_set_q[s] <= thr_set_q[s][1];
      thr2_rel_q[s] <= thr_rel_q[s][1];
    end
    base_write_q <= baseline_q;
    need_write_q <= need_used_q;
  end

  always_ff @(posedge clk) begin
    masked_q     <= masked;
    ref_q        <= l1_ref;
    window_q     <= l1_window;
    k_gain_q     <= k_gain;
    margin_set_q <= margin_set;
    margin_rel_q <= margin_rel;
  end

  // RAIL HISTORY
  logic [NUM_RAILS-1:0]              rail_seen_q;
  logic [NUM_RAILS-1:0]              rail_sees_q;
  logic [NUM_RAILS-1:0][VCODE_W-1:0] need_in_q;

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rail_seen_q[r] <= enabled[r*CORES_PER_RAIL+:CORES_PER_RAIL] != '0;
      rail_sees_q[r] <= (enabled[r*CORES_PER_RAIL+:CORES_PER_RAIL]
          & active[r*CORES_PER_RAIL+:CORES_PER_RAIL]) != '0;
    end
    need_in_q <= need_in;
  end

  for (genvar s = 0; s < NUM_CORES; s++) begin : gen_sensor
    localparam int unsigned RAIL = s / CORES_PER_RAIL;

    a_bad_not_counted :
    assert property (@(posedge clk) disable iff (!rst_n) bad_q[s] |-> !active[s]);

    a_bad_sticky :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid_q[0] && bad_kept_q[s] |-> bad_q[s]);

    a_off_not_counted :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid_q[0] && silenced_q[s] |-> !active[s]);

    a_out_of_range_no_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] && !in_range_q[s] |-> (set_s1[s] == '0) && (hold_s1[s] == '0));

    a_flag_only_healthy :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] && !healthy_q[s] |-> (set_s1[s] == '0) && (hold_s1[s] == '0));

    a_set_on_crossing :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] |-> set_s1[s] == {cross_set_q[s][1], cross_set_q[s][0] && !masked_q[s]});

    a_hold_on_crossing :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] |-> hold_s1[s] == {cross_rel_q[s][1], cross_rel_q[s][0] && !masked_q[s]});

    a_masked_no_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] && masked_q[s] |-> !set_s1[s][0] && !hold_s1[s][0]);

    a_mask_only_on_vnet :
    assert property (@(posedge clk) disable iff (!rst_n) masked[s] |-> l1_ref);

    a_window_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] && window_q <= CYCLE_W'(RUN_MAX) |-> CYCLE_W'(flag_run[s]) <= window_q);

    a_level2_on_need :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[1] && written_q2[s] && cfg_settled
        |-> (thr2_set_q[s] == need_threshold(
        base_write_q[s], k_gain[RAIL], need_write_q[s], margin_set[1]
    )) && (thr2_rel_q[s] == need_threshold(
        base_write_q[s], k_gain[RAIL], need_write_q[s], margin_rel[1]
    )));

    a_visit_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        visit_write && visit_sensor == CORE_IDX_W'($unsigned(
        s
    )) |-> enabled[s]);

    a_need_covered :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[1] && enabled_q2[s] && rail_seen_q[RAIL] |-> need_q[RAIL] <= need_used_q2[s]);
  end

  // OWN DROP
  // The tracker forms Vcore at the end of its PH_SET1 cycle from the visit's
  // Vmodel, IR drop and own drop, and the copy here is formed alongside.
  localparam logic [2:0] PH_SET1 = 3'd3;

  logic                meter_on_q;
  logic                vcore_check_q;
  logic [VMODEL_W-1:0] vnet_expect_q;
  logic [VMODEL_W-1:0] vcore_expect_q;
  logic [VMODEL_W-1:0] vnet_expect;
  logic [VMODEL_W-1:0] own_extended;

  assign vnet_expect  = (track_vmodel >= track_ir_drop) ? track_vmodel - track_ir_drop : '0;
  assign own_extended = VMODEL_W'(track_own_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meter_on_q    <= 1'b0;
      vcore_check_q <= 1'b0;
    end else begin
      meter_on_q    <= meter_on;
      vcore_check_q <= intake_en && track_phase == PH_SET1;
    end
  end

  always_ff @(posedge clk) begin
    vnet_expect_q  <= vnet_expect;
    vcore_expect_q <= (vnet_expect >= own_extended) ? vnet_expect - own_extended : '0;
  end

  a_vcore_formula :
  assert property (@(posedge clk) disable iff (!rst_n)
      vcore_check_q |-> track_vcore_q == vcore_expect_q);

  a_vcore_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      vcore_check_q |-> track_vcore_q <= vnet_expect_q
      && vnet_expect_q - track_vcore_q <= VMODEL_W'(OWN_DROP_MAX));

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_own
    localparam int unsigned RAIL = c / CORES_PER_RAIL;

    a_own_worst_not_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        !own_valid_q[c] |-> own_drop[c] == own_worst[RAIL]);

    a_own_estimate_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        own_valid_q[c] |-> own_drop[c] == own_estimate_q[c]);

    a_own_valid_meter_on :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] && own_valid_q[c] |-> meter_on_q);
  end

  // PER RAIL
  // The vote of cycle t+1 uses the vote setting and active sensors of cycle t-1.
  logic [NUM_RAILS-1:0][VOTE_W-1:0] vote_expect;
  logic [NUM_RAILS-1:0][VOTE_W-1:0] vote_expect_q;
  logic [NUM_RAILS-1:0][VOTE_W-1:0] vote_expect_q2;
  logic [NUM_RAILS-1:0]             blind_past_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      logic [VOTE_W-1:0] healthy;
      healthy = count_ones(active[r*CORES_PER_RAIL+:CORES_PER_RAIL]);
      if (vote < healthy) begin
        vote_expect[r] = (vote == '0) ? VOTE_W'(1'b1) : vote;
      end else begin
        vote_expect[r] = (healthy == '0) ? VOTE_W'(1'b1) : healthy;
      end
    end
  end

  // Vnet level-1 freeze bound
  logic [NUM_RAILS-1:0][8:0] vnet_frozen_run;
  logic [NUM_RAILS-1:0][8:0] vnet_frozen_run_q;
  logic [NUM_RAILS-1:0]      need_droop_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      vnet_frozen_run[r] = frozen_vnet[r] ? vnet_frozen_run_q[r] + 1'b1 : '0;
      if (vnet_frozen_run[r] > 9'(RUN_MAX + 1)) begin
        vnet_frozen_run[r] = 9'(RUN_MAX + 1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vnet_frozen_run_q <= '0;
      need_droop_q      <= '0;
    end else begin
      vnet_frozen_run_q <= vnet_frozen_run;
      need_droop_q      <= need_droop;
    end
  end

  always_ff @(posedge clk) begin
    vote_expect_q  <= vote_expect;
    vote_expect_q2 <= vote_expect_q;
    blind_past_q   <= blind_q;
  end

  // TRACKING HOLD
  // A visit takes its sensor operands at a slot end and writes at the next
  // one, so one capture record covers the visit in flight. The written
  // baseline shows in the cycle after the write.
  logic [ NUM_RAILS-1:0] track_cause_q;
  logic                  capture_held_q;
  logic [CORE_IDX_W-1:0] capture_sensor_q;
  logic [  SENSOR_W+8:0] capture_base_q;
  logic                  check_held_q;
  logic [CORE_IDX_W-1:0] check_sensor_q;
  logic [  SENSOR_W+8:0] check_base_q;

  logic [ NUM_RAILS-1:0] mask_cause_q;

  always_ff @(posedge clk) begin
    track_cause_q <= vr_fault | vr_busy | tel_stale;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      mask_cause_q[r] <= vr_fault[r] || tel_stale[r]
          || (vr_busy[r] && vmodel[r] == {vr_req[r], {(VMODEL_W - VCODE_W) {1'b0}}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_held_q <= 1'b0;
      check_held_q   <= 1'b0;
    end else begin
      if (intake_en && slot_end) begin
        capture_held_q <= track_held_q[next_rail];
      end else if (!intake_en) begin
        capture_held_q <= 1'b0;
      end
      check_held_q <= visit_write && capture_held_q && visit_sensor == capture_sensor_q;
    end
  end

  always_ff @(posedge clk) begin
    if (intake_en && slot_end) begin
      capture_sensor_q <= next_sensor;
      capture_base_q   <= baseline_q[next_sensor];
    end
    check_sensor_q <= capture_sensor_q;
    check_base_q   <= capture_base_q;
  end

  a_tracking_held_visit_keeps_baseline :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_held_q |-> baseline_q[check_sensor_q] == check_base_q);

  // FREEZE LIMIT
  // The checker counts need-level droop on its own and forms the timeout
  // from that count, so a request freeze that reached the count or the
  // timeout would show here.
  logic [NUM_RAILS-1:0][CYCLE_W-1:0] need_run_q;
  logic [NUM_RAILS-1:0]              need_limit;
  logic [NUM_RAILS-1:0]              need_limit_q;
  logic [NUM_RAILS-1:0]              timeout_expect_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      need_limit[r] = need_droop[r] && (need_run_q[r] < freeze_max);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_run_q       <= '0;
      need_limit_q     <= '0;
      timeout_expect_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (!need_droop[r]) begin
          need_run_q[r] <= '0;
        end else if (need_run_q[r] != '1) begin
          need_run_q[r] <= need_run_q[r] + 1'b1;
        end
      end
      need_limit_q     <= need_limit;
      timeout_expect_q <= need_limit_q & need_droop & ~need_limit;
    end
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_rail
    a_freeze_count_need_only :
    assert property (@(posedge clk) disable iff (!rst_n) freeze_count[r] == need_run_q[r]);

    a_timeout_need_only :
    assert property (@(posedge clk) disable iff (!rst_n) timeout_q[r] == timeout_expect_q[r]);

    a_mask_hold_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] |-> held_q[r] == mask_cause_q[r]);

    a_mask_hold_within_track_hold :
    assert property (@(posedge clk) disable iff (!rst_n) held_q[r] |-> track_held_q[r]);

    a_track_hold_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] |-> track_held_q[r] == track_cause_q[r]);

    for (genvar l = 0; l < NUM_LEVELS; l++) begin : gen_level
      logic [CORES_PER_RAIL-1:0] set_rail;
      logic [CORES_PER_RAIL-1:0] hold_rail;

      always_comb begin
        for (int unsigned i = 0; i < CORES_PER_RAIL; i++) begin
          set_rail[i]  = set_s1[r*CORES_PER_RAIL+i][l];
          hold_rail[i] = hold_s1[r*CORES_PER_RAIL+i][l];
        end
      end

      a_rail_set_vote :
      assert property (@(posedge clk) disable iff (!rst_n)
          past_valid_q[1] |-> rail_set_s1[r][l] == (count_ones(
          set_rail
      ) >= vote_expect_q2[r]));

      a_rail_hold_vote :
      assert property (@(posedge clk) disable iff (!rst_n)
          past_valid_q[1] |-> rail_hold_s1[r][l] == (count_ones(
          hold_rail
      ) >= vote_expect_q2[r]));
    end

    a_blind_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] |-> blind_q[r] == !rail_sees_q[r]);

    a_need_bypass :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] && !rail_seen_q[r] |-> need_q[r] == need_in_q[r]);

    a_vnet_freeze_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        l1_window <= CYCLE_W'(RUN_MAX) |-> CYCLE_W'(vnet_frozen_run[r]) <= l1_window);

    a_timeout_on_need :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] && timeout_q[r] |-> need_droop_q[r]);

    a_blind_no_vote :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[1] && blind_past_q[r] |-> (rail_set_s1[r] == '0) && (rail_hold_s1[r] == '0));
  end

  // COVER POINTS
  c_rail_blind :
  cover property (@(posedge clk) disable iff (!rst_n) intake_en && blind_q != '0);

  c_sensor_bad :
  cover property (@(posedge clk) disable iff (!rst_n) intake_en && bad_q != '0);

  c_sensor_readmit :
  cover property (@(posedge clk) disable iff (!rst_n) (bad_clr & bad_q) != '0);

  c_sensor_off :
  cover property (@(posedge clk) disable iff (!rst_n) intake_en && sensor_off != '0);

  c_request_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) intake_en && (track_held_q & ~held_q) != '0);

  c_own_mixed :
  cover property (@(posedge clk) disable iff (!rst_n) meter_on && own_valid_q != '0 && own_valid_q != '1);

  c_own_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) own_valid_q[0] && own_estimate_q[0] == '1);

endmodule
