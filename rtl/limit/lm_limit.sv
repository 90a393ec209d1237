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

  localparam int unsigned CHUNK = 8;  // targets per max-tree chunk
  localparam int unsigned CHUNKS_PER_RAIL = (CORES_PER_RAIL + CHUNK - 1) / CHUNK;
  localparam int unsigned CHUNK_LEVELS = $clog2(CHUNK);

  localparam logic [STATE_W-1:0] PKG_STATE_INIT = {{BUDGET_W{1'b1}}, FRAC_W'(0)};
  localparam logic [STATE_W-1:0] CEIL_STATE_INIT = STATE_W'({{RATIO_W{1'b1}}, FRAC_W'(0)});
  localparam logic [BUDGET_W-1:0] CEIL_RANGE = BUDGET_W'({RATIO_W{1'b1}});

  localparam logic signed [ERR_W-1:0] ERR_MAX = {1'b0, {(ERR_W - 1) {1'b1}}};
  localparam logic signed [ERR_W-1:0] ERR_MIN = $signed({1'b1, {(ERR_W - 1) {1'b0}}});
  localparam logic signed [BOOST_W-1:0] BOOST_MAX = {1'b0, {(BOOST_W - 1) {1'b1}}};
  localparam logic signed [BOOST_W-1:0] BOOST_MIN = $signed({1'b1, {(BOOST_W - 1) {1'b0}}});

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [STATE_W-1:0] state_t;

  typedef enum logic [1:0] {
    KIND_THERM,
    KIND_RAIL,
    KIND_BURST,
    KIND_SUST
  } kind_e;

  logic enable;
  logic clk_gated;
  logic gate_en;
  logic gate_reset_q;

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
  logic [NUM_RAILS-1:0][CHUNKS_PER_RAIL-1:0][RATIO_W-1:0] chunk_max_d;
  logic [NUM_RAILS-1:0][CHUNKS_PER_RAIL-1:0][RATIO_W-1:0] chunk_max_q;
  logic [NUM_RAILS-1:0][RATIO_W-1:0] rail_max_d;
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
  state_t [NUM_CORES-1:0] therm_state_q;
  state_t [NUM_RAILS-1:0] rail_state_q;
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
  kind_e issue_kind;
  logic [CORE_IDX_W-1:0] issue_core;
  logic [RAIL_IDX_W-1:0] issue_rail;
  logic [MEAS_W-1:0] issue_meas;
  logic [MEAS_W-1:0] issue_prev;
  logic signed [SETP_W-1:0] issue_setpoint;
  logic [GAIN_CTRL_W-1:0] issue_kp;
  logic [GAIN_CTRL_W-1:0] issue_ki;
  state_t issue_state;
  logic [BUDGET_W-1:0] issue_applied;
  logic [BUDGET_W-1:0] issue_margin;
  logic [BUDGET_W-1:0] issue_range;
  logic issue_deadband;
  logic issue_rise_bound;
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
      .diff_en  (busy_q && (step_q == step_t'(1)) && enable),
      .step_en  (busy_q && (step_q == step_t'(2))),
      .low_en   (busy_q && (step_q == step_t'(3))),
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
      .diff_en  (busy_q && (step_q == step_t'(1)) && enable),
      .step_en  (busy_q && (step_q == step_t'(2))),
      .low_en   (busy_q && (step_q == step_t'(3))),
      .update_en(busy_q && (step_q == step_t'(4))),
      .shift    ({1'b0, regs_limit_cfg_q.burst_shift}),
      .power    (pmeter_limit_pub_q.pkg_power),
      .average  (burst_ewma)
  );

  // PACKAGE MARGIN
  assign margin_product = MARGIN_PROD_W'(regs_limit_cfg_q.aw_margin) * MARGIN_PROD_W'(NUM_CORES);

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      margin_pkg_q <= '0;
    end else if (busy_q && (step_q == step_t'(1))) begin
      if (margin_product > MARGIN_PROD_W'({BUDGET_W{1'b1}})) begin
        margin_pkg_q <= '1;
      end else begin
        margin_pkg_q <= margin_product[BUDGET_W-1:0];
      end
    end
  end

  // RAIL MAXIMA
  // Each chunk is reduced by a balanced tree of three compare levels, because
  // a running maximum over eight targets does not fit in one cycle.
  function automatic logic [RATIO_W-1:0] max_of_chunk(input logic [CHUNK-1:0][RATIO_W-1:0] value);
    logic [CHUNK-1:0][RATIO_W-1:0] high;
    high = value;
    for (int unsigned level = 0; level < CHUNK_LEVELS; level++) begin
      for (int unsigned i = 0; i < (CHUNK >> (level + 1)); i++) begin
        high[i] = (high[2*i+1] > high[2*i]) ? high[2*i+1] : high[2*i];
      end
    end
    return high[0];
  endfunction

  always_comb begin
    chunk_max_d = '0;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      for (int unsigned k = 0; k < CHUNKS_PER_RAIL; k++) begin
        logic [CHUNK-1:0][RATIO_W-1:0] chunk;
        chunk = '0;
        for (int unsigned i = 0; i < CHUNK; i++) begin
          if (k * CHUNK + i < CORES_PER_RAIL) begin
            chunk[i] = alloc_limit_pub_q.target[r*CORES_PER_RAIL+k*CHUNK+i];
          end
        end
        chunk_max_d[r][k] = max_of_chunk(chunk);
      end
    end
  end

  always_comb begin
    rail_max_d = '0;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      for (int unsigned k = 0; k < CHUNKS_PER_RAIL; k++) begin
        if (chunk_max_q[r][k] > rail_max_d[r]) begin
          rail_max_d[r] = chunk_max_q[r][k];
        end
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (busy_q && (step_q == step_t'(1))) begin
      chunk_max_q <= chunk_max_d;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (busy_q && (step_q == step_t'(2))) begin
      rail_max_q <= rail_max_d;
    end
  end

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
    if (busy_q && (step_q == step_t'(5))) begin
      if (trim_error_raw > (POWER_W + 1)'(ERR_MAX)) begin
        trim_error_q <= ERR_MAX;
      end else if (trim_error_raw < (POWER_W + 1)'(ERR_MIN)) begin
        trim_error_q <= ERR_MIN;
      end else begin
        trim_error_q <= $signed(trim_error_raw[ERR_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (busy_q && (step_q == step_t'(6))) begin
      trim_product_q <= $signed({trim_error_q[ERR_W-1], trim_error_q}) *
          $signed({1'b0, regs_limit_cfg_q.trim_ki});
    end
  end

  always_ff @(posedge clk_gated) begin
    if (busy_q && (step_q == step_t'(7))) begin
      if (sust_unclamped_q) begin
        trim_sum_q <= TRIM_SUM_W'(trim_q) + TRIM_SUM_W'(trim_product_q >>> FRAC_W);
      end else begin
        trim_sum_q <= TRIM_SUM_W'(trim_q);
      end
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
    if (busy_q && (step_q == step_t'(5))) begin
      burst_headroom_q <= $signed({1'b0, regs_limit_cfg_q.burst_limit}) -
          $signed({1'b0, burst_ewma});
    end
  end

  assign headroom_scaled = SCALED_W'(burst_headroom_q) <<< headroom_shift;

  // A boost outside 26 bits drives the sum past the power range either way,
  // so saturating it here leaves the clamped setpoint exact.
  always_ff @(posedge clk_gated) begin
    if (busy_q && (step_q == step_t'(6))) begin
      if (headroom_scaled > SCALED_W'(BOOST_MAX)) begin
        burst_boost_q <= BOOST_MAX;
      end else if (headroom_scaled < SCALED_W'(BOOST_MIN)) begin
        burst_boost_q <= BOOST_MIN;
      end else begin
        burst_boost_q <= BOOST_W'(headroom_scaled);
      end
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
      issue_kind = KIND_THERM;
    end else if (issue_index < index_t'(BURST_INDEX)) begin
      issue_kind = KIND_RAIL;
    end else if (issue_index == index_t'(BURST_INDEX)) begin
      issue_kind = KIND_BURST;
    end else begin
      issue_kind = KIND_SUST;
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
    issue_meas       = '0;
    issue_prev       = '0;
    issue_setpoint   = '0;
    issue_kp         = '0;
    issue_ki         = '0;
    issue_state      = '0;
    issue_applied    = '0;
    issue_margin     = regs_limit_cfg_q.aw_margin;
    issue_range      = CEIL_RANGE;
    issue_deadband   = 1'b0;
    issue_rise_bound = 1'b1;
    issue_chase      = 1'b0;
    issue_approach   = 1'b0;
    unique case (issue_kind)
      KIND_THERM: begin
        issue_meas = MEAS_W'(therm_limit_pub_q.temp[issue_core]);
        issue_prev = MEAS_W'(therm_prev_q[issue_core]);
        issue_setpoint = $signed(SETP_W'({regs_limit_cfg_q.temp_limit[issue_core], TEMP_FRAC'(0)}));
        issue_kp = regs_limit_cfg_q.therm_kp;
        issue_ki = regs_limit_cfg_q.therm_ki;
        issue_state = therm_state_q[issue_core];
        issue_applied = BUDGET_W'(alloc_limit_pub_q.target[issue_core]);
        issue_rise_bound = 1'b0;
      end
      KIND_RAIL: begin
        issue_meas     = MEAS_W'(rail_meas[issue_rail]);
        issue_prev     = MEAS_W'(rail_prev_q[issue_rail]);
        issue_setpoint = $signed(SETP_W'(regs_limit_cfg_q.curr_limit[issue_rail]));
        issue_kp       = regs_limit_cfg_q.curr_kp;
        issue_ki       = regs_limit_cfg_q.curr_ki;
        issue_state    = rail_state_q[issue_rail];
        issue_applied  = BUDGET_W'(rail_max_q[issue_rail]);
        issue_deadband = 1'b1;
        issue_chase    = rail_chase_q[issue_rail];
        issue_approach = rail_approach_q[issue_rail];
      end
      KIND_BURST: begin
        issue_meas     = pmeter_limit_pub_q.pkg_power;
        issue_prev     = burst_prev_q;
        issue_setpoint = burst_setpoint_q;
        issue_kp       = regs_limit_cfg_q.burst_kp;
        issue_ki       = regs_limit_cfg_q.burst_ki;
        issue_state    = burst_state_q;
        issue_applied  = alloc_limit_pub_q.sum;
        issue_margin   = margin_pkg_q;
        issue_range    = regs_limit_cfg_q.pkg_max;
      end
      KIND_SUST: begin
        issue_meas     = pmeter_limit_pub_q.pkg_power;
        issue_prev     = sust_prev_q;
        issue_setpoint = sust_setpoint_q;
        issue_kp       = regs_limit_cfg_q.sust_kp;
        issue_ki       = regs_limit_cfg_q.sust_ki;
        issue_state    = sust_state_q;
        issue_applied  = alloc_limit_pub_q.sum;
        issue_margin   = margin_pkg_q;
        issue_range    = regs_limit_cfg_q.pkg_max;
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
      .clk             (clk_gated),
      .rst_n           (rst_n),
      .issue_valid     (issue_valid),
      .issue_index     (issue_index),
      .issue_meas      (issue_meas),
      .issue_prev      (issue_prev),
      .issue_setpoint  (issue_setpoint),
      .issue_kp        (issue_kp),
      .issue_ki        (issue_ki),
      .issue_state     (issue_state),
      .issue_applied   (issue_applied),
      .issue_margin    (issue_margin),
      .issue_range     (issue_range),
      .issue_deadband  (issue_deadband),
      .issue_rise_bound(issue_rise_bound),
      .issue_chase     (issue_chase),
      .issue_approach  (issue_approach),
      .wb_valid        (wb_valid),
      .wb_index        (wb_index),
      .wb_state        (wb_state),
      .wb_unclamped    (wb_unclamped),
      .wb_chase        (wb_chase),
      .wb_approach     (wb_approach)
  );

  // WRITE-BACK
  // A tick restarts the pass at step 1, and no update of the new pass comes
  // back before step PI_DEPTH + 1. A write-back seen earlier belongs to a pass
  // that the tick cut short, so it is dropped together with its m_prev.
  assign wb_write = wb_valid && (step_q > step_t'(PI_DEPTH));

  // THERMAL LOOP STATES
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_therm
    always_ff @(posedge clk_gated or negedge rst_n) begin
      if (!rst_n) begin
        therm_state_q[c] <= CEIL_STATE_INIT;
        therm_prev_q[c]  <= '0;
      end else if (clear) begin
        therm_state_q[c] <= CEIL_STATE_INIT;
        therm_prev_q[c]  <= '0;
      end else begin
        if (wb_write && (wb_index == index_t'(c))) begin
          therm_state_q[c] <= wb_state;
          therm_prev_q[c]  <= therm_limit_pub_q.temp[c];
        end
      end
    end
  end

  // CURRENT LOOP STATES
  // A stale rail takes the fail-safe ceiling in place of its update. The
  // first pass loads both previous samples, so the next takes no stale zero.
  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_rail
    always_ff @(posedge clk_gated or negedge rst_n) begin
      if (!rst_n) begin
        rail_state_q[r] <= CEIL_STATE_INIT;
        rail_prev_q[r]  <= '0;
        rail_last_q[r]  <= '0;
        rail_older_q[r] <= '0;
        rail_chase_q[r] <= 1'b0;
        rail_approach_q[r] <= 1'b0;
      end else if (clear) begin
        rail_state_q[r] <= CEIL_STATE_INIT;
        rail_prev_q[r]  <= '0;
        rail_last_q[r]  <= '0;
        rail_older_q[r] <= '0;
        rail_chase_q[r] <= 1'b0;
        rail_approach_q[r] <= 1'b0;
      end else begin
        if (wb_write && (wb_index == index_t'(NUM_CORES + r))) begin
          if (pmeter_limit_pub_q.tel_stale[r]) begin
            rail_state_q[r] <= STATE_W'({regs_units_safe_cfg_q.failsafe_ratio, FRAC_W'(0)});
            rail_chase_q[r] <= 1'b0;
            rail_approach_q[r] <= 1'b0;
          end else begin
            rail_state_q[r] <= wb_state;
            rail_chase_q[r] <= wb_chase;
            rail_approach_q[r] <= wb_approach;
          end
          rail_prev_q[r] <= pmeter_limit_pub_q.tel_stale[r] ? pmeter_limit_pub_q.rail_curr[r]
              : rail_meas[r];
          rail_last_q[r] <= pmeter_limit_pub_q.rail_curr[r];
          rail_older_q[r] <= primed_q ? rail_last_q[r] : pmeter_limit_pub_q.rail_curr[r];
        end
      end
    end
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
