#include <algorithm>
#include <array>
#include <cstdio>
#include <random>
#include <vector>

#include "Vtb_therm_top.h"
#include "verilated.h"
#include "../pmeter/tb_bits.h"

namespace {

constexpr int kCores = LM_NUM_CORES;
constexpr int kThermW = 10;
constexpr int kTempW = 14;
constexpr int kInterval = 384;

struct Config {
  bool en_block = true;
  bool en_therm = true;
  unsigned filt_shift = 2;
  unsigned warn_set = 600, warn_clr = 580;
  unsigned high_set = 700, high_clr = 680;
  unsigned crit_set = 800, crit_clr = 780;
  unsigned range_lo = 16, range_hi = 1000;
  unsigned stuck_intervals = 0;
  unsigned emerg = 5;
  bool enabled() const { return en_block && en_therm; }
};

// Interval-level state of one core
struct CoreState {
  unsigned temp = 0;
  bool init = false;
  unsigned prev = 0;
  unsigned stuck = 0;
  bool warn = false;
  bool high = false;
};

struct Record {
  std::vector<unsigned> temp = std::vector<unsigned>(kCores, 0);
  std::vector<bool> warn = std::vector<bool>(kCores, false);
  std::vector<bool> high = std::vector<bool>(kCores, false);
  std::vector<bool> crit = std::vector<bool>(kCores, false);
  std::vector<bool> fault = std::vector<bool>(kCores, false);
};

// Trip boundary cases, seen before the flag update
enum Boundary { kOnSet, kBelowSet, kOnClear, kBelowClear, kBoundaries };
using BoundaryHits = std::array<long, kBoundaries>;

void count_boundary(unsigned value, unsigned set, unsigned clear, bool flag, BoundaryHits& hits) {
  if (!flag && value == set) ++hits[kOnSet];
  if (!flag && value + 1 == set) ++hits[kBelowSet];
  if (flag && value == clear) ++hits[kOnClear];
  if (flag && value + 1 == clear) ++hits[kBelowClear];
}

// Directed boundary point, from the set or the clear point
struct Point {
  bool on_set;
  int offset;
};

// Directed trip step, one sample each
struct Step {
  unsigned shift;
  Point point;
};

// Offsets in temperature LSBs
const Step kTripSteps[] = {
    {0, {false, -128}},  // well below clear
    {0, {true, -16}},    // band, still clear
    {4, {true, -1}},     // below set
    {4, {true, 0}},      // on set
    {4, {true, -1}},     // band, still set
    {0, {false, 0}},     // on clear, held
    {4, {false, -1}},    // below clear
    {4, {false, 0}},     // on clear, still clear
    {0, {true, 0}},      // on set, whole code
    {4, {false, 0}},     // on clear, filtered
    {4, {false, -1}},    // below clear again
};
constexpr int kTripStepCount = sizeof(kTripSteps) / sizeof(kTripSteps[0]);

// Offsets in codes, one point every ten cycles
const Point kCritWalk[] = {
    {false, -1},  // below clear
    {true, -1},   // below set
    {true, 0},    // on set
    {false, 0},   // on clear, held
    {false, -1},  // below clear
    {false, 0},   // on clear, still clear
    {true, 0},    // on set again
    {false, -1},  // below clear again
};
constexpr int kCritWalkStart = 20;
constexpr int kCritWalkCount = sizeof(kCritWalk) / sizeof(kCritWalk[0]);

// Filter rule by explicit floor division, apart from the model's shift
long filter_rule(long f, long x, unsigned shift) {
  long d = x - f;
  long r = shift > 0 ? (1L << (shift - 1)) : 0;
  long n = d + r;
  long p = 1L << shift;
  long q = n >= 0 ? n / p : -((-n + p - 1) / p);
  return f + q;
}

// Full-scale steps from a just-initialized core to code 1023
struct FullScaleStep {
  unsigned shift;
  unsigned start_code;
  unsigned expected;  // u10.4
};

// 48 + floor((16320 + 64) / 128), 16 + floor((16352 + 32) / 64), 0 + floor((16368 + 16) / 32)
const FullScaleStep kFullScaleSteps[] = {
    {7, 3, 176},
    {6, 1, 272},
    {5, 0, 512},
};
constexpr int kFullScaleCount = sizeof(kFullScaleSteps) / sizeof(kFullScaleSteps[0]);

// Near-extreme codes, the last one exactly at the extreme
constexpr unsigned kNearSpan = 12;
constexpr int kStepCasesPerShift = 4;
constexpr int kStepsPerCase = 3;

class Model {
 public:
  // New filtered temperature of one core
  static unsigned filtered(const CoreState& s, unsigned code, unsigned shift) {
    int x = static_cast<int>(code) * 16;
    if (!s.init) return static_cast<unsigned>(x);
    int sh = static_cast<int>(shift);
    int d = x - static_cast<int>(s.temp);
    int r = sh > 0 ? (1 << (sh - 1)) : 0;
    int step = (d + r) >> sh;  // arithmetic shift, floor
    return static_cast<unsigned>(static_cast<int>(s.temp) + step);
  }

  std::vector<CoreState> core = std::vector<CoreState>(kCores);
  // cycle-level flags
  std::vector<unsigned> code_q = std::vector<unsigned>(kCores, 0);
  std::vector<bool> crit = std::vector<bool>(kCores, false);
  std::vector<bool> fault = std::vector<bool>(kCores, false);
  std::vector<bool> pending = std::vector<bool>(kCores, false);
  std::vector<unsigned> level = std::vector<unsigned>(kCores, 0);
  // interval results of the running pass
  Record pass;
  bool pass_ran = false;

  // One clock edge: inputs and configuration seen in the cycle that ends.
  // The pass evaluates core c in cycle T+4+c, which is pass_cycle == c.
  void edge(const std::vector<unsigned>& code, const Config& cfg,
            const std::vector<bool>& clr, int pass_cycle) {
    for (int c = 0; c < kCores; ++c) {
      bool en = cfg.enabled();
      bool cr = en && (code_q[c] >= cfg.crit_set || (crit[c] && code_q[c] >= cfg.crit_clr));
      bool set = pass_cycle == c && pending[c];
      bool fl = en && (set || (fault[c] && !clr[c]));
      crit[c] = cr;
      fault[c] = fl;
      level[c] = cr ? cfg.emerg : 0;
      code_q[c] = code[c];
      if (set) pending[c] = false;
    }
  }

  // The pass of one interval, from the codes sampled at the tick. A pass cut
  // short by a tick has written the first `cores` cores only.
  void run_pass(const std::vector<unsigned>& sample, const Config& cfg, int cores = kCores) {
    pass_ran = cfg.enabled();
    if (!pass_ran) {
      for (auto& s : core) {
        s.init = false;
        s.stuck = 0;
        s.warn = false;
        s.high = false;
      }
      return;
    }
    for (int c = 0; c < cores; ++c) {
      CoreState& s = core[c];
      unsigned code = sample[c];
      unsigned stuck = 0;
      if (s.init) stuck = (code == s.prev) ? (s.stuck == 65535 ? 65535 : s.stuck + 1) : 0;
      s.temp = filtered(s, code, cfg.filt_shift);
      s.init = true;
      s.prev = code;
      s.stuck = stuck;
      if (s.temp >= cfg.warn_set * 16) s.warn = true;
      else if (s.temp < cfg.warn_clr * 16) s.warn = false;
      if (s.temp >= cfg.high_set * 16) s.high = true;
      else if (s.temp < cfg.high_clr * 16) s.high = false;
      bool range_bad = code < cfg.range_lo || code > cfg.range_hi;
      bool stuck_bad = cfg.stuck_intervals != 0 && stuck >= cfg.stuck_intervals;
      if (range_bad || stuck_bad) pending[c] = true;
      pass.temp[c] = s.temp;
      pass.warn[c] = s.warn;
      pass.high[c] = s.high;
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  auto* ctx = new VerilatedContext;
  ctx->commandArgs(argc, argv);
  auto* top = new Vtb_therm_top(ctx);
  std::mt19937 rng(1234);
  auto rnd = [&](unsigned n) { return static_cast<unsigned>(rng() % n); };

  long checks = 0;
  long errors = 0;
  auto check = [&](bool ok, const char* what, long cyc, int idx, long seen, long exp) {
    ++checks;
    if (!ok) {
      ++errors;
      if (errors < 20)
        std::printf("MISMATCH %s cycle %ld index %d: seen %ld expected %ld\n", what, cyc, idx, seen, exp);
    }
  };

  Config cfg;
  Model model;
  std::vector<unsigned> code(kCores, 300);
  std::vector<bool> clr(kCores, false);
  Record expected;   // record due at the next tick
  Record published;  // record loaded at the last tick that found the unit idle

  auto drive = [&]() {
    top->test_mode = 0;
    for (int c = 0; c < kCores; ++c) put_bits(top->therm_lm_code, c * kThermW, kThermW, code[c]);
    top->en_block = cfg.en_block;
    top->en_therm = cfg.en_therm;
    top->filt_shift = cfg.filt_shift;
    top->warn_set = cfg.warn_set;
    top->warn_clr = cfg.warn_clr;
    top->high_set = cfg.high_set;
    top->high_clr = cfg.high_clr;
    top->crit_set = cfg.crit_set;
    top->crit_clr = cfg.crit_clr;
    top->range_lo = cfg.range_lo;
    top->range_hi = cfg.range_hi;
    top->stuck_intervals = cfg.stuck_intervals;
    top->emerg_throttle = cfg.emerg;
    for (int c = 0; c < kCores; ++c) put_bits(top->fault_clr, c, 1, clr[c]);
  };

  // reset held low from time zero, with no falling edge
  top->clk = 0;
  top->rst_n = 0;
  top->tick = 0;
  drive();
  top->eval();
  for (int i = 0; i < 3; ++i) {
    top->clk = 1; top->eval(); top->clk = 0; top->eval();
  }
  top->rst_n = 1;
  top->eval();

  const int kRandomIntervals = 140;
  const int kEarlyStart = kRandomIntervals + kTripStepCount + 1;
  // Early ticks at T+1, in the middle of the pass and in its last busy cycle,
  // each in its own interval and followed by a normal pass
  const int kEarlyOffsets[] = {1, kCores / 2 + 4, kCores + 3};
  const int kEarlyCount = sizeof(kEarlyOffsets) / sizeof(kEarlyOffsets[0]);
  const int intervals = kEarlyStart + kEarlyCount;
  const int kResetInterval = 125;
  const int kSteerCycle = 200;
  const Config trip_points;
  int resets = 0;
  long cycle = 0;
  int worst_done = 0;
  long crit_events = 0;
  long seen_warn = 0, seen_high = 0, seen_crit = 0, seen_fault = 0, seen_clear = 0;
  BoundaryHits warn_hits{}, high_hits{}, crit_hits{};
  std::vector<unsigned> sample(kCores, 0);
  bool sample_taken = false;
  long early_ticks = 0;

  // Pass bookkeeping: the tick that started the running pass, as a cycle
  // within the interval, and the state and inputs the pass started from
  std::vector<CoreState> pass_before;
  std::vector<unsigned> pass_sample;
  Config pass_cfg;
  int pass_origin = -1;

  auto plan_pass = [&]() {
    pass_before = model.core;
    pass_sample = sample;
    pass_cfg = cfg;
    model.run_pass(sample, cfg);
    for (int c = 0; c < kCores; ++c) {
      expected.temp[c] = model.pass_ran ? model.pass.temp[c] : 0;
      expected.warn[c] = model.pass_ran && model.pass.warn[c];
      expected.high[c] = model.pass_ran && model.pass.high[c];
    }
  };

  for (int k = 0; k < intervals; ++k) {
    int phase = k / 20;
    bool early_interval = k >= kEarlyStart;
    bool directed = k >= kRandomIntervals && !early_interval;
    int step = k - kRandomIntervals;
    // cycle T+e of the pass is t = e - 1
    int early_t = early_interval ? kEarlyOffsets[k - kEarlyStart] - 1 : -1;
    pass_origin = -1;
    for (int t = 0; t < kInterval; ++t, ++cycle) {
      bool early_tick = t == early_t;
      bool tick = (t == kInterval - 1) || early_tick;
      std::fill(clr.begin(), clr.end(), false);

      if (k == kResetInterval && t == 20) {
        // reset in the middle of the pass, then carry on from reset state
        top->rst_n = 0;
        top->eval();
        for (int i = 0; i < 2; ++i) {
          top->clk = 1; top->eval(); top->clk = 0; top->eval();
        }
        top->rst_n = 1;
        top->eval();
        model = Model();
        expected = Record();
        published = Record();
        sample_taken = false;
        ++resets;
      }

      if (t == 0) {
        // configuration of the interval, active from the first cycle after the tick
        if (directed) {
          cfg.warn_set = trip_points.warn_set;
          cfg.warn_clr = trip_points.warn_clr;
          cfg.high_set = trip_points.high_set;
          cfg.high_clr = trip_points.high_clr;
          if (step > 0) cfg.filt_shift = kTripSteps[step - 1].shift;
        } else if (phase == 0) {
          cfg.filt_shift = k % 8;
        } else if (rnd(4) == 0) {
          cfg.filt_shift = rnd(8);
          unsigned base = 400 + rnd(400);
          cfg.warn_set = base;
          cfg.warn_clr = base - rnd(40);
          cfg.high_set = base + 50 + rnd(50);
          cfg.high_clr = cfg.high_set - rnd(40);
          cfg.emerg = rnd(8);
        }
        if (phase == 2) {
          cfg.range_lo = 100;
          cfg.range_hi = 950;
          cfg.stuck_intervals = 3;
        } else if (phase >= 3) {
          cfg.stuck_intervals = rnd(3) == 0 ? 0 : 1 + rnd(4);
        }
        if (phase == 4) {
          cfg.en_therm = rnd(3) != 0;
          cfg.en_block = rnd(5) != 0;
        } else {
          cfg.en_therm = true;
          cfg.en_block = true;
        }
        // the pass of this interval, from the codes sampled at the last tick
        if (sample_taken) {
          plan_pass();
          for (int c = 0; c < kCores && model.pass_ran; ++c) {
            unsigned tp = model.core[c].temp;
            count_boundary(tp, cfg.warn_set * 16, cfg.warn_clr * 16, pass_before[c].warn,
                           warn_hits);
            count_boundary(tp, cfg.high_set * 16, cfg.high_clr * 16, pass_before[c].high,
                           high_hits);
          }
        }
      }

      // code movement
      if (!directed && t % 37 == 5) {
        for (int c = 0; c < kCores; ++c) {
          if (phase == 2 && c % 4 == 1) continue;  // held for the stuck check
          int v = static_cast<int>(code[c]) + static_cast<int>(rnd(81)) - 40;
          if (phase == 2 && c % 4 == 2 && k % 5 == 0) v = 60;
          if (phase == 2 && c % 4 == 3 && k % 7 == 0) v = 1000;
          if (phase == 2 && c % 8 == 0 && k % 3 == 0) v = (k % 2) ? 100 : 950;  // range edges
          if (phase >= 3 && rnd(10) == 0) v = code[c];
          v = std::max(0, std::min(1023, v));
          code[c] = static_cast<unsigned>(v);
        }
      }
      // critical excursions and the hysteresis band
      if (!directed && phase >= 1 && rnd(40) == 0) {
        int c = rnd(kCores);
        unsigned v = rnd(2) ? cfg.crit_set + rnd(100) : cfg.crit_clr - 1 - rnd(100);
        code[c] = std::min(v, 1023u);
        ++crit_events;
      }
      if (!directed && phase >= 1 && t == 100) {
        int c = rnd(kCores);
        code[c] = cfg.crit_clr + rnd(cfg.crit_set - cfg.crit_clr);
        ++crit_events;
      }
      // critical boundary walk
      int walk = (t - kCritWalkStart) / 10;
      if (directed && t >= kCritWalkStart && t % 10 == 0 && walk < kCritWalkCount) {
        const Point& p = kCritWalk[walk];
        int level = static_cast<int>(p.on_set ? cfg.crit_set : cfg.crit_clr);
        std::fill(code.begin(), code.end(), static_cast<unsigned>(level + p.offset));
      }

      // trip boundary steering, warn on even cores and high on odd cores
      if (directed && t == kSteerCycle && step < kTripStepCount) {
        const Step& st = kTripSteps[step];
        for (int c = 0; c < kCores; ++c) {
          bool high = c % 2 == 1;
          unsigned level = st.point.on_set ? (high ? cfg.high_set : cfg.warn_set)
                                           : (high ? cfg.high_clr : cfg.warn_clr);
          unsigned target = static_cast<unsigned>(static_cast<int>(level * 16) + st.point.offset);
          int next = -1;
          for (unsigned v = 0; v < (1u << kThermW) && next < 0; ++v) {
            if (Model::filtered(model.core[c], v, st.shift) == target) next = static_cast<int>(v);
          }
          check(next >= 0, "steer to target", cycle, c, next, target);
          if (next >= 0) code[c] = static_cast<unsigned>(next);
        }
      }

      // fault clear pulses, outside the pass window
      if (phase >= 2 && t > 200 && t < 300 && rnd(8) == 0) {
        clr[rnd(kCores)] = true;
      }

      top->tick = tick;
      drive();
      top->clk = 0;
      top->eval();

      bool busy_now = top->busy;
      if (tick) check(busy_now == early_tick, "busy at tick", cycle, 0, busy_now, early_tick);
      if (busy_now && !early_interval && t + 1 > worst_done) worst_done = t + 1;

      if (tick && !early_tick) {
        for (int c = 0; c < kCores; ++c) {
          expected.crit[c] = model.crit[c];
          expected.fault[c] = model.fault[c];
        }
        sample = code;
        sample_taken = true;
      }

      for (int c = 0; c < kCores; ++c) {
        seen_clear += clr[c] && model.fault[c];
        if (cfg.enabled())
          count_boundary(model.code_q[c], cfg.crit_set, cfg.crit_clr, model.crit[c], crit_hits);
      }
      model.edge(code, cfg, clr, t - pass_origin - 4);

      // A tick while busy: the pass keeps the cores it wrote up to and
      // including this cycle, core c being written in cycle T+4+c, its other
      // faults are dropped, and a new pass starts from the codes of this tick.
      if (early_tick) {
        int written = std::max(0, t - pass_origin - 3);
        model.core = pass_before;
        model.run_pass(pass_sample, pass_cfg, std::min(written, kCores));
        std::fill(model.pending.begin(), model.pending.end(), false);
        sample = code;
        plan_pass();
        pass_origin = t;
        ++early_ticks;
      }

      top->clk = 1;
      top->eval();

      for (int c = 0; c < kCores; ++c) {
        unsigned lv = static_cast<unsigned>(get_bits(top->level, c * 3, 3));
        check(lv == model.level[c], "level", cycle + 1, c, lv, model.level[c]);
        bool fo = get_bits(top->force_fs, c, 1);
        bool exp = model.crit[c] || model.fault[c];
        check(fo == exp, "force", cycle + 1, c, fo, exp);
      }

      if (tick) {
        // An early tick leaves the record of the last normal tick in place.
        const Record& due = early_tick ? published : expected;
        for (int c = 0; c < kCores; ++c) {
          unsigned tp = static_cast<unsigned>(get_bits(top->pub_temp, c * kTempW, kTempW));
          bool w = get_bits(top->pub_warn, c, 1);
          bool h = get_bits(top->pub_high, c, 1);
          bool cr = get_bits(top->pub_crit, c, 1);
          bool fl = get_bits(top->pub_fault, c, 1);
          check(tp == due.temp[c], "pub temp", cycle, c, tp, due.temp[c]);
          check(w == due.warn[c], "pub warn", cycle, c, w, due.warn[c]);
          check(h == due.high[c], "pub high", cycle, c, h, due.high[c]);
          check(cr == due.crit[c], "pub crit", cycle, c, cr, due.crit[c]);
          check(fl == due.fault[c], "pub fault", cycle, c, fl, due.fault[c]);
          seen_warn += w;
          seen_high += h;
          seen_crit += cr;
          seen_fault += fl;
        }
        if (!early_tick) published = expected;
      }

      top->clk = 0;
      top->eval();
    }
  }

  // FILTER STEPS NEAR FULL SCALE
  // Every case disables the unit for one interval, initializes each core
  // from a code near one extreme and then steps it between the extremes.
  // The record of each step is checked against the rule and against the
  // bounds of the old value and the sample.
  cfg = Config();
  cfg.range_lo = 0;
  cfg.range_hi = 1023;
  std::mt19937 step_rng(4321);
  auto near_code = [&](bool high) {
    unsigned offset = step_rng() % 4 == 0 ? 0 : step_rng() % kNearSpan;
    return high ? 1023 - offset : offset;
  };

  // One interval with the codes and configuration given, ending in a tick
  auto run_interval = [&]() {
    for (int t = 0; t < kInterval; ++t, ++cycle) {
      std::fill(clr.begin(), clr.end(), false);
      top->tick = t == kInterval - 1;
      drive();
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
      top->clk = 0;
      top->eval();
    }
  };
  auto pub_temp = [&](int c) {
    return static_cast<long>(get_bits(top->pub_temp, c * kTempW, kTempW));
  };

  // Disable, initialize from the start codes, then step through each code
  // set at one shift
  long step_checks = 0;
  std::array<long, 8> wide_steps{};  // steps with d + r at or above 2^14
  auto run_case = [&](unsigned shift, const std::vector<unsigned>& start,
                      const std::vector<std::vector<unsigned>>& steps) {
    cfg.filt_shift = shift;
    cfg.en_therm = false;
    code = start;
    run_interval();
    cfg.en_therm = true;
    std::vector<long> f(kCores);
    code = steps[0];
    run_interval();
    for (int c = 0; c < kCores; ++c) {
      f[c] = pub_temp(c);
      check(f[c] == static_cast<long>(start[c]) * 16, "step init", cycle, c, f[c],
            static_cast<long>(start[c]) * 16);
    }
    for (size_t i = 0; i < steps.size(); ++i) {
      if (i + 1 < steps.size()) code = steps[i + 1];
      run_interval();
      for (int c = 0; c < kCores; ++c) {
        long x = static_cast<long>(steps[i][c]) * 16;
        long seen = pub_temp(c);
        long exp = filter_rule(f[c], x, shift);
        check(seen == exp, "step temp", cycle, c, seen, exp);
        check(seen >= std::min(f[c], x) && seen <= std::max(f[c], x), "step bounds", cycle, c,
              seen, exp);
        long r = shift > 0 ? (1L << (shift - 1)) : 0;
        if (x - f[c] + r >= (1L << kTempW)) ++wide_steps[shift];
        f[c] = exp;
        ++step_checks;
      }
    }
  };

  // directed full-scale steps
  for (int i = 0; i < kFullScaleCount; ++i) {
    const FullScaleStep& fs = kFullScaleSteps[i];
    run_case(fs.shift, std::vector<unsigned>(kCores, fs.start_code),
             {std::vector<unsigned>(kCores, 1023)});
    for (int c = 0; c < kCores; ++c) {
      long seen = pub_temp(c);
      check(seen == fs.expected, "full-scale step", cycle, c, seen, fs.expected);
    }
  }

  // random extreme steps at every shift, half of the cores up and half down
  wide_steps.fill(0);
  for (unsigned shift = 0; shift < 8; ++shift) {
    for (int n = 0; n < kStepCasesPerShift; ++n) {
      std::vector<unsigned> start(kCores);
      std::vector<std::vector<unsigned>> steps(kStepsPerCase, std::vector<unsigned>(kCores));
      for (int c = 0; c < kCores; ++c) {
        bool high = (c + n) % 2 == 1;
        start[c] = near_code(high);
        for (int i = 0; i < kStepsPerCase; ++i) steps[i][c] = near_code(i % 2 == 0 ? !high : high);
      }
      run_case(shift, start, steps);
    }
  }
  // Only shifts 5 to 7 can reach d + r = 2^14, and each must have done so.
  for (unsigned shift = 5; shift < 8; ++shift) {
    check(wide_steps[shift] > 0, "wide steps", cycle, shift, wide_steps[shift], 1);
  }
  std::printf("filter steps near full scale %ld, with d + r at or above 2^14 at shifts 5 to 7: "
              "%ld %ld %ld\n",
              step_checks, wide_steps[5], wide_steps[6], wide_steps[7]);

  std::printf("critical excursions %ld\n", crit_events);
  std::printf("published warn %ld high %ld crit %ld fault %ld, fault clears %ld\n", seen_warn,
              seen_high, seen_crit, seen_fault, seen_clear);
  std::printf("resets in mid-pass %d\n", resets);
  std::printf("early ticks %ld\n", early_ticks);
  check(early_ticks == kEarlyCount, "early ticks", cycle, 0, early_ticks, kEarlyCount);
  for (int b = 0; b < kBoundaries; ++b) {
    check(warn_hits[b] > 0, "warn boundary", cycle, b, warn_hits[b], 1);
    check(high_hits[b] > 0, "high boundary", cycle, b, high_hits[b], 1);
    check(crit_hits[b] > 0, "crit boundary", cycle, b, crit_hits[b], 1);
  }
  std::printf("boundaries on set, below set, on clear, below clear: warn %ld %ld %ld %ld, "
              "high %ld %ld %ld %ld, crit %ld %ld %ld %ld\n",
              warn_hits[kOnSet], warn_hits[kBelowSet], warn_hits[kOnClear], warn_hits[kBelowClear],
              high_hits[kOnSet], high_hits[kBelowSet], high_hits[kOnClear], high_hits[kBelowClear],
              crit_hits[kOnSet], crit_hits[kBelowSet], crit_hits[kOnClear], crit_hits[kBelowClear]);
  std::printf("worst done cycle %d\n", worst_done);
  std::printf("%s: %ld checks, %ld errors\n", errors ? "FAIL" : "PASS", checks, errors);
  top->final();
  delete top;
  delete ctx;
  return errors ? 1 : 0;
}
