// Fast path model: sensor intake, droop state and output stage, cycle by cycle.
#include <algorithm>

#include "lm_model_impl.h"

namespace lm {

namespace {
constexpr int kVisitSpacing = 6;
constexpr int kVisitSample = 5;
constexpr int kVisitWrite = 11;
}  // namespace

void fast_model::reset(const model_size& size) {
  size_ = size;
  snsif = snsif_stat();
  snsif.bad.assign(size.cores, false);
  snsif.warm.assign(size.cores, false);
  snsif.blind.assign(size.rails, true);
  snsif.baseline.assign(size.cores, 0);
  droop = droop_stat();
  droop.l1_events.assign(size.rails, 0);
  droop.l2_events.assign(size.rails, 0);
  droop.stretch_cycles.assign(size.rails, 0);
  droop.rail_droop.assign(size.rails, false);
  snsif_ready = false;
  snsif_need_lo.assign(size.rails, 0);
  snsif_need_hi.assign(size.rails, 0);

  stretch_q.assign(size.cores, true);
  throttle_q.assign(size.cores, 7);
  rail_droop_q.assign(size.rails, false);
  core_known.assign(size.cores, true);
  rail_known.assign(size.rails, true);
  counters_known.assign(size.rails, true);
  prot = 1;
  untracked = false;

  sensor_.assign(size.cores, sensor_state());
  code_q_.assign(size.cores, 0);
  code_prev_.assign(size.cores, 0);
  set_s1_.assign(size.cores, flag2());
  hold_s1_.assign(size.cores, flag2());
  rail_set_s1_.assign(size.rails, flag2());
  rail_hold_s1_.assign(size.rails, flag2());
  core_.assign(size.cores, core_state());
  alert_level.assign(size.rails, 0);
  droop_en_prev_ = false;
  cands_.assign(size.cores, std::vector<core_cand>());
  rail_level_.assign(size.rails, 0);
  any_q_.assign(size.rails, 0);
  any_prev_.assign(size.rails, 0);
  agb_stretch_q.assign(size.rails, false);
  agb_mitig_q.assign(size.rails, false);
  agb_known.assign(size.rails, true);
  agb_timeout_q.assign(size.rails, false);
  agb_need_droop_q.assign(size.rails, false);
  frozen_q_.assign(size.rails, false);
  frozen_maybe_q_.assign(size.rails, false);
  agb_timeout_known.assign(size.rails, true);
  freeze_count_.assign(size.rails, 0);
  freeze_count_hi_.assign(size.rails, 0);
  vnet_count_.assign(size.rails, 0);
  vnet_count_hi_.assign(size.rails, 0);
  held_q_.assign(size.rails, rail_hold{});
  rail_level_before_.assign(size.rails, 0);
  level_unknown_before_.assign(size.rails, 0);
  level_known_.assign(size.rails, 3);
  baseline_known.assign(size.cores, true);
  state_known.assign(size.cores, true);
  blind_known.assign(size.rails, true);
  blind_unsure = false;
  active_prev_hi_.assign(size.rails, 0);
  active_prev_.assign(size.rails, 0);
  stretch_no_prot.assign(size.cores, false);
  level_unknown.assign(size.cores, false);
  level_unknown_q.assign(size.cores, false);
  throttle_no_prot.assign(size.cores, 0);
  prot_q_ = 1;
  quiet_.assign(size.cores, 0);
  visits_.clear();
  window_ = 0;
  intake_was_en_ = false;
  schedule_ = 0;
  vote_prev_ = 0;
  need_q1_lo_.assign(size.rails, 0);
  need_q1_hi_.assign(size.rails, 0);
  own_est_.assign(size.cores, 0);
  own_valid_.assign(size.cores, false);
  own_pass_age_ = -1;
  meter_tick_ = false;
  meter_power_.assign(size.cores, 0);
  meter_vmean_.assign(size.rails, 0);
}

void fast_model::set_meter(bool tick, const std::vector<uint32_t>& core_power, const std::vector<uint32_t>& vmean) {
  meter_tick_ = tick;
  meter_power_ = core_power;
  meter_vmean_ = vmean;
}

// Reciprocal table of the own drop, 2^18 over the middle code of each entry
// of four voltage codes, held flat below 64 codes
uint32_t fast_model::own_estimate(uint32_t power, uint32_t vmean, uint32_t gain) {
  const uint32_t index = std::max<uint32_t>((vmean >> 6) & 63, 16);
  const uint64_t q = ((uint64_t(1) << 18) / (2 * index + 1) + 1) / 2;
  const uint64_t x = (uint64_t(power) * q) >> 12;
  return uint32_t(std::min<uint64_t>((x * gain + (1u << 15)) >> 16, 255));
}

uint32_t fast_model::own_drop(const config& cfg, int core) const {
  return own_valid_[core] ? own_est_[core] : cfg.snsif.own_worst[core / size_.cores_per_rail()];
}

bool fast_model::admitted(const config& cfg, int s) const {
  return intake_en_ && !cfg.snsif.sensor_off[s] && (*valid_)[s / size_.cores_per_rail()] == 1;
}

bool fast_model::enabled(const config& cfg, int s) const { return admitted(cfg, s) && !sensor_[s].bad; }

// Threshold from a baseline and the offset of its reference and margin
uint32_t fast_model::threshold(int64_t base, int64_t offset) const {
  const int64_t value = (base + offset) >> 8;
  return uint32_t(clamp64(value, 0, int64_t(1) << size_.sensor_w));
}

// Next droop state of one core from its set and hold bits (own or rail)
fast_model::core_state fast_model::step_core(const config& cfg, const core_state& now, uint8_t set, uint8_t hold,
                                             bool droop_en, uint32_t alert) const {
  // The alert level is a ramp target of its own, so the ramp keeps running
  // with the droop levels off. The first cycle with them off loads the ramp
  // with the alert level, which drops a droop level at once.
  core_state next;
  next.thr = now.thr;
  next.dwell = now.dwell;
  uint8_t lv = 0;
  if (droop_en) {
    for (int l = 0; l < 2; l++) {
      if ((set >> l & 1) || ((now.lv >> l & 1) && (hold >> l & 1))) lv |= 1 << l;
    }
    const bool deep = lv >> 1 & 1;
    if (!now.str) {
      next.str = deep;
      next.left = deep ? (cfg.droop.stretch_hold > 0 ? cfg.droop.stretch_hold - 1 : 0) : 0;
    } else {
      next.str = deep || now.left != 0;
      next.left = now.left > 0 ? now.left - 1 : 0;
    }
  }
  next.lv = lv;
  const uint32_t target = std::max({(lv & 1) ? cfg.droop.throttle_l1 : 0u, (lv & 2) ? cfg.droop.throttle_l2 : 0u,
                                    alert});
  const bool rise = (lv & ~now.lv) != 0;
  if (!droop_en && droop_en_prev_) {
    next.thr = alert;
    next.dwell = 0;
  } else if (target >= now.thr || rise) {
    next.thr = std::max(target, now.thr);
    next.dwell = 0;
  } else if (now.dwell + 1 >= cfg.droop.ramp_dwell) {
    next.thr = now.thr - 1;
    next.dwell = 0;
  } else {
    next.dwell = now.dwell + 1;
  }
  return next;
}

bool fast_model::observe(int core, bool stretch, uint32_t throttle, bool throttle_seen) {
  std::vector<core_cand> kept;
  for (const core_cand& cand : cands_[core]) {
    if (cand.stretch == stretch && (!throttle_seen || cand.throttle == throttle)) kept.push_back(cand);
  }
  if (kept.empty()) {
    cands_[core].clear();
    quiet_[core] = 0;
    return false;
  }
  if (kept.size() == 1) {
    core_[core] = kept[0].state;
    cands_[core].clear();
    core_known[core] = true;
    stretch_q[core] = stretch;
    stretch_no_prot[core] = stretch;
    throttle_q[core] = kept[0].throttle;
    throttle_no_prot[core] = kept[0].throttle;
    return true;
  }
  cands_[core] = kept;
  return true;
}

void fast_model::cycle(const config& cfg, const port_in& in, const std::vector<uint32_t>& vmodel,
                       const std::vector<uint32_t>& need_lo, const std::vector<uint32_t>& need_hi,
                       const std::vector<uint32_t>& rail_curr, const std::vector<uint32_t>& therm_level,
                       int vfseq_ready, const std::vector<int>& valid, const std::vector<bool>& bad_clr,
                       const std::vector<rail_hold>& hold_cause) {
  const int n = size_.cores;
  valid_ = &valid;
  const int per_rail = size_.cores_per_rail();
  const int sensor_w = size_.sensor_w;
  intake_en_ = cfg.ctrl.en_block && cfg.ctrl.en_droop;
  const bool droop_en = intake_en_;

  // A rail becoming valid in a cycle the model cannot pin down while the
  // intake runs leaves its sensors' admission undecided for good.
  for (int r = 0; r < size_.rails; r++) {
    if (intake_en_ && valid[r] == 2) untracked = true;
  }

  auto in_range = [&](uint32_t code) { return code >= cfg.snsif.range_lo && code <= cfg.snsif.range_hi; };
  std::vector<bool> en(n);
  for (int s = 0; s < n; s++) en[s] = enabled(cfg, s);

  // OUTPUT STAGE AND DROOP STATE
  // Next state from the flags registered at edge 1, as they stand this cycle
  std::vector<core_state> next_core(core_);
  std::vector<uint8_t> next_any(size_.rails, 0);
  std::vector<bool> next_agb(size_.rails, false), next_mitig(size_.rails, false);
  std::vector<uint8_t> next_rail_level(size_.rails, 0);
  std::vector<bool> core_unknown(n, false), rail_unknown(size_.rails, false);
  std::vector<uint8_t> rail_level_unknown(size_.rails, 0);
  for (int r = 0; r < size_.rails; r++) {
    uint8_t level = 0;
    for (int l = 0; l < 2; l++) {
      const bool set = rail_set_s1_[r].val >> l & 1;
      const bool hold = rail_hold_s1_[r].val >> l & 1;
      const bool now = rail_level_[r] >> l & 1;
      if (droop_en && (set || (now && hold))) level |= 1 << l;
    }
    next_rail_level[r] = level;
    rail_level_unknown[r] = uint8_t(rail_set_s1_[r].unk | rail_hold_s1_[r].unk);
    rail_unknown[r] = rail_level_unknown[r] != 0;
  }
  // A core keeps every droop state its undecided flags allow, unless it has
  // lost track and waits for a quiet spell
  std::vector<bool> resolved(n, false);
  std::vector<core_cand> resolved_out(n);
  for (int c = 0; c < n; c++) {
    const int r = c / per_rail;
    core_state& next = next_core[c];
    const core_state& now = core_[c];
    uint8_t set_val = 0, set_unk = 0, hold_val = 0, hold_unk = 0;
    for (int l = 0; l < 2; l++) {
      const bool set = (set_s1_[c].val >> l & 1) || (rail_set_s1_[r].val >> l & 1);
      const bool hold = (hold_s1_[c].val >> l & 1) || (rail_hold_s1_[r].val >> l & 1);
      if (set) set_val |= 1 << l;
      else if ((set_s1_[c].unk | rail_set_s1_[r].unk) >> l & 1) set_unk |= 1 << l;
      if (hold) hold_val |= 1 << l;
      else if ((hold_s1_[c].unk | rail_hold_s1_[r].unk) >> l & 1) hold_unk |= 1 << l;
    }
    const bool undecided = (set_unk | hold_unk) != 0;
    next = step_core(cfg, now, set_val, hold_val, droop_en, alert_level[r]);
    core_unknown[c] = undecided;

    const bool track = core_known[c] ? undecided : !cands_[c].empty();
    if (track) {
      std::vector<core_cand> from = cands_[c];
      if (from.empty()) from.push_back(core_cand{now, false, 0});
      const uint8_t unknown = uint8_t(set_unk | hold_unk << 2);
      std::vector<core_cand> out;
      out.reserve(from.size() * (size_t(1) << __builtin_popcount(unknown)));
      for (const core_cand& parent : from) {
        for (uint8_t combo = 0;; combo = uint8_t((combo - unknown) & unknown)) {
          const uint8_t set = set_val | (combo & 3);
          const uint8_t hold = hold_val | (combo >> 2 & 3);
          core_cand cand;
          cand.state = step_core(cfg, parent.state, set, hold, droop_en, alert_level[r]);
          cand.stretch = cand.state.str;
          cand.throttle = std::max(parent.state.thr, therm_level[c]);
          out.push_back(cand);
          if (combo == unknown) break;
        }
      }
      std::sort(out.begin(), out.end(), [](const core_cand& a, const core_cand& b) { return a.key() < b.key(); });
      out.erase(std::unique(out.begin(), out.end()), out.end());
      const bool overflow = out.size() > kMaxCands;
      if (overflow) {
        cands_[c].clear();
        core_known[c] = false;
        quiet_[c] = 0;
      } else if (out.size() == 1) {
        cands_[c].clear();
        core_known[c] = true;
        next = out[0].state;
        resolved[c] = true;
        resolved_out[c] = out[0];
        core_unknown[c] = from.size() > 1;
      } else {
        cands_[c] = out;
        core_known[c] = false;
        next = out[0].state;
        core_unknown[c] = true;
      }
    }
    next_any[r] |= next.lv;
    if (next.str) next_agb[r] = true;
    if (next.str && !now.str) next_mitig[r] = true;
  }

  droop_en_prev_ = droop_en;

  // Outputs registered at this edge
  for (int c = 0; c < n; c++) {
    const uint32_t level = resolved[c] ? resolved_out[c].throttle : std::max(core_[c].thr, therm_level[c]);
    stretch_q[c] = prot != 0 || next_core[c].str;
    throttle_q[c] = prot != 0 ? 7 : level;
    throttle_no_prot[c] = level;
    stretch_no_prot[c] = next_core[c].str;
    level_unknown_q[c] = c < int(level_unknown.size()) && level_unknown[c];
  }
  prot_q_ = prot;

  // Counters, from the registered rail values of this cycle
  for (int r = 0; r < size_.rails; r++) {
    if ((any_q_[r] & 1) && !(any_prev_[r] & 1)) droop.l1_events[r]++;
    if ((any_q_[r] & 2) && !(any_prev_[r] & 2)) droop.l2_events[r]++;
    if (agb_stretch_q[r]) droop.stretch_cycles[r]++;
  }

  // Taint of outputs that depend on a flag the model cannot decide. A rail
  // level is decided by a set flag surely high, by both flags surely low, or
  // when the flags it depends on are decided from a decided level.
  const uint32_t settle = cfg.droop.stretch_hold + 8 * std::max<uint32_t>(cfg.droop.ramp_dwell, 1) + 8;
  for (int r = 0; r < size_.rails; r++) {
    if (rail_unknown[r]) counters_known[r] = false;
    for (int l = 0; l < 2; l++) {
      const bool set_one = rail_set_s1_[r].val >> l & 1;
      const bool set_zero = !set_one && !(rail_set_s1_[r].unk >> l & 1);
      const bool hold_one = rail_hold_s1_[r].val >> l & 1;
      const bool hold_zero = !hold_one && !(rail_hold_s1_[r].unk >> l & 1);
      const bool known = level_known_[r] >> l & 1;
      const bool now = rail_level_[r] >> l & 1;
      bool decided = set_one || (set_zero && hold_zero);
      if (known && set_zero && hold_one) decided = true;
      if (known && now && hold_one) decided = true;
      if (known && !now && set_zero) decided = true;
      if (!droop_en) decided = true;
      if (decided) level_known_[r] |= uint8_t(1 << l);
      else level_known_[r] &= uint8_t(~(1 << l));
    }
    rail_known[r] = level_known_[r] == 3;
  }
  for (int c = 0; c < n; c++) {
    const int r = c / per_rail;
    if (core_unknown[c]) counters_known[r] = false;
    if (resolved[c] || !cands_[c].empty()) continue;
    if (core_unknown[c]) {
      core_known[c] = false;
      quiet_[c] = 0;
    } else if (!core_known[c]) {
      const bool released = (hold_s1_[c].val | rail_hold_s1_[r].val) == 0;
      const bool idle = released && next_core[c].lv == 0 && !next_core[c].str && next_core[c].thr == 0;
      if (idle) {
        if (++quiet_[c] >= settle) core_known[c] = true;
      } else {
        quiet_[c] = 0;
      }
    }
  }

  // Reset protection ends after both ready flags are high; the sequencer
  // flag has a window the specification does not bound, resolved from the
  // outputs by the caller.
  const int both = (snsif_ready == 0 || vfseq_ready == 0) ? 0 : ((snsif_ready == 1 && vfseq_ready == 1) ? 1 : 2);
  if (prot == 1) {
    if (both == 1) prot = 0;
    else if (both == 2) prot = 2;
  } else if (prot == 2) {
    if (both == 1) prot = 0;
  }

  core_ = next_core;
  for (int r = 0; r < size_.rails; r++) {
    rail_level_[r] = next_rail_level[r];
    rail_droop_q[r] = next_rail_level[r] != 0;
    agb_need_droop_q[r] = (next_rail_level[r] & 2) || ((next_rail_level[r] & 1) && !cfg.snsif.l1_ref);
    droop.rail_droop[r] = rail_droop_q[r];
    any_prev_[r] = any_q_[r];
    any_q_[r] = next_any[r];
    agb_stretch_q[r] = next_agb[r];
    agb_mitig_q[r] = next_mitig[r];
    bool decided = !untracked && !rail_unknown[r];
    for (int c = r * per_rail; c < (r + 1) * per_rail; c++) decided = decided && !core_unknown[c] && core_known[c];
    agb_known[r] = decided;
  }

  // SENSOR INTAKE
  // Flags and votes of this cycle's code, registered at edge 1
  // A sensor is counted from its second ACTIVE cycle
  std::vector<flag2> set(n), hold(n);
  for (int s = 0; s < n; s++) {
    const sensor_state& sensor = sensor_[s];
    const uint32_t code = code_q_[s];
    const bool counted = sensor.states == kOnlyActive && sensor.active_prev;
    const bool maybe = (sensor.states & kOnlyActive) && (sensor.active_prev || sensor.active_prev_maybe);
    if (!maybe || !in_range(code)) continue;
    for (int l = 0; l < 2; l++) {
      // Certain below the lower threshold, certain clear at or above the upper
      if (code < sensor.tset_lo[l]) set[s].val |= 1 << l;
      else if (code < sensor.tset_hi[l]) set[s].unk |= 1 << l;
      if (code < sensor.trel_lo[l]) hold[s].val |= 1 << l;
      else if (code < sensor.trel_hi[l]) hold[s].unk |= 1 << l;
    }
    if (!counted) {
      set[s] = flag2{0, uint8_t(set[s].val | set[s].unk)};
      hold[s] = flag2{0, uint8_t(hold[s].val | hold[s].unk)};
    }
  }

  // A level-1 flag on Vnet is masked once its run below the release
  // reaches W, and on a held rail
  const bool l1_vnet = cfg.snsif.l1_ref != 0;
  for (int s = 0; s < n; s++) {
    sensor_state& sensor = sensor_[s];
    const int held = held_q_[s / per_rail].held;
    const bool below = hold[s].val & 1;
    const bool below_maybe = (hold[s].val | hold[s].unk) & 1;
    if (l1_vnet) {
      const bool masked = sensor.run_lo >= cfg.snsif.l1_window || held == 1;
      const bool masked_maybe = sensor.run_hi >= cfg.snsif.l1_window || held != 0;
      for (flag2* flag : {&set[s], &hold[s]}) {
        if (masked) {
          flag->val &= uint8_t(~1);
          flag->unk &= uint8_t(~1);
        } else if (masked_maybe && (flag->val & 1)) {
          flag->val &= uint8_t(~1);
          flag->unk |= 1;
        }
      }
    }
    sensor.run_lo = below ? std::min<uint32_t>(sensor.run_lo + 1, 255) : 0;
    sensor.run_hi = below_maybe ? std::min<uint32_t>(sensor.run_hi + 1, 255) : 0;
  }
  for (int r = 0; r < size_.rails; r++) {
    int active = 0, active_hi = 0;
    int set_count[2] = {0, 0}, set_maybe[2] = {0, 0}, hold_count[2] = {0, 0}, hold_maybe[2] = {0, 0};
    for (int s = r * per_rail; s < (r + 1) * per_rail; s++) {
      if (sensor_[s].states == kOnlyActive) active++;
      if (sensor_[s].states & kOnlyActive) active_hi++;
      for (int l = 0; l < 2; l++) {
        set_count[l] += set[s].val >> l & 1;
        set_maybe[l] += set[s].unk >> l & 1;
        hold_count[l] += hold[s].val >> l & 1;
        hold_maybe[l] += hold[s].unk >> l & 1;
      }
    }
    // The vote threshold rises with the active count, which is a range
    // while a sensor's state is undecided
    const int vote = std::max(1, std::min(int(vote_prev_), int(active_prev_[r])));
    const int vote_hi = std::max(1, std::min(int(vote_prev_), int(active_prev_hi_[r])));
    active_prev_[r] = uint32_t(active);
    active_prev_hi_[r] = uint32_t(active_hi);
    flag2 rail_set, rail_hold;
    for (int l = 0; l < 2; l++) {
      if (set_count[l] >= vote_hi) rail_set.val |= 1 << l;
      else if (set_count[l] + set_maybe[l] >= vote) rail_set.unk |= 1 << l;
      if (hold_count[l] >= vote_hi) rail_hold.val |= 1 << l;
      else if (hold_count[l] + hold_maybe[l] >= vote) rail_hold.unk |= 1 << l;
    }
    rail_set_s1_[r] = rail_set;
    rail_hold_s1_[r] = rail_hold;
  }
  for (int s = 0; s < n; s++) {
    set_s1_[s] = set[s];
    hold_s1_[s] = hold[s];
  }
  vote_prev_ = cfg.snsif.vote;

  // Blind rails: no sensor admitted, warmed up and healthy
  for (int r = 0; r < size_.rails; r++) {
    bool blind = true, maybe_sees = false;
    for (int s = r * per_rail; s < (r + 1) * per_rail; s++) {
      if (!admitted(cfg, s) || sensor_[s].bad) continue;
      if (sensor_[s].states == kOnlyActive) blind = false;
      if (sensor_[s].states & kOnlyActive) maybe_sees = true;
    }
    snsif.blind[r] = blind;
    blind_known[r] = !blind || !maybe_sees;
    if (!blind_known[r]) blind_unsure = true;
  }
  int ready = 1;
  for (int r = 0; r < size_.rails; r++) {
    if (valid[r] == 0) ready = 0;
    else if (valid[r] == 2 && ready == 1) ready = 2;
  }
  if (intake_en_) {
    for (int s = 0; s < n; s++) {
      if (en[s] && !(sensor_[s].states & kOnlyActive)) ready = 0;
      else if (en[s] && sensor_[s].states != kOnlyActive && ready == 1) ready = 2;
    }
  }

  // Need reported to the sequencer, two cycles behind through the minimum
  // tree, or one cycle behind on a rail with no enabled sensor
  for (int r = 0; r < size_.rails; r++) {
    uint32_t lo = 255, hi = 255;
    bool any = false;
    for (int s = r * per_rail; s < (r + 1) * per_rail; s++) {
      if (!en[s]) continue;
      any = true;
      lo = std::min(lo, sensor_[s].u_lo);
      hi = std::min(hi, sensor_[s].u_hi);
    }
    if (any) {
      snsif_need_lo[r] = need_q1_lo_[r];
      snsif_need_hi[r] = need_q1_hi_[r];
      need_q1_lo_[r] = lo;
      need_q1_hi_[r] = hi;
    } else {
      snsif_need_lo[r] = need_lo[r];
      snsif_need_hi[r] = need_hi[r];
      need_q1_lo_[r] = need_lo[r];
      need_q1_hi_[r] = need_hi[r];
    }
  }

  // Range and stuck checks on the input flop
  const bool window_on = intake_en_ && cfg.snsif.stuck_window != 0;
  const bool window_end = window_on && window_ + 1 >= cfg.snsif.stuck_window;
  std::vector<bool> fault(n, false);
  for (int s = 0; s < n; s++) {
    sensor_state& sensor = sensor_[s];
    const uint32_t code = code_q_[s];
    if (!en[s]) {
      sensor.oor = 0;
      sensor.changed = true;
      continue;
    }
    const bool outside = !in_range(code);
    if (outside && sensor.oor + 1 >= cfg.snsif.range_limit) fault[s] = true;
    sensor.oor = outside ? std::min<uint32_t>(sensor.oor + 1, 255) : 0;
    const bool changed = sensor.changed || code != code_prev_[s];
    if (window_end) {
      if (!changed) fault[s] = true;
      sensor.changed = false;
    } else {
      sensor.changed = changed;
    }
  }
  window_ = window_on ? (window_end ? 0 : window_ + 1) : 0;

  // Freeze per rail, as it stands this cycle. Droop at a level on need
  // freezes for up to freeze_max, level 1 on Vnet for up to W, and
  // track_held for as long as it lasts. While a level is undecided, so is
  // its freeze, and its count is known only as a range.
  std::vector<bool> frozen(size_.rails), frozen_unknown(size_.rails);
  std::vector<bool> need_droop(size_.rails), need_unknown(size_.rails);
  std::vector<bool> need_frozen(size_.rails), need_frozen_maybe(size_.rails);
  std::vector<bool> vnet_droop(size_.rails), vnet_unknown(size_.rails);
  for (int r = 0; r < size_.rails; r++) {
    const uint8_t level = rail_level_before_[r], unknown = level_unknown_before_[r];
    need_droop[r] = (level & 2) || (!l1_vnet && (level & 1));
    need_unknown[r] = (unknown & 2) || (!l1_vnet && (unknown & 1));
    vnet_droop[r] = l1_vnet && (level & 1);
    vnet_unknown[r] = l1_vnet && (unknown & 1);
    need_frozen[r] = need_droop[r] && !need_unknown[r] && freeze_count_hi_[r] < cfg.snsif.freeze_max;
    need_frozen_maybe[r] = !need_frozen[r] && (need_droop[r] || need_unknown[r]) &&
                           freeze_count_[r] < cfg.snsif.freeze_max;
    const bool vnet_frozen = vnet_droop[r] && !vnet_unknown[r] && vnet_count_hi_[r] < cfg.snsif.l1_window;
    const bool vnet_frozen_maybe = (vnet_droop[r] || vnet_unknown[r]) && vnet_count_[r] < cfg.snsif.l1_window;
    frozen[r] = need_frozen[r] || vnet_frozen || held_q_[r].track_held == 1;
    frozen_unknown[r] = !frozen[r] && (need_frozen_maybe[r] || vnet_frozen_maybe || held_q_[r].track_held == 2);
  }

  // Shared datapath: start, sample and write visits
  if (!intake_en_) {
    visits_.clear();
    schedule_ = 0;
    intake_was_en_ = false;
  } else {
    if (!intake_was_en_) {
      schedule_ = 0;
      intake_was_en_ = true;
    }
    if (schedule_ % kVisitSpacing == 0) {
      visit v;
      v.sensor = int((schedule_ / kVisitSpacing) % uint64_t(n));
      v.age = 0;
      const int r = v.sensor / per_rail;
      v.vmodel = vmodel[r];
      v.curr = rail_curr[r];
      v.need_lo = need_lo[r];
      v.need_hi = need_hi[r];
      v.k_gain = cfg.snsif.k_gain[r];
      v.ir_gain = cfg.snsif.ir_gain[r];
      v.own = own_drop(cfg, v.sensor);
      for (int l = 0; l < 2; l++) {
        v.margin_set[l] = cfg.snsif.margin_set[l];
        v.margin_rel[l] = cfg.snsif.margin_rel[l];
      }
      v.l1_ref = cfg.snsif.l1_ref;
      visits_.push_back(v);
    }
    schedule_++;
  }

  std::vector<sensor_state> written(sensor_);
  std::vector<bool> writes(n, false);
  for (auto it = visits_.begin(); it != visits_.end();) {
    visit& v = *it;
    const int s = v.sensor;
    if (v.age >= kVisitSample && !en[s]) {
      it = visits_.erase(it);
      continue;
    }
    if (v.age == kVisitSample) {
      const int r = s / per_rail;
      v.code = code_q_[s];
      v.state = sensor_[s].state;
      v.states = sensor_[s].states;
      v.warm_hi = sensor_[s].warm_hi;
      v.base = sensor_[s].base;
      v.base_hi = sensor_[s].base_hi;
      v.warm_count = sensor_[s].warm_count;
      v.shifts = sensor_[s].shifts;
      v.in_range = in_range(v.code);
      v.frozen = frozen[r];
      v.frozen_unknown = frozen_unknown[r];
      v.base_shift = cfg.snsif.base_shift;
      v.warmup = cfg.snsif.warmup;
    }
    if (v.age == kVisitWrite) {
      thresholds.total++;
      if (v.need_lo != v.need_hi) thresholds.need_range++;
      if (v.base != v.base_hi) thresholds.baseline_range++;
      sensor_state& out = written[s];
      const int64_t ir = (int64_t(v.ir_gain) * v.curr) >> 16;
      const int64_t vnet = int64_t(v.vmodel) >= ir ? int64_t(v.vmodel) - ir : 0;
      const int64_t vcore = vnet >= int64_t(v.own) ? vnet - int64_t(v.own) : 0;
      const int64_t kv = (int64_t(v.k_gain) * vcore + 8) >> 4;
      const int64_t lim = int64_t(1) << (sensor_w + 8);
      const int64_t res = clamp64(int64_t(v.code) * 256 - kv, -lim, lim - 1);
      auto ewma = [&](int64_t b) {
        const int64_t d = res - b;
        const int64_t h = v.base_shift > 0 ? (int64_t(1) << (v.base_shift - 1)) : 0;
        return b + ((d + h) >> v.base_shift);
      };

      // Every state the sensor may be in, with and without the update while
      // the freeze is undecided. The update is monotonic in the baseline and
      // the warm-up count, so ranges map to ranges, and the outcomes are
      // merged into one set of states, one range of each and one set of
      // shifts. A warm-up update whose N is undecided takes both the outcome
      // with an unchanged shift and the one with a change.
      const bool upd = v.in_range && !v.frozen;
      const bool upd_maybe = v.in_range && v.frozen_unknown;
      const uint16_t shift_now = uint16_t(1u << v.base_shift);
      const uint32_t warm_floor = 1u << (v.base_shift + 2);
      uint8_t states = 0;
      uint16_t shifts = 0;
      int64_t base = 0, base_hi = 0;
      uint32_t warm_count = 0, warm_hi = 0;
      bool any = false, any_warm = false;
      auto merge = [&](int st, int64_t lo, int64_t hi, uint32_t wlo, uint32_t whi, uint16_t shift) {
        states |= uint8_t(1 << st);
        shifts |= shift;
        base = any ? std::min(base, lo) : lo;
        base_hi = any ? std::max(base_hi, hi) : hi;
        any = true;
        if (st == kWarmup) {
          warm_count = any_warm ? std::min(warm_count, wlo) : wlo;
          warm_hi = any_warm ? std::max(warm_hi, whi) : whi;
          any_warm = true;
        }
      };
      for (int st = kAcquire; st <= kActive; st++) {
        if (!(v.states >> st & 1)) continue;
        for (int u = 0; u < 2; u++) {
          const bool update = u == 0 ? upd || upd_maybe : false;
          if (u == 0 && !update) continue;
          if (u == 1 && upd && !upd_maybe) continue;
          if (!update) {
            merge(st, v.base, v.base_hi, v.warm_count, v.warm_hi, v.shifts);
          } else if (st == kAcquire) {
            const uint32_t warm = std::max<uint32_t>(v.warmup, warm_floor);
            merge(kWarmup, res, res, warm, warm, shift_now);
          } else if (st == kWarmup) {
            const int64_t lo = ewma(v.base), hi = ewma(v.base_hi);
            for (int change = 0; change < 2; change++) {
              const bool may = change ? (v.shifts & ~shift_now) != 0 : (v.shifts & shift_now) != 0;
              if (!may) continue;
              const uint32_t count = change ? std::max(v.warm_count, warm_floor) : v.warm_count;
              const uint32_t count_hi = change ? std::max(v.warm_hi, warm_floor) : v.warm_hi;
              if (count <= 1) merge(kActive, lo, hi, 0, 0, shift_now);
              if (count_hi >= 2) merge(kWarmup, lo, hi, std::max<uint32_t>(count, 2) - 1, count_hi - 1, shift_now);
            }
          } else {
            merge(kActive, ewma(v.base), ewma(v.base_hi), 0, 0, v.shifts);
          }
        }
      }
      int state = v.state;
      for (int st = kAcquire; st <= kActive; st++) {
        if (states >> st & 1) state = st;
      }
      out.base = base;
      out.base_hi = base_hi;
      out.warm_count = warm_count;
      out.warm_hi = warm_hi;
      out.shifts = shifts;
      out.state = state;
      out.states = states;
      // Level 1 on Vnet takes the visit's own KV for K x Vcore
      auto offset = [&](int level, uint32_t need, int32_t margin) {
        if (level == 0 && v.l1_ref) return kv + int64_t(v.k_gain) * margin;
        return int64_t(v.k_gain) * (int64_t(need) + margin);
      };
      for (int l = 0; l < 2; l++) {
        out.tset_lo[l] = threshold(base, offset(l, v.need_lo, v.margin_set[l]));
        out.tset_hi[l] = threshold(base_hi, offset(l, v.need_hi, v.margin_set[l]));
        out.trel_lo[l] = threshold(base, offset(l, v.need_lo, v.margin_rel[l]));
        out.trel_hi[l] = threshold(base_hi, offset(l, v.need_hi, v.margin_rel[l]));
      }
      out.u_lo = v.need_lo;
      out.u_hi = v.need_hi;
      writes[s] = true;
      it = visits_.erase(it);
      continue;
    }
    v.age++;
    ++it;
  }

  // Commit the sensor state at the edge
  for (int s = 0; s < n; s++) {
    sensor_state& sensor = sensor_[s];
    sensor.active_prev = sensor.states == kOnlyActive;
    sensor.active_prev_maybe = (sensor.states & kOnlyActive) && sensor.states != kOnlyActive;
    const bool is_admitted = admitted(cfg, s);
    const bool bad_next = bad_clr[s] ? false : (sensor.bad || fault[s]);
    if (writes[s]) {
      const sensor_state& w = written[s];
      sensor.base = w.base;
      sensor.base_hi = w.base_hi;
      sensor.warm_count = w.warm_count;
      sensor.state = w.state;
      sensor.states = w.states;
      sensor.warm_hi = w.warm_hi;
      sensor.shifts = w.shifts;
      for (int l = 0; l < 2; l++) {
        sensor.tset_lo[l] = w.tset_lo[l];
        sensor.tset_hi[l] = w.tset_hi[l];
        sensor.trel_lo[l] = w.trel_lo[l];
        sensor.trel_hi[l] = w.trel_hi[l];
      }
      sensor.u_lo = w.u_lo;
      sensor.u_hi = w.u_hi;
    }
    if (!is_admitted || bad_next) {
      sensor.state = kAcquire;
      sensor.states = uint8_t(1 << kAcquire);
    }
    sensor.bad = bad_next;
    snsif.bad[s] = sensor.bad;
    snsif.warm[s] = sensor.states == kOnlyActive;
    state_known[s] = (sensor.states & (sensor.states - 1)) == 0;
    snsif.baseline[s] = int32_t(sensor.base);
    baseline_known[s] = sensor.base == sensor.base_hi;
  }
  for (int r = 0; r < size_.rails; r++) {
    const bool droop = need_droop[r], unknown = need_unknown[r];
    // A timeout is sure only when the need-level freeze was sure, the droop
    // at a level on need still is, and no count in the range can still be
    // frozen. Level 1 on Vnet never raises it.
    const bool sure_timeout = frozen_q_[r] && droop && !unknown && !need_frozen[r] && !need_frozen_maybe[r];
    const bool maybe_timeout = (frozen_q_[r] || frozen_maybe_q_[r]) && (droop || unknown) && !need_frozen[r];
    agb_timeout_q[r] = sure_timeout;
    agb_timeout_known[r] = sure_timeout == maybe_timeout;
    frozen_q_[r] = need_frozen[r];
    frozen_maybe_q_[r] = need_frozen_maybe[r];
    freeze_count_[r] = droop && !unknown ? std::min<uint32_t>(freeze_count_[r] + 1, 65535) : 0;
    freeze_count_hi_[r] = droop || unknown ? std::min<uint32_t>(freeze_count_hi_[r] + 1, 65535) : 0;
    const bool vnet = vnet_droop[r], vnet_maybe = vnet_unknown[r];
    vnet_count_[r] = vnet && !vnet_maybe ? std::min<uint32_t>(vnet_count_[r] + 1, 255) : 0;
    vnet_count_hi_[r] = vnet || vnet_maybe ? std::min<uint32_t>(vnet_count_hi_[r] + 1, 255) : 0;
    rail_level_before_[r] = rail_level_[r];
    level_unknown_before_[r] = uint8_t(~level_known_[r] & 3);
    held_q_[r] = hold_cause[r];
  }
  snsif_ready = ready;

  // OWN DROP
  // A fresh publish in a tick cycle starts a pass that writes core c at the
  // end of its cycle 4 + c, and a later tick stops it. The meter is never
  // busy at a tick, because the apply check keeps interval_cycles above its
  // longest pass.
  const bool meter_on = cfg.ctrl.en_block && cfg.ctrl.en_pmeter;
  std::vector<bool> own_write(n, false);
  if (own_pass_age_ >= 1 && meter_tick_) own_pass_age_ = -1;
  if (own_pass_age_ >= 4 && own_pass_age_ - 4 < n) {
    const int c = int(own_pass_age_ - 4);
    const int r = c / per_rail;
    own_est_[c] = own_estimate(meter_power_[c], meter_vmean_[r], cfg.snsif.own_gain[r]);
    own_write[c] = true;
  }
  if (own_pass_age_ >= 0) own_pass_age_++;
  if (meter_tick_ && meter_on) own_pass_age_ = 1;
  for (int c = 0; c < n; c++) own_valid_[c] = meter_on && (own_valid_[c] || own_write[c]);
  meter_tick_ = false;

  // Input flop
  for (int s = 0; s < n; s++) {
    code_prev_[s] = code_q_[s];
    code_q_[s] = in.sns_code[s] & mask(sensor_w);
  }
}

}  // namespace lm
