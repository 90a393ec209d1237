#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <set>
#include <utility>
#include <vector>

#include "../tb_plusarg.h"
#include "Vtb_safe_top.h"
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
constexpr int kCoreKinds = 4;
constexpr int kRailKinds = 7;
constexpr int kUnits = 5;
constexpr int kDepth = 16;
constexpr unsigned kOverflowMax = 0xFFFF;

// Fault codes and the record bits they use
enum Code {
  kOverrun = 1,
  kVrTimeout = 2,
  kTelStale = 3,
  kBlind = 4,
  kWakeBound = 5,
  kVrAck = 6,
  kClkTimeout = 7,
  kTherm = 8,
  kCrit = 9,
  kClkAck = 10,
  kAlertStuck = 11,
  kHandoff = 12
};
enum CoreBit { kCoreClkTimeout = 0, kCoreTherm = 1, kCoreCrit = 2, kCoreClkAck = 3 };
enum RailBit {
  kRailVrTimeout = 0,
  kRailTelStale = 1,
  kRailBlind = 2,
  kRailWakeBound = 3,
  kRailVrAck = 4,
  kRailAlertStuck = 5,
  kRailHandoff = 6
};

int rail_of(int core) { return core / kPerRail; }

struct Inputs {
  bool en_block = true, en_safe = true, tick = false;
  uint32_t stamp = 0;
  unsigned throttle = 5;
  bool core_clr[kCores][kCoreKinds] = {}, rail_clr[kRails][kRailKinds] = {}, pkg_clr[kUnits] = {};
  bool pop = false, overflow_clr = false;
  bool sensor_off[kCores] = {}, sensor_bad[kCores] = {};
  bool therm_fault[kCores] = {}, therm_crit[kCores] = {}, therm_warn[kCores] = {};
  bool tel_stale[kRails] = {}, vr_timeout_evt[kRails] = {}, clk_timeout_evt[kCores] = {};
  bool vr_ack[kRails] = {}, clk_ack[kCores] = {};
  bool vr_fault[kRails] = {}, clk_fault[kCores] = {}, didt_flag[kRails] = {};
  bool alert_stuck[kRails] = {}, alert_handoff[kRails] = {};
  bool busy[kUnits] = {};
  bool en() const { return en_block && en_safe; }

  void clear_pulses() {
    std::memset(core_clr, 0, sizeof core_clr);
    std::memset(rail_clr, 0, sizeof rail_clr);
    std::memset(pkg_clr, 0, sizeof pkg_clr);
    pop = overflow_clr = false;
  }
  void clear_causes() {
    std::memset(sensor_bad, 0, sizeof sensor_bad);
    std::memset(therm_fault, 0, sizeof therm_fault);
    std::memset(therm_crit, 0, sizeof therm_crit);
    std::memset(tel_stale, 0, sizeof tel_stale);
    std::memset(vr_ack, 0, sizeof vr_ack);
    std::memset(clk_ack, 0, sizeof clk_ack);
    std::memset(vr_fault, 0, sizeof vr_fault);
    std::memset(clk_fault, 0, sizeof clk_fault);
    std::memset(didt_flag, 0, sizeof didt_flag);
    std::memset(alert_stuck, 0, sizeof alert_stuck);
    std::memset(alert_handoff, 0, sizeof alert_handoff);
    std::memset(busy, 0, sizeof busy);
    tick = false;
  }
};

struct Entry {
  uint32_t stamp = 0;
  unsigned code = 0, index = 0;
  bool operator==(const Entry& o) const { return stamp == o.stamp && code == o.code && index == o.index; }
};

// Reference model written from the Supervision document: the records, the
// fail-safe rules, an ordered set of pending (code, index) pairs, the pick
// register and a queue for the log.
class Model {
 public:
  bool core[kCores][kCoreKinds], rail[kRails][kRailKinds], pkg[kUnits];
  bool raise;
  bool core_fs[kCores], rail_fs[kRails], pkg_fs;
  unsigned level[kCores];
  std::set<std::pair<unsigned, unsigned>> pending;
  bool pick_valid;
  std::pair<unsigned, unsigned> pick;
  std::deque<Entry> log;
  unsigned overflow;
  bool drop;
  // bookkeeping for coverage
  int64_t raises_by_code[kHandoff + 1] = {}, writes = 0, drops = 0, full_write_pop = 0, empty_pops = 0,
          clear_raise = 0, merged = 0, take_raise = 0, saturated = 0, clr_drop = 0;

  Model() { reset(); }

  void reset() {
    std::memset(core, 0, sizeof core);
    std::memset(rail, 0, sizeof rail);
    std::memset(pkg, 0, sizeof pkg);
    std::memset(core_fs, 0, sizeof core_fs);
    std::memset(rail_fs, 0, sizeof rail_fs);
    std::memset(level, 0, sizeof level);
    raise = pkg_fs = pick_valid = drop = false;
    pending.clear();
    pick = {0, 0};
    log.clear();
    overflow = 0;
  }

  static bool blind(const Inputs& in, int r) {
    bool watched = false, all_bad = true;
    for (int i = r * kPerRail; i < (r + 1) * kPerRail; ++i) {
      if (in.sensor_off[i]) continue;
      watched = true;
      if (!in.sensor_bad[i]) all_bad = false;
    }
    return watched && all_bad;
  }

  static bool core_cause(const Inputs& in, int c, int k) {
    switch (k) {
      case kCoreClkTimeout: return in.clk_fault[c];
      case kCoreTherm: return in.therm_fault[c];
      case kCoreCrit: return in.therm_crit[c];
      default: return in.clk_ack[c];
    }
  }

  static bool rail_cause(const Inputs& in, int r, int k) {
    switch (k) {
      case kRailVrTimeout: return in.vr_fault[r];
      case kRailTelStale: return in.tel_stale[r];
      case kRailBlind: return blind(in, r);
      case kRailWakeBound: return in.didt_flag[r];
      case kRailAlertStuck: return in.alert_stuck[r];
      case kRailHandoff: return in.alert_handoff[r];
      default: return in.vr_ack[r];
    }
  }

  // The alert rail faults take the codes after the core faults.
  static unsigned core_code(int k) { return kClkTimeout + k; }
  static unsigned rail_code(int k) { return k >= kRailAlertStuck ? kAlertStuck + (k - kRailAlertStuck) : kVrTimeout + k; }
  static bool is_core_code(unsigned code) { return code >= kClkTimeout && code <= kClkAck; }
  static int kind_of(unsigned code) {
    if (is_core_code(code)) return int(code - kClkTimeout);
    return code >= kAlertStuck ? kRailAlertStuck + int(code - kAlertStuck) : int(code - kVrTimeout);
  }

  void edge(const Inputs& in) {
    const bool en = in.en();

    // fail-safe from the records of this cycle, each bit taken as set when
    // its cause is seen while enabled
    bool pkg_hold = false;
    for (int u = 0; u < kUnits; ++u) pkg_hold = pkg_hold || pkg[u] || (en && in.tick && in.busy[u]);
    bool rail_hold[kRails];
    for (int r = 0; r < kRails; ++r) {
      rail_hold[r] = rail[r][kRailVrTimeout] || rail[r][kRailWakeBound] || rail[r][kRailAlertStuck] ||
                     rail[r][kRailHandoff] || pkg_hold ||
                     (en && (in.vr_fault[r] || in.didt_flag[r] || in.alert_stuck[r] || in.alert_handoff[r]));
    }
    for (int c = 0; c < kCores; ++c) {
      bool hold = core[c][kCoreClkTimeout] || core[c][kCoreTherm] || rail_hold[rail_of(c)] ||
                  (en && (in.clk_fault[c] || in.therm_fault[c]));
      core_fs[c] = en && hold;
      level[c] = core_fs[c] ? in.throttle : 0;
    }
    for (int r = 0; r < kRails; ++r) rail_fs[r] = en && rail_hold[r];
    pkg_fs = en && pkg_hold;

    // raises and clears
    std::vector<std::pair<unsigned, unsigned>> raised;
    for (int u = 0; u < kUnits; ++u) {
      bool cause = in.tick && in.busy[u];
      if (en && cause && !pkg[u]) {
        raised.push_back({kOverrun, unsigned(u)});
        if (in.pkg_clr[u]) clear_raise++;
      } else if (in.pkg_clr[u]) {
        pkg[u] = false;
      }
    }
    for (int r = 0; r < kRails; ++r) {
      for (int k = 0; k < kRailKinds; ++k) {
        if (en && rail_cause(in, r, k) && !rail[r][k]) {
          raised.push_back({rail_code(k), unsigned(r)});
          if (in.rail_clr[r][k]) clear_raise++;
        } else if (in.rail_clr[r][k]) {
          rail[r][k] = false;
        }
      }
    }
    for (int c = 0; c < kCores; ++c) {
      for (int k = 0; k < kCoreKinds; ++k) {
        if (en && core_cause(in, c, k) && !core[c][k]) {
          raised.push_back({core_code(k), unsigned(c)});
          if (in.core_clr[c][k]) clear_raise++;
        } else if (in.core_clr[c][k]) {
          core[c][k] = false;
        }
      }
    }
    for (auto& f : raised) {
      if (f.first == kOverrun) {
        pkg[f.second] = true;
      } else if (!is_core_code(f.first)) {
        rail[f.second][kind_of(f.first)] = true;
      } else {
        core[f.second][kind_of(f.first)] = true;
      }
      raises_by_code[f.first]++;
    }
    raise = !raised.empty();

    // log write, drop and pop
    drop = false;
    bool shift = in.pop && !log.empty();
    if (in.pop && log.empty()) empty_pops++;
    if (en && pick_valid) {
      if (log.size() < size_t(kDepth) || in.pop) {
        if (log.size() == size_t(kDepth)) full_write_pop++;
        if (shift) log.pop_front();
        shift = false;
        log.push_back(Entry{in.stamp, pick.first, pick.second});
        writes++;
      } else {
        drop = true;
        drops++;
      }
    }
    if (shift) log.pop_front();
    if (drop) {
      if (in.overflow_clr) clr_drop++;
      if (overflow == kOverflowMax && !in.overflow_clr) saturated++;
      overflow = in.overflow_clr ? 1 : std::min(kOverflowMax, overflow + 1);
    } else if (in.overflow_clr) {
      overflow = 0;
    }

    // picker: lowest code, then lowest index
    std::pair<unsigned, unsigned> taken{0, 0};
    bool took = false;
    if (en) {
      pick_valid = !pending.empty();
      if (pick_valid) {
        pick = *pending.begin();
        pending.erase(pending.begin());
        taken = pick;
        took = true;
      }
    }
    for (auto& f : raised) {
      if (took && f == taken) take_raise++;
      if (!pending.insert(f).second) merged++;
    }
  }
};

class Bench {
 public:
  Vtb_safe_top* dut;
  Model model;
  Inputs in;
  std::mt19937 rng;
  int64_t cycle = 0, checks = 0, errors = 0;
  bool in_reset = false;

  Bench(Vtb_safe_top* d, unsigned seed) : dut(d), rng(seed) {}

  int irand(int a, int b) { return std::uniform_int_distribution<int>(a, b)(rng); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }

  void drive() {
    dut->en_block = in.en_block;
    dut->en_safe = in.en_safe;
    dut->tick = in.tick;
    dut->stamp = in.stamp;
    dut->failsafe_throttle = in.throttle;
    dut->log_pop = in.pop;
    dut->overflow_clr = in.overflow_clr;
    for (int c = 0; c < kCores; ++c) {
      for (int k = 0; k < kCoreKinds; ++k) put_bits(dut->core_clr, c * kCoreKinds + k, 1, in.core_clr[c][k]);
      put_bits(dut->sensor_off, c, 1, in.sensor_off[c]);
      put_bits(dut->sensor_bad, c, 1, in.sensor_bad[c]);
      put_bits(dut->therm_fault, c, 1, in.therm_fault[c]);
      put_bits(dut->therm_crit, c, 1, in.therm_crit[c]);
      put_bits(dut->therm_warn, c, 1, in.therm_warn[c]);
      put_bits(dut->clk_timeout_evt, c, 1, in.clk_timeout_evt[c]);
      put_bits(dut->clk_ack_evt, c, 1, in.clk_ack[c]);
      put_bits(dut->clk_fault, c, 1, in.clk_fault[c]);
    }
    for (int r = 0; r < kRails; ++r) {
      for (int k = 0; k < kRailKinds; ++k) put_bits(dut->rail_clr, r * kRailKinds + k, 1, in.rail_clr[r][k]);
      put_bits(dut->tel_stale, r, 1, in.tel_stale[r]);
      put_bits(dut->vr_timeout_evt, r, 1, in.vr_timeout_evt[r]);
      put_bits(dut->vr_ack_evt, r, 1, in.vr_ack[r]);
      put_bits(dut->vr_fault, r, 1, in.vr_fault[r]);
      put_bits(dut->didt_flag, r, 1, in.didt_flag[r]);
      put_bits(dut->alert_stuck, r, 1, in.alert_stuck[r]);
      put_bits(dut->alert_handoff, r, 1, in.alert_handoff[r]);
    }
    for (int u = 0; u < kUnits; ++u) {
      put_bits(dut->pkg_clr, u, 1, in.pkg_clr[u]);
      put_bits(dut->busy, u, 1, in.busy[u]);
    }
  }

  void check(bool ok, const char* what, int index, int64_t expect, int64_t seen) {
    checks++;
    if (!ok) {
      if (errors < 20) {
        std::printf("MISMATCH cycle %lld %s[%d]: expected %lld, seen %lld\n", (long long)cycle, what,
                    index, (long long)expect, (long long)seen);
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

  // DUT readback
  bool core_fault(int c, int k) { return get_bits(dut->core_fault, c * kCoreKinds + k, 1); }
  bool rail_fault(int r, int k) { return get_bits(dut->rail_fault, r * kRailKinds + k, 1); }
  bool pkg_fault(int u) { return get_bits(dut->pkg_fault, u, 1); }
  bool core_fs(int c) { return get_bits(dut->core_failsafe, c, 1); }
  bool rail_fs(int r) { return get_bits(dut->rail_failsafe, r, 1); }
  bool force(int c) { return get_bits(dut->vfseq_force, c, 1); }
  bool vfseq_rail(int r) { return get_bits(dut->vfseq_rail, r, 1); }
  bool agb_hold(int r) { return get_bits(dut->agb_hold, r, 1); }
  unsigned level(int c) { return unsigned(get_bits(dut->droop_level, c * 3, 3)); }
  unsigned count() { return dut->log_count; }
  Entry head() { return Entry{dut->head_stamp, dut->head_code, dut->head_index}; }

  void compare() {
    const Model& m = model;
    for (int c = 0; c < kCores; ++c) {
      for (int k = 0; k < kCoreKinds; ++k) {
        bool seen = core_fault(c, k);
        check(seen == m.core[c][k], "core_fault", c * kCoreKinds + k, m.core[c][k], seen);
      }
      check(core_fs(c) == m.core_fs[c], "core_failsafe", c, m.core_fs[c], core_fs(c));
      check(force(c) == m.core_fs[c], "safe_vfseq_force_q", c, m.core_fs[c], force(c));
      check(level(c) == m.level[c], "safe_droop_level_q", c, m.level[c], level(c));
    }
    for (int r = 0; r < kRails; ++r) {
      for (int k = 0; k < kRailKinds; ++k) {
        bool seen = rail_fault(r, k);
        check(seen == m.rail[r][k], "rail_fault", r * kRailKinds + k, m.rail[r][k], seen);
      }
      check(rail_fs(r) == m.rail_fs[r], "rail_failsafe", r, m.rail_fs[r], rail_fs(r));
      check(vfseq_rail(r) == m.rail_fs[r], "safe_vfseq_rail_q", r, m.rail_fs[r], vfseq_rail(r));
      check(agb_hold(r) == m.rail_fs[r], "safe_agb_hold_q", r, m.rail_fs[r], agb_hold(r));
    }
    for (int u = 0; u < kUnits; ++u) check(pkg_fault(u) == m.pkg[u], "pkg_fault", u, m.pkg[u], pkg_fault(u));
    check(dut->pkg_failsafe == m.pkg_fs, "pkg_failsafe", 0, m.pkg_fs, dut->pkg_failsafe);
    check(dut->raise == m.raise, "raise", 0, m.raise, dut->raise);
    check(count() == m.log.size(), "log_count", 0, int64_t(m.log.size()), count());
    Entry want = m.log.empty() ? Entry{} : m.log.front();
    Entry seen = head();
    check(seen.stamp == want.stamp, "log_head.stamp", 0, want.stamp, seen.stamp);
    check(seen.code == want.code, "log_head.code", 0, want.code, seen.code);
    check(seen.index == want.index, "log_head.index", 0, want.index, seen.index);
    check(dut->log_overflow == m.overflow, "log_overflow", 0, m.overflow, dut->log_overflow);
    check(dut->log_drop == m.drop, "log_drop", 0, m.drop, dut->log_drop);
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
    in.clear_pulses();
    // the event inputs and the tick are single-cycle conditions
    std::memset(in.vr_ack, 0, sizeof in.vr_ack);
    std::memset(in.clk_ack, 0, sizeof in.clk_ack);
    std::memset(in.vr_timeout_evt, 0, sizeof in.vr_timeout_evt);
    std::memset(in.clk_timeout_evt, 0, sizeof in.clk_timeout_evt);
    in.tick = false;
    in.stamp++;
  }

  void run(int n) {
    for (int i = 0; i < n; ++i) step();
  }

  bool outputs_zero() {
    bool zero = count() == 0 && dut->log_overflow == 0 && !dut->log_drop && !dut->raise && !dut->pkg_failsafe;
    Entry h = head();
    zero = zero && h.stamp == 0 && h.code == 0 && h.index == 0;
    for (int c = 0; c < kCores; ++c) {
      zero = zero && !force(c) && level(c) == 0 && !core_fs(c);
      for (int k = 0; k < kCoreKinds; ++k) zero = zero && !core_fault(c, k);
    }
    for (int r = 0; r < kRails; ++r) {
      zero = zero && !vfseq_rail(r) && !agb_hold(r) && !rail_fs(r);
      for (int k = 0; k < kRailKinds; ++k) zero = zero && !rail_fault(r, k);
    }
    for (int u = 0; u < kUnits; ++u) zero = zero && !pkg_fault(u);
    return zero;
  }

  // Asynchronous reset, with the outputs checked at its assertion before any edge.
  void reset(int n) {
    dut->rst_n = 1;
    dut->eval();
    dut->rst_n = 0;
    dut->eval();
    expect(outputs_zero(), "every output zero at the assertion of reset, before any edge");
    model.reset();
    in_reset = true;
    run(n);
    in_reset = false;
    dut->rst_n = 1;
  }

  void start() {
    in.clear_causes();
    in.clear_pulses();
    std::memset(in.sensor_off, 0, sizeof in.sensor_off);
    in.en_block = in.en_safe = true;
    reset(2);
  }

  // Pops until the log is empty, returning the entries in order.
  std::vector<Entry> drain() {
    std::vector<Entry> seen;
    for (int k = 0; k < 4 * kDepth && count() > 0; ++k) {
      seen.push_back(head());
      in.pop = true;
      step();
    }
    return seen;
  }
};

// DIRECTED

// One fault of each code at a chosen index, with the record, pulse and log
// timing of the document.
void directed_each_code(Bench& b) {
  b.start();
  int core = kCores - 1, rail = kRails - 1, unit = 0;
  for (unsigned code = kOverrun; code <= kHandoff; ++code) {
    unsigned index = 0;
    switch (code) {
      case kOverrun:
        unit = (unit + 3) % kUnits;
        b.in.tick = true;
        b.in.busy[unit] = true;
        index = unit;
        break;
      case kVrTimeout: b.in.vr_fault[rail] = true; index = rail; break;
      case kTelStale: b.in.tel_stale[rail] = true; index = rail; break;
      case kBlind:
        // every watched sensor of the rail bad, one sensor switched off
        b.in.sensor_off[rail * kPerRail] = true;
        for (int i = rail * kPerRail + 1; i < (rail + 1) * kPerRail; ++i) b.in.sensor_bad[i] = true;
        index = rail;
        break;
      case kWakeBound: b.in.didt_flag[rail] = true; index = rail; break;
      case kVrAck: b.in.vr_ack[rail] = true; index = rail; break;
      case kClkTimeout: b.in.clk_fault[core] = true; index = core; break;
      case kTherm: b.in.therm_fault[core] = true; index = core; break;
      case kCrit: b.in.therm_crit[core] = true; index = core; break;
      case kAlertStuck: b.in.alert_stuck[rail] = true; index = rail; break;
      case kHandoff: b.in.alert_handoff[rail] = true; index = rail; break;
      default: b.in.clk_ack[core] = true; index = core; break;
    }
    uint32_t stamp_write = b.in.stamp + 2;
    unsigned before = b.count();
    b.step();
    b.expect(b.dut->raise, "raise pulse in the cycle after the cause");
    bool bit = code == kOverrun                ? b.pkg_fault(index)
               : !Model::is_core_code(code) ? b.rail_fault(index, Model::kind_of(code))
                                            : b.core_fault(index, Model::kind_of(code));
    b.expect(bit, "record bit set in the cycle after the cause");
    b.step();
    b.expect(!b.dut->raise, "raise is a one-cycle pulse");
    b.expect(b.count() == before, "no entry yet in the write cycle");
    b.step();
    b.expect(b.count() == before + 1, "entry in the log three cycles after the cause");
    std::vector<Entry> seen = b.drain();
    b.expect(seen.size() == 1 && seen[0] == (Entry{stamp_write, code, index}),
             "entry has the code, the index and the stamp of the write cycle");
    b.in.clear_causes();
    std::memset(b.in.sensor_off, 0, sizeof b.in.sensor_off);
    for (int c = 0; c < kCores; ++c)
      for (int k = 0; k < kCoreKinds; ++k) b.in.core_clr[c][k] = true;
    for (int r = 0; r < kRails; ++r)
      for (int k = 0; k < kRailKinds; ++k) b.in.rail_clr[r][k] = true;
    for (int u = 0; u < kUnits; ++u) b.in.pkg_clr[u] = true;
    b.run(4);
    b.expect(b.outputs_zero(), "every record cleared");
    core = (core * 7 + 3) % kCores;
    rail = (rail + 1) % kRails;
  }
  // sensors switched off on a whole rail are not blind
  for (int i = 0; i < kPerRail; ++i) {
    b.in.sensor_off[i] = true;
    b.in.sensor_bad[i] = true;
  }
  b.run(3);
  b.expect(!b.rail_fault(0, kRailBlind), "a rail with every sensor off is not blind");
  b.in.sensor_off[0] = false;
  b.run(2);
  b.expect(b.rail_fault(0, kRailBlind), "one watched sensor, bad, makes the rail blind");
  b.in.clear_causes();
  std::memset(b.in.sensor_off, 0, sizeof b.in.sensor_off);
  b.in.rail_clr[0][kRailBlind] = true;
  b.run(2);
  b.drain();
  // the timeout events, warn and high are not causes
  for (int c = 0; c < kCores; ++c) b.in.clk_timeout_evt[c] = b.in.therm_warn[c] = true;
  for (int r = 0; r < kRails; ++r) b.in.vr_timeout_evt[r] = true;
  b.run(4);
  std::memset(b.in.therm_warn, 0, sizeof b.in.therm_warn);
  b.expect(b.outputs_zero(), "timeout events and thermal warn raise nothing");
}

// A core fault forces only its core, a rail fault its rail and cores, an
// overrun every rail and core.
void directed_containment(Bench& b) {
  b.start();
  b.in.throttle = 6;
  int c0 = kCores / 2 + 1 < kCores ? kCores / 2 + 1 : 1;
  b.in.therm_fault[c0] = true;
  b.step();
  for (int c = 0; c < kCores; ++c) {
    b.check(b.force(c) == (c == c0), "core containment force", c, c == c0, b.force(c));
    b.check(b.level(c) == (c == c0 ? 6u : 0u), "core containment level", c, c == c0 ? 6 : 0, b.level(c));
  }
  for (int r = 0; r < kRails; ++r) b.expect(!b.vfseq_rail(r) && !b.agb_hold(r), "a core fault holds no rail");
  b.in.therm_fault[c0] = false;
  b.in.core_clr[c0][kCoreTherm] = true;
  b.run(2);
  b.expect(!b.force(c0) && b.level(c0) == 0, "fail-safe exit two cycles after the clear");

  int r0 = kRails - 1;
  b.in.didt_flag[r0] = true;
  b.step();
  for (int c = 0; c < kCores; ++c) {
    bool want = rail_of(c) == r0;
    b.check(b.force(c) == want, "rail containment force", c, want, b.force(c));
  }
  for (int r = 0; r < kRails; ++r) {
    b.check(b.vfseq_rail(r) == (r == r0), "rail containment vfseq", r, r == r0, b.vfseq_rail(r));
    b.check(b.agb_hold(r) == (r == r0), "rail containment agb", r, r == r0, b.agb_hold(r));
  }
  b.expect(!b.dut->pkg_failsafe, "a rail fault is not a package fail-safe");
  b.in.didt_flag[r0] = false;
  b.in.rail_clr[r0][kRailWakeBound] = true;
  b.run(2);

  b.in.tick = true;
  b.in.busy[4] = true;  // agb
  b.step();
  b.in.busy[4] = false;
  b.step();
  bool all = b.dut->pkg_failsafe;
  for (int c = 0; c < kCores; ++c) all = all && b.force(c) && b.level(c) == 6;
  for (int r = 0; r < kRails; ++r) all = all && b.vfseq_rail(r) && b.agb_hold(r);
  b.expect(all, "an overrun forces every rail and core");
  b.in.pkg_clr[4] = true;
  b.run(2);
  b.expect(!b.dut->pkg_failsafe && !b.force(0), "package fail-safe ends at the clear");
  // recorded-only faults force nothing
  for (int c = 0; c < kCores; ++c) b.in.therm_crit[c] = b.in.clk_ack[c] = true;
  for (int r = 0; r < kRails; ++r) b.in.tel_stale[r] = b.in.vr_ack[r] = true;
  for (int i = 0; i < kCores; ++i) b.in.sensor_bad[i] = true;
  b.run(3);
  bool none = true;
  for (int c = 0; c < kCores; ++c) none = none && !b.force(c) && b.level(c) == 0;
  for (int r = 0; r < kRails; ++r) none = none && !b.vfseq_rail(r) && !b.agb_hold(r);
  b.expect(none && b.rail_fault(0, kRailBlind), "TEL_STALE, BLIND, CRIT and the acknowledges only record");
  b.in.clear_causes();
  b.run(2);
}

// Clear with the cause present, and clear and raise in one cycle.
void directed_clear(Bench& b) {
  b.start();
  int r0 = 0;
  b.in.vr_fault[r0] = true;
  b.run(4);
  b.expect(b.rail_fault(r0, kRailVrTimeout) && b.vfseq_rail(r0), "VR_TIMEOUT recorded and forcing");
  unsigned logged = b.count();
  b.in.rail_clr[r0][kRailVrTimeout] = true;
  b.step();
  b.expect(!b.rail_fault(r0, kRailVrTimeout), "bit low in the cycle after the clear");
  b.expect(b.vfseq_rail(r0) && b.agb_hold(r0), "the rail stays in fail-safe across the clear");
  b.step();
  b.expect(b.rail_fault(r0, kRailVrTimeout) && b.dut->raise, "raised again one cycle later");
  b.expect(b.vfseq_rail(r0) && b.force(r0 * kPerRail), "the rail stays in fail-safe after the raise");
  b.run(2);
  b.expect(b.count() == logged + 1, "raised again, logged again");
  b.in.vr_fault[r0] = false;
  b.in.rail_clr[r0][kRailVrTimeout] = true;
  b.run(3);
  b.expect(!b.vfseq_rail(r0), "exit after the clear with the cause gone");

  // clear and raise in one cycle, with the bit low: the raise wins
  int c0 = kCores - 2;
  b.in.clk_ack[c0] = true;
  b.in.core_clr[c0][kCoreClkAck] = true;
  b.step();
  b.expect(b.core_fault(c0, kCoreClkAck), "a raise in the cycle of a clear wins");
  // event in the cycle its set bit is cleared: not recorded
  b.in.clk_ack[c0] = true;
  b.in.core_clr[c0][kCoreClkAck] = true;
  b.step();
  b.expect(!b.core_fault(c0, kCoreClkAck), "an event while the bit is set is not recorded");
  b.in.clk_ack[c0] = true;
  b.step();
  b.expect(b.core_fault(c0, kCoreClkAck) && b.dut->raise, "next event raises again");
  b.drain();
  b.run(2);
}

// The two alert rail faults: response of a regulator timeout on their own
// rail only, sticky, logged with their code and the rail index, and raised
// again by a clear that meets the cause.
void directed_alert(Bench& b) {
  b.start();
  b.in.throttle = 5;
  for (int kind = kRailAlertStuck; kind <= kRailHandoff; ++kind) {
    const unsigned code = kind == kRailAlertStuck ? kAlertStuck : kHandoff;
    const int r0 = kind == kRailAlertStuck ? 0 : kRails - 1;
    bool& cause = kind == kRailAlertStuck ? b.in.alert_stuck[r0] : b.in.alert_handoff[r0];
    uint32_t stamp_write = b.in.stamp + 2;
    cause = true;
    b.step();
    b.expect(b.rail_fault(r0, kind) && b.dut->raise, "alert fault recorded in the cycle after the cause");
    for (int c = 0; c < kCores; ++c) {
      const bool want = rail_of(c) == r0;
      b.check(b.force(c) == want, "alert fault force", c, want, b.force(c));
      b.check(b.level(c) == (want ? 5u : 0u), "alert fault throttle", c, want ? 5 : 0, b.level(c));
    }
    for (int r = 0; r < kRails; ++r) {
      b.check(b.vfseq_rail(r) == (r == r0), "alert fault rail fail-safe", r, r == r0, b.vfseq_rail(r));
      b.check(b.agb_hold(r) == (r == r0), "alert fault agb hold", r, r == r0, b.agb_hold(r));
    }
    b.expect(!b.dut->pkg_failsafe, "an alert fault is not a package fail-safe");
    cause = false;
    b.run(4);
    b.expect(b.rail_fault(r0, kind) && b.vfseq_rail(r0), "alert fault sticky after its cause falls");
    std::vector<Entry> seen = b.drain();
    b.expect(seen.size() == 1 && seen[0] == (Entry{stamp_write, code, unsigned(r0)}),
             "alert fault logged with its code and the rail index");

    // clear with the cause present: low for one cycle, raised and logged again
    cause = true;
    b.in.rail_clr[r0][kind] = true;
    b.step();
    b.expect(!b.rail_fault(r0, kind) && b.vfseq_rail(r0), "bit low after the clear, rail still forced");
    b.step();
    b.expect(b.rail_fault(r0, kind) && b.dut->raise, "raised again with the cause present");
    b.run(2);
    seen = b.drain();
    b.expect(seen.size() == 1 && seen[0].code == code && seen[0].index == unsigned(r0),
             "the raise after the clear is logged again");
    cause = false;
    b.in.rail_clr[r0][kind] = true;
    b.step();
    b.expect(b.vfseq_rail(r0), "still forced in the cycle after the clear");
    b.step();
    b.expect(!b.vfseq_rail(r0) && !b.force(r0 * kPerRail) && b.level(r0 * kPerRail) == 0,
             "released two cycles after the clear with the cause gone");
  }

  // both faults of one rail in one cycle: code 11 before code 12
  const int r1 = kRails / 2;
  b.in.alert_stuck[r1] = b.in.alert_handoff[r1] = true;
  b.step();
  b.in.alert_stuck[r1] = b.in.alert_handoff[r1] = false;
  b.run(3);
  std::vector<Entry> seen = b.drain();
  b.expect(seen.size() == 2 && seen[0].code == kAlertStuck && seen[1].code == kHandoff &&
               seen[0].index == unsigned(r1) && seen[1].index == unsigned(r1),
           "both alert faults logged in code order");
  b.in.rail_clr[r1][kRailAlertStuck] = b.in.rail_clr[r1][kRailHandoff] = true;
  b.run(3);
  b.expect(b.outputs_zero(), "every record cleared after the alert faults");
}

// Fail-safe throttle follows the configuration, enable gating of the outputs.
void directed_failsafe(Bench& b) {
  b.start();
  int c0 = 0;
  b.in.throttle = 3;
  b.in.clk_fault[c0] = true;
  b.step();
  b.expect(b.force(c0) && b.level(c0) == 3 && b.core_fs(c0) && b.core_fault(c0, kCoreClkTimeout),
           "force, throttle and record in the cycle after the cause");
  b.in.throttle = 7;
  b.step();
  b.expect(b.level(c0) == 7, "throttle level follows the configuration by one cycle");
  b.in.throttle = 0;
  b.step();
  b.expect(b.force(c0) && b.level(c0) == 0, "throttle 0 still forces the ratio");
  b.in.throttle = 4;
  b.in.en_safe = false;
  b.step();
  b.expect(!b.force(c0) && b.level(c0) == 0 && b.core_fault(c0, kCoreClkTimeout),
           "disabled: outputs low, record held");
  b.in.en_safe = true;
  b.step();
  b.expect(b.force(c0) && b.level(c0) == 4, "enabled again: outputs back");
  b.in.clk_fault[c0] = false;
  b.in.core_clr[c0][kCoreClkTimeout] = true;
  b.step();
  b.expect(b.force(c0), "still forced in the cycle after the clear");
  b.step();
  b.expect(!b.force(c0) && b.level(c0) == 0, "released two cycles after the clear");
  b.drain();
}

// Every fault raised in one cycle is logged in code order, then index order.
void directed_log_order(Bench& b) {
  b.start();
  std::vector<std::pair<unsigned, unsigned>> order;
  for (int u = 0; u < kUnits; ++u) order.push_back({kOverrun, unsigned(u)});
  for (int k = 0; k < kRailAlertStuck; ++k)
    for (int r = 0; r < kRails; ++r) order.push_back({unsigned(kVrTimeout + k), unsigned(r)});
  for (int k = 0; k < kCoreKinds; ++k)
    for (int c = 0; c < kCores; ++c) order.push_back({unsigned(kClkTimeout + k), unsigned(c)});
  for (unsigned code = kAlertStuck; code <= kHandoff; ++code)
    for (int r = 0; r < kRails; ++r) order.push_back({code, unsigned(r)});

  auto raise_all = [&b]() {
    b.in.tick = true;
    for (int u = 0; u < kUnits; ++u) b.in.busy[u] = true;
    for (int r = 0; r < kRails; ++r) {
      b.in.vr_fault[r] = b.in.tel_stale[r] = b.in.didt_flag[r] = b.in.vr_ack[r] = true;
      b.in.alert_stuck[r] = b.in.alert_handoff[r] = true;
    }
    for (int c = 0; c < kCores; ++c) {
      b.in.sensor_bad[c] = b.in.clk_fault[c] = b.in.therm_fault[c] = true;
      b.in.therm_crit[c] = b.in.clk_ack[c] = true;
    }
  };
  auto clear_all = [&b]() {
    b.in.clear_causes();
    for (int c = 0; c < kCores; ++c)
      for (int k = 0; k < kCoreKinds; ++k) b.in.core_clr[c][k] = true;
    for (int r = 0; r < kRails; ++r)
      for (int k = 0; k < kRailKinds; ++k) b.in.rail_clr[r][k] = true;
    for (int u = 0; u < kUnits; ++u) b.in.pkg_clr[u] = true;
  };

  // popped every cycle from the first entry on
  raise_all();
  uint32_t first_write = b.in.stamp + 2;
  b.step();
  b.in.clear_causes();
  std::vector<Entry> seen;
  for (int k = 0; k < int(order.size()) + 8; ++k) {
    if (b.count() > 0) {
      seen.push_back(b.head());
      b.in.pop = true;
    }
    b.step();
  }
  bool same = seen.size() == order.size();
  for (size_t i = 0; same && i < order.size(); ++i) {
    same = seen[i].code == order[i].first && seen[i].index == order[i].second &&
           seen[i].stamp == first_write + uint32_t(i);
  }
  b.expect(same, "every fault of one cycle logged in code then index order, one per cycle");
  std::printf("log order: %zu faults in one cycle, %zu entries read\n", order.size(), seen.size());

  // not popped: the first 16 are kept and the rest dropped
  clear_all();
  b.run(3);
  raise_all();
  b.step();
  b.in.clear_causes();
  b.run(int(order.size()) + 4);
  b.check(b.count() == kDepth, "full log count", 0, kDepth, b.count());
  int64_t burst_drops = int64_t(order.size()) - kDepth;
  b.check(b.dut->log_overflow == burst_drops, "drops of one burst", 0, burst_drops, b.dut->log_overflow);
  seen = b.drain();
  same = seen.size() == size_t(kDepth);
  for (int i = 0; same && i < kDepth; ++i) {
    same = seen[i].code == order[i].first && seen[i].index == order[i].second;
  }
  b.expect(same, "the kept entries are the first 16 in order");
  clear_all();
  b.in.overflow_clr = true;
  b.run(3);
}

// Pop of an empty log, write and pop in one cycle on an empty and a full log.
void directed_pop(Bench& b) {
  b.start();
  b.in.pop = true;
  b.step();
  b.expect(b.count() == 0 && b.head().code == 0, "pop of an empty log does nothing");

  // write and pop in one cycle with the log empty
  b.in.clk_ack[0] = true;
  b.run(2);
  b.in.pop = true;  // the write cycle
  b.step();
  b.expect(b.count() == 1 && b.head().code == kClkAck, "write with a pop of an empty log lands");
  b.drain();

  // An acknowledge event is raised two cycles before its write cycle, after a
  // clear of its bit one cycle earlier.
  auto event = [&b](int i) {
    b.in.core_clr[i % kCores][kCoreClkAck] = true;
    b.step();
    b.in.clk_ack[i % kCores] = true;
    b.step();
    b.step();
  };
  for (int i = 0; i < kDepth; ++i) event(i);
  b.step();
  b.check(b.count() == kDepth, "log full", 0, kDepth, b.count());

  // write cycle with a pop on the full log
  Entry head = b.head();
  int64_t before = b.model.full_write_pop;
  b.in.core_clr[kDepth % kCores][kCoreClkAck] = true;
  b.step();
  b.in.clk_ack[kDepth % kCores] = true;
  b.step();
  b.step();
  b.in.pop = true;
  b.step();
  b.expect(b.count() == kDepth && !b.dut->log_drop && b.dut->log_overflow == 0,
           "write and pop on a full log: both take effect, no drop");
  b.expect(!(b.head() == head) && b.model.full_write_pop == before + 1, "head advanced by the pop");

  // write cycle without a pop on the full log
  event(kDepth + 1);
  b.step();
  b.expect(b.count() == kDepth && b.dut->log_drop && b.dut->log_overflow == 1,
           "write to a full log without a pop is dropped");
  b.step();
  b.expect(!b.dut->log_drop, "log_drop is a one-cycle pulse");
  b.drain();
  b.in.overflow_clr = true;
  b.step();
  b.expect(b.dut->log_overflow == 0, "overflow cleared");
}

// Overflow saturation at 0xFFFF and its clear, with a drop in the same cycle.
void directed_overflow(Bench& b) {
  b.start();
  // every level cause held, every bit cleared every other cycle, so a flag is
  // pending in every cycle
  for (int c = 0; c < kCores; ++c) b.in.therm_crit[c] = true;
  for (int r = 0; r < kRails; ++r) b.in.tel_stale[r] = true;
  auto churn = [&b]() {
    if (b.cycle % 2 == 0) {
      for (int c = 0; c < kCores; ++c) b.in.core_clr[c][kCoreCrit] = true;
      for (int r = 0; r < kRails; ++r) b.in.rail_clr[r][kRailTelStale] = true;
    }
  };
  int64_t guard = 0;
  while (b.dut->log_overflow < kOverflowMax && guard++ < 200000) {
    churn();
    b.step();
  }
  b.expect(b.dut->log_overflow == kOverflowMax, "overflow reaches 0xFFFF");
  for (int k = 0; k < 20; ++k) {
    churn();
    b.step();
  }
  b.expect(b.dut->log_overflow == kOverflowMax && b.model.saturated > 0, "overflow saturates");
  // clear in a cycle with a drop: becomes 1
  bool done = false;
  for (int k = 0; k < 50 && !done; ++k) {
    churn();
    b.in.overflow_clr = true;
    bool drop_now = b.model.pick_valid && b.model.log.size() == size_t(kDepth);
    b.step();
    if (drop_now) {
      b.expect(b.dut->log_overflow == 1, "clear and drop in one cycle give 1");
      done = true;
    }
  }
  b.expect(done, "a clear met a drop");
  // clear without a drop
  b.in.clear_causes();
  b.run(4 * (kCores + kRails));
  b.in.overflow_clr = true;
  b.step();
  b.expect(b.dut->log_overflow == 0, "overflow cleared");
  b.drain();
}

// Detection is off while disabled, clears and pops still act.
void directed_disabled(Bench& b) {
  b.start();
  b.in.therm_fault[0] = true;
  b.run(4);
  b.expect(b.count() == 1, "one entry before the disable");
  b.in.en_block = false;
  for (int c = 0; c < kCores; ++c) b.in.clk_fault[c] = b.in.clk_ack[c] = true;
  b.in.tick = true;
  for (int u = 0; u < kUnits; ++u) b.in.busy[u] = true;
  b.run(3);
  b.in.en_block = true;
  b.in.en_safe = false;
  for (int c = 0; c < kCores; ++c) b.in.clk_ack[c] = true;
  b.in.tick = true;
  b.run(5);
  bool none = !b.dut->pkg_failsafe;
  for (int c = 0; c < kCores; ++c) none = none && !b.core_fault(c, kCoreClkTimeout) && !b.force(c);
  b.expect(none, "no raise and no force while disabled");
  b.expect(b.core_fault(0, kCoreTherm), "records hold while disabled");
  b.in.pop = true;
  b.in.therm_fault[0] = false;
  b.in.core_clr[0][kCoreTherm] = true;
  b.step();
  b.expect(b.count() == 0 && !b.core_fault(0, kCoreTherm), "pop and clear act while disabled");
  // Two faults raised just before the disable: the first waits in the pick
  // register and the second in its pending flag.
  b.in.clear_causes();
  b.in.en_safe = true;
  b.in.clk_ack[1 % kCores] = true;
  b.in.vr_ack[0] = true;
  b.step();
  b.step();  // VR_ACK picked in this cycle
  b.in.en_safe = false;
  b.run(6);
  b.expect(b.count() == 0, "nothing written while disabled");
  b.in.en_safe = true;
  uint32_t stamp = b.in.stamp;
  b.step();
  b.expect(b.count() == 1 && b.head() == (Entry{stamp, kVrAck, 0}),
           "pick register written at enable with the stamp of that cycle");
  b.step();
  b.expect(b.count() == 2, "the flag pending over the disable is logged after it");
  std::vector<Entry> seen = b.drain();
  b.expect(seen.size() == 2 && seen[1] == (Entry{stamp + 1, kClkAck, unsigned(1 % kCores)}),
           "second entry in the cycle after the first");
  b.in.clear_causes();
  b.drain();
}

// Reset in mid-traffic, and a fault in the first cycle after reset.
void directed_reset(Bench& b) {
  b.start();
  for (int c = 0; c < kCores; c += 2) b.in.therm_fault[c] = true;
  for (int r = 0; r < kRails; ++r) b.in.vr_fault[r] = true;
  b.in.tick = true;
  b.in.busy[1] = true;
  b.run(10);
  b.expect(b.count() > 0 && b.force(0), "traffic before the reset");
  b.reset(3);
  b.expect(b.outputs_zero(), "everything zero in reset");
  // causes still high in the first cycle after reset are raised from there
  uint32_t first = b.in.stamp;
  b.step();
  b.expect(b.rail_fault(0, kRailVrTimeout) && b.dut->raise, "raised in the first cycle after reset");
  b.run(2);
  b.expect(b.count() == 1 && b.head() == (Entry{first + 2, kVrTimeout, 0}),
           "first entry after reset, written two cycles after the raise");
  b.in.clear_causes();
  b.reset(1);
  b.in.en_safe = false;
  b.in.clk_fault[0] = true;
  b.run(5);
  b.expect(b.outputs_zero(), "nothing raised after reset while disabled");
  b.in.clear_causes();
  b.in.en_safe = true;
}

// RANDOM

void random_run(Bench& b, int cycles) {
  b.start();
  double rate = 0.002;
  int pop_mode = 1;
  for (int k = 0; k < cycles; ++k) {
    Inputs& in = b.in;
    if (b.chance(1.0 / 2000)) rate = b.chance(0.3) ? 0.05 : (b.chance(0.5) ? 0.002 : 0.0002);
    if (b.chance(1.0 / 1500)) pop_mode = b.irand(0, 3);
    if (b.chance(1.0 / 3000)) in.en_safe = !in.en_safe;
    if (!in.en_safe && b.chance(1.0 / 100)) in.en_safe = true;
    if (b.chance(1.0 / 8000)) in.en_block = false;
    if (!in.en_block && b.chance(1.0 / 40)) in.en_block = true;
    if (b.chance(1.0 / 500)) in.throttle = unsigned(b.irand(0, 7));
    if (b.chance(1.0 / 300)) in.tick = true;
    if (b.chance(1.0 / 5000)) in.stamp = uint32_t(b.rng());

    auto flip = [&](bool& v, double p_on, double p_off) {
      if (!v && b.chance(p_on)) v = true;
      else if (v && b.chance(p_off)) v = false;
    };
    for (int u = 0; u < kUnits; ++u) flip(in.busy[u], 0.01, 0.01);
    for (int r = 0; r < kRails; ++r) {
      flip(in.vr_fault[r], rate, 0.01);
      flip(in.tel_stale[r], rate, 0.01);
      flip(in.didt_flag[r], rate, 0.005);
      flip(in.alert_stuck[r], rate, 0.005);
      flip(in.alert_handoff[r], rate, 0.01);
      in.vr_ack[r] = b.chance(rate);
      in.vr_timeout_evt[r] = b.chance(0.01);
    }
    for (int c = 0; c < kCores; ++c) {
      flip(in.clk_fault[c], rate, 0.01);
      flip(in.therm_fault[c], rate, 0.005);
      flip(in.therm_crit[c], rate, 0.02);
      flip(in.sensor_bad[c], rate * 4, 0.01);
      flip(in.sensor_off[c], 0.0005, 0.002);
      flip(in.therm_warn[c], 0.01, 0.01);
      in.clk_ack[c] = b.chance(rate);
      in.clk_timeout_evt[c] = b.chance(0.005);
    }
    // clears: firmware clearing what it sees, sometimes all at once
    double clr = b.chance(0.002) ? 1.0 : 0.01;
    for (int c = 0; c < kCores; ++c)
      for (int kk = 0; kk < kCoreKinds; ++kk) in.core_clr[c][kk] = b.chance(clr);
    for (int r = 0; r < kRails; ++r)
      for (int kk = 0; kk < kRailKinds; ++kk) in.rail_clr[r][kk] = b.chance(clr);
    for (int u = 0; u < kUnits; ++u) in.pkg_clr[u] = b.chance(clr);
    double pop_p[] = {0.0, 0.05, 0.5, 1.0};
    in.pop = b.chance(pop_p[pop_mode]);
    in.overflow_clr = b.chance(0.003);
    if (b.chance(1.0 / 20000)) {
      b.reset(b.irand(1, 3));
    }
    b.step();
  }
  b.in.clear_causes();
  b.run(4);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const unsigned seed = static_cast<unsigned>(tb_plusarg("seed", 1));
  const int cycles = static_cast<int>(tb_plusarg("cycles", 100000));

  auto* dut = new Vtb_safe_top;
  Bench b(dut, seed);
  dut->clk = 0;
  dut->rst_n = 0;
  dut->eval();

  struct Named {
    const char* name;
    void (*fn)(Bench&);
  } directed[] = {
      {"each_code", directed_each_code}, {"containment", directed_containment},
      {"clear", directed_clear},         {"failsafe", directed_failsafe},
      {"log_order", directed_log_order}, {"pop", directed_pop},
      {"overflow", directed_overflow},   {"disabled", directed_disabled},
      {"reset", directed_reset},         {"alert", directed_alert},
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

  const Model& m = b.model;
  std::printf("coverage: writes %lld, drops %lld, full write+pop %lld, empty pops %lld, clear+raise %lld, "
              "merged %lld, take+raise %lld, saturated %lld, clear+drop %lld\n",
              (long long)m.writes, (long long)m.drops, (long long)m.full_write_pop, (long long)m.empty_pops,
              (long long)m.clear_raise, (long long)m.merged, (long long)m.take_raise, (long long)m.saturated,
              (long long)m.clr_drop);
  bool exercised = m.writes > 0 && m.drops > 0 && m.full_write_pop > 0 && m.empty_pops > 0 &&
                   m.clear_raise > 0 && m.merged > 0 && m.take_raise > 0 && m.saturated > 0 && m.clr_drop > 0;
  for (int code = kOverrun; code <= kHandoff; ++code) {
    std::printf("raises of code %2d: %lld\n", code, (long long)m.raises_by_code[code]);
    exercised = exercised && m.raises_by_code[code] > 0;
  }
  if (!exercised) std::printf("stimulus did not reach every behaviour\n");
  dut->final();
  delete dut;
  if (b.errors == 0 && exercised) {
    std::printf("PASS: %lld checks, %lld cycles, seed %u\n", (long long)b.checks, (long long)b.cycle, seed);
    return 0;
  }
  std::printf("FAIL: %lld errors in %lld checks, seed %u\n", (long long)b.errors, (long long)b.checks, seed);
  return 1;
}
