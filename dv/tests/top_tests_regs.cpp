// Register, reset and apply tests at the top level.
#include <algorithm>

#include "lm_regs.h"
#include "top_env.h"

namespace lm {
namespace {

// Smallest base_shift of at least 6 whose time constant, 2^n visits of 6N
// cycles, is 16 intervals of 533 cycles or more
uint32_t reset_base_shift(uint32_t cores) {
  uint32_t shift = 6;
  while ((6u * cores << shift) < 16u * 533u) ++shift;
  return shift;
}

// REGISTER SMOKE
int regs_smoke(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.start(env.cfg.boot_vcode, 40);

  // Reset values as the register map gives them
  struct Expect {
    uint32_t addr;
    uint32_t value;
    const char* name;
  };
  const Expect expects[] = {
      {LM_ID, 0x4C4D0001u, "ID"},
      {LM_PARAM, kNumCores | (kNumRails << 8) | (kSensorW << 12) | (kNumEvents << 16) |
                     (kActW << 24), "PARAM"},
      {LM_COMMIT, 0, "COMMIT"},
      {LM_APPLY_STATUS, 0, "APPLY_STATUS"},
      {LM_CTRL, 0, "CTRL"},
      {LM_INTERVAL, 0x215, "INTERVAL"},
      {LM_SNS_CTRL, 0x00100002u | (reset_base_shift(kNumCores) << 8), "SNS_CTRL"},
      {LM_SNS_OWN(0), 0x00000000u, "SNS_OWN(0)"},
      {LM_ACTIVE(LM_SNS_OWN(kNumRails - 1)), 0x00000000u, "SNS_OWN active"},
      // The meter is off, so every core takes its rail's worst-case drop
      {LM_SNS_OWN_DROP(0), 0x00u, "SNS_OWN_DROP(0)"},
      {LM_SNS_OWN_DROP(kNumCores - 1), 0x00u, "SNS_OWN_DROP last"},
      {LM_DROOP_CTRL, 0x00400872u, "DROOP_CTRL"},
      {LM_VF_VRANGE, 0x00A0E664u, "VF_VRANGE"},
      {LM_SAFE, 0x0004B428u, "SAFE"},
      {LM_VF_TABLE(0, 5), (8u + 7u * 5u) | ((120u + 3u * 5u) << 8), "VF_TABLE(0,5)"},
      {LM_ACTIVE(LM_INTERVAL), 0x215, "INTERVAL active"},
      {LM_ACTIVE(LM_SAFE), 0x0004B428u, "SAFE active"},
      // Every rail is blind from reset with the intake off, and the blind
      // edge starts at 1, so no interrupt source is set.
      {LM_IRQ_STATUS, 0u, "IRQ_STATUS"},
  };
  for (const Expect& expect : expects) {
    bool error = true;
    const uint32_t value = h.apb_read(expect.addr, &error);
    h.check(!error && value == expect.value, "%s read 0x%08x err %d, expected 0x%08x",
            expect.name, value, error, expect.value);
  }
  h.check(LM_INTERVAL_RESET == 0x215 && LM_SNS_CTRL_RESET(32u) == 0x00100602u &&
              LM_SAFE_RESET == 0x0004B428u && LM_ID_RESET == 0x4C4D0001u,
          "header reset values match the map");

  // Write and read back through the shadow, active copy unchanged
  bool error = h.apb_write(LM_LIM_TRIM_KI, 0x1234);
  h.check(!error, "RW write accepted");
  h.check(h.apb_read(LM_LIM_TRIM_KI, &error) == 0x1234 && !error, "shadow read back");
  h.check(h.apb_read(LM_ACTIVE(LM_LIM_TRIM_KI), &error) == 4 && !error,
          "active copy keeps its reset value before COMMIT");

  // PSLVERR cases
  struct Bad {
    uint32_t addr;
    bool write;
    uint32_t strb;
    const char* name;
  };
  std::vector<Bad> bads = {
      {0x3000, false, 0xF, "unmapped read"},
      {0x3000, true, 0xF, "unmapped write"},
      {0x0102, false, 0xF, "misaligned read"},
      {LM_ID, true, 0xF, "write to ID"},
      {LM_ACTIVE(LM_CTRL), true, 0xF, "write to an active copy"},
      {LM_PM_PKG_POWER, true, 0xF, "write to status"},
      {LM_LIM_TRIM_KI, true, 0x3, "partial strobe"},
  };
  if (kNumCores < 64) bads.push_back({LM_LIM_CORE(kNumCores), false, 0xF, "core above NUM_CORES"});
  if (kNumRails < 8) bads.push_back({LM_SNS_RAIL(kNumRails), false, 0xF, "rail above NUM_RAILS"});
  for (const Bad& bad : bads) {
    ApbTransfer transfer;
    transfer.addr = bad.addr;
    transfer.write = bad.write;
    transfer.wdata = 0xA5A5A5A5u;
    transfer.strb = bad.strb;
    auto record = h.apb_post(transfer);
    h.step_until([&] { return record->done; }, 100);
    h.check(record->done && record->error, "%s at 0x%04x gives PSLVERR", bad.name, bad.addr);
    if (!bad.write) h.check(record->rdata == 0, "%s reads zero", bad.name);
  }
  h.check(h.apb_read(LM_LIM_TRIM_KI, &error) == 0x1234, "errored partial write changed nothing");
  h.check(h.apb_read(LM_ID, &error) == 0x4C4D0001u, "errored write to ID changed nothing");

  // One wait state: setup, access with pready low, access with pready high
  ApbTransfer transfer;
  transfer.addr = LM_ID;
  auto record = h.apb_post(transfer);
  h.step_until([&] { return record->done; }, 100);
  h.check(record->complete_cycle == record->setup_cycle + 2,
          "transfer takes exactly one wait state (setup %llu, complete %llu)",
          static_cast<unsigned long long>(record->setup_cycle),
          static_cast<unsigned long long>(record->complete_cycle));
  return env.finish();
}

// RESET IN MID-TRAFFIC
int reset_traffic(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.cfg.ctrl = kEnBlock | kEnDroop | kEnVfseq | kEnAlloc;
  if (!env.bring_up(env.cfg.ctrl)) return env.finish();
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));

  // Cut off a write in its access phase while handshakes are moving
  for (unsigned round = 0; round < 3; ++round) {
    h.step(100 + 37 * round);
    ApbTransfer write;
    write.write = true;
    write.addr = LM_LIM_TRIM_KI;
    write.wdata = 0x777 + round;
    auto cut = h.apb_post(write);
    h.step(1 + round % 2);
    h.check(!cut->done, "write still in flight when reset asserts");
    h.set_reset(true);
    h.check(cut->aborted, "write cut off");
    for (unsigned n = 0; n < 6; ++n) {
      h.step();
      bool quiet = !h.out().apb_pready && !h.out().lm_irq;
      for (unsigned r = 0; r < kNumRails; ++r) quiet = quiet && !h.out().lm_vr_req[r];
      for (unsigned c = 0; c < kNumCores; ++c) {
        quiet = quiet && !h.out().lm_clk_req[c] && h.out().lm_core_stretch[c] &&
                h.out().lm_core_throttle[c] == 7 && !h.out().lm_core_wake_gnt[c];
      }
      h.check(quiet, "in reset: no pready, no request, stretch and throttle 7");
    }
    h.set_reset(false);

    // Access whose setup cycle is the first cycle after reset
    ApbTransfer first;
    first.addr = LM_ID;
    auto record = h.apb_post(first);
    const uint64_t release = h.cycle();
    h.step_until([&] { return record->done; }, 200);
    h.check(record->done && !record->aborted && !record->error && record->rdata == 0x4C4D0001u,
            "read in the first cycle after reset returns ID (0x%08x)", record->rdata);
    h.check(record->setup_cycle == release, "setup in the first cycle after reset");
    bool error = false;
    h.check(h.apb_read(LM_LIM_TRIM_KI, &error) == 4 && !error,
            "cut-off write had no effect and reset restored the register");
    error = h.apb_write(LM_LIM_TRIM_KI, 0x55);
    h.check(!error && h.apb_read(LM_LIM_TRIM_KI) == 0x55, "write after reset works");
  }
  return env.finish();
}

// RESET FROM RANDOM FLOP VALUES
// The binary runs with random initial flop values. Every request and grant
// must be low from time zero, before any clock edge, and through the reset
// and the two cycles of the synchronized release. The reference model checks
// every other output from the first cycle after the release.
int reset_start(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;

  auto quiet = [&](const char* when) {
    const TopOutputs& out = h.out();
    bool low = !out.apb_pready && !out.apb_pslverr && !out.lm_irq;
    for (unsigned r = 0; r < kNumRails; ++r) low = low && !out.lm_vr_req[r];
    for (unsigned c = 0; c < kNumCores; ++c) {
      low = low && !out.lm_clk_req[c] && !out.lm_core_wake_gnt[c];
    }
    h.check(low, "%s: every request and grant low, apb_pready low (cycle %llu)", when,
            static_cast<unsigned long long>(h.cycle()));
    bool prot = true;
    for (unsigned c = 0; c < kNumCores; ++c) {
      prot = prot && out.lm_core_stretch[c] && out.lm_core_throttle[c] == 7;
    }
    h.check(prot, "%s: stretch 1 and throttle 7 (cycle %llu)", when,
            static_cast<unsigned long long>(h.cycle()));
  };

  // Time zero, before the first edge
  h.check(!h.in().rst_n, "reset held from time zero");
  quiet("time zero");

  // Reset held, with wake requests and acknowledges high at every port
  for (unsigned c = 0; c < kNumCores; ++c) {
    h.in().core_lm_wake_req[c] = (1u << kNumWake) - 1;
    h.in().clk_lm_ack[c] = 1;
  }
  for (unsigned r = 0; r < kNumRails; ++r) h.in().vr_lm_ack[r] = 1;
  for (unsigned n = 0; n < 4; ++n) {
    h.step();
    quiet("in reset");
  }

  // Release with the inputs idle, and the two cycles of the synchronizer
  for (unsigned c = 0; c < kNumCores; ++c) {
    h.in().core_lm_wake_req[c] = 0;
    h.in().clk_lm_ack[c] = 0;
  }
  for (unsigned r = 0; r < kNumRails; ++r) h.in().vr_lm_ack[r] = 0;
  h.set_reset(false);
  quiet("released");
  for (unsigned n = 0; n < 3; ++n) {
    h.step();
    quiet("first cycles after the release");
  }

  // The block then answers a read
  bool error = false;
  h.check(h.apb_read(LM_ID, &error) == 0x4C4D0001u && !error, "ID reads after the release");
  h.step(16);
  return env.finish();
}

// RESET PROTECTION
int reset_protect(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.cfg.ctrl = kEnBlock | kEnDroop | kEnVfseq | kEnAlloc;
  env.cfg.warmup = 6;
  env.start(env.cfg.boot_vcode, 40);

  auto protected_now = [&] {
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (!h.out().lm_core_stretch[c] || h.out().lm_core_throttle[c] != 7) return false;
    }
    return true;
  };

  // Programmed but not enabled: the protection must hold
  TopConfig off = env.cfg;
  off.ctrl = 0;
  env.program(off);
  env.commit();
  for (unsigned n = 0; n < 30000; ++n) {
    h.check(protected_now(), "stretch 1 and throttle 7 while the block is disabled");
    h.step();
  }

  // Enable and follow the bring-up
  env.write(LM_CTRL, env.cfg.ctrl);
  env.commit();
  std::vector<bool> at_lowest(kNumCores, false);
  uint64_t last_lowest_ack = 0;
  uint64_t end = 0;
  for (uint64_t n = 0; n < 400000; ++n) {
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (h.in().clk_lm_ack[c] && env.checker->exposure(c) == env.cfg.tables[0].ratio[0]) {
        at_lowest[c] = true;
        last_lowest_ack = h.cycle();
      }
    }
    if (!protected_now()) {
      end = h.cycle();
      break;
    }
    h.step();
  }
  h.check(end != 0, "protection ended after bring-up");
  const bool all_lowest = std::all_of(at_lowest.begin(), at_lowest.end(), [](bool b) { return b; });
  h.check(all_lowest, "every core acknowledged the lowest ratio before the protection ended");
  h.check(end > last_lowest_ack, "protection ended after the last lowest-ratio acknowledge");
  for (unsigned c = 0; c < kNumCores; ++c) {
    h.check(!h.out().lm_core_stretch[c] && h.out().lm_core_throttle[c] == 0,
            "core %u leaves the protection in the same cycle as the others (stretch %u throttle %u)",
            c, h.out().lm_core_stretch[c], h.out().lm_core_throttle[c]);
  }
  h.step(4);
  bool warm = true;
  for (unsigned c = 0; c < kNumCores; ++c) warm = warm && (env.read(LM_CORE_FLAGS(c)) & 2);
  h.check(warm, "every sensor warm when the protection has ended");
  for (unsigned c = 0; c < kNumCores; ++c) {
    h.check(!h.out().lm_core_stretch[c] && h.out().lm_core_throttle[c] == 0,
            "core %u unthrottled after protection (stretch %u throttle %u)", c,
            h.out().lm_core_stretch[c], h.out().lm_core_throttle[c]);
  }
  return env.finish();
}

// SHADOW WRITE IN THE TICK CYCLE
int shadow_tick(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.start(env.cfg.boot_vcode, 40);
  env.write(LM_INTERVAL, 533);

  // Find a tick and predict the next ones
  h.check(h.step_until([&] { return h.tick(); }, 2000), "tick seen");
  uint64_t tick = h.cycle();
  const uint32_t count0 = env.read(LM_APPLY_STATUS) >> 16;

  auto post_at = [&](uint64_t setup, uint32_t addr, uint32_t data) {
    h.step_until([&] { return h.cycle() == setup; }, 5000);
    ApbTransfer transfer;
    transfer.write = true;
    transfer.addr = addr;
    transfer.wdata = data;
    return h.apb_post(transfer);
  };

  // Case 1: COMMIT pending, shadow write completing in the tick cycle. The
  // legality check runs over the eight cycles before the tick, so the apply
  // is deferred to the next tick.
  env.write(LM_COMMIT, 1);
  tick += 533;
  while (tick < h.cycle() + 8) tick += 533;
  auto write1 = post_at(tick - 2, LM_LIM_TRIM_KI, 0x0101);
  h.step_until([&] { return write1->done; }, 100);
  h.check(write1->complete_cycle == tick, "write completed in tick cycle %llu (was %llu)",
          static_cast<unsigned long long>(tick),
          static_cast<unsigned long long>(write1->complete_cycle));
  h.check(h.step_until([&] { return h.cycle() > tick; }, 10), "past the tick");
  h.check(env.read(LM_ACTIVE(LM_LIM_TRIM_KI)) != 0x0101, "write in the tick cycle defers the apply");
  h.check(env.read(LM_COMMIT) == 1, "COMMIT still pending after the deferred tick");
  h.check((env.read(LM_APPLY_STATUS) >> 16) == count0, "no apply counted at the deferred tick");
  tick += 533;
  h.check(h.step_until([&] { return h.cycle() > tick; }, 600), "past the next tick");
  h.check(env.read(LM_ACTIVE(LM_LIM_TRIM_KI)) == 0x0101, "write in the tick cycle applied at the next tick");
  h.check((env.read(LM_APPLY_STATUS) >> 16) == count0 + 1, "one apply counted");

  // Case 2: write completing in the cycle after a tick waits for the next COMMIT
  env.write(LM_COMMIT, 1);
  tick += 533;
  while (tick < h.cycle() + 8) tick += 533;
  auto write2 = post_at(tick - 1, LM_LIM_TRIM_KI, 0x0202);
  h.step_until([&] { return write2->done; }, 100);
  h.check(write2->complete_cycle == tick + 1, "write completed in the cycle after the tick");
  h.check(env.read(LM_ACTIVE(LM_LIM_TRIM_KI)) == 0x0101, "late write not applied");
  h.check(env.read(LM_COMMIT) == 0, "COMMIT no longer pending after the tick");

  // Case 3: COMMIT written in the tick cycle is applied at that tick
  tick += 533;
  while (tick < h.cycle() + 8) tick += 533;
  auto commit = post_at(tick - 2, LM_COMMIT, 1);
  h.step_until([&] { return commit->done; }, 100);
  h.check(commit->complete_cycle == tick, "COMMIT completed in the tick cycle");
  h.step(2);
  h.check(env.read(LM_ACTIVE(LM_LIM_TRIM_KI)) == 0x0202, "COMMIT in the tick cycle applied there");
  h.check((env.read(LM_APPLY_STATUS) >> 16) == count0 + 3, "three applies counted");
  return env.finish();
}

RegisterTest register_regs_smoke("regs_smoke", regs_smoke);
RegisterTest register_reset_traffic("reset_traffic", reset_traffic);
RegisterTest register_reset_protect("reset_protect", reset_protect);
RegisterTest register_reset_start("reset_start", reset_start);
RegisterTest register_shadow_tick("shadow_tick", shadow_tick);

}  // namespace
}  // namespace lm
