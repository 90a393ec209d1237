// Sizes, fixed widths and the records that cross unit boundaries.

`ifndef LM_NUM_CORES
`define LM_NUM_CORES 32
`endif
`ifndef LM_NUM_RAILS
`define LM_NUM_RAILS 4
`endif
`ifndef LM_SENSOR_W
`define LM_SENSOR_W 8
`endif
`ifndef LM_NUM_EVENTS
`define LM_NUM_EVENTS 16
`endif
`ifndef LM_ACT_W
`define LM_ACT_W 16
`endif

package lm_pkg;

  // SIZE PARAMETERS
  localparam int unsigned NUM_CORES = `LM_NUM_CORES;
  localparam int unsigned NUM_RAILS = `LM_NUM_RAILS;
  localparam int unsigned SENSOR_W = `LM_SENSOR_W;
  localparam int unsigned NUM_EVENTS = `LM_NUM_EVENTS;
  localparam int unsigned ACT_W = `LM_ACT_W;

  localparam int unsigned NUM_CORES_MIN = 4;
  localparam int unsigned NUM_CORES_MAX = 64;
  localparam int unsigned NUM_RAILS_MIN = 1;
  localparam int unsigned NUM_RAILS_MAX = 8;
  localparam int unsigned SENSOR_W_MIN = 6;
  localparam int unsigned SENSOR_W_MAX = 10;
  localparam int unsigned NUM_EVENTS_MIN = 8;
  localparam int unsigned NUM_EVENTS_MAX = 16;
  localparam int unsigned ACT_W_MIN = 8;
  localparam int unsigned ACT_W_MAX = 16;

  // DERIVED SIZES
  localparam int unsigned CORES_PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned CORE_IDX_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned RAIL_IDX_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1;
  localparam int unsigned EVENT_IDX_W = $clog2(NUM_EVENTS);
  localparam int unsigned CORES_PER_MAC_PASS = 256 / NUM_EVENTS;
  localparam int unsigned NUM_MACS_RAW = (NUM_CORES + CORES_PER_MAC_PASS - 1) / CORES_PER_MAC_PASS;
  localparam int unsigned NUM_MACS = (NUM_MACS_RAW > 2) ? NUM_MACS_RAW : 2;
  localparam int unsigned VOTE_W = $clog2(NUM_CORES_MAX + 1);

  // FIXED WIDTHS
  localparam int unsigned THERM_W = 10;  // 0.125 C per LSB
  localparam int unsigned TEMP_FRAC = 4;
  localparam int unsigned TEMP_W = THERM_W + TEMP_FRAC;  // filtered temperature, u10.4
  localparam int unsigned VCODE_W = 8;  // 5 mV per LSB
  localparam int unsigned VMODEL_FRAC = 4;
  localparam int unsigned VMODEL_W = VCODE_W + VMODEL_FRAC;  // modelled voltage, u8.4
  localparam int unsigned VSCALE_W = 2 * VCODE_W;  // scaled squared voltage codes
  localparam int unsigned RATIO_W = 8;  // 25 MHz per LSB
  localparam int unsigned COEF_W = 12;
  localparam int unsigned TEL_W = 16;  // volt 1/32 mV, current 1/128 A per LSB
  localparam int unsigned THROTTLE_W = 3;
  localparam int unsigned SLEW_W = 3;
  localparam int unsigned POWER_W = 24;  // 1 nJ per interval per LSB
  localparam int unsigned ENERGY_W = 64;
  localparam int unsigned BUDGET_W = 16;  // sum of ratio codes
  localparam int unsigned LEVEL_W = 16;  // water-filling level
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned GAIN_W = 16;  // meter gain, u2.14
  localparam int unsigned VLAW_SLOPE_W = 12;  // signed, 2^-16 per voltage code
  localparam int unsigned KGAIN_W = 10;  // sensor codes per voltage code, u2.8
  localparam int unsigned IRGAIN_W = 12;
  localparam int unsigned OWN_GAIN_W = 12;  // core's own-drop gain
  localparam int unsigned OWN_DROP_W = 8;  // core's own drop, u4.4
  localparam int unsigned GAIN_CTRL_W = 16;  // PI gains, value x 2^-16
  localparam int unsigned OFFSET_W = 8;  // signed voltage-code offset
  localparam int unsigned CYCLE_W = 16;
  localparam int unsigned STAMP_W = 32;
  localparam int unsigned WAIT_STAMP_W = CYCLE_W + 1;  // handshake timebase
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned LEAK_W = 16;
  localparam int unsigned LEAK_POINTS = 8;
  localparam int unsigned VF_POINTS = 32;
  localparam int unsigned VF_IDX_W = 5;
  localparam int unsigned NUM_LEVELS = 2;  // droop levels, index 0 is the shallow level 1
  localparam int unsigned NUM_WAKE = 2;  // wake units per core, index 0 vector, 1 matrix

  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // TIMEBASE
  localparam int unsigned INTERVAL_CYCLES_RESET = 533;
  localparam int unsigned INTERVAL_CYCLES_MIN = 384;

  localparam logic [THROTTLE_W-1:0] THROTTLE_MAX = '1;

  // ELABORATION CHECK
  function automatic bit params_legal();
    return NUM_CORES >= NUM_CORES_MIN && NUM_CORES <= NUM_CORES_MAX
        && NUM_RAILS >= NUM_RAILS_MIN && NUM_RAILS <= NUM_RAILS_MAX
        && (NUM_CORES % NUM_RAILS) == 0
        && SENSOR_W >= SENSOR_W_MIN && SENSOR_W <= SENSOR_W_MAX
        && NUM_EVENTS >= NUM_EVENTS_MIN && NUM_EVENTS <= NUM_EVENTS_MAX
        && ACT_W >= ACT_W_MIN && ACT_W <= ACT_W_MAX;
  endfunction

  function automatic int unsigned rail_of_core(int unsigned core);
    return core / CORES_PER_RAIL;
  endfunction

  // GLOBAL CONTROL
  typedef struct packed {
    logic en_block;
    logic en_droop;
    logic en_therm;
    logic en_pmeter;
    logic en_cal;
    logic en_limit;
    logic en_alloc;
    logic en_vfseq;
    logic en_agb;
    logic en_didt;
    logic en_safe;
    logic [CYCLE_W-1:0] interval_cycles;
  } lm_ctrl_cfg_t;

  // SENSOR INTAKE
  typedef struct packed {
    logic [VOTE_W-1:0] vote;
    logic [3:0] base_shift;
    logic [CYCLE_W-1:0] freeze_max;
    logic [CYCLE_W-1:0] warmup;
    logic [SENSOR_W-1:0] range_lo;
    logic [SENSOR_W-1:0] range_hi;
    logic [7:0] range_limit;
    logic [CYCLE_W-1:0] stuck_window;
    logic [NUM_LEVELS-1:0][VCODE_W-1:0] margin_set;  // signed
    logic [NUM_LEVELS-1:0][VCODE_W-1:0] margin_rel;  // signed
    logic l1_ref;  // level-1 reference, 0 need, 1 Vnet
    logic [CYCLE_W-1:0] l1_window;
    logic [NUM_CORES-1:0] sensor_off;
    logic [NUM_RAILS-1:0][KGAIN_W-1:0] k_gain;
    logic [NUM_RAILS-1:0][IRGAIN_W-1:0] ir_gain;
    logic [NUM_RAILS-1:0][OWN_GAIN_W-1:0] own_gain;
    logic [NUM_RAILS-1:0][OWN_DROP_W-1:0] own_worst;  // while the estimate is not valid
  } lm_snsif_cfg_t;

  typedef struct packed {
    logic [NUM_CORES-1:0] bad_clr;  // one-cycle pulse per sensor
  } lm_snsif_cmd_t;

  typedef struct packed {
    logic [NUM_CORES-1:0] bad;
    logic [NUM_CORES-1:0] warm;
    logic [NUM_RAILS-1:0] blind;
    logic [NUM_CORES-1:0][SENSOR_W+8:0] baseline;  // signed, 8 fraction bits
    logic [NUM_CORES-1:0][OWN_DROP_W-1:0] own_drop;  // in use
    logic [NUM_CORES-1:0] own_valid;
  } lm_snsif_stat_t;

  // FAST RESPONSE
  typedef struct packed {
    logic [THROTTLE_W-1:0] throttle_l1;
    logic [THROTTLE_W-1:0] throttle_l2;
    logic [7:0] stretch_hold;
    logic [CYCLE_W-1:0] ramp_dwell;
  } lm_droop_cfg_t;

  typedef struct packed {
    logic [NUM_RAILS-1:0][COUNT_W-1:0] l1_events;
    logic [NUM_RAILS-1:0][COUNT_W-1:0] l2_events;
    logic [NUM_RAILS-1:0][COUNT_W-1:0] stretch_cycles;
    logic [NUM_RAILS-1:0] rail_droop;
  } lm_droop_stat_t;

  // THERMAL INTAKE
  typedef struct packed {
    logic [2:0] filt_shift;
    logic [THERM_W-1:0] warn_set;
    logic [THERM_W-1:0] warn_clr;
    logic [THERM_W-1:0] high_set;
    logic [THERM_W-1:0] high_clr;
    logic [THERM_W-1:0] crit_set;
    logic [THERM_W-1:0] crit_clr;
    logic [THERM_W-1:0] range_lo;
    logic [THERM_W-1:0] range_hi;
    logic [CYCLE_W-1:0] stuck_intervals;
    logic [THROTTLE_W-1:0] emerg_throttle;
  } lm_therm_cfg_t;

  typedef struct packed {
    logic [NUM_CORES-1:0] fault_clr;  // one-cycle pulse per core
  } lm_therm_cmd_t;

  typedef struct packed {
    logic [NUM_CORES-1:0][TEMP_W-1:0] temp;
    logic [NUM_CORES-1:0] warn;
    logic [NUM_CORES-1:0] high;
    logic [NUM_CORES-1:0] crit;
    logic [NUM_CORES-1:0] fault;  // range or stuck, sticky
  } lm_therm_pub_t;

  // POWER METER
  typedef struct packed {
    logic [NUM_EVENTS-1:0][COEF_W-1:0] coef;
    logic [LEAK_POINTS*LEAK_POINTS-1:0][LEAK_W-1:0] leak;  // index temp * 8 + volt
    logic [4:0] dyn_shift;
    logic [NUM_RAILS-1:0][GAIN_W-1:0] gain_init;
    logic [NUM_RAILS-1:0][VLAW_SLOPE_W-1:0] vlaw_slope;
    logic [NUM_RAILS-1:0][VCODE_W-1:0] vlaw_vref;
    logic [3:0] cal_log2;
    logic [3:0] cal_step_shift;
    logic [7:0] tel_timeout;
  } lm_pmeter_cfg_t;

  typedef struct packed {
    logic [NUM_CORES-1:0][POWER_W-1:0] core_power;
    logic [NUM_RAILS-1:0][POWER_W-1:0] rail_power;
    logic [POWER_W-1:0] pkg_power;
    logic [NUM_RAILS-1:0][TEL_W-1:0] rail_curr;  // last telemetry current
    logic [NUM_RAILS-1:0] tel_stale;
    logic [NUM_RAILS-1:0][GAIN_W-1:0] gain;
  } lm_pmeter_pub_t;

  // LIMIT LOOPS
  typedef enum logic [1:0] {
    LIMIT_THERM,
    LIMIT_RAIL,
    LIMIT_BURST,
    LIMIT_SUST
  } lm_limit_loop_e;

  typedef struct packed {
    logic [POWER_W-1:0] sust_limit;
    logic [POWER_W-1:0] burst_limit;
    logic [4:0] sust_shift;
    logic [3:0] burst_shift;
    logic [GAIN_CTRL_W-1:0] sust_kp;
    logic [GAIN_CTRL_W-1:0] sust_ki;
    logic [GAIN_CTRL_W-1:0] trim_ki;
    logic [POWER_W-1:0] trim_range;
    logic [GAIN_CTRL_W-1:0] burst_kp;
    logic [GAIN_CTRL_W-1:0] burst_ki;
    logic [NUM_RAILS-1:0][TEL_W-1:0] curr_limit;
    logic [GAIN_CTRL_W-1:0] curr_kp;
    logic [GAIN_CTRL_W-1:0] curr_ki;
    logic [NUM_CORES-1:0][THERM_W-1:0] temp_limit;
    logic [GAIN_CTRL_W-1:0] therm_kp;
    logic [GAIN_CTRL_W-1:0] therm_ki;
    logic [BUDGET_W-1:0] aw_margin;
    logic [BUDGET_W-1:0] pkg_max;
    logic [NUM_CORES-1:0][RATIO_W-1:0] core_max;
    logic [NUM_CORES-1:0][RATIO_W-1:0] request;
  } lm_limit_cfg_t;

  typedef struct packed {
    logic [BUDGET_W-1:0] budget;
    logic [NUM_CORES-1:0][RATIO_W-1:0] cap;
    logic [BUDGET_W-1:0] sust_budget;
    logic [BUDGET_W-1:0] burst_budget;
    logic [POWER_W:0] trim;  // signed
    logic [POWER_W-1:0] sust_ewma;
    logic [POWER_W-1:0] burst_ewma;
    logic [NUM_RAILS-1:0][RATIO_W-1:0] rail_ceil;
    logic [NUM_CORES-1:0][RATIO_W-1:0] therm_ceil;
  } lm_limit_pub_t;

  // ALLOCATOR
  typedef struct packed {
    logic [NUM_CORES-1:0][WEIGHT_W-1:0] weight;
    logic [NUM_CORES-1:0][RATIO_W-1:0]  floor;
  } lm_alloc_cfg_t;

  typedef struct packed {
    logic [NUM_CORES-1:0][RATIO_W-1:0] target;
    logic [LEVEL_W-1:0] level;
    logic [BUDGET_W-1:0] sum;
    logic infeasible;
  } lm_alloc_pub_t;

  // V-F SEQUENCER
  typedef struct packed {
    logic [NUM_RAILS-1:0][VCODE_W-1:0] guardband;
    logic [VCODE_W-1:0] vmin;
    logic [VCODE_W-1:0] vmax;
    logic [VCODE_W-1:0] boot_vcode;
    logic [SLEW_W-1:0] slew;
    logic [CYCLE_W-1:0] slew_step;  // Vmodel step per cycle, 2^-16 code per LSB
    logic [CYCLE_W-1:0] vr_timeout;
    logic [CYCLE_W-1:0] clk_timeout;
    logic [3:0] vmean_log2;
    logic [CYCLE_W-1:0] vmean_spacing;
    logic [CYCLE_W-1:0] incr_spacing;  // cycles between increase requests on a rail
    logic [RATIO_W-1:0] incr_step;  // largest ratio step of one increase request
  } lm_vfseq_cfg_t;

  // V-F tables of every rail
  typedef struct packed {
    logic [NUM_RAILS-1:0][VF_POINTS-1:0][RATIO_W-1:0] vf_ratio;
    logic [NUM_RAILS-1:0][VF_POINTS-1:0][VCODE_W-1:0] vf_vcode;
  } lm_vf_table_t;

  // V-F tables of the register file
  typedef struct packed {
    lm_vf_table_t active;  // table in use
    lm_vf_table_t shadow;  // new table of a pending rail
    logic [NUM_RAILS-1:0] pending;
  } lm_vfseq_table_t;

  typedef struct packed {
    logic [NUM_CORES-1:0][RATIO_W-1:0] ratio;  // ratio the core is known to run at
    logic [NUM_CORES-1:0] clk_busy;
    logic [NUM_CORES-1:0] clk_fault;
    logic [NUM_RAILS-1:0][VCODE_W-1:0] vcode_ack;
    logic [NUM_RAILS-1:0][VCODE_W-1:0] vcode_req;
    logic [NUM_RAILS-1:0][VCODE_W-1:0] vcode_safe;
    logic [NUM_RAILS-1:0][VCODE_W-1:0] vcode_target;
    logic [NUM_RAILS-1:0][VCODE_W-1:0] need;
    logic [NUM_RAILS-1:0][VMODEL_W-1:0] vmodel;
    logic [NUM_RAILS-1:0][VMODEL_W-1:0] vmean;
    logic [NUM_RAILS-1:0] vr_busy;
    logic [NUM_RAILS-1:0] vr_fault;
    logic [NUM_RAILS-1:0] table_pending;
    logic boot_done;
  } lm_vfseq_stat_t;

  // ADAPTIVE GUARDBAND
  localparam int unsigned AGB_COUNT_W = 16;

  typedef struct packed {
    logic [7:0] window;  // intervals
    logic [AGB_COUNT_W-1:0] low_target;
    logic [AGB_COUNT_W-1:0] high_target;
    logic [3:0] step;  // voltage codes
    logic [7:0] hold;  // windows without a step down after a step up
    logic [7:0] quiet_gap;  // cycles out of droop that re-arm the rate count
    logic [7:0] residency;  // droop share of a window that steps up, in 1/256
  } lm_agb_cfg_t;

  typedef struct packed {
    logic [NUM_RAILS-1:0][OFFSET_W-1:0] offset;  // signed
    logic [NUM_RAILS-1:0][AGB_COUNT_W-1:0] count;  // mitigations of the last whole window
    logic [NUM_RAILS-1:0][AGB_COUNT_W-1:0] steps_up;
    logic [NUM_RAILS-1:0][AGB_COUNT_W-1:0] steps_down;
    logic [NUM_RAILS-1:0] frozen;
  } lm_agb_stat_t;

  // DI/DT SCHEDULER
  localparam int unsigned TOKEN_W = 8;
  localparam int unsigned WAIT_W = 10;
  localparam int unsigned WAKE_PER_RAIL = NUM_WAKE * CORES_PER_RAIL;  // requesters of a rail
  localparam int unsigned DIDT_LATENCY = 2;  // request edge to grant edge, cycles

  typedef struct packed {
    logic [TOKEN_W-1:0] capacity;
    logic [TOKEN_W-1:0] refill;  // tokens per cycle
    logic [NUM_WAKE-1:0][TOKEN_W-1:0] cost;  // per unit kind
    logic [WAIT_W-1:0] wait_bound;  // cycles
  } lm_didt_cfg_t;

  typedef struct packed {
    logic [NUM_RAILS-1:0] violation_clr;  // one-cycle pulses per rail
    logic [NUM_RAILS-1:0] worst_clr;
  } lm_didt_cmd_t;

  typedef struct packed {
    logic [NUM_RAILS-1:0][TOKEN_W-1:0] tokens;
    logic [NUM_RAILS-1:0][WAIT_W-1:0] worst_wait;
    logic [NUM_RAILS-1:0][COUNT_W-1:0] grants;
    logic [NUM_RAILS-1:0] violation;  // sticky
  } lm_didt_stat_t;

  // REGULATOR ALERT
  localparam int unsigned ALERT_FILTER_W = 4;
  localparam int unsigned ALERT_FILTER_MAX = 8;  // cycles
  localparam int unsigned ALERT_HOLD_W = 8;  // intervals
  localparam int unsigned ALERT_TIMER_W = 16;  // intervals
  localparam int unsigned ALERT_TEL_LAG = 4;  // intervals of throttled telemetry in the current loop
  localparam int unsigned ALERT_TARGET_TICKS = 3;  // the stepped targets are taken at tick k+2
  localparam int unsigned ALERT_COUNT_W = 16;

  typedef struct packed {
    logic [NUM_RAILS-1:0] enable;
    logic [ALERT_FILTER_W-1:0] filter;
    logic [THROTTLE_W-1:0] level;
    logic [RATIO_W-1:0] step;
    logic [ALERT_HOLD_W-1:0] hold;
    logic [ALERT_TIMER_W-1:0] stuck_timeout;
    logic [ALERT_TIMER_W-1:0] handoff_timeout;
  } lm_valert_cfg_t;

  typedef struct packed {
    logic [NUM_RAILS-1:0] reload;  // a trip began in the interval that ended
    logic [NUM_RAILS-1:0] freeze;  // tripped or in hold
    logic [NUM_RAILS-1:0][RATIO_W-1:0] ceiling;  // reloaded rail ceiling
    logic [NUM_CORES-1:0][RATIO_W-1:0] cap;  // all ones when not capped
  } lm_valert_pub_t;

  typedef struct packed {
    logic [NUM_RAILS-1:0] alert;  // synchronized
    logic [NUM_RAILS-1:0] filtered;
    logic [NUM_RAILS-1:0] trip;
    logic [NUM_RAILS-1:0] hold;
    logic [NUM_RAILS-1:0] trip_pulse;  // one cycle per trip
  } lm_valert_stat_t;

  // SUPERVISION
  typedef struct packed {
    logic [RATIO_W-1:0] failsafe_ratio;
    logic [VCODE_W-1:0] failsafe_vcode;
    logic [THROTTLE_W-1:0] failsafe_throttle;
  } lm_safe_cfg_t;

  localparam int unsigned SAFE_CORE_KINDS = 4;  // clock timeout, thermal fault, critical, clock ack
  localparam int unsigned SAFE_RAIL_KINDS = 7;  // regulator timeout, telemetry, blind, wake bound, ack,
                                                // stuck alert, handoff
  localparam int unsigned SAFE_UNITS = 5;  // overrun sources: therm, pmeter, limit, alloc, agb
  localparam int unsigned FAULT_CODE_W = 4;
  localparam int unsigned FAULT_INDEX_W = 6;
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int unsigned LOG_OVERFLOW_W = 16;

  // Fault record bit positions
  localparam int unsigned CORE_FAULT_CLK_TIMEOUT = 0;
  localparam int unsigned CORE_FAULT_THERM = 1;
  localparam int unsigned CORE_FAULT_CRIT = 2;
  localparam int unsigned CORE_FAULT_CLK_ACK = 3;
  localparam int unsigned RAIL_FAULT_VR_TIMEOUT = 0;
  localparam int unsigned RAIL_FAULT_TEL_STALE = 1;
  localparam int unsigned RAIL_FAULT_BLIND = 2;
  localparam int unsigned RAIL_FAULT_WAKE_BOUND = 3;
  localparam int unsigned RAIL_FAULT_VR_ACK = 4;
  localparam int unsigned RAIL_FAULT_ALERT_STUCK = 5;
  localparam int unsigned RAIL_FAULT_HANDOFF = 6;

  // Fault codes by log priority
  localparam logic [FAULT_CODE_W-1:0] FAULT_OVERRUN = 4'd1;
  localparam logic [FAULT_CODE_W-1:0] FAULT_VR_TIMEOUT = 4'd2;
  localparam logic [FAULT_CODE_W-1:0] FAULT_TEL_STALE = 4'd3;
  localparam logic [FAULT_CODE_W-1:0] FAULT_BLIND = 4'd4;
  localparam logic [FAULT_CODE_W-1:0] FAULT_WAKE_BOUND = 4'd5;
  localparam logic [FAULT_CODE_W-1:0] FAULT_VR_ACK = 4'd6;
  localparam logic [FAULT_CODE_W-1:0] FAULT_CLK_TIMEOUT = 4'd7;
  localparam logic [FAULT_CODE_W-1:0] FAULT_THERM = 4'd8;
  localparam logic [FAULT_CODE_W-1:0] FAULT_CRIT = 4'd9;
  localparam logic [FAULT_CODE_W-1:0] FAULT_CLK_ACK = 4'd10;
  localparam logic [FAULT_CODE_W-1:0] FAULT_ALERT_STUCK = 4'd11;
  localparam logic [FAULT_CODE_W-1:0] FAULT_HANDOFF = 4'd12;

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    logic [FAULT_CODE_W-1:0] code;
    logic [FAULT_INDEX_W-1:0] index;
  } lm_fault_entry_t;

  typedef struct packed {
    logic [NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_clr;  // one-cycle pulses
    logic [NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_clr;
    logic [SAFE_UNITS-1:0] pkg_clr;
    logic log_pop;
    logic overflow_clr;
  } lm_safe_cmd_t;

  typedef struct packed {
    logic [NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_fault;  // sticky
    logic [NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_fault;
    logic [SAFE_UNITS-1:0] pkg_fault;
    logic [NUM_CORES-1:0] core_failsafe;
    logic [NUM_RAILS-1:0] rail_failsafe;
    logic pkg_failsafe;
    logic raise;  // one-cycle pulse, some fault bit set
    lm_fault_entry_t log_head;
    logic [LOG_COUNT_W-1:0] log_count;
    logic [LOG_OVERFLOW_W-1:0] log_overflow;
    logic log_drop;  // one-cycle pulse, an entry was lost to a full log
  } lm_safe_stat_t;

  // Fault and interrupt event pulses
  typedef struct packed {
    logic [NUM_RAILS-1:0] vr_timeout;
    logic [NUM_CORES-1:0] clk_timeout;
    logic [NUM_RAILS-1:0] vr_unexpected_ack;
    logic [NUM_CORES-1:0] clk_unexpected_ack;
  } lm_vfseq_evt_t;

endpackage
