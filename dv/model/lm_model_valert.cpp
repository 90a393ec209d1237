// Regulator alert: synchronizers, filters, trip, handoff and timers.
#include <algorithm>

#include "lm_model_impl.h"

namespace lm {

namespace {
constexpr uint32_t kFilterMax = 8;
constexpr uint32_t kTargetTicks = 3;   // the stepped targets are taken at tick k+2
constexpr uint32_t kTimerMax = 0xffff;
constexpr uint32_t kNoCap = 0xff;
constexpr uint64_t kUnsureCycles = 8;  // a clear the model could not place lies this close to its own
}  // namespace

void valert_model::reset(const model_size& size) {
  size_ = size;
  rail.assign(size.rails, rail_state());
  captured.assign(size.cores, 0);
  droop_level.assign(size.rails, 0);
  vfseq_hold.assign(size.rails, false);
  safe_stuck.assign(size.rails, false);
  safe_handoff.assign(size.rails, false);
  known.assign(size.rails, true);
  pub_known.assign(size.rails, true);
  handoff_known.assign(size.rails, true);
  hold_known.assign(size.rails, true);
  cycles_ = 0;
  last_tick_ = 0;
  pub.reload.assign(size.rails, false);
  pub.freeze.assign(size.rails, false);
  pub.ceiling.assign(size.rails, 0);
  pub.cap.assign(size.cores, kNoCap);
  stat.alert.assign(size.rails, false);
  stat.filtered.assign(size.rails, false);
  stat.trip.assign(size.rails, false);
  stat.hold.assign(size.rails, false);
  stat.trip_pulse.assign(size.rails, false);
}

bool valert_model::active(const config& cfg, int r) const {
  return cfg.ctrl.en_block && r < int(cfg.valert.enable.size()) && cfg.valert.enable[r];
}

// A core is done once the sequencer no longer waits for it above the bound.
// A core never runs below the lowest point of its table, so the bound is at
// least that point, which lets a trip taken before bring-up hand off.
bool valert_model::core_done(int core, const valert_inputs& in, uint32_t bound) {
  return in.clk_fault[core] || (!in.clk_busy[core] && in.ratio[core] <= bound);
}

void valert_model::cycle(const config& cfg, const valert_inputs& in) {
  const int per_rail = size_.cores_per_rail();
  const uint32_t filter = std::clamp<uint32_t>(cfg.valert.filter, 1, kFilterMax);
  const uint32_t ramp = std::max<uint32_t>(cfg.droop.ramp_dwell, 1);
  std::vector<uint32_t> next_captured = captured;

  for (int r = 0; r < size_.rails; r++) {
    rail_state& now = rail[r];
    rail_state next = now;
    const int first = r * per_rail, last = (r + 1) * per_rail;

    // Synchronizer, running on inactive rails too
    next.sync1 = in.port[r];
    next.sync2 = now.sync1;

    if (!active(cfg, r)) {
      const bool sync1 = next.sync1, sync2 = next.sync2;
      const bool was_known = now.known;
      next = rail_state();
      next.sync1 = sync1;
      next.sync2 = sync2;
      next.known = was_known;
      for (int c = first; c < last; c++) next_captured[c] = 0;
    } else {
      // Filter and trip
      const bool filtered = now.sync2 && now.count + 1 >= filter;
      next.count = now.sync2 ? std::min(now.count + 1, kFilterMax) : 0;
      next.filtered = filtered;
      const bool rise = filtered && !now.filtered;

      // Handoff conditions. The per-core compare and the AND over the rail
      // are registered, so the clear and the handoff cause see done of the
      // cycle before. A condition the model cannot decide leaves the clear
      // undecided unless a decided one already holds it off.
      // The normal-targets term is registered with the done term, so the
      // clear sees both of the cycle before.
      const bool normal = in.boot_done && cfg.ctrl.en_vfseq && in.safe_rail[r] == 0;
      const bool normal_blocked =
          !cfg.ctrl.en_vfseq || in.safe_rail[r] == 1 || (in.boot_known && !in.boot_done);
      next.normal = normal;
      next.normal_open = !normal_blocked && (!in.boot_known || in.safe_rail[r] == 2);
      bool blocked = !now.normal && !now.normal_open;
      bool open = now.normal_open;
      bool all_done = true, cores_open = false, cores_blocked = false;
      for (int c = first; c < last; c++) {
        const bool done = core_done(c, in, std::max(pub.ceiling[r], in.lo[r]));
        all_done = all_done && done;
        if (!in.core_known[c] || !pub_known[r]) cores_open = true;
        else if (!done) cores_blocked = true;
      }
      next.done = all_done;
      next.done_open = cores_open && !cores_blocked;
      blocked = blocked || (!now.done && !now.done_open);
      open = open || now.done_open;
      const bool waiting = now.trip && !filtered && now.ticks >= kTargetTicks;
      const bool clear = waiting && now.normal && now.done;
      if (waiting && open && !blocked) next.unsure = true;

      // Capture at the trip
      next.trip_pulse = rise;
      if (rise) {
        bool capture_known = true;
        uint32_t highest = 0;
        for (int c = first; c < last; c++) {
          next_captured[c] = in.ratio[c];
          highest = std::max(highest, in.ratio[c]);
          if (!in.core_known[c]) capture_known = false;
        }
        const uint32_t stepped = highest > cfg.valert.step ? highest - cfg.valert.step : 0;
        next.lo = in.lo[r];
        next.ceiling = std::max(stepped, in.lo[r]);
        next.capture_known = capture_known;
        next.trip = true;
        next.ticks = 0;
        next.hold = 0;
        next.handoff_timer = 0;
        next.unsure = false;
        next.known = true;
        next.hold_known = true;
      } else if (clear) {
        next.trip = false;
        next.hold = cfg.valert.hold;
        next.handoff_timer = 0;
        if (next.unsure) {
          next.known = false;
          next.settle = 0;
          next.clear_at = cycles_;
          if (in.tick || cycles_ - last_tick_ <= kUnsureCycles) next.hold_known = false;
        }
        next.unsure = false;
      } else {
        if (in.tick && now.trip) next.ticks = std::min(now.ticks + 1, kTargetTicks);
        if (in.tick && now.hold > 0) next.hold = now.hold - 1;
        if (in.tick && now.trip && !filtered && normal) {
          next.handoff_timer = std::min(now.handoff_timer + 1, kTimerMax);
        }
      }
      if (in.tick && !now.known && cycles_ - now.clear_at <= kUnsureCycles) next.hold_known = false;
      next.reload = in.tick ? rise : now.reload || rise;

      // Timers and fault causes
      if (!filtered) next.stuck_timer = 0;
      else if (in.tick) next.stuck_timer = std::min(now.stuck_timer + 1, kTimerMax);
      next.stuck = filtered && now.stuck_timer > cfg.valert.stuck_timeout;
      const bool overdue = now.trip && now.handoff_timer > cfg.valert.handoff_timeout;
      next.handoff = overdue && !now.done;
      next.handoff_known = !(overdue && now.done_open);
      next.level = next.trip ? cfg.valert.level : 0;
    }

    // After a clear the model could not place, the level is decided again
    // once the ramp has run out, and the hold one tick after it ended
    if (!next.trip && !next.known && ++next.settle >= 8 * ramp + 16) next.known = true;
    if (next.trip || next.hold != 0 || next.hold_known) {
      next.hold_ticks = 0;
    } else if (in.tick && ++next.hold_ticks >= 2) {
      next.hold_known = true;
    }

    // Published record
    if (in.tick) {
      pub.reload[r] = now.reload;
      pub.freeze[r] = now.trip || now.hold != 0;
      pub.ceiling[r] = now.ceiling;
      for (int c = first; c < last; c++) pub.cap[c] = pub.freeze[r] ? captured[c] : kNoCap;
      pub_known[r] = now.capture_known && now.hold_known && !now.unsure;
    }
    now = next;
  }
  captured = next_captured;
  if (in.tick) last_tick_ = cycles_;
  cycles_++;
  outputs();
}

void valert_model::outputs() {
  for (int r = 0; r < size_.rails; r++) {
    const rail_state& s = rail[r];
    droop_level[r] = s.level;
    vfseq_hold[r] = s.trip || s.hold != 0;
    safe_stuck[r] = s.stuck;
    safe_handoff[r] = s.handoff;
    known[r] = s.known && !s.unsure;
    stat.alert[r] = s.sync2;
    stat.filtered[r] = s.filtered;
    stat.trip[r] = s.trip;
    stat.hold[r] = s.hold != 0;
    stat.trip_pulse[r] = s.trip_pulse;
    handoff_known[r] = s.handoff_known;
    hold_known[r] = s.hold_known;
  }
}

}  // namespace lm
