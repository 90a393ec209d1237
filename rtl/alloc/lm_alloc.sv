// Budget allocator, water-filling by bisection on a shared level.

module lm_alloc
  import lm_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       test_mode,
    input  logic                                       regs_units_tick_q,
    input  lm_ctrl_cfg_t                               regs_units_ctrl_q,
    input  lm_alloc_cfg_t                              regs_alloc_cfg_q,
    input  lm_limit_pub_t                              limit_alloc_pub_q,
    input  logic          [NUM_CORES-1:0][RATIO_W-1:0] valert_alloc_cap_q,
    output lm_alloc_pub_t                              alloc_units_pub_q,
    output logic                                       alloc_regs_busy_q
);

  localparam int unsigned LANES = 8;
  localparam int unsigned GROUPS = (NUM_CORES + LANES - 1) / LANES;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned BIT_W = $clog2(LEVEL_W);
  localparam int unsigned SHARE_SHIFT = 8;
  localparam int unsigned PROD_W = WEIGHT_W + LEVEL_W;
  localparam int unsigned PAIR_W = RATIO_W + 1;
  localparam int unsigned GROUP_SUM_W = RATIO_W + 3;

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [LEVEL_W-1:0] level_t;

  typedef enum logic [1:0] {
    MODE_LO,
    MODE_HI,
    MODE_SHARE
  } mode_e;

  typedef enum logic [1:0] {
    SWEEP_LO,
    SWEEP_HI,
    SWEEP_TRIAL,
    SWEEP_FINAL
  } sweep_e;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_START,
    ST_PRE,
    ST_PRE_WAIT,
    ST_TRIAL,
    ST_TRIAL_WAIT,
    ST_FINAL,
    ST_FINAL_WAIT
  } state_e;

  // Operands of one lane group
  typedef struct packed {
    logic [LANES-1:0][WEIGHT_W-1:0] weight;
    logic [LANES-1:0][RATIO_W-1:0]  lo;
    logic [LANES-1:0][RATIO_W-1:0]  hi;
    level_t                         level;
    mode_e                          mode;
    sweep_e                         sweep;
    group_t                         group;
    logic                           first;
    logic                           last;
  } operand_stage_t;

  // Weighted shares
  typedef struct packed {
    logic [LANES-1:0][PROD_W-1:0]  weighted;
    logic [LANES-1:0][RATIO_W-1:0] lo;
    logic [LANES-1:0][RATIO_W-1:0] hi;
    mode_e                         mode;
    sweep_e                        sweep;
    group_t                        group;
    logic                          first;
    logic                          last;
  } product_stage_t;

  // Clamped values summed in pairs
  typedef struct packed {
    logic [LANES/2-1:0][PAIR_W-1:0] pair;
    sweep_e                         sweep;
    logic                           first;
    logic                           last;
  } pair_stage_t;

  // Group sum
  typedef struct packed {
    logic [GROUP_SUM_W-1:0] sum;
    sweep_e                 sweep;
    logic                   first;
    logic                   last;
  } group_stage_t;

  logic enable;
  logic clk_gated;
  logic gate_en;
  logic gate_reset_q;
  logic [BUDGET_W-1:0] budget;

  // Control
  state_e state_q;
  state_e state_d;
  group_t group_q;
  group_t group_d;
  logic pre_hi_q;
  logic pre_hi_d;
  level_t level_q;
  level_t level_d;
  logic [BIT_W-1:0] bit_q;
  logic [BIT_W-1:0] bit_d;
  level_t trial;
  mode_e final_mode_q;
  mode_e final_mode_d;
  level_t final_level_q;
  level_t final_level_d;
  logic infeasible_q;
  logic infeasible_d;
  logic [BUDGET_W-1:0] sum_lo_q;
  logic [BUDGET_W-1:0] result_sum_q;
  logic busy_q;
  logic last_group;

  // Issue
  logic issue_valid;
  mode_e issue_mode;
  sweep_e issue_sweep;
  level_t issue_level;
  operand_stage_t operand_d;

  // Pipeline
  logic operand_valid_q;
  logic product_valid_q;
  logic pair_valid_q;
  logic group_valid_q;
  operand_stage_t operand_q;
  product_stage_t product_d;
  product_stage_t product_q;
  logic [LANES-1:0][RATIO_W-1:0] value;
  pair_stage_t pair_d;
  pair_stage_t pair_q;
  group_stage_t group_stage_d;
  group_stage_t group_stage_q;
  logic [BUDGET_W-1:0] acc_q;
  logic done_q;
  sweep_e done_sweep_q;

  logic [NUM_CORES-1:0][RATIO_W-1:0] target_q;

  assign enable = regs_units_ctrl_q.en_block && regs_units_ctrl_q.en_alloc;
  assign budget = limit_alloc_pub_q.budget;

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

  // CONTROL
  assign last_group = (group_q == group_t'(GROUPS - 1));
  assign trial      = level_q | (level_t'(1) << bit_q);

  always_comb begin
    state_d       = state_q;
    group_d       = group_q;
    pre_hi_d      = pre_hi_q;
    level_d       = level_q;
    bit_d         = bit_q;
    final_mode_d  = final_mode_q;
    final_level_d = final_level_q;
    infeasible_d  = infeasible_q;
    issue_valid   = 1'b0;
    issue_mode    = MODE_LO;
    issue_sweep   = SWEEP_LO;
    issue_level   = '0;

    unique case (state_q)
      ST_IDLE: begin
        if (regs_units_tick_q) begin
          state_d = ST_START;
        end
      end

      ST_START: begin
        group_d  = '0;
        pre_hi_d = 1'b0;
        if (enable) begin
          state_d = ST_PRE;
        end else begin
          final_mode_d  = MODE_HI;
          final_level_d = '0;
          infeasible_d  = 1'b0;
          state_d       = ST_FINAL;
        end
      end

      // Floor sum, then cap sum
      ST_PRE: begin
        issue_valid = 1'b1;
        issue_mode  = pre_hi_q ? MODE_HI : MODE_LO;
        issue_sweep = pre_hi_q ? SWEEP_HI : SWEEP_LO;
        if (last_group) begin
          group_d  = '0;
          pre_hi_d = 1'b1;
          if (pre_hi_q) begin
            state_d = ST_PRE_WAIT;
          end
        end else begin
          group_d = group_q + group_t'(1);
        end
      end

      ST_PRE_WAIT: begin
        if (done_q && (done_sweep_q == SWEEP_HI)) begin
          if (sum_lo_q > budget) begin
            final_mode_d  = MODE_LO;
            final_level_d = '0;
            infeasible_d  = 1'b1;
            state_d       = ST_FINAL;
          end else if (acc_q <= budget) begin
            final_mode_d  = MODE_HI;
            final_level_d = '1;
            infeasible_d  = 1'b0;
            state_d       = ST_FINAL;
          end else begin
            level_d      = '0;
            bit_d        = BIT_W'(LEVEL_W - 1);
            infeasible_d = 1'b0;
            state_d      = ST_TRIAL;
          end
        end
      end

      // Bisection, most significant bit first
      ST_TRIAL: begin
        issue_valid = 1'b1;
        issue_mode  = MODE_SHARE;
        issue_sweep = SWEEP_TRIAL;
        issue_level = trial;
        if (last_group) begin
          group_d = '0;
          state_d = ST_TRIAL_WAIT;
        end else begin
          group_d = group_q + group_t'(1);
        end
      end

      ST_TRIAL_WAIT: begin
        if (done_q && (done_sweep_q == SWEEP_TRIAL)) begin
          if (acc_q <= budget) begin
            level_d = trial;
          end
          if (bit_q == '0) begin
            final_mode_d  = MODE_SHARE;
            final_level_d = level_d;
            state_d       = ST_FINAL;
          end else begin
            bit_d   = bit_q - {{(BIT_W - 1) {1'b0}}, 1'b1};
            state_d = ST_TRIAL;
          end
        end
      end

      // Targets written on the way through
      ST_FINAL: begin
        issue_valid = 1'b1;
        issue_mode  = final_mode_q;
        issue_sweep = SWEEP_FINAL;
        issue_level = final_level_q;
        if (last_group) begin
          group_d = '0;
          state_d = ST_FINAL_WAIT;
        end else begin
          group_d = group_q + group_t'(1);
        end
      end

      ST_FINAL_WAIT: begin
        if (done_q && (done_sweep_q == SWEEP_FINAL)) begin
          state_d = ST_IDLE;
        end
      end
    endcase

    // A tick in any state starts a new pass, so one still running is dropped.
    if (regs_units_tick_q) begin
      state_d = ST_START;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      group_q       <= '0;
      pre_hi_q      <= 1'b0;
      level_q       <= '0;
      bit_q         <= '0;
      final_mode_q  <= MODE_LO;
      final_level_q <= '0;
      infeasible_q  <= 1'b0;
      busy_q        <= 1'b0;
    end else begin
      state_q       <= state_d;
      group_q       <= group_d;
      pre_hi_q      <= pre_hi_d;
      level_q       <= level_d;
      bit_q         <= bit_d;
      final_mode_q  <= final_mode_d;
      final_level_q <= final_level_d;
      infeasible_q  <= infeasible_d;
      busy_q        <= (state_d != ST_IDLE);
    end
  end

  assign alloc_regs_busy_q = busy_q;

  // OPERAND SELECT
  // Lanes past the last core carry zero bounds, so they add nothing. The
  // three compares of a lane run side by side, so the lower bound takes the
  // least of floor, cap and alert cap without a second compare in series.
  logic [LANES-1:0][RATIO_W-1:0] cap_sel;
  logic [LANES-1:0][RATIO_W-1:0] alert_sel;
  logic [LANES-1:0][RATIO_W-1:0] floor_sel;
  logic [LANES-1:0] alert_below_cap;
  logic [LANES-1:0] cap_below_floor;
  logic [LANES-1:0] alert_below_floor;

  always_comb begin
    operand_d       = '0;
    operand_d.level = issue_level;
    operand_d.mode  = issue_mode;
    operand_d.sweep = issue_sweep;
    operand_d.group = group_q;
    operand_d.first = (group_q == '0);
    operand_d.last  = last_group;
    cap_sel         = '0;
    alert_sel       = '0;
    floor_sel       = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (group_q == group_t'(g)) begin
        for (int unsigned i = 0; i < LANES; i++) begin
          if (g * LANES + i < NUM_CORES) begin
            operand_d.weight[i] = regs_alloc_cfg_q.weight[g*LANES+i];
            cap_sel[i]          = limit_alloc_pub_q.cap[g*LANES+i];
            alert_sel[i]        = valert_alloc_cap_q[g*LANES+i];
            floor_sel[i]        = regs_alloc_cfg_q.floor[g*LANES+i];
          end
        end
      end
    end

    // Upper and lower bounds
    for (int unsigned i = 0; i < LANES; i++) begin
      alert_below_cap[i]   = alert_sel[i] < cap_sel[i];
      cap_below_floor[i]   = cap_sel[i] < floor_sel[i];
      alert_below_floor[i] = alert_sel[i] < floor_sel[i];
      operand_d.hi[i]      = alert_below_cap[i] ? alert_sel[i] : cap_sel[i];
      if (alert_below_cap[i] && alert_below_floor[i]) begin
        operand_d.lo[i] = alert_sel[i];
      end else if (!alert_below_cap[i] && cap_below_floor[i]) begin
        operand_d.lo[i] = cap_sel[i];
      end else begin
        operand_d.lo[i] = floor_sel[i];
      end
    end
  end

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      pair_valid_q    <= 1'b0;
      group_valid_q   <= 1'b0;
    end else begin
      operand_valid_q <= issue_valid && !regs_units_tick_q;
      product_valid_q <= operand_valid_q && !regs_units_tick_q;
      pair_valid_q    <= product_valid_q && !regs_units_tick_q;
      group_valid_q   <= pair_valid_q && !regs_units_tick_q;
    end
  end

  // STAGE GATES
  // The operand, product, pair and group-sum flops sit behind gates opened by
  // the flag that loads them. They have no reset, because every sweep loads
  // them before their valid flag rises, so their gates take no gate reset.
  localparam int unsigned GATE_OPERAND = 0;
  localparam int unsigned GATE_PRODUCT = 1;
  localparam int unsigned GATE_PAIR = 2;
  localparam int unsigned GATE_GROUP = 3;
  localparam int unsigned NUM_STAGE_GATES = 4;

  logic [NUM_STAGE_GATES-1:0] stage_en;
  logic [NUM_STAGE_GATES-1:0] stage_clk;

  assign stage_en[GATE_OPERAND] = issue_valid;
  assign stage_en[GATE_PRODUCT] = operand_valid_q;
  assign stage_en[GATE_PAIR]    = product_valid_q;
  assign stage_en[GATE_GROUP]   = pair_valid_q;

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_STAGE_GATES)
  ) u_stage_gates (
      .clk       (clk_gated),
      .test_mode (test_mode),
      .gate_reset(1'b0),
      .en        (stage_en),
      .clk_gated (stage_clk)
  );

  always_ff @(posedge stage_clk[GATE_OPERAND]) begin
    operand_q <= operand_d;
  end

  // WEIGHTED SHARES
  always_comb begin
    product_d.lo    = operand_q.lo;
    product_d.hi    = operand_q.hi;
    product_d.mode  = operand_q.mode;
    product_d.sweep = operand_q.sweep;
    product_d.group = operand_q.group;
    product_d.first = operand_q.first;
    product_d.last  = operand_q.last;
    for (int unsigned i = 0; i < LANES; i++) begin
      product_d.weighted[i] = PROD_W'(operand_q.weight[i]) * PROD_W'(operand_q.level);
    end
  end

  always_ff @(posedge stage_clk[GATE_PRODUCT]) begin
    product_q <= product_d;
  end

  // CLAMP AND PAIRS
  always_comb begin
    logic [PROD_W-SHARE_SHIFT-1:0] share;
    for (int unsigned i = 0; i < LANES; i++) begin
      share = product_q.weighted[i][PROD_W-1:SHARE_SHIFT];
      if (product_q.mode == MODE_LO) begin
        value[i] = product_q.lo[i];
      end else if (product_q.mode == MODE_HI) begin
        value[i] = product_q.hi[i];
      end else if (share < (PROD_W - SHARE_SHIFT)'(product_q.lo[i])) begin
        value[i] = product_q.lo[i];
      end else if (share > (PROD_W - SHARE_SHIFT)'(product_q.hi[i])) begin
        value[i] = product_q.hi[i];
      end else begin
        value[i] = RATIO_W'(share);
      end
    end
    for (int unsigned i = 0; i < LANES / 2; i++) begin
      pair_d.pair[i] = PAIR_W'(value[2*i]) + PAIR_W'(value[2*i+1]);
    end
    pair_d.sweep = product_q.sweep;
    pair_d.first = product_q.first;
    pair_d.last  = product_q.last;
  end

  always_ff @(posedge stage_clk[GATE_PAIR]) begin
    pair_q <= pair_d;
  end

  // TARGETS
  // Each group of targets is written together behind a gate of its own. The
  // gates are also open while the unit gate is held open for reset, and the
  // targets then take zeros, because the product flops have no reset.
  localparam int unsigned TARGET_LANES = (NUM_CORES < LANES) ? NUM_CORES : LANES;

  logic [TARGET_LANES-1:0][RATIO_W-1:0] target_d;
  logic [      GROUPS-1:0]              target_write;
  logic [      GROUPS-1:0]              target_clk;

  always_comb begin
    for (int unsigned i = 0; i < TARGET_LANES; i++) begin
      target_d[i] = gate_reset_q ? '0 : value[i];
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      target_write[g] = product_valid_q && (product_q.sweep == SWEEP_FINAL)
          && (product_q.group == group_t'(g));
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(GROUPS)
  ) u_target_gates (
      .clk       (clk_gated),
      .test_mode (test_mode),
      .gate_reset(gate_reset_q),
      .en        (target_write),
      .clk_gated (target_clk)
  );

  for (genvar g = 0; g < GROUPS; g++) begin : gen_target_group
    for (genvar i = 0; i < LANES; i++) begin : gen_target
      if (g * LANES + i < NUM_CORES) begin : gen_core
        logic [RATIO_W-1:0] target_core_q;

        always_ff @(posedge target_clk[g] or negedge rst_n) begin
          if (!rst_n) begin
            target_core_q <= '0;
          end else begin
            target_core_q <= target_d[i];
          end
        end

        assign target_q[g*LANES+i] = target_core_q;
      end
    end
  end

  // GROUP SUM
  always_comb begin
    group_stage_d.sum = GROUP_SUM_W'(pair_q.pair[0]) + GROUP_SUM_W'(pair_q.pair[1])
        + GROUP_SUM_W'(pair_q.pair[2]) + GROUP_SUM_W'(pair_q.pair[3]);
    group_stage_d.sweep = pair_q.sweep;
    group_stage_d.first = pair_q.first;
    group_stage_d.last = pair_q.last;
  end

  always_ff @(posedge stage_clk[GATE_GROUP]) begin
    group_stage_q <= group_stage_d;
  end

  // ACCUMULATOR
  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      acc_q        <= '0;
      done_q       <= 1'b0;
      done_sweep_q <= SWEEP_LO;
    end else begin
      done_q <= group_valid_q && group_stage_q.last && !regs_units_tick_q;
      if (group_valid_q) begin
        done_sweep_q <= group_stage_q.sweep;
        if (group_stage_q.first) begin
          acc_q <= BUDGET_W'(group_stage_q.sum);
        end else begin
          acc_q <= acc_q + BUDGET_W'(group_stage_q.sum);
        end
      end
    end
  end

  // SWEEP RESULTS
  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      sum_lo_q <= '0;
    end else if (done_q && (done_sweep_q == SWEEP_LO)) begin
      sum_lo_q <= acc_q;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      result_sum_q <= '0;
    end else if (done_q && (done_sweep_q == SWEEP_FINAL)) begin
      result_sum_q <= acc_q;
    end
  end

  // PUBLISHED RECORD
  // A tick that finds the pass still running leaves the whole record as it was.
  logic pub_clk;

  lm_clk_gate u_pub_gate (
      .clk      (clk_gated),
      .en       ((regs_units_tick_q && !busy_q) || gate_reset_q),
      .test_mode(test_mode),
      .clk_gated(pub_clk)
  );

  always_ff @(posedge pub_clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_units_pub_q <= '0;
    end else begin
      alloc_units_pub_q <= '{
          target: target_q,
          level: final_level_q,
          sum: result_sum_q,
          infeasible: infeasible_q
      };
    end
  end

endmodule
