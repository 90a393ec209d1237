// Top-level test environment: harness, plant, port checker and register setup.
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "lm_regs.h"
#include "lm_model.h"
#include "model_hook.h"
#include "plant.h"
#include "top_char.h"
#include "workload.h"

namespace lm {

// TEST ARGUMENTS
struct TestArgs {
  int argc = 0;
  char** argv = nullptr;
  std::string test;
  std::string cases_dir = "dv/tests/cases";
  std::string report;  // report file of a target measurement
  uint64_t seed = 1;
  bool full = false;  // long version of a measurement
  bool model = false;  // compare with the reference model every cycle
};

// LEVEL-1 REFERENCE
// The level-1 register is programmed only when the header has it, so the
// tests build against a register map without it.
#ifdef LM_SNS_L1
constexpr bool kHaveLevel1Ref = true;
constexpr uint32_t kLevel1WindowReset = (LM_SNS_L1_RESET >> 16) & 0xFFFF;
constexpr uint32_t kLevel1RefReset = LM_SNS_L1_RESET & 1;
#else
constexpr bool kHaveLevel1Ref = false;
constexpr uint32_t kLevel1WindowReset = 0;
constexpr uint32_t kLevel1RefReset = 0;
#endif
constexpr uint32_t kLevel1RefNeed = 0;
constexpr uint32_t kLevel1RefVnet = 1;

// HEAVY-LOAD GUARDBAND
// Firmware guardband of the runs at ratio 164 on the vector workload. Level 2
// sits on need at the core's own voltage, and there the rail's IR drop and
// the core's own drop take about 7 codes off the guardband, so at the reset
// 12 codes the cores would sit below the level-2 release margin and, at the
// sustained limit, on the level-1 assert of the loop runs.
constexpr uint32_t kHeavyLoadGuardband = 14;

// CONFIGURATION WRITTEN BY THE TESTS
// Register fields as the tests program them, with values for a working block
// in closed loop with the plant.
struct TopConfig {
  uint32_t ctrl = 0;
  uint32_t interval_cycles = kIntervalCyclesReset;

  uint32_t vote = 2;
  uint32_t base_shift = 4;
  uint32_t range_limit = 16;
  uint32_t freeze_max = 256;
  uint32_t warmup = 4;
  uint32_t range_lo = 0;
  uint32_t range_hi = 0;
  uint32_t stuck_window = 4096;
  // Signed voltage codes. The tests keep level 1 on need at 8 and 10 codes
  // unless they take the reset level-1 setting with reset_level1().
  int32_t margin_set[2] = {8, 4};
  int32_t margin_rel[2] = {10, 6};
  uint32_t l1_ref = 0;  // 0 need, 1 Vnet
  uint32_t l1_window = kLevel1WindowReset;
  std::vector<uint32_t> sensor_off = std::vector<uint32_t>(kNumCores, 0);
  std::vector<uint32_t> k_gain = std::vector<uint32_t>(kNumRails, 256);
  std::vector<uint32_t> ir_gain = std::vector<uint32_t>(kNumRails, 0);
  std::vector<uint32_t> own_gain = std::vector<uint32_t>(kNumRails, 0);
  std::vector<uint32_t> own_worst = std::vector<uint32_t>(kNumRails, 0);  // u4.4 codes

  uint32_t throttle_l1 = 2;
  uint32_t throttle_l2 = 7;
  uint32_t stretch_hold = 8;
  uint32_t ramp_dwell = 64;

  uint32_t therm_ctrl = 0x20000062;
  uint32_t therm_warn = 0x029402A8;
  uint32_t therm_high = 0x02E402F8;
  uint32_t therm_crit = 0x03200348;
  uint32_t therm_range = 0x03E80008;

  std::vector<uint32_t> coef = std::vector<uint32_t>(16, 0);
  std::vector<uint32_t> leak = std::vector<uint32_t>(64, 0);
  uint32_t dyn_shift = 24;
  std::vector<uint32_t> gain_init = std::vector<uint32_t>(kNumRails, 0x4000);
  uint32_t cal_log2 = 4;
  uint32_t cal_step_shift = 2;
  uint32_t tel_timeout = 8;

  uint32_t sust_limit = 100000;
  uint32_t burst_limit = 120000;
  uint32_t sust_shift = 10;
  uint32_t burst_shift = 5;
  uint32_t sust_kp = 64, sust_ki = 128, trim_ki = 1, trim_range = 2000;
  uint32_t burst_kp = 64, burst_ki = 128;
  uint32_t curr_kp = 128, curr_ki = 384;
  uint32_t therm_kp = 16, therm_ki = 64;
  uint32_t aw_margin = 16;
  uint32_t pkg_max = 0xFFFF;
  std::vector<uint32_t> curr_limit = std::vector<uint32_t>(kNumRails, 0xFFFF);
  std::vector<uint32_t> temp_limit = std::vector<uint32_t>(kNumCores, 0x3C0);
  std::vector<uint32_t> core_max = std::vector<uint32_t>(kNumCores, 0xFF);
  std::vector<uint32_t> request = std::vector<uint32_t>(kNumCores, 40);
  std::vector<uint32_t> weight = std::vector<uint32_t>(kNumCores, 16);
  std::vector<uint32_t> floor = std::vector<uint32_t>(kNumCores, 40);

  std::vector<VfTable> tables;
  std::vector<uint32_t> guardband = std::vector<uint32_t>(kNumRails, 12);
  uint32_t vmin = 110, vmax = 230, boot_vcode = 170;
  uint32_t slew = 4, slew_step = 0;
  uint32_t vr_timeout = 0x4000, clk_timeout = 0x1000;
  uint32_t vmean_spacing = 32, vmean_log2 = 4;
  uint32_t failsafe_ratio = 40, failsafe_vcode = 180, failsafe_throttle = 4;
};

// Level-1 reference, margins and window at their reset values
void reset_level1(TopConfig& config);

// Own-drop register fields from a local resistance and a largest drop
uint32_t own_gain_code(double ohm, uint32_t interval_cycles);
uint32_t own_worst_code(double mv);

// Value of +name=value on the command line, "" for a bare +name, or nullptr
const char* plusarg(const TestArgs& args, const char* name);
// Level-1 setting over the one in the configuration, from +l1_window=W and
// +l1_margins=SET/RELEASE. Returns true when either was given.
bool level1_plusargs(const TestArgs& args, TopConfig& config);

// CTRL bits
enum : uint32_t {
  kEnBlock = 1u << 0,
  kEnDroop = 1u << 1,
  kEnTherm = 1u << 2,
  kEnPmeter = 1u << 3,
  kEnCal = 1u << 4,
  kEnLimit = 1u << 5,
  kEnAlloc = 1u << 6,
  kEnVfseq = 1u << 7,
};

// PORT CHECKER
// Follows the regulator and clock handshakes from the ports alone and checks
// every cycle that no core runs above fmax of its rail's safe voltage, that
// requests hold their values until acknowledged, and that the plant saw no
// timing failure.
class PortChecker {
 public:
  PortChecker(Harness& harness, const Plant& plant);
  void start(const std::vector<VfTable>& tables,
             const std::vector<uint32_t>& vcode,
             const std::vector<uint32_t>& ratio);
  void set_tables(const std::vector<VfTable>& tables) { tables_ = tables; }
  // Failures while the check was off are not reported when it is turned on.
  void set_timing_check(bool on) {
    if (on && !timing_check_) timing_seen_ = plant_.timing_failures();
    timing_check_ = on;
  }
  uint64_t invariant_violations() const { return invariant_violations_; }
  uint64_t handshake_violations() const { return handshake_violations_; }
  uint32_t acked_code(unsigned rail) const { return rails_[rail].acked; }
  uint32_t safe_code(unsigned rail) const;
  uint32_t exposure(unsigned core) const;

 private:
  struct Channel {
    bool open = false;
    uint32_t acked = 0;
    uint32_t value = 0;
    uint32_t slew = 0;
    unsigned holdoff = 0;
  };
  void on_edge();
  void follow(Channel& channel, bool req, uint32_t value, uint32_t slew,
              bool ack, const char* what, unsigned index);

  Harness& harness_;
  const Plant& plant_;
  std::vector<VfTable> tables_;
  std::vector<Channel> rails_;
  std::vector<Channel> cores_;
  uint64_t invariant_violations_ = 0;
  uint64_t handshake_violations_ = 0;
  uint64_t timing_seen_ = 0;
  bool timing_check_ = true;
  bool started_ = false;
};

// ENVIRONMENT
class TopEnv {
 public:
  explicit TopEnv(const TestArgs& args);

  Harness h;
  PlantParams params;
  std::unique_ptr<Plant> plant;
  std::unique_ptr<PortChecker> checker;
  TopConfig cfg;
  const TestArgs& args;
  std::unique_ptr<model> reference;
  std::unique_ptr<ModelHook> hook;
  MeterFit meter_fit;
  LocalFit local_fit;

  // Fuse values, driven from the reset that start() applies
  std::vector<int32_t> fuse_vf_offset = std::vector<int32_t>(kNumRails, 0);
  std::vector<int32_t> fuse_agb_min = std::vector<int32_t>(kNumRails, 0);
  std::vector<int32_t> fuse_agb_max = std::vector<int32_t>(kNumRails, 0);

  // Tables, sensor gains and range from the plant's physics, and meter
  // coefficients, leakage and the own drop from a bench characterization
  void default_config();
  // Own drop from the bench characterization, gain and worst case, kept
  // with the meter off too
  void program_own_drop();
  void characterized_own_drop();
  void own_drop_overrides();
  bool own_without_meter = false;

  // Reset the block with the plant at the given state, then release.
  void start(uint32_t vcode, uint32_t ratio);
  void program(const TopConfig& config);
  void program_requests(const TopConfig& config);
  // Sets COMMIT and steps past the next tick. Returns the APPLY_STATUS read
  // after it and checks that the apply was taken.
  uint32_t commit(bool expect_taken = true);
  // Full bring-up: reset, program, commit, enable and wait for the end of the
  // reset protection. Returns false on a time-out.
  bool bring_up(uint32_t enables);
  bool wait_protection_off(uint64_t limit);

  uint32_t read(uint32_t addr);
  void write(uint32_t addr, uint32_t value);

  bool load_workload(const std::string& name, Workload& workload);
  // Writes a line to the report file and to stdout.
  void report(const std::string& line);

  // Final verdict including the checker's totals.
  int finish();
  // With --model, print the model's figures and check on `where` that it
  // agreed. A run inside a larger test names itself in `what`.
  bool model_agrees(Harness& where, const char* what);
  // Verdict of a run inside a larger test, checked on `where` and named in
  // `what`: its failed checks, RTL assertion failures, the agents' protocol
  // errors and, with --model, the model's agreement.
  bool run_held(Harness& where, const char* what);

  // Sensor code the block would see at the given die voltage on a core.
  uint32_t code_at_mv(unsigned core, double mv) const;

  // Requests with the limit loops off: every core's target is its request
  // clamped to the table, so the settled state is known from the
  // configuration alone.
  void set_requests(const std::vector<uint32_t>& request);
  uint32_t expected_target(unsigned core) const;
  uint32_t expected_vcode(unsigned rail) const;
  // Steps until every handshake is closed and every core and rail sits at its
  // expected value. Returns false on a time-out.
  bool wait_settled(uint64_t limit);
  bool settled() const;

  // Assert threshold of a sensor from its baseline and need as read through
  // the status registers.
  uint32_t assert_threshold(unsigned core, unsigned level);
  // Drive a sensor code from this cycle on, or return it to the plant.
  void force_code(unsigned core, uint32_t code);
  void release_code(unsigned core);

  // Counters of the rails, read through the status registers.
  std::vector<uint32_t> droop_events(unsigned level);

 private:
  std::string report_text_;
};

// Mean sensor code of a core over the next cycles, stepping the harness
double mean_code(TopEnv& env, unsigned core, unsigned cycles);

// TEST REGISTRY
using TestFunction = std::function<int(const TestArgs&)>;
std::map<std::string, TestFunction>& test_registry();

struct RegisterTest {
  RegisterTest(const std::string& name, TestFunction function) {
    test_registry()[name] = std::move(function);
  }
};

}  // namespace lm
