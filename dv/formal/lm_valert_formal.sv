// Formal wrapper of the regulator alert unit: trip latency, handoff order and output agreement.

module lm_valert_formal
  import lm_pkg::*;
(
    input logic                                 clk,
    input logic           [NUM_RAILS-1:0]       vr_lm_alert,
    input logic                                 regs_units_tick_q,
    input lm_ctrl_cfg_t                         regs_units_ctrl_q,
    input lm_valert_cfg_t                       regs_valert_cfg_q,
    input logic           [NUM_RAILS-1:0][RATIO_W-1:0] regs_valert_lo_q,
    input lm_vfseq_stat_t                       vfseq_valert_stat_q,
    input logic           [NUM_RAILS-1:0]       safe_valert_rail_q
);

  localparam int unsigned RUN_W = 4;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;
  localparam logic [1:0] TICKS_DONE = 2'd3;

  // RESET
  // The solver may start from any state, so reset is held in the first cycle
  // and never again. This is the one initial value of the wrapper.
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // DESIGN
  logic            [NUM_RAILS-1:0][THROTTLE_W-1:0] valert_droop_level_q;
  logic            [NUM_RAILS-1:0]                 valert_vfseq_hold_q;
  lm_valert_pub_t                                  valert_units_pub_q;
  logic            [NUM_RAILS-1:0]                 valert_safe_stuck_q;
  logic            [NUM_RAILS-1:0]                 valert_safe_handoff_q;
  lm_valert_stat_t                                 valert_regs_stat_q;

  lm_valert u_valert (
      .clk                  (clk),
      .rst_n                (rst_n),
      .vr_lm_alert          (vr_lm_alert),
      .regs_units_tick_q    (regs_units_tick_q),
      .regs_units_ctrl_q    (regs_units_ctrl_q),
      .regs_valert_cfg_q    (regs_valert_cfg_q),
      .regs_valert_lo_q     (regs_valert_lo_q),
      .vfseq_valert_stat_q  (vfseq_valert_stat_q),
      .safe_valert_rail_q   (safe_valert_rail_q),
      .valert_droop_level_q (valert_droop_level_q),
      .valert_vfseq_hold_q  (valert_vfseq_hold_q),
      .valert_units_pub_q   (valert_units_pub_q),
      .valert_safe_stuck_q  (valert_safe_stuck_q),
      .valert_safe_handoff_q(valert_safe_handoff_q),
      .valert_regs_stat_q   (valert_regs_stat_q)
  );

  // ENVIRONMENT
  // The configuration and the block enable hold from reset, as between two
  // applies, and the filter is legal.
  lm_valert_cfg_t cfg_q;
  lm_ctrl_cfg_t   ctrl_q;

  always_ff @(posedge clk) begin
    cfg_q  <= regs_valert_cfg_q;
    ctrl_q <= regs_units_ctrl_q;
  end

  always_comb begin
    assume (regs_valert_cfg_q.filter >= ALERT_FILTER_W'(1));
    assume (regs_valert_cfg_q.filter <= ALERT_FILTER_W'(ALERT_FILTER_MAX));
    if (started_q) begin
      assume (regs_valert_cfg_q == cfg_q);
      assume (regs_units_ctrl_q == ctrl_q);
    end
  end

  // PORT-SIDE REFERENCE
  // Cycles the alert has been high at the port, the ticks since the cycle
  // after each trip pulse, and the handoff terms one and two cycles back.
  logic [NUM_RAILS-1:0][RUN_W-1:0] high_run_q;
  logic [NUM_RAILS-1:0][      1:0] ticks_q;
  logic [NUM_RAILS-1:0][      1:0] ticks_prev_q;
  logic [NUM_RAILS-1:0]            trip_prev_q;
  logic [NUM_RAILS-1:0]            done_q;
  logic [NUM_RAILS-1:0]            done_prev_q;
  logic [NUM_RAILS-1:0]            normal_prev_q;
  logic [NUM_RAILS-1:0]            core_done_rail;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      core_done_rail[r] = 1'b1;
      for (int unsigned i = 0; i < CORES_PER_RAIL; i++) begin
        if (!vfseq_valert_stat_q.clk_fault[r*CORES_PER_RAIL+i] && (vfseq_valert_stat_q.clk_busy[
            r*CORES_PER_RAIL+i] || vfseq_valert_stat_q.ratio[r*CORES_PER_RAIL+i]
            > valert_units_pub_q.ceiling[r])) begin
          core_done_rail[r] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_run_q    <= '0;
      ticks_q       <= '0;
      ticks_prev_q  <= '0;
      trip_prev_q   <= '0;
      done_q        <= '0;
      done_prev_q   <= '0;
      normal_prev_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (!vr_lm_alert[r]) begin
          high_run_q[r] <= '0;
        end else if (high_run_q[r] != RUN_MAX) begin
          high_run_q[r] <= high_run_q[r] + 1'b1;
        end
        if (valert_regs_stat_q.trip_pulse[r]) begin
          ticks_q[r] <= regs_units_tick_q ? 2'd1 : 2'd0;
        end else if (regs_units_tick_q && ticks_q[r] != TICKS_DONE) begin
          ticks_q[r] <= ticks_q[r] + 1'b1;
        end
        normal_prev_q[r] <= vfseq_valert_stat_q.boot_done && regs_units_ctrl_q.en_vfseq
            && !safe_valert_rail_q[r];
      end
      ticks_prev_q <= ticks_q;
      trip_prev_q  <= valert_regs_stat_q.trip;
      done_q       <= core_done_rail;
      done_prev_q  <= done_q;
    end
  end

  // PROPERTIES
  logic [NUM_RAILS-1:0] active;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      active[r] = regs_units_ctrl_q.en_block && regs_valert_cfg_q.enable[r];
    end
  end

  always_comb begin
    if (started_q) begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        // Latency: an alert high at the port for N + 2 cycles shows the level
        // at the unit output, one flop before the core throttle output.
        if (active[r] && high_run_q[r] >= RUN_W'(regs_valert_cfg_q.filter) + RUN_W'(2)) begin
          assert (valert_droop_level_q[r] == regs_valert_cfg_q.level);
        end

        // The level output and the trip flop agree
        assert (valert_droop_level_q[r] == (valert_regs_stat_q.trip[r] ?
            regs_valert_cfg_q.level : THROTTLE_W'(0)));

        // No increase while tripped or in the hold
        assert (valert_vfseq_hold_q[r] == (valert_regs_stat_q.trip[r]
            || valert_regs_stat_q.hold[r]));

        // A trip of an active rail clears only after its handoff
        if (active[r] && trip_prev_q[r] && !valert_regs_stat_q.trip[r]) begin
          assert (ticks_prev_q[r] == TICKS_DONE && normal_prev_q[r] && done_prev_q[r]);
        end

        // Nothing trips or raises a fault on a rail that is never active
        if (!active[r]) begin
          assert (!valert_regs_stat_q.trip[r] && !valert_safe_stuck_q[r]
              && !valert_safe_handoff_q[r]);
        end
      end
    end
  end

endmodule
