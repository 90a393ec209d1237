// Legality checks of the shadow configuration, pipelined ahead of the apply.

module lm_regs_check
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                test_mode,
    input  logic             [CHECK_STAGES-1:0] cfg_check_advance,
    input  lm_regs_cfg_t                        cfg_check_view,
    input  lm_vf_table_t                        cfg_check_table,
    output logic                                check_cfg_ok_q,
    output lm_check_result_t                    check_cfg_result_q
);

  localparam int unsigned TABLE_ENTRIES = NUM_RAILS * VF_POINTS;
  localparam int unsigned VMEAN_W = CYCLE_W + 15;
  localparam int unsigned NEED_W = TOKEN_W + 1;
  localparam int unsigned RATE_W = WAIT_W + TOKEN_W;
  localparam int unsigned HANDOFF_W = ALERT_TIMER_W + CYCLE_W;  // handoff wait in cycles
  localparam int unsigned INTERVAL_PART_W = CYCLE_W / 2;
  localparam int unsigned HANDOFF_PART_W = ALERT_TIMER_W + INTERVAL_PART_W;
  localparam logic [GAIN_W-1:0] GAIN_INIT_MIN = 16'h2000;
  localparam logic [GAIN_W-1:0] GAIN_INIT_MAX = 16'h7FFF;
  localparam int unsigned SUST_SHIFT_MAX = 20;
  localparam int unsigned BURST_SHIFT_MAX = 12;
  localparam int unsigned LOGIC_STAGES = 4;
  localparam int unsigned DELAY_STAGES = CHECK_STAGES - LOGIC_STAGES;
  localparam int unsigned GATED_STAGES = LOGIC_STAGES - 1;  // the narrow result stages keep enables

  if (CHECK_STAGES <= LOGIC_STAGES) begin : gen_stage_error
    $fatal(1, "lm_regs_check: APPLY_CHECK_CYCLES leaves no room for the check stages");
  end

  // Single-compare checks
  typedef struct packed {
    logic                  interval;
    logic                  vote;
    logic                  sns_range;
    logic [NUM_LEVELS-1:0] margin_rel;
    logic                  margin_order;
    logic                  droop_l1;
    logic                  droop_order;
    logic                  warn_hyst;
    logic                  high_hyst;
    logic                  crit_hyst;
    logic                  trip_order;
    logic                  therm_range;
    logic                  sust_shift;
    logic                  burst_shift;
    logic                  boot;
    logic                  safe_vcode;
    logic                  refill;
    logic [NUM_WAKE-1:0]   cost;
    logic                  window;
    logic                  target;
    logic                  l2_margin;
    logic                  l1_vnet;
    logic                  l1_window;
    logic                  alert_filter;
    logic                  alert_hold;
    logic                  alert_stuck;
  } lm_check_fail_t;

  typedef struct packed {
    lm_check_fail_t           fail;
    logic [NUM_RAILS-1:0]     gain_init;
    logic [TABLE_ENTRIES-1:0] table_point;
    logic [VMEAN_W-1:0]       vmean_span;
    logic                     vmean_zero;
    logic [TOKEN_W-1:0]       cost_max;
    logic                     bound_low;
    logic [WAIT_W-1:0]        bound_span;
    logic                     handoff_low;
    logic [ALERT_TIMER_W-1:0] handoff_span;
  } lm_check_compare_t;

  typedef struct packed {
    lm_check_fail_t            fail;
    logic                      gain_found;
    logic [CHECK_INDEX_W-1:0]  gain_index;
    logic                      table_found;
    logic [CHECK_INDEX_W-1:0]  table_index;
    logic                      vmean;
    logic [NEED_W-1:0]         need;
    logic [NEED_W-1:0]         capacity_slack;
    logic                      bound;
    logic [RATE_W-1:0]         rate_supply;
    logic [RATE_W-1:0]         rate_demand;
    logic                      handoff_low;
    logic [HANDOFF_PART_W-1:0] handoff_lo;
    logic [HANDOFF_PART_W-1:0] handoff_hi;
  } lm_check_reduce_t;

  typedef struct packed {
    logic [NUM_CHECKS-1:0]    fail_check;
    logic [CHECK_INDEX_W-1:0] margin_index;
    logic [CHECK_INDEX_W-1:0] gain_index;
    logic [CHECK_INDEX_W-1:0] table_index;
    logic [CHECK_INDEX_W-1:0] cost_index;
  } lm_check_select_t;

  lm_regs_cfg_t                         cfg;
  lm_vf_table_t                         vf_table;
  lm_check_compare_t                    compare_d;
  lm_check_compare_t                    compare_q;
  lm_check_reduce_t                     reduce_d;
  lm_check_reduce_t                     reduce_q;
  lm_check_select_t                     select_d;
  lm_check_select_t                     select_q;
  logic                                 check_found;
  logic              [     CHECK_W-1:0] check_number;
  lm_check_result_t                     result;
  lm_check_result_t  [  DELAY_STAGES:0] result_q;
  logic              [  DELAY_STAGES:0] ok_q;
  logic              [GATED_STAGES-1:0] stage_clk;

  assign cfg      = cfg_check_view;
  assign vf_table = cfg_check_table;

  // STAGE CLOCK GATES
  // A stage is clocked only while a shadow write passes it. The shadow set
  // does not change while the check runs to an apply, so the later stages
  // read shadow fields directly and no stage carries a copy of one. The
  // write history is all ones from reset, so it opens the gates for reset
  // without a gate reset of its own.
  lm_clk_gate_bank #(
      .NUM_GATES(GATED_STAGES)
  ) u_stage_gates (
      .clk       (clk),
      .test_mode (test_mode),
      .gate_reset(1'b0),
      .en        (cfg_check_advance[GATED_STAGES-1:0]),
      .clk_gated (stage_clk)
  );

  // STAGE 1, FIELD COMPARES
  assign compare_d.fail.interval = cfg.ctrl.interval_cycles < CYCLE_W'(INTERVAL_CYCLES_MIN);
  assign compare_d.fail.vote = cfg.snsif.vote == '0;
  assign compare_d.fail.sns_range = cfg.snsif.range_lo >= cfg.snsif.range_hi;

  // Margins are signed voltage codes
  logic signed [VCODE_W-1:0] set_l1;
  logic signed [VCODE_W-1:0] set_l2;
  logic signed [VCODE_W-1:0] rel_l1;
  logic signed [VCODE_W-1:0] rel_l2;

  assign set_l1 = $signed(cfg.snsif.margin_set[0]);
  assign set_l2 = $signed(cfg.snsif.margin_set[1]);
  assign rel_l1 = $signed(cfg.snsif.margin_rel[0]);
  assign rel_l2 = $signed(cfg.snsif.margin_rel[1]);

  assign compare_d.fail.margin_rel = {rel_l2 < set_l2, rel_l1 < set_l1};
  assign compare_d.fail.margin_order = !cfg.snsif.l1_ref && (set_l1 < set_l2);
  assign compare_d.fail.l2_margin = (set_l2 < 0) || (rel_l2 < 0);
  assign compare_d.fail.l1_vnet = cfg.snsif.l1_ref && ((rel_l1 >= 0) || (set_l1 >= rel_l1));
  assign compare_d.fail.l1_window = cfg.snsif.l1_window > CYCLE_W'(L1_WINDOW_MAX);
  assign compare_d.fail.droop_l1 = cfg.droop.throttle_l1 == '0;
  assign compare_d.fail.droop_order = cfg.droop.throttle_l2 < cfg.droop.throttle_l1;
  assign compare_d.fail.warn_hyst = cfg.therm.warn_clr > cfg.therm.warn_set;
  assign compare_d.fail.high_hyst = cfg.therm.high_clr > cfg.therm.high_set;
  assign compare_d.fail.crit_hyst = cfg.therm.crit_clr > cfg.therm.crit_set;
  assign compare_d.fail.trip_order = (cfg.therm.warn_set > cfg.therm.high_set)
      || (cfg.therm.high_set > cfg.therm.crit_set);
  assign compare_d.fail.therm_range = cfg.therm.range_lo >= cfg.therm.range_hi;
  assign compare_d.fail.sust_shift = cfg.limit.sust_shift > 5'(SUST_SHIFT_MAX);
  assign compare_d.fail.burst_shift = cfg.limit.burst_shift > 4'(BURST_SHIFT_MAX);
  assign compare_d.fail.boot = (cfg.vfseq.boot_vcode < cfg.vfseq.vmin)
      || (cfg.vfseq.boot_vcode > cfg.vfseq.vmax);
  assign compare_d.fail.safe_vcode = (cfg.safe.failsafe_vcode < cfg.vfseq.vmin)
      || (cfg.safe.failsafe_vcode > cfg.vfseq.vmax);
  assign compare_d.fail.refill = cfg.didt.refill == '0;

  always_comb begin
    for (int unsigned k = 0; k < NUM_WAKE; k++) begin
      compare_d.fail.cost[k] = cfg.didt.cost[k] == '0;
    end
  end

  assign compare_d.fail.alert_filter = (cfg.valert.filter == '0)
      || (cfg.valert.filter > ALERT_FILTER_W'(ALERT_FILTER_MAX));
  assign compare_d.fail.alert_hold = cfg.valert.hold < ALERT_HOLD_W'(ALERT_TEL_LAG);
  assign compare_d.fail.alert_stuck = cfg.valert.stuck_timeout == '0;
  assign compare_d.fail.window = cfg.agb.window == '0;
  assign compare_d.fail.target = cfg.agb.low_target > cfg.agb.high_target;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      compare_d.gain_init[r] = (cfg.pmeter.gain_init[r] < GAIN_INIT_MIN)
          || (cfg.pmeter.gain_init[r] > GAIN_INIT_MAX);
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      compare_d.table_point[r*VF_POINTS] = 1'b0;
      for (int unsigned p = 1; p < VF_POINTS; p++) begin
        compare_d.table_point[r*VF_POINTS+p] =
            (vf_table.vf_ratio[r][p] < vf_table.vf_ratio[r][p-1])
            || (vf_table.vf_vcode[r][p] < vf_table.vf_vcode[r][p-1]);
      end
    end
  end

  // Operands of the multi-step checks
  assign compare_d.vmean_span = VMEAN_W'(cfg.vfseq.vmean_spacing) << cfg.vfseq.vmean_log2;
  assign compare_d.vmean_zero = cfg.vfseq.vmean_spacing == '0;
  assign compare_d.cost_max = (cfg.didt.cost[1] > cfg.didt.cost[0]) ? cfg.didt.cost[1]
      : cfg.didt.cost[0];
  assign compare_d.bound_low = cfg.didt.wait_bound < WAIT_W'(DIDT_LATENCY);
  assign compare_d.bound_span = compare_d.bound_low ? '0
      : cfg.didt.wait_bound - WAIT_W'(DIDT_LATENCY);
  assign compare_d.handoff_low = cfg.valert.handoff_timeout < ALERT_TIMER_W'(ALERT_TARGET_TICKS);
  assign compare_d.handoff_span = compare_d.handoff_low ? '0
      : cfg.valert.handoff_timeout - ALERT_TIMER_W'(ALERT_TARGET_TICKS);

  always_ff @(posedge stage_clk[0] or negedge rst_n) begin
    if (!rst_n) begin
      compare_q <= '0;
    end else begin
      compare_q <= compare_d;
    end
  end

  // STAGE 2, FIRST ELEMENTS, SUMS AND PRODUCTS
  assign reduce_d.fail = compare_q.fail;

  // First failing rail
  lm_first_set #(
      .WIDTH  (NUM_RAILS),
      .INDEX_W(CHECK_INDEX_W)
  ) u_gain_first (
      .bits (compare_q.gain_init),
      .found(reduce_d.gain_found),
      .index(reduce_d.gain_index)
  );

  // First failing table point
  lm_first_set #(
      .WIDTH  (TABLE_ENTRIES),
      .INDEX_W(CHECK_INDEX_W)
  ) u_table_first (
      .bits (compare_q.table_point),
      .found(reduce_d.table_found),
      .index(reduce_d.table_index)
  );

  assign reduce_d.vmean = compare_q.vmean_zero
      || (compare_q.vmean_span > VMEAN_W'(cfg.ctrl.interval_cycles));

  // capacity >= cost_max + refill - 1 is checked as need <= capacity + 1.
  assign reduce_d.need = NEED_W'(compare_q.cost_max) + NEED_W'(cfg.didt.refill);
  assign reduce_d.capacity_slack = NEED_W'(cfg.didt.capacity) + NEED_W'(1'b1);
  assign reduce_d.bound = compare_q.bound_low || (compare_q.bound_span < WAIT_W'(WAKE_PER_RAIL));
  assign reduce_d.rate_supply = RATE_W'(compare_q.bound_span) * RATE_W'(cfg.didt.refill);
  assign reduce_d.rate_demand = RATE_W'(WAKE_PER_RAIL) * RATE_W'(compare_q.cost_max);
  assign reduce_d.handoff_low = compare_q.handoff_low;

  // The handoff product is formed as two 16 x 8 partial products, one per
  // byte of interval_cycles, and stage 3 adds them. A whole 16 x 16 product
  // synthesized about 0.3 ns slower at the slow corner.
  assign reduce_d.handoff_lo = HANDOFF_PART_W'(compare_q.handoff_span)
      * HANDOFF_PART_W'(cfg.ctrl.interval_cycles[INTERVAL_PART_W-1:0]);
  assign reduce_d.handoff_hi = HANDOFF_PART_W'(compare_q.handoff_span)
      * HANDOFF_PART_W'(cfg.ctrl.interval_cycles[CYCLE_W-1:INTERVAL_PART_W]);

  always_ff @(posedge stage_clk[1] or negedge rst_n) begin
    if (!rst_n) begin
      reduce_q <= '0;
    end else begin
      reduce_q <= reduce_d;
    end
  end

  // STAGE 3, CHECK VECTOR
  logic [HANDOFF_W-1:0] handoff_cycles;

  assign handoff_cycles = HANDOFF_W'(reduce_q.handoff_lo)
      + (HANDOFF_W'(reduce_q.handoff_hi) << INTERVAL_PART_W);

  // Bit k-1 stands for check k, so the lowest set bit names the first failing check.
  assign select_d.fail_check = {
    reduce_q.handoff_low || (handoff_cycles < HANDOFF_W'(cfg.vfseq.clk_timeout)),
    reduce_q.fail.alert_stuck,
    reduce_q.fail.alert_hold,
    reduce_q.fail.alert_filter,
    reduce_q.fail.l1_window,
    reduce_q.fail.l1_vnet,
    reduce_q.fail.l2_margin,
    reduce_q.fail.target,
    reduce_q.fail.window,
    reduce_q.rate_supply < reduce_q.rate_demand,
    reduce_q.bound,
    reduce_q.need > reduce_q.capacity_slack,
    |reduce_q.fail.cost,
    reduce_q.fail.refill,
    reduce_q.fail.safe_vcode,
    reduce_q.vmean,
    reduce_q.table_found,
    reduce_q.fail.boot,
    reduce_q.fail.burst_shift,
    reduce_q.fail.sust_shift,
    reduce_q.gain_found,
    reduce_q.fail.therm_range,
    reduce_q.fail.trip_order,
    reduce_q.fail.crit_hyst,
    reduce_q.fail.high_hyst,
    reduce_q.fail.warn_hyst,
    reduce_q.fail.droop_order,
    reduce_q.fail.droop_l1,
    reduce_q.fail.margin_order,
    |reduce_q.fail.margin_rel,
    reduce_q.fail.sns_range,
    reduce_q.fail.vote,
    reduce_q.fail.interval
  };

  assign select_d.margin_index = reduce_q.fail.margin_rel[0] ? '0 : CHECK_INDEX_W'(1);
  assign select_d.gain_index = reduce_q.gain_index;
  assign select_d.table_index = reduce_q.table_index;
  assign select_d.cost_index = reduce_q.fail.cost[0] ? '0 : CHECK_INDEX_W'(1);

  always_ff @(posedge stage_clk[2] or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
    end else begin
      select_q <= select_d;
    end
  end

  // STAGE 4, FIRST FAILING CHECK
  lm_first_set #(
      .WIDTH  (NUM_CHECKS),
      .INDEX_W(CHECK_W)
  ) u_check_first (
      .bits (select_q.fail_check),
      .found(check_found),
      .index(check_number)
  );

  always_comb begin
    result.check = check_found ? lm_check_e'(check_number + CHECK_W'(1'b1)) : CHECK_NONE;
    result.index = '0;
    if (result.check == CHECK_SNS_MARGIN_REL) begin
      result.index = select_q.margin_index;
    end
    if (result.check == CHECK_PM_GAIN_INIT) begin
      result.index = select_q.gain_index;
    end
    if (result.check == CHECK_VF_TABLE) begin
      result.index = select_q.table_index;
    end
    if (result.check == CHECK_DIDT_COST) begin
      result.index = select_q.cost_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q[0] <= '{check: CHECK_NONE, index: '0};
      ok_q[0]     <= 1'b1;
    end else if (cfg_check_advance[3]) begin
      result_q[0] <= result;
      ok_q[0]     <= !check_found;
    end
  end

  // RESULT DELAY
  // The result is held back to the fixed apply-check length, which the
  // deferral window of the apply is built around.
  for (genvar k = 1; k <= DELAY_STAGES; k++) begin : g_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        result_q[k] <= '{check: CHECK_NONE, index: '0};
        ok_q[k]     <= 1'b1;
      end else if (cfg_check_advance[LOGIC_STAGES-1+k]) begin
        result_q[k] <= result_q[k-1];
        ok_q[k]     <= ok_q[k-1];
      end
    end
  end

  assign check_cfg_ok_q     = ok_q[DELAY_STAGES];
  assign check_cfg_result_q = result_q[DELAY_STAGES];

endmodule
