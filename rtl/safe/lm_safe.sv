// Supervisor that records faults, derives fail-safe forcing and keeps the fault log.

module lm_safe
  import lm_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          regs_units_tick_q,
    input  logic          [  STAMP_W-1:0]                 regs_units_stamp_q,
    input  lm_ctrl_cfg_t                                  regs_units_ctrl_q,
    input  lm_safe_cfg_t                                  regs_units_safe_cfg_q,
    input  lm_safe_cmd_t                                  regs_safe_cmd_q,
    input  logic          [NUM_CORES-1:0]                 regs_safe_sensor_off_q,
    input  logic          [NUM_CORES-1:0]                 snsif_safe_bad_q,
    input  lm_therm_pub_t                                 therm_safe_pub_q,
    input  logic          [NUM_RAILS-1:0]                 pmeter_safe_stale_q,
    input  lm_vfseq_evt_t                                 vfseq_safe_evt_q,
    input  logic          [NUM_RAILS-1:0]                 vfseq_safe_vr_fault_q,
    input  logic          [NUM_CORES-1:0]                 vfseq_safe_clk_fault_q,
    input  logic          [NUM_RAILS-1:0]                 didt_safe_flag_q,
    input  logic          [NUM_RAILS-1:0]                 valert_safe_stuck_q,
    input  logic          [NUM_RAILS-1:0]                 valert_safe_handoff_q,
    input  logic                                          therm_safe_busy_q,
    input  logic                                          pmeter_safe_busy_q,
    input  logic                                          limit_safe_busy_q,
    input  logic                                          alloc_safe_busy_q,
    input  logic                                          agb_safe_busy_q,
    output logic          [NUM_CORES-1:0][THROTTLE_W-1:0] safe_droop_level_q,
    output logic          [NUM_CORES-1:0]                 safe_vfseq_force_q,
    output logic          [NUM_RAILS-1:0]                 safe_vfseq_rail_q,
    output logic          [NUM_RAILS-1:0]                 safe_agb_hold_q,
    output lm_safe_stat_t                                 safe_regs_stat_q
);

  logic safe_en;

  assign safe_en = regs_units_ctrl_q.en_block && regs_units_ctrl_q.en_safe;

  // CAUSES
  logic [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_cause;
  logic [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_cause;
  logic [SAFE_UNITS-1:0]                      pkg_cause;
  logic [SAFE_UNITS-1:0]                      unit_busy;
  logic [ NUM_RAILS-1:0]                      rail_blind;

  assign unit_busy = {
    agb_safe_busy_q, alloc_safe_busy_q, limit_safe_busy_q, pmeter_safe_busy_q, therm_safe_busy_q
  };
  assign pkg_cause = regs_units_tick_q ? unit_busy : '0;

  // Blind rails
  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rail_blind[r] = !(&regs_safe_sensor_off_q[r*CORES_PER_RAIL+:CORES_PER_RAIL])
          && (&(snsif_safe_bad_q[r*CORES_PER_RAIL+:CORES_PER_RAIL]
          | regs_safe_sensor_off_q[r*CORES_PER_RAIL+:CORES_PER_RAIL]));
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rail_cause[r][RAIL_FAULT_VR_TIMEOUT]  = vfseq_safe_vr_fault_q[r];
      rail_cause[r][RAIL_FAULT_TEL_STALE]   = pmeter_safe_stale_q[r];
      rail_cause[r][RAIL_FAULT_BLIND]       = rail_blind[r];
      rail_cause[r][RAIL_FAULT_WAKE_BOUND]  = didt_safe_flag_q[r];
      rail_cause[r][RAIL_FAULT_VR_ACK]      = vfseq_safe_evt_q.vr_unexpected_ack[r];
      rail_cause[r][RAIL_FAULT_ALERT_STUCK] = valert_safe_stuck_q[r];
      rail_cause[r][RAIL_FAULT_HANDOFF]     = valert_safe_handoff_q[r];
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_cause[c][CORE_FAULT_CLK_TIMEOUT] = vfseq_safe_clk_fault_q[c];
      core_cause[c][CORE_FAULT_THERM]       = therm_safe_pub_q.fault[c];
      core_cause[c][CORE_FAULT_CRIT]        = therm_safe_pub_q.crit[c];
      core_cause[c][CORE_FAULT_CLK_ACK]     = vfseq_safe_evt_q.clk_unexpected_ack[c];
    end
  end

  // RECORDS AND FAIL-SAFE
  logic [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_raise;
  logic [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_raise;
  logic [SAFE_UNITS-1:0]                      pkg_raise;
  logic [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_fault_q;
  logic [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_fault_q;
  logic [SAFE_UNITS-1:0]                      pkg_fault_q;
  logic                                       raise_q;
  logic [ NUM_CORES-1:0]                      core_failsafe_q;
  logic [ NUM_RAILS-1:0]                      rail_failsafe_q;
  logic                                       pkg_failsafe_q;
  logic [ NUM_CORES-1:0][     THROTTLE_W-1:0] core_level_q;

  lm_safe_record u_record (
      .clk              (clk),
      .rst_n            (rst_n),
      .safe_en          (safe_en),
      .failsafe_throttle(regs_units_safe_cfg_q.failsafe_throttle),
      .core_cause       (core_cause),
      .rail_cause       (rail_cause),
      .pkg_cause        (pkg_cause),
      .core_clr         (regs_safe_cmd_q.core_clr),
      .rail_clr         (regs_safe_cmd_q.rail_clr),
      .pkg_clr          (regs_safe_cmd_q.pkg_clr),
      .core_raise       (core_raise),
      .rail_raise       (rail_raise),
      .pkg_raise        (pkg_raise),
      .core_fault_q     (core_fault_q),
      .rail_fault_q     (rail_fault_q),
      .pkg_fault_q      (pkg_fault_q),
      .raise_q          (raise_q),
      .core_failsafe_q  (core_failsafe_q),
      .rail_failsafe_q  (rail_failsafe_q),
      .pkg_failsafe_q   (pkg_failsafe_q),
      .core_level_q     (core_level_q)
  );

  // LOG
  logic                                 pick_valid_q;
  logic            [  FAULT_CODE_W-1:0] pick_code_q;
  logic            [ FAULT_INDEX_W-1:0] pick_index_q;
  lm_fault_entry_t                      log_head_q;
  logic            [   LOG_COUNT_W-1:0] log_count_q;
  logic            [LOG_OVERFLOW_W-1:0] log_overflow_q;
  logic                                 log_drop_q;

  lm_safe_pick u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .safe_en     (safe_en),
      .core_raise  (core_raise),
      .rail_raise  (rail_raise),
      .pkg_raise   (pkg_raise),
      .pick_valid_q(pick_valid_q),
      .pick_code_q (pick_code_q),
      .pick_index_q(pick_index_q)
  );

  lm_safe_log u_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .safe_en       (safe_en),
      .pick_valid_q  (pick_valid_q),
      .pick_code_q   (pick_code_q),
      .pick_index_q  (pick_index_q),
      .stamp         (regs_units_stamp_q),
      .log_pop       (regs_safe_cmd_q.log_pop),
      .overflow_clr  (regs_safe_cmd_q.overflow_clr),
      .log_head_q    (log_head_q),
      .log_count_q   (log_count_q),
      .log_overflow_q(log_overflow_q),
      .log_drop_q    (log_drop_q)
  );

  // OUTPUTS
  assign safe_droop_level_q = core_level_q;
  assign safe_vfseq_force_q = core_failsafe_q;
  assign safe_vfseq_rail_q  = rail_failsafe_q;
  assign safe_agb_hold_q    = rail_failsafe_q;

  always_comb begin
    safe_regs_stat_q               = '0;
    safe_regs_stat_q.core_fault    = core_fault_q;
    safe_regs_stat_q.rail_fault    = rail_fault_q;
    safe_regs_stat_q.pkg_fault     = pkg_fault_q;
    safe_regs_stat_q.core_failsafe = core_failsafe_q;
    safe_regs_stat_q.rail_failsafe = rail_failsafe_q;
    safe_regs_stat_q.pkg_failsafe  = pkg_failsafe_q;
    safe_regs_stat_q.raise         = raise_q;
    safe_regs_stat_q.log_head      = log_head_q;
    safe_regs_stat_q.log_count     = log_count_q;
    safe_regs_stat_q.log_overflow  = log_overflow_q;
    safe_regs_stat_q.log_drop      = log_drop_q;
  end

endmodule
