#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <vector>

#include "../tb_plusarg.h"
#include "Vtb_didt_top.h"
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
constexpr int kKinds = 2;
constexpr int kReq = kCores * kKinds;  // requester g = 2 x core + kind
constexpr int kN = kPerRail * kKinds;  // requesters of one rail
constexpr int kLatency = 2;
constexpr unsigned kWaitMax = 1023;

int rail_of(int g) { return g / kN; }

struct Config {
  unsigned capacity = 32, refill = 4, cost[kKinds] = {8, 16}, bound = 80;

  unsigned cost_max() const { return std::max(cost[0], cost[1]); }

  // Legality rule of the apply, computed from the document for N requesters.
  bool legal(int n) const {
    int slack = int(bound) - kLatency;
    return refill >= 1 && cost[0] >= 1 && cost[1] >= 1 && capacity >= cost_max() + refill - 1 &&
           slack >= n && long(slack) * refill >= long(n) * cost_max();
  }
};

// Smallest legal configuration for the given costs and refill.
Config edge_config(unsigned cost_vector, unsigned cost_matrix, unsigned refill) {
  Config c;
  c.cost[0] = cost_vector;
  c.cost[1] = cost_matrix;
  c.refill = refill;
  c.capacity = c.cost_max() + refill - 1;
  unsigned rate = (unsigned(kN) * c.cost_max() + refill - 1) / refill;
  c.bound = kLatency + std::max(unsigned(kN), rate);
  return c;
}

struct Inputs {
  bool en_block = true, en_didt = false;
  Config cfg;
  bool req[kReq] = {};
  bool violation_clr[kRails] = {}, worst_clr[kRails] = {};
  bool en() const { return en_block && en_didt; }
};

// Reference model written from the protocol: an ordered list per rail,
// entry cycles for the wait, and the bucket formula.
class Model {
 public:
  struct Rail {
    bool req[kN], gnt[kN], in_order[kN];
    int64_t start[kN];
    std::vector<int> order;
    unsigned tokens, worst;
    uint32_t grants;
    bool violation, pulse;
    bool last_grant;
  } rail[kRails];
  int64_t t = 0;
  int64_t last_wait[kReq];  // wait of the latest grant decided per requester

  Model() { reset(); }

  void reset() {
    for (auto& r : rail) {
      std::memset(r.req, 0, sizeof r.req);
      std::memset(r.gnt, 0, sizeof r.gnt);
      std::memset(r.in_order, 0, sizeof r.in_order);
      std::memset(r.start, 0, sizeof r.start);
      r.order.clear();
      r.tokens = r.worst = 0;
      r.grants = 0;
      r.violation = r.pulse = r.last_grant = false;
    }
    for (auto& w : last_wait) w = -1;
    t = 0;
  }

  void edge(const Inputs& in) {
    const bool en = in.en();
    const Config& c = in.cfg;
    for (int ri = 0; ri < kRails; ++ri) {
      Rail& r = rail[ri];
      bool waiting[kN];
      for (int i = 0; i < kN; ++i) waiting[i] = r.req[i] && !r.gnt[i];

      // leave the order: withdrawn, or granted in an earlier cycle
      std::vector<int> kept;
      for (int i : r.order) {
        if (waiting[i]) {
          kept.push_back(i);
        } else {
          r.in_order[i] = false;
        }
      }
      r.order = kept;

      // wait start: entry cycle, moved past every disabled cycle
      for (int i = 0; i < kN; ++i) {
        if (waiting[i] && !r.in_order[i]) r.start[i] = t;
        if (waiting[i] && !en) r.start[i] = t + 1;
      }
      bool over = false;
      for (int i = 0; i < kN; ++i) {
        if (waiting[i] && en && t - r.start[i] + 1 > int64_t(c.bound)) over = true;
      }

      // decision on the oldest entered request
      unsigned now = std::min(r.tokens, c.capacity);
      int granted = -1;
      if (!r.order.empty()) {
        int i = r.order.front();
        if (en && now >= c.cost[i % kKinds]) granted = i;
      }
      unsigned spent = granted >= 0 ? c.cost[granted % kKinds] : 0;
      unsigned wait = 0;
      if (granted >= 0) {
        wait = unsigned(std::min<int64_t>(kWaitMax, t - r.start[granted] + 1));
        last_wait[ri * kN + granted] = wait;
      }

      // entries of this cycle, lower index first
      for (int i = 0; i < kN; ++i) {
        if (waiting[i] && !r.in_order[i]) {
          r.order.push_back(i);
          r.in_order[i] = true;
        }
      }

      // registers
      r.tokens = std::min(c.capacity, now - spent + c.refill);
      for (int i = 0; i < kN; ++i) r.gnt[i] = (r.gnt[i] && r.req[i]) || i == granted;
      if (in.worst_clr[ri]) {
        r.worst = granted >= 0 ? wait : 0;
      } else if (granted >= 0) {
        r.worst = std::max(r.worst, wait);
      }
      if (granted >= 0) r.grants++;
      r.last_grant = granted >= 0;
      bool violation = r.violation ? !in.violation_clr[ri] : (en && over);
      r.pulse = violation && !r.violation;
      r.violation = violation;
      for (int i = 0; i < kN; ++i) r.req[i] = in.req[ri * kN + i];
    }
    t++;
  }
};

class Bench {
 public:
  Vtb_didt_top* dut;
  Model model;
  Inputs in;
  std::mt19937 rng;
  int64_t cycle = 0, checks = 0, errors = 0;
  bool in_reset = false;
  int64_t n_grants = 0, n_withdrawn = 0, n_starved = 0;

  Bench(Vtb_didt_top* d, unsigned seed) : dut(d), rng(seed) {}

  int irand(int a, int b) { return std::uniform_int_distribution<int>(a, b)(rng); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }

  void drive() {
    dut->en_block = in.en_block;
    dut->en_didt = in.en_didt;
    dut->capacity = in.cfg.capacity;
    dut->refill = in.cfg.refill;
    dut->cost_vector = in.cfg.cost[0];
    dut->cost_matrix = in.cfg.cost[1];
    dut->wait_bound = in.cfg.bound;
    for (int r = 0; r < kRails; ++r) {
      put_bits(dut->violation_clr, r, 1, in.violation_clr[r]);
      put_bits(dut->worst_clr, r, 1, in.worst_clr[r]);
    }
    for (int g = 0; g < kReq; ++g) put_bits(dut->wake_req, g, 1, in.req[g]);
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

  bool gnt(int g) { return get_bits(dut->wake_gnt, g, 1); }
  unsigned tokens(int r) { return unsigned(get_bits(dut->tokens, r * 8, 8)); }
  unsigned worst(int r) { return unsigned(get_bits(dut->worst_wait, r * 10, 10)); }
  uint32_t grants(int r) { return uint32_t(get_bits(dut->grants, r * 32, 32)); }
  bool violation(int r) { return get_bits(dut->violation, r, 1); }
  bool pulse(int r) { return get_bits(dut->violation_pulse, r, 1); }

  void compare() {
    const Model& m = model;
    for (int g = 0; g < kReq; ++g) {
      bool expect_gnt = m.rail[rail_of(g)].gnt[g % kN];
      check(gnt(g) == expect_gnt, "gnt", g, expect_gnt, gnt(g));
    }
    for (int r = 0; r < kRails; ++r) {
      const Model::Rail& mr = m.rail[r];
      check(tokens(r) == mr.tokens, "tokens", r, mr.tokens, tokens(r));
      check(worst(r) == mr.worst, "worst_wait", r, mr.worst, worst(r));
      check(grants(r) == mr.grants, "grants", r, mr.grants, grants(r));
      check(violation(r) == mr.violation, "violation", r, mr.violation, violation(r));
      check(pulse(r) == mr.pulse, "violation_pulse", r, mr.pulse, pulse(r));
    }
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
    for (int r = 0; r < kRails; ++r) {
      in.violation_clr[r] = false;
      in.worst_clr[r] = false;
    }
  }

  void run(int n) {
    for (int i = 0; i < n; ++i) step();
  }

  void clear_requests() { std::memset(in.req, 0, sizeof in.req); }

  // Asynchronous reset, outputs checked against the reset values meanwhile
  void reset(int n) {
    dut->rst_n = 1;
    dut->eval();
    dut->rst_n = 0;
    dut->eval();
    bool low = true;
    for (int g = 0; g < kReq; ++g) low = low && !gnt(g);
    expect(low, "every grant low at the assertion of reset, before any edge");
    model.reset();
    in_reset = true;
    run(n);
    in_reset = false;
    dut->rst_n = 1;
  }

  // Reset with the scheduler enabled under cfg and the bucket filled.
  void start(const Config& cfg, bool fill) {
    clear_requests();
    in.en_block = true;
    in.en_didt = false;
    in.cfg = cfg;
    reset(2);
    in.en_didt = true;
    if (fill) run(int(cfg.capacity / cfg.refill) + 2);
  }

  int wait_seen(int raised) const { return int(cycle) - (raised + 1); }
};

// Waits measured at the ports: the request is raised in cycle `raised` (sampled
// at the edge that ends it) and its grant is first seen high in cycle G, so the
// wait is G - raised - 1 cycles.
struct PortWaits {
  std::vector<int> raised, wait;
  PortWaits() : raised(kReq, -1), wait(kReq, -1) {}
  void raise(int g, int64_t cycle) {
    raised[g] = int(cycle);
    wait[g] = -1;
  }
  void sample(Bench& b) {
    for (int g = 0; g < kReq; ++g) {
      if (raised[g] >= 0 && wait[g] < 0 && b.gnt(g)) wait[g] = b.wait_seen(raised[g]);
    }
  }
};

int worst_all_request = 0;

// DIRECTED

void directed_latency(Bench& b) {
  Config cfg = edge_config(4, 6, 2);
  b.start(cfg, true);
  for (int g = 0; g < kReq; g += std::max(1, kReq / 8)) {
    b.in.req[g] = true;
    int raised = int(b.cycle);
    b.step();
    b.expect(!b.gnt(g), "no grant one edge after the sampling edge");
    b.step();
    b.expect(!b.gnt(g), "no grant at the sampling edge plus one");
    b.step();
    b.expect(b.gnt(g) && b.wait_seen(raised) == kLatency,
             "grant rises two edges after the sampling edge with tokens at hand");
    b.run(3);
    b.expect(b.gnt(g), "grant held while the request is held");
    b.in.req[g] = false;
    b.step();
    b.expect(b.gnt(g), "grant still high while the input flop holds the request");
    b.step();
    b.expect(!b.gnt(g), "grant falls one edge after the request falls at the input flop");
    b.run(int(cfg.capacity / cfg.refill) + 2);
  }
  b.expect(b.grants(0) >= 1, "grants counted");
}

void directed_withdraw(Bench& b) {
  // A matrix request on rail 0 waits for tokens and is withdrawn.
  Config cfg = edge_config(10, 40, 1);
  cfg.bound = kWaitMax;
  b.start(cfg, false);
  int64_t from = b.cycle;  // first cycle after reset, bucket at zero
  int g = 1;
  b.in.req[g] = true;
  b.run(10);
  b.expect(!b.gnt(g), "matrix request waits for tokens");
  b.in.req[g] = false;
  b.run(6);
  b.expect(!b.gnt(g) && b.grants(0) == 0, "withdrawn request is never granted");
  b.check(b.tokens(0) == unsigned(b.cycle - from) * cfg.refill, "tokens after withdrawal", 0,
          (b.cycle - from) * cfg.refill, b.tokens(0));
  b.run(50);
  b.expect(b.tokens(0) == cfg.capacity, "bucket refills to capacity with no grant");
  // Withdrawn for one cycle, the request comes back behind requester 0.
  b.in.req[g] = true;
  b.step();
  b.in.req[g] = false;
  b.in.req[0] = true;
  b.step();
  b.in.req[g] = true;
  int64_t rise[2] = {-1, -1};
  for (int k = 0; k < 200 && (rise[0] < 0 || rise[1] < 0); ++k) {
    b.step();
    if (rise[0] < 0 && b.gnt(0)) rise[0] = b.cycle;
    if (rise[1] < 0 && b.gnt(g)) rise[1] = b.cycle;
  }
  b.expect(rise[0] >= 0 && rise[1] > rise[0], "a request withdrawn and raised again is youngest");
  b.clear_requests();
  b.run(4);
}

void directed_reraise(Bench& b) {
  // Requester `first` is granted, released and raised again in the cycle after
  // its release while `second` waits, so `first` is now behind and pays again.
  Config cfg = edge_config(6, 6, 2);
  b.start(cfg, true);
  int first = 0, second = std::min(2, kN - 1);
  b.in.req[first] = true;
  b.run(3);
  b.expect(b.gnt(first), "first request granted");
  b.in.req[second] = true;
  b.in.req[first] = false;
  b.step();
  b.in.req[first] = true;
  b.step();
  b.expect(!b.gnt(first), "grant released one edge after the request fell at the input flop");
  int64_t rise[2] = {-1, -1};
  for (int k = 0; k < 100 && (rise[0] < 0 || rise[1] < 0); ++k) {
    b.step();
    if (rise[0] < 0 && b.gnt(first)) rise[0] = b.cycle;
    if (rise[1] < 0 && b.gnt(second)) rise[1] = b.cycle;
  }
  b.expect(rise[1] >= 0 && rise[0] > rise[1], "request raised after its release is youngest");
  b.run(3);
  b.expect(b.grants(0) == 3, "the raised-again request is granted and counted again");
  b.clear_requests();
  b.run(4);
}

void directed_disable(Bench& b) {
  Config cfg = edge_config(5, 9, 3);
  b.start(cfg, true);
  // request and disable in the same cycle
  b.in.en_didt = true;
  b.in.req[0] = true;
  b.step();
  b.in.en_didt = false;  // disabled in the cycle the request is first seen waiting
  b.run(30);
  b.expect(!b.gnt(0), "request raised with a disable is not granted while disabled");
  // more requests enter while disabled, in reverse index order
  for (int i = kN - 1; i >= 1; --i) {
    b.in.req[i] = true;
    b.step();
  }
  b.run(2 * int(cfg.bound) + 10);
  b.expect(!b.violation(0), "waiting while disabled does not count toward a violation");
  bool none = true;
  for (int i = 0; i < kN; ++i) none = none && !b.gnt(i);
  b.expect(none, "no grant while disabled");
  b.in.en_didt = true;
  b.run(3);
  b.expect(b.gnt(0), "the request that entered first is served first at enable");
  b.run(int(cfg.bound));
  b.expect(!b.violation(0), "every wait within the bound after enable");
  // disable while requests wait and while grants are held
  b.clear_requests();
  b.run(4);
  for (int i = 0; i < kN; ++i) b.in.req[i] = true;
  b.run(6);
  int held = 0;
  for (int i = 0; i < kN; ++i) held += b.gnt(i);
  b.in.en_didt = false;
  b.run(20);
  int still = 0;
  for (int i = 0; i < kN; ++i) still += b.gnt(i);
  b.expect(held > 0 && still == held, "grants already high stay high while disabled");
  b.in.en_block = false;
  b.in.en_didt = true;
  b.run(10);
  b.expect(b.grants(0) == b.model.rail[0].grants, "en_block low also disables");
  b.in.en_block = true;
  b.run(int(cfg.bound) + 5);
  b.expect(!b.violation(0), "no violation after the disable");
  b.clear_requests();
  b.run(4);
}

void directed_enable_with_requests(Bench& b) {
  Config cfg = edge_config(3, 7, 2);
  b.start(cfg, true);
  b.in.en_didt = false;
  b.run(2);
  // requests come up while disabled, highest index first
  std::vector<int> arrival;
  for (int i = kN - 1; i >= 0; i -= 2) {
    b.in.req[i] = true;
    arrival.push_back(i);
    b.step();
  }
  b.run(5);
  b.in.en_didt = true;
  std::vector<int> served;
  for (int k = 0; k < 40 * kN && served.size() < arrival.size(); ++k) {
    b.step();
    for (int i : arrival) {
      if (b.gnt(i) && std::find(served.begin(), served.end(), i) == served.end()) served.push_back(i);
    }
  }
  b.expect(served == arrival, "requests raised while disabled are served in arrival order");
  b.clear_requests();
  b.run(4);
}

void directed_capacity_drop(Bench& b) {
  Config cfg;
  cfg.capacity = 200;
  cfg.refill = 9;
  cfg.cost[0] = 4;
  cfg.cost[1] = 10;
  cfg.bound = 1000;
  b.start(cfg, true);
  b.run(30);
  b.expect(b.tokens(0) == 200, "bucket full at 200");
  Config low = cfg;
  low.capacity = 20;
  b.in.cfg = low;
  b.in.req[1] = true;  // matrix request, first seen waiting in the next cycle
  b.step();
  b.expect(b.tokens(0) == 20, "tokens clamped to the new capacity after its first cycle");
  b.step();
  b.step();
  b.expect(b.gnt(1), "matrix request granted from the clamped bucket");
  b.expect(b.tokens(0) == std::min(20u, 20u - 10u + 9u), "grant cost taken from the clamped level");
  // Clamp and grant in one cycle: the decision uses the clamped level.
  b.clear_requests();
  b.in.cfg = cfg;
  b.run(30);
  b.in.req[3 % kN] = true;
  b.run(2);
  b.in.cfg = low;  // new capacity active in the decision cycle
  b.step();
  b.expect(b.gnt(3 % kN), "granted in the clamp cycle");
  b.expect(b.tokens(0) == std::min(20u, 20u - cfg.cost[(3 % kN) % 2] + 9u),
           "clamp applied before the grant cost");
  b.clear_requests();
  b.run(4);
}

void directed_violation(Bench& b) {
  // Illegal bound on purpose: a request that cannot be served in time.
  Config cfg;
  cfg.capacity = 60;
  cfg.refill = 1;
  cfg.cost[0] = 50;
  cfg.cost[1] = 50;
  cfg.bound = 10;
  b.start(cfg, false);
  b.in.req[0] = true;
  b.run(11);
  b.expect(!b.violation(0), "no violation while the wait is within the bound");
  b.in.violation_clr[0] = true;  // a clear in the cycle the violation appears
  b.step();
  b.expect(b.violation(0) && b.pulse(0), "violation and pulse when the wait passes the bound");
  b.step();
  b.expect(b.violation(0) && !b.pulse(0), "flag sticky, pulse one cycle");
  b.in.violation_clr[0] = true;
  b.step();
  b.expect(!b.violation(0), "flag cleared");
  b.step();
  b.expect(b.violation(0) && b.pulse(0), "a violation still present sets the flag again");
  b.run(60);
  b.expect(b.gnt(0), "granted at last");
  // Tokens reach the cost of 50 in the 50th cycle after reset, and the request
  // entered in the first, so its wait is 50.
  int seen = int(b.model.last_wait[0]);
  b.expect(seen == 50, "wait beyond the bound recorded");
  b.run(3);
  b.expect(b.worst(0) == unsigned(seen), "worst wait is the long wait");
  b.in.worst_clr[0] = true;
  b.step();
  b.expect(b.worst(0) == 0, "worst wait cleared");
  b.clear_requests();
  b.in.violation_clr[0] = true;
  b.run(4);
  b.expect(!b.violation(0), "violation cleared with nothing waiting");
}

// Every requester of every rail raises in one cycle at the smallest legal
// configuration, from an empty and from a full bucket.
void all_request(Bench& b, const Config& cfg, bool full, const char* name) {
  b.expect(cfg.legal(kN), "configuration at the legal edge");
  Config empty = cfg;
  empty.capacity = 0;  // holds the bucket at zero until the requests enter
  b.start(full ? cfg : empty, full);
  PortWaits pw;
  for (int g = 0; g < kReq; ++g) {
    b.in.req[g] = true;
    pw.raise(g, b.cycle);
  }
  b.step();
  b.in.cfg = cfg;  // the legal configuration is active from the entry cycle
  int worst = 0;
  bool in_range = true;
  for (int k = 0; k < int(cfg.bound) + 8; ++k) {
    b.step();
    pw.sample(b);
    for (int r = 0; r < kRails; ++r) in_range = in_range && b.tokens(r) <= cfg.capacity;
  }
  bool all = true;
  for (int g = 0; g < kReq; ++g) {
    all = all && pw.wait[g] >= 0;
    worst = std::max(worst, pw.wait[g]);
    if (pw.wait[g] >= 0) b.check(pw.wait[g] <= int(cfg.bound), "wait within bound", g, cfg.bound, pw.wait[g]);
  }
  b.expect(all, "every requester granted");
  b.expect(in_range, "tokens within capacity");
  for (int r = 0; r < kRails; ++r) {
    b.expect(!b.violation(r), "no violation at the legal edge");
    b.check(b.worst(r) <= cfg.bound, "worst_wait", r, cfg.bound, b.worst(r));
  }
  worst_all_request = std::max(worst_all_request, worst);
  std::printf("all-request %-6s %-5s: cost %u/%u refill %u capacity %u bound %u, worst wait %d\n",
              name, full ? "full" : "empty", cfg.cost[0], cfg.cost[1], cfg.refill, cfg.capacity,
              cfg.bound, worst);
  b.clear_requests();
  b.run(4);
}

void directed_all_request(Bench& b) {
  struct Point {
    unsigned vector, matrix, refill;
    const char* name;
  } points[] = {{8, 16, 4, "slow"}, {3, 5, 6, "fast"}, {7, 7, 3, "even"}, {1, 8, 1, "wide"}};
  for (auto& p : points) {
    Config cfg = edge_config(p.vector, p.matrix, p.refill);
    if (!cfg.legal(kN) || cfg.bound > kWaitMax) continue;
    all_request(b, cfg, false, p.name);
    all_request(b, cfg, true, p.name);
  }
}

// The review case: 16 requesters, cost 10, capacity 12, refill 3, B - L = 54.
void directed_review(Bench& b) {
  Config cfg;
  cfg.capacity = 12;
  cfg.refill = 3;
  cfg.cost[0] = cfg.cost[1] = 10;
  cfg.bound = kLatency + 54;
  for (bool full : {false, true}) {
    Config empty = cfg;
    empty.capacity = 0;
    b.start(full ? cfg : empty, full);
    int active = std::min(16, kN);
    PortWaits pw;
    for (int i = 0; i < active; ++i) {
      b.in.req[i] = true;
      pw.raise(i, b.cycle);
    }
    b.step();
    b.in.cfg = cfg;
    for (int k = 0; k < int(cfg.bound) + 8; ++k) {
      b.step();
      pw.sample(b);
    }
    int worst = 0;
    bool all = true;
    for (int i = 0; i < active; ++i) {
      all = all && pw.wait[i] >= 0;
      worst = std::max(worst, pw.wait[i]);
    }
    b.expect(all && worst <= int(cfg.bound), "review case meets its bound");
    b.expect(!b.violation(0), "review case raises no violation");
    std::printf("review case %-5s: %d requesters, worst wait %d, bound %u\n", full ? "full" : "empty",
                active, worst, cfg.bound);
    b.clear_requests();
    b.run(4);
  }
}

void directed_reset(Bench& b) {
  Config cfg = edge_config(4, 8, 3);
  b.start(cfg, true);
  for (int g = 0; g < kReq; ++g) b.in.req[g] = (g % 3) != 1;
  b.run(20);
  b.expect(b.grants(0) > 0, "traffic before the reset");
  b.dut->rst_n = 0;
  b.dut->eval();
  bool low = true;
  for (int g = 0; g < kReq; ++g) low = low && !b.gnt(g);
  b.expect(low, "reset drops every grant at once");
  b.reset(3);
  // requests in the first cycle after reset; en_didt comes back low
  b.in.en_didt = false;
  for (int g = 0; g < kReq; ++g) b.in.req[g] = true;
  b.run(10);
  low = true;
  for (int g = 0; g < kReq; ++g) low = low && !b.gnt(g);
  b.expect(low, "no grant after reset until enabled");
  b.expect(b.grants(0) == 0 && b.worst(0) == 0 && !b.violation(0), "status restarts from reset");
  b.in.en_didt = true;
  b.run(int(cfg.bound) + 4);
  bool all = true;
  for (int g = 0; g < kReq; ++g) all = all && b.gnt(g);
  b.expect(all, "every request raised after reset is granted once enabled");
  // the same with the scheduler enabled in the first cycle after reset
  b.dut->rst_n = 0;
  b.dut->eval();
  b.reset(2);
  b.in.en_didt = true;
  PortWaits pw;
  for (int g = 0; g < kReq; ++g) pw.raise(g, b.cycle);
  for (int k = 0; k < int(cfg.bound) + 4; ++k) {
    b.step();
    pw.sample(b);
  }
  all = true;
  for (int g = 0; g < kReq; ++g) {
    all = all && b.gnt(g);
    b.check(pw.wait[g] >= kLatency && pw.wait[g] <= int(cfg.bound), "wait after reset", g, cfg.bound,
            pw.wait[g]);
  }
  b.expect(all, "requests in the first cycle after reset are all granted");
  b.clear_requests();
  b.run(4);
}

// RANDOM

Config random_legal(Bench& b) {
  for (;;) {
    Config c;
    c.refill = unsigned(b.irand(1, 12));
    c.cost[0] = unsigned(b.irand(1, 24));
    c.cost[1] = unsigned(b.irand(1, 40));
    unsigned rate = (unsigned(kN) * c.cost_max() + c.refill - 1) / c.refill;
    unsigned least = kLatency + std::max(unsigned(kN), rate);
    if (least > kWaitMax) continue;
    c.bound = unsigned(std::min<int>(kWaitMax, int(least) + (b.chance(0.5) ? 0 : b.irand(0, 40))));
    unsigned cap_least = c.cost_max() + c.refill - 1;
    c.capacity = unsigned(std::min(255, int(cap_least) + (b.chance(0.4) ? 0 : b.irand(0, 120))));
    if (c.legal(kN)) return c;
  }
}

void random_run(Bench& b, int cycles) {
  b.start(random_legal(b), true);
  // per requester: hold time after the grant and patience before a withdrawal
  std::vector<int> hold(kReq, 0), patience(kReq, 0);
  double load = 0.05;
  int64_t violations = 0;
  for (int k = 0; k < cycles; ++k) {
    if (b.chance(1.0 / 3000)) load = b.chance(0.3) ? 0.5 : 0.02 + 0.1 * b.chance(0.5);
    if (b.chance(1.0 / 4000)) b.in.cfg = random_legal(b);
    if (b.chance(1.0 / 3000)) b.in.en_didt = !b.in.en_didt;
    if (!b.in.en_didt && b.chance(1.0 / 200)) b.in.en_didt = true;
    if (b.chance(1.0 / 20000)) b.in.en_block = false;
    if (!b.in.en_block && b.chance(1.0 / 50)) b.in.en_block = true;
    for (int r = 0; r < kRails; ++r) {
      if (b.chance(1.0 / 500)) b.in.violation_clr[r] = true;
      if (b.chance(1.0 / 700)) b.in.worst_clr[r] = true;
    }
    for (int g = 0; g < kReq; ++g) {
      if (!b.in.req[g]) {
        if (b.chance(load / 4)) {
          b.in.req[g] = true;
          hold[g] = b.chance(0.3) ? 0 : b.irand(0, 30);
          patience[g] = b.chance(0.15) ? b.irand(0, 20) : 1 << 30;
        }
      } else if (b.gnt(g)) {
        if (hold[g]-- <= 0) b.in.req[g] = false;
      } else if (patience[g]-- <= 0) {
        b.in.req[g] = false;
        b.n_withdrawn++;
      }
    }
    if (b.chance(1.0 / 25000)) {
      b.clear_requests();
      b.dut->rst_n = 0;
      b.dut->eval();
      b.reset(b.irand(1, 3));
      // requests in the first cycle after reset
      for (int g = 0; g < kReq; ++g) b.in.req[g] = b.chance(0.5);
    }
    b.step();
    for (int r = 0; r < kRails; ++r) {
      b.n_grants += b.model.rail[r].last_grant;
      violations += b.model.rail[r].pulse;
      if (b.in.en() && !b.model.rail[r].order.empty()) {
        int i = b.model.rail[r].order.front();
        if (std::min(b.model.rail[r].tokens, b.in.cfg.capacity) < b.in.cfg.cost[i % kKinds]) b.n_starved++;
      }
    }
  }
  std::printf("random: %lld grants, %lld withdrawals, %lld starved cycles, %lld violations\n",
              (long long)b.n_grants, (long long)b.n_withdrawn, (long long)b.n_starved,
              (long long)violations);
  b.clear_requests();
  b.run(4);
}

// A capacity below the cost holds a request past the top of its wait
// counter, which must stop at 1023 and report that value for the grant.
void directed_wait_saturation(Bench& b) {
  Config cfg;
  cfg.capacity = 20;
  cfg.refill = 1;
  cfg.cost[0] = 50;
  cfg.cost[1] = 50;
  cfg.bound = 10;
  b.start(cfg, true);
  b.in.req[0] = true;
  b.run(int(kWaitMax) + 100);
  b.expect(!b.gnt(0), "no grant while the cost is above the capacity");
  b.expect(b.violation(0), "violation flagged for the held request");
  Config open = cfg;
  open.capacity = 60;
  b.in.cfg = open;
  b.run(60);
  b.expect(b.gnt(0), "granted once the capacity covers the cost");
  b.expect(b.model.last_wait[0] == int64_t(kWaitMax), "wait reported at the counter top");
  b.run(2);
  b.expect(b.worst(0) == kWaitMax, "worst wait held at the counter top");
  b.clear_requests();
  b.in.violation_clr[0] = true;
  b.in.worst_clr[0] = true;
  b.run(4);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const unsigned seed = static_cast<unsigned>(tb_plusarg("seed", 1));
  const int cycles = static_cast<int>(tb_plusarg("cycles", 100000));

  auto* dut = new Vtb_didt_top;
  Bench b(dut, seed);
  dut->clk = 0;
  dut->rst_n = 0;
  dut->eval();

  struct Named {
    const char* name;
    void (*fn)(Bench&);
  } directed[] = {
      {"latency", directed_latency},   {"withdraw", directed_withdraw},
      {"reraise", directed_reraise},   {"disable", directed_disable},
      {"enable", directed_enable_with_requests},
      {"capacity", directed_capacity_drop},
      {"violation", directed_violation},
      {"all_request", directed_all_request},
      {"review", directed_review},     {"reset", directed_reset},
      {"wait_top", directed_wait_saturation},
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
  std::printf("worst wait in the all-request cases: %d cycles\n", worst_all_request);
  bool exercised = b.n_grants > 0 && b.n_withdrawn > 0 && b.n_starved > 0;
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
