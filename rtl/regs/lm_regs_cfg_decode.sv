// Decode of a configuration write address into register selects.

module lm_regs_cfg_decode
  import lm_regs_pkg::*;
(
    input  lm_addr_t              cfg_decode_addr,
    input  logic                  cfg_decode_lock,
    output lm_regs_write_select_t cfg_decode_select
);

  lm_addr_t              addr;
  logic                  aligned;
  logic                  open;
  lm_regs_write_select_t select;

  assign addr = cfg_decode_addr;
  assign aligned = addr[1:0] == 2'b00;
  assign open = !cfg_decode_lock;

  // SCALAR REGISTERS
  assign select.ctrl = addr == ADDR_CTRL;
  assign select.interval = addr == ADDR_INTERVAL;
  assign select.sns_ctrl = addr == ADDR_SNS_CTRL;
  assign select.sns_time = addr == ADDR_SNS_TIME;
  assign select.sns_range = addr == ADDR_SNS_RANGE;
  assign select.sns_stuck = addr == ADDR_SNS_STUCK;
  assign select.sns_margin = addr == ADDR_SNS_MARGIN;
  assign select.sns_l1 = addr == ADDR_SNS_L1;
  assign select.droop_ctrl = addr == ADDR_DROOP_CTRL;
  assign select.therm_ctrl = addr == ADDR_THERM_CTRL;
  assign select.therm_warn = addr == ADDR_THERM_WARN;
  assign select.therm_high = addr == ADDR_THERM_HIGH;
  assign select.therm_crit = addr == ADDR_THERM_CRIT;
  assign select.therm_range = addr == ADDR_THERM_RANGE;
  assign select.pm_ctrl = addr == ADDR_PM_CTRL;
  assign select.lim_sust_limit = addr == ADDR_LIM_SUST_LIMIT;
  assign select.lim_burst_limit = addr == ADDR_LIM_BURST_LIMIT;
  assign select.lim_shift = addr == ADDR_LIM_SHIFT;
  assign select.lim_sust_gain = addr == ADDR_LIM_SUST_GAIN;
  assign select.lim_trim_ki = addr == ADDR_LIM_TRIM_KI;
  assign select.lim_trim_range = addr == ADDR_LIM_TRIM_RANGE;
  assign select.lim_burst_gain = addr == ADDR_LIM_BURST_GAIN;
  assign select.lim_curr_gain = addr == ADDR_LIM_CURR_GAIN;
  assign select.lim_therm_gain = addr == ADDR_LIM_THERM_GAIN;
  assign select.lim_pkg = addr == ADDR_LIM_PKG;
  assign select.vf_slew = addr == ADDR_VF_SLEW;
  assign select.vf_timeout = addr == ADDR_VF_TIMEOUT;
  assign select.vf_vmean = addr == ADDR_VF_VMEAN;
  assign select.vf_stagger = addr == ADDR_VF_STAGGER;
  assign select.didt_bucket = addr == ADDR_DIDT_BUCKET;
  assign select.didt_cost = addr == ADDR_DIDT_COST;
  assign select.didt_bound = addr == ADDR_DIDT_BOUND;
  assign select.alert_response = addr == ADDR_ALERT_RESPONSE;
  assign select.alert_hold = addr == ADDR_ALERT_HOLD;
  assign select.alert_timeout = addr == ADDR_ALERT_TIMEOUT;

  // ARRAY REGIONS
  // The element within a region is selected from the address bits at the merge.
  assign select.sns_off = aligned && addr[ADDR_W-1:3] == ADDR_SNS_OFF[ADDR_W-1:3];
  assign select.sns_rail = aligned && addr[ADDR_W-1:5] == ADDR_SNS_RAIL[ADDR_W-1:5];
  assign select.sns_own = aligned && addr[ADDR_W-1:5] == ADDR_SNS_OWN[ADDR_W-1:5];
  assign select.pm_gain = aligned && addr[ADDR_W-1:5] == ADDR_PM_GAIN_INIT[ADDR_W-1:5];
  assign select.pm_coef = aligned && addr[ADDR_W-1:6] == ADDR_PM_COEF[ADDR_W-1:6];
  assign select.pm_vlaw = aligned && addr[ADDR_W-1:5] == ADDR_PM_VLAW[ADDR_W-1:5];
  assign select.pm_leak = aligned && addr[ADDR_W-1:8] == ADDR_PM_LEAK[ADDR_W-1:8];
  assign select.lim_curr = aligned && addr[ADDR_W-1:5] == ADDR_LIM_CURR_LIMIT[ADDR_W-1:5];
  assign select.lim_core = aligned && addr[ADDR_W-1:8] == ADDR_LIM_CORE[ADDR_W-1:8];
  assign select.alloc_core = aligned && addr[ADDR_W-1:8] == ADDR_ALLOC_CORE[ADDR_W-1:8];

  // LOCKED REGISTERS
  // Locked registers are left out here as well, so the merged set is exactly
  // the shadow set after the write whatever the error decision.
  assign select.vf_guard = open && aligned && addr[ADDR_W-1:5] == ADDR_VF_GUARD[ADDR_W-1:5];
  assign select.vf_table = open && aligned && addr[ADDR_W-1:10] == ADDR_VF_TABLE[ADDR_W-1:10];
  assign select.vf_vrange = open && addr == ADDR_VF_VRANGE;
  assign select.safe = open && addr == ADDR_SAFE;
  assign select.agb_window = open && addr == ADDR_AGB_WINDOW;
  assign select.agb_target = open && addr == ADDR_AGB_TARGET;
  assign select.agb_burst = open && addr == ADDR_AGB_BURST;
  assign select.alert_enable = open && addr == ADDR_ALERT_ENABLE;

  assign cfg_decode_select = select;

endmodule
