// Sensor codes at and next to every droop threshold, with the vote at its edge.
#include <algorithm>
#include <cstdio>
#include <vector>

#include "lm_regs.h"
#include "top_env.h"

namespace lm {
namespace {

constexpr unsigned kLevels = 2;
constexpr unsigned kSetCycles = 4;    // first code, held from the input flop
constexpr unsigned kHoldCycles = 64;  // second code, long enough for the ramp to settle
constexpr unsigned kEndWindow = 8;    // last cycles of the second code, compared exactly
constexpr unsigned kTries = 4;

struct Thresholds {
  int32_t baseline = 0;
  uint32_t set[kLevels] = {0, 0};
  uint32_t rel[kLevels] = {0, 0};
};

struct Forced {
  unsigned core;
  uint32_t first;   // code of the first kSetCycles cycles
  uint32_t second;  // code of the next kHoldCycles cycles
};

struct Case {
  const char* name;
  std::vector<Forced> forced;
};

// Threshold as Fast Path (Shared datapath) forms it, floor by arithmetic shift
uint32_t threshold_of(int64_t baseline, uint32_t k_gain, uint32_t need, uint32_t margin) {
  const int64_t sum = baseline + static_cast<int64_t>(k_gain) * static_cast<int64_t>(need + margin);
  const int64_t floor = sum >= 0 ? sum / 256 : -((-sum + 255) / 256);
  return static_cast<uint32_t>(std::min<int64_t>(std::max<int64_t>(floor, 0), int64_t(1) << kSensorW));
}

class EdgeRun {
 public:
  explicit EdgeRun(TopEnv& env) : env_(env), h_(env.h) {}

  // Thresholds of every sensor of a rail from the status registers
  std::vector<Thresholds> read_rail(unsigned rail, uint32_t& need) {
    need = env_.read(LM_VF_RAIL_NEED(rail)) & 0xFF;
    std::vector<Thresholds> result(kCoresPerRail);
    unsigned healthy = 0;
    for (unsigned i = 0; i < kCoresPerRail; ++i) {
      const uint32_t flags = env_.read(LM_CORE_FLAGS(rail * kCoresPerRail + i));
      healthy += (flags & 3) == 2;
    }
    h_.check(healthy == kCoresPerRail, "rail %u: every sensor warm and not bad (%u of %u)", rail, healthy,
             kCoresPerRail);
    for (unsigned i = 0; i < kCoresPerRail; ++i) {
      Thresholds& t = result[i];
      t.baseline = static_cast<int32_t>(env_.read(LM_SNS_BASELINE(rail * kCoresPerRail + i)));
      for (unsigned l = 0; l < kLevels; ++l) {
        t.set[l] = threshold_of(t.baseline, env_.cfg.k_gain[rail], need, env_.cfg.margin_set[l]);
        t.rel[l] = threshold_of(t.baseline, env_.cfg.k_gain[rail], need, env_.cfg.margin_rel[l]);
      }
    }
    return result;
  }

  // Runs one case, retried while a baseline update moves a threshold under
  // it. Returns false when the thresholds never held still.
  bool run(unsigned rail, unsigned vote, const std::vector<Thresholds>& at,
           const std::function<Case(const std::vector<Thresholds>&)>& make) {
    std::vector<Thresholds> thresholds = at;
    for (unsigned attempt = 0; attempt < kTries; ++attempt) {
      const Case c = make(thresholds);
      if (!in_range(c)) {
        h_.note("rail %u vote %u %s: a code falls outside the sensor range, case left out", rail, vote, c.name);
        return true;
      }
      Outcome seen = drive(c);
      uint32_t need = 0;
      const std::vector<Thresholds> after = read_rail(rail, need);
      if (same(after, thresholds) && need == need_) {
        compare(rail, vote, c, thresholds, seen);
        ++cases_;
        return true;
      }
      thresholds = after;
      need_ = need;
    }
    h_.check(false, "rail %u vote %u: thresholds moved in every attempt", rail, vote);
    return false;
  }

  void set_need(uint32_t need) { need_ = need; }
  unsigned cases() const { return cases_; }

 private:
  struct Outcome {
    std::vector<unsigned> stretch_rise;       // cycles from the input flop, 0 for none
    std::vector<unsigned> throttle_first;     // throttle in the cycle after the stretch edge
    std::vector<std::vector<uint32_t>> end_throttle, end_stretch;
    std::vector<uint32_t> others_low;         // lowest code of each unforced sensor
    uint64_t skipped = 0, checks = 0;
  };

  bool in_range(const Case& c) const {
    for (const Forced& f : c.forced) {
      for (uint32_t code : {f.first, f.second}) {
        if (code < env_.cfg.range_lo || code > env_.cfg.range_hi) return false;
      }
    }
    return true;
  }

  static bool same(const std::vector<Thresholds>& a, const std::vector<Thresholds>& b) {
    for (size_t i = 0; i < a.size(); ++i) {
      for (unsigned l = 0; l < kLevels; ++l) {
        if (a[i].set[l] != b[i].set[l] || a[i].rel[l] != b[i].rel[l]) return false;
      }
    }
    return true;
  }

  bool quiet() const {
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (h_.out().lm_core_stretch[c] || h_.out().lm_core_throttle[c]) return false;
    }
    return true;
  }

  Outcome drive(const Case& c) {
    h_.check(h_.step_until([&] { return quiet(); }, 20000), "%s: outputs quiet before the case", c.name);
    h_.step(4);
    Outcome out;
    out.end_throttle.assign(kNumCores, {});
    out.end_stretch.assign(kNumCores, {});
    out.stretch_rise.assign(kNumCores, 0);
    out.throttle_first.assign(kNumCores, 0);
    out.others_low.assign(kNumCores, ~0u);
    std::vector<bool> forced(kNumCores, false);
    for (const Forced& f : c.forced) forced[f.core] = true;
    const uint64_t skipped = env_.reference ? env_.reference->fast_skipped() : 0;
    const uint64_t checks = env_.reference ? env_.reference->checks() : 0;

    for (const Forced& f : c.forced) env_.force_code(f.core, f.first);
    const uint64_t flop = h_.cycle() + 1;
    const unsigned total = kSetCycles + kHoldCycles;
    for (unsigned n = 0; n < total; ++n) {
      h_.step();
      if (h_.cycle() == flop + kSetCycles - 1) {
        for (const Forced& f : c.forced) env_.force_code(f.core, f.second);
      }
      const unsigned age = static_cast<unsigned>(h_.cycle() - flop);
      for (unsigned core = 0; core < kNumCores; ++core) {
        if (!forced[core]) out.others_low[core] = std::min(out.others_low[core], h_.in().sns_lm_code[core]);
        if (age == 2) out.stretch_rise[core] = h_.out().lm_core_stretch[core];
        if (age == 3) out.throttle_first[core] = h_.out().lm_core_throttle[core];
        if (age + kEndWindow >= total) {
          out.end_stretch[core].push_back(h_.out().lm_core_stretch[core]);
          out.end_throttle[core].push_back(h_.out().lm_core_throttle[core]);
        }
      }
    }
    for (const Forced& f : c.forced) env_.release_code(f.core);
    if (env_.reference) {
      out.skipped = env_.reference->fast_skipped() - skipped;
      out.checks = env_.reference->checks() - checks;
    }
    return out;
  }

  // Level bits of every core of the rail from the codes, as Fast Path (Flags
  // and votes, Core droop state) gives them
  void flags(unsigned rail, unsigned vote, const Case& c, const std::vector<Thresholds>& t, bool second,
             std::vector<uint8_t>& set, std::vector<uint8_t>& hold) const {
    set.assign(kCoresPerRail, 0);
    hold.assign(kCoresPerRail, 0);
    unsigned set_count[kLevels] = {0, 0}, hold_count[kLevels] = {0, 0};
    for (const Forced& f : c.forced) {
      const unsigned i = f.core - rail * kCoresPerRail;
      const uint32_t code = second ? f.second : f.first;
      for (unsigned l = 0; l < kLevels; ++l) {
        if (code < t[i].set[l]) {
          set[i] |= 1u << l;
          ++set_count[l];
        }
        if (code < t[i].rel[l]) {
          hold[i] |= 1u << l;
          ++hold_count[l];
        }
      }
    }
    const unsigned vote_eff = std::max(1u, std::min(vote, kCoresPerRail));
    for (unsigned l = 0; l < kLevels; ++l) {
      for (unsigned i = 0; i < kCoresPerRail; ++i) {
        if (set_count[l] >= vote_eff) set[i] |= 1u << l;
        if (hold_count[l] >= vote_eff) hold[i] |= 1u << l;
      }
    }
  }

  uint32_t target(uint8_t level) const {
    return std::max((level & 1) ? env_.cfg.throttle_l1 : 0u, (level & 2) ? env_.cfg.throttle_l2 : 0u);
  }

  void compare(unsigned rail, unsigned vote, const Case& c, const std::vector<Thresholds>& t,
               const Outcome& out) {
    std::vector<uint8_t> set1, hold1, set2, hold2;
    flags(rail, vote, c, t, false, set1, hold1);
    flags(rail, vote, c, t, true, set2, hold2);
    for (unsigned core = 0; core < kNumCores; ++core) {
      uint8_t first = 0, last = 0;
      if (rail_of_core(core) == rail) {
        const unsigned i = core - rail * kCoresPerRail;
        first = set1[i];
        last = set2[i] | (first & hold2[i]);
        if (out.others_low[core] != ~0u) {
          h_.check(out.others_low[core] >= t[i].rel[0], "rail %u vote %u %s: unforced sensor %u at %u, "
                   "below its release threshold %u", rail, vote, c.name, core, out.others_low[core], t[i].rel[0]);
        }
      }
      const bool stretch_expected = (first & 2) != 0;
      const uint32_t throttle_expected = target(first);
      h_.check(out.stretch_rise[core] == stretch_expected,
               "rail %u vote %u %s: core %u stretch %u two cycles after the input flop, expected %u", rail,
               vote, c.name, core, out.stretch_rise[core], stretch_expected);
      h_.check(out.throttle_first[core] == throttle_expected,
               "rail %u vote %u %s: core %u throttle %u three cycles after the input flop, expected %u", rail,
               vote, c.name, core, out.throttle_first[core], throttle_expected);
      bool end_ok = true;
      for (size_t n = 0; n < out.end_stretch[core].size(); ++n) {
        end_ok &= out.end_stretch[core][n] == ((last & 2) ? 1u : 0u);
        end_ok &= out.end_throttle[core][n] == target(last);
      }
      h_.check(end_ok, "rail %u vote %u %s: core %u ends at stretch %u throttle %u, expected %u and %u", rail,
               vote, c.name, core, out.end_stretch[core].back(), out.end_throttle[core].back(),
               (last & 2) ? 1u : 0u, target(last));
    }
    if (env_.reference) {
      h_.check(out.skipped == 0, "rail %u vote %u %s: the model left %llu core-cycles undecided", rail, vote,
               c.name, static_cast<unsigned long long>(out.skipped));
      h_.check(out.checks > 0, "rail %u vote %u %s: the model made no check", rail, vote, c.name);
    }
  }

  TopEnv& env_;
  Harness& h_;
  uint32_t need_ = 0;
  unsigned cases_ = 0;
};

void set_vote(TopEnv& env, uint32_t vote) {
  env.cfg.vote = vote;
  env.write(LM_SNS_CTRL, (vote & 0x7F) | ((env.cfg.base_shift & 0xF) << 8) | ((env.cfg.range_limit & 0xFF) << 16));
  env.commit();
}

int threshold_edges(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.cfg.ctrl = kEnBlock | kEnDroop | kEnVfseq | kEnAlloc;
  env.cfg.ramp_dwell = 4;
  env.cfg.stretch_hold = 8;
  // The unforced sensors must stay above every release threshold through
  // their noise, so the rails run 24 codes above need.
  env.cfg.guardband.assign(kNumRails, 24);
  // At six bits the plant's noise is a tenth of a code, so a sensor would
  // read as stuck and go bad. The vote edge needs every sensor counted.
  env.cfg.stuck_window = 0;
  if (!env.bring_up(env.cfg.ctrl)) return env.finish();
  // Forced codes far below the baseline would move it at the next visit and
  // the thresholds with it. At a shift of 15 the update rounds to zero for
  // any residual within 64 codes of the baseline. The shift is raised once
  // the sensors are warm, because the warm-up at 15 is 2^17 updates.
  env.cfg.base_shift = 15;
  set_vote(env, env.cfg.vote);
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));
  h.check(env.wait_settled(400000), "settled at ratio 100");
  h.step(20000);

  EdgeRun run(env);
  const int offsets[] = {-1, 0, 1};
  const char* offset_names[] = {"one below", "at", "one above"};
  std::vector<uint32_t> votes = {2, 1};
  if (kCoresPerRail >= 3) votes.push_back(3);
  votes.push_back(kCoresPerRail + 1);

  for (uint32_t vote : votes) {
    set_vote(env, vote);
    h.step(200);
    const unsigned voters = std::min<unsigned>(vote, kCoresPerRail);
    for (unsigned r = 0; r < kNumRails; ++r) {
      const unsigned first = r * kCoresPerRail;
      uint32_t need = 0;
      std::vector<Thresholds> t = run.read_rail(r, need);
      run.set_need(need);
      char name[96];

      // One sensor at each threshold, below the vote
      if (vote >= 2) {
        for (unsigned l = 0; l < kLevels; ++l) {
          for (unsigned k = 0; k < 3; ++k) {
            run.run(r, vote, t, [&](const std::vector<Thresholds>& at) {
              std::snprintf(name, sizeof name, "sensor %u %s level-%u assert", first, offset_names[k], l + 1);
              const uint32_t code = at[0].set[l] + offsets[k];
              return Case{name, {{first, code, code}}};
            });
            run.run(r, vote, t, [&](const std::vector<Thresholds>& at) {
              std::snprintf(name, sizeof name, "sensor %u %s level-%u release", first, offset_names[k], l + 1);
              return Case{name, {{first, at[0].set[l] - 1, at[0].rel[l] + offsets[k]}}};
            });
          }
        }
      }

      // The vote at its edge: every voter one below, the last one at, below
      // and above its threshold
      for (unsigned l = 0; l < kLevels; ++l) {
        for (unsigned k = 0; k < 3; ++k) {
          run.run(r, vote, t, [&](const std::vector<Thresholds>& at) {
            std::snprintf(name, sizeof name, "%u voters, the last %s level-%u assert", voters, offset_names[k], l + 1);
            Case c{name, {}};
            for (unsigned i = 0; i < voters; ++i) {
              const uint32_t code = at[i].set[l] + (i + 1 == voters ? offsets[k] : -1);
              c.forced.push_back({first + i, code, code});
            }
            return c;
          });
          run.run(r, vote, t, [&](const std::vector<Thresholds>& at) {
            std::snprintf(name, sizeof name, "%u voters, the last %s level-%u release", voters, offset_names[k], l + 1);
            Case c{name, {}};
            for (unsigned i = 0; i < voters; ++i) {
              const uint32_t code = at[i].rel[l] + (i + 1 == voters ? offsets[k] : -1);
              c.forced.push_back({first + i, at[i].set[l] - 1, code});
            }
            return c;
          });
        }
      }
    }
  }
  h.check(run.cases() > 0, "threshold cases were run (%u)", run.cases());
  h.note("%u threshold cases compared", run.cases());
  return env.finish();
}

RegisterTest register_threshold_edges("threshold_edges", threshold_edges);

}  // namespace
}  // namespace lm
