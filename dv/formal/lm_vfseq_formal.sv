// Formal wrapper of the V-F sequencer with the safe-voltage invariant as one expression per core.

module lm_vfseq_formal
  import lm_pkg::*;
#(
    parameter bit          RESET_TABLE = 1'b0,
    parameter int unsigned TIMEOUT_MAX = 65535
) (
    input logic                                        clk,
    input logic                                        regs_units_tick_q,
    input lm_ctrl_cfg_t                                regs_units_ctrl_q,
    input lm_vfseq_cfg_t                               regs_vfseq_cfg_q,
    input lm_safe_cfg_t                                regs_units_safe_cfg_q,
    input lm_alloc_pub_t                               alloc_vfseq_pub_q,
    input logic          [NUM_RAILS-1:0][OFFSET_W-1:0] agb_vfseq_offset_q,
    input logic          [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_lm_vf_offset,
    input logic          [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_lm_agb_max,
    input logic          [NUM_CORES-1:0]               therm_vfseq_force_q,
    input logic          [NUM_CORES-1:0]               safe_vfseq_force_q,
    input logic          [NUM_RAILS-1:0]               safe_vfseq_rail_q,
    input logic          [NUM_RAILS-1:0]               droop_units_rail_droop_q,
    input logic          [NUM_RAILS-1:0][ VCODE_W-1:0] snsif_vfseq_need_q,
    input logic          [NUM_CORES-1:0]               clk_lm_ack,
    input logic          [NUM_RAILS-1:0]               vr_lm_ack
);

  localparam int unsigned SUM_W = VCODE_W + 2;

  // RESET
  // The solver may start from any state, so reset is held in the first cycle
  // and never again. This is the one initial value of the wrapper.
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // CONFIGURATION
  // Configuration and fuses are constant and pass the apply checks of the
  // sequencer. Acknowledges, ticks, targets, forces, droop and need are free.
  lm_vfseq_cfg_t                               cfg_q;
  lm_safe_cfg_t                                safe_cfg_q;
  lm_ctrl_cfg_t                                ctrl_q;
  logic          [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_offset_q;
  logic          [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_max_q;
  logic                                        table_legal;

  always_ff @(posedge clk) begin
    cfg_q         <= regs_vfseq_cfg_q;
    safe_cfg_q    <= regs_units_safe_cfg_q;
    ctrl_q        <= regs_units_ctrl_q;
    fuse_offset_q <= fuse_lm_vf_offset;
    fuse_max_q    <= fuse_lm_agb_max;
  end

  always_comb begin
    table_legal = 1'b1;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      for (int unsigned p = 1; p < VF_POINTS; p++) begin
        table_legal = table_legal && regs_vfseq_cfg_q.vf_ratio[r][p] >= regs_vfseq_cfg_q.vf_ratio[r][p-1]
            && regs_vfseq_cfg_q.vf_vcode[r][p] >= regs_vfseq_cfg_q.vf_vcode[r][p-1];
      end
    end
  end

  // The bounded proof can fix the tables at their reset values and shorten
  // the timeouts with the parameters above, to reach deeper.
  always_comb begin
    assume (table_legal);
    assume (int'(regs_vfseq_cfg_q.vr_timeout) <= TIMEOUT_MAX
        && int'(regs_vfseq_cfg_q.clk_timeout) <= TIMEOUT_MAX);
    if (RESET_TABLE) begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        for (int unsigned p = 0; p < VF_POINTS; p++) begin
          assume (regs_vfseq_cfg_q.vf_ratio[r][p] == RATIO_W'(8 + 7 * p)
              && regs_vfseq_cfg_q.vf_vcode[r][p] == VCODE_W'(120 + 3 * p));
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
      assume (regs_vfseq_cfg_q == cfg_q && regs_units_safe_cfg_q == safe_cfg_q
          && regs_units_ctrl_q == ctrl_q && fuse_lm_vf_offset == fuse_offset_q
          && fuse_lm_agb_max == fuse_max_q);
    end
  end

  // DESIGN
  logic           [NUM_CORES-1:0][ RATIO_W-1:0] lm_clk_ratio;
  logic           [NUM_CORES-1:0]               lm_clk_req;
  logic           [NUM_RAILS-1:0][ VCODE_W-1:0] lm_vr_code;
  logic           [NUM_RAILS-1:0][  SLEW_W-1:0] lm_vr_slew;
  logic           [NUM_RAILS-1:0]               lm_vr_req;
  logic           [NUM_RAILS-1:0][VMODEL_W-1:0] vfseq_snsif_vmodel_q;
  logic           [NUM_RAILS-1:0]               vfseq_snsif_valid_q;
  logic           [NUM_RAILS-1:0][ VCODE_W-1:0] vfseq_snsif_need_q;
  logic           [NUM_RAILS-1:0][VMODEL_W-1:0] vfseq_pmeter_vmean_q;
  logic                                         vfseq_droop_ready_q;
  lm_vfseq_stat_t                               vfseq_regs_stat_q;
  lm_vfseq_evt_t                                vfseq_units_evt_q;

  lm_vfseq u_vfseq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_units_tick_q       (regs_units_tick_q),
      .regs_units_ctrl_q       (regs_units_ctrl_q),
      .regs_vfseq_cfg_q        (regs_vfseq_cfg_q),
      .regs_units_safe_cfg_q   (regs_units_safe_cfg_q),
      .alloc_vfseq_pub_q       (alloc_vfseq_pub_q),
      .agb_vfseq_offset_q      (agb_vfseq_offset_q),
      .fuse_lm_vf_offset       (fuse_lm_vf_offset),
      .fuse_lm_agb_max         (fuse_lm_agb_max),
      .therm_vfseq_force_q     (therm_vfseq_force_q),
      .safe_vfseq_force_q      (safe_vfseq_force_q),
      .safe_vfseq_rail_q       (safe_vfseq_rail_q),
      .droop_units_rail_droop_q(droop_units_rail_droop_q),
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
      .vfseq_units_evt_q       (vfseq_units_evt_q)
  );

  // RAIL 0 STATE
  logic [     VF_POINTS-1:0][RATIO_W-1:0] use_ratio;
  logic [     VF_POINTS-1:0][VCODE_W-1:0] use_vcode;
  logic [      OFFSET_W-1:0]              use_offset;
  logic                                   volt_known;
  logic [       VCODE_W-1:0]              vcode_ack;
  logic [CORES_PER_RAIL-1:0]              core_known;
  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] core_ratio;

  assign use_ratio  = u_vfseq.gen_rail[0].u_rail.use_ratio_q;
  assign use_vcode  = u_vfseq.gen_rail[0].u_rail.u_plan.use_vcode_q;
  assign use_offset = u_vfseq.gen_rail[0].u_rail.u_plan.use_offset_q;
  assign volt_known = u_vfseq.gen_rail[0].u_rail.volt_known_q;
  assign vcode_ack  = u_vfseq.gen_rail[0].u_rail.vcode_ack_q;
  assign core_known = u_vfseq.gen_rail[0].u_rail.core_known_q;
  assign core_ratio = u_vfseq.gen_rail[0].u_rail.core_ratio_q;

  // SAFE VOLTAGE AND ITS FMAX
  // The lower of the acknowledged code and a decrease in flight, and the
  // highest table ratio whose code with the offset lies at or below it.
  logic [VCODE_W-1:0] safe_vcode;
  logic [RATIO_W-1:0] safe_fmax;

  assign safe_vcode = (lm_vr_req[0] && (lm_vr_code[0] < vcode_ack)) ? lm_vr_code[0] : vcode_ack;

  always_comb begin
    logic signed [  SUM_W-1:0] sum;
    logic        [VCODE_W-1:0] need;
    safe_fmax = '0;
    for (int unsigned p = 0; p < VF_POINTS; p++) begin
      sum  = $signed({2'b00, use_vcode[p]}) + SUM_W'($signed(use_offset));
      need = (sum < 0) ? '0 : ((sum > 255) ? '1 : sum[VCODE_W-1:0]);
      if (need <= safe_vcode) begin
        safe_fmax = use_ratio[p];
      end
    end
  end

  // PROPERTIES
  for (genvar c = 0; c < CORES_PER_RAIL; c++) begin : gen_core
    logic [RATIO_W-1:0] exposure;

    assign exposure = (lm_clk_req[c] && lm_clk_ratio[c] > core_ratio[c]) ? lm_clk_ratio[c] : core_ratio[c];

    always_comb begin
      if (rst_n) begin
        a_invariant : assert (!(volt_known && core_known[c]) || exposure <= safe_fmax);
      end
    end
  end

endmodule
