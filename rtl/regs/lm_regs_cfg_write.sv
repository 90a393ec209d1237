// Merge of one decoded APB write into the configuration set.

module lm_regs_cfg_write
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  lm_regs_write_select_t                     cfg_write_select,
    input  logic                  [WRITE_INDEX_W-1:0] cfg_write_index,
    input  lm_data_t                                  cfg_write_data,
    input  lm_regs_cfg_t                              cfg_write_old,
    output lm_regs_cfg_t                              cfg_write_new
);

  lm_regs_write_select_t       decoded;
  lm_data_t                    data;
  lm_regs_cfg_t                old;
  logic                  [2:0] rail_index;
  logic                  [2:0] table_rail;
  logic                  [4:0] table_point;
  logic                  [3:0] event_index;
  logic                  [5:0] entry_index;
  logic                        word_index;

  assign decoded = cfg_write_select;
  assign data = cfg_write_data;
  assign old = cfg_write_old;

  // ELEMENT INDEX
  // The index holds address bits 9 to 2 of the write.
  assign word_index = cfg_write_index[0];
  assign rail_index = cfg_write_index[2:0];
  assign event_index = cfg_write_index[3:0];
  assign entry_index = cfg_write_index[5:0];
  assign table_rail = cfg_write_index[7:5];
  assign table_point = cfg_write_index[4:0];

  // GLOBAL CONTROL
  assign cfg_write_new.ctrl = decoded.ctrl ?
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
      : decoded.interval ?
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
  assign cfg_write_new.snsif.vote = decoded.sns_ctrl ? data[VOTE_W-1:0] : old.snsif.vote;
  assign cfg_write_new.snsif.base_shift = decoded.sns_ctrl ? data[11:8] : old.snsif.base_shift;
  assign cfg_write_new.snsif.range_limit = decoded.sns_ctrl ? data[23:16] : old.snsif.range_limit;
  assign cfg_write_new.snsif.freeze_max = decoded.sns_time ? data[15:0] : old.snsif.freeze_max;
  assign cfg_write_new.snsif.warmup = decoded.sns_time ? data[31:16] : old.snsif.warmup;
  assign cfg_write_new.snsif.range_lo = decoded.sns_range ? data[SENSOR_W-1:0] : old.snsif.range_lo;
  assign cfg_write_new.snsif.range_hi = decoded.sns_range ? data[16+:SENSOR_W] : old.snsif.range_hi;
  assign cfg_write_new.snsif.stuck_window = decoded.sns_stuck ? data[15:0] : old.snsif.stuck_window;
  assign cfg_write_new.snsif.margin_set[0] = decoded.sns_margin ? data[7:0]
      : old.snsif.margin_set[0];
  assign cfg_write_new.snsif.margin_set[1] = decoded.sns_margin ? data[15:8]
      : old.snsif.margin_set[1];
  assign cfg_write_new.snsif.margin_rel[0] = decoded.sns_margin ? data[23:16]
      : old.snsif.margin_rel[0];
  assign cfg_write_new.snsif.margin_rel[1] = decoded.sns_margin ? data[31:24]
      : old.snsif.margin_rel[1];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_sensor_off
    assign cfg_write_new.snsif.sensor_off[c] = (decoded.sns_off && int'(word_index) == c / 32)
        ? data[c%32] : old.snsif.sensor_off[c];
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_sns_rail
    logic select;
    assign select = decoded.sns_rail && int'(rail_index) == r;
    assign cfg_write_new.snsif.k_gain[r] = select ? data[9:0] : old.snsif.k_gain[r];
    assign cfg_write_new.snsif.ir_gain[r] = select ? data[27:16] : old.snsif.ir_gain[r];
  end

  // FAST RESPONSE
  assign cfg_write_new.droop = decoded.droop_ctrl ?
      '{
          throttle_l1: data[2:0],
          throttle_l2: data[6:4],
          stretch_hold: data[15:8],
          ramp_dwell: data[31:16]
      }
      : old.droop;

  // THERMAL INTAKE
  assign cfg_write_new.therm.filt_shift = decoded.therm_ctrl ? data[2:0] : old.therm.filt_shift;
  assign cfg_write_new.therm.emerg_throttle = decoded.therm_ctrl ? data[6:4]
      : old.therm.emerg_throttle;
  assign cfg_write_new.therm.stuck_intervals = decoded.therm_ctrl ? data[31:16]
      : old.therm.stuck_intervals;
  assign cfg_write_new.therm.warn_set = decoded.therm_warn ? data[9:0] : old.therm.warn_set;
  assign cfg_write_new.therm.warn_clr = decoded.therm_warn ? data[25:16] : old.therm.warn_clr;
  assign cfg_write_new.therm.high_set = decoded.therm_high ? data[9:0] : old.therm.high_set;
  assign cfg_write_new.therm.high_clr = decoded.therm_high ? data[25:16] : old.therm.high_clr;
  assign cfg_write_new.therm.crit_set = decoded.therm_crit ? data[9:0] : old.therm.crit_set;
  assign cfg_write_new.therm.crit_clr = decoded.therm_crit ? data[25:16] : old.therm.crit_clr;
  assign cfg_write_new.therm.range_lo = decoded.therm_range ? data[9:0] : old.therm.range_lo;
  assign cfg_write_new.therm.range_hi = decoded.therm_range ? data[25:16] : old.therm.range_hi;

  // POWER METER
  assign cfg_write_new.pmeter.dyn_shift = decoded.pm_ctrl ? data[4:0] : old.pmeter.dyn_shift;
  assign cfg_write_new.pmeter.cal_log2 = decoded.pm_ctrl ? data[11:8] : old.pmeter.cal_log2;
  assign cfg_write_new.pmeter.cal_step_shift = decoded.pm_ctrl ? data[15:12]
      : old.pmeter.cal_step_shift;
  assign cfg_write_new.pmeter.tel_timeout = decoded.pm_ctrl ? data[23:16] : old.pmeter.tel_timeout;

  for (genvar e = 0; e < NUM_EVENTS; e++) begin : g_coef
    assign cfg_write_new.pmeter.coef[e] = (decoded.pm_coef && int'(event_index) == e) ? data[11:0]
        : old.pmeter.coef[e];
  end

  for (genvar i = 0; i < LEAK_ENTRIES; i++) begin : g_leak
    assign cfg_write_new.pmeter.leak[i] = (decoded.pm_leak && int'(entry_index) == i) ? data[15:0]
        : old.pmeter.leak[i];
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_pm_rail
    assign cfg_write_new.pmeter.gain_init[r] = (decoded.pm_gain && int'(rail_index) == r) ? data[15:0]
        : old.pmeter.gain_init[r];
    assign cfg_write_new.pmeter.vlaw_slope[r] = (decoded.pm_vlaw && int'(rail_index) == r)
        ? data[VLAW_SLOPE_W-1:0] : old.pmeter.vlaw_slope[r];
    assign cfg_write_new.pmeter.vlaw_vref[r] = (decoded.pm_vlaw && int'(rail_index) == r)
        ? data[23:16] : old.pmeter.vlaw_vref[r];
  end

  // LIMIT LOOPS
  assign cfg_write_new.limit.sust_limit = decoded.lim_sust_limit ? data[23:0] : old.limit.sust_limit;
  assign cfg_write_new.limit.burst_limit = decoded.lim_burst_limit ? data[23:0]
      : old.limit.burst_limit;
  assign cfg_write_new.limit.sust_shift = decoded.lim_shift ? data[4:0] : old.limit.sust_shift;
  assign cfg_write_new.limit.burst_shift = decoded.lim_shift ? data[11:8] : old.limit.burst_shift;
  assign cfg_write_new.limit.sust_kp = decoded.lim_sust_gain ? data[15:0] : old.limit.sust_kp;
  assign cfg_write_new.limit.sust_ki = decoded.lim_sust_gain ? data[31:16] : old.limit.sust_ki;
  assign cfg_write_new.limit.trim_ki = decoded.lim_trim_ki ? data[15:0] : old.limit.trim_ki;
  assign cfg_write_new.limit.trim_range = decoded.lim_trim_range ? data[23:0] : old.limit.trim_range;
  assign cfg_write_new.limit.burst_kp = decoded.lim_burst_gain ? data[15:0] : old.limit.burst_kp;
  assign cfg_write_new.limit.burst_ki = decoded.lim_burst_gain ? data[31:16] : old.limit.burst_ki;
  assign cfg_write_new.limit.curr_kp = decoded.lim_curr_gain ? data[15:0] : old.limit.curr_kp;
  assign cfg_write_new.limit.curr_ki = decoded.lim_curr_gain ? data[31:16] : old.limit.curr_ki;
  assign cfg_write_new.limit.therm_kp = decoded.lim_therm_gain ? data[15:0] : old.limit.therm_kp;
  assign cfg_write_new.limit.therm_ki = decoded.lim_therm_gain ? data[31:16] : old.limit.therm_ki;
  assign cfg_write_new.limit.aw_margin = decoded.lim_pkg ? data[15:0] : old.limit.aw_margin;
  assign cfg_write_new.limit.pkg_max = decoded.lim_pkg ? data[31:16] : old.limit.pkg_max;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_lim_rail
    assign cfg_write_new.limit.curr_limit[r] = (decoded.lim_curr && int'(rail_index) == r) ? data[15:0]
        : old.limit.curr_limit[r];
  end

  // PER-CORE LIMITS AND ALLOCATION
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic select_limit;
    logic select_alloc;
    assign select_limit = decoded.lim_core && int'(entry_index) == c;
    assign select_alloc = decoded.alloc_core && int'(entry_index) == c;
    assign cfg_write_new.limit.temp_limit[c] = select_limit ? data[9:0] : old.limit.temp_limit[c];
    assign cfg_write_new.limit.core_max[c] = select_limit ? data[23:16] : old.limit.core_max[c];
    assign cfg_write_new.limit.request[c] = select_limit ? data[31:24] : old.limit.request[c];
    assign cfg_write_new.alloc.weight[c] = select_alloc ? data[7:0] : old.alloc.weight[c];
    assign cfg_write_new.alloc.floor[c] = select_alloc ? data[15:8] : old.alloc.floor[c];
  end

  // V-F SEQUENCER
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_vf_rail
    assign cfg_write_new.vfseq.guardband[r] = (decoded.vf_guard && int'(rail_index) == r) ? data[7:0]
        : old.vfseq.guardband[r];
    for (genvar p = 0; p < VF_POINTS; p++) begin : g_point
      logic select;
      assign select = decoded.vf_table && int'(table_rail) == r && int'(table_point) == p;
      assign cfg_write_new.vfseq.vf_ratio[r][p] = select ? data[7:0] : old.vfseq.vf_ratio[r][p];
      assign cfg_write_new.vfseq.vf_vcode[r][p] = select ? data[15:8] : old.vfseq.vf_vcode[r][p];
    end
  end

  assign cfg_write_new.vfseq.vmin = decoded.vf_vrange ? data[7:0] : old.vfseq.vmin;
  assign cfg_write_new.vfseq.vmax = decoded.vf_vrange ? data[15:8] : old.vfseq.vmax;
  assign cfg_write_new.vfseq.boot_vcode = decoded.vf_vrange ? data[23:16] : old.vfseq.boot_vcode;
  assign cfg_write_new.vfseq.slew = decoded.vf_slew ? data[2:0] : old.vfseq.slew;
  assign cfg_write_new.vfseq.slew_step = decoded.vf_slew ? data[31:16] : old.vfseq.slew_step;
  assign cfg_write_new.vfseq.vr_timeout = decoded.vf_timeout ? data[15:0] : old.vfseq.vr_timeout;
  assign cfg_write_new.vfseq.clk_timeout = decoded.vf_timeout ? data[31:16] : old.vfseq.clk_timeout;
  assign cfg_write_new.vfseq.vmean_spacing = decoded.vf_vmean ? data[15:0] : old.vfseq.vmean_spacing;
  assign cfg_write_new.vfseq.vmean_log2 = decoded.vf_vmean ? data[19:16] : old.vfseq.vmean_log2;

  assign cfg_write_new.vfseq.incr_spacing = decoded.vf_stagger ? data[15:0] : old.vfseq.incr_spacing;
  assign cfg_write_new.vfseq.incr_step = decoded.vf_stagger ? data[23:16] : old.vfseq.incr_step;

  // ADAPTIVE GUARDBAND
  assign cfg_write_new.agb.window = decoded.agb_window ? data[7:0] : old.agb.window;
  assign cfg_write_new.agb.step = decoded.agb_window ? data[11:8] : old.agb.step;
  assign cfg_write_new.agb.hold = decoded.agb_window ? data[23:16] : old.agb.hold;
  assign cfg_write_new.agb.low_target = decoded.agb_target ? data[15:0] : old.agb.low_target;
  assign cfg_write_new.agb.high_target = decoded.agb_target ? data[31:16] : old.agb.high_target;

  // DI/DT SCHEDULER
  assign cfg_write_new.didt.capacity = decoded.didt_bucket ? data[7:0] : old.didt.capacity;
  assign cfg_write_new.didt.refill = decoded.didt_bucket ? data[15:8] : old.didt.refill;
  assign cfg_write_new.didt.cost[0] = decoded.didt_cost ? data[7:0] : old.didt.cost[0];
  assign cfg_write_new.didt.cost[1] = decoded.didt_cost ? data[15:8] : old.didt.cost[1];
  assign cfg_write_new.didt.wait_bound = decoded.didt_bound ? data[WAIT_W-1:0] : old.didt.wait_bound;

  // SUPERVISION
  assign cfg_write_new.safe = decoded.safe ?
      '{failsafe_ratio: data[7:0], failsafe_vcode: data[15:8], failsafe_throttle: data[18:16]}
      : old.safe;

endmodule
