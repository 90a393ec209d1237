// Wake scheduler and new register tests at the top level.
#include <algorithm>

#include "top_newunits.h"

namespace lm {
namespace {

constexpr uint32_t kWakeEnables = kEnBlock | kEnDroop | kEnVfseq | kEnAlloc | kEnDidt;

// Reads every rail's scheduler status, so the model compares it, and
// returns the largest worst wait.
uint32_t read_wake_status(TopEnv& env) {
  uint32_t worst = 0;
  for (unsigned r = 0; r < kNumRails; ++r) {
    worst = std::max(worst, env.read(LM_DIDT_RAIL_WAIT(r)) & 0x3FF);
    env.read(LM_DIDT_RAIL_GRANTS(r));
    env.read(LM_RAIL_FLAGS(r));
  }
  return worst;
}

bool any_violation(TopEnv& env) {
  bool any = false;
  for (unsigned r = 0; r < kNumRails; ++r) {
    any = any || (env.read(LM_RAIL_FLAGS(r)) >> LM_RAIL_FLAGS_DIDT_VIOLATION_SHIFT) & 1;
  }
  return any;
}

// Every requester raises in one cycle and holds until every grant is high
bool burst(TopEnv& env, WakeTraffic& traffic, WakeChecker& checker, const WakeBucket& bucket,
           const char* what) {
  Harness& h = env.h;
  checker.clear_worst();
  traffic.raise_all();
  const bool granted = h.step_until([&] { return traffic.all_granted(); }, 8 * bucket.wait_bound + 64);
  h.check(granted, "every wake request granted (%s)", what);
  h.step(8);
  const uint32_t worst = read_wake_status(env);
  h.note("%s: longest wait %u cycles seen at the ports, %u in the status, bound %u", what,
         checker.worst_wait(), worst, bucket.wait_bound);
  h.check(checker.worst_wait() <= bucket.wait_bound, "longest wait %u within the bound %u (%s)",
          checker.worst_wait(), bucket.wait_bound, what);
  h.check(worst <= bucket.wait_bound, "status worst wait %u within the bound %u (%s)", worst,
          bucket.wait_bound, what);
  h.check(!any_violation(env), "no violation flag (%s)", what);
  traffic.drop_all();
  return h.step_until([&] { return traffic.all_low(); }, 16) && granted;
}

// ALL REQUESTERS AT THE LEGAL EDGE
int didt_burst(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  WakeChecker checker(h);
  WakeTraffic traffic(h, args.seed);
  if (!env.bring_up(kWakeEnables)) return finish_with_mismatches(env);
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));

  // Capacity at cmax + refill - 1 and (B - L) x refill at exactly N x cmax
  WakeBucket edge;
  edge.cost[0] = 8;
  edge.cost[1] = 16;
  edge.refill = 4;
  edge.capacity = 19;
  edge.wait_bound = legal_bound(edge);
  h.check((edge.wait_bound - kDidtLatency) * edge.refill == kWakePerRail * 16,
          "bound %u at the rate edge", edge.wait_bound);
  apply_bucket(env, checker, edge);
  h.step(64);
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.check(checker.budget(r) == static_cast<int64_t>(edge.capacity), "rail %u bucket full", r);
  }
  burst(env, traffic, checker, edge, "full bucket");

  // A slow bucket at the edge, drained by a first burst and hit by a second
  // one in the cycle after every grant is released.
  WakeBucket slow;
  slow.cost[0] = slow.cost[1] = 16;
  slow.refill = 1;
  slow.capacity = 16;
  slow.wait_bound = legal_bound(slow);
  apply_bucket(env, checker, slow);
  traffic.raise_all();
  h.check(h.step_until([&] { return traffic.all_granted(); }, 8 * slow.wait_bound),
          "draining burst granted");
  traffic.drop_all();
  h.step(1);
  int64_t budget = 0;
  for (unsigned r = 0; r < kNumRails; ++r) budget = std::max(budget, checker.budget(r));
  h.check(budget < static_cast<int64_t>(slow.cost[0]),
          "every bucket below one grant when the burst starts (at most %lld tokens)",
          static_cast<long long>(budget));
  burst(env, traffic, checker, slow, "empty bucket");

  h.check(checker.violations() == 0, "wake checker held (%llu violations, %llu grants)",
          static_cast<unsigned long long>(checker.violations()),
          static_cast<unsigned long long>(checker.grants()));
  return finish_with_mismatches(env);
}

// REVIEW CASE
int didt_review(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  WakeChecker checker(h);
  WakeTraffic traffic(h, args.seed);
  if (!env.bring_up(kWakeEnables)) return finish_with_mismatches(env);
  env.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);

  WakeBucket review;
  review.cost[0] = review.cost[1] = 10;
  review.capacity = 10;
  review.refill = 3;
  review.wait_bound = kDidtLatency + 54;
  write_bucket(env, review);
  const uint32_t before = env.read(LM_APPLY_STATUS);
  const uint32_t after = env.commit(false);
  h.check((after & 0xFF) == LM_CHECK_DIDT_CAPACITY, "review case rejected by the capacity check (CHECK %u)",
          after & 0xFF);
  h.check((after >> 16) == (before >> 16), "rejected apply not counted");
  h.check(env.read(LM_IRQ_STATUS) & (1u << LM_IRQ_APPLY_REJECT_SHIFT), "APPLY_REJECT raised");
  h.check(env.read(LM_ACTIVE(LM_DIDT_BUCKET)) == LM_DIDT_BUCKET_RESET, "active bucket unchanged");

  review.capacity = 12;
  const uint32_t taken = apply_bucket(env, checker, review);
  h.check((taken & 0xFF) == 0, "capacity 12 accepted");
  h.step(64);
  burst(env, traffic, checker, review, "review case");
  h.check(checker.violations() == 0, "wake checker held (%llu violations)",
          static_cast<unsigned long long>(checker.violations()));
  return finish_with_mismatches(env);
}

// RANDOM TRAFFIC WITH WITHDRAWALS AND A DISABLED SPELL
int didt_random(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  WakeChecker checker(h);
  WakeTraffic traffic(h, args.seed);
  if (!env.bring_up(kWakeEnables)) return finish_with_mismatches(env);
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));
  traffic.set_random(true);
  traffic.set_rates(0.02, 0.01, 40);

  const WakeBucket reset_bucket;
  for (unsigned round = 0; round < 12; ++round) {
    h.step(1500);
    read_wake_status(env);
  }

  // Waiting requests keep their order while the scheduler is off
  checker.set_wait_check(false);
  env.write(LM_CTRL, kWakeEnables & ~kEnDidt);
  env.commit();
  h.step(2000);
  read_wake_status(env);
  env.write(LM_CTRL, kWakeEnables);
  env.commit();
  h.step(200);
  checker.clear_worst();
  checker.set_wait_check(true);
  env.write(LM_DIDT_CLR, 0xFFFF);

  // Heavier traffic, fewer withdrawals
  traffic.set_rates(0.08, 0.002, 10);
  for (unsigned round = 0; round < 8; ++round) {
    h.step(1500);
    read_wake_status(env);
  }
  h.note("%llu requests, %llu withdrawn, %llu grants, longest wait %u", static_cast<unsigned long long>(traffic.raises()),
         static_cast<unsigned long long>(traffic.withdrawals()),
         static_cast<unsigned long long>(checker.grants()), checker.worst_wait());
  h.check(traffic.withdrawals() > 50, "requests withdrawn before their grant");
  h.check(checker.grants() > 2000, "traffic granted");
  h.check(checker.worst_wait() <= reset_bucket.wait_bound, "waits within the reset bound");
  h.check(checker.violations() == 0, "wake checker held");
  return finish_with_mismatches(env);
}

// BLOCK RESET IN MID-TRAFFIC
int didt_reset(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  WakeChecker checker(h);
  WakeTraffic traffic(h, args.seed);
  if (!env.bring_up(kWakeEnables)) return finish_with_mismatches(env);
  traffic.set_random(true);
  traffic.set_rates(0.05, 0.005, 30);
  h.step(3000);

  h.set_reset(true);
  for (unsigned n = 0; n < 6; ++n) {
    h.step();
    bool low = true;
    for (unsigned c = 0; c < kNumCores; ++c) low = low && h.out().lm_core_wake_gnt[c] == 0;
    h.check(low, "every grant low in reset");
  }
  h.set_reset(false);

  // Access in the first cycle after reset
  ApbTransfer first;
  first.addr = LM_ACTIVE(LM_DIDT_BOUND);
  auto record = h.apb_post(first);
  const uint64_t release = h.cycle();
  h.step_until([&] { return record->done; }, 200);
  h.check(record->done && !record->error && record->setup_cycle == release,
          "read in the first cycle after reset completes");

  // en_didt is low after reset, so requests wait until firmware applies
  h.step(2000);
  bool none = true;
  for (unsigned c = 0; c < kNumCores; ++c) none = none && h.out().lm_core_wake_gnt[c] == 0;
  h.check(none, "no grant before the scheduler is enabled again");
  read_wake_status(env);
  checker.set_wait_check(false);
  env.write(LM_CTRL, kEnBlock | kEnDidt);
  env.commit();
  h.step(300);
  checker.clear_worst();
  checker.set_wait_check(true);
  h.step(3000);
  read_wake_status(env);
  h.check(checker.grants() > 100, "grants resume after the apply");
  h.check(checker.violations() == 0, "wake checker held");
  return finish_with_mismatches(env);
}

// WAKE REQUESTS DURING A DROOP AND A FREQUENCY CHANGE
int didt_droop_freq(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  WakeChecker checker(h);
  WakeTraffic traffic(h, args.seed);
  if (!env.bring_up(kWakeEnables | kEnTherm | kEnPmeter)) return finish_with_mismatches(env);
  env.set_requests(std::vector<uint32_t>(kNumCores, 60));
  h.check(env.wait_settled(300000), "settled at ratio 60");
  traffic.set_random(true);
  traffic.set_rates(0.05, 0.005, 30);

  for (uint32_t target : {120u, 80u, 140u}) {
    env.set_requests(std::vector<uint32_t>(kNumCores, target));
    const bool open = h.step_until([&] { return h.out().lm_clk_req[0] != 0; }, 100000);
    h.check(open, "clock request on core 0 for ratio %u", target);
    const uint64_t grants_before = checker.grants();
    env.plant->set_rail_extra_current(0, 110.0, 5.0);
    h.step(40);
    env.plant->set_rail_extra_current(0, 0.0, 50.0);
    h.step(400);
    h.check(checker.grants() > grants_before, "grants continue through the droop at ratio %u", target);
    h.check(env.wait_settled(300000), "settled at ratio %u", target);
    read_wake_status(env);
  }
  h.check(checker.violations() == 0, "wake checker held");
  return finish_with_mismatches(env);
}

// VIOLATION, ITS INTERRUPT AND THE CLEAR COMMANDS
// A slow legal bucket leaves requests waiting for hundreds of cycles, then a
// legal bucket with a short bound is applied under them.
int didt_violation(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  WakeChecker checker(h);
  WakeTraffic traffic(h, args.seed);
  if (!env.bring_up(kWakeEnables)) return finish_with_mismatches(env);

  WakeBucket slow;
  slow.cost[0] = slow.cost[1] = 48;
  slow.refill = 1;
  slow.capacity = 48;
  slow.wait_bound = legal_bound(slow);
  apply_bucket(env, checker, slow);
  env.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  env.write(LM_IRQ_ENABLE, 1u << LM_IRQ_DIDT_VIOLATION_SHIFT);
  traffic.raise_all();
  h.step(50);
  h.check(!any_violation(env), "no violation under the slow bucket");

  WakeBucket fast;
  fast.cost[0] = fast.cost[1] = 48;
  fast.refill = 16;
  fast.capacity = 63;
  fast.wait_bound = legal_bound(fast);
  checker.set_wait_check(false);
  apply_bucket(env, checker, fast);
  h.step(4);
  h.check(any_violation(env), "violation set by waits above the new bound");
  h.check(env.read(LM_IRQ_STATUS) & (1u << LM_IRQ_DIDT_VIOLATION_SHIFT), "DIDT_VIOLATION interrupt status");
  h.check(h.out().lm_irq, "interrupt line high");
  h.check(h.step_until([&] { return traffic.all_granted(); }, 4000), "every request granted");
  const uint32_t worst = read_wake_status(env);
  h.check(worst > fast.wait_bound, "worst wait %u above the new bound", worst);

  // Clears: the flag stays clear once no request is waiting too long
  env.write(LM_DIDT_CLR, 0xFFFF);
  h.step(4);
  h.check(!any_violation(env), "violation cleared");
  h.check(read_wake_status(env) == 0, "worst wait cleared");
  env.write(LM_IRQ_STATUS, 1u << LM_IRQ_DIDT_VIOLATION_SHIFT);
  h.step(2);
  h.check(!h.out().lm_irq, "interrupt line low after the clear");
  traffic.drop_all();
  h.step(20);
  return finish_with_mismatches(env);
}

// NEW REGISTERS: RESET VALUES, LOCK AND THE CHECKS 20 TO 26
int newregs(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.start(env.cfg.boot_vcode, 40);

  struct Expect {
    uint32_t addr;
    uint32_t value;
    const char* name;
  };
  const Expect expects[] = {
      {LM_VF_STAGGER, LM_VF_STAGGER_RESET, "VF_STAGGER"},
      {LM_DIDT_BUCKET, 0x00000420u, "DIDT_BUCKET"},
      {LM_DIDT_COST, 0x00001008u, "DIDT_COST"},
      {LM_AGB_WINDOW, 0x00040110u, "AGB_WINDOW"},
      {LM_AGB_TARGET, 0x00200010u, "AGB_TARGET"},
      {LM_AGB_BURST, 0x0000E010u, "AGB_BURST"},
      {LM_ACTIVE(LM_DIDT_BUCKET), 0x00000420u, "DIDT_BUCKET active"},
      {LM_ACTIVE(LM_AGB_WINDOW), 0x00040110u, "AGB_WINDOW active"},
      {LM_DIDT_CLR, 0, "DIDT_CLR"},
  };
  for (const Expect& expect : expects) {
    bool error = true;
    const uint32_t value = h.apb_read(expect.addr, &error);
    h.check(!error && value == expect.value, "%s read 0x%08x err %d, expected 0x%08x", expect.name, value,
            error, expect.value);
  }

  // The reset bound is legal at this size and a multiple of 16
  const uint32_t bound = env.read(LM_DIDT_BOUND);
  WakeBucket reset_bucket;
  h.check(bound % 16 == 0 && bound >= legal_bound(reset_bucket) && bound < legal_bound(reset_bucket) + 16,
          "reset wait bound %u is the smallest legal bound rounded up to 16", bound);
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.check((env.read(LM_RAIL_FLAGS(r)) >> LM_RAIL_FLAGS_AGB_FROZEN_SHIFT) & 1, "rail %u guardband frozen", r);
    h.check((env.read(LM_AGB_RAIL(r)) & 0xFF) == 0, "rail %u offset at the fused maximum 0", r);
  }
  env.write(LM_IRQ_ENABLE, LM_IRQ_ALL_MASK);
  h.check(env.read(LM_IRQ_ENABLE) == LM_IRQ_ALL_MASK, "IRQ_ENABLE holds 15 sources");
  env.write(LM_IRQ_ENABLE, 0);

  // Every new check rejects the whole apply, first failing check wins
  struct Bad {
    uint32_t addr;
    uint32_t value;
    uint32_t check;
    uint32_t index;
  };
  const Bad bads[] = {
      {LM_DIDT_BUCKET, 0x0020, LM_CHECK_DIDT_REFILL, 0},
      {LM_DIDT_COST, 0x1000, LM_CHECK_DIDT_COST, 0},
      {LM_DIDT_COST, 0x0008, LM_CHECK_DIDT_COST, 1},
      {LM_DIDT_BUCKET, 0x0412, LM_CHECK_DIDT_CAPACITY, 0},
      {LM_DIDT_BOUND, 17, LM_CHECK_DIDT_BOUND, 0},
      {LM_DIDT_BOUND, 1, LM_CHECK_DIDT_BOUND, 0},
      {LM_DIDT_BOUND, 65, LM_CHECK_DIDT_RATE, 0},
      {LM_AGB_WINDOW, 0x00040100, LM_CHECK_AGB_WINDOW, 0},
      {LM_AGB_TARGET, 0x00100011, LM_CHECK_AGB_TARGET, 0},
  };
  for (const Bad& bad : bads) {
    const uint32_t keep = env.read(bad.addr);
    env.write(bad.addr, bad.value);
    const uint32_t status = env.commit(false);
    h.check((status & 0xFF) == bad.check && ((status >> 8) & 0xFF) == bad.index,
            "0x%04x = 0x%08x rejected with CHECK %u INDEX %u (APPLY_STATUS 0x%08x)", bad.addr, bad.value,
            bad.check, bad.index, status);
    env.write(bad.addr, keep);
  }
  env.write(LM_DIDT_BOUND, 66);
  const uint32_t edge = env.commit();
  h.check((edge & 0xFF) == 0, "bound 66 at the rate edge accepted");

  // LOCK covers the guardband window and targets, not the scheduler
  env.write(LM_LOCK, 1);
  bool error = false;
  error = h.apb_write(LM_AGB_WINDOW, 0x00040210);
  h.check(error, "AGB_WINDOW locked");
  error = h.apb_write(LM_AGB_TARGET, 0x00200002);
  h.check(error, "AGB_TARGET locked");
  h.check(env.read(LM_AGB_WINDOW) == 0x00040110u, "locked write changed nothing");
  error = h.apb_write(LM_DIDT_BUCKET, 0x0420);
  h.check(!error, "DIDT_BUCKET still writable under LOCK");
  error = h.apb_write(LM_VF_STAGGER, LM_VF_STAGGER_RESET);
  h.check(!error, "VF_STAGGER still writable under LOCK");
  return finish_with_mismatches(env);
}

// DEFERRED APPLY
// A shadow write completing in the last eight cycles up to the tick defers
// the apply to the next tick, and a COMMIT alone does not.
int regs_defer(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.start(env.cfg.boot_vcode, 40);
  const uint32_t interval = kIntervalCyclesReset;
  h.check(h.step_until([&] { return h.tick(); }, 2000), "tick seen");
  uint64_t tick = h.cycle();

  auto next_tick = [&] {
    while (tick < h.cycle() + 40) tick += interval;
  };
  auto write_at = [&](uint64_t complete, uint32_t addr, uint32_t data) {
    h.step_until([&] { return h.cycle() == complete - 2; }, 5000);
    ApbTransfer transfer;
    transfer.write = true;
    transfer.addr = addr;
    transfer.wdata = data;
    auto record = h.apb_post(transfer);
    h.step_until([&] { return record->done; }, 100);
    h.check(record->complete_cycle == complete, "write to 0x%04x completed in cycle %llu (wanted %llu)", addr,
            static_cast<unsigned long long>(record->complete_cycle), static_cast<unsigned long long>(complete));
  };
  auto count = [&] { return env.read(LM_APPLY_STATUS) >> 16; };

  struct Case {
    int offset;  // completion cycle relative to the tick
    bool deferred;
  };
  uint32_t value = 0x100;
  for (const Case& c : {Case{0, true}, Case{-7, true}, Case{-8, false}, Case{-3, true}, Case{-20, false}}) {
    env.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
    env.write(LM_COMMIT, 1);
    const uint32_t before = count();
    next_tick();
    ++value;
    write_at(tick + c.offset, LM_LIM_TRIM_KI, value);
    h.step_until([&] { return h.cycle() > tick; }, 100);
    const uint32_t active = env.read(LM_ACTIVE(LM_LIM_TRIM_KI));
    if (c.deferred) {
      h.check(active != value, "write at tick%+d not applied at that tick", c.offset);
      h.check(env.read(LM_COMMIT) == 1, "COMMIT still pending after a deferred tick (write at tick%+d)", c.offset);
      h.check(count() == before, "deferred tick counts no apply");
      h.check((env.read(LM_IRQ_STATUS) & 3) == 0, "deferred tick raises neither APPLY_DONE nor APPLY_REJECT");
      tick += interval;
      h.step_until([&] { return h.cycle() > tick; }, 2 * interval);
      h.check(env.read(LM_ACTIVE(LM_LIM_TRIM_KI)) == value, "write at tick%+d applied at the next tick",
              c.offset);
    } else {
      h.check(active == value, "write at tick%+d applied at that tick", c.offset);
    }
    h.check(count() == before + 1, "one apply counted (write at tick%+d)", c.offset);
  }

  // COMMIT alone in the tick cycle applies there
  next_tick();
  const uint32_t before = count();
  write_at(tick, LM_COMMIT, 1);
  h.step(2);
  h.check(count() == before + 1, "COMMIT in the tick cycle applied at that tick");
  return finish_with_mismatches(env);
}

RegisterTest register_didt_burst("didt_burst", didt_burst);
RegisterTest register_didt_review("didt_review", didt_review);
RegisterTest register_didt_random("didt_random", didt_random);
RegisterTest register_didt_reset("didt_reset", didt_reset);
RegisterTest register_didt_droop_freq("didt_droop_freq", didt_droop_freq);
RegisterTest register_didt_violation("didt_violation", didt_violation);
RegisterTest register_newregs("newregs", newregs);
RegisterTest register_regs_defer("regs_defer", regs_defer);

}  // namespace
}  // namespace lm
