// Adaptive guardband model: per-rail burst and residency counting and offset steps.
#include <algorithm>

#include "lm_model_impl.h"

namespace lm {

namespace {
constexpr uint32_t kCountMax = 0xffff;
}  // namespace

void agb_model::reset(const model_size& size) {
  size_ = size;
  stat = agb_stat();
  stat.offset.assign(size.rails, 0);
  stat.count.assign(size.rails, 0);
  stat.steps_up.assign(size.rails, 0);
  stat.steps_down.assign(size.rails, 0);
  stat.frozen.assign(size.rails, true);
  offset.assign(size.rails, 0);
  known.assign(size.rails, true);

  // The interval in which reset ends counts as held
  rail_.assign(size.rails, rail_state());
  for (rail_state& rail : rail_) rail.hold_seen = true;
}

// The fused maximum is loaded in the first cycle after reset
void agb_model::load_fuses(const port_in& in) {
  for (int r = 0; r < size_.rails; r++) {
    offset[r] = in.fuse_agb_max[r];
    stat.offset[r] = offset[r];
    known[r] = true;
  }
}

void agb_model::cycle(const config& cfg, const std::vector<bool>& mitig, const std::vector<bool>& stretch,
                      const std::vector<bool>& droop, const std::vector<bool>& need_droop,
                      const std::vector<bool>& timeout,
                      const std::vector<bool>& inputs_known, const std::vector<bool>& blind,
                      const std::vector<bool>& fault) {
  const bool enabled = cfg.ctrl.en_block && cfg.ctrl.en_agb;
  for (int r = 0; r < size_.rails; r++) {
    rail_state& rail = rail_[r];
    if (!enabled || blind[r] || fault[r]) rail.hold_seen = true;

    // Rate count, one start per burst
    const bool quiet = !droop[r] && !stretch[r];
    const bool start = mitig[r] && rail.armed;
    if (start) {
      rail.count = std::min(rail.count + 1, kCountMax);
      rail.armed = false;
    }
    if (cfg.agb.quiet_gap == 0 || (quiet && rail.quiet + 1 >= cfg.agb.quiet_gap)) rail.armed = true;
    rail.quiet = quiet ? std::min<uint32_t>(rail.quiet + 1, 255) : 0;

    // Residency balance of droop at levels on need, and freeze timeout
    const bool need_quiet = !need_droop[r] && !stretch[r];
    rail.balance += need_quiet ? -int64_t(cfg.agb.residency) : int64_t(256 - cfg.agb.residency);
    if (timeout[r]) rail.sag = true;
    if (!inputs_known[r]) rail.inputs_known = false;
  }
}

void agb_model::tick(const config& cfg, const port_in& in) {
  for (int r = 0; r < size_.rails; r++) {
    rail_state& rail = rail_[r];
    const int32_t fuse_max = in.fuse_agb_max[r];
    const int32_t fuse_min = in.fuse_agb_min[r];

    // Held rail restarts from the fused maximum. The rate count's arming
    // runs on through a hold.
    if (rail.hold_seen) {
      offset[r] = fuse_max;
      const bool armed = rail.armed;
      const uint32_t quiet = rail.quiet;
      rail = rail_state();
      rail.armed = armed;
      rail.quiet = quiet;
      stat.frozen[r] = true;
      stat.offset[r] = offset[r];
      known[r] = true;
      continue;
    }
    stat.frozen[r] = false;

    // A guardband lowered by an apply lifts the offset to lo uncounted
    int32_t lo = std::max<int32_t>(fuse_min, -int32_t(cfg.vfseq.guardband[r]));
    if (lo > fuse_max) lo = fuse_max;
    const bool end = rail.position + 1 >= cfg.agb.window || rail.sag;
    if (!end) {
      rail.position++;
      offset[r] = std::max(offset[r], lo);
      stat.offset[r] = offset[r];
      continue;
    }

    // Window end: at most one step
    const bool up = rail.sag || rail.balance > 0 || rail.count > cfg.agb.high_target;
    const bool down = !up && rail.count < cfg.agb.low_target && rail.holddown == 0;
    const int32_t before = offset[r];
    int32_t next = before;
    if (up) {
      next = std::min<int32_t>(before + int32_t(cfg.agb.step), fuse_max);
      rail.holddown = cfg.agb.hold;
    } else {
      if (down) next = std::max<int32_t>(before - int32_t(cfg.agb.step), lo);
      if (rail.holddown > 0) rail.holddown--;
    }
    next = std::max(next, lo);
    if (up && next > before) stat.steps_up[r] = (stat.steps_up[r] + 1) & kCountMax;
    if (down && next < before) stat.steps_down[r] = (stat.steps_down[r] + 1) & kCountMax;
    offset[r] = next;
    stat.count[r] = rail.count;
    stat.offset[r] = offset[r];
    known[r] = known[r] && rail.inputs_known;
    rail.count = 0;
    rail.balance = 0;
    rail.sag = false;
    rail.position = 0;
    rail.inputs_known = true;
  }
}

}  // namespace lm
