#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "../limit/loops_bench.h"

namespace loops {

namespace {

struct Case {
  const char* name;
  uint32_t budget;
  std::vector<uint32_t> cap, weight, floor;
  bool enabled = true;
  std::vector<uint32_t> alert = {};  // alert cap, all ones when empty
};

// Properties of a published allocation that follow from the specification alone.
void check_properties(Bench& b, const Case& k) {
  const int n = b.cores();
  std::vector<uint32_t> lo(n), hi(n), t(n);
  uint32_t sum_lo = 0, sum_hi = 0, sum = 0;
  for (int c = 0; c < n; ++c) {
    hi[c] = k.alert.empty() ? k.cap[c] : std::min(k.cap[c], k.alert[c]);
    lo[c] = std::min(k.floor[c], hi[c]);
    t[c] = b.rtl_target(c);
    sum_lo += lo[c];
    sum_hi += hi[c];
    sum += t[c];
  }
  b.check(b.rtl_sum() == sum, "published sum is not the sum of the targets");
  for (int c = 0; c < n && !k.alert.empty(); ++c) b.check(t[c] <= k.alert[c], "target above the alert cap");
  if (!k.enabled) {
    for (int c = 0; c < n; ++c) b.check(t[c] == hi[c], "disabled allocator did not pass the cap through");
    return;
  }
  for (int c = 0; c < n; ++c) b.check(t[c] >= lo[c] && t[c] <= hi[c], "target outside [lo, hi]");
  b.check(b.rtl_infeasible() == (sum_lo > k.budget), "infeasible flag wrong");
  if (!b.rtl_infeasible()) b.check(sum <= k.budget, "sum above the budget");
  if (sum_hi <= k.budget) {
    b.check(sum == sum_hi, "caps fit but not every core got its cap");
    return;
  }
  if (sum_lo > k.budget) return;
  // Bisection case: the level is the largest whose sum fits
  AllocModel m(n);
  const uint32_t level = b.alloc_pub.level;
  b.check(AllocModel::total(m.shares(level, k.weight, lo, hi)) <= k.budget, "level does not fit the budget");
  if (level < 0xffff)
    b.check(AllocModel::total(m.shares(level + 1, k.weight, lo, hi)) > k.budget, "a higher level also fits");
  for (int c = 0; c < n; ++c) {
    if (t[c] > lo[c] && t[c] < hi[c])
      b.check(t[c] == ((k.weight[c] * level) >> 8), "core between its bounds is off the level");
  }
}

void drive_case(Bench& b, const Case& k) {
  b.alert_cap = k.alert.empty() ? std::vector<uint32_t>(b.cores(), 255) : k.alert;
  b.alloc_direct = true;
  b.direct_budget = k.budget;
  b.direct_cap = k.cap;
  b.cfg.weight = k.weight;
  b.cfg.floor = k.floor;
  b.cfg.en_alloc = k.enabled;
  b.run_interval();
  check_properties(b, k);
}

void run_case(Bench& b, const Case& k) {
  const long before = b.errors;
  drive_case(b, k);
  std::printf("  %-28s budget %5u -> level %5u sum %5u infeasible %d busy %d\n", k.name, k.budget,
              b.alloc_pub.level, b.alloc_pub.sum, int(b.alloc_pub.infeasible), b.last_timing.alloc_busy);
  if (b.errors != before) std::printf("  case %s failed\n", k.name);
}

std::vector<uint32_t> fill(int n, uint32_t v) { return std::vector<uint32_t>(n, v); }

bool test_directed(Bench& b) {
  const int n = b.cores();
  b.cfg.en_limit = true;
  b.reset();
  std::vector<Case> cases;

  // Budget below the floor sum
  cases.push_back({"below floor sum", uint32_t(20 * n - 1), fill(n, 200), fill(n, 100), fill(n, 20)});
  // Floors above their caps: lo takes the cap
  {
    Case k{"floors above caps", uint32_t(60 * n), fill(n, 200), fill(n, 100), fill(n, 80)};
    for (int c = 0; c < n; c += 2) k.cap[c] = 30;
    cases.push_back(k);
    Case k2 = k;
    k2.name = "floors above caps, tight";
    uint32_t lo_sum = 0;
    for (int c = 0; c < n; ++c) lo_sum += std::min(k.floor[c], k.cap[c]);
    k2.budget = lo_sum;
    cases.push_back(k2);
  }
  // Caps that fit exactly and one short
  {
    Case k{"caps fit exactly", 0, fill(n, 0), fill(n, 64), fill(n, 10)};
    uint32_t s = 0;
    for (int c = 0; c < n; ++c) {
      k.cap[c] = 50 + (c * 37) % 200;
      s += k.cap[c];
    }
    k.budget = s;
    cases.push_back(k);
    k.name = "caps one code short";
    k.budget = s - 1;
    cases.push_back(k);
  }
  // Equal weights and bounds give equal targets
  cases.push_back({"equal weights", uint32_t(100 * n + 3), fill(n, 255), fill(n, 128), fill(n, 10)});
  // Zero weights stay at their floors
  {
    Case k{"zero weights", uint32_t(120 * n), fill(n, 250), fill(n, 200), fill(n, 15)};
    for (int c = 0; c < n; c += 3) k.weight[c] = 0;
    cases.push_back(k);
    Case k2{"all weights zero", uint32_t(100 * n), fill(n, 250), fill(n, 0), fill(n, 15)};
    cases.push_back(k2);
  }
  // Budget exactly at the sum of a level
  {
    Case k{"budget at a level boundary", 0, fill(n, 240), fill(n, 0), fill(n, 5)};
    for (int c = 0; c < n; ++c) k.weight[c] = 1 + (c * 53) % 255;
    AllocModel m(n);
    std::vector<uint32_t> lo(n), hi = k.cap;
    for (int c = 0; c < n; ++c) lo[c] = std::min(k.floor[c], hi[c]);
    k.budget = AllocModel::total(m.shares(300, k.weight, lo, hi));
    cases.push_back(k);
    k.name = "one below a level boundary";
    k.budget -= 1;
    cases.push_back(k);
  }
  // Degenerate budgets and caps
  cases.push_back({"zero budget, zero floors", 0, fill(n, 100), fill(n, 100), fill(n, 0)});
  cases.push_back({"zero caps", 1000, fill(n, 0), fill(n, 100), fill(n, 50)});
  cases.push_back({"full weights, large budget", 65535, fill(n, 255), fill(n, 255), fill(n, 255)});
  cases.push_back({"full weights, mid budget", uint32_t(150 * n), fill(n, 255), fill(n, 255), fill(n, 0)});
  cases.push_back({"weight one", uint32_t(100 * n), fill(n, 255), fill(n, 1), fill(n, 0)});
  // Disabled allocator passes the caps through, over the budget
  {
    Case k{"disabled", 10, fill(n, 0), fill(n, 100), fill(n, 50)};
    for (int c = 0; c < n; ++c) k.cap[c] = (c * 29) % 256;
    k.enabled = false;
    cases.push_back(k);
  }

  for (const Case& k : cases) run_case(b, k);

  b.cfg.en_alloc = true;
  return b.verdict("alloc_directed");
}

bool test_random(Bench& b) {
  const int n = b.cores();
  b.reset();
  for (int i = 0; i < 400; ++i) {
    Case k{"random", 0, fill(n, 0), fill(n, 0), fill(n, 0)};
    const uint32_t style = b.rand(0, 3);
    for (int c = 0; c < n; ++c) {
      k.cap[c] = style == 0 ? b.rand(0, 255) : b.rand(100, 255);
      k.weight[c] = style == 1 ? 128 : (b.rand(0, 7) == 0 ? 0 : b.rand(0, 255));
      k.floor[c] = style == 2 ? b.rand(0, 255) : b.rand(0, 60);
    }
    uint32_t s_lo = 0, s_hi = 0;
    for (int c = 0; c < n; ++c) {
      s_lo += std::min(k.floor[c], k.cap[c]);
      s_hi += k.cap[c];
    }
    const uint32_t pick = b.rand(0, 9);
    if (pick == 0) k.budget = b.rand(0, 65535);
    else if (pick == 1) k.budget = s_lo ? s_lo - 1 : 0;
    else if (pick == 2) k.budget = s_hi;
    else k.budget = b.rand(s_lo, std::max(s_lo, s_hi));
    k.enabled = b.rand(0, 15) != 0;
    b.alloc_direct = true;
    b.direct_budget = k.budget;
    b.direct_cap = k.cap;
    b.cfg.weight = k.weight;
    b.cfg.floor = k.floor;
    b.cfg.en_alloc = k.enabled;
    b.run_interval();
    check_properties(b, k);
    const int groups = (n + 7) / 8;
    int expect;
    if (!k.enabled) expect = groups + 6;
    else if (s_lo > k.budget || s_hi <= k.budget) expect = 3 * groups + 11;
    else expect = 19 * groups + 91;
    b.check(b.last_timing.alloc_busy == expect, "allocator busy cycles differ from the specification");
  }
  b.cfg.en_alloc = true;
  return b.verdict("alloc_random");
}

// Early ticks anywhere in the longest allocator pass and one past it, each
// followed by a normal pass, on random cases
bool test_early(Bench& b) {
  const int n = b.cores();
  const int groups = (n + 7) / 8;
  const int last = 19 * groups + 91;
  b.reset();
  for (int i = 0; i < 150; ++i) {
    Case k{"early", 0, fill(n, 0), fill(n, 0), fill(n, 0)};
    for (int c = 0; c < n; ++c) {
      k.cap[c] = b.rand(100, 255);
      k.weight[c] = b.rand(0, 7) == 0 ? 0 : b.rand(0, 255);
      k.floor[c] = b.rand(0, 60);
    }
    uint32_t s_lo = 0, s_hi = 0;
    for (int c = 0; c < n; ++c) {
      s_lo += std::min(k.floor[c], k.cap[c]);
      s_hi += k.cap[c];
    }
    k.budget = b.rand(0, 7) == 0 ? b.rand(0, 65535) : b.rand(s_lo, std::max(s_lo, s_hi));
    k.enabled = b.rand(0, 15) != 0;
    b.alloc_direct = true;
    b.direct_budget = k.budget;
    b.direct_cap = k.cap;
    b.cfg.weight = k.weight;
    b.cfg.floor = k.floor;
    b.cfg.en_alloc = k.enabled;
    const int early = i < 20 ? i + 1 : int(b.rand(1, last + 1));
    b.run_interval(false, early);
    b.run_interval();
  }
  b.cfg.en_alloc = true;
  std::printf("  %ld early ticks, %ld allocator and %ld limit overruns\n", b.early_ticks,
              b.alloc_overruns, b.limit_overruns);
  b.check(b.alloc_overruns >= 100, "too few early ticks found the allocator busy");
  return b.verdict("alloc_early");
}

// ALERT CAP
// The alert cap lowers the upper bound of a core, and the lower bound follows
// it below the floor. An all-ones cap gives the allocation without it.
bool test_alert(Bench& b) {
  const int n = b.cores();
  b.reset();
  std::vector<Case> cases;
  auto capped = [&](Case k, uint32_t value, int every) {
    k.alert = fill(n, 255);
    for (int c = 0; c < n; c += every) k.alert[c] = value;
    return k;
  };
  const Case wide{"", uint32_t(150 * n), fill(n, 200), fill(n, 128), fill(n, 40)};
  const Case tight{"", uint32_t(60 * n), fill(n, 200), fill(n, 128), fill(n, 40)};
  const Case short_floor{"", uint32_t(30 * n), fill(n, 200), fill(n, 128), fill(n, 40)};
  for (const Case* base : {&wide, &tight, &short_floor}) {
    Case k = capped(*base, 20, 2);
    k.name = "alert cap below the floor";
    cases.push_back(k);
    k = capped(*base, 0, 3);
    k.name = "alert cap of zero";
    cases.push_back(k);
    k = capped(*base, 230, 1);
    k.name = "alert cap above the cap";
    cases.push_back(k);
    k = capped(*base, 90, 2);
    k.name = "alert cap between";
    cases.push_back(k);
    k = capped(*base, 255, 1);
    k.name = "all-ones alert cap";
    cases.push_back(k);
  }
  {
    Case k = capped(tight, 20, 2);
    k.name = "disabled, alert cap";
    k.enabled = false;
    cases.push_back(k);
  }

  AllocModel m(n);
  for (const Case& k : cases) {
    run_case(b, k);
    bool above_cap = true, all_ones = true;
    for (int c = 0; c < n; ++c) {
      above_cap &= k.alert[c] >= k.cap[c];
      all_ones &= k.alert[c] == 255;
    }
    // Cases where the alert cap must not change the allocation
    if (above_cap || all_ones) {
      const AllocResult plain = m.pass(k.enabled, k.budget, k.cap, k.weight, k.floor);
      for (int c = 0; c < n; ++c) b.check(b.rtl_target(c) == plain.target[c], "alert cap above the cap changed a target");
      b.check(b.rtl_sum() == plain.sum && b.rtl_infeasible() == plain.infeasible, "alert cap above the cap changed the result");
    }
    for (int c = 0; c < n; ++c) {
      if (k.alert[c] < k.floor[c] && k.alert[c] < k.cap[c])
        b.check(b.rtl_target(c) == k.alert[c], "alert cap below the floor did not win");
    }
  }

  // Random caps, floors, weights, budgets and alert caps
  for (int i = 0; i < 300; ++i) {
    Case k{"random", 0, fill(n, 0), fill(n, 0), fill(n, 0)};
    k.alert = fill(n, 255);
    for (int c = 0; c < n; ++c) {
      k.cap[c] = b.rand(60, 255);
      k.weight[c] = b.rand(0, 255);
      k.floor[c] = b.rand(0, 80);
      if (b.rand(0, 2) == 0) k.alert[c] = b.rand(0, 255);
    }
    uint32_t s_lo = 0, s_hi = 0;
    for (int c = 0; c < n; ++c) {
      const uint32_t hi = std::min(k.cap[c], k.alert[c]);
      s_lo += std::min(k.floor[c], hi);
      s_hi += hi;
    }
    k.budget = b.rand(0, 7) == 0 ? b.rand(0, 65535) : b.rand(s_lo ? s_lo - 1 : 0, std::max(s_lo, s_hi));
    k.enabled = b.rand(0, 15) != 0;
    drive_case(b, k);
  }
  b.alert_cap = fill(n, 255);
  b.cfg.en_alloc = true;
  return b.verdict("alloc_alert");
}

}  // namespace

bool run_alloc_test(const std::string& name, Bench& bench) {
  if (name == "alloc_directed") return test_directed(bench);
  if (name == "alloc_random") return test_random(bench);
  if (name == "alloc_early") return test_early(bench);
  if (name == "alloc_alert") return test_alert(bench);
  std::printf("FAIL: unknown test %s\n", name.c_str());
  return false;
}

}  // namespace loops
