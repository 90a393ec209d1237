// Unit tests of the reference model functions against hand-worked cases.
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "lm_model.h"
#include "lm_model_impl.h"
#include "lm_regs.h"

namespace {

int checks = 0;
int failures = 0;

void expect(const std::string& name, long long expected, long long seen) {
  checks++;
  if (expected == seen) return;
  failures++;
  std::printf("FAIL %s: expected %lld seen %lld\n", name.c_str(), expected, seen);
}

lm::config reset_config(const lm::model_size& size) {
  lm::config cfg(size);
  for (int r = 0; r < size.rails; r++) {
    for (int p = 0; p < 32; p++) {
      cfg.vfseq.vf_ratio[r][p] = 8 + 7 * p;
      cfg.vfseq.vf_vcode[r][p] = 120 + 3 * p;
    }
  }
  return cfg;
}

// Alert record of an interval with no trip and no hold
lm::valert_pub idle_alert(const lm::model_size& size) {
  lm::valert_pub pub;
  pub.reload.assign(size.rails, false);
  pub.freeze.assign(size.rails, false);
  pub.ceiling.assign(size.rails, 0);
  pub.cap.assign(size.cores, 0xff);
  return pub;
}

// V-F TABLE
void test_table() {
  const lm::model_size size;
  const lm::config cfg = reset_config(size);
  expect("need(8)", 120, lm::vf_need(cfg.vfseq, 0, 0, 8));
  expect("need(9)", 123, lm::vf_need(cfg.vfseq, 0, 0, 9));
  expect("need(225)", 213, lm::vf_need(cfg.vfseq, 0, 0, 225));
  expect("need(226) beyond the table", 255, lm::vf_need(cfg.vfseq, 0, 0, 226));
  expect("need(8) with offset 5", 125, lm::vf_need(cfg.vfseq, 0, 5, 8));
  expect("need(8) with offset -128 saturates", 0, lm::vf_need(cfg.vfseq, 0, -128, 8));
  expect("fmax(120)", 8, lm::vf_fmax(cfg.vfseq, 0, 0, 120));
  expect("fmax(122)", 8, lm::vf_fmax(cfg.vfseq, 0, 0, 122));
  expect("fmax(123)", 15, lm::vf_fmax(cfg.vfseq, 0, 0, 123));
  expect("fmax(119) below the table", 0, lm::vf_fmax(cfg.vfseq, 0, 0, 119));
  expect("fmax(124) with offset 5", 0, lm::vf_fmax(cfg.vfseq, 0, 5, 124));
  expect("fmax(255)", 225, lm::vf_fmax(cfg.vfseq, 0, 0, 255));

  // Adoption of a table whose top point is ratio 163 at code 213
  lm::config next = reset_config(size);
  for (int p = 0; p < 32; p++) next.vfseq.vf_ratio[0][p] = 8 + 5 * p;
  expect("new table, fmax(255)", 163, lm::vf_fmax(next.vfseq, 0, 0, 255));
  expect("no point reaches 225, need 255", 255, lm::vf_need(next.vfseq, 0, 0, 225));
  expect("no point reaches 225, not covered at 255", 0, lm::vf_covers(next.vfseq, 0, 0, 225, 255));
  expect("no point reaches 164, not covered at 255", 0, lm::vf_covers(next.vfseq, 0, 0, 164, 255));
  expect("163 covered at 255", 1, lm::vf_covers(next.vfseq, 0, 0, 163, 255));
  expect("163 covered at 213", 1, lm::vf_covers(next.vfseq, 0, 0, 163, 213));
  expect("163 not covered at 212", 0, lm::vf_covers(next.vfseq, 0, 0, 163, 212));
  expect("158 covered at 210", 1, lm::vf_covers(next.vfseq, 0, 0, 158, 210));
  expect("159 not covered at 210", 0, lm::vf_covers(next.vfseq, 0, 0, 159, 210));
  expect("163 with offset 42 covered at 255", 1, lm::vf_covers(next.vfseq, 0, 42, 163, 255));
  expect("163 with offset 43 saturates and is covered at 255", 1, lm::vf_covers(next.vfseq, 0, 43, 163, 255));
  expect("163 with offset 42 not covered at 254", 0, lm::vf_covers(next.vfseq, 0, 42, 163, 254));
}

// ALLOCATOR
void test_alloc() {
  lm::model_size size;
  size.cores = 4;
  size.rails = 1;
  const std::vector<uint32_t> full(4, 256);
  lm::alloc_pub pub = lm::alloc_model::fill(size, full, {0, 0, 0, 0}, {100, 100, 100, 100}, 200);
  expect("alloc level, equal weights", 50, pub.level);
  expect("alloc target, equal weights", 50, pub.target[2]);
  expect("alloc sum, equal weights", 200, pub.sum);
  expect("alloc feasible", 0, pub.infeasible);

  pub = lm::alloc_model::fill(size, full, {10, 10, 10, 10}, {100, 100, 100, 100}, 30);
  expect("alloc infeasible flag", 1, pub.infeasible);
  expect("alloc infeasible target is lo", 10, pub.target[0]);
  expect("alloc infeasible level", 0, pub.level);
  expect("alloc infeasible sum", 40, pub.sum);

  pub = lm::alloc_model::fill(size, full, {0, 0, 0, 0}, {100, 90, 80, 70}, 400);
  expect("alloc caps fit target", 90, pub.target[1]);
  expect("alloc caps fit level", 65535, pub.level);

  pub = lm::alloc_model::fill(size, {256, 128, 0, 256}, {0, 0, 0, 0}, {255, 255, 255, 255}, 100);
  expect("alloc weighted level", 40, pub.level);
  expect("alloc weighted target 0", 40, pub.target[0]);
  expect("alloc weighted target 1", 20, pub.target[1]);
  expect("alloc zero weight stays at lo", 0, pub.target[2]);
  expect("alloc weighted sum", 100, pub.sum);
}

// LEAKAGE
void test_leakage() {
  std::vector<uint32_t> table(64);
  for (int i = 0; i < 64; i++) table[i] = 16 * (i + 1);
  expect("leak corner", 16, lm::pmeter_model::leakage(table, 0, 0));
  expect("leak voltage point 1", 32, lm::pmeter_model::leakage(table, 32 * 16, 0));
  expect("leak half way in voltage", 24, lm::pmeter_model::leakage(table, 16 * 16, 0));
  expect("leak temperature point 1", 144, lm::pmeter_model::leakage(table, 0, 128 * 16));
  expect("leak top holds flat", 16 * 8, lm::pmeter_model::leakage(table, 0xfff, 0));
  // Half way in both: a0 = 24, a1 = 152, result 88
  expect("leak bilinear centre", 88, lm::pmeter_model::leakage(table, 16 * 16, 64 * 16));
}

// LIMIT LOOPS
void test_limit() {
  lm::model_size size;
  size.cores = 4;
  size.rails = 1;
  lm::config cfg = reset_config(size);
  cfg.ctrl.en_block = cfg.ctrl.en_limit = true;
  cfg.limit.therm_kp = 16;
  cfg.limit.therm_ki = 64;
  cfg.limit.aw_margin = 16;
  cfg.limit.pkg_max = 0xffff;
  cfg.limit.sust_limit = 100000;
  cfg.limit.burst_limit = 120000;
  cfg.limit.sust_shift = 10;
  cfg.limit.burst_shift = 5;
  cfg.limit.curr_limit.assign(1, 0x2000);
  for (int c = 0; c < 4; c++) {
    cfg.limit.temp_limit[c] = 300;
    cfg.limit.core_max[c] = 225;
    cfg.limit.request[c] = 225;
  }
  lm::limit_model limit;
  limit.reset(size, cfg);
  lm::pmeter_pub power;
  power.core_power.assign(4, 0);
  power.rail_power.assign(1, 0);
  power.pkg_power = 5000;
  power.rail_curr.assign(1, 0x1000);
  power.tel_stale.assign(1, false);
  power.gain.assign(1, 0x4000);
  lm::therm_pub therm;
  therm.temp.assign(4, 4096);
  therm.warn.assign(4, false);
  therm.high.assign(4, false);
  therm.crit.assign(4, false);
  therm.fault.assign(4, false);
  lm::alloc_pub alloc;
  alloc.target.assign(4, 0);
  alloc.sum = 0;

  // First pass: dm = 0, the tracking clamp pulls every loop to the margin
  limit.start_pass(cfg, false, power, therm, alloc, idle_alert(size));
  limit.publish(cfg);
  expect("thermal ceiling after the first pass", 16, limit.pub.therm_ceil[0]);
  expect("sustained EWMA primed", 5000, limit.pub.sust_ewma);
  expect("burst budget at the package margin", 64, limit.pub.burst_budget);
  expect("budget", 64, limit.pub.budget);
  expect("cap", 16, limit.pub.cap[0]);

  // Second pass, targets at 20: the integral adds 64 x 704 to 16.0, which
  // stays inside 20 +- 16, so the ceiling reads 16
  alloc.target.assign(4, 20);
  alloc.sum = 80;
  limit.start_pass(cfg, false, power, therm, alloc, idle_alert(size));
  limit.publish(cfg);
  expect("thermal ceiling integrates", 16, limit.pub.therm_ceil[0]);

  // Targets at 40 pull the state up to the lower edge of the window, 24
  alloc.target.assign(4, 40);
  alloc.sum = 160;
  limit.start_pass(cfg, false, power, therm, alloc, idle_alert(size));
  limit.publish(cfg);
  expect("thermal ceiling held one margin below the target", 24, limit.pub.therm_ceil[0]);

  // Disabled pass returns the reset states
  cfg.ctrl.en_limit = false;
  limit.start_pass(cfg, false, power, therm, alloc, idle_alert(size));
  limit.publish(cfg);
  expect("disabled budget is pkg_max", 0xffff, limit.pub.budget);
  expect("disabled cap", 225, limit.pub.cap[1]);
}

// CURRENT LOOP
// kp 0 and ki 4096 move the ceiling by e / 16 codes per pass, and a margin of
// 255 around targets of 128 leaves the tracking clamp open.
struct current_loop_setup {
  lm::model_size size;
  lm::config cfg;
  lm::limit_model limit;
  lm::pmeter_pub power;
  lm::therm_pub therm;
  lm::alloc_pub alloc;

  current_loop_setup() {
    size.cores = 4;
    size.rails = 1;
    cfg = reset_config(size);
    cfg.ctrl.en_block = cfg.ctrl.en_limit = true;
    cfg.limit.aw_margin = 255;
    cfg.limit.pkg_max = 0xffff;
    cfg.limit.sust_limit = 100000;
    cfg.limit.burst_limit = 100000;
    cfg.limit.curr_limit.assign(1, 6400);
    cfg.limit.curr_kp = 0;
    cfg.limit.curr_ki = 4096;
    for (int c = 0; c < 4; c++) {
      cfg.limit.temp_limit[c] = 1023;
      cfg.limit.core_max[c] = 255;
      cfg.limit.request[c] = 255;
    }
    power.core_power.assign(4, 0);
    power.rail_power.assign(1, 0);
    power.pkg_power = 5000;
    power.tel_stale.assign(1, false);
    power.gain.assign(1, 0x4000);
    therm.temp.assign(4, 4096);
    therm.warn.assign(4, false);
    therm.high.assign(4, false);
    therm.crit.assign(4, false);
    therm.fault.assign(4, false);
    alloc.target.assign(4, 128);
    alloc.sum = 512;
  }

  // Resets the loop model with the configuration as the test left it
  void start() { limit.reset(size, cfg); }
};

void test_current_loop() {
  current_loop_setup setup;
  setup.start();
  lm::model_size& size = setup.size;
  lm::config& cfg = setup.cfg;
  lm::limit_model& limit = setup.limit;
  lm::pmeter_pub& power = setup.power;
  lm::therm_pub& therm = setup.therm;
  lm::alloc_pub& alloc = setup.alloc;

  // Dead band 100 below the limit and 50 above, settle margin 25, rise bound 800
  struct Pass {
    const char* what;
    uint32_t sample;
    uint32_t ceiling;
  };
  const Pass passes[] = {
      {"first pass at the limit", 6400, 255},
      {"jump, first sample", 6700, 255},
      {"jump, second sample", 6700, 255},
      {"third sample above the band: 255 - 300 / 16", 6700, 236},
      {"above the band", 6700, 217},
      {"above the band again", 6700, 198},
      {"chasing inside the band: 198.75 - 30 / 16", 6430, 196},
      {"inside the settle margin", 6410, 196},
      {"inside the band, older sample lower", 6430, 196},
      {"inside the band, older sample lower again", 6430, 196},
      {"inside the band, not chasing", 6430, 196},
      {"on the upper edge, older samples lower", 6450, 196},
      {"on the upper edge, older sample lower", 6450, 196},
      {"on the upper edge: 196.875 - 50 / 16", 6450, 193},
      {"below the band: 193.75 + 110 / 16", 6290, 200},
      {"inside the band, older samples lower", 6360, 207},
      {"inside the band, older sample lower", 6360, 214},
      {"inside the band below the limit, no chase upward", 6360, 214},
      {"inside the band above the limit, older samples lower", 6430, 214},
      {"inside the band above the limit, older sample lower", 6430, 214},
      {"inside the band above the limit, not chasing", 6430, 214},
  };
  for (const Pass& pass : passes) {
    power.rail_curr.assign(1, pass.sample);
    limit.start_pass(cfg, false, power, therm, alloc, idle_alert(size));
    limit.publish(cfg);
    expect(pass.what, pass.ceiling, limit.pub.rail_ceil[0]);
  }
}

// THERMAL FILTER
void test_therm() {
  lm::model_size size;
  size.cores = 4;
  size.rails = 1;
  lm::config cfg = reset_config(size);
  cfg.ctrl.en_block = cfg.ctrl.en_therm = true;
  cfg.therm.filt_shift = 2;
  cfg.therm.warn_set = 680;
  cfg.therm.warn_clr = 660;
  cfg.therm.high_set = 740;
  cfg.therm.high_clr = 720;
  cfg.therm.crit_set = 840;
  cfg.therm.crit_clr = 800;
  cfg.therm.range_lo = 8;
  cfg.therm.range_hi = 1000;
  lm::therm_model therm;
  therm.reset(size);
  therm.start_pass(cfg, {400, 400, 700, 1010});
  therm.publish();
  expect("first sample initializes", 6400, therm.pub.temp[0]);
  expect("warn set at once", 1, therm.pub.warn[2]);
  therm.start_pass(cfg, {404, 400, 600, 1010});
  therm.publish();
  expect("filter step rounds half up", 6416, therm.pub.temp[0]);
  // 11200 + floor((9600 - 11200 + 2) / 4) = 10800 = 675 x 16, inside the hysteresis
  expect("filter toward a lower code", 10800, therm.pub.temp[2]);
  expect("warn held in the hysteresis band", 1, therm.pub.warn[2]);
}

// A step from near zero to near full scale, and the whole range of f, x and
// filt_shift against floor((d + r) / 2^s) taken by integer division
void test_therm_filter() {
  expect("step 48 to 16368 at shift 7", 176, lm::therm_model::filter_step(48, 16368, 7));
  expect("step 16 to 16368 at shift 6", 272, lm::therm_model::filter_step(16, 16368, 6));
  expect("step 0 to 16368 at shift 5", 512, lm::therm_model::filter_step(0, 16368, 5));
  expect("step 16368 to 0 at shift 7", 16240, lm::therm_model::filter_step(16368, 0, 7));
  expect("step 48 to 16368 at shift 0", 16368, lm::therm_model::filter_step(48, 16368, 0));
  expect("step 16367 to 16368 at shift 1", 16368, lm::therm_model::filter_step(16367, 16368, 1));

  for (uint32_t shift = 0; shift <= 7; shift++) {
    const int64_t den = int64_t(1) << shift;
    const int64_t round = shift > 0 ? den / 2 : 0;
    long long wrong = 0, outside = 0;
    for (int64_t filt = 0; filt <= 1023 * 16; filt++) {
      for (int64_t code = 0; code <= 1023; code++) {
        const int64_t x = code * 16;
        const int64_t num = x - filt + round;
        int64_t quot = num / den;
        if (num % den != 0 && num < 0) quot--;
        const int64_t seen = lm::therm_model::filter_step(filt, x, shift);
        if (seen != filt + quot) wrong++;
        if (seen < std::min(filt, x) || seen > std::max(filt, x)) outside++;
      }
    }
    expect("filter steps off the rule at shift " + std::to_string(shift), 0, wrong);
    expect("filter steps outside [f, x] at shift " + std::to_string(shift), 0, outside);
  }

  // The sequence of a core enabled at code 3, then given 1023
  lm::model_size size;
  size.cores = 4;
  size.rails = 1;
  lm::config cfg = reset_config(size);
  cfg.ctrl.en_block = cfg.ctrl.en_therm = true;
  cfg.therm.filt_shift = 7;
  cfg.therm.range_lo = 0;
  cfg.therm.range_hi = 1023;
  lm::therm_model therm;
  therm.reset(size);
  therm.start_pass(cfg, {3, 1, 0, 1023});
  therm.publish();
  expect("code 3 initializes f to 48", 48, therm.pub.temp[0]);
  therm.start_pass(cfg, {1023, 1023, 1023, 0});
  therm.publish();
  expect("pass from 48 to code 1023 at shift 7", 176, therm.pub.temp[0]);
  expect("pass from 16 to code 1023 at shift 7", 144, therm.pub.temp[1]);
  expect("pass from 16368 to code 0 at shift 7", 16240, therm.pub.temp[3]);
}

// FAST PATH
// One rail of four sensors, sensor 0 is driven through level 1 and level 2.
void test_fast() {
  lm::model_size size;
  size.cores = 4;
  size.rails = 1;
  size.sensor_w = 8;
  lm::config cfg = reset_config(size);
  cfg.ctrl.en_block = cfg.ctrl.en_droop = true;
  cfg.snsif.vote = 2;
  cfg.snsif.base_shift = 4;
  cfg.snsif.warmup = 0;
  cfg.snsif.range_lo = 0;
  cfg.snsif.range_hi = 255;
  cfg.snsif.range_limit = 16;
  cfg.snsif.stuck_window = 0;
  cfg.snsif.margin_set[0] = 8;
  cfg.snsif.margin_set[1] = 4;
  cfg.snsif.margin_rel[0] = 10;
  cfg.snsif.margin_rel[1] = 6;
  cfg.snsif.k_gain.assign(1, 0x100);
  cfg.snsif.ir_gain.assign(1, 0);
  cfg.droop.throttle_l1 = 2;
  cfg.droop.throttle_l2 = 6;
  cfg.droop.stretch_hold = 3;
  cfg.droop.ramp_dwell = 2;

  lm::fast_model fast;
  fast.reset(size);
  lm::port_in in(size);
  const std::vector<uint32_t> vmodel(1, 120 * 16), need(1, 100), curr(1, 0), level(4, 0);
  const std::vector<bool> clear(4, false);
  const std::vector<int> valid(1, 1);
  const std::vector<lm::rail_hold> free(1);
  in.sns_code.assign(4, 210);

  // Every sensor takes 90 as its baseline at its first visit (code 210 at
  // V = 120), so Tset = {198, 194} and Trel = {200, 196}.
  int cycle = 0;
  auto step = [&]() {
    fast.cycle(cfg, in, vmodel, need, need, curr, level, 1, valid, clear, free);
    cycle++;
  };
  // The warm-up is max(warmup, 2^(base_shift + 2)) = 64 updates of 24 cycles
  for (int i = 0; i < 40 + 64 * 24; i++) step();
  expect("baseline of sensor 3", 90 * 256, fast.snsif.baseline[3]);
  expect("sensor 3 warm", 1, fast.snsif.warm[3]);
  expect("reset protection ended", 0, fast.prot);
  expect("stretch idle", 0, fast.stretch_q[0]);
  expect("throttle idle", 0, fast.throttle_q[0]);

  // Code 197 on sensor 0 at the port in cycle A: level 1 on core 0 only,
  // because a single sensor does not reach the vote of 2. After a step the
  // expected outputs are those of the next cycle.
  in.sns_code[0] = 197;
  step();                    // A, port
  in.sns_code[0] = 210;
  step();                    // B, input flop
  step();                    // C, flags
  expect("no throttle two cycles after the input flop", 0, fast.throttle_q[0]);
  step();                    // D, droop state
  expect("throttle three cycles after the input flop", 2, fast.throttle_q[0]);
  expect("no stretch at level 1", 0, fast.stretch_q[0]);
  expect("other cores untouched by one sensor", 0, fast.throttle_q[1]);
  step();
  expect("ramp holds during the dwell", 2, fast.throttle_q[0]);
  step();
  expect("ramp first step", 1, fast.throttle_q[0]);
  step();
  expect("ramp dwell", 1, fast.throttle_q[0]);
  step();
  expect("ramp second step", 0, fast.throttle_q[0]);
  expect("level-1 events counted once", 1, fast.droop.l1_events[0]);

  // Level 2 on sensors 0 and 1 together reaches every core through the vote
  in.sns_code[0] = 190;
  in.sns_code[1] = 190;
  step();                    // A
  in.sns_code[0] = 210;
  in.sns_code[1] = 210;
  step();                    // B
  step();                    // C
  expect("stretch two cycles after the input flop on a voted core", 1, fast.stretch_q[3]);
  step();                    // D
  expect("throttle_l2 three cycles after the input flop", 6, fast.throttle_q[3]);
  expect("stretch held", 1, fast.stretch_q[3]);
  step();
  expect("stretch held to stretch_hold", 1, fast.stretch_q[3]);
  step();
  expect("stretch ends after stretch_hold cycles", 0, fast.stretch_q[3]);
  expect("level-2 events counted once", 1, fast.droop.l2_events[0]);
  expect("stretch cycles counted", 3, fast.droop.stretch_cycles[0]);
}

// SENSOR WARM-UP
// One rail of four sensors with every code in range and no stuck check
lm::config warmup_config(const lm::model_size& size, uint32_t base_shift, uint32_t warmup) {
  lm::config cfg = reset_config(size);
  cfg.ctrl.en_block = cfg.ctrl.en_droop = true;
  cfg.snsif.vote = 2;
  cfg.snsif.base_shift = base_shift;
  cfg.snsif.warmup = warmup;
  cfg.snsif.range_lo = 0;
  cfg.snsif.range_hi = 255;
  cfg.snsif.range_limit = 16;
  cfg.snsif.stuck_window = 0;
  cfg.snsif.k_gain.assign(1, 0x100);
  cfg.snsif.ir_gain.assign(1, 0);
  return cfg;
}

// Inputs of that rail: every code at 210, Vmodel 120, need 100
struct WarmupRail {
  lm::port_in in;
  const std::vector<uint32_t> vmodel = std::vector<uint32_t>(1, 120 * 16);
  const std::vector<uint32_t> need = std::vector<uint32_t>(1, 100);
  const std::vector<uint32_t> curr = std::vector<uint32_t>(1, 0);
  const std::vector<uint32_t> level = std::vector<uint32_t>(4, 0);
  const std::vector<bool> clear = std::vector<bool>(4, false);
  const std::vector<int> valid = std::vector<int>(1, 1);
  explicit WarmupRail(const lm::model_size& size) : in(size) { in.sns_code.assign(4, 210); }
  void cycle(lm::fast_model& fast, const lm::config& cfg, const std::vector<lm::rail_hold>& hold) {
    fast.cycle(cfg, in, vmodel, need, need, curr, level, 1, valid, clear, hold);
  }
};

// Cycles from the visit of sensor 0 that takes its baseline to the one that
// ends its warm-up, at one visit every 24 cycles on a rail of four sensors.
// At a constant shift the warm-up counts max(warmup, 2^(base_shift + 2)) updates.
void test_fast_warmup() {
  lm::model_size size;
  size.cores = 4;
  size.rails = 1;
  size.sensor_w = 8;
  struct Case {
    uint32_t warmup, base_shift;
    long long cycles;
    const char* name;
  };
  const Case cases[] = {
      {0, 4, 64 * 24, "warmup 0 at base_shift 4 counts 64 updates"},
      {4, 5, 128 * 24, "warmup 4 at base_shift 5 counts 128 updates"},
      {100, 4, 100 * 24, "warmup 100 at base_shift 4 counts 100 updates"},
      {0, 0, 4 * 24, "warmup 0 at base_shift 0 counts 4 updates"},
      {65, 4, 65 * 24, "warmup 65 at base_shift 4 counts 65 updates"},
  };
  for (const Case& test : cases) {
    lm::config cfg = warmup_config(size, test.base_shift, test.warmup);
    lm::fast_model fast;
    fast.reset(size);
    WarmupRail rail(size);
    const std::vector<lm::rail_hold> free(1);
    long long baseline_at = -1, warm_at = -1;
    for (long long cycle = 0; cycle < 4000 && warm_at < 0; cycle++) {
      rail.cycle(fast, cfg, free);
      if (baseline_at < 0 && fast.snsif.baseline[0] != 0) baseline_at = cycle;
      if (fast.snsif.warm[0]) warm_at = cycle;
    }
    expect(std::string(test.name) + ", baseline taken", 1, baseline_at >= 0);
    expect(test.name, test.cycles, warm_at - baseline_at);
  }
}

// SHIFT CHANGES IN THE WARM-UP
// The rail of test_fast_warmup with base_shift, warmup and the hold of the
// rail set per visit of sensor 0. Visit 0 takes the baseline and loads
// W = max(warmup, 2^(n+2)), and a later update at a shift other than N takes
// C = max(W, 2^(n+2)) before it counts. Each case gives the visit whose
// write turns the sensor ACTIVE, worked by hand from that rule.
void test_fast_warmup_shift() {
  lm::model_size size;
  size.cores = 4;
  size.rails = 1;
  size.sensor_w = 8;
  struct Step {
    int visit;                  // from this visit on
    uint32_t base_shift, warmup;
    int track_held;             // 1 frozen, 2 undecided
  };
  struct Case {
    std::vector<Step> steps;
    long long visits;
    bool undecided;             // the state is undecided at some visit
    const char* name;
  };
  const Case cases[] = {
      // W = 247 at update 10, C = 1024
      {{{0, 6, 0, 0}, {10, 8, 0, 0}}, 9 + 1024, false, "raise 6 to 8 at update 10 counts 1024 at shift 8"},
      // W = 1991 at update 10 is above 1024
      {{{0, 6, 2000, 0}, {10, 8, 2000, 0}}, 2000, false, "raise 6 to 8 under warmup 2000 keeps the count"},
      // W = 1015 at update 10 is above 256
      {{{0, 8, 0, 0}, {10, 6, 0, 0}}, 1024, false, "lower 8 to 6 at update 10 keeps the count"},
      // W = 125 at update 900, C = 256
      {{{0, 8, 0, 0}, {900, 6, 0, 0}}, 899 + 256, false, "lower 8 to 6 at update 900 counts 256 at shift 6"},
      // W = 134 at update 900 after the raise, C = 512
      {{{0, 6, 0, 0}, {10, 8, 0, 0}, {900, 7, 0, 0}}, 899 + 512, false,
       "raise 6 to 8 then lower to 7 at update 900 counts 512 at shift 7"},
      // The count loaded at admission is not raised to a later warmup
      {{{0, 6, 0, 0}, {10, 6, 2000, 0}}, 256, false, "warmup raised at update 10 leaves the count"},
      {{{0, 6, 0, 0}, {10, 8, 2000, 0}}, 9 + 1024, false, "warmup raised with the shift takes only the floor"},
      // Visits 10 to 14 frozen, update 10 is visit 15
      {{{0, 6, 0, 0}, {10, 6, 0, 1}, {12, 8, 0, 1}, {15, 8, 0, 0}}, 15 + 1023, false,
       "raise while frozen applies at the next update"},
      {{{0, 6, 0, 0}, {10, 8, 0, 1}, {15, 6, 0, 0}}, 5 + 256, false, "raise and lower while frozen leaves N"},
      // Updated at visit 10 the sensor turns ACTIVE at visit 1033, if not at
      // visit 1034, so the model is sure only from 1034
      {{{0, 6, 0, 0}, {10, 8, 0, 2}, {11, 8, 0, 0}}, 11 + 1023, true, "raise in an undecided freeze"},
  };
  for (const Case& test : cases) {
    lm::config cfg = warmup_config(size, test.steps[0].base_shift, test.steps[0].warmup);
    lm::fast_model fast;
    fast.reset(size);
    WarmupRail rail(size);
    std::vector<lm::rail_hold> hold(1);

    // Visit k samples 24k - 6 cycles after the write of visit 0, and its
    // step is applied 6 cycles ahead of that so the hold has registered.
    long long baseline_at = -1, warm_at = -1;
    bool undecided = false;
    const long long limit = 24 * (test.visits + 50);
    for (long long cycle = 0; cycle < limit && warm_at < 0; cycle++) {
      const long long since = cycle - baseline_at + 12;
      if (baseline_at >= 0 && since > 12 && since % 24 == 0) {
        const long long visit = since / 24;
        for (const Step& step : test.steps) {
          if (step.visit != visit) continue;
          cfg.snsif.base_shift = step.base_shift;
          cfg.snsif.warmup = step.warmup;
          hold[0] = lm::rail_hold{step.track_held, 0};
        }
      }
      rail.cycle(fast, cfg, hold);
      if (baseline_at < 0 && fast.snsif.baseline[0] != 0) baseline_at = cycle;
      if (baseline_at >= 0 && !fast.state_known[0]) undecided = true;
      if (fast.snsif.warm[0]) warm_at = cycle;
    }
    expect(std::string(test.name) + ", baseline taken", 1, baseline_at >= 0);
    expect(test.name, test.visits * 24, warm_at - baseline_at);
    expect(std::string(test.name) + ", state undecided", test.undecided, undecided);
  }
}

// LEVEL 1 ON VNET
// The rail of test_fast with level 1 on Vnet, assert 3 codes and release 1
// code below the quiet code, and W = 5. Baselines 90, KV = 120 x 256, so
// Tset[0] = 207, Trel[0] = 209, and level 2 stays at Tset = 194, Trel = 196.
void test_fast_vnet() {
  lm::model_size size;
  size.cores = 4;
  size.rails = 1;
  size.sensor_w = 8;
  lm::config cfg = reset_config(size);
  cfg.ctrl.en_block = cfg.ctrl.en_droop = true;
  cfg.snsif.vote = 2;
  cfg.snsif.base_shift = 4;
  cfg.snsif.range_lo = 0;
  cfg.snsif.range_hi = 255;
  cfg.snsif.range_limit = 16;
  cfg.snsif.freeze_max = 20;
  cfg.snsif.margin_set[0] = -3;
  cfg.snsif.margin_rel[0] = -1;
  cfg.snsif.margin_set[1] = 4;
  cfg.snsif.margin_rel[1] = 6;
  cfg.snsif.l1_ref = 1;
  cfg.snsif.l1_window = 5;
  cfg.snsif.k_gain.assign(1, 0x100);
  cfg.snsif.ir_gain.assign(1, 0);
  cfg.droop.throttle_l1 = 2;
  cfg.droop.throttle_l2 = 6;
  cfg.droop.stretch_hold = 1;
  cfg.droop.ramp_dwell = 2;

  lm::fast_model fast;
  fast.reset(size);
  lm::port_in in(size);
  const std::vector<uint32_t> vmodel(1, 120 * 16), need(1, 100), curr(1, 0), level(4, 0);
  const std::vector<bool> clear(4, false);
  const std::vector<int> valid(1, 1);
  std::vector<lm::rail_hold> hold(1);
  in.sns_code.assign(4, 210);
  int timeouts = 0, full = 0;
  auto step = [&]() {
    fast.cycle(cfg, in, vmodel, need, need, curr, level, 1, valid, clear, hold);
    timeouts += fast.agb_timeout_q[0];
    full += fast.throttle_q[0] == 2;
  };
  auto run = [&](int cycles) {
    for (int i = 0; i < cycles; i++) step();
  };
  // The warm-up of 2^(base_shift + 2) = 64 updates of 24 cycles
  run(40 + 64 * 24);
  expect("Vnet: baseline of sensor 0", 90 * 256, fast.snsif.baseline[0]);
  expect("Vnet: quiet code raises nothing", 0, fast.throttle_q[0]);

  // One sensor held 1 code inside its level-1 assert for 30 cycles: level 1
  // throttles its core for the W cycles of the window and one dwell, then
  // the mask releases it although the code stays low
  full = 0;
  in.sns_code[0] = 206;
  run(4);
  expect("Vnet: level 1 asserts 3 codes below the quiet code", 2, fast.throttle_q[0]);
  run(26);
  expect("Vnet: throttle at level 1 for W cycles and one dwell", 6, full);
  expect("Vnet: masked flag raises no throttle", 0, fast.throttle_q[0]);
  expect("Vnet: one level-1 event", 1, fast.droop.l1_events[0]);

  // Back at the quiet code the run ends, and the next dip is a new window.
  // A visit in the first dip took a quarter code of it into the baseline
  // (base_shift 4), so Tset[0] is now 206 and the dip goes to 205.
  in.sns_code[0] = 210;
  run(3);
  in.sns_code[0] = 205;
  run(4);
  expect("Vnet: a new dip after the release asserts again", 2, fast.throttle_q[0]);
  run(26);
  expect("Vnet: second level-1 event", 2, fast.droop.l1_events[0]);

  // The same code with level 1 on need sits far above need + margin
  in.sns_code[0] = 210;
  run(3);
  cfg.snsif.l1_ref = 0;
  run(30);
  in.sns_code[0] = 206;
  run(10);
  expect("need: the code of a Vnet assert raises nothing", 0, fast.throttle_q[0]);
  cfg.snsif.l1_ref = 1;
  in.sns_code[0] = 210;
  run(30);

  // A held rail masks level 1 on Vnet at once, and level 2 still acts
  hold[0] = lm::rail_hold{1, 1};
  run(2);
  full = 0;
  in.sns_code[0] = 206;
  run(10);
  expect("Vnet: a held rail masks level 1", 0, full);
  in.sns_code[0] = 190;
  run(4);
  expect("Vnet: level 2 on a held rail", 6, fast.throttle_q[0]);
  in.sns_code[0] = 210;
  run(20);

  // A held rail is frozen: two visits of sensor 3 at code 200 leave its
  // baseline, and the first visit after the hold moves it
  const int32_t before = fast.snsif.baseline[3];
  in.sns_code[3] = 200;
  run(60);
  expect("Vnet: a held rail keeps its baselines", before, fast.snsif.baseline[3]);
  hold[0] = lm::rail_hold{};
  run(30);
  expect("Vnet: tracking resumes after the hold", 1, fast.snsif.baseline[3] < before);
  in.sns_code[3] = 210;
  run(200);

  // A request open within its ramp freezes the rail and leaves level 1 on
  // Vnet unmasked: sensor 3 asserts level 1 at code 200, and two visits
  // there leave its baseline
  const int32_t ramp_before = fast.snsif.baseline[3];
  hold[0] = lm::rail_hold{1, 0};
  run(2);
  in.sns_code[3] = 200;
  run(4);
  expect("Vnet: level 1 during an open request", 2, fast.throttle_q[3]);
  run(56);
  expect("Vnet: an open request keeps the baselines", ramp_before, fast.snsif.baseline[3]);
  hold[0] = lm::rail_hold{};
  run(30);
  expect("Vnet: tracking resumes at the acknowledge", 1, fast.snsif.baseline[3] < ramp_before);
  in.sns_code[3] = 210;
  run(200);

  // The whole rail in level-1 droop on Vnet: no need-level droop for the
  // guardband and no freeze timeout, however long it lasts
  timeouts = 0;
  bool need_droop = false, rail_droop = false;
  in.sns_code.assign(4, 206);
  for (int i = 0; i < 60; i++) {
    step();
    need_droop = need_droop || fast.agb_need_droop_q[0];
    rail_droop = rail_droop || fast.rail_droop_q[0];
  }
  expect("Vnet: rail level-1 droop seen", 1, rail_droop);
  expect("Vnet: level 1 is not droop at a level on need", 0, need_droop);
  expect("Vnet: no freeze timeout from level 1 on Vnet", 0, timeouts);
  expect("Vnet: rail droop masked after W", 0, fast.rail_droop_q[0]);

  // Level 2 held on the whole rail past freeze_max: one timeout pulse
  in.sns_code.assign(4, 190);
  for (int i = 0; i < 60; i++) {
    step();
    need_droop = need_droop || fast.agb_need_droop_q[0];
  }
  expect("level 2 is droop at a level on need", 1, need_droop);
  expect("one freeze timeout from level 2", 1, timeouts);

  // Level 1 on Vnet freezes tracking for at most W cycles: with W = 100 a
  // rail-wide sag keeps the baselines through the visits of its first 90
  // cycles, and the visits after the mask track it
  in.sns_code.assign(4, 210);
  run(2400);
  cfg.snsif.l1_window = 100;
  const int32_t quiet = fast.snsif.baseline[1];
  in.sns_code.assign(4, 204);
  run(90);
  expect("Vnet: baselines frozen inside W", quiet, fast.snsif.baseline[1]);
  expect("Vnet: rail in level-1 droop inside W", 1, fast.rail_droop_q[0]);
  run(110);
  expect("Vnet: rail droop masked after W", 0, fast.rail_droop_q[0]);
  expect("Vnet: tracking resumes after W", 1, fast.snsif.baseline[1] < quiet);
}

// WAKE SCHEDULER
// One rail of four cores (eight requesters), capacity 20, refill 4, costs 8
// and 16, so the bucket is full five cycles after reset.
// OWN DROP
// Estimates worked by hand from the Fast path document, and the pass that
// writes them after a fresh publish
void test_own_drop() {
  using lm::fast_model;
  // 180 codes reads entry 45, Q = 1440, X = 351
  expect("own estimate at 1000 nJ and 180 codes", 2, fast_model::own_estimate(1000, 180 * 16, 328));
  // Below 64 codes every voltage reads entry 16, Q = 3972
  expect("own estimate saturates", 255, fast_model::own_estimate(0xffffff, 0, 4095));
  expect("own estimate of zero power", 0, fast_model::own_estimate(0, 180 * 16, 4095));
  expect("own estimate at the top entry", 25, fast_model::own_estimate(20000, 4095, 328));
  expect("entry 15 reads entry 16", fast_model::own_estimate(4096, 1024, 4095),
         fast_model::own_estimate(4096, 1023, 4095));
  expect("own estimate at entry 17", 234, fast_model::own_estimate(4096, 1088, 4095));
  // X = 16 at the top entry, so X x H of 32768 rounds up and 32752 down
  expect("own estimate rounds half up", 1, fast_model::own_estimate(64, 4095, 2048));
  expect("own estimate below the half", 0, fast_model::own_estimate(64, 4095, 2047));
  expect("zero gain", 0, fast_model::own_estimate(20000, 4095, 0));

  lm::model_size size;
  size.cores = 4;
  size.rails = 1;
  size.sensor_w = 8;
  lm::config cfg = reset_config(size);
  cfg.ctrl.en_block = cfg.ctrl.en_pmeter = true;
  cfg.snsif.own_gain.assign(1, 328);
  cfg.snsif.own_worst.assign(1, 0x20);
  lm::fast_model fast;
  fast.reset(size);
  lm::port_in in(size);
  const std::vector<uint32_t> vmodel(1, 180 * 16), need(1, 100), curr(1, 0), level(4, 0);
  const std::vector<bool> clear(4, false);
  const std::vector<int> valid(1, 1);
  const std::vector<lm::rail_hold> free(1);
  const std::vector<uint32_t> vmean(1, 180 * 16);
  const std::vector<uint32_t> first = {1000, 2000, 20000, 40000}, second = {40000, 20000, 2000, 1000};
  int cycle = 0;
  auto step = [&](bool tick, const std::vector<uint32_t>& power) {
    fast.set_meter(tick, power, vmean);
    fast.cycle(cfg, in, vmodel, need, need, curr, level, 1, valid, clear, free);
    cycle++;
  };
  std::vector<uint32_t> expected_first(4), expected_second(4);
  for (int c = 0; c < 4; c++) {
    expected_first[c] = fast_model::own_estimate(first[c], vmean[0], 328);
    expected_second[c] = fast_model::own_estimate(second[c], vmean[0], 328);
  }
  expect("core 3 estimate at 40000 nJ", 70, expected_first[3]);

  // Worst case from reset, core c written at the end of cycle 4 + c
  expect("worst case from reset", 0x20, fast.own_drop(cfg, 0));
  step(true, first);
  for (int c = 0; c < 4; c++) {
    while (cycle < 5 + c) {
      expect("core " + std::to_string(c) + " worst case before its write", 0x20, fast.own_drop(cfg, c));
      step(false, first);
    }
    expect("core " + std::to_string(c) + " valid after its write", 1, fast.own_valid(c));
    expect("core " + std::to_string(c) + " estimate", expected_first[c], fast.own_drop(cfg, c));
  }

  // One cycle with the meter off drops every estimate until a fresh publish
  cfg.ctrl.en_pmeter = false;
  step(false, first);
  cfg.ctrl.en_pmeter = true;
  for (int n = 0; n < 20; n++) step(false, first);
  expect("worst case after the meter was off", 0x20, fast.own_drop(cfg, 2));
  expect("not valid after the meter was off", 0, fast.own_valid(2));

  // A publish with the meter off starts no pass
  cfg.ctrl.en_pmeter = false;
  step(true, first);
  cfg.ctrl.en_pmeter = true;
  for (int n = 0; n < 10; n++) step(false, first);
  expect("no pass from a publish with the meter off", 0, fast.own_valid(0));

  // A tick in cycle 6 of a pass stops it before core 2, and its fresh
  // publish writes every core again from core 0
  step(true, first);
  for (int n = 0; n < 5; n++) step(false, first);
  expect("core 1 written by the first pass", 1, fast.own_valid(1));
  expect("core 2 not yet written", 0, fast.own_valid(2));
  step(true, second);
  for (int n = 0; n < 4; n++) step(false, second);
  expect("core 2 skipped by the stopped pass", 0, fast.own_valid(2));
  expect("core 0 from the new pass", expected_second[0], fast.own_drop(cfg, 0));
  expect("core 1 keeps the first estimate", expected_first[1], fast.own_drop(cfg, 1));
  for (int n = 0; n < 3; n++) step(false, second);
  for (int c = 0; c < 4; c++) {
    expect("core " + std::to_string(c) + " from the new pass", expected_second[c], fast.own_drop(cfg, c));
  }

  // The worst case follows the configuration while a core is not valid
  cfg.ctrl.en_pmeter = false;
  step(false, second);
  cfg.snsif.own_worst.assign(1, 0x31);
  expect("worst case of the configuration", 0x31, fast.own_drop(cfg, 3));
}

void test_didt() {
  lm::model_size size;
  size.cores = 4;
  size.rails = 1;
  lm::config cfg = reset_config(size);
  cfg.ctrl.en_block = cfg.ctrl.en_didt = true;
  cfg.didt.capacity = 20;
  cfg.didt.refill = 4;
  cfg.didt.cost[0] = 8;
  cfg.didt.cost[1] = 16;
  cfg.didt.wait_bound = 100;

  lm::didt_model didt;
  didt.reset(size);
  lm::port_in in(size);
  const std::vector<bool> none(1, false);
  std::vector<bool> violation_clr(1, false), worst_clr(1, false);
  int cycle = 0;
  auto step = [&]() {
    didt.cycle(cfg, in, violation_clr, worst_clr);
    cycle++;
  };

  for (int i = 0; i < 10; i++) step();
  expect("bucket fills to capacity", 20, didt.stat.tokens[0]);

  // Port high in cycle 10, input flop in 11, decision in 12, grant in 13
  in.wake_req[0] = 1;
  step();
  step();
  expect("no grant one edge after the input flop", 0, didt.grant_q[0]);
  step();
  expect("grant two edges after the input flop", 1, didt.grant_q[0]);
  expect("tokens after a vector grant", 16, didt.stat.tokens[0]);
  expect("grant counted", 1, didt.stat.grants[0]);
  expect("wait of an immediate grant", 2, didt.stat.worst_wait[0]);

  // Three requesters enter together in cycle 15 and are served by index,
  // the cheap vector request never passing the matrix one ahead of it.
  step();
  in.wake_req[0] = 3;
  in.wake_req[1] = 2;
  in.wake_req[2] = 1;
  step();                                   // cycle 14, port
  step();                                   // 15, enter
  step();                                   // 16, decide requester 1
  expect("oldest matrix request granted first", 3, didt.grant_q[0]);
  expect("tokens after a matrix grant", 8, didt.stat.tokens[0]);
  step();                                   // 17, 8 tokens, no grant
  step();                                   // 18, 12 tokens, vector stays behind
  expect("younger vector request never passes", 0, didt.grant_q[2]);
  expect("matrix request waits for tokens", 0, didt.grant_q[1]);
  step();                                   // 19, decide requester 3
  expect("second matrix request granted", 2, didt.grant_q[1]);
  expect("tokens after the second matrix grant", 4, didt.stat.tokens[0]);
  step();                                   // 20
  in.wake_req[0] = 2;                       // vector of core 0 released at the port
  step();                                   // 21, decide requester 4
  expect("vector request granted last", 1, didt.grant_q[2]);
  expect("grant held while its request is high", 3, didt.grant_q[0]);
  expect("worst wait of the three", 7, didt.stat.worst_wait[0]);
  expect("grants counted", 4, didt.stat.grants[0]);
  step();                                   // 22, released request seen
  expect("grant falls one edge after the request falls", 2, didt.grant_q[0]);

  // A request withdrawn before its grant takes no token
  for (int i = 0; i < 10; i++) step();
  in.wake_req.assign(4, 0);
  for (int i = 0; i < 4; i++) step();
  expect("every grant released", 0, didt.grant_q[0] | didt.grant_q[1] | didt.grant_q[2]);
  cfg.didt.refill = 1;
  for (int i = 0; i < 30; i++) step();
  in.wake_req[3] = 3;                       // 16 + 16 with 20 tokens
  step();
  step();
  step();
  expect("first of two granted", 1, didt.grant_q[3]);
  const uint32_t tokens = didt.stat.tokens[0];
  in.wake_req[3] = 1;                       // matrix withdrawn while it waits
  for (int i = 0; i < 20; i++) step();
  expect("withdrawn request never granted", 1, didt.grant_q[3]);
  expect("withdrawn request took no token", std::min(20u, tokens + 20), didt.stat.tokens[0]);
  expect("grants after the withdrawal", 5, didt.stat.grants[0]);

  // Disabled: no grant, waiting keeps its order, no violation counted
  cfg.ctrl.en_didt = false;
  cfg.didt.wait_bound = 4;
  cfg.didt.cost[0] = 20;
  in.wake_req[1] = 1;
  in.wake_req[0] = 1;
  for (int i = 0; i < 30; i++) step();
  expect("no grant while disabled", 0, didt.grant_q[1] & 1);
  expect("no violation while disabled", 0, didt.stat.violation[0]);
  cfg.ctrl.en_didt = true;
  step();
  expect("oldest waiting request served at enable", 1, didt.grant_q[0] & 1);
  step();
  expect("younger one still waiting", 0, didt.grant_q[1] & 1);
  for (int i = 0; i < 8; i++) step();
  expect("a wait over the bound sets the violation", 1, didt.stat.violation[0]);
  violation_clr[0] = true;
  step();
  violation_clr[0] = false;
  expect("violation_clr clears the flag", 0, didt.stat.violation[0]);
  step();
  expect("a violation still present sets it again", 1, didt.stat.violation[0]);
  worst_clr[0] = true;
  step();
  worst_clr[0] = false;
  expect("worst_clr clears the worst wait", 0, didt.stat.worst_wait[0]);
  (void)none;
}

// ADAPTIVE GUARDBAND
// One rail, window of 2 intervals, step 2, hold 1, targets 2 and 5, fused
// range -20 to 10. The quiet gap is 0, so every start counts, until the burst
// checks at the end.
void test_agb() {
  lm::model_size size;
  size.cores = 4;
  size.rails = 1;
  lm::config cfg = reset_config(size);
  cfg.ctrl.en_block = cfg.ctrl.en_agb = true;
  cfg.agb.window = 2;
  cfg.agb.step = 2;
  cfg.agb.hold = 1;
  cfg.agb.low_target = 2;
  cfg.agb.high_target = 5;
  cfg.agb.quiet_gap = 0;
  cfg.agb.residency = 224;
  cfg.vfseq.guardband.assign(1, 12);
  lm::port_in in(size);
  in.fuse_agb_min.assign(1, -20);
  in.fuse_agb_max.assign(1, 10);

  lm::agb_model agb;
  agb.reset(size);
  agb.load_fuses(in);
  const std::vector<bool> yes(1, true), no(1, false);
  // One interval of 100 cycles with the given number of stretch starts
  auto interval = [&](int mitigations, bool stretch_all, bool blind) {
    for (int i = 0; i < 100; i++) {
      const bool pulse = i < mitigations;
      agb.cycle(cfg, pulse ? yes : no, stretch_all || pulse ? yes : no, no, no, no, yes, blind ? yes : no, no);
    }
    agb.tick(cfg, in);
  };

  expect("offset from reset is the fused maximum", 10, agb.offset[0]);
  interval(0, false, false);
  expect("interval in which reset ends counts as held", 1, agb.stat.frozen[0]);
  interval(0, false, false);
  expect("no step inside the window", 10, agb.offset[0]);
  expect("not frozen after a tick without hold", 0, agb.stat.frozen[0]);
  interval(0, false, false);
  expect("quiet window steps down", 8, agb.offset[0]);
  expect("steps down counted", 1, agb.stat.steps_down[0]);
  interval(1, false, false);
  interval(1, false, false);
  expect("count at the low target holds", 8, agb.offset[0]);
  expect("count of the window", 2, agb.stat.count[0]);
  interval(3, false, false);
  interval(3, false, false);
  expect("count over the high target steps up", 10, agb.offset[0]);
  expect("steps up counted", 1, agb.stat.steps_up[0]);
  interval(0, false, false);
  interval(0, false, false);
  expect("hold-down keeps a quiet window from stepping", 10, agb.offset[0]);
  interval(0, false, false);
  interval(0, false, false);
  expect("steps down after the hold-down", 8, agb.offset[0]);
  interval(0, true, false);
  interval(0, true, false);
  expect("stretching the whole window steps up", 10, agb.offset[0]);

  // Down to the floor: lo = max(-20, -3)
  cfg.vfseq.guardband.assign(1, 3);
  cfg.agb.hold = 0;
  for (int i = 0; i < 18; i++) interval(0, false, false);
  expect("offset stops at minus the guardband", -3, agb.offset[0]);
  expect("clamped steps counted once", 9, agb.stat.steps_down[0]);

  // A lowered guardband lifts the offset to the new lo, uncounted
  cfg.vfseq.guardband.assign(1, 1);
  interval(0, false, false);
  expect("offset raised to the new lo inside the window", -1, agb.offset[0]);
  expect("raise to lo not counted", 9, agb.stat.steps_down[0]);
  expect("raise to lo not counted as a step up", 2, agb.stat.steps_up[0]);

  // A blind cycle anywhere in the interval restores the fused maximum
  interval(0, false, true);
  expect("hold returns the fused maximum", 10, agb.offset[0]);
  expect("frozen after a hold", 1, agb.stat.frozen[0]);
  cfg.ctrl.en_agb = false;
  interval(0, false, false);
  expect("disabled unit frozen", 1, agb.stat.frozen[0]);

  // Bursts, residency and the freeze timeout, from the fused maximum
  cfg.ctrl.en_agb = true;
  cfg.vfseq.guardband.assign(1, 12);
  cfg.agb.quiet_gap = 16;
  interval(0, false, false);
  interval(0, false, false);
  expect("quiet window after the hold steps down", 8, agb.offset[0]);
  // Ten rings of 4 droop cycles and 6 quiet ones in each interval
  auto rings = [&]() {
    for (int i = 0; i < 100; i++) {
      const bool droop = i % 10 < 4;
      agb.cycle(cfg, i % 10 == 0 ? yes : no, droop ? yes : no, droop ? yes : no, droop ? yes : no, no, yes, no,
                no);
    }
    agb.tick(cfg, in);
  };
  rings();
  rings();
  expect("rings inside a quiet gap count once per window", 1, agb.stat.count[0]);
  expect("one counted burst is below the low target", 6, agb.offset[0]);
  // Droop in every cycle of a window but one
  for (int k = 0; k < 2; k++) {
    for (int i = 0; i < 100; i++) {
      const std::vector<bool>& droop = (k == 0 && i == 0) ? no : yes;
      agb.cycle(cfg, no, no, droop, droop, no, yes, no, no);
    }
    agb.tick(cfg, in);
  }
  expect("a window held in droop but for one cycle steps up", 8, agb.offset[0]);
  for (int i = 0; i < 6; i++) interval(0, false, false);
  expect("quiet windows step down again", 2, agb.offset[0]);
  // A freeze timeout in the first interval of a window
  for (int i = 0; i < 100; i++) {
    agb.cycle(cfg, no, no, i < 50 ? yes : no, i < 50 ? yes : no, i == 40 ? yes : no, yes, no, no);
  }
  agb.tick(cfg, in);
  expect("a freeze timeout in droop steps up at the next tick", 4, agb.offset[0]);

  // Droop at a level on Vnet alone is not residency, but it still keeps the
  // rate count disarmed. Hold-down 0, so a quiet window may step down.
  for (int k = 0; k < 2; k++) {
    for (int i = 0; i < 100; i++) agb.cycle(cfg, no, no, yes, no, no, yes, no, no);
    agb.tick(cfg, in);
  }
  expect("a window in Vnet droop alone does not step up", 2, agb.offset[0]);
  // Stretch starts 10 cycles apart inside Vnet droop count once
  for (int k = 0; k < 2; k++) {
    for (int i = 0; i < 100; i++) agb.cycle(cfg, i % 10 == 0 ? yes : no, no, yes, no, no, yes, no, no);
    agb.tick(cfg, in);
  }
  expect("starts inside Vnet droop count once a window", 1, agb.stat.count[0]);
}

// APPLY CHECKS OF THE NEW UNITS
void test_checks() {
  lm::model_size size;
  lm::regs_model regs;
  regs.reset(size);
  lm::config cfg = regs.decode(true);
  uint32_t index = 0;
  expect("reset configuration is legal", 0, regs.check_config(cfg, index));
  expect("reset wait bound at the default size", 80, regs.decode(false).didt.wait_bound);
  lm::model_size wide;
  wide.cores = 64;
  wide.rails = 1;
  expect("reset wait bound at 64 cores on one rail", 528, lm::regs_model::didt_bound_reset(wide));

  // Review case: 16 requesters, cost 10, capacity 10, refill 3, B - L = 54
  cfg.didt.cost[0] = cfg.didt.cost[1] = 10;
  cfg.didt.capacity = 10;
  cfg.didt.refill = 3;
  cfg.didt.wait_bound = 56;
  expect("review case rejected on capacity", LM_CHECK_DIDT_CAPACITY, regs.check_config(cfg, index));
  cfg.didt.capacity = 12;
  expect("review case legal with capacity 12", 0, regs.check_config(cfg, index));
  cfg.didt.wait_bound = 55;
  expect("one cycle less fails the rate", LM_CHECK_DIDT_RATE, regs.check_config(cfg, index));

  lm::config bad = cfg;
  bad.didt.wait_bound = 56;
  bad.didt.refill = 0;
  expect("refill 0", LM_CHECK_DIDT_REFILL, regs.check_config(bad, index));
  bad = cfg;
  bad.didt.wait_bound = 56;
  bad.didt.cost[1] = 0;
  expect("matrix cost 0", LM_CHECK_DIDT_COST, regs.check_config(bad, index));
  expect("cost index", 1, index);
  bad = cfg;
  bad.didt.wait_bound = 17;
  bad.didt.cost[0] = bad.didt.cost[1] = 1;
  bad.didt.capacity = 3;
  expect("B - L below the requesters", LM_CHECK_DIDT_BOUND, regs.check_config(bad, index));
  bad.didt.wait_bound = 1;
  expect("B below the latency", LM_CHECK_DIDT_BOUND, regs.check_config(bad, index));
  bad.didt.wait_bound = 18;
  expect("B - L equal to the requesters", 0, regs.check_config(bad, index));
  bad = cfg;
  bad.didt.wait_bound = 56;
  bad.agb.window = 0;
  expect("window 0", LM_CHECK_AGB_WINDOW, regs.check_config(bad, index));
  bad.agb.window = 1;
  bad.agb.low_target = 17;
  bad.agb.high_target = 16;
  expect("low above high", LM_CHECK_AGB_TARGET, regs.check_config(bad, index));
}


// SIGNED MARGINS AND THE LEVEL-1 CHECKS
// The examples of the Interface document (Apply checks)
void test_margin_checks() {
  lm::model_size size;
  lm::regs_model regs;
  regs.reset(size);
  lm::write_effect effect;
  uint32_t index = 0;
  expect("SNS_L1 write", 1, regs.write(LM_SNS_L1, 0xffff0003u, 0xf, effect, 100));
  uint32_t data = 0;
  regs.config_read(LM_SNS_L1, data);
  expect("SNS_L1 keeps ref and window only", 0xffff0001u, data);
  regs.write(LM_SNS_MARGIN, 0x06FF04FDu, 0xf, effect, 101);
  lm::config cfg = regs.decode(true);
  expect("margin_set[0] is signed", -3, cfg.snsif.margin_set[0]);
  expect("margin_rel[0] is signed", -1, cfg.snsif.margin_rel[0]);
  expect("margin_set[1]", 4, cfg.snsif.margin_set[1]);
  expect("l1_ref decoded", 1, cfg.snsif.l1_ref);
  expect("l1_window decoded", 0xffff, cfg.snsif.l1_window);
  expect("W above 255 rejected", LM_CHECK_SNS_L1_WINDOW, regs.check_config(cfg, index));
  cfg.snsif.l1_window = 255;
  expect("Vnet at -3 and -1 with W 255 legal", 0, regs.check_config(cfg, index));

  lm::config bad = cfg;
  bad.snsif.margin_rel[0] = 0;
  expect("Vnet release at 0 rejected", LM_CHECK_SNS_L1_VNET, regs.check_config(bad, index));
  bad.snsif.margin_rel[0] = -2;
  bad.snsif.margin_set[0] = -2;
  expect("Vnet assert equal to release rejected", LM_CHECK_SNS_L1_VNET, regs.check_config(bad, index));
  bad.snsif.margin_set[0] = -1;
  bad.snsif.margin_rel[0] = -3;
  expect("Vnet assert above release fails the release order first", LM_CHECK_SNS_MARGIN_REL,
         regs.check_config(bad, index));
  expect("release order index of level 1", 0, index);
  bad = cfg;
  bad.snsif.margin_set[0] = -100;
  bad.snsif.margin_rel[0] = -99;
  expect("Vnet margins below level 2 need no order", 0, regs.check_config(bad, index));
  bad.snsif.l1_ref = 0;
  expect("the same margins on need fail the order", LM_CHECK_SNS_MARGIN_ORDER, regs.check_config(bad, index));

  bad = cfg;
  bad.snsif.margin_set[1] = -1;
  bad.snsif.margin_rel[1] = -1;
  expect("level-2 assert below need", LM_CHECK_SNS_L2_MARGIN, regs.check_config(bad, index));
  expect("level-2 assert index", 0, index);
  bad.snsif.margin_set[1] = -2;
  bad.snsif.margin_rel[1] = -1;
  expect("level-2 release below need", LM_CHECK_SNS_L2_MARGIN, regs.check_config(bad, index));
  expect("level-2 margin check has no index", 0, index);
  bad.snsif.margin_set[1] = 0;
  bad.snsif.margin_rel[1] = -1;
  expect("level-2 release order checked first", LM_CHECK_SNS_MARGIN_REL, regs.check_config(bad, index));
  expect("level-2 release order index", 1, index);
  bad.snsif.margin_rel[1] = 0;
  expect("level 2 at need legal", 0, regs.check_config(bad, index));

  // Level 1 on need keeps the earlier checks
  bad = cfg;
  bad.snsif.l1_ref = 0;
  bad.snsif.margin_set[0] = 8;
  bad.snsif.margin_rel[0] = 10;
  expect("level 1 on need at 8 and 10 legal", 0, regs.check_config(bad, index));
  bad.snsif.margin_set[0] = 3;
  expect("level 1 on need below level 2", LM_CHECK_SNS_MARGIN_ORDER, regs.check_config(bad, index));
}

// V-F TABLE ADOPTION IN THE REGISTER FILE
void test_table_adoption() {
  lm::model_size size;
  lm::regs_model regs;
  regs.reset(size);
  lm::write_effect effect;
  uint32_t data = 0;
  const uint32_t raised = (122u << 8) | 8u;
  expect("reset: no rail pending", 0, regs.table_pending[1]);
  expect("table write accepted", 1, regs.write(LM_VF_TABLE(1, 0), raised, 0xf, effect, 10));
  expect("table write makes the rail dirty", 1, regs.table_dirty[1]);
  expect("other rails stay clean", 0, regs.table_dirty[0]);
  regs.config_read(LM_ACTIVE(LM_VF_TABLE(1, 0)), data);
  expect("active copy untouched by the write", LM_VF_TABLE_RESET(0), data);

  // A rejected apply leaves the flags
  regs.write(LM_INTERVAL, 100, 0xf, effect, 11);
  expect("illegal apply rejected", 0, regs.apply());
  expect("rejected apply keeps the rail dirty", 1, regs.table_dirty[1]);
  expect("rejected apply makes nothing pending", 0, regs.table_pending[1]);

  // A passing apply makes the dirty rail pending and applies the rest
  regs.write(LM_INTERVAL, 600, 0xf, effect, 12);
  expect("legal apply taken", 1, regs.apply());
  expect("dirty rail pending after the apply", 1, regs.table_pending[1]);
  expect("dirty flag cleared", 0, regs.table_dirty[1]);
  expect("interval applied", 600, regs.active.ctrl.interval_cycles);
  regs.config_read(LM_ACTIVE(LM_VF_TABLE(1, 0)), data);
  expect("active table is still the one in use", LM_VF_TABLE_RESET(0), data);
  expect("active record keeps the table in use", 120, regs.active.vfseq.vf_vcode[1][0]);

  // The shadow words of a pending rail are locked, the other rails are not
  expect("write to a pending rail's table refused", 0,
         regs.write(LM_VF_TABLE(1, 5), 0, 0xf, effect, 13, true));
  regs.config_read(LM_VF_TABLE(1, 5), data);
  expect("refused write changes nothing", LM_VF_TABLE_RESET(5), data);
  expect("refused write is not a shadow write", 12, regs.last_config_write);
  expect("write to another rail's table accepted", 1, regs.write(LM_VF_TABLE(2, 0), raised, 0xf, effect, 14));
  expect("a second apply leaves the pending rail pending", 1, regs.apply());
  expect("the other rail becomes pending", 1, regs.table_pending[2]);

  // Adoption copies the rail's shadow words and ends the pending state
  regs.adopt(1);
  expect("adoption clears pending", 0, regs.table_pending[1]);
  regs.config_read(LM_ACTIVE(LM_VF_TABLE(1, 0)), data);
  expect("active read-back shows the adopted table", raised, data);
  expect("active record takes the adopted table", 122, regs.active.vfseq.vf_vcode[1][0]);
  expect("rail 2 still pending", 1, regs.table_pending[2]);
  expect("write after the adoption accepted", 1, regs.write(LM_VF_TABLE(1, 5), 0x9999, 0xf, effect, 20));
  regs.adopt(1);
  regs.config_read(LM_ACTIVE(LM_VF_TABLE(1, 5)), data);
  expect("an adopt of a rail that is not pending copies nothing", LM_VF_TABLE_RESET(5), data);
  expect("the dirty rail stays dirty", 1, regs.table_dirty[1]);
  expect("table_rail of an active address", -1, regs.table_rail(LM_ACTIVE(LM_VF_TABLE(1, 0))));
  expect("table_rail of the last word", size.rails - 1, regs.table_rail(LM_VF_TABLE(size.rails - 1, 31)));
}


// REGULATOR ALERT REGISTERS
// Reset values, masks, LOCK and checks 30 to 33 of the Regulator alert
// document, in the order of the existing checks
void test_alert_regs() {
  lm::model_size size;
  lm::regs_model regs;
  regs.reset(size);
  lm::write_effect effect;
  uint32_t data = 0, index = 0;

  const uint32_t resets[][2] = {{lm::kAlertEnableAddr, 0xf},
                                {lm::kAlertResponseAddr, 0x00040401},
                                {lm::kAlertHoldAddr, 0x00000008},
                                {lm::kAlertTimeoutAddr, 0x001003E8}};
  for (const auto& reg : resets) {
    data = 0;
    expect("alert shadow reset " + std::to_string(reg[0]), 1, regs.config_read(reg[0], data));
    expect("alert shadow reset value " + std::to_string(reg[0]), reg[1], data);
    data = 0;
    expect("alert active reset " + std::to_string(reg[0]), 1, regs.config_read(LM_ACTIVE(reg[0]), data));
    expect("alert active reset value " + std::to_string(reg[0]), reg[1], data);
  }
  const lm::config reset = regs.decode(false);
  for (int r = 0; r < size.rails; r++) expect("alert enabled at reset, rail " + std::to_string(r), 1, reset.valert.enable[r]);
  expect("reset filter", 1, reset.valert.filter);
  expect("reset level", 4, reset.valert.level);
  expect("reset step", 4, reset.valert.step);
  expect("reset hold", 8, reset.valert.hold);
  expect("reset stuck timeout", 1000, reset.valert.stuck_timeout);
  expect("reset handoff timeout", 16, reset.valert.handoff_timeout);
  expect("reset alert configuration legal", 0, regs.check_config(reset, index));

  // Bits outside the fields read as zero
  regs.write(lm::kAlertEnableAddr, 0xffffffffu, 0xf, effect, 10);
  regs.config_read(lm::kAlertEnableAddr, data);
  expect("ALERT_ENABLE keeps one bit per rail", 0xf, data);
  regs.write(lm::kAlertResponseAddr, 0xffffffffu, 0xf, effect, 11);
  regs.config_read(lm::kAlertResponseAddr, data);
  expect("ALERT_RESPONSE keeps filter, level and step", 0x00ff070f, data);
  regs.write(lm::kAlertHoldAddr, 0xffffffffu, 0xf, effect, 12);
  regs.config_read(lm::kAlertHoldAddr, data);
  expect("ALERT_HOLD keeps hold", 0xff, data);
  regs.write(lm::kAlertTimeoutAddr, 0x00030001u, 0xf, effect, 13);
  regs.write(lm::kAlertEnableAddr, 0x5, 0xf, effect, 14);
  lm::config cfg = regs.decode(true);
  expect("enable of rail 0", 1, cfg.valert.enable[0]);
  expect("enable of rail 1", 0, cfg.valert.enable[1]);
  expect("filter 15 decoded", 15, cfg.valert.filter);
  expect("level decoded", 7, cfg.valert.level);
  expect("step decoded", 255, cfg.valert.step);
  expect("stuck timeout decoded", 1, cfg.valert.stuck_timeout);
  expect("handoff timeout decoded", 3, cfg.valert.handoff_timeout);
  expect("shadow only until an apply", 0xf, [&] {
    regs.config_read(LM_ACTIVE(lm::kAlertEnableAddr), data);
    return data;
  }());
  expect("a write to an active copy is not a shadow write", 0,
         regs.write(LM_ACTIVE(lm::kAlertEnableAddr), 0, 0xf, effect, 15));
  expect("partial strobe refused", 0, regs.write(lm::kAlertHoldAddr, 0, 0x3, effect, 16));

  // Checks 30 to 33, each on the reset configuration
  lm::config bad = reset;
  bad.valert.filter = 0;
  expect("filter 0", lm::kCheckAlertFilter, regs.check_config(bad, index));
  expect("filter check has no index", 0, index);
  bad.valert.filter = 9;
  expect("filter 9", lm::kCheckAlertFilter, regs.check_config(bad, index));
  bad.valert.filter = 8;
  expect("filter 8 legal", 0, regs.check_config(bad, index));
  bad = reset;
  bad.valert.hold = 3;
  expect("hold 3, below the telemetry lag", lm::kCheckAlertHold, regs.check_config(bad, index));
  bad.valert.hold = 4;
  expect("hold 4 legal", 0, regs.check_config(bad, index));
  bad = reset;
  bad.valert.stuck_timeout = 0;
  expect("stuck timeout 0", lm::kCheckAlertStuck, regs.check_config(bad, index));
  bad.valert.stuck_timeout = 1;
  expect("stuck timeout 1 legal", 0, regs.check_config(bad, index));

  // (T - 3) x 533 >= 4096 needs T >= 11 at the reset interval and clock timeout
  bad = reset;
  bad.valert.handoff_timeout = 10;
  expect("handoff 10: 7 x 533 below 4096", lm::kCheckAlertHandoff, regs.check_config(bad, index));
  bad.valert.handoff_timeout = 11;
  expect("handoff 11: 8 x 533 covers 4096", 0, regs.check_config(bad, index));
  bad.valert.handoff_timeout = 2;
  bad.vfseq.clk_timeout = 0;
  expect("handoff below the three target ticks", lm::kCheckAlertHandoff, regs.check_config(bad, index));
  bad.valert.handoff_timeout = 3;
  expect("handoff 3 with no clock timeout legal", 0, regs.check_config(bad, index));
  bad = reset;
  bad.ctrl.interval_cycles = 384;
  bad.vfseq.vmean_spacing = 16;
  bad.vfseq.vmean_log2 = 4;
  bad.valert.handoff_timeout = 13;
  expect("handoff 13 at 384 cycles: 3840 below 4096", lm::kCheckAlertHandoff, regs.check_config(bad, index));
  bad.valert.handoff_timeout = 14;
  expect("handoff 14 at 384 cycles", 0, regs.check_config(bad, index));
  bad = reset;
  bad.vfseq.clk_timeout = 0xffff;
  expect("reset handoff against the largest clock timeout", lm::kCheckAlertHandoff, regs.check_config(bad, index));
  bad.valert.handoff_timeout = 0xffff;
  expect("largest handoff against the largest clock timeout", 0, regs.check_config(bad, index));

  // The first failing check is reported
  bad = reset;
  bad.valert.filter = 0;
  bad.valert.hold = 0;
  bad.valert.stuck_timeout = 0;
  bad.valert.handoff_timeout = 0;
  expect("every alert check failing reports 30", lm::kCheckAlertFilter, regs.check_config(bad, index));
  bad.valert.filter = 1;
  expect("then 31", lm::kCheckAlertHold, regs.check_config(bad, index));
  bad.valert.hold = 4;
  expect("then 32", lm::kCheckAlertStuck, regs.check_config(bad, index));
  bad.valert.stuck_timeout = 1;
  expect("then 33", lm::kCheckAlertHandoff, regs.check_config(bad, index));
  bad.snsif.l1_window = 256;
  expect("check 29 before the alert checks", LM_CHECK_SNS_L1_WINDOW, regs.check_config(bad, index));
  bad.snsif.l1_window = 0;
  bad.ctrl.interval_cycles = 100;
  expect("check 1 before the alert checks", LM_CHECK_INTERVAL, regs.check_config(bad, index));

  // A rejected apply changes no active register, a legal one takes them all
  regs.reset(size);
  regs.write(lm::kAlertResponseAddr, 0x00080903u, 0xf, effect, 20);
  regs.write(lm::kAlertHoldAddr, 2, 0xf, effect, 21);
  regs.write(lm::kAlertEnableAddr, 0x2, 0xf, effect, 22);
  expect("hold 2 rejected", 0, regs.apply());
  expect("APPLY_STATUS.CHECK 31", lm::kCheckAlertHold, regs.apply_check);
  expect("APPLY_STATUS.INDEX 0", 0, regs.apply_index);
  regs.config_read(LM_ACTIVE(lm::kAlertResponseAddr), data);
  expect("rejected apply leaves ALERT_RESPONSE", 0x00040401, data);
  expect("rejected apply leaves the enables", 1, regs.active.valert.enable[0]);
  regs.write(lm::kAlertHoldAddr, 4, 0xf, effect, 23);
  expect("hold 4 applied", 1, regs.apply());
  regs.config_read(LM_ACTIVE(lm::kAlertResponseAddr), data);
  expect("active ALERT_RESPONSE after the apply", 0x00080103, data);
  expect("active filter", 3, regs.active.valert.filter);
  expect("active level", 1, regs.active.valert.level);
  expect("active step", 8, regs.active.valert.step);
  expect("active hold", 4, regs.active.valert.hold);
  expect("rail 0 disabled by the apply", 0, regs.active.valert.enable[0]);
  expect("rail 1 still enabled", 1, regs.active.valert.enable[1]);

  // LOCK covers ALERT_ENABLE alone
  expect("LOCK written", 1, regs.write(LM_LOCK, 1, 0xf, effect, 30));
  expect("ALERT_ENABLE locked", 0, regs.write(lm::kAlertEnableAddr, 0xf, 0xf, effect, 31));
  regs.config_read(lm::kAlertEnableAddr, data);
  expect("locked write changes nothing", 0x2, data);
  expect("locked write is not a shadow write", 23, regs.last_config_write);
  expect("ALERT_RESPONSE still writable", 1, regs.write(lm::kAlertResponseAddr, 0x00040401, 0xf, effect, 32));
  expect("ALERT_HOLD still writable", 1, regs.write(lm::kAlertHoldAddr, 8, 0xf, effect, 33));
  expect("ALERT_TIMEOUT still writable", 1, regs.write(lm::kAlertTimeoutAddr, 0x001003E8, 0xf, effect, 34));

  // Trip counters: any write clears, a trip in the write's cycle leaves 1
  expect("ALERT_TRIPS(1) write", 1, regs.write(lm::kAlertTripsBase + 4, 0, 0xf, effect, 40));
  expect("ALERT_TRIPS(1) clear", 2, effect.trips_clear);
  expect("ALERT_TRIPS write is not a shadow write", 34, regs.last_config_write);
  expect("ALERT_TRIPS above the rails", 0,
         regs.write(lm::kAlertTripsBase + 4u * uint32_t(size.rails), 0, 0xf, effect, 41));
  expect("ALERT_RAIL is read only", 0, regs.write(lm::kAlertRailBase, 0, 0xf, effect, 42));
  std::vector<bool> pulse(size.rails, false), none(size.rails, false);
  pulse[1] = true;
  expect("a trip raises the interrupt source", 1, regs.count_trips(pulse, 0));
  regs.count_trips(pulse, 0);
  expect("two trips counted", 2, regs.alert_trips[1]);
  expect("other rails unchanged", 0, regs.alert_trips[0]);
  expect("no trip, no interrupt source", 0, regs.count_trips(none, 0));
  regs.count_trips(pulse, 2);
  expect("clear in a trip cycle leaves 1", 1, regs.alert_trips[1]);
  regs.count_trips(pulse, 0);
  regs.count_trips(none, 2);
  expect("clear without a trip leaves 0", 0, regs.alert_trips[1]);
  regs.alert_trips[1] = 0xfffe;
  regs.count_trips(pulse, 0);
  regs.count_trips(pulse, 0);
  expect("counter saturates", 0xffff, regs.alert_trips[1]);
  pulse[0] = true;
  regs.count_trips(pulse, 1);
  expect("clear of rail 0 in its trip cycle", 1, regs.alert_trips[0]);
  expect("rail 1 stays saturated", 0xffff, regs.alert_trips[1]);

  // The supervisor's two alert faults are write-one-to-clear bits 5 and 6
  regs.write(lm::kSafeRailBase + 4, 0xffffffffu, 0xf, effect, 50);
  expect("SAFE_RAIL(1) clears bits 0 to 6", 0x7f, regs.safe_rail_clr_next[1]);
  regs.safe_rail_clr_next[1] = 0;
  regs.write(lm::kSafeRailBase + 4, 0x60, 0xf, effect, 51);
  expect("SAFE_RAIL(1) ALERT_STUCK and HANDOFF", 0x60, regs.safe_rail_clr_next[1]);

  // Interrupt registers take bit 19
  regs.write(LM_IRQ_ENABLE, 0xffffffffu, 0xf, effect, 52);
  expect("IRQ_ENABLE keeps 20 sources", 0xfffff, regs.irq_enable);
  regs.write(LM_IRQ_STATUS, 0xffffffffu, 0xf, effect, 53);
  expect("IRQ_STATUS clears 20 sources", 0xfffff, effect.irq_clear);

#ifdef LM_ALERT_ENABLE
  expect("header ALERT_ENABLE address", lm::kAlertEnableAddr, LM_ALERT_ENABLE);
#endif
#ifdef LM_ALERT_ENABLE_RESET
  expect("header ALERT_ENABLE reset", 0xf, LM_ALERT_ENABLE_RESET(4u));
#endif
#ifdef LM_ALERT_RESPONSE
  expect("header ALERT_RESPONSE address", lm::kAlertResponseAddr, LM_ALERT_RESPONSE);
#endif
#ifdef LM_ALERT_RESPONSE_RESET
  expect("header ALERT_RESPONSE reset", lm::kAlertResponseReset, LM_ALERT_RESPONSE_RESET);
#endif
#ifdef LM_ALERT_HOLD
  expect("header ALERT_HOLD address", lm::kAlertHoldAddr, LM_ALERT_HOLD);
#endif
#ifdef LM_ALERT_HOLD_RESET
  expect("header ALERT_HOLD reset", lm::kAlertHoldReset, LM_ALERT_HOLD_RESET);
#endif
#ifdef LM_ALERT_TIMEOUT
  expect("header ALERT_TIMEOUT address", lm::kAlertTimeoutAddr, LM_ALERT_TIMEOUT);
#endif
#ifdef LM_ALERT_TIMEOUT_RESET
  expect("header ALERT_TIMEOUT reset", lm::kAlertTimeoutReset, LM_ALERT_TIMEOUT_RESET);
#endif
#ifdef LM_ALERT_RAIL
  expect("header ALERT_RAIL(1) address", lm::kAlertRailBase + 4, LM_ALERT_RAIL(1));
#endif
#ifdef LM_ALERT_TRIPS
  expect("header ALERT_TRIPS(1) address", lm::kAlertTripsBase + 4, LM_ALERT_TRIPS(1));
#endif
#ifdef LM_IRQ_ALERT_TRIP_SHIFT
  expect("header ALERT_TRIP interrupt bit", lm::kIrqAlertTrip, LM_IRQ_ALERT_TRIP_SHIFT);
#endif
#ifdef LM_CHECK_ALERT_FILTER
  expect("header check ALERT_FILTER", lm::kCheckAlertFilter, LM_CHECK_ALERT_FILTER);
#endif
#ifdef LM_CHECK_ALERT_HOLD
  expect("header check ALERT_HOLD", lm::kCheckAlertHold, LM_CHECK_ALERT_HOLD);
#endif
#ifdef LM_CHECK_ALERT_STUCK
  expect("header check ALERT_STUCK", lm::kCheckAlertStuck, LM_CHECK_ALERT_STUCK);
#endif
#ifdef LM_CHECK_ALERT_HANDOFF
  expect("header check ALERT_HANDOFF", lm::kCheckAlertHandoff, LM_CHECK_ALERT_HANDOFF);
#endif
}

// Reads of the alert registers and of the unmapped words around them
void test_alert_status() {
  lm::model_size size;
  lm::model_impl model(size);
  uint32_t data = 0, known = 0;
  const uint32_t unmapped[] = {0x0C7C, 0x0C90, LM_ACTIVE(0x0C7C), LM_ACTIVE(0x0C90), 0x8CFC,
                               lm::kAlertRailBase + 4u * uint32_t(size.rails), lm::kAlertRailBase + 2,
                               lm::kAlertTripsBase + 4u * uint32_t(size.rails), 0x8D40, 0x8D3C};
  for (uint32_t addr : unmapped) {
    expect("unmapped read " + std::to_string(addr), 0, model.read_register(addr, data, known, false));
  }
  expect("ALERT_RAIL(last) mapped", 1,
         model.read_register(lm::kAlertRailBase + 4u * uint32_t(size.rails - 1), data, known, false));
  expect("ALERT_RAIL after reset", 0, data);
  expect("ALERT_RAIL decided after reset", 0xffffffffu, known);
  expect("ALERT_TRIPS(0) mapped", 1, model.read_register(lm::kAlertTripsBase, data, known, false));
  expect("ALERT_TRIPS after reset", 0, data);
  expect("ALERT_TIMEOUT active copy", 1, model.read_register(LM_ACTIVE(lm::kAlertTimeoutAddr), data, known, false));
  expect("ALERT_TIMEOUT active reset", 0x001003E8, data);

  // The rail word shows the published ceiling and the status flops
  model.alert_stat_q.alert[1] = true;
  model.alert_stat_q.trip[1] = true;
  model.alert_stat_q.hold[1] = true;
  model.alert_pub_q.ceiling[1] = 0x5a;
  model.read_register(lm::kAlertRailBase + 4, data, known, false);
  expect("ALERT_RAIL(1) fields", 0x5a0d, data);
}

// CURRENT LOOP UNDER AN ALERT
// The setup of test_current_loop: kp 0 and ki 4096 move the ceiling by e / 16
// codes per pass, targets at 128, limit 6400, dead band 100 below and 50
// above, settle margin 25, approach threshold 1600, rise bound 800.
void test_alert_loop() {
  current_loop_setup setup;
  setup.cfg.safe.failsafe_ratio = 40;
  setup.start();
  lm::model_size& size = setup.size;
  lm::config& cfg = setup.cfg;
  lm::limit_model& limit = setup.limit;
  lm::pmeter_pub& power = setup.power;
  lm::therm_pub& therm = setup.therm;
  lm::alloc_pub& alloc = setup.alloc;

  enum kind { none, reload, freeze, stale_reload };
  struct Pass {
    const char* what;
    kind alert;
    uint32_t ceiling, margin, sample, expected;
  };
  const Pass passes[] = {
      {"first pass at the limit", none, 0, 255, 6400, 255},
      {"reload to 200 from 255", reload, 200, 255, 6400, 200},
      {"re-trip reload to 230 never raises", reload, 230, 255, 6400, 200},
      // 200 + min(1400, 800) / 16 = 250, and the state may not rise
      {"frozen below the limit", freeze, 200, 255, 5000, 200},
      {"frozen, older samples lower", freeze, 200, 255, 7000, 200},
      {"frozen, older sample lower", freeze, 200, 255, 7000, 200},
      // 200 - 600 / 16 = 162.5, inside 200 +- 255
      {"frozen above the limit falls", freeze, 200, 255, 7000, 162},
      // Chasing: 162.5 - 37.5 = 125, the window 184 to 216 lifts it, the freeze keeps 162.5
      {"frozen at margin 16, window above the state", freeze, 200, 16, 7000, 162},
      {"frozen at margin 0", freeze, 200, 0, 7000, 162},
      // An output already at the ceiling keeps its state, fraction included: 162.5 - 37.5
      {"reload to the output itself", reload, 162, 255, 7000, 162},
      {"frozen fall keeps the fraction", freeze, 162, 255, 7000, 125},
      // Released: 125 + 800 / 16 at the rise bound
      {"after the hold the rise bound applies", none, 0, 255, 5000, 175},
      {"stale telemetry overrides the reload", stale_reload, 100, 255, 5000, 40},
      {"reload above a fail-safe ceiling leaves it", reload, 100, 255, 5000, 40},
      {"reload to 0", reload, 0, 255, 5000, 0},
      // 0 + 50 inside 0 +- 255, frozen at 0
      {"frozen at a ceiling of 0", freeze, 0, 255, 5000, 0},
  };
  for (const Pass& pass : passes) {
    lm::valert_pub alert = idle_alert(size);
    alert.reload[0] = pass.alert == reload || pass.alert == stale_reload;
    alert.freeze[0] = pass.alert != none;
    alert.ceiling[0] = pass.ceiling;
    power.tel_stale[0] = pass.alert == stale_reload;
    cfg.limit.aw_margin = pass.margin;
    power.rail_curr.assign(1, pass.sample);
    limit.start_pass(cfg, false, power, therm, alloc, alert);
    limit.publish(cfg);
    expect(pass.what, pass.expected, limit.pub.rail_ceil[0]);
  }

  // The first pass after reset reloads as well
  lm::limit_model fresh;
  fresh.reset(size, cfg);
  lm::valert_pub alert = idle_alert(size);
  alert.reload[0] = alert.freeze[0] = true;
  alert.ceiling[0] = 100;
  power.tel_stale[0] = false;
  fresh.start_pass(cfg, false, power, therm, alloc, alert);
  fresh.publish(cfg);
  expect("reload in the first pass", 100, fresh.pub.rail_ceil[0]);
  expect("cap follows the reloaded ceiling", 100, fresh.pub.cap[3]);
}

// ALLOCATION UNDER AN ALERT
// The package budget of 120 binds on one rail of weights 2, 1, 1, 1, so the
// targets are 48, 24, 24, 24. A rail ceiling of 40 alone lets water-filling
// refill the others to 26, and the alert caps keep them at 24.
void test_alert_alloc() {
  lm::model_size size;
  size.cores = 4;
  size.rails = 1;
  lm::config cfg = reset_config(size);
  cfg.ctrl.en_block = cfg.ctrl.en_alloc = true;
  cfg.alloc.weight = {128, 64, 64, 64};
  cfg.alloc.floor = {0, 0, 0, 0};
  lm::limit_pub limit;
  limit.cap.assign(4, 255);
  limit.budget = 120;
  lm::alloc_model alloc;
  alloc.reset(size);
  lm::valert_pub alert = idle_alert(size);

  alloc.start_pass(cfg, limit, alert);
  alloc.publish();
  expect("dominant core before the trip", 48, alloc.pub.target[0]);
  expect("other core before the trip", 24, alloc.pub.target[1]);
  expect("sum before the trip", 120, alloc.pub.sum);

  limit.cap.assign(4, 40);
  alloc.start_pass(cfg, limit, alert);
  alloc.publish();
  expect("ceiling alone: dominant core", 40, alloc.pub.target[0]);
  expect("ceiling alone: refilled core", 26, alloc.pub.target[1]);
  expect("ceiling alone: level", 107, alloc.pub.level);
  expect("ceiling alone: sum", 118, alloc.pub.sum);

  alert.freeze[0] = true;
  alert.cap = {48, 24, 24, 24};
  alloc.start_pass(cfg, limit, alert);
  alloc.publish();
  expect("alert cap: dominant core at the ceiling", 40, alloc.pub.target[0]);
  expect("alert cap: other core at its ratio", 24, alloc.pub.target[3]);
  expect("alert cap: every bound fits", 65535, alloc.pub.level);
  expect("alert cap: sum", 112, alloc.pub.sum);

  // The alert cap wins over a floor: lo = min(30, 24)
  cfg.alloc.floor = {0, 30, 0, 0};
  limit.budget = 60;
  alloc.start_pass(cfg, limit, alert);
  alloc.publish();
  expect("floor 30 above an alert cap of 24", 24, alloc.pub.target[1]);
  expect("floor case level", 37, alloc.pub.level);
  expect("floor case dominant core", 18, alloc.pub.target[0]);
  expect("floor case other core", 9, alloc.pub.target[2]);
  expect("floor case sum", 60, alloc.pub.sum);

  // A disabled allocator passes the lower of the two caps
  cfg.ctrl.en_alloc = false;
  alloc.start_pass(cfg, limit, alert);
  alloc.publish();
  expect("disabled allocator, dominant core", 40, alloc.pub.target[0]);
  expect("disabled allocator, other core", 24, alloc.pub.target[2]);
  expect("disabled allocator sum", 112, alloc.pub.sum);
}
}  // namespace


// SUPERVISOR
// Cycle 0 is the cycle in which lm_safe sees the cause at its input.
void test_safe() {
  lm::model_size size;
  size.cores = 8;
  size.rails = 2;
  lm::safe_model safe;
  safe.reset(size);
  lm::safe_inputs in;
  in.enabled = true;
  in.throttle = 4;
  in.irq_enable = lm::kIrqSafeMask;
  auto clear_inputs = [&]() {
    in.core_cause.assign(size.cores, 0);
    in.core_unknown.assign(size.cores, 0);
    in.rail_cause.assign(size.rails, 0);
    in.rail_unknown.assign(size.rails, 0);
    in.core_clr.assign(size.cores, 0);
    in.rail_clr.assign(size.rails, 0);
    in.pkg_cause = in.pkg_unknown = in.pkg_clr = 0;
    in.pop = in.overflow_clr = false;
    in.irq_clear = 0;
  };
  clear_inputs();
  auto view = [&]() { return safe.view(safe.states.front()); };
  const uint8_t clk_timeout = 1u << lm::kCoreClkTimeout, clk_ack = 1u << lm::kCoreClkAck;
  const uint8_t vr_ack = 1u << lm::kRailVrAck;

  // A clock timeout on core 5 and an unexpected regulator acknowledge on
  // rail 1 in the same cycle, stamp 7
  in.stamp = 7;
  in.core_cause[5] = clk_timeout;
  in.rail_cause[1] = vr_ack;
  auto run = [&](int cycles) {
    for (int k = 0; k < cycles; k++) safe.cycle(in);
  };
  safe.cycle(in);
  in.rail_cause[1] = 0;
  lm::safe_view v = view();
  expect("clock timeout recorded in cycle 1", clk_timeout, v.core_fault[5]);
  expect("regulator acknowledge recorded", vr_ack, v.rail_fault[1]);
  expect("raise pulse", 1, v.raise);
  expect("fail-safe with the record in cycle 1", 1, v.core_failsafe[5]);
  expect("core 4 not in fail-safe", 0, v.core_failsafe[4]);
  expect("rail 1 not in fail-safe from an acknowledge", 0, v.rail_failsafe[1]);
  expect("fail-safe level", 4, safe.states.front().level_q[5]);
  safe.cycle(in);
  v = view();
  expect("raise is a pulse", 0, v.raise);
  expect("log empty while the pick register holds the first flag", 0, v.count);
  expect("FAULT and FAILSAFE interrupts in cycle 2", (1u << lm::kIrqFault) | (1u << lm::kIrqFailsafe),
         safe.states.front().irq);
  safe.cycle(in);
  v = view();
  expect("first entry in the log in cycle 3", 1, v.count);
  expect("rail entry first (code 6)", 6, v.head.code);
  expect("rail entry index", 1, v.head.index);
  expect("stamp of the write cycle", 7, v.head.stamp);
  safe.cycle(in);
  v = view();
  expect("second entry a cycle later", 2, v.count);
  expect("LOG_NOT_EMPTY follows", 0xfu << lm::kIrqFault & ~(1u << lm::kIrqLogOverflow), safe.states.front().irq);

  // Pop, then clear while the cause is still present: the record is low for
  // one cycle and raised again, and logged again
  in.pop = true;
  safe.cycle(in);
  in.pop = false;
  v = view();
  expect("pop removes the head", 1, v.count);
  expect("core entry is the head (code 7)", 7, v.head.code);
  expect("core entry index", 5, v.head.index);
  in.core_clr[5] = clk_timeout;
  safe.cycle(in);
  in.core_clr[5] = 0;
  expect("cleared for one cycle", 0, view().core_fault[5]);
  expect("fail-safe held across the clear", 1, view().core_failsafe[5]);
  safe.cycle(in);
  expect("raised again", clk_timeout, view().core_fault[5]);
  expect("fail-safe still held", 1, view().core_failsafe[5]);
  run(2);
  expect("logged again", 2, view().count);

  // A clear and a raise of the same bit in one cycle: the raise wins
  in.core_cause[5] = 0;
  in.core_clr[5] = clk_timeout;
  safe.cycle(in);
  in.core_clr[5] = 0;
  expect("cleared with the cause gone", 0, view().core_fault[5]);
  expect("fail-safe drops a cycle after the record", 1, view().core_failsafe[5]);
  safe.cycle(in);
  expect("fail-safe dropped", 0, view().core_failsafe[5]);
  in.core_cause[2] = clk_ack;
  in.core_clr[2] = clk_ack;
  safe.cycle(in);
  in.core_cause[2] = 0;
  in.core_clr[2] = 0;
  expect("raise wins over a clear", clk_ack, view().core_fault[2]);
  run(2);
  expect("entry of the raise that won", 3, view().count);

  // Fill the log with 17 raises in one cycle: 16 are written, the last dropped
  in.pop = true;
  for (int k = 0; k < 3; k++) safe.cycle(in);
  in.pop = false;
  expect("log emptied", 0, view().count);
  in.pop = true;
  safe.cycle(in);
  in.pop = false;
  expect("pop of an empty log does nothing", 0, view().count);
  for (int c = 0; c < size.cores; c++) in.core_clr[c] = 0xf;
  for (int r = 0; r < size.rails; r++) in.rail_clr[r] = 0x1f;
  safe.cycle(in);
  clear_inputs();
  in.stamp = 9;
  for (int c = 0; c < size.cores; c++) in.core_cause[c] = clk_ack | (1u << lm::kCoreCrit);
  in.rail_cause[0] = vr_ack;
  safe.cycle(in);
  clear_inputs();
  run(18);
  v = view();
  expect("log full", 16, v.count);
  expect("one entry dropped", 1, v.overflow);
  expect("head is the rail entry", 6, v.head.code);

  // Full, a write and a pop in one cycle: both take effect, no drop
  in.core_cause[0] = 1u << lm::kCoreTherm;
  safe.cycle(in);
  expect("LOG_OVERFLOW interrupt", 1u << lm::kIrqLogOverflow, safe.states.front().irq & (1u << lm::kIrqLogOverflow));
  in.core_cause[0] = 0;
  safe.cycle(in);
  in.pop = true;
  safe.cycle(in);
  in.pop = false;
  v = view();
  expect("write and pop in one cycle on a full log", 16, v.count);
  expect("no drop with the pop", 1, v.overflow);

  // A drop in the cycle of the overflow clear leaves one
  in.core_cause[1] = 1u << lm::kCoreTherm;
  safe.cycle(in);
  in.core_cause[1] = 0;
  safe.cycle(in);
  in.overflow_clr = true;
  safe.cycle(in);
  in.overflow_clr = false;
  expect("drop wins over the overflow clear", 1, view().overflow);
  in.overflow_clr = true;
  safe.cycle(in);
  in.overflow_clr = false;
  expect("overflow cleared", 0, view().overflow);

  // Disabled: no raise, records hold, a clear still works
  in.enabled = false;
  in.core_cause[3] = 1u << lm::kCoreTherm;
  safe.cycle(in);
  expect("no raise while disabled", 0, view().core_fault[3] & (1u << lm::kCoreTherm));
  expect("record held while disabled", 1u << lm::kCoreTherm, view().core_fault[0] & (1u << lm::kCoreTherm));
  expect("no fail-safe while disabled", 0, view().core_failsafe[0]);
  in.core_cause[3] = 0;
  in.core_clr[0] = 0xf;
  safe.cycle(in);
  in.core_clr[0] = 0;
  expect("clear works while disabled", 0, view().core_fault[0]);
  in.enabled = true;

  // An undecided cause is followed both ways until a read decides it
  for (int k = 0; k < 20; k++) {
    in.pop = true;
    safe.cycle(in);
  }
  in.pop = false;
  in.rail_unknown[0] = 1u << lm::kRailVrTimeout;
  safe.cycle(in);
  expect("two states while the cause is undecided", 2, safe.states.size());
  uint32_t data = 0, known = 0;
  safe.predict(lm::kSafeRailBase, data, known);
  expect("the record bit is undecided", 0, known & 1);
  in.rail_unknown[0] = 0;
  in.rail_cause[0] = 1u << lm::kRailVrTimeout;
  safe.cycle(in);
  expect("raised for certain once the cause is known", 1, safe.states.front().rail_rec[0] & 1);
  expect("the two raise cycles differ", 2, safe.states.size());
  for (int k = 0; k < 4; k++) safe.cycle(in);
  expect("states merge once their logs agree", 1, safe.states.size());
  safe.start_read(lm::kSafeRailBase);
  expect("a read matching no state fails", 0, safe.observe_read(lm::kSafeRailBase, 0xffffffffu, 0));
  safe.start_read(lm::kSafeRailBase);
  expect("a read matching every state passes", 1,
         safe.observe_read(lm::kSafeRailBase, 0xffffffffu, safe.read(safe.states.front(), lm::kSafeRailBase)));
}

// REGULATOR ALERT
// Two rails of two cores, ticks every 10 cycles (cycle 9, 19, ...). An
// alert at the port in cycle t reaches the second synchronizer flop in
// t + 2, the filtered alert in t + N + 1 and the trip flop and level in
// t + N + 2. After a step the outputs are those of the next cycle.
struct alert_bench {
  lm::model_size size;
  lm::config cfg;
  lm::valert_model unit;
  lm::valert_inputs in;
  int cycle = 0;

  alert_bench() : size(make_size()), cfg(reset_config(size)) {
    cfg.ctrl.en_block = cfg.ctrl.en_vfseq = true;
    unit.reset(size);
    in.port.assign(2, false);
    in.lo = {8, 8};
    in.ratio = {30, 26, 20, 20};
    in.clk_busy.assign(4, false);
    in.clk_fault.assign(4, false);
    in.core_known.assign(4, true);
    in.boot_done = true;
    in.safe_rail.assign(2, 0);
  }
  static lm::model_size make_size() {
    lm::model_size s;
    s.cores = 4;
    s.rails = 2;
    return s;
  }
  void step(int cycles = 1) {
    for (int k = 0; k < cycles; k++) {
      in.tick = cycle % 10 == 9;
      unit.cycle(cfg, in);
      cycle++;
    }
  }
  // Steps until the coming cycle is the given one
  void to(int target) { step(target - cycle); }
};

void test_alert_latency() {
  for (uint32_t filter = 1; filter <= 8; filter++) {
    alert_bench b;
    b.cfg.valert.filter = filter;
    const std::string at = " at filter " + std::to_string(filter);
    b.to(3);
    b.in.port[0] = true;                       // t = 3
    b.to(5);
    expect("synchronized alert in t + 2" + at, 1, b.unit.stat.alert[0]);
    b.to(3 + filter + 1);
    expect("no level in t + N + 1" + at, 0, b.unit.droop_level[0]);
    expect("no trip in t + N + 1" + at, 0, b.unit.stat.trip[0]);
    b.step();
    expect("level in t + N + 2" + at, 4, b.unit.droop_level[0]);
    expect("trip pulse in the first trip cycle" + at, 1, b.unit.stat.trip_pulse[0]);
    expect("filtered shows the cycle before" + at, 1, b.unit.stat.filtered[0]);
    expect("no increase on the tripped rail" + at, 1, b.unit.vfseq_hold[0]);
    expect("other rail untouched" + at, 0, b.unit.droop_level[1]);
    b.step();
    expect("trip pulse for one cycle" + at, 0, b.unit.stat.trip_pulse[0]);
    expect("trip held" + at, 1, b.unit.stat.trip[0]);

    // A glitch seen for N - 1 cycles trips nothing, N cycles trip
    alert_bench g;
    g.cfg.valert.filter = filter;
    g.to(2);
    if (filter > 1) {
      g.in.port[1] = true;
      g.step(filter - 1);
      g.in.port[1] = false;
      g.step(filter + 4);
      expect("glitch shorter than the filter" + at, 0, g.unit.stat.trip[1]);
      expect("glitch counted no trip" + at, 0, g.unit.stat.trip_pulse[1]);
    }
    g.to(40);
    g.in.port[1] = true;
    g.step(filter);
    g.in.port[1] = false;
    g.to(40 + filter + 2);
    expect("pulse of exactly N cycles trips" + at, 4, g.unit.droop_level[1]);
  }
}

void test_alert_capture() {
  alert_bench b;

  // Trip in interval 1 (trip flop first high in cycle 5): R = 30 - 4 = 26
  b.to(2);
  b.in.port[0] = true;                         // filtered in 4, trip in 5
  b.to(8);
  b.in.ratio = {34, 34, 20, 20};               // later ratios are not captured
  b.to(10);
  expect("reload at the tick of the trip's interval", 1, b.unit.pub.reload[0]);
  expect("no reload on the other rail", 0, b.unit.pub.reload[1]);
  expect("freeze at that tick", 1, b.unit.pub.freeze[0]);
  expect("reloaded ceiling", 26, b.unit.pub.ceiling[0]);
  expect("cap of core 0 at its ratio of the trip", 30, b.unit.pub.cap[0]);
  expect("cap of core 1 at its ratio of the trip", 26, b.unit.pub.cap[1]);
  expect("no cap on the other rail", 0xff, b.unit.pub.cap[2]);
  b.to(20);
  expect("reload for one record", 0, b.unit.pub.reload[0]);
  expect("freeze while tripped", 1, b.unit.pub.freeze[0]);

  // Alert falls in 25. Tick 3 after the trip (cycle 29) has passed at 30,
  // but core 0 still shows 34 and core 1 is busy.
  b.to(23);
  b.in.port[0] = false;
  b.in.ratio = {26, 20, 20, 20};
  b.in.clk_busy[1] = true;
  b.to(35);
  expect("trip held while a core is busy", 1, b.unit.stat.trip[0]);
  b.in.clk_busy[1] = false;                    // done from cycle 35, registered in 36
  b.step();
  expect("trip held while the done term is registered", 1, b.unit.stat.trip[0]);
  b.step();
  expect("trip clears a cycle after the first done cycle", 0, b.unit.stat.trip[0]);
  expect("level off with the trip", 0, b.unit.droop_level[0]);
  expect("hold after the clear", 1, b.unit.stat.hold[0]);
  expect("no increase during the hold", 1, b.unit.vfseq_hold[0]);

  // Hold of 8 counts the ticks 39 ... 109
  b.to(40);
  expect("freeze in the hold", 1, b.unit.pub.freeze[0]);
  expect("cap kept in the hold", 30, b.unit.pub.cap[0]);
  b.to(109);
  expect("hold before its eighth tick", 1, b.unit.vfseq_hold[0]);
  b.step();
  expect("hold ends at its eighth tick", 0, b.unit.vfseq_hold[0]);
  expect("freeze published at that tick", 1, b.unit.pub.freeze[0]);
  b.to(120);
  expect("freeze clear after the hold", 0, b.unit.pub.freeze[0]);
  expect("caps released after the hold", 0xff, b.unit.pub.cap[0]);
  expect("ceiling kept from the last capture", 26, b.unit.pub.ceiling[0]);

  // Step below the lowest ratio clamps at lo
  alert_bench low;
  low.cfg.valert.step = 40;
  low.in.lo = {12, 8};
  low.to(2);
  low.in.port[0] = true;
  low.to(10);
  expect("ceiling clamped at the table's lowest ratio", 12, low.unit.pub.ceiling[0]);
}

void test_alert_tick_cycle() {
  // Filter 1: a port rise in 7 is filtered in 9, the tick cycle, so the trip
  // belongs to interval 2 and reloads at tick 19.
  alert_bench b;
  b.to(7);
  b.in.port[0] = true;
  b.to(10);
  expect("trip flop set after the tick cycle", 1, b.unit.stat.trip[0]);
  expect("no reload at the tick cycle of the trip", 0, b.unit.pub.reload[0]);
  expect("no freeze at that tick", 0, b.unit.pub.freeze[0]);
  expect("that tick publishes the capture before the trip", 0, b.unit.pub.ceiling[0]);
  b.to(20);
  expect("reload at the next tick", 1, b.unit.pub.reload[0]);
  expect("ceiling of that capture", 26, b.unit.pub.ceiling[0]);

  // Ticks 19, 29 and 39 count, so the earliest clear is at the end of 40
  b.in.port[0] = false;
  b.in.ratio = {20, 20, 20, 20};
  b.to(40);
  expect("trip held to the third tick", 1, b.unit.stat.trip[0]);
  b.step();
  expect("trip clear after the third tick", 0, b.unit.stat.trip[0]);
}

void test_alert_retrip() {
  alert_bench b;
  b.to(2);
  b.in.port[0] = true;                         // trip in 5, interval 1
  b.to(13);
  b.in.port[0] = false;                        // filtered low from 15
  b.to(16);
  b.in.ratio = {22, 28, 20, 20};
  b.in.port[0] = true;                         // filtered again in 18
  b.to(19);
  expect("a re-trip pulses", 1, b.unit.stat.trip_pulse[0]);
  expect("trip stays set", 1, b.unit.stat.trip[0]);
  b.to(20);
  expect("reload of the re-trip", 1, b.unit.pub.reload[0]);
  expect("ceiling captured again", 24, b.unit.pub.ceiling[0]);
  expect("cap captured again", 22, b.unit.pub.cap[0]);

  // The re-trip restarts the three ticks: 19, 29, 39
  b.in.port[0] = false;
  b.in.ratio = {20, 20, 20, 20};
  b.to(40);
  expect("re-trip restarts the target ticks", 1, b.unit.stat.trip[0]);
  b.step();
  expect("clear after the re-trip's third tick", 0, b.unit.stat.trip[0]);

  // A trip during the hold clears the counter
  b.to(52);
  expect("in the hold", 1, b.unit.stat.hold[0]);
  b.in.port[0] = true;
  b.to(55);
  expect("trip during the hold", 1, b.unit.stat.trip[0]);
  expect("hold counter cleared by the trip", 0, b.unit.stat.hold[0]);
}

void test_alert_handoff() {
  // A core that the sequencer has timed out is not waited for
  alert_bench b;
  b.to(2);
  b.in.port[0] = true;
  b.to(12);
  b.in.port[0] = false;
  b.in.ratio = {40, 20, 20, 20};
  b.in.clk_busy[0] = true;
  b.to(33);
  expect("waits for a busy core", 1, b.unit.stat.trip[0]);
  b.in.clk_fault[0] = true;
  b.step(2);
  expect("a core fault is not waited for", 0, b.unit.stat.trip[0]);

  // No handoff and no handoff timer before the rail follows normal targets
  alert_bench boot;
  boot.cfg.valert.handoff_timeout = 3;
  boot.in.boot_done = false;
  boot.in.port[0] = true;
  boot.to(12);
  boot.in.port[0] = false;
  boot.in.ratio = {20, 20, 20, 20};
  boot.to(100);
  expect("no clear before boot_done", 1, boot.unit.stat.trip[0]);
  expect("no handoff fault before boot_done", 0, boot.unit.safe_handoff[0]);
  boot.in.boot_done = true;
  boot.step();
  expect("the normal-targets term is registered", 1, boot.unit.stat.trip[0]);
  boot.step();
  expect("clear once the rail follows normal targets", 0, boot.unit.stat.trip[0]);

  // A trip before bring-up captures 0 and the reset table's lowest point 8.
  // The cores come up at 12, the lowest point of the table adopted later,
  // and count as done once that table is in use.
  alert_bench early;
  early.in.ratio.assign(4, 0);
  early.in.port[0] = true;
  early.to(12);
  early.in.port[0] = false;
  early.in.ratio.assign(4, 12);
  early.to(40);
  expect("ceiling of a trip before bring-up", 8, early.unit.pub.ceiling[0]);
  expect("cores above the ceiling on the old table", 1, early.unit.stat.trip[0]);
  early.in.lo = {12, 12};
  early.step(2);
  expect("cores at the lowest point of the table in use are done", 0, early.unit.stat.trip[0]);

  // The supervisor's rail force holds the trip as well
  alert_bench forced;
  forced.in.port[0] = true;
  forced.to(12);
  forced.in.port[0] = false;
  forced.in.ratio = {20, 20, 20, 20};
  forced.in.safe_rail[0] = 1;
  forced.to(60);
  expect("trip held under the rail force", 1, forced.unit.stat.trip[0]);
}

// A handoff resting on a status the model has not decided leaves the level
// undecided until the ramp has run out, and the hold with it when the clear
// lies next to a tick
void test_alert_undecided() {
  alert_bench b;
  b.cfg.droop.ramp_dwell = 1;
  b.in.port[0] = true;
  b.to(12);
  b.in.port[0] = false;
  b.in.ratio = {20, 20, 20, 20};
  b.in.core_known[1] = false;
  b.to(30);
  expect("level decided before the target ticks", 1, b.unit.known[0]);
  b.step();
  expect("level undecided while the clear is", 0, b.unit.known[0]);
  expect("the model clears on its own status", 0, b.unit.stat.trip[0]);
  expect("hold undecided for a clear next to a tick", 0, b.unit.hold_known[0]);
  b.in.core_known[1] = true;
  b.to(31 + 8 + 16);
  expect("level decided again after the ramp", 1, b.unit.known[0]);
  b.to(100);
  expect("hold still undecided in the hold", 0, b.unit.hold_known[0]);
  b.to(300);
  expect("hold decided a tick after it ran out", 1, b.unit.hold_known[0]);

  // A decided core that is not done holds the clear off whatever the others show
  alert_bench d;
  d.in.port[0] = true;
  d.to(12);
  d.in.port[0] = false;
  d.in.ratio = {40, 20, 20, 20};
  d.in.core_known[1] = false;
  d.to(60);
  expect("an undecided core behind a decided wait", 1, d.unit.known[0]);
}

void test_alert_timers() {
  // Stuck: the cause flop takes the timer value held in the cycle before.
  // Filter 1, port from 0, filtered from 2, ticks 9, 19 and 29 step the
  // timer to 1, 2 and 3, so the cause rises in 31.
  alert_bench b;
  b.cfg.valert.stuck_timeout = 2;
  b.in.port[1] = true;
  b.to(30);
  expect("no stuck cause in the cycle after the third tick", 0, b.unit.safe_stuck[1]);
  b.step();
  expect("stuck cause a cycle after the tick that passes the timeout", 1, b.unit.safe_stuck[1]);
  b.in.port[1] = false;                        // filtered low in 33
  b.to(33);
  expect("stuck cause held while filtered", 1, b.unit.safe_stuck[1]);
  b.step();
  expect("stuck cause falls with the filtered alert", 0, b.unit.safe_stuck[1]);

  // Handoff: alert down from cycle 4 (filtered low from 6), core 0 never
  // done. The timer counts ticks 9, 19, 29 and 39 and holds 4, above 3, in 40.
  alert_bench h;
  h.cfg.valert.handoff_timeout = 3;
  h.in.port[0] = true;
  h.to(4);
  h.in.port[0] = false;
  h.in.ratio = {40, 20, 20, 20};
  h.to(40);
  expect("no handoff cause in the cycle after the tick", 0, h.unit.safe_handoff[0]);
  h.step();
  expect("handoff cause a cycle after the tick that passes the timeout", 1, h.unit.safe_handoff[0]);
  expect("trip held through the handoff fault", 1, h.unit.stat.trip[0]);
  h.in.clk_fault[0] = true;                    // done in 41, registered in 42
  h.step();
  expect("handoff cause held while done is registered", 1, h.unit.safe_handoff[0]);
  expect("trip held while done is registered", 1, h.unit.stat.trip[0]);
  h.step();
  expect("handoff completes once the core is a core fault", 0, h.unit.stat.trip[0]);
  expect("handoff cause goes with the core fault", 0, h.unit.safe_handoff[0]);
}

void test_alert_enable() {
  alert_bench b;
  b.cfg.valert.enable = {true, false};
  b.in.port = {true, true};
  b.to(20);
  expect("synchronizer runs on a disabled rail", 1, b.unit.stat.alert[1]);
  expect("no trip on a disabled rail", 0, b.unit.stat.trip[1]);
  expect("no filtered alert on a disabled rail", 0, b.unit.stat.filtered[1]);
  expect("trip on the enabled rail", 1, b.unit.stat.trip[0]);

  // Disabling the tripped rail clears trip, hold, caps and timers
  b.cfg.valert.enable = {false, false};
  b.step();
  expect("disable clears the trip", 0, b.unit.stat.trip[0]);
  expect("disable clears the level", 0, b.unit.droop_level[0]);
  expect("disable leaves no hold", 0, b.unit.vfseq_hold[0]);
  b.to(30);
  expect("caps released after the disable", 0xff, b.unit.pub.cap[0]);
  expect("no freeze after the disable", 0, b.unit.pub.freeze[0]);
  b.cfg.valert.enable = {true, true};
  b.to(34);
  expect("an alert held across the enable trips", 1, b.unit.stat.trip[0]);
}

// The alert level in the throttle maximum and the release ramp, with the
// droop levels off
void test_alert_ramp() {
  lm::model_size size;
  size.cores = 2;
  size.rails = 1;
  lm::config cfg = reset_config(size);
  cfg.ctrl.en_block = true;
  cfg.ctrl.en_droop = false;
  cfg.droop.ramp_dwell = 3;
  lm::fast_model fast;
  fast.reset(size);
  fast.prot = 0;
  lm::port_in in(size);
  const std::vector<uint32_t> vmodel(1, 120 * 16), need(1, 100), curr(1, 0);
  const std::vector<bool> clear(2, false);
  const std::vector<int> valid(1, 1);
  const std::vector<lm::rail_hold> free(1);
  auto step = [&](uint32_t alert) {
    fast.alert_level.assign(1, alert);
    const std::vector<uint32_t> level(2, alert);
    fast.cycle(cfg, in, vmodel, need, need, curr, level, 1, valid, clear, free);
  };
  step(0);
  expect("no throttle before the alert", 0, fast.throttle_q[0]);
  step(5);
  expect("alert level at the output the cycle after", 5, fast.throttle_q[1]);
  step(5);
  step(0);
  expect("ramp starts from the alert level", 5, fast.throttle_q[0]);
  step(0);
  expect("ramp dwell", 5, fast.throttle_q[0]);
  step(0);
  expect("ramp dwell, second cycle", 5, fast.throttle_q[0]);
  step(0);
  expect("ramp first step", 4, fast.throttle_q[0]);
  for (int k = 0; k < 2; k++) step(0);
  expect("ramp holds the dwell after its first step", 4, fast.throttle_q[0]);
  step(0);
  expect("ramp second step", 3, fast.throttle_q[0]);

  // The first cycle with en_droop clear loads the ramp with the alert level,
  // so a ramp still stepping down loses the rest of it
  cfg.ctrl.en_droop = true;
  step(5);
  step(0);
  expect("ramp from the alert level with en_droop set", 5, fast.throttle_q[0]);
  cfg.ctrl.en_droop = false;
  step(0);
  expect("output of the ramp before the load", 5, fast.throttle_q[0]);
  step(0);
  expect("ramp loaded with the alert level in the first cycle with en_droop clear", 0, fast.throttle_q[0]);
}

void test_alert_faults() {
  lm::model_size size;
  size.cores = 4;
  size.rails = 2;
  lm::safe_model safe;
  safe.reset(size);
  lm::safe_inputs in;
  in.enabled = true;
  in.throttle = 6;
  in.stamp = 3;
  in.core_cause.assign(size.cores, 0);
  in.core_unknown.assign(size.cores, 0);
  in.rail_cause.assign(size.rails, 0);
  in.rail_unknown.assign(size.rails, 0);
  in.core_clr.assign(size.cores, 0);
  in.rail_clr.assign(size.rails, 0);
  const uint8_t stuck = 1u << lm::kRailAlertStuck, handoff = 1u << lm::kRailHandoff;

  // A handoff fault on rail 1 and a clock timeout on core 0 in one cycle:
  // code 7 is logged before code 12
  in.rail_cause[1] = handoff;
  in.core_cause[0] = 1u << lm::kCoreClkTimeout;
  safe.cycle(in);
  in.core_cause[0] = 0;
  lm::safe_view v = safe.view(safe.states.front());
  expect("handoff fault recorded", handoff, v.rail_fault[1]);
  expect("handoff fault puts the rail in fail-safe", 1, v.rail_failsafe[1]);
  expect("its cores take the fail-safe throttle", 1, v.core_failsafe[3]);
  for (int k = 0; k < 4; k++) safe.cycle(in);
  v = safe.view(safe.states.front());
  expect("two entries logged", 2, v.count);
  expect("clock timeout first", 7, safe.states.front().log[0].code);
  expect("handoff second", 12, safe.states.front().log[1].code);
  expect("handoff entry index", 1, safe.states.front().log[1].index);

  // Cleared with the cause present, raised again
  in.rail_clr[1] = handoff;
  safe.cycle(in);
  in.rail_clr[1] = 0;
  safe.cycle(in);
  v = safe.view(safe.states.front());
  expect("handoff raised again while its cause holds", handoff, v.rail_fault[1]);

  // Stuck alert on rail 0, code 11
  in.rail_cause[0] = stuck;
  for (int k = 0; k < 4; k++) safe.cycle(in);
  v = safe.view(safe.states.front());
  expect("stuck alert recorded", stuck, v.rail_fault[0]);
  expect("stuck alert puts the rail in fail-safe", 1, v.rail_failsafe[0]);
  expect("stuck alert logged with code 11", 11, safe.states.front().log.back().code);
}

int main() {
  test_table();
  test_alloc();
  test_leakage();
  test_limit();
  test_current_loop();
  test_therm();
  test_therm_filter();
  test_fast();
  test_fast_warmup();
  test_fast_warmup_shift();
  test_fast_vnet();
  test_own_drop();
  test_didt();
  test_agb();
  test_checks();
  test_margin_checks();
  test_table_adoption();
  test_safe();
  test_alert_regs();
  test_alert_status();
  test_alert_loop();
  test_alert_alloc();
  test_alert_latency();
  test_alert_capture();
  test_alert_tick_cycle();
  test_alert_retrip();
  test_alert_handoff();
  test_alert_undecided();
  test_alert_timers();
  test_alert_enable();
  test_alert_ramp();
  test_alert_faults();
  if (failures == 0 && checks > 0) {
    std::printf("PASS model_unit: %d checks\n", checks);
    return 0;
  }
  std::printf("FAIL model_unit: %d of %d checks failed\n", failures, checks);
  return 1;
}
