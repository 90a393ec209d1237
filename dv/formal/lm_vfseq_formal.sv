// Formal wrapper of the V-F sequencer with the safe-voltage invariant stated on its ports.

module lm_vfseq_formal
  import lm_pkg::*;
#(
    parameter bit          FROM_RESET  = 1'b1,
    parameter bit          RESET_TABLE = 1'b0,
    parameter int unsigned TIMEOUT_MAX = 65535
) (
    input logic                                        clk,
    input logic                                        regs_units_tick_q,
    input lm_ctrl_cfg_t                                regs_units_ctrl_q,
    input lm_vfseq_cfg_t                               regs_vfseq_cfg_q,
    input lm_vf_table_t                                regs_vf_table_q,
    input lm_safe_cfg_t                                regs_units_safe_cfg_q,
    input lm_alloc_pub_t                               alloc_vfseq_pub_q,
    input logic          [NUM_RAILS-1:0][OFFSET_W-1:0] agb_vfseq_offset_q,
    input logic          [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_lm_vf_offset,
    input logic          [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_lm_agb_max,
    input logic          [NUM_CORES-1:0]               therm_vfseq_force_q,
    input logic          [NUM_CORES-1:0]               safe_vfseq_force_q,
    input logic          [NUM_RAILS-1:0]               safe_vfseq_rail_q,
    input logic          [NUM_RAILS-1:0]               droop_units_rail_droop_q,
    input logic          [NUM_RAILS-1:0]               valert_vfseq_hold_q,
    input logic          [NUM_RAILS-1:0][ VCODE_W-1:0] snsif_vfseq_need_q,
    input logic          [NUM_CORES-1:0]               clk_lm_ack,
    input logic          [NUM_RAILS-1:0]               vr_lm_ack
);

  localparam int unsigned SUM_W = VCODE_W + 2;

  // RESET
  // From reset, reset is held in the first cycle and never again. Without
  // it, the first state is any state that passes the lemmas of the lemma
  // file, and reset is never applied.
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = FROM_RESET ? started_q : 1'b1;

  // CONFIGURATION
  // Configuration and fuses are constant and pass the apply checks. The
  // tables, the guardband, the code range, the timeouts and the fused
  // offsets are otherwise free. Targets, forces, the adaptive offset, ticks,
  // droop, the alert hold, need and the acknowledge timing are free in every
  // cycle.
  lm_vfseq_cfg_t                               cfg_q;
  lm_vf_table_t                                table_q;
  lm_safe_cfg_t                                safe_cfg_q;
  lm_ctrl_cfg_t                                ctrl_q;
  logic          [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_offset_q;
  logic          [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_max_q;
  logic                                        table_legal;

  always_ff @(posedge clk) begin
    cfg_q         <= regs_vfseq_cfg_q;
    table_q       <= regs_vf_table_q;
    safe_cfg_q    <= regs_units_safe_cfg_q;
    ctrl_q        <= regs_units_ctrl_q;
    fuse_offset_q <= fuse_lm_vf_offset;
    fuse_max_q    <= fuse_lm_agb_max;
  end

  always_comb begin
    table_legal = 1'b1;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      for (int unsigned p = 1; p < VF_POINTS; p++) begin
        table_legal = table_legal && regs_vf_table_q.vf_ratio[r][p] >= regs_vf_table_q.vf_ratio[r][p-1]
            && regs_vf_table_q.vf_vcode[r][p] >= regs_vf_table_q.vf_vcode[r][p-1];
      end
    end
  end

  // The short bounded run may fix the tables at their reset values and
  // shorten the timeouts with the parameters above, to reach deeper.
  always_comb begin
    assume (table_legal);
    assume (int'(regs_vfseq_cfg_q.vr_timeout) <= TIMEOUT_MAX
        && int'(regs_vfseq_cfg_q.clk_timeout) <= TIMEOUT_MAX);
    if (RESET_TABLE) begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        for (int unsigned p = 0; p < VF_POINTS; p++) begin
          assume (regs_vf_table_q.vf_ratio[r][p] == RATIO_W'(8 + 7 * p)
              && regs_vf_table_q.vf_vcode[r][p] == VCODE_W'(120 + 3 * p));
        end
      end
    end
    assume (regs_vfseq_cfg_q.vmin <= regs_vfseq_cfg_q.boot_vcode
        && regs_vfseq_cfg_q.boot_vcode <= regs_vfseq_cfg_q.vmax);
    assume (regs_vfseq_cfg_q.vmin <= regs_units_safe_cfg_q.failsafe_vcode
        && regs_units_safe_cfg_q.failsafe_vcode <= regs_vfseq_cfg_q.vmax);
    assume (regs_vfseq_cfg_q.vmean_spacing >= 1 && 32'(regs_vfseq_cfg_q.vmean_spacing)
        * (32'd1 << regs_vfseq_cfg_q.vmean_log2) <= 32'(regs_units_ctrl_q.interval_cycles));
    assume (regs_units_ctrl_q.interval_cycles >= CYCLE_W'(INTERVAL_CYCLES_MIN));
    if (started_q) begin
      assume (regs_vfseq_cfg_q == cfg_q && regs_vf_table_q == table_q
          && regs_units_safe_cfg_q == safe_cfg_q
          && regs_units_ctrl_q == ctrl_q && fuse_lm_vf_offset == fuse_offset_q
          && fuse_lm_agb_max == fuse_max_q);
    end
  end

  // DESIGN
  logic            [NUM_CORES-1:0][ RATIO_W-1:0] lm_clk_ratio;
  logic            [NUM_CORES-1:0]               lm_clk_req;
  logic            [NUM_RAILS-1:0][ VCODE_W-1:0] lm_vr_code;
  logic            [NUM_RAILS-1:0][  SLEW_W-1:0] lm_vr_slew;
  logic            [NUM_RAILS-1:0]               lm_vr_req;
  logic            [NUM_RAILS-1:0][VMODEL_W-1:0] vfseq_snsif_vmodel_q;
  logic            [NUM_RAILS-1:0]               vfseq_snsif_valid_q;
  logic            [NUM_RAILS-1:0][ VCODE_W-1:0] vfseq_snsif_need_q;
  logic            [NUM_RAILS-1:0][VMODEL_W-1:0] vfseq_pmeter_vmean_q;
  logic                                          vfseq_droop_ready_q;
  lm_vfseq_stat_t                                vfseq_regs_stat_q;
  logic            [NUM_RAILS-1:0]               vfseq_units_vr_fault_q;
  logic            [NUM_CORES-1:0]               vfseq_safe_clk_fault_q;
  logic            [NUM_RAILS-1:0]               vfseq_snsif_busy;
  logic            [NUM_RAILS-1:0][ VCODE_W-1:0] vfseq_snsif_req_q;
  lm_vfseq_evt_t                                 vfseq_units_evt_q;
  lm_vfseq_table_t                               vf_tables;
  logic            [NUM_RAILS-1:0]               vfseq_regs_adopt_q;

  // The register file's shadow tables equal the constant active ones and no
  // rail is ever pending, so no adoption changes a table.
  assign vf_tables.active  = regs_vf_table_q;
  assign vf_tables.shadow  = regs_vf_table_q;
  assign vf_tables.pending = '0;

  lm_vfseq u_vfseq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_units_tick_q       (regs_units_tick_q),
      .regs_units_ctrl_q       (regs_units_ctrl_q),
      .regs_vfseq_cfg_q        (regs_vfseq_cfg_q),
      .regs_vfseq_table_q      (vf_tables),
      .regs_units_safe_cfg_q   (regs_units_safe_cfg_q),
      .alloc_vfseq_pub_q       (alloc_vfseq_pub_q),
      .agb_vfseq_offset_q      (agb_vfseq_offset_q),
      .fuse_lm_vf_offset       (fuse_lm_vf_offset),
      .fuse_lm_agb_max         (fuse_lm_agb_max),
      .therm_vfseq_force_q     (therm_vfseq_force_q),
      .safe_vfseq_force_q      (safe_vfseq_force_q),
      .safe_vfseq_rail_q       (safe_vfseq_rail_q),
      .droop_units_rail_droop_q(droop_units_rail_droop_q),
      .valert_vfseq_hold_q     (valert_vfseq_hold_q),
      .snsif_vfseq_need_q      (snsif_vfseq_need_q),
      .lm_clk_ratio            (lm_clk_ratio),
      .lm_clk_req              (lm_clk_req),
      .clk_lm_ack              (clk_lm_ack),
      .lm_vr_code              (lm_vr_code),
      .lm_vr_slew              (lm_vr_slew),
      .lm_vr_req               (lm_vr_req),
      .vr_lm_ack               (vr_lm_ack),
      .vfseq_snsif_vmodel_q    (vfseq_snsif_vmodel_q),
      .vfseq_snsif_valid_q     (vfseq_snsif_valid_q),
      .vfseq_snsif_need_q      (vfseq_snsif_need_q),
      .vfseq_pmeter_vmean_q    (vfseq_pmeter_vmean_q),
      .vfseq_droop_ready_q     (vfseq_droop_ready_q),
      .vfseq_regs_stat_q       (vfseq_regs_stat_q),
      .vfseq_units_vr_fault_q  (vfseq_units_vr_fault_q),
      .vfseq_safe_clk_fault_q  (vfseq_safe_clk_fault_q),
      .vfseq_snsif_busy        (vfseq_snsif_busy),
      .vfseq_snsif_req_q       (vfseq_snsif_req_q),
      .vfseq_units_evt_q       (vfseq_units_evt_q),
      .vfseq_regs_adopt_q      (vfseq_regs_adopt_q)
  );

  // REGULATOR AGENTS
  // An acknowledge is a one-cycle pulse, at most one per transfer, from the
  // cycle after the request rises on. The agent's code is known from its
  // first acknowledge, and a request in flight counts at the lower of the
  // two codes.
  logic [NUM_RAILS-1:0]              vr_req_q;
  logic [NUM_RAILS-1:0]              vr_acked_q;
  logic [NUM_RAILS-1:0]              volt_known_q;
  logic [NUM_RAILS-1:0][VCODE_W-1:0] vcode_ack_q;
  logic [NUM_RAILS-1:0][VCODE_W-1:0] safe_vcode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vr_req_q     <= '0;
      vr_acked_q   <= '0;
      volt_known_q <= '0;
      vcode_ack_q  <= '0;
    end else begin
      vr_req_q <= lm_vr_req;
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        vr_acked_q[r] <= lm_vr_req[r] && (vr_acked_q[r] || vr_lm_ack[r]);
        if (vr_lm_ack[r]) begin
          volt_known_q[r] <= 1'b1;
          vcode_ack_q[r]  <= lm_vr_code[r];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      assume (!vr_lm_ack[r] || (lm_vr_req[r] && vr_req_q[r] && !vr_acked_q[r]));
      safe_vcode[r] = (lm_vr_req[r] && (lm_vr_code[r] < vcode_ack_q[r])) ? lm_vr_code[r] : vcode_ack_q[r];
    end
  end

  // CLOCK-GENERATOR AGENTS
  // The same protocol, and a core changing ratio runs at no more than the
  // larger of its old and new ratios.
  logic [NUM_CORES-1:0]              clk_req_q;
  logic [NUM_CORES-1:0]              clk_acked_q;
  logic [NUM_CORES-1:0]              core_known_q;
  logic [NUM_CORES-1:0][RATIO_W-1:0] core_ratio_q;
  logic [NUM_CORES-1:0][RATIO_W-1:0] exposure;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_req_q    <= '0;
      clk_acked_q  <= '0;
      core_known_q <= '0;
      core_ratio_q <= '0;
    end else begin
      clk_req_q <= lm_clk_req;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        clk_acked_q[c] <= lm_clk_req[c] && (clk_acked_q[c] || clk_lm_ack[c]);
        if (clk_lm_ack[c]) begin
          core_known_q[c] <= 1'b1;
          core_ratio_q[c] <= lm_clk_ratio[c];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      assume (!clk_lm_ack[c] || (lm_clk_req[c] && clk_req_q[c] && !clk_acked_q[c]));
      exposure[c] = (lm_clk_req[c] && (lm_clk_ratio[c] > core_ratio_q[c])) ? lm_clk_ratio[c] : core_ratio_q[c];
    end
  end

  // FMAX OF THE SAFE VOLTAGE
  // The highest ratio of the committed table whose code with the fused
  // offset is at or below the safe voltage, 0 when no point is.
  logic [NUM_RAILS-1:0][RATIO_W-1:0] safe_fmax;

  always_comb begin
    logic signed [  SUM_W-1:0] sum;
    logic        [VCODE_W-1:0] need;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      safe_fmax[r] = '0;
      for (int unsigned p = 0; p < VF_POINTS; p++) begin
        sum = $signed({2'b00, regs_vf_table_q.vf_vcode[r][p]}) +
            SUM_W'($signed(fuse_lm_vf_offset[r]));
        need = (sum < 0) ? '0 : ((sum > 255) ? '1 : sum[VCODE_W-1:0]);
        if (need <= safe_vcode[r]) begin
          safe_fmax[r] = regs_vf_table_q.vf_ratio[r][p];
        end
      end
    end
  end

  // INVARIANT
  // The second form also covers a request in flight to a core whose ratio
  // is not known yet, which induction needs.
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    localparam int unsigned RAIL = c / CORES_PER_RAIL;

    logic invariant;
    logic invariant_open;

    assign invariant = !(volt_known_q[RAIL] && core_known_q[c]) || exposure[c] <= safe_fmax[RAIL];
    assign invariant_open = !(volt_known_q[RAIL] && lm_clk_req[c]) || lm_clk_ratio[c] <= safe_fmax[RAIL];

    always_comb begin
      if (!FROM_RESET && !started_q) begin
        assume (invariant && invariant_open);
      end else if (rst_n) begin
        a_invariant : assert (invariant);
        a_invariant_open : assert (invariant_open);
      end
    end
  end

  // LEMMAS
  // The lemma file holds every reference to the internals of the design, so
  // it and the port list below are the ones to redo when the internals
  // change. The run from reset needs none of them and leaves them out.
`ifdef LM_FORMAL_LEMMAS
  localparam int unsigned CPR = CORES_PER_RAIL;

  logic [CPR-1:0][1:0] clk_hs_state_q;
  logic [CPR-1:0]      clk_hs_ack_q;
  logic [CPR-1:0]      clk_recover_q;
  logic [CPR-1:0]      clk_fault_q;

  for (genvar c = 0; c < CPR; c++) begin : gen_lemma_core
    assign clk_hs_state_q[c] = u_vfseq.gen_rail[0].u_rail.gen_core[c].u_core.u_hs.state_q;
    assign clk_hs_ack_q[c]   = u_vfseq.gen_rail[0].u_rail.gen_core[c].u_core.u_hs.ack_q;
    assign clk_recover_q[c]  = u_vfseq.gen_rail[0].u_rail.gen_core[c].u_core.recover_q;
    assign clk_fault_q[c]    = u_vfseq.gen_rail[0].u_rail.gen_core[c].u_core.core_fault_q;
  end

  lm_vfseq_formal_lemmas #(
      .FROM_RESET(FROM_RESET)
  ) u_lemmas (
      .clk              (clk),
      .rst_n            (rst_n),
      .started_q        (started_q),
      .vr_req_q         (vr_req_q[0]),
      .vr_acked_q       (vr_acked_q[0]),
      .volt_known_q     (volt_known_q[0]),
      .vcode_ack_q      (vcode_ack_q[0]),
      .clk_req_q        (clk_req_q[CPR-1:0]),
      .clk_acked_q      (clk_acked_q[CPR-1:0]),
      .core_known_q     (core_known_q[CPR-1:0]),
      .core_ratio_q     (core_ratio_q[CPR-1:0]),
      .lm_vr_req        (lm_vr_req[0]),
      .lm_vr_code       (lm_vr_code[0]),
      .lm_clk_req       (lm_clk_req[CPR-1:0]),
      .lm_clk_ratio     (lm_clk_ratio[CPR-1:0]),
      .cfg_vf_ratio     (regs_vf_table_q.vf_ratio[0]),
      .cfg_vf_vcode     (regs_vf_table_q.vf_vcode[0]),
      .fuse_vf_offset   (fuse_lm_vf_offset[0]),
      .run              (u_vfseq.run),
      .rail_state_q     (u_vfseq.gen_rail[0].u_rail.u_step.state_q),
      .vr_hs_state_q    (u_vfseq.gen_rail[0].u_rail.u_vr_hs.state_q),
      .vr_hs_ack_q      (u_vfseq.gen_rail[0].u_rail.u_vr_hs.ack_q),
      .rail_volt_known_q(u_vfseq.gen_rail[0].u_rail.volt_known_q),
      .rail_vcode_ack_q (u_vfseq.gen_rail[0].u_rail.vcode_ack_q),
      .rail_vr_fault_q  (u_vfseq.gen_rail[0].u_rail.vr_fault_q),
      .settle_q         (u_vfseq.gen_rail[0].u_rail.u_step.settle_q),
      .vcode_safe       (u_vfseq.gen_rail[0].u_rail.vcode_safe),
      .clk_hs_state_q   (clk_hs_state_q),
      .clk_hs_ack_q     (clk_hs_ack_q),
      .clk_recover_q    (clk_recover_q),
      .clk_fault_q      (clk_fault_q),
      .rail_core_known_q(u_vfseq.gen_rail[0].u_rail.core_known_q),
      .rail_core_ratio_q(u_vfseq.gen_rail[0].u_rail.core_ratio_q),
      .use_ratio        (u_vfseq.gen_rail[0].u_rail.u_plan.use_ratio),
      .use_vcode        (u_vfseq.gen_rail[0].u_rail.u_plan.use_vcode),
      .use_offset_q     (u_vfseq.gen_rail[0].u_rail.u_plan.use_offset_q),
      .use_loaded_q     (u_vfseq.gen_rail[0].u_rail.u_plan.use_loaded_q),
      .table_pending_q  (u_vfseq.gen_rail[0].u_rail.table_pending_q),
      .desired_valid_q  (u_vfseq.gen_rail[0].u_rail.desired_valid_q),
      .desired_q        (u_vfseq.gen_rail[0].u_rail.desired_q),
      .target_q         (u_vfseq.gen_rail[0].u_rail.target_q),
      .run_target_q     (u_vfseq.gen_rail[0].u_rail.run_target_q),
      .use_engine_busy  (u_vfseq.gen_rail[0].u_rail.u_plan.u_use_lookup.state_q),
      .use_done_q       (u_vfseq.gen_rail[0].u_rail.u_plan.u_use_lookup.done_q),
      .use_key_q        (u_vfseq.gen_rail[0].u_rail.u_plan.u_use_lookup.job_key_q),
      .use_result_q     (u_vfseq.gen_rail[0].u_rail.u_plan.u_use_lookup.result_q),
      .new_engine_busy  (u_vfseq.gen_rail[0].u_rail.u_plan.u_new_lookup.state_q),
      .new_done_q       (u_vfseq.gen_rail[0].u_rail.u_plan.u_new_lookup.done_q),
      .new_key_q        (u_vfseq.gen_rail[0].u_rail.u_plan.u_new_lookup.job_key_q),
      .new_result_q     (u_vfseq.gen_rail[0].u_rail.u_plan.u_new_lookup.result_q)
  );

`endif

endmodule
