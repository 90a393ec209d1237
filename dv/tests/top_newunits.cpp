// Wake request traffic for the scheduler tests.
#include "top_newunits.h"

namespace lm {

WakeTraffic::WakeTraffic(Harness& harness, uint64_t seed)
    : harness_(harness),
      rng_(seed),
      state_(2 * kNumCores, State::kIdle),
      left_(2 * kNumCores, 0),
      bits_(kNumCores, 0) {
  id_ = harness_.add_callback(Stage::kStimulus, [this](Harness&) { on_edge(); });
}

WakeTraffic::~WakeTraffic() { harness_.remove_callback(id_); }

void WakeTraffic::raise_all() {
  std::fill(bits_.begin(), bits_.end(), 3u);
  for (unsigned c = 0; c < kNumCores; ++c) harness_.in().core_lm_wake_req[c] = 3;
  for (unsigned i = 0; i < 2 * kNumCores; ++i) {
    state_[i] = State::kWaiting;
    left_[i] = 0;
  }
  raises_ += 2 * kNumCores;
}

void WakeTraffic::drop_all() {
  std::fill(bits_.begin(), bits_.end(), 0u);
  for (unsigned c = 0; c < kNumCores; ++c) harness_.in().core_lm_wake_req[c] = 0;
  std::fill(state_.begin(), state_.end(), State::kIdle);
}

bool WakeTraffic::all_granted() const {
  for (unsigned c = 0; c < kNumCores; ++c) {
    if (harness_.out().lm_core_wake_gnt[c] != 3) return false;
  }
  return true;
}

bool WakeTraffic::all_low() const {
  for (unsigned c = 0; c < kNumCores; ++c) {
    if (harness_.out().lm_core_wake_gnt[c] != 0 || harness_.in().core_lm_wake_req[c] != 0) return false;
  }
  return true;
}

// The requests are written whole every cycle, over whatever the plant's
// workload asked for.
void WakeTraffic::on_edge() {
  TopInputs& in = harness_.in();
  const TopOutputs& out = harness_.out();
  for (unsigned c = 0; c < kNumCores; ++c) in.core_lm_wake_req[c] = bits_[c];
  if (!in.rst_n) return;
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  for (unsigned i = 0; i < 2 * kNumCores; ++i) {
    const unsigned core = i / 2;
    const uint32_t bit = 1u << (i % 2);
    const bool granted = (out.lm_core_wake_gnt[core] & bit) != 0;
    ++left_[i];

    // A grant seen in the first three cycles belongs to the previous request
    if (state_[i] == State::kWaiting && granted && left_[i] > 3) {
      state_[i] = State::kGranted;
      left_[i] = 0;
    }
    if (!random_) continue;
    switch (state_[i]) {
      case State::kIdle:
        if (chance(rng_) < raise_) {
          bits_[core] |= bit;
          state_[i] = State::kWaiting;
          left_[i] = 0;
          ++raises_;
        }
        break;
      case State::kWaiting:
        if (chance(rng_) < withdraw_) {
          bits_[core] &= ~bit;
          state_[i] = State::kIdle;
          ++withdrawals_;
        }
        break;
      case State::kGranted:
        if (left_[i] > hold_max_ || chance(rng_) < 1.0 / hold_max_) {
          bits_[core] &= ~bit;
          state_[i] = State::kIdle;
        }
        break;
    }
  }
  for (unsigned c = 0; c < kNumCores; ++c) in.core_lm_wake_req[c] = bits_[c];
}

}  // namespace lm
