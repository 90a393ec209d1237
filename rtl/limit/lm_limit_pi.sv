// Shared PI datapath of the limit loops, one update accepted per cycle.

module lm_limit_pi
  import lm_pkg::*;
#(
    parameter int unsigned INDEX_W = 7,
    parameter int unsigned MEAS_W  = POWER_W,
    parameter int unsigned SETP_W  = POWER_W + 2,
    parameter int unsigned FRAC_W  = 16,
    parameter int unsigned STATE_W = BUDGET_W + FRAC_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic           [GAIN_CTRL_W-1:0] therm_kp,
    input  logic           [GAIN_CTRL_W-1:0] therm_ki,
    input  logic           [GAIN_CTRL_W-1:0] curr_kp,
    input  logic           [GAIN_CTRL_W-1:0] curr_ki,
    input  logic           [GAIN_CTRL_W-1:0] burst_kp,
    input  logic           [GAIN_CTRL_W-1:0] burst_ki,
    input  logic           [GAIN_CTRL_W-1:0] sust_kp,
    input  logic           [GAIN_CTRL_W-1:0] sust_ki,
    input  logic           [   BUDGET_W-1:0] ceiling_margin,
    input  logic           [   BUDGET_W-1:0] package_margin,
    input  logic           [   BUDGET_W-1:0] package_range,
    input  logic                             issue_valid,
    input  logic           [    INDEX_W-1:0] issue_index,
    input  lm_limit_loop_e                   issue_loop,
    input  logic           [     MEAS_W-1:0] issue_meas,
    input  logic           [     MEAS_W-1:0] issue_prev,
    input  logic signed    [     SETP_W-1:0] issue_setpoint,
    input  logic           [    STATE_W-1:0] issue_state,
    input  logic           [   BUDGET_W-1:0] issue_applied,
    input  logic                             issue_chase,
    input  logic                             issue_approach,
    output logic                             wb_valid,
    output logic           [    INDEX_W-1:0] wb_index,
    output logic           [    STATE_W-1:0] wb_state,
    output logic                             wb_unclamped,
    output logic                             wb_chase,
    output logic                             wb_approach
);

  localparam int unsigned ERR_W = 24;
  localparam int unsigned ERR_RAW_W = SETP_W + 1;
  localparam int unsigned SCALE_W = SETP_W - 1;  // a positive setpoint
  localparam int unsigned DMEAS_RAW_W = MEAS_W + 1;
  localparam int unsigned SPLIT_W = ERR_W / 2;  // error bits per partial product
  localparam int unsigned LANE_W = GAIN_CTRL_W + 1;  // signed multiplier operand
  localparam int unsigned PART_W = GAIN_CTRL_W + SPLIT_W + 1;
  localparam int unsigned PROD_W = ERR_W + GAIN_CTRL_W + 1;
  localparam int unsigned TERM_W = STATE_W + 2;  // saturated product, +-2^33
  localparam int unsigned SUM_W = STATE_W + 4;
  localparam int unsigned BOUND_W = BUDGET_W + 2;
  localparam int unsigned RISE_SHIFT = 3;  // rise error bound, 1/8 of the setpoint
  localparam int unsigned BAND_SHIFT = 6;  // dead band below the setpoint, 1/64
  localparam int unsigned BAND_ABOVE_SHIFT = 7;  // and above it, 1/128
  localparam int unsigned SETTLE_SHIFT = 8;  // a chase ends within 1/256 of the setpoint
  localparam int unsigned FAR_SHIFT = 2;  // an approach starts 1/4 below the setpoint

  localparam logic [BUDGET_W-1:0] CEIL_RANGE = BUDGET_W'({RATIO_W{1'b1}});

  localparam logic signed [ERR_W-1:0] ERR_MAX = {1'b0, {(ERR_W - 1) {1'b1}}};
  localparam logic signed [ERR_RAW_W-1:0] ERR_RAW_MAX = {1'b0, {(ERR_RAW_W - 1) {1'b1}}};
  localparam logic signed [ERR_W-1:0] ERR_MIN = $signed({1'b1, {(ERR_W - 1) {1'b0}}});
  localparam logic signed [TERM_W-1:0] TERM_MAX = {1'b0, {(TERM_W - 1) {1'b1}}};
  localparam logic signed [TERM_W-1:0] TERM_MIN = $signed({1'b1, {(TERM_W - 1) {1'b0}}});

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Every stage register is loaded in every cycle of the pass. Only valid_q
  // says which stages hold an update, and nothing reads a stage without it,
  // so the stages need no enable.

  // Operands as issued
  typedef struct packed {
    index_t                   index;
    lm_limit_loop_e           loop;
    logic [MEAS_W-1:0]        meas;
    logic [MEAS_W-1:0]        prev;
    logic signed [SETP_W-1:0] setpoint;
    logic [STATE_W-1:0]       state;
    logic [BUDGET_W-1:0]      applied;
    logic                     chase;
    logic                     approach;
  } operand_stage_t;

  // Raw error, rise error and measurement step
  typedef struct packed {
    index_t                        index;
    lm_limit_loop_e                loop;
    logic signed [ERR_RAW_W-1:0]   error;
    logic signed [ERR_RAW_W-1:0]   rise_error;
    logic [SCALE_W-1:0]            scale;
    logic                          chase;
    logic                          approach;
    logic signed [DMEAS_RAW_W-1:0] dmeas;
    logic [STATE_W-1:0]            state;
    logic [BUDGET_W-1:0]           applied;
  } error_stage_t;

  // Saturated error and step
  typedef struct packed {
    index_t                  index;
    lm_limit_loop_e          loop;
    logic                    chase;
    logic                    approach;
    logic signed [ERR_W-1:0] error;
    logic signed [ERR_W-1:0] dmeas;
    logic [GAIN_CTRL_W-1:0]  ki;
    logic [STATE_W-1:0]      state;
    logic [BUDGET_W-1:0]     applied;
  } sat_stage_t;

  // Integral partial products
  typedef struct packed {
    index_t                   index;
    lm_limit_loop_e           loop;
    logic                     chase;
    logic                     approach;
    logic signed [PART_W-1:0] integral_low;
    logic signed [PART_W-1:0] integral_high;
    logic signed [ERR_W-1:0]  dmeas;
    logic [GAIN_CTRL_W-1:0]   kp;
    logic [STATE_W-1:0]       state;
    logic [BUDGET_W-1:0]      applied;
  } integral_part_stage_t;

  // Integral term and proportional partial products
  typedef struct packed {
    index_t                   index;
    lm_limit_loop_e           loop;
    logic                     chase;
    logic                     approach;
    logic signed [TERM_W-1:0] integral;
    logic signed [PART_W-1:0] proportional_low;
    logic signed [PART_W-1:0] proportional_high;
    logic [STATE_W-1:0]       state;
    logic [BUDGET_W-1:0]      applied;
  } integral_stage_t;

  // Proportional term and state plus integral
  typedef struct packed {
    index_t                   index;
    lm_limit_loop_e           loop;
    logic                     chase;
    logic                     approach;
    sum_t                     partial;
    logic signed [TERM_W-1:0] proportional;
    logic [BUDGET_W-1:0]      applied;
  } proportional_stage_t;

  // Unclamped new state and tracking window
  typedef struct packed {
    index_t                    index;
    logic                      package_loop;
    logic                      chase;
    logic                      approach;
    sum_t                      value;
    logic signed [BOUND_W-1:0] low;
    logic signed [BOUND_W-1:0] high;
  } raw_stage_t;

  // Tracked state, with where the unclamped value lay
  typedef struct packed {
    index_t index;
    logic   package_loop;
    logic   chase;
    logic   approach;
    sum_t   value;
    logic   below;
    logic   above;
    logic   raw_in_range;
    logic   raw_at_range;
  } track_stage_t;

  logic                 [          8:1] valid_q;

  operand_stage_t                       operand_q;
  error_stage_t                         error_d;
  error_stage_t                         error_q;
  sat_stage_t                           sat_d;
  sat_stage_t                           sat_q;
  integral_part_stage_t                 integral_part_d;
  integral_part_stage_t                 integral_part_q;
  integral_stage_t                      integral_d;
  integral_stage_t                      integral_q;
  proportional_stage_t                  proportional_d;
  proportional_stage_t                  proportional_q;
  raw_stage_t                           raw_d;
  raw_stage_t                           raw_q;
  track_stage_t                         track_d;
  track_stage_t                         track_q;

  logic signed          [ERR_RAW_W-1:0] error_band;
  logic signed          [ERR_RAW_W-1:0] rise_max;
  logic signed          [ERR_RAW_W-1:0] band_high;
  logic signed          [ERR_RAW_W-1:0] band_above;
  logic signed          [ERR_RAW_W-1:0] settle;
  logic signed          [ERR_RAW_W-1:0] far;
  logic                                 deadband;
  logic                                 bounded;
  logic                                 in_band;
  logic                                 chasing;
  logic                                 approaching;
  logic                 [ BUDGET_W-1:0] margin;
  logic                 [ BUDGET_W-1:0] track_range;
  logic                 [ BUDGET_W-1:0] final_range;

  sum_t                                 track_low;
  sum_t                                 track_high;
  sum_t                                 raw_range_high;
  sum_t                                 range_high;
  logic                 [  STATE_W-1:0] state_new;

  logic signed          [   LANE_W-1:0] ki_operand;
  logic signed          [   LANE_W-1:0] kp_operand;
  logic signed          [   LANE_W-1:0] error_low;
  logic signed          [   LANE_W-1:0] error_high;
  logic signed          [   LANE_W-1:0] dmeas_low;
  logic signed          [   LANE_W-1:0] dmeas_high;

  function automatic logic signed [ERR_W-1:0] sat_error(input logic signed [ERR_RAW_W-1:0] value);
    if (value > ERR_RAW_W'(ERR_MAX)) begin
      return ERR_MAX;
    end else if (value < ERR_RAW_W'(ERR_MIN)) begin
      return ERR_MIN;
    end
    return $signed(value[ERR_W-1:0]);
  endfunction

  function automatic logic signed [TERM_W-1:0] sat_term(input logic signed [PROD_W-1:0] value);
    if (value > PROD_W'(TERM_MAX)) begin
      return TERM_MAX;
    end else if (value < PROD_W'(TERM_MIN)) begin
      return TERM_MIN;
    end
    return $signed(value[TERM_W-1:0]);
  endfunction

  // VALID PIPE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[7:1], issue_valid};
    end
  end

  // OPERANDS
  always_ff @(posedge clk) begin
    operand_q.index    <= issue_index;
    operand_q.loop     <= issue_loop;
    operand_q.meas     <= issue_meas;
    operand_q.prev     <= issue_prev;
    operand_q.setpoint <= issue_setpoint;
    operand_q.state    <= issue_state;
    operand_q.applied  <= issue_applied;
    operand_q.chase    <= issue_chase;
    operand_q.approach <= issue_approach;
  end

  // ERROR AND MEASUREMENT STEP
  // The rise error of a current loop is written as one sum of three terms, so
  // it maps to a carry-save stage and one adder instead of two in series.
  always_comb begin
    error_band = '0;
    if (operand_q.loop == LIMIT_RAIL && operand_q.setpoint > 0) begin
      error_band = ERR_RAW_W'(operand_q.setpoint >>> BAND_SHIFT);
    end
  end

  always_comb begin
    error_d.index = operand_q.index;
    error_d.loop = operand_q.loop;
    error_d.error = ERR_RAW_W'(operand_q.setpoint) - $signed(ERR_RAW_W'(operand_q.meas));
    error_d.rise_error = error_d.error;
    if (operand_q.loop == LIMIT_RAIL) begin
      error_d.rise_error = (ERR_RAW_W'(operand_q.setpoint) - $signed(ERR_RAW_W'(operand_q.meas)) -
                            error_band) >>> 1;
    end
    error_d.scale = '0;
    if (operand_q.setpoint > 0) begin
      error_d.scale = SCALE_W'($unsigned(operand_q.setpoint));
    end
    error_d.chase = operand_q.chase;
    error_d.approach = operand_q.approach;
    error_d.dmeas = $signed(DMEAS_RAW_W'(operand_q.meas)) - $signed(DMEAS_RAW_W'(operand_q.prev));
    error_d.state = operand_q.state;
    error_d.applied = operand_q.applied;
  end

  always_ff @(posedge clk) begin
    error_q <= error_d;
  end

  // DEAD BAND, RISE BOUND AND SATURATION
  // A current loop that left its dead band above the setpoint keeps lowering
  // its output inside the band until its error is within the settle margin.
  // A current loop more than a quarter of its setpoint below it approaches
  // its band, integrating half its distance to the lower band edge until it
  // is inside the band.
  assign deadband = error_q.loop == LIMIT_RAIL;
  assign bounded  = error_q.loop != LIMIT_THERM;
  always_comb begin
    rise_max   = ERR_RAW_MAX;
    band_high  = '0;
    band_above = '0;
    settle     = '0;
    far        = ERR_RAW_MAX;
    if (bounded) begin
      rise_max = $signed(ERR_RAW_W'(error_q.scale >> RISE_SHIFT));
    end
    if (deadband) begin
      band_high  = $signed(ERR_RAW_W'(error_q.scale >> BAND_SHIFT));
      band_above = $signed(ERR_RAW_W'(error_q.scale >> BAND_ABOVE_SHIFT));
      settle     = $signed(ERR_RAW_W'(error_q.scale >> SETTLE_SHIFT));
      far        = $signed(ERR_RAW_W'(error_q.scale >> FAR_SHIFT));
    end
  end

  assign in_band = (error_q.error < band_high) && (error_q.error + band_above > 0);
  assign chasing = error_q.chase && (error_q.error + settle < 0);
  assign approaching = deadband && (error_q.error >= band_high)
      && (error_q.approach || (error_q.error > far));

  always_comb begin
    sat_d.index = error_q.index;
    sat_d.loop  = error_q.loop;
    if (in_band && !chasing) begin
      sat_d.error = '0;
    end else if (error_q.error < band_high) begin
      sat_d.error = sat_error(error_q.error);
    end else if (approaching && (error_q.rise_error <= rise_max)) begin
      sat_d.error = sat_error(error_q.rise_error);
    end else if (!approaching && (error_q.error <= rise_max)) begin
      sat_d.error = sat_error(error_q.error);
    end else begin
      sat_d.error = sat_error(rise_max);
    end
    sat_d.chase = sat_d.error < 0;
    sat_d.approach = approaching;
    sat_d.dmeas = sat_error(ERR_RAW_W'(error_q.dmeas));
    unique case (error_q.loop)
      LIMIT_THERM: sat_d.ki = therm_ki;
      LIMIT_RAIL:  sat_d.ki = curr_ki;
      LIMIT_BURST: sat_d.ki = burst_ki;
      LIMIT_SUST:  sat_d.ki = sust_ki;
    endcase
    sat_d.state   = error_q.state;
    sat_d.applied = error_q.applied;
  end

  always_ff @(posedge clk) begin
    sat_q <= sat_d;
  end

  // INTEGRAL PARTIAL PRODUCTS
  // Each 24-bit operand is split into a signed high and an unsigned low half,
  // so every multiplier is 16 x 12.
  assign ki_operand = $signed({1'b0, sat_q.ki});
  assign error_low  = $signed({{(LANE_W - SPLIT_W) {1'b0}}, sat_q.error[SPLIT_W-1:0]});
  assign error_high = LANE_W'($signed(sat_q.error[ERR_W-1:SPLIT_W]));

  always_comb begin
    integral_part_d.index         = sat_q.index;
    integral_part_d.loop          = sat_q.loop;
    integral_part_d.chase         = sat_q.chase;
    integral_part_d.approach      = sat_q.approach;
    integral_part_d.integral_low  = ki_operand * error_low;
    integral_part_d.integral_high = ki_operand * error_high;
    integral_part_d.dmeas         = sat_q.dmeas;
    unique case (sat_q.loop)
      LIMIT_THERM: integral_part_d.kp = therm_kp;
      LIMIT_RAIL:  integral_part_d.kp = curr_kp;
      LIMIT_BURST: integral_part_d.kp = burst_kp;
      LIMIT_SUST:  integral_part_d.kp = sust_kp;
    endcase
    integral_part_d.state   = sat_q.state;
    integral_part_d.applied = sat_q.applied;
  end

  always_ff @(posedge clk) begin
    integral_part_q <= integral_part_d;
  end

  // INTEGRAL TERM AND PROPORTIONAL PARTIAL PRODUCTS
  assign kp_operand = $signed({1'b0, integral_part_q.kp});
  assign dmeas_low  = $signed({{(LANE_W - SPLIT_W) {1'b0}}, integral_part_q.dmeas[SPLIT_W-1:0]});
  assign dmeas_high = LANE_W'($signed(integral_part_q.dmeas[ERR_W-1:SPLIT_W]));

  always_comb begin
    integral_d.index = integral_part_q.index;
    integral_d.loop = integral_part_q.loop;
    integral_d.chase = integral_part_q.chase;
    integral_d.approach = integral_part_q.approach;
    integral_d.integral = sat_term((PROD_W'(integral_part_q.integral_high) <<< SPLIT_W) +
                                   PROD_W'(integral_part_q.integral_low));
    integral_d.proportional_low = kp_operand * dmeas_low;
    integral_d.proportional_high = kp_operand * dmeas_high;
    integral_d.state = integral_part_q.state;
    integral_d.applied = integral_part_q.applied;
  end

  always_ff @(posedge clk) begin
    integral_q <= integral_d;
  end

  // PROPORTIONAL TERM AND STATE PLUS INTEGRAL
  always_comb begin
    proportional_d.index = integral_q.index;
    proportional_d.loop = integral_q.loop;
    proportional_d.chase = integral_q.chase;
    proportional_d.approach = integral_q.approach;
    proportional_d.partial = $signed(SUM_W'(integral_q.state)) + SUM_W'(integral_q.integral);
    proportional_d.proportional = sat_term((PROD_W'(integral_q.proportional_high) <<< SPLIT_W) +
                                           PROD_W'(integral_q.proportional_low));
    proportional_d.applied = integral_q.applied;
  end

  always_ff @(posedge clk) begin
    proportional_q <= proportional_d;
  end

  // NEW STATE AND TRACKING WINDOW
  assign margin = (proportional_q.loop == LIMIT_THERM || proportional_q.loop == LIMIT_RAIL) ?
      ceiling_margin : package_margin;

  always_comb begin
    raw_d.index = proportional_q.index;
    raw_d.package_loop = proportional_q.loop == LIMIT_BURST || proportional_q.loop == LIMIT_SUST;
    raw_d.chase = proportional_q.chase;
    raw_d.approach = proportional_q.approach;
    raw_d.value = proportional_q.partial - SUM_W'(proportional_q.proportional);
    raw_d.low = $signed(BOUND_W'(proportional_q.applied)) - $signed(BOUND_W'(margin));
    raw_d.high = $signed(BOUND_W'(proportional_q.applied)) + $signed(BOUND_W'(margin));
  end

  always_ff @(posedge clk) begin
    raw_q <= raw_d;
  end

  // TRACKING CLAMP
  assign track_range = raw_q.package_loop ? package_range : CEIL_RANGE;
  assign track_low = SUM_W'(raw_q.low) <<< FRAC_W;
  assign track_high = SUM_W'(raw_q.high) <<< FRAC_W;
  assign raw_range_high = $signed(SUM_W'(track_range) << FRAC_W);

  always_comb begin
    track_d.index        = raw_q.index;
    track_d.package_loop = raw_q.package_loop;
    track_d.chase        = raw_q.chase;
    track_d.approach     = raw_q.approach;
    track_d.value        = raw_q.value;
    track_d.below        = raw_q.value < track_low;
    track_d.above        = raw_q.value > track_high;
    track_d.raw_in_range = (raw_q.value >= 0) && (raw_q.value <= raw_range_high);
    track_d.raw_at_range = raw_q.value == raw_range_high;
    if (track_d.below) begin
      track_d.value = track_low;
    end else if (track_d.above) begin
      track_d.value = track_high;
    end
  end

  always_ff @(posedge clk) begin
    track_q <= track_d;
  end

  // SATURATION AND WRITE-BACK
  assign final_range = track_q.package_loop ? package_range : CEIL_RANGE;
  assign range_high  = $signed(SUM_W'(final_range) << FRAC_W);

  // Both clamps leave a value in [0, range << 16], so the top bits are zero.
  always_comb begin
    state_new = STATE_W'($unsigned(track_q.value));
    if (track_q.value < 0) begin
      state_new = '0;
    end else if (track_q.value > range_high) begin
      state_new = STATE_W'($unsigned(range_high));
    end
  end

  // The result equals the unclamped value also when the window lies above the
  // range and the value sits exactly on the range limit.
  assign wb_unclamped = track_q.raw_in_range && !track_q.above
      && (!track_q.below || track_q.raw_at_range);

  assign wb_valid = valid_q[8];
  assign wb_index = track_q.index;
  assign wb_state = state_new;
  assign wb_chase = track_q.chase;
  assign wb_approach = track_q.approach;

endmodule
