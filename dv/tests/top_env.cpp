// Top-level test environment: harness, plant, port checker and register setup.
#include "top_env.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>

#include "lm_regs.h"
#include "top_char.h"

namespace lm {

std::map<std::string, TestFunction>& test_registry() {
  static std::map<std::string, TestFunction> registry;
  return registry;
}

// PORT CHECKER
PortChecker::PortChecker(Harness& harness, const Plant& plant)
    : harness_(harness), plant_(plant), rails_(kNumRails), cores_(kNumCores) {}

void PortChecker::start(const std::vector<VfTable>& tables,
                        const std::vector<uint32_t>& vcode,
                        const std::vector<uint32_t>& ratio) {
  tables_ = tables;
  for (unsigned r = 0; r < kNumRails; ++r) rails_[r] = Channel{false, vcode[r], vcode[r], 0, 0};
  for (unsigned c = 0; c < kNumCores; ++c) cores_[c] = Channel{false, ratio[c], ratio[c], 0, 0};
  timing_seen_ = plant_.timing_failures();
  if (!started_) {
    started_ = true;
    harness_.add_callback(Stage::kChecker, [this](Harness&) { on_edge(); });
  }
}

uint32_t PortChecker::safe_code(unsigned rail) const {
  const Channel& channel = rails_[rail];
  return channel.open ? std::min(channel.acked, channel.value) : channel.acked;
}

uint32_t PortChecker::exposure(unsigned core) const {
  const Channel& channel = cores_[core];
  return channel.open ? std::max(channel.acked, channel.value) : channel.acked;
}

void PortChecker::follow(Channel& channel, bool req, uint32_t value,
                         uint32_t slew, bool ack, const char* what,
                         unsigned index) {
  const bool reset = harness_.in_reset();
  if (channel.holdoff > 0) {
    if (channel.holdoff == 1 && req && !reset) {
      ++handshake_violations_;
      harness_.check(false, "%s %u request high two cycles after its acknowledge",
                     what, index);
    }
    --channel.holdoff;
  } else if (!channel.open && req && !reset) {
    channel.open = true;
    channel.value = value;
    channel.slew = slew;
  } else if (channel.open && req && !reset) {
    if (value != channel.value || slew != channel.slew) {
      ++handshake_violations_;
      harness_.check(false, "%s %u request changed from %u to %u before its acknowledge",
                     what, index, channel.value, value);
    }
  }
  // A transfer cut off by a block reset stays open until the agent answers.
  if (ack && channel.open) {
    channel.acked = channel.value;
    channel.open = false;
    channel.holdoff = 2;
  }
}

void PortChecker::on_edge() {
  const TopOutputs& out = harness_.out();
  const TopInputs& in = harness_.in();

  for (unsigned r = 0; r < kNumRails; ++r) {
    follow(rails_[r], out.lm_vr_req[r] != 0, out.lm_vr_code[r], out.lm_vr_slew[r],
           in.vr_lm_ack[r] != 0, "regulator", r);
  }
  for (unsigned c = 0; c < kNumCores; ++c) {
    follow(cores_[c], out.lm_clk_req[c] != 0, out.lm_clk_ratio[c], 0,
           in.clk_lm_ack[c] != 0, "clock", c);
  }

  // Invariant on the state after this cycle's acknowledges
  std::vector<uint32_t> fmax(kNumRails);
  for (unsigned r = 0; r < kNumRails; ++r) {
    fmax[r] = tables_[r].fmax(safe_code(r), in.fuse_lm_vf_offset[r]);
  }
  int first_bad = -1;
  for (unsigned c = 0; c < kNumCores; ++c) {
    if (exposure(c) > fmax[rail_of_core(c)]) {
      if (first_bad < 0) first_bad = static_cast<int>(c);
      ++invariant_violations_;
    }
  }
  if (first_bad >= 0) {
    const unsigned c = static_cast<unsigned>(first_bad);
    const unsigned r = rail_of_core(c);
    harness_.check(false, "core %u exposure %u above fmax %u of rail %u safe code %u", c,
                   exposure(c), fmax[r], r, safe_code(r));
  } else {
    harness_.check(true, "invariant");
  }

  if (timing_check_) {
    const uint64_t failures = plant_.timing_failures();
    if (failures != timing_seen_) {
      harness_.check(false, "timing failure in the plant, core %u first at cycle %llu",
                     plant_.first_failure_core(),
                     static_cast<unsigned long long>(plant_.first_failure_cycle()));
      timing_seen_ = failures;
    } else {
      harness_.check(true, "no timing failure");
    }
  }
}

// ENVIRONMENT
TopEnv::TopEnv(const TestArgs& test_args) : h(test_args.argc, test_args.argv), args(test_args) {
  params.scale_sensors_to_width(kSensorW);
  plant.reset(new Plant(h, params, test_args.seed));
  checker.reset(new PortChecker(h, *plant));
  if (test_args.model) {
    reference.reset(new model(model_size()));
    hook.reset(new ModelHook(h, *reference));
  }
  default_config();
}

// Own-drop registers from +own_gain=H and +own_worst=D (sixteenths of a
// code), for every rail. +own_off leaves both at their reset value of 0.
void TopEnv::own_drop_overrides() {
  if (plusarg(args, "own_off")) {
    for (unsigned r = 0; r < kNumRails; ++r) {
      cfg.own_gain[r] = (LM_SNS_OWN_RESET & LM_SNS_OWN_GAIN_MASK) >> LM_SNS_OWN_GAIN_SHIFT;
      cfg.own_worst[r] = (LM_SNS_OWN_RESET & LM_SNS_OWN_WORST_MASK) >> LM_SNS_OWN_WORST_SHIFT;
    }
  }
  if (const char* gain = plusarg(args, "own_gain")) {
    cfg.own_gain.assign(kNumRails, static_cast<uint32_t>(std::strtoul(gain, nullptr, 0)));
    own_without_meter = true;
  }
  if (const char* worst = plusarg(args, "own_worst")) {
    cfg.own_worst.assign(kNumRails, static_cast<uint32_t>(std::strtoul(worst, nullptr, 0)));
    own_without_meter = true;
  }
}

void TopEnv::characterized_own_drop() {
  for (unsigned r = 0; r < kNumRails; ++r) {
    cfg.own_gain[r] = own_gain_code(local_fit.ohm[r], cfg.interval_cycles);
    cfg.own_worst[r] = own_worst_code(local_fit.worst_mv[r]);
  }
  own_drop_overrides();
}

void TopEnv::program_own_drop() {
  characterized_own_drop();
  own_without_meter = true;
}

uint32_t TopEnv::code_at_mv(unsigned core, double mv) const {
  const double code = plant->sensor_code_at(core, mv);
  const double full = static_cast<double>((1u << kSensorW) - 1);
  return static_cast<uint32_t>(std::lround(std::max(0.0, std::min(full, code))));
}

void TopEnv::default_config() {
  cfg = TopConfig();
  cfg.tables = characterize_tables(h, params, kTableMarginMv);

  const double full = static_cast<double>((1u << kSensorW) - 1);
  const uint32_t k = static_cast<uint32_t>(std::lround(params.sensor_k * 256.0));
  for (unsigned r = 0; r < kNumRails; ++r) {
    cfg.k_gain[r] = std::min<uint32_t>(k, 1023);
    cfg.ir_gain[r] = static_cast<uint32_t>(
        std::lround(params.rails[r].r_ohm * 100.0 * 65536.0));
  }
  const double lo = params.sensor_k * 450.0 / 5.0 + params.sensor_offset;
  const double hi = params.sensor_k * 1300.0 / 5.0 + params.sensor_offset;
  cfg.range_lo = static_cast<uint32_t>(std::max(1.0, std::floor(lo)));
  cfg.range_hi = static_cast<uint32_t>(std::min(full - 1, std::ceil(hi)));

  // Meter coefficients, their shift and the leakage table from a bench
  // characterization of the die, not from the plant's constants.
  const MeterFit fit = characterize_meter(h, params, cfg.dyn_shift);
  for (unsigned e = 0; e < kNumEvents; ++e) cfg.coef[e] = fit.coef[e];
  cfg.dyn_shift = fit.dyn_shift;
  cfg.leak = fit.leak;
  meter_fit = fit;

  // Own drop from the same bench copy. The largest drop is taken at the top
  // of the tables, the top of the voltage range and a hot die, over the
  // workloads the tests run for long. Firmware programs it as it does the IR
  // gain, and a test asks for the reset value with +own_off.
  std::vector<Workload> loads(3);
  std::vector<const Workload*> load_list;
  const char* names[] = {"vector", "compute", "bursty"};
  for (unsigned i = 0; i < loads.size(); ++i) {
    if (load_workload(names[i], loads[i])) load_list.push_back(&loads[i]);
  }
  local_fit = characterize_local(h, params, load_list, 5.0 * cfg.vmax, cfg.tables[0].ratio[31], 110.0);
  characterized_own_drop();

  const double codes_per_cycle =
      params.slew_mv_per_us[cfg.slew] / 5.0 * (kCyclePs * 1e-6);
  cfg.slew_step = static_cast<uint32_t>(std::lround(codes_per_cycle * 65536.0));
}

void TopEnv::start(uint32_t vcode, uint32_t ratio) {
  std::vector<uint32_t> vcodes(kNumRails, vcode);
  std::vector<uint32_t> ratios(kNumCores, ratio);
  plant->init(vcodes, ratios, 60.0);
  plant->attach();
  checker->start(cfg.tables, vcodes, ratios);
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.in().fuse_lm_vf_offset[r] = fuse_vf_offset[r];
    h.in().fuse_lm_agb_min[r] = fuse_agb_min[r];
    h.in().fuse_lm_agb_max[r] = fuse_agb_max[r];
  }
  h.reset(8);
}

uint32_t TopEnv::read(uint32_t addr) {
  bool error = false;
  const uint32_t value = h.apb_read(addr, &error);
  h.check(!error, "read of 0x%04x gave PSLVERR", addr);
  return value;
}

void TopEnv::write(uint32_t addr, uint32_t value) {
  const bool error = h.apb_write(addr, value);
  h.check(!error, "write of 0x%08x to 0x%04x gave PSLVERR", value, addr);
}

void TopEnv::program_requests(const TopConfig& c) {
  for (unsigned core = 0; core < kNumCores; ++core) {
    write(LM_LIM_CORE(core), (c.temp_limit[core] & 0x3FF) | ((c.core_max[core] & 0xFF) << 16) |
                                 ((c.request[core] & 0xFF) << 24));
    write(LM_ALLOC_CORE(core), (c.weight[core] & 0xFF) | ((c.floor[core] & 0xFF) << 8));
  }
}

void TopEnv::program(const TopConfig& c) {
  write(LM_INTERVAL, c.interval_cycles);
  write(LM_SNS_CTRL, (c.vote & 0x7F) | ((c.base_shift & 0xF) << 8) | ((c.range_limit & 0xFF) << 16));
  write(LM_SNS_TIME, (c.freeze_max & 0xFFFF) | ((c.warmup & 0xFFFF) << 16));
  write(LM_SNS_RANGE, c.range_lo | (c.range_hi << 16));
  write(LM_SNS_STUCK, c.stuck_window & 0xFFFF);
  write(LM_SNS_MARGIN, (c.margin_set[0] & 0xFF) | ((c.margin_set[1] & 0xFF) << 8) |
                           ((c.margin_rel[0] & 0xFF) << 16) | ((static_cast<uint32_t>(c.margin_rel[1]) & 0xFF) << 24));
#ifdef LM_SNS_L1
  write(LM_SNS_L1, (c.l1_ref & 1) | ((c.l1_window & 0xFFFF) << LM_SNS_L1_WINDOW_SHIFT));
#endif
  for (unsigned w = 0; w < (kNumCores + 31) / 32; ++w) {
    uint32_t bits = 0;
    for (unsigned i = 0; i < 32 && 32 * w + i < kNumCores; ++i) {
      if (c.sensor_off[32 * w + i]) bits |= 1u << i;
    }
    write(LM_SNS_OFF(w), bits);
  }
  // The estimate comes from the meter. A block run without it would hold
  // every core at the worst-case drop of the hottest corner for the whole
  // run, so firmware leaves the own drop at reset then, unless the test
  // programs it itself.
  const bool own_on = (c.ctrl & kEnPmeter) != 0 || own_without_meter;
  for (unsigned r = 0; r < kNumRails; ++r) {
    write(LM_SNS_RAIL(r), (c.k_gain[r] & 0x3FF) | ((c.ir_gain[r] & 0xFFF) << 16));
    write(LM_SNS_OWN(r), own_on ? ((c.own_gain[r] << LM_SNS_OWN_GAIN_SHIFT) & LM_SNS_OWN_GAIN_MASK) |
                                      ((c.own_worst[r] << LM_SNS_OWN_WORST_SHIFT) & LM_SNS_OWN_WORST_MASK)
                                : LM_SNS_OWN_RESET);
  }
  write(LM_DROOP_CTRL, (c.throttle_l1 & 7) | ((c.throttle_l2 & 7) << 4) |
                           ((c.stretch_hold & 0xFF) << 8) | ((c.ramp_dwell & 0xFFFF) << 16));
  write(LM_THERM_CTRL, c.therm_ctrl);
  write(LM_THERM_WARN, c.therm_warn);
  write(LM_THERM_HIGH, c.therm_high);
  write(LM_THERM_CRIT, c.therm_crit);
  write(LM_THERM_RANGE, c.therm_range);

  write(LM_PM_CTRL, (c.dyn_shift & 0x1F) | ((c.cal_log2 & 0xF) << 8) |
                        ((c.cal_step_shift & 0xF) << 12) | ((c.tel_timeout & 0xFF) << 16));
  for (unsigned r = 0; r < kNumRails; ++r) write(LM_PM_GAIN_INIT(r), c.gain_init[r]);
  for (unsigned e = 0; e < kNumEvents; ++e) write(LM_PM_COEF(e), c.coef[e]);
  for (unsigned i = 0; i < 64; ++i) write(LM_PM_LEAK(i), c.leak[i]);

  write(LM_LIM_SUST_LIMIT, c.sust_limit);
  write(LM_LIM_BURST_LIMIT, c.burst_limit);
  write(LM_LIM_SHIFT, (c.sust_shift & 0x1F) | ((c.burst_shift & 0xF) << 8));
  write(LM_LIM_SUST_GAIN, c.sust_kp | (c.sust_ki << 16));
  write(LM_LIM_TRIM_KI, c.trim_ki);
  write(LM_LIM_TRIM_RANGE, c.trim_range);
  write(LM_LIM_BURST_GAIN, c.burst_kp | (c.burst_ki << 16));
  write(LM_LIM_CURR_GAIN, c.curr_kp | (c.curr_ki << 16));
  write(LM_LIM_THERM_GAIN, c.therm_kp | (c.therm_ki << 16));
  write(LM_LIM_PKG, (c.aw_margin & 0xFFFF) | (c.pkg_max << 16));
  for (unsigned r = 0; r < kNumRails; ++r) write(LM_LIM_CURR_LIMIT(r), c.curr_limit[r]);
  program_requests(c);

  for (unsigned r = 0; r < kNumRails; ++r) {
    write(LM_VF_GUARD(r), c.guardband[r]);
    for (unsigned p = 0; p < 32; ++p) {
      write(LM_VF_TABLE(r, p), c.tables[r].ratio[p] | (c.tables[r].vcode[p] << 8));
    }
  }
  write(LM_VF_VRANGE, c.vmin | (c.vmax << 8) | (c.boot_vcode << 16));
  write(LM_VF_SLEW, (c.slew & 7) | (c.slew_step << 16));
  write(LM_VF_TIMEOUT, c.vr_timeout | (c.clk_timeout << 16));
  write(LM_VF_VMEAN, c.vmean_spacing | (c.vmean_log2 << 16));
  write(LM_SAFE, c.failsafe_ratio | (c.failsafe_vcode << 8) | (c.failsafe_throttle << 16));
  write(LM_CTRL, c.ctrl);
}

uint32_t TopEnv::commit(bool expect_taken) {
  const uint32_t before = read(LM_APPLY_STATUS);
  write(LM_COMMIT, 1);
  h.check(h.step_to_tick(4 * 65536), "tick after COMMIT");
  const uint32_t after = read(LM_APPLY_STATUS);
  const uint32_t count_before = before >> 16;
  const uint32_t count_after = after >> 16;
  if (expect_taken) {
    h.check(count_after == ((count_before + 1) & 0xFFFF) && (after & 0xFF) == 0,
            "apply taken: APPLY_STATUS 0x%08x after 0x%08x", after, before);
  }
  return after;
}

bool TopEnv::wait_protection_off(uint64_t limit) {
  return h.step_until(
      [this] {
        for (unsigned c = 0; c < kNumCores; ++c) {
          if (h.out().lm_core_stretch[c] || h.out().lm_core_throttle[c] == 7) return false;
        }
        return true;
      },
      limit);
}

bool TopEnv::bring_up(uint32_t enables) {
  start(cfg.boot_vcode, cfg.tables[0].ratio[0]);
  cfg.ctrl = enables;
  program(cfg);
  commit();
  const bool off = wait_protection_off(200000);
  h.check(off, "reset protection ended after bring-up");
  if (off && (enables & kEnDroop) != 0) {
    const bool warm = h.step_until(
        [this] {
          for (unsigned c = 0; c < kNumCores; c += std::max(1u, kNumCores / 8)) {
            if ((read(LM_CORE_FLAGS(c)) & 2) == 0) return false;
          }
          return true;
        },
        200000);
    h.check(warm, "sensors warm after bring-up");
  }
  return off;
}

bool TopEnv::load_workload(const std::string& name, Workload& workload) {
  std::string error;
  const bool ok = workload.load(args.cases_dir + "/" + name + ".wl", &error);
  h.check(ok, "workload %s: %s", name.c_str(), error.c_str());
  return ok;
}

void TopEnv::report(const std::string& line) {
  std::printf("%s\n", line.c_str());
  report_text_ += line + "\n";
  if (!args.report.empty()) {
    std::ofstream file(args.report);
    file << report_text_;
  }
}

bool TopEnv::model_agrees(Harness& where, const char* what) {
  if (!reference) return true;
  const std::string label = what ? std::string("model, ") + what : std::string("model");
  std::printf("%s: %llu checks, %llu mismatches\n", label.c_str(),
              static_cast<unsigned long long>(reference->checks()),
              static_cast<unsigned long long>(reference->mismatch_count()));
  std::printf("%s: core-cycles unchecked, %llu admission, %llu droop, %llu protection, "
              "%llu fail-safe throttle\n", label.c_str(),
              static_cast<unsigned long long>(reference->fast_skipped(skip_kind::admission)),
              static_cast<unsigned long long>(reference->fast_skipped(skip_kind::droop)),
              static_cast<unsigned long long>(reference->fast_skipped(skip_kind::protection)),
              static_cast<unsigned long long>(reference->fast_skipped(skip_kind::failsafe)));
  std::printf("%s: %llu core-cycles checked against more than one droop state\n", label.c_str(),
              static_cast<unsigned long long>(reference->fast_ambiguous()));
  const threshold_writes writes = reference->fast_writes();
  std::printf("%s: %llu threshold writes, %llu with a need range, %llu with a baseline range\n", label.c_str(),
              static_cast<unsigned long long>(writes.total), static_cast<unsigned long long>(writes.need_range),
              static_cast<unsigned long long>(writes.baseline_range));
  // A test prints its own mismatches, a run inside one does not
  size_t shown = 0;
  for (const mismatch& m : reference->mismatches()) {
    if (!what || shown++ == 8) break;
    std::printf("%s: mismatch at interval %llu cycle %llu %s: expected 0x%llx seen 0x%llx\n", label.c_str(),
                static_cast<unsigned long long>(m.interval), static_cast<unsigned long long>(m.cycle),
                m.name.c_str(), static_cast<unsigned long long>(m.expected),
                static_cast<unsigned long long>(m.seen));
  }
  return where.check(reference->ok(), "%s agrees: %s", label.c_str(), reference->first_mismatch_text().c_str());
}

bool TopEnv::run_held(Harness& where, const char* what) {
  bool held = where.check(h.failures() == 0, "%s: %llu failed checks", what,
                          static_cast<unsigned long long>(h.failures()));
  held &= where.check(h.assertion_failures() == 0, "%s: %d RTL assertion failures", what, h.assertion_failures());
  held &= where.check(plant->protocol_errors() == 0, "%s: agents saw no protocol error (%llu)", what,
                      static_cast<unsigned long long>(plant->protocol_errors()));
  held &= model_agrees(where, what);
  return held;
}

int TopEnv::finish() {
  h.check(checker->handshake_violations() == 0, "handshake rules held (%llu violations)",
          static_cast<unsigned long long>(checker->handshake_violations()));
  h.check(checker->invariant_violations() == 0, "invariant held (%llu violations)",
          static_cast<unsigned long long>(checker->invariant_violations()));
  h.check(plant->protocol_errors() == 0, "agents saw no protocol error (%llu)",
          static_cast<unsigned long long>(plant->protocol_errors()));
  model_agrees(h, nullptr);
  std::printf("plant: %llu timing failures in %llu cycles, %llu stretched core cycles\n",
              static_cast<unsigned long long>(plant->timing_failures()),
              static_cast<unsigned long long>(plant->failure_cycles()),
              static_cast<unsigned long long>(plant->stretch_cycles()));
  return h.finish(args.test);
}

void TopEnv::set_requests(const std::vector<uint32_t>& request) {
  cfg.request = request;
  program_requests(cfg);
  commit();
}

uint32_t TopEnv::expected_target(unsigned core) const {
  const VfTable& table = cfg.tables[rail_of_core(core)];
  const uint32_t cap = std::min(cfg.core_max[core], cfg.request[core]);
  return std::min(std::max(cap, table.ratio[0]), table.ratio[31]);
}

uint32_t TopEnv::expected_vcode(unsigned rail) const {
  uint32_t top = 0;
  for (unsigned c = rail * kCoresPerRail; c < (rail + 1) * kCoresPerRail; ++c) {
    top = std::max(top, expected_target(c));
  }
  const int offset = h.in().fuse_lm_vf_offset[rail];
  const int vt = static_cast<int>(cfg.tables[rail].need(top, offset)) +
                 static_cast<int>(cfg.guardband[rail]);
  return static_cast<uint32_t>(std::min(std::max(vt, static_cast<int>(cfg.vmin)),
                                        static_cast<int>(cfg.vmax)));
}

bool TopEnv::settled() const {
  for (unsigned r = 0; r < kNumRails; ++r) {
    if (h.out().lm_vr_req[r] || plant->vr_busy(r)) return false;
    if (checker->acked_code(r) != expected_vcode(r)) return false;
  }
  for (unsigned c = 0; c < kNumCores; ++c) {
    if (h.out().lm_clk_req[c] || plant->clk_busy(c)) return false;
    if (checker->exposure(c) != expected_target(c)) return false;
  }
  return true;
}

bool TopEnv::wait_settled(uint64_t limit) {
  const bool ok = h.step_until([this] { return settled(); }, limit);
  if (!ok) {
    for (unsigned r = 0; r < kNumRails; ++r) {
      h.note("rail %u acked code %u, expected %u, request %u", r, checker->acked_code(r),
             expected_vcode(r), h.out().lm_vr_req[r]);
      h.note("rail %u status: VF_RAIL_VCODE 0x%08x NEED 0x%08x RAIL_FLAGS 0x%08x", r,
             read(LM_VF_RAIL_VCODE(r)), read(LM_VF_RAIL_NEED(r)), read(LM_RAIL_FLAGS(r)));
    }
    for (unsigned c = 0; c < kNumCores; c += std::max(1u, kCoresPerRail / 2)) {
      h.note("core %u status: CORE_RATIO 0x%08x CORE_FLAGS 0x%08x", c, read(LM_CORE_RATIO(c)),
             read(LM_CORE_FLAGS(c)));
    }
    for (unsigned c = 0; c < kNumCores; c += std::max(1u, kCoresPerRail / 2)) {
      h.note("core %u ratio %u, expected %u, request %u", c, checker->exposure(c),
             expected_target(c), h.out().lm_clk_req[c]);
    }
  }
  return ok;
}

uint32_t own_gain_code(double ohm, uint32_t interval_cycles) {
  const double gain = std::round(ohm * 655360.0 * 533.0 / interval_cycles);
  return static_cast<uint32_t>(std::max(0.0, std::min(4095.0, gain)));
}

// Rounded up, so the programmed drop is never below the measured one
uint32_t own_worst_code(double mv) {
  const double sixteenths = std::ceil(mv / 5.0 * 16.0);
  return static_cast<uint32_t>(std::max(0.0, std::min(255.0, sixteenths)));
}

void reset_level1(TopConfig& config) {
  config.margin_set[0] = static_cast<int8_t>(LM_SNS_MARGIN_RESET & 0xFF);
  config.margin_rel[0] = static_cast<int8_t>((LM_SNS_MARGIN_RESET >> 16) & 0xFF);
  config.l1_ref = kLevel1RefReset;
  config.l1_window = kLevel1WindowReset;
}

double mean_code(TopEnv& env, unsigned core, unsigned cycles) {
  double sum = 0;
  for (unsigned n = 0; n < cycles; ++n) {
    env.h.step();
    sum += env.plant->sensor_code(core);
  }
  return sum / cycles;
}

const char* plusarg(const TestArgs& args, const char* name) {
  const std::string flag = std::string("+") + name;
  const std::string prefix = flag + "=";
  for (int i = 1; i < args.argc; ++i) {
    if (args.argv[i] == flag) return "";
    if (std::string(args.argv[i]).compare(0, prefix.size(), prefix) == 0) return args.argv[i] + prefix.size();
  }
  return nullptr;
}

bool level1_plusargs(const TestArgs& args, TopConfig& config) {
  bool given = false;
  if (const char* window = plusarg(args, "l1_window")) {
    config.l1_window = static_cast<uint32_t>(std::strtoul(window, nullptr, 0));
    given = true;
  }
  if (const char* margins = plusarg(args, "l1_margins")) {
    char* rest = nullptr;
    config.margin_set[0] = static_cast<int32_t>(std::strtol(margins, &rest, 0));
    if (rest && *rest == '/') config.margin_rel[0] = static_cast<int32_t>(std::strtol(rest + 1, nullptr, 0));
    given = true;
  }
  return given;
}

uint32_t TopEnv::assert_threshold(unsigned core, unsigned level) {
  const unsigned rail = rail_of_core(core);
  const int64_t baseline = static_cast<int32_t>(read(LM_SNS_BASELINE(core)));
  const int64_t need = read(LM_VF_RAIL_NEED(rail)) & 0xFF;
  const int64_t k = cfg.k_gain[rail];
  const int64_t sum = baseline + k * (need + cfg.margin_set[level]);
  // Arithmetic shift rounds toward minus infinity, as the specification's floor.
  int64_t threshold = sum >= 0 ? sum / 256 : -((-sum + 255) / 256);
  threshold = std::max<int64_t>(0, std::min<int64_t>(threshold, 1 << kSensorW));
  return static_cast<uint32_t>(threshold);
}

void TopEnv::force_code(unsigned core, uint32_t code) {
  plant->force_sensor(core, code);
  h.in().sns_lm_code[core] = code;
}

void TopEnv::release_code(unsigned core) {
  plant->set_sensor_fault(core, SensorFault::kNone);
  h.in().sns_lm_code[core] = code_at_mv(core, plant->vdie_mv(rail_of_core(core)));
}

std::vector<uint32_t> TopEnv::droop_events(unsigned level) {
  std::vector<uint32_t> counts(kNumRails);
  for (unsigned r = 0; r < kNumRails; ++r) {
    counts[r] = read(level == 0 ? LM_DROOP_L1_EVENTS(r) : LM_DROOP_L2_EVENTS(r));
  }
  return counts;
}

}  // namespace lm
