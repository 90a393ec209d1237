// Thermal intake with per-core filter, trip points, critical emergency and faults.

module lm_therm
  import lm_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          test_mode,
    input  logic          [NUM_CORES-1:0][   THERM_W-1:0] therm_lm_code,
    input  logic                                          regs_units_tick_q,
    input  lm_ctrl_cfg_t                                  regs_units_ctrl_q,
    input  lm_therm_cfg_t                                 regs_therm_cfg_q,
    input  lm_therm_cmd_t                                 regs_therm_cmd_q,
    output lm_therm_pub_t                                 therm_units_pub_q,
    output logic          [NUM_CORES-1:0][THROTTLE_W-1:0] therm_droop_level_q,
    output logic          [NUM_CORES-1:0]                 therm_vfseq_force_q,
    output logic                                          therm_regs_busy_q
);

  localparam int unsigned DIFF_W = TEMP_W + 1;  // signed filter operands
  localparam int unsigned STEP_W = TEMP_W + 2;  // signed d + r, up to 2^TEMP_W + 48
  localparam int unsigned ISSUE_W = CORE_IDX_W + 1;

  typedef logic [CORE_IDX_W-1:0] core_idx_t;

  // Filter stage 1, operands read for one core
  typedef struct packed {
    logic               valid;
    logic               last;
    core_idx_t          core;
    logic [THERM_W-1:0] code;
    logic [TEMP_W-1:0]  temp;
    logic               init;
    logic [THERM_W-1:0] prev;
    logic [CYCLE_W-1:0] stuck;
    logic               warn;
    logic               high;
  } read_stage_t;

  // Filter stage 2, rounded step and fault terms
  typedef struct packed {
    logic                     valid;
    logic                     last;
    core_idx_t                core;
    logic [THERM_W-1:0]       code;
    logic [TEMP_W-1:0]        temp;
    logic                     init;
    logic signed [STEP_W-1:0] step;
    logic [CYCLE_W-1:0]       stuck;
    logic                     range_bad;
    logic                     warn;
    logic                     high;
  } step_stage_t;

  // Filter stage 3, new temperature
  typedef struct packed {
    logic               valid;
    logic               last;
    core_idx_t          core;
    logic [THERM_W-1:0] code;
    logic [TEMP_W-1:0]  temp;
    logic [CYCLE_W-1:0] stuck;
    logic               fault;
    logic               warn;
    logic               high;
  } write_stage_t;

  logic enable;
  logic clk_gated;
  logic gate_en;
  logic gate_reset_q;

  assign enable = regs_units_ctrl_q.en_block && regs_units_ctrl_q.en_therm;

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

  assign gate_en = regs_units_tick_q || therm_regs_busy_q || gate_reset_q;

  lm_clk_gate u_clk_gate (
      .clk      (clk),
      .en       (gate_en),
      .test_mode(test_mode),
      .clk_gated(clk_gated)
  );

  // CRITICAL COMPARE
  logic [NUM_CORES-1:0][THERM_W-1:0] code_in_q;
  logic [NUM_CORES-1:0]              crit_q;
  logic [NUM_CORES-1:0]              crit_d;
  logic [NUM_CORES-1:0]              fault_q;
  logic [NUM_CORES-1:0]              fault_d;
  logic [NUM_CORES-1:0]              fault_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_in_q <= '0;
    end else begin
      code_in_q <= therm_lm_code;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      crit_d[c] = enable
          && (code_in_q[c] >= regs_therm_cfg_q.crit_set
          || (crit_q[c] && code_in_q[c] >= regs_therm_cfg_q.crit_clr));
      fault_d[c] = enable && (fault_set[c] || (fault_q[c] && !regs_therm_cmd_q.fault_clr[c]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crit_q              <= '0;
      fault_q             <= '0;
      therm_droop_level_q <= '0;
      therm_vfseq_force_q <= '0;
    end else begin
      crit_q              <= crit_d;
      fault_q             <= fault_d;
      therm_vfseq_force_q <= crit_d | fault_d;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        therm_droop_level_q[c] <= crit_d[c] ? regs_therm_cfg_q.emerg_throttle : '0;
      end
    end
  end

  // PASS CONTROL
  logic                       start_q;
  logic                       issue_active_q;
  logic         [ISSUE_W-1:0] issue_core_q;
  logic                       issue_valid;
  logic                       issue_last;
  logic                       pass_ran_q;
  logic                       pass_done;
  logic                       empty_pass;
  write_stage_t               write_q;

  assign empty_pass  = start_q && !enable;
  assign issue_valid = issue_active_q && enable;
  assign issue_last  = issue_core_q == ISSUE_W'(NUM_CORES - 1);
  assign pass_done   = empty_pass || (write_q.valid && write_q.last);

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      start_q           <= 1'b0;
      issue_active_q    <= 1'b0;
      issue_core_q      <= '0;
      therm_regs_busy_q <= 1'b0;
      pass_ran_q        <= 1'b0;
    end else begin
      start_q <= regs_units_tick_q;

      if (regs_units_tick_q) begin
        issue_active_q <= 1'b1;
        issue_core_q   <= '0;
      end else if (!issue_valid || issue_last) begin
        issue_active_q <= 1'b0;
      end else begin
        issue_core_q <= issue_core_q + 1'b1;
      end

      if (regs_units_tick_q) begin
        therm_regs_busy_q <= 1'b1;
      end else if (pass_done) begin
        therm_regs_busy_q <= 1'b0;
      end

      if (start_q) begin
        pass_ran_q <= enable;
      end
    end
  end

  // SAMPLE BANK
  // The bank, the per-core state and the record are written in groups behind
  // gates of their own, each also open while the unit gate is held open for
  // reset. The bank is loaded at the tick and moves down by one core at every
  // issue, so the core issued is always at index 0 and no read select is
  // needed.
  logic [NUM_CORES-1:0][THERM_W-1:0] sample_q;
  logic                              sample_clk;

  lm_clk_gate u_sample_gate (
      .clk      (clk_gated),
      .en       (regs_units_tick_q || issue_valid || gate_reset_q),
      .test_mode(test_mode),
      .clk_gated(sample_clk)
  );

  always_ff @(posedge sample_clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= '0;
    end else if (regs_units_tick_q) begin
      sample_q <= therm_lm_code;
    end else begin
      for (int unsigned c = 0; c + 1 < NUM_CORES; c++) begin
        sample_q[c] <= sample_q[c+1];
      end
      sample_q[NUM_CORES-1] <= '0;
    end
  end

  // PER-CORE STATE
  logic        [NUM_CORES-1:0][ TEMP_W-1:0] temp_q;
  logic        [NUM_CORES-1:0]              init_q;
  logic        [NUM_CORES-1:0][THERM_W-1:0] prev_q;
  logic        [NUM_CORES-1:0][CYCLE_W-1:0] stuck_q;
  logic        [NUM_CORES-1:0]              warn_q;
  logic        [NUM_CORES-1:0]              high_q;

  // STAGE 1 READ
  read_stage_t                              read_q;
  core_idx_t                                issue_core;

  assign issue_core = core_idx_t'(issue_core_q);

  // A tick empties the pipeline, so a pass cut short writes nothing after it.
  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else begin
      read_q.valid <= issue_valid && !regs_units_tick_q;
      if (issue_valid) begin
        read_q.last  <= issue_last;
        read_q.core  <= issue_core;
        read_q.code  <= sample_q[0];
        read_q.temp  <= temp_q[issue_core];
        read_q.init  <= init_q[issue_core];
        read_q.prev  <= prev_q[issue_core];
        read_q.stuck <= stuck_q[issue_core];
        read_q.warn  <= warn_q[issue_core];
        read_q.high  <= high_q[issue_core];
      end
    end
  end

  // STAGE 2 STEP
  step_stage_t               step_q;
  logic        [ TEMP_W-1:0] sample_temp;
  logic signed [ DIFF_W-1:0] round_bias;
  logic signed [ STEP_W-1:0] step_d;
  logic        [CYCLE_W-1:0] stuck_d;

  assign sample_temp = {read_q.code, TEMP_FRAC'(0)};

  always_comb begin
    round_bias = '0;
    if (regs_therm_cfg_q.filt_shift != '0) begin
      round_bias = DIFF_W'(1) <<< (regs_therm_cfg_q.filt_shift - 3'd1);
    end

    // The sum is formed at the width of step_d, one bit above its operands.
    step_d = $signed({1'b0, sample_temp}) - $signed({1'b0, read_q.temp}) + round_bias;

    if (!read_q.init || read_q.code != read_q.prev) begin
      stuck_d = '0;
    end else if (read_q.stuck == '1) begin
      stuck_d = read_q.stuck;
    end else begin
      stuck_d = read_q.stuck + 1'b1;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q.valid <= read_q.valid && !regs_units_tick_q;
      if (read_q.valid) begin
        step_q.last <= read_q.last;
        step_q.core <= read_q.core;
        step_q.code <= read_q.code;
        step_q.temp <= read_q.temp;
        step_q.init <= read_q.init;
        step_q.step <= step_d;
        step_q.stuck <= stuck_d;
        step_q.range_bad <= read_q.code < regs_therm_cfg_q.range_lo
            || read_q.code > regs_therm_cfg_q.range_hi;
        step_q.warn <= read_q.warn;
        step_q.high <= read_q.high;
      end
    end
  end

  // STAGE 3 FILTER
  logic        [TEMP_W-1:0] filter_temp;
  logic signed [STEP_W-1:0] step_shifted;
  logic                     stuck_bad;

  assign step_shifted = step_q.step >>> regs_therm_cfg_q.filt_shift;
  assign stuck_bad = regs_therm_cfg_q.stuck_intervals != '0
      && step_q.stuck >= regs_therm_cfg_q.stuck_intervals;

  always_comb begin
    if (step_q.init) begin
      filter_temp = TEMP_W'($unsigned($signed({2'b00, step_q.temp}) + step_shifted));
    end else begin
      filter_temp = {step_q.code, TEMP_FRAC'(0)};
    end
  end

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
    end else begin
      write_q.valid <= step_q.valid && !regs_units_tick_q;
      if (step_q.valid) begin
        write_q.last  <= step_q.last;
        write_q.core  <= step_q.core;
        write_q.code  <= step_q.code;
        write_q.temp  <= filter_temp;
        write_q.stuck <= step_q.stuck;
        write_q.fault <= step_q.range_bad || stuck_bad;
        write_q.warn  <= step_q.warn;
        write_q.high  <= step_q.high;
      end
    end
  end

  // STAGE 4 TRIPS AND WRITE-BACK
  // Every core has two gates. Temperature and previous code open only for
  // the core's write-back, and the flags and stuck count also for an empty
  // pass, which clears them. The two never fall in the same cycle, because
  // the tick before an empty pass has emptied the pipeline. The flags also
  // clear in the cycle after reset, when every gate is held open, so that
  // no core comes out of reset initialized.
  logic                 warn_d;
  logic                 high_d;
  logic                 flag_clear;
  logic [NUM_CORES-1:0] core_write;
  logic [NUM_CORES-1:0] core_value_clk;
  logic [NUM_CORES-1:0] core_flag_clk;

  always_comb begin
    warn_d = write_q.temp >= {regs_therm_cfg_q.warn_set, TEMP_FRAC'(0)}
        || (write_q.warn && write_q.temp >= {regs_therm_cfg_q.warn_clr, TEMP_FRAC'(0)});
    high_d = write_q.temp >= {regs_therm_cfg_q.high_set, TEMP_FRAC'(0)}
        || (write_q.high && write_q.temp >= {regs_therm_cfg_q.high_clr, TEMP_FRAC'(0)});
    fault_set = '0;
    fault_set[write_q.core] = write_q.valid && write_q.fault;
  end

  assign flag_clear = empty_pass || gate_reset_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_write[c] = write_q.valid && write_q.core == core_idx_t'(c);
    end
  end

  // Value and flag gates
  lm_clk_gate_bank #(
      .NUM_GATES(NUM_CORES)
  ) u_value_gates (
      .clk       (clk_gated),
      .test_mode (test_mode),
      .gate_reset(gate_reset_q),
      .en        (core_write),
      .clk_gated (core_value_clk)
  );

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_CORES)
  ) u_flag_gates (
      .clk       (clk_gated),
      .test_mode (test_mode),
      .gate_reset(gate_reset_q),
      .en        (core_write | {NUM_CORES{empty_pass}}),
      .clk_gated (core_flag_clk)
  );

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [ TEMP_W-1:0] temp_core_q;
    logic [THERM_W-1:0] prev_core_q;
    logic               init_core_q;
    logic [CYCLE_W-1:0] stuck_core_q;
    logic               warn_core_q;
    logic               high_core_q;

    always_ff @(posedge core_value_clk[c] or negedge rst_n) begin
      if (!rst_n) begin
        temp_core_q <= '0;
        prev_core_q <= '0;
      end else begin
        temp_core_q <= write_q.temp;
        prev_core_q <= write_q.code;
      end
    end

    always_ff @(posedge core_flag_clk[c] or negedge rst_n) begin
      if (!rst_n) begin
        init_core_q  <= 1'b0;
        stuck_core_q <= '0;
        warn_core_q  <= 1'b0;
        high_core_q  <= 1'b0;
      end else if (flag_clear) begin
        init_core_q  <= 1'b0;
        stuck_core_q <= '0;
        warn_core_q  <= 1'b0;
        high_core_q  <= 1'b0;
      end else begin
        init_core_q  <= 1'b1;
        stuck_core_q <= write_q.stuck;
        warn_core_q  <= warn_d;
        high_core_q  <= high_d;
      end
    end

    assign temp_q[c]  = temp_core_q;
    assign prev_q[c]  = prev_core_q;
    assign init_q[c]  = init_core_q;
    assign stuck_q[c] = stuck_core_q;
    assign warn_q[c]  = warn_core_q;
    assign high_q[c]  = high_core_q;
  end

  // PUBLISH
  // A tick that finds the pass still running leaves the whole record as it was.
  logic pub_clk;

  lm_clk_gate u_pub_gate (
      .clk      (clk_gated),
      .en       ((regs_units_tick_q && !therm_regs_busy_q) || gate_reset_q),
      .test_mode(test_mode),
      .clk_gated(pub_clk)
  );

  always_ff @(posedge pub_clk or negedge rst_n) begin
    if (!rst_n) begin
      therm_units_pub_q <= '0;
    end else begin
      if (pass_ran_q) begin
        therm_units_pub_q.temp <= temp_q;
        therm_units_pub_q.warn <= warn_q;
        therm_units_pub_q.high <= high_q;
      end else begin
        therm_units_pub_q.temp <= '0;
        therm_units_pub_q.warn <= '0;
        therm_units_pub_q.high <= '0;
      end
      therm_units_pub_q.crit  <= crit_q;
      therm_units_pub_q.fault <= fault_q;
    end
  end

endmodule
