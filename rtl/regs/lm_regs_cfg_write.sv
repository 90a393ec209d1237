// Shadow configuration registers, each register word on its own gated clock.

module lm_regs_cfg_write
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      test_mode,
    input  logic                                      cfg_write_reload,
    input  logic                                      cfg_write_en,
    input  lm_regs_write_select_t                     cfg_write_select,
    input  logic                  [WRITE_INDEX_W-1:0] cfg_write_index,
    input  lm_data_t                                  cfg_write_data,
    output lm_regs_cfg_t                              cfg_write_shadow_q,
    output lm_vf_table_t                              cfg_write_table_q
);

  localparam lm_regs_cfg_t RESET = cfg_reset_value();
  localparam lm_vf_table_t TABLE_RESET = table_reset_value();

  lm_regs_write_select_t       word_en;
  lm_regs_write_select_t       word_clk;
  lm_data_t                    data_zero;
  lm_data_t                    data_one;
  lm_regs_cfg_t                load;
  lm_regs_cfg_t                shadow_q;
  lm_vf_table_t                table_zero;
  lm_vf_table_t                table_one;
  lm_vf_table_t                load_table;
  lm_vf_table_t                shadow_table_q;
  logic                  [2:0] rail_index;
  lm_regs_table_index_t        table_index;
  logic                  [3:0] event_index;
  logic                  [5:0] entry_index;
  logic                        word_index;

  // WORD VALUES
  // The gates are open during reset and in the first cycle after it, and a
  // word then loads its own reset value, so the gated flops are reset on a
  // clock edge even by a reset that has no falling edge in simulation.
  assign data_zero   = cfg_write_reload ? '0 : cfg_write_data;
  assign data_one    = cfg_write_reload ? '1 : cfg_write_data;
  assign load        = (cfg_word_layout(data_zero) & ~RESET) | (cfg_word_layout(data_one) & RESET);
  assign table_zero  = table_word_layout(data_zero[TABLE_WORD_W-1:0]);
  assign table_one   = table_word_layout(data_one[TABLE_WORD_W-1:0]);
  assign load_table  = (table_zero & ~TABLE_RESET) | (table_one & TABLE_RESET);

  // ELEMENT INDEX
  assign word_index  = cfg_write_index[0];
  assign rail_index  = cfg_write_index[2:0];
  assign event_index = cfg_write_index[3:0];
  assign entry_index = cfg_write_index[5:0];
  assign table_index = cfg_write_index;

  // CLOCK GATES
  // One gate per register or register array. An array gate opens for a write
  // anywhere in the array, and a second gate per element below it opens for
  // the element addressed.
  assign word_en     = cfg_write_en ? cfg_write_select : '0;

  lm_clk_gate_bank #(
      .NUM_GATES($bits(lm_regs_write_select_t))
  ) u_word_gates (
      .clk       (clk),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (word_en),
      .clk_gated (word_clk)
  );

  // Element selects and gated clocks
  logic [       BITMAP_WORDS-1:0] off_select;
  logic [          NUM_RAILS-1:0] rail_select;
  logic [         NUM_EVENTS-1:0] event_select;
  logic [       LEAK_ENTRIES-1:0] leak_select;
  logic [          NUM_CORES-1:0] core_select;
  logic [NUM_RAILS*VF_POINTS-1:0] point_select;
  logic [       BITMAP_WORDS-1:0] sns_off_clk;
  logic [          NUM_RAILS-1:0] sns_rail_clk;
  logic [          NUM_RAILS-1:0] sns_own_clk;
  logic [         NUM_EVENTS-1:0] coef_clk;
  logic [       LEAK_ENTRIES-1:0] leak_clk;
  logic [          NUM_RAILS-1:0] pm_gain_clk;
  logic [          NUM_RAILS-1:0] pm_vlaw_clk;
  logic [          NUM_RAILS-1:0] lim_curr_clk;
  logic [          NUM_CORES-1:0] lim_core_clk;
  logic [          NUM_CORES-1:0] alloc_core_clk;
  logic [          NUM_RAILS-1:0] vf_guard_clk;
  logic [NUM_RAILS*VF_POINTS-1:0] vf_point_clk;

  always_comb begin
    for (int unsigned w = 0; w < BITMAP_WORDS; w++) begin
      off_select[w] = 32'(word_index) == w;
    end
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rail_select[r] = 32'(rail_index) == r;
      for (int unsigned p = 0; p < VF_POINTS; p++) begin
        point_select[r*VF_POINTS+p] = 32'(table_index.rail) == r && 32'(table_index.point) == p;
      end
    end
    for (int unsigned e = 0; e < NUM_EVENTS; e++) begin
      event_select[e] = 32'(event_index) == e;
    end
    for (int unsigned i = 0; i < LEAK_ENTRIES; i++) begin
      leak_select[i] = 32'(entry_index) == i;
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_select[c] = 32'(entry_index) == c;
    end
  end

  // GLOBAL CONTROL
  always_ff @(posedge word_clk.ctrl or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.ctrl.en_block  <= RESET.ctrl.en_block;
      shadow_q.ctrl.en_droop  <= RESET.ctrl.en_droop;
      shadow_q.ctrl.en_therm  <= RESET.ctrl.en_therm;
      shadow_q.ctrl.en_pmeter <= RESET.ctrl.en_pmeter;
      shadow_q.ctrl.en_cal    <= RESET.ctrl.en_cal;
      shadow_q.ctrl.en_limit  <= RESET.ctrl.en_limit;
      shadow_q.ctrl.en_alloc  <= RESET.ctrl.en_alloc;
      shadow_q.ctrl.en_vfseq  <= RESET.ctrl.en_vfseq;
      shadow_q.ctrl.en_agb    <= RESET.ctrl.en_agb;
      shadow_q.ctrl.en_didt   <= RESET.ctrl.en_didt;
      shadow_q.ctrl.en_safe   <= RESET.ctrl.en_safe;
    end else begin
      shadow_q.ctrl.en_block  <= load.ctrl.en_block;
      shadow_q.ctrl.en_droop  <= load.ctrl.en_droop;
      shadow_q.ctrl.en_therm  <= load.ctrl.en_therm;
      shadow_q.ctrl.en_pmeter <= load.ctrl.en_pmeter;
      shadow_q.ctrl.en_cal    <= load.ctrl.en_cal;
      shadow_q.ctrl.en_limit  <= load.ctrl.en_limit;
      shadow_q.ctrl.en_alloc  <= load.ctrl.en_alloc;
      shadow_q.ctrl.en_vfseq  <= load.ctrl.en_vfseq;
      shadow_q.ctrl.en_agb    <= load.ctrl.en_agb;
      shadow_q.ctrl.en_didt   <= load.ctrl.en_didt;
      shadow_q.ctrl.en_safe   <= load.ctrl.en_safe;
    end
  end

  always_ff @(posedge word_clk.interval or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.ctrl.interval_cycles <= RESET.ctrl.interval_cycles;
    end else begin
      shadow_q.ctrl.interval_cycles <= load.ctrl.interval_cycles;
    end
  end

  // SENSOR INTAKE
  always_ff @(posedge word_clk.sns_ctrl or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.snsif.vote        <= RESET.snsif.vote;
      shadow_q.snsif.base_shift  <= RESET.snsif.base_shift;
      shadow_q.snsif.range_limit <= RESET.snsif.range_limit;
    end else begin
      shadow_q.snsif.vote        <= load.snsif.vote;
      shadow_q.snsif.base_shift  <= load.snsif.base_shift;
      shadow_q.snsif.range_limit <= load.snsif.range_limit;
    end
  end

  always_ff @(posedge word_clk.sns_time or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.snsif.freeze_max <= RESET.snsif.freeze_max;
      shadow_q.snsif.warmup     <= RESET.snsif.warmup;
    end else begin
      shadow_q.snsif.freeze_max <= load.snsif.freeze_max;
      shadow_q.snsif.warmup     <= load.snsif.warmup;
    end
  end

  always_ff @(posedge word_clk.sns_range or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.snsif.range_lo <= RESET.snsif.range_lo;
      shadow_q.snsif.range_hi <= RESET.snsif.range_hi;
    end else begin
      shadow_q.snsif.range_lo <= load.snsif.range_lo;
      shadow_q.snsif.range_hi <= load.snsif.range_hi;
    end
  end

  always_ff @(posedge word_clk.sns_stuck or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.snsif.stuck_window <= RESET.snsif.stuck_window;
    end else begin
      shadow_q.snsif.stuck_window <= load.snsif.stuck_window;
    end
  end

  always_ff @(posedge word_clk.sns_margin or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.snsif.margin_set <= RESET.snsif.margin_set;
      shadow_q.snsif.margin_rel <= RESET.snsif.margin_rel;
    end else begin
      shadow_q.snsif.margin_set <= load.snsif.margin_set;
      shadow_q.snsif.margin_rel <= load.snsif.margin_rel;
    end
  end

  always_ff @(posedge word_clk.sns_l1 or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.snsif.l1_ref    <= RESET.snsif.l1_ref;
      shadow_q.snsif.l1_window <= RESET.snsif.l1_window;
    end else begin
      shadow_q.snsif.l1_ref    <= load.snsif.l1_ref;
      shadow_q.snsif.l1_window <= load.snsif.l1_window;
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(BITMAP_WORDS)
  ) u_sns_off_gates (
      .clk       (word_clk.sns_off),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (off_select),
      .clk_gated (sns_off_clk)
  );

  for (genvar w = 0; w < BITMAP_WORDS; w++) begin : g_sns_off
    localparam int unsigned FIRST = 32 * w;
    localparam int unsigned LAST = (FIRST + 32 < NUM_CORES) ? FIRST + 31 : NUM_CORES - 1;

    always_ff @(posedge sns_off_clk[w] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q.snsif.sensor_off[LAST:FIRST] <= RESET.snsif.sensor_off[LAST:FIRST];
      end else begin
        shadow_q.snsif.sensor_off[LAST:FIRST] <= load.snsif.sensor_off[LAST:FIRST];
      end
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_sns_rail_gates (
      .clk       (word_clk.sns_rail),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (rail_select),
      .clk_gated (sns_rail_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_sns_rail
    always_ff @(posedge sns_rail_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q.snsif.k_gain[r]  <= RESET.snsif.k_gain[r];
        shadow_q.snsif.ir_gain[r] <= RESET.snsif.ir_gain[r];
      end else begin
        shadow_q.snsif.k_gain[r]  <= load.snsif.k_gain[r];
        shadow_q.snsif.ir_gain[r] <= load.snsif.ir_gain[r];
      end
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_sns_own_gates (
      .clk       (word_clk.sns_own),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (rail_select),
      .clk_gated (sns_own_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_sns_own
    always_ff @(posedge sns_own_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q.snsif.own_gain[r]  <= RESET.snsif.own_gain[r];
        shadow_q.snsif.own_worst[r] <= RESET.snsif.own_worst[r];
      end else begin
        shadow_q.snsif.own_gain[r]  <= load.snsif.own_gain[r];
        shadow_q.snsif.own_worst[r] <= load.snsif.own_worst[r];
      end
    end
  end

  // FAST RESPONSE
  always_ff @(posedge word_clk.droop_ctrl or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.droop <= RESET.droop;
    end else begin
      shadow_q.droop <= load.droop;
    end
  end

  // THERMAL INTAKE
  always_ff @(posedge word_clk.therm_ctrl or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.therm.filt_shift      <= RESET.therm.filt_shift;
      shadow_q.therm.emerg_throttle  <= RESET.therm.emerg_throttle;
      shadow_q.therm.stuck_intervals <= RESET.therm.stuck_intervals;
    end else begin
      shadow_q.therm.filt_shift      <= load.therm.filt_shift;
      shadow_q.therm.emerg_throttle  <= load.therm.emerg_throttle;
      shadow_q.therm.stuck_intervals <= load.therm.stuck_intervals;
    end
  end

  always_ff @(posedge word_clk.therm_warn or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.therm.warn_set <= RESET.therm.warn_set;
      shadow_q.therm.warn_clr <= RESET.therm.warn_clr;
    end else begin
      shadow_q.therm.warn_set <= load.therm.warn_set;
      shadow_q.therm.warn_clr <= load.therm.warn_clr;
    end
  end

  always_ff @(posedge word_clk.therm_high or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.therm.high_set <= RESET.therm.high_set;
      shadow_q.therm.high_clr <= RESET.therm.high_clr;
    end else begin
      shadow_q.therm.high_set <= load.therm.high_set;
      shadow_q.therm.high_clr <= load.therm.high_clr;
    end
  end

  always_ff @(posedge word_clk.therm_crit or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.therm.crit_set <= RESET.therm.crit_set;
      shadow_q.therm.crit_clr <= RESET.therm.crit_clr;
    end else begin
      shadow_q.therm.crit_set <= load.therm.crit_set;
      shadow_q.therm.crit_clr <= load.therm.crit_clr;
    end
  end

  always_ff @(posedge word_clk.therm_range or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.therm.range_lo <= RESET.therm.range_lo;
      shadow_q.therm.range_hi <= RESET.therm.range_hi;
    end else begin
      shadow_q.therm.range_lo <= load.therm.range_lo;
      shadow_q.therm.range_hi <= load.therm.range_hi;
    end
  end

  // POWER METER
  always_ff @(posedge word_clk.pm_ctrl or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.pmeter.dyn_shift      <= RESET.pmeter.dyn_shift;
      shadow_q.pmeter.cal_log2       <= RESET.pmeter.cal_log2;
      shadow_q.pmeter.cal_step_shift <= RESET.pmeter.cal_step_shift;
      shadow_q.pmeter.tel_timeout    <= RESET.pmeter.tel_timeout;
    end else begin
      shadow_q.pmeter.dyn_shift      <= load.pmeter.dyn_shift;
      shadow_q.pmeter.cal_log2       <= load.pmeter.cal_log2;
      shadow_q.pmeter.cal_step_shift <= load.pmeter.cal_step_shift;
      shadow_q.pmeter.tel_timeout    <= load.pmeter.tel_timeout;
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_EVENTS)
  ) u_coef_gates (
      .clk       (word_clk.pm_coef),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (event_select),
      .clk_gated (coef_clk)
  );

  for (genvar e = 0; e < NUM_EVENTS; e++) begin : g_coef
    always_ff @(posedge coef_clk[e] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q.pmeter.coef[e] <= RESET.pmeter.coef[e];
      end else begin
        shadow_q.pmeter.coef[e] <= load.pmeter.coef[e];
      end
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(LEAK_ENTRIES)
  ) u_leak_gates (
      .clk       (word_clk.pm_leak),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (leak_select),
      .clk_gated (leak_clk)
  );

  for (genvar i = 0; i < LEAK_ENTRIES; i++) begin : g_leak
    always_ff @(posedge leak_clk[i] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q.pmeter.leak[i] <= RESET.pmeter.leak[i];
      end else begin
        shadow_q.pmeter.leak[i] <= load.pmeter.leak[i];
      end
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_pm_gain_gates (
      .clk       (word_clk.pm_gain),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (rail_select),
      .clk_gated (pm_gain_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_pm_rail
    always_ff @(posedge pm_gain_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q.pmeter.gain_init[r] <= RESET.pmeter.gain_init[r];
      end else begin
        shadow_q.pmeter.gain_init[r] <= load.pmeter.gain_init[r];
      end
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_pm_vlaw_gates (
      .clk       (word_clk.pm_vlaw),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (rail_select),
      .clk_gated (pm_vlaw_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_pm_vlaw
    always_ff @(posedge pm_vlaw_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q.pmeter.vlaw_slope[r] <= RESET.pmeter.vlaw_slope[r];
        shadow_q.pmeter.vlaw_vref[r]  <= RESET.pmeter.vlaw_vref[r];
      end else begin
        shadow_q.pmeter.vlaw_slope[r] <= load.pmeter.vlaw_slope[r];
        shadow_q.pmeter.vlaw_vref[r]  <= load.pmeter.vlaw_vref[r];
      end
    end
  end

  // LIMIT LOOPS
  always_ff @(posedge word_clk.lim_sust_limit or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.limit.sust_limit <= RESET.limit.sust_limit;
    end else begin
      shadow_q.limit.sust_limit <= load.limit.sust_limit;
    end
  end

  always_ff @(posedge word_clk.lim_burst_limit or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.limit.burst_limit <= RESET.limit.burst_limit;
    end else begin
      shadow_q.limit.burst_limit <= load.limit.burst_limit;
    end
  end

  always_ff @(posedge word_clk.lim_shift or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.limit.sust_shift  <= RESET.limit.sust_shift;
      shadow_q.limit.burst_shift <= RESET.limit.burst_shift;
    end else begin
      shadow_q.limit.sust_shift  <= load.limit.sust_shift;
      shadow_q.limit.burst_shift <= load.limit.burst_shift;
    end
  end

  always_ff @(posedge word_clk.lim_sust_gain or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.limit.sust_kp <= RESET.limit.sust_kp;
      shadow_q.limit.sust_ki <= RESET.limit.sust_ki;
    end else begin
      shadow_q.limit.sust_kp <= load.limit.sust_kp;
      shadow_q.limit.sust_ki <= load.limit.sust_ki;
    end
  end

  always_ff @(posedge word_clk.lim_trim_ki or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.limit.trim_ki <= RESET.limit.trim_ki;
    end else begin
      shadow_q.limit.trim_ki <= load.limit.trim_ki;
    end
  end

  always_ff @(posedge word_clk.lim_trim_range or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.limit.trim_range <= RESET.limit.trim_range;
    end else begin
      shadow_q.limit.trim_range <= load.limit.trim_range;
    end
  end

  always_ff @(posedge word_clk.lim_burst_gain or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.limit.burst_kp <= RESET.limit.burst_kp;
      shadow_q.limit.burst_ki <= RESET.limit.burst_ki;
    end else begin
      shadow_q.limit.burst_kp <= load.limit.burst_kp;
      shadow_q.limit.burst_ki <= load.limit.burst_ki;
    end
  end

  always_ff @(posedge word_clk.lim_curr_gain or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.limit.curr_kp <= RESET.limit.curr_kp;
      shadow_q.limit.curr_ki <= RESET.limit.curr_ki;
    end else begin
      shadow_q.limit.curr_kp <= load.limit.curr_kp;
      shadow_q.limit.curr_ki <= load.limit.curr_ki;
    end
  end

  always_ff @(posedge word_clk.lim_therm_gain or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.limit.therm_kp <= RESET.limit.therm_kp;
      shadow_q.limit.therm_ki <= RESET.limit.therm_ki;
    end else begin
      shadow_q.limit.therm_kp <= load.limit.therm_kp;
      shadow_q.limit.therm_ki <= load.limit.therm_ki;
    end
  end

  always_ff @(posedge word_clk.lim_pkg or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.limit.aw_margin <= RESET.limit.aw_margin;
      shadow_q.limit.pkg_max   <= RESET.limit.pkg_max;
    end else begin
      shadow_q.limit.aw_margin <= load.limit.aw_margin;
      shadow_q.limit.pkg_max   <= load.limit.pkg_max;
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_lim_curr_gates (
      .clk       (word_clk.lim_curr),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (rail_select),
      .clk_gated (lim_curr_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_lim_rail
    always_ff @(posedge lim_curr_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q.limit.curr_limit[r] <= RESET.limit.curr_limit[r];
      end else begin
        shadow_q.limit.curr_limit[r] <= load.limit.curr_limit[r];
      end
    end
  end

  // PER-CORE LIMITS AND ALLOCATION
  lm_clk_gate_bank #(
      .NUM_GATES(NUM_CORES)
  ) u_lim_core_gates (
      .clk       (word_clk.lim_core),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (core_select),
      .clk_gated (lim_core_clk)
  );

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_CORES)
  ) u_alloc_core_gates (
      .clk       (word_clk.alloc_core),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (core_select),
      .clk_gated (alloc_core_clk)
  );

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    always_ff @(posedge lim_core_clk[c] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q.limit.temp_limit[c] <= RESET.limit.temp_limit[c];
        shadow_q.limit.core_max[c]   <= RESET.limit.core_max[c];
        shadow_q.limit.request[c]    <= RESET.limit.request[c];
      end else begin
        shadow_q.limit.temp_limit[c] <= load.limit.temp_limit[c];
        shadow_q.limit.core_max[c]   <= load.limit.core_max[c];
        shadow_q.limit.request[c]    <= load.limit.request[c];
      end
    end

    always_ff @(posedge alloc_core_clk[c] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q.alloc.weight[c] <= RESET.alloc.weight[c];
        shadow_q.alloc.floor[c]  <= RESET.alloc.floor[c];
      end else begin
        shadow_q.alloc.weight[c] <= load.alloc.weight[c];
        shadow_q.alloc.floor[c]  <= load.alloc.floor[c];
      end
    end
  end

  // V-F SEQUENCER
  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_vf_guard_gates (
      .clk       (word_clk.vf_guard),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (rail_select),
      .clk_gated (vf_guard_clk)
  );

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS * VF_POINTS)
  ) u_vf_point_gates (
      .clk       (word_clk.vf_table),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (point_select),
      .clk_gated (vf_point_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_vf_rail
    always_ff @(posedge vf_guard_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q.vfseq.guardband[r] <= RESET.vfseq.guardband[r];
      end else begin
        shadow_q.vfseq.guardband[r] <= load.vfseq.guardband[r];
      end
    end

    for (genvar p = 0; p < VF_POINTS; p++) begin : g_point
      always_ff @(posedge vf_point_clk[r*VF_POINTS+p] or negedge rst_n) begin
        if (!rst_n) begin
          shadow_table_q.vf_ratio[r][p] <= TABLE_RESET.vf_ratio[r][p];
          shadow_table_q.vf_vcode[r][p] <= TABLE_RESET.vf_vcode[r][p];
        end else begin
          shadow_table_q.vf_ratio[r][p] <= load_table.vf_ratio[r][p];
          shadow_table_q.vf_vcode[r][p] <= load_table.vf_vcode[r][p];
        end
      end
    end
  end

  always_ff @(posedge word_clk.vf_vrange or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.vfseq.vmin       <= RESET.vfseq.vmin;
      shadow_q.vfseq.vmax       <= RESET.vfseq.vmax;
      shadow_q.vfseq.boot_vcode <= RESET.vfseq.boot_vcode;
    end else begin
      shadow_q.vfseq.vmin       <= load.vfseq.vmin;
      shadow_q.vfseq.vmax       <= load.vfseq.vmax;
      shadow_q.vfseq.boot_vcode <= load.vfseq.boot_vcode;
    end
  end

  always_ff @(posedge word_clk.vf_slew or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.vfseq.slew      <= RESET.vfseq.slew;
      shadow_q.vfseq.slew_step <= RESET.vfseq.slew_step;
    end else begin
      shadow_q.vfseq.slew      <= load.vfseq.slew;
      shadow_q.vfseq.slew_step <= load.vfseq.slew_step;
    end
  end

  always_ff @(posedge word_clk.vf_timeout or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.vfseq.vr_timeout  <= RESET.vfseq.vr_timeout;
      shadow_q.vfseq.clk_timeout <= RESET.vfseq.clk_timeout;
    end else begin
      shadow_q.vfseq.vr_timeout  <= load.vfseq.vr_timeout;
      shadow_q.vfseq.clk_timeout <= load.vfseq.clk_timeout;
    end
  end

  always_ff @(posedge word_clk.vf_vmean or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.vfseq.vmean_spacing <= RESET.vfseq.vmean_spacing;
      shadow_q.vfseq.vmean_log2    <= RESET.vfseq.vmean_log2;
    end else begin
      shadow_q.vfseq.vmean_spacing <= load.vfseq.vmean_spacing;
      shadow_q.vfseq.vmean_log2    <= load.vfseq.vmean_log2;
    end
  end

  always_ff @(posedge word_clk.vf_stagger or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.vfseq.incr_spacing <= RESET.vfseq.incr_spacing;
      shadow_q.vfseq.incr_step    <= RESET.vfseq.incr_step;
    end else begin
      shadow_q.vfseq.incr_spacing <= load.vfseq.incr_spacing;
      shadow_q.vfseq.incr_step    <= load.vfseq.incr_step;
    end
  end

  // ADAPTIVE GUARDBAND
  always_ff @(posedge word_clk.agb_window or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.agb.window <= RESET.agb.window;
      shadow_q.agb.step   <= RESET.agb.step;
      shadow_q.agb.hold   <= RESET.agb.hold;
    end else begin
      shadow_q.agb.window <= load.agb.window;
      shadow_q.agb.step   <= load.agb.step;
      shadow_q.agb.hold   <= load.agb.hold;
    end
  end

  always_ff @(posedge word_clk.agb_target or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.agb.low_target  <= RESET.agb.low_target;
      shadow_q.agb.high_target <= RESET.agb.high_target;
    end else begin
      shadow_q.agb.low_target  <= load.agb.low_target;
      shadow_q.agb.high_target <= load.agb.high_target;
    end
  end

  always_ff @(posedge word_clk.agb_burst or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.agb.quiet_gap <= RESET.agb.quiet_gap;
      shadow_q.agb.residency <= RESET.agb.residency;
    end else begin
      shadow_q.agb.quiet_gap <= load.agb.quiet_gap;
      shadow_q.agb.residency <= load.agb.residency;
    end
  end

  // DI/DT SCHEDULER
  always_ff @(posedge word_clk.didt_bucket or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.didt.capacity <= RESET.didt.capacity;
      shadow_q.didt.refill   <= RESET.didt.refill;
    end else begin
      shadow_q.didt.capacity <= load.didt.capacity;
      shadow_q.didt.refill   <= load.didt.refill;
    end
  end

  always_ff @(posedge word_clk.didt_cost or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.didt.cost <= RESET.didt.cost;
    end else begin
      shadow_q.didt.cost <= load.didt.cost;
    end
  end

  always_ff @(posedge word_clk.didt_bound or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.didt.wait_bound <= RESET.didt.wait_bound;
    end else begin
      shadow_q.didt.wait_bound <= load.didt.wait_bound;
    end
  end

  // SUPERVISION
  always_ff @(posedge word_clk.safe or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.safe <= RESET.safe;
    end else begin
      shadow_q.safe <= load.safe;
    end
  end

  assign cfg_write_shadow_q = shadow_q;
  assign cfg_write_table_q  = shadow_table_q;

endmodule
