// Merge of one APB write into the configuration set.

module lm_regs_cfg_write
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  lm_addr_t     cfg_write_addr,
    input  lm_data_t     cfg_write_data,
    input  lm_regs_cfg_t cfg_write_old,
    input  logic         cfg_write_lock,
    output lm_regs_cfg_t cfg_write_new
);

  lm_addr_t           addr;
  lm_data_t           data;
  lm_regs_cfg_t       old;
  logic               aligned;
  logic               in_sns_off;
  logic               in_sns_rail;
  logic               in_pm_gain;
  logic               in_pm_coef;
  logic               in_pm_leak;
  logic               in_lim_curr;
  logic               in_lim_core;
  logic               in_alloc_core;
  logic               in_vf_guard;
  logic               in_vf_table;
  logic               in_vf_guard_open;
  logic               in_vf_table_open;
  logic               vrange_open;
  logic               safe_open;
  logic               agb_window_open;
  logic               agb_target_open;
  logic         [2:0] rail_index;
  logic         [2:0] table_rail;
  logic         [4:0] table_point;
  logic         [3:0] event_index;
  logic         [5:0] entry_index;
  logic               word_index;

  assign addr = cfg_write_addr;
  assign data = cfg_write_data;
  assign old = cfg_write_old;

  // ARRAY REGIONS
  assign aligned = addr[1:0] == 2'b00;

  assign in_sns_off = aligned && addr[ADDR_W-1:3] == ADDR_SNS_OFF[ADDR_W-1:3];
  assign in_sns_rail = aligned && addr[ADDR_W-1:5] == ADDR_SNS_RAIL[ADDR_W-1:5];
  assign in_pm_gain = aligned && addr[ADDR_W-1:5] == ADDR_PM_GAIN_INIT[ADDR_W-1:5];
  assign in_pm_coef = aligned && addr[ADDR_W-1:6] == ADDR_PM_COEF[ADDR_W-1:6];
  assign in_pm_leak = aligned && addr[ADDR_W-1:8] == ADDR_PM_LEAK[ADDR_W-1:8];
  assign in_lim_curr = aligned && addr[ADDR_W-1:5] == ADDR_LIM_CURR_LIMIT[ADDR_W-1:5];
  assign in_lim_core = aligned && addr[ADDR_W-1:8] == ADDR_LIM_CORE[ADDR_W-1:8];
  assign in_alloc_core = aligned && addr[ADDR_W-1:8] == ADDR_ALLOC_CORE[ADDR_W-1:8];
  assign in_vf_guard = aligned && addr[ADDR_W-1:5] == ADDR_VF_GUARD[ADDR_W-1:5];
  assign in_vf_table = aligned && addr[ADDR_W-1:10] == ADDR_VF_TABLE[ADDR_W-1:10];

  assign word_index = addr[2];
  assign rail_index = addr[4:2];
  assign event_index = addr[5:2];
  assign entry_index = addr[7:2];
  assign table_rail = addr[9:7];
  assign table_point = addr[6:2];

  // LOCKED REGISTERS
  // Locked registers are left out here as well, so the merged set is exactly
  // the shadow set after the write whatever the error decision.
  assign in_vf_guard_open = in_vf_guard && !cfg_write_lock;
  assign in_vf_table_open = in_vf_table && !cfg_write_lock;
  assign vrange_open = addr == ADDR_VF_VRANGE && !cfg_write_lock;
  assign safe_open = addr == ADDR_SAFE && !cfg_write_lock;
  assign agb_window_open = addr == ADDR_AGB_WINDOW && !cfg_write_lock;
  assign agb_target_open = addr == ADDR_AGB_TARGET && !cfg_write_lock;

  // GLOBAL CONTROL
  assign cfg_write_new.ctrl = (addr == ADDR_CTRL) ?
      '{
          en_block: data[0],
          en_droop: data[1],
          en_therm: data[2],
          en_pmeter: data[3],
          en_cal: data[4],
          en_limit: data[5],
          en_alloc: data[6],
          en_vfseq: data[7],
          en_agb: data[8],
          en_didt: data[9],
          en_safe: data[10],
          interval_cycles: old.ctrl.interval_cycles
      }
      : (addr == ADDR_INTERVAL) ?
      '{
          en_block: old.ctrl.en_block,
          en_droop: old.ctrl.en_droop,
          en_therm: old.ctrl.en_therm,
          en_pmeter: old.ctrl.en_pmeter,
          en_cal: old.ctrl.en_cal,
          en_limit: old.ctrl.en_limit,
          en_alloc: old.ctrl.en_alloc,
          en_vfseq: old.ctrl.en_vfseq,
          en_agb: old.ctrl.en_agb,
          en_didt: old.ctrl.en_didt,
          en_safe: old.ctrl.en_safe,
          interval_cycles: data[15:0]
      }
      : old.ctrl;

  // SENSOR INTAKE
  assign cfg_write_new.snsif.vote = (addr == ADDR_SNS_CTRL) ? data[VOTE_W-1:0] : old.snsif.vote;
  assign cfg_write_new.snsif.base_shift = (addr == ADDR_SNS_CTRL) ? data[11:8]
      : old.snsif.base_shift;
  assign cfg_write_new.snsif.range_limit = (addr == ADDR_SNS_CTRL) ? data[23:16]
      : old.snsif.range_limit;
  assign cfg_write_new.snsif.freeze_max = (addr == ADDR_SNS_TIME) ? data[15:0]
      : old.snsif.freeze_max;
  assign cfg_write_new.snsif.warmup = (addr == ADDR_SNS_TIME) ? data[31:16] : old.snsif.warmup;
  assign cfg_write_new.snsif.range_lo = (addr == ADDR_SNS_RANGE) ? data[SENSOR_W-1:0]
      : old.snsif.range_lo;
  assign cfg_write_new.snsif.range_hi = (addr == ADDR_SNS_RANGE) ? data[16+:SENSOR_W]
      : old.snsif.range_hi;
  assign cfg_write_new.snsif.stuck_window = (addr == ADDR_SNS_STUCK) ? data[15:0]
      : old.snsif.stuck_window;
  assign cfg_write_new.snsif.margin_set[0] = (addr == ADDR_SNS_MARGIN) ? data[7:0]
      : old.snsif.margin_set[0];
  assign cfg_write_new.snsif.margin_set[1] = (addr == ADDR_SNS_MARGIN) ? data[15:8]
      : old.snsif.margin_set[1];
  assign cfg_write_new.snsif.margin_rel[0] = (addr == ADDR_SNS_MARGIN) ? data[23:16]
      : old.snsif.margin_rel[0];
  assign cfg_write_new.snsif.margin_rel[1] = (addr == ADDR_SNS_MARGIN) ? data[31:24]
      : old.snsif.margin_rel[1];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_sensor_off
    assign cfg_write_new.snsif.sensor_off[c] = (in_sns_off && int'(word_index) == c / 32)
        ? data[c%32] : old.snsif.sensor_off[c];
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_sns_rail
    logic select;
    assign select = in_sns_rail && int'(rail_index) == r;
    assign cfg_write_new.snsif.k_gain[r] = select ? data[9:0] : old.snsif.k_gain[r];
    assign cfg_write_new.snsif.ir_gain[r] = select ? data[27:16] : old.snsif.ir_gain[r];
  end

  // FAST RESPONSE
  assign cfg_write_new.droop = (addr == ADDR_DROOP_CTRL) ?
      '{
          throttle_l1: data[2:0],
          throttle_l2: data[6:4],
          stretch_hold: data[15:8],
          ramp_dwell: data[31:16]
      }
      : old.droop;

  // THERMAL INTAKE
  assign cfg_write_new.therm.filt_shift = (addr == ADDR_THERM_CTRL) ? data[2:0]
      : old.therm.filt_shift;
  assign cfg_write_new.therm.emerg_throttle = (addr == ADDR_THERM_CTRL) ? data[6:4]
      : old.therm.emerg_throttle;
  assign cfg_write_new.therm.stuck_intervals = (addr == ADDR_THERM_CTRL) ? data[31:16]
      : old.therm.stuck_intervals;
  assign cfg_write_new.therm.warn_set = (addr == ADDR_THERM_WARN) ? data[9:0] : old.therm.warn_set;
  assign cfg_write_new.therm.warn_clr = (addr == ADDR_THERM_WARN) ? data[25:16]
      : old.therm.warn_clr;
  assign cfg_write_new.therm.high_set = (addr == ADDR_THERM_HIGH) ? data[9:0] : old.therm.high_set;
  assign cfg_write_new.therm.high_clr = (addr == ADDR_THERM_HIGH) ? data[25:16]
      : old.therm.high_clr;
  assign cfg_write_new.therm.crit_set = (addr == ADDR_THERM_CRIT) ? data[9:0] : old.therm.crit_set;
  assign cfg_write_new.therm.crit_clr = (addr == ADDR_THERM_CRIT) ? data[25:16]
      : old.therm.crit_clr;
  assign cfg_write_new.therm.range_lo = (addr == ADDR_THERM_RANGE) ? data[9:0] : old.therm.range_lo;
  assign cfg_write_new.therm.range_hi = (addr == ADDR_THERM_RANGE) ? data[25:16]
      : old.therm.range_hi;

  // POWER METER
  assign cfg_write_new.pmeter.dyn_shift = (addr == ADDR_PM_CTRL) ? data[4:0] : old.pmeter.dyn_shift;
  assign cfg_write_new.pmeter.cal_log2 = (addr == ADDR_PM_CTRL) ? data[11:8] : old.pmeter.cal_log2;
  assign cfg_write_new.pmeter.cal_step_shift = (addr == ADDR_PM_CTRL) ? data[15:12]
      : old.pmeter.cal_step_shift;
  assign cfg_write_new.pmeter.tel_timeout = (addr == ADDR_PM_CTRL) ? data[23:16]
      : old.pmeter.tel_timeout;

  for (genvar e = 0; e < NUM_EVENTS; e++) begin : g_coef
    assign cfg_write_new.pmeter.coef[e] = (in_pm_coef && int'(event_index) == e) ? data[11:0]
        : old.pmeter.coef[e];
  end

  for (genvar i = 0; i < LEAK_ENTRIES; i++) begin : g_leak
    assign cfg_write_new.pmeter.leak[i] = (in_pm_leak && int'(entry_index) == i) ? data[15:0]
        : old.pmeter.leak[i];
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_pm_rail
    assign cfg_write_new.pmeter.gain_init[r] = (in_pm_gain && int'(rail_index) == r) ? data[15:0]
        : old.pmeter.gain_init[r];
  end

  // LIMIT LOOPS
  assign cfg_write_new.limit.sust_limit = (addr == ADDR_LIM_SUST_LIMIT) ? data[23:0]
      : old.limit.sust_limit;
  assign cfg_write_new.limit.burst_limit = (addr == ADDR_LIM_BURST_LIMIT) ? data[23:0]
      : old.limit.burst_limit;
  assign cfg_write_new.limit.sust_shift = (addr == ADDR_LIM_SHIFT) ? data[4:0]
      : old.limit.sust_shift;
  assign cfg_write_new.limit.burst_shift = (addr == ADDR_LIM_SHIFT) ? data[11:8]
      : old.limit.burst_shift;
  assign cfg_write_new.limit.sust_kp = (addr == ADDR_LIM_SUST_GAIN) ? data[15:0]
      : old.limit.sust_kp;
  assign cfg_write_new.limit.sust_ki = (addr == ADDR_LIM_SUST_GAIN) ? data[31:16]
      : old.limit.sust_ki;
  assign cfg_write_new.limit.trim_ki = (addr == ADDR_LIM_TRIM_KI) ? data[15:0] : old.limit.trim_ki;
  assign cfg_write_new.limit.trim_range = (addr == ADDR_LIM_TRIM_RANGE) ? data[23:0]
      : old.limit.trim_range;
  assign cfg_write_new.limit.burst_kp = (addr == ADDR_LIM_BURST_GAIN) ? data[15:0]
      : old.limit.burst_kp;
  assign cfg_write_new.limit.burst_ki = (addr == ADDR_LIM_BURST_GAIN) ? data[31:16]
      : old.limit.burst_ki;
  assign cfg_write_new.limit.curr_kp = (addr == ADDR_LIM_CURR_GAIN) ? data[15:0]
      : old.limit.curr_kp;
  assign cfg_write_new.limit.curr_ki = (addr == ADDR_LIM_CURR_GAIN) ? data[31:16]
      : old.limit.curr_ki;
  assign cfg_write_new.limit.therm_kp = (addr == ADDR_LIM_THERM_GAIN) ? data[15:0]
      : old.limit.therm_kp;
  assign cfg_write_new.limit.therm_ki = (addr == ADDR_LIM_THERM_GAIN) ? data[31:16]
      : old.limit.therm_ki;
  assign cfg_write_new.limit.aw_margin = (addr == ADDR_LIM_PKG) ? data[15:0] : old.limit.aw_margin;
  assign cfg_write_new.limit.pkg_max = (addr == ADDR_LIM_PKG) ? data[31:16] : old.limit.pkg_max;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_lim_rail
    assign cfg_write_new.limit.curr_limit[r] = (in_lim_curr && int'(rail_index) == r) ? data[15:0]
        : old.limit.curr_limit[r];
  end

  // PER-CORE LIMITS AND ALLOCATION
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic select_limit;
    logic select_alloc;
    assign select_limit = in_lim_core && int'(entry_index) == c;
    assign select_alloc = in_alloc_core && int'(entry_index) == c;
    assign cfg_write_new.limit.temp_limit[c] = select_limit ? data[9:0] : old.limit.temp_limit[c];
    assign cfg_write_new.limit.core_max[c] = select_limit ? data[23:16] : old.limit.core_max[c];
    assign cfg_write_new.limit.request[c] = select_limit ? data[31:24] : old.limit.request[c];
    assign cfg_write_new.alloc.weight[c] = select_alloc ? data[7:0] : old.alloc.weight[c];
    assign cfg_write_new.alloc.floor[c] = select_alloc ? data[15:8] : old.alloc.floor[c];
  end

  // V-F SEQUENCER
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_vf_rail
    assign cfg_write_new.vfseq.guardband[r] = (in_vf_guard_open && int'(rail_index) == r) ? data[7:0]
        : old.vfseq.guardband[r];
    for (genvar p = 0; p < VF_POINTS; p++) begin : g_point
      logic select;
      assign select = in_vf_table_open && int'(table_rail) == r && int'(table_point) == p;
      assign cfg_write_new.vfseq.vf_ratio[r][p] = select ? data[7:0] : old.vfseq.vf_ratio[r][p];
      assign cfg_write_new.vfseq.vf_vcode[r][p] = select ? data[15:8] : old.vfseq.vf_vcode[r][p];
    end
  end

  assign cfg_write_new.vfseq.vmin = vrange_open ? data[7:0] : old.vfseq.vmin;
  assign cfg_write_new.vfseq.vmax = vrange_open ? data[15:8] : old.vfseq.vmax;
  assign cfg_write_new.vfseq.boot_vcode = vrange_open ? data[23:16] : old.vfseq.boot_vcode;
  assign cfg_write_new.vfseq.slew = (addr == ADDR_VF_SLEW) ? data[2:0] : old.vfseq.slew;
  assign cfg_write_new.vfseq.slew_step = (addr == ADDR_VF_SLEW) ? data[31:16] : old.vfseq.slew_step;
  assign cfg_write_new.vfseq.vr_timeout = (addr == ADDR_VF_TIMEOUT) ? data[15:0]
      : old.vfseq.vr_timeout;
  assign cfg_write_new.vfseq.clk_timeout = (addr == ADDR_VF_TIMEOUT) ? data[31:16]
      : old.vfseq.clk_timeout;
  assign cfg_write_new.vfseq.vmean_spacing = (addr == ADDR_VF_VMEAN) ? data[15:0]
      : old.vfseq.vmean_spacing;
  assign cfg_write_new.vfseq.vmean_log2 = (addr == ADDR_VF_VMEAN) ? data[19:16]
      : old.vfseq.vmean_log2;

  assign cfg_write_new.vfseq.incr_spacing = (addr == ADDR_VF_STAGGER) ? data[15:0]
      : old.vfseq.incr_spacing;
  assign cfg_write_new.vfseq.incr_step = (addr == ADDR_VF_STAGGER) ? data[23:16]
      : old.vfseq.incr_step;

  // ADAPTIVE GUARDBAND
  assign cfg_write_new.agb.window = agb_window_open ? data[7:0] : old.agb.window;
  assign cfg_write_new.agb.step = agb_window_open ? data[11:8] : old.agb.step;
  assign cfg_write_new.agb.hold = agb_window_open ? data[23:16] : old.agb.hold;
  assign cfg_write_new.agb.low_target = agb_target_open ? data[15:0] : old.agb.low_target;
  assign cfg_write_new.agb.high_target = agb_target_open ? data[31:16] : old.agb.high_target;

  // DI/DT SCHEDULER
  assign cfg_write_new.didt.capacity = (addr == ADDR_DIDT_BUCKET) ? data[7:0] : old.didt.capacity;
  assign cfg_write_new.didt.refill = (addr == ADDR_DIDT_BUCKET) ? data[15:8] : old.didt.refill;
  assign cfg_write_new.didt.cost[0] = (addr == ADDR_DIDT_COST) ? data[7:0] : old.didt.cost[0];
  assign cfg_write_new.didt.cost[1] = (addr == ADDR_DIDT_COST) ? data[15:8] : old.didt.cost[1];
  assign cfg_write_new.didt.wait_bound = (addr == ADDR_DIDT_BOUND) ? data[WAIT_W-1:0]
      : old.didt.wait_bound;

  // SUPERVISION
  assign cfg_write_new.safe = safe_open ?
      '{failsafe_ratio: data[7:0], failsafe_vcode: data[15:8], failsafe_throttle: data[18:16]}
      : old.safe;

endmodule
