// Register map, apply check codes and the access records of lm_regs.

package lm_regs_pkg;

  import lm_pkg::*;

  // ADDRESSES
  localparam int unsigned ADDR_W = APB_ADDR_W;
  localparam int unsigned DATA_W = APB_DATA_W;

  typedef logic [ADDR_W-1:0] lm_addr_t;
  typedef logic [DATA_W-1:0] lm_data_t;

  localparam lm_addr_t ADDR_ID = 16'h0000;
  localparam lm_addr_t ADDR_PARAM = 16'h0004;
  localparam lm_addr_t ADDR_COMMIT = 16'h0008;
  localparam lm_addr_t ADDR_APPLY_STATUS = 16'h000C;
  localparam lm_addr_t ADDR_LOCK = 16'h0010;
  localparam lm_addr_t ADDR_CYCLE = 16'h0014;
  localparam lm_addr_t ADDR_STAMP = 16'h0018;
  localparam lm_addr_t ADDR_IRQ_STATUS = 16'h0020;
  localparam lm_addr_t ADDR_IRQ_ENABLE = 16'h0024;
  localparam lm_addr_t ADDR_OVERRUN = 16'h0028;
  localparam lm_addr_t ADDR_DONE_CYCLE = 16'h0030;
  localparam lm_addr_t ADDR_SNS_BAD_CLR = 16'h0040;
  localparam lm_addr_t ADDR_THERM_FAULT_CLR = 16'h0048;
  localparam lm_addr_t ADDR_DIDT_CLR = 16'h0050;

  localparam lm_addr_t ADDR_CTRL = 16'h0100;
  localparam lm_addr_t ADDR_INTERVAL = 16'h0104;
  localparam lm_addr_t ADDR_SNS_CTRL = 16'h0110;
  localparam lm_addr_t ADDR_SNS_TIME = 16'h0114;
  localparam lm_addr_t ADDR_SNS_RANGE = 16'h0118;
  localparam lm_addr_t ADDR_SNS_STUCK = 16'h011C;
  localparam lm_addr_t ADDR_SNS_MARGIN = 16'h0120;
  localparam lm_addr_t ADDR_SNS_L1 = 16'h0124;
  localparam lm_addr_t ADDR_SNS_OFF = 16'h0128;
  localparam lm_addr_t ADDR_SNS_RAIL = 16'h0140;
  localparam lm_addr_t ADDR_SNS_OWN = 16'h0160;
  localparam lm_addr_t ADDR_DROOP_CTRL = 16'h0180;
  localparam lm_addr_t ADDR_THERM_CTRL = 16'h01C0;
  localparam lm_addr_t ADDR_THERM_WARN = 16'h01C4;
  localparam lm_addr_t ADDR_THERM_HIGH = 16'h01C8;
  localparam lm_addr_t ADDR_THERM_CRIT = 16'h01CC;
  localparam lm_addr_t ADDR_THERM_RANGE = 16'h01D0;
  localparam lm_addr_t ADDR_PM_CTRL = 16'h0200;
  localparam lm_addr_t ADDR_PM_GAIN_INIT = 16'h0220;
  localparam lm_addr_t ADDR_PM_COEF = 16'h0240;
  localparam lm_addr_t ADDR_PM_VLAW = 16'h0280;
  localparam lm_addr_t ADDR_PM_LEAK = 16'h0300;
  localparam lm_addr_t ADDR_LIM_SUST_LIMIT = 16'h0400;
  localparam lm_addr_t ADDR_LIM_BURST_LIMIT = 16'h0404;
  localparam lm_addr_t ADDR_LIM_SHIFT = 16'h0408;
  localparam lm_addr_t ADDR_LIM_SUST_GAIN = 16'h040C;
  localparam lm_addr_t ADDR_LIM_TRIM_KI = 16'h0410;
  localparam lm_addr_t ADDR_LIM_TRIM_RANGE = 16'h0414;
  localparam lm_addr_t ADDR_LIM_BURST_GAIN = 16'h0418;
  localparam lm_addr_t ADDR_LIM_CURR_GAIN = 16'h041C;
  localparam lm_addr_t ADDR_LIM_THERM_GAIN = 16'h0420;
  localparam lm_addr_t ADDR_LIM_PKG = 16'h0424;
  localparam lm_addr_t ADDR_LIM_CURR_LIMIT = 16'h0440;
  localparam lm_addr_t ADDR_LIM_CORE = 16'h0500;
  localparam lm_addr_t ADDR_ALLOC_CORE = 16'h0600;
  localparam lm_addr_t ADDR_VF_GUARD = 16'h0700;
  localparam lm_addr_t ADDR_VF_VRANGE = 16'h0720;
  localparam lm_addr_t ADDR_VF_SLEW = 16'h0724;
  localparam lm_addr_t ADDR_VF_TIMEOUT = 16'h0728;
  localparam lm_addr_t ADDR_VF_VMEAN = 16'h072C;
  localparam lm_addr_t ADDR_VF_STAGGER = 16'h0730;
  localparam lm_addr_t ADDR_SAFE = 16'h0780;
  localparam lm_addr_t ADDR_VF_TABLE = 16'h0800;
  localparam lm_addr_t ADDR_DIDT_BUCKET = 16'h0C00;
  localparam lm_addr_t ADDR_DIDT_COST = 16'h0C04;
  localparam lm_addr_t ADDR_DIDT_BOUND = 16'h0C08;
  localparam lm_addr_t ADDR_AGB_WINDOW = 16'h0C40;
  localparam lm_addr_t ADDR_AGB_TARGET = 16'h0C44;
  localparam lm_addr_t ADDR_AGB_BURST = 16'h0C48;
  localparam lm_addr_t ADDR_ALERT_ENABLE = 16'h0C80;
  localparam lm_addr_t ADDR_ALERT_RESPONSE = 16'h0C84;
  localparam lm_addr_t ADDR_ALERT_HOLD = 16'h0C88;
  localparam lm_addr_t ADDR_ALERT_TIMEOUT = 16'h0C8C;

  localparam lm_addr_t ACTIVE_OFFSET = 16'h4000;

  localparam lm_addr_t ADDR_PM_PKG_POWER = 16'h8000;
  localparam lm_addr_t ADDR_LIM_BUDGET = 16'h8004;
  localparam lm_addr_t ADDR_LIM_SUB_BUDGET = 16'h8008;
  localparam lm_addr_t ADDR_LIM_TRIM = 16'h800C;
  localparam lm_addr_t ADDR_LIM_SUST_EWMA = 16'h8010;
  localparam lm_addr_t ADDR_LIM_BURST_EWMA = 16'h8014;
  localparam lm_addr_t ADDR_ALLOC_LEVEL = 16'h8018;
  localparam lm_addr_t ADDR_PKG_FLAGS = 16'h801C;
  localparam lm_addr_t ADDR_ENERGY_PKG_LO = 16'h8020;
  localparam lm_addr_t ADDR_ENERGY_PKG_HI = 16'h8024;
  localparam lm_addr_t ADDR_CORE_FLAGS = 16'h8100;
  localparam lm_addr_t ADDR_SNS_BASELINE = 16'h8200;
  localparam lm_addr_t ADDR_THERM_TEMP = 16'h8300;
  localparam lm_addr_t ADDR_PM_CORE_POWER = 16'h8400;
  localparam lm_addr_t ADDR_CORE_RATIO = 16'h8500;
  localparam lm_addr_t ADDR_RESID = 16'h8600;
  localparam lm_addr_t ADDR_SNS_OWN_DROP = 16'h8C00;
  localparam lm_addr_t ADDR_RAIL_FLAGS = 16'h8800;
  localparam lm_addr_t ADDR_DROOP_L1_EVENTS = 16'h8820;
  localparam lm_addr_t ADDR_DROOP_L2_EVENTS = 16'h8840;
  localparam lm_addr_t ADDR_DROOP_STRETCH_CYCLES = 16'h8860;
  localparam lm_addr_t ADDR_PM_RAIL_POWER = 16'h8880;
  localparam lm_addr_t ADDR_PM_RAIL_TEL = 16'h88A0;
  localparam lm_addr_t ADDR_VF_RAIL_VCODE = 16'h88C0;
  localparam lm_addr_t ADDR_VF_RAIL_NEED = 16'h88E0;
  localparam lm_addr_t ADDR_LIM_RAIL_CEIL = 16'h8900;
  localparam lm_addr_t ADDR_VF_RAIL_VMODEL = 16'h8920;
  localparam lm_addr_t ADDR_ENERGY_RAIL_LO = 16'h8940;
  localparam lm_addr_t ADDR_ENERGY_RAIL_HI = 16'h8960;
  localparam lm_addr_t ADDR_DIDT_RAIL_WAIT = 16'h8980;
  localparam lm_addr_t ADDR_DIDT_RAIL_GRANTS = 16'h89A0;
  localparam lm_addr_t ADDR_AGB_RAIL = 16'h89C0;
  localparam lm_addr_t ADDR_AGB_RAIL_STEPS = 16'h89E0;
  localparam lm_addr_t ADDR_SAFE_CORE = 16'h8A00;
  localparam lm_addr_t ADDR_SAFE_RAIL = 16'h8B00;
  localparam lm_addr_t ADDR_SAFE_PKG = 16'h8B20;
  localparam lm_addr_t ADDR_SAFE_LOG_STAMP = 16'h8B24;
  localparam lm_addr_t ADDR_SAFE_LOG_ENTRY = 16'h8B28;
  localparam lm_addr_t ADDR_SAFE_LOG_POP = 16'h8B2C;
  localparam lm_addr_t ADDR_SAFE_LOG_OVERFLOW = 16'h8B30;
  localparam lm_addr_t ADDR_ALERT_RAIL = 16'h8D00;
  localparam lm_addr_t ADDR_ALERT_TRIPS = 16'h8D20;

  localparam lm_data_t ID_VALUE = 32'h4C4D_0001;

  // ADDRESS MAP SIZES
  localparam int unsigned BITMAP_WORDS = (NUM_CORES + 31) / 32;
  localparam int unsigned LEAK_ENTRIES = LEAK_POINTS * LEAK_POINTS;
  localparam int unsigned NUM_TIMED_UNITS = 4;  // therm, pmeter, limit, alloc
  localparam int unsigned SAFE_FAILSAFE_BIT = 8;  // RO fail-safe bit of the SAFE records
  localparam int unsigned SAFE_CLR_W = (SAFE_RAIL_KINDS > SAFE_UNITS) ? SAFE_RAIL_KINDS
      : SAFE_UNITS;  // widest W1C field of the SAFE records

  // INTERRUPT SOURCES
  typedef enum int unsigned {
    IRQ_APPLY_REJECT = 0,
    IRQ_APPLY_DONE = 1,
    IRQ_OVERRUN = 2,
    IRQ_THERM_WARN = 3,
    IRQ_THERM_HIGH = 4,
    IRQ_THERM_CRIT = 5,
    IRQ_THERM_FAULT = 6,
    IRQ_SNS_BAD = 7,
    IRQ_SNS_BLIND = 8,
    IRQ_VR_TIMEOUT = 9,
    IRQ_CLK_TIMEOUT = 10,
    IRQ_UNEXPECTED_ACK = 11,
    IRQ_ALLOC_INFEASIBLE = 12,
    IRQ_TEL_STALE = 13,
    IRQ_DIDT_VIOLATION = 14,
    IRQ_FAULT = 15,
    IRQ_LOG_NOT_EMPTY = 16,
    IRQ_LOG_OVERFLOW = 17,
    IRQ_FAILSAFE = 18,
    IRQ_ALERT_TRIP = 19
  } lm_irq_source_e;

  localparam int unsigned NUM_IRQ = 20;

  // APPLY CHECKS
  localparam int unsigned CHECK_W = 8;
  localparam int unsigned CHECK_INDEX_W = 8;

  typedef enum logic [CHECK_W-1:0] {
    CHECK_NONE = 8'd0,
    CHECK_INTERVAL = 8'd1,
    CHECK_SNS_VOTE = 8'd2,
    CHECK_SNS_RANGE = 8'd3,
    CHECK_SNS_MARGIN_REL = 8'd4,
    CHECK_SNS_MARGIN_ORDER = 8'd5,
    CHECK_DROOP_L1 = 8'd6,
    CHECK_DROOP_ORDER = 8'd7,
    CHECK_THERM_WARN_HYST = 8'd8,
    CHECK_THERM_HIGH_HYST = 8'd9,
    CHECK_THERM_CRIT_HYST = 8'd10,
    CHECK_THERM_TRIP_ORDER = 8'd11,
    CHECK_THERM_RANGE = 8'd12,
    CHECK_PM_GAIN_INIT = 8'd13,
    CHECK_LIM_SUST_SHIFT = 8'd14,
    CHECK_LIM_BURST_SHIFT = 8'd15,
    CHECK_VF_BOOT = 8'd16,
    CHECK_VF_TABLE = 8'd17,
    CHECK_VF_VMEAN = 8'd18,
    CHECK_SAFE_VCODE = 8'd19,
    CHECK_DIDT_REFILL = 8'd20,
    CHECK_DIDT_COST = 8'd21,
    CHECK_DIDT_CAPACITY = 8'd22,
    CHECK_DIDT_BOUND = 8'd23,
    CHECK_DIDT_RATE = 8'd24,
    CHECK_AGB_WINDOW = 8'd25,
    CHECK_AGB_TARGET = 8'd26,
    CHECK_SNS_L2_MARGIN = 8'd27,
    CHECK_SNS_L1_VNET = 8'd28,
    CHECK_SNS_L1_WINDOW = 8'd29,
    CHECK_ALERT_FILTER = 8'd30,
    CHECK_ALERT_HOLD = 8'd31,
    CHECK_ALERT_STUCK = 8'd32,
    CHECK_ALERT_HANDOFF = 8'd33
  } lm_check_e;

  localparam int unsigned NUM_CHECKS = 33;
  localparam int unsigned L1_WINDOW_MAX = 255;  // width of the per-sensor run count

  // The apply uses the check of the shadow set as it stood this many cycles
  // before the tick, and a configuration write inside that window defers it.
  localparam int unsigned APPLY_CHECK_CYCLES = 8;
  localparam int unsigned CHECK_STAGES = APPLY_CHECK_CYCLES - 1;  // flops from shadow to result

  typedef struct packed {
    lm_check_e check;
    logic [CHECK_INDEX_W-1:0] index;
  } lm_check_result_t;

  // CONFIGURATION SET
  typedef struct packed {
    lm_ctrl_cfg_t   ctrl;
    lm_snsif_cfg_t  snsif;
    lm_droop_cfg_t  droop;
    lm_therm_cfg_t  therm;
    lm_pmeter_cfg_t pmeter;
    lm_limit_cfg_t  limit;
    lm_alloc_cfg_t  alloc;
    lm_vfseq_cfg_t  vfseq;
    lm_agb_cfg_t    agb;
    lm_didt_cfg_t   didt;
    lm_safe_cfg_t   safe;
    lm_valert_cfg_t valert;
  } lm_regs_cfg_t;

  // ACCESS RECORDS
  // Transfer in flight
  typedef struct packed {
    lm_addr_t addr;
    lm_data_t wdata;
  } lm_regs_req_t;

  localparam int unsigned WRITE_INDEX_W = 8;  // address bits 9 to 2 of a write
  localparam int unsigned TABLE_RAIL_W = $clog2(NUM_RAILS_MAX);
  localparam int unsigned TABLE_POINT_W = $clog2(VF_POINTS);
  localparam int unsigned TABLE_WORD_W = RATIO_W + VCODE_W;  // written bits of a V-F table word

  // Write index of a V-F table word
  typedef struct packed {
    logic [TABLE_RAIL_W-1:0]  rail;
    logic [TABLE_POINT_W-1:0] point;
  } lm_regs_table_index_t;

  // Write selects, without locked registers
  typedef struct packed {
    logic ctrl;
    logic interval;
    logic sns_ctrl;
    logic sns_time;
    logic sns_range;
    logic sns_stuck;
    logic sns_margin;
    logic sns_l1;
    logic sns_off;
    logic sns_rail;
    logic sns_own;
    logic droop_ctrl;
    logic therm_ctrl;
    logic therm_warn;
    logic therm_high;
    logic therm_crit;
    logic therm_range;
    logic pm_ctrl;
    logic pm_gain;
    logic pm_coef;
    logic pm_vlaw;
    logic pm_leak;
    logic lim_sust_limit;
    logic lim_burst_limit;
    logic lim_shift;
    logic lim_sust_gain;
    logic lim_trim_ki;
    logic lim_trim_range;
    logic lim_burst_gain;
    logic lim_curr_gain;
    logic lim_therm_gain;
    logic lim_pkg;
    logic lim_curr;
    logic lim_core;
    logic alloc_core;
    logic vf_guard;
    logic vf_vrange;
    logic vf_slew;
    logic vf_timeout;
    logic vf_vmean;
    logic vf_stagger;
    logic vf_table;
    logic safe;
    logic didt_bucket;
    logic didt_cost;
    logic didt_bound;
    logic agb_window;
    logic agb_target;
    logic agb_burst;
    logic alert_enable;
    logic alert_response;
    logic alert_hold;
    logic alert_timeout;
  } lm_regs_write_select_t;

  // Response of one register group
  typedef struct packed {
    logic hit;
    logic writable;
    lm_data_t rdata;
  } lm_regs_rsp_t;

  // DI/DT RESET VALUES
  // The reset bound is the smallest one that passes the bound and rate checks
  // at this size, rounded up to a multiple of 16, so the reset set is legal
  // from 4 to 128 requesters per rail.
  localparam int unsigned DIDT_CAPACITY_RESET = 32;
  localparam int unsigned DIDT_REFILL_RESET = 4;
  localparam int unsigned DIDT_COST_VECTOR_RESET = 8;
  localparam int unsigned DIDT_COST_MATRIX_RESET = 16;
  localparam int unsigned DIDT_COST_MAX_RESET = DIDT_COST_MATRIX_RESET;
  localparam int unsigned DIDT_RATE_SPAN_RESET =
      (WAKE_PER_RAIL * DIDT_COST_MAX_RESET + DIDT_REFILL_RESET - 1) / DIDT_REFILL_RESET;
  localparam int unsigned DIDT_SPAN_RESET =
      (WAKE_PER_RAIL > DIDT_RATE_SPAN_RESET) ? WAKE_PER_RAIL : DIDT_RATE_SPAN_RESET;
  localparam int unsigned DIDT_BOUND_RESET = (DIDT_LATENCY + DIDT_SPAN_RESET + 15) / 16 * 16;

  function automatic bit didt_reset_legal();
    return DIDT_BOUND_RESET < (1 << WAIT_W)
        && DIDT_CAPACITY_RESET >= DIDT_COST_MAX_RESET + DIDT_REFILL_RESET - 1
        && DIDT_BOUND_RESET - DIDT_LATENCY >= WAKE_PER_RAIL
        && (DIDT_BOUND_RESET - DIDT_LATENCY) * DIDT_REFILL_RESET
           >= WAKE_PER_RAIL * DIDT_COST_MAX_RESET;
  endfunction

  // SENSOR INTAKE RESET VALUES
  // The reset base_shift is the smallest from 6 up that keeps the tracking time
  // constant, 2^base_shift visits of 6N cycles, at 16 reset intervals or more.
  localparam int unsigned TRACK_CYCLES_MIN = 16 * INTERVAL_CYCLES_RESET;
  localparam int unsigned OWN_GAIN_RESET = 0;  // off until characterized
  localparam int unsigned OWN_WORST_RESET = 0;

  function automatic int unsigned base_shift_reset();
    int unsigned shift;
    shift = 0;
    for (int unsigned n = 15; n >= 6; n--) begin
      if ((1 << n) * 6 * NUM_CORES >= TRACK_CYCLES_MIN) begin
        shift = n;
      end
    end
    return shift;
  endfunction

  // RESET VALUES
  function automatic lm_regs_cfg_t cfg_reset_value();
    lm_regs_cfg_t cfg;
    cfg.ctrl = '0;
    cfg.snsif = '0;
    cfg.droop = '0;
    cfg.therm = '0;
    cfg.pmeter = '0;
    cfg.limit = '0;
    cfg.alloc = '0;
    cfg.vfseq = '0;
    cfg.agb = '0;
    cfg.didt = '0;
    cfg.safe = '0;
    cfg.valert = '0;
    cfg.ctrl.interval_cycles = CYCLE_W'(INTERVAL_CYCLES_RESET);

    cfg.snsif.vote = VOTE_W'(2);
    cfg.snsif.base_shift = 4'(base_shift_reset());
    cfg.snsif.freeze_max = CYCLE_W'(1024);
    cfg.snsif.warmup = CYCLE_W'(256);
    cfg.snsif.range_lo = '0;
    cfg.snsif.range_hi = '1;
    cfg.snsif.range_limit = 8'd16;
    cfg.snsif.stuck_window = CYCLE_W'(4096);
    cfg.snsif.margin_set[0] = VCODE_W'(-3);
    cfg.snsif.margin_set[1] = VCODE_W'(4);
    cfg.snsif.margin_rel[0] = VCODE_W'(-1);
    cfg.snsif.margin_rel[1] = VCODE_W'(5);
    cfg.snsif.l1_ref = 1'b1;
    cfg.snsif.l1_window = CYCLE_W'(32);
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      cfg.snsif.k_gain[r]    = KGAIN_W'(256);
      cfg.snsif.own_gain[r]  = OWN_GAIN_W'(OWN_GAIN_RESET);
      cfg.snsif.own_worst[r] = OWN_DROP_W'(OWN_WORST_RESET);
    end

    cfg.droop.throttle_l1 = THROTTLE_W'(2);
    cfg.droop.throttle_l2 = THROTTLE_W'(7);
    cfg.droop.stretch_hold = 8'd8;
    cfg.droop.ramp_dwell = CYCLE_W'(64);

    cfg.therm.filt_shift = 3'd2;
    cfg.therm.warn_set = THERM_W'(680);
    cfg.therm.warn_clr = THERM_W'(660);
    cfg.therm.high_set = THERM_W'(760);
    cfg.therm.high_clr = THERM_W'(740);
    cfg.therm.crit_set = THERM_W'(840);
    cfg.therm.crit_clr = THERM_W'(800);
    cfg.therm.range_lo = THERM_W'(8);
    cfg.therm.range_hi = THERM_W'(1000);
    cfg.therm.stuck_intervals = CYCLE_W'(8192);
    cfg.therm.emerg_throttle = THROTTLE_W'(6);

    for (int unsigned e = 0; e < NUM_EVENTS; e++) begin
      cfg.pmeter.coef[e] = COEF_W'(256);
    end
    for (int unsigned i = 0; i < LEAK_ENTRIES; i++) begin
      cfg.pmeter.leak[i] = LEAK_W'(16 * (i + 1));
    end
    cfg.pmeter.dyn_shift = 5'd8;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      cfg.pmeter.gain_init[r]  = 16'h4000;
      cfg.pmeter.vlaw_slope[r] = '0;
      cfg.pmeter.vlaw_vref[r]  = VCODE_W'(180);
    end
    cfg.pmeter.cal_log2 = 4'd4;
    cfg.pmeter.cal_step_shift = 4'd4;
    cfg.pmeter.tel_timeout = 8'd4;

    cfg.limit.sust_limit = POWER_W'(100000);
    cfg.limit.burst_limit = POWER_W'(120000);
    cfg.limit.sust_shift = 5'd10;
    cfg.limit.burst_shift = 4'd5;
    cfg.limit.sust_kp = 16'h0040;
    cfg.limit.sust_ki = 16'h0010;
    cfg.limit.trim_ki = 16'h0004;
    cfg.limit.trim_range = POWER_W'(10000);
    cfg.limit.burst_kp = 16'h0040;
    cfg.limit.burst_ki = 16'h0010;
    cfg.limit.curr_kp = 16'h0040;
    cfg.limit.curr_ki = 16'h0010;
    cfg.limit.therm_kp = 16'h0040;
    cfg.limit.therm_ki = 16'h0010;
    cfg.limit.aw_margin = BUDGET_W'(64);
    cfg.limit.pkg_max = '1;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      cfg.limit.curr_limit[r] = 16'h0800;
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      cfg.limit.temp_limit[c] = THERM_W'(720);
      cfg.limit.core_max[c] = RATIO_W'(225);
      cfg.limit.request[c] = RATIO_W'(225);
      cfg.alloc.weight[c] = WEIGHT_W'(16);
      cfg.alloc.floor[c] = RATIO_W'(8);
    end

    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      cfg.vfseq.guardband[r] = VCODE_W'(12);
    end
    cfg.vfseq.vmin = VCODE_W'(100);
    cfg.vfseq.vmax = VCODE_W'(230);
    cfg.vfseq.boot_vcode = VCODE_W'(160);
    cfg.vfseq.slew = SLEW_W'(2);
    cfg.vfseq.slew_step = CYCLE_W'(256);
    cfg.vfseq.vr_timeout = CYCLE_W'(16384);
    cfg.vfseq.clk_timeout = CYCLE_W'(4096);
    cfg.vfseq.vmean_log2 = 4'd4;
    cfg.vfseq.vmean_spacing = CYCLE_W'(32);
    cfg.vfseq.incr_spacing = CYCLE_W'(32);
    cfg.vfseq.incr_step = RATIO_W'(32);

    cfg.agb.window = 8'd16;
    cfg.agb.low_target = AGB_COUNT_W'(16);
    cfg.agb.high_target = AGB_COUNT_W'(32);
    cfg.agb.step = 4'd1;
    cfg.agb.hold = 8'd4;
    cfg.agb.quiet_gap = 8'd16;
    cfg.agb.residency = 8'd224;

    cfg.didt.capacity = TOKEN_W'(DIDT_CAPACITY_RESET);
    cfg.didt.refill = TOKEN_W'(DIDT_REFILL_RESET);
    cfg.didt.cost[0] = TOKEN_W'(DIDT_COST_VECTOR_RESET);
    cfg.didt.cost[1] = TOKEN_W'(DIDT_COST_MATRIX_RESET);
    cfg.didt.wait_bound = WAIT_W'(DIDT_BOUND_RESET);

    cfg.safe.failsafe_ratio = RATIO_W'(40);
    cfg.safe.failsafe_vcode = VCODE_W'(180);
    cfg.safe.failsafe_throttle = THROTTLE_W'(4);

    cfg.valert.enable = '1;
    cfg.valert.filter = ALERT_FILTER_W'(1);
    cfg.valert.level = THROTTLE_W'(4);
    cfg.valert.step = RATIO_W'(4);
    cfg.valert.hold = ALERT_HOLD_W'(8);
    cfg.valert.stuck_timeout = ALERT_TIMER_W'(1000);
    cfg.valert.handoff_timeout = ALERT_TIMER_W'(16);
    return cfg;
  endfunction

  function automatic lm_vf_table_t table_reset_value();
    lm_vf_table_t vf_table;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      for (int unsigned p = 0; p < VF_POINTS; p++) begin
        vf_table.vf_ratio[r][p] = RATIO_W'(8 + 7 * p);
        vf_table.vf_vcode[r][p] = VCODE_W'(120 + 3 * p);
      end
    end
    return vf_table;
  endfunction

  // WRITE LAYOUT
  function automatic lm_regs_cfg_t cfg_word_layout(lm_data_t data);
    lm_regs_cfg_t cfg;
    cfg.ctrl.en_block = data[0];
    cfg.ctrl.en_droop = data[1];
    cfg.ctrl.en_therm = data[2];
    cfg.ctrl.en_pmeter = data[3];
    cfg.ctrl.en_cal = data[4];
    cfg.ctrl.en_limit = data[5];
    cfg.ctrl.en_alloc = data[6];
    cfg.ctrl.en_vfseq = data[7];
    cfg.ctrl.en_agb = data[8];
    cfg.ctrl.en_didt = data[9];
    cfg.ctrl.en_safe = data[10];
    cfg.ctrl.interval_cycles = data[15:0];

    cfg.snsif.vote = data[VOTE_W-1:0];
    cfg.snsif.base_shift = data[11:8];
    cfg.snsif.range_limit = data[23:16];
    cfg.snsif.freeze_max = data[15:0];
    cfg.snsif.warmup = data[31:16];
    cfg.snsif.range_lo = data[SENSOR_W-1:0];
    cfg.snsif.range_hi = data[16+:SENSOR_W];
    cfg.snsif.stuck_window = data[15:0];
    cfg.snsif.margin_set[0] = data[7:0];
    cfg.snsif.margin_set[1] = data[15:8];
    cfg.snsif.margin_rel[0] = data[23:16];
    cfg.snsif.margin_rel[1] = data[31:24];
    cfg.snsif.l1_ref = data[0];
    cfg.snsif.l1_window = data[31:16];
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      cfg.snsif.sensor_off[c] = data[c%32];
    end
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      cfg.snsif.k_gain[r]    = data[9:0];
      cfg.snsif.ir_gain[r]   = data[27:16];
      cfg.snsif.own_gain[r]  = data[11:0];
      cfg.snsif.own_worst[r] = data[23:16];
    end

    cfg.droop.throttle_l1 = data[2:0];
    cfg.droop.throttle_l2 = data[6:4];
    cfg.droop.stretch_hold = data[15:8];
    cfg.droop.ramp_dwell = data[31:16];

    cfg.therm.filt_shift = data[2:0];
    cfg.therm.emerg_throttle = data[6:4];
    cfg.therm.stuck_intervals = data[31:16];
    cfg.therm.warn_set = data[9:0];
    cfg.therm.warn_clr = data[25:16];
    cfg.therm.high_set = data[9:0];
    cfg.therm.high_clr = data[25:16];
    cfg.therm.crit_set = data[9:0];
    cfg.therm.crit_clr = data[25:16];
    cfg.therm.range_lo = data[9:0];
    cfg.therm.range_hi = data[25:16];

    cfg.pmeter.dyn_shift = data[4:0];
    cfg.pmeter.cal_log2 = data[11:8];
    cfg.pmeter.cal_step_shift = data[15:12];
    cfg.pmeter.tel_timeout = data[23:16];
    for (int unsigned e = 0; e < NUM_EVENTS; e++) begin
      cfg.pmeter.coef[e] = data[11:0];
    end
    for (int unsigned i = 0; i < LEAK_ENTRIES; i++) begin
      cfg.pmeter.leak[i] = data[15:0];
    end
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      cfg.pmeter.gain_init[r]  = data[15:0];
      cfg.pmeter.vlaw_slope[r] = data[VLAW_SLOPE_W-1:0];
      cfg.pmeter.vlaw_vref[r]  = data[23:16];
    end

    cfg.limit.sust_limit = data[23:0];
    cfg.limit.burst_limit = data[23:0];
    cfg.limit.sust_shift = data[4:0];
    cfg.limit.burst_shift = data[11:8];
    cfg.limit.sust_kp = data[15:0];
    cfg.limit.sust_ki = data[31:16];
    cfg.limit.trim_ki = data[15:0];
    cfg.limit.trim_range = data[23:0];
    cfg.limit.burst_kp = data[15:0];
    cfg.limit.burst_ki = data[31:16];
    cfg.limit.curr_kp = data[15:0];
    cfg.limit.curr_ki = data[31:16];
    cfg.limit.therm_kp = data[15:0];
    cfg.limit.therm_ki = data[31:16];
    cfg.limit.aw_margin = data[15:0];
    cfg.limit.pkg_max = data[31:16];
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      cfg.limit.curr_limit[r] = data[15:0];
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      cfg.limit.temp_limit[c] = data[9:0];
      cfg.limit.core_max[c] = data[23:16];
      cfg.limit.request[c] = data[31:24];
      cfg.alloc.weight[c] = data[7:0];
      cfg.alloc.floor[c] = data[15:8];
    end

    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      cfg.vfseq.guardband[r] = data[7:0];
    end
    cfg.vfseq.vmin = data[7:0];
    cfg.vfseq.vmax = data[15:8];
    cfg.vfseq.boot_vcode = data[23:16];
    cfg.vfseq.slew = data[2:0];
    cfg.vfseq.slew_step = data[31:16];
    cfg.vfseq.vr_timeout = data[15:0];
    cfg.vfseq.clk_timeout = data[31:16];
    cfg.vfseq.vmean_spacing = data[15:0];
    cfg.vfseq.vmean_log2 = data[19:16];
    cfg.vfseq.incr_spacing = data[15:0];
    cfg.vfseq.incr_step = data[23:16];

    cfg.agb.window = data[7:0];
    cfg.agb.step = data[11:8];
    cfg.agb.hold = data[23:16];
    cfg.agb.low_target = data[15:0];
    cfg.agb.high_target = data[31:16];
    cfg.agb.quiet_gap = data[7:0];
    cfg.agb.residency = data[15:8];

    cfg.didt.capacity = data[7:0];
    cfg.didt.refill = data[15:8];
    cfg.didt.cost[0] = data[7:0];
    cfg.didt.cost[1] = data[15:8];
    cfg.didt.wait_bound = data[WAIT_W-1:0];

    cfg.safe.failsafe_ratio = data[7:0];
    cfg.safe.failsafe_vcode = data[15:8];
    cfg.safe.failsafe_throttle = data[18:16];

    cfg.valert.enable = data[NUM_RAILS-1:0];
    cfg.valert.filter = data[3:0];
    cfg.valert.level = data[10:8];
    cfg.valert.step = data[23:16];
    cfg.valert.hold = data[7:0];
    cfg.valert.stuck_timeout = data[15:0];
    cfg.valert.handoff_timeout = data[31:16];
    return cfg;
  endfunction

  function automatic lm_vf_table_t table_word_layout(logic [TABLE_WORD_W-1:0] data);
    lm_vf_table_t vf_table;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      for (int unsigned p = 0; p < VF_POINTS; p++) begin
        vf_table.vf_ratio[r][p] = data[7:0];
        vf_table.vf_vcode[r][p] = data[15:8];
      end
    end
    return vf_table;
  endfunction

endpackage
