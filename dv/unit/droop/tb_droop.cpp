#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <vector>

#include "../tb_plusarg.h"
#include "Vtb_droop_top.h"
#include "verilated.h"
#include "../snsif/tb_port_bits.h"

#ifndef LM_NUM_CORES
#define LM_NUM_CORES 32
#endif
#ifndef LM_NUM_RAILS
#define LM_NUM_RAILS 4
#endif

namespace {

constexpr int kCores = LM_NUM_CORES;
constexpr int kRails = LM_NUM_RAILS;
constexpr int kPerRail = kCores / kRails;
constexpr int kLevels = 2;
constexpr unsigned kThrottleMax = 7;

struct Inputs {
  bool en_block = true, en_droop = true;
  unsigned tl1 = 2, tl2 = 7, stretch_hold = 4, ramp_dwell = 8;
  bool set[kCores][kLevels] = {}, hold[kCores][kLevels] = {};
  bool rail_set[kRails][kLevels] = {}, rail_hold[kRails][kLevels] = {};
  bool snsif_ready = false, vfseq_ready = false;
  unsigned therm[kCores] = {}, safe[kCores] = {};
  unsigned alert[kRails] = {};
  bool en() const { return en_block && en_droop; }
};

class Model {
 public:
  bool lv[kCores][kLevels];
  bool str[kCores];
  unsigned left[kCores], thr[kCores], dwell[kCores];
  bool stretch_out[kCores];
  unsigned throttle_out[kCores];
  bool prot;
  bool en_prev;
  bool rl[kRails][kLevels];
  bool rail_droop[kRails], agb_stretch[kRails], mitig[kRails];
  bool any[kRails][kLevels], any_prev[kRails][kLevels];
  uint32_t l1[kRails], l2[kRails], cycles[kRails];

  Model() { reset(); }

  void reset() {
    std::memset(lv, 0, sizeof lv);
    std::memset(str, 0, sizeof str);
    std::memset(left, 0, sizeof left);
    std::memset(thr, 0, sizeof thr);
    std::memset(dwell, 0, sizeof dwell);
    for (int c = 0; c < kCores; ++c) {
      stretch_out[c] = true;
      throttle_out[c] = kThrottleMax;
    }
    prot = true;
    en_prev = false;
    std::memset(rl, 0, sizeof rl);
    std::memset(rail_droop, 0, sizeof rail_droop);
    std::memset(agb_stretch, 0, sizeof agb_stretch);
    std::memset(mitig, 0, sizeof mitig);
    std::memset(any, 0, sizeof any);
    std::memset(any_prev, 0, sizeof any_prev);
    std::memset(l1, 0, sizeof l1);
    std::memset(l2, 0, sizeof l2);
    std::memset(cycles, 0, sizeof cycles);
  }

  void edge(const Inputs& in) {
    const bool en = in.en();
    bool lv_n[kCores][kLevels], str_n[kCores];
    unsigned left_n[kCores], thr_n[kCores], dwell_n[kCores];
    for (int c = 0; c < kCores; ++c) {
      int r = c / kPerRail;
      bool rise = false;
      for (int l = 0; l < kLevels; ++l) {
        lv_n[c][l] = en && (in.set[c][l] || in.rail_set[r][l] ||
                            (lv[c][l] && (in.hold[c][l] || in.rail_hold[r][l])));
        rise = rise || (lv_n[c][l] && !lv[c][l]);
      }
      // stretch
      if (!en) {
        str_n[c] = false;
        left_n[c] = 0;
      } else if (!str[c]) {
        str_n[c] = lv_n[c][1];
        left_n[c] = lv_n[c][1] ? (in.stretch_hold ? in.stretch_hold - 1 : 0) : 0;
      } else {
        str_n[c] = lv_n[c][1] || left[c] != 0;
        left_n[c] = left[c] ? left[c] - 1 : 0;
      }
      // throttle ramp, with the rail's alert level in its target; with the
      // response off the droop levels are zero and the ramp runs on the
      // alert level alone, and the cycle that turns it off drops the ramp
      // to the alert level
      unsigned tgt = std::max({lv_n[c][0] ? in.tl1 : 0u, lv_n[c][1] ? in.tl2 : 0u, in.alert[r]});
      if (!en && en_prev) {
        thr_n[c] = in.alert[r];
        dwell_n[c] = 0;
      } else if (tgt >= thr[c] || rise) {
        thr_n[c] = std::max(tgt, thr[c]);
        dwell_n[c] = 0;
      } else if (dwell[c] + 1 >= in.ramp_dwell) {
        thr_n[c] = thr[c] - 1;
        dwell_n[c] = 0;
      } else {
        thr_n[c] = thr[c];
        dwell_n[c] = dwell[c] + 1;
      }
    }
    bool so_n[kCores];
    unsigned to_n[kCores];
    for (int c = 0; c < kCores; ++c) {
      so_n[c] = prot || str_n[c];
      to_n[c] = prot ? kThrottleMax : std::max({thr[c], in.therm[c], in.safe[c], in.alert[c / kPerRail]});
    }
    bool rl_n[kRails][kLevels], rd_n[kRails], as_n[kRails], mi_n[kRails], any_n[kRails][kLevels];
    for (int r = 0; r < kRails; ++r) {
      for (int l = 0; l < kLevels; ++l) {
        rl_n[r][l] = en && (in.rail_set[r][l] || (rl[r][l] && in.rail_hold[r][l]));
        any_n[r][l] = false;
      }
      rd_n[r] = rl_n[r][0] || rl_n[r][1];
      as_n[r] = false;
      mi_n[r] = false;
      for (int i = 0; i < kPerRail; ++i) {
        int c = r * kPerRail + i;
        as_n[r] = as_n[r] || str_n[c];
        mi_n[r] = mi_n[r] || (str_n[c] && !str[c]);
        for (int l = 0; l < kLevels; ++l) any_n[r][l] = any_n[r][l] || lv_n[c][l];
      }
      l1[r] += (any[r][0] && !any_prev[r][0]) ? 1 : 0;
      l2[r] += (any[r][1] && !any_prev[r][1]) ? 1 : 0;
      cycles[r] += agb_stretch[r] ? 1 : 0;
    }
    // commit
    prot = prot && !(in.vfseq_ready && in.snsif_ready);
    en_prev = en;
    std::memcpy(lv, lv_n, sizeof lv);
    std::memcpy(str, str_n, sizeof str);
    std::memcpy(left, left_n, sizeof left);
    std::memcpy(thr, thr_n, sizeof thr);
    std::memcpy(dwell, dwell_n, sizeof dwell);
    std::memcpy(stretch_out, so_n, sizeof so_n);
    std::memcpy(throttle_out, to_n, sizeof to_n);
    std::memcpy(any_prev, any, sizeof any);
    std::memcpy(any, any_n, sizeof any);
    std::memcpy(rl, rl_n, sizeof rl);
    std::memcpy(rail_droop, rd_n, sizeof rd_n);
    std::memcpy(agb_stretch, as_n, sizeof as_n);
    std::memcpy(mitig, mi_n, sizeof mi_n);
  }
};

class Bench {
 public:
  Vtb_droop_top* dut;
  Model model;
  Inputs in;
  std::mt19937 rng;
  int64_t cycle = 0, checks = 0, errors = 0;
  bool in_reset = false;
  int64_t n_stretch = 0, n_ramp = 0, n_events = 0, n_alert = 0;
  uint64_t last_events = 0;

  Bench(Vtb_droop_top* d, unsigned seed) : dut(d), rng(seed) {}

  int irand(int a, int b) { return std::uniform_int_distribution<int>(a, b)(rng); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }

  void drive() {
    dut->en_block = in.en_block;
    dut->en_droop = in.en_droop;
    dut->throttle_l1 = in.tl1;
    dut->throttle_l2 = in.tl2;
    dut->stretch_hold = in.stretch_hold;
    dut->ramp_dwell = in.ramp_dwell;
    dut->snsif_ready = in.snsif_ready;
    dut->vfseq_ready = in.vfseq_ready;
    for (int c = 0; c < kCores; ++c) {
      for (int l = 0; l < kLevels; ++l) {
        put_bits(dut->set_s1, c * 2 + l, 1, in.set[c][l]);
        put_bits(dut->hold_s1, c * 2 + l, 1, in.hold[c][l]);
      }
      put_bits(dut->therm_level, c * 3, 3, in.therm[c]);
      put_bits(dut->safe_level, c * 3, 3, in.safe[c]);
    }
    for (int r = 0; r < kRails; ++r) {
      for (int l = 0; l < kLevels; ++l) {
        put_bits(dut->rail_set_s1, r * 2 + l, 1, in.rail_set[r][l]);
        put_bits(dut->rail_hold_s1, r * 2 + l, 1, in.rail_hold[r][l]);
      }
      put_bits(dut->alert_level, r * 3, 3, in.alert[r]);
    }
  }

  void check(bool ok, const char* what, int index, int64_t expect, int64_t seen) {
    checks++;
    if (!ok) {
      if (errors < 20) {
        std::printf("MISMATCH cycle %lld %s[%d]: expected %lld, seen %lld\n", (long long)cycle,
                    what, index, (long long)expect, (long long)seen);
      }
      errors++;
    }
  }

  void expect(bool ok, const char* what) {
    checks++;
    if (!ok) {
      std::printf("FAILED cycle %lld: %s\n", (long long)cycle, what);
      errors++;
    }
  }

  bool stretch(int c) { return get_bits(dut->stretch, c, 1); }
  unsigned throttle(int c) { return unsigned(get_bits(dut->throttle, c * 3, 3)); }
  uint32_t counter(const decltype(dut->l1_events)& port, int r) {
    return uint32_t(get_bits(port, r * 32, 32));
  }

  void compare() {
    const Model& m = model;
    for (int c = 0; c < kCores; ++c) {
      check(stretch(c) == m.stretch_out[c], "stretch", c, m.stretch_out[c], stretch(c));
      check(throttle(c) == m.throttle_out[c], "throttle", c, m.throttle_out[c], throttle(c));
      n_stretch += stretch(c) && !m.prot;
      n_ramp += throttle(c) > 0 && throttle(c) < kThrottleMax;
    }
    for (int r = 0; r < kRails; ++r) n_alert += in.alert[r] != 0 && !m.prot;
    for (int r = 0; r < kRails; ++r) {
      bool rd = get_bits(dut->rail_droop, r, 1);
      bool mi = get_bits(dut->mitig, r, 1);
      bool rs = get_bits(dut->rail_stretch, r, 1);
      bool sd = get_bits(dut->stat_rail_droop, r, 1);
      check(rd == m.rail_droop[r], "rail_droop", r, m.rail_droop[r], rd);
      check(sd == m.rail_droop[r], "stat_rail_droop", r, m.rail_droop[r], sd);
      check(mi == m.mitig[r], "mitig", r, m.mitig[r], mi);
      check(rs == m.agb_stretch[r], "rail_stretch", r, m.agb_stretch[r], rs);
      check(counter(dut->l1_events, r) == m.l1[r], "l1_events", r, m.l1[r], counter(dut->l1_events, r));
      check(counter(dut->l2_events, r) == m.l2[r], "l2_events", r, m.l2[r], counter(dut->l2_events, r));
      check(counter(dut->stretch_cycles, r) == m.cycles[r], "stretch_cycles", r, m.cycles[r],
            counter(dut->stretch_cycles, r));
    }
    uint64_t total = 0;
    for (int r = 0; r < kRails; ++r) total += uint64_t(m.l1[r]) + m.l2[r];
    if (total > last_events) n_events += int64_t(total - last_events);
    last_events = total;
  }

  void step() {
    drive();
    dut->clk = 0;
    dut->eval();
    compare();
    if (!in_reset) model.edge(in);
    dut->clk = 1;
    dut->eval();
    cycle++;
  }

  void run(int n) {
    for (int i = 0; i < n; ++i) step();
  }

  void clear_flags() {
    std::memset(in.set, 0, sizeof in.set);
    std::memset(in.hold, 0, sizeof in.hold);
    std::memset(in.rail_set, 0, sizeof in.rail_set);
    std::memset(in.rail_hold, 0, sizeof in.rail_hold);
  }

  // Asynchronous reset, outputs checked against the reset values meanwhile
  void reset(int n) {
    dut->rst_n = 1;
    dut->eval();
    dut->rst_n = 0;
    dut->eval();
    model.reset();
    in_reset = true;
    run(n);
    in_reset = false;
    dut->rst_n = 1;
  }

  void bring_up() {
    in.snsif_ready = true;
    in.vfseq_ready = true;
    run(3);
  }
};

// DIRECTED

void directed_protect(Bench& b) {
  b.reset(3);
  b.in.snsif_ready = false;
  b.in.vfseq_ready = false;
  b.run(50);
  bool held = true;
  for (int c = 0; c < kCores; ++c) held = held && b.stretch(c) && b.throttle(c) == kThrottleMax;
  b.expect(held, "stretch 1 and throttle 7 held from reset until both ready flags");
  b.in.vfseq_ready = true;
  b.run(20);
  held = true;
  for (int c = 0; c < kCores; ++c) held = held && b.stretch(c) && b.throttle(c) == kThrottleMax;
  b.expect(held, "one ready flag is not enough");
  b.in.snsif_ready = true;
  b.run(3);
  bool free = true;
  for (int c = 0; c < kCores; ++c) free = free && !b.stretch(c) && b.throttle(c) == 0;
  b.expect(free, "outputs released two cycles after both ready flags");
  // The protection does not come back when a ready flag falls
  b.in.snsif_ready = false;
  b.run(5);
  b.expect(!b.stretch(0), "protection ends once until the next reset");
  b.in.snsif_ready = true;
}

void directed_latency(Bench& b) {
  b.reset(2);
  b.bring_up();
  b.in.tl1 = 3;
  b.in.tl2 = 6;
  b.in.stretch_hold = 1;
  b.in.ramp_dwell = 1;
  for (int c = 0; c < kCores; ++c) {
    for (int l = 0; l < kLevels; ++l) {
      b.clear_flags();
      b.in.set[c][l] = true;  // flag seen in this cycle
      b.step();
      b.clear_flags();
      bool stretch_ok = l == 0 ? !b.stretch(c) : b.stretch(c);
      b.expect(stretch_ok, "stretch follows a level-2 set flag at the next edge");
      b.step();
      b.expect(b.throttle(c) == (l ? 6u : 3u), "throttle reaches its level one edge later");
      b.run(12);
      b.expect(b.throttle(c) == 0 && !b.stretch(c), "released after a one-cycle flag");
    }
  }
  // A rail flag reaches every core of the rail
  b.clear_flags();
  b.in.rail_set[kRails - 1][1] = true;
  b.step();
  b.clear_flags();
  bool all = true;
  for (int i = 0; i < kPerRail; ++i) all = all && b.stretch((kRails - 1) * kPerRail + i);
  b.expect(all, "rail set flag stretches every core of the rail");
  b.run(20);
}

void directed_hysteresis_ramp(Bench& b) {
  b.reset(2);
  b.bring_up();
  b.in.tl1 = 2;
  b.in.tl2 = 7;
  b.in.stretch_hold = 10;
  b.in.ramp_dwell = 5;
  int c = kCores / 2;
  // assert level 2 and hold it through the hold flag only
  b.in.set[c][1] = b.in.set[c][0] = true;
  b.in.hold[c][1] = b.in.hold[c][0] = true;
  b.step();
  b.in.set[c][1] = b.in.set[c][0] = false;
  b.run(30);
  b.expect(b.stretch(c) && b.throttle(c) == 7, "hold flag keeps the droop state");
  // a rail hold alone also keeps it
  b.in.hold[c][1] = false;
  b.in.rail_hold[c / kPerRail][1] = true;
  b.run(10);
  b.expect(b.stretch(c), "rail hold flag keeps the core state");
  // Release level 2 while level 1 is still held. With R the first cycle without
  // a level-2 hold, the ramp register holds max(2, 7 - k / 5) in cycle R + k and
  // the output shows it one cycle later.
  b.in.rail_hold[c / kPerRail][1] = false;
  bool ramp_ok = true;
  for (int k = 0; k < 60; ++k) {
    b.step();
    unsigned expect = unsigned(std::max(2, 7 - k / 5));
    if (b.throttle(c) != expect) ramp_ok = false;
    if (k >= 1 && b.stretch(c)) ramp_ok = false;
  }
  b.expect(ramp_ok, "throttle ramps down one level every ramp_dwell cycles to throttle_l1");
  // new assert jumps back to full
  b.in.set[c][1] = true;
  b.step();
  b.in.set[c][1] = false;
  b.step();
  b.expect(b.throttle(c) == 7, "new level-2 assert jumps back to throttle_l2");
  b.in.hold[c][0] = false;
  b.run(80);
  b.expect(b.throttle(c) == 0, "full release ends at zero");
}

void directed_stretch_hold(Bench& b) {
  b.reset(2);
  b.bring_up();
  b.in.stretch_hold = 9;
  int c = 1 % kCores;
  b.in.set[c][1] = true;
  b.step();
  b.in.set[c][1] = false;
  int length = 0;
  for (int i = 0; i < 30; ++i) {
    if (b.stretch(c)) length++;
    b.step();
  }
  b.expect(length == 9, "a one-cycle level-2 flag gives exactly stretch_hold cycles of stretch");
  // A stretch longer than the checker's length counter ends cleanly
  b.in.set[c][1] = true;
  b.in.hold[c][1] = true;
  b.step();
  b.in.set[c][1] = false;
  b.run(700);
  b.expect(b.stretch(c), "a held level-2 flag keeps the stretch");
  b.in.hold[c][1] = false;
  b.run(3);
  b.expect(!b.stretch(c), "a long stretch ends after the release");
}

void directed_counters(Bench& b) {
  b.reset(2);
  b.bring_up();
  b.in.stretch_hold = 3;
  b.in.ramp_dwell = 1;
  // Five level-1 events on rail 0 from different cores, overlapping pairs count once
  for (int e = 0; e < 5; ++e) {
    b.in.set[e % kPerRail][0] = true;
    b.in.set[(e + 1) % kPerRail][0] = true;
    b.step();
    b.clear_flags();
    b.run(10);
  }
  // Three level-2 events, each a two-cycle flag
  for (int e = 0; e < 3; ++e) {
    b.in.set[0][1] = true;
    b.run(2);
    b.clear_flags();
    b.run(10);
  }
  b.run(4);
  uint32_t l1 = b.counter(b.dut->l1_events, 0), l2 = b.counter(b.dut->l2_events, 0);
  uint32_t st = b.counter(b.dut->stretch_cycles, 0);
  b.expect(l1 == 5, "level-1 events counted once per start on the rail");
  b.expect(l2 == 3, "level-2 events counted once per start");
  b.expect(st == 3 * 3, "stretch cycles: three stretches of stretch_hold = 3");
}

void directed_reset_mid_droop(Bench& b) {
  b.reset(2);
  b.bring_up();
  b.in.ramp_dwell = 100;
  for (int c = 0; c < kCores; ++c) b.in.hold[c][0] = true;
  b.in.rail_set[0][1] = true;
  b.run(5);
  b.dut->rst_n = 0;
  b.dut->eval();
  bool forced = true;
  for (int c = 0; c < kCores; ++c) forced = forced && b.stretch(c) && b.throttle(c) == kThrottleMax;
  b.expect(forced, "reset forces stretch and throttle 7 at once");
  b.reset(3);
  b.in.snsif_ready = false;
  b.run(10);
  forced = true;
  for (int c = 0; c < kCores; ++c) forced = forced && b.stretch(c) && b.throttle(c) == kThrottleMax;
  b.expect(forced, "after reset the outputs hold until the ready flags");
  b.clear_flags();
  b.bring_up();
  b.run(4);
  b.expect(b.counter(b.dut->l1_events, 0) == 0 && b.counter(b.dut->l2_events, 0) == 1,
           "counters restart from zero after reset");
}

// The alert level of a rail reaches every core of that rail one edge after
// its input flop, and nothing else: no stretch, rail droop, counters or
// outputs to the guardband loop.
void directed_alert_latency(Bench& b) {
  b.reset(2);
  b.bring_up();
  b.in.ramp_dwell = 1;
  for (int r = 0; r < kRails; ++r) {
    for (unsigned level = 1; level <= kThrottleMax; level += 3) {
      b.in.alert[r] = level;
      b.step();
      bool ok = true;
      for (int c = 0; c < kCores; ++c) ok = ok && b.throttle(c) == (c / kPerRail == r ? level : 0u);
      b.expect(ok, "alert level on every core of its rail one edge after the input, other rails free");
      b.run(5);
      bool quiet = true;
      for (int c = 0; c < kCores; ++c) quiet = quiet && !b.stretch(c);
      for (int q = 0; q < kRails; ++q) {
        quiet = quiet && !get_bits(b.dut->rail_droop, q, 1) && !get_bits(b.dut->mitig, q, 1) &&
                !get_bits(b.dut->rail_stretch, q, 1) && b.counter(b.dut->l1_events, q) == 0 &&
                b.counter(b.dut->l2_events, q) == 0 && b.counter(b.dut->stretch_cycles, q) == 0;
      }
      b.expect(quiet, "the alert is not a droop event");
      b.in.alert[r] = 0;
      b.run(12);
    }
  }
  // every rail at once
  for (int r = 0; r < kRails; ++r) b.in.alert[r] = 4;
  b.step();
  bool all = true;
  for (int c = 0; c < kCores; ++c) all = all && b.throttle(c) == 4;
  b.expect(all, "every rail at once");
  for (int r = 0; r < kRails; ++r) b.in.alert[r] = 0;
  b.run(10);
}

// With F the first cycle of a zero alert level, the ramp register holds
// max(0, L - k / dwell) in cycle F + k and the output shows it one cycle
// later, as after a droop. The same holds with the droop response off.
void directed_alert_release(Bench& b) {
  b.reset(2);
  b.bring_up();
  const int r = kRails - 1;
  const int c = r * kPerRail + kPerRail / 2;
  for (int pass = 0; pass < 2; ++pass) {
    b.in.en_droop = pass == 0;
    const unsigned level = pass == 0 ? 5 : 6;
    const int dwell = pass == 0 ? 4 : 7;
    b.in.ramp_dwell = unsigned(dwell);
    b.in.alert[r] = level;
    b.run(30);
    b.expect(b.throttle(c) == level, "alert level held while the level input is set");
    b.in.alert[r] = 0;
    bool ramp_ok = true;
    for (int k = 0; k < 60; ++k) {
      b.step();
      unsigned want = unsigned(std::max(0, int(level) - k / dwell));
      if (b.throttle(c) != want) ramp_ok = false;
    }
    b.expect(ramp_ok, pass == 0 ? "release through the ramp from the alert level"
                                : "release through the ramp from the alert level with en_droop low");
  }
  b.in.en_droop = true;

  // An alert under a deeper droop: the ramp falls to the alert level and
  // holds it, and leaves from it once the alert ends.
  b.in.ramp_dwell = 2;
  b.in.tl2 = 7;
  b.in.set[c][1] = true;
  b.in.alert[r] = 3;
  b.step();
  b.in.set[c][1] = false;
  b.run(40);
  b.expect(b.throttle(c) == 3, "after a droop the ramp stops at the alert level");
  b.in.alert[r] = 0;
  b.run(2 * 3 + 3);
  b.expect(b.throttle(c) == 0, "and leaves it once the alert ends");

  // Switching the droop response off drops a droop level at once, down to
  // the alert level, which then leaves through the ramp.
  b.in.ramp_dwell = 3;
  b.in.set[c][1] = b.in.hold[c][1] = true;
  b.in.alert[r] = 2;
  b.step();
  b.in.set[c][1] = false;
  b.run(5);
  b.expect(b.throttle(c) == 7, "droop level above the alert level");
  b.in.en_droop = false;
  b.step();
  b.expect(b.throttle(c) == 7, "output shows the ramp of the last enabled cycle");
  b.step();
  b.expect(b.throttle(c) == 2, "response off: the droop part leaves at once");
  b.in.alert[r] = 0;
  b.run(2);
  b.expect(b.throttle(c) == 2, "then the alert level stays for the dwell");
  b.run(8);
  b.expect(b.throttle(c) == 0, "and ramps out");
  b.in.hold[c][1] = false;
  b.in.en_droop = true;
  b.run(5);
}

// The reset protection still shows 7 with an alert, and an alert in the
// first cycle after reset is taken at once.
void directed_alert_reset(Bench& b) {
  b.reset(2);
  for (int r = 0; r < kRails; ++r) b.in.alert[r] = 3;
  b.in.snsif_ready = false;
  b.run(10);
  bool held = true;
  for (int c = 0; c < kCores; ++c) held = held && b.throttle(c) == kThrottleMax;
  b.expect(held, "protection holds 7 with an alert");
  b.bring_up();
  held = true;
  for (int c = 0; c < kCores; ++c) held = held && b.throttle(c) == 3;
  b.expect(held, "alert level once the protection ends");
  b.reset(2);
  b.bring_up();
  b.run(2);
  for (int r = 0; r < kRails; ++r) b.in.alert[r] = 0;
  b.run(40);
}

void random_run(Bench& b, int cycles) {
  b.reset(3);
  b.in.snsif_ready = false;
  b.in.vfseq_ready = false;
  bool level_state[kCores][kLevels] = {};
  for (int i = 0; i < cycles; ++i) {
    if (!b.in.snsif_ready && b.chance(1.0 / 300)) b.in.snsif_ready = true;
    if (!b.in.vfseq_ready && b.chance(1.0 / 300)) b.in.vfseq_ready = true;
    if (b.chance(1.0 / 2000)) {
      b.in.tl1 = unsigned(b.irand(0, 7));
      b.in.tl2 = unsigned(b.irand(0, 7));
      b.in.stretch_hold = unsigned(b.irand(0, 20));
      b.in.ramp_dwell = unsigned(b.chance(0.2) ? b.irand(0, 1) : b.irand(2, 40));
    }
    if (b.chance(1.0 / 5000)) b.in.en_droop = !b.in.en_droop;
    if (!b.in.en_droop && b.chance(1.0 / 100)) b.in.en_droop = true;
    // sensor flags with hysteresis: a crossing sets both, the hold outlives the set
    for (int c = 0; c < kCores; ++c) {
      for (int l = 0; l < kLevels; ++l) {
        if (b.chance(l ? 1.0 / 3000 : 1.0 / 1500)) level_state[c][l] = true;
        if (level_state[c][l] && b.chance(1.0 / 8)) level_state[c][l] = false;
        b.in.set[c][l] = level_state[c][l] && b.chance(0.7);
        b.in.hold[c][l] = level_state[c][l] || (b.in.hold[c][l] && b.chance(0.6));
      }
      if (b.chance(1.0 / 20000)) b.in.therm[c] = unsigned(b.irand(0, 7));
      if (b.in.therm[c] && b.chance(1.0 / 500)) b.in.therm[c] = 0;
      if (b.chance(1.0 / 40000)) b.in.safe[c] = unsigned(b.irand(0, 7));
      if (b.in.safe[c] && b.chance(1.0 / 800)) b.in.safe[c] = 0;
    }
    for (int r = 0; r < kRails; ++r) {
      for (int l = 0; l < kLevels; ++l) {
        bool any = false;
        for (int k = 0; k < kPerRail; ++k) any = any || level_state[r * kPerRail + k][l];
        b.in.rail_set[r][l] = any && b.chance(0.3);
        b.in.rail_hold[r][l] = b.in.rail_set[r][l] || (b.in.rail_hold[r][l] && b.chance(0.7));
      }
    }
    // alert trips per rail, each a level held for a while
    for (int r = 0; r < kRails; ++r) {
      if (b.in.alert[r] == 0 && b.chance(1.0 / 4000)) b.in.alert[r] = unsigned(b.irand(1, 7));
      else if (b.in.alert[r] != 0 && b.chance(1.0 / 300)) b.in.alert[r] = b.chance(0.1) ? unsigned(b.irand(1, 7)) : 0;
    }
    if (b.chance(1.0 / 30000)) {
      b.reset(b.irand(1, 3));
      b.in.snsif_ready = false;
      b.in.vfseq_ready = false;
    }
    b.step();
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const unsigned seed = static_cast<unsigned>(tb_plusarg("seed", 1));
  const int cycles = static_cast<int>(tb_plusarg("cycles", 100000));

  auto* dut = new Vtb_droop_top;
  Bench b(dut, seed);
  dut->clk = 0;
  dut->rst_n = 0;
  dut->eval();

  struct Named {
    const char* name;
    void (*fn)(Bench&);
  } directed[] = {
      {"protect", directed_protect},     {"latency", directed_latency},
      {"ramp", directed_hysteresis_ramp}, {"stretch_hold", directed_stretch_hold},
      {"counters", directed_counters},   {"reset", directed_reset_mid_droop},
      {"alert_latency", directed_alert_latency}, {"alert_release", directed_alert_release},
      {"alert_reset", directed_alert_reset},
  };
  for (auto& d : directed) {
    int64_t errors = b.errors;
    d.fn(b);
    std::printf("scenario %-12s %s at cycle %lld\n", d.name, b.errors == errors ? "ok" : "FAILED",
                (long long)b.cycle);
  }
  int64_t errors = b.errors;
  random_run(b, cycles);
  std::printf("scenario %-12s %s at cycle %lld\n", "random", b.errors == errors ? "ok" : "FAILED",
              (long long)b.cycle);
  std::printf("activity: %lld core stretch cycles, %lld core ramp cycles, %lld counted events, "
              "%lld rail alert cycles\n",
              (long long)b.n_stretch, (long long)b.n_ramp, (long long)b.n_events, (long long)b.n_alert);
  bool exercised = b.n_stretch > 0 && b.n_ramp > 0 && b.n_events > 0 && b.n_alert > 0;
  if (!exercised) std::printf("stimulus did not reach every behaviour\n");
  dut->final();
  delete dut;
  if (b.errors == 0 && exercised) {
    std::printf("PASS: %lld checks, %lld cycles, seed %u\n", (long long)b.checks, (long long)b.cycle,
                seed);
    return 0;
  }
  std::printf("FAIL: %lld errors in %lld checks, seed %u\n", (long long)b.errors, (long long)b.checks,
              seed);
  return 1;
}
