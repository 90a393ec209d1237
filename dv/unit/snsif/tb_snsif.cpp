#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "../tb_plusarg.h"
#include "Vtb_snsif_top.h"
#include "verilated.h"
#include "tb_port_bits.h"

#ifndef LM_NUM_CORES
#define LM_NUM_CORES 32
#endif
#ifndef LM_NUM_RAILS
#define LM_NUM_RAILS 4
#endif
#ifndef LM_SENSOR_W
#define LM_SENSOR_W 8
#endif

namespace {

constexpr int kCores = LM_NUM_CORES;
constexpr int kRails = LM_NUM_RAILS;
constexpr int kPerRail = kCores / kRails;
constexpr int kSensorW = LM_SENSOR_W;
constexpr int kBaseW = kSensorW + 9;
constexpr int kLevels = 2;
constexpr int kVisitCycles = 6;
constexpr int64_t kCodeMax = (1 << kSensorW) - 1;
constexpr unsigned kOwnMax = 255;  // own drop, u4.4
constexpr unsigned kPowerMax = (1u << 24) - 1;

enum State { kAcquire = 0, kWarmup = 1, kActive = 3 };

// Shift change met by a warm-up visit
enum Resize { kResizeNone, kResizeRaised, kResizeKept, kResizeHeld };

int64_t floor_shift(int64_t x, unsigned n) {
  // floor(x / 2^n) for either sign
  if (x >= 0) return x >> n;
  return -((-x + (int64_t(1) << n) - 1) >> n);
}

int64_t clamp64(int64_t x, int64_t lo, int64_t hi) { return std::min(std::max(x, lo), hi); }

// Own-drop estimate as the Fast path document writes it: q is 2^17 / (2i + 1)
// rounded, for the entry i of the interval mean, entries below 16 reading 16.
unsigned own_recip(unsigned vmean) {
  unsigned i = std::max(vmean >> 6, 16u);
  return unsigned(std::lround(131072.0 / double(2 * i + 1)));
}

unsigned own_estimate(uint64_t power, unsigned vmean, unsigned gain) {
  uint64_t x = (power * own_recip(vmean)) >> 12;
  uint64_t e = (x * gain + 32768) >> 16;
  return unsigned(std::min<uint64_t>(e, kOwnMax));
}

struct Config {
  bool en_block = true;
  bool en_droop = true;
  unsigned vote = 2;
  unsigned base_shift = 3;
  unsigned freeze_max = 200;
  unsigned warmup = 4;
  unsigned range_lo = 4;
  unsigned range_hi = kCodeMax - 4;
  unsigned range_limit = 4;
  unsigned stuck_window = 0;
  int margin_set[kLevels] = {6, 3};  // signed voltage codes
  int margin_rel[kLevels] = {8, 5};
  bool l1_ref = false;  // level 1 on Vnet
  unsigned l1_window = 32;
  std::vector<bool> sensor_off = std::vector<bool>(kCores, false);
  std::vector<unsigned> k_gain = std::vector<unsigned>(kRails, 0);
  std::vector<unsigned> ir_gain = std::vector<unsigned>(kRails, 0);
  bool en_pmeter = false;
  std::vector<unsigned> own_gain = std::vector<unsigned>(kRails, 0);
  std::vector<unsigned> own_worst = std::vector<unsigned>(kRails, 0);
  bool intake_en() const { return en_block && en_droop; }
  bool meter_on() const { return en_block && en_pmeter; }
};

// Least warm-up count at a shift, 2^(shift + 2) updates
unsigned warm_floor(unsigned shift) { return 4u << shift; }

// Warm-up count loaded at admission
unsigned warm_count(const Config& c) { return std::max(c.warmup, warm_floor(c.base_shift)); }

struct Inputs {
  std::vector<unsigned> code = std::vector<unsigned>(kCores, 0);
  Config cfg;
  std::vector<bool> bad_clr = std::vector<bool>(kCores, false);
  std::vector<unsigned> vmodel = std::vector<unsigned>(kRails, 0);
  std::vector<bool> valid = std::vector<bool>(kRails, true);
  std::vector<unsigned> need = std::vector<unsigned>(kRails, 0);
  std::vector<unsigned> curr = std::vector<unsigned>(kRails, 0);
  std::vector<bool> tel_stale = std::vector<bool>(kRails, false);
  std::vector<bool> vr_fault = std::vector<bool>(kRails, false);
  std::vector<bool> vr_busy = std::vector<bool>(kRails, false);
  std::vector<unsigned> vr_req = std::vector<unsigned>(kRails, 0);
  bool tick = false;
  bool busy = false;
  std::vector<unsigned> power = std::vector<unsigned>(kCores, 0);
  std::vector<unsigned> vmean = std::vector<unsigned>(kRails, 0);
};

struct Outputs {
  bool set[kCores][kLevels] = {};
  bool hold[kCores][kLevels] = {};
  bool rail_set[kRails][kLevels] = {};
  bool rail_hold[kRails][kLevels] = {};
  bool ready = false;
  unsigned need[kRails] = {};
  bool bad[kCores] = {};
  bool warm[kCores] = {};
  bool blind[kRails] = {};
  bool timeout[kRails] = {};
  bool agb_droop[kRails] = {};
  int64_t baseline[kCores] = {};
};

// One visit of the shared datapath, from its start cycle to its write.
struct Visit {
  int sensor = 0;
  int64_t start = 0;
  unsigned vmodel = 0, curr = 0, need = 0, k = 0, g = 0, drop = 0;
  int mset[kLevels] = {}, mrel[kLevels] = {};
  bool l1_ref = false;
  bool valid = false;
  int64_t base = 0;
  unsigned warm = 0;
  unsigned shift = 0;  // N, the shift of the warm-up count
  int resize = kResizeNone;
  int state = kAcquire;
  unsigned tset[kLevels] = {}, trel[kLevels] = {};
};

class Model {
 public:
  // Values in the current cycle
  std::vector<unsigned> code_s0 = std::vector<unsigned>(kCores, 0);
  std::vector<unsigned> code_prev = std::vector<unsigned>(kCores, 0);
  std::vector<bool> bad, changed;
  std::vector<int> state;
  std::vector<bool> active_prev;
  std::vector<int64_t> base;
  std::vector<unsigned> warm, shift, used_need, range_count;
  std::vector<std::vector<unsigned>> tset, trel;
  unsigned window = 0;
  std::vector<unsigned> freeze, vnet_count, run;
  std::vector<bool> frozen_prev, track_held, held;
  std::vector<std::vector<bool>> rail_level;
  Outputs out;
  std::vector<unsigned> vote_eff;
  std::vector<unsigned> need_stage;
  std::deque<Visit> visits;
  // Own drop: estimates, valid bits, the pass and the cores in flight
  struct Flight {
    int core;
    unsigned value;
    int64_t write;
  };
  std::vector<unsigned> est;
  std::vector<bool> own_valid;
  std::deque<Flight> flight;
  bool pass_on = false;
  int pass_core = 0;
  bool sched_on = false;
  int64_t sched_start = 0;
  int64_t cycle = 0;
  // Written warm-up visits that met a change of shift, over every reset
  int64_t n_resize_raised = 0, n_resize_kept = 0, n_resize_held = 0;

  Model() { reset(); }

  void reset() {
    bad.assign(kCores, false);
    changed.assign(kCores, true);
    state.assign(kCores, kAcquire);
    active_prev.assign(kCores, false);
    base.assign(kCores, 0);
    warm.assign(kCores, 0);
    shift.assign(kCores, 0);
    used_need.assign(kCores, 0);
    range_count.assign(kCores, 0);
    tset.assign(kCores, std::vector<unsigned>(kLevels, 0));
    trel.assign(kCores, std::vector<unsigned>(kLevels, 0));
    window = 0;
    freeze.assign(kRails, 0);
    vnet_count.assign(kRails, 0);
    run.assign(kCores, 0);
    frozen_prev.assign(kRails, false);
    track_held.assign(kRails, false);
    held.assign(kRails, false);
    rail_level.assign(kRails, std::vector<bool>(kLevels, false));
    out = Outputs();
    for (int r = 0; r < kRails; ++r) out.blind[r] = true;
    vote_eff.assign(kRails, 1);
    need_stage.assign(kRails, 0);
    visits.clear();
    est.assign(kCores, 0);
    own_valid.assign(kCores, false);
    flight.clear();
    pass_on = false;
    pass_core = 0;
    sched_on = false;
  }

  unsigned own_in_use(int s, const Config& c) const {
    return own_valid[s] ? est[s] : c.own_worst[s / kPerRail];
  }

  // Input flop only, for cycles spent in reset
  void reset_edge(const Inputs& in) {
    code_prev = code_s0;
    code_s0 = in.code;
    cycle++;
  }

  void edge(const Inputs& in) {
    const Config& c = in.cfg;
    const bool en = c.intake_en();
    std::vector<bool> admitted(kCores), enabled(kCores), in_range(kCores);
    for (int s = 0; s < kCores; ++s) {
      admitted[s] = en && !c.sensor_off[s] && in.valid[s / kPerRail];
      enabled[s] = admitted[s] && !bad[s];
      in_range[s] = code_s0[s] >= c.range_lo && code_s0[s] <= c.range_hi;
    }

    // Range and stuck checks
    const bool window_on = en && c.stuck_window != 0;
    const bool window_end = window_on && window >= c.stuck_window - 1;
    std::vector<bool> bad_next(kCores), changed_next(kCores);
    std::vector<unsigned> range_next(kCores);
    for (int s = 0; s < kCores; ++s) {
      bool range_fault = enabled[s] && !in_range[s] && range_count[s] + 1 >= c.range_limit;
      bool changed_now = changed[s] || code_s0[s] != code_prev[s];
      bool stuck_fault = enabled[s] && window_end && !changed_now;
      bad_next[s] = in.bad_clr[s] ? false : (bad[s] || range_fault || stuck_fault);
      changed_next[s] = !enabled[s] ? true : (window_end ? false : changed_now);
      range_next[s] = (!enabled[s] || in_range[s]) ? 0 : std::min(range_count[s] + 1, 255u);
    }
    unsigned window_next = (!window_on || window_end) ? 0 : window + 1;

    // Rail levels, rail hold and freeze
    std::vector<bool> need_droop(kRails), vnet_droop(kRails), frozen_need(kRails), frozen(kRails);
    std::vector<bool> track_held_next(kRails), held_next(kRails);
    std::vector<unsigned> freeze_next(kRails), vnet_next(kRails);
    std::vector<std::vector<bool>> level_next = rail_level;
    for (int r = 0; r < kRails; ++r) {
      need_droop[r] = rail_level[r][1] || (rail_level[r][0] && !c.l1_ref);
      vnet_droop[r] = rail_level[r][0] && c.l1_ref;
      frozen_need[r] = need_droop[r] && freeze[r] < c.freeze_max;
      bool frozen_vnet = vnet_droop[r] && vnet_count[r] < c.l1_window;
      frozen[r] = frozen_need[r] || frozen_vnet || track_held[r];
      freeze_next[r] = need_droop[r] ? std::min(freeze[r] + 1, 65535u) : 0;
      vnet_next[r] = vnet_droop[r] ? std::min(vnet_count[r] + 1, 255u) : 0;
      for (int l = 0; l < kLevels; ++l)
        level_next[r][l] = en && (out.rail_set[r][l] || (rail_level[r][l] && out.rail_hold[r][l]));
      track_held_next[r] = in.vr_fault[r] || in.tel_stale[r] || in.vr_busy[r];
      held_next[r] = in.vr_fault[r] || in.tel_stale[r] ||
                     (in.vr_busy[r] && in.vmodel[r] == in.vr_req[r] * 16);
    }

    // Visit schedule
    if (!en) {
      visits.clear();
      sched_on = false;
    } else {
      if (!sched_on) {
        sched_on = true;
        sched_start = cycle;
      }
      int64_t since = cycle - sched_start;
      if (since % kVisitCycles == 0) {
        Visit v;
        v.sensor = int((since / kVisitCycles) % kCores);
        v.start = cycle;
        int r = v.sensor / kPerRail;
        v.vmodel = in.vmodel[r];
        v.curr = in.curr[r];
        v.need = in.need[r];
        v.k = c.k_gain[r];
        v.g = c.ir_gain[r];
        v.drop = own_in_use(v.sensor, c);
        for (int l = 0; l < kLevels; ++l) {
          v.mset[l] = c.margin_set[l];
          v.mrel[l] = c.margin_rel[l];
        }
        v.l1_ref = c.l1_ref;
        visits.push_back(v);
      }
    }
    int write_sensor = -1;
    Visit written;
    for (auto& v : visits) {
      int s = v.sensor;
      if (cycle == v.start + 5) {
        v.valid = enabled[s];
        compute(v, c, code_s0[s], frozen[s / kPerRail]);
      } else if (cycle > v.start + 5) {
        v.valid = v.valid && enabled[s];
      }
      if (cycle == v.start + 11 && v.valid) {
        write_sensor = s;
        written = v;
      }
    }
    while (!visits.empty() && visits.front().start + 11 <= cycle) visits.pop_front();

    // Sensor state
    std::vector<int> state_next = state;
    for (int s = 0; s < kCores; ++s) {
      if (!admitted[s] || bad_next[s]) {
        state_next[s] = kAcquire;
      } else if (s == write_sensor) {
        state_next[s] = written.state;
      }
    }

    // Flags and votes from this cycle's code
    Outputs next;
    std::vector<unsigned> run_next(kCores);
    for (int s = 0; s < kCores; ++s) {
      bool counted = state[s] == kActive && active_prev[s];
      for (int l = 0; l < kLevels; ++l) {
        next.set[s][l] = counted && in_range[s] && code_s0[s] < tset[s][l];
        next.hold[s][l] = counted && in_range[s] && code_s0[s] < trel[s][l];
      }
      bool masked = c.l1_ref && (run[s] >= c.l1_window || held[s / kPerRail]);
      run_next[s] = next.hold[s][0] ? std::min(run[s] + 1, 255u) : 0;
      if (masked) {
        next.set[s][0] = false;
        next.hold[s][0] = false;
      }
    }
    std::vector<unsigned> vote_next(kRails);
    for (int r = 0; r < kRails; ++r) {
      unsigned healthy = 0;
      for (int i = 0; i < kPerRail; ++i) healthy += state[r * kPerRail + i] == kActive;
      vote_next[r] = std::max(1u, std::min(c.vote, healthy));
      for (int l = 0; l < kLevels; ++l) {
        unsigned nset = 0, nhold = 0;
        for (int i = 0; i < kPerRail; ++i) {
          nset += next.set[r * kPerRail + i][l];
          nhold += next.hold[r * kPerRail + i][l];
        }
        next.rail_set[r][l] = nset >= vote_eff[r];
        next.rail_hold[r][l] = nhold >= vote_eff[r];
      }
      bool sees = false;
      for (int i = 0; i < kPerRail; ++i) {
        int s = r * kPerRail + i;
        if (enabled[s] && state[s] == kActive) sees = true;
      }
      next.blind[r] = !sees;
    }
    bool warming = false;
    for (int s = 0; s < kCores; ++s) warming = warming || (enabled[s] && state[s] != kActive);
    bool all_valid = true;
    for (int r = 0; r < kRails; ++r) all_valid = all_valid && in.valid[r];
    next.ready = !warming && all_valid;

    // Need report, two stages, or one on a rail with no enabled sensor
    std::vector<unsigned> stage_next(kRails);
    for (int r = 0; r < kRails; ++r) {
      bool any = false;
      unsigned low = 255;
      for (int i = 0; i < kPerRail; ++i) {
        int s = r * kPerRail + i;
        if (enabled[s]) {
          any = true;
          low = std::min(low, used_need[s]);
        }
      }
      stage_next[r] = any ? low : in.need[r];
      next.need[r] = any ? need_stage[r] : in.need[r];
    }

    // Own-drop pass. A tick drops every core in flight and stops the reads.
    const bool meter_on = c.meter_on();
    const bool fresh = in.tick && !in.busy && meter_on;
    if (in.tick) flight.clear();
    const bool read = pass_on && !in.tick;
    if (read) {
      int r = pass_core / kPerRail;
      flight.push_back({pass_core, own_estimate(in.power[pass_core], in.vmean[r], c.own_gain[r]),
                        cycle + 3});
    }
    std::vector<bool> wrote(kCores, false);
    std::vector<unsigned> est_next = est;
    while (!flight.empty() && flight.front().write == cycle) {
      est_next[flight.front().core] = flight.front().value;
      wrote[flight.front().core] = true;
      flight.pop_front();
    }
    if (fresh) {
      pass_on = true;
      pass_core = 0;
    } else if (in.tick) {
      pass_on = false;
    } else if (read) {
      if (pass_core == kCores - 1) {
        pass_on = false;
      } else {
        pass_core++;
      }
    }
    for (int s = 0; s < kCores; ++s) {
      own_valid[s] = meter_on && !(in.tick && in.busy) && (own_valid[s] || wrote[s]);
    }
    est = est_next;

    // Commit
    if (write_sensor >= 0) {
      int s = write_sensor;
      base[s] = written.base;
      warm[s] = written.warm;
      shift[s] = written.shift;
      n_resize_raised += written.resize == kResizeRaised;
      n_resize_kept += written.resize == kResizeKept;
      n_resize_held += written.resize == kResizeHeld;
      used_need[s] = written.need;
      for (int l = 0; l < kLevels; ++l) {
        tset[s][l] = written.tset[l];
        trel[s][l] = written.trel[l];
      }
    }
    for (int s = 0; s < kCores; ++s) active_prev[s] = state[s] == kActive;
    bad = bad_next;
    changed = changed_next;
    range_count = range_next;
    window = window_next;
    freeze = freeze_next;
    vnet_count = vnet_next;
    run = run_next;
    for (int r = 0; r < kRails; ++r) {
      next.timeout[r] = frozen_prev[r] && need_droop[r] && !frozen_need[r];
      frozen_prev[r] = frozen_need[r];
      next.agb_droop[r] = level_next[r][1] || (level_next[r][0] && !c.l1_ref);
    }
    rail_level = level_next;
    track_held = track_held_next;
    held = held_next;
    state = state_next;
    vote_eff = vote_next;
    need_stage = stage_next;
    for (int s = 0; s < kCores; ++s) {
      next.bad[s] = bad[s];
      next.warm[s] = state[s] == kActive;
      next.baseline[s] = base[s];
    }
    out = next;
    code_prev = code_s0;
    code_s0 = in.code;
    cycle++;
  }

 private:
  void compute(Visit& v, const Config& c, unsigned code, bool frozen) {
    int s = v.sensor;
    int64_t ir = (int64_t(v.g) * v.curr) >> 16;
    int64_t vnet = v.vmodel >= ir ? v.vmodel - ir : 0;
    int64_t vcore = vnet >= v.drop ? vnet - v.drop : 0;
    int64_t kv = (int64_t(v.k) * vcore + 8) >> 4;
    int64_t res = clamp64(int64_t(code) * 256 - kv, -(int64_t(1) << (kSensorW + 8)),
                          (int64_t(1) << (kSensorW + 8)) - 1);
    bool in_range = code >= c.range_lo && code <= c.range_hi;
    bool upd = in_range && !frozen;
    int64_t b = base[s];
    unsigned w = warm[s];
    unsigned n = shift[s];
    int st = state[s];
    auto ewma = [&](int64_t old) {
      int64_t d = res - old;
      int64_t h = c.base_shift ? (int64_t(1) << (c.base_shift - 1)) : 0;
      return old + floor_shift(d + h, c.base_shift);
    };
    v.base = b;
    v.warm = w;
    v.shift = n;
    v.state = st;
    const bool changed_shift = st == kWarmup && c.base_shift != n;
    if (changed_shift && !upd) v.resize = kResizeHeld;
    if (upd) {
      if (st == kAcquire) {
        v.base = res;
        v.warm = warm_count(c);
        v.shift = c.base_shift;
        v.state = kWarmup;
      } else if (st == kWarmup) {
        // A change of shift first raises the count to the floor of the new one
        unsigned count = changed_shift ? std::max(w, warm_floor(c.base_shift)) : w;
        if (changed_shift) v.resize = count > w ? kResizeRaised : kResizeKept;
        v.base = ewma(b);
        v.warm = count ? count - 1 : 0;
        v.shift = c.base_shift;
        v.state = count <= 1 ? kActive : kWarmup;
      } else {
        v.base = ewma(b);
      }
    }
    for (int l = 0; l < kLevels; ++l) {
      // Level 2 on need, level 1 on need or on Vnet, with KV for K x Vnet
      bool on_vnet = l == 0 && v.l1_ref;
      int64_t oset = on_vnet ? kv + int64_t(v.k) * v.mset[l] : int64_t(v.k) * (int64_t(v.need) + v.mset[l]);
      int64_t orel = on_vnet ? kv + int64_t(v.k) * v.mrel[l] : int64_t(v.k) * (int64_t(v.need) + v.mrel[l]);
      v.tset[l] = unsigned(clamp64(floor_shift(v.base + oset, 8), 0, int64_t(1) << kSensorW));
      v.trel[l] = unsigned(clamp64(floor_shift(v.base + orel, 8), 0, int64_t(1) << kSensorW));
    }
  }
};

// SENSOR PLANT

struct Sensor {
  double offset = 0.0;  // codes
  double noise = 0.8;
  int fault = 0;  // 0 none, 1 stuck, 2 high, 3 low
  unsigned stuck_code = 0;
  double dip = 0.0;  // own droop in voltage codes
  double own = 0.0;  // drop across the core's own resistance, voltage codes
};

class Bench {
 public:
  Vtb_snsif_top* dut;
  Model model;
  Inputs in;
  std::mt19937 rng;
  std::vector<Sensor> sensor = std::vector<Sensor>(kCores);
  std::vector<double> rail_dip = std::vector<double>(kRails, 0.0);
  int64_t checks = 0;
  int64_t errors = 0;
  int64_t cycle = 0;
  bool in_reset = false;
  // event counts, to show that the stimulus reached each behaviour
  int64_t n_set = 0, n_rail_set = 0, n_bad = 0, n_ready = 0, n_timeout = 0, n_own_valid = 0;
  // Meter ticks: period in cycles (0 for none) and the busy cycles after each
  int tick_period = 0;
  int busy_cycles = 0;
  int64_t next_tick = 0;
  int64_t last_tick = -1000000;
  bool ticked = false;  // the last cycle stepped was a tick
  std::vector<int64_t> n_rail = std::vector<int64_t>(kRails, 0);

  explicit Bench(Vtb_snsif_top* d, unsigned seed) : dut(d), rng(seed) {
    for (int r = 0; r < kRails; ++r) {
      in.cfg.k_gain[r] = default_k();
      in.cfg.ir_gain[r] = 0;
      in.vmodel[r] = 160 * 16;
      in.need[r] = 150;
    }
    for (auto& s : sensor) s.offset = uniform(-0.05, 0.05) * kCodeMax;
  }

  static unsigned default_k() {
    // about 0.6 of the code range at 160 voltage codes
    return unsigned(std::lround(0.6 * double(1 << kSensorW) / 160.0 * 256.0));
  }

  double uniform(double a, double b) { return std::uniform_real_distribution<double>(a, b)(rng); }
  int irand(int a, int b) { return std::uniform_int_distribution<int>(a, b)(rng); }
  bool chance(double p) { return uniform(0.0, 1.0) < p; }

  unsigned sensor_code(int s) {
    const Sensor& sn = sensor[s];
    if (sn.fault == 1) return sn.stuck_code;
    if (sn.fault == 2) return kCodeMax;
    if (sn.fault == 3) return 0;
    int r = s / kPerRail;
    double k = in.cfg.k_gain[r] / 256.0;
    double ir = double((int64_t(in.cfg.ir_gain[r]) * in.curr[r]) >> 16) / 16.0;
    double v = in.vmodel[r] / 16.0 - ir - rail_dip[r] - sn.dip - sn.own;
    double code = k * v + sn.offset + uniform(-sn.noise, sn.noise);
    return unsigned(clamp64(std::llround(code), 0, kCodeMax));
  }

  void drive() {
    for (int s = 0; s < kCores; ++s) in.code[s] = sensor_code(s);
    const Config& c = in.cfg;
    dut->en_block = c.en_block;
    dut->en_droop = c.en_droop;
    dut->vote = c.vote;
    dut->base_shift = c.base_shift;
    dut->freeze_max = c.freeze_max;
    dut->warmup = c.warmup;
    dut->range_lo = c.range_lo;
    dut->range_hi = c.range_hi;
    dut->range_limit = c.range_limit;
    dut->stuck_window = c.stuck_window;
    dut->margin_set = (unsigned(c.margin_set[0]) & 0xFFu) | ((unsigned(c.margin_set[1]) & 0xFFu) << 8);
    dut->margin_rel = (unsigned(c.margin_rel[0]) & 0xFFu) | ((unsigned(c.margin_rel[1]) & 0xFFu) << 8);
    dut->l1_ref = c.l1_ref;
    dut->l1_window = c.l1_window;
    for (int s = 0; s < kCores; ++s) {
      put_bits(dut->code, s * kSensorW, kSensorW, in.code[s]);
      put_bits(dut->sensor_off, s, 1, c.sensor_off[s]);
      put_bits(dut->bad_clr, s, 1, in.bad_clr[s]);
    }
    for (int r = 0; r < kRails; ++r) {
      put_bits(dut->k_gain, r * 10, 10, c.k_gain[r]);
      put_bits(dut->ir_gain, r * 12, 12, c.ir_gain[r]);
      put_bits(dut->vmodel, r * 12, 12, in.vmodel[r]);
      put_bits(dut->vmodel_valid, r, 1, in.valid[r]);
      put_bits(dut->need, r * 8, 8, in.need[r]);
      put_bits(dut->rail_curr, r * 16, 16, in.curr[r]);
      put_bits(dut->tel_stale, r, 1, in.tel_stale[r]);
      put_bits(dut->vr_fault, r, 1, in.vr_fault[r]);
      put_bits(dut->vr_busy, r, 1, in.vr_busy[r]);
      put_bits(dut->vr_req, r * 8, 8, in.vr_req[r]);
      put_bits(dut->vmean, r * 12, 12, in.vmean[r]);
      put_bits(dut->own_gain, r * 12, 12, c.own_gain[r]);
      put_bits(dut->own_worst, r * 8, 8, c.own_worst[r]);
    }
    dut->en_pmeter = c.en_pmeter;
    dut->tick = in.tick;
    dut->meter_busy = in.busy;
    for (int s = 0; s < kCores; ++s) put_bits(dut->core_power, s * 24, 24, in.power[s]);
  }

  void fail(const char* what, int index, int64_t expect, int64_t seen) {
    if (errors < 20) {
      std::printf("MISMATCH cycle %lld %s[%d]: expected %lld, seen %lld\n", (long long)cycle, what,
                  index, (long long)expect, (long long)seen);
    }
    errors++;
  }

  void check(bool cond, const char* what, int index, int64_t expect, int64_t seen) {
    checks++;
    if (!cond) fail(what, index, expect, seen);
  }

  void compare() {
    const Outputs& o = model.out;
    for (int s = 0; s < kCores; ++s) {
      for (int l = 0; l < kLevels; ++l) {
        bool set = get_bits(dut->set_s1, s * 2 + l, 1);
        bool hold = get_bits(dut->hold_s1, s * 2 + l, 1);
        check(set == o.set[s][l], l ? "set_l2" : "set_l1", s, o.set[s][l], set);
        check(hold == o.hold[s][l], l ? "hold_l2" : "hold_l1", s, o.hold[s][l], hold);
        n_set += set;
      }
      bool bad = get_bits(dut->stat_bad, s, 1);
      bool warm = get_bits(dut->stat_warm, s, 1);
      uint64_t raw = get_bits(dut->stat_baseline, s * kBaseW, kBaseW);
      int64_t b = int64_t(raw << (64 - kBaseW)) >> (64 - kBaseW);
      check(bad == o.bad[s], "bad", s, o.bad[s], bad);
      check(warm == status_warm[s], "warm", s, status_warm[s], warm);
      check(b == o.baseline[s], "baseline", s, o.baseline[s], b);
      n_bad += bad;
      unsigned own = own_drop(s);
      bool own_valid = get_bits(dut->stat_own_valid, s, 1);
      check(own == status_own[s], "own_drop", s, status_own[s], own);
      check(own_valid == status_own_valid[s], "own_valid", s, status_own_valid[s], own_valid);
      n_own_valid += own_valid;
    }
    for (int r = 0; r < kRails; ++r) {
      for (int l = 0; l < kLevels; ++l) {
        bool rs = get_bits(dut->rail_set_s1, r * 2 + l, 1);
        bool rh = get_bits(dut->rail_hold_s1, r * 2 + l, 1);
        check(rs == o.rail_set[r][l], l ? "rail_set_l2" : "rail_set_l1", r, o.rail_set[r][l], rs);
        check(rh == o.rail_hold[r][l], l ? "rail_hold_l2" : "rail_hold_l1", r, o.rail_hold[r][l],
              rh);
        n_rail_set += rs;
        n_rail[r] += rs;
      }
      unsigned need = get_bits(dut->need_out, r * 8, 8);
      bool blind = get_bits(dut->stat_blind, r, 1);
      check(need == o.need[r], "need_out", r, o.need[r], need);
      check(blind == o.blind[r], "blind", r, o.blind[r], blind);
      bool timeout = get_bits(dut->timeout, r, 1);
      check(timeout == o.timeout[r], "timeout", r, o.timeout[r], timeout);
      n_timeout += timeout;
      bool agb_droop = get_bits(dut->agb_droop, r, 1);
      check(agb_droop == o.agb_droop[r], "agb_droop", r, o.agb_droop[r], agb_droop);
    }
    check(bool(dut->ready) == o.ready, "ready", 0, o.ready, dut->ready);
    n_ready += dut->ready;
  }

  // The warm flags and the own drop reach the status port through a register
  // stage, so they are expected one cycle after the model shows them.
  std::vector<bool> status_warm = std::vector<bool>(kCores, false);
  std::vector<bool> status_own_valid = std::vector<bool>(kCores, false);
  std::vector<unsigned> status_own = std::vector<unsigned>(kCores, 0);

  void stage_status() {
    for (int s = 0; s < kCores; ++s) {
      status_warm[s] = !in_reset && model.out.warm[s];
      status_own_valid[s] = !in_reset && model.own_valid[s];
      status_own[s] = in_reset ? 0 : model.own_in_use(s, in.cfg);
    }
  }

  // One cycle: drive, compare the registered outputs, clock both sides.
  void step() {
    if (tick_period > 0) {
      in.tick = cycle >= next_tick;
      in.busy = cycle > last_tick && cycle <= last_tick + busy_cycles;
      if (in.tick) {
        next_tick = cycle + tick_period;
        last_tick = cycle;
      }
    }
    drive();
    dut->clk = 0;
    dut->eval();
    if (!in_reset) compare();
    stage_status();
    if (in_reset) {
      model.reset_edge(in);
    } else {
      model.edge(in);
    }
    dut->clk = 1;
    dut->eval();
    std::fill(in.bad_clr.begin(), in.bad_clr.end(), false);
    ticked = in.tick;
    cycle++;
  }

  unsigned own_drop(int s) { return unsigned(get_bits(dut->stat_own_drop, s * 8, 8)); }
  bool own_valid(int s) { return get_bits(dut->stat_own_valid, s, 1); }

  // Meter ticks every period cycles from the next cycle on
  void start_ticks(int period, int busy) {
    tick_period = period;
    busy_cycles = busy;
    next_tick = cycle + 1;
  }

  void stop_ticks() {
    tick_period = 0;
    in.tick = false;
    in.busy = false;
  }

  // Runs to the cycle after the next tick
  void run_past_tick() {
    for (int i = 0; i <= tick_period + 1; ++i) {
      step();
      if (ticked) return;
    }
    expect(false, "a tick within one period");
  }

  void run(int n) {
    for (int i = 0; i < n; ++i) step();
  }

  // Plant and configuration back to their defaults, then a reset
  void restart(int n) {
    Config fresh;
    for (int r = 0; r < kRails; ++r) {
      fresh.k_gain[r] = default_k();
      in.valid[r] = true;
      in.vmodel[r] = 160 * 16;
      in.need[r] = 150;
      in.curr[r] = 0;
      in.tel_stale[r] = false;
      in.vr_fault[r] = false;
      in.vr_busy[r] = false;
      in.vr_req[r] = 0;
      in.vmean[r] = 0;
      rail_dip[r] = 0.0;
    }
    std::fill(in.power.begin(), in.power.end(), 0u);
    stop_ticks();
    in.cfg = fresh;
    for (auto& s : sensor) {
      double offset = s.offset;
      s = Sensor();
      s.offset = offset;
    }
    reset(n);
  }

  void reset(int n) {
    in_reset = true;
    dut->rst_n = 1;
    dut->eval();
    dut->rst_n = 0;
    dut->eval();
    model.reset();
    run(n);
    dut->rst_n = 1;
    in_reset = false;
  }

  int64_t sweep() const { return int64_t(kVisitCycles) * kCores; }

  bool warm(int s) { return get_bits(dut->stat_warm, s, 1); }
  bool bad(int s) { return get_bits(dut->stat_bad, s, 1); }
  int64_t baseline(int s) {
    uint64_t raw = get_bits(dut->stat_baseline, s * kBaseW, kBaseW);
    return int64_t(raw << (64 - kBaseW)) >> (64 - kBaseW);
  }

  void expect(bool cond, const char* what) {
    checks++;
    if (!cond) {
      std::printf("FAILED cycle %lld: %s\n", (long long)cycle, what);
      errors++;
    }
  }

  // Runs until every enabled sensor is warm, within a bound from the spec.
  void wait_warm() {
    int64_t bound = (int64_t(warm_count(in.cfg)) + 2) * sweep() + 20;
    for (int64_t i = 0; i < bound && !dut->ready; ++i) step();
    expect(dut->ready, "sensors warm within (max(warmup, 2^(base_shift + 2)) + 2) sweeps");
  }
};

// DIRECTED SCENARIOS

void scenario_convergence(Bench& b) {
  b.restart(4);
  b.in.cfg.warmup = 6;
  b.in.cfg.base_shift = 2;
  for (auto& s : b.sensor) s.noise = 0.0;
  b.wait_warm();
  b.run(int(8 * b.sweep()));
  // The baseline settles on the offset of code - K x Vmodel, within a code
  for (int s = 0; s < kCores; ++s) {
    int r = s / kPerRail;
    double k = b.in.cfg.k_gain[r] / 256.0;
    double truth = double(b.in.code[s]) - k * (b.in.vmodel[r] / 16.0);
    double seen = b.baseline(s) / 256.0;
    b.expect(std::fabs(seen - truth) <= 1.0, "baseline converges to the sensor offset");
  }
  // A slow commanded rise of Vmodel is tracked, not seen as a droop
  for (int step = 0; step < 40; ++step) {
    for (int r = 0; r < kRails; ++r) b.in.vmodel[r] += 4;
    b.run(int(b.sweep() / 4));
  }
  b.run(int(2 * b.sweep()));
  int64_t before = b.n_rail_set;
  for (int step = 0; step < 40; ++step) {
    for (int r = 0; r < kRails; ++r) b.in.vmodel[r] -= 4;
    b.run(int(b.sweep() / 4));
  }
  b.expect(b.n_rail_set == before, "a commanded voltage decrease raises no rail flag");
}

void scenario_thresholds(Bench& b) {
  b.restart(3);
  b.in.cfg.vote = 2;
  b.in.cfg.warmup = 2;
  for (auto& s : b.sensor) s.noise = 0.3;
  b.wait_warm();
  b.run(int(3 * b.sweep()));
  // Single-sensor dips reach the sensor flag but not the vote
  int64_t rail_before = b.n_rail_set;
  int64_t set_before = b.n_set;
  for (int s = 0; s < kCores; s += 3) {
    b.sensor[s].dip = 14.0;
    b.run(3);
    b.sensor[s].dip = 0.0;
    b.run(20);
  }
  b.expect(b.n_set > set_before, "single dips raise sensor flags");
  if (kPerRail >= 2) b.expect(b.n_rail_set == rail_before, "a single sensor never meets VOTE = 2");
  // A rail-wide dip raises the vote
  for (int r = 0; r < kRails; ++r) {
    b.rail_dip[r] = 14.0;
    b.run(4);
    b.rail_dip[r] = 0.0;
    b.run(30);
  }
  b.expect(b.n_rail_set > rail_before, "a rail-wide dip raises the rail flags");
  // A long rail droop freezes tracking for freeze_max cycles, then tracking
  // resumes and the timeout is reported once
  b.in.cfg.freeze_max = 50;
  const int64_t timeouts = b.n_timeout;
  b.rail_dip[0] = 10.0;
  b.run(int(4 * b.sweep()));
  b.rail_dip[0] = 0.0;
  b.run(int(4 * b.sweep()));
  b.expect(b.n_timeout > timeouts, "a droop longer than freeze_max reports a freeze timeout");
}

void scenario_need(Bench& b) {
  b.restart(2);
  b.in.cfg.warmup = 1;
  b.wait_warm();
  b.run(int(2 * b.sweep()));
  for (int round = 0; round < 4; ++round) {
    int r = round % kRails;
    unsigned target = b.in.need[r] + 7;
    b.in.need[r] = target;
    int64_t t0 = b.cycle;
    int64_t bound = t0 + b.sweep() + 13;
    int64_t reached = -1;
    while (b.cycle <= bound + 2) {
      if (reached < 0 && get_bits(b.dut->need_out, r * 8, 8) == target) reached = b.cycle;
      b.step();
    }
    b.expect(reached >= 0 && reached <= bound, "need change reported within 6N + 13 cycles");
    // A need decrease is reported as soon as the first sensor is rewritten
    b.in.need[r] = target - 12;
    b.run(int(b.sweep() + 16));
    b.expect(get_bits(b.dut->need_out, r * 8, 8) == target - 12, "need decrease reported");
  }
  // With every sensor of rail 0 off, the need passes straight through
  for (int i = 0; i < kPerRail; ++i) b.in.cfg.sensor_off[i] = true;
  b.in.need[0] = 99;
  b.run(4);
  b.expect(get_bits(b.dut->need_out, 0, 8) == 99, "need passes through a rail with no sensor");
  for (int i = 0; i < kPerRail; ++i) b.in.cfg.sensor_off[i] = false;
  b.run(int(b.sweep()));
}

// Blind rails: warming up, every sensor off, every sensor bad, intake off
void scenario_blind(Bench& b) {
  auto blind = [&](int r) { return bool(get_bits(b.dut->stat_blind, r, 1)); };
  auto all_blind = [&]() {
    bool all = true;
    for (int r = 0; r < kRails; ++r) all = all && blind(r);
    return all;
  };
  b.restart(2);
  b.expect(all_blind(), "every rail is blind after reset");
  b.in.cfg.warmup = 3;
  b.run(int(2 * b.sweep()));
  b.expect(all_blind(), "a rail whose sensors are all warming up is blind");
  b.wait_warm();
  b.run(2);
  for (int r = 0; r < kRails; ++r) b.expect(!blind(r), "a rail with a warm sensor sees");

  // all sensors of rail 0 off, then one back on: blind through its warm-up
  for (int i = 0; i < kPerRail; ++i) b.in.cfg.sensor_off[i] = true;
  b.step();
  b.step();
  b.expect(blind(0), "a rail with every sensor off is blind in the second cycle");
  if (kRails > 1) b.expect(!blind(1), "other rails are not blind");
  b.in.cfg.sensor_off[0] = false;
  b.run(int(b.sweep()));
  b.expect(blind(0), "a readmitted sensor still warming up leaves the rail blind");
  b.wait_warm();
  b.run(2);
  b.expect(!blind(0), "blind clears once the readmitted sensor is warm");

  // the last warm sensor marked bad
  b.in.cfg.range_limit = 1;
  b.sensor[0].fault = 3;
  b.run(4);
  b.sensor[0].fault = 0;
  b.expect(blind(0), "a rail whose only admitted sensor is bad is blind");
  b.in.bad_clr[0] = true;
  b.step();
  for (int i = 0; i < kPerRail; ++i) b.in.cfg.sensor_off[i] = false;
  b.run(2);
  b.wait_warm();
  b.run(2);
  b.expect(!blind(0), "rail sees again after the clear and warm-up");

  // intake disabled
  b.in.cfg.en_droop = false;
  b.step();
  b.step();
  b.expect(all_blind(), "every rail is blind with the intake disabled");
  b.in.cfg.en_droop = true;
  b.run(2);
  b.wait_warm();
}

// Need on a rail with no enabled sensor follows the sequencer one cycle later
void scenario_need_bypass(Bench& b) {
  auto need_out = [&](int r) { return unsigned(get_bits(b.dut->need_out, r * 8, 8)); };
  b.restart(2);
  b.in.cfg.warmup = 1;
  b.wait_warm();
  b.run(int(b.sweep()));
  // every sensor of rail 0 off
  for (int i = 0; i < kPerRail; ++i) b.in.cfg.sensor_off[i] = true;
  b.step();
  for (unsigned need : {151u, 158u, 140u, 157u}) {
    b.in.need[0] = need;
    b.step();
    b.expect(need_out(0) == need, "need of a rail with every sensor off follows in one cycle");
  }
  // every sensor of rail 0 bad
  b.in.cfg.range_limit = 1;
  for (int i = 0; i < kPerRail; ++i) b.in.cfg.sensor_off[i] = false;
  for (int i = 0; i < kPerRail; ++i) b.sensor[i].fault = 2;
  b.run(4);
  for (int i = 0; i < kPerRail; ++i) b.sensor[i].fault = 0;
  b.in.need[0] = 152;
  b.step();
  b.expect(need_out(0) == 152, "need of a rail with every sensor bad follows in one cycle");
  for (int i = 0; i < kPerRail; ++i) b.in.bad_clr[i] = true;
  b.step();
  // rail 0 not yet valid after a reset
  b.restart(2);
  b.in.valid[0] = false;
  b.run(8);
  b.in.need[0] = 146;
  b.step();
  b.expect(need_out(0) == 146, "need of a rail not yet valid follows in one cycle");
  // a rail whose sensors are admitted but warming up still reports its thresholds
  b.in.valid[0] = true;
  b.in.cfg.warmup = 8;
  b.run(int(b.sweep()));
  b.in.need[0] = 155;
  b.run(2);
  b.expect(need_out(0) != 155, "a rail with enabled sensors waits for its thresholds");
  b.wait_warm();
}

void scenario_range(Bench& b) {
  b.restart(3);
  b.in.cfg.range_limit = 5;
  b.in.cfg.warmup = 2;
  b.wait_warm();
  // range_limit - 1 out-of-range codes are tolerated
  int s = 1 % kCores;
  b.sensor[s].fault = 2;
  b.run(4);
  b.sensor[s].fault = 0;
  b.run(10);
  b.expect(!b.bad(s), "four out-of-range codes below range_limit = 5 do not mark bad");
  // The fifth consecutive one does, in the cycle after it reaches the input flop
  b.sensor[s].fault = 3;
  b.step();  // code at the port
  int64_t t_first = b.cycle;  // code at the input flop in this cycle
  while (!b.bad(s) && b.cycle < t_first + 20) b.step();
  b.expect(b.cycle == t_first + 5, "bad rises range_limit cycles after the first bad code");
  b.sensor[s].fault = 0;
  b.run(int(b.sweep()));
  b.expect(b.bad(s) && !b.warm(s), "bad is sticky and the sensor is not counted");
  // Re-admission by clear, then a new warm-up
  b.in.bad_clr[s] = true;
  b.step();
  b.step();
  b.expect(!b.bad(s) && !b.warm(s), "clear readmits into acquisition");
  b.wait_warm();
  b.expect(b.warm(s), "readmitted sensor warms up again");
  // A range fault while the clear is pending: the clear wins
  b.sensor[s].fault = 2;
  b.run(8);
  b.in.bad_clr[s] = true;
  b.run(1);
  b.sensor[s].fault = 0;
  b.run(int(2 * b.sweep()));
}

void scenario_stuck(Bench& b) {
  b.restart(3);
  b.in.cfg.stuck_window = 64;
  b.in.cfg.warmup = 2;
  b.wait_warm();
  b.run(200);
  int s = kCores - 1;
  b.sensor[s].fault = 1;
  b.sensor[s].stuck_code = b.in.code[s];
  b.run(2 * 64 + 2);
  b.expect(b.bad(s), "a constant code is marked bad within two windows");
  for (int o = 0; o < kCores - 1; ++o) {
    if (b.bad(o)) b.expect(false, "a noisy sensor is never marked stuck");
  }
  b.sensor[s].fault = 0;
  b.in.bad_clr[s] = true;
  b.run(int(3 * b.sweep()));
  b.in.cfg.stuck_window = 0;
  b.sensor[s].fault = 1;
  b.run(500);
  b.expect(!b.bad(s), "stuck_window = 0 disables the stuck check");
  b.sensor[s].fault = 0;
}

void scenario_vote(Bench& b) {
  b.restart(2);
  b.in.cfg.vote = 2;
  b.in.cfg.warmup = 1;
  b.in.cfg.range_limit = 1;
  b.wait_warm();
  b.run(int(2 * b.sweep()));
  // Leave one healthy sensor on rail 0: VOTE clamps to 1
  for (int i = 1; i < kPerRail; ++i) b.sensor[i].fault = 2;
  b.run(4);
  for (int i = 1; i < kPerRail; ++i) b.sensor[i].fault = 0;
  b.run(int(b.sweep()));
  int64_t before = b.n_rail[0];
  b.sensor[0].dip = 14.0;
  b.run(4);
  b.sensor[0].dip = 0.0;
  b.run(20);
  b.expect(b.n_rail[0] > before, "with one healthy sensor left, its crossing raises the rail");
  // Last sensor bad: the rail is blind and never votes
  b.sensor[0].fault = 3;
  b.run(4);
  b.sensor[0].fault = 0;
  b.run(4);
  b.expect(get_bits(b.dut->stat_blind, 0, 1), "rail with every sensor bad is blind");
  before = b.n_rail[0];
  b.rail_dip[0] = 14.0;
  b.run(40);
  b.rail_dip[0] = 0.0;
  b.expect(b.n_rail[0] == before, "blind rail raises no rail flag");
  for (int i = 0; i < kPerRail; ++i) b.in.bad_clr[i] = true;
  b.run(int(4 * b.sweep()));
}

void scenario_ir(Bench& b) {
  b.restart(2);
  b.in.cfg.warmup = 2;
  b.in.cfg.base_shift = 1;
  for (int r = 0; r < kRails; ++r) {
    b.in.cfg.ir_gain[r] = 400;
    b.in.vmodel[r] = 175 * 16;
  }
  for (auto& s : b.sensor) s.noise = 0.0;
  b.wait_warm();
  b.run(int(4 * b.sweep()));
  std::vector<int64_t> before(kCores);
  for (int s = 0; s < kCores; ++s) before[s] = b.baseline(s);
  // Current steps lower the die voltage and the codes follow, so the residual
  // moves only by the code rounding on either side (up to a code and a half).
  for (int step = 0; step < 6; ++step) {
    for (int r = 0; r < kRails; ++r) b.in.curr[r] = 4000 * step;
    b.run(int(b.sweep() / 2));
  }
  b.run(int(3 * b.sweep()));
  for (int s = 0; s < kCores; ++s) {
    b.expect(std::llabs(b.baseline(s) - before[s]) <= 384, "IR drop is compensated in the residual");
  }
}

void scenario_valid(Bench& b) {
  b.restart(2);
  b.in.cfg.warmup = 1;
  b.in.valid[kRails - 1] = false;
  b.run(int(3 * b.sweep()));
  bool none = true;
  for (int i = 0; i < kPerRail; ++i) none = none && !b.warm((kRails - 1) * kPerRail + i);
  b.expect(none, "no sensor is admitted while its rail's modelled voltage is not valid");
  b.expect(!b.dut->ready, "ready stays low while a rail is not valid");
  b.in.valid[kRails - 1] = true;
  b.wait_warm();
}

// LEVEL 1 ON VNET

bool flag(Bench& b, int s, int l, bool hold) {
  return get_bits(hold ? b.dut->hold_s1 : b.dut->set_s1, s * 2 + l, 1);
}

bool rail_flag(Bench& b, int r, int l, bool hold) {
  return get_bits(hold ? b.dut->rail_hold_s1 : b.dut->rail_set_s1, r * 2 + l, 1);
}

// Sensor codes per voltage code at the bench's gain, so that the levels and
// sags below are the same number of sensor codes at every code width.
double code_gain() { return Bench::default_k() / 256.0; }
int volts(double codes) { return int(std::lround(codes / code_gain())); }

// Level 1 on Vnet 3 codes and 1 code below the quiet code, level 2 on need
// about 8 codes below it, no noise, warmed up and settled.
void start_vnet(Bench& b, unsigned window) {
  b.restart(2);
  const int quiet = int(b.in.vmodel[0] / 16);
  for (int r = 0; r < kRails; ++r) b.in.need[r] = unsigned(quiet - 3 - volts(8.0));
  b.in.cfg.l1_ref = true;
  b.in.cfg.margin_set[0] = -volts(3.0);
  b.in.cfg.margin_rel[0] = -volts(1.0);
  b.in.cfg.l1_window = window;
  b.in.cfg.warmup = 2;
  for (auto& s : b.sensor) s.noise = 0.0;
  b.wait_warm();
  b.run(int(4 * b.sweep()));
}

// Level 1 on need at the same places
void level1_on_need(Bench& b) {
  const int quiet = int(b.in.vmodel[0] / 16);
  const int need = int(b.in.need[0]);
  b.in.cfg.l1_ref = false;
  b.in.cfg.margin_set[0] = quiet - need - volts(3.0);
  b.in.cfg.margin_rel[0] = quiet - need - volts(1.0);
  b.run(int(2 * b.sweep()));
}

// Counts the cycles in which a sensor's level-1 hold flag is up over n cycles.
int count_flag(Bench& b, int s, int n, bool* set_seen) {
  int count = 0;
  for (int i = 0; i < n; ++i) {
    b.step();
    count += flag(b, s, 0, true);
    if (set_seen && flag(b, s, 0, false)) *set_seen = true;
  }
  return count;
}

void scenario_window(Bench& b) {
  const unsigned window = 10;
  const double shallow = 5.0 / code_gain();
  start_vnet(b, window);
  bool quiet = true;
  for (int i = 0; i < int(b.sweep()); ++i) {
    b.step();
    for (int s = 0; s < kCores; ++s) quiet = quiet && !flag(b, s, 0, true);
  }
  b.expect(quiet, "a quiet sensor raises no level-1 flag on Vnet");

  // A sag held well past W raises the flag for exactly W cycles
  for (int s : {0, kCores - 1}) {
    bool set_seen = false;
    b.sensor[s].dip = shallow;
    int up = count_flag(b, s, int(4 * window), &set_seen);
    b.expect(set_seen, "a 5-code sag asserts level 1 on Vnet");
    b.expect(up == int(window), "level 1 on Vnet is masked after exactly W cycles");
    b.expect(!flag(b, s, 1, false), "the sag stays clear of level 2");
    // Released above the release threshold, the next sag starts a new window
    b.sensor[s].dip = 0.0;
    int after = count_flag(b, s, 6, nullptr);
    b.expect(after == 0, "the mask ends with the release");
    b.sensor[s].dip = shallow;
    up = count_flag(b, s, int(3 * window), nullptr);
    b.expect(up == int(window), "a new sag asserts level 1 again for W cycles");
    b.sensor[s].dip = 0.0;
    b.run(8);
  }

  // W = 0 masks every level-1 flag on Vnet, W above 255 masks none
  const int other = 1 % kCores;
  b.in.cfg.l1_window = 0;
  b.sensor[other].dip = shallow;
  b.expect(count_flag(b, other, 20, nullptr) == 0, "W = 0 masks level 1 on Vnet");
  b.sensor[other].dip = 0.0;
  b.run(4);
  // Slow tracking, so that the sag outlasts the run count
  b.in.cfg.l1_window = 300;
  b.in.cfg.base_shift = 12;
  b.sensor[other].dip = shallow;
  // The flag follows the sag one cycle late, so 279 of the 280 cycles
  b.expect(count_flag(b, other, 280, nullptr) == 279, "W above 255 masks nothing");
  b.sensor[other].dip = 0.0;
  b.in.cfg.base_shift = 3;
  b.run(4);

  // The same sag with level 1 on need is never masked
  b.in.cfg.l1_window = window;
  level1_on_need(b);
  b.sensor[0].dip = shallow;
  b.expect(count_flag(b, 0, int(4 * window), nullptr) == int(4 * window) - 1,
           "level 1 on need is never masked");
  b.sensor[0].dip = 0.0;
  b.run(8);
}

void scenario_vnet_freeze(Bench& b) {
  const unsigned window = 20;
  auto agb_droop = [&](int r) { return bool(get_bits(b.dut->agb_droop, r, 1)); };
  auto timeout = [&](int r) { return bool(get_bits(b.dut->timeout, r, 1)); };
  start_vnet(b, window);
  b.in.cfg.freeze_max = 100;

  // A rail-wide sag on Vnet: the rail flag holds W cycles, no need-level droop
  // and no timeout
  int rail_up = 0;
  bool need_seen = false, timeout_seen = false;
  b.rail_dip[0] = 5.0 / code_gain();
  for (int i = 0; i < int(3 * b.sweep()); ++i) {
    b.step();
    rail_up += rail_flag(b, 0, 0, true);
    need_seen = need_seen || agb_droop(0);
    timeout_seen = timeout_seen || timeout(0);
  }
  b.rail_dip[0] = 0.0;
  b.run(int(2 * b.sweep()));
  if (kPerRail >= 2) b.expect(rail_up == int(window), "rail level 1 on Vnet holds W cycles");
  b.expect(!need_seen, "level 1 on Vnet is no droop at a level on need");
  b.expect(!timeout_seen, "level 1 on Vnet never raises the freeze timeout");

  // A deep sag reaches level 2, which is on need
  need_seen = false;
  timeout_seen = false;
  b.rail_dip[0] = 14.0 / code_gain();
  for (int i = 0; i < 300; ++i) {
    b.step();
    need_seen = need_seen || agb_droop(0);
    timeout_seen = timeout_seen || timeout(0);
  }
  b.rail_dip[0] = 0.0;
  b.run(int(3 * b.sweep()));
  b.expect(need_seen, "level 2 is droop at a level on need");
  b.expect(timeout_seen, "level 2 held past freeze_max raises the timeout");

  // Level 1 on need: the shallow sag is need-level droop again. The deep sag
  // has moved the baselines, so the bench starts afresh.
  start_vnet(b, window);
  b.in.cfg.freeze_max = 100;
  level1_on_need(b);
  need_seen = false;
  timeout_seen = false;
  b.rail_dip[0] = 5.0 / code_gain();
  for (int i = 0; i < 300; ++i) {
    b.step();
    need_seen = need_seen || agb_droop(0);
    timeout_seen = timeout_seen || timeout(0);
  }
  b.rail_dip[0] = 0.0;
  b.run(int(2 * b.sweep()));
  b.expect(need_seen, "level 1 on need is droop at a level on need");
  b.expect(timeout_seen, "level 1 on need held past freeze_max raises the timeout");
}

void scenario_hold(Bench& b) {
  const unsigned window = 32;
  const double shallow = 5.0 / code_gain();
  start_vnet(b, window);
  const int r = 0;
  auto rail_flags = [&](int n) {
    int count = 0;
    for (int i = 0; i < n; ++i) {
      b.step();
      for (int k = 0; k < kPerRail; ++k) count += flag(b, r * kPerRail + k, 0, true);
    }
    return count;
  };

  for (int cause = 0; cause < 3; ++cause) {
    if (cause == 0) b.in.vr_fault[r] = true;
    if (cause == 1) b.in.tel_stale[r] = true;
    if (cause == 2) {
      b.in.vr_busy[r] = true;
      b.in.vr_req[r] = b.in.vmodel[r] / 16;
    }
    b.run(3);
    // Level 1 on Vnet is masked on the held rail
    b.sensor[r * kPerRail].dip = shallow;
    b.expect(rail_flags(20) == 0, "a held rail raises no level-1 flag on Vnet");
    b.sensor[r * kPerRail].dip = 0.0;
    b.run(4);
    // Tracking is frozen: a Vmodel step leaves every baseline of the rail alone
    std::vector<int64_t> before(kPerRail);
    for (int k = 0; k < kPerRail; ++k) before[k] = b.baseline(r * kPerRail + k);
    unsigned vmodel = b.in.vmodel[r];
    b.in.vmodel[r] = vmodel + unsigned(volts(3.0)) * 16;
    if (cause == 2) b.in.vr_req[r] = b.in.vmodel[r] / 16;
    b.run(int(2 * b.sweep()));
    bool same = true;
    for (int k = 0; k < kPerRail; ++k) same = same && b.baseline(r * kPerRail + k) == before[k];
    b.expect(same, "a held rail's baselines are frozen");
    b.in.vmodel[r] = vmodel;
    if (cause == 2) b.in.vr_req[r] = vmodel / 16;
    b.run(int(b.sweep()));
    b.in.vr_fault[r] = false;
    b.in.tel_stale[r] = false;
    b.in.vr_busy[r] = false;
    b.run(int(2 * b.sweep()));
  }

  // A request still ramping does not mask level 1 on Vnet
  b.in.vr_busy[r] = true;
  b.in.vr_req[r] = b.in.vmodel[r] / 16 + 2;
  b.run(3);
  b.sensor[r * kPerRail].dip = shallow;
  b.expect(rail_flags(20) > 0, "a request still ramping does not mask level 1 on Vnet");
  b.sensor[r * kPerRail].dip = 0.0;
  b.in.vr_busy[r] = false;
  b.run(8);

  // Level 2 stays on need and is never masked by a hold
  b.in.vr_fault[r] = true;
  b.run(3);
  bool l2 = false;
  b.sensor[r * kPerRail].dip = 14.0 / code_gain();
  for (int i = 0; i < 10; ++i) {
    b.step();
    l2 = l2 || flag(b, r * kPerRail, 1, false);
  }
  b.sensor[r * kPerRail].dip = 0.0;
  b.in.vr_fault[r] = false;
  b.run(int(b.sweep()));
  b.expect(l2, "level 2 asserts on a held rail");
}

// A raise whose regulator neither moves nor acknowledges: Vmodel ramps 18
// codes toward the request while the rail stays where it was.
void scenario_dead_ramp(Bench& b) {
  const unsigned window = 32;
  const int rise = 18;
  start_vnet(b, window);
  const int r = kRails - 1;
  const int first = r * kPerRail;
  const unsigned vmodel = b.in.vmodel[r];
  const unsigned target = vmodel / 16 + unsigned(rise);
  // A ramp of at least three sweeps, so every sensor is visited during it
  const int64_t ramp_lsbs = int64_t(rise) * 16;
  const int64_t per_lsb = std::max<int64_t>(1, (3 * b.sweep() + ramp_lsbs - 2) / (ramp_lsbs - 1));
  auto baselines = [&]() {
    std::vector<int64_t> v(kPerRail);
    for (int k = 0; k < kPerRail; ++k) v[k] = b.baseline(first + k);
    return v;
  };
  auto thresholds = [&]() {
    std::vector<unsigned> v(kPerRail);
    for (int k = 0; k < kPerRail; ++k) v[k] = b.model.tset[first + k][1];
    return v;
  };

  b.in.vr_busy[r] = true;
  b.in.vr_req[r] = target;
  // The visit in flight at the request took its operands before it
  b.run(2 * kVisitCycles);
  const std::vector<int64_t> before = baselines();
  const std::vector<unsigned> level2 = thresholds();
  bool same = true;
  int64_t ramp_cycles = 0;
  while (b.in.vmodel[r] < target * 16) {
    if (ramp_cycles % per_lsb == 0) {
      b.in.vmodel[r] += 1;
      b.rail_dip[r] = double(b.in.vmodel[r] - vmodel) / 16.0;
    }
    b.step();
    ramp_cycles++;
    same = same && baselines() == before;
  }
  b.expect(ramp_cycles >= 3 * b.sweep(), "the ramp lasts three sweeps");
  b.expect(same, "a ramp the regulator does not follow leaves the baselines alone");

  // Vmodel has reached the request, so the request is late and level 1 on
  // Vnet is masked on the rail
  b.run(2);
  int late_flags = 0;
  for (int i = 0; i < int(b.sweep()); ++i) {
    b.step();
    same = same && baselines() == before;
    for (int k = 0; k < kPerRail; ++k) late_flags += flag(b, first + k, 0, true);
  }
  b.expect(late_flags == 0, "a late request masks level 1 on Vnet");
  b.expect(same, "a late request leaves the baselines alone");

  // A droop one code below the earlier level-2 assert still crosses it
  const int s = first;
  const unsigned code = level2[0] - 1;
  b.expect(code >= b.in.cfg.range_lo && code <= b.in.cfg.range_hi,
           "the level-2 droop code is in range");
  b.sensor[s].fault = 1;
  b.sensor[s].stuck_code = code;
  bool l2 = false;
  for (int i = 0; i < 6; ++i) {
    b.step();
    l2 = l2 || flag(b, s, 1, false);
  }
  b.sensor[s].fault = 0;
  b.expect(l2, "a droop below the earlier level-2 assert sets level 2");
  b.run(8);

  // The regulator times out. Once the fault clears the rail tracks again and
  // learns the offset between Vmodel and the rail.
  b.in.vr_fault[r] = true;
  b.in.vr_busy[r] = false;
  b.run(int(b.sweep()));
  b.expect(baselines() == before, "a regulator fault leaves the baselines alone");
  b.in.vr_fault[r] = false;
  b.run(int(2 * b.sweep()));
  const std::vector<int64_t> after = baselines();
  bool moved = true;
  for (int k = 0; k < kPerRail; ++k) moved = moved && after[k] < before[k];
  b.expect(moved, "tracking resumes once the rail is no longer held");
}

// A normal raise, acknowledged before Vmodel reaches the request: level 1 on
// Vnet keeps detecting a sag during the ramp.
void scenario_normal_ramp(Bench& b) {
  const unsigned window = 32;
  const double shallow = 5.0 / code_gain();
  start_vnet(b, window);
  const int r = 0;
  const int first = r * kPerRail;
  const unsigned target = b.in.vmodel[r] / 16 + 4;
  b.in.vr_busy[r] = true;
  b.in.vr_req[r] = target;
  int ramp_flags = 0;
  for (int i = 0; i < 40; ++i) {
    if (i % 4 == 0) b.in.vmodel[r] += 1;
    if (i == 8) b.sensor[first].dip = shallow;
    b.step();
    if (i > 8) ramp_flags += flag(b, first, 0, true);
  }
  b.expect(b.in.vmodel[r] < target * 16, "the request is still ramping");
  b.expect(ramp_flags > 0, "level 1 on Vnet is raised during a normal ramp");
  b.sensor[first].dip = 0.0;
  b.in.vr_busy[r] = false;
  b.in.vmodel[r] = target * 16;
  b.run(int(2 * b.sweep()));
}

// A request open within its ramp freezes tracking but counts toward neither
// the freeze limit nor its timeout. A level-2 droop inside the request times
// out freeze_max cycles after it starts, as it does without a request.
void scenario_request_freeze(Bench& b) {
  const unsigned freeze_max = 100;
  auto agb_droop = [&](int r) { return bool(get_bits(b.dut->agb_droop, r, 1)); };
  auto timeout = [&](int r) { return bool(get_bits(b.dut->timeout, r, 1)); };
  start_vnet(b, 20);
  b.in.cfg.freeze_max = freeze_max;
  const int r = 0;
  b.in.vr_busy[r] = true;
  b.in.vr_req[r] = b.in.vmodel[r] / 16 + 4;
  int timeouts = 0;
  for (int i = 0; i < int(3 * freeze_max); ++i) {
    b.step();
    timeouts += timeout(r);
  }
  b.expect(timeouts == 0, "a request alone raises no freeze timeout");

  int droop_start = -1, timeout_at = -1;
  b.rail_dip[r] = 14.0 / code_gain();
  for (int i = 0; i < int(3 * freeze_max); ++i) {
    b.step();
    if (agb_droop(r) && droop_start < 0) droop_start = i;
    if (timeout(r)) {
      timeouts++;
      if (timeout_at < 0) timeout_at = i;
    }
  }
  b.rail_dip[r] = 0.0;
  b.expect(droop_start >= 0 && timeouts == 1, "a level-2 droop inside a request times out once");
  b.expect(timeout_at - droop_start == int(freeze_max) + 1,
           "the timeout of a droop inside a request comes freeze_max cycles after the droop");
  b.run(int(2 * b.sweep()));
  b.in.vr_busy[r] = false;
  b.in.vmodel[r] = b.in.vr_req[r] * 16;
  b.run(int(2 * b.sweep()));
}

// Own drop: the worst case from reset and with the meter off, the estimate
// at corner powers, voltages and gains, overruns, a pass cut short, and the
// baseline of a loaded core with the estimate and with the worst case.
void scenario_own(Bench& b) {
  b.restart(3);
  Config& c = b.in.cfg;
  c.warmup = 2;
  c.base_shift = 2;
  for (auto& sn : b.sensor) sn.noise = 0.0;
  const unsigned vmeans[4] = {160 * 16, 0, 4095, 63 * 16 + 15};
  const unsigned gains[4] = {328, 4095, 0, 1000};
  for (int r = 0; r < kRails; ++r) {
    c.own_gain[r] = gains[r % 4];
    c.own_worst[r] = 32 + 3 * unsigned(r);
    b.in.vmean[r] = vmeans[r % 4];
  }
  for (int s = 0; s < kCores; ++s) b.in.power[s] = 3000u + 500u * unsigned(s);
  b.in.power[0] = 0;
  b.in.power[1] = kPowerMax;
  b.in.power[2] = 11600;
  b.start_ticks(533, 200);

  // Worst case from reset and while the meter is off
  b.run(5);
  bool all_worst = true;
  for (int s = 0; s < kCores; ++s) {
    all_worst = all_worst && !b.own_valid(s) && b.own_drop(s) == c.own_worst[s / kPerRail];
  }
  b.expect(all_worst, "the worst-case drop is in use from reset");
  b.run(1200);
  bool none_valid = true;
  for (int s = 0; s < kCores; ++s) none_valid = none_valid && !b.own_valid(s);
  b.expect(none_valid, "no estimate is valid with the meter off");

  // Meter on at a tick, the next publish fills every core in order
  b.run_past_tick();
  c.en_pmeter = true;
  b.run_past_tick();
  for (int k = 0; k < 4 + kCores; ++k) {
    b.expect(!b.own_valid(std::min(k, kCores - 1)) || k >= 4, "a core is written four cycles after its read");
    b.step();
  }
  bool all_valid = true, all_match = true;
  for (int s = 0; s < kCores; ++s) {
    int r = s / kPerRail;
    all_valid = all_valid && b.own_valid(s);
    all_match = all_match && b.own_drop(s) == own_estimate(b.in.power[s], b.in.vmean[r], c.own_gain[r]);
  }
  b.expect(all_valid, "every estimate valid after the first fresh pass");
  b.expect(all_match, "every estimate matches the formula");
  b.expect(b.own_drop(1) == (c.own_gain[0] ? kOwnMax : 0), "the largest power saturates");
  b.expect(b.own_drop(0) == 0, "zero power gives zero drop");

  // An overrun tick invalidates every core until its next write
  b.busy_cycles = 600;
  b.run_past_tick();
  b.step();  // status stage
  none_valid = true;
  for (int s = 0; s < kCores; ++s) none_valid = none_valid && !b.own_valid(s);
  b.expect(none_valid, "an overrun invalidates every estimate");
  b.busy_cycles = 200;
  b.run_past_tick();
  b.run_past_tick();

  // A fresh tick ten cycles into a pass keeps cores 0 to 5 of the first
  b.busy_cycles = 600;
  b.run_past_tick();
  b.busy_cycles = 0;
  b.tick_period = 9;
  b.next_tick = b.cycle + 1;
  b.run_past_tick();
  b.tick_period = 533;
  b.next_tick = b.cycle + 9;
  b.run(10);
  bool cut = true;
  for (int s = 0; s < kCores; ++s) cut = cut && b.own_valid(s) == (s <= 5);
  b.expect(cut, "a pass cut by a tick keeps the cores it wrote");
  b.busy_cycles = 200;

  // Loaded cores: the plant holds each core's true drop. Tracked against the
  // estimate the baseline keeps the sensor offset, and against the worst
  // case it sits K x (worst - drop) higher, so level 2 moves up.
  for (int r = 0; r < kRails; ++r) {
    c.own_gain[r] = 328;
    b.in.vmean[r] = 160 * 16;
  }
  for (int s = 0; s < kCores; ++s) {
    b.in.power[s] = 9000u + 300u * unsigned(s % 8);
    b.sensor[s].own = own_estimate(b.in.power[s], 160 * 16, 328) / 16.0;
  }
  // Thirty visits at base_shift 2 leave 2e-4 of the step from the saturated
  // estimate above, well under a code at the largest K.
  b.run_past_tick();
  b.run(int(30 * b.sweep()));
  std::vector<int64_t> base_est(kCores);
  bool offset_kept = true;
  for (int s = 0; s < kCores; ++s) {
    base_est[s] = b.baseline(s);
    double error = base_est[s] / 256.0 - b.sensor[s].offset;
    if (std::fabs(error) > 1.0 && offset_kept) {
      std::printf("core %d baseline %.3f codes, offset %.3f, drop %.4f, valid %d, warm %d, bad %d\n", s,
                  base_est[s] / 256.0, b.sensor[s].offset, b.sensor[s].own, int(b.own_valid(s)),
                  int(b.warm(s)), int(b.bad(s)));
    }
    offset_kept = offset_kept && std::fabs(error) <= 1.0;
  }
  b.expect(offset_kept, "with the estimate the baseline keeps the sensor offset");
  c.en_pmeter = false;
  b.run(int(30 * b.sweep()));
  bool raised = true;
  for (int s = 0; s < kCores; ++s) {
    int r = s / kPerRail;
    double k = c.k_gain[r] / 256.0;
    double shift = k * (c.own_worst[r] / 16.0 - b.sensor[s].own);
    double seen = (b.baseline(s) - base_est[s]) / 256.0;
    raised = raised && std::fabs(seen - shift) <= 1.0 && b.baseline(s) >= base_est[s];
  }
  b.expect(raised, "with the worst case the baseline and level 2 sit higher");

  // Vmodel below the own drop clamps Vcore at zero (the checker compares
  // every visit's Vcore, whether or not it writes)
  b.in.vmodel[0] = 16;
  b.run(int(2 * b.sweep()));
  b.in.vmodel[0] = 160 * 16;
  b.run(int(b.sweep()));
  b.stop_ticks();
}

// Any level flag of sensor s, set or hold
bool any_flag(Bench& b, int s) {
  bool up = false;
  for (int l = 0; l < kLevels; ++l) up = up || flag(b, s, l, false) || flag(b, s, l, true);
  return up;
}

// Quiet code of sensor s less its baseline, in the units of B
int64_t droop_left(Bench& b, int s, unsigned quiet_code, int64_t baseline) {
  const int r = s / kPerRail;
  const int64_t kv = (int64_t(b.in.cfg.k_gain[r]) * b.in.vmodel[r] + 8) >> 4;
  return int64_t(quiet_code) * 256 - kv - baseline;
}

// Every sensor keeps at most e^-4 of the droop between its two codes, plus
// the EWMA's rounding
bool droop_left_small(const std::vector<unsigned>& quiet_code, const std::vector<unsigned>& droop_code,
                      const std::vector<int64_t>& left, int64_t round) {
  bool small = true;
  for (int s = 0; s < kCores; ++s) {
    const int64_t droop = (int64_t(quiet_code[s]) - int64_t(droop_code[s])) * 256;
    const bool ok = left[s] >= -round && double(left[s]) <= std::exp(-4.0) * double(droop) + double(round);
    if (!ok && small) {
      std::printf("sensor %d: %lld of a %lld droop left after the warm-up\n", s, (long long)left[s],
                  (long long)droop);
    }
    small = small && ok;
  }
  return small;
}

// A droop present at admission. Every sensor takes its baseline in a droop
// of 0.35 of the code range, which ends before its next visit. The warm-up of
// max(warmup, 2^(base_shift + 2)) updates keeps the flags off and leaves at
// most e^-4 of the droop in the baseline, plus 2^(base_shift - 1) for the
// rounding of the EWMA, since (1 - 2^-n)^(2^(n + 2)) <= e^-4.
void scenario_admission_droop(Bench& b) {
  // Warm-up bounds in cycles from the enable, by the visit order
  auto rise_ok = [&](int64_t rise, int64_t start, unsigned count) {
    return rise >= start + int64_t(count) * b.sweep() &&
           rise <= start + int64_t(count + 1) * b.sweep() + 20;
  };

  // Largest shift up to 9 whose warm-up fits in about 50,000 cycles
  unsigned shift = 9;
  while (shift > 0 && (int64_t(4) << shift) * b.sweep() > 50000) shift--;
  b.restart(2);
  Config& c = b.in.cfg;
  c.en_droop = false;
  c.base_shift = shift;
  c.warmup = 1u << (shift - 1);
  const unsigned count = 4u << shift;
  for (auto& sn : b.sensor) sn.noise = 0.0;
  const double depth = 0.35 * double(kCodeMax + 1);
  for (int r = 0; r < kRails; ++r) b.rail_dip[r] = depth / code_gain();
  b.run(2);
  const std::vector<unsigned> droop_code = b.in.code;

  // The last sensor takes its code in its visit's fifth cycle, before the
  // end of the sweep, and the first one takes its next code after it.
  c.en_droop = true;
  const int64_t t0 = b.cycle;
  b.run(int(b.sweep()) + 1);
  for (int r = 0; r < kRails; ++r) b.rail_dip[r] = 0.0;
  b.step();
  const std::vector<unsigned> quiet_code = b.in.code;

  // Warm-up, with a deep dip on sensor 0 halfway, away from its code sample
  std::vector<int64_t> rise(kCores, -1), left(kCores, 0);
  bool early_flag = false, early_ready = false;
  const int64_t dip_at = t0 + int64_t(count / 2) * b.sweep() + 10;
  const int64_t warm_from = t0 + int64_t(count) * b.sweep();
  const int64_t end = warm_from + b.sweep() + 20;
  while (b.cycle <= end) {
    b.sensor[0].dip = (b.cycle >= dip_at && b.cycle < dip_at + 3) ? depth / code_gain() : 0.0;
    b.step();
    bool all = true;
    for (int s = 0; s < kCores; ++s) {
      if (rise[s] < 0 && b.warm(s)) {
        rise[s] = b.cycle;
        left[s] = droop_left(b, s, quiet_code[s], b.baseline(s));
      }
      if ((rise[s] < 0 || b.cycle < warm_from) && any_flag(b, s)) early_flag = true;
      all = all && rise[s] >= 0;
    }
    if ((!all || b.cycle < warm_from) && b.dut->ready) early_ready = true;
  }
  b.expect(!early_flag, "no flag while a sensor warms up");
  b.expect(!early_ready, "ready stays low through the warm-up");
  bool timed = true;
  for (int s = 0; s < kCores; ++s) timed = timed && rise_ok(rise[s], t0, count);
  b.expect(timed, "the warm-up lasts 2^(base_shift + 2) updates when warmup is shorter");
  b.expect(droop_left_small(quiet_code, droop_code, left, int64_t(1) << (shift - 1)),
           "at most e^-4 of a droop at admission is left after the warm-up");

  // The flags count once the sensor is warm
  bool counted = false;
  const int64_t again = b.cycle + b.sweep() - (b.cycle - t0) % b.sweep() + 10;
  while (b.cycle < again + 8) {
    b.sensor[0].dip = (b.cycle >= again && b.cycle < again + 3) ? depth / code_gain() : 0.0;
    b.step();
    counted = counted || flag(b, 0, 1, false);
  }
  b.expect(counted, "the same dip sets level 2 after the warm-up");

  // A warmup longer than 2^(base_shift + 2) counts in full, and warmup 0
  // still waits 2^(base_shift + 2) updates.
  const unsigned cases[2][2] = {{1, 20}, {0, 0}};
  for (const auto& k : cases) {
    c.en_droop = false;
    b.run(2);
    c.base_shift = k[0];
    c.warmup = k[1];
    const unsigned expected = std::max(k[1], 4u << k[0]);
    c.en_droop = true;
    const int64_t start = b.cycle;
    std::fill(rise.begin(), rise.end(), -1);
    while (b.cycle <= start + int64_t(expected + 1) * b.sweep() + 20) {
      b.step();
      for (int s = 0; s < kCores; ++s) {
        if (rise[s] < 0 && b.warm(s)) rise[s] = b.cycle;
      }
    }
    timed = true;
    for (int s = 0; s < kCores; ++s) timed = timed && rise_ok(rise[s], start, expected);
    b.expect(timed, k[1] ? "a longer warmup counts in full" : "warmup 0 waits 2^(base_shift + 2) updates");
  }
}

// WARM-UP UNDER SHIFT CHANGES

// A change of base_shift, in cycles from the enable
struct ShiftChange {
  int64_t at;
  unsigned shift;
};

unsigned shift_at(unsigned first, const std::vector<ShiftChange>& plan, int64_t rel) {
  unsigned n = first;
  for (const auto& p : plan) {
    if (p.at <= rel) n = p.shift;
  }
  return n;
}

// Code sample of visit j of sensor s, in cycles from the enable
int64_t sample_at(const Bench& b, int s, int64_t j) { return j * b.sweep() + kVisitCycles * s + 5; }

bool every_visit(int, int64_t) { return true; }
void no_hook(int64_t) {}

// Cycle from the enable in which the warm flag of sensor s first reads 1,
// walked visit by visit by the rule of Sensor states. updates(s, t) tells
// whether the visit that samples in cycle t updates the baseline. That visit
// writes at the end of t + 6, and the status port shows the state a cycle
// after it is seen.
template <class Updates>
int64_t walk_rise(const Bench& b, int s, unsigned first, unsigned warmup,
                  const std::vector<ShiftChange>& plan, Updates updates) {
  bool acquired = false;
  unsigned count = 0, set_for = 0;
  for (int64_t j = 0; j < 4096; ++j) {
    const int64_t t = sample_at(b, s, j);
    if (!updates(s, t)) continue;
    const unsigned n = shift_at(first, plan, t);
    if (!acquired) {
      acquired = true;
      count = std::max(warmup, warm_floor(n));
    } else {
      const unsigned c = n != set_for ? std::max(count, warm_floor(n)) : count;
      if (c <= 1) return t + 8;
      count = c - 1;
    }
    set_for = n;
  }
  return -1;
}

// Rise of every warm flag in cycles from the enable, walked, by the
// reference and on the port, and the baseline in the cycle of the rise
struct WarmRun {
  std::vector<int64_t> expect = std::vector<int64_t>(kCores, -1);
  std::vector<int64_t> reference = std::vector<int64_t>(kCores, -1);
  std::vector<int64_t> rise = std::vector<int64_t>(kCores, -1);
  std::vector<int64_t> base = std::vector<int64_t>(kCores, 0);
  bool early_flag = false;
  bool early_ready = false;
};

// Intake off, no noise, the shift and warmup of the admission
void start_shift_bench(Bench& b, unsigned shift, unsigned warmup) {
  b.restart(2);
  Config& c = b.in.cfg;
  c.en_droop = false;
  c.base_shift = shift;
  c.warmup = warmup;
  for (auto& sn : b.sensor) sn.noise = 0.0;
}

// Enables the intake and runs the warm-up a sweep past the last walked rise.
// hook(rel) drives the plant in each cycle before it is stepped.
template <class Hook, class Updates>
WarmRun run_warmup(Bench& b, unsigned first, const std::vector<ShiftChange>& plan, Hook hook,
                   Updates updates) {
  WarmRun w;
  Config& c = b.in.cfg;
  int64_t last = 0;
  bool walked = true;
  for (int s = 0; s < kCores; ++s) {
    w.expect[s] = walk_rise(b, s, first, c.warmup, plan, updates);
    walked = walked && w.expect[s] >= 0;
    last = std::max(last, w.expect[s]);
  }
  b.expect(walked, "every sensor's warm-up ends in the plan");
  b.run(2);
  c.en_droop = true;
  const int64_t t0 = b.cycle;
  while (b.cycle - t0 <= last + b.sweep()) {
    const int64_t rel = b.cycle - t0;
    c.base_shift = shift_at(first, plan, rel);
    hook(rel);
    b.step();
    bool all = true;
    for (int s = 0; s < kCores; ++s) {
      if (w.reference[s] < 0 && b.status_warm[s]) w.reference[s] = b.cycle - t0;
      if (w.rise[s] < 0 && b.warm(s)) {
        w.rise[s] = b.cycle - t0;
        w.base[s] = b.baseline(s);
      }
      if (w.rise[s] < 0 && any_flag(b, s)) w.early_flag = true;
      all = all && w.rise[s] >= 0;
    }
    if (!all && b.dut->ready) w.early_ready = true;
  }
  return w;
}

void check_rises(Bench& b, const WarmRun& w, const char* what) {
  bool timed = true, modelled = true;
  for (int s = 0; s < kCores; ++s) {
    const bool ok = w.expect[s] >= 0 && w.rise[s] == w.expect[s];
    if (!ok && timed) {
      std::printf("sensor %d warm from cycle %lld after the enable, expected %lld\n", s,
                  (long long)w.rise[s], (long long)w.expect[s]);
    }
    timed = timed && ok;
    modelled = modelled && w.reference[s] == w.expect[s];
  }
  b.expect(modelled, "the reference warms every sensor in the walked cycle");
  b.expect(timed, what);
  b.expect(!w.early_flag, "no flag while a sensor warms up");
  b.expect(!w.early_ready, "ready stays low until every sensor is warm");
  b.expect(b.dut->ready, "ready once every sensor is warm");
}

// base_shift raised from 2 to 4 four visits into a warm-up that took its
// baselines in a droop. The change lands in the code sample of sensor mid,
// so the sensors below it meet it a visit later. The count restarts at 64,
// and the baseline keeps at most e^-4 of the droop, plus 2^3 of rounding.
void scenario_shift_raise(Bench& b) {
  const int mid = kCores / 2;
  start_shift_bench(b, 2, 1);
  const std::vector<ShiftChange> plan = {{sample_at(b, mid, 4), 4}};
  const double depth = 0.35 * double(kCodeMax + 1);
  for (int r = 0; r < kRails; ++r) b.rail_dip[r] = depth / code_gain();
  std::vector<unsigned> droop_code, quiet_code;
  auto hook = [&](int64_t rel) {
    if (rel == 0) droop_code = b.in.code;
    if (rel == b.sweep() + 2) quiet_code = b.in.code;
    for (int r = 0; r < kRails; ++r) b.rail_dip[r] = rel <= b.sweep() ? depth / code_gain() : 0.0;
  };
  const WarmRun w = run_warmup(b, 2, plan, hook, every_visit);
  check_rises(b, w, "a raise of base_shift restarts the count at 2^(base_shift + 2)");

  std::vector<int64_t> left(kCores);
  for (int s = 0; s < kCores; ++s) left[s] = droop_left(b, s, quiet_code[s], w.base[s]);
  b.expect(droop_left_small(quiet_code, droop_code, left, int64_t(1) << 3),
           "at most e^-4 of a droop at admission is left after a raise of base_shift");
}

// base_shift lowered during the warm-up. First 1 is raised to 3, and the
// lowering back to 1 meets a count of about 27, above the floor of 8, which
// it keeps. Then 3 is lowered to 1 once the count has fallen to 7 or 6, which
// the floor of 8 raises. That change lands a cycle after the code sample of
// sensor mid, so mid meets it a visit later.
void scenario_shift_lower(Bench& b) {
  const int mid = kCores / 2;
  start_shift_bench(b, 1, 1);
  std::vector<ShiftChange> plan = {{sample_at(b, mid, 3), 3}, {sample_at(b, mid, 8), 1}};
  WarmRun w = run_warmup(b, 1, plan, no_hook, every_visit);
  check_rises(b, w, "a lower base_shift keeps a larger count");

  start_shift_bench(b, 3, 1);
  plan = {{sample_at(b, mid, 26) + 1, 1}};
  w = run_warmup(b, 3, plan, no_hook, every_visit);
  check_rises(b, w, "a lower base_shift raises a smaller count to its own floor");
}

// base_shift raised from 1 to 3 while the visits do not update, first with
// every rail frozen by a request and then with the codes of the even sensors
// out of range. Those visits leave N alone, so the first update after them
// raises the count.
void scenario_shift_frozen(Bench& b) {
  const int mid = kCores / 2;
  const int64_t sweep = b.sweep();
  start_shift_bench(b, 1, 1);
  // The third and fourth visits of every sensor fall in the request. It
  // freezes the rail from the cycle after it rises to the cycle it falls.
  auto held = [&](int64_t rel) { return rel >= 3 * sweep && rel < 5 * sweep; };
  auto hold_hook = [&](int64_t rel) {
    for (int r = 0; r < kRails; ++r) b.in.vr_busy[r] = held(rel);
  };
  auto unfrozen = [&](int, int64_t t) { return !held(t - 1); };
  std::vector<ShiftChange> plan = {{3 * sweep + sweep / 2, 3}};
  WarmRun w = run_warmup(b, 1, plan, hold_hook, unfrozen);
  check_rises(b, w, "a change of base_shift on a frozen rail takes effect at the next update");

  // The code reaches the input flop a cycle after it is driven, so it is
  // driven out of range in the four cycles before each sample.
  start_shift_bench(b, 1, 1);
  b.in.cfg.range_limit = 10;
  auto skipped = [&](int s, int64_t t) {
    return s % 2 == 0 && (t == sample_at(b, s, 3) || t == sample_at(b, s, 4));
  };
  auto range_hook = [&](int64_t rel) {
    for (int s = 0; s < kCores; ++s) {
      bool out = false;
      for (int64_t k = 1; k <= 4; ++k) out = out || skipped(s, rel + k);
      b.sensor[s].fault = out ? 2 : 0;
    }
  };
  auto in_range = [&](int s, int64_t t) { return !skipped(s, t); };
  plan = {{sample_at(b, mid, 3), 3}};
  w = run_warmup(b, 1, plan, range_hook, in_range);
  check_rises(b, w, "a change of base_shift met out of range takes effect at the next update");
  bool none_bad = true;
  for (int s = 0; s < kCores; ++s) none_bad = none_bad && !b.bad(s);
  b.expect(none_bad, "four codes out of range below range_limit mark no sensor bad");
}

// A change of base_shift that meets a count at or above the new floor. With
// warmup 40 at shift 1, a change to 3 five visits in leaves the count of 36
// or 37 alone, and so does a later raise of warmup to 60. Then the change
// lands as the count reaches 32, which it keeps in the sensors from mid on,
// and raises back from 31 in the sensors below.
void scenario_shift_large(Bench& b) {
  const int mid = kCores / 2;
  start_shift_bench(b, 1, 40);
  const int64_t at = sample_at(b, mid, 4);
  std::vector<ShiftChange> plan = {{at, 3}};
  auto warmup_hook = [&](int64_t rel) { b.in.cfg.warmup = rel >= at ? 60 : 40; };
  WarmRun w = run_warmup(b, 1, plan, warmup_hook, every_visit);
  check_rises(b, w, "a change of base_shift leaves a count above its floor alone");

  start_shift_bench(b, 1, 40);
  plan = {{sample_at(b, mid, 9), 3}};
  w = run_warmup(b, 1, plan, no_hook, every_visit);
  check_rises(b, w, "a change of base_shift raises a count just below its floor");
}

// Changes of base_shift and warmup at random times through the warm-up,
// with rails frozen, codes out of range and sensors readmitted, compared
// with the reference. The seeds are fixed and apart from the bench's own.
void scenario_shift_random(Bench& b) {
  const int64_t raised = b.model.n_resize_raised;
  const int64_t kept = b.model.n_resize_kept;
  const int64_t held = b.model.n_resize_held;
  const int64_t sweep = b.sweep();
  for (unsigned seed : {101u, 202u, 303u}) {
    std::mt19937 rng(seed);
    auto irand = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
    auto chance = [&](double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; };
    b.restart(2);
    Config& c = b.in.cfg;
    c.en_droop = false;
    c.base_shift = unsigned(irand(0, 3));
    c.warmup = unsigned(irand(0, 24));
    c.range_limit = 20;
    b.run(2);

    // No count exceeds 32 at these shifts and warmups, and the last request
    // ends a sweep after the changes.
    const int64_t changes = 24 * sweep;
    const int64_t end = changes + 40 * sweep;
    std::vector<int> busy_left(kRails, 0), fault_left(kCores, 0), fault_kind(kCores, 0);
    c.en_droop = true;
    const int64_t t0 = b.cycle;
    while (b.cycle - t0 < end) {
      const int64_t rel = b.cycle - t0;
      if (rel < changes) {
        if (chance(12.0 / double(changes))) c.base_shift = unsigned(irand(0, 3));
        if (chance(4.0 / double(changes))) c.warmup = unsigned(irand(0, 24));
        for (int r = 0; r < kRails; ++r) {
          if (busy_left[r] == 0 && chance(1.0 / double(2 * sweep))) busy_left[r] = irand(1, int(sweep));
        }
        for (int s = 0; s < kCores; ++s) {
          if (fault_left[s] == 0 && chance(1.0 / double(4 * sweep))) {
            fault_left[s] = irand(1, 6);
            fault_kind[s] = irand(2, 3);
          }
        }
        if (chance(3.0 / double(changes))) {
          const int s = irand(0, kCores - 1);
          c.sensor_off[s] = !c.sensor_off[s];
        }
      } else if (rel == changes) {
        std::fill(c.sensor_off.begin(), c.sensor_off.end(), false);
      }
      for (int r = 0; r < kRails; ++r) {
        b.in.vr_busy[r] = busy_left[r] > 0;
        if (busy_left[r] > 0) busy_left[r]--;
      }
      for (int s = 0; s < kCores; ++s) {
        b.sensor[s].fault = fault_left[s] > 0 ? fault_kind[s] : 0;
        if (fault_left[s] > 0) fault_left[s]--;
      }
      b.step();
    }
    b.expect(b.dut->ready, "every sensor warm after random changes of base_shift");
  }
  b.expect(b.model.n_resize_raised > raised, "a change of base_shift raised a warm-up count");
  b.expect(b.model.n_resize_kept > kept, "a change of base_shift met a count at its floor or above");
  b.expect(b.model.n_resize_held > held, "a change of base_shift met a visit without an update");
}

void scenario_random(Bench& b, int cycles) {
  b.restart(3);
  for (int r = 0; r < kRails; ++r) b.in.valid[r] = false;
  b.in.cfg.stuck_window = 300;
  std::vector<bool> long_sag(kRails, false);
  b.start_ticks(400, 100);
  for (int i = 0; i < cycles; ++i) {
    // meter ticks, overruns, short intervals that cut a pass
    if (b.chance(1.0 / 2000)) {
      b.tick_period = b.chance(0.2) ? b.irand(5, 80) : b.irand(300, 600);
      b.busy_cycles = b.chance(0.2) ? b.tick_period + b.irand(0, 20) : b.irand(0, b.tick_period - 1);
    }
    if (b.chance(1.0 / 3000)) b.in.cfg.en_pmeter = !b.in.cfg.en_pmeter;
    if (b.chance(1.0 / 500)) {
      int s = b.irand(0, kCores - 1);
      b.in.power[s] = b.chance(0.1) ? kPowerMax : unsigned(b.irand(0, 20000));
    }
    // configuration changes, as the register file would apply them
    if (b.chance(1.0 / 600)) {
      Config& c = b.in.cfg;
      c.vote = unsigned(b.irand(0, std::min(kPerRail, 4)));
      c.base_shift = unsigned(b.irand(0, 6));
      c.freeze_max = unsigned(b.irand(0, 300));
      c.warmup = unsigned(b.irand(0, 5));
      c.range_lo = unsigned(b.irand(0, 6));
      c.range_hi = unsigned(kCodeMax - b.irand(0, 6));
      c.range_limit = unsigned(b.irand(0, 6));
      c.stuck_window = b.chance(0.3) ? 0 : unsigned(b.irand(40, 400));
      c.margin_set[1] = b.irand(0, 8);
      c.margin_rel[1] = c.margin_set[1] + b.irand(0, 4);
      c.l1_ref = b.chance(0.5);
      c.l1_window = b.chance(0.1) ? unsigned(b.irand(0, 300)) : unsigned(b.irand(0, 40));
      if (c.l1_ref) {
        c.margin_rel[0] = -b.irand(1, 4);
        c.margin_set[0] = c.margin_rel[0] - b.irand(1, 5);
      } else {
        c.margin_set[0] = c.margin_set[1] + b.irand(0, 6);
        c.margin_rel[0] = c.margin_set[0] + b.irand(0, 4);
      }
      for (int r = 0; r < kRails; ++r) {
        c.k_gain[r] = unsigned(std::max(1, int(Bench::default_k()) + b.irand(-20, 20)));
        c.ir_gain[r] = unsigned(b.irand(0, 800));
        c.own_gain[r] = b.chance(0.1) ? 4095u : unsigned(b.irand(0, 800));
        c.own_worst[r] = unsigned(b.irand(0, 64));
      }
      for (int s = 0; s < kCores; ++s) c.sensor_off[s] = b.chance(0.05);
    }
    if (b.chance(1.0 / 3000)) b.in.cfg.en_droop = !b.in.cfg.en_droop;
    if (!b.in.cfg.en_droop && b.chance(1.0 / 200)) b.in.cfg.en_droop = true;
    // plant
    for (int r = 0; r < kRails; ++r) {
      if (b.chance(1.0 / 400)) b.in.need[r] = unsigned(b.irand(140, 158));
      if (b.chance(1.0 / 700)) b.in.curr[r] = unsigned(b.irand(0, 30000));
      if (b.chance(1.0 / 700)) b.in.vmean[r] = b.chance(0.1) ? unsigned(b.irand(0, 4095)) : b.in.vmodel[r];
      if (b.chance(1.0 / 50)) {
        int v = int(b.in.vmodel[r]) + b.irand(-8, 8);
        b.in.vmodel[r] = unsigned(std::min(std::max(v, 150 * 16), 175 * 16));
      }
      if (b.chance(1.0 / 300)) b.rail_dip[r] = b.uniform(2.0, 16.0);
      if (b.rail_dip[r] > 0 && !long_sag[r] && b.chance(1.0 / 6)) b.rail_dip[r] = 0.0;
      // long sags, regulator and telemetry holds
      if (!long_sag[r] && b.chance(1.0 / 3000)) {
        long_sag[r] = true;
        b.rail_dip[r] = b.uniform(2.0, 6.0);
      }
      if (long_sag[r] && b.chance(1.0 / 300)) {
        long_sag[r] = false;
        b.rail_dip[r] = 0.0;
      }
      if (b.chance(1.0 / 4000)) b.in.vr_fault[r] = !b.in.vr_fault[r];
      if (b.chance(1.0 / 4000)) b.in.tel_stale[r] = !b.in.tel_stale[r];
      if (b.chance(1.0 / 1000)) {
        b.in.vr_busy[r] = !b.in.vr_busy[r];
        b.in.vr_req[r] = b.chance(0.5) ? b.in.vmodel[r] / 16 : unsigned(b.irand(150, 175));
      }
    }
    for (int s = 0; s < kCores; ++s) {
      Sensor& sn = b.sensor[s];
      if (b.chance(1.0 / 500)) sn.dip = b.uniform(2.0, 16.0);
      if (sn.dip > 0 && b.chance(1.0 / 5)) sn.dip = 0.0;
      if (b.chance(1.0 / 20000)) {
        sn.fault = b.irand(1, 3);
        sn.stuck_code = b.in.code[s];
      }
      if (sn.fault && b.chance(1.0 / 300)) sn.fault = 0;
      if (b.chance(1.0 / 5000)) sn.offset = b.uniform(-0.05, 0.05) * kCodeMax;
      if (b.chance(1.0 / 4000)) b.in.bad_clr[s] = true;
    }
    if (b.chance(1.0 / 40000)) {
      b.reset(b.irand(1, 4));
      for (int r = 0; r < kRails; ++r) b.in.valid[r] = false;
    }
    for (int r = 0; r < kRails; ++r) {
      if (!b.in.valid[r] && b.chance(1.0 / 400)) b.in.valid[r] = true;
    }
    b.step();
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (std::getenv("TB_NO_FATAL")) Verilated::fatalOnError(false);
  const unsigned seed = static_cast<unsigned>(tb_plusarg("seed", 1));
  const int cycles = static_cast<int>(tb_plusarg("cycles", 120000));

  auto* dut = new Vtb_snsif_top;
  Bench b(dut, seed);
  dut->clk = 0;
  dut->rst_n = 0;
  dut->eval();

  struct Named {
    const char* name;
    void (*fn)(Bench&);
  } directed[] = {
      {"convergence", scenario_convergence}, {"thresholds", scenario_thresholds},
      {"need", scenario_need},               {"range", scenario_range},
      {"stuck", scenario_stuck},             {"vote", scenario_vote},
      {"ir", scenario_ir},                   {"valid", scenario_valid},
      {"blind", scenario_blind},             {"need_bypass", scenario_need_bypass},
      {"window", scenario_window},           {"vnet_freeze", scenario_vnet_freeze},
      {"hold", scenario_hold},               {"dead_ramp", scenario_dead_ramp},
      {"normal_ramp", scenario_normal_ramp}, {"request_freeze", scenario_request_freeze},
      {"own", scenario_own},                 {"admission_droop", scenario_admission_droop},
      {"shift_raise", scenario_shift_raise}, {"shift_lower", scenario_shift_lower},
      {"shift_frozen", scenario_shift_frozen}, {"shift_large", scenario_shift_large},
      {"shift_random", scenario_shift_random},
  };
  for (auto& d : directed) {
    int64_t errors = b.errors;
    d.fn(b);
    std::printf("scenario %-12s %s at cycle %lld\n", d.name, b.errors == errors ? "ok" : "FAILED",
                (long long)b.cycle);
  }
  int64_t errors = b.errors;
  scenario_random(b, cycles);
  std::printf("scenario %-12s %s at cycle %lld\n", "random", b.errors == errors ? "ok" : "FAILED",
              (long long)b.cycle);
  std::printf("activity: %lld sensor flags, %lld rail flags, %lld bad-sensor cycles, %lld ready cycles\n",
              (long long)b.n_set, (long long)b.n_rail_set, (long long)b.n_bad, (long long)b.n_ready);
  bool exercised = b.n_set > 0 && b.n_rail_set > 0 && b.n_bad > 0 && b.n_ready > 0 && b.n_own_valid > 0;
  if (!exercised) std::printf("stimulus did not reach every behaviour\n");
  dut->final();
  delete dut;
  if (b.errors == 0 && exercised && b.checks > 0) {
    std::printf("PASS: %lld checks, %lld cycles, seed %u\n", (long long)b.checks, (long long)b.cycle,
                seed);
    return 0;
  }
  std::printf("FAIL: %lld errors in %lld checks, seed %u\n", (long long)b.errors, (long long)b.checks,
              seed);
  return 1;
}
