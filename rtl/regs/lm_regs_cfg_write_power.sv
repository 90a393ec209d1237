// Shadow registers of the power meter, limit loops and allocator.

module lm_regs_cfg_write_power
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  logic                                     rst_n,
    input  logic                                     test_mode,
    input  logic                                     gate_reset,
    input  lm_regs_write_select_t                    word_clk,
    input  logic                  [  NUM_EVENTS-1:0] event_select,
    input  logic                  [LEAK_ENTRIES-1:0] leak_select,
    input  logic                  [   NUM_RAILS-1:0] rail_select,
    input  logic                  [   NUM_CORES-1:0] core_select,
    input  lm_pmeter_cfg_t                           load_pmeter,
    input  lm_limit_cfg_t                            load_limit,
    input  lm_alloc_cfg_t                            load_alloc,
    output lm_pmeter_cfg_t                           shadow_pmeter_q,
    output lm_limit_cfg_t                            shadow_limit_q,
    output lm_alloc_cfg_t                            shadow_alloc_q
);

  localparam lm_regs_cfg_t RESET = cfg_reset_value();

  logic [  NUM_EVENTS-1:0] coef_clk;
  logic [LEAK_ENTRIES-1:0] leak_clk;
  logic [   NUM_RAILS-1:0] pm_gain_clk;
  logic [   NUM_RAILS-1:0] pm_vlaw_clk;
  logic [   NUM_RAILS-1:0] lim_curr_clk;
  logic [   NUM_CORES-1:0] lim_core_clk;
  logic [   NUM_CORES-1:0] alloc_core_clk;

  // POWER METER
  always_ff @(posedge word_clk.pm_ctrl or negedge rst_n) begin
    if (!rst_n) begin
      shadow_pmeter_q.dyn_shift      <= RESET.pmeter.dyn_shift;
      shadow_pmeter_q.cal_log2       <= RESET.pmeter.cal_log2;
      shadow_pmeter_q.cal_step_shift <= RESET.pmeter.cal_step_shift;
      shadow_pmeter_q.tel_timeout    <= RESET.pmeter.tel_timeout;
    end else begin
      shadow_pmeter_q.dyn_shift      <= load_pmeter.dyn_shift;
      shadow_pmeter_q.cal_log2       <= load_pmeter.cal_log2;
      shadow_pmeter_q.cal_step_shift <= load_pmeter.cal_step_shift;
      shadow_pmeter_q.tel_timeout    <= load_pmeter.tel_timeout;
    end
  end

  // Event coefficients
  lm_clk_gate_bank #(
      .NUM_GATES(NUM_EVENTS)
  ) u_coef_gates (
      .clk       (word_clk.pm_coef),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (event_select),
      .clk_gated (coef_clk)
  );

  for (genvar e = 0; e < NUM_EVENTS; e++) begin : g_coef
    always_ff @(posedge coef_clk[e] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_pmeter_q.coef[e] <= RESET.pmeter.coef[e];
      end else begin
        shadow_pmeter_q.coef[e] <= load_pmeter.coef[e];
      end
    end
  end

  // Leakage table
  lm_clk_gate_bank #(
      .NUM_GATES(LEAK_ENTRIES)
  ) u_leak_gates (
      .clk       (word_clk.pm_leak),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (leak_select),
      .clk_gated (leak_clk)
  );

  for (genvar i = 0; i < LEAK_ENTRIES; i++) begin : g_leak
    always_ff @(posedge leak_clk[i] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_pmeter_q.leak[i] <= RESET.pmeter.leak[i];
      end else begin
        shadow_pmeter_q.leak[i] <= load_pmeter.leak[i];
      end
    end
  end

  // Per-rail gains and voltage law
  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_pm_gain_gates (
      .clk       (word_clk.pm_gain),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (rail_select),
      .clk_gated (pm_gain_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_pm_rail
    always_ff @(posedge pm_gain_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_pmeter_q.gain_init[r] <= RESET.pmeter.gain_init[r];
      end else begin
        shadow_pmeter_q.gain_init[r] <= load_pmeter.gain_init[r];
      end
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_pm_vlaw_gates (
      .clk       (word_clk.pm_vlaw),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (rail_select),
      .clk_gated (pm_vlaw_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_pm_vlaw
    always_ff @(posedge pm_vlaw_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_pmeter_q.vlaw_slope[r] <= RESET.pmeter.vlaw_slope[r];
        shadow_pmeter_q.vlaw_vref[r]  <= RESET.pmeter.vlaw_vref[r];
      end else begin
        shadow_pmeter_q.vlaw_slope[r] <= load_pmeter.vlaw_slope[r];
        shadow_pmeter_q.vlaw_vref[r]  <= load_pmeter.vlaw_vref[r];
      end
    end
  end

  // LIMIT LOOPS
  always_ff @(posedge word_clk.lim_sust_limit or negedge rst_n) begin
    if (!rst_n) begin
      shadow_limit_q.sust_limit <= RESET.limit.sust_limit;
    end else begin
      shadow_limit_q.sust_limit <= load_limit.sust_limit;
    end
  end

  always_ff @(posedge word_clk.lim_burst_limit or negedge rst_n) begin
    if (!rst_n) begin
      shadow_limit_q.burst_limit <= RESET.limit.burst_limit;
    end else begin
      shadow_limit_q.burst_limit <= load_limit.burst_limit;
    end
  end

  always_ff @(posedge word_clk.lim_shift or negedge rst_n) begin
    if (!rst_n) begin
      shadow_limit_q.sust_shift  <= RESET.limit.sust_shift;
      shadow_limit_q.burst_shift <= RESET.limit.burst_shift;
    end else begin
      shadow_limit_q.sust_shift  <= load_limit.sust_shift;
      shadow_limit_q.burst_shift <= load_limit.burst_shift;
    end
  end

  always_ff @(posedge word_clk.lim_sust_gain or negedge rst_n) begin
    if (!rst_n) begin
      shadow_limit_q.sust_kp <= RESET.limit.sust_kp;
      shadow_limit_q.sust_ki <= RESET.limit.sust_ki;
    end else begin
      shadow_limit_q.sust_kp <= load_limit.sust_kp;
      shadow_limit_q.sust_ki <= load_limit.sust_ki;
    end
  end

  always_ff @(posedge word_clk.lim_trim_ki or negedge rst_n) begin
    if (!rst_n) begin
      shadow_limit_q.trim_ki <= RESET.limit.trim_ki;
    end else begin
      shadow_limit_q.trim_ki <= load_limit.trim_ki;
    end
  end

  always_ff @(posedge word_clk.lim_trim_range or negedge rst_n) begin
    if (!rst_n) begin
      shadow_limit_q.trim_range <= RESET.limit.trim_range;
    end else begin
      shadow_limit_q.trim_range <= load_limit.trim_range;
    end
  end

  always_ff @(posedge word_clk.lim_burst_gain or negedge rst_n) begin
    if (!rst_n) begin
      shadow_limit_q.burst_kp <= RESET.limit.burst_kp;
      shadow_limit_q.burst_ki <= RESET.limit.burst_ki;
    end else begin
      shadow_limit_q.burst_kp <= load_limit.burst_kp;
      shadow_limit_q.burst_ki <= load_limit.burst_ki;
    end
  end

  always_ff @(posedge word_clk.lim_curr_gain or negedge rst_n) begin
    if (!rst_n) begin
      shadow_limit_q.curr_kp <= RESET.limit.curr_kp;
      shadow_limit_q.curr_ki <= RESET.limit.curr_ki;
    end else begin
      shadow_limit_q.curr_kp <= load_limit.curr_kp;
      shadow_limit_q.curr_ki <= load_limit.curr_ki;
    end
  end

  always_ff @(posedge word_clk.lim_therm_gain or negedge rst_n) begin
    if (!rst_n) begin
      shadow_limit_q.therm_kp <= RESET.limit.therm_kp;
      shadow_limit_q.therm_ki <= RESET.limit.therm_ki;
    end else begin
      shadow_limit_q.therm_kp <= load_limit.therm_kp;
      shadow_limit_q.therm_ki <= load_limit.therm_ki;
    end
  end

  always_ff @(posedge word_clk.lim_pkg or negedge rst_n) begin
    if (!rst_n) begin
      shadow_limit_q.aw_margin <= RESET.limit.aw_margin;
      shadow_limit_q.pkg_max   <= RESET.limit.pkg_max;
    end else begin
      shadow_limit_q.aw_margin <= load_limit.aw_margin;
      shadow_limit_q.pkg_max   <= load_limit.pkg_max;
    end
  end

  // Per-rail current limits
  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_lim_curr_gates (
      .clk       (word_clk.lim_curr),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (rail_select),
      .clk_gated (lim_curr_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_lim_rail
    always_ff @(posedge lim_curr_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_limit_q.curr_limit[r] <= RESET.limit.curr_limit[r];
      end else begin
        shadow_limit_q.curr_limit[r] <= load_limit.curr_limit[r];
      end
    end
  end

  // PER-CORE LIMITS AND ALLOCATION
  lm_clk_gate_bank #(
      .NUM_GATES(NUM_CORES)
  ) u_lim_core_gates (
      .clk       (word_clk.lim_core),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (core_select),
      .clk_gated (lim_core_clk)
  );

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_CORES)
  ) u_alloc_core_gates (
      .clk       (word_clk.alloc_core),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (core_select),
      .clk_gated (alloc_core_clk)
  );

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    always_ff @(posedge lim_core_clk[c] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_limit_q.temp_limit[c] <= RESET.limit.temp_limit[c];
        shadow_limit_q.core_max[c]   <= RESET.limit.core_max[c];
        shadow_limit_q.request[c]    <= RESET.limit.request[c];
      end else begin
        shadow_limit_q.temp_limit[c] <= load_limit.temp_limit[c];
        shadow_limit_q.core_max[c]   <= load_limit.core_max[c];
        shadow_limit_q.request[c]    <= load_limit.request[c];
      end
    end

    always_ff @(posedge alloc_core_clk[c] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_alloc_q.weight[c] <= RESET.alloc.weight[c];
        shadow_alloc_q.floor[c]  <= RESET.alloc.floor[c];
      end else begin
        shadow_alloc_q.weight[c] <= load_alloc.weight[c];
        shadow_alloc_q.floor[c]  <= load_alloc.floor[c];
      end
    end
  end

endmodule
