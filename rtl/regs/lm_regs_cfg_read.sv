// Address decode and read mux of the configuration registers.

module lm_regs_cfg_read
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  lm_addr_t     cfg_read_addr,
    input  lm_regs_cfg_t cfg_read_shadow,
    input  lm_regs_cfg_t cfg_read_active,
    input  lm_vf_table_t cfg_read_shadow_table,
    input  lm_vf_table_t cfg_read_active_table,
    output logic         cfg_read_hit,
    output logic         cfg_read_lockable,
    output lm_data_t     cfg_read_data
);

  localparam int unsigned PAD_SENSOR = 16 - SENSOR_W;

  lm_addr_t                    addr;
  lm_regs_cfg_t                view            [2];
  lm_vf_table_t                view_table      [2];
  lm_regs_cfg_t                cfg;
  lm_data_t                    word;
  logic                 [ 1:0] view_sel;
  logic                        aligned;
  logic                        in_sns_off;
  logic                        in_sns_rail;
  logic                        in_sns_own;
  logic                        in_pm_gain;
  logic                        in_pm_vlaw;
  logic                        in_pm_coef;
  logic                        in_pm_leak;
  logic                        in_lim_curr;
  logic                        in_lim_core;
  logic                        in_alloc_core;
  logic                        in_vf_guard;
  logic                        in_vf_table;
  logic                 [ 2:0] rail_index;
  lm_regs_table_index_t        table_index;
  logic                 [ 3:0] event_index;
  logic                 [ 5:0] entry_index;
  logic                        word_index;
  lm_data_t                    sns_off_word    [2] [ 2];
  lm_data_t                    sns_rail_word   [2] [ 8];
  lm_data_t                    sns_own_word    [2] [ 8];
  lm_data_t                    pm_gain_word    [2] [ 8];
  lm_data_t                    pm_vlaw_word    [2] [ 8];
  lm_data_t                    lim_curr_word   [2] [ 8];
  lm_data_t                    vf_guard_word   [2] [ 8];
  lm_data_t                    pm_coef_word    [2] [16];
  lm_data_t                    pm_leak_word    [2] [64];
  lm_data_t                    lim_core_word   [2] [64];
  lm_data_t                    alloc_core_word [2] [64];
  lm_data_t                    vf_table_word   [2] [ 8] [32];
  logic                        sns_off_valid;
  logic                        rail_valid;
  logic                        event_valid;
  logic                        core_valid;
  logic                 [ 1:0] word_sel;
  logic                 [ 7:0] rail_sel;
  logic                 [15:0] event_sel;
  logic                 [63:0] entry_sel;
  logic                 [ 7:0] table_rail_sel;
  logic                 [31:0] table_point_sel;
  lm_data_t                    array_data      [2];

  // Bit 14 of the address selects the active copy.
  assign addr          = cfg_read_addr & ~ACTIVE_OFFSET;
  assign view[0]       = cfg_read_shadow;
  assign view[1]       = cfg_read_active;
  assign view_table[0] = cfg_read_shadow_table;
  assign view_table[1] = cfg_read_active_table;
  assign view_sel      = {cfg_read_addr[14], !cfg_read_addr[14]};

  // ARRAY REGIONS
  assign aligned       = addr[1:0] == 2'b00;

  assign in_sns_off    = aligned && addr[ADDR_W-1:3] == ADDR_SNS_OFF[ADDR_W-1:3];
  assign in_sns_rail   = aligned && addr[ADDR_W-1:5] == ADDR_SNS_RAIL[ADDR_W-1:5];
  assign in_sns_own    = aligned && addr[ADDR_W-1:5] == ADDR_SNS_OWN[ADDR_W-1:5];
  assign in_pm_gain    = aligned && addr[ADDR_W-1:5] == ADDR_PM_GAIN_INIT[ADDR_W-1:5];
  assign in_pm_vlaw    = aligned && addr[ADDR_W-1:5] == ADDR_PM_VLAW[ADDR_W-1:5];
  assign in_pm_coef    = aligned && addr[ADDR_W-1:6] == ADDR_PM_COEF[ADDR_W-1:6];
  assign in_pm_leak    = aligned && addr[ADDR_W-1:8] == ADDR_PM_LEAK[ADDR_W-1:8];
  assign in_lim_curr   = aligned && addr[ADDR_W-1:5] == ADDR_LIM_CURR_LIMIT[ADDR_W-1:5];
  assign in_lim_core   = aligned && addr[ADDR_W-1:8] == ADDR_LIM_CORE[ADDR_W-1:8];
  assign in_alloc_core = aligned && addr[ADDR_W-1:8] == ADDR_ALLOC_CORE[ADDR_W-1:8];
  assign in_vf_guard   = aligned && addr[ADDR_W-1:5] == ADDR_VF_GUARD[ADDR_W-1:5];
  assign in_vf_table   = aligned && addr[ADDR_W-1:10] == ADDR_VF_TABLE[ADDR_W-1:10];

  assign word_index    = addr[2];
  assign rail_index    = addr[4:2];
  assign event_index   = addr[5:2];
  assign entry_index   = addr[7:2];
  assign table_index   = addr[WRITE_INDEX_W+1:2];

  // ARRAY WORDS
  // Arrays are laid out for the largest build, and slots past the size
  // parameters read zero and are not decoded.
  assign sns_off_valid = 32'(word_index) < BITMAP_WORDS;
  assign rail_valid    = 32'(rail_index) < NUM_RAILS;
  assign event_valid   = 32'(event_index) < NUM_EVENTS;
  assign core_valid    = 32'(entry_index) < NUM_CORES;

  for (genvar v = 0; v < 2; v++) begin : g_view
    for (genvar w = 0; w < 2; w++) begin : g_sns_off
      for (genvar i = 0; i < 32; i++) begin : g_bit
        if (32 * w + i < int'(NUM_CORES)) begin : g_used
          assign sns_off_word[v][w][i] = view[v].snsif.sensor_off[32*w+i];
        end else begin : g_unused
          assign sns_off_word[v][w][i] = 1'b0;
        end
      end
    end

    for (genvar r = 0; r < 8; r++) begin : g_rail
      if (r < int'(NUM_RAILS)) begin : g_used
        assign sns_rail_word[v][r] = {
          4'd0, view[v].snsif.ir_gain[r], 6'd0, view[v].snsif.k_gain[r]
        };
        assign sns_own_word[v][r] = {
          8'd0, view[v].snsif.own_worst[r], 4'd0, view[v].snsif.own_gain[r]
        };
        assign pm_gain_word[v][r] = {16'd0, view[v].pmeter.gain_init[r]};
        assign pm_vlaw_word[v][r] = {
          8'd0, view[v].pmeter.vlaw_vref[r], 4'd0, view[v].pmeter.vlaw_slope[r]
        };
        assign lim_curr_word[v][r] = {16'd0, view[v].limit.curr_limit[r]};
        assign vf_guard_word[v][r] = {24'd0, view[v].vfseq.guardband[r]};
        for (genvar p = 0; p < VF_POINTS; p++) begin : g_point
          assign vf_table_word[v][r][p] = {
            16'd0, view_table[v].vf_vcode[r][p], view_table[v].vf_ratio[r][p]
          };
        end
      end else begin : g_unused
        assign sns_rail_word[v][r] = '0;
        assign sns_own_word[v][r]  = '0;
        assign pm_gain_word[v][r]  = '0;
        assign pm_vlaw_word[v][r]  = '0;
        assign lim_curr_word[v][r] = '0;
        assign vf_guard_word[v][r] = '0;
        for (genvar p = 0; p < VF_POINTS; p++) begin : g_point
          assign vf_table_word[v][r][p] = '0;
        end
      end
    end

    for (genvar e = 0; e < 16; e++) begin : g_event
      if (e < int'(NUM_EVENTS)) begin : g_used
        assign pm_coef_word[v][e] = {20'd0, view[v].pmeter.coef[e]};
      end else begin : g_unused
        assign pm_coef_word[v][e] = '0;
      end
    end

    for (genvar i = 0; i < 64; i++) begin : g_entry
      assign pm_leak_word[v][i] = {16'd0, view[v].pmeter.leak[i]};
      if (i < int'(NUM_CORES)) begin : g_used
        assign lim_core_word[v][i] = {
          view[v].limit.request[i], view[v].limit.core_max[i], 6'd0, view[v].limit.temp_limit[i]
        };
        assign alloc_core_word[v][i] = {16'd0, view[v].alloc.floor[i], view[v].alloc.weight[i]};
      end else begin : g_unused
        assign lim_core_word[v][i]   = '0;
        assign alloc_core_word[v][i] = '0;
      end
    end
  end

  // ARRAY MUX
  // One-hot element selects gate each array word into an OR. Slots past the
  // size parameters hold zero words.
  assign word_sel        = 2'(1'b1) << word_index;
  assign rail_sel        = 8'(1'b1) << rail_index;
  assign event_sel       = 16'(1'b1) << event_index;
  assign entry_sel       = 64'(1'b1) << entry_index;
  assign table_rail_sel  = 8'(1'b1) << table_index.rail;
  assign table_point_sel = 32'(1'b1) << table_index.point;

  always_comb begin
    for (int unsigned v = 0; v < 2; v++) begin
      array_data[v] = '0;
      for (int unsigned w = 0; w < 2; w++) begin
        array_data[v] |= sns_off_word[v][w] & {DATA_W{in_sns_off && word_sel[w]}};
      end
      for (int unsigned r = 0; r < 8; r++) begin
        array_data[v] |= sns_rail_word[v][r] & {DATA_W{in_sns_rail && rail_sel[r]}};
        array_data[v] |= sns_own_word[v][r] & {DATA_W{in_sns_own && rail_sel[r]}};
        array_data[v] |= pm_gain_word[v][r] & {DATA_W{in_pm_gain && rail_sel[r]}};
        array_data[v] |= pm_vlaw_word[v][r] & {DATA_W{in_pm_vlaw && rail_sel[r]}};
        array_data[v] |= lim_curr_word[v][r] & {DATA_W{in_lim_curr && rail_sel[r]}};
        array_data[v] |= vf_guard_word[v][r] & {DATA_W{in_vf_guard && rail_sel[r]}};
        for (int unsigned p = 0; p < 32; p++) begin
          array_data[v] |= vf_table_word[v][r][p]
              & {DATA_W{in_vf_table && table_rail_sel[r] && table_point_sel[p]}};
        end
      end
      for (int unsigned e = 0; e < 16; e++) begin
        array_data[v] |= pm_coef_word[v][e] & {DATA_W{in_pm_coef && event_sel[e]}};
      end
      for (int unsigned i = 0; i < 64; i++) begin
        array_data[v] |= pm_leak_word[v][i] & {DATA_W{in_pm_leak && entry_sel[i]}};
        array_data[v] |= lim_core_word[v][i] & {DATA_W{in_lim_core && entry_sel[i]}};
        array_data[v] |= alloc_core_word[v][i] & {DATA_W{in_alloc_core && entry_sel[i]}};
      end
    end
  end

  // READ MUX
  // The word of each copy is formed alone, and the copy is chosen last on the
  // 32-bit word rather than on the whole set.
  always_comb begin
    cfg_read_hit      = 1'b1;
    cfg_read_lockable = 1'b0;
    cfg_read_data     = '0;
    for (int unsigned v = 0; v < 2; v++) begin
      cfg  = view[v];
      word = '0;
      case (addr)
        ADDR_CTRL: begin
          word[0]  = cfg.ctrl.en_block;
          word[1]  = cfg.ctrl.en_droop;
          word[2]  = cfg.ctrl.en_therm;
          word[3]  = cfg.ctrl.en_pmeter;
          word[4]  = cfg.ctrl.en_cal;
          word[5]  = cfg.ctrl.en_limit;
          word[6]  = cfg.ctrl.en_alloc;
          word[7]  = cfg.ctrl.en_vfseq;
          word[8]  = cfg.ctrl.en_agb;
          word[9]  = cfg.ctrl.en_didt;
          word[10] = cfg.ctrl.en_safe;
        end
        ADDR_INTERVAL:        word = {16'd0, cfg.ctrl.interval_cycles};
        ADDR_SNS_CTRL: begin
          word = {8'd0, cfg.snsif.range_limit, 4'd0, cfg.snsif.base_shift, 1'b0, cfg.snsif.vote};
        end
        ADDR_SNS_TIME:        word = {cfg.snsif.warmup, cfg.snsif.freeze_max};
        ADDR_SNS_RANGE: begin
          word = {PAD_SENSOR'(0), cfg.snsif.range_hi, PAD_SENSOR'(0), cfg.snsif.range_lo};
        end
        ADDR_SNS_STUCK:       word = {16'd0, cfg.snsif.stuck_window};
        ADDR_SNS_L1:          word = {cfg.snsif.l1_window, 15'd0, cfg.snsif.l1_ref};
        ADDR_SNS_MARGIN: begin
          word = {
            cfg.snsif.margin_rel[1],
            cfg.snsif.margin_rel[0],
            cfg.snsif.margin_set[1],
            cfg.snsif.margin_set[0]
          };
        end
        ADDR_DROOP_CTRL: begin
          word = {
            cfg.droop.ramp_dwell,
            cfg.droop.stretch_hold,
            1'b0,
            cfg.droop.throttle_l2,
            1'b0,
            cfg.droop.throttle_l1
          };
        end
        ADDR_THERM_CTRL: begin
          word = {
            cfg.therm.stuck_intervals, 9'd0, cfg.therm.emerg_throttle, 1'b0, cfg.therm.filt_shift
          };
        end
        ADDR_THERM_WARN:      word = {6'd0, cfg.therm.warn_clr, 6'd0, cfg.therm.warn_set};
        ADDR_THERM_HIGH:      word = {6'd0, cfg.therm.high_clr, 6'd0, cfg.therm.high_set};
        ADDR_THERM_CRIT:      word = {6'd0, cfg.therm.crit_clr, 6'd0, cfg.therm.crit_set};
        ADDR_THERM_RANGE:     word = {6'd0, cfg.therm.range_hi, 6'd0, cfg.therm.range_lo};
        ADDR_PM_CTRL: begin
          word = {
            8'd0,
            cfg.pmeter.tel_timeout,
            cfg.pmeter.cal_step_shift,
            cfg.pmeter.cal_log2,
            3'd0,
            cfg.pmeter.dyn_shift
          };
        end
        ADDR_LIM_SUST_LIMIT:  word = {8'd0, cfg.limit.sust_limit};
        ADDR_LIM_BURST_LIMIT: word = {8'd0, cfg.limit.burst_limit};
        ADDR_LIM_SHIFT:       word = {20'd0, cfg.limit.burst_shift, 3'd0, cfg.limit.sust_shift};
        ADDR_LIM_SUST_GAIN:   word = {cfg.limit.sust_ki, cfg.limit.sust_kp};
        ADDR_LIM_TRIM_KI:     word = {16'd0, cfg.limit.trim_ki};
        ADDR_LIM_TRIM_RANGE:  word = {8'd0, cfg.limit.trim_range};
        ADDR_LIM_BURST_GAIN:  word = {cfg.limit.burst_ki, cfg.limit.burst_kp};
        ADDR_LIM_CURR_GAIN:   word = {cfg.limit.curr_ki, cfg.limit.curr_kp};
        ADDR_LIM_THERM_GAIN:  word = {cfg.limit.therm_ki, cfg.limit.therm_kp};
        ADDR_LIM_PKG:         word = {cfg.limit.pkg_max, cfg.limit.aw_margin};
        ADDR_VF_VRANGE: begin
          cfg_read_lockable = 1'b1;
          word              = {8'd0, cfg.vfseq.boot_vcode, cfg.vfseq.vmax, cfg.vfseq.vmin};
        end
        ADDR_VF_SLEW:         word = {cfg.vfseq.slew_step, 13'd0, cfg.vfseq.slew};
        ADDR_VF_TIMEOUT:      word = {cfg.vfseq.clk_timeout, cfg.vfseq.vr_timeout};
        ADDR_VF_VMEAN:        word = {12'd0, cfg.vfseq.vmean_log2, cfg.vfseq.vmean_spacing};
        ADDR_VF_STAGGER:      word = {8'd0, cfg.vfseq.incr_step, cfg.vfseq.incr_spacing};
        ADDR_DIDT_BUCKET:     word = {16'd0, cfg.didt.refill, cfg.didt.capacity};
        ADDR_DIDT_COST:       word = {16'd0, cfg.didt.cost[1], cfg.didt.cost[0]};
        ADDR_DIDT_BOUND:      word = {22'd0, cfg.didt.wait_bound};
        ADDR_AGB_WINDOW: begin
          cfg_read_lockable = 1'b1;
          word              = {8'd0, cfg.agb.hold, 4'd0, cfg.agb.step, cfg.agb.window};
        end
        ADDR_AGB_TARGET: begin
          cfg_read_lockable = 1'b1;
          word              = {cfg.agb.high_target, cfg.agb.low_target};
        end
        ADDR_AGB_BURST: begin
          cfg_read_lockable = 1'b1;
          word              = {16'd0, cfg.agb.residency, cfg.agb.quiet_gap};
        end
        ADDR_ALERT_ENABLE: begin
          cfg_read_lockable = 1'b1;
          word              = DATA_W'(cfg.valert.enable);
        end
        ADDR_ALERT_RESPONSE: begin
          word = {8'd0, cfg.valert.step, 5'd0, cfg.valert.level, 4'd0, cfg.valert.filter};
        end
        ADDR_ALERT_HOLD:      word = {24'd0, cfg.valert.hold};
        ADDR_ALERT_TIMEOUT:   word = {cfg.valert.handoff_timeout, cfg.valert.stuck_timeout};
        ADDR_SAFE: begin
          cfg_read_lockable = 1'b1;
          word = {
            13'd0, cfg.safe.failsafe_throttle, cfg.safe.failsafe_vcode, cfg.safe.failsafe_ratio
          };
        end
        default: begin
          cfg_read_hit = 1'b0;
          word         = array_data[v];
          if (in_sns_off && sns_off_valid) begin
            cfg_read_hit = 1'b1;
          end
          if (in_sns_rail && rail_valid) begin
            cfg_read_hit = 1'b1;
          end
          if (in_sns_own && rail_valid) begin
            cfg_read_hit = 1'b1;
          end
          if (in_pm_gain && rail_valid) begin
            cfg_read_hit = 1'b1;
          end
          if (in_pm_vlaw && rail_valid) begin
            cfg_read_hit = 1'b1;
          end
          if (in_lim_curr && rail_valid) begin
            cfg_read_hit = 1'b1;
          end
          if (in_vf_guard && rail_valid) begin
            cfg_read_hit      = 1'b1;
            cfg_read_lockable = 1'b1;
          end
          if (in_pm_coef && event_valid) begin
            cfg_read_hit = 1'b1;
          end
          if (in_pm_leak) begin
            cfg_read_hit = 1'b1;
          end
          if (in_lim_core && core_valid) begin
            cfg_read_hit = 1'b1;
          end
          if (in_alloc_core && core_valid) begin
            cfg_read_hit = 1'b1;
          end
          if (in_vf_table && 32'(table_index.rail) < NUM_RAILS) begin
            cfg_read_hit      = 1'b1;
            cfg_read_lockable = 1'b1;
          end
        end
      endcase
      cfg_read_data |= word & {DATA_W{view_sel[v]}};
    end
  end

endmodule
