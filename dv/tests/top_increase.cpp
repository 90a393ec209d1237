// A droop in the first cycles after a frequency increase that raised the need.
#include <algorithm>
#include <cstdio>
#include <vector>

#include "lm_regs.h"
#include "top_env.h"

namespace lm {
namespace {

constexpr unsigned kRail = 0;
constexpr uint32_t kNeedRise = 10;
constexpr unsigned kForcedCycles = 16;
constexpr unsigned kPulseCycles = 40;

uint32_t threshold_of(int64_t baseline, uint32_t k_gain, uint32_t need, uint32_t margin) {
  const int64_t sum = baseline + static_cast<int64_t>(k_gain) * static_cast<int64_t>(need + margin);
  const int64_t floor = sum >= 0 ? sum / 256 : -((-sum + 255) / 256);
  return static_cast<uint32_t>(std::min<int64_t>(std::max<int64_t>(floor, 0), int64_t(1) << kSensorW));
}

// Two table points of the rail whose codes differ by exactly the need rise
// and whose ratios lie within one increase step, the lower one off the
// bottom point so the rail can also come down to it.
bool pick_points(const VfTable& table, uint32_t step, uint32_t& low, uint32_t& high) {
  for (unsigned i = 1; i < 32; ++i) {
    if (table.ratio[i] <= table.ratio[i - 1]) continue;
    for (unsigned j = i + 1; j < 32; ++j) {
      if (table.ratio[j] - table.ratio[i] > step) break;
      if (table.vcode[j] == table.vcode[i] + kNeedRise && table.ratio[j] > table.ratio[j - 1]) {
        low = table.ratio[i];
        high = table.ratio[j];
        return true;
      }
    }
  }
  return false;
}

// First cycle in which a clock request of the rail rises above the ratio
// its core sits at. Returns false on a time-out.
bool wait_increase(Harness& h, uint32_t from, uint64_t limit, unsigned& core) {
  return h.step_until(
      [&] {
        for (unsigned c = kRail * kCoresPerRail; c < (kRail + 1) * kCoresPerRail; ++c) {
          if (h.out().lm_clk_req[c] && h.out().lm_clk_ratio[c] > from) {
            core = c;
            return true;
          }
        }
        return false;
      },
      limit);
}

int increase_droop(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  TopConfig& cfg = env.cfg;
  cfg.ctrl = kEnBlock | kEnDroop | kEnVfseq | kEnAlloc;
  cfg.stretch_hold = 8;
  cfg.ramp_dwell = 4;
  if (!env.bring_up(cfg.ctrl)) return env.finish();
  // The baselines must hold still between their read and the increase, so
  // the test's thresholds are exact. With a shift of 15 the update rounds to
  // zero for any residual within 64 codes of the baseline. The shift is
  // raised once the sensors are warm, because the warm-up at 15 is 2^17
  // updates.
  cfg.base_shift = 15;
  env.write(LM_SNS_CTRL, (cfg.vote & 0x7F) | ((cfg.base_shift & 0xF) << 8) | ((cfg.range_limit & 0xFF) << 16));
  env.commit();

  const uint32_t step = env.read(LM_VF_STAGGER) >> 16 & 0xFF;
  uint32_t low = 0, high = 0;
  if (!h.check(pick_points(cfg.tables[kRail], step == 0 ? 255 : step, low, high),
               "two table points %u codes of need apart within one step of %u", kNeedRise, step)) {
    return env.finish();
  }
  const int offset = h.in().fuse_lm_vf_offset[kRail];
  const uint32_t need_low = cfg.tables[kRail].need(low, offset);
  const uint32_t need_high = cfg.tables[kRail].need(high, offset);
  h.note("rail %u climbs from ratio %u (need %u) to %u (need %u)", kRail, low, need_low, high, need_high);

  const std::vector<uint32_t> low_requests(kNumCores, low);
  std::vector<uint32_t> high_requests(kNumCores, low);
  for (unsigned c = kRail * kCoresPerRail; c < (kRail + 1) * kCoresPerRail; ++c) high_requests[c] = high;

  env.set_requests(low_requests);
  h.check(env.wait_settled(600000), "settled at ratio %u", low);
  h.step(2000);
  h.check((env.read(LM_VF_RAIL_NEED(kRail)) & 0xFF) == need_low, "need %u before the climb", need_low);

  // Codes one below the new level-2 assert threshold. They raise no level-2
  // flag under thresholds still computed with the old need.
  const unsigned first = kRail * kCoresPerRail;
  std::vector<uint32_t> code(kCoresPerRail);
  std::vector<int32_t> baseline(kCoresPerRail);
  bool apart = true;
  for (unsigned i = 0; i < kCoresPerRail; ++i) {
    baseline[i] = static_cast<int32_t>(env.read(LM_SNS_BASELINE(first + i)));
    const uint32_t k = cfg.k_gain[kRail];
    const uint32_t set_new = threshold_of(baseline[i], k, need_high, cfg.margin_set[1]);
    const uint32_t set_old = threshold_of(baseline[i], k, need_low, cfg.margin_set[1]);
    code[i] = set_new - 1;
    apart &= code[i] >= set_old && code[i] >= cfg.range_lo && code[i] <= cfg.range_hi;
  }
  if (!h.check(apart, "a code below the new level-2 threshold and not below the old one on every sensor")) {
    return env.finish();
  }

  // FORCED CODES AT THE FIRST INCREASE
  env.set_requests(high_requests);
  unsigned core = 0;
  const uint64_t before = h.cycle();
  if (h.check(wait_increase(h, low, 400000, core), "an increase request on rail %u", kRail)) {
    h.note("first increase to core %u, ratio %u, %llu cycles after the new targets", core,
           h.out().lm_clk_ratio[core], static_cast<unsigned long long>(h.cycle() - before));
    for (unsigned i = 0; i < kCoresPerRail; ++i) env.force_code(first + i, code[i]);
    const uint64_t flop = h.cycle() + 1;
    std::vector<uint64_t> stretch(kCoresPerRail, 0);
    for (unsigned n = 0; n < kForcedCycles; ++n) {
      h.step();
      for (unsigned i = 0; i < kCoresPerRail; ++i) {
        if (h.out().lm_core_stretch[first + i] && !stretch[i]) stretch[i] = h.cycle();
      }
    }
    for (unsigned i = 0; i < kCoresPerRail; ++i) env.release_code(first + i);
    unsigned late = 0;
    for (unsigned i = 0; i < kCoresPerRail; ++i) {
      if (!stretch[i] || stretch[i] != flop + 2) ++late;
    }
    h.check(late == 0, "every core of rail %u stretches two cycles after the input flop (%u did not)", kRail,
            late);
    for (unsigned i = 0; i < kCoresPerRail; ++i) {
      h.check(static_cast<int32_t>(env.read(LM_SNS_BASELINE(first + i))) == baseline[i],
              "baseline of sensor %u held still", first + i);
    }
  }
  h.check(env.wait_settled(600000), "settled at ratio %u after the forced droop", high);
  h.check((env.read(LM_VF_RAIL_NEED(kRail)) & 0xFF) == need_high, "need %u after the climb", need_high);

  // A PLANT DROOP AT THE FIRST INCREASE
  env.set_requests(low_requests);
  h.check(env.wait_settled(600000), "back at ratio %u", low);
  h.step(2000);
  const uint64_t failures = env.plant->timing_failures();
  env.set_requests(high_requests);
  if (h.check(wait_increase(h, low, 400000, core), "a second increase request on rail %u", kRail)) {
    uint64_t stretched = 0;
    std::vector<uint32_t> lowest(kCoresPerRail, ~0u);
    const int watch = h.add_callback(Stage::kChecker, [&](Harness& hh) {
      for (unsigned i = 0; i < kCoresPerRail; ++i) {
        lowest[i] = std::min(lowest[i], hh.in().sns_lm_code[first + i]);
        stretched += hh.out().lm_core_stretch[first + i] != 0;
      }
    });
    const double amps = 110.0 * kCoresPerRail / 8.0;
    env.plant->set_rail_extra_current(kRail, amps, 5.0);
    h.step(kPulseCycles);
    env.plant->set_rail_extra_current(kRail, 0.0, 50.0);
    h.step(40);
    h.remove_callback(watch);
    unsigned below = 0;
    for (unsigned i = 0; i < kCoresPerRail; ++i) {
      below += lowest[i] < threshold_of(baseline[i], cfg.k_gain[kRail], need_high, cfg.margin_set[1]);
    }
    h.note("plant droop of %.0f A: %u sensors below the new level-2 threshold, %llu stretched core cycles",
           amps, below, static_cast<unsigned long long>(stretched));
    h.check(below > 0, "the droop reached the new level-2 threshold");
    h.check(stretched > 0, "the droop was stretched");
  }
  h.check(env.wait_settled(600000), "settled at ratio %u after the plant droop", high);
  h.check(env.plant->timing_failures() == failures, "no timing failure around the increase");
  return env.finish();
}

RegisterTest register_increase_droop("increase_droop", increase_droop);

}  // namespace
}  // namespace lm
