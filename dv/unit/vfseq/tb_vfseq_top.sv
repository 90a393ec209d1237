// Flat-port wrapper of lm_vfseq for the C++ unit testbench.

module tb_vfseq_top
  import lm_pkg::*;
(
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  logic                                          tick,
  input  logic                                          en_block,
  input  logic                                          en_vfseq,
  input  logic                                          en_alloc,
  input  logic [NUM_RAILS-1:0][VF_POINTS-1:0][RATIO_W-1:0] vf_ratio,
  input  logic [NUM_RAILS-1:0][VF_POINTS-1:0][VCODE_W-1:0] vf_vcode,
  input  logic [NUM_RAILS-1:0][VF_POINTS-1:0][RATIO_W-1:0] shadow_ratio,
  input  logic [NUM_RAILS-1:0][VF_POINTS-1:0][VCODE_W-1:0] shadow_vcode,
  input  logic [NUM_RAILS-1:0]                          shadow_pending,
  input  logic [NUM_RAILS-1:0][VCODE_W-1:0]             guardband,
  input  logic [VCODE_W-1:0]                            vmin,
  input  logic [VCODE_W-1:0]                            vmax,
  input  logic [VCODE_W-1:0]                            boot_vcode,
  input  logic [SLEW_W-1:0]                             slew,
  input  logic [CYCLE_W-1:0]                            slew_step,
  input  logic [CYCLE_W-1:0]                            vr_timeout,
  input  logic [CYCLE_W-1:0]                            clk_timeout,
  input  logic [3:0]                                    vmean_log2,
  input  logic [CYCLE_W-1:0]                            vmean_spacing,
  input  logic [CYCLE_W-1:0]                            incr_spacing,
  input  logic [RATIO_W-1:0]                            incr_step,
  input  logic [RATIO_W-1:0]                            failsafe_ratio,
  input  logic [VCODE_W-1:0]                            failsafe_vcode,
  input  logic [NUM_CORES-1:0][RATIO_W-1:0]             target,
  input  logic [NUM_RAILS-1:0][OFFSET_W-1:0]            agb_offset,
  input  logic [NUM_RAILS-1:0][OFFSET_W-1:0]            fuse_offset,
  input  logic [NUM_RAILS-1:0][OFFSET_W-1:0]            agb_max,
  input  logic [NUM_CORES-1:0]                          therm_force,
  input  logic [NUM_CORES-1:0]                          safe_force,
  input  logic [NUM_RAILS-1:0]                          safe_rail,
  input  logic [NUM_RAILS-1:0]                          droop,
  input  logic [NUM_RAILS-1:0]                          alert_hold,
  input  logic [NUM_RAILS-1:0][VCODE_W-1:0]             snsif_need,
  input  logic [NUM_CORES-1:0]                          clk_ack,
  input  logic [NUM_RAILS-1:0]                          vr_ack,
  output logic [NUM_CORES-1:0][RATIO_W-1:0]             clk_ratio,
  output logic [NUM_CORES-1:0]                          clk_req,
  output logic [NUM_RAILS-1:0][VCODE_W-1:0]             vr_code,
  output logic [NUM_RAILS-1:0][SLEW_W-1:0]              vr_slew,
  output logic [NUM_RAILS-1:0]                          vr_req,
  output logic [NUM_RAILS-1:0][VMODEL_W-1:0]            vmodel,
  output logic [NUM_RAILS-1:0]                          vmodel_valid,
  output logic [NUM_RAILS-1:0][VCODE_W-1:0]             need,
  output logic [NUM_RAILS-1:0][VMODEL_W-1:0]            vmean,
  output logic                                          droop_ready,
  output logic [NUM_CORES-1:0][RATIO_W-1:0]             stat_ratio,
  output logic [NUM_CORES-1:0]                          stat_clk_fault,
  output logic [NUM_RAILS-1:0]                          stat_vr_fault,
  output logic [NUM_RAILS-1:0]                          stat_table_pending,
  output logic [NUM_RAILS-1:0][VCODE_W-1:0]             stat_vcode_ack,
  output logic                                          stat_boot_done,
  output logic [NUM_RAILS-1:0]                          evt_vr_timeout,
  output logic [NUM_CORES-1:0]                          evt_clk_timeout,
  output logic [NUM_RAILS-1:0]                          evt_vr_unexpected,
  output logic [NUM_CORES-1:0]                          evt_clk_unexpected,
  output logic [NUM_RAILS-1:0]                          adopt
);

  lm_ctrl_cfg_t   ctrl;
  lm_vfseq_cfg_t  cfg;
  lm_safe_cfg_t   safe_cfg;
  lm_alloc_pub_t  alloc_pub;
  lm_vfseq_stat_t stat;
  lm_vfseq_evt_t  evt;
  lm_vfseq_table_t tables;

  logic [NUM_RAILS-1:0]              unit_vr_fault;
  logic [NUM_CORES-1:0]              unit_clk_fault;
  logic [NUM_RAILS-1:0]              unit_vr_busy;
  logic [NUM_RAILS-1:0][VCODE_W-1:0] unit_vr_code;

  always_comb begin
    ctrl          = '0;
    ctrl.en_block = en_block;
    ctrl.en_vfseq = en_vfseq;
    ctrl.en_alloc = en_alloc;
    ctrl.interval_cycles = CYCLE_W'(INTERVAL_CYCLES_RESET);

    cfg               = '0;
    cfg.guardband     = guardband;
    cfg.vmin          = vmin;
    cfg.vmax          = vmax;
    cfg.boot_vcode    = boot_vcode;
    cfg.slew          = slew;
    cfg.slew_step     = slew_step;
    cfg.vr_timeout    = vr_timeout;
    cfg.clk_timeout   = clk_timeout;
    cfg.vmean_log2    = vmean_log2;
    cfg.vmean_spacing = vmean_spacing;
    cfg.incr_spacing  = incr_spacing;
    cfg.incr_step     = incr_step;

    safe_cfg                = '0;
    safe_cfg.failsafe_ratio = failsafe_ratio;
    safe_cfg.failsafe_vcode = failsafe_vcode;

    alloc_pub        = '0;
    alloc_pub.target = target;

    tables                 = '0;
    tables.active.vf_ratio = vf_ratio;
    tables.active.vf_vcode = vf_vcode;
    tables.shadow.vf_ratio = shadow_ratio;
    tables.shadow.vf_vcode = shadow_vcode;
    tables.pending         = shadow_pending;
  end

  lm_vfseq u_dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_units_tick_q       (tick),
    .regs_units_ctrl_q       (ctrl),
    .regs_vfseq_cfg_q        (cfg),
    .regs_vfseq_table_q      (tables),
    .regs_units_safe_cfg_q   (safe_cfg),
    .alloc_vfseq_pub_q       (alloc_pub),
    .agb_vfseq_offset_q      (agb_offset),
    .fuse_lm_vf_offset       (fuse_offset),
    .fuse_lm_agb_max         (agb_max),
    .therm_vfseq_force_q     (therm_force),
    .safe_vfseq_force_q      (safe_force),
    .safe_vfseq_rail_q       (safe_rail),
    .droop_units_rail_droop_q(droop),
    .valert_vfseq_hold_q     (alert_hold),
    .snsif_vfseq_need_q      (snsif_need),
    .lm_clk_ratio            (clk_ratio),
    .lm_clk_req              (clk_req),
    .clk_lm_ack              (clk_ack),
    .lm_vr_code              (vr_code),
    .lm_vr_slew              (vr_slew),
    .lm_vr_req               (vr_req),
    .vr_lm_ack               (vr_ack),
    .vfseq_snsif_vmodel_q    (vmodel),
    .vfseq_snsif_valid_q     (vmodel_valid),
    .vfseq_snsif_need_q      (need),
    .vfseq_pmeter_vmean_q    (vmean),
    .vfseq_droop_ready_q     (droop_ready),
    .vfseq_regs_stat_q       (stat),
    .vfseq_units_vr_fault_q  (unit_vr_fault),
    .vfseq_safe_clk_fault_q  (unit_clk_fault),
    .vfseq_snsif_busy        (unit_vr_busy),
    .vfseq_snsif_req_q       (unit_vr_code),
    .vfseq_units_evt_q       (evt),
    .vfseq_regs_adopt_q      (adopt)
  );

  assign stat_ratio         = stat.ratio;
  assign stat_clk_fault     = stat.clk_fault;
  assign stat_vr_fault      = stat.vr_fault;
  assign stat_table_pending = stat.table_pending;
  assign stat_vcode_ack     = stat.vcode_ack;
  assign stat_boot_done     = stat.boot_done;
  assign evt_vr_timeout     = evt.vr_timeout;
  assign evt_clk_timeout    = evt.clk_timeout;
  assign evt_vr_unexpected  = evt.vr_unexpected_ack;
  assign evt_clk_unexpected = evt.clk_unexpected_ack;

endmodule
