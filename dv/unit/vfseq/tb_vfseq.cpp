// Unit testbench of lm_vfseq with regulator and clock-generator agents.

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb_vfseq_top.h"
#include "verilated.h"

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
constexpr int kPoints = 32;
constexpr int kInterval = 533;

// BIT ACCESS
template <std::size_t N>
void put(VlWide<N>& sig, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; b++) {
    const int i = lsb + b;
    const uint32_t mask = 1u << (i % 32);
    if ((value >> b) & 1u) {
      sig[i / 32] |= mask;
    } else {
      sig[i / 32] &= ~mask;
    }
  }
}

template <typename T, typename = std::enable_if_t<std::is_integral<T>::value>>
void put(T& sig, int lsb, int width, uint32_t value) {
  using U = typename std::make_unsigned<T>::type;
  const U field = static_cast<U>(((width >= 32) ? 0xffffffffu : ((1u << width) - 1u)));
  U s = static_cast<U>(sig);
  s = static_cast<U>(s & ~(static_cast<U>(field) << lsb));
  s = static_cast<U>(s | (static_cast<U>(value & field) << lsb));
  sig = static_cast<T>(s);
}

template <std::size_t N>
uint32_t get(const VlWide<N>& sig, int lsb, int width) {
  uint32_t v = 0;
  for (int b = 0; b < width; b++) {
    const int i = lsb + b;
    v |= ((sig[i / 32] >> (i % 32)) & 1u) << b;
  }
  return v;
}

template <typename T, typename = std::enable_if_t<std::is_integral<T>::value>>
uint32_t get(const T& sig, int lsb, int width) {
  const uint64_t s = static_cast<uint64_t>(sig);
  return static_cast<uint32_t>((s >> lsb) & ((width >= 32) ? 0xffffffffull : ((1ull << width) - 1)));
}

// SPECIFICATION LOOKUPS
struct Table {
  int ratio[kPoints];
  int vcode[kPoints];
  int offset;
  bool operator==(const Table& o) const {
    return offset == o.offset && std::equal(ratio, ratio + kPoints, o.ratio) &&
           std::equal(vcode, vcode + kPoints, o.vcode);
  }
};

int sat8(int x) { return std::min(255, std::max(0, x)); }
bool same_words(const Table& a, const Table& b) {
  return std::equal(a.ratio, a.ratio + kPoints, b.ratio) &&
         std::equal(a.vcode, a.vcode + kPoints, b.vcode);
}
int point_need(const Table& t, int i) { return sat8(t.vcode[i] + t.offset); }

int need_of(const Table& t, int ratio) {
  for (int i = 0; i < kPoints; i++) {
    if (t.ratio[i] >= ratio) return point_need(t, i);
  }
  return 255;
}

int fmax_of(const Table& t, int vcode) {
  int best = 0;
  for (int i = 0; i < kPoints; i++) {
    if (point_need(t, i) <= vcode) best = t.ratio[i];
  }
  return best;
}

// AGENTS
struct ClkAgent {
  int cur = 0;
  bool busy = false;
  int next = 0;
  long due = 0;
  bool wait_fall = false;
  int lat_min = 1;
  int lat_max = 30;
  long never_until = -1;  // acknowledges held back until this cycle
  bool dead = false;
  int exposure() const { return busy ? std::max(cur, next) : cur; }
};

struct VrAgent {
  int vack = 0;
  bool busy = false;
  int next = 0;
  long due = 0;
  bool wait_fall = false;
  int lat_min = 5;
  int lat_max = 120;
  long never_until = -1;
  bool dead = false;
  int safe() const { return busy ? std::min(vack, next) : vack; }
};

// Port-side view of one handshake, kept by the testbench for its checks.
struct PortTrack {
  bool req_prev = false;
  int data_prev = 0;
  bool open = false;          // request up and acknowledge not yet seen
  long rise = -1;
  long ack_pin = -1;          // cycle of the acknowledge that closed the transfer
  bool taken_pending = false; // acknowledge seen on the pin, taken next cycle
  bool increase = false;      // the open clock request raises the ratio
};

struct Config {
  Table table[kRails];
  int guardband[kRails];
  int agb[kRails];
  int vmin = 90;
  int vmax = 255;
  int boot = 150;
  int slew = 3;
  int slew_step = 6000;
  int vr_timeout = 400;
  int clk_timeout = 300;
  int vmean_log2 = 4;
  int vmean_spacing = 32;
  int fs_ratio = 40;
  int fs_vcode = 160;
  int incr_spacing = 0;
  int incr_step = 0;
  int agb_max[kRails] = {};
};

// One frequency increase as seen on the clock port.
struct IncreaseRise {
  long cycle;
  int core;
  int ratio;
  int from;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_vfseq_top>(ctx_.get());
    clear_since_reset();
    for (int r = 0; r < kRails; r++) {
      for (int i = 0; i < kPoints; i++) {
        cfg_.table[r].ratio[i] = 8 + 4 * i;
        cfg_.table[r].vcode[i] = 100 + 3 * i;
      }
      cfg_.table[r].offset = static_cast<int>(rnd(0, 6)) - 3;
      cfg_.guardband[r] = 4;
      cfg_.agb[r] = 0;
      in_use_[r] = cfg_.table[r];
      pending_[r] = false;
    }
    load_registers();
    for (int c = 0; c < kCores; c++) {
      target_[c] = 0;
      therm_force_[c] = false;
      safe_force_[c] = false;
    }
    // Power-on state of the agents, safe under the table.
    for (int c = 0; c < kCores; c++) clk_[c].cur = 8 + 4 * static_cast<int>(rnd(0, 8));
    for (int r = 0; r < kRails; r++) vr_[r].vack = 210;
  }

  ~Bench() { top_->final(); }

  uint32_t rnd(uint32_t lo, uint32_t hi) {
    return std::uniform_int_distribution<uint32_t>(lo, hi)(rng_);
  }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  // STIMULUS STATE
  Config cfg_;
  int target_[kCores];
  bool therm_force_[kCores];
  bool safe_force_[kCores];
  bool droop_[kRails] = {};
  bool alert_hold_[kRails] = {};
  bool safe_rail_[kRails] = {};
  int snsif_lag_[kRails] = {};
  int snsif_hold_[kRails] = {};  // -1 follows the need with a lag, otherwise a fixed value
  struct ScheduledAck {
    long offset;
    bool rail;
    int index;
  };
  std::vector<ScheduledAck> scheduled_acks_;
  bool en_ = false;
  bool en_alloc_ = true;
  bool rst_n_ = false;
  bool rst_applied_ = false;
  bool random_droop_ = false;
  double droop_rate_ = 0.0;
  bool random_hold_ = false;
  double spurious_rate_ = 0.0;
  ClkAgent clk_[kCores];
  VrAgent vr_[kRails];

  long cycle_ = 0;
  long checks_ = 0;
  long errors_ = 0;
  long ticks_ = 0;
  long release_cycle_ = -1000000;
  long clk_increases_ = 0;
  long hold_cycles_ = 0;
  long hold_vr_decreases_ = 0;
  long vr_decreases_ = 0;
  long clk_timeouts_ = 0;
  int late_core_ = -1;  // silent until its request times out, then late
  long vr_timeouts_ = 0;
  long unexpected_ = 0;
  long adoptions_ = 0;
  long stale_acks_ = 0;
  long request_rises_ = 0;
  int increase_after_code_[kRails] = {};
  bool increase_to_target_ = false;
  bool exact_increase_ = false;  // targets stable and taken, every increase is the step ratio
  std::vector<IncreaseRise> increase_log_[kRails];
  std::vector<std::pair<long, int>> vr_ack_log_[kRails];
  long vr_decrease_rises_[kRails] = {};
  long vr_decrease_clock_open_[kRails] = {};
  long vr_rises_[kRails] = {};
  int vr_rise_code_[kRails] = {};

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3)));

  void check(bool ok, const char* what, int index, long a, long b) {
    checks_++;
    if (!ok) error("cycle %ld: %s [%d]: %ld vs %ld", cycle_, what, index, a, b);
  }

  // REGISTER FILE TABLES
  // The active and shadow tables of lm_regs with its dirty and pending
  // flags. An apply makes a dirty rail pending, a table write to a pending
  // rail is refused, and an adopt pulse of a pending rail copies its shadow
  // words into the active copy at the end of that cycle.
  Table reg_active_[kRails];
  Table reg_shadow_[kRails];
  bool reg_pending_[kRails] = {};
  bool reg_dirty_[kRails] = {};
  bool stray_[kRails] = {};  // shadow words written but not meant for a commit
  bool stray_writes_ = false;
  long refused_writes_ = 0;
  long adopt_copies_ = 0;
  long stray_pending_ = 0;
  int unpending_adopts_[kRails] = {};

  // After a reset firmware has programmed both copies with the committed tables.
  void load_registers() {
    for (int r = 0; r < kRails; r++) {
      reg_active_[r] = cfg_.table[r];
      reg_shadow_[r] = cfg_.table[r];
      reg_pending_[r] = false;
      reg_dirty_[r] = false;
      stray_[r] = false;
      unpending_adopts_[r] = 0;
    }
  }

  // Stray values in the shadow words of a rail that is not pending, which
  // the sequencer must not look at.
  void write_stray(int r) {
    if (reg_pending_[r]) {
      refused_writes_++;
      return;
    }
    for (int i = 0; i < kPoints; i++) {
      reg_shadow_[r].ratio[i] = static_cast<int>(rnd(0, 255));
      reg_shadow_[r].vcode[i] = static_cast<int>(rnd(0, 255));
    }
    reg_dirty_[r] = true;
    stray_[r] = true;
  }

  // CONFIGURATION TO THE PORTS
  void drive_config() {
    auto* t = top_.get();
    for (int r = 0; r < kRails; r++) {
      for (int i = 0; i < kPoints; i++) {
        put(t->vf_ratio, (r * kPoints + i) * 8, 8, reg_active_[r].ratio[i]);
        put(t->vf_vcode, (r * kPoints + i) * 8, 8, reg_active_[r].vcode[i]);
        put(t->shadow_ratio, (r * kPoints + i) * 8, 8, reg_shadow_[r].ratio[i]);
        put(t->shadow_vcode, (r * kPoints + i) * 8, 8, reg_shadow_[r].vcode[i]);
      }
      put(t->shadow_pending, r, 1, reg_pending_[r]);
      put(t->guardband, r * 8, 8, cfg_.guardband[r]);
      put(t->agb_offset, r * 8, 8, static_cast<uint32_t>(cfg_.agb[r]) & 0xff);
      put(t->fuse_offset, r * 8, 8, static_cast<uint32_t>(cfg_.table[r].offset) & 0xff);
      put(t->agb_max, r * 8, 8, static_cast<uint32_t>(cfg_.agb_max[r]) & 0xff);
    }
    t->incr_spacing = cfg_.incr_spacing;
    t->incr_step = cfg_.incr_step;
    t->vmin = cfg_.vmin;
    t->vmax = cfg_.vmax;
    t->boot_vcode = cfg_.boot;
    t->slew = cfg_.slew;
    t->slew_step = cfg_.slew_step;
    t->vr_timeout = cfg_.vr_timeout;
    t->clk_timeout = cfg_.clk_timeout;
    t->vmean_log2 = cfg_.vmean_log2;
    t->vmean_spacing = cfg_.vmean_spacing;
    t->failsafe_ratio = cfg_.fs_ratio;
    t->failsafe_vcode = cfg_.fs_vcode;
  }

  // A new table is committed at a tick, as lm_regs would apply it.
  bool commit_pending_ = false;
  Table commit_table_[kRails];
  long commit_cycle_[kRails] = {};
  long adopt_cycle_[kRails] = {};  // first cycle with the pending flag low
  long strobe_cycle_[kRails] = {};  // last cycle with the adopt strobe high

  void commit_table(int r, const Table& t) {
    commit_pending_ = true;
    for (int q = 0; q < kRails; q++) {
      if (q == r) commit_table_[q] = t;
      else commit_table_[q] = cfg_.table[q];
    }
  }

  // ONE CYCLE
  void step() {
    auto* t = top_.get();
    const bool tick = (cycle_ % kInterval) == (kInterval - 1);
    observe(tick);

    // Acknowledges for this cycle
    uint64_t clk_ack_bits[2] = {0, 0};
    for (int c = 0; c < kCores; c++) {
      bool ack = agent_clk(c);
      if (ack) clk_ack_bits[c / 64] |= 1ull << (c % 64);
    }
    uint32_t vr_ack_bits = 0;
    for (int r = 0; r < kRails; r++) {
      if (agent_vr(r)) vr_ack_bits |= 1u << r;
    }
    spurious(clk_ack_bits, vr_ack_bits);
    for (int c = 0; c < kCores; c++) {
      put(t->clk_ack, c, 1, (clk_ack_bits[c / 64] >> (c % 64)) & 1u);
      ack_pin_clk_[c] = (clk_ack_bits[c / 64] >> (c % 64)) & 1u;
    }
    t->vr_ack = vr_ack_bits;
    for (int r = 0; r < kRails; r++) ack_pin_vr_[r] = (vr_ack_bits >> r) & 1u;

    // Other inputs for this cycle
    if (random_droop_) {
      for (int r = 0; r < kRails; r++) {
        if (droop_[r]) {
          if (chance(0.08)) droop_[r] = false;
        } else if (chance(droop_rate_)) {
          droop_[r] = true;
        }
      }
    }
    if (random_hold_) {
      for (int r = 0; r < kRails; r++) {
        if (alert_hold_[r]) {
          if (chance(0.002)) alert_hold_[r] = false;
        } else if (chance(0.0004)) {
          alert_hold_[r] = true;
        }
      }
    }
    for (int r = 0; r < kRails; r++) {
      put(t->alert_hold, r, 1, alert_hold_[r]);
      hold_applied_[r] = alert_hold_[r];
      hold_cycles_ += alert_hold_[r];
      put(t->droop, r, 1, droop_[r]);
      put(t->safe_rail, r, 1, safe_rail_[r]);
      droop_applied_[r] = droop_[r];
      int need_in;
      if (snsif_hold_[r] >= 0) {
        need_in = snsif_hold_[r];
      } else {
        const int lag = snsif_lag_[r];
        need_in = need_hist_[r].size() > static_cast<size_t>(lag)
                      ? need_hist_[r][need_hist_[r].size() - 1 - lag]
                      : 0;
      }
      put(t->snsif_need, r * 8, 8, need_in);
      snsif_in_[r] = need_in;
    }
    for (int c = 0; c < kCores; c++) {
      put(t->target, c * 8, 8, target_[c]);
      put(t->therm_force, c, 1, therm_force_[c]);
      put(t->safe_force, c, 1, safe_force_[c]);
    }
    t->tick = tick;
    t->en_block = en_;
    t->en_vfseq = en_;
    t->en_alloc = en_alloc_;
    t->rst_n = rst_n_;
    rst_applied_ = rst_n_;
    if (!rst_n_) load_registers();
    if (stray_writes_ && rst_n_ && chance(0.004)) write_stray(static_cast<int>(rnd(0, kRails - 1)));
    drive_config();
    if (tick) ticks_++;

    t->clk = 0;
    t->eval();
    const uint32_t adopt_bits = t->adopt;
    const uint32_t unit_pending_bits = t->stat_table_pending;
    t->clk = 1;
    t->eval();

    // Adoption copies the shadow words of a pending rail at the same edge.
    for (int r = 0; r < kRails && rst_n_; r++) {
      if (!((adopt_bits >> r) & 1u)) continue;
      strobe_cycle_[r] = cycle_;
      if (!((unit_pending_bits >> r) & 1u)) {
        unpending_adopts_[r]++;
        check(unpending_adopts_[r] <= 1, "adopt without a pending table after bring-up", r,
              unpending_adopts_[r], 1);
      }
      if (reg_pending_[r]) {
        reg_active_[r] = reg_shadow_[r];
        reg_pending_[r] = false;
        adopt_copies_++;
      }
    }

    // The applied configuration changes at the edge that ends the tick. Stray
    // words are written back before the commit, so their rail stays dirty
    // and is adopted unchanged.
    if (tick && commit_pending_) {
      for (int r = 0; r < kRails; r++) {
        if (stray_[r]) {
          std::copy(cfg_.table[r].ratio, cfg_.table[r].ratio + kPoints, reg_shadow_[r].ratio);
          std::copy(cfg_.table[r].vcode, cfg_.table[r].vcode + kPoints, reg_shadow_[r].vcode);
          stray_[r] = false;
        }
        if (!same_words(commit_table_[r], cfg_.table[r])) {
          if (reg_pending_[r]) {
            refused_writes_++;
            std::copy(cfg_.table[r].ratio, cfg_.table[r].ratio + kPoints, commit_table_[r].ratio);
            std::copy(cfg_.table[r].vcode, cfg_.table[r].vcode + kPoints, commit_table_[r].vcode);
          } else {
            reg_shadow_[r] = commit_table_[r];
            reg_dirty_[r] = true;
          }
        }
        if (!(cfg_.table[r] == commit_table_[r])) {
          cfg_.table[r] = commit_table_[r];
          pending_[r] = true;
          commit_cycle_[r] = cycle_ + 1;
        }
        if (reg_dirty_[r]) {
          reg_pending_[r] = true;
          reg_dirty_[r] = false;
          if (!pending_[r]) {
            stray_pending_++;
            pending_[r] = true;
            commit_cycle_[r] = cycle_ + 1;
          }
        }
      }
      commit_pending_ = false;
    }
    rst_prev_ = rst_applied_;
    cycle_++;
  }

  void run(long cycles) {
    for (long i = 0; i < cycles && errors_ < 20; i++) step();
  }

  void reset(int cycles) {
    rst_n_ = false;
    run(cycles);
    rst_n_ = true;
    release_cycle_ = cycle_;
  }

  // Forgets everything learnt since the last reset.
  void clear_since_reset() {
    for (int c = 0; c < kCores; c++) clk_track_[c] = PortTrack{};
    for (int r = 0; r < kRails; r++) {
      vr_track_[r] = PortTrack{};
      vm_synced_[r] = false;
      vm_acc_[r] = 0;
      vmean_sum_[r] = 0;
      vmean_count_[r] = 0;
      vmean_expect_[r] = 0;
      vmean_spacing_[r] = 0;
      vmean_check_[r] = false;
      rail_known_[r] = false;
    }
    for (int c = 0; c < kCores; c++) {
      first_clk_ratio_[c] = -1, first_clk_ack_[c] = -1, first_clk_rise_[c] = -1;
    }
    for (int r = 0; r < kRails; r++) last_increase_[r] = -1000000, last_increase_core_[r] = -1;
    for (int r = 0; r < kRails; r++) first_vr_code_[r] = -1, first_vr_cycle_[r] = -1;
    droop_ready_cycle_ = -1;
    expect_unexp_clk_.clear();
    expect_unexp_vr_.clear();
  }

  // Runs until no request has been up for a while.
  bool settle(long limit) {
    long quiet = 0;
    for (long i = 0; i < limit && errors_ < 20; i++) {
      step();
      bool any = false;
      for (int c = 0; c < kCores; c++) {
        if (!clk_[c].dead) any = any || clk_track_[c].req_prev || clk_[c].busy;
      }
      for (int r = 0; r < kRails; r++) {
        if (cycle_ >= vr_[r].never_until) any = any || vr_track_[r].req_prev || vr_[r].busy;
      }
      quiet = any ? 0 : quiet + 1;
      if (quiet > 300) return true;
    }
    return false;
  }

  // EXPECTED SETTLED STATE
  bool top_boot_done() const { return top_->stat_boot_done; }
  int lowest(int r) const { return in_use_[r].ratio[0]; }
  int top_ratio(int r) const { return in_use_[r].ratio[kPoints - 1]; }

  int core_target(int c) const {
    const int r = c / kPerRail;
    const int fs = std::max(cfg_.fs_ratio, lowest(r));
    int t = target_[c];
    const bool forced = therm_force_[c] || safe_force_[c];
    if (forced) t = std::min(t, fs);
    t = std::max(t, lowest(r));
    t = std::min(t, top_ratio(r));
    return t;
  }

  // Floor of the boot and fail-safe codes, the whole guardband at the lowest ratio.
  int base_floor(int r) const {
    const int need_lo = need_of(in_use_[r], lowest(r));
    return std::max(need_lo, std::min(need_lo + cfg_.guardband[r] + cfg_.agb_max[r], cfg_.vmax));
  }

  // Request code of a rail in supervisor fail-safe, before the max with the normal Vreq.
  int safe_floor(int r) const {
    return std::min(std::max(cfg_.fs_vcode, base_floor(r)), cfg_.vmax);
  }

  int rail_vt(int r, int max_target) const {
    int v = need_of(in_use_[r], max_target) + std::max(cfg_.guardband[r] + cfg_.agb[r], 0);
    return std::min(std::max(v, cfg_.vmin), cfg_.vmax);
  }

  void check_settled(const char* label) {
    auto* t = top_.get();
    const long errors_before = errors_;
    for (int r = 0; r < kRails; r++) check(!pending_[r], "table adopted before settling", r, 1, 0);
    for (int r = 0; r < kRails; r++) {
      int max_target = 0;
      int max_exposure = 0;
      for (int k = 0; k < kPerRail; k++) {
        const int c = r * kPerRail + k;
        const int tc = core_target(c);
        if (clk_[c].dead) {
          max_exposure = std::max(max_exposure, clk_[c].exposure());
          continue;
        }
        max_target = std::max(max_target, tc);
        max_exposure = std::max(max_exposure, tc);
        check(clk_[c].cur == tc, label, c, clk_[c].cur, tc);
        check(static_cast<int>(get(t->stat_ratio, c * 8, 8)) == tc, "status ratio", c,
              get(t->stat_ratio, c * 8, 8), tc);
      }
      const int vt = rail_vt(r, max_target);
      if (errors_ != errors_before) {
        std::printf("rail %d: vack %d vr_fault %u pending %u need %u snsif %d droop %d vt %d\n", r,
                    vr_[r].vack, get(t->stat_vr_fault, r, 1), get(t->stat_table_pending, r, 1),
                    get(t->need, r * 8, 8), snsif_in_[r], droop_[r], vt);
        for (int k = 0; k < kPerRail; k++) {
          const int c = r * kPerRail + k;
          std::printf("  core %d: cur %d target %d fault %u busy %d\n", c, clk_[c].cur,
                      core_target(c), get(t->stat_clk_fault, c, 1), clk_[c].busy);
        }
      }
      const int need_run = need_of(in_use_[r], max_exposure);
      const int guarded = std::min(need_run + cfg_.guardband[r] + cfg_.agb[r], cfg_.vmax);
      int vreq = std::max(vt, std::max(need_run, guarded));
      if (safe_rail_[r]) vreq = std::max(vreq, safe_floor(r));
      check(vr_[r].vack == vreq, "settled rail code", r, vr_[r].vack, vreq);
      check(static_cast<int>(get(t->need, r * 8, 8)) == need_of(in_use_[r], max_exposure),
            "settled need", r, get(t->need, r * 8, 8), need_of(in_use_[r], max_exposure));
    }
  }

  // Bring-up record since the last reset
  int first_clk_ratio_[kCores];
  long first_clk_ack_[kCores];
  long first_clk_rise_[kCores];
  int first_vr_code_[kRails];
  long first_vr_cycle_[kRails];
  long droop_ready_cycle_ = -1;

  void check_bringup() {
    for (int r = 0; r < kRails; r++) {
      long last_ack = -1;
      for (int k = 0; k < kPerRail; k++) {
        const int c = r * kPerRail + k;
        check(first_clk_ratio_[c] == lowest(r), "bring-up first ratio", c, first_clk_ratio_[c],
              lowest(r));
        check(first_clk_ack_[c] >= 0, "bring-up ratio acknowledged", c, first_clk_ack_[c], 0);
        last_ack = std::max(last_ack, first_clk_ack_[c]);
      }
      check(first_vr_cycle_[r] > last_ack, "boot code after the core acknowledges", r,
            first_vr_cycle_[r], last_ack);
      const int code = std::max(cfg_.boot, std::max(need_of(in_use_[r], lowest(r)), base_floor(r)));
      check(first_vr_code_[r] == code, "boot code", r, first_vr_code_[r], code);
      check(droop_ready_cycle_ > last_ack, "droop ready after the core acknowledges", r,
            droop_ready_cycle_, last_ack);
    }
  }

  Table in_use_[kRails];
  bool pending_[kRails];
  bool rail_known_[kRails] = {};

 private:
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_vfseq_top> top_;

  PortTrack clk_track_[kCores];
  PortTrack vr_track_[kRails];
  bool ack_pin_clk_[kCores] = {};
  bool ack_pin_vr_[kRails] = {};
  int snsif_in_[kRails] = {};
  std::vector<int> need_hist_[kRails];
  bool rst_prev_ = false;
  bool droop_applied_[kRails] = {};
  bool hold_applied_[kRails] = {};
  int slew_prev_ = 0;
  int incr_spacing_prev_ = 0;
  int incr_step_prev_ = 0;
  long last_increase_[kRails] = {};
  int last_increase_core_[kRails] = {};

  // Pacing rules of one increase, and its ratio when the targets are stable.
  void check_increase(int c, int ratio) {
    const int r = c / kPerRail;
    const int from = clk_[c].cur;
    if (incr_step_prev_ > 0) {
      check(ratio <= from + incr_step_prev_, "increase within the step", c, ratio,
            from + incr_step_prev_);
    }
    if (incr_spacing_prev_ > 0) {
      check(cycle_ - last_increase_[r] >= incr_spacing_prev_, "increase spacing", c,
            cycle_ - last_increase_[r], incr_spacing_prev_);
      // Lowest index first, so a core at or below the last one starts a new
      // phase, which waits for every increase of the previous phase. A
      // fail-safe request after a late acknowledge is not waited for.
      if (c <= last_increase_core_[r]) {
        for (int k = r * kPerRail; k < (r + 1) * kPerRail; k++) {
          const PortTrack& q = clk_track_[k];
          const bool live = k != c && q.open && q.increase && cycle_ - q.rise <= cfg_.clk_timeout;
          check(!live, "new increase phase with a request open", k, cycle_ - q.rise, cfg_.clk_timeout);
        }
      }
    }
    if (exact_increase_) {
      int expect = std::min(core_target(c), fmax_of(in_use_[r], vr_[r].safe()));
      if (incr_step_prev_ > 0) expect = std::min(expect, from + incr_step_prev_);
      check(ratio == expect, "increase to the step ratio", c, ratio, expect);
    }
    last_increase_[r] = cycle_;
    last_increase_core_[r] = c;
    increase_log_[r].push_back({cycle_, c, ratio, from});
  }
  std::deque<std::pair<long, int>> expect_unexp_clk_;
  std::deque<std::pair<long, int>> expect_unexp_vr_;

  bool vm_synced_[kRails] = {};
  uint32_t vm_acc_[kRails] = {};
  uint64_t vmean_sum_[kRails] = {};
  long vmean_count_[kRails] = {};
  long vmean_spacing_[kRails] = {};
  int vmean_expect_[kRails] = {};
  bool vmean_check_[kRails] = {};

  long reset_wait() const { return std::max(cfg_.vr_timeout, cfg_.clk_timeout); }

  // AGENT BEHAVIOUR
  bool agent_clk(int c) {
    ClkAgent& a = clk_[c];
    const bool req = clk_track_[c].req_prev;
    const int ratio = clk_track_[c].data_prev;
    bool ack = false;
    if (a.busy && cycle_ >= a.due && !a.dead && cycle_ >= a.never_until) {
      ack = true;
      stale_acks_ += !req;
      a.cur = a.next;
      a.busy = false;
      a.wait_fall = true;
    } else if (!a.busy && !a.wait_fall && req) {
      a.busy = true;
      a.next = ratio;
      a.due = cycle_ + rnd(a.lat_min, a.lat_max);
    }
    if (!req) a.wait_fall = false;
    return ack;
  }

  bool agent_vr(int r) {
    VrAgent& a = vr_[r];
    const bool req = vr_track_[r].req_prev;
    const int code = vr_track_[r].data_prev;
    bool ack = false;
    if (a.busy && cycle_ >= a.due && !a.dead && cycle_ >= a.never_until) {
      ack = true;
      a.vack = a.next;
      a.busy = false;
      a.wait_fall = true;
    } else if (!a.busy && !a.wait_fall && req) {
      a.busy = true;
      a.next = code;
      a.due = cycle_ + rnd(a.lat_min, a.lat_max);
    }
    if (!req) a.wait_fall = false;
    return ack;
  }

  // Acknowledges with nothing in flight, each expected as an event two cycles on.
  void spurious(uint64_t* clk_bits, uint32_t& vr_bits) {
    // Scheduled acknowledges count from the first cycle out of reset.
    for (const auto& s : scheduled_acks_) {
      if (!rst_n_ || cycle_ != release_cycle_ + s.offset) continue;
      const bool reported = s.offset >= reset_wait();
      if (s.rail) {
        vr_bits |= 1u << s.index;
        if (reported) expect_unexp_vr_.push_back({cycle_ + 2, s.index});
      } else {
        clk_bits[s.index / 64] |= 1ull << (s.index % 64);
        if (reported) expect_unexp_clk_.push_back({cycle_ + 2, s.index});
      }
    }
    if (spurious_rate_ <= 0.0 || !rst_n_) return;
    if (cycle_ < release_cycle_ + reset_wait() + 20) return;
    for (int c = 0; c < kCores; c++) {
      const ClkAgent& a = clk_[c];
      if (!a.busy && !a.wait_fall && !clk_track_[c].req_prev && chance(spurious_rate_)) {
        clk_bits[c / 64] |= 1ull << (c % 64);
        expect_unexp_clk_.push_back({cycle_ + 2, c});
      }
    }
    for (int r = 0; r < kRails; r++) {
      const VrAgent& a = vr_[r];
      if (!a.busy && !a.wait_fall && !vr_track_[r].req_prev && chance(spurious_rate_)) {
        vr_bits |= 1u << r;
        expect_unexp_vr_.push_back({cycle_ + 2, r});
      }
    }
  }

  // CHECKS ON THE OUTPUTS OF ONE CYCLE
  void observe(bool tick) {
    auto* t = top_.get();

    // Safety invariant from the agents' own state.
    for (int c = 0; c < kCores; c++) {
      const int r = c / kPerRail;
      const int limit = fmax_of(in_use_[r], vr_[r].safe());
      check(clk_[c].exposure() <= limit, "invariant exposure <= fmax(safe)", c,
            clk_[c].exposure(), limit);
    }

    // A cycle with the reset asserted ends every tracked transfer.
    if (!rst_n_) {
      clear_since_reset();
      return;
    }

    // Outputs of a cycle that followed a reset cycle are reset values.
    if (!rst_prev_) {
      for (int c = 0; c < kCores; c++) {
        check(!get(t->clk_req, c, 1), "clock request low after reset", c, 1, 0);
        clk_track_[c] = PortTrack{};
      }
      for (int r = 0; r < kRails; r++) {
        check(!get(t->vr_req, r, 1), "regulator request low after reset", r, 1, 0);
        vr_track_[r] = PortTrack{};
      }
    }
    // Acknowledge pins of the previous cycle close the transfers.
    for (int c = 0; c < kCores; c++) {
      PortTrack& p = clk_track_[c];
      if (rst_prev_ && ack_pin_clk_[c] && p.open && p.req_prev) {
        p.open = false;
        p.ack_pin = cycle_ - 1;
        if (first_clk_ack_[c] < 0) first_clk_ack_[c] = p.ack_pin;
      }
    }
    for (int r = 0; r < kRails; r++) {
      PortTrack& p = vr_track_[r];
      if (rst_prev_ && ack_pin_vr_[r] && p.open && p.req_prev) {
        p.open = false;
        p.ack_pin = cycle_ - 1;
        p.taken_pending = true;
        vr_ack_log_[r].push_back({p.ack_pin, p.data_prev});
      }
    }


    // Table in use, switched when the unit reports the pending table adopted.
    for (int r = 0; r < kRails; r++) {
      if (pending_[r] && cycle_ > commit_cycle_[r] + 3 && !get(t->stat_table_pending, r, 1)) {
        // The adoption rule: the ratios already fit the new table.
        const int vsafe = vr_[r].safe();
        for (int k = 0; k < kPerRail; k++) {
          const int c = r * kPerRail + k;
          check(clk_[c].exposure() <= fmax_of(cfg_.table[r], vsafe), "adoption fits new table", c,
                clk_[c].exposure(), fmax_of(cfg_.table[r], vsafe));
        }
        in_use_[r] = cfg_.table[r];
        pending_[r] = false;
        adopt_cycle_[r] = cycle_;
        adoptions_++;
        // The decision in cycle t lowers the unit's flag from t+1, which the
        // status shows from t+2, and the strobe is the flop high in t+1.
        check(strobe_cycle_[r] == cycle_ - 1, "adopt strobe in the cycle before the status falls",
              r, strobe_cycle_[r], cycle_ - 1);
        check(same_words(reg_active_[r], cfg_.table[r]), "active copy is the committed table", r,
              reg_active_[r].vcode[kPoints - 1], cfg_.table[r].vcode[kPoints - 1]);
        check(!reg_pending_[r], "register file pending flag low after adoption", r, 1, 0);
      }
      // A table pending in the register file is pending in the unit from the
      // second cycle after the tick, and status shows it a cycle later.
      if (reg_pending_[r] && top_boot_done() && cycle_ > commit_cycle_[r] + 1) {
        check(get(t->stat_table_pending, r, 1), "pending table reported", r, 0, 1);
      }
    }


    // Clock ports
    for (int c = 0; c < kCores; c++) {
      PortTrack& p = clk_track_[c];
      const bool req = get(t->clk_req, c, 1);
      const int ratio = static_cast<int>(get(t->clk_ratio, c * 8, 8));
      const int r = c / kPerRail;
      if (p.req_prev && req && p.open) {
        check(ratio == p.data_prev, "clock ratio held", c, ratio, p.data_prev);
      }
      if (p.open && p.req_prev && !req) {
        error("cycle %ld: clock request %d dropped before its acknowledge", cycle_, c);
      }
      if (p.ack_pin >= 0 && cycle_ == p.ack_pin + 1) {
        check(req, "clock request still high after acknowledge", c, req, 1);
      }
      if (p.ack_pin >= 0 && cycle_ == p.ack_pin + 2) {
        check(!req, "clock request low two cycles after acknowledge", c, req, 0);
      }
      if (req && !p.req_prev) {
        p.open = true;
        p.rise = cycle_;
        p.ack_pin = -1;
        if (first_clk_ratio_[c] < 0) first_clk_ratio_[c] = ratio, first_clk_rise_[c] = cycle_;
        request_rises_++;
        p.increase = rail_known_[r] && ratio > clk_[c].cur;
        if (p.increase) {
          clk_increases_++;
          check_increase(c, ratio);
          check(vr_[r].vack >= increase_after_code_[r], "increase after the voltage raise", c,
                vr_[r].vack, increase_after_code_[r]);
          if (increase_to_target_) {
            check(ratio <= core_target(c), "increase to the target in force", c, ratio,
                  core_target(c));
          }
          check(!droop_applied_[r], "clock increase after droop cycle", c, droop_applied_[r], 0);
          check(!hold_applied_[r], "clock increase after alert hold cycle", c, hold_applied_[r], 0);
          const int need = need_of(in_use_[r], ratio);
          check(snsif_in_[r] >= need, "clock increase needs snsif need", c, snsif_in_[r],
                need);
        }
      }
      p.req_prev = req;
      p.data_prev = ratio;
    }

    // Regulator ports
    for (int r = 0; r < kRails; r++) {
      PortTrack& p = vr_track_[r];
      const bool req = get(t->vr_req, r, 1);
      const int code = static_cast<int>(get(t->vr_code, r * 8, 8));
      const int slew = static_cast<int>(get(t->vr_slew, r * 3, 3));
      if (p.req_prev && req && p.open) {
        check(code == p.data_prev, "regulator code held", r, code, p.data_prev);
      }
      if (p.open && p.req_prev && !req) {
        error("cycle %ld: regulator request %d dropped before its acknowledge", cycle_, r);
      }
      if (p.ack_pin >= 0 && cycle_ == p.ack_pin + 1) check(req, "regulator request after ack", r, req, 1);
      if (p.ack_pin >= 0 && cycle_ == p.ack_pin + 2) check(!req, "regulator request dropped", r, req, 0);
      if (req && !p.req_prev) {
        p.open = true;
        p.rise = cycle_;
        p.ack_pin = -1;
        check(slew == slew_prev_, "slew field", r, slew, slew_prev_);
        if (first_vr_cycle_[r] < 0) first_vr_cycle_[r] = cycle_, first_vr_code_[r] = code;
        request_rises_++;
        vr_rises_[r]++;
        vr_rise_code_[r] = code;
        if (rail_known_[r] && code < vr_[r].vack) {
          vr_decreases_++;
          vr_decrease_rises_[r]++;
          for (int k = r * kPerRail; k < (r + 1) * kPerRail; k++) {
            const PortTrack& q = clk_track_[k];
            if (q.open && cycle_ - q.rise <= cfg_.clk_timeout) vr_decrease_clock_open_[r]++;
          }
          check(!droop_applied_[r], "voltage decrease after droop cycle", r, droop_applied_[r], 0);
          hold_vr_decreases_ += hold_applied_[r];
        }
        if (!vm_synced_[r] && rst_n_) {
          vm_synced_[r] = true;
          vm_acc_[r] = static_cast<uint32_t>(cfg_.boot) << 16;
        }
      }
      p.req_prev = req;
      p.data_prev = code;
    }

    if (rst_prev_ && droop_ready_cycle_ < 0 && t->droop_ready) droop_ready_cycle_ = cycle_;
    if (!rst_prev_) check(!t->droop_ready, "droop ready low after reset", 0, 1, 0);

    check_vmodel(tick);
    check_events();
    slew_prev_ = cfg_.slew;
    incr_spacing_prev_ = cfg_.incr_spacing;
    incr_step_prev_ = cfg_.incr_step;

    for (int r = 0; r < kRails; r++) {
      need_hist_[r].push_back(static_cast<int>(get(t->need, r * 8, 8)));
      if (need_hist_[r].size() > 256) need_hist_[r].erase(need_hist_[r].begin());
    }
  }

  // Timeouts follow from the rise and acknowledge cycles of each transfer.
  void check_events() {
    auto* t = top_.get();
    for (int c = 0; c < kCores; c++) {
      const PortTrack& p = clk_track_[c];
      const bool expect_timeout = p.rise >= 0 && cycle_ == p.rise + cfg_.clk_timeout + 1 &&
                                  (p.ack_pin < 0 || p.ack_pin >= p.rise + cfg_.clk_timeout);
      const bool seen = get(t->evt_clk_timeout, c, 1);
      check(seen == expect_timeout, "clock timeout event", c, seen, expect_timeout);
      clk_timeouts_ += seen;
      if (seen && c == late_core_) {
        clk_[c].never_until = cycle_ + cfg_.clk_timeout;
        late_core_ = -1;
      }
    }
    for (int r = 0; r < kRails; r++) {
      const PortTrack& p = vr_track_[r];
      const bool expect_timeout = p.rise >= 0 && cycle_ == p.rise + cfg_.vr_timeout + 1 &&
                                  (p.ack_pin < 0 || p.ack_pin >= p.rise + cfg_.vr_timeout);
      const bool seen = get(t->evt_vr_timeout, r, 1);
      check(seen == expect_timeout, "regulator timeout event", r, seen, expect_timeout);
      vr_timeouts_ += seen;
    }
    std::vector<bool> exp_clk(kCores, false);
    std::vector<bool> exp_vr(kRails, false);
    while (!expect_unexp_clk_.empty() && expect_unexp_clk_.front().first <= cycle_) {
      if (expect_unexp_clk_.front().first == cycle_) exp_clk[expect_unexp_clk_.front().second] = true;
      expect_unexp_clk_.pop_front();
    }
    while (!expect_unexp_vr_.empty() && expect_unexp_vr_.front().first <= cycle_) {
      if (expect_unexp_vr_.front().first == cycle_) exp_vr[expect_unexp_vr_.front().second] = true;
      expect_unexp_vr_.pop_front();
    }
    for (int c = 0; c < kCores; c++) {
      const bool seen = get(t->evt_clk_unexpected, c, 1);
      check(seen == exp_clk[c], "unexpected clock acknowledge event", c, seen, exp_clk[c]);
      unexpected_ += seen;
    }
    for (int r = 0; r < kRails; r++) {
      const bool seen = get(t->evt_vr_unexpected, r, 1);
      check(seen == exp_vr[r], "unexpected regulator acknowledge event", r, seen, exp_vr[r]);
      unexpected_ += seen;
    }
  }

  // Modelled voltage and its mean, recomputed from the regulator port.
  void check_vmodel(bool tick) {
    auto* t = top_.get();
    for (int r = 0; r < kRails; r++) {
      const bool valid = get(t->vmodel_valid, r, 1);
      check(valid == (rst_prev_ && rail_known_[r]), "modelled voltage valid", r, valid,
            rst_prev_ && rail_known_[r]);
      const int vm = static_cast<int>(get(t->vmodel, r * 12, 12));
      PortTrack& p = vr_track_[r];
      if (!rst_prev_) {
        check(vm == 0, "modelled voltage after reset", r, vm, 0);
      } else if (!vm_synced_[r]) {
        const bool ok = vm == 0 || vm == (cfg_.boot << 4);
        check(ok, "modelled voltage before bring-up", r, vm, cfg_.boot << 4);
      } else {
        check(vm == static_cast<int>(vm_acc_[r] >> 12), "modelled voltage", r, vm, vm_acc_[r] >> 12);
      }

      // Mean of the interval, published at the tick
      const int vmean = static_cast<int>(get(t->vmean, r * 12, 12));
      if (vmean_check_[r]) {
        check(vmean == vmean_expect_[r], "interval mean", r, vmean, vmean_expect_[r]);
        vmean_check_[r] = false;
      }
      if (!rst_n_) {
        vmean_sum_[r] = 0;
        vmean_count_[r] = 0;
        vmean_spacing_[r] = 0;
        vmean_check_[r] = false;
      } else {
        const long samples = 1L << cfg_.vmean_log2;
        const long spacing = std::max(1, cfg_.vmean_spacing);
        if (vmean_spacing_[r] == 0 && vmean_count_[r] < samples) {
          vmean_sum_[r] += static_cast<uint64_t>(vm);
          vmean_count_[r]++;
        }
        vmean_spacing_[r] = (vmean_spacing_[r] + 1 >= spacing) ? 0 : vmean_spacing_[r] + 1;
        if (tick) {
          vmean_expect_[r] = vmean_count_[r] == samples
                                 ? static_cast<int>(vmean_sum_[r] >> cfg_.vmean_log2)
                                 : vm;
          vmean_check_[r] = true;
          vmean_sum_[r] = 0;
          vmean_count_[r] = 0;
          vmean_spacing_[r] = 0;
        }
      }

      // Model update for the next cycle
      if (vm_synced_[r] && rst_n_) {
        if (p.taken_pending) {
          vm_acc_[r] = static_cast<uint32_t>(get(t->vr_code, r * 8, 8)) << 16;
        } else if (get(t->vr_req, r, 1)) {
          const uint32_t step = static_cast<uint32_t>(cfg_.slew_step);
          const uint32_t g = static_cast<uint32_t>(get(t->vr_code, r * 8, 8)) << 16;
          if (vm_acc_[r] < g) {
            vm_acc_[r] = std::min(g, vm_acc_[r] + step);
          } else {
            vm_acc_[r] = (vm_acc_[r] > g + step) ? vm_acc_[r] - step : g;
          }
        }
      }
      if (p.taken_pending) {
        p.taken_pending = false;
        rail_known_[r] = true;
      }
    }
  }
};

void Bench::error(const char* fmt, ...) {
  errors_++;
  if (errors_ > 20) return;
  va_list args;
  va_start(args, fmt);
  std::fprintf(stdout, "ERROR ");
  std::vfprintf(stdout, fmt, args);
  std::fprintf(stdout, "\n");
  va_end(args);
}

}  // namespace

// SCENARIOS
namespace {

void bring_up(Bench& b) {
  b.reset(5);
  b.en_ = true;
  b.run(b.cfg_.vr_timeout + 50);
  if (!b.settle(6000)) b.error("bring-up: no settle");
  b.check_bringup();
  b.check(b.top_boot_done(), "boot done", 0, 0, 1);
}

// Spacing and step, each left off now and then.
void random_pace(Bench& b, int spacing_max, int step_max) {
  b.cfg_.incr_spacing = b.chance(0.25) ? 0 : static_cast<int>(b.rnd(1, spacing_max));
  b.cfg_.incr_step = b.chance(0.25) ? 0 : static_cast<int>(b.rnd(4, step_max));
}

void set_targets_random(Bench& b, int lo, int hi) {
  for (int c = 0; c < kCores; c++) b.target_[c] = static_cast<int>(b.rnd(lo, hi));
}

// Waits for the next tick so that new targets are taken.
void to_tick(Bench& b) {
  const long rest = kInterval - (b.cycle_ % kInterval);
  b.run(rest + 1);
}

bool test_random(Bench& b) {
  b.spurious_rate_ = 0.0005;
  b.random_droop_ = true;
  b.droop_rate_ = 0.002;
  for (int r = 0; r < kRails; r++) b.snsif_lag_[r] = static_cast<int>(b.rnd(1, 40));
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1;
  for (int r = 0; r < kRails; r++) b.cfg_.agb_max[r] = static_cast<int>(b.rnd(0, 14)) - 4;
  random_pace(b, 24, 64);
  b.stray_writes_ = true;
  bring_up(b);
  for (int it = 0; it < 40 && b.errors_ == 0; it++) {
    set_targets_random(b, 0, 160);
    for (int c = 0; c < kCores; c++) {
      b.therm_force_[c] = b.chance(0.05);
      b.safe_force_[c] = b.chance(0.03);
    }
    for (int r = 0; r < kRails; r++) {
      b.cfg_.guardband[r] = static_cast<int>(b.rnd(0, 12));
      b.cfg_.agb[r] = static_cast<int>(b.rnd(0, 8)) - 2;
    }
    // Now and then a new table, a late clock generator or a late regulator.
    if (b.chance(0.3)) {
      const int r = static_cast<int>(b.rnd(0, kRails - 1));
      Table t = b.cfg_.table[r];
      const int shift = static_cast<int>(b.rnd(0, 21)) - 6;
      for (int i = 0; i < kPoints; i++) t.vcode[i] = sat8(t.vcode[i] + shift);
      b.commit_table(r, t);
    }
    if (b.chance(0.3)) random_pace(b, 24, 64);
    if (b.chance(0.2)) {
      b.cfg_.vmean_log2 = static_cast<int>(b.rnd(0, 6));
      b.cfg_.vmean_spacing = static_cast<int>(b.rnd(0, 40));
      b.cfg_.slew_step = static_cast<int>(b.rnd(500, 40000));
      b.cfg_.slew = static_cast<int>(b.rnd(0, 7));
    }
    if (b.chance(0.2)) {
      const int c = static_cast<int>(b.rnd(0, kCores - 1));
      const long until = b.cycle_ + b.rnd(b.cfg_.clk_timeout, 3 * b.cfg_.clk_timeout);
      if (c != b.late_core_) b.clk_[c].never_until = until;
    }
    if (it == 5) {
      // One core gets a large move at the next tick and answers it late.
      const int c = static_cast<int>(b.rnd(0, kCores - 1));
      b.target_[c] = (b.clk_[c].cur > 70) ? 8 : 130;
      b.therm_force_[c] = false;
      b.safe_force_[c] = false;
      // It stays silent until its request times out, whenever the rail
      // reaches it, and acknowledges a timeout period later.
      b.clk_[c].never_until = 1L << 40;
      b.late_core_ = c;
    }
    if (b.chance(0.15) || it == 10) {
      const int r = static_cast<int>(b.rnd(0, kRails - 1));
      b.vr_[r].never_until = b.cycle_ + b.rnd(b.cfg_.vr_timeout, 3 * b.cfg_.vr_timeout);
    }
    b.run(static_cast<long>(b.rnd(100, 1600)));
  }
  // Settle without droop and with the need following, then compare.
  b.random_droop_ = false;
  b.random_hold_ = false;
  for (int r = 0; r < kRails; r++) {
    b.droop_[r] = false;
    b.alert_hold_[r] = false;
    b.cfg_.agb[r] = std::max(0, b.cfg_.agb[r]);
  }
  b.spurious_rate_ = 0.0;
  for (int c = 0; c < kCores; c++) b.clk_[c].never_until = std::min(b.clk_[c].never_until, b.cycle_);
  for (int r = 0; r < kRails; r++) b.vr_[r].never_until = std::min(b.vr_[r].never_until, b.cycle_);
  random_pace(b, 16, 64);
  if (b.cfg_.incr_step != 0) b.cfg_.incr_step = std::max(b.cfg_.incr_step, 16);
  to_tick(b);
  if (!b.settle(60000)) b.error("random: no settle");
  b.check_settled("random settled ratio");
  std::printf("random: %ld clock increases, %ld voltage decreases checked\n", b.clk_increases_,
              b.vr_decreases_);
  if (b.clk_increases_ < 2 * kCores || b.vr_decreases_ < 5 * kRails || b.unexpected_ < 5 ||
      b.adoptions_ < 3 || b.clk_timeouts_ < 1 || b.vr_timeouts_ < 1) {
    b.error("random: too little traffic");
  }
  return b.errors_ == 0;
}

// Brings the block up with slow clock generators, raises every target and
// steps until rail 0 has an increase in flight.
void start_increase(Bench& b, const char* name) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 3;
  bring_up(b);
  for (int c = 0; c < kCores; c++) b.clk_[c].lat_min = 40, b.clk_[c].lat_max = 80;
  set_targets_random(b, 100, 130);
  to_tick(b);
  long guard = 0;
  while (guard++ < 4000) {
    b.step();
    bool any = false;
    for (int c = 0; c < kPerRail; c++) any = any || (b.clk_[c].busy && b.clk_[c].next > b.clk_[c].cur);
    if (any) break;
  }
  if (guard >= 4000) b.error("%s: no increase seen", name);
}

// A droop arrives while a frequency change is in flight.
bool test_droop(Bench& b) {
  // Wait for the first increase on rail 0, then droop every rail.
  start_increase(b, "droop");
  for (int r = 0; r < kRails; r++) b.droop_[r] = true;
  // An increase decided in the last cycle without droop may still rise once.
  b.step();
  const long inc_before = b.clk_increases_;
  b.run(1500);
  // Open handshakes finish, but no new increase goes out during the droop.
  if (b.clk_increases_ != inc_before) b.error("droop: increase issued during droop");
  // A decrease during droop must still be served.
  for (int c = 0; c < kCores; c++) b.target_[c] = 8;
  to_tick(b);
  b.run(1500);
  for (int c = 0; c < kCores; c++) {
    b.check(b.clk_[c].cur == b.core_target(c), "decrease during droop", c, b.clk_[c].cur,
            b.core_target(c));
  }
  const long vdec_before = b.vr_decreases_;
  b.run(500);
  if (b.vr_decreases_ != vdec_before) b.error("droop: voltage decrease during droop");
  for (int r = 0; r < kRails; r++) b.droop_[r] = false;
  set_targets_random(b, 60, 130);
  to_tick(b);
  if (!b.settle(20000)) b.error("droop: no settle");
  b.check_settled("droop settled ratio");
  return b.errors_ == 0;
}

// The random run with the alert hold raised and dropped on every rail.
bool test_alert_random(Bench& b) {
  b.random_hold_ = true;
  const bool ok = test_random(b);
  std::printf("alert_random: %ld rail hold cycles, %ld voltage decreases after a hold cycle\n",
              b.hold_cycles_, b.hold_vr_decreases_);
  if (b.hold_cycles_ < 1000 || b.hold_vr_decreases_ < 1) b.error("alert_random: too little hold traffic");
  return ok && b.errors_ == 0;
}

// The alert hold arrives while a frequency change is in flight. It holds
// every increase, and serves frequency and voltage decreases.
bool test_alert_hold(Bench& b) {
  start_increase(b, "alert_hold");
  for (int r = 0; r < kRails; r++) b.alert_hold_[r] = true;
  // An increase decided in the last cycle without the hold may still rise once.
  b.step();
  const long inc_before = b.clk_increases_;
  b.run(1500);
  if (b.clk_increases_ != inc_before) b.error("alert_hold: increase issued during the hold");
  // Decreases of frequency and voltage go on during the hold.
  for (int c = 0; c < kCores; c++) b.target_[c] = 8;
  const long vdec_before = b.vr_decreases_;
  to_tick(b);
  b.run(3000);
  for (int c = 0; c < kCores; c++) {
    b.check(b.clk_[c].cur == b.core_target(c), "decrease during the hold", c, b.clk_[c].cur,
            b.core_target(c));
  }
  if (b.vr_decreases_ < vdec_before + kRails) b.error("alert_hold: no voltage decrease during the hold");
  // Raised targets wait for the end of the hold.
  const long inc_held = b.clk_increases_;
  set_targets_random(b, 60, 130);
  to_tick(b);
  b.run(2000);
  if (b.clk_increases_ != inc_held) b.error("alert_hold: increase to new targets during the hold");
  for (int r = 0; r < kRails; r++) b.alert_hold_[r] = false;
  if (!b.settle(20000)) b.error("alert_hold: no settle");
  if (b.clk_increases_ == inc_held) b.error("alert_hold: no increase after the hold");
  b.check_settled("alert_hold settled ratio");
  return b.errors_ == 0;
}

// A table commit while a voltage decrease is in flight.
bool test_table(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  bring_up(b);
  set_targets_random(b, 110, 130);
  to_tick(b);
  b.settle(20000);
  for (int r = 0; r < kRails; r++) b.vr_[r].lat_min = 600, b.vr_[r].lat_max = 600;
  b.cfg_.vr_timeout = 2000;
  set_targets_random(b, 20, 30);
  to_tick(b);
  // Wait until every rail has a decrease open.
  long guard = 0;
  while (guard++ < 3000) {
    b.step();
    bool all = true;
    for (int r = 0; r < kRails; r++) all = all && b.vr_[r].busy && b.vr_[r].next < b.vr_[r].vack;
    if (all) break;
  }
  if (guard >= 3000) b.error("table: no voltage decrease in flight");
  // The new table needs 20 codes more at every point.
  Table t = b.cfg_.table[0];
  for (int i = 0; i < kPoints; i++) t.vcode[i] += 20;
  b.commit_table(0, t);
  for (int r = 1; r < kRails; r++) {
    Table u = b.cfg_.table[r];
    for (int i = 0; i < kPoints; i++) u.vcode[i] += 10 + r;
    b.commit_table_[r] = u;
  }
  // Targets go back up in the same interval, so the rails must raise first.
  set_targets_random(b, 100, 130);
  to_tick(b);
  for (int r = 0; r < kRails; r++) b.vr_[r].lat_min = 5, b.vr_[r].lat_max = 100;
  if (!b.settle(30000)) b.error("table: no settle");
  for (int r = 0; r < kRails; r++) {
    b.check(!b.pending_[r], "table adopted", r, b.pending_[r], 0);
  }
  b.check_settled("table settled ratio");
  if (b.adoptions_ < kRails) b.error("table: adoption not seen on every rail");
  return b.errors_ == 0;
}

// A regulator acknowledge that never comes, and one that comes late.
bool test_vr_timeout(Bench& b, bool late) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  b.cfg_.vr_timeout = 300;
  bring_up(b);
  set_targets_random(b, 60, 100);
  to_tick(b);
  b.settle(20000);
  b.vr_[0].never_until = 100000000L;
  set_targets_random(b, 110, 130);
  to_tick(b);
  long guard = 0;
  while (b.vr_timeouts_ == 0 && guard++ < 5000) b.step();
  b.run(400);
  const int fs = std::max(b.cfg_.fs_ratio, b.lowest(0));
  // Rail 0 holds its request and its cores went down to the fail-safe ratio.
  for (int k = 0; k < kPerRail; k++) {
    const int c = k;
    b.check(b.clk_[c].cur <= fs, "cores at or below fail-safe", c, b.clk_[c].cur, fs);
  }
  if (b.vr_timeouts_ < 1) b.error("regulator timeout not seen");
  if (late) {
    // After the late acknowledge the next request carries the fail-safe code.
    const long rises = b.vr_rises_[0];
    b.vr_[0].never_until = b.cycle_ + 200;
    guard = 0;
    while (b.vr_rises_[0] == rises && guard++ < 3000) b.step();
    int max_ratio = 0;
    for (int k = 0; k < kPerRail; k++) max_ratio = std::max(max_ratio, b.clk_[k].exposure());
    const int code =
        std::max(b.cfg_.fs_vcode, std::max(need_of(b.in_use_[0], max_ratio), b.base_floor(0)));
    b.check(b.vr_rise_code_[0] == code, "fail-safe code after the late acknowledge", 0,
            b.vr_rise_code_[0], code);
  }
  if (!late) {
    b.run(3000);
    for (int k = 0; k < kPerRail; k++) {
      b.check(b.clk_[k].cur <= fs, "cores stay at or below fail-safe", k, b.clk_[k].cur, fs);
    }
    // The other rails reached their targets.
    for (int c = kPerRail; c < kCores; c++) {
      b.check(b.clk_[c].cur == b.core_target(c), "other rails done", c, b.clk_[c].cur,
              b.core_target(c));
    }
    return b.errors_ == 0;
  }
  if (!b.settle(30000)) b.error("late: no settle");
  b.check_settled("late settled ratio");
  return b.errors_ == 0;
}

// One clock generator never acknowledges while its rail goes down and up.
bool test_clk_dead(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  bring_up(b);
  set_targets_random(b, 60, 90);
  to_tick(b);
  b.settle(20000);
  const int dead = 1;
  b.clk_[dead].dead = true;
  for (int c = 0; c < kCores; c++) b.target_[c] = 100 + (c % 7);
  to_tick(b);
  b.run(2000);
  for (int c = 0; c < kCores; c++) b.target_[c] = 20 + (c % 5);
  to_tick(b);
  b.run(3000);
  for (int c = 0; c < kCores; c++) b.target_[c] = 90 + (c % 9);
  to_tick(b);
  b.settle(20000);
  b.check_settled("dead generator, others settled");
  if (b.clk_timeouts_ != 1) b.error("clk_dead: expected exactly one clock timeout");
  return b.errors_ == 0;
}

// Reset in mid-traffic with rails below the boot code and a transfer cut off.
bool test_reset(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  b.cfg_.boot = 170;
  bring_up(b);
  for (int c = 0; c < kCores; c++) b.target_[c] = 8;
  for (int r = 0; r < kRails; r++) b.cfg_.guardband[r] = 0;
  to_tick(b);
  b.settle(20000);
  for (int r = 0; r < kRails; r++) {
    b.check(b.vr_[r].vack < b.cfg_.boot, "rail below boot code", r, b.vr_[r].vack, b.cfg_.boot);
  }
  for (int c = 0; c < kCores; c++) b.clk_[c].lat_min = 50, b.clk_[c].lat_max = 120;
  set_targets_random(b, 60, 120);
  to_tick(b);
  long guard = 0;
  while (guard++ < 3000) {
    b.step();
    int open = 0;
    for (int c = 0; c < kCores; c++) open += b.clk_[c].busy;
    if (open >= 2) break;
  }
  if (guard >= 3000) b.error("reset: no transfer in flight");
  b.en_ = false;
  b.reset(3);
  b.run(20);
  b.en_ = true;
  for (int c = 0; c < kCores; c++) b.clk_[c].lat_min = 1, b.clk_[c].lat_max = 30;
  // Bring-up: every core's first request is the lowest ratio.
  b.run(b.cfg_.vr_timeout + 40);
  if (!b.settle(20000)) b.error("reset: no settle");
  b.check_bringup();
  b.check_settled("after reset");
  if (b.stale_acks_ < 2) b.error("reset: no transfer was cut off");
  if (b.unexpected_ != 0) b.error("reset: stale acknowledge reported");
  return b.errors_ == 0;
}

// Acknowledges just inside and just outside the wait after reset.
bool test_reset_wait(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  const long w = std::max(b.cfg_.vr_timeout, b.cfg_.clk_timeout);
  b.scheduled_acks_ = {{0, false, 0}, {w - 1, false, 1}, {w - 1, true, 0}, {w, false, 2},
                       {w, true, kRails - 1}};
  bring_up(b);
  if (b.unexpected_ != 2) b.error("reset_wait: expected exactly two reported acknowledges");
  b.scheduled_acks_.clear();
  set_targets_random(b, 60, 120);
  to_tick(b);
  if (!b.settle(20000)) b.error("reset_wait: no settle");
  b.check_settled("reset_wait settled ratio");
  return b.errors_ == 0;
}

// The allocator record published at a tick is the one taken at that tick.
bool test_tick_target(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  bring_up(b);
  set_targets_random(b, 40, 60);
  to_tick(b);
  b.settle(20000);
  for (int round = 0; round < 3; round++) {
    while ((b.cycle_ % kInterval) != (kInterval - 1)) b.step();
    b.step();
    // From the cycle after the tick the record holds what was published at it.
    set_targets_random(b, 20 + 30 * round, 60 + 30 * round);
    b.run(kInterval - 80);
    b.check_settled("target of the same tick");
  }
  return b.errors_ == 0;
}

// A raise beyond fmax of the safe voltage starts with the regulator.
bool test_raise(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  bring_up(b);
  for (int round = 0; round < 4; round++) {
    for (int c = 0; c < kCores; c++) b.target_[c] = 40 + 5 * round;
    to_tick(b);
    b.settle(20000);
    b.check_settled("raise start");
    for (int c = 0; c < kCores; c++) b.target_[c] = 120 + 3 * round;
    for (int r = 0; r < kRails; r++) {
      b.increase_after_code_[r] = b.rail_vt(r, b.core_target(r * kPerRail));
    }
    to_tick(b);
    b.settle(20000);
    b.check_settled("raise end");
    for (int r = 0; r < kRails; r++) b.increase_after_code_[r] = 0;
  }
  return b.errors_ == 0;
}

// Targets taken at ticks during the wait after reset are replaced by later ones.
bool test_wait_targets(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  b.cfg_.vr_timeout = 16384;
  b.cfg_.clk_timeout = 300;
  b.en_ = false;
  b.reset(5);
  // The unit is enabled at the first tick, random targets follow at every
  // tick of the wait, then low ones from the last tick before it ends.
  to_tick(b);
  b.en_ = true;
  while (b.cycle_ + 2 * kInterval < 16384) {
    set_targets_random(b, 100, 160);
    to_tick(b);
  }
  set_targets_random(b, 20, 50);
  b.increase_to_target_ = true;
  b.run(3 * kInterval);
  if (!b.settle(20000)) b.error("wait_targets: no settle");
  b.check_bringup();
  b.check_settled("wait_targets settled ratio");
  return b.errors_ == 0;
}

// While disabled the unit starts no transfer and takes no target.
bool test_enable(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  bring_up(b);
  set_targets_random(b, 40, 60);
  to_tick(b);
  b.settle(20000);
  b.en_ = false;
  b.run(40);
  const long rises = b.request_rises_;
  set_targets_random(b, 100, 130);
  to_tick(b);
  b.run(3 * kInterval);
  if (b.request_rises_ != rises) b.error("enable: request issued while disabled");
  b.en_ = true;
  to_tick(b);
  if (!b.settle(20000)) b.error("enable: no settle");
  b.check_settled("enable settled ratio");
  return b.errors_ == 0;
}

// Tables whose upper points saturate at the top code, run at the top ratio.
bool test_saturate(Bench& b) {
  for (int r = 0; r < kRails; r++) {
    b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
    for (int i = 0; i < kPoints; i++) b.cfg_.table[r].vcode[i] = sat8(190 + 3 * i);
    b.cfg_.table[r].offset = 3;
    b.in_use_[r] = b.cfg_.table[r];
  }
  b.cfg_.vmax = 255;
  for (int c = 0; c < kCores; c++) b.clk_[c].cur = 8;
  for (int r = 0; r < kRails; r++) b.vr_[r].vack = 255;
  bring_up(b);
  for (int c = 0; c < kCores; c++) b.target_[c] = 255;
  to_tick(b);
  if (!b.settle(20000)) b.error("saturate: no settle");
  b.check_settled("saturate settled ratio");
  return b.errors_ == 0;
}

// Frequency increases wait for the sensor intake's need.
bool test_need(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 1;
  bring_up(b);
  set_targets_random(b, 20, 30);
  to_tick(b);
  b.settle(20000);
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = b.cfg_.table[r].vcode[0];
  const long inc_before = b.clk_increases_;
  set_targets_random(b, 100, 130);
  to_tick(b);
  b.run(3000);
  if (b.clk_increases_ != inc_before) b.error("need: increase before the need was reached");
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1;
  if (!b.settle(20000)) b.error("need: no settle");
  b.check_settled("need settled ratio");
  return b.errors_ == 0;
}

// STAGGERED INCREASES AND FLOORS

// Every core of every rail is sent to the lowest ratio and left there.
void settle_low(Bench& b) {
  for (int c = 0; c < kCores; c++) b.target_[c] = 0;
  to_tick(b);
  if (!b.settle(20000)) b.error("no settle at the lowest ratio");
}

void clear_logs(Bench& b) {
  for (int r = 0; r < kRails; r++) b.increase_log_[r].clear(), b.vr_ack_log_[r].clear();
}

// Waits until rail 0 has logged at least n increases.
bool wait_increases(Bench& b, size_t n, long limit) {
  for (long i = 0; i < limit && b.errors_ < 20; i++) {
    if (b.increase_log_[0].size() >= n) return true;
    b.step();
  }
  return false;
}

int steps_needed(int from, int to, int step) { return (to - from + step - 1) / step; }

// One climb from the lowest ratio per spacing, one request per core in index order.
bool test_stagger_spacing(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  bring_up(b);
  for (const int spacing : {20, 1, 0, 7}) {
    b.cfg_.incr_spacing = 0;
    settle_low(b);
    b.cfg_.incr_spacing = spacing;
    for (int c = 0; c < kCores; c++) b.target_[c] = 60 + 5 * (c % kPerRail);
    clear_logs(b);
    to_tick(b);
    b.exact_increase_ = true;
    if (!b.settle(20000)) b.error("stagger_spacing: no settle");
    b.exact_increase_ = false;
    const long least = spacing == 0 ? 0 : std::max(spacing, 2);
    const long most = spacing == 0 ? 0 : spacing + 2;
    for (int r = 0; r < kRails; r++) {
      const auto& log = b.increase_log_[r];
      b.check(log.size() == static_cast<size_t>(kPerRail), "one increase per core", r,
              static_cast<long>(log.size()), kPerRail);
      for (size_t i = 0; i < log.size() && i < static_cast<size_t>(kPerRail); i++) {
        const int core = r * kPerRail + static_cast<int>(i);
        b.check(log[i].core == core, "lowest core index first", r, log[i].core, core);
        if (i == 0) continue;
        const long gap = log[i].cycle - log[i - 1].cycle;
        b.check(gap >= least && gap <= most, "increase gap", log[i].core, gap, spacing);
      }
    }
    b.check_settled("stagger_spacing settled ratio");
  }
  return b.errors_ == 0;
}

// A climb larger than the step is split into requests of at most the step.
bool test_stagger_step(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  bring_up(b);
  settle_low(b);
  b.cfg_.incr_spacing = 6;
  b.cfg_.incr_step = 12;
  for (int c = 0; c < kCores; c++) b.target_[c] = 100 + 7 * (c % 5);
  clear_logs(b);
  to_tick(b);
  b.exact_increase_ = true;
  if (!b.settle(60000)) b.error("stagger_step: no settle");
  b.exact_increase_ = false;
  for (int c = 0; c < kCores; c++) {
    const int r = c / kPerRail;
    int count = 0;
    for (const auto& e : b.increase_log_[r]) count += e.core == c;
    const int expect = steps_needed(b.lowest(r), b.core_target(c), b.cfg_.incr_step);
    b.check(count == expect, "requests of a split climb", c, count, expect);
  }
  b.check_settled("stagger_step settled ratio");
  return b.errors_ == 0;
}

// A droop holds a staggered climb, which resumes at the next core; a new
// target during a droop abandons it and the decreases are served.
bool test_stagger_droop(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  bring_up(b);
  settle_low(b);
  for (int c = 0; c < kCores; c++) b.clk_[c].lat_min = 5, b.clk_[c].lat_max = 10;
  b.cfg_.incr_spacing = 40;
  b.cfg_.incr_step = 16;
  for (int c = 0; c < kCores; c++) b.target_[c] = 120;
  clear_logs(b);
  to_tick(b);
  if (!wait_increases(b, 3, 4000)) b.error("stagger_droop: no climb seen");
  const IncreaseRise last = b.increase_log_[0].back();
  for (int r = 0; r < kRails; r++) b.droop_[r] = true;
  b.step();
  const long increases = b.clk_increases_;
  b.run(800);
  if (b.clk_increases_ != increases) b.error("stagger_droop: increase during the droop");
  for (int r = 0; r < kRails; r++) b.droop_[r] = false;
  const size_t held = b.increase_log_[0].size();
  if (!wait_increases(b, held + 1, 2000)) b.error("stagger_droop: no increase after the droop");
  const IncreaseRise next = b.increase_log_[0][held];
  b.check(next.core == last.core + 1, "climb resumes at the next core", 0, next.core, last.core + 1);

  // Hold the climb again in the middle of a phase, then lower every target.
  long guard = 0;
  while (guard++ < 6000 && b.errors_ < 20) {
    b.step();
    const int core = b.increase_log_[0].back().core;
    if (b.increase_log_[0].size() > held + 1 && core >= 1 && core <= kPerRail - 3) break;
  }
  if (guard >= 6000) b.error("stagger_droop: no second phase seen");
  for (int r = 0; r < kRails; r++) b.droop_[r] = true;
  b.step();
  for (int c = 0; c < kCores; c++) b.target_[c] = 8;
  to_tick(b);
  const long decreases = b.vr_decreases_;
  b.run(1500);
  for (int c = 0; c < kCores; c++) {
    b.check(b.clk_[c].cur == b.core_target(c), "decrease during the droop", c, b.clk_[c].cur,
            b.core_target(c));
  }
  if (b.vr_decreases_ != decreases) b.error("stagger_droop: voltage decrease during the droop");
  for (int r = 0; r < kRails; r++) b.droop_[r] = false;
  set_targets_random(b, 60, 130);
  to_tick(b);
  if (!b.settle(60000)) b.error("stagger_droop: no settle");
  b.check_settled("stagger_droop settled ratio");
  return b.errors_ == 0;
}

// The hold on one rail stops a staggered climb there, which resumes at the
// next core, while the other rails climb on.
bool test_alert_stagger(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  bring_up(b);
  settle_low(b);
  for (int c = 0; c < kCores; c++) b.clk_[c].lat_min = 5, b.clk_[c].lat_max = 10;
  b.cfg_.incr_spacing = 40;
  b.cfg_.incr_step = 16;
  for (int c = 0; c < kCores; c++) b.target_[c] = 120;
  clear_logs(b);
  to_tick(b);
  if (!wait_increases(b, 3, 4000)) b.error("alert_stagger: no climb seen");
  const IncreaseRise last = b.increase_log_[0].back();
  b.alert_hold_[0] = true;
  b.step();
  const size_t held = b.increase_log_[0].size();
  std::vector<size_t> others(kRails);
  for (int r = 1; r < kRails; r++) others[r] = b.increase_log_[r].size();
  b.run(800);
  b.check(b.increase_log_[0].size() == held, "no increase on the held rail", 0,
          static_cast<long>(b.increase_log_[0].size()), static_cast<long>(held));
  for (int r = 1; r < kRails; r++) {
    if (b.increase_log_[r].size() <= others[r]) b.error("alert_stagger: rail %d stopped without a hold", r);
  }
  b.alert_hold_[0] = false;
  if (!wait_increases(b, held + 1, 2000)) b.error("alert_stagger: no increase after the hold");
  const IncreaseRise next = b.increase_log_[0][held];
  b.check(next.core == last.core + 1, "climb resumes at the next core", 0, next.core, last.core + 1);
  if (!b.settle(60000)) b.error("alert_stagger: no settle");
  b.check_settled("alert_stagger settled ratio");
  return b.errors_ == 0;
}

// A force in the middle of a staggered phase limits the waiting cores and
// does not restart the phase.
bool test_stagger_target(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  b.cfg_.fs_ratio = 8;
  bring_up(b);
  settle_low(b);
  for (int c = 0; c < kCores; c++) b.clk_[c].lat_min = 5, b.clk_[c].lat_max = 10;
  b.cfg_.incr_spacing = 40;
  b.cfg_.incr_step = 16;
  for (int c = 0; c < kCores; c++) b.target_[c] = 120;
  clear_logs(b);
  to_tick(b);
  b.exact_increase_ = true;
  if (!wait_increases(b, 3, 4000)) b.error("stagger_target: no climb seen");
  const size_t before = b.increase_log_[0].size();
  const int first_forced = 5;
  for (int c = 0; c < kCores; c++) b.therm_force_[c] = (c % kPerRail) >= first_forced;
  b.run(400);
  const auto& log = b.increase_log_[0];
  b.check(log.size() >= before + 2, "waiting cores served after the force", 0,
          static_cast<long>(log.size()), static_cast<long>(before + 2));
  for (size_t i = before; i < log.size() && i < before + 2; i++) {
    const int core = 3 + static_cast<int>(i - before);
    b.check(log[i].core == core, "phase goes on after the force", 0, log[i].core, core);
  }
  if (!b.settle(60000)) b.error("stagger_target: no settle");
  b.exact_increase_ = false;
  b.check_settled("stagger_target settled ratio");
  return b.errors_ == 0;
}

// Bring-up requests go out together and the climb after them is paced.
bool test_stagger_bringup(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  b.cfg_.incr_spacing = 20;
  b.cfg_.incr_step = 24;
  for (int c = 0; c < kCores; c++) b.target_[c] = 100;
  b.exact_increase_ = true;
  bring_up(b);
  for (int c = 0; c < kCores; c++) {
    const int first = (c / kPerRail) * kPerRail;
    b.check(b.first_clk_rise_[c] == b.first_clk_rise_[first], "bring-up requests together", c,
            b.first_clk_rise_[c], b.first_clk_rise_[first]);
  }
  if (!b.settle(60000)) b.error("stagger_bringup: no settle");
  b.exact_increase_ = false;
  for (int c = 0; c < kCores; c++) {
    const int r = c / kPerRail;
    int count = 0;
    for (const auto& e : b.increase_log_[r]) count += e.core == c;
    const int expect = steps_needed(b.lowest(r), b.core_target(c), b.cfg_.incr_step);
    b.check(count == expect, "requests of the climb after bring-up", c, count, expect);
  }
  b.check_settled("stagger_bringup settled ratio");
  return b.errors_ == 0;
}

// Boot and fail-safe codes floored by the whole guardband at the lowest ratio,
// and the paced climb after the fail-safe exit.
bool test_floors(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  struct Case {
    int boot;
    int guardband;
    int agb_max;
    int vmax;
  };
  const Case cases[] = {{95, 10, 6, 255}, {95, 10, -20, 255}, {95, 10, 6, 108}, {200, 10, 6, 255}};
  int floored = 0;
  for (const Case& k : cases) {
    b.cfg_.boot = k.boot;
    b.cfg_.vmax = k.vmax;
    for (int r = 0; r < kRails; r++) b.cfg_.guardband[r] = k.guardband, b.cfg_.agb_max[r] = k.agb_max;
    b.en_ = false;
    bring_up(b);
    for (int r = 0; r < kRails; r++) {
      floored += b.base_floor(r) > std::max(k.boot, need_of(b.in_use_[r], b.lowest(r)));
    }
  }
  if (floored < 2 * kRails) b.error("floors: the base floor never decided the boot code");

  b.cfg_.vmax = 255;
  b.cfg_.fs_ratio = 8;
  b.cfg_.fs_vcode = 95;
  b.cfg_.vr_timeout = 300;
  b.cfg_.incr_spacing = 20;
  b.cfg_.incr_step = 24;
  for (int r = 0; r < kRails; r++) b.cfg_.agb_max[r] = 6;
  set_targets_random(b, 60, 100);
  to_tick(b);
  if (!b.settle(30000)) b.error("floors: no settle");
  b.vr_[0].never_until = 100000000L;
  set_targets_random(b, 110, 130);
  to_tick(b);
  long guard = 0;
  while (b.vr_timeouts_ == 0 && guard++ < 5000) b.step();
  b.run(400);
  const long rises = b.vr_rises_[0];
  b.vr_[0].never_until = b.cycle_ + 200;
  guard = 0;
  while (b.vr_rises_[0] == rises && guard++ < 3000) b.step();
  int max_ratio = 0;
  for (int k = 0; k < kPerRail; k++) max_ratio = std::max(max_ratio, b.clk_[k].exposure());
  const int need_run = need_of(b.in_use_[0], max_ratio);
  const int code = std::max(b.cfg_.fs_vcode, std::max(need_run, b.base_floor(0)));
  b.check(b.vr_rise_code_[0] == code, "fail-safe code", 0, b.vr_rise_code_[0], code);
  b.check(code > std::max(b.cfg_.fs_vcode, need_run), "fail-safe code decided by the base floor", 0,
          code, need_run);
  clear_logs(b);
  b.exact_increase_ = true;
  if (!b.settle(60000)) b.error("floors: no settle after the fail-safe exit");
  b.exact_increase_ = false;
  if (b.increase_log_[0].size() < static_cast<size_t>(2 * kPerRail)) {
    b.error("floors: no paced climb after the fail-safe exit");
  }
  b.check_settled("floors settled ratio");
  return b.errors_ == 0;
}

// An offset step up while a voltage decrease is open is raised before any
// frequency increase.
bool test_agb_raise(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  bring_up(b);
  b.cfg_.incr_spacing = 8;
  for (int c = 0; c < kCores; c++) b.target_[c] = (c % kPerRail == 0) ? 120 : 40;
  to_tick(b);
  if (!b.settle(30000)) b.error("agb_raise: no settle");
  for (int r = 0; r < kRails; r++) b.vr_[r].lat_min = 300, b.vr_[r].lat_max = 300;
  b.cfg_.vr_timeout = 2000;
  for (int c = 0; c < kCores; c++) b.target_[c] = 60;
  to_tick(b);
  long guard = 0;
  while (guard++ < 3000 && b.errors_ < 20) {
    b.step();
    bool all = true;
    for (int r = 0; r < kRails; r++) all = all && b.vr_[r].busy && b.vr_[r].next < b.vr_[r].vack;
    if (all) break;
  }
  if (guard >= 3000) b.error("agb_raise: no voltage decrease in flight");
  clear_logs(b);
  for (int r = 0; r < kRails; r++) b.cfg_.agb[r] += 5;
  if (!b.settle(30000)) b.error("agb_raise: no settle");
  for (int r = 0; r < kRails; r++) {
    const auto& acks = b.vr_ack_log_[r];
    if (acks.size() < 2 || acks[1].second <= acks[0].second) {
      b.error("agb_raise: rail %d has no raise after the decrease", r);
      continue;
    }
    const long raise_ack = acks[1].first;
    bool after = false;
    for (const auto& e : b.increase_log_[r]) {
      b.check(e.cycle > raise_ack, "increase before the raise", e.core, e.cycle, raise_ack);
      after = true;
    }
    if (!after) b.error("agb_raise: rail %d made no increase", r);
  }
  b.check_settled("agb_raise settled ratio");
  return b.errors_ == 0;
}

// An offset step up while a droop holds a staggered climb abandons the queue,
// and the raise goes out during the droop with no increase.
bool test_agb_raise_held(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  bring_up(b);
  settle_low(b);
  for (int c = 0; c < kCores; c++) b.clk_[c].lat_min = 5, b.clk_[c].lat_max = 10;
  b.cfg_.incr_spacing = 40;
  b.cfg_.incr_step = 16;
  for (int c = 0; c < kCores; c++) b.target_[c] = 120;
  clear_logs(b);
  to_tick(b);
  if (!wait_increases(b, 3, 4000)) b.error("agb_raise_held: no climb seen");
  for (int r = 0; r < kRails; r++) b.droop_[r] = true;
  b.step();
  b.run(200);
  const long increases = b.clk_increases_;
  std::vector<size_t> acks(kRails);
  std::vector<int> before(kRails);
  for (int r = 0; r < kRails; r++) {
    acks[r] = b.vr_ack_log_[r].size();
    before[r] = b.vr_[r].vack;
    b.cfg_.agb[r] += 5;
  }
  b.run(3000);
  if (b.clk_increases_ != increases) b.error("agb_raise_held: increase during the droop");
  for (int r = 0; r < kRails; r++) {
    const auto& log = b.vr_ack_log_[r];
    const bool raised = log.size() > acks[r] && log.back().second > before[r];
    if (!raised) b.error("agb_raise_held: rail %d not raised during the droop", r);
  }
  for (int r = 0; r < kRails; r++) b.droop_[r] = false;
  if (!b.settle(60000)) b.error("agb_raise_held: no settle");
  b.check_settled("agb_raise_held settled ratio");
  return b.errors_ == 0;
}

// An offset step down during a droop waits for the droop to end and for the
// frequency decreases.
bool test_agb_lower(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  bring_up(b);
  for (int c = 0; c < kCores; c++) b.target_[c] = 80;
  to_tick(b);
  if (!b.settle(30000)) b.error("agb_lower: no settle");
  for (int c = 0; c < kCores; c++) b.clk_[c].lat_min = 60, b.clk_[c].lat_max = 100;
  for (int r = 0; r < kRails; r++) b.droop_[r] = true;
  b.step();
  for (int r = 0; r < kRails; r++) b.cfg_.agb[r] -= 4;
  for (int c = 0; c < kCores; c++) b.target_[c] = 40;
  to_tick(b);
  const long decreases = b.vr_decreases_;
  b.run(1500);
  if (b.vr_decreases_ != decreases) b.error("agb_lower: voltage decrease during the droop");
  for (int c = 0; c < kCores; c++) {
    b.check(b.clk_[c].cur == b.core_target(c), "frequency decrease during the droop", c,
            b.clk_[c].cur, b.core_target(c));
  }
  for (int r = 0; r < kRails; r++) b.droop_[r] = false;
  if (!b.settle(30000)) b.error("agb_lower: no settle");
  for (int r = 0; r < kRails; r++) {
    b.check(b.vr_decrease_clock_open_[r] == 0, "voltage decrease with a clock request open", r,
            b.vr_decrease_clock_open_[r], 0);
  }
  if (b.vr_decreases_ < decreases + kRails) b.error("agb_lower: no voltage decrease after the droop");
  b.check_settled("agb_lower settled ratio");
  return b.errors_ == 0;
}

// Supervisor fail-safe raised in the middle of a climb and dropped again.
// Returns the settled code each rail would hold without the input.
void normal_codes(Bench& b, int* code) {
  for (int r = 0; r < kRails; r++) {
    int max_target = 0;
    for (int k = 0; k < kPerRail; k++) max_target = std::max(max_target, b.core_target(r * kPerRail + k));
    const int need_run = need_of(b.in_use_[r], max_target);
    const int guarded = std::min(need_run + b.cfg_.guardband[r] + b.cfg_.agb[r], b.cfg_.vmax);
    code[r] = std::max(b.rail_vt(r, max_target), std::max(need_run, guarded));
  }
}

// Steps until settled and checks every regulator rise of a rail whose input
// has been high for three cycles, and every increase against the raise.
struct SafeWatch {
  long since[kRails];
  long raise_rise[kRails];
  long raise_ack[kRails];
  int raise_code[kRails];
};

bool settle_watch(Bench& b, SafeWatch& w, long limit) {
  long quiet = 0;
  long rises[kRails];
  size_t acks[kRails];
  for (int r = 0; r < kRails; r++) rises[r] = b.vr_rises_[r], acks[r] = b.vr_ack_log_[r].size();
  for (long i = 0; i < limit && b.errors_ < 20; i++) {
    b.step();
    for (int r = 0; r < kRails; r++) {
      if (b.vr_rises_[r] != rises[r]) {
        rises[r] = b.vr_rises_[r];
        const long rise = b.cycle_ - 1;
        if (b.safe_rail_[r] && rise >= w.since[r] + 3) {
          const int code = b.vr_rise_code_[r];
          b.check(code >= b.safe_floor(r), "request code under the fail-safe floor", r, code,
                  b.safe_floor(r));
          if (w.raise_rise[r] < 0) {
            w.raise_rise[r] = rise;
            w.raise_code[r] = code;
            // The raise goes out at a boundary, so no increase is open on the rail.
            for (int k = 0; k < kPerRail; k++) {
              const ClkAgent& a = b.clk_[r * kPerRail + k];
              b.check(!(a.busy && a.next > a.cur), "fail-safe raise with an increase open",
                      r * kPerRail + k, a.next, a.cur);
            }
          }
        }
      }
      while (acks[r] < b.vr_ack_log_[r].size()) {
        const auto& e = b.vr_ack_log_[r][acks[r]++];
        if (w.raise_rise[r] >= 0 && w.raise_ack[r] < 0 && e.first > w.raise_rise[r]) {
          w.raise_ack[r] = e.first;
        }
      }
    }
    bool any = false;
    for (int c = 0; c < kCores; c++) any = any || b.clk_[c].busy;
    for (int r = 0; r < kRails; r++) any = any || b.vr_[r].busy;
    quiet = any ? 0 : quiet + 1;
    if (quiet > 300) return true;
  }
  return false;
}

bool test_safe_rail(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  b.cfg_.fs_vcode = 200;
  bring_up(b);
  b.cfg_.incr_spacing = 8;
  b.cfg_.incr_step = 16;
  set_targets_random(b, 30, 60);
  to_tick(b);
  if (!b.settle(30000)) b.error("safe_rail: no settle");
  b.check_settled("safe_rail settled before");

  // Raise the input on the even rails once rail 0 is climbing. Rail 0 also
  // has its cores forced, as the supervisor does, and rail 2 does not.
  set_targets_random(b, 90, 120);
  to_tick(b);
  clear_logs(b);
  if (!wait_increases(b, 2, 4000)) b.error("safe_rail: no climb on rail 0");
  int normal[kRails];
  normal_codes(b, normal);
  SafeWatch w;
  for (int r = 0; r < kRails; r++) {
    w.since[r] = b.cycle_;
    w.raise_rise[r] = w.raise_ack[r] = -1;
    w.raise_code[r] = 0;
    b.safe_rail_[r] = (r % 2) == 0;
    b.check(!b.safe_rail_[r] || b.safe_floor(r) > normal[r], "floor above the normal code", r,
            b.safe_floor(r), normal[r]);
  }
  for (int k = 0; k < kPerRail; k++) b.safe_force_[k] = true;
  clear_logs(b);
  if (!settle_watch(b, w, 40000)) b.error("safe_rail: no settle while raised");
  for (int r = 0; r < kRails; r++) {
    if (!b.safe_rail_[r]) continue;
    if (w.raise_rise[r] < 0 || w.raise_ack[r] < 0) {
      b.error("safe_rail: rail %d made no acknowledged raise", r);
      continue;
    }
    b.check(w.raise_code[r] == b.safe_floor(r), "fail-safe request code", r, w.raise_code[r],
            b.safe_floor(r));
    for (const auto& e : b.increase_log_[r]) {
      b.check(e.cycle <= w.raise_rise[r] || e.cycle > w.raise_ack[r],
              "increase between the fail-safe raise and its acknowledge", e.core, e.cycle,
              w.raise_ack[r]);
    }
  }
  b.check_settled("safe_rail settled while raised");

  // Drop the input during a droop on rail 0. The decrease back to the normal
  // code waits for the droop.
  for (int k = 0; k < kPerRail; k++) b.safe_force_[k] = false;
  b.droop_[0] = true;
  b.step();
  for (int r = 0; r < kRails; r++) b.safe_rail_[r] = false;
  const long decreases = b.vr_decrease_rises_[0];
  b.run(1200);
  b.check(b.vr_decrease_rises_[0] == decreases, "voltage decrease during the droop", 0,
          b.vr_decrease_rises_[0], decreases);
  b.droop_[0] = false;
  if (!b.settle(40000)) b.error("safe_rail: no settle after the drop");
  b.check(b.vr_decrease_rises_[0] > decreases, "decrease back to the normal code", 0,
          b.vr_decrease_rises_[0], decreases);
  b.check_settled("safe_rail settled after the drop");

  // Floors decided by the base floor and by vmax, with the cores at the
  // lowest ratio.
  struct Case {
    int fs_vcode;
    int agb_max;
    int vmax;
  };
  const Case cases[] = {{95, 40, 255}, {200, 0, 170}};
  for (const Case& k : cases) {
    b.cfg_.fs_vcode = k.fs_vcode;
    b.cfg_.vmax = k.vmax;
    for (int r = 0; r < kRails; r++) b.cfg_.agb_max[r] = k.agb_max;
    for (int c = 0; c < kCores; c++) b.target_[c] = 0;
    to_tick(b);
    if (!b.settle(40000)) b.error("safe_rail: no settle at the lowest ratio");
    b.check_settled("safe_rail settled low");
    normal_codes(b, normal);
    for (int r = 0; r < kRails; r++) {
      b.safe_rail_[r] = true;
      w.since[r] = b.cycle_;
      w.raise_rise[r] = w.raise_ack[r] = -1;
    }
    clear_logs(b);
    if (!settle_watch(b, w, 40000)) b.error("safe_rail: no settle on the floor");
    for (int r = 0; r < kRails; r++) {
      const int floor = b.safe_floor(r);
      b.check(floor > normal[r], "floor above the normal code", r, floor, normal[r]);
      b.check(w.raise_code[r] == floor, "fail-safe request code", r, w.raise_code[r], floor);
      b.check(b.vr_[r].vack == floor, "rail on the fail-safe floor", r, b.vr_[r].vack, floor);
    }
    const bool by_base = k.agb_max > 0;
    for (int r = 0; r < kRails; r++) {
      if (by_base) b.check(b.base_floor(r) > k.fs_vcode, "floor decided by Vb", r, b.base_floor(r), k.fs_vcode);
      else b.check(k.fs_vcode > k.vmax, "floor decided by vmax", r, k.fs_vcode, k.vmax);
    }
    b.check_settled("safe_rail settled on the floor");
    for (int r = 0; r < kRails; r++) b.safe_rail_[r] = false;
    if (!b.settle(40000)) b.error("safe_rail: no settle after the floor");
    b.check_settled("safe_rail settled after the floor");
  }
  return b.errors_ == 0;
}

// Tables and fused offsets committed under traffic on every rail in turn.
// A quiet rail then adopts a table that its voltage covers within the bound
// after the tick guard.
bool test_lookup_table(Bench& b) {
  for (int r = 0; r < kRails; r++) {
    b.snsif_hold_[r] = -1;
    b.snsif_lag_[r] = static_cast<int>(b.rnd(1, 12));
  }
  random_pace(b, 24, 48);
  b.stray_writes_ = true;
  bring_up(b);
  for (int it = 0; it < 24 && b.errors_ == 0; it++) {
    set_targets_random(b, 0, 150);
    const int r = it % kRails;
    Table t = b.cfg_.table[r];
    const int shift = static_cast<int>(b.rnd(0, 24)) - 12;
    for (int i = 0; i < kPoints; i++) t.vcode[i] = sat8(t.vcode[i] + shift);
    if (b.chance(0.4)) t.offset = static_cast<int>(b.rnd(0, 8)) - 4;
    b.commit_table(r, t);
    to_tick(b);
    b.run(static_cast<long>(b.rnd(0, 400)));
  }
  if (b.adoptions_ < 12) b.error("lookup_table: too few adoptions under traffic");
  to_tick(b);
  if (!b.settle(40000)) b.error("lookup_table: no settle");
  b.check_settled("lookup_table settled ratio");

  // Allowed from T + 17, adopted by T + 49, flag low from T + 50.
  constexpr long kAdoptLimit = 16 + 32 + 1;
  long adopt_worst = 0;
  for (int k = 0; k < 6 && b.errors_ == 0; k++) {
    for (int r = 0; r < kRails; r++) {
      Table t = b.cfg_.table[r];
      const int lower = static_cast<int>(b.rnd(1, 6));
      for (int i = 0; i < kPoints; i++) t.vcode[i] = sat8(t.vcode[i] - lower);
      if (k % 3 == 2) t.offset = std::max(-4, t.offset - 1);
      b.commit_table_[r] = t;
    }
    b.commit_pending_ = true;
    to_tick(b);
    b.run(100);
    for (int r = 0; r < kRails; r++) {
      b.check(!b.pending_[r], "quiet rail adopts", r, b.pending_[r], 0);
      b.check(b.adopt_cycle_[r] - b.commit_cycle_[r] <= kAdoptLimit, "adoption bound", r,
              b.adopt_cycle_[r] - b.commit_cycle_[r], kAdoptLimit);
      adopt_worst = std::max(adopt_worst, b.adopt_cycle_[r] - b.commit_cycle_[r]);
    }
    if (!b.settle(20000)) b.error("lookup_table: no settle after a lower table");
    b.check_settled("lookup_table settled after a lower table");
  }
  std::printf("lookup_table: pending flag low at most %ld cycles after the commit\n", adopt_worst);
  return b.errors_ == 0;
}

// Adaptive offsets and guardbands stepped at arbitrary cycles while the
// rails climb and fall, and fused offsets committed at ticks.
bool test_lookup_offset(Bench& b) {
  for (int r = 0; r < kRails; r++) {
    b.snsif_hold_[r] = -1;
    b.snsif_lag_[r] = static_cast<int>(b.rnd(1, 12));
  }
  random_pace(b, 16, 48);
  b.stray_writes_ = true;
  bring_up(b);
  set_targets_random(b, 40, 140);
  to_tick(b);
  for (int it = 0; it < 80 && b.errors_ == 0; it++) {
    const int r = static_cast<int>(b.rnd(0, kRails - 1));
    b.cfg_.agb[r] = static_cast<int>(b.rnd(0, 14)) - 4;
    if (b.chance(0.3)) b.cfg_.guardband[r] = static_cast<int>(b.rnd(0, 12));
    if (it % 10 == 0) set_targets_random(b, 0, 160);
    if (it % 16 == 5) {
      Table t = b.cfg_.table[r];
      t.offset = (t.offset >= 3) ? t.offset - 5 : t.offset + 2;
      b.commit_table(r, t);
    }
    b.run(static_cast<long>(b.rnd(3, 150)));
  }
  for (int r = 0; r < kRails; r++) b.cfg_.agb[r] = std::max(0, b.cfg_.agb[r]);
  to_tick(b);
  if (!b.settle(40000)) b.error("lookup_offset: no settle");
  b.check_settled("lookup_offset settled ratio");
  if (b.vr_decreases_ < 2 * kRails) b.error("lookup_offset: too few voltage decreases");
  return b.errors_ == 0;
}

// Forces toggled every few cycles, so core targets change while lookups of
// the earlier targets are still running.
bool test_lookup_target(Bench& b) {
  for (int r = 0; r < kRails; r++) {
    b.snsif_hold_[r] = -1;
    b.snsif_lag_[r] = static_cast<int>(b.rnd(1, 6));
  }
  random_pace(b, 8, 64);
  bring_up(b);
  set_targets_random(b, 60, 160);
  to_tick(b);
  const long end = b.cycle_ + 8 * kInterval;
  while (b.cycle_ < end && b.errors_ == 0) {
    const int c = static_cast<int>(b.rnd(0, kCores - 1));
    b.therm_force_[c] = !b.therm_force_[c];
    if (b.chance(0.02)) set_targets_random(b, 0, 160);
    b.run(static_cast<long>(b.rnd(1, 12)));
  }
  for (int c = 0; c < kCores; c++) b.therm_force_[c] = false;
  to_tick(b);
  if (!b.settle(40000)) b.error("lookup_target: no settle");
  b.check_settled("lookup_target settled ratio");
  if (b.clk_increases_ < 4 * kCores) b.error("lookup_target: too few increases");
  return b.errors_ == 0;
}

// A regulator and a clock generator that always answer after their
// timeouts while the targets move. The rail must go on sequencing through
// its fault handling, then settle once both answer in time again.
bool test_late_agents(Bench& b) {
  for (int r = 0; r < kRails; r++) {
    b.snsif_hold_[r] = -1;
    b.snsif_lag_[r] = 3;
  }
  b.cfg_.vr_timeout = 400;
  b.cfg_.clk_timeout = 300;
  bring_up(b);
  b.vr_[0].lat_min = b.vr_[0].lat_max = 700;
  b.clk_[kCores - 1].lat_min = b.clk_[kCores - 1].lat_max = 450;
  const long vr_before = b.vr_timeouts_;
  const long clk_before = b.clk_timeouts_;
  for (int it = 0; it < 24 && b.errors_ == 0; it++) {
    set_targets_random(b, 0, 150);
    to_tick(b);
    b.run(static_cast<long>(b.rnd(0, 3 * kInterval)));
  }
  std::printf("late_agents: %ld regulator and %ld clock timeouts\n", b.vr_timeouts_ - vr_before,
              b.clk_timeouts_ - clk_before);
  if (b.vr_timeouts_ - vr_before < 4) b.error("late_agents: the late rail stopped requesting");
  if (b.clk_timeouts_ - clk_before < 4) b.error("late_agents: the late core stopped being requested");
  b.vr_[0].lat_min = 5;
  b.vr_[0].lat_max = 120;
  b.clk_[kCores - 1].lat_min = 1;
  b.clk_[kCores - 1].lat_max = 30;
  to_tick(b);
  if (!b.settle(40000)) b.error("late_agents: no settle");
  b.check_settled("late_agents settled ratio");
  return b.errors_ == 0;
}

// A second table committed while the first still waits for its voltage is
// refused by the register file, so the rail adopts exactly the first. The
// second is adopted once committed again.
bool test_adopt_refuse(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  bring_up(b);
  set_targets_random(b, 120, 140);
  to_tick(b);
  if (!b.settle(20000)) b.error("adopt_refuse: no settle");
  // Regulator moves outlast two intervals, so the first table stays pending.
  b.cfg_.vr_timeout = 6 * kInterval;
  for (int r = 0; r < kRails; r++) b.vr_[r].lat_min = 3 * kInterval, b.vr_[r].lat_max = 3 * kInterval;
  Table first[kRails];
  Table second[kRails];
  for (int r = 0; r < kRails; r++) {
    first[r] = b.cfg_.table[r];
    second[r] = b.cfg_.table[r];
    for (int i = 0; i < kPoints; i++) {
      first[r].vcode[i] = sat8(first[r].vcode[i] + 12);
      second[r].vcode[i] = sat8(second[r].vcode[i] + 24);
    }
    b.commit_table_[r] = first[r];
  }
  b.commit_pending_ = true;
  to_tick(b);
  b.run(kInterval / 2);
  for (int r = 0; r < kRails; r++) {
    b.check(b.reg_pending_[r], "first table still pending", r, b.reg_pending_[r], 1);
    b.commit_table_[r] = second[r];
  }
  const long refused_before = b.refused_writes_;
  b.commit_pending_ = true;
  to_tick(b);
  b.check(b.refused_writes_ - refused_before == kRails, "writes to pending rails refused", 0,
          b.refused_writes_ - refused_before, kRails);
  for (int r = 0; r < kRails; r++) b.vr_[r].lat_min = 5, b.vr_[r].lat_max = 100;
  if (!b.settle(30000)) b.error("adopt_refuse: no settle with the first table");
  for (int r = 0; r < kRails; r++) {
    b.check(!b.pending_[r], "first table adopted", r, b.pending_[r], 0);
    b.check(same_words(b.in_use_[r], first[r]), "first table in use", r,
            b.in_use_[r].vcode[0], first[r].vcode[0]);
  }
  b.check_settled("adopt_refuse settled on the first table");
  for (int r = 0; r < kRails; r++) b.commit_table_[r] = second[r];
  b.commit_pending_ = true;
  to_tick(b);
  if (!b.settle(30000)) b.error("adopt_refuse: no settle with the second table");
  for (int r = 0; r < kRails; r++) {
    b.check(same_words(b.in_use_[r], second[r]), "second table in use", r,
            b.in_use_[r].vcode[0], second[r].vcode[0]);
  }
  b.check_settled("adopt_refuse settled on the second table");
  if (b.adopt_copies_ < 2 * kRails) b.error("adopt_refuse: too few copies into the active table");
  return b.errors_ == 0;
}

// A table whose top ratio is below the running cores, committed to a rail
// that runs at code 255. No point of it reaches the cores' ratio, so the
// cores come down to the capped target before the rail adopts it.
bool test_adopt_top(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  b.cfg_.vmin = 100;
  b.cfg_.vmax = 255;
  b.cfg_.boot = 160;
  for (int i = 0; i < kPoints; i++) {
    b.cfg_.table[0].ratio[i] = 8 + 7 * i;
    b.cfg_.table[0].vcode[i] = 120 + 3 * i;
  }
  b.cfg_.table[0].offset = 0;
  b.cfg_.guardband[0] = 42;
  b.in_use_[0] = b.cfg_.table[0];
  b.load_registers();
  bring_up(b);
  for (int c = 0; c < kCores; c++) b.target_[c] = (c < kPerRail) ? 225 : 20;
  to_tick(b);
  if (!b.settle(30000)) b.error("adopt_top: no settle at the top ratio");
  b.check_settled("adopt_top settled at the top ratio");
  b.check(b.vr_[0].vack == 255, "rail at code 255", 0, b.vr_[0].vack, 255);

  // New table: top ratio 170 at code 213.
  Table t = b.cfg_.table[0];
  for (int i = 0; i < kPoints; i++) {
    t.ratio[i] = 15 + 5 * i;
    t.vcode[i] = 120 + 3 * i;
  }
  const int cap = std::min(b.top_ratio(0), fmax_of(t, b.cfg_.vmax));
  const long adoptions = b.adoptions_;
  b.commit_table(0, t);
  to_tick(b);
  long guard = 0;
  while (b.pending_[0] && guard++ < 30000 && b.errors_ < 20) b.step();
  b.check(!b.pending_[0], "adopt_top: table adopted", 0, b.pending_[0], 0);
  for (int k = 0; k < kPerRail; k++) {
    b.check(b.clk_[k].exposure() <= cap, "cores at the capped target before adoption", k,
            b.clk_[k].exposure(), cap);
  }
  if (!b.settle(30000)) b.error("adopt_top: no settle on the new table");
  b.check(b.adoptions_ == adoptions + 1, "one adoption", 0, b.adoptions_ - adoptions, 1);
  b.check_settled("adopt_top settled on the new table");
  return b.errors_ == 0;
}

// Stray shadow words on every rail while only the fused offsets change. The
// offsets are adopted with the tables in use, and the stray words, written
// back before the next commit, are adopted unchanged as a table of their own.
bool test_adopt_stray(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 3;
  random_pace(b, 16, 48);
  bring_up(b);
  set_targets_random(b, 60, 150);
  to_tick(b);
  Table used[kRails];
  for (int k = 0; k < 6 && b.errors_ == 0; k++) {
    for (int r = 0; r < kRails; r++) {
      b.write_stray(r);
      used[r] = b.reg_active_[r];
    }
    for (int r = 0; r < kRails; r++) {
      b.cfg_.table[r].offset = (b.cfg_.table[r].offset >= 2) ? b.cfg_.table[r].offset - 4
                                                             : b.cfg_.table[r].offset + 3;
      b.pending_[r] = true;
      b.commit_cycle_[r] = b.cycle_;
    }
    set_targets_random(b, 20, 160);
    b.run(static_cast<long>(b.rnd(50, 300)));
    to_tick(b);
    if (!b.settle(30000)) b.error("adopt_stray: no settle after an offset change");
    for (int r = 0; r < kRails; r++) {
      b.check(!b.pending_[r], "offset adopted", r, b.pending_[r], 0);
      b.check(same_words(b.reg_active_[r], used[r]), "table in use kept", r,
              b.reg_active_[r].vcode[0], used[r].vcode[0]);
    }
    b.check_settled("adopt_stray settled with the new offsets");
    // A commit of another rail's table takes the written-back words along.
    Table t = b.cfg_.table[0];
    for (int i = 0; i < kPoints; i++) t.vcode[i] = sat8(t.vcode[i] + 1);
    b.commit_table(0, t);
    to_tick(b);
    if (!b.settle(30000)) b.error("adopt_stray: no settle after a commit");
    b.check_settled("adopt_stray settled after a commit");
  }
  if (b.stray_pending_ < 5 * (kRails - 1)) b.error("adopt_stray: too few rails made pending unchanged");
  return b.errors_ == 0;
}

// REGULATOR FAULTS AND ENABLE

// A regulator that stops acknowledging in a voltage decrease, with the unit
// disabled now and then while the rail is held.
bool test_vr_down_timeout(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  b.cfg_.vr_timeout = 300;
  bring_up(b);
  set_targets_random(b, 110, 130);
  to_tick(b);
  if (!b.settle(20000)) b.error("vr_down: no settle before the decrease");
  set_targets_random(b, 20, 30);
  to_tick(b);
  long guard = 0;
  while (guard++ < 6000 && !(b.vr_[0].busy && b.vr_[0].next < b.vr_[0].vack)) b.step();
  if (guard >= 6000) b.error("vr_down: no voltage decrease on rail 0");
  b.vr_[0].never_until = 100000000L;
  const long timeouts = b.vr_timeouts_;
  guard = 0;
  while (b.vr_timeouts_ == timeouts && guard++ < 5000) b.step();
  if (b.vr_timeouts_ == timeouts) b.error("vr_down: regulator timeout not seen");
  for (int i = 0; i < 600; i++) {
    b.en_ = (i / 7) % 2 == 0;
    b.step();
  }
  b.en_ = true;
  b.run(400);
  const int fs = std::max(b.cfg_.fs_ratio, b.lowest(0));
  for (int k = 0; k < kPerRail; k++) {
    b.check(b.clk_[k].cur <= fs, "cores at or below fail-safe", k, b.clk_[k].cur, fs);
  }
  b.vr_[0].never_until = b.cycle_ + 200;
  if (!b.settle(30000)) b.error("vr_down: no settle after the late acknowledge");
  b.check_settled("vr_down settled ratio");
  return b.errors_ == 0;
}

// The enable drops in every early step of bring-up.
bool test_enable_bringup(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  b.reset(5);
  for (int i = 0; i < 4 * b.cfg_.vr_timeout; i++) {
    b.en_ = b.chance(0.5);
    b.step();
  }
  b.en_ = true;
  b.run(b.cfg_.vr_timeout + 50);
  if (!b.settle(6000)) b.error("enable_bringup: no settle");
  b.check(b.top_boot_done(), "boot done", 0, 0, 1);
  set_targets_random(b, 40, 120);
  to_tick(b);
  if (!b.settle(20000)) b.error("enable_bringup: no settle at the targets");
  b.check_settled("enable_bringup settled ratio");
  return b.errors_ == 0;
}

// A late regulator acknowledge of an increase leaves a fail-safe decrease,
// which waits for the end of a droop.
bool test_failsafe_droop(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  b.cfg_.vr_timeout = 300;
  bring_up(b);
  set_targets_random(b, 60, 100);
  to_tick(b);
  if (!b.settle(20000)) b.error("failsafe_droop: no settle before the increase");
  b.vr_[0].never_until = 100000000L;
  set_targets_random(b, 110, 130);
  to_tick(b);
  long guard = 0;
  while (b.vr_timeouts_ == 0 && guard++ < 5000) b.step();
  if (b.vr_timeouts_ == 0) b.error("failsafe_droop: regulator timeout not seen");
  b.run(400);
  b.droop_[0] = true;
  b.vr_[0].never_until = b.cycle_ + 50;
  b.run(200);
  const long decreases = b.vr_decreases_;
  b.run(1500);
  if (b.vr_decreases_ != decreases) b.error("failsafe_droop: voltage decrease during droop");
  b.droop_[0] = false;
  if (!b.settle(30000)) b.error("failsafe_droop: no settle");
  b.check_settled("failsafe_droop settled ratio");
  return b.errors_ == 0;
}

// A regulator silent on the boot code of rail 0, with the enable dropped in
// the cycle of the bring-up issue and toggled while the fail-safe is prepared.
bool test_vr_boot_timeout(Bench& b) {
  for (int r = 0; r < kRails; r++) b.snsif_hold_[r] = -1, b.snsif_lag_[r] = 2;
  b.cfg_.vr_timeout = 300;
  b.vr_[0].never_until = 100000000L;
  b.reset(5);
  b.en_ = false;
  b.run(std::max(b.cfg_.vr_timeout, b.cfg_.clk_timeout) + 10);
  b.en_ = true;
  b.step();
  b.en_ = false;
  b.run(5);
  b.en_ = true;
  long guard = 0;
  while (b.vr_timeouts_ == 0 && guard++ < 8000) b.step();
  if (b.vr_timeouts_ == 0) b.error("vr_boot: regulator timeout not seen");
  b.run(200);
  b.vr_[0].never_until = b.cycle_ + 100;
  for (int i = 0; i < 600; i++) {
    b.en_ = (i / 5) % 2 == 0;
    b.step();
  }
  b.en_ = true;
  if (!b.settle(30000)) b.error("vr_boot: no settle after the late acknowledge");
  set_targets_random(b, 40, 120);
  to_tick(b);
  if (!b.settle(20000)) b.error("vr_boot: no settle at the targets");
  b.check_settled("vr_boot settled ratio");
  return b.errors_ == 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::string test = "random";
  uint32_t seed = 1;
  for (int i = 1; i < argc; i++) {
    const std::string a = argv[i];
    if (a.rfind("+test=", 0) == 0) test = a.substr(6);
    if (a.rfind("+seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(a.substr(6)));
  }
  Verilated::commandArgs(argc, argv);
  Bench b(seed);
  bool ok = false;
  if (test == "random") ok = test_random(b);
  else if (test == "droop") ok = test_droop(b);
  else if (test == "table") ok = test_table(b);
  else if (test == "vr_never") ok = test_vr_timeout(b, false);
  else if (test == "vr_late") ok = test_vr_timeout(b, true);
  else if (test == "clk_dead") ok = test_clk_dead(b);
  else if (test == "reset") ok = test_reset(b);
  else if (test == "need") ok = test_need(b);
  else if (test == "reset_wait") ok = test_reset_wait(b);
  else if (test == "saturate") ok = test_saturate(b);
  else if (test == "tick_target") ok = test_tick_target(b);
  else if (test == "raise") ok = test_raise(b);
  else if (test == "wait_targets") ok = test_wait_targets(b);
  else if (test == "enable") ok = test_enable(b);
  else if (test == "stagger_spacing") ok = test_stagger_spacing(b);
  else if (test == "stagger_step") ok = test_stagger_step(b);
  else if (test == "stagger_droop") ok = test_stagger_droop(b);
  else if (test == "stagger_target") ok = test_stagger_target(b);
  else if (test == "stagger_bringup") ok = test_stagger_bringup(b);
  else if (test == "floors") ok = test_floors(b);
  else if (test == "agb_raise") ok = test_agb_raise(b);
  else if (test == "agb_raise_held") ok = test_agb_raise_held(b);
  else if (test == "agb_lower") ok = test_agb_lower(b);
  else if (test == "safe_rail") ok = test_safe_rail(b);
  else if (test == "lookup_table") ok = test_lookup_table(b);
  else if (test == "lookup_offset") ok = test_lookup_offset(b);
  else if (test == "lookup_target") ok = test_lookup_target(b);
  else if (test == "late_agents") ok = test_late_agents(b);
  else if (test == "adopt_refuse") ok = test_adopt_refuse(b);
  else if (test == "adopt_stray") ok = test_adopt_stray(b);
  else if (test == "adopt_top") ok = test_adopt_top(b);
  else if (test == "vr_down_timeout") ok = test_vr_down_timeout(b);
  else if (test == "enable_bringup") ok = test_enable_bringup(b);
  else if (test == "failsafe_droop") ok = test_failsafe_droop(b);
  else if (test == "vr_boot_timeout") ok = test_vr_boot_timeout(b);
  else if (test == "alert_hold") ok = test_alert_hold(b);
  else if (test == "alert_stagger") ok = test_alert_stagger(b);
  else if (test == "alert_random") ok = test_alert_random(b);
  else {
    std::printf("FAIL unknown test %s\n", test.c_str());
    return 2;
  }
  ok = ok && b.errors_ == 0 && b.checks_ > 0;
  std::printf("coverage: %ld clock increases, %ld voltage decreases, %ld clock timeouts, "
              "%ld regulator timeouts, %ld unexpected acknowledges, %ld table adoptions, "
              "%ld stale clock acknowledges, %ld active table copies, %ld refused table writes\n",
              b.clk_increases_, b.vr_decreases_, b.clk_timeouts_, b.vr_timeouts_, b.unexpected_,
              b.adoptions_, b.stale_acks_, b.adopt_copies_, b.refused_writes_);
  std::printf("%s vfseq %s: %ld checks, %ld errors, %ld cycles, %d cores, %d rails\n",
              ok ? "PASS" : "FAIL", test.c_str(), b.checks_, b.errors_, b.cycle_, kCores, kRails);
  return ok ? 0 : 1;
}
