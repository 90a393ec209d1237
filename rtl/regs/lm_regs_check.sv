// Legality checks of the shadow configuration, evaluated ahead of the apply.

module lm_regs_check
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             cfg_check_en,
    input  lm_regs_cfg_t     cfg_check_view,
    output logic             check_cfg_ok_q,
    output lm_check_result_t check_cfg_result_q
);

  localparam int unsigned TABLE_ENTRIES = NUM_RAILS * VF_POINTS;
  localparam int unsigned VMEAN_W = CYCLE_W + 15;
  localparam logic [GAIN_W-1:0] GAIN_INIT_MIN = 16'h2000;
  localparam logic [GAIN_W-1:0] GAIN_INIT_MAX = 16'h7FFF;
  localparam int unsigned SUST_SHIFT_MAX = 20;
  localparam int unsigned BURST_SHIFT_MAX = 12;
  localparam int unsigned NUM_CHECKS = 19;

  lm_regs_cfg_t                         cfg;
  logic                                 fail_interval;
  logic                                 fail_vote;
  logic                                 fail_sns_range;
  logic             [   NUM_LEVELS-1:0] fail_margin_rel;
  logic                                 fail_margin_order;
  logic                                 fail_droop_l1;
  logic                                 fail_droop_order;
  logic                                 fail_warn_hyst;
  logic                                 fail_high_hyst;
  logic                                 fail_crit_hyst;
  logic                                 fail_trip_order;
  logic                                 fail_therm_range;
  logic             [    NUM_RAILS-1:0] fail_gain_init;
  logic                                 fail_sust_shift;
  logic                                 fail_burst_shift;
  logic                                 fail_boot;
  logic             [TABLE_ENTRIES-1:0] fail_table;
  logic             [      VMEAN_W-1:0] vmean_span;
  logic                                 fail_vmean;
  logic                                 fail_safe_vcode;
  logic             [CHECK_INDEX_W-1:0] margin_index;
  logic                                 gain_found;
  logic                                 table_found;
  logic             [CHECK_INDEX_W-1:0] gain_index;
  logic             [CHECK_INDEX_W-1:0] table_index;
  lm_check_result_t                     result;
  logic             [   NUM_CHECKS-1:0] fail_check;
  logic                                 check_found;
  logic             [      CHECK_W-1:0] check_number;

  assign cfg            = cfg_check_view;

  // CONTROL AND SENSOR CHECKS
  assign fail_interval  = cfg.ctrl.interval_cycles < CYCLE_W'(INTERVAL_CYCLES_MIN);
  assign fail_vote      = cfg.snsif.vote == '0;
  assign fail_sns_range = cfg.snsif.range_lo >= cfg.snsif.range_hi;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
      fail_margin_rel[l] = cfg.snsif.margin_rel[l] < cfg.snsif.margin_set[l];
    end
  end

  assign fail_margin_order = cfg.snsif.margin_set[0] < cfg.snsif.margin_set[1];

  // DROOP AND THERMAL CHECKS
  assign fail_droop_l1 = cfg.droop.throttle_l1 == '0;
  assign fail_droop_order = cfg.droop.throttle_l2 < cfg.droop.throttle_l1;
  assign fail_warn_hyst = cfg.therm.warn_clr > cfg.therm.warn_set;
  assign fail_high_hyst = cfg.therm.high_clr > cfg.therm.high_set;
  assign fail_crit_hyst = cfg.therm.crit_clr > cfg.therm.crit_set;
  assign fail_trip_order  = (cfg.therm.warn_set > cfg.therm.high_set)
      || (cfg.therm.high_set > cfg.therm.crit_set);
  assign fail_therm_range = cfg.therm.range_lo >= cfg.therm.range_hi;

  // METER AND LIMIT CHECKS
  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      fail_gain_init[r] = (cfg.pmeter.gain_init[r] < GAIN_INIT_MIN)
          || (cfg.pmeter.gain_init[r] > GAIN_INIT_MAX);
    end
  end

  assign fail_sust_shift = cfg.limit.sust_shift > 5'(SUST_SHIFT_MAX);
  assign fail_burst_shift = cfg.limit.burst_shift > 4'(BURST_SHIFT_MAX);

  // SEQUENCER AND FAIL-SAFE CHECKS
  assign fail_boot = (cfg.vfseq.boot_vcode < cfg.vfseq.vmin)
      || (cfg.vfseq.boot_vcode > cfg.vfseq.vmax);

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      fail_table[r*VF_POINTS] = 1'b0;
      for (int unsigned p = 1; p < VF_POINTS; p++) begin
        fail_table[r*VF_POINTS+p] = (cfg.vfseq.vf_ratio[r][p] < cfg.vfseq.vf_ratio[r][p-1])
            || (cfg.vfseq.vf_vcode[r][p] < cfg.vfseq.vf_vcode[r][p-1]);
      end
    end
  end

  assign vmean_span = VMEAN_W'(cfg.vfseq.vmean_spacing) << cfg.vfseq.vmean_log2;
  assign fail_vmean = (cfg.vfseq.vmean_spacing == '0)
      || (vmean_span > VMEAN_W'(cfg.ctrl.interval_cycles));

  assign fail_safe_vcode = (cfg.safe.failsafe_vcode < cfg.vfseq.vmin)
      || (cfg.safe.failsafe_vcode > cfg.vfseq.vmax);

  // FIRST FAILING ELEMENT
  assign margin_index = fail_margin_rel[0] ? '0 : CHECK_INDEX_W'(1);

  // First failing rail
  lm_first_set #(
      .WIDTH  (NUM_RAILS),
      .INDEX_W(CHECK_INDEX_W)
  ) u_gain_first (
      .bits (fail_gain_init),
      .found(gain_found),
      .index(gain_index)
  );

  // First failing table point
  lm_first_set #(
      .WIDTH  (TABLE_ENTRIES),
      .INDEX_W(CHECK_INDEX_W)
  ) u_table_first (
      .bits (fail_table),
      .found(table_found),
      .index(table_index)
  );

  // FIRST FAILING CHECK
  // Bit k-1 stands for check k, so the lowest set bit names the first failing check.
  assign fail_check = {
    fail_safe_vcode,
    fail_vmean,
    table_found,
    fail_boot,
    fail_burst_shift,
    fail_sust_shift,
    gain_found,
    fail_therm_range,
    fail_trip_order,
    fail_crit_hyst,
    fail_high_hyst,
    fail_warn_hyst,
    fail_droop_order,
    fail_droop_l1,
    fail_margin_order,
    |fail_margin_rel,
    fail_sns_range,
    fail_vote,
    fail_interval
  };

  // First failing check
  lm_first_set #(
      .WIDTH  (NUM_CHECKS),
      .INDEX_W(CHECK_W)
  ) u_check_first (
      .bits (fail_check),
      .found(check_found),
      .index(check_number)
  );

  always_comb begin
    result.check = check_found ? lm_check_e'(check_number + CHECK_W'(1'b1)) : CHECK_NONE;
    result.index = '0;
    if (result.check == CHECK_SNS_MARGIN_REL) begin
      result.index = margin_index;
    end
    if (result.check == CHECK_PM_GAIN_INIT) begin
      result.index = gain_index;
    end
    if (result.check == CHECK_VF_TABLE) begin
      result.index = table_index;
    end
  end

  // RESULT REGISTER
  // The view already holds the write that completes next cycle, so the
  // result is ready in every cycle in which an apply can happen.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_cfg_ok_q     <= 1'b1;
      check_cfg_result_q <= '{check: CHECK_NONE, index: '0};
    end else if (cfg_check_en) begin
      check_cfg_ok_q     <= result.check == CHECK_NONE;
      check_cfg_result_q <= result;
    end
  end

endmodule
