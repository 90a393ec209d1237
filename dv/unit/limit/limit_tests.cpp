#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "loops_bench.h"

namespace loops {

namespace {

constexpr double kNjPerCode = 60.0;  // plant power per ratio code per core
constexpr double kCurrPerCodeMax = 10.0;  // plant rail current per ratio code, telemetry LSBs
constexpr int kPlantDelay = 2;  // ticks from a published target to the metered power

int expected_limit_busy(const Bench& b, bool enabled) {
  const int updates = b.cores() + b.rails() + 2;
  return enabled ? std::max(updates, 10) + 8 : 1;
}

int expected_alloc_busy(const Bench& b, bool enabled, const AllocResult& r) {
  const int groups = (b.cores() + 7) / 8;
  if (!enabled) return groups + 6;
  return r.bisected ? 19 * groups + 91 : 3 * groups + 11;
}

void check_timing(Bench& b) {
  const bool limit_en = b.cfg.en_block && b.cfg.en_limit;
  const bool alloc_en = b.cfg.en_block && b.cfg.en_alloc;
  char msg[120];
  const int el = expected_limit_busy(b, limit_en);
  if (b.last_timing.limit_busy != el) {
    std::snprintf(msg, sizeof msg, "limit busy %d cycles, expected %d", b.last_timing.limit_busy, el);
    b.check(false, msg);
  } else {
    b.check(true, "");
  }
  const int ea = expected_alloc_busy(b, alloc_en, b.alloc_pub);
  if (b.last_timing.alloc_busy != ea) {
    std::snprintf(msg, sizeof msg, "alloc busy %d cycles, expected %d", b.last_timing.alloc_busy, ea);
    b.check(false, msg);
  } else {
    b.check(true, "");
  }
}

uint32_t full_power(const Bench& b) { return uint32_t(b.cores() * 255 * kNjPerCode); }

// Keeps a fully loaded rail inside the 16-bit telemetry range
double curr_per_code(const Bench& b) {
  return std::min(kCurrPerCodeMax, 60000.0 / (255.0 * (b.cores() / b.rails())));
}

void tuned_cfg(Bench& b) {
  LimitCfg& c = b.cfg;
  const uint32_t l0 = uint32_t(0.6 * full_power(b));
  c.en_block = c.en_limit = c.en_alloc = true;
  c.sust_limit = l0;
  c.burst_limit = uint32_t(1.2 * l0);
  c.sust_shift = 10;
  c.burst_shift = 5;
  c.sust_kp = 64;
  c.sust_ki = 128;
  c.burst_kp = 64;
  c.burst_ki = 128;
  c.trim_ki = 1;
  c.trim_range = l0 / 50;
  c.curr_limit.assign(b.rails(), 65535);
  // Loop gain scaled to the plant's current per ceiling code
  const double rail_gain = curr_per_code(b) * (b.cores() / b.rails());
  c.curr_kp = uint32_t(2560 / rail_gain);
  c.curr_ki = uint32_t(5120 / rail_gain);
  c.temp_limit.assign(b.cores(), 1023);
  c.therm_kp = 512;
  c.therm_ki = 64;
  c.aw_margin = 16;
  c.pkg_max = uint32_t(b.cores() * 255);
  c.core_max.assign(b.cores(), 255);
  c.request.assign(b.cores(), 255);
  c.failsafe_ratio = 40;
  c.weight.assign(b.cores(), 128);
  c.floor.assign(b.cores(), 40);
  b.in.temp.assign(b.cores(), 320 * 16);
  b.in.rail_curr.assign(b.rails(), 0);
  b.in.tel_stale.assign(b.rails(), false);
  b.in.pkg_power = 0;
}

// First-order package, rail and thermal plant driven by the published targets.
class Plant {
 public:
  explicit Plant(Bench& b) : b_(b), heat_(b.cores()) {
    temp_.assign(b.cores(), 320.0 * 16);
    // 0.1 to 0.3 C per ratio code, so only the hotter cores reach an 85 C limit
    for (int c = 0; c < b.cores(); ++c) heat_[c] = (0.1 + 0.2 * c / std::max(1, b.cores() - 1)) * 128.0;
  }

  // Sets the meter and thermal inputs of the next pass from the targets published so far.
  void update() {
    history_.push_back(b_.alloc_pub.target);
    if (int(history_.size()) > kPlantDelay + 1) history_.pop_front();
    const std::vector<uint32_t>& t = history_.front();
    std::uniform_real_distribution<double> noise(-0.005, 0.005);
    double total = 0;
    for (int c = 0; c < b_.cores(); ++c) total += t[c];
    power_ = total * nj_per_code_ * (1.0 + noise(b_.rng()));
    b_.in.pkg_power = uint32_t(std::min(power_, 16777215.0));
    const int cpr = b_.cores() / b_.rails();
    for (int r = 0; r < b_.rails(); ++r) {
      double rail = 0;
      for (int c = r * cpr; c < (r + 1) * cpr; ++c) rail += t[c];
      curr_.resize(b_.rails());
      curr_[r] = rail * curr_per_code(b_);
      b_.in.rail_curr[r] = uint32_t(std::min(curr_[r], 65535.0));
    }
    for (int c = 0; c < b_.cores(); ++c) {
      const double target_temp = 320.0 * 16 + heat_[c] * t[c];
      temp_[c] += (target_temp - temp_[c]) / 32.0;
      b_.in.temp[c] = uint32_t(std::clamp(temp_[c], 0.0, 16383.0));
    }
    burst_ += (power_ - burst_) / 32.0;
  }

  void set_energy(double nj_per_code) { nj_per_code_ = nj_per_code; }
  double power() const { return power_; }
  double burst() const { return burst_; }
  double curr(int r) const { return curr_[r]; }
  double temp(int c) const { return temp_[c]; }

 private:
  Bench& b_;
  std::deque<std::vector<uint32_t>> history_;
  std::vector<double> heat_, temp_, curr_;
  double power_ = 0, burst_ = 0;
  double nj_per_code_ = kNjPerCode;
};

// Runs n intervals in closed loop and returns the plant power of each.
std::vector<double> run_closed(Bench& b, Plant& p, int n, double* burst_peak = nullptr) {
  std::vector<double> out;
  for (int i = 0; i < n; ++i) {
    p.update();
    b.run_interval();
    check_timing(b);
    out.push_back(p.power());
    if (burst_peak) *burst_peak = std::max(*burst_peak, p.burst());
  }
  return out;
}

// Intervals until the 8-interval mean stays within tol of the limit, or -1.
int settle_time(const std::vector<double>& v, double limit, double tol) {
  int last_bad = -1;
  for (int i = 7; i < int(v.size()); ++i) {
    double s = 0;
    for (int j = i - 7; j <= i; ++j) s += v[j];
    if (std::fabs(s / 8 - limit) > tol * limit) last_bad = i;
  }
  if (last_bad == int(v.size()) - 1) return -1;
  return last_bad + 1;
}

double mean_from(const std::vector<double>& v, int from) {
  double s = 0;
  for (int i = from; i < int(v.size()); ++i) s += v[i];
  return s / std::max(1, int(v.size()) - from);
}

bool report_settle(Bench& b, const char* what, const std::vector<double>& v, double limit) {
  const int t = settle_time(v, limit, 0.02);
  const double mean = mean_from(v, 200);
  std::printf("  %s: limit %.0f, settled after %d intervals, mean after 200 %.0f (%.2f%%)\n", what, limit,
              t, mean, 100.0 * (mean - limit) / limit);
  char msg[160];
  std::snprintf(msg, sizeof msg, "%s: settling %d intervals", what, t);
  bool ok = b.check(t >= 0 && t <= 200, msg);
  std::snprintf(msg, sizeof msg, "%s: mean %.0f off limit %.0f by more than 2%%", what, mean, limit);
  ok &= b.check(std::fabs(mean - limit) <= 0.02 * limit, msg);
  return ok;
}

// RANDOM
void random_cfg(Bench& b) {
  LimitCfg& c = b.cfg;
  auto r = [&](uint32_t lo, uint32_t hi) { return b.rand(lo, hi); };
  auto gain = [&]() { return r(0, 3) == 0 ? r(0, 65535) : r(0, 1024); };
  c.en_block = r(0, 15) != 0;
  c.en_limit = r(0, 7) != 0;
  c.en_alloc = r(0, 7) != 0;
  c.sust_limit = r(0, 3) == 0 ? r(0, 16777215) : r(0, 600000);
  c.burst_limit = r(0, 3) == 0 ? r(0, 16777215) : r(0, 700000);
  c.sust_shift = r(0, 20);
  c.burst_shift = r(0, 12);
  c.sust_kp = gain();
  c.sust_ki = gain();
  c.trim_ki = gain();
  c.trim_range = r(0, 1) ? r(0, 16777215) : r(0, 20000);
  c.burst_kp = gain();
  c.burst_ki = gain();
  for (auto& x : c.curr_limit) x = r(0, 65535);
  c.curr_kp = gain();
  c.curr_ki = gain();
  for (auto& x : c.temp_limit) x = r(0, 1023);
  c.therm_kp = gain();
  c.therm_ki = gain();
  c.aw_margin = r(0, 3) == 0 ? r(0, 65535) : r(0, 64);
  c.pkg_max = r(0, 3) == 0 ? r(0, 65535) : r(0, uint32_t(b.cores() * 255));
  for (auto& x : c.core_max) x = r(0, 255);
  for (auto& x : c.request) x = r(0, 255);
  c.failsafe_ratio = r(0, 255);
  for (auto& x : c.weight) x = r(0, 255);
  for (auto& x : c.floor) x = r(0, 3) == 0 ? r(0, 255) : r(0, 60);
}

void random_inputs(Bench& b) {
  auto r = [&](uint32_t lo, uint32_t hi) { return b.rand(lo, hi); };
  b.in.pkg_power = r(0, 3) == 0 ? r(0, 16777215) : r(0, 600000);
  for (auto& x : b.in.rail_curr) x = r(0, 65535);
  for (int i = 0; i < b.rails(); ++i) b.in.tel_stale[i] = r(0, 15) == 0;
  for (auto& x : b.in.temp) x = r(0, 3) == 0 ? r(0, 16383) : r(4000, 14000);
  b.limit_direct = r(0, 3) == 0;
  b.alloc_direct = r(0, 3) == 0;
  b.direct_budget = r(0, 1) ? r(0, 65535) : r(0, uint32_t(b.cores() * 255));
  for (auto& x : b.direct_cap) x = r(0, 255);
  for (auto& x : b.direct_target) x = r(0, 255);
  b.direct_target_sum = r(0, 65535);
}

bool test_random(Bench& b) {
  tuned_cfg(b);
  b.reset();

  // Tracking window above the range with the state resting on the range
  // limit: the update counts as unclamped, so the trim integrates.
  b.cfg.pkg_max = 100;
  b.cfg.aw_margin = 0;
  b.cfg.sust_kp = 0;
  b.cfg.sust_ki = 0;
  b.cfg.trim_ki = 1000;
  b.cfg.trim_range = 1000000;
  b.limit_direct = true;
  b.direct_target_sum = 1000;
  b.in.pkg_power = b.cfg.sust_limit / 2;
  for (int i = 0; i < 6; ++i) {
    b.run_interval();
    check_timing(b);
  }
  b.check(b.limit_pub.trim > 0, "trim held although the sustained update was unclamped");
  for (int i = 0; i < 800; ++i) {
    if (i % 40 == 0 || b.rand(0, 15) == 0) random_cfg(b);
    random_inputs(b);
    b.run_interval(b.rand(0, 15) == 0);
    check_timing(b);
  }

  // Resets in the middle of both passes, then with a tick in the first cycle
  // after the reset ends
  for (int cut : {5, 12, 60}) {
    random_inputs(b);
    b.run_partial(cut);
    b.reset(cut == 60 ? 0 : 2);
    for (int i = 0; i < 20; ++i) {
      random_inputs(b);
      b.run_interval();
      check_timing(b);
    }
  }
  return b.verdict("limit_random");
}

// EARLY TICKS
// A tick in every cycle of the limit pass and one past it, each followed by
// normal passes, with random configurations that keep the loops enabled.
bool test_early(Bench& b) {
  tuned_cfg(b);
  b.reset();
  for (int i = 0; i < 20; ++i) {
    random_inputs(b);
    b.run_interval();
    check_timing(b);
  }
  const int last = b.limit_busy_cycles(true);
  for (int early = 1; early <= last + 1; ++early) {
    for (int round = 0; round < 3; ++round) {
      if (b.rand(0, 3) == 0) {
        random_cfg(b);
        b.cfg.en_block = true;
        b.cfg.en_limit = true;
      }
      random_inputs(b);
      b.run_interval(b.rand(0, 7) == 0, early);
      for (int i = 0; i < 2; ++i) {
        random_inputs(b);
        b.run_interval();
        check_timing(b);
      }
    }
  }
  std::printf("  %ld early ticks, %ld limit and %ld allocator overruns\n", b.early_ticks,
              b.limit_overruns, b.alloc_overruns);
  b.check(b.limit_overruns >= 3 * last, "an early tick missed the limit pass");
  return b.verdict("limit_early");
}

// CAPPING
bool test_capping(Bench& b) {
  tuned_cfg(b);
  b.reset();
  Plant p(b);
  const double l0 = b.cfg.sust_limit;
  double peak = 0;
  run_closed(b, p, 300);
  std::vector<double> v;

  b.cfg.sust_limit = uint32_t(0.9 * l0);
  v = run_closed(b, p, 400, &peak);
  report_settle(b, "step down 10%", v, b.cfg.sust_limit);
  for (double x : v) b.check(x <= 1.2 * l0, "power above the burst limit after a step down");

  b.cfg.sust_limit = uint32_t(l0);
  v = run_closed(b, p, 400, &peak);
  report_settle(b, "step up 10%", v, b.cfg.sust_limit);

  // Workload from light to heavy
  b.cfg.request.assign(b.cores(), 60);
  run_closed(b, p, 200);
  b.cfg.request.assign(b.cores(), 255);
  v = run_closed(b, p, 400, &peak);
  report_settle(b, "light to heavy", v, b.cfg.sust_limit);

  // Activity step at fixed requests, from a fifth of the limit to twice it
  const double request_codes = b.cores() * 164.0;
  b.cfg.request.assign(b.cores(), 164);
  p.set_energy(0.24 * l0 / request_codes);
  run_closed(b, p, 300);
  p.set_energy(2.03 * l0 / request_codes);
  v = run_closed(b, p, 400, &peak);
  report_settle(b, "idle to vector activity", v, b.cfg.sust_limit);

  std::printf("  burst window peak %.0f, burst limit %u\n", peak, b.cfg.burst_limit);
  b.check(peak <= 1.05 * b.cfg.burst_limit, "burst window above 105% of the burst limit");
  return b.verdict("limit_capping");
}

// BURST LIMIT BINDING
// Runs n intervals and raises peak to the highest burst window seen from the
// interval at which the window is first at or under the burst limit.
std::vector<double> run_burst(Bench& b, Plant& p, int n, double& peak) {
  bool down = p.burst() <= b.cfg.burst_limit;
  std::vector<double> out;
  for (int i = 0; i < n; ++i) {
    p.update();
    b.run_interval();
    check_timing(b);
    out.push_back(p.power());
    down |= p.burst() <= b.cfg.burst_limit;
    if (down) peak = std::max(peak, p.burst());
  }
  return out;
}

bool test_burst(Bench& b) {
  tuned_cfg(b);
  const double full = full_power(b);
  b.cfg.sust_limit = uint32_t(1.2 * full);
  b.cfg.trim_range = b.cfg.sust_limit / 50;
  b.cfg.burst_limit = uint32_t(0.5 * full);
  b.reset();
  Plant p(b);
  const double b0 = b.cfg.burst_limit;

  b.cfg.request.assign(b.cores(), 60);
  double light_peak = 0;
  run_burst(b, p, 300, light_peak);
  b.check(p.burst() < 0.6 * b0, "light workload window not below the burst limit");

  struct Step {
    const char* name;
    double limit;
    uint32_t request;
  };
  const Step steps[] = {
      {"light to heavy", b0, 255},
      {"burst limit down 10%", 0.9 * b0, 255},
      {"burst limit up 10%", b0, 255},
  };
  for (const Step& s : steps) {
    b.cfg.burst_limit = uint32_t(s.limit);
    b.cfg.request.assign(b.cores(), s.request);
    double step_peak = 0;
    const std::vector<double> v = run_burst(b, p, 400, step_peak);
    report_settle(b, s.name, v, b.cfg.burst_limit);
    std::printf("  %s: burst window peak %.3f of the burst limit\n", s.name,
                step_peak / b.cfg.burst_limit);
    char msg[160];
    std::snprintf(msg, sizeof msg, "%s: burst window peak %.3f of the burst limit", s.name,
                  step_peak / b.cfg.burst_limit);
    b.check(step_peak < 1.05 * b.cfg.burst_limit, msg);
  }
  return b.verdict("limit_burst");
}

// FLOORS ABOVE THE LIMIT
bool test_floor(Bench& b) {
  tuned_cfg(b);
  b.cfg.floor.assign(b.cores(), 100);
  b.reset();
  Plant p(b);
  const double floor_power = b.cores() * 100 * kNjPerCode;
  b.cfg.sust_limit = uint32_t(0.5 * floor_power);
  b.cfg.burst_limit = uint32_t(1.2 * 0.8 * full_power(b));
  const uint32_t m_pkg = std::min<uint32_t>(b.cfg.aw_margin * b.cores(), 65535);
  for (int i = 0; i < 300; ++i) {
    p.update();
    b.run_interval();
    check_timing(b);
    if (i >= 100) {
      b.check(b.rtl_infeasible(), "allocation not flagged infeasible below the floors");
      b.check(b.limit_pub.sust_budget + m_pkg + 1 >= b.alloc_pub.sum,
              "sustained loop wound down below its tracking window");
    }
  }
  b.cfg.sust_limit = uint32_t(0.8 * full_power(b));
  std::vector<double> v = run_closed(b, p, 400);
  report_settle(b, "limit raised above the floors", v, b.cfg.sust_limit);
  return b.verdict("limit_floor");
}

// BUMPLESS CHANGE
bool test_bumpless(Bench& b) {
  tuned_cfg(b);
  b.reset();
  Plant p(b);
  run_closed(b, p, 300);

  // The budget may move by the integral step and the measurement step only
  auto step_bound = [&](const char* what) {
    const int base = int(b.limit_pub.budget);
    const double prev_power = b.in.pkg_power;
    p.update();
    const double power = b.in.pkg_power;
    b.run_interval();
    check_timing(b);
    const double e = std::clamp(double(b.cfg.sust_limit) + double(b.limit_pub.trim) - power,
                                -8388608.0, 8388607.0);
    const double dm = std::clamp(power - prev_power, -8388608.0, 8388607.0);
    const int bound =
        int(std::ceil((b.cfg.sust_ki * std::fabs(e) + b.cfg.sust_kp * std::fabs(dm)) / 65536.0)) + 1;
    const int step = std::abs(int(b.limit_pub.budget) - base);
    std::printf("  %s: budget step %d, integral and measurement bound %d\n", what, step, bound);
    char msg[120];
    std::snprintf(msg, sizeof msg, "%s: budget stepped by more than its integral and measurement terms",
                  what);
    b.check(step <= bound, msg);
  };

  b.cfg.sust_kp *= 4;
  b.cfg.sust_ki *= 2;
  step_bound("gain change");
  run_closed(b, p, 200);

  b.cfg.sust_limit = uint32_t(1.05 * b.cfg.sust_limit);
  step_bound("limit change +5%");
  std::vector<double> v = run_closed(b, p, 300);
  report_settle(b, "after limit change", v, b.cfg.sust_limit);
  return b.verdict("limit_bumpless");
}

// STALE TELEMETRY AND CURRENT LOOPS
bool test_stale(Bench& b) {
  tuned_cfg(b);
  const int cpr = b.cores() / b.rails();
  const double curr_limit = 0.7 * curr_per_code(b) * 255 * cpr;
  b.cfg.curr_limit.assign(b.rails(), uint32_t(curr_limit));
  b.cfg.sust_limit = full_power(b);
  b.cfg.burst_limit = full_power(b);
  b.reset();
  Plant p(b);
  std::vector<std::vector<double>> curr(b.rails());
  for (int i = 0; i < 300; ++i) {
    run_closed(b, p, 1);
    for (int r = 0; r < b.rails(); ++r) curr[r].push_back(p.curr(r));
  }
  for (int r = 0; r < b.rails(); ++r) report_settle(b, "rail current", curr[r], curr_limit);

  b.in.tel_stale[0] = true;
  for (int i = 0; i < 60; ++i) {
    p.update();
    b.in.tel_stale[0] = true;
    b.run_interval();
    check_timing(b);
    b.check(b.limit_pub.rail_ceil[0] == b.cfg.failsafe_ratio, "stale rail ceiling is not the fail-safe ratio");
    // Targets follow the ceiling one tick later
    for (int c = 0; c < cpr && i > 0; ++c)
      b.check(b.rtl_target(c) <= b.cfg.failsafe_ratio, "core of a stale rail above the fail-safe ratio");
  }
  b.in.tel_stale[0] = false;
  uint32_t high = 0;
  for (int c = 0; c < cpr; ++c) high = std::max(high, b.alloc_pub.target[c]);
  run_closed(b, p, 1);
  std::printf("  telemetry back: rail 0 ceiling %u from fail-safe %u\n", b.limit_pub.rail_ceil[0],
              b.cfg.failsafe_ratio);
  b.check(b.limit_pub.rail_ceil[0] <= std::max(b.cfg.failsafe_ratio, high + b.cfg.aw_margin),
          "rail ceiling kicked when telemetry returned");
  std::vector<double> v;
  for (int i = 0; i < 300; ++i) {
    run_closed(b, p, 1);
    v.push_back(p.curr(0));
  }
  report_settle(b, "rail 0 current after recovery", v, curr_limit);
  return b.verdict("limit_stale");
}

// CURRENT LOOP DEAD BAND AND CHASE
// Rail samples are driven directly and the targets held, so only the rules of
// the current loop move the ceiling. With kp at 0 and ki at 4096 a pass moves
// the ceiling by e / 16 codes, and the tracking window spans the whole range.
// A loop that saw an error past 1/4 of the limit integrates half its distance to
// the lower band edge until it is inside the band, so one below the edge it
// holds, and it rises there again once the approach has ended.
bool test_current(Bench& b) {
  tuned_cfg(b);
  constexpr uint32_t kSetpoint = 6400;
  constexpr uint32_t kBelow = kSetpoint / 64;  // dead band below the limit
  constexpr uint32_t kAbove = kSetpoint / 128;  // and above it
  constexpr uint32_t kSettle = kSetpoint / 256;
  constexpr uint32_t kRise = kSetpoint / 8;  // rise bound
  constexpr uint32_t kFar = kSetpoint / 4;  // approach threshold
  b.cfg.curr_limit.assign(b.rails(), kSetpoint);
  b.cfg.curr_kp = 0;
  b.cfg.curr_ki = 4096;
  b.cfg.aw_margin = 255;
  b.cfg.sust_limit = full_power(b);
  b.cfg.burst_limit = full_power(b);
  b.limit_direct = true;
  b.direct_target.assign(b.cores(), 128);
  b.direct_target_sum = 128 * b.cores();
  b.in.pkg_power = full_power(b) / 2;
  b.reset();

  // Each step drives every rail with one sample for a number of passes and
  // says how the ceiling of every pass must move against the pass before.
  enum Move { kHolds, kFalls, kRises };
  struct Step {
    const char* what;
    uint32_t sample;
    int passes;
    Move move;
  };
  const Step steps[] = {
      {"above the band, older samples lower", kSetpoint + 3 * kBelow, 2, kHolds},
      {"above the band", kSetpoint + 3 * kBelow, 3, kFalls},
      {"inside the band while chasing down", kSetpoint + 3 * kAbove / 4, 4, kFalls},
      {"inside the settle margin", kSetpoint + kSettle / 2, 3, kHolds},
      {"inside the band from inside", kSetpoint + 3 * kAbove / 4, 3, kHolds},
      {"on the upper edge, older samples lower", kSetpoint + kAbove, 2, kHolds},
      {"on the upper edge", kSetpoint + kAbove, 1, kFalls},
      {"below the band", kSetpoint - 3 * kBelow / 2, 2, kRises},
      {"inside the band, older samples lower", kSetpoint - kBelow / 2, 2, kRises},
      {"inside the band below the limit", kSetpoint - kBelow / 2, 3, kHolds},
      {"at the setpoint", kSetpoint, 3, kHolds},
      {"jump over two samples", kSetpoint + 10 * kBelow, 2, kHolds},
      {"back at the setpoint", kSetpoint, 3, kHolds},
      {"jump held for three samples, first two", kSetpoint + 10 * kBelow, 2, kHolds},
      {"jump held for three samples, third", kSetpoint + 10 * kBelow, 1, kFalls},
      {"jump held on", kSetpoint + 10 * kBelow, 2, kFalls},
      {"past a quarter of the limit, approach starts", kSetpoint - kFar - 1, 1, kRises},
      {"one below the band edge, older samples lower", kSetpoint - kBelow - 1, 2, kRises},
      {"one below the band edge while approaching", kSetpoint - kBelow - 1, 2, kHolds},
      {"on the lower band edge while approaching", kSetpoint - kBelow, 2, kHolds},
      {"inside the band, approach ends", kSetpoint - kBelow / 2, 3, kHolds},
      {"one below the band edge, no approach", kSetpoint - kBelow - 1, 1, kRises},
      {"past the rise bound, below a quarter, no approach", kSetpoint - kRise - 1, 1, kRises},
  };
  std::vector<uint32_t> ceiling(b.rails());
  b.in.rail_curr.assign(b.rails(), kSetpoint);
  for (int i = 0; i < 3; ++i) b.run_interval();
  for (int r = 0; r < b.rails(); ++r) ceiling[r] = b.limit_pub.rail_ceil[r];
  for (const Step& step : steps) {
    for (int n = 0; n < step.passes; ++n) {
      b.in.rail_curr.assign(b.rails(), step.sample);
      b.run_interval();
      check_timing(b);
      for (int r = 0; r < b.rails(); ++r) {
        const uint32_t now = b.limit_pub.rail_ceil[r];
        const bool ok = step.move == kHolds ? now == ceiling[r]
                        : step.move == kFalls ? now < ceiling[r]
                                              : now > ceiling[r];
        char text[160];
        std::snprintf(text, sizeof(text), "%s, pass %d: rail %d ceiling %u after %u", step.what, n + 1, r,
                      now, ceiling[r]);
        b.check(ok, text);
        ceiling[r] = now;
      }
    }
    std::printf("  %-42s rail 0 ceiling %u\n", step.what, ceiling[0]);
  }
  return b.verdict("limit_current");
}

// THERMAL LOOPS
bool test_thermal(Bench& b) {
  tuned_cfg(b);
  b.cfg.sust_limit = full_power(b);
  b.cfg.burst_limit = full_power(b);
  const uint32_t limit_code = 680;  // 85 C
  b.cfg.temp_limit.assign(b.cores(), limit_code);
  b.reset();
  Plant p(b);
  std::vector<std::vector<double>> temps(b.cores());
  for (int i = 0; i < 600; ++i) {
    run_closed(b, p, 1);
    for (int c = 0; c < b.cores(); ++c) temps[c].push_back(p.temp(c));
  }
  const double limit = limit_code * 16.0;
  int bound_cores = 0;
  for (int c = 0; c < b.cores(); ++c) {
    const double peak = *std::max_element(temps[c].begin() + 300, temps[c].end());
    b.check(peak <= limit + 128, "core temperature above its limit by more than 1 C after settling");
    if (b.alloc_pub.target[c] < 255) {
      ++bound_cores;
      const double mean = mean_from(temps[c], 400);
      b.check(mean >= limit - 3 * 128, "thermally bound core held more than 3 C below its limit");
    }
  }
  std::printf("  %d of %d cores held by their thermal loop\n", bound_cores, b.cores());
  b.check(bound_cores > 0, "no core reached its thermal limit");
  return b.verdict("limit_thermal");
}

// REGULATOR ALERT
// The reloaded ceiling of a rail from the ratios acknowledged at the trip
uint32_t reloaded_ceiling(const std::vector<uint32_t>& acked, uint32_t step, uint32_t lo) {
  uint32_t high = 0;
  for (uint32_t a : acked) high = std::max(high, a);
  return std::max(high > step ? high - step : 0u, lo);
}

void set_alert(Bench& b, bool reload, bool freeze, const std::vector<uint32_t>& ceiling) {
  b.in.reload.assign(b.rails(), reload);
  b.in.freeze.assign(b.rails(), freeze);
  b.in.ceiling = ceiling;
}

// One corner of margin and step. Rail samples are driven and the targets
// follow the published caps, as the allocator would give them under a trip.
// Phases: reload, frozen passes with throttled and with high telemetry, a
// second reload, a reload on a stale rail, and the release.
void alert_corner(Bench& b, uint32_t margin, uint32_t step) {
  constexpr uint32_t kSetpoint = 6400;
  constexpr uint32_t kLo = 12;
  tuned_cfg(b);
  const int cpr = b.cores() / b.rails();
  b.cfg.curr_limit.assign(b.rails(), kSetpoint);
  b.cfg.curr_kp = 64;
  b.cfg.curr_ki = 4096;
  b.cfg.aw_margin = margin;
  b.cfg.sust_limit = full_power(b);
  b.cfg.burst_limit = full_power(b);
  b.limit_direct = true;
  std::vector<uint32_t> base(b.cores());
  for (int c = 0; c < b.cores(); ++c) base[c] = 100 + 4 * (c % cpr);
  b.direct_target = base;
  b.direct_target_sum = AllocModel::total(base);
  b.in.pkg_power = full_power(b) / 2;
  set_alert(b, false, false, std::vector<uint32_t>(b.rails(), 0));
  b.reset();

  char text[200];
  const long errors_before = b.errors;
  std::vector<uint32_t> ceiling(b.rails()), before(b.rails());
  auto pass = [&](uint32_t sample) {
    for (int c = 0; c < b.cores(); ++c) b.direct_target[c] = std::min(base[c], b.limit_pub.cap[c]);
    b.direct_target_sum = AllocModel::total(b.direct_target);
    before = b.limit_pub.rail_ceil;
    b.in.rail_curr.assign(b.rails(), sample);
    b.run_interval();
    check_timing(b);
  };
  auto check_each = [&](const char* what, const std::function<bool(int, uint32_t, uint32_t)>& ok) {
    for (int r = 0; r < b.rails(); ++r) {
      const uint32_t now = b.limit_pub.rail_ceil[r];
      std::snprintf(text, sizeof text, "margin %u step %u, %s: rail %d ceiling %u after %u", margin, step,
                    what, r, now, before[r]);
      b.check(ok(r, now, before[r]), text);
    }
  };
  auto acked_of = [&](int r, int less) {
    std::vector<uint32_t> a;
    for (int c = r * cpr; c < (r + 1) * cpr; ++c) a.push_back(b.direct_target[c] > uint32_t(less) ? b.direct_target[c] - less : 0);
    return a;
  };

  // Resting in the band, one margin above the targets at most
  for (int i = 0; i < 4; ++i) pass(kSetpoint);

  // Trip: the ceiling becomes the lower of R and what it was
  for (int r = 0; r < b.rails(); ++r) ceiling[r] = reloaded_ceiling(acked_of(r, 0), step, kLo);
  set_alert(b, true, true, ceiling);
  pass(kSetpoint);
  check_each("reload", [&](int r, uint32_t now, uint32_t old) { return now == std::min(old, ceiling[r]); });
  const std::vector<uint32_t> reloaded = b.limit_pub.rail_ceil;

  // Throttled telemetry: the update wants to rise, and only a state above
  // the band's upper edge R + M moves, down to that edge
  auto held = [&](int r, uint32_t now, uint32_t old) {
    return now == std::min<uint32_t>(old, ceiling[r] + margin);
  };
  set_alert(b, false, true, ceiling);
  for (int i = 0; i < 3; ++i) {
    pass(kSetpoint / 2);
    check_each("frozen, low telemetry", held);
  }

  // High telemetry: the band is centred on R, so the ceiling falls to R - M
  // at most, and the targets play no part. The lowest of three samples
  // sees the rise in the third pass.
  for (int i = 0; i < 5; ++i) {
    pass(kSetpoint + kSetpoint / 4);
    check_each("frozen, high telemetry", [](int, uint32_t now, uint32_t old) { return now <= old; });
  }
  check_each("frozen, band", [&](int r, uint32_t now, uint32_t) {
    const int64_t edge = std::max<int64_t>(int64_t(ceiling[r]) - margin, 0);
    return now == uint32_t(std::min<int64_t>(reloaded[r], edge));
  });

  // A second trip during the freeze reloads from the ratios acknowledged then
  for (int r = 0; r < b.rails(); ++r) ceiling[r] = reloaded_ceiling(acked_of(r, 10), step, kLo);
  set_alert(b, true, true, ceiling);
  pass(kSetpoint);
  check_each("second reload", [&](int r, uint32_t now, uint32_t old) { return now == std::min(old, ceiling[r]); });

  // A trip whose R lies above the ceiling leaves it where it is
  std::vector<uint32_t> above(b.rails());
  for (int r = 0; r < b.rails(); ++r) above[r] = std::min<uint32_t>(b.limit_pub.rail_ceil[r] + 20, 255);
  set_alert(b, true, true, above);
  pass(kSetpoint + kSetpoint / 4);
  check_each("reload above the ceiling", [](int, uint32_t now, uint32_t old) { return now == old; });

  // A reload on a stale rail gives the fail-safe ceiling
  set_alert(b, true, true, ceiling);
  b.in.tel_stale[0] = true;
  pass(kSetpoint);
  b.in.tel_stale[0] = false;
  check_each("reload, rail 0 stale", [&](int r, uint32_t now, uint32_t old) {
    return r == 0 ? now == b.cfg.failsafe_ratio : now == std::min(old, ceiling[r]);
  });

  // Freeze held with the telemetry at zero, then released under the rise bound
  set_alert(b, false, true, ceiling);
  for (int i = 0; i < 3; ++i) {
    pass(0);
    check_each("frozen, no current", held);
  }
  set_alert(b, false, false, ceiling);
  const uint32_t rise = (b.cfg.curr_ki * (kSetpoint / 8) + 65535) / 65536;
  const std::vector<uint32_t> frozen = b.limit_pub.rail_ceil;
  for (int i = 0; i < 12; ++i) {
    pass(0);
    check_each("release", [&](int, uint32_t now, uint32_t old) { return now <= old + rise; });
  }
  if (margin > 0) {
    check_each("release climbs", [&](int r, uint32_t now, uint32_t) { return now > frozen[r]; });
  }
  std::printf("  margin %5u step %3u: rail 0 reloaded %3u, released %3u -> %3u, %s\n", margin, step,
              reloaded[0], frozen[0], b.limit_pub.rail_ceil[0],
              b.errors == errors_before ? "ok" : "errors");
}

bool test_alert(Bench& b) {
  for (uint32_t margin : {0u, 4u, 65535u}) {
    for (uint32_t step : {0u, 8u, 255u}) alert_corner(b, margin, step);
  }
  return b.verdict("limit_alert");
}

// Random configurations and inputs with a random alert record, every
// published value exact
bool test_alert_random(Bench& b) {
  tuned_cfg(b);
  b.reset();
  for (int i = 0; i < 800; ++i) {
    if (i % 40 == 0 || b.rand(0, 15) == 0) random_cfg(b);
    random_inputs(b);
    const uint32_t style = b.rand(0, 3);
    for (int r = 0; r < b.rails(); ++r) {
      b.in.reload[r] = b.rand(0, 5) == 0;
      b.in.freeze[r] = style != 0 && b.rand(0, 2) != 0;
      b.in.ceiling[r] = b.rand(0, 3) == 0 ? b.rand(0, 255) : b.limit_pub.rail_ceil[r] - std::min<uint32_t>(b.limit_pub.rail_ceil[r], b.rand(0, 16));
    }
    for (auto& x : b.alert_cap) x = b.rand(0, 2) == 0 ? b.rand(0, 255) : 255;
    b.run_interval(b.rand(0, 15) == 0);
    check_timing(b);
  }
  for (int cut : {7, 30}) {
    random_inputs(b);
    b.run_partial(cut);
    b.reset(2);
    for (int i = 0; i < 20; ++i) {
      random_inputs(b);
      for (int r = 0; r < b.rails(); ++r) {
        b.in.reload[r] = b.rand(0, 3) == 0;
        b.in.freeze[r] = b.rand(0, 1) == 0;
        b.in.ceiling[r] = b.rand(0, 255);
      }
      b.run_interval();
      check_timing(b);
    }
  }
  return b.verdict("limit_alert_random");
}

}  // namespace

bool run_limit_test(const std::string& name, Bench& bench) {
  if (name == "limit_random") return test_random(bench);
  if (name == "limit_capping") return test_capping(bench);
  if (name == "limit_burst") return test_burst(bench);
  if (name == "limit_floor") return test_floor(bench);
  if (name == "limit_bumpless") return test_bumpless(bench);
  if (name == "limit_stale") return test_stale(bench);
  if (name == "limit_current") return test_current(bench);
  if (name == "limit_thermal") return test_thermal(bench);
  if (name == "limit_early") return test_early(bench);
  if (name == "limit_alert") return test_alert(bench);
  if (name == "limit_alert_random") return test_alert_random(bench);
  std::printf("FAIL: unknown test %s\n", name.c_str());
  return false;
}

}  // namespace loops
