// Shadow registers of the sensor intake, fast response and thermal intake.

module lm_regs_cfg_write_sense
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  logic                                     rst_n,
    input  logic                                     test_mode,
    input  logic                                     gate_reset,
    input  lm_regs_write_select_t                    word_clk,
    input  logic                  [BITMAP_WORDS-1:0] off_select,
    input  logic                  [   NUM_RAILS-1:0] rail_select,
    input  lm_snsif_cfg_t                            load_snsif,
    input  lm_droop_cfg_t                            load_droop,
    input  lm_therm_cfg_t                            load_therm,
    output lm_snsif_cfg_t                            shadow_snsif_q,
    output lm_droop_cfg_t                            shadow_droop_q,
    output lm_therm_cfg_t                            shadow_therm_q
);

  localparam lm_regs_cfg_t RESET = cfg_reset_value();

  logic [BITMAP_WORDS-1:0] sns_off_clk;
  logic [   NUM_RAILS-1:0] sns_rail_clk;
  logic [   NUM_RAILS-1:0] sns_own_clk;

  // SENSOR INTAKE
  always_ff @(posedge word_clk.sns_ctrl or negedge rst_n) begin
    if (!rst_n) begin
      shadow_snsif_q.vote        <= RESET.snsif.vote;
      shadow_snsif_q.base_shift  <= RESET.snsif.base_shift;
      shadow_snsif_q.range_limit <= RESET.snsif.range_limit;
    end else begin
      shadow_snsif_q.vote        <= load_snsif.vote;
      shadow_snsif_q.base_shift  <= load_snsif.base_shift;
      shadow_snsif_q.range_limit <= load_snsif.range_limit;
    end
  end

  always_ff @(posedge word_clk.sns_time or negedge rst_n) begin
    if (!rst_n) begin
      shadow_snsif_q.freeze_max <= RESET.snsif.freeze_max;
      shadow_snsif_q.warmup     <= RESET.snsif.warmup;
    end else begin
      shadow_snsif_q.freeze_max <= load_snsif.freeze_max;
      shadow_snsif_q.warmup     <= load_snsif.warmup;
    end
  end

  always_ff @(posedge word_clk.sns_range or negedge rst_n) begin
    if (!rst_n) begin
      shadow_snsif_q.range_lo <= RESET.snsif.range_lo;
      shadow_snsif_q.range_hi <= RESET.snsif.range_hi;
    end else begin
      shadow_snsif_q.range_lo <= load_snsif.range_lo;
      shadow_snsif_q.range_hi <= load_snsif.range_hi;
    end
  end

  always_ff @(posedge word_clk.sns_stuck or negedge rst_n) begin
    if (!rst_n) begin
      shadow_snsif_q.stuck_window <= RESET.snsif.stuck_window;
    end else begin
      shadow_snsif_q.stuck_window <= load_snsif.stuck_window;
    end
  end

  always_ff @(posedge word_clk.sns_margin or negedge rst_n) begin
    if (!rst_n) begin
      shadow_snsif_q.margin_set <= RESET.snsif.margin_set;
      shadow_snsif_q.margin_rel <= RESET.snsif.margin_rel;
    end else begin
      shadow_snsif_q.margin_set <= load_snsif.margin_set;
      shadow_snsif_q.margin_rel <= load_snsif.margin_rel;
    end
  end

  always_ff @(posedge word_clk.sns_l1 or negedge rst_n) begin
    if (!rst_n) begin
      shadow_snsif_q.l1_ref    <= RESET.snsif.l1_ref;
      shadow_snsif_q.l1_window <= RESET.snsif.l1_window;
    end else begin
      shadow_snsif_q.l1_ref    <= load_snsif.l1_ref;
      shadow_snsif_q.l1_window <= load_snsif.l1_window;
    end
  end

  // Sensor-off bitmap
  lm_clk_gate_bank #(
      .NUM_GATES(BITMAP_WORDS)
  ) u_sns_off_gates (
      .clk       (word_clk.sns_off),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (off_select),
      .clk_gated (sns_off_clk)
  );

  for (genvar w = 0; w < BITMAP_WORDS; w++) begin : g_sns_off
    localparam int unsigned FIRST = 32 * w;
    localparam int unsigned LAST = (FIRST + 32 < NUM_CORES) ? FIRST + 31 : NUM_CORES - 1;

    always_ff @(posedge sns_off_clk[w] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_snsif_q.sensor_off[LAST:FIRST] <= RESET.snsif.sensor_off[LAST:FIRST];
      end else begin
        shadow_snsif_q.sensor_off[LAST:FIRST] <= load_snsif.sensor_off[LAST:FIRST];
      end
    end
  end

  // Per-rail gains
  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_sns_rail_gates (
      .clk       (word_clk.sns_rail),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (rail_select),
      .clk_gated (sns_rail_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_sns_rail
    always_ff @(posedge sns_rail_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_snsif_q.k_gain[r]  <= RESET.snsif.k_gain[r];
        shadow_snsif_q.ir_gain[r] <= RESET.snsif.ir_gain[r];
      end else begin
        shadow_snsif_q.k_gain[r]  <= load_snsif.k_gain[r];
        shadow_snsif_q.ir_gain[r] <= load_snsif.ir_gain[r];
      end
    end
  end

  // Per-rail own-drop terms
  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_sns_own_gates (
      .clk       (word_clk.sns_own),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (rail_select),
      .clk_gated (sns_own_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_sns_own
    always_ff @(posedge sns_own_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_snsif_q.own_gain[r]  <= RESET.snsif.own_gain[r];
        shadow_snsif_q.own_worst[r] <= RESET.snsif.own_worst[r];
      end else begin
        shadow_snsif_q.own_gain[r]  <= load_snsif.own_gain[r];
        shadow_snsif_q.own_worst[r] <= load_snsif.own_worst[r];
      end
    end
  end

  // FAST RESPONSE
  always_ff @(posedge word_clk.droop_ctrl or negedge rst_n) begin
    if (!rst_n) begin
      shadow_droop_q <= RESET.droop;
    end else begin
      shadow_droop_q <= load_droop;
    end
  end

  // THERMAL INTAKE
  always_ff @(posedge word_clk.therm_ctrl or negedge rst_n) begin
    if (!rst_n) begin
      shadow_therm_q.filt_shift      <= RESET.therm.filt_shift;
      shadow_therm_q.emerg_throttle  <= RESET.therm.emerg_throttle;
      shadow_therm_q.stuck_intervals <= RESET.therm.stuck_intervals;
    end else begin
      shadow_therm_q.filt_shift      <= load_therm.filt_shift;
      shadow_therm_q.emerg_throttle  <= load_therm.emerg_throttle;
      shadow_therm_q.stuck_intervals <= load_therm.stuck_intervals;
    end
  end

  always_ff @(posedge word_clk.therm_warn or negedge rst_n) begin
    if (!rst_n) begin
      shadow_therm_q.warn_set <= RESET.therm.warn_set;
      shadow_therm_q.warn_clr <= RESET.therm.warn_clr;
    end else begin
      shadow_therm_q.warn_set <= load_therm.warn_set;
      shadow_therm_q.warn_clr <= load_therm.warn_clr;
    end
  end

  always_ff @(posedge word_clk.therm_high or negedge rst_n) begin
    if (!rst_n) begin
      shadow_therm_q.high_set <= RESET.therm.high_set;
      shadow_therm_q.high_clr <= RESET.therm.high_clr;
    end else begin
      shadow_therm_q.high_set <= load_therm.high_set;
      shadow_therm_q.high_clr <= load_therm.high_clr;
    end
  end

  always_ff @(posedge word_clk.therm_crit or negedge rst_n) begin
    if (!rst_n) begin
      shadow_therm_q.crit_set <= RESET.therm.crit_set;
      shadow_therm_q.crit_clr <= RESET.therm.crit_clr;
    end else begin
      shadow_therm_q.crit_set <= load_therm.crit_set;
      shadow_therm_q.crit_clr <= load_therm.crit_clr;
    end
  end

  always_ff @(posedge word_clk.therm_range or negedge rst_n) begin
    if (!rst_n) begin
      shadow_therm_q.range_lo <= RESET.therm.range_lo;
      shadow_therm_q.range_hi <= RESET.therm.range_hi;
    end else begin
      shadow_therm_q.range_lo <= load_therm.range_lo;
      shadow_therm_q.range_hi <= load_therm.range_hi;
    end
  end

endmodule
