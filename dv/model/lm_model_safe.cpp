// Supervision model: records, fail-safe outputs, fault log and its interrupts.
#include <algorithm>

#include "lm_model_impl.h"

namespace lm {

namespace {

constexpr uint32_t kSafeCore = kSafeCoreBase;
constexpr uint32_t kSafeRail = kSafeRailBase;
constexpr uint32_t kSafePkg = kSafePkgAddr;
constexpr uint32_t kSafeLogStamp = kSafeLogStampAddr;
constexpr uint32_t kSafeLogEntry = kSafeLogEntryAddr;
constexpr uint32_t kSafeLogPop = kSafeLogPopAddr;
constexpr uint32_t kSafeLogOverflow = kSafeLogOverflowAddr;

constexpr int kLogDepth = 16;
constexpr uint32_t kOverflowMax = 0xffff;
constexpr size_t kMaxStates = 256;
constexpr int kMaxUnknown = 4;

// Record bits and their fault codes, in logging priority
constexpr uint32_t kCoreCode[kSafeCoreKinds] = {7, 8, 9, 10};
constexpr uint32_t kRailCode[kSafeRailKinds] = {2, 3, 4, 5, 6, 11, 12};
constexpr uint32_t kPkgCode = 1;
constexpr uint8_t kCoreFailsafeBits = (1u << kCoreClkTimeout) | (1u << kCoreTherm);
constexpr uint8_t kRailFailsafeBits = (1u << kRailVrTimeout) | (1u << kRailWakeBound) | (1u << kRailAlertStuck) |
                                     (1u << kRailHandoff);

}  // namespace

bool safe_state::operator==(const safe_state& other) const {
  return core_rec == other.core_rec && rail_rec == other.rail_rec && pkg_rec == other.pkg_rec &&
         core_pend == other.core_pend && rail_pend == other.rail_pend && pkg_pend == other.pkg_pend &&
         stage_code == other.stage_code && stage_index == other.stage_index && log == other.log &&
         overflow == other.overflow && raise_q == other.raise_q && drop_q == other.drop_q &&
         core_fs_q == other.core_fs_q && rail_fs_q == other.rail_fs_q && pkg_fs_q == other.pkg_fs_q &&
         level_q == other.level_q && irq == other.irq && irq_q == other.irq_q &&
         prev_nonempty == other.prev_nonempty && prev_core_fs == other.prev_core_fs &&
         read_value == other.read_value;
}

void safe_model::reset(const model_size& size) {
  size_ = size;
  safe_state state;
  state.core_rec.assign(size.cores, 0);
  state.rail_rec.assign(size.rails, 0);
  state.core_pend.assign(size.cores, 0);
  state.rail_pend.assign(size.rails, 0);
  state.stage_code.assign(kSafePickStages, 0);
  state.stage_index.assign(kSafePickStages, 0);
  state.core_fs_q.assign(size.cores, false);
  state.rail_fs_q.assign(size.rails, false);
  state.level_q.assign(size.cores, 0);
  state.prev_core_fs.assign(size.cores, false);
  states.assign(1, state);
  lost = false;
}

safe_view safe_model::view(const safe_state& state) const {
  safe_view v;
  v.core_fault = state.core_rec;
  v.rail_fault = state.rail_rec;
  v.pkg_fault = state.pkg_rec;
  v.core_failsafe = state.core_fs_q;
  v.rail_failsafe = state.rail_fs_q;
  v.pkg_failsafe = state.pkg_fs_q;
  v.raise = state.raise_q;
  v.drop = state.drop_q;
  if (!state.log.empty()) v.head = state.log.front();
  v.count = uint32_t(state.log.size());
  v.overflow = state.overflow;
  return v;
}

// ONE CYCLE OF ONE STATE
// The raises are decided by the caller, so that an undecided cause can be
// followed both ways.
void safe_model::step(safe_state& s, const safe_inputs& in, const std::vector<uint8_t>& core_raise,
                      const std::vector<uint8_t>& rail_raise, uint8_t pkg_raise) const {
  const int per_rail = size_.cores_per_rail();

  // Interrupt sources, from the status as lm_regs sees it in this cycle
  uint32_t events = 0;
  if (s.raise_q) events |= 1u << kIrqFault;
  const bool nonempty = !s.log.empty();
  if (nonempty && !s.prev_nonempty) events |= 1u << kIrqLogNotEmpty;
  if (s.drop_q) events |= 1u << kIrqLogOverflow;
  for (int c = 0; c < size_.cores; c++) {
    if (s.core_fs_q[c] && !s.prev_core_fs[c]) events |= 1u << kIrqFailsafe;
  }
  s.prev_nonempty = nonempty;
  s.prev_core_fs = s.core_fs_q;
  s.irq_q = (s.irq & in.irq_enable & kIrqSafeMask) != 0;
  s.irq = (s.irq & ~in.irq_clear & kIrqSafeMask) | events;

  // Fail-safe, registered from the records and the raises of this cycle
  const bool pkg_fs = in.enabled && (s.pkg_rec | pkg_raise) != 0;
  std::vector<bool> rail_fs(size_.rails);
  for (int r = 0; r < size_.rails; r++) {
    rail_fs[r] = in.enabled && (((s.rail_rec[r] | rail_raise[r]) & kRailFailsafeBits) != 0 || pkg_fs);
  }
  for (int c = 0; c < size_.cores; c++) {
    const bool fs =
        in.enabled && (((s.core_rec[c] | core_raise[c]) & kCoreFailsafeBits) != 0 || rail_fs[c / per_rail]);
    s.core_fs_q[c] = fs;
    s.level_q[c] = fs ? in.throttle : 0;
  }
  s.rail_fs_q = rail_fs;
  s.pkg_fs_q = pkg_fs;

  // Fault log: the pick register is written and the next flag picked in an
  // enabled cycle only
  int write_code = 0, write_index = 0;
  if (!in.enabled) {
    // picker and pick register hold
  } else if (kSafePickStages > 0) {
    write_code = s.stage_code.back();
    write_index = s.stage_index.back();
  }
  int pick_code = 0, pick_index = 0;
  if (in.enabled && s.pkg_pend) {
    for (int u = 0; u < kSafeUnits; u++) {
      if (s.pkg_pend >> u & 1) {
        pick_code = kPkgCode;
        pick_index = u;
        s.pkg_pend &= uint8_t(~(1u << u));
        break;
      }
    }
  }
  // Lowest code first: the alert rail faults (11, 12) come after the core faults
  auto pick_rail = [&](int f) {
    for (int r = 0; r < size_.rails && pick_code == 0; r++) {
      if (s.rail_pend[r] >> f & 1) {
        pick_code = kRailCode[f];
        pick_index = r;
        s.rail_pend[r] &= uint8_t(~(1u << f));
      }
    }
  };
  for (int f = 0; f < kRailAlertStuck && pick_code == 0 && in.enabled; f++) pick_rail(f);
  for (int f = 0; f < kSafeCoreKinds && pick_code == 0 && in.enabled; f++) {
    for (int c = 0; c < size_.cores; c++) {
      if (s.core_pend[c] >> f & 1) {
        pick_code = kCoreCode[f];
        pick_index = c;
        s.core_pend[c] &= uint8_t(~(1u << f));
        break;
      }
    }
  }
  for (int f = kRailAlertStuck; f < kSafeRailKinds && pick_code == 0 && in.enabled; f++) pick_rail(f);
  if (!in.enabled) {
    // held
  } else if (kSafePickStages == 0) {
    write_code = pick_code;
    write_index = pick_index;
  } else {
    for (int k = kSafePickStages - 1; k > 0; k--) {
      s.stage_code[k] = s.stage_code[k - 1];
      s.stage_index[k] = s.stage_index[k - 1];
    }
    s.stage_code[0] = pick_code;
    s.stage_index[0] = pick_index;
  }

  const bool popped = in.pop && !s.log.empty();
  const bool full = s.log.size() >= size_t(kLogDepth);
  if (popped) s.log.erase(s.log.begin());
  s.drop_q = false;
  if (write_code != 0) {
    if (full && !popped) {
      s.drop_q = true;
      s.overflow = std::min(s.overflow + 1, kOverflowMax);
    } else {
      s.log.push_back({in.stamp, uint32_t(write_code), uint32_t(write_index)});
    }
  }
  if (in.overflow_clr) s.overflow = s.drop_q ? 1 : 0;

  // Records: a raise wins over a clear of the same bit
  bool any = false;
  for (int c = 0; c < size_.cores; c++) {
    s.core_rec[c] = uint8_t((s.core_rec[c] & ~in.core_clr[c]) | core_raise[c]);
    s.core_pend[c] |= core_raise[c];
    any = any || core_raise[c] != 0;
  }
  for (int r = 0; r < size_.rails; r++) {
    s.rail_rec[r] = uint8_t((s.rail_rec[r] & ~in.rail_clr[r]) | rail_raise[r]);
    s.rail_pend[r] |= rail_raise[r];
    any = any || rail_raise[r] != 0;
  }
  s.pkg_rec = uint8_t((s.pkg_rec & ~in.pkg_clr) | pkg_raise);
  s.pkg_pend |= pkg_raise;
  any = any || pkg_raise != 0;
  s.raise_q = any;
}

// ONE CYCLE OF EVERY STATE
void safe_model::cycle(const safe_inputs& in) {
  if (lost) return;
  std::vector<safe_state> next;
  next.reserve(states.size() * 2);
  for (const safe_state& state : states) {
    // Raises that are certain, and the undecided ones to branch on
    std::vector<uint8_t> core_raise(size_.cores, 0), rail_raise(size_.rails, 0);
    uint8_t pkg_raise = 0;
    struct choice {
      int scope, index;
      uint8_t bit;
    };
    std::vector<choice> open;
    if (in.enabled) {
      for (int c = 0; c < size_.cores; c++) {
        const uint8_t low = uint8_t(~state.core_rec[c] & ((1u << kSafeCoreKinds) - 1));
        core_raise[c] = uint8_t(low & in.core_cause[c] & ~in.core_unknown[c]);
        const uint8_t maybe = uint8_t(low & in.core_unknown[c]);
        for (int f = 0; f < kSafeCoreKinds; f++) {
          if (maybe >> f & 1) open.push_back({0, c, uint8_t(1u << f)});
        }
      }
      for (int r = 0; r < size_.rails; r++) {
        const uint8_t low = uint8_t(~state.rail_rec[r] & ((1u << kSafeRailKinds) - 1));
        rail_raise[r] = uint8_t(low & in.rail_cause[r] & ~in.rail_unknown[r]);
        const uint8_t maybe = uint8_t(low & in.rail_unknown[r]);
        for (int f = 0; f < kSafeRailKinds; f++) {
          if (maybe >> f & 1) open.push_back({1, r, uint8_t(1u << f)});
        }
      }
      const uint8_t low = uint8_t(~state.pkg_rec & ((1u << kSafeUnits) - 1));
      pkg_raise = uint8_t(low & in.pkg_cause & ~in.pkg_unknown);
      const uint8_t maybe = uint8_t(low & in.pkg_unknown);
      for (int u = 0; u < kSafeUnits; u++) {
        if (maybe >> u & 1) open.push_back({2, 0, uint8_t(1u << u)});
      }
    }
    if (int(open.size()) > kMaxUnknown) {
      lost = true;
      return;
    }
    for (uint32_t pick = 0; pick < (1u << open.size()); pick++) {
      std::vector<uint8_t> cr = core_raise, rr = rail_raise;
      uint8_t pr = pkg_raise;
      for (size_t k = 0; k < open.size(); k++) {
        if (!(pick >> k & 1)) continue;
        if (open[k].scope == 0) cr[open[k].index] |= open[k].bit;
        else if (open[k].scope == 1) rr[open[k].index] |= open[k].bit;
        else pr |= open[k].bit;
      }
      safe_state copy = state;
      step(copy, in, cr, rr, pr);
      next.push_back(std::move(copy));
    }
  }
  states = std::move(next);
  merge();
  if (states.size() > kMaxStates) lost = true;
}

void safe_model::merge() {
  std::vector<safe_state> kept;
  kept.reserve(states.size());
  for (safe_state& state : states) {
    bool seen = false;
    for (const safe_state& other : kept) {
      if (other == state) {
        seen = true;
        break;
      }
    }
    if (!seen) kept.push_back(std::move(state));
  }
  states = std::move(kept);
}

// OUTPUTS
bool safe_model::force(int core, bool& known) const {
  known = !lost;
  const bool value = states.front().core_fs_q[core];
  for (const safe_state& state : states) known = known && state.core_fs_q[core] == value;
  return value;
}

uint32_t safe_model::level(int core, bool& known) const {
  known = !lost;
  const uint32_t value = states.front().level_q[core];
  for (const safe_state& state : states) known = known && state.level_q[core] == value;
  return value;
}

bool safe_model::rail(int rail_index, bool& known) const {
  known = !lost;
  const bool value = states.front().rail_fs_q[rail_index];
  for (const safe_state& state : states) known = known && state.rail_fs_q[rail_index] == value;
  return value;
}

bool safe_model::irq_q(bool& known) const {
  known = !lost;
  const bool value = states.front().irq_q;
  for (const safe_state& state : states) known = known && state.irq_q == value;
  return value;
}

// REGISTERS
bool safe_model::is_register(uint32_t addr) const {
  if (addr & 3) return false;
  if (addr >= kSafeCore && addr < kSafeCore + 4u * uint32_t(size_.cores)) return true;
  if (addr >= kSafeRail && addr < kSafeRail + 4u * uint32_t(size_.rails)) return true;
  return addr == kSafePkg || addr == kSafeLogStamp || addr == kSafeLogEntry || addr == kSafeLogPop ||
         addr == kSafeLogOverflow;
}

uint32_t safe_model::read(const safe_state& state, uint32_t addr) const {
  const safe_view v = view(state);
  if (addr >= kSafeCore && addr < kSafeCore + 4u * uint32_t(size_.cores)) {
    const int c = int((addr - kSafeCore) / 4);
    return v.core_fault[c] | (v.core_failsafe[c] ? 1u << 8 : 0u);
  }
  if (addr >= kSafeRail && addr < kSafeRail + 4u * uint32_t(size_.rails)) {
    const int r = int((addr - kSafeRail) / 4);
    return v.rail_fault[r] | (v.rail_failsafe[r] ? 1u << 8 : 0u);
  }
  switch (addr) {
    case kSafePkg:
      return v.pkg_fault | (v.pkg_failsafe ? 1u << 8 : 0u);
    case kSafeLogStamp:
      return v.head.stamp;
    case kSafeLogEntry:
      return (v.head.code & 0xf) | ((v.head.index & 0x3f) << 8) | ((v.count & 0x1f) << 16);
    case kSafeLogOverflow:
      return v.overflow & 0xffff;
    default:
      return 0;
  }
}

bool safe_model::predict(uint32_t addr, uint32_t& data, uint32_t& known) const {
  data = read(states.front(), addr);
  known = lost ? 0u : 0xffffffffu;
  for (const safe_state& state : states) known &= ~(read(state, addr) ^ data);
  return true;
}

void safe_model::start_read(uint32_t addr) {
  for (safe_state& state : states) state.read_value = addr == ~0u ? state.irq : read(state, addr);
}

// A completed read keeps the states whose prediction it matches. Returns
// false when none does, and then keeps them all.
bool safe_model::observe_read(uint32_t addr, uint32_t mask_bits, uint32_t seen) {
  (void)addr;
  std::vector<safe_state> kept;
  for (const safe_state& state : states) {
    if (((state.read_value ^ seen) & mask_bits) == 0) kept.push_back(state);
  }
  for (safe_state& state : (kept.empty() ? states : kept)) state.read_value = 0;
  if (kept.empty()) {
    merge();
    return false;
  }
  states = std::move(kept);
  merge();
  return true;
}

bool safe_model::observe_irq(bool low_part, bool seen) {
  if (low_part || lost) return !low_part || seen;
  std::vector<safe_state> kept;
  for (const safe_state& state : states) {
    if (state.irq_q == seen) kept.push_back(state);
  }
  if (kept.empty()) return false;
  states = std::move(kept);
  return true;
}

}  // namespace lm
