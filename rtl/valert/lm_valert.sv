// Regulator alert intake with per-rail filter, trip, handoff, timers and published caps.

module lm_valert
  import lm_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic            [NUM_RAILS-1:0]                 vr_lm_alert,
    input  logic                                            regs_units_tick_q,
    input  lm_ctrl_cfg_t                                    regs_units_ctrl_q,
    input  lm_valert_cfg_t                                  regs_valert_cfg_q,
    input  logic            [NUM_RAILS-1:0][   RATIO_W-1:0] regs_valert_lo_q,
    input  lm_vfseq_stat_t                                  vfseq_valert_stat_q,
    input  logic            [NUM_RAILS-1:0]                 safe_valert_rail_q,
    output logic            [NUM_RAILS-1:0][THROTTLE_W-1:0] valert_droop_level_q,
    output logic            [NUM_RAILS-1:0]                 valert_vfseq_hold_q,
    output lm_valert_pub_t                                  valert_units_pub_q,
    output logic            [NUM_RAILS-1:0]                 valert_safe_stuck_q,
    output logic            [NUM_RAILS-1:0]                 valert_safe_handoff_q,
    output lm_valert_stat_t                                 valert_regs_stat_q
);

  localparam int unsigned GROUP_SIZE = (CORES_PER_RAIL < 8) ? CORES_PER_RAIL : 8;
  localparam int unsigned NUM_GROUPS = (CORES_PER_RAIL + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned TICKS_W = $clog2(ALERT_TARGET_TICKS + 1);
  localparam logic [ALERT_FILTER_W-1:0] RUN_MAX = ALERT_FILTER_W'(ALERT_FILTER_MAX);
  localparam logic [TICKS_W-1:0] TICKS_DONE = TICKS_W'(ALERT_TARGET_TICKS);
  localparam logic [ALERT_TIMER_W-1:0] TIMER_MAX = '1;

  typedef logic [RATIO_W-1:0] ratio_t;

  // Balanced maximum of eight ratios, unused inputs at 0
  function automatic ratio_t max_of_eight(input ratio_t [7:0] values);
    ratio_t [3:0] pair;
    ratio_t [1:0] quad;
    for (int unsigned i = 0; i < 4; i++) begin
      pair[i] = (values[2*i] > values[2*i+1]) ? values[2*i] : values[2*i+1];
    end
    for (int unsigned i = 0; i < 2; i++) begin
      quad[i] = (pair[2*i] > pair[2*i+1]) ? pair[2*i] : pair[2*i+1];
    end
    return (quad[0] > quad[1]) ? quad[0] : quad[1];
  endfunction

  logic [NUM_RAILS-1:0] active;
  logic [NUM_RAILS-1:0] normal;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      active[r] = regs_units_ctrl_q.en_block && regs_valert_cfg_q.enable[r];
      normal[r] = vfseq_valert_stat_q.boot_done && regs_units_ctrl_q.en_vfseq
          && !safe_valert_rail_q[r];
    end
  end

  // SYNCHRONIZERS
  logic [NUM_RAILS-1:0] alert_sync;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_sync
    lm_sync u_sync (
        .clk       (clk),
        .rst_n     (rst_n),
        .data_async(vr_lm_alert[r]),
        .data_sync (alert_sync[r])
    );
  end

  // FILTER
  logic [     NUM_RAILS-1:0][ALERT_FILTER_W-1:0] run_q;
  logic [     NUM_RAILS-1:0][ALERT_FILTER_W-1:0] run_d;
  logic [     NUM_RAILS-1:0]                     filtered;
  logic [     NUM_RAILS-1:0]                     filtered_q;
  logic [     NUM_RAILS-1:0]                     trip_start;
  logic [ALERT_FILTER_W-1:0]                     filter_length;

  // An out-of-range filter acts as the nearest legal one, so the alert is
  // never ignored, although the apply check keeps such values out.
  assign filter_length = (regs_valert_cfg_q.filter > RUN_MAX) ? RUN_MAX : regs_valert_cfg_q.filter;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      if (!active[r] || !alert_sync[r]) begin
        run_d[r] = '0;
      end else if (run_q[r] >= RUN_MAX) begin
        run_d[r] = RUN_MAX;
      end else begin
        run_d[r] = run_q[r] + 1'b1;
      end
      filtered[r]   = active[r] && alert_sync[r] && run_d[r] >= filter_length;
      trip_start[r] = filtered[r] && !filtered_q[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q      <= '0;
      filtered_q <= '0;
    end else begin
      run_q      <= run_d;
      filtered_q <= filtered;
    end
  end

  // TRIP CAPTURE
  // The rail maximum is split in two stages. The group maxima of the trip
  // cycle are captured with the ratios, so the reloaded ceiling is ready in
  // the first cycle of the trip, which may already be a tick.
  ratio_t [NUM_CORES-1:0]                 capture_q;
  ratio_t [NUM_RAILS-1:0][NUM_GROUPS-1:0] group_max;
  ratio_t [NUM_RAILS-1:0][NUM_GROUPS-1:0] group_max_q;
  ratio_t [NUM_RAILS-1:0]                 capture_lo_q;
  ratio_t [NUM_RAILS-1:0]                 capture_step_q;
  ratio_t [NUM_RAILS-1:0]                 ceiling;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        ratio_t [7:0] members;
        for (int unsigned i = 0; i < 8; i++) begin
          if (i < GROUP_SIZE && g * GROUP_SIZE + i < CORES_PER_RAIL) begin
            members[i] = vfseq_valert_stat_q.ratio[r*CORES_PER_RAIL+g*GROUP_SIZE+i];
          end else begin
            members[i] = '0;
          end
        end
        group_max[r][g] = max_of_eight(members);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q      <= '0;
      group_max_q    <= '0;
      capture_lo_q   <= '0;
      capture_step_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (!active[r]) begin
          group_max_q[r]    <= '0;
          capture_lo_q[r]   <= '0;
          capture_step_q[r] <= '0;
          for (int unsigned i = 0; i < CORES_PER_RAIL; i++) begin
            capture_q[r*CORES_PER_RAIL+i] <= '0;
          end
        end else if (trip_start[r]) begin
          group_max_q[r]    <= group_max[r];
          capture_lo_q[r]   <= regs_valert_lo_q[r];
          capture_step_q[r] <= regs_valert_cfg_q.step;
          for (int unsigned i = 0; i < CORES_PER_RAIL; i++) begin
            capture_q[r*CORES_PER_RAIL+i] <= vfseq_valert_stat_q.ratio[r*CORES_PER_RAIL+i];
          end
        end
      end
    end
  end

  // Reloaded ceiling, read only at the tick
  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      ratio_t [7:0] groups;
      ratio_t       rail_max;
      ratio_t       stepped;
      for (int unsigned g = 0; g < 8; g++) begin
        groups[g] = (g < NUM_GROUPS) ? group_max_q[r][g] : '0;
      end
      rail_max = max_of_eight(groups);
      stepped = (rail_max > capture_step_q[r]) ? rail_max - capture_step_q[r] : '0;
      ceiling[r] = (stepped > capture_lo_q[r]) ? stepped : capture_lo_q[r];
    end
  end

  // HANDOFF
  // Each core's compare and the rail's AND are registered, so the trip
  // clears one cycle after the sequencer status shows every core done.
  logic [NUM_CORES-1:0] core_done;
  logic [NUM_RAILS-1:0] rail_done_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_done[c] = vfseq_valert_stat_q.clk_fault[c] || (!vfseq_valert_stat_q.clk_busy[c]
          && vfseq_valert_stat_q.ratio[c] <= valert_units_pub_q.ceiling[c/CORES_PER_RAIL]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rail_done_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        rail_done_q[r] <= &core_done[r*CORES_PER_RAIL+:CORES_PER_RAIL];
      end
    end
  end

  // TRIP STATE
  logic [NUM_RAILS-1:0][TICKS_W-1:0] ticks_q;
  logic [NUM_RAILS-1:0][TICKS_W-1:0] ticks_d;
  logic [NUM_RAILS-1:0]              trip_q;
  logic [NUM_RAILS-1:0]              trip_d;
  logic [NUM_RAILS-1:0]              trip_clear;
  logic [NUM_RAILS-1:0]              trip_pulse_q;
  logic [NUM_RAILS-1:0]              reload_q;
  logic [NUM_RAILS-1:0]              reload_d;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      trip_clear[r] = trip_q[r] && !filtered[r] && ticks_q[r] == TICKS_DONE && normal[r]
          && rail_done_q[r];
      trip_d[r] = active[r] && (trip_start[r] || (trip_q[r] && !trip_clear[r]));

      // Ticks since the trip, the tick of the trip cycle not counted
      if (!active[r] || trip_start[r]) begin
        ticks_d[r] = '0;
      end else if (regs_units_tick_q && ticks_q[r] != TICKS_DONE) begin
        ticks_d[r] = ticks_q[r] + 1'b1;
      end else begin
        ticks_d[r] = ticks_q[r];
      end

      // Reload flag of the interval that ends at the next tick
      if (!active[r]) begin
        reload_d[r] = 1'b0;
      end else if (trip_start[r]) begin
        reload_d[r] = 1'b1;
      end else if (regs_units_tick_q) begin
        reload_d[r] = 1'b0;
      end else begin
        reload_d[r] = reload_q[r];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticks_q      <= '0;
      trip_q       <= '0;
      trip_pulse_q <= '0;
      reload_q     <= '0;
    end else begin
      ticks_q      <= ticks_d;
      trip_q       <= trip_d;
      trip_pulse_q <= trip_start;
      reload_q     <= reload_d;
    end
  end

  // HOLD
  logic [NUM_RAILS-1:0][ALERT_HOLD_W-1:0] hold_q;
  logic [NUM_RAILS-1:0][ALERT_HOLD_W-1:0] hold_d;
  logic [NUM_RAILS-1:0]                   hold_busy_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      if (!active[r] || trip_start[r]) begin
        hold_d[r] = '0;
      end else if (trip_clear[r]) begin
        hold_d[r] = regs_valert_cfg_q.hold;
      end else if (regs_units_tick_q && hold_q[r] != '0) begin
        hold_d[r] = hold_q[r] - 1'b1;
      end else begin
        hold_d[r] = hold_q[r];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q      <= '0;
      hold_busy_q <= '0;
    end else begin
      hold_q <= hold_d;
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        hold_busy_q[r] <= hold_d[r] != '0;
      end
    end
  end

  // TIMERS
  logic [NUM_RAILS-1:0][ALERT_TIMER_W-1:0] stuck_q;
  logic [NUM_RAILS-1:0][ALERT_TIMER_W-1:0] stuck_d;
  logic [NUM_RAILS-1:0][ALERT_TIMER_W-1:0] handoff_q;
  logic [NUM_RAILS-1:0][ALERT_TIMER_W-1:0] handoff_d;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      if (!filtered[r]) begin
        stuck_d[r] = '0;
      end else if (regs_units_tick_q && stuck_q[r] != TIMER_MAX) begin
        stuck_d[r] = stuck_q[r] + 1'b1;
      end else begin
        stuck_d[r] = stuck_q[r];
      end

      if (!active[r] || trip_start[r] || trip_clear[r]) begin
        handoff_d[r] = '0;
      end else if (regs_units_tick_q && trip_q[r] && !filtered[r] && normal[r]
          && handoff_q[r] != TIMER_MAX) begin
        handoff_d[r] = handoff_q[r] + 1'b1;
      end else begin
        handoff_d[r] = handoff_q[r];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stuck_q               <= '0;
      handoff_q             <= '0;
      valert_safe_stuck_q   <= '0;
      valert_safe_handoff_q <= '0;
    end else begin
      stuck_q   <= stuck_d;
      handoff_q <= handoff_d;
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        valert_safe_stuck_q[r] <= filtered[r] && stuck_q[r] > regs_valert_cfg_q.stuck_timeout;
        valert_safe_handoff_q[r] <= active[r] && trip_q[r] && !rail_done_q[r]
            && handoff_q[r] > regs_valert_cfg_q.handoff_timeout;
      end
    end
  end

  // OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valert_droop_level_q <= '0;
      valert_vfseq_hold_q  <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        valert_droop_level_q[r] <= trip_d[r] ? regs_valert_cfg_q.level : '0;
        valert_vfseq_hold_q[r]  <= trip_d[r] || hold_d[r] != '0;
      end
    end
  end

  // PUBLISHED RECORD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valert_units_pub_q.reload  <= '0;
      valert_units_pub_q.freeze  <= '0;
      valert_units_pub_q.ceiling <= '0;
      valert_units_pub_q.cap     <= '1;
    end else if (regs_units_tick_q) begin
      valert_units_pub_q.reload  <= reload_q;
      valert_units_pub_q.ceiling <= ceiling;
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        valert_units_pub_q.freeze[r] <= trip_q[r] || hold_busy_q[r];
        for (int unsigned i = 0; i < CORES_PER_RAIL; i++) begin
          valert_units_pub_q.cap[r*CORES_PER_RAIL+i] <=
              (trip_q[r] || hold_busy_q[r]) ? capture_q[r*CORES_PER_RAIL+i] : '1;
        end
      end
    end
  end

  // STATUS
  assign valert_regs_stat_q.alert      = alert_sync;
  assign valert_regs_stat_q.filtered   = filtered_q;
  assign valert_regs_stat_q.trip       = trip_q;
  assign valert_regs_stat_q.hold       = hold_busy_q;
  assign valert_regs_stat_q.trip_pulse = trip_pulse_q;

endmodule
