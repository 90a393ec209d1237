// Testbench top joining lm_limit and lm_alloc, with direct drive of each unit's inputs.

module tb_loops
  import lm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic tick,
    input logic applied,
    input logic en_block,
    input logic en_limit,
    input logic en_alloc,

    // Limit configuration
    input logic [          POWER_W-1:0] sust_limit,
    input logic [          POWER_W-1:0] burst_limit,
    input logic [                  4:0] sust_shift,
    input logic [                  3:0] burst_shift,
    input logic [      GAIN_CTRL_W-1:0] sust_kp,
    input logic [      GAIN_CTRL_W-1:0] sust_ki,
    input logic [      GAIN_CTRL_W-1:0] trim_ki,
    input logic [          POWER_W-1:0] trim_range,
    input logic [      GAIN_CTRL_W-1:0] burst_kp,
    input logic [      GAIN_CTRL_W-1:0] burst_ki,
    input logic [  NUM_RAILS*TEL_W-1:0] curr_limit,
    input logic [      GAIN_CTRL_W-1:0] curr_kp,
    input logic [      GAIN_CTRL_W-1:0] curr_ki,
    input logic [NUM_CORES*THERM_W-1:0] temp_limit,
    input logic [      GAIN_CTRL_W-1:0] therm_kp,
    input logic [      GAIN_CTRL_W-1:0] therm_ki,
    input logic [         BUDGET_W-1:0] aw_margin,
    input logic [         BUDGET_W-1:0] pkg_max,
    input logic [NUM_CORES*RATIO_W-1:0] core_max,
    input logic [NUM_CORES*RATIO_W-1:0] request,
    input logic [          RATIO_W-1:0] failsafe_ratio,

    // Meter and thermal records
    input logic [         POWER_W-1:0] pkg_power,
    input logic [ NUM_RAILS*TEL_W-1:0] rail_curr,
    input logic [       NUM_RAILS-1:0] tel_stale,
    input logic [NUM_CORES*TEMP_W-1:0] temp,

    // Alert record
    input logic [        NUM_RAILS-1:0] alert_reload,
    input logic [        NUM_RAILS-1:0] alert_freeze,
    input logic [NUM_RAILS*RATIO_W-1:0] alert_ceiling,
    input logic [NUM_CORES*RATIO_W-1:0] alert_cap,

    // Allocator configuration
    input logic [NUM_CORES*WEIGHT_W-1:0] weight,
    input logic [ NUM_CORES*RATIO_W-1:0] floor,

    // Direct drive in place of the other unit
    input logic                         alloc_direct,
    input logic [         BUDGET_W-1:0] direct_budget,
    input logic [NUM_CORES*RATIO_W-1:0] direct_cap,
    input logic                         limit_direct,
    input logic [NUM_CORES*RATIO_W-1:0] direct_target,
    input logic [         BUDGET_W-1:0] direct_sum,

    // Limit record
    output logic [         BUDGET_W-1:0] budget,
    output logic [NUM_CORES*RATIO_W-1:0] cap,
    output logic [         BUDGET_W-1:0] sust_budget,
    output logic [         BUDGET_W-1:0] burst_budget,
    output logic [            POWER_W:0] trim,
    output logic [          POWER_W-1:0] sust_ewma,
    output logic [          POWER_W-1:0] burst_ewma,
    output logic [NUM_RAILS*RATIO_W-1:0] rail_ceil,
    output logic [NUM_CORES*RATIO_W-1:0] therm_ceil,
    output logic                         limit_busy,

    // Allocator record
    output logic [NUM_CORES*RATIO_W-1:0] target,
    output logic [          LEVEL_W-1:0] level,
    output logic [         BUDGET_W-1:0] sum,
    output logic                         infeasible,
    output logic                         alloc_busy
);

  lm_ctrl_cfg_t   ctrl;
  lm_limit_cfg_t  limit_cfg;
  lm_safe_cfg_t   safe_cfg;
  lm_alloc_cfg_t  alloc_cfg;
  lm_pmeter_pub_t pmeter_pub;
  lm_therm_pub_t  therm_pub;
  lm_limit_pub_t  limit_pub;
  lm_limit_pub_t  limit_to_alloc;
  lm_alloc_pub_t  alloc_pub;
  lm_alloc_pub_t  alloc_to_limit;
  lm_valert_pub_t valert_pub;

  // RECORDS
  always_comb begin
    ctrl                    = '0;
    ctrl.en_block           = en_block;
    ctrl.en_limit           = en_limit;
    ctrl.en_alloc           = en_alloc;
    ctrl.interval_cycles    = CYCLE_W'(INTERVAL_CYCLES_MIN);

    limit_cfg               = '0;
    limit_cfg.sust_limit    = sust_limit;
    limit_cfg.burst_limit   = burst_limit;
    limit_cfg.sust_shift    = sust_shift;
    limit_cfg.burst_shift   = burst_shift;
    limit_cfg.sust_kp       = sust_kp;
    limit_cfg.sust_ki       = sust_ki;
    limit_cfg.trim_ki       = trim_ki;
    limit_cfg.trim_range    = trim_range;
    limit_cfg.burst_kp      = burst_kp;
    limit_cfg.burst_ki      = burst_ki;
    limit_cfg.curr_limit    = curr_limit;
    limit_cfg.curr_kp       = curr_kp;
    limit_cfg.curr_ki       = curr_ki;
    limit_cfg.temp_limit    = temp_limit;
    limit_cfg.therm_kp      = therm_kp;
    limit_cfg.therm_ki      = therm_ki;
    limit_cfg.aw_margin     = aw_margin;
    limit_cfg.pkg_max       = pkg_max;
    limit_cfg.core_max      = core_max;
    limit_cfg.request       = request;

    safe_cfg                = '0;
    safe_cfg.failsafe_ratio = failsafe_ratio;

    alloc_cfg               = '0;
    alloc_cfg.weight        = weight;
    alloc_cfg.floor         = floor;

    pmeter_pub              = '0;
    pmeter_pub.pkg_power    = pkg_power;
    pmeter_pub.rail_curr    = rail_curr;
    pmeter_pub.tel_stale    = tel_stale;

    therm_pub               = '0;
    therm_pub.temp          = temp;

    valert_pub              = '0;
    valert_pub.reload       = alert_reload;
    valert_pub.freeze       = alert_freeze;
    valert_pub.ceiling      = alert_ceiling;
    valert_pub.cap          = alert_cap;

    limit_to_alloc          = limit_pub;
    if (alloc_direct) begin
      limit_to_alloc.budget = direct_budget;
      limit_to_alloc.cap    = direct_cap;
    end

    alloc_to_limit = alloc_pub;
    if (limit_direct) begin
      alloc_to_limit.target = direct_target;
      alloc_to_limit.sum    = direct_sum;
    end
  end

  // UNITS
  lm_limit u_limit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .test_mode            (test_mode),
      .regs_units_tick_q    (tick),
      .regs_units_applied_q (applied),
      .regs_units_ctrl_q    (ctrl),
      .regs_limit_cfg_q     (limit_cfg),
      .regs_units_safe_cfg_q(safe_cfg),
      .pmeter_limit_pub_q   (pmeter_pub),
      .therm_limit_pub_q    (therm_pub),
      .alloc_limit_pub_q    (alloc_to_limit),
      .valert_limit_pub_q   (valert_pub),
      .limit_units_pub_q    (limit_pub),
      .limit_regs_busy_q    (limit_busy)
  );

  lm_alloc u_alloc (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_mode         (test_mode),
      .regs_units_tick_q (tick),
      .regs_units_ctrl_q (ctrl),
      .regs_alloc_cfg_q  (alloc_cfg),
      .limit_alloc_pub_q (limit_to_alloc),
      .valert_alloc_cap_q(valert_pub.cap),
      .alloc_units_pub_q (alloc_pub),
      .alloc_regs_busy_q (alloc_busy)
  );

  // OUTPUTS
  assign budget       = limit_pub.budget;
  assign cap          = limit_pub.cap;
  assign sust_budget  = limit_pub.sust_budget;
  assign burst_budget = limit_pub.burst_budget;
  assign trim         = limit_pub.trim;
  assign sust_ewma    = limit_pub.sust_ewma;
  assign burst_ewma   = limit_pub.burst_ewma;
  assign rail_ceil    = limit_pub.rail_ceil;
  assign therm_ceil   = limit_pub.therm_ceil;
  assign target       = alloc_pub.target;
  assign level        = alloc_pub.level;
  assign sum          = alloc_pub.sum;
  assign infeasible   = alloc_pub.infeasible;

endmodule
