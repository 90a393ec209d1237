// Sequencer model: handshakes, ordering rules and the modelled voltage.
#include <algorithm>

#include "lm_model_impl.h"

namespace lm {

namespace {
constexpr int kNeedLag = 27;         // need follows a change of exposure within 26 cycles
constexpr int kReadyWindow = 32;     // cycles in which the ready flag may rise
constexpr int kStatusWindow = 4;     // status follows a handshake edge within this
constexpr int kTargetWindow = 32;    // old targets may still drive a step
constexpr int kRecoverWindow = 40;   // a fault with nothing to move clears within this, a phase wait and its handshake
constexpr int kAdoptSettle = 33;     // adopted in cycle t + 32 at the latest, in use from t + 33
constexpr uint32_t kAdoptAfterTick = 16;
}  // namespace

// TABLE FUNCTIONS
uint32_t vf_need(const vfseq_cfg& cfg, int rail, int32_t fuse_offset, uint32_t ratio) {
  for (int i = 0; i < 32; i++) {
    if (cfg.vf_ratio[rail][i] >= ratio) {
      return uint32_t(clamp64(int64_t(cfg.vf_vcode[rail][i]) + fuse_offset, 0, 255));
    }
  }
  return 255;
}

uint32_t vf_fmax(const vfseq_cfg& cfg, int rail, int32_t fuse_offset, uint32_t vcode) {
  uint32_t best = 0;
  for (int i = 0; i < 32; i++) {
    const int64_t need = clamp64(int64_t(cfg.vf_vcode[rail][i]) + fuse_offset, 0, 255);
    if (need <= int64_t(vcode)) best = cfg.vf_ratio[rail][i];
  }
  return best;
}

// A lookup that finds no point gives no code to compare
bool vf_covers(const vfseq_cfg& cfg, int rail, int32_t fuse_offset, uint32_t ratio, uint32_t vcode) {
  return cfg.vf_ratio[rail][31] >= ratio && vf_need(cfg, rail, fuse_offset, ratio) <= vcode;
}

// STATE
void vfseq_model::reset(const model_size& size) {
  size_ = size;
  stat = vfseq_stat();
  stat.ratio.assign(size.cores, 0);
  stat.clk_busy.assign(size.cores, false);
  stat.clk_fault.assign(size.cores, false);
  stat.vcode_ack.assign(size.rails, 0);
  stat.vcode_req.assign(size.rails, 0);
  stat.vcode_safe.assign(size.rails, 0);
  stat.vcode_target.assign(size.rails, 0);
  stat.need.assign(size.rails, 0);
  adopted.assign(size.rails, false);
  adopted_q.assign(size.rails, false);
  regs_pending_q.assign(size.rails, false);
  stat.vmodel.assign(size.rails, 0);
  stat.vmean.assign(size.rails, 0);
  stat.vr_busy.assign(size.rails, false);
  stat.vr_fault.assign(size.rails, false);
  stat.table_pending.assign(size.rails, false);
  vmodel.assign(size.rails, 0);
  vmean_pub.assign(size.rails, 0);
  need_lo.assign(size.rails, 0);
  need_hi.assign(size.rails, 255);
  tick_target.assign(size.cores, 0);
  prev_target.assign(size.cores, 0);
  targets_stamp = 0;
  ready = 0;
  boot_done_known = true;
  events_known = true;
  evt_vr_timeout = evt_clk_timeout = evt_unexpected = false;
  evt_vr_ack.assign(size.rails, false);
  evt_clk_ack.assign(size.cores, false);
  safe_rail.assign(size.rails, 0);
  safe_held_.assign(size.rails, 0);
  alt_table_ = vfseq_cfg();
  alt_offset_.assign(size.rails, 0);
  adopt_from_.assign(size.rails, -1);
  adopt_unsure_.assign(size.rails, 0);
  adopt_m_.assign(size.rails, 0);
  adopt_vs_.assign(size.rails, 0);
  pending_prev_.assign(size.rails, false);
  pending_edge_.assign(size.rails, 0);
  valid.assign(size.rails, 0);
  slew_prev_ = 0;
  spacing_prev_ = 0;
  step_prev_ = 0;

  core_.assign(size.cores, core_port());
  rail_.assign(size.rails, rail_port());
  vm_.assign(size.rails, 0);
  vmean_sum_.assign(size.rails, 0);
  vmean_count_.assign(size.rails, 0);
  vmodel_tick_.assign(size.rails, 0);
  snsif_need_hi_prev_.clear();
  snsif_need_hi_cur_.clear();
  agb_offset_.assign(size.rails, 0);
  agb_offset_before_.assign(size.rails, 0);
  agb_offset_change_.assign(size.rails, 0);
  last_increase_.assign(size.rails, -(int64_t(1) << 20));
  offset_.assign(size.rails, 0);
  table_ = vfseq_cfg();
  need_hist_lo_.assign(size.rails, std::vector<uint32_t>());
  need_hist_hi_.assign(size.rails, std::vector<uint32_t>());
  droop_prev_.assign(size.rails, false);
  alert_hold.assign(size.rails, 0);
  alert_prev_.assign(size.rails, 0);
  droop_known_prev_.assign(size.rails, true);
  quiet_.assign(size.rails, 0);
  work_.assign(size.rails, 0);
  step_bound_.assign(size.cores, 0);
  idle_.assign(size.rails, 0);
  step_reach_.assign(size.rails, 0);
  started_ = false;
  wait_left_ = -1;
  loaded_ = false;
  cycles_ = 0;
  last_tick_ = 0;
  ready_at_ = -1;
  boot_at_ = -1;
  target_change_ = 0;
  events_.clear();
}

void vfseq_model::start(const config& cfg) {
  started_ = true;
  wait_left_ = int64_t(std::max(cfg.vfseq.vr_timeout, cfg.vfseq.clk_timeout));
}

bool vfseq_model::core_status_known(int core) const {
  return cycles_ - core_[core].last_edge > kStatusWindow;
}
// The fault flag's own cycle around a timeout is not specified, so the rail
// status is undecided for the status window on either side of it.
bool vfseq_model::rail_status_known(int rail) const {
  const rail_port& port = rail_[rail];
  return cycles_ - port.last_edge > kStatusWindow && loaded_ && !port.recover && fault_known(rail);
}
// The busy and requested-code inputs of the intake are the port request of
// the same cycle, so both rail holds are undecided only with the fault flag.
bool vfseq_model::hold_known(int rail) const { return !loaded_ || fault_known(rail); }

// The pending flag is undecided while the model cannot place the adoption
bool vfseq_model::table_known(int rail) const { return rail_status_known(rail) && adopt_from_[rail] < 0; }

// The fault flags rise two cycles after the timeout and fall two (clock) or
// three (regulator) cycles after the acknowledge that ends them (V-F
// Sequencer, Handshakes). Only the fall after a late regulator acknowledge
// is undecided, while the model cannot tell whether a fail-safe move follows.
bool vfseq_model::fault_known(int rail) const { return cycles_ >= rail_[rail].flag_unsure_until; }

bool vfseq_model::clk_fault_known(int core) const {
  (void)core;
  return true;
}

bool vfseq_model::target_known(int rail) const {
  return loaded_ && quiet_[rail] > 64 && cycles_ - target_change_ > 64 && cycles_ - pending_edge_[rail] > 64 &&
         adopt_from_[rail] < 0;
}

// Exposure and the core target as the rail evaluates them
uint32_t vfseq_model::exposure(int c) const {
  const core_port& core = core_[c];
  const int r = size_.rail_of(c);
  if (!core.known) return table_.vf_ratio[r][31];
  return core.open ? std::max(core.ratio, core.req_ratio) : core.ratio;
}

uint32_t vfseq_model::core_target(const config& cfg, int c, const std::vector<uint32_t>& target,
                                  const std::vector<bool>& force) const {
  const int r = size_.rail_of(c);
  const uint32_t lo = table_.vf_ratio[r][0];
  const uint32_t hi = table_.vf_ratio[r][31];
  uint32_t t = target[c];
  const uint32_t fail = std::max(cfg.safe.failsafe_ratio, lo);
  if (force[c] || rail_[r].fault) t = std::min(t, fail);
  return std::min(std::max(t, lo), hi);
}

uint32_t vfseq_model::rail_vt(const config& cfg, int r, const std::vector<uint32_t>& target,
                              const std::vector<bool>& force, uint32_t cap) const {
  uint32_t max_t = 0;
  for (int c = r * size_.cores_per_rail(); c < (r + 1) * size_.cores_per_rail(); c++) {
    max_t = std::max(max_t, std::min(core_target(cfg, c, target, force), cap));
  }
  const int64_t guard = std::max<int64_t>(int64_t(cfg.vfseq.guardband[r]) + agb_offset_[r], 0);
  const int64_t raw = int64_t(vf_need(table_, r, offset_[r], max_t)) + guard;
  return uint32_t(clamp64(raw, cfg.vfseq.vmin, cfg.vfseq.vmax));
}

// Vt under a pending table. The targets are capped at fmax_new(vmax), or at
// lo when no point of the new table needs at most vmax, and Vt is raised to
// need_new(M) only when a point of the new table reaches M.
uint32_t vfseq_model::pending_vt(const config& cfg, int r, const port_in& in, const std::vector<uint32_t>& target,
                                 const std::vector<bool>& force) const {
  const vfseq_cfg& next = committed(r);
  const int32_t offset = in.fuse_vf_offset[r];
  const bool fits = vf_need(next, r, offset, next.vf_ratio[r][0]) <= cfg.vfseq.vmax;
  const uint32_t cap = fits ? std::min(table_.vf_ratio[r][31], vf_fmax(next, r, offset, cfg.vfseq.vmax))
                            : table_.vf_ratio[r][0];
  uint32_t m = 0;
  for (int c = r * size_.cores_per_rail(); c < (r + 1) * size_.cores_per_rail(); c++) m = std::max(m, exposure(c));
  uint32_t vt = rail_vt(cfg, r, target, force, cap);
  if (next.vf_ratio[r][31] >= m) vt = std::max(vt, std::min(vf_need(next, r, offset, m), cfg.vfseq.vmax));
  return vt;
}

// Base floor of the boot and fail-safe codes: the whole guardband at the
// lowest table ratio
uint32_t vfseq_model::boot_floor(const config& cfg, int r, const port_in& in) const {
  const int64_t need_lo = vf_need(table_, r, offset_[r], table_.vf_ratio[r][0]);
  const int64_t guarded = std::min<int64_t>(need_lo + cfg.vfseq.guardband[r] + in.fuse_agb_max[r], cfg.vfseq.vmax);
  return uint32_t(std::max(need_lo, guarded));
}

// Fail-safe floor of a rail held by the supervisor
uint32_t vfseq_model::failsafe_floor(const config& cfg, int r, const port_in& in) const {
  return std::min(std::max(cfg.safe.failsafe_vcode, boot_floor(cfg, r, in)), cfg.vfseq.vmax);
}

// fmax of a rail under the table in use, or under either table while the
// adoption of a pending table is undecided
uint32_t vfseq_model::fmax_either(int r, uint32_t vcode) const {
  uint32_t fmax = vf_fmax(table_, r, offset_[r], vcode);
  if (adopt_from_[r] >= 0) fmax = std::max(fmax, vf_fmax(alt_table_, r, alt_offset_[r], vcode));
  return fmax;
}

// Floor of the rail voltage: the need of the exposures plus the guardband
uint32_t vfseq_model::rail_floor(const config& cfg, int r, uint32_t exposure_max) const {
  const int64_t need_run = vf_need(table_, r, offset_[r], exposure_max);
  const int64_t guarded = std::min<int64_t>(need_run + cfg.vfseq.guardband[r] + agb_offset_[r], cfg.vfseq.vmax);
  return uint32_t(std::max(need_run, guarded));
}

void vfseq_model::cycle(const config& cfg, const port_in& in, const port_out& out,
                        const std::vector<bool>& rail_droop, const std::vector<bool>& droop_known,
                        const std::vector<bool>& force, const std::vector<int32_t>& agb_offset,
                        uint32_t count, checker& check) {
  const int per_rail = size_.cores_per_rail();
  adopted_q = adopted;
  adopted.assign(size_.rails, false);
  vr_timeout_ = cfg.vfseq.vr_timeout;
  clk_timeout_ = cfg.vfseq.clk_timeout;

  // A request may still carry the offset from before a step for a few cycles
  for (int r = 0; r < size_.rails; r++) {
    if (agb_offset[r] != agb_offset_[r]) {
      agb_offset_before_[r] = agb_offset_[r];
      agb_offset_change_[r] = cycles_;
    }
  }
  agb_offset_ = agb_offset;
  const bool enabled = cfg.ctrl.en_block && cfg.ctrl.en_vfseq;
  const bool waiting = wait_left_ > 0;
  for (int r = 0; r < size_.rails; r++) safe_held_[r] = safe_rail[r] == 1 ? safe_held_[r] + 1 : 0;
  evt_vr_timeout = evt_clk_timeout = evt_unexpected = false;
  std::fill(evt_vr_ack.begin(), evt_vr_ack.end(), false);
  std::fill(evt_clk_ack.begin(), evt_clk_ack.end(), false);

  // Events registered two cycles after their cause
  for (auto it = events_.begin(); it != events_.end();) {
    if (it->at == cycles_) {
      evt_vr_timeout |= it->vr_timeout;
      evt_clk_timeout |= it->clk_timeout;
      evt_unexpected |= it->unexpected;
      if (it->unexpected && it->rail >= 0) evt_vr_ack[it->rail] = true;
      if (it->unexpected && it->core >= 0) evt_clk_ack[it->core] = true;
      it = events_.erase(it);
    } else {
      ++it;
    }
  }

  // A rail uses the new table of the cycle after its adoption, which is the
  // table an apply in the adoption cycle committed
  for (int r = 0; r < size_.rails; r++) {
    if (!adopted_q[r]) continue;
    table_.vf_ratio[r] = committed(r).vf_ratio[r];
    table_.vf_vcode[r] = committed(r).vf_vcode[r];
  }

  // Bring-up starts when the wait is over and the unit is enabled, and each
  // rail adopts its new table without conditions
  if (!loaded_ && !waiting && started_ && enabled) {
    loaded_ = true;
    table_ = cfg.vfseq;
    offset_ = in.fuse_vf_offset;
    for (int r = 0; r < size_.rails; r++) {
      adopt(r, in);
      rail_[r].bringup = 1;
      vm_[r] = int64_t(cfg.vfseq.boot_vcode) << 16;
    }
    for (int c = 0; c < size_.cores; c++) core_[c].bringup = true;
  }

  // REGULATOR PORTS
  for (int r = 0; r < size_.rails; r++) {
    rail_port& rail = rail_[r];
    const uint32_t code = out.vr_code[r];
    const bool req = out.vr_req[r];

    // Modelled voltage, from the request and the registered acknowledge
    int64_t vm = vm_[r];
    if (rail.take_q) {
      vm = int64_t(rail.req_code) << 16;
    } else if (req) {
      const int64_t goal = int64_t(code) << 16;
      if (vm < goal) vm = std::min(goal, vm + int64_t(cfg.vfseq.slew_step));
      else if (vm > goal) vm = std::max(goal, vm - int64_t(cfg.vfseq.slew_step));
    }

    if (rail.open) {
      check.expect(check_group::vfseq, "lm_vr_req held", r, 1, req);
      check.expect(check_group::vfseq, "lm_vr_code held", r, rail.req_code, code);
      check.expect(check_group::vfseq, "lm_vr_slew held", r, rail.req_slew, out.vr_slew[r]);
    } else if (rail.drop == 2) {
      check.expect(check_group::vfseq, "lm_vr_req after its acknowledge", r, 1, req);
    } else if (rail.drop == 1) {
      check.expect(check_group::vfseq, "lm_vr_req two cycles after its acknowledge", r, 0, req);
    } else if (req) {
      // New regulator request
      rail.open = true;
      rail.req_code = code;
      rail.req_slew = out.vr_slew[r];
      rail.rise = cycles_;
      rail.timed_out = false;
      rail.last_edge = cycles_;
      check.rule(check_group::vfseq, "lm_vr_req during the wait after reset", r, !waiting);
      check.rule(check_group::vfseq, "lm_vr_req while the unit is disabled", r, enabled);
      check.expect(check_group::vfseq, "lm_vr_slew", r, slew_prev_, out.vr_slew[r]);
      if (loaded_ && rail.recover && adopt_from_[r] < 0) {
        uint32_t m = 0;
        for (int c = r * per_rail; c < (r + 1) * per_rail; c++) m = std::max(m, exposure(c));
        const uint32_t floor = boot_floor(cfg, r, in);
        const uint32_t low = std::max({cfg.safe.failsafe_vcode, vf_need(table_, r, offset_[r], m), floor});
        const uint32_t high = std::max({cfg.safe.failsafe_vcode, rail_floor(cfg, r, m), floor});
        check.rule(check_group::vfseq, "fail-safe regulator code", r, code >= low && code <= high, low, code);
      }
      if (loaded_) {
        uint32_t m = 0;
        bool decrease_open = false;
        for (int c = r * per_rail; c < (r + 1) * per_rail; c++) {
          m = std::max(m, exposure(c));
          // A core whose clock handshake timed out is no longer waited for
          if (core_[c].open && !core_[c].timed_out && core_[c].known && core_[c].req_ratio < core_[c].ratio) {
            decrease_open = true;
          }
        }
        const uint32_t need_run = vf_need(table_, r, offset_[r], m);
        if (rail.bringup == 2) {
          check.expect(check_group::vfseq, indexed("boot request code", r),
                       std::max({cfg.vfseq.boot_vcode, need_run, boot_floor(cfg, r, in)}), code);
        }
        if (rail.known && code < rail.ack_code) {
          // The fail-safe code after a late acknowledge has its own floor
          uint32_t floor = rail.recover ? need_run : rail_floor(cfg, r, m);
          if (!rail.recover && cycles_ - agb_offset_change_[r] < kTargetWindow) {
            const int32_t now = agb_offset_[r];
            agb_offset_[r] = std::min(now, agb_offset_before_[r]);
            floor = rail_floor(cfg, r, m);
            agb_offset_[r] = now;
          }
          if (adopt_from_[r] >= 0) {
            std::swap(table_, alt_table_);
            std::swap(offset_, alt_offset_);
            floor = std::min(floor, rail.recover ? vf_need(table_, r, offset_[r], m) : rail_floor(cfg, r, m));
            std::swap(table_, alt_table_);
            std::swap(offset_, alt_offset_);
          }
          // Vreq follows the supervisor's rail input two cycles later
          if (!rail.recover && safe_held_[r] > 2) floor = std::max(floor, failsafe_floor(cfg, r, in));
          check.rule(check_group::vfseq, "voltage decrease below the rail floor", r, code >= floor, floor, code);
          check.rule(check_group::vfseq, indexed("voltage decrease with a frequency decrease open", r),
                     !decrease_open);
          if (droop_known_prev_[r]) {
            check.rule(check_group::vfseq, indexed("voltage decrease after a droop cycle", r),
                       !droop_prev_[r]);
          }
        }
      }
    }

    if (rail.drop > 0) rail.drop--;
    rail.take_q = false;

    // A timeout counts the acknowledge up to the cycle before, so a late
    // acknowledge in the timeout cycle itself follows the timeout.
    if (rail.open && !rail.timed_out && cycles_ - rail.rise >= cfg.vfseq.vr_timeout) {
      rail.timed_out = true;
      rail.fault = true;
      rail.fault_edge = cycles_;
      rail.fault_flag.at(cycles_ + 2, true);
      events_.push_back({cycles_ + 1, true, false, false, -1, -1});
    }
    if (in.vr_ack[r]) {
      if (rail.open && !waiting) {
        rail.open = false;
        rail.known = true;
        rail.ack_code = rail.req_code;
        rail.take_q = true;
        rail.drop = 2;
        rail.last_edge = cycles_;
        if (rail.bringup == 2) {
          rail.bringup = 3;
          boot_at_ = int64_t(cycles_);
        }
        if (!rail.valid_seen) {
          rail.valid_seen = true;
          rail.valid_at = cycles_;
        }
        // A late acknowledge keeps the fault until the fail-safe code that
        // follows it is acknowledged, or clears it when no move is needed.
        if (rail.timed_out) {
          uint32_t m = 0;
          for (int c = r * per_rail; c < (r + 1) * per_rail; c++) m = std::max(m, exposure(c));
          const uint32_t floor = boot_floor(cfg, r, in);
          const uint32_t low = std::max({cfg.safe.failsafe_vcode, vf_need(table_, r, offset_[r], m), floor});
          const uint32_t high = std::max({cfg.safe.failsafe_vcode, rail_floor(cfg, r, m), floor});
          rail.recover = rail.ack_code != low && rail.ack_code != high;
          rail.recover_at = cycles_;
          // With the fail-safe code known, a late acknowledge at that code
          // ends the fault. Otherwise the model cannot tell whether a move
          // follows, and the flag is undecided until the move or the end of
          // the phase wait.
          if (low != high) rail.flag_unsure_until = cycles_ + kRecoverWindow + 3;
          if (!rail.recover) {
            rail.fault = false;
            rail.fault_edge = cycles_;
            rail.fault_flag.at(cycles_ + 3, false);
          }
        } else if (rail.recover) {
          rail.recover = false;
          rail.fault = false;
          rail.fault_edge = cycles_;
          rail.fault_flag.at(cycles_ + 3, false);
          rail.flag_unsure_until = std::min(rail.flag_unsure_until, cycles_ + 3);
        }
      } else if (rail.open && waiting) {
        rail.open = false;
      } else if (!waiting) {
        events_.push_back({cycles_ + 2, false, false, true, r, -1});
      }
    }
    if (rail.recover && !rail.open && cycles_ - rail.recover_at > kRecoverWindow) {
      rail.recover = false;
      rail.fault = false;
      rail.fault_edge = cycles_;
      rail.fault_flag.at(rail.recover_at + 3, false);
    }

    vm_[r] = vm;
    if (rail.take_q || rail.open) rail.last_edge = std::max(rail.last_edge, cycles_);
  }

  // CLOCK-GENERATOR PORTS
  bool all_stepped = loaded_;
  for (int c = 0; c < size_.cores; c++) {
    const int r = size_.rail_of(c);
    core_port& core = core_[c];
    const uint32_t ratio = out.clk_ratio[c];
    const bool req = out.clk_req[c];
    if (core.open) {
      check.expect(check_group::vfseq, "lm_clk_req held", c, 1, req);
      check.expect(check_group::vfseq, "lm_clk_ratio held", c, core.req_ratio, ratio);
    } else if (core.drop == 2) {
      check.expect(check_group::vfseq, "lm_clk_req after its acknowledge", c, 1, req);
    } else if (core.drop == 1) {
      check.expect(check_group::vfseq, "lm_clk_req two cycles after its acknowledge", c, 0, req);
    } else if (req) {
      core.open = true;
      core.req_ratio = ratio;
      core.rise = cycles_;
      core.timed_out = false;
      core.last_edge = cycles_;
      check.rule(check_group::vfseq, "lm_clk_req during the wait after reset", c, !waiting);
      const uint32_t fail = loaded_ ? std::max(cfg.safe.failsafe_ratio, table_.vf_ratio[r][0]) : 0;
      check.rule(check_group::vfseq, "request to a core in clock fault", c, !core.fault || core.recover);
      if (core.recover && adopt_from_[r] < 0) {
        check.expect(check_group::vfseq, "fail-safe ratio after a late acknowledge", c, fail, ratio);
      } else if (loaded_ && core.bringup) {
        check.expect(check_group::vfseq, "bring-up ratio", c, table_.vf_ratio[r][0], ratio);
      } else {
        check.rule(check_group::vfseq, "lm_clk_req while the unit is disabled", c, enabled);
      }
      if (core.known && ratio > core.ratio && loaded_) {
        const uint32_t fmax = fmax_either(r, stat.vcode_safe[r]);
        check.rule(check_group::vfseq, indexed("frequency increase above fmax(safe voltage)", c),
                   rail_[r].known && ratio <= fmax, fmax, ratio);
        if (droop_known_prev_[r]) {
          check.rule(check_group::vfseq, "frequency increase after a droop cycle", c, !droop_prev_[r]);
        }
        if (alert_prev_[r] != 2) {
          check.rule(check_group::vfseq, "frequency increase after an alert hold cycle", c, alert_prev_[r] == 0);
        }
        check.rule(check_group::vfseq, "frequency increase during a regulator fault", c, !rail_[r].fault);
        check.rule(check_group::vfseq, indexed("frequency increase with the regulator request open", c),
                   !rail_[r].open);
        uint32_t bound = std::max(step_bound_[c], core_target(cfg, c, tick_target, force));
        if (cycles_ - last_tick_ < kTargetWindow) bound = std::max(bound, core_target(cfg, c, prev_target, force));
        if (adopt_from_[r] >= 0) bound = std::max(bound, alt_table_.vf_ratio[r][31]);
        check.rule(check_group::vfseq, "frequency increase above the core target", c, ratio <= bound,
                   bound, ratio);
        uint32_t need = vf_need(table_, r, offset_[r], ratio);
        if (adopt_from_[r] >= 0) need = std::min(need, vf_need(alt_table_, r, alt_offset_[r], ratio));
        check.rule(check_group::vfseq, indexed("frequency increase before the thresholds cover it", c),
                   snsif_need_hi_prev_.empty() || snsif_need_hi_prev_[r] >= need, need,
                   snsif_need_hi_prev_.empty() ? 0 : snsif_need_hi_prev_[r]);

        // Staggered increases: spacing on the rail and the largest step
        // with the fields as configured in the cycle before the rise
        if (spacing_prev_ > 0) {
          const int64_t since = int64_t(cycles_) - last_increase_[r];
          check.rule(check_group::vfseq, indexed("frequency increase closer than incr_spacing", c),
                     since >= int64_t(spacing_prev_), spacing_prev_, uint64_t(since));
        }
        if (step_prev_ > 0) {
          check.rule(check_group::vfseq, indexed("frequency increase larger than incr_step", c),
                     ratio - core.ratio <= step_prev_, step_prev_, ratio - core.ratio);
        }
        last_increase_[r] = int64_t(cycles_);
      }
    }
    if (core.drop > 0) core.drop--;
    bool timeout_now = false;
    if (core.open && !core.timed_out && cycles_ - core.rise >= cfg.vfseq.clk_timeout) {
      core.timed_out = true;
      core.fault = true;
      core.fault_edge = int64_t(cycles_);
      if (core.bringup) core.bringup = false;
      events_.push_back({cycles_ + 1, false, true, false, -1, -1});
      timeout_now = true;
    }
    if (in.clk_ack[c]) {
      if (core.open && !waiting) {
        core.open = false;
        core.known = true;
        core.ratio = core.req_ratio;
        core.drop = 2;
        core.last_edge = cycles_;
        if (core.bringup) core.bringup = false;
        const uint32_t fail = loaded_ ? std::max(cfg.safe.failsafe_ratio, table_.vf_ratio[r][0]) : 0;
        if (core.timed_out && core.ratio > fail) {
          core.recover = true;
          if (timeout_now) core.fault_flag.at(cycles_ + 2, true);
        } else {
          if (core.fault) core.fault_edge = int64_t(cycles_);
          // A late acknowledge in the timeout cycle at or below F[r] leaves
          // the flag low
          if (core.fault && !timeout_now) core.fault_flag.at(cycles_ + 2, false);
          core.recover = false;
          core.fault = false;
        }
        timeout_now = false;
      } else if (core.open && waiting) {
        core.open = false;
      } else if (!waiting) {
        events_.push_back({cycles_ + 2, false, false, true, -1, c});
      }
    }
    if (timeout_now) core.fault_flag.at(cycles_ + 2, true);
    if (loaded_ && (core.bringup || !core.known) && !core.fault) all_stepped = false;
  }

  // Bring-up steps seen from the ports
  if (loaded_) {
    for (int r = 0; r < size_.rails; r++) {
      rail_port& rail = rail_[r];
      if (rail.bringup == 1) {
        bool done = true;
        for (int c = r * per_rail; c < (r + 1) * per_rail; c++) {
          if (core_[c].bringup && !core_[c].fault) done = false;
          if (!core_[c].known && !core_[c].fault) done = false;
        }
        if (done) rail.bringup = 2;
      }
    }
  }
  if (ready == 0 && all_stepped) {
    ready = 2;
    ready_at_ = int64_t(cycles_);
  }
  if (ready == 2 && int64_t(cycles_) - ready_at_ >= kReadyWindow) ready = 1;
  bool booted = loaded_;
  for (int r = 0; r < size_.rails; r++) booted = booted && rail_[r].bringup == 3;
  stat.boot_done = booted;
  boot_done_known = !(boot_at_ >= 0 && int64_t(cycles_) - boot_at_ < kReadyWindow);

  adopt_tables(cfg, in);

  // Safe voltage and status seen from the ports
  for (int r = 0; r < size_.rails; r++) {
    const rail_port& rail = rail_[r];
    uint32_t safe = rail.known ? rail.ack_code : 0;
    if (rail.open && rail.known) safe = std::min(safe, rail.req_code);
    stat.vcode_safe[r] = safe;
    stat.vcode_ack[r] = rail.known ? rail.ack_code : 0;
    stat.vcode_req[r] = rail.req_code;
    stat.vr_busy[r] = rail.open;
    rail_[r].fault_flag.advance(cycles_);
    stat.vr_fault[r] = rail_[r].fault_flag.value;
  }
  for (int c = 0; c < size_.cores; c++) {
    stat.ratio[c] = core_[c].known ? core_[c].ratio : 0;
    stat.clk_busy[c] = core_[c].open;
    core_[c].fault_flag.advance(cycles_);
    stat.clk_fault[c] = core_[c].fault_flag.value;
  }

  // SAFETY INVARIANT
  if (loaded_) {
    for (int c = 0; c < size_.cores; c++) {
      const int r = size_.rail_of(c);
      if (!rail_[r].known || !core_[c].known) continue;
      const uint32_t fmax = fmax_either(r, stat.vcode_safe[r]);
      check.rule(check_group::vfseq, indexed("core exposure above fmax(safe voltage)", c),
                 exposure(c) <= fmax, fmax, exposure(c));
    }
  }

  // Need range seen by the sensor thresholds
  for (int r = 0; r < size_.rails; r++) {
    bool open = rail_[r].open;
    for (int c = r * per_rail; c < (r + 1) * per_rail; c++) open = open || core_[c].open;
    idle_[r] = open ? 0 : idle_[r] + 1;
    step_reach_[r] = std::max<uint32_t>(step_reach_[r], cfg.vfseq.incr_step != 0 ? cfg.vfseq.incr_step : 255);
  }
  for (int r = 0; r < size_.rails; r++) {
    uint32_t lo = 0, hi = 255;
    if (loaded_) {
      uint32_t m = 0, desired = 0;
      for (int c = r * per_rail; c < (r + 1) * per_rail; c++) {
        m = std::max(m, exposure(c));
        const uint32_t fmax = vf_fmax(table_, r, offset_[r], stat.vcode_safe[r]);
        // A step keeps the targets it latched at its boundary. A queue held
        // by a droop or by the need is abandoned when the targets change, so
        // older targets stay in use only while handshakes follow each other
        // within incr_spacing and two cycles per queued core. A step ratio
        // is at most the largest incr_step since reset above the ratio.
        uint32_t t = core_target(cfg, c, tick_target, force);
        if (idle_[r] > kTargetWindow + cfg.vfseq.incr_spacing + 2 * uint64_t(per_rail)) step_bound_[c] = t;
        step_bound_[c] = std::max(step_bound_[c], t);
        if (cycles_ - last_tick_ < kTargetWindow) t = std::max(t, core_target(cfg, c, prev_target, force));
        t = std::max(t, step_bound_[c]);
        t = std::min(t, std::min<uint32_t>(core_[c].ratio + step_reach_[r], 255));
        if (!core_[c].open && core_[c].known) desired = std::max(desired, std::min(t, fmax));
      }
      // No increase queue is computed while a regulator request is open,
      // and the lag of the need after a queue ends is in the history below.
      if (rail_[r].open) desired = 0;
      lo = vf_need(table_, r, offset_[r], m);
      hi = vf_need(table_, r, offset_[r], std::max(m, desired));
      if (pending(r, in)) {
        lo = 0;
        hi = 255;
      }
    }
    auto& hist_lo = need_hist_lo_[r];
    auto& hist_hi = need_hist_hi_[r];
    hist_lo.push_back(lo);
    hist_hi.push_back(hi);
    if (hist_lo.size() > size_t(kNeedLag)) {
      hist_lo.erase(hist_lo.begin());
      hist_hi.erase(hist_hi.begin());
    }
    need_lo[r] = *std::min_element(hist_lo.begin(), hist_lo.end());
    need_hi[r] = *std::max_element(hist_hi.begin(), hist_hi.end());
    if (!loaded_ && !started_) {
      need_lo[r] = 0;
      need_hi[r] = 0;
    }
    stat.need[r] = need_lo[r];
    // The register file's flag reaches the status one cycle later, and the
    // rail adopted in the last cycle no longer shows it
    stat.table_pending[r] = loaded_ && ((regs_pending_q[r] && (*regs_pending_)[r] && !adopted_q[r]) ||
                                        in.fuse_vf_offset[r] != offset_[r]);
    regs_pending_q[r] = (*regs_pending_)[r];
    const bool pending_now = pending(r, in);
    if (pending_now != pending_prev_[r]) pending_edge_[r] = cycles_;
    pending_prev_[r] = pending_now;
    if (loaded_) {
      stat.vcode_target[r] =
          pending_now ? pending_vt(cfg, r, in, tick_target, force) : rail_vt(cfg, r, tick_target, force);
    }
  }

  // SETTLED STATE
  // A rail that has work by the specification's definition and stays quiet
  // (no handshake, no droop) for a whole threshold refresh pass and more
  // has stalled. A cycle whose droop flag the model cannot decide is not
  // quiet, because a rail with increases queued raises its need and so its
  // thresholds, and may then wait in level-1 droop for as long as the load
  // holds it there.
  const uint64_t settle = 6 * uint64_t(size_.cores) + 120 + cfg.vfseq.incr_spacing;
  for (int r = 0; r < size_.rails; r++) {
    bool busy = rail_[r].open || rail_[r].fault || rail_droop[r] || !droop_known[r];
    for (int c = r * per_rail; c < (r + 1) * per_rail; c++) busy = busy || core_[c].open || core_[c].fault;
    quiet_[r] = busy ? 0 : quiet_[r] + 1;
    if (!loaded_ || !enabled || rail_[r].bringup != 3 || stat.table_pending[r] || !rail_[r].known) {
      work_[r] = 0;
      continue;
    }
    uint32_t m = 0;
    for (int c = r * per_rail; c < (r + 1) * per_rail; c++) m = std::max(m, exposure(c));
    if (safe_rail[r] == 2 || (safe_rail[r] == 1 && safe_held_[r] < 3)) {
      work_[r] = 0;
      continue;
    }
    const uint32_t vt = rail_vt(cfg, r, tick_target, force);
    uint32_t vreq = std::max(vt, rail_floor(cfg, r, m));
    if (safe_held_[r] > 2) vreq = std::max(vreq, failsafe_floor(cfg, r, in));
    const uint32_t fmax = vf_fmax(table_, r, offset_[r], rail_[r].ack_code);
    // A rail under the alert hold has no increase to make
    const bool held = alert_hold[r] != 0 || alert_prev_[r] != 0;
    int core_work = -1;
    for (int c = r * per_rail; c < (r + 1) * per_rail && core_work < 0; c++) {
      const uint32_t t = core_target(cfg, c, tick_target, force);
      if (t < core_[c].ratio || (!held && std::min(t, fmax) > core_[c].ratio)) core_work = c;
    }
    // New targets at a tick end a wait for the need or the droop, and the
    // rail starts its step over, so the count starts again.
    bool retarget = false;
    if (cycles_ == target_change_) {
      for (int c = r * per_rail; c < (r + 1) * per_rail; c++) retarget = retarget || tick_target[c] != prev_target[c];
    }
    const bool work = core_work >= 0 || vreq != rail_[r].ack_code;
    work_[r] = work && !retarget ? work_[r] + 1 : 0;
    if (quiet_[r] >= settle && work_[r] >= settle) {
      if (vreq != rail_[r].ack_code) {
        check.expect(check_group::vfseq, "stalled rail, regulator code", r, vreq, rail_[r].ack_code);
      } else {
        const uint32_t t = core_target(cfg, core_work, tick_target, force);
        check.expect(check_group::vfseq, "stalled rail, core ratio", core_work, std::min(t, fmax),
                     core_[core_work].ratio);
      }
      work_[r] = 0;
    }
  }

  // Interval mean of the modelled voltage
  const uint32_t spacing = std::max<uint32_t>(cfg.vfseq.vmean_spacing, 1);
  const uint32_t samples = 1u << cfg.vfseq.vmean_log2;
  for (int r = 0; r < size_.rails; r++) {
    if (count % spacing == 0 && vmean_count_[r] < samples) {
      vmean_sum_[r] += vmodel[r];
      vmean_count_[r]++;
    }
  }

  droop_prev_ = rail_droop;
  droop_known_prev_ = droop_known;
  alert_prev_ = alert_hold;
  slew_prev_ = cfg.vfseq.slew;
  spacing_prev_ = cfg.vfseq.incr_spacing;
  step_prev_ = cfg.vfseq.incr_step;
}

// Registered values for the next cycle
void vfseq_model::commit() {
  vmodel_tick_ = vmodel;
  for (int r = 0; r < size_.rails; r++) {
    vmodel[r] = uint32_t(vm_[r] >> 12);
    // The valid bit rises in the cycle after the acknowledge is taken, and it
    // is taken from the input register, so two cycles after it is high at the
    // port. Taking it a cycle earlier would leave the admission of the rail's
    // sensors undecided for the rest of the run.
    const rail_port& rail = rail_[r];
    if (!rail.valid_seen) valid[r] = 0;
    else if (cycles_ - rail.valid_at >= 1) valid[r] = 1;
    else valid[r] = 0;
  }
  stat.vmodel = vmodel;
  if (wait_left_ > 0) wait_left_--;
  cycles_++;
}

void vfseq_model::set_snsif_need(const std::vector<uint32_t>& hi) {
  snsif_need_hi_prev_ = snsif_need_hi_cur_;
  snsif_need_hi_cur_ = hi;
}

void vfseq_model::publish_mean(const config& cfg) {
  const uint32_t samples = 1u << cfg.vfseq.vmean_log2;
  for (int r = 0; r < size_.rails; r++) {
    // The tick cycle's own vmodel stands in when too few samples fell in
    // the interval.
    vmean_pub[r] = vmean_count_[r] == samples ? uint32_t(vmean_sum_[r] >> cfg.vfseq.vmean_log2)
                                              : vmodel_tick_[r];
    vmean_sum_[r] = 0;
    vmean_count_[r] = 0;
  }
  stat.vmean = vmean_pub;
}

// TABLE ADOPTION
// A pending table is adopted at a boundary once a point of it reaches the
// exposures and the safe voltage covers its need. The model cannot see the
// boundary, so from the first cycle in which adoption is allowed with the
// rail idle it accepts requests under either table, and it takes the new
// table for certain once the rail has sat idle and adoptable for a while.
void vfseq_model::adopt_tables(const config& cfg, const port_in& in) {
  const int per_rail = size_.cores_per_rail();
  for (int r = 0; r < size_.rails; r++) {
    const vfseq_cfg& next = committed(r);
    const rail_port& rail = rail_[r];
    if (!pending(r, in) || rail.bringup != 3) {
      adopt_from_[r] = -1;
      adopt_unsure_[r] = 0;
      continue;
    }
    bool idle = rail.known && !rail.open && !rail.fault;
    uint32_t m = 0;
    for (int c = r * per_rail; c < (r + 1) * per_rail; c++) {
      m = std::max(m, exposure(c));
      if (core_[c].open && !core_[c].timed_out) idle = false;
    }
    const bool covered = vf_covers(next, r, in.fuse_vf_offset[r], m, rail.ack_code);
    const uint32_t need_lo = vf_need(next, r, in.fuse_vf_offset[r], next.vf_ratio[r][0]);
    const bool enabled = cfg.ctrl.en_block && cfg.ctrl.en_vfseq;
    // The tick's targets are taken in the cycle after it, so T + 17 is 16
    // cycles after the take. A tick cycle allows no adoption.
    const bool allowed = enabled && idle && covered && need_lo <= cfg.vfseq.vmax && !tick &&
                         cycles_ - last_tick_ >= kAdoptAfterTick;

    // The bound holds while adoption stays allowed with M, Vs and the
    // targets unchanged. A droop the model cannot rule out may hold the
    // rail in a wait, which does not allow adoption, so it restarts the
    // count as well.
    const bool steady = m == adopt_m_[r] && rail.ack_code == adopt_vs_[r] && cycles_ != target_change_ &&
                        droop_known_prev_[r] && !droop_prev_[r];
    adopt_m_[r] = m;
    adopt_vs_[r] = rail.ack_code;
    if (allowed && adopt_from_[r] < 0) {
      adopt_from_[r] = int64_t(cycles_);
      adopt_unsure_[r] = 0;
      if (alt_table_.vf_ratio.empty()) alt_table_ = table_;
      alt_table_.vf_ratio[r] = next.vf_ratio[r];
      alt_table_.vf_vcode[r] = next.vf_vcode[r];
      alt_offset_[r] = in.fuse_vf_offset[r];
    }
    if (adopt_from_[r] < 0) continue;
    if (next.vf_ratio[r] != alt_table_.vf_ratio[r] || next.vf_vcode[r] != alt_table_.vf_vcode[r] ||
        in.fuse_vf_offset[r] != alt_offset_[r]) {
      adopt_from_[r] = -1;
      continue;
    }
    adopt_unsure_[r] = allowed ? (steady ? adopt_unsure_[r] + 1 : 1) : 0;
    if (adopt_unsure_[r] >= kAdoptSettle) adopt(r, in);
  }
}

// The sequencer's new table: the shadow words of a rail that lm_regs holds
// pending, else the active copy with the current fused offset
const vfseq_cfg& vfseq_model::committed(int rail) const {
  if (!active_table_) return table_;
  return (*regs_pending_)[rail] ? *shadow_table_ : *active_table_;
}

// lm_regs copies an adopted table a cycle after the adoption, and the
// sequencer holds the rail adopted in that cycle.
bool vfseq_model::pending(int rail, const port_in& in) const {
  if (!loaded_) return false;
  return (regs_pending_ && (*regs_pending_)[rail] && !adopted_q[rail]) || in.fuse_vf_offset[rail] != offset_[rail];
}

void vfseq_model::set_tables(const vfseq_cfg& shadow, const vfseq_cfg& active, const std::vector<bool>& pending) {
  shadow_table_ = &shadow;
  active_table_ = &active;
  regs_pending_ = &pending;
}

// Take the new table for certain. lm_regs copies it in the same cycle.
void vfseq_model::adopt(int rail, const port_in& in) {
  const vfseq_cfg& next = committed(rail);
  table_.vf_ratio[rail] = next.vf_ratio[rail];
  table_.vf_vcode[rail] = next.vf_vcode[rail];
  offset_[rail] = in.fuse_vf_offset[rail];
  adopt_from_[rail] = -1;
  adopt_unsure_[rail] = 0;
  adopted[rail] = true;
}

void vfseq_model::take_targets(const config& cfg, const alloc_pub& alloc, uint64_t stamp) {
  last_tick_ = cycles_;
  if (!(cfg.ctrl.en_block && cfg.ctrl.en_vfseq && cfg.ctrl.en_alloc)) return;
  if (alloc.target != tick_target) target_change_ = cycles_;
  prev_target = tick_target;
  tick_target = alloc.target;
  targets_stamp = stamp;
}

}  // namespace lm
