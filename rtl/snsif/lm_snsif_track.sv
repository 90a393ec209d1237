// Shared baseline and threshold datapath that visits the droop sensors in turn.

module lm_snsif_track
  import lm_pkg::*;
#(
    localparam int unsigned BASE_W = SENSOR_W + 9,  // signed, 8 fraction bits
    localparam int unsigned THR_W  = SENSOR_W + 1
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             test_mode,
    input  logic                                             intake_en,
    input  logic [   CYCLE_W-1:0]                            freeze_max,
    input  logic                                             l1_ref,
    input  logic [   CYCLE_W-1:0]                            l1_window,
    input  logic [ NUM_RAILS-1:0][   KGAIN_W-1:0]            k_gain,
    input  logic [ NUM_RAILS-1:0][  IRGAIN_W-1:0]            ir_gain,
    input  logic [NUM_LEVELS-1:0][   VCODE_W-1:0]            margin_set,
    input  logic [NUM_LEVELS-1:0][   VCODE_W-1:0]            margin_rel,
    input  logic [           3:0]                            base_shift,
    input  logic [   CYCLE_W-1:0]                            warmup,
    input  logic [ NUM_RAILS-1:0][  VMODEL_W-1:0]            vmodel,
    input  logic [ NUM_RAILS-1:0][   VCODE_W-1:0]            need,
    input  logic [ NUM_RAILS-1:0][     TEL_W-1:0]            rail_curr,
    input  logic [ NUM_CORES-1:0][OWN_DROP_W-1:0]            own_drop,
    input  logic [ NUM_RAILS-1:0]                            need_droop,
    input  logic [ NUM_RAILS-1:0]                            vnet_droop,
    input  logic [ NUM_RAILS-1:0]                            rail_held,
    input  logic [ NUM_CORES-1:0][  SENSOR_W-1:0]            code_s0,
    input  logic [ NUM_CORES-1:0]                            sensor_in_range,
    input  logic [ NUM_CORES-1:0][           1:0]            sensor_state,
    input  logic [ NUM_CORES-1:0]                            sensor_enabled,
    output logic                                             visit_write,
    output logic [CORE_IDX_W-1:0]                            visit_sensor,
    output logic [           1:0]                            visit_state,
    output logic [ NUM_CORES-1:0][    BASE_W-1:0]            baseline_q,
    output logic [ NUM_CORES-1:0][NUM_LEVELS-1:0][THR_W-1:0] thr_set_q,
    output logic [ NUM_CORES-1:0][NUM_LEVELS-1:0][THR_W-1:0] thr_rel_q,
    output logic [ NUM_CORES-1:0][   VCODE_W-1:0]            need_used_q,
    output logic [ NUM_RAILS-1:0]                            timeout_q
);

  localparam int unsigned PHASE_W = 3;
  localparam int unsigned MUL_W = 16;
  localparam int unsigned MUL_B_W = MUL_W + 1;  // signed, takes the unsigned current and signed sums
  localparam int unsigned PROD_W = MUL_W + MUL_B_W + 1;
  localparam int unsigned KV_W = 18;  // u10.8
  localparam int unsigned RES_RAW_W = 20;  // code * 2^8 - KV, signed
  localparam int unsigned DIFF_W = BASE_W + 1;
  localparam int unsigned STEP_W = BASE_W + 2;
  localparam int unsigned THR_OFFSET_W = 20;  // signed, 8 fraction bits
  localparam int unsigned SUM_W = 22;  // baseline + offset, signed
  localparam int unsigned WARM_W = CYCLE_W + 2;  // holds 2^17 at base_shift 15
  localparam int unsigned FREEZE_W = CYCLE_W;
  localparam int unsigned VNET_COUNT_W = 8;
  localparam int unsigned POS_W = (CORES_PER_RAIL > 1) ? $clog2(CORES_PER_RAIL) : 1;
  localparam int unsigned NUM_OFFSETS = 2 * NUM_LEVELS;

  // Visit phases, by multiplier operand
  typedef enum logic [PHASE_W-1:0] {
    PH_RAIL   = 3'd0,  // rail operands taken
    PH_IR     = 3'd1,
    PH_SET0   = 3'd2,
    PH_SET1   = 3'd3,
    PH_KV     = 3'd4,
    PH_SENSOR = 3'd5   // sensor operands taken, write-back
  } phase_e;

  localparam logic [1:0] ST_WARMUP = 2'b01;
  localparam logic [1:0] ST_ACTIVE = 2'b11;

  localparam logic signed [BASE_W-1:0] BASE_MAX = $signed({1'b0, {(BASE_W - 1) {1'b1}}});
  localparam logic signed [BASE_W-1:0] BASE_MIN = $signed({1'b1, {(BASE_W - 1) {1'b0}}});
  localparam logic [PROD_W-1:0] KV_ROUND = 8;
  localparam logic [THR_W-1:0] THR_MAX = {1'b1, {SENSOR_W{1'b0}}};

  typedef logic [CORE_IDX_W-1:0] sensor_idx_t;
  typedef logic [RAIL_IDX_W-1:0] rail_idx_t;

  // Rail operands, first visit cycle
  typedef struct packed {
    logic [VMODEL_W-1:0]                vmodel;
    logic [OWN_DROP_W-1:0]              own_drop;
    logic [TEL_W-1:0]                   curr;
    logic [VCODE_W-1:0]                 need;
    logic [KGAIN_W-1:0]                 k_gain;
    logic [IRGAIN_W-1:0]                ir_gain;
    logic [NUM_LEVELS-1:0][VCODE_W-1:0] margin_set;
    logic [NUM_LEVELS-1:0][VCODE_W-1:0] margin_rel;
    logic                               l1_ref;
  } rail_ops_t;

  // Sensor operands, taken five cycles later
  typedef struct packed {
    sensor_idx_t         sensor;
    logic [SENSOR_W-1:0] code;
    logic [1:0]          state;
    logic [BASE_W-1:0]   baseline;
    logic [WARM_W-1:0]   warm_left;
    logic [3:0]          warm_shift;
    logic                update;
    logic [3:0]          shift;
    logic [WARM_W-1:0]   warm_floor;
    logic [WARM_W-1:0]   warm_load;
    logic [VCODE_W-1:0]  need;
    logic                l1_ref;
  } sensor_ops_t;

  // New sensor values before the threshold adds
  typedef struct packed {
    logic [BASE_W-1:0] baseline;
    logic [WARM_W-1:0] warm_left;
    logic [3:0]        warm_shift;
    logic [1:0]        state;
  } update_t;

  logic        [NUM_CORES-1:0][WARM_W-1:0] warm_left_q;
  logic        [NUM_CORES-1:0][       3:0] warm_shift_q;

  // SCHEDULE
  phase_e                                  phase_q;
  sensor_idx_t                             sensor_q;
  rail_idx_t                               rail_q;
  logic        [    POS_W-1:0]             pos_q;
  logic                                    slot_end;

  logic        [  PHASE_W-1:0]             phase_bits;

  assign slot_end   = (phase_q == PH_SENSOR);
  assign phase_bits = phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q  <= PH_RAIL;
      sensor_q <= '0;
      rail_q   <= '0;
      pos_q    <= '0;
    end else if (!intake_en) begin
      phase_q  <= PH_RAIL;
      sensor_q <= '0;
      rail_q   <= '0;
      pos_q    <= '0;
    end else if (slot_end) begin
      phase_q <= PH_RAIL;
      if (sensor_q == sensor_idx_t'(NUM_CORES - 1)) begin
        sensor_q <= '0;
        rail_q   <= '0;
        pos_q    <= '0;
      end else if (pos_q == POS_W'(CORES_PER_RAIL - 1)) begin
        sensor_q <= sensor_q + 1'b1;
        rail_q   <= rail_q + 1'b1;
        pos_q    <= '0;
      end else begin
        sensor_q <= sensor_q + 1'b1;
        pos_q    <= pos_q + 1'b1;
      end
    end else begin
      phase_q <= phase_e'(phase_bits + 1'b1);
    end
  end

  // FREEZE
  // Droop at a level on need freezes for up to freeze_max cycles, level 1 on
  // Vnet for up to W, and a held rail for as long as it is held.
  logic [NUM_RAILS-1:0][    FREEZE_W-1:0] freeze_count_q;
  logic [NUM_RAILS-1:0][VNET_COUNT_W-1:0] vnet_count_q;
  logic [NUM_RAILS-1:0]                   frozen_need;
  logic [NUM_RAILS-1:0]                   frozen_vnet;
  logic [NUM_RAILS-1:0]                   frozen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freeze_count_q <= '0;
      vnet_count_q   <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (!need_droop[r]) begin
          freeze_count_q[r] <= '0;
        end else if (freeze_count_q[r] != '1) begin
          freeze_count_q[r] <= freeze_count_q[r] + 1'b1;
        end
        if (!vnet_droop[r]) begin
          vnet_count_q[r] <= '0;
        end else if (vnet_count_q[r] != '1) begin
          vnet_count_q[r] <= vnet_count_q[r] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      frozen_need[r] = need_droop[r] && (freeze_count_q[r] < freeze_max);
      frozen_vnet[r] = vnet_droop[r] && (CYCLE_W'(vnet_count_q[r]) < l1_window);
      frozen[r]      = frozen_need[r] || frozen_vnet[r] || rail_held[r];
    end
  end

  // Freeze timeout, the first cycle of a need-level droop no longer frozen
  logic [NUM_RAILS-1:0] frozen_need_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_need_q <= '0;
      timeout_q     <= '0;
    end else begin
      frozen_need_q <= frozen_need;
      timeout_q     <= frozen_need_q & need_droop & ~frozen_need;
    end
  end

  // RAIL OPERANDS
  rail_ops_t rail_ops_q;

  always_ff @(posedge clk) begin
    if (intake_en && phase_q == PH_RAIL) begin
      rail_ops_q.vmodel     <= vmodel[rail_q];
      rail_ops_q.own_drop   <= own_drop[sensor_q];
      rail_ops_q.curr       <= rail_curr[rail_q];
      rail_ops_q.need       <= need[rail_q];
      rail_ops_q.k_gain     <= k_gain[rail_q];
      rail_ops_q.ir_gain    <= ir_gain[rail_q];
      rail_ops_q.margin_set <= margin_set;
      rail_ops_q.margin_rel <= margin_rel;
      rail_ops_q.l1_ref     <= l1_ref;
    end
  end

  // MULTIPLIER
  // Six products per visit, one per cycle: IR drop, K x Vnet and the four
  // threshold offsets K x (reference + margin). The level-1 offsets on Vnet
  // take K x margin here and KV is added when they are stored.
  logic [   MUL_W-1:0] mul_a;
  logic [ MUL_B_W-1:0] mul_b;
  logic [   MUL_W-1:0] mul_a_q;
  logic [ MUL_B_W-1:0] mul_b_q;
  logic [  PROD_W-1:0] mul_p_q;
  logic [VMODEL_W-1:0] vcore_q;
  logic [ MUL_B_W-1:0] need_base;
  logic [ MUL_B_W-1:0] l1_base;

  function automatic logic [MUL_B_W-1:0] margin_ext(input logic [VCODE_W-1:0] margin);
    return {{(MUL_B_W - VCODE_W) {margin[VCODE_W-1]}}, margin};
  endfunction

  assign need_base = MUL_B_W'(rail_ops_q.need);
  assign l1_base   = rail_ops_q.l1_ref ? '0 : need_base;

  always_comb begin
    mul_a = MUL_W'(rail_ops_q.k_gain);
    case (phase_q)
      PH_IR: begin
        mul_a = MUL_W'(rail_ops_q.ir_gain);
        mul_b = MUL_B_W'(rail_ops_q.curr);
      end
      PH_SET0: mul_b = l1_base + margin_ext(rail_ops_q.margin_set[0]);
      PH_SET1: mul_b = need_base + margin_ext(rail_ops_q.margin_set[1]);
      PH_KV: mul_b = MUL_B_W'(vcore_q);
      PH_SENSOR: mul_b = l1_base + margin_ext(rail_ops_q.margin_rel[0]);
      PH_RAIL: mul_b = need_base + margin_ext(rail_ops_q.margin_rel[1]);
      default: mul_b = '0;
    endcase
  end

  logic signed [PROD_W-1:0] mul_p;

  assign mul_p = $signed({1'b0, mul_a_q}) * $signed(mul_b_q);

  always_ff @(posedge clk) begin
    if (intake_en) begin
      mul_a_q <= mul_a;
      mul_b_q <= mul_b;
      mul_p_q <= $unsigned(mul_p);
    end
  end

  // CORE NET VOLTAGE
  // Vmodel less the own drop is taken two cycles before the IR product lands,
  // so Vcore = max(Vmodel - IR - own drop, 0) costs one subtract at PH_SET1.
  logic        [VMODEL_W-1:0] ir_drop;
  logic signed [  VMODEL_W:0] vbase_q;
  logic signed [VMODEL_W+1:0] vcore_diff;

  assign ir_drop    = mul_p_q[MUL_W+:VMODEL_W];
  assign vcore_diff = (VMODEL_W + 2)'(vbase_q) - $signed({2'b00, ir_drop});

  always_ff @(posedge clk) begin
    if (intake_en && phase_q == PH_IR) begin
      vbase_q <= $signed({1'b0, rail_ops_q.vmodel}) -
          $signed({1'b0, VMODEL_W'(rail_ops_q.own_drop)});
    end
  end

  always_ff @(posedge clk) begin
    if (intake_en && phase_q == PH_SET1) begin
      vcore_q <= (vcore_diff < 0) ? '0 : $unsigned(VMODEL_W'(vcore_diff));
    end
  end

  // THRESHOLD OFFSETS
  // The next visit overwrites the level-1 assert offset before the threshold
  // adds of this one, so that offset is copied once more. Both level-1
  // offsets are stored after this visit's KV has landed, which is when the
  // Vnet reference adds it.
  logic [ NUM_OFFSETS-1:0][THR_OFFSET_W-1:0] offset_q;
  logic [THR_OFFSET_W-1:0]                   offset_set0_q;
  logic [THR_OFFSET_W-1:0]                   kv_add;

  always_ff @(posedge clk) begin
    if (intake_en) begin
      case (phase_q)
        PH_KV: offset_q[0] <= mul_p_q[THR_OFFSET_W-1:0];
        PH_SENSOR: offset_q[1] <= mul_p_q[THR_OFFSET_W-1:0];
        PH_IR: offset_q[2] <= mul_p_q[THR_OFFSET_W-1:0] + kv_add;
        PH_SET0: offset_q[3] <= mul_p_q[THR_OFFSET_W-1:0];
        PH_SET1: offset_set0_q <= offset_q[0] + kv_add;
        PH_RAIL: ;
        default: ;
      endcase
    end
  end

  // WARM-UP COUNT
  // A baseline taken in a droop keeps (1 - 2^-n)^W of it after W updates, so
  // the count is at least 2^(n + 2), which leaves at most e^-4. Each sensor
  // keeps the shift its count was set for, and an update at another shift
  // raises the count to that shift's floor, because the updates left at the
  // old shift would leave far more than e^-4 after a raise.
  logic [WARM_W-1:0] warm_floor;
  logic [WARM_W-1:0] warm_load;

  assign warm_floor = WARM_W'(1'b1) << (5'(base_shift) + 5'd2);
  assign warm_load  = (WARM_W'(warmup) > warm_floor) ? WARM_W'(warmup) : warm_floor;

  // SENSOR OPERANDS
  sensor_ops_t sensor_ops_q;
  logic        visit_valid_q;
  logic        code_in_range;

  assign code_in_range = sensor_in_range[sensor_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_valid_q <= 1'b0;
    end else if (intake_en && slot_end) begin
      visit_valid_q <= sensor_enabled[sensor_q];
    end else begin
      visit_valid_q <= visit_valid_q && sensor_enabled[sensor_ops_q.sensor];
    end
  end

  always_ff @(posedge clk) begin
    if (intake_en && slot_end) begin
      sensor_ops_q.sensor     <= sensor_q;
      sensor_ops_q.code       <= code_s0[sensor_q];
      sensor_ops_q.state      <= sensor_state[sensor_q];
      sensor_ops_q.baseline   <= baseline_q[sensor_q];
      sensor_ops_q.warm_left  <= warm_left_q[sensor_q];
      sensor_ops_q.warm_shift <= warm_shift_q[sensor_q];
      sensor_ops_q.update     <= code_in_range && !frozen[rail_q];
      sensor_ops_q.shift      <= base_shift;
      sensor_ops_q.warm_floor <= warm_floor;
      sensor_ops_q.warm_load  <= warm_load;
      sensor_ops_q.need       <= rail_ops_q.need;
      sensor_ops_q.l1_ref     <= rail_ops_q.l1_ref;
    end
  end

  // RESIDUAL
  logic        [     KV_W-1:0] kv_q;
  logic signed [RES_RAW_W-1:0] residual_raw;
  logic signed [   BASE_W-1:0] residual_q;

  always_ff @(posedge clk) begin
    if (intake_en && phase_q == PH_RAIL) begin
      kv_q <= KV_W'((mul_p_q + KV_ROUND) >> 4);
    end
  end

  assign kv_add = sensor_ops_q.l1_ref ? THR_OFFSET_W'(kv_q) : '0;

  assign residual_raw = $signed(RES_RAW_W'({sensor_ops_q.code, 8'h00})) - $signed(RES_RAW_W'(kv_q));

  always_ff @(posedge clk) begin
    if (intake_en && phase_q == PH_IR) begin
      if (residual_raw < RES_RAW_W'(BASE_MIN)) begin
        residual_q <= BASE_MIN;
      end else if (residual_raw > RES_RAW_W'(BASE_MAX)) begin
        residual_q <= BASE_MAX;
      end else begin
        residual_q <= BASE_W'(residual_raw);
      end
    end
  end

  // EWMA STEP
  logic signed [DIFF_W-1:0] diff_q;
  logic signed [STEP_W-1:0] step_round;
  logic signed [STEP_W-1:0] step_q;

  always_ff @(posedge clk) begin
    if (intake_en && phase_q == PH_SET0) begin
      diff_q <= DIFF_W'(residual_q) - DIFF_W'($signed(sensor_ops_q.baseline));
    end
  end

  always_comb begin
    step_round = STEP_W'(diff_q);
    if (sensor_ops_q.shift != '0) begin
      step_round = step_round + (STEP_W'(1) <<< (sensor_ops_q.shift - 1'b1));
    end
  end

  always_ff @(posedge clk) begin
    if (intake_en && phase_q == PH_SET1) begin
      step_q <= step_round >>> sensor_ops_q.shift;
    end
  end

  // NEW BASELINE AND STATE
  update_t              update_d;
  update_t              update_q;
  logic                 shift_changed;
  logic    [WARM_W-1:0] warm_count;

  assign shift_changed = (sensor_ops_q.shift != sensor_ops_q.warm_shift);
  assign warm_count = (shift_changed && sensor_ops_q.warm_left < sensor_ops_q.warm_floor) ?
      sensor_ops_q.warm_floor : sensor_ops_q.warm_left;

  always_comb begin
    update_d.baseline   = sensor_ops_q.baseline;
    update_d.warm_left  = sensor_ops_q.warm_left;
    update_d.warm_shift = sensor_ops_q.warm_shift;
    update_d.state      = sensor_ops_q.state;
    if (sensor_ops_q.update) begin
      case (sensor_ops_q.state)
        ST_WARMUP: begin
          update_d.baseline = $unsigned(BASE_W'(STEP_W'($signed(sensor_ops_q.baseline)) + step_q));
          update_d.warm_left = (warm_count != '0) ? warm_count - 1'b1 : '0;
          update_d.warm_shift = sensor_ops_q.shift;
          update_d.state = (warm_count <= WARM_W'(1'b1)) ? ST_ACTIVE : ST_WARMUP;
        end
        ST_ACTIVE: begin
          update_d.baseline = $unsigned(BASE_W'(STEP_W'($signed(sensor_ops_q.baseline)) + step_q));
        end
        default: begin
          update_d.baseline   = $unsigned(residual_q);
          update_d.warm_left  = sensor_ops_q.warm_load;
          update_d.warm_shift = sensor_ops_q.shift;
          update_d.state      = ST_WARMUP;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (intake_en && phase_q == PH_KV) begin
      update_q <= update_d;
    end
  end

  // THRESHOLDS
  logic [NUM_OFFSETS-1:0][THR_OFFSET_W-1:0] offset_use;
  logic [NUM_OFFSETS-1:0][THR_W-1:0]    thr_new;

  assign offset_use = {offset_q[3], offset_q[2], offset_q[1], offset_set0_q};

  always_comb begin
    for (int unsigned i = 0; i < NUM_OFFSETS; i++) begin
      logic signed [SUM_W-1:0] sum;
      logic signed [SUM_W-9:0] whole;
      sum   = SUM_W'($signed(update_q.baseline)) + SUM_W'($signed(offset_use[i]));
      whole = (SUM_W - 8)'(sum >>> 8);
      if (whole < 0) begin
        thr_new[i] = '0;
      end else if (whole > $signed((SUM_W - 8)'(THR_MAX))) begin
        thr_new[i] = THR_MAX;
      end else begin
        thr_new[i] = $unsigned(THR_W'(whole));
      end
    end
  end

  // WRITE-BACK
  assign visit_write  = intake_en && slot_end && visit_valid_q
      && sensor_enabled[sensor_ops_q.sensor];
  assign visit_sensor = sensor_ops_q.sensor;
  assign visit_state = update_q.state;

  // STORE CLOCK GATES
  // Each sensor's store has its own gate, open in the cycle of its write. Every
  // gate is also held open through reset and the first cycle after it, and
  // the write data is zero in that cycle, so the stores see the reset on a
  // clock edge and then load their reset values once more.
  logic                              gate_reset_q;
  logic [  NUM_CORES-1:0]            store_en;
  logic [  NUM_CORES-1:0]            store_clk;
  logic [     BASE_W-1:0]            write_baseline;
  logic [     WARM_W-1:0]            write_warm_left;
  logic [            3:0]            write_warm_shift;
  logic [NUM_OFFSETS-1:0][THR_W-1:0] write_thr;
  logic [    VCODE_W-1:0]            write_need;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_reset_q <= 1'b1;
    end else begin
      gate_reset_q <= 1'b0;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_CORES; s++) begin
      store_en[s] = visit_write && visit_sensor == sensor_idx_t'(s);
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_CORES)
  ) u_store_gates (
      .clk       (clk),
      .test_mode (test_mode),
      .gate_reset(gate_reset_q),
      .en        (store_en),
      .clk_gated (store_clk)
  );

  always_comb begin
    if (gate_reset_q) begin
      write_baseline   = '0;
      write_warm_left  = '0;
      write_warm_shift = '0;
      write_thr        = '0;
      write_need       = '0;
    end else begin
      write_baseline   = update_q.baseline;
      write_warm_left  = update_q.warm_left;
      write_warm_shift = update_q.warm_shift;
      write_thr        = thr_new;
      write_need       = sensor_ops_q.need;
    end
  end

  // SENSOR STORES
  for (genvar s = 0; s < NUM_CORES; s++) begin : g_store
    logic [     BASE_W-1:0]            baseline_store_q;
    logic [     WARM_W-1:0]            warm_left_store_q;
    logic [            3:0]            warm_shift_store_q;
    logic [NUM_OFFSETS-1:0][THR_W-1:0] thr_store_q;
    logic [    VCODE_W-1:0]            need_store_q;

    always_ff @(posedge store_clk[s] or negedge rst_n) begin
      if (!rst_n) begin
        baseline_store_q   <= '0;
        warm_left_store_q  <= '0;
        warm_shift_store_q <= '0;
        thr_store_q        <= '0;
        need_store_q       <= '0;
      end else begin
        baseline_store_q   <= write_baseline;
        warm_left_store_q  <= write_warm_left;
        warm_shift_store_q <= write_warm_shift;
        thr_store_q        <= write_thr;
        need_store_q       <= write_need;
      end
    end

    assign baseline_q[s]   = baseline_store_q;
    assign warm_left_q[s]  = warm_left_store_q;
    assign warm_shift_q[s] = warm_shift_store_q;
    assign thr_set_q[s][0] = thr_store_q[0];
    assign thr_set_q[s][1] = thr_store_q[1];
    assign thr_rel_q[s][0] = thr_store_q[2];
    assign thr_rel_q[s][1] = thr_store_q[3];
    assign need_used_q[s]  = need_store_q;
  end

endmodule
