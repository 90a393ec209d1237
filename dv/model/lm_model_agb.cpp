// Adaptive guardband model: per-rail window counting and offset steps.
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
  known.assign(size.rails, false);
  rail_.assign(size.rails, rail_state());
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
                      const std::vector<bool>& inputs_known, const std::vector<bool>& blind,
                      const std::vector<bool>& fault) {
  const bool enabled = cfg.ctrl.en_block && cfg.ctrl.en_agb;
  for (int r = 0; r < size_.rails; r++) {
    rail_state& rail = rail_[r];
    if (!enabled || blind[r] || fault[r]) rail.hold_seen = true;
    if (mitig[r]) rail.count = std::min(rail.count + 1, kCountMax);
    if (!stretch[r]) rail.stretch_all = false;
    if (!inputs_known[r]) rail.inputs_known = false;
  }
}

void agb_model::tick(const config& cfg, const port_in& in) {
  for (int r = 0; r < size_.rails; r++) {
    rail_state& rail = rail_[r];
    const int32_t fuse_max = in.fuse_agb_max[r];
    const int32_t fuse_min = in.fuse_agb_min[r];

    // Held rail restarts from the fused maximum
    if (rail.hold_seen) {
      offset[r] = fuse_max;
      rail = rail_state();
      stat.frozen[r] = true;
      stat.offset[r] = offset[r];
      known[r] = true;
      continue;
    }
    stat.frozen[r] = false;
    rail.position++;
    if (rail.position < cfg.agb.window) continue;

    // Window end: at most one step
    const bool up = rail.stretch_all || rail.count > cfg.agb.high_target;
    const bool down = !up && rail.count < cfg.agb.low_target && rail.holddown == 0;
    int32_t lo = std::max<int32_t>(fuse_min, -int32_t(cfg.vfseq.guardband[r]));
    if (lo > fuse_max) lo = fuse_max;
    const int32_t before = offset[r];
    if (up) {
      offset[r] = std::min<int32_t>(offset[r] + int32_t(cfg.agb.step), fuse_max);
      rail.holddown = cfg.agb.hold;
      if (offset[r] != before) stat.steps_up[r] = (stat.steps_up[r] + 1) & kCountMax;
    } else {
      if (down) {
        offset[r] = std::max<int32_t>(offset[r] - int32_t(cfg.agb.step), lo);
        if (offset[r] != before) stat.steps_down[r] = (stat.steps_down[r] + 1) & kCountMax;
      }
      if (rail.holddown > 0) rail.holddown--;
    }
    stat.count[r] = rail.count;
    stat.offset[r] = offset[r];
    known[r] = known[r] && rail.inputs_known;
    rail.count = 0;
    rail.stretch_all = true;
    rail.position = 0;
    rail.inputs_known = true;
  }
}

}  // namespace lm
