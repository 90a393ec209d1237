#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "Vtb_pmeter_top.h"
#include "verilated.h"
#include "tb_bits.h"

namespace {

constexpr int kCores = LM_NUM_CORES;
constexpr int kRails = LM_NUM_RAILS;
constexpr int kEvents = LM_NUM_EVENTS;
constexpr int kActW = LM_ACT_W;
constexpr int kCoresPerRail = kCores / kRails;
constexpr int kCoresPerPass = 256 / kEvents;
constexpr int kMacsRaw = (kCores + kCoresPerPass - 1) / kCoresPerPass;
constexpr int kMacs = kMacsRaw > 2 ? kMacsRaw : 2;
constexpr int kGroups = (kCores + kMacs - 1) / kMacs;
constexpr int kInterval = 384;
constexpr uint64_t kPowerMax = (1u << 24) - 1;
constexpr unsigned kGainMin = 0x2000;
constexpr unsigned kGainMax = 0x7fff;

int64_t floor_div_pow2(int64_t x, unsigned n) {
  int64_t d = int64_t(1) << n;
  int64_t q = x / d;
  if ((x % d) != 0 && x < 0) --q;
  return q;
}

unsigned clamp_gain(int64_t g) {
  if (g < kGainMin) return kGainMin;
  if (g > kGainMax) return kGainMax;
  return static_cast<unsigned>(g);
}

struct Config {
  bool en_block = true;
  bool en_pmeter = true;
  bool en_cal = false;
  std::vector<unsigned> coef = std::vector<unsigned>(kEvents, 0);
  std::vector<unsigned> leak = std::vector<unsigned>(64, 0);
  unsigned dyn_shift = 20;
  std::vector<unsigned> gain_init = std::vector<unsigned>(kRails, 0x4000);
  std::vector<unsigned> vlaw_slope = std::vector<unsigned>(kRails, 0);
  std::vector<unsigned> vlaw_vref = std::vector<unsigned>(kRails, 180);
  unsigned cal_log2 = 2;
  unsigned cal_step_shift = 1;
  unsigned tel_timeout = 0;
  bool enabled() const { return en_block && en_pmeter; }
};

struct Record {
  std::vector<uint64_t> core = std::vector<uint64_t>(kCores, 0);
  std::vector<uint64_t> rail = std::vector<uint64_t>(kRails, 0);
  uint64_t pkg = 0;
  std::vector<unsigned> rail_curr = std::vector<unsigned>(kRails, 0);
  std::vector<bool> stale = std::vector<bool>(kRails, false);
  std::vector<unsigned> gain = std::vector<unsigned>(kRails, 0);
};

// Voltage-law corners reached, kept over model resets
struct LawCoverage {
  long law_low = 0, law_high = 0, law_below = 0, law_above = 0, vscale_sat = 0;
};
LawCoverage coverage;

// Calibration steps past the step clamp, kept over model resets
struct CalCoverage {
  long step_low = 0, step_high = 0;
};
CalCoverage cal_coverage;

class Model {
 public:
  // calibration state
  std::vector<unsigned> gain_reg = std::vector<unsigned>(kRails, 0x4000);
  std::vector<int64_t> diff = std::vector<int64_t>(kRails, 0);
  std::vector<bool> taint = std::vector<bool>(kRails, false);
  unsigned window = 0;
  // telemetry state
  std::vector<unsigned> cap_volt = std::vector<unsigned>(kRails, 0);
  std::vector<unsigned> cap_curr = std::vector<unsigned>(kRails, 0);
  std::vector<bool> seen = std::vector<bool>(kRails, false);
  std::vector<unsigned> miss = std::vector<unsigned>(kRails, 0);
  std::vector<unsigned> samp_volt = std::vector<unsigned>(kRails, 0);
  std::vector<unsigned> samp_curr = std::vector<unsigned>(kRails, 0);
  // last pass, before gain, for the synthetic plant
  std::vector<uint64_t> raw_rail = std::vector<uint64_t>(kRails, 0);

  // The voltage law from its description: the squared voltage scaled by
  // 1 + slope x (v - vref), both clamped to 16 bits.
  uint64_t voltage_factor(unsigned v, unsigned slope, unsigned vref) {
    int64_t vsq = (int64_t(v) * v) >> 8;
    int64_t s = (slope & 0x800) ? int64_t(slope) - 4096 : int64_t(slope);
    int64_t dv = int64_t(v) - int64_t(vref) * 16;
    int64_t law = 32768 + floor_div_pow2(s * dv, 5);
    if (law < 0) {
      law = 0;
      ++coverage.law_low;
    } else if (law > 65535) {
      law = 65535;
      ++coverage.law_high;
    } else if (law < 32768) {
      ++coverage.law_below;
    } else if (law > 32768) {
      ++coverage.law_above;
    }
    int64_t scaled = (vsq * law) >> 15;
    if (scaled > 65535) {
      scaled = 65535;
      ++coverage.vscale_sat;
    }
    return static_cast<uint64_t>(scaled);
  }

  void tel_cycle(const std::vector<bool>& valid, const std::vector<unsigned>& volt,
                 const std::vector<unsigned>& curr, bool tick) {
    for (int r = 0; r < kRails; ++r) {
      if (valid[r]) {
        cap_volt[r] = volt[r];
        cap_curr[r] = curr[r];
      }
      if (tick) {
        samp_volt[r] = cap_volt[r];
        samp_curr[r] = cap_curr[r];
        bool any = seen[r] || valid[r];
        miss[r] = any ? 0 : std::min(miss[r] + 1, 255u);
        seen[r] = false;
      } else if (valid[r]) {
        seen[r] = true;
      }
    }
  }

  static uint64_t leakage(const Config& cfg, unsigned v, unsigned temp) {
    unsigned u0 = (v >> 9) & 7, fv = v & 511;
    unsigned t0 = (temp >> 11) & 7, ft = temp & 2047;
    unsigned u1 = std::min(u0 + 1, 7u), t1 = std::min(t0 + 1, 7u);
    auto L = [&](unsigned t, unsigned u) { return static_cast<int64_t>(cfg.leak[t * 8 + u]); };
    int64_t a0 = L(t0, u0) + floor_div_pow2((L(t0, u1) - L(t0, u0)) * fv, 9);
    int64_t a1 = L(t1, u0) + floor_div_pow2((L(t1, u1) - L(t1, u0)) * fv, 9);
    int64_t lk = a0 + floor_div_pow2((a1 - a0) * ft, 11);
    return static_cast<uint64_t>(lk);
  }

  Record pass(const Config& cfg, const std::vector<std::vector<unsigned>>& count,
              const std::vector<unsigned>& vmean, const std::vector<unsigned>& temp) {
    Record rec;
    bool en = cfg.enabled();
    bool cal_on = en && cfg.en_cal;
    std::vector<unsigned> gapp(kRails);
    for (int r = 0; r < kRails; ++r) {
      rec.rail_curr[r] = samp_curr[r];
      rec.stale[r] = cfg.tel_timeout != 0 && miss[r] >= cfg.tel_timeout;
      if (cal_on) {
        gapp[r] = gain_reg[r];
      } else {
        gapp[r] = clamp_gain(cfg.gain_init[r]);
        gain_reg[r] = gapp[r];
        diff[r] = 0;
        taint[r] = false;
      }
      rec.gain[r] = gapp[r];
    }
    if (!cal_on) window = 0;
    if (!en) return rec;

    std::vector<uint64_t> rail_sum(kRails, 0);
    std::fill(raw_rail.begin(), raw_rail.end(), 0);
    uint64_t pkg_sum = 0;
    for (int c = 0; c < kCores; ++c) {
      int r = c / kCoresPerRail;
      uint64_t a = 0;
      for (int e = 0; e < kEvents; ++e) a += uint64_t(cfg.coef[e]) * count[c][e];
      uint64_t vsq = voltage_factor(vmean[r], cfg.vlaw_slope[r], cfg.vlaw_vref[r]);
      uint64_t dyn = std::min((a * vsq) >> cfg.dyn_shift, kPowerMax);
      uint64_t est = std::min(dyn + leakage(cfg, vmean[r], temp[c]), kPowerMax);
      raw_rail[r] += est;
      uint64_t cp = std::min((est * gapp[r]) >> 14, kPowerMax);
      rec.core[c] = cp;
      rail_sum[r] += cp;
      pkg_sum += cp;
    }
    for (int r = 0; r < kRails; ++r) rec.rail[r] = std::min(rail_sum[r], kPowerMax);
    rec.pkg = std::min(pkg_sum, kPowerMax);

    if (cal_on) {
      bool end = window >= (1u << cfg.cal_log2) - 1;
      for (int r = 0; r < kRails; ++r) {
        int64_t p = static_cast<int64_t>((uint64_t(samp_volt[r]) * samp_curr[r]) >> 10);
        diff[r] += p - static_cast<int64_t>(rec.rail[r]);
        if (rec.stale[r]) taint[r] = true;
        if (end) {
          if (!taint[r]) {
            int64_t step = floor_div_pow2(diff[r], cfg.cal_log2 + cfg.cal_step_shift);
            if (step < -int64_t(kGainMax)) ++cal_coverage.step_low;
            if (step > int64_t(kGainMax)) ++cal_coverage.step_high;
            gain_reg[r] = clamp_gain(int64_t(gain_reg[r]) + step);
          }
          diff[r] = 0;
          taint[r] = false;
        }
      }
      window = end ? 0 : window + 1;
    }
    return rec;
  }
};

}  // namespace

int main(int argc, char** argv) {
  auto* ctx = new VerilatedContext;
  ctx->commandArgs(argc, argv);
  auto* top = new Vtb_pmeter_top(ctx);
  std::mt19937 rng(4321);
  auto rnd = [&](uint32_t n) { return static_cast<unsigned>(rng() % n); };

  long checks = 0;
  long errors = 0;
  auto check = [&](bool ok, const char* what, long cyc, int idx, long long seen, long long exp) {
    ++checks;
    if (!ok) {
      ++errors;
      if (errors < 25)
        std::printf("MISMATCH %s cycle %ld index %d: seen %lld expected %lld\n", what, cyc, idx, seen, exp);
    }
  };

  Config cfg;
  Model model;
  const unsigned act_max = (1u << kActW) - 1;
  std::vector<std::vector<unsigned>> snap(kCores, std::vector<unsigned>(kEvents, 0));
  std::vector<std::vector<unsigned>> snap_next = snap;
  std::vector<unsigned> vmean(kRails, 160 << 4);
  std::vector<unsigned> temp(kCores, 500 << 4);
  std::vector<bool> tel_valid(kRails, false);
  std::vector<unsigned> tel_volt(kRails, 0), tel_curr(kRails, 0);
  std::vector<double> g_true(kRails, 1.0);

  for (int e = 0; e < kEvents; ++e) cfg.coef[e] = 100 + rnd(300);
  for (int i = 0; i < 64; ++i) cfg.leak[i] = 50 + (i / 8) * 40 + (i % 8) * 20 + rnd(10);

  auto drive_cfg = [&]() {
    top->test_mode = 0;
    top->en_block = cfg.en_block;
    top->en_pmeter = cfg.en_pmeter;
    top->en_cal = cfg.en_cal;
    for (int e = 0; e < kEvents; ++e) put_bits(top->coef, e * 12, 12, cfg.coef[e]);
    for (int i = 0; i < 64; ++i) put_bits(top->leak, i * 16, 16, cfg.leak[i]);
    top->dyn_shift = cfg.dyn_shift;
    for (int r = 0; r < kRails; ++r) put_bits(top->gain_init, r * 16, 16, cfg.gain_init[r]);
    for (int r = 0; r < kRails; ++r) put_bits(top->vlaw_slope, r * 12, 12, cfg.vlaw_slope[r]);
    for (int r = 0; r < kRails; ++r) put_bits(top->vlaw_vref, r * 8, 8, cfg.vlaw_vref[r]);
    top->cal_log2 = cfg.cal_log2;
    top->cal_step_shift = cfg.cal_step_shift;
    top->tel_timeout = cfg.tel_timeout;
    for (int r = 0; r < kRails; ++r) put_bits(top->vmean, r * 12, 12, vmean[r]);
    for (int c = 0; c < kCores; ++c) put_bits(top->temp, c * 14, 14, temp[c]);
  };

  auto fill_activity = [&](int kind, unsigned lo, unsigned hi) {
    for (int c = 0; c < kCores; ++c)
      for (int e = 0; e < kEvents; ++e) {
        unsigned v;
        switch (kind) {
          case 0: v = 0; break;
          case 1: v = act_max; break;
          case 2: v = (e == c % kEvents) ? act_max : 0; break;
          case 3: v = (c * kEvents + e) & act_max; break;
          default: v = std::min(lo + rnd(hi - lo + 1), act_max); break;
        }
        snap_next[c][e] = v;
      }
  };

  // Scale the dynamic shift so that a typical core sits near 1000 nJ.
  auto tune_dyn_shift = [&](unsigned typical_count) {
    double a = 0;
    for (int e = 0; e < kEvents; ++e) a += double(cfg.coef[e]) * typical_count;
    double vsq = (160.0 * 160.0);
    int sh = static_cast<int>(std::floor(std::log2(a * vsq / 1000.0)));
    cfg.dyn_shift = static_cast<unsigned>(std::max(0, std::min(31, sh)));
  };

  // reset held low from time zero, with no falling edge
  top->clk = 0;
  top->rst_n = 0;
  top->tick = 0;
  drive_cfg();
  top->eval();
  for (int i = 0; i < 3; ++i) {
    top->clk = 1; top->eval(); top->clk = 0; top->eval();
  }
  top->rst_n = 1;
  top->eval();

  const int kCalStart = 40, kStaleStart = 110, kDisableStart = 150, kEarlyStart = 175;
  const int kClampStart = kCalStart - 4;
  // Early ticks, as cycles T+e of the pass, each followed by normal passes:
  // T+1 and the middle of the read walk with calibration on, then the middle
  // of the read walk and eight cycles after it, with the last group still in
  // the post stages, with calibration off. Zero marks a normal interval.
  const int kWalk = kGroups * kEvents;
  const int kEarlyPlan[] = {0, 1, 0, kWalk / 2, 0, 0, kWalk / 2, 0, 0, kWalk + 8, 0, 0};
  const int kEarlyCount = sizeof(kEarlyPlan) / sizeof(kEarlyPlan[0]);
  const int kIntervals = kEarlyStart + kEarlyCount;
  const int kResetInterval = 165;
  int resets = 0;
  long sat_core = 0, sat_rail = 0, sat_pkg = 0;
  Record expected;
  Record published;
  bool have_pass = false;
  long early_ticks = 0;
  int pass_origin = -1;
  Model pass_before;
  long cycle = 0;
  int worst_done = 0;
  unsigned idx_prev = 0;
  int stale_seen_intervals = 0;
  int stale_frozen_checks = 0;
  unsigned frozen_gain = 0;
  bool frozen_valid = false;
  unsigned typical = std::min(act_max, 200u);

  const unsigned vcorner[] = {0, 0xfff, 32u << 4, (32u << 4) + 1, (224u << 4), (224u << 4) + 7, 0x1ff, 0x200};
  const unsigned tcorner[] = {0, 0x3fff, 128u << 4, (128u << 4) + 1, (896u << 4), (896u << 4) + 5, 0x7ff, 0x800};
  const unsigned scorner[] = {0, 0x7ff, 0x800, 98, 0xf9e, 0x400, 1, 0xfff, 0x7ff, 0x800};
  const unsigned rcorner[] = {180, 0, 0, 180, 180, 32, 255, 255, 255, 0};

  tune_dyn_shift(typical);
  fill_activity(4, typical / 2, typical * 3 / 2);

  for (int k = 0; k < kIntervals; ++k) {
    bool in_cal = k >= kCalStart && k < kDisableStart;
    bool early_interval = k >= kEarlyStart;
    int early_t = early_interval && kEarlyPlan[k - kEarlyStart] ? kEarlyPlan[k - kEarlyStart] - 1 : -1;
    // The interval with an early tick is lengthened by as much, so the new
    // pass has a whole interval to finish.
    int length = kInterval + early_t + 1;
    pass_origin = -1;
    for (int t = 0; t < length; ++t, ++cycle) {
      bool early_tick = t == early_t;
      bool tick = (t == length - 1) || early_tick;
      std::fill(tel_valid.begin(), tel_valid.end(), false);

      if (k == kResetInterval && t == 100) {
        // reset in the middle of the read walk, then carry on from reset state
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
        have_pass = false;
        idx_prev = 0;
        ++resets;
      }

      if (t == 0) {
        // configuration and published inputs of this interval
        if (k < 10) {
          if (k == 3) cfg.dyn_shift = 0;
          if (k == 4) tune_dyn_shift(typical);
          if (k == 6) for (int i = 0; i < 64; ++i) cfg.leak[i] = rnd(2) ? 0xffff : rnd(65536);
          if (k == 7) for (int i = 0; i < 64; ++i) cfg.leak[i] = 65535 - i * 1000;
          if (k == 8) for (int e = 0; e < kEvents; ++e) cfg.coef[e] = 0xfff;
          for (int r = 0; r < kRails; ++r) {
            vmean[r] = vcorner[(k + r) % 8];
            cfg.vlaw_slope[r] = scorner[(k + 3 * r) % 10];
            cfg.vlaw_vref[r] = rcorner[(k + 3 * r) % 10];
          }
          for (int c = 0; c < kCores; ++c) temp[c] = tcorner[(k + c) % 8];
        } else if (k < kCalStart) {
          if (rnd(3) == 0) {
            for (int e = 0; e < kEvents; ++e) cfg.coef[e] = rnd(4096);
            for (int i = 0; i < 64; ++i) cfg.leak[i] = rnd(4000);
            if (rnd(4) == 0) cfg.dyn_shift = rnd(32); else tune_dyn_shift(typical);
          }
          cfg.en_cal = rnd(2);
          cfg.cal_log2 = rnd(3);
          cfg.cal_step_shift = rnd(16);
          cfg.tel_timeout = rnd(4);
          for (int r = 0; r < kRails; ++r) {
            cfg.gain_init[r] = rnd(4) == 0 ? rnd(65536) : 0x3000 + rnd(0x3000);
            vmean[r] = rnd(4096);
            cfg.vlaw_slope[r] = rnd(4) == 0 ? rnd(4096) : (rnd(400) - 200) & 0xfff;
            cfg.vlaw_vref[r] = rnd(256);
          }
          for (int c = 0; c < kCores; ++c) temp[c] = rnd(16384);
          if (k >= kClampStart) {
            // A saturated estimate against zero telemetry, with no shift,
            // takes the calibration step below its negative clamp.
            cfg.en_cal = true;
            cfg.cal_log2 = 0;
            cfg.cal_step_shift = 0;
            cfg.tel_timeout = 3;
            cfg.dyn_shift = 0;
            for (int r = 0; r < kRails; ++r) cfg.gain_init[r] = 0x4000;
          }
        } else if (k == kCalStart) {
          for (int e = 0; e < kEvents; ++e) cfg.coef[e] = 100 + rnd(300);
          for (int i = 0; i < 64; ++i) cfg.leak[i] = 50 + (i / 8) * 40 + (i % 8) * 20;
          tune_dyn_shift(typical);
          cfg.en_cal = true;
          cfg.cal_log2 = 2;
          cfg.tel_timeout = 3;
          double rail_est = kCoresPerRail * 1300.0;
          int s = static_cast<int>(std::ceil(std::log2(rail_est))) - 14 + 1;
          cfg.cal_step_shift = static_cast<unsigned>(std::max(0, s));
          for (int r = 0; r < kRails; ++r) {
            cfg.gain_init[r] = 0x4000;
            g_true[r] = 0.6 + 1.2 * (r + 1) / (kRails + 1);
            vmean[r] = 160 << 4;
            cfg.vlaw_slope[r] = 98;
            cfg.vlaw_vref[r] = 150;
          }
          for (int c = 0; c < kCores; ++c) temp[c] = (400 + rnd(200)) << 4;
        } else if (early_interval) {
          cfg.en_pmeter = true;
          cfg.en_block = true;
          cfg.en_cal = k - kEarlyStart < 5;
          cfg.cal_log2 = 1;
          cfg.tel_timeout = 0;
        } else if (k >= kDisableStart) {
          cfg.en_pmeter = rnd(3) != 0;
          cfg.en_block = rnd(5) != 0;
          cfg.en_cal = rnd(2);
        }
        drive_cfg();

        // the pass that starts now, published at the tick that ends this interval
        pass_before = model;
        if (have_pass) {
          expected = model.pass(cfg, snap, vmean, temp);
        } else {
          expected = Record();
        }
      }

      // telemetry
      for (int r = 0; r < kRails; ++r) {
        if (!in_cal && k >= kClampStart) {
          if (t == 20 + r) {
            tel_valid[r] = true;
            tel_volt[r] = 0;
            tel_curr[r] = 0;
          }
        } else if (!in_cal) {
          if (rnd(kInterval) == 0 || (tick && rnd(8) == 0)) {
            tel_valid[r] = true;
            tel_volt[r] = rnd(65536);
            tel_curr[r] = rnd(65536);
          }
        } else if (t == 20 + r) {
          bool drop = k >= kStaleStart && ((r == 0 && k >= kStaleStart + 5 && k < kStaleStart + 15)
                                           || (r == 1 && (k % 2) == 0));
          if (!drop) {
            double p = g_true[r] * double(model.raw_rail[r]);
            tel_valid[r] = true;
            tel_volt[r] = 28800;
            tel_curr[r] = static_cast<unsigned>(std::min(65535.0, std::round(p * 1024.0 / 28800.0)));
          }
        }
        put_bits(top->tel_valid, r, 1, tel_valid[r]);
        put_bits(top->tel_volt, r * 16, 16, tel_volt[r]);
        put_bits(top->tel_curr, r * 16, 16, tel_curr[r]);
      }

      // cores return the snapshot count for the index of the previous cycle
      for (int c = 0; c < kCores; ++c) put_bits(top->act_count, c * kActW, kActW, snap[c][idx_prev]);

      top->tick = tick;
      top->clk = 0;
      top->eval();

      unsigned idx_now = static_cast<unsigned>(top->act_idx);
      int walk = t - pass_origin - 1;
      bool reading = have_pass && cfg.enabled() && walk < kGroups * kEvents;
      unsigned idx_exp = reading ? static_cast<unsigned>(walk % kEvents) : 0;
      check(idx_now == idx_exp, "act idx", cycle, t, idx_now, idx_exp);
      check(top->act_snap == tick, "act snap", cycle, t, top->act_snap, tick);
      if (tick) check(top->busy == early_tick, "busy at tick", cycle, 0, top->busy, early_tick);
      if (top->busy && !early_interval && t + 1 > worst_done) worst_done = t + 1;

      model.tel_cycle(tel_valid, tel_volt, tel_curr, tick);

      top->clk = 1;
      top->eval();

      if (tick) {
        // An early tick leaves the record of the last normal tick in place.
        const Record& due = early_tick ? published : expected;
        for (int c = 0; c < kCores; ++c) {
          long long v = static_cast<long long>(get_bits(top->core_power, c * 24, 24));
          check(v == static_cast<long long>(due.core[c]), "core power", cycle, c, v, due.core[c]);
        }
        for (int r = 0; r < kRails; ++r) {
          long long v = static_cast<long long>(get_bits(top->rail_power, r * 24, 24));
          check(v == static_cast<long long>(due.rail[r]), "rail power", cycle, r, v, due.rail[r]);
          long long cu = static_cast<long long>(get_bits(top->rail_curr, r * 16, 16));
          check(cu == due.rail_curr[r], "rail curr", cycle, r, cu, due.rail_curr[r]);
          bool st = get_bits(top->tel_stale, r, 1);
          check(st == due.stale[r], "tel stale", cycle, r, st, due.stale[r]);
          long long g = static_cast<long long>(get_bits(top->gain, r * 16, 16));
          check(g == due.gain[r], "gain", cycle, r, g, due.gain[r]);
        }
        for (int c = 0; c < kCores; ++c) sat_core += expected.core[c] == kPowerMax;
        for (int r = 0; r < kRails; ++r) sat_rail += expected.rail[r] == kPowerMax;
        sat_pkg += expected.pkg == kPowerMax;
        long long pk = static_cast<long long>(top->pkg_power);
        check(pk == static_cast<long long>(due.pkg), "pkg power", cycle, 0, pk, due.pkg);
        if (!early_tick) published = expected;

        // stale rail keeps its gain
        bool st0 = get_bits(top->tel_stale, 0, 1);
        unsigned g0 = static_cast<unsigned>(get_bits(top->gain, 0, 16));
        if (st0 && in_cal && k > kCalStart) {
          ++stale_seen_intervals;
          if (frozen_valid) {
            check(g0 == frozen_gain, "gain frozen while stale", cycle, 0, g0, frozen_gain);
            ++stale_frozen_checks;
          }
          frozen_gain = g0;
          frozen_valid = true;
        } else {
          frozen_valid = false;
        }

        // calibration has converged by the end of its phase
        if (k == kStaleStart - 1) {
          for (int r = 0; r < kRails; ++r) {
            double g = double(get_bits(top->gain, r * 16, 16)) / 16384.0;
            double err = std::fabs(g / g_true[r] - 1.0);
            std::printf("rail %d gain %.4f target %.4f error %.2f%%\n", r, g, g_true[r], err * 100.0);
            check(err < 0.02, "gain convergence (per mille)", cycle, r,
                  static_cast<long long>(err * 1000), 20);
          }
        }
      }

      top->clk = 0;
      top->eval();
      idx_prev = idx_now;

      // A tick while busy: the pass is dropped before its calibration has
      // run, every rail is tainted when calibration was on, and a new pass
      // starts from this tick's snapshot and telemetry samples.
      if (early_tick) {
        bool cal_was_on = cfg.enabled() && cfg.en_cal;
        model.gain_reg = pass_before.gain_reg;
        model.diff = pass_before.diff;
        model.taint = pass_before.taint;
        model.window = pass_before.window;
        if (cal_was_on) std::fill(model.taint.begin(), model.taint.end(), true);
        snap = snap_next;
        pass_before = model;
        expected = model.pass(cfg, snap, vmean, temp);
        pass_origin = t;
        ++early_ticks;
      } else if (tick) {
        snap = snap_next;
        have_pass = true;
        if (k < 10) fill_activity(k % 5, 0, act_max);
        else if (k < kCalStart) fill_activity(4, 0, act_max);
        else fill_activity(4, typical * 9 / 10, typical * 11 / 10);
      }
    }
  }

  if (stale_seen_intervals == 0) {
    ++errors;
    std::printf("MISMATCH stale telemetry never published\n");
  }
  std::printf("size %d cores x %d rails, %d events of %d bits, %d MACs, %d groups\n", kCores, kRails,
              kEvents, kActW, kMacs, kGroups);
  std::printf("stale intervals %d, frozen-gain checks %d\n", stale_seen_intervals, stale_frozen_checks);
  std::printf("saturated core %ld rail %ld package %ld\n", sat_core, sat_rail, sat_pkg);
  std::printf("voltage law: factor clamped low %ld, high %ld, below one %ld, above one %ld, "
              "scale saturated %ld\n",
              coverage.law_low, coverage.law_high, coverage.law_below, coverage.law_above, coverage.vscale_sat);
  std::printf("calibration step clamped low %ld, high %ld\n", cal_coverage.step_low,
              cal_coverage.step_high);
  check(cal_coverage.step_low > 0, "calibration step clamped low seen", cycle, 0,
        cal_coverage.step_low, 1);
  check(coverage.law_low > 0, "law clamped low seen", cycle, 0, coverage.law_low, 1);
  check(coverage.law_high > 0, "law clamped high seen", cycle, 0, coverage.law_high, 1);
  check(coverage.law_below > 0, "law below one seen", cycle, 0, coverage.law_below, 1);
  check(coverage.law_above > 0, "law above one seen", cycle, 0, coverage.law_above, 1);
  check(coverage.vscale_sat > 0, "scale saturation seen", cycle, 0, coverage.vscale_sat, 1);
  std::printf("resets in mid-pass %d\n", resets);
  std::printf("early ticks %ld\n", early_ticks);
  check(early_ticks == 4, "early ticks", cycle, 0, early_ticks, 4);
  std::printf("worst done cycle %d\n", worst_done);
  std::printf("%s: %ld checks, %ld errors\n", errors ? "FAIL" : "PASS", checks, errors);
  top->final();
  delete top;
  delete ctx;
  return errors ? 1 : 0;
}
