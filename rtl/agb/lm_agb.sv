// Adaptive guardband offset per rail, stepped once per window of intervals.

module lm_agb
  import lm_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       test_mode,
    input  logic                                       regs_units_tick_q,
    input  logic                                       regs_units_applied_q,
    input  lm_ctrl_cfg_t                               regs_units_ctrl_q,
    input  lm_agb_cfg_t                                regs_agb_cfg_q,
    input  logic         [NUM_RAILS-1:0][ VCODE_W-1:0] regs_agb_guardband_q,
    input  logic         [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_lm_agb_min,
    input  logic         [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_lm_agb_max,
    input  logic         [NUM_RAILS-1:0]               droop_agb_mitig_q,
    input  logic         [NUM_RAILS-1:0]               droop_agb_stretch_q,
    input  logic         [NUM_RAILS-1:0]               droop_agb_droop_q,
    input  logic         [NUM_RAILS-1:0]               snsif_agb_droop_q,
    input  logic         [NUM_RAILS-1:0]               snsif_agb_blind_q,
    input  logic         [NUM_RAILS-1:0]               snsif_agb_timeout_q,
    input  logic         [NUM_RAILS-1:0]               vfseq_agb_fault_q,
    input  logic         [NUM_RAILS-1:0]               safe_agb_hold_q,
    output logic         [NUM_RAILS-1:0][OFFSET_W-1:0] agb_vfseq_offset_q,
    output lm_agb_stat_t                               agb_regs_stat_q,
    output logic                                       agb_regs_busy_q
);

  localparam int unsigned WIDE_W = OFFSET_W + 2;  // signed offset arithmetic
  localparam int unsigned WINDOW_W = 8;
  localparam int unsigned HOLD_W = 8;
  localparam int unsigned GAP_W = 8;
  localparam int unsigned SHARE_W = 8;  // residency share, 1/256 of a cycle
  localparam int unsigned BALANCE_W = WINDOW_W + CYCLE_W + SHARE_W + 2;  // signed, never wraps

  typedef logic signed [BALANCE_W-1:0] balance_t;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // Per-rail window state
  typedef struct packed {
    logic [WINDOW_W-1:0] position;
    logic [HOLD_W-1:0]   holddown;
  } window_state_t;

  // Per-rail decision of one tick
  typedef struct packed {
    logic                held;
    logic                window_end;
    logic                step_up;
    logic                step_down;
    logic [OFFSET_W-1:0] offset;
    window_state_t       window;
  } decision_t;

  lm_agb_cfg_t cfg;
  logic        tick;
  logic        enable;

  assign cfg    = regs_agb_cfg_q;
  assign enable = regs_units_ctrl_q.en_block && regs_units_ctrl_q.en_agb;

  // A tick in the busy cycle, one cycle after the last, is not taken. The
  // interval it would end has had no time to count, so the unit lets that
  // interval run on to the next tick.
  assign tick   = regs_units_tick_q && !agb_regs_busy_q;

  // CLOCK GATE
  // The gate also opens during reset and in the cycle after it, when the
  // offset takes the fused maximum, so the gated flops see a reset that has no
  // falling edge in simulation. Both enable terms are flops, to keep the reset
  // off the enable path.
  logic loaded_q;
  logic gate_en;
  logic clk_gated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= 1'b1;
    end
  end

  assign gate_en = regs_units_tick_q || !loaded_q;

  lm_clk_gate u_clk_gate (
      .clk      (clk),
      .en       (gate_en),
      .test_mode(test_mode),
      .clk_gated(clk_gated)
  );

  // HOLD CAUSES
  logic [NUM_RAILS-1:0] hold_now;
  logic [NUM_RAILS-1:0] hold_seen_q;
  logic [NUM_RAILS-1:0] held;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      hold_now[r] = !enable || snsif_agb_blind_q[r] || vfseq_agb_fault_q[r] || safe_agb_hold_q[r];
      held[r]     = hold_seen_q[r] || hold_now[r];
    end
  end

  // RATE COUNT
  // One stretch start is counted per burst. The count re-arms once the rail
  // has been out of droop, with no core stretching, for quiet_gap cycles in
  // a row, so a ring that drops and raises the stretch inside one burst is
  // counted once.
  logic      [NUM_RAILS-1:0][AGB_COUNT_W-1:0] count_q;
  logic      [NUM_RAILS-1:0][AGB_COUNT_W-1:0] count_sum;
  logic      [NUM_RAILS-1:0]                  armed_q;
  logic      [NUM_RAILS-1:0][      GAP_W-1:0] quiet_q;
  logic      [NUM_RAILS-1:0]                  quiet;
  logic      [NUM_RAILS-1:0]                  start;
  logic      [NUM_RAILS-1:0]                  rearm;
  logic      [NUM_RAILS-1:0]                  restart;
  decision_t [NUM_RAILS-1:0]                  decision;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      quiet[r] = !droop_agb_droop_q[r] && !droop_agb_stretch_q[r];
      start[r] = droop_agb_mitig_q[r] && armed_q[r];
      rearm[r] = cfg.quiet_gap == '0 || (quiet[r] && {1'b0, quiet_q[r]} + 1'b1 >= {1'b0, cfg.quiet_gap});
      if (count_q[r] == '1) begin
        count_sum[r] = count_q[r];
      end else begin
        count_sum[r] = count_q[r] + AGB_COUNT_W'(start[r]);
      end
      restart[r] = tick && (decision[r].held || decision[r].window_end);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q     <= '0;
      armed_q     <= '1;
      quiet_q     <= '0;
      hold_seen_q <= '1;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (tick || start[r]) begin
          count_q[r] <= restart[r] ? '0 : count_sum[r];
        end
        if (start[r] || rearm[r]) begin
          armed_q[r] <= rearm[r];
        end
        if (!quiet[r]) begin
          quiet_q[r] <= '0;
        end else if (quiet_q[r] != '1) begin
          quiet_q[r] <= quiet_q[r] + 1'b1;
        end
        if (tick || hold_now[r]) begin
          hold_seen_q[r] <= !tick;
        end
      end
    end
  end

  // RESIDENCY
  // The balance adds 256 - residency in every cycle of rail droop at a level
  // on need or stretch and takes residency off in every other cycle, so it is
  // above zero at a window end exactly when those cycles are more than
  // residency / 256 of the window. A level on Vnet follows the rail and is
  // left out.
  logic     [NUM_RAILS-1:0] need_quiet;
  balance_t [NUM_RAILS-1:0] balance_q;
  balance_t [NUM_RAILS-1:0] balance_next;
  logic     [NUM_RAILS-1:0] resident;
  logic     [    SHARE_W:0] share_rest;
  balance_t                 share_in;
  balance_t                 share_out;

  assign share_rest = {1'b1, SHARE_W'(0)} - {1'b0, cfg.residency};
  assign share_in   = balance_t'(share_rest);
  assign share_out  = balance_t'(cfg.residency);

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      need_quiet[r] = !snsif_agb_droop_q[r] && !droop_agb_stretch_q[r];
      if (!need_quiet[r]) begin
        balance_next[r] = balance_q[r] + share_in;
        resident[r]     = balance_q[r] > -share_in;
      end else begin
        balance_next[r] = balance_q[r] - share_out;
        resident[r]     = balance_q[r] > share_out;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (tick || !need_quiet[r] || cfg.residency != '0) begin
          balance_q[r] <= restart[r] ? balance_t'(0) : balance_next[r];
        end
      end
    end
  end

  // SAG
  // A baseline freeze that times out with the rail still in droop ends the
  // window at the next tick with a step up, before the baseline tracks the
  // sag into the thresholds.
  logic [NUM_RAILS-1:0] sag_seen_q;
  logic [NUM_RAILS-1:0] sag;

  assign sag = sag_seen_q | snsif_agb_timeout_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sag_seen_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (tick || snsif_agb_timeout_q[r]) begin
          sag_seen_q[r] <= !tick;
        end
      end
    end
  end

  // LOWER BOUND
  // The bound depends only on the fuses and the active guardband, so it is
  // registered when a configuration is applied and after reset, which keeps
  // its compares off the tick-cycle path.
  wide_t [NUM_RAILS-1:0] lo_q;
  wide_t [NUM_RAILS-1:0] lo_d;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      wide_t min_wide;
      wide_t max_wide;
      wide_t floor_wide;
      min_wide   = WIDE_W'($signed(fuse_lm_agb_min[r]));
      max_wide   = WIDE_W'($signed(fuse_lm_agb_max[r]));
      floor_wide = -$signed({{(WIDE_W - VCODE_W) {1'b0}}, regs_agb_guardband_q[r]});
      lo_d[r]    = (min_wide > floor_wide) ? min_wide : floor_wide;
      if (lo_d[r] > max_wide) begin
        lo_d[r] = max_wide;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_q <= '0;
    end else if (regs_units_applied_q || !loaded_q) begin
      lo_q <= lo_d;
    end
  end

  // WINDOW DECISION
  window_state_t [NUM_RAILS-1:0] window_q;
  logic [NUM_RAILS-1:0][OFFSET_W-1:0] offset_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      logic  [  WINDOW_W:0] position_next;
      logic                 up;
      logic                 down;
      wide_t                offset_wide;
      wide_t                step_wide;
      wide_t                max_wide;
      wide_t                lo_wide;
      wide_t                raised;
      wide_t                lowered;
      logic  [OFFSET_W-1:0] kept;
      logic  [OFFSET_W-1:0] chosen;

      // Bounds
      offset_wide = WIDE_W'($signed(offset_q[r]));
      step_wide   = $signed({{(WIDE_W - 4) {1'b0}}, cfg.step});
      max_wide    = WIDE_W'($signed(fuse_lm_agb_max[r]));
      lo_wide     = lo_q[r];

      // Clamped candidates
      raised      = offset_wide + step_wide;
      if (raised > max_wide) begin
        raised = max_wide;
      end
      if (raised < lo_wide) begin
        raised = lo_wide;
      end
      lowered = offset_wide - step_wide;
      if (lowered < lo_wide) begin
        lowered = lo_wide;
      end

      // A new guardband can lift lo above the offset, which is then raised to
      // lo at the tick whether or not the window ends.
      kept = (offset_wide < lo_wide) ? OFFSET_W'($unsigned(lo_wide)) : offset_q[r];

      // Decision
      position_next = {1'b0, window_q[r].position} + 1'b1;
      decision[r].held = held[r];
      decision[r].window_end = !held[r] && (position_next >= {1'b0, cfg.window} || sag[r]);
      up = sag[r] || resident[r] || count_sum[r] > cfg.high_target;
      down = !up && count_sum[r] < cfg.low_target && window_q[r].holddown == '0;

      if (decision[r].window_end && up) begin
        chosen = OFFSET_W'($unsigned(raised));
      end else if (decision[r].window_end && down) begin
        chosen = OFFSET_W'($unsigned(lowered));
      end else begin
        chosen = kept;
      end

      decision[r].step_up   = decision[r].window_end && up && raised > offset_wide;
      decision[r].step_down = decision[r].window_end && down && lowered < offset_wide;

      if (held[r]) begin
        decision[r].offset = fuse_lm_agb_max[r];
        decision[r].window = '0;
      end else begin
        decision[r].offset = chosen;
        if (decision[r].window_end) begin
          decision[r].window.position = '0;
          if (up) begin
            decision[r].window.holddown = cfg.hold;
          end else if (window_q[r].holddown != '0) begin
            decision[r].window.holddown = window_q[r].holddown - 1'b1;
          end else begin
            decision[r].window.holddown = '0;
          end
        end else begin
          decision[r].window.position = position_next[WINDOW_W-1:0];
          decision[r].window.holddown = window_q[r].holddown;
        end
      end
    end
  end

  // PUBLISH
  logic [NUM_RAILS-1:0][AGB_COUNT_W-1:0] count_stat_q;
  logic [NUM_RAILS-1:0][AGB_COUNT_W-1:0] steps_up_q;
  logic [NUM_RAILS-1:0][AGB_COUNT_W-1:0] steps_down_q;
  logic [NUM_RAILS-1:0]                  frozen_q;

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      offset_q     <= '0;
      window_q     <= '0;
      count_stat_q <= '0;
      steps_up_q   <= '0;
      steps_down_q <= '0;
      frozen_q     <= '1;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (tick) begin
          offset_q[r] <= decision[r].offset;
          window_q[r] <= decision[r].window;
          frozen_q[r] <= decision[r].held;
          if (decision[r].window_end) begin
            count_stat_q[r] <= count_sum[r];
          end
          if (decision[r].step_up) begin
            steps_up_q[r] <= steps_up_q[r] + 1'b1;
          end
          if (decision[r].step_down) begin
            steps_down_q[r] <= steps_down_q[r] + 1'b1;
          end
        end else if (!loaded_q) begin
          offset_q[r] <= fuse_lm_agb_max[r];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agb_regs_busy_q <= 1'b0;
    end else begin
      agb_regs_busy_q <= tick;
    end
  end

  // OUTPUTS
  assign agb_vfseq_offset_q = offset_q;

  always_comb begin
    agb_regs_stat_q.offset     = offset_q;
    agb_regs_stat_q.count      = count_stat_q;
    agb_regs_stat_q.steps_up   = steps_up_q;
    agb_regs_stat_q.steps_down = steps_down_q;
    agb_regs_stat_q.frozen     = frozen_q;
  end

endmodule
