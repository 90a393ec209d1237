#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <vector>

#include "../tb_plusarg.h"
#include "Vtb_valert_top.h"
#include "verilated.h"
#include "../pmeter/tb_bits.h"

namespace {

constexpr int kCores = LM_NUM_CORES;
constexpr int kRails = LM_NUM_RAILS;
constexpr int kPerRail = kCores / kRails;
constexpr unsigned kTimerMax = 65535;
constexpr unsigned kRatioMax = 255;
constexpr unsigned kTargetTicks = 3;

// Register reset values of the Regulator alert document
struct Config {
  bool en_block = true;
  bool en_vfseq = true;
  std::vector<bool> enable = std::vector<bool>(kRails, true);
  unsigned filter = 1;
  unsigned level = 4;
  unsigned step = 4;
  unsigned hold = 8;
  unsigned stuck_timeout = 1000;
  unsigned handoff_timeout = 16;
};

// Inputs of one cycle
struct Inputs {
  bool tick = false;
  Config cfg;
  std::vector<bool> alert = std::vector<bool>(kRails, false);
  std::vector<unsigned> lo = std::vector<unsigned>(kRails, 8);
  std::vector<unsigned> ratio = std::vector<unsigned>(kCores, 40);
  std::vector<bool> busy = std::vector<bool>(kCores, false);
  std::vector<bool> fault = std::vector<bool>(kCores, false);
  bool boot_done = true;
  std::vector<bool> safe = std::vector<bool>(kRails, false);
};

// Events seen by the model, to show what the stimulus reached
struct Coverage {
  long trips = 0, retrip_tripped = 0, retrip_hold = 0, trip_at_tick = 0, handoffs = 0;
  long handoff_faulted = 0, blocked_busy = 0, blocked_abnormal = 0, hold_ends = 0;
  long stuck = 0, handoff_timeouts = 0, disabled_tripped = 0, ceiling_at_lo = 0;
};

struct Rail {
  bool sync_first = false;
  bool sync_second = false;
  unsigned run = 0;  // cycles of synchronized alert in a row on an active rail
  bool filtered_before = false;
  bool trip = false;
  unsigned ticks = 0;  // ticks after the trip cycle
  unsigned hold = 0;
  bool reload = false;
  unsigned stuck = 0;
  unsigned handoff = 0;
  bool done_before = false;  // every core done, one cycle late
  unsigned lo = 0;
  unsigned step = 0;
  // outputs
  unsigned level_out = 0;
  bool hold_out = false;
  bool stuck_out = false;
  bool handoff_out = false;
  bool trip_pulse = false;
};

struct Published {
  std::vector<bool> reload = std::vector<bool>(kRails, false);
  std::vector<bool> freeze = std::vector<bool>(kRails, false);
  std::vector<unsigned> ceiling = std::vector<unsigned>(kRails, 0);
  std::vector<unsigned> cap = std::vector<unsigned>(kCores, kRatioMax);
};

// Cycle model of the unit, written from the Regulator alert document
class Model {
 public:
  std::vector<Rail> rail = std::vector<Rail>(kRails);
  std::vector<unsigned> captured = std::vector<unsigned>(kCores, 0);
  Published pub;
  Coverage cov;

  void reset() {
    rail.assign(kRails, Rail());
    captured.assign(kCores, 0);
    pub = Published();
  }

  unsigned ceiling(int r) const {
    unsigned top = 0;
    for (int i = 0; i < kPerRail; ++i) top = std::max(top, captured[r * kPerRail + i]);
    const Rail& s = rail[r];
    unsigned stepped = top > s.step ? top - s.step : 0;
    return std::max(stepped, s.lo);
  }

  bool core_done(const Inputs& in, int c) const {
    return in.fault[c] || (!in.busy[c] && in.ratio[c] <= pub.ceiling[c / kPerRail]);
  }

  void edge(const Inputs& in) {
    const Config& cfg = in.cfg;
    const bool tick = in.tick;
    Published next_pub = pub;
    std::vector<unsigned> next_captured = captured;

    for (int r = 0; r < kRails; ++r) {
      Rail& s = rail[r];
      const bool active = cfg.en_block && cfg.enable[r];
      const bool alert = s.sync_second;
      const unsigned run = (active && alert) ? std::min(s.run + 1, 255u) : 0;
      // values outside 1 to 8 act as the nearest legal one
      const unsigned length = std::clamp(cfg.filter, 1u, 8u);
      const bool filtered = active && alert && run >= length;
      const bool rise = filtered && !s.filtered_before;
      const bool normal = in.boot_done && cfg.en_vfseq && !in.safe[r];
      bool done = true;
      bool faulted = false;
      for (int i = 0; i < kPerRail; ++i) {
        done = done && core_done(in, r * kPerRail + i);
        faulted = faulted || in.fault[r * kPerRail + i];
      }
      const bool clear =
          s.trip && !filtered && s.ticks >= kTargetTicks && normal && s.done_before;

      if (rise) {
        ++cov.trips;
        if (s.trip) ++cov.retrip_tripped;
        if (s.hold > 0) ++cov.retrip_hold;
        if (tick) ++cov.trip_at_tick;
      }
      if (clear) {
        ++cov.handoffs;
        if (faulted) ++cov.handoff_faulted;
      }
      if (s.trip && !filtered && s.ticks >= kTargetTicks && normal && !s.done_before)
        ++cov.blocked_busy;
      if (s.trip && !filtered && s.ticks >= kTargetTicks && !normal) ++cov.blocked_abnormal;
      if (s.trip && !active) ++cov.disabled_tripped;

      // published at the tick, from the state before this edge
      if (tick) {
        const bool freeze = s.trip || s.hold > 0;
        next_pub.reload[r] = s.reload;
        next_pub.freeze[r] = freeze;
        next_pub.ceiling[r] = ceiling(r);
        if (s.reload && s.lo > 0 && ceiling(r) == s.lo) ++cov.ceiling_at_lo;
        for (int i = 0; i < kPerRail; ++i) {
          const int c = r * kPerRail + i;
          next_pub.cap[c] = freeze ? captured[c] : kRatioMax;
        }
      }

      // capture
      if (!active) {
        for (int i = 0; i < kPerRail; ++i) next_captured[r * kPerRail + i] = 0;
      } else if (rise) {
        for (int i = 0; i < kPerRail; ++i) next_captured[r * kPerRail + i] = in.ratio[r * kPerRail + i];
      }

      const bool trip = active && (rise || (s.trip && !clear));

      unsigned ticks = s.ticks;
      if (!active || rise) ticks = 0;
      else if (tick) ticks = std::min(ticks + 1, kTargetTicks);

      unsigned hold = s.hold;
      if (!active || rise) hold = 0;
      else if (clear) hold = cfg.hold;
      else if (tick && hold > 0) --hold;
      if (s.hold == 1 && hold == 0 && !rise && active) ++cov.hold_ends;

      bool reload = s.reload;
      if (!active) reload = false;
      else if (rise) reload = true;
      else if (tick) reload = false;

      unsigned stuck = 0;
      if (filtered) stuck = std::min(s.stuck + (tick ? 1u : 0u), kTimerMax);

      unsigned handoff = s.handoff;
      if (!active || rise || clear) handoff = 0;
      else if (tick && s.trip && !filtered && normal) handoff = std::min(handoff + 1, kTimerMax);

      s.stuck_out = filtered && s.stuck > cfg.stuck_timeout;
      s.handoff_out = active && s.trip && !s.done_before && s.handoff > cfg.handoff_timeout;
      if (s.stuck_out) ++cov.stuck;
      if (s.handoff_out) ++cov.handoff_timeouts;

      if (!active) {
        s.lo = 0;
        s.step = 0;
      } else if (rise) {
        s.lo = in.lo[r];
        s.step = cfg.step;
      }
      s.run = run;
      s.filtered_before = filtered;
      s.trip_pulse = rise;
      s.trip = trip;
      s.ticks = ticks;
      s.hold = hold;
      s.reload = reload;
      s.stuck = stuck;
      s.handoff = handoff;
      s.done_before = done;
      s.level_out = trip ? cfg.level : 0;
      s.hold_out = trip || hold > 0;
      s.sync_second = s.sync_first;
      s.sync_first = in.alert[r];
    }
    pub = next_pub;
    captured = next_captured;
  }
};

class Bench {
 public:
  Vtb_valert_top* dut;
  Model model;
  Inputs in;
  std::mt19937 rng;
  long cycle = 0;
  long checks = 0;
  long errors = 0;
  int interval = 24;
  int phase = 0;  // cycle within the interval, the tick is at interval - 1
  bool in_reset = false;

  Bench(Vtb_valert_top* d, unsigned seed) : dut(d), rng(seed) {}

  int irand(int a, int b) { return std::uniform_int_distribution<int>(a, b)(rng); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

  void drive() {
    const Config& c = in.cfg;
    dut->tick = in.tick;
    dut->en_block = c.en_block;
    dut->en_vfseq = c.en_vfseq;
    dut->filter = c.filter;
    dut->level = c.level;
    dut->step = c.step;
    dut->hold = c.hold;
    dut->stuck_timeout = c.stuck_timeout;
    dut->handoff_timeout = c.handoff_timeout;
    dut->boot_done = in.boot_done;
    for (int r = 0; r < kRails; ++r) {
      put_bits(dut->enable, r, 1, c.enable[r]);
      put_bits(dut->alert, r, 1, in.alert[r]);
      put_bits(dut->safe_rail, r, 1, in.safe[r]);
      put_bits(dut->lo, r * 8, 8, in.lo[r]);
    }
    for (int c2 = 0; c2 < kCores; ++c2) {
      put_bits(dut->ratio, c2 * 8, 8, in.ratio[c2]);
      put_bits(dut->clk_busy, c2, 1, in.busy[c2]);
      put_bits(dut->clk_fault, c2, 1, in.fault[c2]);
    }
  }

  void check(bool ok, const char* what, int index, long expected, long seen) {
    ++checks;
    if (!ok) {
      if (errors < 20)
        std::printf("MISMATCH cycle %ld %s[%d]: expected %ld, seen %ld\n", cycle, what, index,
                    expected, seen);
      ++errors;
    }
  }

  void expect(bool ok, const char* what) {
    ++checks;
    if (!ok) {
      std::printf("FAILED cycle %ld: %s\n", cycle, what);
      ++errors;
    }
  }

  unsigned level(int r) { return static_cast<unsigned>(get_bits(dut->level_out, r * 3, 3)); }
  bool hold_out(int r) { return get_bits(dut->hold_out, r, 1); }
  bool trip(int r) { return get_bits(dut->stat_trip, r, 1); }
  bool hold(int r) { return get_bits(dut->stat_hold, r, 1); }
  bool pulse(int r) { return get_bits(dut->stat_trip_pulse, r, 1); }
  bool stuck(int r) { return get_bits(dut->stuck, r, 1); }
  bool handoff(int r) { return get_bits(dut->handoff, r, 1); }
  bool reload(int r) { return get_bits(dut->pub_reload, r, 1); }
  bool freeze(int r) { return get_bits(dut->pub_freeze, r, 1); }
  unsigned ceiling(int r) { return static_cast<unsigned>(get_bits(dut->pub_ceiling, r * 8, 8)); }
  unsigned cap(int c) { return static_cast<unsigned>(get_bits(dut->pub_cap, c * 8, 8)); }

  void compare() {
    for (int r = 0; r < kRails; ++r) {
      const Rail& m = model.rail[r];
      check(level(r) == m.level_out, "level", r, m.level_out, level(r));
      check(hold_out(r) == m.hold_out, "hold_out", r, m.hold_out, hold_out(r));
      check(stuck(r) == m.stuck_out, "stuck", r, m.stuck_out, stuck(r));
      check(handoff(r) == m.handoff_out, "handoff", r, m.handoff_out, handoff(r));
      bool alert = get_bits(dut->stat_alert, r, 1);
      bool filtered = get_bits(dut->stat_filtered, r, 1);
      check(alert == m.sync_second, "stat alert", r, m.sync_second, alert);
      check(filtered == m.filtered_before, "stat filtered", r, m.filtered_before, filtered);
      check(trip(r) == m.trip, "stat trip", r, m.trip, trip(r));
      check(hold(r) == (m.hold > 0), "stat hold", r, m.hold > 0, hold(r));
      check(pulse(r) == m.trip_pulse, "stat trip_pulse", r, m.trip_pulse, pulse(r));
      check(reload(r) == model.pub.reload[r], "reload", r, model.pub.reload[r], reload(r));
      check(freeze(r) == model.pub.freeze[r], "freeze", r, model.pub.freeze[r], freeze(r));
      check(ceiling(r) == model.pub.ceiling[r], "ceiling", r, model.pub.ceiling[r], ceiling(r));
    }
    for (int c = 0; c < kCores; ++c) check(cap(c) == model.pub.cap[c], "cap", c, model.pub.cap[c], cap(c));
  }

  // One cycle. The tick is raised in the last cycle of the interval.
  void step() {
    in.tick = !in_reset && phase == interval - 1;
    drive();
    dut->clk = 0;
    dut->eval();
    if (in_reset) {
      model.reset();
    } else {
      model.edge(in);
    }
    dut->clk = 1;
    dut->eval();
    compare();
    dut->clk = 0;
    dut->eval();
    phase = in_reset ? 0 : (phase + 1 >= interval ? 0 : phase + 1);
    ++cycle;
  }

  void run(int n) {
    for (int i = 0; i < n; ++i) step();
  }

  // Runs to the end of the interval, the tick cycle included.
  void finish_interval() {
    do {
      step();
    } while (phase != 0);
  }

  void intervals(int n) {
    for (int i = 0; i < n; ++i) finish_interval();
  }

  // Runs until the next cycle is the given phase of the interval.
  void to_phase(int p) {
    while (phase != p) step();
  }

  // Block reset, asserted between clock edges. The inputs stay as they are.
  void reset(int cycles) {
    in_reset = true;
    dut->rst_n = 0;
    dut->eval();
    model.reset();
    compare();
    run(cycles);
    dut->rst_n = 1;
    dut->eval();
    in_reset = false;
    phase = 0;
  }

  void restart(const Config& c) {
    in = Inputs();
    in.cfg = c;
    reset(2);
    run(3);
  }

  // Every ratio of a rail
  void rail_ratio(int r, unsigned value) {
    for (int i = 0; i < kPerRail; ++i) in.ratio[r * kPerRail + i] = value;
  }
};

// DIRECTED TESTS

// Latency at every filter setting, with and without the extra cycle that an
// edge in the first flop's setup window costs. The unit's level output is a
// flop, and lm_droop's throttle output flop adds the last cycle of N + 4.
void test_latency(Bench& b) {
  for (unsigned n = 1; n <= 8; ++n) {
    for (int extra = 0; extra <= 1; ++extra) {
      for (int r = 0; r < kRails; ++r) {
        Config c;
        c.filter = n;
        c.level = 1 + (n + r) % 7;
        b.restart(c);
        b.run(b.irand(0, 5));
        const long edge = b.cycle;  // first cycle of the alert at the port
        if (extra) b.step();
        b.in.alert[r] = true;
        long shown = -1;
        for (int k = 0; k < 20 && shown < 0; ++k) {
          b.step();
          if (b.level(r) != 0) shown = b.cycle;
          for (int o = 0; o < kRails; ++o)
            if (o != r) b.expect(b.level(o) == 0, "no level on another rail");
        }
        const long latency = shown - edge;
        b.check(latency == static_cast<long>(n + 2 + extra), "level latency", static_cast<int>(n),
                n + 2 + extra, latency);
        b.expect(latency + 1 <= static_cast<long>(n + 4), "throttle within N + 4 cycles");
        b.expect(b.level(r) == c.level && b.trip(r) && b.pulse(r), "trip flop and level together");
        b.step();
        b.expect(!b.pulse(r), "one trip pulse");
      }
    }
  }
}

// Filter values that the apply rejects act as the nearest legal one.
void test_filter_range(Bench& b) {
  const unsigned values[] = {0, 9, 12, 15};
  for (unsigned f : values) {
    Config c;
    c.filter = f;
    b.restart(c);
    const long edge = b.cycle;
    b.in.alert[0] = true;
    while (b.level(0) == 0 && b.cycle - edge < 20) b.step();
    const long expected = std::clamp(f, 1u, 8u) + 2;
    b.check(b.cycle - edge == expected, "latency of an out-of-range filter", static_cast<int>(f), expected,
            b.cycle - edge);
  }
}

// A synchronized alert shorter than the filter trips nothing, one of exactly
// the filter length trips.
void test_glitch(Bench& b) {
  for (unsigned n = 1; n <= 8; ++n) {
    Config c;
    c.filter = n;
    b.restart(c);
    const int r = static_cast<int>(n) % kRails;
    if (n > 1) {
      b.in.alert[r] = true;
      b.run(static_cast<int>(n) - 1);
      b.in.alert[r] = false;
      for (int k = 0; k < 12; ++k) {
        b.step();
        b.expect(!b.trip(r) && b.level(r) == 0, "a glitch shorter than the filter trips nothing");
      }
      // two glitches separated by one low cycle do not add up
      b.in.alert[r] = true;
      b.run(static_cast<int>(n) - 1);
      b.in.alert[r] = false;
      b.step();
      b.in.alert[r] = true;
      b.run(static_cast<int>(n) - 1);
      b.in.alert[r] = false;
      for (int k = 0; k < 12; ++k) {
        b.step();
        b.expect(!b.trip(r), "runs separated by a low cycle are not added");
      }
    }
    b.in.alert[r] = true;
    b.run(static_cast<int>(n));
    b.in.alert[r] = false;
    bool tripped = false;
    for (int k = 0; k < 12; ++k) {
      b.step();
      tripped = tripped || b.trip(r);
    }
    b.expect(tripped, "an alert of exactly the filter length trips");
  }
}

// A filtered alert that rises in the tick cycle trips in the next interval,
// one that rises a cycle earlier in the interval that the tick ends.
void test_tick_cycle(Bench& b) {
  for (int before = 0; before <= 1; ++before) {
    Config c;
    b.restart(c);
    b.intervals(1);
    // with filter 1 the filtered alert rises two cycles after the port
    b.to_phase(b.interval - 3 - before);
    b.in.alert[0] = true;
    b.run(2);
    b.step();  // the cycle in which the filtered alert rises, the tick when before is 0
    b.expect(b.trip(0), "tripped");
    b.to_phase(0);
    if (before) {
      b.expect(b.reload(0), "a rise before the tick cycle reloads at that tick");
    } else {
      b.expect(!b.reload(0), "a rise in the tick cycle does not reload at that tick");
      b.finish_interval();
      b.expect(b.reload(0), "a rise in the tick cycle reloads at the next tick");
    }
    b.finish_interval();
    b.expect(!b.reload(0), "reload for one interval");
  }
}

// The published record after a trip: reload, freeze, caps and the ceiling,
// clamped at the table's lowest ratio.
void test_capture(Bench& b) {
  Config c;
  c.step = 6;
  b.restart(c);
  const int r = kRails - 1;
  for (int i = 0; i < kPerRail; ++i) b.in.ratio[r * kPerRail + i] = 20 + 3 * i;
  b.in.lo[r] = 10;
  b.in.alert[r] = true;
  b.run(3);
  b.expect(b.trip(r), "tripped");
  const unsigned top = 20 + 3 * (kPerRail - 1);
  // ratios move after the trip cycle and are not captured
  for (int i = 0; i < kPerRail; ++i) b.in.ratio[r * kPerRail + i] = 90;
  b.to_phase(0);
  b.expect(b.freeze(r) && b.reload(r), "freeze and reload at the first tick");
  b.expect(b.ceiling(r) == std::max(top - 6, 10u), "ceiling is the highest ratio less the step");
  for (int i = 0; i < kPerRail; ++i)
    b.expect(b.cap(r * kPerRail + i) == 20u + 3u * i, "cap is the ratio at the trip");
  for (int o = 0; o < kRails; ++o)
    if (o != r) b.expect(!b.freeze(o) && b.cap(o * kPerRail) == kRatioMax, "other rails not capped");
  // clamp at lo
  b.in.alert[r] = false;
  b.run(4);
  b.in.lo[r] = 30;
  b.in.cfg.step = 200;
  b.in.alert[r] = true;
  b.run(3);
  b.to_phase(0);
  b.finish_interval();
  b.expect(b.ceiling(r) == 30, "ceiling clamped at the lowest ratio of the table");
  b.in.cfg.step = 0;
  b.in.alert[r] = false;
  b.run(3);
  b.in.alert[r] = true;
  b.run(3);
  b.to_phase(0);
  b.finish_interval();
  b.expect(b.ceiling(r) == 90, "a zero step keeps the highest ratio");
}

// Lowers the rail's ratios to the published ceiling.
void settle_rail(Bench& b, int r) {
  for (int i = 0; i < kPerRail; ++i) b.in.ratio[r * kPerRail + i] = std::min(b.in.ratio[r * kPerRail + i], b.ceiling(r));
}

// Handoff after tick k + 2, held by a busy core, not held by a faulted core.
void test_handoff(Bench& b) {
  Config c;
  c.hold = 5;
  b.restart(c);
  const int r = 0;
  b.rail_ratio(r, 50);
  b.in.ratio[r * kPerRail] = 60;
  b.in.alert[r] = true;
  b.run(3);
  b.in.alert[r] = false;
  b.expect(b.trip(r), "tripped");
  b.to_phase(0);  // tick k
  settle_rail(b, r);
  b.intervals(1);  // tick k + 1
  b.expect(b.trip(r), "still tripped after tick k + 1");
  b.to_phase(b.interval - 1);
  b.step();  // tick k + 2
  b.expect(b.trip(r), "still tripped in the cycle after tick k + 2");
  b.step();
  b.expect(!b.trip(r) && b.hold(r) && b.hold_out(r), "handoff one cycle after tick k + 2");
  b.expect(b.level(r) == 0, "level leaves with the trip");
  b.intervals(6);
  b.expect(!b.hold(r) && !b.hold_out(r), "hold of five intervals over");

  // busy core
  b.in.alert[r] = true;
  b.run(3);
  b.in.alert[r] = false;
  b.to_phase(0);
  settle_rail(b, r);
  b.in.busy[r * kPerRail + kPerRail - 1] = true;
  b.intervals(4);
  b.expect(b.trip(r), "a busy core holds the trip");
  b.in.busy[r * kPerRail + kPerRail - 1] = false;
  b.step();
  b.expect(b.trip(r), "the done flag is registered");
  b.step();
  b.expect(!b.trip(r), "handoff once the core is idle");
  b.intervals(1);

  // core above the ceiling, then faulted
  b.in.alert[r] = true;
  b.run(3);
  b.in.alert[r] = false;
  b.to_phase(0);
  settle_rail(b, r);
  b.in.ratio[r * kPerRail] = b.ceiling(r) + 1;
  b.intervals(4);
  b.expect(b.trip(r), "a core above the ceiling holds the trip");
  b.in.fault[r * kPerRail] = true;
  b.run(2);
  b.expect(!b.trip(r), "a faulted core is not waited for");
  b.in.fault[r * kPerRail] = false;
}

// The trip does not clear and the handoff timer does not run while the rail
// does not follow normal targets.
void test_not_normal(Bench& b) {
  for (int cause = 0; cause < 3; ++cause) {
    Config c;
    c.handoff_timeout = 3;
    b.restart(c);
    const int r = kRails - 1;
    b.in.alert[r] = true;
    b.run(3);
    b.in.alert[r] = false;
    b.to_phase(0);
    settle_rail(b, r);
    if (cause == 0) b.in.boot_done = false;
    if (cause == 1) b.in.cfg.en_vfseq = false;
    if (cause == 2) b.in.safe[r] = true;
    for (int k = 0; k < 8; ++k) {
      b.finish_interval();
      b.expect(b.trip(r) && !b.handoff(r), "no handoff and no timeout outside normal targets");
    }
    b.in.boot_done = true;
    b.in.cfg.en_vfseq = true;
    b.in.safe[r] = false;
    b.run(2);
    b.expect(!b.trip(r), "handoff once normal");
  }
}

// Re-trip while tripped and during the hold.
void test_retrip(Bench& b) {
  Config c;
  c.step = 2;
  b.restart(c);
  const int r = 0;
  b.rail_ratio(r, 40);
  b.in.alert[r] = true;
  b.run(3);
  b.in.alert[r] = false;
  b.to_phase(0);
  b.expect(b.ceiling(r) == 38, "first capture");
  b.intervals(1);
  // re-trip before the handoff, from lower ratios
  b.rail_ratio(r, 30);
  b.run(5);
  b.in.alert[r] = true;
  bool pulsed = false;
  for (int k = 0; k < 4; ++k) {
    b.step();
    pulsed = pulsed || b.pulse(r);
  }
  b.in.alert[r] = false;
  b.expect(pulsed && b.trip(r), "a re-trip pulses while tripped");
  b.to_phase(0);
  b.expect(b.reload(r) && b.ceiling(r) == 28, "the re-trip captures again");
  settle_rail(b, r);
  b.intervals(1);
  b.expect(b.trip(r), "the re-trip restarts the ticks");
  b.to_phase(b.interval - 1);
  b.step();
  b.step();
  b.expect(!b.trip(r) && b.hold(r), "handoff after tick k + 2 of the re-trip");
  // re-trip during the hold
  b.intervals(1);
  b.expect(b.hold(r) && b.freeze(r), "in hold");
  b.rail_ratio(r, 26);
  b.in.alert[r] = true;
  b.run(3);
  b.in.alert[r] = false;
  b.expect(b.trip(r) && !b.hold(r) && b.hold_out(r), "a trip in the hold clears the counter");
  b.to_phase(0);
  b.expect(b.ceiling(r) == 24 && b.freeze(r), "capture of the trip in the hold");
  settle_rail(b, r);
  b.intervals(3);
  b.expect(!b.trip(r) && b.hold(r), "the hold is loaded again");
}

// Stuck-alert timer: ticks with the filtered alert high.
void test_stuck(Bench& b) {
  Config c;
  c.stuck_timeout = 2;
  c.filter = 3;
  b.restart(c);
  const int r = kRails > 1 ? 1 : 0;
  b.in.alert[r] = true;
  b.to_phase(0);
  b.finish_interval();
  b.step();
  b.expect(!b.stuck(r), "not stuck up to the timeout");
  b.to_phase(0);
  b.expect(!b.stuck(r), "the cause is a flop of the timer");
  b.step();
  b.expect(b.stuck(r), "stuck after three ticks with a timeout of 2");
  b.expect(b.trip(r), "still tripped");
  b.in.alert[r] = false;
  b.run(3);
  b.expect(!b.stuck(r), "the cause leaves with the filtered alert");
  b.in.alert[r] = true;
  b.run(3);
  b.in.alert[r] = false;
  b.step();
  b.in.alert[r] = true;
  b.run(4);
  b.intervals(2);
  b.expect(!b.stuck(r), "the timer restarts after the alert falls");
}

// Handoff timer: ticks with the rail tripped, filtered alert low and normal
// targets, and a core not done.
void test_handoff_timer(Bench& b) {
  Config c;
  c.handoff_timeout = 4;
  b.restart(c);
  const int r = 0;
  b.rail_ratio(r, 70);
  b.in.alert[r] = true;
  b.run(3);
  b.in.alert[r] = false;
  b.to_phase(0);
  // a core that never comes down, and two intervals off normal targets
  settle_rail(b, r);
  b.in.ratio[r * kPerRail] = 70;
  b.in.safe[r] = true;
  b.intervals(2);
  b.in.safe[r] = false;
  b.intervals(3);
  b.expect(!b.handoff(r), "the timer stops outside normal targets");
  b.intervals(2);
  b.expect(b.handoff(r), "timeout after five counted ticks");
  b.in.fault[r * kPerRail] = true;
  b.step();
  b.expect(b.handoff(r), "the cause needs one cycle of the done flag");
  b.step();
  b.expect(!b.handoff(r) && !b.trip(r), "the cause leaves once every core is done, with the handoff");
  b.in.fault[r * kPerRail] = false;
  b.intervals(2);
  b.expect(!b.handoff(r), "timer cleared");
}

// An apply that clears the enable of a tripped rail.
void test_disable(Bench& b) {
  Config c;
  c.stuck_timeout = 1;
  b.restart(c);
  const int r = kRails - 1;
  b.in.alert[r] = true;
  b.run(3);
  b.to_phase(0);
  b.intervals(2);
  b.expect(b.trip(r) && b.stuck(r) && b.freeze(r), "tripped and stuck");
  b.to_phase(b.interval - 1);
  b.step();  // tick of the apply
  b.expect(b.trip(r) && b.level(r) != 0, "tripped after the tick of the apply");
  b.in.cfg.enable[r] = false;
  b.step();
  b.expect(!b.trip(r) && b.level(r) == 0 && !b.hold_out(r) && !b.stuck(r),
           "trip, level, hold and stuck cleared in the first cycle of the new enable");
  b.expect(!b.hold(r), "no hold after a disable");
  b.to_phase(0);
  b.expect(!b.freeze(r) && b.cap(r * kPerRail) == kRatioMax, "caps all ones at the next tick");
  b.intervals(3);
  b.expect(!b.trip(r) && !b.stuck(r), "a disabled rail stays off with the alert high");
  b.in.cfg.enable[r] = true;
  b.run(4);
  b.expect(b.trip(r) && b.pulse(r) == false, "enabled again, trips on the alert that stayed high");
}

// Reset with the alert high, and the alert in the first cycle after it.
void test_reset(Bench& b) {
  Config c;
  c.handoff_timeout = 3;
  c.filter = 2;
  b.restart(c);
  const int r = 0;
  b.in.alert[r] = true;
  b.run(5);
  b.expect(b.trip(r), "tripped before the reset");
  b.in.boot_done = false;
  b.reset(3);
  b.expect(!b.trip(r) && b.level(r) == 0, "reset clears the trip");
  long start = b.cycle;
  while (!b.trip(r) && b.cycle - start < 10) b.step();
  b.expect(b.cycle - start == 4, "trip N + 2 cycles after the reset, from a cleared synchronizer");
  b.in.alert[r] = false;
  b.intervals(10);
  b.expect(b.trip(r) && !b.handoff(r), "no handoff timeout before the bring-up is done");
  b.in.boot_done = true;
  settle_rail(b, r);
  b.intervals(1);
  b.expect(!b.trip(r), "handoff after the bring-up");
}

// RANDOM TEST

void test_random(Bench& b, long cycles) {
  const long end = b.cycle + cycles;
  std::vector<int> hold_left(kRails, 0);
  while (b.cycle < end) {
    Config c;
    c.filter = static_cast<unsigned>(b.irand(1, 8));
    c.level = static_cast<unsigned>(b.irand(0, 7));
    c.step = static_cast<unsigned>(b.chance(0.1) ? b.irand(0, 255) : b.irand(0, 12));
    c.hold = static_cast<unsigned>(b.irand(0, 6));
    c.stuck_timeout = static_cast<unsigned>(b.irand(1, 8));
    c.handoff_timeout = static_cast<unsigned>(b.irand(3, 10));
    for (int r = 0; r < kRails; ++r) c.enable[r] = !b.chance(0.1);
    b.interval = b.irand(8, 40);
    b.restart(c);
    const long segment = b.cycle + b.irand(2000, 20000);
    while (b.cycle < segment && b.cycle < end) {
      Inputs& in = b.in;
      // alert edges: long highs, glitches and gaps
      for (int r = 0; r < kRails; ++r) {
        if (hold_left[r] > 0) {
          --hold_left[r];
        } else {
          in.alert[r] = !in.alert[r];
          hold_left[r] = in.alert[r] ? (b.chance(0.5) ? b.irand(0, 10) : b.irand(10, 400))
                                     : b.irand(0, 300);
        }
      }
      // sequencer: ratios move, and only down on a held rail
      for (int i = 0; i < kCores; ++i) {
        const bool held = b.hold_out(i / kPerRail);
        if (b.chance(0.02)) {
          const unsigned next = static_cast<unsigned>(b.irand(0, 255));
          if (!held || next < in.ratio[i]) in.ratio[i] = next;
        }
        if (b.chance(0.05) && in.ratio[i] > 0) --in.ratio[i];
        if (b.chance(in.busy[i] ? 0.05 : 0.003)) in.busy[i] = !in.busy[i];
        if (b.chance(in.fault[i] ? 0.002 : 0.00005)) in.fault[i] = !in.fault[i];
      }
      for (int r = 0; r < kRails; ++r) {
        if (b.chance(0.005)) in.lo[r] = static_cast<unsigned>(b.irand(0, 60));
        if (b.chance(0.002)) in.safe[r] = !in.safe[r];
        // a tripped rail settles towards its ceiling most of the time
        if (b.trip(r) && b.chance(0.05)) settle_rail(b, r);
      }
      if (b.chance(0.001)) in.boot_done = !in.boot_done;
      if (!in.boot_done && b.chance(0.01)) in.boot_done = true;
      // configuration applied at the tick
      if (b.phase == b.interval - 1 && b.chance(0.1)) {
        b.step();
        in.cfg.filter = static_cast<unsigned>(b.chance(0.05) ? b.irand(0, 15) : b.irand(1, 8));
        in.cfg.level = static_cast<unsigned>(b.irand(0, 7));
        in.cfg.step = static_cast<unsigned>(b.irand(0, 12));
        in.cfg.hold = static_cast<unsigned>(b.irand(0, 6));
        in.cfg.stuck_timeout = static_cast<unsigned>(b.irand(1, 8));
        in.cfg.handoff_timeout = static_cast<unsigned>(b.irand(3, 10));
        const int r = b.irand(0, kRails - 1);
        in.cfg.enable[r] = b.chance(0.7);
        in.cfg.en_vfseq = !b.chance(0.05);
        in.cfg.en_block = !b.chance(0.03);
        continue;
      }
      // reset in the middle of a run
      if (b.chance(0.0002)) {
        b.reset(b.irand(1, 4));
        continue;
      }
      b.step();
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const unsigned seed = static_cast<unsigned>(tb_plusarg("seed", 1));
  const long cycles = tb_plusarg("cycles", 200000);

  auto* dut = new Vtb_valert_top;
  Bench b(dut, seed);

  // Reset held low from time zero, with no falling edge, so the flops take it
  // at the first edge, which is not compared.
  dut->clk = 0;
  dut->rst_n = 0;
  b.in_reset = true;
  b.drive();
  dut->eval();
  dut->clk = 1;
  dut->eval();
  dut->clk = 0;
  dut->eval();
  b.run(3);
  dut->rst_n = 1;
  dut->eval();
  b.in_reset = false;

  struct Named {
    const char* name;
    std::function<void(Bench&)> fn;
  } tests[] = {
      {"latency", test_latency},
      {"filter_range", test_filter_range},
      {"glitch", test_glitch},
      {"tick_cycle", test_tick_cycle},
      {"capture", test_capture},
      {"handoff", test_handoff},
      {"not_normal", test_not_normal},
      {"retrip", test_retrip},
      {"stuck", test_stuck},
      {"handoff_timer", test_handoff_timer},
      {"disable", test_disable},
      {"reset", test_reset},
      {"random", [cycles](Bench& bench) { test_random(bench, cycles); }},
  };
  for (auto& t : tests) {
    long errors = b.errors;
    t.fn(b);
    std::printf("test %-13s %s at cycle %ld\n", t.name, b.errors == errors ? "ok" : "FAILED", b.cycle);
  }

  const Coverage& cv = b.model.cov;
  std::printf("trips %ld, re-trips tripped %ld in hold %ld at tick %ld, handoffs %ld with a faulted core %ld, "
              "blocked by a core %ld off normal %ld, hold ends %ld, stuck cycles %ld, handoff timeout "
              "cycles %ld, disabled while tripped %ld, ceiling at lo %ld\n",
              cv.trips, cv.retrip_tripped, cv.retrip_hold, cv.trip_at_tick, cv.handoffs, cv.handoff_faulted,
              cv.blocked_busy, cv.blocked_abnormal, cv.hold_ends, cv.stuck, cv.handoff_timeouts,
              cv.disabled_tripped, cv.ceiling_at_lo);
  bool reached = cv.trips > 0 && cv.retrip_tripped > 0 && cv.retrip_hold > 0 && cv.trip_at_tick > 0 &&
                 cv.handoffs > 0 && cv.handoff_faulted > 0 && cv.blocked_busy > 0 && cv.blocked_abnormal > 0 &&
                 cv.hold_ends > 0 && cv.stuck > 0 && cv.handoff_timeouts > 0 && cv.disabled_tripped > 0 &&
                 cv.ceiling_at_lo > 0;
  if (!reached) std::printf("stimulus did not reach every behaviour\n");
  dut->final();
  delete dut;
  bool pass = b.errors == 0 && reached && b.checks > 0;
  std::printf("%s: %ld checks, %ld errors, %ld cycles, seed %u\n", pass ? "PASS" : "FAIL", b.checks, b.errors,
              b.cycle, seed);
  return pass ? 0 : 1;
}
