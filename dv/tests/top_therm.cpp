// Thermal intake tests at the top level.
#include <cstdio>
#include <vector>

#include "lm_model_impl.h"
#include "lm_regs.h"
#include "top_env.h"

namespace lm {
namespace {

// FILTER STEP ACROSS THE CODE RANGE
// Every core is enabled with a low code, which initializes its filter, and
// then given code 1023 for one pass. The published step must be the one of
// the reference model's filter, and lie between the old value and 1023 x 16.
struct FilterCase {
  uint32_t shift;
  uint32_t low_code;
  uint32_t temp;  // hand value of the step, u10.4
};

int therm_filter_step(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  TopConfig& cfg = env.cfg;
  cfg.ctrl = kEnBlock;
  cfg.therm_range = 0 | (1023u << LM_THERM_RANGE_HI_SHIFT);

  std::vector<uint32_t> code(kNumCores, 512);
  const int drive = h.add_callback(Stage::kStimulus, [&](Harness& hh) {
    for (unsigned c = 0; c < kNumCores; ++c) hh.in().therm_lm_code[c] = code[c];
  });
  env.start(cfg.boot_vcode, cfg.tables[0].ratio[0]);
  env.program(cfg);
  env.commit();

  const FilterCase cases[] = {{7, 3, 176}, {6, 1, 272}, {5, 0, 512}};
  for (const FilterCase& test : cases) {
    // The unit disabled for one interval clears every core's filter
    cfg.therm_ctrl = (cfg.therm_ctrl & ~LM_THERM_CTRL_FILT_SHIFT_MASK) | test.shift;
    cfg.ctrl = kEnBlock;
    env.write(LM_THERM_CTRL, cfg.therm_ctrl);
    env.write(LM_CTRL, cfg.ctrl);
    env.commit();
    code.assign(kNumCores, test.low_code);

    // Enabled at the next apply, the low code at this tick and the next
    cfg.ctrl = kEnBlock | kEnTherm;
    env.write(LM_CTRL, cfg.ctrl);
    env.commit();
    h.check(h.step_to_tick(), "tick after the enable");
    h.step(cfg.interval_cycles / 2);
    code.assign(kNumCores, 1023);

    // Expected values from the reference model's filter
    config model_cfg;
    model_cfg.ctrl.en_block = model_cfg.ctrl.en_therm = true;
    model_cfg.therm.filt_shift = test.shift;
    model_cfg.therm.range_lo = 0;
    model_cfg.therm.range_hi = 1023;
    therm_model reference;
    reference.reset(model_size());
    reference.start_pass(model_cfg, std::vector<uint32_t>(kNumCores, test.low_code));
    reference.publish();
    const uint32_t initial = reference.pub.temp[0];
    reference.start_pass(model_cfg, std::vector<uint32_t>(kNumCores, 1023));
    reference.publish();
    const uint32_t expected = reference.pub.temp[0];
    h.check(initial == 16 * test.low_code, "shift %u: model initializes f to %u (%u)", test.shift,
            16 * test.low_code, initial);
    h.check(expected == test.temp, "shift %u: model step from %u is %u (%u)", test.shift, initial,
            test.temp, expected);

    // The pass of the low code is published at this tick, the step at the next
    h.check(h.step_to_tick(), "tick publishing the low code");
    unsigned wrong = 0;
    for (unsigned c = 0; c < kNumCores; ++c) {
      const uint32_t temp = env.read(LM_THERM_TEMP(c)) & LM_THERM_TEMP_TEMP_MASK;
      if (temp != initial && wrong++ < 4) {
        h.check(false, "shift %u: core %u THERM_TEMP %u after the low code, expected %u", test.shift, c,
                temp, initial);
      }
    }
    h.check(h.step_to_tick(), "tick publishing the step");
    for (unsigned c = 0; c < kNumCores; ++c) {
      const uint32_t temp = env.read(LM_THERM_TEMP(c)) & LM_THERM_TEMP_TEMP_MASK;
      if (temp != expected && wrong++ < 8) {
        h.check(false, "shift %u: core %u THERM_TEMP %u after code 1023, expected %u", test.shift, c,
                temp, expected);
      }
    }
    h.check(wrong == 0, "shift %u: every core's THERM_TEMP as the model gives (%u wrong)", test.shift, wrong);
  }
  h.remove_callback(drive);
  return env.finish();
}

}  // namespace

RegisterTest register_therm_filter_step("therm_filter_step", therm_filter_step);

}  // namespace lm
