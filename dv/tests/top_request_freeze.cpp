#include <algorithm>
#include <cmath>
#include <climits>
#include <cstdio>
#include <vector>

#include "lm_regs.h"
#include "top_env.h"

namespace lm {
namespace {

constexpr uint32_t kBaseCtrl = kEnBlock | kEnTherm | kEnVfseq | kEnAlloc | kEnDroop;

// A visit samples the freeze five cycles after it starts and writes six
// cycles later, and the hold is registered, so a write in the first cycles
// of a request may still come from a visit that sampled before it.
constexpr uint64_t kFreezeSettle = 16;

uint32_t refresh_pass() { return 6 * kNumCores + 11; }

std::vector<int64_t> read_baselines(TopEnv& env, unsigned rail) {
  std::vector<int64_t> baseline(kCoresPerRail);
  for (unsigned i = 0; i < kCoresPerRail; ++i) {
    baseline[i] = static_cast<int32_t>(env.read(LM_SNS_BASELINE(rail * kCoresPerRail + i)));
  }
  return baseline;
}

// Register content as the model expects it now, or -1 where the model
// leaves a bit of it undecided
int64_t model_register(TopEnv& env, uint32_t addr, uint32_t used) {
  uint32_t data = 0, known = 0;
  if (!env.reference->expect_read(addr, data, known) || (known & used) != used) return -1;
  return data & used;
}

std::vector<int64_t> model_baselines(TopEnv& env, unsigned rail) {
  std::vector<int64_t> baseline(kCoresPerRail);
  for (unsigned i = 0; i < kCoresPerRail; ++i) {
    const int64_t word = model_register(env, LM_SNS_BASELINE(rail * kCoresPerRail + i), 0xFFFFFFFFu);
    baseline[i] = word < 0 ? INT64_MIN : static_cast<int32_t>(static_cast<uint32_t>(word));
  }
  return baseline;
}

// Level-2 assert threshold of a sensor from its baseline and need as read
// through the status registers, as the Fast path document writes it. It only
// places the dips, whose outcome the document gives.
int64_t level2_assert(TopEnv& env, unsigned core) {
  const unsigned rail = rail_of_core(core);
  const int64_t need = env.read(LM_VF_RAIL_NEED(rail)) & LM_VF_RAIL_NEED_NEED_MASK;
  const int64_t sum = static_cast<int32_t>(env.read(LM_SNS_BASELINE(core))) +
                      static_cast<int64_t>(env.cfg.k_gain[rail]) * (need + env.cfg.margin_set[1]);
  const int64_t value = sum >= 0 ? sum / 256 : -((-sum + 255) / 256);
  return std::max<int64_t>(0, std::min<int64_t>(value, 1 << kSensorW));
}

// Modelled voltage of a rail as the model expects it, u8.4
int64_t model_vmodel(TopEnv& env, unsigned rail) {
  return model_register(env, LM_VF_RAIL_VMODEL(rail), LM_VF_RAIL_VMODEL_VMODEL_MASK);
}

// Holds a sensor at a code for some cycles and reports the largest throttle
// and any stretch of its core
struct DipResult {
  uint32_t throttle = 0;
  bool stretched = false;
};

DipResult dip(TopEnv& env, unsigned core, uint32_t code, unsigned cycles) {
  DipResult result;
  env.force_code(core, code);
  for (unsigned n = 0; n < cycles; ++n) {
    env.h.step();
    result.throttle = std::max<uint32_t>(result.throttle, env.h.out().lm_core_throttle[core]);
    result.stretched |= env.h.out().lm_core_stretch[core] != 0;
  }
  env.release_code(core);
  return result;
}

// REQUEST FREEZE
// Rail 0 takes two raises with level 1 on Vnet at its reset setting and
// tracking at base_shift 4. The first regulator follows at the commanded
// slew and acknowledges on time, the second acknowledges 4,000 cycles after
// it has arrived. Tracking is frozen from every request to its acknowledge
// (Fast path, Rail hold), so from the first visit after each request to its
// acknowledge every baseline of the rail keeps its value, in the block and
// in the model where it decides it, while eight passes before the first
// request move them. The level-1 mask keeps its own causes. A dip of one sensor two codes
// below its level-1 assert and above its level-2 assert throttles its core at
// throttle_l1 during the normal ramp, and raises nothing once the late
// request is open past its ramp, where a dip below level 2 still stretches.
// Tracking resumes after each acknowledge.
int level1_request_freeze(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  if (!h.check(kHaveLevel1Ref, "the register map has the level-1 reference register SNS_L1")) return env.finish();
  if (!h.check(env.reference != nullptr, "run with --model, which gives the expected baselines")) {
    return env.finish();
  }
  reset_level1(env.cfg);
  env.cfg.base_shift = 4;
  const unsigned rail = 0;
  const unsigned probe = rail * kCoresPerRail + (kCoresPerRail > 1 ? 1 : 0);
  if (!env.bring_up(kBaseCtrl)) return env.finish();
  h.check(env.wait_settled(400000), "settled at the reset requests");
  h.step(8 * env.cfg.interval_cycles);

  uint64_t opened = 0, acked = 0;
  bool watching = false;
  const int watch = h.add_callback(Stage::kChecker, [&](Harness& hh) {
    if (!watching) return;
    if (opened == 0 && hh.out().lm_vr_req[rail] != 0) opened = hh.cycle();
    if (opened != 0 && acked == 0 && hh.in().vr_lm_ack[rail] != 0) acked = hh.cycle();
  });

  // Baselines read while the request is open, each against the value of the
  // first read after the request and against the model where it decides them
  struct FrozenReads {
    unsigned reads = 0, moved = 0, decided = 0, model_moved = 0, disagree = 0;
  };
  const auto frozen_reads = [&](const std::vector<int64_t>& first, FrozenReads& count) {
    const std::vector<int64_t> now = read_baselines(env, rail);
    if (acked != 0) return false;
    const std::vector<int64_t> expected = model_baselines(env, rail);
    for (unsigned i = 0; i < kCoresPerRail; ++i) {
      ++count.reads;
      count.moved += now[i] != first[i];
      if (expected[i] == INT64_MIN) continue;
      ++count.decided;
      count.model_moved += expected[i] != first[i];
      count.disagree += now[i] != expected[i];
    }
    return true;
  };
  const auto check_frozen = [&](const FrozenReads& count, const char* request) {
    h.check(count.reads >= 4 * kCoresPerRail, "baselines read through the %s (%u reads)", request, count.reads);
    h.check(count.moved == 0, "no baseline of rail %u moves from the %s to its acknowledge (%u of %u reads)", rail,
            request, count.moved, count.reads);
    h.note("%s: the model decides %u of the %u baseline reads", request, count.decided, count.reads);
    h.check(count.model_moved == 0 && count.disagree == 0,
            "the model keeps every baseline it decides during the %s and agrees with the block (%u moved, %u differ)",
            request, count.model_moved, count.disagree);
  };
  const auto level1_dip_code = [&](double quiet) {
    const double k = env.cfg.k_gain[rail] / 256.0;
    return static_cast<uint32_t>(std::floor(quiet + env.cfg.margin_set[0] * k - 2.0));
  };

  // Quiet stretch: visits without a request move the baselines
  const uint64_t quiet_cycles = 8 * refresh_pass();
  const std::vector<int64_t> start = read_baselines(env, rail);
  unsigned quiet_moved = 0, quiet_decided = 0;
  for (uint64_t end = h.cycle() + quiet_cycles; h.cycle() < end;) {
    h.step(refresh_pass() / 2);
    const std::vector<int64_t> now = read_baselines(env, rail);
    const std::vector<int64_t> expected = model_baselines(env, rail);
    for (unsigned i = 0; i < kCoresPerRail; ++i) {
      quiet_moved += now[i] != start[i];
      quiet_decided += expected[i] != INT64_MIN;
    }
  }
  h.note("quiet stretch: the model decides %u of the baseline reads", quiet_decided);
  h.check(quiet_moved > 0, "baselines of rail %u move without a request (%u reads differ over %llu cycles)", rail,
          quiet_moved, static_cast<unsigned long long>(quiet_cycles));

  // NORMAL RAMP
  std::vector<uint32_t> request = env.cfg.request;
  for (unsigned i = 0; i < kCoresPerRail; ++i) request[rail * kCoresPerRail + i] = 120;
  watching = true;
  env.set_requests(request);
  h.check(h.step_until([&] { return opened != 0; }, 4 * env.cfg.interval_cycles), "raise requested on rail %u",
          rail);
  if (h.cycle() < opened + kFreezeSettle) h.step(opened + kFreezeSettle - h.cycle());
  h.note("raise on rail %u to code %u from %u, opened in cycle %llu", rail, h.out().lm_vr_code[rail],
         env.plant->vr_acked_code(rail), static_cast<unsigned long long>(opened));
  std::vector<int64_t> first = read_baselines(env, rail);
  FrozenReads ramp_reads;
  bool dipped = false;
  DipResult ramp_dip;
  while (acked == 0 && h.cycle() < opened + 4 * env.cfg.vr_timeout) {
    if (!frozen_reads(first, ramp_reads)) break;
    const int64_t vmodel = model_vmodel(env, rail);
    const int64_t target = 16 * static_cast<int64_t>(env.reference->vfseq().vcode_req[rail]);
    if (!dipped && env.reference->vfseq().vr_busy[rail] && vmodel >= 0 && vmodel + 2 * 16 <= target &&
        h.cycle() >= opened + refresh_pass()) {
      const double quiet = mean_code(env, probe, 8);
      const uint32_t code = level1_dip_code(quiet);
      const int64_t level2 = level2_assert(env, probe);
      h.check(static_cast<int64_t>(code) >= level2 + 2,
              "level-1 dip to code %u at least 2 codes above the level-2 assert %lld (quiet %.1f)", code,
              static_cast<long long>(level2), quiet);
      ramp_dip = dip(env, probe, code, 20);
      h.check(acked == 0 && model_vmodel(env, rail) < target,
              "the dip ended inside the ramp, before Vmodel reached the request");
      h.note("normal ramp: dip of sensor %u to %u from a quiet %.1f, throttle %u, stretch %d", probe, code, quiet,
             ramp_dip.throttle, ramp_dip.stretched);
      dipped = true;
    }
    h.step(refresh_pass() / 4);
  }
  h.check(acked != 0, "raise on rail %u acknowledged", rail);
  h.check(dipped, "a level-1 dip placed inside the ramp of rail %u", rail);
  check_frozen(ramp_reads, "normal raise");
  h.check(ramp_dip.throttle == env.cfg.throttle_l1 && !ramp_dip.stretched,
          "level 1 on Vnet throttles core %u at %u during a normal ramp (throttle %u, stretch %d)", probe,
          env.cfg.throttle_l1, ramp_dip.throttle, ramp_dip.stretched);

  // Tracking resumes after the acknowledge
  h.step(kFreezeSettle);
  first = read_baselines(env, rail);
  unsigned resumed = 0;
  for (unsigned n = 0; n < 8 && resumed == 0; ++n) {
    h.step(refresh_pass());
    const std::vector<int64_t> now = read_baselines(env, rail);
    for (unsigned i = 0; i < kCoresPerRail; ++i) resumed += now[i] != first[i];
  }
  h.check(resumed > 0, "tracking on rail %u resumes after the acknowledge", rail);
  h.check(env.wait_settled(400000), "settled at ratio 120");
  h.step(4 * env.cfg.interval_cycles);

  // LATE ACKNOWLEDGE
  const unsigned late_cycles = 4000;
  env.plant->set_vr_agent(rail, VrAgent::kLateAck, late_cycles);
  for (unsigned i = 0; i < kCoresPerRail; ++i) request[rail * kCoresPerRail + i] = 160;
  opened = 0;
  acked = 0;
  env.set_requests(request);
  h.check(h.step_until([&] { return opened != 0; }, 4 * env.cfg.interval_cycles), "second raise requested on rail %u",
          rail);
  if (h.cycle() < opened + kFreezeSettle) h.step(opened + kFreezeSettle - h.cycle());
  h.note("late raise on rail %u to code %u from %u, opened in cycle %llu", rail, h.out().lm_vr_code[rail],
         env.plant->vr_acked_code(rail), static_cast<unsigned long long>(opened));
  first = read_baselines(env, rail);
  FrozenReads late_reads;
  dipped = false;
  DipResult late_level1, late_level2;
  uint32_t late_code = 0;
  int64_t late_assert = 0;
  while (acked == 0 && h.cycle() < opened + 4 * env.cfg.vr_timeout) {
    if (!frozen_reads(first, late_reads)) break;
    const bool reached = model_vmodel(env, rail) == 16 * static_cast<int64_t>(env.reference->vfseq().vcode_req[rail]);
    if (!dipped && env.reference->vfseq().vr_busy[rail] && reached) {
      // The request is open past its ramp from here, and the hold is
      // registered one cycle later
      h.step(4);
      const double quiet = mean_code(env, probe, 8);
      late_code = level1_dip_code(quiet);
      late_assert = level2_assert(env, probe);
      h.check(static_cast<int64_t>(late_code) >= late_assert + 2,
              "late level-1 dip to code %u at least 2 codes above the level-2 assert %lld (quiet %.1f)", late_code,
              static_cast<long long>(late_assert), quiet);
      late_level1 = dip(env, probe, late_code, 20);
      h.step(64);
      late_level2 = dip(env, probe, static_cast<uint32_t>(std::max<int64_t>(late_assert - 2, 0)), 8);
      h.check(acked == 0, "both dips ended before the late acknowledge");
      h.note("late request: dip of sensor %u to %u from a quiet %.1f, throttle %u, then to %lld, stretch %d", probe,
             late_code, quiet, late_level1.throttle, static_cast<long long>(std::max<int64_t>(late_assert - 2, 0)),
             late_level2.stretched);
      dipped = true;
    }
    h.step(refresh_pass() / 4);
  }
  h.check(acked != 0, "late raise on rail %u acknowledged", rail);
  h.check(dipped, "dips placed while the request of rail %u was open past its ramp", rail);
  check_frozen(late_reads, "late raise");
  h.check(late_level1.throttle == 0 && !late_level1.stretched,
          "level 1 on Vnet is masked once the request is open past its ramp (dip to %u: throttle %u, stretch %d)",
          late_code, late_level1.throttle, late_level1.stretched);
  h.check(late_level2.stretched, "level 2 still stretches core %u below its assert %lld during the late request",
          probe, static_cast<long long>(late_assert));

  h.step(kFreezeSettle);
  first = read_baselines(env, rail);
  resumed = 0;
  for (unsigned n = 0; n < 8 && resumed == 0; ++n) {
    h.step(refresh_pass());
    const std::vector<int64_t> now = read_baselines(env, rail);
    for (unsigned i = 0; i < kCoresPerRail; ++i) resumed += now[i] != first[i];
  }
  h.check(resumed > 0, "tracking on rail %u resumes after the late acknowledge", rail);
  h.remove_callback(watch);
  return env.finish();
}

RegisterTest register_request_freeze("level1_request_freeze", level1_request_freeze);

}  // namespace
}  // namespace lm
