// Register reads: global, configuration and status registers.
#include "lm_model_impl.h"
#include "lm_regs.h"

namespace lm {

namespace {

bool in_array(uint32_t addr, uint32_t base, int count, int& index) {
  if (addr < base || addr >= base + 4u * uint32_t(count)) return false;
  index = int((addr - base) / 4);
  return true;
}

uint32_t bit(bool value, int shift) { return value ? (1u << shift) : 0u; }

}  // namespace

// Bits of a status register that lm_vfseq or lm_snsif drive through a
// status stage: every sequencer field, and the warm flag and own drop
uint32_t model_impl::staged_status_bits(uint32_t addr) const {
  int i = 0;
  if (addr == LM_PKG_FLAGS) return 0x2u;
  if (in_array(addr, LM_CORE_FLAGS(0), size.cores, i)) return 0xc2u;
  if (in_array(addr, LM_SNS_OWN_DROP(0), size.cores, i)) return 0xffffffffu;
  if (in_array(addr, LM_CORE_RATIO(0), size.cores, i)) return 0xff000000u;
  if (in_array(addr, LM_RAIL_FLAGS(0), size.rails, i)) return 0x38u;
  if (in_array(addr, LM_VF_RAIL_VCODE(0), size.rails, i)) return 0xffffffffu;
  if (in_array(addr, LM_VF_RAIL_NEED(0), size.rails, i)) return 0xffffffffu;
  if (in_array(addr, LM_VF_RAIL_VMODEL(0), size.rails, i)) return 0xffffffffu;
  return 0;
}

// Returns false for an address that completes with PSLVERR. With effects set,
// a read also takes the side effects of a real access (energy snapshots).
bool model_impl::read_register(uint32_t addr, uint32_t& data, uint32_t& known, bool effects) {
  data = 0;
  known = 0xffffffffu;
  if (addr & 3) return false;
  if (regs.config_read(addr, data)) {
    // The active table of a rail reads either copy until the model places its adoption
    const int rail = regs.table_rail(addr - LM_ACTIVE_OFFSET);
    if (rail >= 0 && regs.table_pending[rail] && vfseq.copy_undecided(rail)) known = 0;
    return true;
  }

  const int words = (size.cores + 31) / 32;
  int i = 0;

  // Global registers
  switch (addr) {
    case LM_ID:
      data = LM_ID_RESET;
      return true;
    case LM_PARAM:
      data = LM_PARAM_VALUE(size.cores, size.rails, size.sensor_w, size.events, size.act_w);
      return true;
    case LM_COMMIT:
      data = regs.commit_pending ? 1 : 0;
      return true;
    case LM_APPLY_STATUS:
      data = (regs.apply_check & 0xff) | ((regs.apply_index & 0xff) << 8) | (regs.apply_count << 16);
      return true;
    case LM_LOCK:
      data = regs.lock ? 1 : 0;
      return true;
    case LM_CYCLE:
      data = count;
      return true;
    case LM_STAMP:
      data = uint32_t(stamp);
      return true;
    case LM_IRQ_STATUS: {
      data = regs.irq_status & ~kIrqSafeMask;
      known = irq_known_mask() & ~kIrqSafeMask;
      const uint32_t hi = safe.states.front().irq;
      uint32_t agree = safe.lost ? 0u : kIrqSafeMask;
      for (const safe_state& state : safe.states) agree &= ~(state.irq ^ hi);
      data |= hi & kIrqSafeMask;
      known |= agree | ~kIrqAllMask;
      if (effects) safe.start_read(~0u);
      return true;
    }
    case LM_IRQ_ENABLE:
      data = regs.irq_enable;
      return true;
    case LM_OVERRUN:
      data = regs.overrun;
      return true;
    default:
      break;
  }
  if (in_array(addr, LM_DONE_CYCLE(0), 4, i)) {
    known = 0;
    return true;
  }
  if (in_array(addr, LM_SNS_BAD_CLR(0), words, i) || in_array(addr, LM_THERM_FAULT_CLR(0), words, i) ||
      addr == LM_DIDT_CLR) {
    return true;
  }

  // Package status
  switch (addr) {
    case LM_PM_PKG_POWER:
      data = pmeter.pub.pkg_power;
      known = pub_known ? 0xffffffffu : 0;
      return true;
    case LM_LIM_BUDGET:
      data = limit.pub.budget;
      known = pub_known ? 0xffffffffu : 0;
      return true;
    case LM_LIM_SUB_BUDGET:
      data = limit.pub.sust_budget | (limit.pub.burst_budget << 16);
      known = pub_known ? 0xffffffffu : 0;
      return true;
    case LM_LIM_TRIM:
      data = uint32_t(int32_t(limit.pub.trim));
      known = pub_known ? 0xffffffffu : 0;
      return true;
    case LM_LIM_SUST_EWMA:
      data = limit.pub.sust_ewma;
      known = pub_known ? 0xffffffffu : 0;
      return true;
    case LM_LIM_BURST_EWMA:
      data = limit.pub.burst_ewma;
      known = pub_known ? 0xffffffffu : 0;
      return true;
    case LM_ALLOC_LEVEL:
      data = alloc.pub.level | (alloc.pub.sum << 16);
      known = pub_known ? 0xffffffffu : 0;
      return true;
    case LM_PKG_FLAGS:
      data = bit(alloc.pub.infeasible, 0) | bit(vfseq.stat.boot_done, 1);
      known = (pub_known ? 1u : 0u) | (vfseq.boot_done_known ? 2u : 0u);
      return true;
    case LM_ENERGY_PKG_LO:
      data = uint32_t(regs.energy_pkg);
      if (effects) regs.energy_pkg_snap = regs.energy_pkg >> 32;
      known = pub_known ? 0xffffffffu : 0;
      return true;
    case LM_ENERGY_PKG_HI:
      data = uint32_t(regs.energy_pkg_snap);
      known = pub_known ? 0xffffffffu : 0;
      return true;
    default:
      break;
  }

  // Per core
  if (in_array(addr, LM_CORE_FLAGS(0), size.cores, i)) {
    data = bit(fast.snsif.bad[i], 0) | bit(fast.snsif.warm[i], 1) | bit(therm.pub.warn[i], 2) |
           bit(therm.pub.high[i], 3) | bit(therm.pub.crit[i], 4) | bit(therm.pub.fault[i], 5) |
           bit(vfseq.stat.clk_busy[i], 6) | bit(vfseq.stat.clk_fault[i], 7);
    known = 0xffffff00u | (fast.untracked ? 0u : (fast.state_known[i] ? 0x3u : 0x1u)) | (pub_known ? 0x3cu : 0u) |
            (vfseq.core_status_known(i) ? 0xc0u : 0u);
    return true;
  }
  if (in_array(addr, LM_SNS_OWN_DROP(0), size.cores, i)) {
    data = fast.own_drop(regs.active, i) | bit(fast.own_valid(i), LM_SNS_OWN_DROP_VALID_SHIFT);
    return true;
  }
  if (in_array(addr, LM_SNS_BASELINE(0), size.cores, i)) {
    data = uint32_t(fast.snsif.baseline[i]);
    known = fast.untracked || !fast.baseline_known[i] ? 0 : 0xffffffffu;
    return true;
  }
  if (in_array(addr, LM_THERM_TEMP(0), size.cores, i)) {
    data = therm.pub.temp[i];
    known = pub_known ? 0xffffffffu : 0;
    return true;
  }
  if (in_array(addr, LM_PM_CORE_POWER(0), size.cores, i)) {
    data = pmeter.pub.core_power[i];
    known = pub_known ? 0xffffffffu : 0;
    return true;
  }
  if (in_array(addr, LM_CORE_RATIO(0), size.cores, i)) {
    data = limit.pub.cap[i] | (limit.pub.therm_ceil[i] << 8) | (alloc.pub.target[i] << 16) |
           (vfseq.stat.ratio[i] << 24);
    known = (pub_known ? 0x00ffffffu : 0u) | (vfseq.core_status_known(i) ? 0xff000000u : 0u);
    return true;
  }
  if (in_array(addr, LM_RESID(0), size.cores, i)) {
    data = regs.resid[i];
    known = regs.resid_known[i] ? 0xffffffffu : 0;
    return true;
  }

  // Per rail
  if (in_array(addr, LM_RAIL_FLAGS(0), size.rails, i)) {
    data = bit(fast.snsif.blind[i], 0) | bit(fast.rail_droop_q[i], 1) | bit(pmeter.pub.tel_stale[i], 2) |
           bit(vfseq.stat.vr_busy[i], 3) | bit(vfseq.stat.vr_fault[i], 4) |
           bit(vfseq.stat.table_pending[i], 5) | bit(didt.stat.violation[i], LM_RAIL_FLAGS_DIDT_VIOLATION_SHIFT) |
           bit(agb.stat.frozen[i], LM_RAIL_FLAGS_AGB_FROZEN_SHIFT);
    known = 0xffffff00u | (fast.untracked || !fast.blind_known[i] ? 0u : 0x1u) | (fast.rail_known[i] && !fast.untracked ? 0x2u : 0u) |
            (pub_known ? 0x4u : 0u) | (vfseq.rail_status_known(i) ? 0x18u : 0u) |
            (vfseq.table_known(i) ? 0x20u : 0u) | 0x40u |
            (agb.known[i] ? 0x80u : 0u);
    return true;
  }
  if (in_array(addr, LM_DIDT_RAIL_WAIT(0), size.rails, i)) {
    data = didt.stat.worst_wait[i] | (didt.stat.tokens[i] << 16);
    known = 0xff00ffffu |
            (didt.stat.tokens[i] <= regs.active.didt.capacity ? 0x00ff0000u : 0u);
    return true;
  }
  if (in_array(addr, LM_DIDT_RAIL_GRANTS(0), size.rails, i)) {
    data = didt.stat.grants[i];
    return true;
  }
  if (in_array(addr, LM_AGB_RAIL(0), size.rails, i)) {
    data = (uint32_t(agb.stat.offset[i]) & 0xff) | (agb.stat.count[i] << 16);
    known = agb.known[i] ? 0xffffffffu : 0u;
    return true;
  }
  if (in_array(addr, LM_AGB_RAIL_STEPS(0), size.rails, i)) {
    data = agb.stat.steps_up[i] | (agb.stat.steps_down[i] << 16);
    known = agb.known[i] ? 0xffffffffu : 0u;
    return true;
  }
  if (in_array(addr, LM_DROOP_L1_EVENTS(0), size.rails, i)) {
    data = fast.droop.l1_events[i];
    known = fast.counters_known[i] && !fast.untracked ? 0xffffffffu : 0;
    return true;
  }
  if (in_array(addr, LM_DROOP_L2_EVENTS(0), size.rails, i)) {
    data = fast.droop.l2_events[i];
    known = fast.counters_known[i] && !fast.untracked ? 0xffffffffu : 0;
    return true;
  }
  if (in_array(addr, LM_DROOP_STRETCH_CYCLES(0), size.rails, i)) {
    data = fast.droop.stretch_cycles[i];
    known = fast.counters_known[i] && !fast.untracked ? 0xffffffffu : 0;
    return true;
  }
  if (in_array(addr, LM_PM_RAIL_POWER(0), size.rails, i)) {
    data = pmeter.pub.rail_power[i];
    known = pub_known ? 0xffffffffu : 0;
    return true;
  }
  if (in_array(addr, LM_PM_RAIL_TEL(0), size.rails, i)) {
    data = pmeter.pub.rail_curr[i] | (pmeter.pub.gain[i] << 16);
    known = pub_known ? 0xffffffffu : 0;
    return true;
  }
  if (in_array(addr, LM_VF_RAIL_VCODE(0), size.rails, i)) {
    data = vfseq.stat.vcode_ack[i] | (vfseq.stat.vcode_req[i] << 8) | (vfseq.stat.vcode_safe[i] << 16) |
           (vfseq.stat.vcode_target[i] << 24);
    known = vfseq.rail_status_known(i) ? 0x00ffffffu : 0u;
    if (vfseq.target_known(i)) known |= 0xff000000u;
    return true;
  }
  if (in_array(addr, LM_VF_RAIL_NEED(0), size.rails, i)) {
    data = vfseq.need_lo[i];
    known = vfseq.need_lo[i] == vfseq.need_hi[i] ? 0xffffffffu : 0xffffff00u;
    return true;
  }
  if (safe.is_register(addr)) {
    safe.predict(addr, data, known);
    if (effects) safe.start_read(addr);
    return true;
  }
  if (in_array(addr, LM_LIM_RAIL_CEIL(0), size.rails, i)) {
    data = limit.pub.rail_ceil[i];
    known = pub_known ? 0xffffffffu : 0;
    return true;
  }
  if (in_array(addr, LM_VF_RAIL_VMODEL(0), size.rails, i)) {
    data = vfseq.vmodel[i] | (vfseq.vmean_pub[i] << 16);
    return true;
  }
  if (in_array(addr, kAlertRailBase, size.rails, i)) {
    data = bit(alert_stat_q.alert[i], 0) | bit(alert_stat_q.filtered[i], 1) | bit(alert_stat_q.trip[i], 2) |
           bit(alert_stat_q.hold[i], 3) | (alert_pub_q.ceiling[i] << 8);
    known = 0xffff00f3u | (alert_known_q[i] ? 0x4u : 0u) | (alert_known_q[i] && alert_hold_known_q[i] ? 0x8u : 0u) |
            (alert_pub_known_q[i] ? 0xff00u : 0u);
    return true;
  }
  if (in_array(addr, kAlertTripsBase, size.rails, i)) {
    data = regs.alert_trips[i];
    return true;
  }
  if (in_array(addr, LM_ENERGY_RAIL_LO(0), size.rails, i)) {
    data = uint32_t(regs.energy_rail[i]);
    if (effects) regs.energy_rail_snap[i] = regs.energy_rail[i] >> 32;
    known = pub_known ? 0xffffffffu : 0;
    return true;
  }
  if (in_array(addr, LM_ENERGY_RAIL_HI(0), size.rails, i)) {
    data = uint32_t(regs.energy_rail_snap[i]);
    known = pub_known ? 0xffffffffu : 0;
    return true;
  }
  return false;
}

uint32_t model_impl::irq_known_mask() const {
  uint32_t known = kIrqAllMask;
  if (!pub_known) {
    known &= ~((1u << LM_IRQ_THERM_WARN_SHIFT) | (1u << LM_IRQ_THERM_HIGH_SHIFT) |
               (1u << LM_IRQ_THERM_CRIT_SHIFT) | (1u << LM_IRQ_THERM_FAULT_SHIFT) |
               (1u << LM_IRQ_ALLOC_INFEASIBLE_SHIFT) | (1u << LM_IRQ_TEL_STALE_SHIFT));
  }
  if (!vfseq.events_known) {
    known &= ~((1u << LM_IRQ_VR_TIMEOUT_SHIFT) | (1u << LM_IRQ_CLK_TIMEOUT_SHIFT) |
               (1u << LM_IRQ_UNEXPECTED_ACK_SHIFT));
  }
  if (fast.untracked || fast.blind_unsure) known &= ~(1u << LM_IRQ_SNS_BLIND_SHIFT);
  return known | ~kIrqAllMask;
}

}  // namespace lm
