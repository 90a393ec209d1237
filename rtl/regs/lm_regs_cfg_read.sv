// Address decode and read mux of the configuration registers.

module lm_regs_cfg_read
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  lm_addr_t     cfg_read_addr,
    input  lm_regs_cfg_t cfg_read_view,
    output logic         cfg_read_hit,
    output logic         cfg_read_lockable,
    output lm_data_t     cfg_read_data
);

  localparam int unsigned PAD_SENSOR = 16 - SENSOR_W;

  lm_addr_t           addr;
  lm_regs_cfg_t       cfg;
  logic               aligned;
  logic               in_sns_off;
  logic               in_sns_rail;
  logic               in_pm_gain;
  logic               in_pm_coef;
  logic               in_pm_vlaw;
  logic               in_pm_leak;
  logic               in_lim_curr;
  logic               in_lim_core;
  logic               in_alloc_core;
  logic               in_vf_guard;
  logic               in_vf_table;
  logic         [2:0] rail_index;
  logic         [2:0] table_rail;
  logic         [4:0] table_point;
  logic         [3:0] event_index;
  logic         [5:0] entry_index;
  logic               word_index;
  lm_data_t           sns_off_word   [ 2];
  lm_data_t           sns_rail_word  [ 8];
  lm_data_t           pm_gain_word   [ 8];
  lm_data_t           pm_vlaw_word   [ 8];
  lm_data_t           lim_curr_word  [ 8];
  lm_data_t           vf_guard_word  [ 8];
  lm_data_t           pm_coef_word   [16];
  lm_data_t           pm_leak_word   [64];
  lm_data_t           lim_core_word  [64];
  lm_data_t           alloc_core_word[64];
  lm_data_t           vf_table_word  [ 8] [32];
  logic               sns_off_valid;
  logic               rail_valid;
  logic               event_valid;
  logic               core_valid;

  assign addr = cfg_read_addr;
  assign cfg  = cfg_read_view;

  // ARRAY REGIONS
  assign aligned = addr[1:0] == 2'b00;

  assign in_sns_off    = aligned && addr[ADDR_W-1:3] == ADDR_SNS_OFF[ADDR_W-1:3];
  assign in_sns_rail   = aligned && addr[ADDR_W-1:5] == ADDR_SNS_RAIL[ADDR_W-1:5];
  assign in_pm_gain    = aligned && addr[ADDR_W-1:5] == ADDR_PM_GAIN_INIT[ADDR_W-1:5];
  assign in_pm_coef    = aligned && addr[ADDR_W-1:6] == ADDR_PM_COEF[ADDR_W-1:6];
  assign in_pm_vlaw    = aligned && addr[ADDR_W-1:5] == ADDR_PM_VLAW[ADDR_W-1:5];
  assign in_pm_leak    = aligned && addr[ADDR_W-1:8] == ADDR_PM_LEAK[ADDR_W-1:8];
  assign in_lim_curr   = aligned && addr[ADDR_W-1:5] == ADDR_LIM_CURR_LIMIT[ADDR_W-1:5];
  assign in_lim_core   = aligned && addr[ADDR_W-1:8] == ADDR_LIM_CORE[ADDR_W-1:8];
  assign in_alloc_core = aligned && addr[ADDR_W-1:8] == ADDR_ALLOC_CORE[ADDR_W-1:8];
  assign in_vf_guard   = aligned && addr[ADDR_W-1:5] == ADDR_VF_GUARD[ADDR_W-1:5];
  assign in_vf_table   = aligned && addr[ADDR_W-1:10] == ADDR_VF_TABLE[ADDR_W-1:10];

  assign word_index  = addr[2];
  assign rail_index  = addr[4:2];
  assign event_index = addr[5:2];
  assign entry_index = addr[7:2];
  assign table_rail  = addr[9:7];
  assign table_point = addr[6:2];

  // ARRAY WORDS
  // Arrays are laid out for the largest build, and slots past the size
  // parameters read zero and are not decoded.
  assign sns_off_valid = 32'(word_index) < BITMAP_WORDS;
  assign rail_valid    = 32'(rail_index) < NUM_RAILS;
  assign event_valid   = 32'(event_index) < NUM_EVENTS;
  assign core_valid    = 32'(entry_index) < NUM_CORES;

  for (genvar w = 0; w < 2; w++) begin : g_sns_off
    for (genvar i = 0; i < 32; i++) begin : g_bit
      if (32 * w + i < int'(NUM_CORES)) begin : g_used
        assign sns_off_word[w][i] = cfg.snsif.sensor_off[32*w+i];
      end else begin : g_unused
        assign sns_off_word[w][i] = 1'b0;
      end
    end
  end

  for (genvar r = 0; r < 8; r++) begin : g_rail
    if (r < int'(NUM_RAILS)) begin : g_used
      assign sns_rail_word[r] = {4'd0, cfg.snsif.ir_gain[r], 6'd0, cfg.snsif.k_gain[r]};
      assign pm_gain_word[r]  = {16'd0, cfg.pmeter.gain_init[r]};
      assign pm_vlaw_word[r]  = {8'd0, cfg.pmeter.vlaw_vref[r], 4'd0, cfg.pmeter.vlaw_slope[r]};
      assign lim_curr_word[r] = {16'd0, cfg.limit.curr_limit[r]};
      assign vf_guard_word[r] = {24'd0, cfg.vfseq.guardband[r]};
      for (genvar p = 0; p < VF_POINTS; p++) begin : g_point
        assign vf_table_word[r][p] = {16'd0, cfg.vfseq.vf_vcode[r][p], cfg.vfseq.vf_ratio[r][p]};
      end
    end else begin : g_unused
      assign sns_rail_word[r] = '0;
      assign pm_gain_word[r]  = '0;
      assign pm_vlaw_word[r]  = '0;
      assign lim_curr_word[r] = '0;
      assign vf_guard_word[r] = '0;
      for (genvar p = 0; p < VF_POINTS; p++) begin : g_point
        assign vf_table_word[r][p] = '0;
      end
    end
  end

  for (genvar e = 0; e < 16; e++) begin : g_event
    if (e < int'(NUM_EVENTS)) begin : g_used
      assign pm_coef_word[e] = {20'd0, cfg.pmeter.coef[e]};
    end else begin : g_unused
      assign pm_coef_word[e] = '0;
    end
  end

  for (genvar i = 0; i < 64; i++) begin : g_entry
    assign pm_leak_word[i] = {16'd0, cfg.pmeter.leak[i]};
    if (i < int'(NUM_CORES)) begin : g_used
      assign lim_core_word[i] = {
        cfg.limit.request[i], cfg.limit.core_max[i], 6'd0, cfg.limit.temp_limit[i]
      };
      assign alloc_core_word[i] = {16'd0, cfg.alloc.floor[i], cfg.alloc.weight[i]};
    end else begin : g_unused
      assign lim_core_word[i]   = '0;
      assign alloc_core_word[i] = '0;
    end
  end

  // READ MUX
  always_comb begin
    cfg_read_hit      = 1'b1;
    cfg_read_lockable = 1'b0;
    cfg_read_data     = '0;
    case (addr)
      ADDR_CTRL: begin
        cfg_read_data[0]  = cfg.ctrl.en_block;
        cfg_read_data[1]  = cfg.ctrl.en_droop;
        cfg_read_data[2]  = cfg.ctrl.en_therm;
        cfg_read_data[3]  = cfg.ctrl.en_pmeter;
        cfg_read_data[4]  = cfg.ctrl.en_cal;
        cfg_read_data[5]  = cfg.ctrl.en_limit;
        cfg_read_data[6]  = cfg.ctrl.en_alloc;
        cfg_read_data[7]  = cfg.ctrl.en_vfseq;
        cfg_read_data[8]  = cfg.ctrl.en_agb;
        cfg_read_data[9]  = cfg.ctrl.en_didt;
        cfg_read_data[10] = cfg.ctrl.en_safe;
      end
      ADDR_INTERVAL: cfg_read_data = {16'd0, cfg.ctrl.interval_cycles};
      ADDR_SNS_CTRL: begin
        cfg_read_data = {
          8'd0, cfg.snsif.range_limit, 4'd0, cfg.snsif.base_shift, 1'b0, cfg.snsif.vote
        };
      end
      ADDR_SNS_TIME: cfg_read_data = {cfg.snsif.warmup, cfg.snsif.freeze_max};
      ADDR_SNS_RANGE: begin
        cfg_read_data = {PAD_SENSOR'(0), cfg.snsif.range_hi, PAD_SENSOR'(0), cfg.snsif.range_lo};
      end
      ADDR_SNS_STUCK: cfg_read_data = {16'd0, cfg.snsif.stuck_window};
      ADDR_SNS_MARGIN: begin
        cfg_read_data = {
          cfg.snsif.margin_rel[1],
          cfg.snsif.margin_rel[0],
          cfg.snsif.margin_set[1],
          cfg.snsif.margin_set[0]
        };
      end
      ADDR_DROOP_CTRL: begin
        cfg_read_data = {
          cfg.droop.ramp_dwell,
          cfg.droop.stretch_hold,
          1'b0,
          cfg.droop.throttle_l2,
          1'b0,
          cfg.droop.throttle_l1
        };
      end
      ADDR_THERM_CTRL: begin
        cfg_read_data = {
          cfg.therm.stuck_intervals, 9'd0, cfg.therm.emerg_throttle, 1'b0, cfg.therm.filt_shift
        };
      end
      ADDR_THERM_WARN: cfg_read_data = {6'd0, cfg.therm.warn_clr, 6'd0, cfg.therm.warn_set};
      ADDR_THERM_HIGH: cfg_read_data = {6'd0, cfg.therm.high_clr, 6'd0, cfg.therm.high_set};
      ADDR_THERM_CRIT: cfg_read_data = {6'd0, cfg.therm.crit_clr, 6'd0, cfg.therm.crit_set};
      ADDR_THERM_RANGE: cfg_read_data = {6'd0, cfg.therm.range_hi, 6'd0, cfg.therm.range_lo};
      ADDR_PM_CTRL: begin
        cfg_read_data = {
          8'd0,
          cfg.pmeter.tel_timeout,
          cfg.pmeter.cal_step_shift,
          cfg.pmeter.cal_log2,
          3'd0,
          cfg.pmeter.dyn_shift
        };
      end
      ADDR_LIM_SUST_LIMIT: cfg_read_data = {8'd0, cfg.limit.sust_limit};
      ADDR_LIM_BURST_LIMIT: cfg_read_data = {8'd0, cfg.limit.burst_limit};
      ADDR_LIM_SHIFT: cfg_read_data = {20'd0, cfg.limit.burst_shift, 3'd0, cfg.limit.sust_shift};
      ADDR_LIM_SUST_GAIN: cfg_read_data = {cfg.limit.sust_ki, cfg.limit.sust_kp};
      ADDR_LIM_TRIM_KI: cfg_read_data = {16'd0, cfg.limit.trim_ki};
      ADDR_LIM_TRIM_RANGE: cfg_read_data = {8'd0, cfg.limit.trim_range};
      ADDR_LIM_BURST_GAIN: cfg_read_data = {cfg.limit.burst_ki, cfg.limit.burst_kp};
      ADDR_LIM_CURR_GAIN: cfg_read_data = {cfg.limit.curr_ki, cfg.limit.curr_kp};
      ADDR_LIM_THERM_GAIN: cfg_read_data = {cfg.limit.therm_ki, cfg.limit.therm_kp};
      ADDR_LIM_PKG: cfg_read_data = {cfg.limit.pkg_max, cfg.limit.aw_margin};
      ADDR_VF_VRANGE: begin
        cfg_read_lockable = 1'b1;
        cfg_read_data     = {8'd0, cfg.vfseq.boot_vcode, cfg.vfseq.vmax, cfg.vfseq.vmin};
      end
      ADDR_VF_SLEW: cfg_read_data = {cfg.vfseq.slew_step, 13'd0, cfg.vfseq.slew};
      ADDR_VF_TIMEOUT: cfg_read_data = {cfg.vfseq.clk_timeout, cfg.vfseq.vr_timeout};
      ADDR_VF_VMEAN: cfg_read_data = {12'd0, cfg.vfseq.vmean_log2, cfg.vfseq.vmean_spacing};
      ADDR_VF_STAGGER: cfg_read_data = {8'd0, cfg.vfseq.incr_step, cfg.vfseq.incr_spacing};
      ADDR_DIDT_BUCKET: cfg_read_data = {16'd0, cfg.didt.refill, cfg.didt.capacity};
      ADDR_DIDT_COST: cfg_read_data = {16'd0, cfg.didt.cost[1], cfg.didt.cost[0]};
      ADDR_DIDT_BOUND: cfg_read_data = {22'd0, cfg.didt.wait_bound};
      ADDR_AGB_WINDOW: begin
        cfg_read_lockable = 1'b1;
        cfg_read_data     = {8'd0, cfg.agb.hold, 4'd0, cfg.agb.step, cfg.agb.window};
      end
      ADDR_AGB_TARGET: begin
        cfg_read_lockable = 1'b1;
        cfg_read_data     = {cfg.agb.high_target, cfg.agb.low_target};
      end
      ADDR_SAFE: begin
        cfg_read_lockable = 1'b1;
        cfg_read_data = {
          13'd0, cfg.safe.failsafe_throttle, cfg.safe.failsafe_vcode, cfg.safe.failsafe_ratio
        };
      end
      default: begin
        cfg_read_hit = 1'b0;
        if (in_sns_off && sns_off_valid) begin
          cfg_read_hit  = 1'b1;
          cfg_read_data = sns_off_word[word_index];
        end
        if (in_sns_rail && rail_valid) begin
          cfg_read_hit  = 1'b1;
          cfg_read_data = sns_rail_word[rail_index];
        end
        if (in_pm_gain && rail_valid) begin
          cfg_read_hit  = 1'b1;
          cfg_read_data = pm_gain_word[rail_index];
        end
        if (in_pm_vlaw && rail_valid) begin
          cfg_read_hit  = 1'b1;
          cfg_read_data = pm_vlaw_word[rail_index];
        end
        if (in_lim_curr && rail_valid) begin
          cfg_read_hit  = 1'b1;
          cfg_read_data = lim_curr_word[rail_index];
        end
        if (in_vf_guard && rail_valid) begin
          cfg_read_hit      = 1'b1;
          cfg_read_lockable = 1'b1;
          cfg_read_data     = vf_guard_word[rail_index];
        end
        if (in_pm_coef && event_valid) begin
          cfg_read_hit  = 1'b1;
          cfg_read_data = pm_coef_word[event_index];
        end
        if (in_pm_leak) begin
          cfg_read_hit  = 1'b1;
          cfg_read_data = pm_leak_word[entry_index];
        end
        if (in_lim_core && core_valid) begin
          cfg_read_hit  = 1'b1;
          cfg_read_data = lim_core_word[entry_index];
        end
        if (in_alloc_core && core_valid) begin
          cfg_read_hit  = 1'b1;
          cfg_read_data = alloc_core_word[entry_index];
        end
        if (in_vf_table && 32'(table_rail) < NUM_RAILS) begin
          cfg_read_hit      = 1'b1;
          cfg_read_lockable = 1'b1;
          cfg_read_data     = vf_table_word[table_rail][table_point];
        end
      end
    endcase
  end

endmodule
