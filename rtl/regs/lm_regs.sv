// Register file, timebase, shadowed configuration, counters and interrupts.

module lm_regs
  import lm_pkg::*;
  import lm_regs_pkg::*;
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

    // Timebase and configuration
    output logic                          regs_units_tick_q,
    output logic                          regs_units_applied_q,
    output logic            [STAMP_W-1:0] regs_units_stamp_q,
    output lm_ctrl_cfg_t                  regs_units_ctrl_q,
    output lm_snsif_cfg_t                 regs_snsif_cfg_q,
    output lm_snsif_cmd_t                 regs_snsif_cmd_q,
    output lm_droop_cfg_t                 regs_droop_cfg_q,
    output lm_therm_cfg_t                 regs_therm_cfg_q,
    output lm_therm_cmd_t                 regs_therm_cmd_q,
    output lm_pmeter_cfg_t                regs_pmeter_cfg_q,
    output lm_limit_cfg_t                 regs_limit_cfg_q,
    output lm_alloc_cfg_t                 regs_alloc_cfg_q,
    output lm_vfseq_cfg_t                 regs_vfseq_cfg_q,
    output lm_vfseq_table_t               regs_vfseq_table_q,
    output lm_safe_cfg_t                  regs_units_safe_cfg_q,
    output lm_didt_cfg_t                  regs_didt_cfg_q,
    output lm_didt_cmd_t                  regs_didt_cmd_q,
    output lm_agb_cfg_t                   regs_agb_cfg_q,
    output lm_safe_cmd_t                  regs_safe_cmd_q,
    output lm_valert_cfg_t                regs_valert_cfg_q,

    // Status from the units
    input lm_snsif_stat_t                                  snsif_regs_stat_q,
    input lm_droop_stat_t                                  droop_regs_stat_q,
    input logic            [NUM_CORES-1:0][THROTTLE_W-1:0] droop_regs_throttle_s3,
    input lm_therm_pub_t                                   therm_regs_pub_q,
    input logic                                            therm_regs_busy_q,
    input lm_pmeter_pub_t                                  pmeter_regs_pub_q,
    input logic                                            pmeter_regs_busy_q,
    input lm_limit_pub_t                                   limit_regs_pub_q,
    input logic                                            limit_regs_busy_q,
    input lm_alloc_pub_t                                   alloc_regs_pub_q,
    input logic                                            alloc_regs_busy_q,
    input lm_vfseq_stat_t                                  vfseq_regs_stat_q,
    input lm_vfseq_evt_t                                   vfseq_regs_evt_q,
    input logic            [NUM_RAILS-1:0]                 vfseq_regs_adopt_q,
    input lm_didt_stat_t                                   didt_regs_stat_q,
    input lm_agb_stat_t                                    agb_regs_stat_q,
    input logic                                            agb_regs_busy_q,
    input lm_safe_stat_t                                   safe_regs_stat_q,
    input lm_valert_stat_t                                 valert_regs_stat_q,
    input lm_valert_pub_t                                  valert_regs_pub_q
);

  // PARAMETER CHECK
  if (!didt_reset_legal()) begin : gen_didt_reset_error
    $fatal(1, "lm_regs: di/dt reset values fail the apply checks at this size");
  end

  lm_regs_req_t                       apb_regs_req_q;
  lm_regs_rsp_t                       regs_apb_rsp;
  lm_regs_rsp_t                       cfg_apb_rsp;
  lm_regs_rsp_t                       stat_apb_rsp;
  lm_regs_rsp_t                       count_apb_rsp;
  lm_regs_rsp_t                       safe_apb_rsp;
  logic                               apb_regs_write_try;
  logic                               apb_regs_read_try;
  logic                               apb_regs_write_q;
  logic         [        CYCLE_W-1:0] time_regs_cycle_q;
  logic                               time_regs_tick_q;
  logic         [        STAMP_W-1:0] time_regs_stamp_q;
  lm_regs_cfg_t                       cfg_units_active_q;
  logic                               cfg_units_applied_q;
  logic                               cfg_count_apply_done;
  logic                               cfg_count_apply_reject;
  logic         [NUM_TIMED_UNITS-1:0] units_regs_busy_q;
  logic                               started_q;
  logic                               gate_reload;

  // APB SLAVE
  lm_regs_apb u_apb (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_paddr         (apb_paddr),
      .apb_psel          (apb_psel),
      .apb_pwrite        (apb_pwrite),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .apb_regs_req_q    (apb_regs_req_q),
      .regs_apb_rsp      (regs_apb_rsp),
      .apb_regs_write_try(apb_regs_write_try),
      .apb_regs_read_try (apb_regs_read_try),
      .apb_regs_write_q  (apb_regs_write_q)
  );

  // Merged group responses
  assign regs_apb_rsp.hit = cfg_apb_rsp.hit || stat_apb_rsp.hit || count_apb_rsp.hit
      || safe_apb_rsp.hit;
  assign regs_apb_rsp.writable = (cfg_apb_rsp.hit && cfg_apb_rsp.writable)
      || (stat_apb_rsp.hit && stat_apb_rsp.writable)
      || (count_apb_rsp.hit && count_apb_rsp.writable)
      || (safe_apb_rsp.hit && safe_apb_rsp.writable);
  assign regs_apb_rsp.rdata = cfg_apb_rsp.rdata | stat_apb_rsp.rdata | count_apb_rsp.rdata
      | safe_apb_rsp.rdata;

  // CLOCK GATE RELOAD
  // The clock gates of the register file are open during reset and in the
  // first cycle after it, so the gated flops also see the reset on a clock
  // edge, which a reset low from time zero needs in simulation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assign gate_reload = !started_q;

  // TIMEBASE
  lm_regs_time u_time (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_time_interval_q(cfg_units_active_q.ctrl.interval_cycles),
      .time_regs_cycle_q  (time_regs_cycle_q),
      .time_regs_tick_q   (time_regs_tick_q),
      .time_regs_stamp_q  (time_regs_stamp_q)
  );

  // CONFIGURATION
  lm_regs_cfg u_cfg (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .test_mode             (test_mode),
      .gate_reload           (gate_reload),
      .apb_regs_req_q        (apb_regs_req_q),
      .apb_regs_write_try    (apb_regs_write_try),
      .apb_regs_write_q      (apb_regs_write_q),
      .time_regs_tick_q      (time_regs_tick_q),
      .vfseq_regs_adopt_q    (vfseq_regs_adopt_q),
      .cfg_apb_rsp           (cfg_apb_rsp),
      .cfg_units_active_q    (cfg_units_active_q),
      .cfg_vfseq_table_q     (regs_vfseq_table_q),
      .cfg_units_applied_q   (cfg_units_applied_q),
      .cfg_count_apply_done  (cfg_count_apply_done),
      .cfg_count_apply_reject(cfg_count_apply_reject),
      .cfg_snsif_cmd_q       (regs_snsif_cmd_q),
      .cfg_therm_cmd_q       (regs_therm_cmd_q),
      .cfg_didt_cmd_q        (regs_didt_cmd_q)
  );

  // STATUS
  lm_regs_stat u_stat (
      .apb_regs_addr_q      (apb_regs_req_q.addr),
      .time_regs_cycle_q    (time_regs_cycle_q),
      .time_regs_stamp_q    (time_regs_stamp_q),
      .snsif_regs_stat_q    (snsif_regs_stat_q),
      .droop_regs_stat_q    (droop_regs_stat_q),
      .therm_regs_pub_q     (therm_regs_pub_q),
      .pmeter_regs_pub_q    (pmeter_regs_pub_q),
      .limit_regs_pub_q     (limit_regs_pub_q),
      .alloc_regs_pub_q     (alloc_regs_pub_q),
      .vfseq_regs_stat_q    (vfseq_regs_stat_q),
      .didt_regs_stat_q     (didt_regs_stat_q),
      .agb_regs_stat_q      (agb_regs_stat_q),
      .valert_regs_stat_q   (valert_regs_stat_q),
      .valert_regs_ceiling_q(valert_regs_pub_q.ceiling),
      .stat_apb_rsp         (stat_apb_rsp)
  );

  // SUPERVISION
  lm_regs_safe u_safe (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_regs_addr_q (apb_regs_req_q.addr),
      .apb_regs_wdata_q(apb_regs_req_q.wdata[SAFE_CLR_W-1:0]),
      .apb_regs_write_q(apb_regs_write_q),
      .safe_regs_stat_q(safe_regs_stat_q),
      .safe_apb_rsp    (safe_apb_rsp),
      .regs_safe_cmd_q (regs_safe_cmd_q)
  );

  // COUNTERS AND INTERRUPTS
  assign units_regs_busy_q = {
    alloc_regs_busy_q, limit_regs_busy_q, pmeter_regs_busy_q, therm_regs_busy_q
  };

  lm_regs_count u_count (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .test_mode               (test_mode),
      .gate_reload             (gate_reload),
      .apb_regs_addr_q         (apb_regs_req_q.addr),
      .apb_regs_wdata_q        (apb_regs_req_q.wdata[NUM_IRQ-1:0]),
      .apb_regs_read_try       (apb_regs_read_try),
      .apb_regs_write_q        (apb_regs_write_q),
      .time_regs_tick_q        (time_regs_tick_q),
      .time_regs_cycle_q       (time_regs_cycle_q),
      .cfg_count_apply_done    (cfg_count_apply_done),
      .cfg_count_apply_reject  (cfg_count_apply_reject),
      .droop_regs_throttle_s3  (droop_regs_throttle_s3),
      .units_regs_busy_q       (units_regs_busy_q),
      .snsif_regs_bad_q        (snsif_regs_stat_q.bad),
      .snsif_regs_blind_q      (snsif_regs_stat_q.blind),
      .therm_regs_warn_q       (therm_regs_pub_q.warn),
      .therm_regs_high_q       (therm_regs_pub_q.high),
      .therm_regs_crit_q       (therm_regs_pub_q.crit),
      .therm_regs_fault_q      (therm_regs_pub_q.fault),
      .pmeter_regs_rail_power_q(pmeter_regs_pub_q.rail_power),
      .pmeter_regs_pkg_power_q (pmeter_regs_pub_q.pkg_power),
      .pmeter_regs_tel_stale_q (pmeter_regs_pub_q.tel_stale),
      .didt_regs_violation_q   (didt_regs_stat_q.violation),
      .alloc_regs_infeasible_q (alloc_regs_pub_q.infeasible),
      .vfseq_regs_evt_q        (vfseq_regs_evt_q),
      .safe_regs_raise_q       (safe_regs_stat_q.raise),
      .safe_regs_log_count_q   (safe_regs_stat_q.log_count),
      .safe_regs_log_drop_q    (safe_regs_stat_q.log_drop),
      .safe_regs_failsafe_q    (safe_regs_stat_q.core_failsafe),
      .valert_regs_trip_q      (valert_regs_stat_q.trip_pulse),
      .count_apb_rsp           (count_apb_rsp),
      .lm_irq                  (lm_irq)
  );

  // OUTPUTS
  assign regs_units_tick_q     = time_regs_tick_q;
  assign regs_units_applied_q  = cfg_units_applied_q;
  assign regs_units_stamp_q    = time_regs_stamp_q;
  assign regs_units_ctrl_q     = cfg_units_active_q.ctrl;
  assign regs_snsif_cfg_q      = cfg_units_active_q.snsif;
  assign regs_droop_cfg_q      = cfg_units_active_q.droop;
  assign regs_therm_cfg_q      = cfg_units_active_q.therm;
  assign regs_pmeter_cfg_q     = cfg_units_active_q.pmeter;
  assign regs_limit_cfg_q      = cfg_units_active_q.limit;
  assign regs_alloc_cfg_q      = cfg_units_active_q.alloc;
  assign regs_vfseq_cfg_q      = cfg_units_active_q.vfseq;
  assign regs_units_safe_cfg_q = cfg_units_active_q.safe;
  assign regs_didt_cfg_q       = cfg_units_active_q.didt;
  assign regs_agb_cfg_q        = cfg_units_active_q.agb;
  assign regs_valert_cfg_q     = cfg_units_active_q.valert;

endmodule
