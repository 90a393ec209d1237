// V-F sequencer, per-rail voltage and per-core ratio sequencing.

module lm_vfseq
  import lm_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          regs_units_tick_q,
    input  lm_ctrl_cfg_t                                  regs_units_ctrl_q,
    input  lm_vfseq_cfg_t                                 regs_vfseq_cfg_q,
    input  lm_vfseq_table_t                               regs_vfseq_table_q,
    input  lm_safe_cfg_t                                  regs_units_safe_cfg_q,
    input  lm_alloc_pub_t                                 alloc_vfseq_pub_q,
    input  logic            [NUM_RAILS-1:0][OFFSET_W-1:0] agb_vfseq_offset_q,
    input  logic            [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_lm_vf_offset,
    input  logic            [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_lm_agb_max,
    input  logic            [NUM_CORES-1:0]               therm_vfseq_force_q,
    input  logic            [NUM_CORES-1:0]               safe_vfseq_force_q,
    input  logic            [NUM_RAILS-1:0]               safe_vfseq_rail_q,
    input  logic            [NUM_RAILS-1:0]               droop_units_rail_droop_q,
    input  logic            [NUM_RAILS-1:0]               valert_vfseq_hold_q,
    input  logic            [NUM_RAILS-1:0][ VCODE_W-1:0] snsif_vfseq_need_q,
    output logic            [NUM_CORES-1:0][ RATIO_W-1:0] lm_clk_ratio,
    output logic            [NUM_CORES-1:0]               lm_clk_req,
    input  logic            [NUM_CORES-1:0]               clk_lm_ack,
    output logic            [NUM_RAILS-1:0][ VCODE_W-1:0] lm_vr_code,
    output logic            [NUM_RAILS-1:0][  SLEW_W-1:0] lm_vr_slew,
    output logic            [NUM_RAILS-1:0]               lm_vr_req,
    input  logic            [NUM_RAILS-1:0]               vr_lm_ack,
    output logic            [NUM_RAILS-1:0][VMODEL_W-1:0] vfseq_snsif_vmodel_q,
    output logic            [NUM_RAILS-1:0]               vfseq_snsif_valid_q,
    output logic            [NUM_RAILS-1:0][ VCODE_W-1:0] vfseq_snsif_need_q,
    output logic            [NUM_RAILS-1:0][VMODEL_W-1:0] vfseq_pmeter_vmean_q,
    output logic                                          vfseq_droop_ready_q,
    output lm_vfseq_stat_t                                vfseq_regs_stat_q,
    output logic            [NUM_RAILS-1:0]               vfseq_units_vr_fault_q,
    output logic            [NUM_CORES-1:0]               vfseq_safe_clk_fault_q,
    output logic            [NUM_RAILS-1:0]               vfseq_snsif_busy,
    output logic            [NUM_RAILS-1:0][ VCODE_W-1:0] vfseq_snsif_req_q,
    output lm_vfseq_evt_t                                 vfseq_units_evt_q,
    output logic            [NUM_RAILS-1:0]               vfseq_regs_adopt_q
);

  logic                                 run_q;
  logic [     CYCLE_W-1:0]              start_len_q;
  logic [WAIT_STAMP_W-1:0]              stamp_q;
  logic [WAIT_STAMP_W-1:0]              stamp_next;
  logic [WAIT_STAMP_W-1:0]              vr_stamp_limit;
  logic [WAIT_STAMP_W-1:0]              clk_stamp_limit;
  logic                                 start_len_en;
  logic                                 start_done;
  logic                                 run;
  logic                                 enable;
  logic                                 target_load;
  logic                                 tick_seen_q;

  logic [   NUM_CORES-1:0]              core_force;
  logic [   NUM_RAILS-1:0]              rail_vr_take;
  logic [   NUM_RAILS-1:0]              rail_boot_load;
  logic [   NUM_RAILS-1:0]              rail_freq_ready;
  logic [   NUM_RAILS-1:0]              rail_boot_done;
  logic [   NUM_CORES-1:0][RATIO_W-1:0] core_ratio;
  logic [   NUM_CORES-1:0]              core_busy;
  logic [   NUM_CORES-1:0]              core_fault;
  logic [   NUM_RAILS-1:0][VCODE_W-1:0] rail_vcode_ack;
  logic [   NUM_RAILS-1:0][VCODE_W-1:0] rail_vcode_safe;
  logic [   NUM_RAILS-1:0][VCODE_W-1:0] rail_vcode_target;
  logic [   NUM_RAILS-1:0]              rail_vr_busy;
  logic [   NUM_RAILS-1:0]              rail_vr_fault;
  logic [   NUM_RAILS-1:0]              rail_table_pending;
  logic [   NUM_RAILS-1:0]              event_vr_timeout;
  logic [   NUM_RAILS-1:0]              event_vr_unexpected;
  logic [   NUM_CORES-1:0]              event_clk_timeout;
  logic [   NUM_CORES-1:0]              event_clk_unexpected;
  logic                                 mean_sample_due;
  logic                                 mean_full;

  // HANDSHAKE TIMEBASE
  // Every handshake stamps its request with this count and times out against
  // it. It starts at zero in the first cycle after reset, so it also counts
  // the wait after reset.
  assign stamp_next = stamp_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_next;
    end
  end

  assign vr_stamp_limit = stamp_q - WAIT_STAMP_W'(regs_vfseq_cfg_q.vr_timeout);
  assign clk_stamp_limit = stamp_q - WAIT_STAMP_W'(regs_vfseq_cfg_q.clk_timeout);

  // WAIT AFTER RESET
  // Acknowledges of transfers cut off by the reset are dropped for one
  // handshake timeout, taken from the configuration of the first cycle. The
  // timebase is zero in the first cycle and wraps only long after the
  // longest wait, so it counts the wait too.
  assign start_len_en = !run_q && (stamp_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_len_q <= '0;
    end else if (start_len_en) begin
      start_len_q <= (regs_vfseq_cfg_q.vr_timeout > regs_vfseq_cfg_q.clk_timeout)
                   ? regs_vfseq_cfg_q.vr_timeout : regs_vfseq_cfg_q.clk_timeout;
    end
  end

  assign start_done = !start_len_en && (stamp_q >= WAIT_STAMP_W'(start_len_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else if (start_done) begin
      run_q <= 1'b1;
    end
  end

  assign run = run_q;

  // ENABLES AND TARGETS
  assign enable = regs_units_ctrl_q.en_block && regs_units_ctrl_q.en_vfseq;

  // The allocator record of a tick is readable from the cycle after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_seen_q <= 1'b0;
    end else begin
      tick_seen_q <= regs_units_tick_q;
    end
  end

  assign target_load = tick_seen_q && enable && regs_units_ctrl_q.en_alloc;
  assign core_force  = therm_vfseq_force_q | safe_vfseq_force_q;

  // MEAN SCHEDULE
  lm_vfseq_vsched u_vsched (
      .clk          (clk),
      .rst_n        (rst_n),
      .tick         (regs_units_tick_q),
      .vmean_log2   (regs_vfseq_cfg_q.vmean_log2),
      .vmean_spacing(regs_vfseq_cfg_q.vmean_spacing),
      .sample_due   (mean_sample_due),
      .mean_full    (mean_full)
  );

  // RAILS
  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_rail
    lm_vfseq_rail u_rail (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .run                   (run),
        .enable                (enable),
        .tick                  (regs_units_tick_q),
        .target_load           (target_load),
        .alloc_target          (alloc_vfseq_pub_q.target[r*CORES_PER_RAIL+:CORES_PER_RAIL]),
        .core_force            (core_force[r*CORES_PER_RAIL+:CORES_PER_RAIL]),
        .cfg_vf_ratio          (regs_vfseq_table_q.active.vf_ratio[r]),
        .cfg_vf_vcode          (regs_vfseq_table_q.active.vf_vcode[r]),
        .shadow_vf_ratio       (regs_vfseq_table_q.shadow.vf_ratio[r]),
        .shadow_vf_vcode       (regs_vfseq_table_q.shadow.vf_vcode[r]),
        .shadow_pending        (regs_vfseq_table_q.pending[r]),
        .fuse_vf_offset        (fuse_lm_vf_offset[r]),
        .guardband             (regs_vfseq_cfg_q.guardband[r]),
        .agb_offset            (agb_vfseq_offset_q[r]),
        .fuse_agb_max          (fuse_lm_agb_max[r]),
        .vmin                  (regs_vfseq_cfg_q.vmin),
        .vmax                  (regs_vfseq_cfg_q.vmax),
        .boot_vcode            (regs_vfseq_cfg_q.boot_vcode),
        .slew                  (regs_vfseq_cfg_q.slew),
        .stamp_next            (stamp_next),
        .vr_stamp_limit        (vr_stamp_limit),
        .clk_stamp_limit       (clk_stamp_limit),
        .incr_spacing          (regs_vfseq_cfg_q.incr_spacing),
        .incr_step             (regs_vfseq_cfg_q.incr_step),
        .failsafe_ratio        (regs_units_safe_cfg_q.failsafe_ratio),
        .failsafe_vcode        (regs_units_safe_cfg_q.failsafe_vcode),
        .safe_rail             (safe_vfseq_rail_q[r]),
        .rail_droop            (droop_units_rail_droop_q[r]),
        .alert_hold            (valert_vfseq_hold_q[r]),
        .snsif_need            (snsif_vfseq_need_q[r]),
        .clk_lm_ack            (clk_lm_ack[r*CORES_PER_RAIL+:CORES_PER_RAIL]),
        .vr_lm_ack             (vr_lm_ack[r]),
        .lm_clk_ratio          (lm_clk_ratio[r*CORES_PER_RAIL+:CORES_PER_RAIL]),
        .lm_clk_req            (lm_clk_req[r*CORES_PER_RAIL+:CORES_PER_RAIL]),
        .lm_vr_code            (lm_vr_code[r]),
        .lm_vr_slew            (lm_vr_slew[r]),
        .lm_vr_req             (lm_vr_req[r]),
        .vr_take               (rail_vr_take[r]),
        .volt_known_q          (vfseq_snsif_valid_q[r]),
        .boot_load             (rail_boot_load[r]),
        .need_q                (vfseq_snsif_need_q[r]),
        .core_ratio_q          (core_ratio[r*CORES_PER_RAIL+:CORES_PER_RAIL]),
        .core_busy             (core_busy[r*CORES_PER_RAIL+:CORES_PER_RAIL]),
        .core_fault_q          (core_fault[r*CORES_PER_RAIL+:CORES_PER_RAIL]),
        .vcode_ack_q           (rail_vcode_ack[r]),
        .vcode_safe            (rail_vcode_safe[r]),
        .vcode_target_q        (rail_vcode_target[r]),
        .vr_busy               (rail_vr_busy[r]),
        .vr_fault_q            (rail_vr_fault[r]),
        .table_pending_q       (rail_table_pending[r]),
        .table_load_q          (vfseq_regs_adopt_q[r]),
        .freq_ready_q          (rail_freq_ready[r]),
        .boot_done_q           (rail_boot_done[r]),
        .event_vr_timeout_q    (event_vr_timeout[r]),
        .event_vr_unexpected_q (event_vr_unexpected[r]),
        .event_clk_timeout_q   (event_clk_timeout[r*CORES_PER_RAIL+:CORES_PER_RAIL]),
        .event_clk_unexpected_q(event_clk_unexpected[r*CORES_PER_RAIL+:CORES_PER_RAIL])
    );

    lm_vfseq_vmodel u_vmodel (
        .clk       (clk),
        .rst_n     (rst_n),
        .tick      (regs_units_tick_q),
        .boot_load (rail_boot_load[r]),
        .boot_vcode(regs_vfseq_cfg_q.boot_vcode),
        .vr_req    (lm_vr_req[r]),
        .vr_code   (lm_vr_code[r]),
        .vr_take   (rail_vr_take[r]),
        .slew_step (regs_vfseq_cfg_q.slew_step),
        .vmean_log2(regs_vfseq_cfg_q.vmean_log2),
        .sample_due(mean_sample_due),
        .mean_full (mean_full),
        .vmodel_q  (vfseq_snsif_vmodel_q[r]),
        .vmean_q   (vfseq_pmeter_vmean_q[r])
    );
  end

  // READY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vfseq_droop_ready_q <= 1'b0;
    end else begin
      vfseq_droop_ready_q <= &rail_freq_ready;
    end
  end

  // STATUS
  // Status goes through its own register stage, so it reads one cycle after
  // the state it shows. The units that act on faults, the open regulator
  // request or the requested code take them from their own ports instead.
  lm_vfseq_stat_t status_d;

  always_comb begin
    status_d.ratio         = core_ratio;
    status_d.clk_busy      = core_busy;
    status_d.clk_fault     = core_fault;
    status_d.vcode_ack     = rail_vcode_ack;
    status_d.vcode_req     = lm_vr_code;
    status_d.vcode_safe    = rail_vcode_safe;
    status_d.vcode_target  = rail_vcode_target;
    status_d.need          = vfseq_snsif_need_q;
    status_d.vmodel        = vfseq_snsif_vmodel_q;
    status_d.vmean         = vfseq_pmeter_vmean_q;
    status_d.vr_busy       = rail_vr_busy;
    status_d.vr_fault      = rail_vr_fault;
    status_d.table_pending = rail_table_pending;
    status_d.boot_done     = &rail_boot_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vfseq_regs_stat_q <= '0;
    end else begin
      vfseq_regs_stat_q <= status_d;
    end
  end

  // UNIT STATUS
  assign vfseq_units_vr_fault_q = rail_vr_fault;
  assign vfseq_safe_clk_fault_q = core_fault;
  assign vfseq_snsif_busy       = rail_vr_busy;
  assign vfseq_snsif_req_q      = lm_vr_code;

  // EVENTS
  always_comb begin
    vfseq_units_evt_q.vr_timeout         = event_vr_timeout;
    vfseq_units_evt_q.clk_timeout        = event_clk_timeout;
    vfseq_units_evt_q.vr_unexpected_ack  = event_vr_unexpected;
    vfseq_units_evt_q.clk_unexpected_ack = event_clk_unexpected;
  end

endmodule
