// Assertions on the limit loops, bound into lm_limit.

module lm_limit_chk
  import lm_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        regs_units_tick_q,
    input logic          [ BUDGET_W-1:0]               pkg_max,
    input logic          [  POWER_W-1:0]               trim_range,
    input logic          [NUM_CORES-1:0][ RATIO_W-1:0] core_max,
    input logic          [NUM_CORES-1:0][ RATIO_W-1:0] request,
    input lm_limit_pub_t                               limit_units_pub_q,
    input logic                                        limit_regs_busy_q,
    input logic          [ BUDGET_W-1:0]               pub_budget,
    input logic          [ BUDGET_W-1:0]               pub_sust_budget,
    input logic          [ BUDGET_W-1:0]               pub_burst_budget,
    input logic          [NUM_CORES-1:0][ RATIO_W-1:0] pub_cap,
    input logic          [NUM_CORES-1:0][ RATIO_W-1:0] pub_therm_ceil,
    input logic          [NUM_RAILS-1:0][ RATIO_W-1:0] pub_rail_ceil,
    input logic                                        primed_q,
    input logic signed   [    POWER_W:0]               trim_q,
    input logic          [BUDGET_W+15:0]               sust_state_q,
    input logic          [BUDGET_W+15:0]               burst_state_q,
    input logic          [NUM_RAILS-1:0][RATIO_W+15:0] rail_state_q,
    input logic          [NUM_CORES-1:0][RATIO_W+15:0] therm_state_q,
    input logic          [NUM_RAILS-1:0]               rail_write,
    input logic                                        clear,
    input logic          [NUM_RAILS-1:0]               tel_stale,
    input logic          [NUM_RAILS-1:0]               alert_reload,
    input logic          [NUM_RAILS-1:0]               alert_freeze,
    input logic          [NUM_RAILS-1:0][ RATIO_W-1:0] alert_ceiling
);

  localparam logic [RATIO_W+15:0] CEIL_STATE_MAX = {8'hff, 16'd0};

  logic [BUDGET_W+15:0] pkg_state_max;
  logic signed [POWER_W+1:0] trim_limit;

  assign pkg_state_max = {pkg_max, 16'd0};
  assign trim_limit = $signed({2'b00, trim_range});

  // PASS TIMING
  // Unit testbenches that drive early ticks on purpose run with +lm_early_ticks.
  logic early_ticks;

  initial early_ticks = $test$plusargs("lm_early_ticks");

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || early_ticks)
    regs_units_tick_q |-> !limit_regs_busy_q);

  a_busy_after_tick :
  assert property (@(posedge clk) disable iff (!rst_n) regs_units_tick_q |=> limit_regs_busy_q);

  a_overrun_holds_pub :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_units_tick_q && limit_regs_busy_q |=> $stable(
      limit_units_pub_q
  ));

  a_pub_only_at_tick :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      regs_units_tick_q
  ) |-> $stable(
      limit_units_pub_q
  ));

  // PUBLISHED BOUNDS
  a_budget_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_units_tick_q |-> pub_budget <= pkg_max
      && pub_budget <= pub_sust_budget && pub_budget <= pub_burst_budget);

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    a_cap_bounds :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_units_tick_q |-> pub_cap[c] <= core_max[c]
        && pub_cap[c] <= request[c]
        && pub_cap[c] <= pub_therm_ceil[c]
        && pub_cap[c] <= pub_rail_ceil[rail_of_core(
        c
    )]);

    a_therm_state :
    assert property (@(posedge clk) disable iff (!rst_n) therm_state_q[c] <= CEIL_STATE_MAX);
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_rail
    a_rail_state :
    assert property (@(posedge clk) disable iff (!rst_n) rail_state_q[r] <= CEIL_STATE_MAX);
  end

  // LOOP STATES
  // A pass cut short by a tick may have left a state formed under the
  // configuration of an earlier pass, so these hold at complete passes only.
  a_sust_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_units_tick_q && !limit_regs_busy_q && primed_q |-> sust_state_q <= pkg_state_max);

  a_burst_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_units_tick_q && !limit_regs_busy_q && primed_q |-> burst_state_q <= pkg_state_max);

  a_trim_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_units_tick_q && !limit_regs_busy_q |-> (POWER_W + 2)'(trim_q) <= trim_limit
      && (POWER_W + 2)'(trim_q) >= -trim_limit);

  // REGULATOR ALERT
  // A stale rail takes the fail-safe ceiling, which may lie above the state.
  logic [NUM_RAILS-1:0] rail_update;

  assign rail_update = rail_write & {NUM_RAILS{!clear}};

  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_alert
    a_reload_never_raises :
    assert property (@(posedge clk) disable iff (!rst_n)
      rail_update[r] && alert_reload[r] && !tel_stale[r] |=>
        rail_state_q[r] <= $past(
        rail_state_q[r]
    ) && (rail_state_q[r][RATIO_W+15:16] <= $past(
        alert_ceiling[r]
    ) || rail_state_q[r] == $past(
        rail_state_q[r]
    )));

    a_frozen_never_rises :
    assert property (@(posedge clk) disable iff (!rst_n)
      rail_update[r] && alert_freeze[r] && !tel_stale[r] |=>
        rail_state_q[r] <= $past(
        rail_state_q[r]
    ));
  end

  // COVER POINTS
  logic therm_below_max;
  logic reload_lowers;
  logic frozen_update;
  logic stale_reload;

  always_comb begin
    reload_lowers = 1'b0;
    frozen_update = 1'b0;
    stale_reload  = 1'b0;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      if (rail_update[r] && alert_reload[r] && !tel_stale[r]
          && rail_state_q[r][RATIO_W+15:16] > alert_ceiling[r]) begin
        reload_lowers = 1'b1;
      end
      if (rail_update[r] && alert_freeze[r] && !alert_reload[r] && !tel_stale[r]) begin
        frozen_update = 1'b1;
      end
      if (rail_update[r] && alert_reload[r] && tel_stale[r]) begin
        stale_reload = 1'b1;
      end
    end
  end

  always_comb begin
    therm_below_max = 1'b0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (pub_therm_ceil[c] < core_max[c]) begin
        therm_below_max = 1'b1;
      end
    end
  end

  c_tick_busy :
  cover property (@(posedge clk) disable iff (!rst_n) regs_units_tick_q && limit_regs_busy_q);

  c_sustained_below_max :
  cover property (@(posedge clk) disable iff (!rst_n) primed_q && pub_sust_budget < pkg_max);

  c_burst_binds :
  cover property (@(posedge clk) disable iff (!rst_n) primed_q && pub_burst_budget < pub_sust_budget);

  c_reload_lowers :
  cover property (@(posedge clk) disable iff (!rst_n) reload_lowers);

  c_frozen_update :
  cover property (@(posedge clk) disable iff (!rst_n) frozen_update);

  c_stale_reload :
  cover property (@(posedge clk) disable iff (!rst_n) stale_reload);

  c_thermal_ceiling :
  cover property (@(posedge clk) disable iff (!rst_n) primed_q && therm_below_max);

endmodule
