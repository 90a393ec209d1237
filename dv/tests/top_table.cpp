// V-F table adoption tests at the top level.
#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>
#include <vector>

#include "lm_regs.h"
#include "top_env.h"

namespace lm {
namespace {

VfTable reset_table() {
  VfTable table;
  for (unsigned p = 0; p < 32; ++p) {
    table.ratio[p] = LM_VF_TABLE_RESET(p) & LM_VF_TABLE_RATIO_MASK;
    table.vcode[p] = (LM_VF_TABLE_RESET(p) & LM_VF_TABLE_VCODE_MASK) >> LM_VF_TABLE_VCODE_SHIFT;
  }
  return table;
}

uint32_t table_word(const VfTable& table, unsigned point) {
  return table.ratio[point] | (table.vcode[point] << LM_VF_TABLE_VCODE_SHIFT);
}

// TABLE WHOSE TOP RATIO IS BELOW THE RUNNING CORES
// Rail 0 runs at ratio 225 and code 255 (vmax) under the reset table with a
// guardband of 42 codes. A table that tops out at ratio 163, code 213, is
// committed. No point of it reaches 225, so the rail must first take its
// cores down to the capped target fmax_new(vmax) and adopt only then.
int table_top_ratio(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  TopConfig& cfg = env.cfg;
  const unsigned rail = 0;
  cfg.ctrl = kEnBlock | kEnAlloc | kEnVfseq;
  cfg.vmin = 100;
  cfg.vmax = 255;
  cfg.boot_vcode = 160;
  cfg.tables[rail] = reset_table();
  cfg.guardband[rail] = 42;
  for (unsigned c = 0; c < kNumCores; ++c) {
    const bool on_rail = rail_of_core(c) == rail;
    cfg.request[c] = on_rail ? 225 : 40;
    cfg.core_max[c] = on_rail ? 225 : 0xFF;
  }
  env.fuse_vf_offset.assign(kNumRails, 0);

  VfTable next;
  for (unsigned p = 0; p < 32; ++p) {
    next.ratio[p] = 8 + 5 * p;
    next.vcode[p] = 120 + 3 * p;
  }
  config next_model;
  next_model.vfseq.vf_ratio[rail].assign(next.ratio.begin(), next.ratio.end());
  next_model.vfseq.vf_vcode[rail].assign(next.vcode.begin(), next.vcode.end());
  const uint32_t capped = vf_fmax(next_model.vfseq, rail, 0, cfg.vmax);
  h.check(capped == 163, "model: fmax of the new table at vmax is 163 (%u)", capped);

  if (!env.bring_up(cfg.ctrl)) return env.finish();
  h.check(env.wait_settled(400000), "settled at ratio 225");
  h.check(env.checker->acked_code(rail) == 255, "rail %u at code 255 (%u)", rail, env.checker->acked_code(rail));
  for (unsigned c = rail * kCoresPerRail; c < (rail + 1) * kCoresPerRail; ++c) {
    h.check(env.checker->exposure(c) == 225, "core %u at ratio 225 (%u)", c, env.checker->exposure(c));
  }

  // Largest exposure of the rail and its safe code, cycle by cycle
  struct Sample {
    uint64_t cycle;
    uint32_t exposure;
    uint32_t safe;
  };
  std::deque<Sample> history;
  const int record = h.add_callback(Stage::kChecker, [&](Harness& hh) {
    uint32_t top = 0;
    for (unsigned c = rail * kCoresPerRail; c < (rail + 1) * kCoresPerRail; ++c) {
      top = std::max(top, env.checker->exposure(c));
    }
    history.push_back({hh.cycle(), top, env.checker->safe_code(rail)});
    if (history.size() > 64) history.pop_front();
  });

  for (unsigned p = 0; p < 32; ++p) env.write(LM_VF_TABLE(rail, p), table_word(next, p));
  env.commit();

  // Reads of the active top point back to back. The read-back returns the
  // new table from the second cycle after the adoption cycle A, so a first
  // read showing it in its first access cycle t gives t - 4 <= A <= t - 2.
  // A rail adopts only after need_new(M) has been valid for two cycles since
  // M last changed, at least 8 cycles, so every sample from t - 4 on must fit
  // the new table.
  const uint32_t old_word = table_word(cfg.tables[rail], 31);
  const uint32_t new_word = table_word(next, 31);
  std::shared_ptr<ApbTransfer> seen;
  const uint64_t stop = h.cycle() + 50000;
  while (h.cycle() < stop) {
    ApbTransfer read;
    read.addr = LM_ACTIVE(LM_VF_TABLE(rail, 31));
    auto entry = h.apb_post(read);
    h.step_until([&] { return entry->done; }, 64);
    if (!h.check(entry->done && !entry->error, "active table read completes")) break;
    if (entry->rdata == new_word) {
      seen = entry;
      break;
    }
    if (entry->rdata != old_word) {
      h.check(false, "active top point 0x%04x is neither table", entry->rdata);
      break;
    }
  }
  h.remove_callback(record);
  if (!h.check(seen != nullptr, "rail %u adopted the new table", rail)) return env.finish();

  const uint64_t first_access = seen->setup_cycle + 1;
  h.note("rail %u adoption seen at cycle %llu", rail, static_cast<unsigned long long>(first_access));
  unsigned checked = 0;
  for (const Sample& sample : history) {
    if (sample.cycle + 4 < first_access) continue;
    const uint32_t fmax = next.fmax(sample.safe, 0);
    ++checked;
    h.check(sample.exposure <= fmax && sample.exposure <= capped,
            "cycle %llu at the adoption: exposure %u, fmax %u of the new table at code %u, cap %u",
            static_cast<unsigned long long>(sample.cycle), sample.exposure, fmax, sample.safe, capped);
  }
  h.check(checked >= 4, "samples around the adoption (%u)", checked);

  // The new table from here on
  std::vector<VfTable> in_use = cfg.tables;
  in_use[rail] = next;
  env.checker->set_tables(in_use);
  cfg.tables[rail] = next;
  h.check(((env.read(LM_RAIL_FLAGS(rail)) >> LM_RAIL_FLAGS_VF_TABLE_PENDING_SHIFT) & 1) == 0,
          "table_pending low after the adoption");
  for (unsigned p = 0; p < 32; ++p) {
    const uint32_t word = env.read(LM_ACTIVE(LM_VF_TABLE(rail, p)));
    h.check(word == table_word(next, p), "active point %u 0x%04x after the adoption", p, word);
  }
  h.check(env.wait_settled(100000), "settled on the new table");
  return env.finish();
}

}  // namespace

RegisterTest register_table_top_ratio("table_top_ratio", table_top_ratio);

}  // namespace lm
