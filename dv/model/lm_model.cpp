// Reference model core: reset, timebase, tick sequencing and port checks.
#include <algorithm>
#include <cstdio>
#include <sstream>

#include "lm_model_impl.h"
#include "lm_regs.h"

namespace lm {

namespace {
constexpr int64_t kApplyCheckCycles = 8;
}  // namespace

// SIZES AND RECORDS
int model_size::num_macs() const {
  const int per_pass = 256 / events;
  const int raw = (cores + per_pass - 1) / per_pass;
  return raw > 2 ? raw : 2;
}

port_in::port_in(const model_size& size)
    : sns_code(size.cores, 0),
      wake_req(size.cores, 0),
      act_count(size.cores, 0),
      clk_ack(size.cores, false),
      therm_code(size.cores, 0),
      vr_ack(size.rails, false),
      tel_valid(size.rails, false),
      tel_volt(size.rails, 0),
      tel_curr(size.rails, 0),
      fuse_vf_offset(size.rails, 0),
      fuse_agb_min(size.rails, 0),
      fuse_agb_max(size.rails, 0),
      vr_alert(size.rails, false) {}

port_out::port_out(const model_size& size)
    : throttle(size.cores, 0),
      stretch(size.cores, false),
      wake_gnt(size.cores, 0),
      clk_ratio(size.cores, 0),
      clk_req(size.cores, false),
      vr_code(size.rails, 0),
      vr_slew(size.rails, 0),
      vr_req(size.rails, false) {}

config::config(const model_size& size) {
  snsif.sensor_off.assign(size.cores, false);
  snsif.k_gain.assign(size.rails, 0);
  snsif.ir_gain.assign(size.rails, 0);
  snsif.own_gain.assign(size.rails, 0);
  snsif.own_worst.assign(size.rails, 0);
  pmeter.coef.assign(size.events, 0);
  pmeter.leak.assign(64, 0);
  pmeter.gain_init.assign(size.rails, 0);
  pmeter.vlaw_slope.assign(size.rails, 0);
  pmeter.vlaw_vref.assign(size.rails, 0);
  limit.curr_limit.assign(size.rails, 0);
  limit.temp_limit.assign(size.cores, 0);
  limit.core_max.assign(size.cores, 0);
  limit.request.assign(size.cores, 0);
  alloc.weight.assign(size.cores, 0);
  alloc.floor.assign(size.cores, 0);
  vfseq.vf_ratio.assign(size.rails, std::vector<uint32_t>(32, 0));
  vfseq.vf_vcode.assign(size.rails, std::vector<uint32_t>(32, 0));
  vfseq.guardband.assign(size.rails, 0);
  valert.enable.assign(size.rails, true);
}

std::string indexed(const char* name, int index) {
  return std::string(name) + "[" + std::to_string(index) + "]";
}

// CORE
model_impl::model_impl(const model_size& size_in) : size(size_in) {
  act_snapshot.assign(size.cores, std::vector<uint32_t>(size.events, 0));
  reset_all();
}

void model_impl::reset_all() {
  regs.reset(size);
  fast.reset(size);
  therm.reset(size);
  pmeter.reset(size, regs.active);
  limit.reset(size, regs.active);
  alloc.reset(size);
  vfseq.reset(size);
  didt.reset(size);
  agb.reset(size);
  safe.reset(size);
  valert.reset(size);
  alert_stat_q = valert.stat;
  alert_pub_q = valert.pub;
  alert_known_q = valert.known;
  alert_hold_known_q = valert.hold_known;
  alert_pub_known_q = valert.pub_known;
  fuses_loaded = false;
  table_pending_before.assign(size.rails, false);
  table_write_rail = -1;
  table_write_refused = false;
  table_write_undecided = false;
  count = 0;
  stamp = 0;
  act_idx_q = 0;
  meter_pass_cycle = -1;
  meter_enabled = false;
  access_cycle = 0;
  read_error = false;
  read_data = 0;
  read_mask = 0;
  prev_warn.assign(size.cores, false);
  prev_high.assign(size.cores, false);
  prev_crit.assign(size.cores, false);
  prev_fault.assign(size.cores, false);
  prev_bad.assign(size.cores, false);
  prev_blind.assign(size.rails, true);
  prev_stale.assign(size.rails, false);
  prev_infeasible.assign(1, false);
  prev_violation.assign(size.rails, false);
  status_ratio.assign(size.cores, 0);
  status_busy.assign(size.cores, false);
  state_ratio.assign(size.cores, 0);
  port_req_q.assign(size.cores, false);
  port_ratio_q.assign(size.cores, 0);
}

bool model_impl::tick() const {
  return !in_reset && count + 1 >= regs.active.ctrl.interval_cycles;
}

void model_impl::cycle(const port_in& in, const port_out& out) {
  check.cycle = cycles;
  check.stamp = stamp;

  // Reset and its two-flop synchronized release. The outputs are checked
  // from the first edge, because the harness resets every flop before it.
  if (!in.rst_n) {
    in_reset = true;
    sync_count = 0;
    cycles = 0;
    reset_all();
    check_outputs(in, out);
    return;
  }
  if (in_reset) {
    check_outputs(in, out);
    if (++sync_count >= 2 || in.test_mode) {
      in_reset = false;
      cycles = 0;
      vfseq.start(regs.active);
    }
    return;
  }

  check_outputs(in, out);
  const bool is_tick = tick();
  const config& cfg = regs.active;

  // Values of this cycle that the units read from each other
  const std::vector<uint32_t> vmodel = vfseq.vmodel;
  const std::vector<uint32_t> need_lo = vfseq.need_lo;
  const std::vector<uint32_t> need_hi = vfseq.need_hi;
  const std::vector<bool> rail_droop = fast.rail_droop_q;
  // A rail whose guardband offset the model has not decided has no decided
  // voltage target either, so the stall check leaves it out as well.
  std::vector<bool> droop_known(size.rails);
  for (int r = 0; r < size.rails; r++) droop_known[r] = fast.rail_known[r] && !fast.untracked && agb.known[r];
  std::vector<uint32_t> therm_level = therm.droop_level;
  std::vector<bool> therm_force = therm.force;
  const std::vector<uint32_t> rail_curr = pmeter.pub.rail_curr;
  const int vfseq_ready = vfseq.ready;
  const std::vector<int> valid = vfseq.valid;
  const std::vector<bool> bad_clr = regs.snsif_bad_clr;
  const std::vector<bool> fault_clr = regs.therm_fault_clr;
  const std::vector<bool> violation_clr = regs.violation_clr;
  const std::vector<bool> worst_clr = regs.worst_clr;
  const std::vector<bool> bad_now = fast.snsif.bad;
  const bool bad_known = !fast.untracked;
  const std::vector<bool> violation_now = didt.stat.violation;

  // Supervisor outputs of this cycle into the throttle, the forces and the holds
  std::vector<bool> safe_hold(size.rails, false), safe_hold_known(size.rails, true);
  fast.level_unknown.assign(size.cores, false);
  for (int c = 0; c < size.cores; c++) {
    bool known = true;
    const uint32_t level = safe.level(c, known);
    if (known) therm_level[c] = std::max(therm_level[c], level);
    else fast.level_unknown[c] = true;
    const bool force = safe.force(c, known);
    if (known && force) therm_force[c] = true;
  }
  for (int r = 0; r < size.rails; r++) {
    bool known = true;
    const bool hold = safe.rail(r, known);
    safe_hold[r] = known && hold;
    safe_hold_known[r] = known;
    vfseq.safe_rail[r] = known ? (hold ? 1 : 0) : 2;
  }
  // Alert levels and holds of this cycle. The alert unit reads the
  // sequencer status of the last cycle, so its inputs are taken before the
  // sequencer steps.
  for (int c = 0; c < size.cores; c++) {
    const int r = size.rail_of(c);
    therm_level[c] = std::max(therm_level[c], valert.droop_level[r]);
    if (!valert.known[r]) fast.level_unknown[c] = true;
  }
  fast.alert_level = valert.droop_level;
  for (int r = 0; r < size.rails; r++) {
    vfseq.alert_hold[r] = valert.known[r] && valert.hold_known[r] ? (valert.vfseq_hold[r] ? 1 : 0) : 2;
  }
  valert_inputs alert_in;
  alert_in.tick = is_tick;
  alert_in.port = in.vr_alert;
  alert_in.lo.assign(size.rails, 0);
  for (int r = 0; r < size.rails; r++) alert_in.lo[r] = cfg.vfseq.vf_ratio[r][0];
  take_clock_status(out);
  alert_in.ratio = status_ratio;
  alert_in.clk_busy = status_busy;
  alert_in.clk_fault = vfseq.stat.clk_fault;
  alert_in.core_known.assign(size.cores, true);
  for (int c = 0; c < size.cores; c++) alert_in.core_known[c] = vfseq.clk_fault_known(c);
  alert_in.boot_done = vfseq.stat.boot_done;
  alert_in.boot_known = vfseq.boot_done_known;
  alert_in.safe_rail = vfseq.safe_rail;

  const std::vector<bool> blind = fast.snsif.blind;
  const std::vector<bool> bad = fast.snsif.bad;
  const std::vector<bool> agb_mitig = fast.agb_mitig_q;
  const std::vector<bool> agb_stretch = fast.agb_stretch_q;
  const std::vector<bool> agb_droop = fast.rail_droop_q;
  const std::vector<bool> agb_need_droop = fast.agb_need_droop_q;
  const std::vector<bool> agb_timeout = fast.agb_timeout_q;
  std::vector<bool> agb_inputs_known = fast.agb_known;
  for (int r = 0; r < size.rails; r++) {
    if (!fast.blind_known[r] || !fast.rail_known[r] || !fast.agb_timeout_known[r]) {
      agb_inputs_known[r] = false;
    }
  }
  const std::vector<int32_t> agb_offset = agb.offset;
  if (!fuses_loaded) {
    agb.load_fuses(in);
    fuses_loaded = true;
  }
  const std::vector<uint32_t> throttle_now = fast.throttle_q;
  std::vector<bool> throttle_known = fast.core_known;
  for (int c = 0; c < size.cores; c++) {
    if (fast.prot_q_ == 2 || fast.untracked || fast.level_unknown_q[c]) throttle_known[c] = false;
  }

  // The sequencer status follows its ports in the same cycle, so the ports
  // are taken in before a register read samples the status.
  table_pending_before = regs.table_pending;
  vfseq.set_snsif_need(fast.snsif_need_hi);
  vfseq.set_tables(regs.shadow.vfseq, regs.active.vfseq, regs.table_pending);
  vfseq.tick = is_tick;
  vfseq.cycle(cfg, in, out, rail_droop, droop_known, therm_force, agb_offset, count, check);
  const std::vector<bool> vr_fault = vfseq.stat.vr_fault;
  std::vector<bool> agb_hold = vr_fault;
  for (int r = 0; r < size.rails; r++) {
    if (!vfseq.fault_known(r) || !safe_hold_known[r]) agb_inputs_known[r] = false;
    if (safe_hold[r]) agb_hold[r] = true;
  }

  // Rail holds of the intake, 2 while the model cannot decide them. Tracking
  // waits for the acknowledge of any request, the level-1 mask only for one
  // open past its ramp. The busy flag is high exactly while lm_vr_req is.
  std::vector<rail_hold> hold_cause(size.rails);
  for (int r = 0; r < size.rails; r++) {
    const bool fault = vfseq.stat.vr_fault[r];
    const bool busy = out.vr_req[r];
    const bool late = busy && vmodel[r] == vfseq.stat.vcode_req[r] << 4;
    const bool stale = pmeter.pub.tel_stale[r];
    const bool known = vfseq.hold_known(r) && pub_known;
    hold_cause[r].track_held = known ? (fault || busy || stale ? 1 : 0) : 2;
    hold_cause[r].held = known ? (fault || late || stale ? 1 : 0) : 2;
  }

  const uint32_t irq_enable_before = regs.irq_enable;
  const write_effect effect = check_apb(in, out);

  // lm_regs copies an adopted table at the end of the cycle after the adoption
  for (int r = 0; r < size.rails; r++) {
    if (vfseq.adopted_q[r]) regs.adopt(r);
  }

  // Activity snapshot through the index port
  for (int c = 0; c < size.cores; c++) {
    if (act_idx_q < uint32_t(size.events)) act_snapshot[c][act_idx_q] = in.act_count[c] & mask(size.act_w);
  }
  act_idx_q = out.act_idx;
  if (meter_pass_cycle >= 0) meter_pass_cycle++;

  // Every-cycle parts of the units
  therm.cycle(cfg, in.therm_code, fault_clr);
  pmeter.cycle(cfg, in);
  fast.set_meter(is_tick, pmeter.pub.core_power, vfseq.vmean_pub);
  fast.cycle(cfg, in, vmodel, need_lo, need_hi, rail_curr, therm_level, vfseq_ready, valid, bad_clr, hold_cause);
  vfseq.commit();
  didt.cycle(cfg, in, violation_clr, worst_clr);
  agb.cycle(cfg, agb_mitig, agb_stretch, agb_droop, agb_need_droop, agb_timeout, agb_inputs_known, blind,
            agb_hold);

  // Supervisor, from the unit outputs of this cycle
  safe_cycle(cfg, effect, irq_enable_before, bad_now, bad_known, violation_now);
  valert.cycle(cfg, alert_in);

  // Register file counters and events
  regs_cycle(in, effect, throttle_now, throttle_known, irq_enable_before, bad, blind);

  // Interval boundary
  regs.applied_pulse = false;
  if (is_tick) take_tick(in);
  if (access_cycle == 2 && table_write_rail >= 0 && regs.table_pending[table_write_rail]) {
    table_write_refused = true;
  }

  // The apply sets its status bit at the end of the tick cycle itself
  regs.irq_status |= regs.irq_set;
  regs.irq_set = 0;

  alert_stat_q = valert.stat;
  alert_pub_q = valert.pub;
  alert_known_q = valert.known;
  alert_hold_known_q = valert.hold_known;
  alert_pub_known_q = valert.pub_known;

  cycles++;
  count = is_tick ? 0 : count + 1;
}

// Clock fields of the sequencer status from the ports. A request falls in
// the second cycle after its acknowledge, the ratio and busy state change at
// that edge, and the status shows them a cycle later.
void model_impl::take_clock_status(const port_out& out) {
  for (int c = 0; c < size.cores; c++) {
    status_ratio[c] = state_ratio[c];
    status_busy[c] = port_req_q[c];
    if (port_req_q[c] && !out.clk_req[c]) state_ratio[c] = port_ratio_q[c];
    port_req_q[c] = out.clk_req[c];
    port_ratio_q[c] = out.clk_ratio[c];
  }
}

void model_impl::regs_cycle(const port_in& in, const write_effect& effect,
                            const std::vector<uint32_t>& throttle_now,
                            const std::vector<bool>& throttle_known, uint32_t irq_enable,
                            const std::vector<bool>& sensor_bad, const std::vector<bool>& rail_blind) {
  (void)in;

  // Command pulses go out in the cycle after the write
  regs.snsif_bad_clr = regs.bad_clr_next;
  regs.therm_fault_clr = regs.fault_clr_next;
  regs.bad_clr_next.assign(size.cores, false);
  regs.fault_clr_next.assign(size.cores, false);
  regs.violation_clr = regs.violation_clr_next;
  regs.worst_clr = regs.worst_clr_next;
  regs.violation_clr_next.assign(size.rails, false);
  regs.worst_clr_next.assign(size.rails, false);
  regs.safe_core_clr = regs.safe_core_clr_next;
  regs.safe_rail_clr = regs.safe_rail_clr_next;
  regs.safe_pkg_clr = regs.safe_pkg_clr_next;
  regs.safe_pop = regs.safe_pop_next;
  regs.safe_overflow_clr = regs.safe_overflow_clr_next;
  regs.safe_core_clr_next.assign(size.cores, 0);
  regs.safe_rail_clr_next.assign(size.rails, 0);
  regs.safe_pkg_clr_next = 0;
  regs.safe_pop_next = false;
  regs.safe_overflow_clr_next = false;

  // Residency counters
  for (int c = 0; c < size.cores; c++) {
    const bool throttled = throttle_now[c] != 0;
    if (effect.resid_clear == c + 1) {
      regs.resid[c] = throttled ? 1 : 0;
      regs.resid_known[c] = throttle_known[c];
    } else if (throttled) {
      regs.resid[c]++;
    }
    if (!throttle_known[c]) regs.resid_known[c] = false;
  }

  const bool alert_trip = regs.count_trips(alert_stat_q.trip_pulse, effect.trips_clear);

  // Energy accumulators add the record published at the last tick
  if (count == 1) {
    regs.energy_pkg += pmeter.pub.pkg_power;
    for (int r = 0; r < size.rails; r++) regs.energy_rail[r] += pmeter.pub.rail_power[r];
  }

  // Interrupt sources, edge detected where the source is a level. Every
  // level is taken as lm_regs sees it in this cycle, so the sensor flags are
  // the copies from before the intake's update.
  uint32_t events = regs.irq_set;
  regs.irq_set = 0;
  auto rising = [](std::vector<bool>& before, int index, bool now) {
    const bool was = before[index];
    before[index] = now;
    return now && !was;
  };
  for (int c = 0; c < size.cores; c++) {
    if (rising(prev_warn, c, therm.pub.warn[c])) events |= 1u << LM_IRQ_THERM_WARN_SHIFT;
    if (rising(prev_high, c, therm.pub.high[c])) events |= 1u << LM_IRQ_THERM_HIGH_SHIFT;
    if (rising(prev_crit, c, therm.pub.crit[c])) events |= 1u << LM_IRQ_THERM_CRIT_SHIFT;
    if (rising(prev_fault, c, therm.pub.fault[c])) events |= 1u << LM_IRQ_THERM_FAULT_SHIFT;
    if (rising(prev_bad, c, sensor_bad[c])) events |= 1u << LM_IRQ_SNS_BAD_SHIFT;
  }
  for (int r = 0; r < size.rails; r++) {
    if (rising(prev_blind, r, rail_blind[r])) events |= 1u << LM_IRQ_SNS_BLIND_SHIFT;
    if (rising(prev_stale, r, pmeter.pub.tel_stale[r])) events |= 1u << LM_IRQ_TEL_STALE_SHIFT;
  }
  if (rising(prev_infeasible, 0, alloc.pub.infeasible)) events |= 1u << LM_IRQ_ALLOC_INFEASIBLE_SHIFT;
  for (int r = 0; r < size.rails; r++) {
    if (rising(prev_violation, r, didt.violation_q[r])) events |= 1u << LM_IRQ_DIDT_VIOLATION_SHIFT;
  }
  if (alert_trip) events |= 1u << kIrqAlertTrip;
  if (vfseq.evt_vr_timeout) events |= 1u << LM_IRQ_VR_TIMEOUT_SHIFT;
  if (vfseq.evt_clk_timeout) events |= 1u << LM_IRQ_CLK_TIMEOUT_SHIFT;
  if (vfseq.evt_unexpected) events |= 1u << LM_IRQ_UNEXPECTED_ACK_SHIFT;

  regs.irq_q = (regs.irq_status & irq_enable) != 0;
  regs.irq_status = (regs.irq_status & ~effect.irq_clear) | events;
  regs.overrun &= ~effect.overrun_clear;
}

// Causes as lm_safe sees them in this cycle. A cause the model cannot decide
// is passed as unknown and followed both ways.
void model_impl::safe_cycle(const config& cfg, const write_effect& effect, uint32_t irq_enable,
                            const std::vector<bool>& bad, bool bad_known,
                            const std::vector<bool>& violation) {
  safe_inputs s;
  s.enabled = cfg.ctrl.en_block && cfg.ctrl.en_safe;
  s.stamp = uint32_t(stamp);
  s.throttle = cfg.safe.failsafe_throttle;
  s.core_cause.assign(size.cores, 0);
  s.core_unknown.assign(size.cores, 0);
  s.rail_cause.assign(size.rails, 0);
  s.rail_unknown.assign(size.rails, 0);
  for (int c = 0; c < size.cores; c++) {
    uint8_t cause = 0, unknown = 0;
    if (vfseq.stat.clk_fault[c]) cause |= 1u << kCoreClkTimeout;
    if (!vfseq.clk_fault_known(c)) unknown |= 1u << kCoreClkTimeout;
    if (therm.pub.fault[c]) cause |= 1u << kCoreTherm;
    if (therm.pub.crit[c]) cause |= 1u << kCoreCrit;
    if (!pub_known) unknown |= (1u << kCoreTherm) | (1u << kCoreCrit);
    if (vfseq.evt_clk_ack[c]) cause |= 1u << kCoreClkAck;
    s.core_cause[c] = cause;
    s.core_unknown[c] = unknown;
  }
  const int per_rail = size.cores_per_rail();
  for (int r = 0; r < size.rails; r++) {
    uint8_t cause = 0, unknown = 0;
    if (vfseq.stat.vr_fault[r]) cause |= 1u << kRailVrTimeout;
    if (!vfseq.fault_known(r)) unknown |= 1u << kRailVrTimeout;
    if (pmeter.pub.tel_stale[r]) cause |= 1u << kRailTelStale;
    if (!pub_known) unknown |= 1u << kRailTelStale;
    bool any_on = false, all_bad = true;
    for (int c = r * per_rail; c < (r + 1) * per_rail; c++) {
      if (cfg.snsif.sensor_off[c]) continue;
      any_on = true;
      all_bad = all_bad && bad[c];
    }
    if (any_on && all_bad) cause |= 1u << kRailBlind;
    if (!bad_known) unknown |= 1u << kRailBlind;
    if (violation[r]) cause |= 1u << kRailWakeBound;
    if (vfseq.evt_vr_ack[r]) cause |= 1u << kRailVrAck;
    if (valert.safe_stuck[r]) cause |= 1u << kRailAlertStuck;
    if (valert.safe_handoff[r]) cause |= 1u << kRailHandoff;
    if (!valert.handoff_known[r]) unknown |= 1u << kRailHandoff;
    s.rail_cause[r] = cause;
    s.rail_unknown[r] = unknown;
  }
  // No overrun at a legal configuration: every unit is done within the minimum interval
  s.pkg_cause = 0;
  s.pkg_unknown = 0;
  s.core_clr = regs.safe_core_clr;
  s.rail_clr = regs.safe_rail_clr;
  s.pkg_clr = regs.safe_pkg_clr;
  s.pop = regs.safe_pop;
  s.overflow_clr = regs.safe_overflow_clr;
  s.irq_enable = irq_enable;
  s.irq_clear = effect.irq_clear;
  const bool was_lost = safe.lost;
  safe.cycle(s);
  if (safe.lost && !was_lost) check.rule(check_group::apb, "supervisor states beyond what the model follows", false);
}

void model_impl::take_tick(const port_in& in) {
  // Published at this tick: every interval unit loads the result of the pass
  // that started after the previous tick.
  therm.publish();
  pmeter.publish(act_snapshot);
  limit.publish(regs.active);
  alloc.publish();
  vfseq.publish_mean(regs.active);


  // The guardband decides on the configuration of the tick cycle
  agb.tick(regs.active, in);

  // Apply, then the passes of the next interval start from the new
  // configuration and the records just published. A shadow write in the
  // last APPLY_CHECK_CYCLES cycles defers the apply to the next tick.
  if (regs.commit_pending) {
    if (int64_t(cycles) - regs.last_config_write < kApplyCheckCycles) {
      regs.deferrals++;
    } else {
      regs.applied_pulse = regs.apply();
    }
  }
  const config& cfg = regs.active;

  // The sequencer loads the record published at this tick in the next cycle
  vfseq.take_targets(cfg, alloc.pub, stamp + 1);
  therm.start_pass(cfg, in.therm_code);
  pmeter.start_pass(cfg, in, vfseq.vmean_pub, therm.pub);
  for (int r = 0; r < size.rails; r++) {
    if ((valert.pub.reload[r] || valert.pub.freeze[r]) && !valert.pub_known[r]) alert_undecided_passes++;
  }
  limit.start_pass(cfg, regs.applied_pulse, pmeter.pub, therm.pub, alloc.pub, valert.pub);
  alloc.start_pass(cfg, limit.pub, valert.pub);
  meter_enabled = cfg.ctrl.en_block && cfg.ctrl.en_pmeter;
  meter_pass_cycle = 0;
  stamp++;
  pub_known = stamp >= 2;
}

void model_impl::check_outputs(const port_in& in, const port_out& out) {
  (void)in;
  if (in_reset) {
    check.expect(check_group::apb, "apb_pready in reset", 0, out.apb_pready);
    check.expect(check_group::apb, "lm_irq in reset", 0, out.irq);
    for (int c = 0; c < size.cores; c++) {
      check.expect(check_group::fast, "lm_core_stretch in reset", c, 1, out.stretch[c]);
      check.expect(check_group::fast, "lm_core_throttle in reset", c, 7, out.throttle[c]);
      check.expect(check_group::vfseq, "lm_clk_req in reset", c, 0, out.clk_req[c]);
      check.expect(check_group::didt, "lm_core_wake_gnt in reset", c, 0, out.wake_gnt[c]);
    }
    for (int r = 0; r < size.rails; r++) {
      check.expect(check_group::vfseq, "lm_vr_req in reset", r, 0, out.vr_req[r]);
    }
    return;
  }
  // The protection may end in a window the specification does not bound;
  // the first output that only the unprotected value explains ends it.
  if (fast.prot_q_ == 2) {
    bool explained_free = true, explained_prot = true;
    for (int c = 0; c < size.cores; c++) {
      if (!fast.core_known[c]) continue;
      if (out.stretch[c] != fast.stretch_no_prot[c] || out.throttle[c] != fast.throttle_no_prot[c]) {
        explained_free = false;
      }
      if (!out.stretch[c] || out.throttle[c] != 7) explained_prot = false;
    }
    if (explained_free && !explained_prot) {
      fast.prot = 0;
      fast.prot_q_ = 0;
      prot_release_cycle = cycles;

      // The outputs of this cycle are already the unprotected ones, and the
      // residency counters count them.
      fast.throttle_q = fast.throttle_no_prot;
      fast.stretch_q = fast.stretch_no_prot;
    }
  }
  for (int c = 0; c < size.cores; c++) {
    if (fast.untracked) {
      fast_skipped++;
      fast_skipped_kind[int(skip_kind::admission)]++;
    } else if (fast.ambiguous(c) && fast.prot_q_ == 0) {
      // Checked against every droop state the undecided flags allowed
      const bool seen_throttle = !fast.level_unknown_q[c];
      const bool explained = fast.observe(c, out.stretch[c], out.throttle[c], seen_throttle);
      check.rule(check_group::fast, "lm_core_stretch and lm_core_throttle, no droop state explains them", c,
                 explained, 1, (uint64_t(out.stretch[c]) << 4) | out.throttle[c]);
      fast_ambiguous++;
    } else if (fast.ambiguous(c) && fast.prot_q_ == 1) {
      check.expect(check_group::fast, "lm_core_stretch in reset protection", c, 1, out.stretch[c]);
      check.expect(check_group::fast, "lm_core_throttle in reset protection", c, 7, out.throttle[c]);
    } else if (!fast.core_known[c]) {
      fast_skipped++;
      fast_skipped_kind[int(skip_kind::droop)]++;
    } else if (fast.prot_q_ == 2) {
      fast_skipped++;
      fast_skipped_kind[int(skip_kind::protection)]++;
    } else if (fast.prot_q_ == 1) {
      check.expect(check_group::fast, "lm_core_stretch in reset protection", c, 1, out.stretch[c]);
      check.expect(check_group::fast, "lm_core_throttle in reset protection", c, 7, out.throttle[c]);
    } else {
      check.expect(check_group::fast, "lm_core_stretch", c, fast.stretch_no_prot[c], out.stretch[c]);
      if (fast.level_unknown_q[c]) {
        fast_skipped++;
        fast_skipped_kind[int(skip_kind::failsafe)]++;
      } else {
        check.expect(check_group::fast, "lm_core_throttle", c, fast.throttle_no_prot[c], out.throttle[c]);
      }
    }
    check.expect(check_group::didt, "lm_core_wake_gnt", c, didt.grant_q[c], out.wake_gnt[c]);
  }
  check.expect(check_group::snapshot, "lm_core_act_snap", tick() ? 1 : 0, out.act_snap);
  uint32_t idx = 0;
  const int groups = (size.cores + size.num_macs() - 1) / size.num_macs();
  if (meter_enabled && meter_pass_cycle >= 0 && meter_pass_cycle < groups * size.events) {
    idx = uint32_t(meter_pass_cycle % size.events);
  }
  check.expect(check_group::snapshot, "lm_core_act_idx", idx, out.act_idx);
  bool irq_known = true;
  const bool irq_safe = safe.irq_q(irq_known);
  if (regs.irq_q || irq_known) {
    check.expect(check_group::apb, "lm_irq", regs.irq_q || irq_safe, out.irq);
  } else if (!safe.observe_irq(false, out.irq)) {
    check.expect(check_group::apb, "lm_irq", !out.irq, out.irq);
  }
}

// The slave starts a transfer in any idle cycle with psel high, whatever
// penable is, waits one cycle and completes in the next.
write_effect model_impl::check_apb(const port_in& in, const port_out& out) {
  write_effect effect;
  if (!in.apb_psel) {
    if (access_cycle != 0) check.expect(check_group::apb, "apb_psel dropped in a transfer", 1, 0);
    access_cycle = 0;
    check.expect(check_group::apb, "apb_pready while idle", 0, out.apb_pready);
    return effect;
  }
  const uint32_t addr = in.apb_paddr & 0xffff;
  access_cycle++;
  check.expect(check_group::apb, "apb_pready in transfer cycle", int(access_cycle), access_cycle == 3,
               out.apb_pready);
  if (access_cycle == 1 && !in.apb_pwrite) {
    // Sequencer status, the warm flags and the own drop pass a register
    // stage before lm_regs, so they show the cycle before the first access cycle
    setup_data = 0;
    setup_mask = 0;
    read_register(addr, setup_data, setup_mask, false);
  }
  if (access_cycle == 2 && !in.apb_pwrite) {
    // The read value is the register content in the first access cycle
    read_error = !read_register(addr, read_data, read_mask, true);
    const uint32_t late = staged_status_bits(addr);
    read_data = (read_data & ~late) | (setup_data & late);
    read_mask = (read_mask & ~late) | (setup_mask & late);
  }
  if (access_cycle == 2 && in.apb_pwrite) {
    // A rail pending in the first access cycle, or made pending by the apply
    // at its end, refuses the table write
    table_write_rail = regs.table_rail(addr);
    if (table_write_rail >= 0) {
      table_write_refused = table_pending_before[table_write_rail];
      table_write_undecided = regs.table_pending[table_write_rail] && vfseq.copy_undecided(table_write_rail);
    }
  }
  if (access_cycle < 3) return effect;
  access_cycle = 0;

  char name[64];
  if (in.apb_pwrite) {
    // A table write to a rail whose adoption the model has not placed tells
    // which side of the adoption its first access cycle was on
    const int rail = regs.table_rail(addr);
    bool refused = rail >= 0 && rail == table_write_rail && table_write_refused;
    if (rail >= 0 && rail == table_write_rail && table_write_undecided && in.apb_pstrb == 0xf && !regs.lock) {
      refused = out.apb_pslverr;
      if (!refused && regs.table_pending[rail]) {
        vfseq.adopt(rail, in);
        regs.adopt(rail);
      }
    }
    table_write_rail = -1;
    const bool accepted = regs.write(addr, in.apb_pwdata, in.apb_pstrb, effect, cycles, refused);
    std::snprintf(name, sizeof name, "pslverr write 0x%04x", addr);
    check.expect(check_group::apb, name, accepted ? 0 : 1, out.apb_pslverr);
    return effect;
  }
  std::snprintf(name, sizeof name, "pslverr read 0x%04x", addr);
  check.expect(check_group::apb, name, read_error ? 1 : 0, out.apb_pslverr);
  if (read_error) {
    check.expect(check_group::apb, "prdata of an errored read", 0, out.apb_prdata);
    return effect;
  }
  if (safe.is_register(addr) || addr == LM_IRQ_STATUS) {
    const uint32_t bits = addr == LM_IRQ_STATUS ? kIrqSafeMask : 0xffffffffu;
    const uint32_t predicted = read_data;
    std::snprintf(name, sizeof name, "prdata 0x%04x, every supervisor state", addr);
    if (!safe.observe_read(addr, bits, out.apb_prdata)) check.expect(check_group::apb, name, predicted & bits,
                                                                      out.apb_prdata & bits);
  }
  if (read_mask == 0) {
    unchecked_reads++;
    return effect;
  }
  std::snprintf(name, sizeof name, "prdata 0x%04x", addr);
  check.expect(check_group::apb, name, read_data & read_mask, out.apb_prdata & read_mask);
  return effect;
}

// FACADE
model::model(const model_size& size) : impl_(new model_impl(size)) {}
model::~model() { delete impl_; }
const model_size& model::size() const { return impl_->size; }
void model::cycle(const port_in& in, const port_out& out) { impl_->cycle(in, out); }
void model::enable_check(check_group group, bool on) { impl_->check.enabled[int(group)] = on; }
void model::set_mismatch_limit(size_t limit) { impl_->check.limit = limit; }
uint64_t model::checks() const { return impl_->check.checks; }
uint64_t model::mismatch_count() const { return impl_->check.fails; }
const std::vector<mismatch>& model::mismatches() const { return impl_->check.log; }

std::string model::first_mismatch_text() const {
  if (impl_->check.log.empty()) return "";
  const mismatch& m = impl_->check.log.front();
  std::ostringstream text;
  text << "interval " << m.interval << " cycle " << m.cycle << " " << m.name << ": expected 0x"
       << std::hex << m.expected << " seen 0x" << m.seen;
  return text.str();
}

uint64_t model::cycles_since_reset() const { return impl_->cycles; }
uint64_t model::stamp() const { return impl_->stamp; }
bool model::in_reset() const { return impl_->in_reset; }
bool model::tick_now() const { return impl_->tick(); }
uint32_t model::cycle_in_interval() const { return impl_->count; }

bool model::expect_read(uint32_t addr, uint32_t& data, uint32_t& known_mask) const {
  return impl_->read_register(addr, data, known_mask, false);
}
uint64_t model::unchecked_reads() const { return impl_->unchecked_reads; }
uint64_t model::alert_undecided_passes() const { return impl_->alert_undecided_passes; }
uint64_t model::fast_skipped() const { return impl_->fast_skipped; }
uint64_t model::fast_skipped(skip_kind kind) const { return impl_->fast_skipped_kind[int(kind)]; }
uint64_t model::fast_ambiguous() const { return impl_->fast_ambiguous; }
threshold_writes model::fast_writes() const { return impl_->fast.thresholds; }

const config& model::active() const { return impl_->regs.active; }
const config& model::shadow() const { return impl_->regs.shadow; }
const therm_pub& model::therm() const { return impl_->therm.pub; }
const pmeter_pub& model::pmeter() const { return impl_->pmeter.pub; }
const limit_pub& model::limit() const { return impl_->limit.pub; }
const alloc_pub& model::alloc() const { return impl_->alloc.pub; }
const snsif_stat& model::snsif() const { return impl_->fast.snsif; }
const droop_stat& model::droop() const { return impl_->fast.droop; }
const vfseq_stat& model::vfseq() const { return impl_->vfseq.stat; }
const didt_stat& model::didt() const { return impl_->didt.stat; }
const agb_stat& model::agb() const { return impl_->agb.stat; }
const valert_pub& model::valert() const { return impl_->valert.pub; }
const valert_stat& model::valert_status() const { return impl_->valert.stat; }
uint32_t model::expected_alert_level(int rail) const { return impl_->valert.droop_level[rail]; }
uint32_t model::expected_grant(int core) const { return impl_->didt.grant_q[core]; }
uint32_t model::expected_stretch(int core) const { return impl_->fast.stretch_q[core]; }
uint32_t model::expected_throttle(int core) const { return impl_->fast.throttle_q[core]; }
uint64_t model::targets_taken_stamp() const { return impl_->vfseq.targets_stamp; }

}  // namespace lm
