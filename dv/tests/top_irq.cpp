#include <algorithm>
#include <cstdio>
#include <vector>

#include "lm_regs.h"
#include "top_env.h"

namespace lm {
namespace {

// One source enabled, its status clear
void arm(TopEnv& env, unsigned shift) {
  env.write(LM_IRQ_ENABLE, 0);
  env.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  env.write(LM_IRQ_ENABLE, 1u << shift);
  env.h.step(2);
}

// The model compares lm_irq in every cycle of the wait. The test itself
// checks that the output rises, that the status names the source and that
// the clear takes the output down.
bool expect_irq(TopEnv& env, unsigned shift, const char* name, uint64_t limit) {
  Harness& h = env.h;
  const bool low = !h.out().lm_irq;
  const uint64_t start = h.cycle();
  const bool raised = h.step_until([&] { return h.out().lm_irq != 0; }, limit);
  h.check(raised, "%s: lm_irq rises within %llu cycles", name, static_cast<unsigned long long>(limit));
  h.note("%s: lm_irq after %llu cycles", name, static_cast<unsigned long long>(h.cycle() - start));
  const uint32_t status = env.read(LM_IRQ_STATUS);
  h.check((status >> shift) & 1, "%s: IRQ_STATUS bit %u set (0x%08x)", name, shift, status);
  env.write(LM_IRQ_ENABLE, 0);
  env.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  h.step(2);
  h.check(!h.out().lm_irq, "%s: lm_irq low after the clear", name);
  return h.check(low, "%s: lm_irq low before the event", name) && raised;
}

int irq_edges(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  TopConfig& cfg = env.cfg;
  cfg.ctrl = kEnBlock | kEnDroop | kEnTherm | kEnPmeter | kEnLimit | kEnAlloc | kEnVfseq;
  cfg.range_limit = 16;
  // Only the model places each rise to the cycle
  if (!h.check(env.reference != nullptr, "irq_edges runs with --model")) return env.finish();
  if (!env.bring_up(cfg.ctrl)) return env.finish();
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));
  h.check(env.wait_settled(400000), "settled at ratio 100");

  // SNS_BAD
  // A sensor held above its range goes bad after range_limit codes.
  const uint32_t full = (1u << kSensorW) - 1;
  const unsigned sensor = kCoresPerRail + 1;
  if (h.check(cfg.range_hi < full, "sensor range leaves room above it")) {
    arm(env, LM_IRQ_SNS_BAD_SHIFT);
    env.plant->set_sensor_fault(sensor, SensorFault::kRangeHigh, cfg.range_hi + 1);
    expect_irq(env, LM_IRQ_SNS_BAD_SHIFT, "SNS_BAD", 4 * cfg.range_limit + 200);
    h.check(env.read(LM_CORE_FLAGS(sensor)) & 1, "sensor %u marked bad", sensor);
    env.plant->set_sensor_fault(sensor, SensorFault::kNone);
    h.step(10);
    env.write(LM_SNS_BAD_CLR(sensor / 32), 1u << (sensor % 32));
    h.step(4000);
  }

  // SNS_BLIND
  // Every sensor of the last rail switched off at an apply.
  const unsigned rail = kNumRails - 1;
  arm(env, LM_IRQ_SNS_BLIND_SHIFT);
  for (unsigned c = rail * kCoresPerRail; c < (rail + 1) * kCoresPerRail; ++c) cfg.sensor_off[c] = 1;
  for (unsigned w = 0; w < (kNumCores + 31) / 32; ++w) {
    uint32_t bits = 0;
    for (unsigned i = 0; i < 32 && 32 * w + i < kNumCores; ++i) {
      if (cfg.sensor_off[32 * w + i]) bits |= 1u << i;
    }
    env.write(LM_SNS_OFF(w), bits);
  }
  env.write(LM_COMMIT, 1);
  expect_irq(env, LM_IRQ_SNS_BLIND_SHIFT, "SNS_BLIND", 2 * cfg.interval_cycles + 100);
  h.check(env.read(LM_RAIL_FLAGS(rail)) & 1, "rail %u blind", rail);

  // THERMAL TRIPS
  // Each trip point is moved below the coolest core's code, in the order
  // the legality checks allow.
  uint32_t coolest = 1023;
  for (unsigned c = 0; c < kNumCores; ++c) coolest = std::min<uint32_t>(coolest, h.in().therm_lm_code[c]);
  h.check(coolest > 80, "thermal codes above 80 (coolest %u)", coolest);
  const uint32_t warn = coolest - 60, high = coolest - 40, crit = coolest - 20;
  struct Trip {
    unsigned shift;
    const char* name;
    uint32_t addr;
    uint32_t set;
  };
  const Trip trips[] = {
      {LM_IRQ_THERM_WARN_SHIFT, "THERM_WARN", LM_THERM_WARN, warn},
      {LM_IRQ_THERM_HIGH_SHIFT, "THERM_HIGH", LM_THERM_HIGH, high},
      {LM_IRQ_THERM_CRIT_SHIFT, "THERM_CRIT", LM_THERM_CRIT, crit},
  };
  for (const Trip& trip : trips) {
    arm(env, trip.shift);
    env.write(trip.addr, trip.set | ((trip.set - 8) << 16));
    env.write(LM_COMMIT, 1);
    expect_irq(env, trip.shift, trip.name, 3 * cfg.interval_cycles + 100);
  }

  // THERM_FAULT
  // The range is moved above every core's code.
  arm(env, LM_IRQ_THERM_FAULT_SHIFT);
  env.write(LM_THERM_RANGE, 1000 | (1020u << 16));
  env.write(LM_COMMIT, 1);
  expect_irq(env, LM_IRQ_THERM_FAULT_SHIFT, "THERM_FAULT", 3 * cfg.interval_cycles + kNumCores + 100);

  // ALLOC_INFEASIBLE
  // A package ceiling below the sum of the floors.
  arm(env, LM_IRQ_ALLOC_INFEASIBLE_SHIFT);
  env.write(LM_LIM_PKG, (cfg.aw_margin & 0xFFFF) | (100u << 16));
  env.write(LM_COMMIT, 1);
  expect_irq(env, LM_IRQ_ALLOC_INFEASIBLE_SHIFT, "ALLOC_INFEASIBLE", 4 * cfg.interval_cycles + 100);

  // TEL_STALE
  // The regulators' telemetry stops.
  arm(env, LM_IRQ_TEL_STALE_SHIFT);
  env.plant->set_interval_cycles(1u << 30);
  expect_irq(env, LM_IRQ_TEL_STALE_SHIFT, "TEL_STALE", (cfg.tel_timeout + 3) * cfg.interval_cycles + 100);

  return env.finish();
}

RegisterTest register_irq_edges("irq_edges", irq_edges);

}  // namespace
}  // namespace lm
