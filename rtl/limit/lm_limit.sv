// Sustained, burst, current and thermal limit loops with min-select.

module lm_limit
  import lm_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           test_mode,
    input  logic           regs_units_tick_q,
    input  logic           regs_units_applied_q,
    input  lm_ctrl_cfg_t   regs_units_ctrl_q,
    input  lm_limit_cfg_t  regs_limit_cfg_q,
    input  lm_safe_cfg_t   regs_units_safe_cfg_q,
    input  lm_pmeter_pub_t pmeter_limit_pub_q,
    input  lm_therm_pub_t  therm_limit_pub_q,
    input  lm_alloc_pub_t  alloc_limit_pub_q,
    input  lm_valert_pub_t valert_limit_pub_q,
    output lm_limit_pub_t  limit_units_pub_q,
    output logic           limit_regs_busy_q
);

  localparam int unsigned NUM_UPDATES = NUM_CORES + NUM_RAILS + 2;
  localparam int unsigned INDEX_W = $clog2(NUM_UPDATES);
  localparam int unsigned BURST_INDEX = NUM_CORES + NUM_RAILS;
  localparam int unsigned SUST_INDEX = NUM_CORES + NUM_RAILS + 1;

  localparam int unsigned PI_DEPTH = 8;  // issue to write-back
  localparam int unsigned BURST_READY_STEP = 7;
  localparam int unsigned BURST_ISSUE_STEP =
      (NUM_UPDATES - 1 > BURST_READY_STEP) ? NUM_UPDATES - 1 : BURST_READY_STEP + 1;
  localparam int unsigned TRIM_READY_STEP = 9;
  localparam int unsigned SUST_ISSUE_STEP =
      (NUM_UPDATES > TRIM_READY_STEP) ? NUM_UPDATES : TRIM_READY_STEP + 1;
  localparam int unsigned LAST_STEP = SUST_ISSUE_STEP + PI_DEPTH;
  localparam int unsigned STEP_W = $clog2(LAST_STEP + 1);

  localparam int unsigned FRAC_W = 16;
  localparam int unsigned STATE_W = BUDGET_W + FRAC_W;
  localparam int unsigned CEIL_STATE_W = RATIO_W + FRAC_W;  // a ceiling never exceeds 255
  localparam int unsigned EWMA_FRAC_W = 20;
  localparam int unsigned MEAS_W = POWER_W;
  localparam int unsigned SETP_W = POWER_W + 2;
  localparam int unsigned TRIM_W = POWER_W + 1;
  localparam int unsigned TRIM_SUM_W = POWER_W + 2;
  localparam int unsigned ERR_W = 16;
  localparam int unsigned PROD_W = ERR_W + GAIN_CTRL_W + 1;
  localparam int unsigned MARGIN_PROD_W = BUDGET_W + CORE_IDX_W + 1;

  localparam int unsigned BURST_SHIFT_W = 4;
  localparam logic [BURST_SHIFT_W-1:0] WINDOW_LEAD_SHIFT = 5;  // 32 intervals to the limit
  localparam int unsigned LEAD_MAX = (1 << BURST_SHIFT_W) - 1 - int'(WINDOW_LEAD_SHIFT);
  localparam int unsigned HEADROOM_W = POWER_W + 1;
  localparam int unsigned SCALED_W = HEADROOM_W + LEAD_MAX;
  localparam int unsigned BOOST_W = POWER_W + 2;
  localparam int unsigned BURST_SUM_W = POWER_W + 3;

  localparam int unsigned IN_RAIL_W = (CORES_PER_RAIL > 1) ? $clog2(CORES_PER_RAIL) : 1;

  localparam logic [STATE_W-1:0] PKG_STATE_INIT = {{BUDGET_W{1'b1}}, FRAC_W'(0)};
  localparam logic [CEIL_STATE_W-1:0] CEIL_STATE_INIT = {{RATIO_W{1'b1}}, FRAC_W'(0)};

  localparam logic signed [ERR_W-1:0] ERR_MAX = {1'b0, {(ERR_W - 1) {1'b1}}};
  localparam logic signed [ERR_W-1:0] ERR_MIN = $signed({1'b1, {(ERR_W - 1) {1'b0}}});
  localparam logic signed [BOOST_W-1:0] BOOST_MAX = {1'b0, {(BOOST_W - 1) {1'b1}}};
  localparam logic signed [BOOST_W-1:0] BOOST_MIN = $signed({1'b1, {(BOOST_W - 1) {1'b0}}});

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [STATE_W-1:0] state_t;
  typedef logic [CEIL_STATE_W-1:0] ceil_state_t;
  typedef logic [IN_RAIL_W-1:0] in_rail_t;
  typedef logic [RAIL_IDX_W-1:0] rail_t;

  logic enable;
  logic clk_gated;
  logic gate_en;
  logic gate_reset_q;
  logic [NUM_CORES-1:0] therm_write;
  logic [NUM_CORES-1:0] therm_clk;
  logic [NUM_RAILS-1:0] rail_write;
  logic [NUM_RAILS-1:0] rail_clk;

  // Pass control
  logic busy_q;
  step_t step_q;
  logic primed_q;
  logic clear;
  logic pass_end;

  // Prelude
  logic [POWER_W-1:0] sust_ewma;
  logic [POWER_W-1:0] burst_ewma;
  logic [BUDGET_W-1:0] margin_pkg_q;
  logic [MARGIN_PROD_W-1:0] margin_product;
  logic therm_issue;
  logic last_in_rail;
  in_rail_t in_rail_q;  // position of the issuing core in its rail
  rail_t fill_rail_q;  // rail whose maximum is being formed
  logic [RATIO_W-1:0] issue_target;
  logic [RATIO_W-1:0] running_max;
  logic [RATIO_W-1:0] running_max_q;
  logic [NUM_RAILS-1:0][RATIO_W-1:0] rail_max_q;

  // Trim
  logic signed [ERR_W-1:0] trim_error_q;
  logic signed [PROD_W-1:0] trim_product_q;
  logic signed [TRIM_SUM_W-1:0] trim_sum_q;
  logic signed [TRIM_W-1:0] trim_q;
  logic signed [TRIM_W-1:0] trim_d;
  logic signed [SETP_W-1:0] sust_setpoint_q;
  logic signed [TRIM_SUM_W-1:0] trim_range;
  logic signed [POWER_W:0] trim_error_raw;
  logic sust_unclamped_q;

  // Burst setpoint
  logic [BURST_SHIFT_W-1:0] headroom_shift;
  logic signed [HEADROOM_W-1:0] burst_headroom_q;
  logic signed [SCALED_W-1:0] headroom_scaled;
  logic signed [BOOST_W-1:0] burst_boost_q;
  logic signed [BURST_SUM_W-1:0] burst_sum;
  logic signed [SETP_W-1:0] burst_setpoint_q;

  // Loop states
  ceil_state_t [NUM_CORES-1:0] therm_state_q;
  ceil_state_t [NUM_RAILS-1:0] rail_state_q;
  ceil_state_t ceil_state_next;
  state_t burst_state_q;
  state_t sust_state_q;
  logic [NUM_CORES-1:0][TEMP_W-1:0] therm_prev_q;
  logic [NUM_RAILS-1:0][TEL_W-1:0] rail_prev_q;
  logic [NUM_RAILS-1:0][TEL_W-1:0] rail_last_q;  // raw sample of the previous pass
  logic [NUM_RAILS-1:0][TEL_W-1:0] rail_older_q;  // and of the pass before it
  logic [NUM_RAILS-1:0][TEL_W-1:0] rail_meas;
  logic [NUM_RAILS-1:0] rail_chase_q;  // last integrated error negative
  logic [NUM_RAILS-1:0] rail_approach_q;  // approaching the band from far below
  logic [POWER_W-1:0] burst_prev_q;
  logic [POWER_W-1:0] sust_prev_q;

  // Issue
  logic issue_valid;
  index_t issue_index;
  lm_limit_loop_e issue_loop;
  logic [CORE_IDX_W-1:0] issue_core;
  logic [RAIL_IDX_W-1:0] issue_rail;
  logic [MEAS_W-1:0] issue_meas;
  logic [MEAS_W-1:0] issue_prev;
  logic signed [SETP_W-1:0] issue_setpoint;
  state_t issue_state;
  logic [BUDGET_W-1:0] issue_applied;
  logic issue_chase;
  logic issue_approach;

  // Write-back
  logic wb_valid;
  logic wb_write;
  index_t wb_index;
  state_t wb_state;
  logic wb_unclamped;
  logic wb_chase;
  logic wb_approach;

  // Current-loop write-back under an alert
  rail_t wb_rail;
  ceil_state_t wb_rail_old;
  logic [RATIO_W-1:0] wb_rail_ceiling;
  logic wb_rail_lower;
  ceil_state_t rail_wb_state;
  logic rail_wb_chase;
  logic rail_wb_approach;

  lm_limit_pub_t pub_d;

  assign enable = regs_units_ctrl_q.en_block && regs_units_ctrl_q.en_limit;

  // CLOCK GATE
  // The gate is held open by a flop through reset and the first cycle after
  // it. A reset that is low from time zero has no falling edge in simulation,
  // so the gated flops take it on a clock edge, and the reset itself stays off
  // the enable path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_reset_q <= 1'b1;
    end else begin
      gate_reset_q <= 1'b0;
    end
  end

  assign gate_en = regs_units_tick_q || busy_q || gate_reset_q;

  lm_clk_gate u_clk_gate (
      .clk      (clk),
      .en       (gate_en),
      .test_mode(test_mode),
      .clk_gated(clk_gated)
  );

  // PASS CONTROL
  // A disabled pass only clears the loop states, so it ends after its first step.
  assign clear    = busy_q && (step_q == step_t'(1)) && !enable;
  assign pass_end = clear || (busy_q && (step_q == step_t'(LAST_STEP)));

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (regs_units_tick_q) begin
      busy_q <= 1'b1;
      step_q <= step_t'(1);
    end else if (busy_q) begin
      busy_q <= !pass_end;
      step_q <= pass_end ? '0 : step_q + step_t'(1);
    end
  end

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      primed_q <= 1'b0;
    end else if (pass_end) begin
      primed_q <= !clear;
    end
  end

  assign limit_regs_busy_q = busy_q;

  // POWER WINDOWS
  lm_limit_ewma #(
      .FRAC_W (EWMA_FRAC_W),
      .SHIFT_W(5)
  ) u_sust_ewma (
      .clk      (clk_gated),
      .rst_n    (rst_n),
      .clear    (clear),
      .load     (!primed_q),
      .update_en(busy_q && (step_q == step_t'(4))),
      .shift    (regs_limit_cfg_q.sust_shift),
      .power    (pmeter_limit_pub_q.pkg_power),
      .average  (sust_ewma)
  );

  lm_limit_ewma #(
      .FRAC_W (EWMA_FRAC_W),
      .SHIFT_W(5)
  ) u_burst_ewma (
      .clk      (clk_gated),
      .rst_n    (rst_n),
      .clear    (clear),
      .load     (!primed_q),
      .update_en(busy_q && (step_q == step_t'(4))),
      .shift    ({1'b0, regs_limit_cfg_q.burst_shift}),
      .power    (pmeter_limit_pub_q.pkg_power),
      .average  (burst_ewma)
  );

  // PACKAGE MARGIN
  // The configuration changes only at an apply, so the margin is loaded then
  // and in the first cycle after reset, when the gate is held open.
  assign margin_product = MARGIN_PROD_W'(regs_limit_cfg_q.aw_margin) * MARGIN_PROD_W'(NUM_CORES);

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      margin_pkg_q <= '0;
    end else if (gate_reset_q || regs_units_applied_q) begin
      if (margin_product > MARGIN_PROD_W'({BUDGET_W{1'b1}})) begin
        margin_pkg_q <= '1;
      end else begin
        margin_pkg_q <= margin_product[BUDGET_W-1:0];
      end
    end
  end

  // RAIL MAXIMA
  // The thermal updates issue the cores in order, one a cycle, and each reads
  // its target, so a running maximum over the cores of a rail is complete
  // when the last of them issues, before the rail's own update.
  assign therm_issue  = issue_valid && (issue_loop == LIMIT_THERM);
  assign issue_target = alloc_limit_pub_q.target[issue_core];
  assign last_in_rail = in_rail_q == in_rail_t'(CORES_PER_RAIL - 1);

  always_comb begin
    running_max = running_max_q;
    if ((in_rail_q == '0) || (issue_target > running_max_q)) begin
      running_max = issue_target;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      in_rail_q   <= '0;
      fill_rail_q <= '0;
    end else if (regs_units_tick_q) begin
      in_rail_q   <= '0;
      fill_rail_q <= '0;
    end else if (therm_issue) begin
      if (last_in_rail) begin
        in_rail_q   <= '0;
        fill_rail_q <= fill_rail_q + rail_t'(1);
      end else begin
        in_rail_q <= in_rail_q + in_rail_t'(1);
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (therm_issue) begin
      running_max_q <= running_max;
    end
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_rail_max
    always_ff @(posedge clk_gated) begin
      if (therm_issue && last_in_rail && (fill_rail_q == rail_t'(r))) begin
        rail_max_q[r] <= running_max;
      end
    end
  end

  // The trim error, product and sum, and the burst headroom and boost are
  // each read only in the step after the one that forms them, from inputs
  // that hold still through the pass, so they need no enable.

  // TRIM
  assign trim_error_raw = $signed({1'b0, regs_limit_cfg_q.sust_limit}) - $signed({1'b0, sust_ewma});
  assign trim_range = $signed(TRIM_SUM_W'(regs_limit_cfg_q.trim_range));

  always_comb begin
    trim_d = TRIM_W'(trim_sum_q);
    if (trim_sum_q > trim_range) begin
      trim_d = TRIM_W'(trim_range);
    end else if (trim_sum_q < -trim_range) begin
      trim_d = TRIM_W'(-trim_range);
    end
  end

  always_ff @(posedge clk_gated) begin
    if (trim_error_raw > (POWER_W + 1)'(ERR_MAX)) begin
      trim_error_q <= ERR_MAX;
    end else if (trim_error_raw < (POWER_W + 1)'(ERR_MIN)) begin
      trim_error_q <= ERR_MIN;
    end else begin
      trim_error_q <= $signed(trim_error_raw[ERR_W-1:0]);
    end
  end

  always_ff @(posedge clk_gated) begin
    trim_product_q <= $signed({trim_error_q[ERR_W-1], trim_error_q}) *
        $signed({1'b0, regs_limit_cfg_q.trim_ki});
  end

  always_ff @(posedge clk_gated) begin
    if (sust_unclamped_q) begin
      trim_sum_q <= TRIM_SUM_W'(trim_q) + TRIM_SUM_W'(trim_product_q >>> FRAC_W);
    end else begin
      trim_sum_q <= TRIM_SUM_W'(trim_q);
    end
  end

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      trim_q <= '0;
    end else if (clear) begin
      trim_q <= '0;
    end else if (busy_q && (step_q == step_t'(8))) begin
      trim_q <= trim_d;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (busy_q && (step_q == step_t'(TRIM_READY_STEP))) begin
      sust_setpoint_q <= $signed(SETP_W'(regs_limit_cfg_q.sust_limit)) + SETP_W'(trim_q);
    end
  end

  // BURST SETPOINT
  assign headroom_shift = (regs_limit_cfg_q.burst_shift > WINDOW_LEAD_SHIFT) ?
      regs_limit_cfg_q.burst_shift - WINDOW_LEAD_SHIFT : '0;

  always_ff @(posedge clk_gated) begin
    burst_headroom_q <= $signed({1'b0, regs_limit_cfg_q.burst_limit}) - $signed({1'b0, burst_ewma});
  end

  assign headroom_scaled = SCALED_W'(burst_headroom_q) <<< headroom_shift;

  // A boost outside 26 bits drives the sum past the power range either way,
  // so saturating it here leaves the clamped setpoint exact.
  always_ff @(posedge clk_gated) begin
    if (headroom_scaled > SCALED_W'(BOOST_MAX)) begin
      burst_boost_q <= BOOST_MAX;
    end else if (headroom_scaled < SCALED_W'(BOOST_MIN)) begin
      burst_boost_q <= BOOST_MIN;
    end else begin
      burst_boost_q <= BOOST_W'(headroom_scaled);
    end
  end

  assign burst_sum = $signed(BURST_SUM_W'(burst_ewma)) + BURST_SUM_W'(burst_boost_q);

  always_ff @(posedge clk_gated) begin
    if (busy_q && (step_q == step_t'(BURST_READY_STEP))) begin
      if (burst_sum < 0) begin
        burst_setpoint_q <= '0;
      end else if (burst_sum > $signed(BURST_SUM_W'({POWER_W{1'b1}}))) begin
        burst_setpoint_q <= SETP_W'({POWER_W{1'b1}});
      end else begin
        burst_setpoint_q <= SETP_W'(burst_sum);
      end
    end
  end

  // ISSUE
  assign issue_valid = busy_q && enable && (step_q != '0) &&
      ((step_q < step_t'(NUM_UPDATES - 1)) || (step_q == step_t'(BURST_ISSUE_STEP)) ||
       (step_q == step_t'(SUST_ISSUE_STEP)));

  always_comb begin
    if (step_q == step_t'(SUST_ISSUE_STEP)) begin
      issue_index = index_t'(SUST_INDEX);
    end else if (step_q == step_t'(BURST_ISSUE_STEP)) begin
      issue_index = index_t'(BURST_INDEX);
    end else begin
      issue_index = index_t'(step_q - step_t'(1));
    end
  end

  always_comb begin
    if (issue_index < index_t'(NUM_CORES)) begin
      issue_loop = LIMIT_THERM;
    end else if (issue_index < index_t'(BURST_INDEX)) begin
      issue_loop = LIMIT_RAIL;
    end else if (issue_index == index_t'(BURST_INDEX)) begin
      issue_loop = LIMIT_BURST;
    end else begin
      issue_loop = LIMIT_SUST;
    end
  end

  assign issue_core = CORE_IDX_W'(issue_index);
  assign issue_rail = RAIL_IDX_W'(issue_index - index_t'(NUM_CORES));

  // RAIL CURRENT
  // The current loop acts on the lowest of the last three samples. The jump
  // after a change of the rail voltage can span two telemetry windows, and
  // integrating it only moves the voltage again, which starts the next jump.
  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rail_meas[r] = pmeter_limit_pub_q.rail_curr[r];
      if (primed_q && (rail_last_q[r] < rail_meas[r])) begin
        rail_meas[r] = rail_last_q[r];
      end
      if (primed_q && (rail_older_q[r] < rail_meas[r])) begin
        rail_meas[r] = rail_older_q[r];
      end
    end
  end

  // OPERAND SELECT
  always_comb begin
    issue_meas     = '0;
    issue_prev     = '0;
    issue_setpoint = '0;
    issue_state    = '0;
    issue_applied  = '0;
    issue_chase    = 1'b0;
    issue_approach = 1'b0;
    unique case (issue_loop)
      LIMIT_THERM: begin
        issue_meas = MEAS_W'(therm_limit_pub_q.temp[issue_core]);
        issue_prev = MEAS_W'(therm_prev_q[issue_core]);
        issue_setpoint = $signed(SETP_W'({regs_limit_cfg_q.temp_limit[issue_core], TEMP_FRAC'(0)}));
        issue_state = STATE_W'(therm_state_q[issue_core]);
        issue_applied = BUDGET_W'(issue_target);
      end
      LIMIT_RAIL: begin
        issue_meas     = MEAS_W'(rail_meas[issue_rail]);
        issue_prev     = MEAS_W'(rail_prev_q[issue_rail]);
        issue_setpoint = $signed(SETP_W'(regs_limit_cfg_q.curr_limit[issue_rail]));
        issue_state    = STATE_W'(rail_state_q[issue_rail]);
        issue_applied  = BUDGET_W'(rail_max_q[issue_rail]);
        if (valert_limit_pub_q.freeze[issue_rail]) begin
          issue_applied = BUDGET_W'(valert_limit_pub_q.ceiling[issue_rail]);
        end
        issue_chase    = rail_chase_q[issue_rail];
        issue_approach = rail_approach_q[issue_rail];
      end
      LIMIT_BURST: begin
        issue_meas     = pmeter_limit_pub_q.pkg_power;
        issue_prev     = burst_prev_q;
        issue_setpoint = burst_setpoint_q;
        issue_state    = burst_state_q;
        issue_applied  = alloc_limit_pub_q.sum;
      end
      LIMIT_SUST: begin
        issue_meas     = pmeter_limit_pub_q.pkg_power;
        issue_prev     = sust_prev_q;
        issue_setpoint = sust_setpoint_q;
        issue_state    = sust_state_q;
        issue_applied  = alloc_limit_pub_q.sum;
      end
    endcase
    // The first pass after enable has no previous sample, so it takes no step.
    if (!primed_q) begin
      issue_prev = issue_meas;
    end
  end

  // PI DATAPATH
  lm_limit_pi #(
      .INDEX_W(INDEX_W),
      .MEAS_W (MEAS_W),
      .SETP_W (SETP_W),
      .FRAC_W (FRAC_W),
      .STATE_W(STATE_W)
  ) u_pi (
      .clk           (clk_gated),
      .rst_n         (rst_n),
      .therm_kp      (regs_limit_cfg_q.therm_kp),
      .therm_ki      (regs_limit_cfg_q.therm_ki),
      .curr_kp       (regs_limit_cfg_q.curr_kp),
      .curr_ki       (regs_limit_cfg_q.curr_ki),
      .burst_kp      (regs_limit_cfg_q.burst_kp),
      .burst_ki      (regs_limit_cfg_q.burst_ki),
      .sust_kp       (regs_limit_cfg_q.sust_kp),
      .sust_ki       (regs_limit_cfg_q.sust_ki),
      .ceiling_margin(regs_limit_cfg_q.aw_margin),
      .package_margin(margin_pkg_q),
      .package_range (regs_limit_cfg_q.pkg_max),
      .issue_valid   (issue_valid),
      .issue_index   (issue_index),
      .issue_loop    (issue_loop),
      .issue_meas    (issue_meas),
      .issue_prev    (issue_prev),
      .issue_setpoint(issue_setpoint),
      .issue_state   (issue_state),
      .issue_applied (issue_applied),
      .issue_chase   (issue_chase),
      .issue_approach(issue_approach),
      .wb_valid      (wb_valid),
      .wb_index      (wb_index),
      .wb_state      (wb_state),
      .wb_unclamped  (wb_unclamped),
      .wb_chase      (wb_chase),
      .wb_approach   (wb_approach)
  );

  // WRITE-BACK
  // A tick restarts the pass at step 1, and no update of the new pass comes
  // back before step PI_DEPTH + 1. A write-back seen earlier belongs to a pass
  // that the tick cut short, so it is dropped together with its m_prev.
  assign wb_write = wb_valid && (step_q > step_t'(PI_DEPTH));

  // THERMAL LOOP STATES
  // Each core's state sits behind its own clock gate, opened for its write,
  // a clear or reset, so all cores share one data input. The gate is still
  // open in the first cycle after reset, so the reset value is loaded once
  // more then. m_prev is not cleared, because a pass that finds the primed
  // flag clear does not read it.
  assign ceil_state_next = (clear || gate_reset_q) ? CEIL_STATE_INIT : wb_state[CEIL_STATE_W-1:0];

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      therm_write[c] = clear || (wb_write && (wb_index == index_t'(c)));
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_CORES)
  ) u_therm_gates (
      .clk       (clk),
      .test_mode (test_mode),
      .gate_reset(gate_reset_q),
      .en        (therm_write),
      .clk_gated (therm_clk)
  );

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_therm
    ceil_state_t state_q;
    logic [TEMP_W-1:0] prev_q;

    always_ff @(posedge therm_clk[c] or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= CEIL_STATE_INIT;
      end else begin
        state_q <= ceil_state_next;
      end
    end

    always_ff @(posedge therm_clk[c]) begin
      prev_q <= therm_limit_pub_q.temp[c];
    end

    assign therm_state_q[c] = state_q;
    assign therm_prev_q[c]  = prev_q;
  end

  // ALERT WRITE-BACK
  // A reload replaces the rail's update and only ever lowers the ceiling. A
  // frozen update keeps the lower of its result and the old state. The record
  // holds through the pass, so it is read at the write-back.
  assign wb_rail = rail_t'(wb_index - index_t'(NUM_CORES));
  assign wb_rail_old = rail_state_q[wb_rail];
  assign wb_rail_ceiling = valert_limit_pub_q.ceiling[wb_rail];
  assign wb_rail_lower = wb_state[CEIL_STATE_W-1:0] < wb_rail_old;

  always_comb begin
    rail_wb_state    = wb_state[CEIL_STATE_W-1:0];
    rail_wb_chase    = wb_chase;
    rail_wb_approach = wb_approach;
    if (valert_limit_pub_q.reload[wb_rail]) begin
      rail_wb_state    = wb_rail_old;
      rail_wb_chase    = rail_chase_q[wb_rail];
      rail_wb_approach = rail_approach_q[wb_rail];
      if (wb_rail_old[FRAC_W+:RATIO_W] > wb_rail_ceiling) begin
        rail_wb_state    = {wb_rail_ceiling, FRAC_W'(0)};
        rail_wb_chase    = 1'b0;
        rail_wb_approach = 1'b0;
      end
    end else if (valert_limit_pub_q.freeze[wb_rail] && !wb_rail_lower) begin
      rail_wb_state = wb_rail_old;
    end
  end

  // CURRENT LOOP STATES
  // A stale rail takes the fail-safe ceiling in place of its update. The
  // first pass loads both previous samples, so the next takes no stale zero.
  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rail_write[r] = clear || (wb_write && (wb_index == index_t'(NUM_CORES + r)));
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_rail_gates (
      .clk       (clk),
      .test_mode (test_mode),
      .gate_reset(gate_reset_q),
      .en        (rail_write),
      .clk_gated (rail_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_rail
    ceil_state_t state_q;
    logic [TEL_W-1:0] prev_q;
    logic [TEL_W-1:0] last_q;
    logic [TEL_W-1:0] older_q;
    logic chase_q;
    logic approach_q;

    always_ff @(posedge rail_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        state_q    <= CEIL_STATE_INIT;
        prev_q     <= '0;
        last_q     <= '0;
        older_q    <= '0;
        chase_q    <= 1'b0;
        approach_q <= 1'b0;
      end else if (clear || gate_reset_q) begin
        state_q    <= CEIL_STATE_INIT;
        prev_q     <= '0;
        last_q     <= '0;
        older_q    <= '0;
        chase_q    <= 1'b0;
        approach_q <= 1'b0;
      end else begin
        if (pmeter_limit_pub_q.tel_stale[r]) begin
          state_q    <= {regs_units_safe_cfg_q.failsafe_ratio, FRAC_W'(0)};
          chase_q    <= 1'b0;
          approach_q <= 1'b0;
        end else begin
          state_q    <= rail_wb_state;
          chase_q    <= rail_wb_chase;
          approach_q <= rail_wb_approach;
        end
        prev_q  <= pmeter_limit_pub_q.tel_stale[r] ? pmeter_limit_pub_q.rail_curr[r] : rail_meas[r];
        last_q  <= pmeter_limit_pub_q.rail_curr[r];
        older_q <= primed_q ? last_q : pmeter_limit_pub_q.rail_curr[r];
      end
    end

    assign rail_state_q[r]    = state_q;
    assign rail_prev_q[r]     = prev_q;
    assign rail_last_q[r]     = last_q;
    assign rail_older_q[r]    = older_q;
    assign rail_chase_q[r]    = chase_q;
    assign rail_approach_q[r] = approach_q;
  end

  // PACKAGE LOOP STATES
  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      burst_state_q <= PKG_STATE_INIT;
      burst_prev_q  <= '0;
    end else if (clear) begin
      burst_state_q <= PKG_STATE_INIT;
      burst_prev_q  <= '0;
    end else begin
      if (wb_write && (wb_index == index_t'(BURST_INDEX))) begin
        burst_state_q <= wb_state;
        burst_prev_q  <= pmeter_limit_pub_q.pkg_power;
      end
    end
  end

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      sust_state_q     <= PKG_STATE_INIT;
      sust_prev_q      <= '0;
      sust_unclamped_q <= 1'b0;
    end else if (clear) begin
      sust_state_q     <= PKG_STATE_INIT;
      sust_prev_q      <= '0;
      sust_unclamped_q <= 1'b0;
    end else begin
      if (wb_write && (wb_index == index_t'(SUST_INDEX))) begin
        sust_state_q     <= wb_state;
        sust_unclamped_q <= wb_unclamped;
        sust_prev_q      <= pmeter_limit_pub_q.pkg_power;
      end else if (busy_q && (step_q == step_t'(1)) && regs_units_applied_q) begin
        // The flag was formed under the previous configuration, so an apply
        // holds the trim for one pass.
        sust_unclamped_q <= 1'b0;
      end
    end
  end

  // PUBLISHED RECORD
  always_comb begin
    logic [RATIO_W-1:0] cap;
    pub_d              = '0;
    pub_d.sust_budget  = sust_state_q[STATE_W-1:FRAC_W];
    pub_d.burst_budget = burst_state_q[STATE_W-1:FRAC_W];
    pub_d.budget       = regs_limit_cfg_q.pkg_max;
    if (pub_d.sust_budget < pub_d.budget) begin
      pub_d.budget = pub_d.sust_budget;
    end
    if (pub_d.burst_budget < pub_d.budget) begin
      pub_d.budget = pub_d.burst_budget;
    end
    pub_d.trim       = $unsigned(trim_q);
    pub_d.sust_ewma  = sust_ewma;
    pub_d.burst_ewma = burst_ewma;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      pub_d.rail_ceil[r] = rail_state_q[r][FRAC_W+:RATIO_W];
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      pub_d.therm_ceil[c] = therm_state_q[c][FRAC_W+:RATIO_W];
      cap = pub_d.therm_ceil[c];
      if (pub_d.rail_ceil[rail_of_core(c)] < cap) begin
        cap = pub_d.rail_ceil[rail_of_core(c)];
      end
      if (regs_limit_cfg_q.core_max[c] < cap) begin
        cap = regs_limit_cfg_q.core_max[c];
      end
      if (regs_limit_cfg_q.request[c] < cap) begin
        cap = regs_limit_cfg_q.request[c];
      end
      pub_d.cap[c] = cap;
    end
  end

  // A tick that finds the pass still running leaves the whole record as it was.
  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      limit_units_pub_q <= '0;
    end else if (regs_units_tick_q && !busy_q) begin
      limit_units_pub_q <= pub_d;
    end
  end

endmodule
