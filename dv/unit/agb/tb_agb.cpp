#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <random>
#include <vector>

#include "../tb_plusarg.h"
#include "Vtb_agb_top.h"
#include "verilated.h"
#include "../pmeter/tb_bits.h"

namespace {

constexpr int kRails = LM_NUM_RAILS;
constexpr unsigned kCountMax = 65535;
constexpr unsigned kStepsMask = 0xFFFF;

struct Config {
  bool en_block = true;
  bool en_agb = true;
  unsigned window = 16;
  unsigned low = 2;
  unsigned high = 16;
  unsigned step = 1;
  unsigned hold = 4;
  unsigned quiet_gap = 0;
  unsigned residency = 0;
  std::vector<unsigned> guardband = std::vector<unsigned>(kRails, 12);
};

struct Fuses {
  std::vector<int> min = std::vector<int>(kRails, -16);
  std::vector<int> max = std::vector<int>(kRails, 8);
};

// Inputs of one cycle
struct Inputs {
  bool tick = false;
  bool applied = false;
  bool test_mode = false;
  Config cfg;
  std::vector<bool> mitig = std::vector<bool>(kRails, false);
  std::vector<bool> stretch = std::vector<bool>(kRails, false);
  std::vector<bool> droop = std::vector<bool>(kRails, false);
  // Droop at a level on need. Unless a test drives it apart, every droop is
  // on need, as with level 1 on need.
  bool need_apart = false;
  std::vector<bool> need_droop = std::vector<bool>(kRails, false);
  bool on_need(int r) const { return need_apart ? need_droop[r] : droop[r]; }
  std::vector<bool> timeout = std::vector<bool>(kRails, false);
  std::vector<bool> blind = std::vector<bool>(kRails, false);
  std::vector<bool> fault = std::vector<bool>(kRails, false);
  std::vector<bool> safe = std::vector<bool>(kRails, false);
};

// Events seen by the model, to show what the stimulus reached
struct Coverage {
  long window_ends = 0, steps_up = 0, steps_down = 0, clamp_lo = 0, clamp_max = 0;
  long held_ticks = 0, raise_to_lo = 0, resident_up = 0, saturated = 0, holddown_block = 0;
  long sag_ends = 0, unarmed = 0;
};

struct Rail {
  int offset = 0;
  unsigned position = 0;
  unsigned holddown = 0;
  unsigned count = 0;
  bool armed = true;
  unsigned quiet = 0;
  long long balance = 0;
  bool sag = false;
  bool hold_seen = true;
  unsigned stat_count = 0;
  unsigned steps_up = 0;
  unsigned steps_down = 0;
  bool frozen = true;
};

// Cycle model of the unit, written from the guardband specification
class Model {
 public:
  std::vector<Rail> rail = std::vector<Rail>(kRails);
  bool loaded = false;
  bool busy = false;
  Coverage cov;

  void reset() {
    rail.assign(kRails, Rail());
    loaded = false;
    busy = false;
  }

  // A tick in the busy cycle is not taken, and the interval runs on.
  void edge(const Inputs& in, const Fuses& fuses) {
    const Config& c = in.cfg;
    const bool tick = in.tick && !busy;
    for (int r = 0; r < kRails; ++r) {
      Rail& s = rail[r];
      int fmin = fuses.min[r];
      int fmax = fuses.max[r];
      bool hold_now = !(c.en_block && c.en_agb) || in.blind[r] || in.fault[r] || in.safe[r];
      // One start per burst, re-armed by quiet_gap cycles out of droop
      const bool quiet = !in.droop[r] && !in.stretch[r];
      // Residency counts droop at a level on need only
      const bool need_quiet = !in.on_need(r) && !in.stretch[r];
      const bool start = in.mitig[r] && s.armed;
      if (in.mitig[r] && !s.armed) ++cov.unarmed;
      unsigned count = std::min(s.count + (start ? 1u : 0u), kCountMax);
      if (start) s.armed = false;
      if (c.quiet_gap == 0 || (quiet && s.quiet + 1 >= c.quiet_gap)) s.armed = true;
      s.quiet = quiet ? std::min(s.quiet + 1, 255u) : 0;
      long long balance = s.balance + (need_quiet ? -static_cast<long long>(c.residency)
                                             : 256 - static_cast<long long>(c.residency));
      bool sag = s.sag || in.timeout[r];
      bool hold_seen = s.hold_seen || hold_now;
      if (count == kCountMax && s.count != kCountMax) ++cov.saturated;

      if (!tick) {
        s.count = count;
        s.balance = balance;
        s.sag = sag;
        s.hold_seen = hold_seen;
        if (!loaded) s.offset = fmax;
        continue;
      }

      s.hold_seen = false;
      if (hold_seen) {
        s.offset = fmax;
        s.position = 0;
        s.count = 0;
        s.balance = 0;
        s.sag = false;
        s.holddown = 0;
        s.frozen = true;
        ++cov.held_ticks;
        continue;
      }

      s.frozen = false;
      int lo = std::max(fmin, -static_cast<int>(c.guardband[r]));
      if (lo > fmax) lo = fmax;
      unsigned position = s.position + 1;
      int next = s.offset;
      if (position >= c.window || sag) {
        ++cov.window_ends;
        if (sag) ++cov.sag_ends;
        bool up = sag || balance > 0 || count > c.high;
        bool down = !up && count < c.low && s.holddown == 0;
        if (up) {
          next = std::min(s.offset + static_cast<int>(c.step), fmax);
          if (s.offset + static_cast<int>(c.step) > fmax) ++cov.clamp_max;
          if (balance > 0 && !sag && count <= c.high) ++cov.resident_up;
          s.holddown = c.hold;
        } else {
          if (down) {
            next = std::max(s.offset - static_cast<int>(c.step), lo);
            if (s.offset - static_cast<int>(c.step) < lo) ++cov.clamp_lo;
          } else if (count < c.low) {
            ++cov.holddown_block;
          }
          if (s.holddown > 0) --s.holddown;
        }
        if (next < lo) {
          next = lo;
          ++cov.raise_to_lo;
        }
        if (up && next > s.offset) {
          s.steps_up = (s.steps_up + 1) & kStepsMask;
          ++cov.steps_up;
        }
        if (down && next < s.offset) {
          s.steps_down = (s.steps_down + 1) & kStepsMask;
          ++cov.steps_down;
        }
        s.stat_count = count;
        s.position = 0;
        s.count = 0;
        s.balance = 0;
        s.sag = false;
      } else {
        if (next < lo) {
          next = lo;
          ++cov.raise_to_lo;
        }
        s.position = position;
        s.count = count;
        s.balance = balance;
        s.sag = sag;
      }
      s.offset = next;
    }
    loaded = true;
    busy = tick;
  }
};

int sign8(uint64_t v) { return static_cast<int>(static_cast<int8_t>(static_cast<uint8_t>(v))); }

class Bench {
 public:
  Vtb_agb_top* dut;
  Model model;
  Inputs in;
  Fuses fuses;
  std::mt19937 rng;
  long cycle = 0;
  long checks = 0;
  long errors = 0;
  int interval = 20;
  int phase = 0;  // cycle within the interval, the tick is at interval - 1
  bool in_reset = false;
  bool early_tick = false;  // an extra tick in the next cycle
  long early_ticks = 0;

  Bench(Vtb_agb_top* d, unsigned seed) : dut(d), rng(seed) {}

  int irand(int a, int b) { return std::uniform_int_distribution<int>(a, b)(rng); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

  void drive() {
    const Config& c = in.cfg;
    dut->test_mode = in.test_mode;
    dut->tick = in.tick;
    dut->applied = in.applied;
    dut->en_block = c.en_block;
    dut->en_agb = c.en_agb;
    dut->window = c.window;
    dut->low_target = c.low;
    dut->high_target = c.high;
    dut->step = c.step;
    dut->hold = c.hold;
    dut->quiet_gap = c.quiet_gap;
    dut->residency = c.residency;
    for (int r = 0; r < kRails; ++r) {
      put_bits(dut->guardband, r * 8, 8, c.guardband[r]);
      put_bits(dut->fuse_min, r * 8, 8, static_cast<uint8_t>(fuses.min[r]));
      put_bits(dut->fuse_max, r * 8, 8, static_cast<uint8_t>(fuses.max[r]));
      put_bits(dut->mitig, r, 1, in.mitig[r]);
      put_bits(dut->stretch, r, 1, in.stretch[r]);
      put_bits(dut->droop, r, 1, in.droop[r]);
      put_bits(dut->need_droop, r, 1, in.on_need(r));
      put_bits(dut->timeout, r, 1, in.timeout[r]);
      put_bits(dut->blind, r, 1, in.blind[r]);
      put_bits(dut->fault, r, 1, in.fault[r]);
      put_bits(dut->safe, r, 1, in.safe[r]);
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

  int offset(int r) { return sign8(get_bits(dut->offset, r * 8, 8)); }
  unsigned count(int r) { return static_cast<unsigned>(get_bits(dut->stat_count, r * 16, 16)); }
  unsigned steps_up(int r) { return static_cast<unsigned>(get_bits(dut->stat_steps_up, r * 16, 16)); }
  unsigned steps_down(int r) {
    return static_cast<unsigned>(get_bits(dut->stat_steps_down, r * 16, 16));
  }
  bool frozen(int r) { return get_bits(dut->stat_frozen, r, 1); }

  void compare() {
    for (int r = 0; r < kRails; ++r) {
      const Rail& m = model.rail[r];
      int off = offset(r);
      int stat_off = sign8(get_bits(dut->stat_offset, r * 8, 8));
      check(off == m.offset, "offset", r, m.offset, off);
      check(stat_off == m.offset, "stat offset", r, m.offset, stat_off);
      check(count(r) == m.stat_count, "count", r, m.stat_count, count(r));
      check(steps_up(r) == m.steps_up, "steps_up", r, m.steps_up, steps_up(r));
      check(steps_down(r) == m.steps_down, "steps_down", r, m.steps_down, steps_down(r));
      check(frozen(r) == m.frozen, "frozen", r, m.frozen, frozen(r));
    }
    check(bool(dut->busy) == model.busy, "busy", 0, model.busy, dut->busy);
  }

  // One cycle: the tick is raised in the last cycle of the interval, and the
  // per-cycle stimulus and the pulses are cleared after the edge.
  void step() {
    in.tick = !in_reset && (phase == interval - 1 || early_tick);
    if (early_tick && !in_reset) ++early_ticks;
    early_tick = false;
    drive();
    dut->clk = 0;
    dut->eval();
    if (in_reset) {
      model.reset();
    } else {
      model.edge(in, fuses);
    }
    dut->clk = 1;
    dut->eval();
    compare();
    dut->clk = 0;
    dut->eval();
    in.applied = false;
    std::fill(in.mitig.begin(), in.mitig.end(), false);
    std::fill(in.timeout.begin(), in.timeout.end(), false);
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

  // Block reset, asserted between clock edges, with new fuse values.
  void reset(int cycles, const Fuses& f) {
    fuses = f;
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

  // Reset, default configuration, no stimulus, and the first interval
  // finished so every rail has left its reset hold.
  void restart(const Fuses& f, const Config& c) {
    in = Inputs();
    in.cfg = c;
    reset(3, f);
    intervals(1);
  }

  // Mitigation pulses of one rail spread over the coming interval, one per
  // cycle from its first cycle.
  void pulses(int r, int n) {
    for (int i = 0; i < n && phase != interval - 1; ++i) {
      in.mitig[r] = true;
      step();
    }
  }
};

Fuses uniform_fuses(int fmin, int fmax) {
  Fuses f;
  std::fill(f.min.begin(), f.min.end(), fmin);
  std::fill(f.max.begin(), f.max.end(), fmax);
  return f;
}

Config quiet_config(unsigned window, unsigned step) {
  Config c;
  c.window = window;
  c.step = step;
  c.low = 2;
  c.high = 16;
  c.hold = 2;
  c.residency = 255;
  std::fill(c.guardband.begin(), c.guardband.end(), 60);
  return c;
}

// DIRECTED TESTS

// Pulses in the first and last cycle of windows and intervals land in the
// window that holds that cycle, the tick cycle belonging to the window it ends.
void test_window_edges(Bench& b) {
  Config c = quiet_config(3, 1);
  c.high = 1000;
  c.low = 0;
  b.restart(uniform_fuses(-16, 8), c);
  // window 1: first cycle of interval 0, its tick, the tick of interval 2
  b.in.mitig[0] = true;
  b.step();
  while (b.phase != b.interval - 1) b.step();
  b.in.mitig[0] = true;
  b.step();
  b.intervals(1);
  while (b.phase != b.interval - 1) b.step();
  b.in.mitig[0] = true;
  b.step();
  b.expect(b.count(0) == 3, "pulses at both ends of a window are counted in it");
  // window 2: first cycle after the window-end tick, then every cycle of an interval
  b.in.mitig[0] = true;
  b.step();
  b.intervals(1);
  for (int i = 0; i < b.interval; ++i) {
    b.in.mitig[0] = true;
    b.step();
  }
  b.intervals(1);
  b.expect(b.count(0) == static_cast<unsigned>(1 + b.interval),
           "a pulse in every cycle of an interval is counted once per cycle");
  b.expect(b.offset(0) == 8, "no step with the targets out of reach");
  // window 3: no pulse, count reads zero at its end
  b.intervals(3);
  b.expect(b.count(0) == 0, "an empty window reports zero");
}

// The count saturates at 65535 over a long window.
void test_saturation(Bench& b) {
  Config c = quiet_config(255, 1);
  c.high = 65535;
  c.low = 0;
  b.restart(uniform_fuses(-16, 8), c);
  int saved = b.interval;
  b.interval = 300;
  for (int i = 0; i < 255; ++i) {
    while (true) {
      b.in.mitig[0] = true;
      bool last = b.phase == b.interval - 1;
      b.step();
      if (last) break;
    }
  }
  b.expect(b.count(0) == 65535, "count saturates at 65535");
  b.expect(b.offset(0) == 8, "a saturated count equal to high_target is not over it");
  b.interval = saved;
  b.intervals(1);
}

// Steps down to each kind of lower bound, one step per window.
void test_step_down(Bench& b) {
  struct Case {
    int fmin, fmax;
    unsigned guardband, step;
    int lo;
    unsigned steps;
    const char* what;
  };
  const Case cases[] = {
      {-20, 10, 30, 4, -20, 8, "steps stop at fuse_min"},
      {-40, 5, 12, 3, -12, 6, "steps stop at minus the guardband"},
      {8, 3, 12, 2, 3, 0, "lo above fuse_max is fuse_max"},
      {-30, -20, 12, 2, -20, 0, "fuse_max below minus the guardband holds the offset there"},
      {-128, 127, 255, 15, -128, 17, "widest bounds with the largest step"},
      {-20, 10, 30, 0, 10, 0, "a zero step never moves"},
  };
  for (const Case& k : cases) {
    Config c = quiet_config(2, k.step);
    std::fill(c.guardband.begin(), c.guardband.end(), k.guardband);
    b.restart(uniform_fuses(k.fmin, k.fmax), c);
    int previous = b.offset(0);
    bool one_step = true;
    for (int w = 0; w < 40; ++w) {
      b.intervals(2);
      int now = b.offset(0);
      one_step = one_step && previous - now <= static_cast<int>(k.step) && now <= previous;
      previous = now;
    }
    b.expect(b.offset(0) == k.lo, k.what);
    b.expect(b.steps_down(0) == k.steps, "a clamped step that does not move is not counted");
    b.expect(one_step, "at most one step of at most step codes per window");
  }
}

// Steps up on a count over high_target, then no step down for hold windows.
void test_step_up(Bench& b) {
  Config c = quiet_config(2, 2);
  c.high = 5;
  c.low = 2;
  c.hold = 3;
  std::fill(c.guardband.begin(), c.guardband.end(), 40);
  b.restart(uniform_fuses(-40, 10), c);
  b.intervals(2 * 5);
  b.expect(b.offset(0) == 0, "five quiet windows step down by ten");

  // count equal to high_target is not over it
  b.pulses(0, 5);
  b.intervals(2);
  b.expect(b.offset(0) == 0, "count equal to high_target does not step up");
  b.pulses(0, 6);
  b.intervals(2);
  b.expect(b.offset(0) == 2, "count over high_target steps up");
  b.expect(b.steps_up(0) == 1, "step up counted");

  // hold windows of a quiet rail without a step down, then the step
  for (int w = 0; w < 3; ++w) {
    b.intervals(2);
    b.expect(b.offset(0) == 2, "no step down while the hold-down runs");
  }
  b.intervals(2);
  b.expect(b.offset(0) == 0, "step down in the window after the hold-down");

  // a rail stretching for a whole window, tick cycles included, is resident
  // in droop for the whole window
  b.in.stretch[0] = true;
  b.intervals(2);
  b.expect(b.offset(0) == 2, "a whole window of stretch steps up");
  // one cycle without stretch, in the tick cycle that ends the window, is
  // below a residency of 255 in a window of 40 cycles
  b.intervals(1);
  while (b.phase != b.interval - 1) b.step();
  b.in.stretch[0] = false;
  b.step();
  b.expect(b.offset(0) == 2, "a window with one cycle without stretch is below the residency");
  b.in.stretch[0] = true;
  b.step();
  b.in.stretch[0] = false;
  b.finish_interval();
  b.finish_interval();
  b.expect(b.offset(0) == 2, "stretch in the first cycle only is not resident");

  // up at the fused maximum
  for (int w = 0; w < 8; ++w) {
    b.pulses(0, 6);
    b.intervals(2);
  }
  b.expect(b.offset(0) == 10, "steps up stop at fuse_max");
  unsigned ups = b.steps_up(0);
  b.pulses(0, 6);
  b.intervals(2);
  b.expect(b.steps_up(0) == ups, "a step up at fuse_max is not counted");
}

enum Cause { kDisable, kBlockOff, kBlind, kFault, kSafe, kCauses };
const char* const kCauseName[kCauses] = {"en_agb", "en_block", "blind", "fault", "safe"};

void set_cause(Bench& b, Cause cause, int r, bool on) {
  switch (cause) {
    case kDisable: b.in.cfg.en_agb = !on; break;
    case kBlockOff: b.in.cfg.en_block = !on; break;
    case kBlind: b.in.blind[r] = on; break;
    case kFault: b.in.fault[r] = on; break;
    case kSafe: b.in.safe[r] = on; break;
    default: break;
  }
}

// Every hold cause for one cycle in the middle of a window, and in a tick cycle.
void test_holds(Bench& b) {
  const int r = kRails - 1;
  for (int k = 0; k < kCauses; ++k) {
    Cause cause = static_cast<Cause>(k);
    Config c = quiet_config(3, 2);
    b.restart(uniform_fuses(-16, 8), c);
    b.intervals(3 * 4);
    b.expect(b.offset(r) == 0, "four quiet windows step down by eight");
    b.intervals(1);
    b.run(b.interval / 2);
    set_cause(b, cause, r, true);
    b.step();
    set_cause(b, cause, r, false);
    b.finish_interval();
    b.expect(b.offset(r) == 8 && b.frozen(r), kCauseName[k]);
    // a fresh window from the fused maximum
    b.intervals(1);
    b.expect(!b.frozen(r) && b.offset(r) == 8, "frozen clears after an interval without hold");
    b.intervals(2);
    b.expect(b.offset(r) == 6, "the first window after a hold is a whole one");
    // a hold in the tick cycle itself
    b.intervals(1);
    while (b.phase != b.interval - 1) b.step();
    set_cause(b, cause, r, true);
    b.step();
    set_cause(b, cause, r, false);
    b.expect(b.offset(r) == 8 && b.frozen(r), "a hold in the tick cycle counts");
    // held over several intervals
    set_cause(b, cause, r, true);
    b.intervals(4);
    b.expect(b.offset(r) == 8 && b.frozen(r), "held for several intervals");
    set_cause(b, cause, r, false);
    b.intervals(3 + 1);
    b.expect(b.offset(r) == 6, "restart from fuse_max after a long hold");
  }
}

// Configuration applied at ticks in the middle of a window.
void test_config(Bench& b) {
  Config c = quiet_config(8, 1);
  std::fill(c.guardband.begin(), c.guardband.end(), 30);
  b.restart(uniform_fuses(-30, 8), c);
  // window shortened below the position: the window ends at the next tick
  b.intervals(5);
  b.in.cfg.window = 2;
  b.in.applied = true;
  b.finish_interval();
  b.expect(b.offset(0) == 7, "a window shortened below its position ends at the next tick");
  b.intervals(2);
  b.expect(b.offset(0) == 6, "then runs at the new length");
  // step and targets changed mid-window take effect at the window end
  b.finish_interval();
  b.in.cfg.step = 4;
  b.in.cfg.low = 0;
  b.in.applied = true;
  b.finish_interval();
  b.expect(b.offset(0) == 6, "count below a new low_target of zero is never below it");
  b.in.cfg.low = 2;
  b.intervals(2);
  b.expect(b.offset(0) == 2, "new step size used");
  b.in.cfg.high = 0;
  b.pulses(0, 1);
  b.intervals(2);
  b.expect(b.offset(0) == 6, "new high_target used");
  b.in.cfg.high = 16;
  // guardband lowered mid-window lifts the offset to minus the guardband at the next tick
  b.intervals(2 * 6);
  b.expect(b.offset(0) == -10, "down again from 6 after the hold-down");
  for (int r = 0; r < kRails; ++r) b.in.cfg.guardband[r] = 4;
  b.in.applied = true;
  unsigned downs = b.steps_down(0);
  b.finish_interval();
  b.expect(b.offset(0) == -4, "raised to minus the new guardband at the next tick");
  b.expect(b.steps_down(0) == downs && b.steps_up(0) == 1, "a raise to lo is not a step");
  // hold changed between windows
  b.in.cfg.hold = 0;
  b.pulses(0, 20);
  b.finish_interval();
  b.expect(b.offset(0) == 0, "step up from the raised offset");
  b.intervals(2);
  b.expect(b.offset(0) == -4, "hold 0 allows a step down in the next window");
}

// Reset in the middle of an interval, after steps.
void test_reset(Bench& b) {
  Config c = quiet_config(2, 3);
  b.restart(uniform_fuses(-16, 5), c);
  b.intervals(2 * 3);
  b.pulses(0, 30);
  b.intervals(2 * 2);
  b.run(b.interval / 3);
  b.expect(b.offset(0) != 5, "offset away from fuse_max before the reset");
  b.in_reset = true;
  b.dut->rst_n = 0;
  b.dut->eval();
  b.model.reset();
  b.compare();
  b.expect(b.offset(0) == 0 && b.frozen(0) && b.steps_up(0) == 0 && b.steps_down(0) == 0 &&
               b.count(0) == 0,
           "asynchronous reset values");
  b.run(2);
  b.dut->rst_n = 1;
  b.dut->eval();
  b.in_reset = false;
  b.phase = b.interval / 2;
  b.step();
  b.expect(b.offset(0) == 5, "fuse_max loaded in the first cycle after reset");
  b.finish_interval();
  b.expect(b.frozen(0), "the interval in which reset ends is held");
  b.intervals(1);
  b.expect(!b.frozen(0), "frozen clears at the next tick");
  b.intervals(2);
  b.expect(b.offset(0) == 2, "first step after reset");
}

// A tick in the busy cycle is not taken. The pulse of that cycle counts in
// the interval that runs on to the next tick, and a third tick in a row,
// which finds the unit idle again, is taken.
void test_early(Bench& b) {
  Config c = quiet_config(1, 1);
  b.restart(uniform_fuses(-16, 8), c);
  b.intervals(2);
  int before = b.offset(0);
  b.finish_interval();
  int stepped = b.offset(0);
  b.expect(stepped == before - 1, "quiet window steps down");
  b.early_tick = true;
  b.in.mitig[0] = true;
  b.step();
  b.expect(b.offset(0) == stepped, "a tick in the busy cycle moves nothing");
  b.expect(!b.dut->busy, "no busy cycle after a tick that was not taken");
  b.pulses(0, 16);
  b.finish_interval();
  b.expect(b.offset(0) == stepped + 1, "the pulse of the ignored tick cycle counts in the next window");
  b.finish_interval();
  b.early_tick = true;
  b.step();
  b.expect(!b.dut->busy, "second tick in a row not taken");
  b.early_tick = true;
  b.step();
  b.expect(b.dut->busy, "third tick in a row taken");
  b.intervals(3);
}

// Runs to the end of the window of rail 0 in progress.
void finish_window(Bench& b) {
  do {
    b.finish_interval();
  } while (b.model.rail[0].position != 0);
}

// A deep droop is one start, and a ring that drops and raises the stretch
// inside one burst is one start. Gaps of quiet_gap cycles re-arm the count.
void test_burst(Bench& b) {
  Config c = quiet_config(8, 1);
  c.quiet_gap = 16;
  c.low = 2;
  c.high = 3;
  c.hold = 0;
  b.restart(uniform_fuses(-16, 8), c);
  b.intervals(8 * 3);
  b.expect(b.offset(0) == 5, "three quiet windows step down");
  b.in.cfg.low = 0;

  // level 1, then level 2 with its stretch start, then level 1 again
  b.in.droop[0] = true;
  b.run(5);
  b.in.mitig[0] = true;
  b.in.stretch[0] = true;
  b.step();
  b.run(8);
  b.in.stretch[0] = false;
  b.run(5);
  b.in.droop[0] = false;
  finish_window(b);
  b.expect(b.count(0) == 1, "a deep droop counts once");

  // ten rings 12 cycles apart, each a stretch start after 6 quiet cycles
  for (int ring = 0; ring < 10; ++ring) {
    b.in.droop[0] = true;
    b.in.stretch[0] = true;
    b.in.mitig[0] = true;
    b.step();
    b.run(5);
    b.in.droop[0] = false;
    b.in.stretch[0] = false;
    b.run(6);
  }
  finish_window(b);
  b.expect(b.count(0) == 1, "a burst of rings counts once");
  const int before = b.offset(0);

  // four bursts with a gap one cycle short of quiet_gap
  for (int burst = 0; burst < 4; ++burst) {
    b.in.stretch[0] = true;
    b.in.mitig[0] = true;
    b.step();
    b.in.stretch[0] = false;
    b.run(15);
  }
  finish_window(b);
  b.expect(b.count(0) == 1, "a gap one cycle short of quiet_gap does not re-arm");
  b.expect(b.offset(0) == before, "one start is within the targets");

  // four bursts with a gap of quiet_gap cycles
  for (int burst = 0; burst < 4; ++burst) {
    b.in.stretch[0] = true;
    b.in.mitig[0] = true;
    b.step();
    b.in.stretch[0] = false;
    b.run(16);
  }
  finish_window(b);
  b.expect(b.count(0) == 4, "a gap of quiet_gap cycles re-arms");
  b.expect(b.offset(0) == before + 1, "four bursts over high_target step up");

  // a quiet_gap of zero counts every start
  b.in.cfg.quiet_gap = 0;
  for (int ring = 0; ring < 3; ++ring) {
    b.in.stretch[0] = true;
    b.in.mitig[0] = true;
    b.step();
    b.in.stretch[0] = false;
    b.step();
  }
  finish_window(b);
  b.expect(b.count(0) == 3, "a quiet_gap of zero counts every start");
}

// The residency share of a window steps up, and a rail in droop for all but
// one cycle of a window is over any share below the whole window.
void test_residency(Bench& b) {
  Config c = quiet_config(2, 1);
  c.residency = 224;
  c.hold = 0;
  b.restart(uniform_fuses(-16, 8), c);
  b.intervals(2 * 4);
  b.expect(b.offset(0) == 4, "four quiet windows step down");
  b.in.cfg.low = 0;

  // held for every cycle of a window but its first
  b.step();
  b.in.droop[0] = true;
  b.finish_interval();
  b.finish_interval();
  b.in.droop[0] = false;
  b.expect(b.offset(0) == 5, "a window held but for one cycle steps up");
  b.expect(b.count(0) == 0, "held droop starts no stretch to count");

  // held for every cycle but the tick that ends the window
  b.in.droop[0] = true;
  b.finish_interval();
  while (b.phase != b.interval - 1) b.step();
  b.in.droop[0] = false;
  b.step();
  b.expect(b.offset(0) == 6, "a window held but for its tick cycle steps up");

  // exactly 7/8 of a window is not over a share of 224
  const int cycles = 2 * b.interval;
  for (int k = 0; k < cycles; ++k) {
    b.in.droop[0] = k < cycles * 7 / 8;
    b.step();
  }
  b.in.droop[0] = false;
  b.expect(b.offset(0) == 6, "a share equal to the residency does not step up");
  for (int k = 0; k < cycles; ++k) {
    b.in.droop[0] = k <= cycles * 7 / 8;
    b.step();
  }
  b.in.droop[0] = false;
  b.expect(b.offset(0) == 7, "one cycle over the share steps up");

  // a share of zero steps up on a single cycle of droop
  b.in.cfg.residency = 0;
  b.in.applied = true;
  b.intervals(2);
  b.expect(b.offset(0) == 7, "no droop, no step up");
  b.in.droop[0] = true;
  b.step();
  b.in.droop[0] = false;
  b.finish_interval();
  b.finish_interval();
  b.expect(b.offset(0) == 8, "a residency of zero steps up on one droop cycle");
}

// Droop at a level on Vnet alone never steps up by residency, and still
// holds off the re-arm of the rate count.
void test_residency_need(Bench& b) {
  Config c = quiet_config(2, 1);
  c.residency = 224;
  c.hold = 0;
  c.quiet_gap = 16;
  b.restart(uniform_fuses(-16, 8), c);
  b.intervals(2 * 4);
  b.expect(b.offset(0) == 4, "four quiet windows step down");
  b.in.cfg.low = 0;
  b.in.need_apart = true;

  // a whole window in level-1 droop on Vnet
  b.in.droop[0] = true;
  b.finish_interval();
  b.finish_interval();
  b.finish_interval();
  b.finish_interval();
  b.in.droop[0] = false;
  b.expect(b.offset(0) == 4, "droop on Vnet alone does not step up");

  // the same window with the droop on need steps up
  b.in.droop[0] = true;
  b.in.need_droop[0] = true;
  b.finish_interval();
  b.finish_interval();
  b.in.droop[0] = false;
  b.in.need_droop[0] = false;
  b.expect(b.offset(0) == 5, "the same droop on need steps up");

  // droop on Vnet between two stretch starts keeps the count disarmed
  finish_window(b);
  const unsigned before = b.steps_up(0);
  b.in.mitig[0] = true;
  b.step();
  b.in.mitig[0] = false;
  b.in.droop[0] = true;
  b.run(40);
  b.in.droop[0] = false;
  b.in.mitig[0] = true;
  b.step();
  b.in.mitig[0] = false;
  finish_window(b);
  b.expect(b.count(0) == 1, "droop on Vnet holds the re-arm");
  b.expect(b.steps_up(0) == before, "and adds no residency");
  b.in.need_apart = false;
  finish_window(b);
}

// A freeze timeout in droop ends the window at the next tick with a step up.
void test_sag(Bench& b) {
  Config c = quiet_config(8, 2);
  c.residency = 255;
  c.hold = 2;
  b.restart(uniform_fuses(-16, 8), c);
  b.intervals(8 * 3);
  b.expect(b.offset(0) == 2, "three quiet windows step down");

  // timeout in the middle of a window
  b.intervals(3);
  b.in.droop[0] = true;
  b.run(b.interval / 2);
  b.in.timeout[0] = true;
  b.step();
  b.expect(b.offset(0) == 2, "the offset waits for the tick");
  b.finish_interval();
  b.expect(b.offset(0) == 4, "freeze timeout in droop steps up at the next tick");
  b.expect(b.steps_up(0) == 1, "the step up is counted");
  b.in.droop[0] = false;

  // the window restarts, and the hold-down blocks the next step down
  b.intervals(8);
  b.expect(b.offset(0) == 4, "the hold-down follows a timeout step");

  // timeout in a tick cycle, on a rail held at the same tick
  b.intervals(8 * 2 + 3);
  const int low = b.offset(0);
  while (b.phase != b.interval - 1) b.step();
  b.in.timeout[0] = true;
  b.in.blind[0] = true;
  b.step();
  b.in.blind[0] = false;
  b.expect(b.offset(0) == 8 && b.frozen(0), "a held rail takes the fused maximum, not a step");
  b.expect(low < 8, "the rail had stepped down before the hold");

  // timeout in the tick cycle of an unheld rail
  b.intervals(8 * 3 + 1);
  const int settled = b.offset(0);
  while (b.phase != b.interval - 1) b.step();
  b.in.timeout[0] = true;
  b.step();
  b.expect(b.offset(0) == std::min(settled + 2, 8), "a timeout in the tick cycle counts at that tick");
}

// RANDOM

void random_fuses(Bench& b, Fuses& f) {
  for (int r = 0; r < kRails; ++r) {
    int kind = b.irand(0, 9);
    if (kind == 0) {
      f.max[r] = b.irand(-128, 127);
      f.min[r] = b.irand(-128, 127);
    } else if (kind == 1) {
      f.max[r] = b.irand(-40, -5);
      f.min[r] = f.max[r] - b.irand(0, 20);
    } else {
      f.max[r] = b.irand(-4, 24);
      f.min[r] = f.max[r] - b.irand(0, 40);
    }
  }
}

void random_config(Bench& b, Config& c) {
  c.window = b.chance(0.03) ? 0 : static_cast<unsigned>(b.irand(1, 6));
  c.low = static_cast<unsigned>(b.irand(0, 4));
  c.high = c.low + static_cast<unsigned>(b.irand(0, 12));
  c.step = static_cast<unsigned>(b.irand(0, 15));
  c.hold = static_cast<unsigned>(b.irand(0, 5));
  c.quiet_gap = b.chance(0.2) ? 0 : static_cast<unsigned>(b.irand(1, 24));
  c.residency = b.chance(0.1) ? 255 : static_cast<unsigned>(b.irand(0, 255));
  for (int r = 0; r < kRails; ++r) {
    if (b.chance(0.3)) c.guardband[r] = static_cast<unsigned>(b.irand(0, 40));
  }
  if (b.chance(0.1)) c.guardband[0] = 255;
}

void test_random(Bench& b, long cycles) {
  Fuses f;
  random_fuses(b, f);
  Config c;
  random_config(b, c);
  b.restart(f, c);
  std::vector<double> rate(kRails, 0.1);
  std::vector<double> droop_rate(kRails, 0.1);
  std::vector<int> hold_left(kRails, 0);
  std::vector<int> cause(kRails, 0);
  int disable_left = 0;
  long end = b.cycle + cycles;
  while (b.cycle < end) {
    if (b.phase == 0) {
      for (int r = 0; r < kRails; ++r) {
        if (b.chance(0.1)) rate[r] = b.chance(0.5) ? 0.0 : b.chance(0.5) ? 0.02 : 0.3;
        if (b.chance(0.04)) b.in.stretch[r] = !b.in.stretch[r];
        if (b.chance(0.1)) droop_rate[r] = b.chance(0.3) ? 0.0 : b.chance(0.5) ? 0.05 : 0.6;
        if (b.chance(0.05)) {
          hold_left[r] = b.irand(1, 3 * b.interval);
          cause[r] = b.irand(0, 2);
        }
      }
      if (b.chance(0.02)) disable_left = b.irand(1, 2 * b.interval);
    }
    for (int r = 0; r < kRails; ++r) {
      b.in.mitig[r] = b.chance(rate[r]);
      if (b.chance(0.1)) b.in.droop[r] = b.chance(droop_rate[r]);
      // droop on need is a part of the rail droop
      if (b.chance(0.1)) b.in.need_droop[r] = b.in.droop[r] && b.chance(0.5);
      if (!b.in.droop[r]) b.in.need_droop[r] = false;
      b.in.timeout[r] = b.in.droop[r] && b.chance(0.0005);
      if (b.in.stretch[r] && b.chance(0.002)) b.in.stretch[r] = false;
      bool on = hold_left[r] > 0;
      b.in.blind[r] = on && cause[r] == 0;
      b.in.fault[r] = on && cause[r] == 1;
      b.in.safe[r] = on && cause[r] == 2;
      if (on) --hold_left[r];
    }
    b.in.cfg.en_agb = disable_left == 0;
    if (disable_left > 0) --disable_left;
    bool tick_now = b.phase == b.interval - 1;
    b.step();
    if (tick_now) {
      // an apply at this tick, active from the next cycle
      if (b.chance(0.1)) {
        random_config(b, b.in.cfg);
        b.in.applied = true;
      }
      if (b.chance(0.05)) b.interval = b.irand(4, 60);
      if (b.chance(0.02)) b.in.test_mode = !b.in.test_mode;
      if (b.chance(0.03)) b.early_tick = true;
    }
    if (b.chance(1.0 / 20000)) {
      random_fuses(b, f);
      b.reset(b.irand(1, 3), f);
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const unsigned seed = static_cast<unsigned>(tb_plusarg("seed", 1));
  const long cycles = tb_plusarg("cycles", 200000);

  auto* dut = new Vtb_agb_top;
  Bench b(dut, seed);

  // Reset held low from time zero, with no falling edge. The gated flops then
  // take the reset at the second edge, once the clock gate has opened on its
  // own reset flop, so the first edge is not compared.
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
      {"window_edges", test_window_edges},
      {"saturation", test_saturation},
      {"step_down", test_step_down},
      {"step_up", test_step_up},
      {"holds", test_holds},
      {"config", test_config},
      {"reset", test_reset},
      {"early", test_early},
      {"burst", test_burst},
      {"residency", test_residency},
      {"residency_need", test_residency_need},
      {"sag", test_sag},
      {"random", [cycles](Bench& bench) { test_random(bench, cycles); }},
  };
  for (auto& t : tests) {
    long errors = b.errors;
    t.fn(b);
    std::printf("test %-13s %s at cycle %ld\n", t.name, b.errors == errors ? "ok" : "FAILED", b.cycle);
  }

  const Coverage& cv = b.model.cov;
  std::printf("window ends %ld, steps up %ld down %ld, clamped at lo %ld at max %ld, "
              "held ticks %ld, raised to lo %ld, residency steps %ld, saturated %ld, "
              "hold-down blocks %ld, timeout ends %ld, unarmed starts %ld\n",
              cv.window_ends, cv.steps_up, cv.steps_down, cv.clamp_lo, cv.clamp_max, cv.held_ticks,
              cv.raise_to_lo, cv.resident_up, cv.saturated, cv.holddown_block, cv.sag_ends, cv.unarmed);
  bool reached = cv.window_ends > 0 && cv.steps_up > 0 && cv.steps_down > 0 && cv.clamp_lo > 0 &&
                 cv.clamp_max > 0 && cv.held_ticks > 0 && cv.raise_to_lo > 0 &&
                 cv.resident_up > 0 && cv.saturated > 0 && cv.holddown_block > 0 &&
                 cv.sag_ends > 0 && cv.unarmed > 0;
  if (!reached) std::printf("stimulus did not reach every behaviour\n");
  dut->final();
  delete dut;
  std::printf("early ticks %ld\n", b.early_ticks);
  bool pass = b.errors == 0 && reached && b.checks > 0 && b.early_ticks > 100;
  std::printf("%s: %ld checks, %ld errors, %ld cycles, seed %u\n", pass ? "PASS" : "FAIL", b.checks,
              b.errors, b.cycle, seed);
  return pass ? 0 : 1;
}
