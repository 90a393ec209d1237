// Droop-response and power-capping controller, top level.

module lm_top
  import lm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    // APB4 slave
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,
    output logic                    lm_irq,

    // Droop sensors
    input logic [NUM_CORES-1:0][SENSOR_W-1:0] sns_lm_code,

    // Cores
    output logic [  NUM_CORES-1:0][THROTTLE_W-1:0] lm_core_throttle,
    output logic [  NUM_CORES-1:0]                 lm_core_stretch,
    input  logic [  NUM_CORES-1:0][  NUM_WAKE-1:0] core_lm_wake_req,
    output logic [  NUM_CORES-1:0][  NUM_WAKE-1:0] lm_core_wake_gnt,
    output logic                                   lm_core_act_snap,
    output logic [EVENT_IDX_W-1:0]                 lm_core_act_idx,
    input  logic [  NUM_CORES-1:0][     ACT_W-1:0] core_lm_act_count,

    // Clock generators
    output logic [NUM_CORES-1:0][RATIO_W-1:0] lm_clk_ratio,
    output logic [NUM_CORES-1:0]              lm_clk_req,
    input  logic [NUM_CORES-1:0]              clk_lm_ack,

    // Thermal sensors
    input logic [NUM_CORES-1:0][THERM_W-1:0] therm_lm_code,

    // Regulators
    output logic [NUM_RAILS-1:0][VCODE_W-1:0] lm_vr_code,
    output logic [NUM_RAILS-1:0][ SLEW_W-1:0] lm_vr_slew,
    output logic [NUM_RAILS-1:0]              lm_vr_req,
    input  logic [NUM_RAILS-1:0]              vr_lm_ack,
    input  logic [NUM_RAILS-1:0]              vr_lm_tel_valid,
    input  logic [NUM_RAILS-1:0][  TEL_W-1:0] vr_lm_tel_volt,
    input  logic [NUM_RAILS-1:0][  TEL_W-1:0] vr_lm_tel_curr,
    input  logic [NUM_RAILS-1:0]              vr_lm_alert,

    // Fuses
    input logic [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_lm_vf_offset,
    input logic [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_lm_agb_min,
    input logic [NUM_RAILS-1:0][OFFSET_W-1:0] fuse_lm_agb_max
);

  // PARAMETER CHECK
  if (!params_legal()) begin : gen_param_error
    $fatal(1, "lm_top: size parameters outside their legal range");
  end

  // RESET
  logic rst_sync_n;

  lm_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .test_mode (test_mode),
      .rst_sync_n(rst_sync_n)
  );

  // UNIT BOUNDARY
  logic                                            regs_units_tick_q;
  logic                                            regs_units_applied_q;
  logic            [  STAMP_W-1:0]                 regs_units_stamp_q;
  lm_ctrl_cfg_t                                    regs_units_ctrl_q;
  lm_snsif_cfg_t                                   regs_snsif_cfg_q;
  lm_snsif_cmd_t                                   regs_snsif_cmd_q;
  lm_droop_cfg_t                                   regs_droop_cfg_q;
  lm_therm_cfg_t                                   regs_therm_cfg_q;
  lm_therm_cmd_t                                   regs_therm_cmd_q;
  lm_pmeter_cfg_t                                  regs_pmeter_cfg_q;
  lm_limit_cfg_t                                   regs_limit_cfg_q;
  lm_alloc_cfg_t                                   regs_alloc_cfg_q;
  lm_vfseq_cfg_t                                   regs_vfseq_cfg_q;
  lm_vfseq_table_t                                 regs_vfseq_table_q;
  lm_safe_cfg_t                                    regs_units_safe_cfg_q;
  lm_valert_cfg_t                                  regs_valert_cfg_q;
  logic            [NUM_RAILS-1:0][   RATIO_W-1:0] regs_valert_lo_q;  // lowest ratio of each table

  logic            [NUM_CORES-1:0][NUM_LEVELS-1:0] snsif_droop_set_s1;
  logic            [NUM_CORES-1:0][NUM_LEVELS-1:0] snsif_droop_hold_s1;
  logic            [NUM_RAILS-1:0][NUM_LEVELS-1:0] snsif_droop_rail_set_s1;
  logic            [NUM_RAILS-1:0][NUM_LEVELS-1:0] snsif_droop_rail_hold_s1;
  logic                                            snsif_droop_ready_q;
  logic            [NUM_RAILS-1:0][   VCODE_W-1:0] snsif_vfseq_need_q;
  lm_snsif_stat_t                                  snsif_regs_stat_q;
  logic            [NUM_RAILS-1:0]                 snsif_agb_timeout_q;
  logic            [NUM_RAILS-1:0]                 snsif_agb_droop_q;

  logic            [NUM_RAILS-1:0]                 droop_units_rail_droop_q;
  logic            [NUM_RAILS-1:0]                 droop_agb_mitig_q;
  logic            [NUM_RAILS-1:0]                 droop_agb_stretch_q;
  lm_droop_stat_t                                  droop_regs_stat_q;

  lm_therm_pub_t                                   therm_units_pub_q;
  logic            [NUM_CORES-1:0][THROTTLE_W-1:0] therm_droop_level_q;
  logic            [NUM_CORES-1:0]                 therm_vfseq_force_q;
  logic                                            therm_regs_busy_q;

  lm_pmeter_pub_t                                  pmeter_units_pub_q;
  logic                                            pmeter_regs_busy_q;

  lm_limit_pub_t                                   limit_units_pub_q;
  logic                                            limit_regs_busy_q;

  lm_alloc_pub_t                                   alloc_units_pub_q;
  logic                                            alloc_regs_busy_q;

  logic            [NUM_RAILS-1:0][  VMODEL_W-1:0] vfseq_snsif_vmodel_q;
  logic            [NUM_RAILS-1:0]                 vfseq_snsif_valid_q;
  logic            [NUM_RAILS-1:0][   VCODE_W-1:0] vfseq_snsif_need_q;
  logic            [NUM_RAILS-1:0][  VMODEL_W-1:0] vfseq_pmeter_vmean_q;
  logic                                            vfseq_droop_ready_q;
  lm_vfseq_stat_t                                  vfseq_regs_stat_q;
  logic            [NUM_RAILS-1:0]                 vfseq_units_vr_fault_q;
  logic            [NUM_CORES-1:0]                 vfseq_safe_clk_fault_q;
  logic            [NUM_RAILS-1:0]                 vfseq_snsif_busy;
  logic            [NUM_RAILS-1:0][   VCODE_W-1:0] vfseq_snsif_req_q;
  lm_vfseq_evt_t                                   vfseq_units_evt_q;
  logic            [NUM_RAILS-1:0]                 vfseq_regs_adopt_q;

  lm_didt_cfg_t                                    regs_didt_cfg_q;
  lm_didt_cmd_t                                    regs_didt_cmd_q;
  lm_agb_cfg_t                                     regs_agb_cfg_q;
  lm_didt_stat_t                                   didt_regs_stat_q;
  lm_agb_stat_t                                    agb_regs_stat_q;
  logic                                            agb_regs_busy_q;

  logic            [NUM_RAILS-1:0][  OFFSET_W-1:0] agb_vfseq_offset_q;
  logic            [NUM_CORES-1:0][THROTTLE_W-1:0] safe_droop_level_q;
  logic            [NUM_CORES-1:0]                 safe_vfseq_force_q;
  logic            [NUM_RAILS-1:0]                 safe_agb_hold_q;
  logic            [NUM_RAILS-1:0]                 didt_safe_violation_q;
  logic            [NUM_RAILS-1:0]                 safe_vfseq_rail_q;
  lm_safe_stat_t                                   safe_regs_stat_q;
  lm_safe_cmd_t                                    regs_safe_cmd_q;

  logic            [NUM_RAILS-1:0][THROTTLE_W-1:0] valert_droop_level_q;
  logic            [NUM_RAILS-1:0]                 valert_vfseq_hold_q;
  lm_valert_pub_t                                  valert_units_pub_q;
  logic            [NUM_RAILS-1:0]                 valert_safe_stuck_q;
  logic            [NUM_RAILS-1:0]                 valert_safe_handoff_q;
  lm_valert_stat_t                                 valert_regs_stat_q;

  // REGISTER FILE
  lm_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .test_mode             (test_mode),
      .apb_paddr             (apb_paddr),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_prdata            (apb_prdata),
      .apb_pready            (apb_pready),
      .apb_pslverr           (apb_pslverr),
      .lm_irq                (lm_irq),
      .regs_units_tick_q     (regs_units_tick_q),
      .regs_units_applied_q  (regs_units_applied_q),
      .regs_units_stamp_q    (regs_units_stamp_q),
      .regs_units_ctrl_q     (regs_units_ctrl_q),
      .regs_snsif_cfg_q      (regs_snsif_cfg_q),
      .regs_snsif_cmd_q      (regs_snsif_cmd_q),
      .regs_droop_cfg_q      (regs_droop_cfg_q),
      .regs_therm_cfg_q      (regs_therm_cfg_q),
      .regs_therm_cmd_q      (regs_therm_cmd_q),
      .regs_pmeter_cfg_q     (regs_pmeter_cfg_q),
      .regs_limit_cfg_q      (regs_limit_cfg_q),
      .regs_alloc_cfg_q      (regs_alloc_cfg_q),
      .regs_vfseq_cfg_q      (regs_vfseq_cfg_q),
      .regs_vfseq_table_q    (regs_vfseq_table_q),
      .regs_units_safe_cfg_q (regs_units_safe_cfg_q),
      .regs_didt_cfg_q       (regs_didt_cfg_q),
      .regs_didt_cmd_q       (regs_didt_cmd_q),
      .regs_agb_cfg_q        (regs_agb_cfg_q),
      .regs_safe_cmd_q       (regs_safe_cmd_q),
      .regs_valert_cfg_q     (regs_valert_cfg_q),
      .snsif_regs_stat_q     (snsif_regs_stat_q),
      .droop_regs_stat_q     (droop_regs_stat_q),
      .droop_regs_throttle_s3(lm_core_throttle),
      .therm_regs_pub_q      (therm_units_pub_q),
      .therm_regs_busy_q     (therm_regs_busy_q),
      .pmeter_regs_pub_q     (pmeter_units_pub_q),
      .pmeter_regs_busy_q    (pmeter_regs_busy_q),
      .limit_regs_pub_q      (limit_units_pub_q),
      .limit_regs_busy_q     (limit_regs_busy_q),
      .alloc_regs_pub_q      (alloc_units_pub_q),
      .alloc_regs_busy_q     (alloc_regs_busy_q),
      .vfseq_regs_stat_q     (vfseq_regs_stat_q),
      .vfseq_regs_evt_q      (vfseq_units_evt_q),
      .vfseq_regs_adopt_q    (vfseq_regs_adopt_q),
      .didt_regs_stat_q      (didt_regs_stat_q),
      .agb_regs_stat_q       (agb_regs_stat_q),
      .agb_regs_busy_q       (agb_regs_busy_q),
      .safe_regs_stat_q      (safe_regs_stat_q),
      .valert_regs_stat_q    (valert_regs_stat_q),
      .valert_regs_pub_q     (valert_units_pub_q)
  );

  // SENSOR INTAKE
  lm_snsif u_snsif (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .test_mode               (test_mode),
      .sns_lm_code             (sns_lm_code),
      .regs_units_ctrl_q       (regs_units_ctrl_q),
      .regs_units_tick_q       (regs_units_tick_q),
      .regs_snsif_cfg_q        (regs_snsif_cfg_q),
      .regs_snsif_cmd_q        (regs_snsif_cmd_q),
      .vfseq_snsif_vmodel_q    (vfseq_snsif_vmodel_q),
      .vfseq_snsif_valid_q     (vfseq_snsif_valid_q),
      .vfseq_snsif_need_q      (vfseq_snsif_need_q),
      .pmeter_snsif_pub_q      (pmeter_units_pub_q),
      .pmeter_snsif_busy_q     (pmeter_regs_busy_q),
      .vfseq_snsif_vmean_q     (vfseq_pmeter_vmean_q),
      .vfseq_snsif_fault_q     (vfseq_units_vr_fault_q),
      .vfseq_snsif_busy        (vfseq_snsif_busy),
      .vfseq_snsif_req_q       (vfseq_snsif_req_q),
      .snsif_droop_set_s1      (snsif_droop_set_s1),
      .snsif_droop_hold_s1     (snsif_droop_hold_s1),
      .snsif_droop_rail_set_s1 (snsif_droop_rail_set_s1),
      .snsif_droop_rail_hold_s1(snsif_droop_rail_hold_s1),
      .snsif_droop_ready_q     (snsif_droop_ready_q),
      .snsif_vfseq_need_q      (snsif_vfseq_need_q),
      .snsif_agb_timeout_q     (snsif_agb_timeout_q),
      .snsif_agb_droop_q       (snsif_agb_droop_q),
      .snsif_regs_stat_q       (snsif_regs_stat_q)
  );

  // FAST RESPONSE
  lm_droop u_droop (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .regs_units_ctrl_q       (regs_units_ctrl_q),
      .regs_droop_cfg_q        (regs_droop_cfg_q),
      .snsif_droop_set_s1      (snsif_droop_set_s1),
      .snsif_droop_hold_s1     (snsif_droop_hold_s1),
      .snsif_droop_rail_set_s1 (snsif_droop_rail_set_s1),
      .snsif_droop_rail_hold_s1(snsif_droop_rail_hold_s1),
      .snsif_droop_ready_q     (snsif_droop_ready_q),
      .vfseq_droop_ready_q     (vfseq_droop_ready_q),
      .therm_droop_level_q     (therm_droop_level_q),
      .safe_droop_level_q      (safe_droop_level_q),
      .valert_droop_level_q    (valert_droop_level_q),
      .lm_core_stretch         (lm_core_stretch),
      .lm_core_throttle        (lm_core_throttle),
      .droop_units_rail_droop_q(droop_units_rail_droop_q),
      .droop_agb_mitig_q       (droop_agb_mitig_q),
      .droop_agb_stretch_q     (droop_agb_stretch_q),
      .droop_regs_stat_q       (droop_regs_stat_q)
  );

  // THERMAL INTAKE
  lm_therm u_therm (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .test_mode          (test_mode),
      .therm_lm_code      (therm_lm_code),
      .regs_units_tick_q  (regs_units_tick_q),
      .regs_units_ctrl_q  (regs_units_ctrl_q),
      .regs_therm_cfg_q   (regs_therm_cfg_q),
      .regs_therm_cmd_q   (regs_therm_cmd_q),
      .therm_units_pub_q  (therm_units_pub_q),
      .therm_droop_level_q(therm_droop_level_q),
      .therm_vfseq_force_q(therm_vfseq_force_q),
      .therm_regs_busy_q  (therm_regs_busy_q)
  );

  // POWER METER
  lm_pmeter u_pmeter (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .test_mode           (test_mode),
      .regs_units_tick_q   (regs_units_tick_q),
      .regs_units_ctrl_q   (regs_units_ctrl_q),
      .regs_pmeter_cfg_q   (regs_pmeter_cfg_q),
      .lm_core_act_snap    (lm_core_act_snap),
      .lm_core_act_idx     (lm_core_act_idx),
      .core_lm_act_count   (core_lm_act_count),
      .vr_lm_tel_valid     (vr_lm_tel_valid),
      .vr_lm_tel_volt      (vr_lm_tel_volt),
      .vr_lm_tel_curr      (vr_lm_tel_curr),
      .vfseq_pmeter_vmean_q(vfseq_pmeter_vmean_q),
      .therm_pmeter_pub_q  (therm_units_pub_q),
      .pmeter_units_pub_q  (pmeter_units_pub_q),
      .pmeter_regs_busy_q  (pmeter_regs_busy_q)
  );

  // LIMIT LOOPS
  lm_limit u_limit (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .test_mode            (test_mode),
      .regs_units_tick_q    (regs_units_tick_q),
      .regs_units_applied_q (regs_units_applied_q),
      .regs_units_ctrl_q    (regs_units_ctrl_q),
      .regs_limit_cfg_q     (regs_limit_cfg_q),
      .regs_units_safe_cfg_q(regs_units_safe_cfg_q),
      .pmeter_limit_pub_q   (pmeter_units_pub_q),
      .therm_limit_pub_q    (therm_units_pub_q),
      .alloc_limit_pub_q    (alloc_units_pub_q),
      .valert_limit_pub_q   (valert_units_pub_q),
      .limit_units_pub_q    (limit_units_pub_q),
      .limit_regs_busy_q    (limit_regs_busy_q)
  );

  // BUDGET ALLOCATOR
  lm_alloc u_alloc (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .test_mode        (test_mode),
      .regs_units_tick_q(regs_units_tick_q),
      .regs_units_ctrl_q(regs_units_ctrl_q),
      .regs_alloc_cfg_q (regs_alloc_cfg_q),
      .limit_alloc_pub_q(limit_units_pub_q),
      .valert_alloc_cap_q(valert_units_pub_q.cap),
      .alloc_units_pub_q(alloc_units_pub_q),
      .alloc_regs_busy_q(alloc_regs_busy_q)
  );

  // DI/DT SCHEDULER
  lm_didt u_didt (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .regs_units_ctrl_q    (regs_units_ctrl_q),
      .regs_didt_cfg_q      (regs_didt_cfg_q),
      .regs_didt_cmd_q      (regs_didt_cmd_q),
      .core_lm_wake_req     (core_lm_wake_req),
      .lm_core_wake_gnt     (lm_core_wake_gnt),
      .didt_regs_stat_q     (didt_regs_stat_q),
      .didt_safe_violation_q(didt_safe_violation_q)
  );

  // ADAPTIVE GUARDBAND
  lm_agb u_agb (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .test_mode           (test_mode),
      .regs_units_tick_q   (regs_units_tick_q),
      .regs_units_applied_q(regs_units_applied_q),
      .regs_units_ctrl_q   (regs_units_ctrl_q),
      .regs_agb_cfg_q      (regs_agb_cfg_q),
      .regs_agb_guardband_q(regs_vfseq_cfg_q.guardband),
      .fuse_lm_agb_min     (fuse_lm_agb_min),
      .fuse_lm_agb_max     (fuse_lm_agb_max),
      .droop_agb_mitig_q   (droop_agb_mitig_q),
      .droop_agb_stretch_q (droop_agb_stretch_q),
      .droop_agb_droop_q   (droop_units_rail_droop_q),
      .snsif_agb_droop_q   (snsif_agb_droop_q),
      .snsif_agb_blind_q   (snsif_regs_stat_q.blind),
      .snsif_agb_timeout_q (snsif_agb_timeout_q),
      .vfseq_agb_fault_q   (vfseq_units_vr_fault_q),
      .safe_agb_hold_q     (safe_agb_hold_q),
      .agb_vfseq_offset_q  (agb_vfseq_offset_q),
      .agb_regs_stat_q     (agb_regs_stat_q),
      .agb_regs_busy_q     (agb_regs_busy_q)
  );

  // SUPERVISOR
  lm_safe u_safe (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_units_tick_q     (regs_units_tick_q),
      .regs_units_stamp_q    (regs_units_stamp_q),
      .regs_units_ctrl_q     (regs_units_ctrl_q),
      .regs_units_safe_cfg_q (regs_units_safe_cfg_q),
      .regs_safe_cmd_q       (regs_safe_cmd_q),
      .regs_safe_sensor_off_q(regs_snsif_cfg_q.sensor_off),
      .snsif_safe_bad_q      (snsif_regs_stat_q.bad),
      .therm_safe_pub_q      (therm_units_pub_q),
      .pmeter_safe_stale_q   (pmeter_units_pub_q.tel_stale),
      .vfseq_safe_evt_q      (vfseq_units_evt_q),
      .vfseq_safe_vr_fault_q (vfseq_units_vr_fault_q),
      .vfseq_safe_clk_fault_q(vfseq_safe_clk_fault_q),
      .didt_safe_flag_q      (didt_regs_stat_q.violation),
      .valert_safe_stuck_q   (valert_safe_stuck_q),
      .valert_safe_handoff_q (valert_safe_handoff_q),
      .therm_safe_busy_q     (therm_regs_busy_q),
      .pmeter_safe_busy_q    (pmeter_regs_busy_q),
      .limit_safe_busy_q     (limit_regs_busy_q),
      .alloc_safe_busy_q     (alloc_regs_busy_q),
      .agb_safe_busy_q       (agb_regs_busy_q),
      .safe_droop_level_q    (safe_droop_level_q),
      .safe_vfseq_force_q    (safe_vfseq_force_q),
      .safe_vfseq_rail_q     (safe_vfseq_rail_q),
      .safe_agb_hold_q       (safe_agb_hold_q),
      .safe_regs_stat_q      (safe_regs_stat_q)
  );

  // REGULATOR ALERT
  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_alert_lo
    assign regs_valert_lo_q[r] = regs_vfseq_table_q.active.vf_ratio[r][0];
  end

  lm_valert u_valert (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .vr_lm_alert          (vr_lm_alert),
      .regs_units_tick_q    (regs_units_tick_q),
      .regs_units_ctrl_q    (regs_units_ctrl_q),
      .regs_valert_cfg_q    (regs_valert_cfg_q),
      .regs_valert_lo_q     (regs_valert_lo_q),
      .vfseq_valert_stat_q  (vfseq_regs_stat_q),
      .safe_valert_rail_q   (safe_vfseq_rail_q),
      .valert_droop_level_q (valert_droop_level_q),
      .valert_vfseq_hold_q  (valert_vfseq_hold_q),
      .valert_units_pub_q   (valert_units_pub_q),
      .valert_safe_stuck_q  (valert_safe_stuck_q),
      .valert_safe_handoff_q(valert_safe_handoff_q),
      .valert_regs_stat_q   (valert_regs_stat_q)
  );

  // V-F SEQUENCER
  lm_vfseq u_vfseq (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .regs_units_tick_q       (regs_units_tick_q),
      .regs_units_ctrl_q       (regs_units_ctrl_q),
      .regs_vfseq_cfg_q        (regs_vfseq_cfg_q),
      .regs_vfseq_table_q      (regs_vfseq_table_q),
      .regs_units_safe_cfg_q   (regs_units_safe_cfg_q),
      .alloc_vfseq_pub_q       (alloc_units_pub_q),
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

endmodule
