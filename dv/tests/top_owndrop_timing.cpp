#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "lm_regs.h"
#include "top_env.h"

namespace lm {
namespace {

constexpr uint32_t kMeterOnEnables = kEnBlock | kEnTherm | kEnVfseq | kEnAlloc | kEnDroop | kEnPmeter | kEnCal;

uint32_t reset_shift() {
  return (LM_SNS_CTRL_RESET(kNumCores) & LM_SNS_CTRL_BASE_SHIFT_MASK) >> LM_SNS_CTRL_BASE_SHIFT_SHIFT;
}

// Own-drop estimate of Fast path, Own drop, from the published core power,
// the interval-mean voltage and the gain
uint32_t documented_estimate(uint64_t power, uint32_t vmean, uint32_t gain) {
  const uint32_t index = std::max<uint32_t>((vmean >> 6) & 63, 16);
  const uint64_t odd = 2 * index + 1;
  const uint64_t q = ((uint64_t(1) << 17) + odd / 2) / odd;
  const uint64_t x = (power * q) >> 12;
  return static_cast<uint32_t>(std::min<uint64_t>((x * gain + (1u << 15)) >> 16, 255));
}

// PORT LOG
// Tick cycles, telemetry valids and the activity snapshot as the cores
// return it, taken from the ports of every cycle
struct Valid {
  uint64_t cycle = 0;
  uint32_t curr = 0;
};

struct PortLog {
  std::vector<uint64_t> ticks;
  std::vector<std::vector<Valid>> valids = std::vector<std::vector<Valid>>(kNumRails);
  std::vector<uint32_t> latest = std::vector<uint32_t>(kNumRails, 0);
  std::vector<std::vector<uint32_t>> sampled;  // per tick, current of the latest valid
  std::vector<std::vector<uint32_t>> snapshot =
      std::vector<std::vector<uint32_t>>(kNumCores, std::vector<uint32_t>(kNumEvents, 0));
  std::vector<unsigned> full_scale;  // per tick, counts at 2^ACT_W - 1 in the snapshot it closes
  uint32_t index_before = 0;
  bool started = false;

  void cycle(Harness& h) {
    const TopInputs& in = h.in();
    const TopOutputs& out = h.out();
    for (unsigned r = 0; r < kNumRails; ++r) {
      if (in.vr_lm_tel_valid[r] != 0) {
        latest[r] = in.vr_lm_tel_curr[r];
        valids[r].push_back(Valid{h.cycle(), in.vr_lm_tel_curr[r]});
      }
    }
    if (started) {
      for (unsigned c = 0; c < kNumCores; ++c) {
        snapshot[c][std::min<uint32_t>(index_before, kNumEvents - 1)] = in.core_lm_act_count[c];
      }
    }
    index_before = out.lm_core_act_idx;
    if (out.lm_core_act_snap) {
      ticks.push_back(h.cycle());
      sampled.push_back(latest);
      unsigned full = 0;
      for (const auto& counts : snapshot) {
        for (uint32_t count : counts) full += count == (1u << kActW) - 1;
      }
      full_scale.push_back(started ? full : 0);
      started = true;
    }
  }
};

// Published record and own drop of one interval, read after its tick
struct Record {
  uint64_t tick = 0;
  std::vector<uint32_t> power = std::vector<uint32_t>(kNumCores, 0);
  std::vector<uint32_t> vmean = std::vector<uint32_t>(kNumRails, 0);
  std::vector<uint32_t> curr = std::vector<uint32_t>(kNumRails, 0);
  std::vector<uint32_t> own = std::vector<uint32_t>(kNumCores, 0);
  std::vector<bool> valid = std::vector<bool>(kNumCores, false);
  std::vector<uint64_t> own_cycle = std::vector<uint64_t>(kNumCores, 0);
};

// One read of SNS_OWN_DROP at a known cycle
struct Probe {
  unsigned core = 0;
  uint64_t cycle = 0;  // first access cycle, whose contents the read returns
  uint32_t drop = 0;
  bool valid = false;
};

// Posts one read and returns it with the cycle it sampled
std::shared_ptr<ApbTransfer> read_at(Harness& h, uint32_t addr) {
  ApbTransfer transfer;
  transfer.addr = addr;
  auto entry = h.apb_post(transfer);
  h.step_until([&] { return entry->done; }, 256);
  h.check(entry->done && !entry->error, "read of 0x%04x completed", addr);
  return entry;
}

// First access cycle of a read that shows core 0's own drop written in the
// pass of the tick in cycle T, as an offset from T
constexpr uint64_t kStatusSeen = 6;

// Reads of own drops just before and just after their write in the pass of
// the tick in cycle `tick`. Core c is written at the end of cycle tick+4+c
// and reaches the status port through the intake's status stage a cycle
// later, so a read that samples cycle a shows the new value of core
// a-tick-6 and the old value of core a-tick-5. The two kinds alternate,
// starting with the old one when `phase` is set.
std::vector<Probe> probe_pass(Harness& h, uint64_t tick, bool phase) {
  std::vector<Probe> probes;
  bool old_kind = phase;
  for (;;) {
    const uint64_t access = h.cycle() + 1;
    const int64_t core = static_cast<int64_t>(access - tick) - (old_kind ? kStatusSeen - 1 : kStatusSeen);
    if (core >= static_cast<int64_t>(kNumCores)) break;
    if (core < 0) {
      h.step();
      continue;
    }
    auto entry = read_at(h, LM_SNS_OWN_DROP(static_cast<unsigned>(core)));
    probes.push_back(Probe{static_cast<unsigned>(core), entry->setup_cycle + 1,
                           (entry->rdata & LM_SNS_OWN_DROP_DROP_MASK) >> LM_SNS_OWN_DROP_DROP_SHIFT,
                           (entry->rdata & LM_SNS_OWN_DROP_VALID_MASK) != 0});
    old_kind = !old_kind;
  }
  return probes;
}

Record read_record(TopEnv& env, uint64_t tick) {
  Record record;
  record.tick = tick;
  for (unsigned c = 0; c < kNumCores; ++c) record.power[c] = env.read(LM_PM_CORE_POWER(c)) & 0xFFFFFF;
  for (unsigned r = 0; r < kNumRails; ++r) {
    const uint32_t word = env.read(LM_VF_RAIL_VMODEL(r));
    record.vmean[r] = (word & LM_VF_RAIL_VMODEL_VMEAN_MASK) >> LM_VF_RAIL_VMODEL_VMEAN_SHIFT;
    record.curr[r] = env.read(LM_PM_RAIL_TEL(r)) & LM_PM_RAIL_TEL_CURR_MASK;
  }
  for (unsigned c = 0; c < kNumCores; ++c) {
    auto entry = read_at(env.h, LM_SNS_OWN_DROP(c));
    record.own[c] = (entry->rdata & LM_SNS_OWN_DROP_DROP_MASK) >> LM_SNS_OWN_DROP_DROP_SHIFT;
    record.valid[c] = (entry->rdata & LM_SNS_OWN_DROP_VALID_MASK) != 0;
    record.own_cycle[c] = entry->setup_cycle + 1;
  }
  env.h.check(env.h.cycle() < tick + env.cfg.interval_cycles,
              "record of the tick in cycle %llu read within its interval", static_cast<unsigned long long>(tick));
  return record;
}

uint32_t record_estimate(const TopEnv& env, const Record& record, unsigned core) {
  const unsigned r = rail_of_core(core);
  return documented_estimate(record.power[core], record.vmean[r], env.cfg.own_gain[r]);
}

// Plant energy of the interval that ends at a tick cycle, per core, in nJ
const IntervalEnergy* plant_interval(const Plant& plant, uint64_t end_cycle) {
  for (const IntervalEnergy& record : plant.intervals()) {
    if (record.end_cycle == end_cycle) return &record;
  }
  return nullptr;
}

// Common bring-up of the own-drop runs: reset level 1 and tracking, every
// core at ratio 100 on the idle workload with the meter on and the own drop
// of the bench characterization
bool own_drop_bring_up(TopEnv& env, Workload& idle, Workload& vector) {
  Harness& h = env.h;
  reset_level1(env.cfg);
  env.cfg.base_shift = reset_shift();
  // The warm-up at the reset base_shift lasts at least 2^(base_shift + 2)
  // updates, several stuck windows at 4 cores. At six bits the plant's noise
  // is a tenth of a code, so a quiet sensor would read as stuck and go bad
  // before it is warm.
  if (kSensorW <= 6) env.cfg.stuck_window = 0;
  env.cfg.request.assign(kNumCores, 100);
  env.program_own_drop();
  if (!h.check(env.load_workload("idle", idle) && env.load_workload("vector", vector), "workloads loaded")) {
    return false;
  }
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.note("rail %u: own_gain %u, own_worst %u/16 codes", r, env.cfg.own_gain[r], env.cfg.own_worst[r]);
  }
  if (!env.bring_up(kMeterOnEnables)) return false;
  env.plant->set_workload(&idle);
  if (!h.check(env.wait_settled(400000), "settled at ratio 100")) return false;
  h.step(24 * env.cfg.interval_cycles);
  return true;
}

// MID-INTERVAL LOAD STEP
// Every core goes from the idle to the vector workload in the middle of an
// interval, half an interval after tick j. By Thermal intake and power meter,
// Timing conventions, the record published at tick k+1 holds the activity of
// the interval that ends at tick k, so the record of tick j+2 holds the half
// interval after the step and the record of tick j+3 the first whole loaded
// interval. By Fast path, Own drop, the pass of each fresh publish in cycle T
// writes core c at the end of cycle T+4+c. The estimate therefore moves from
// cycle T(j+2)+5+c and takes the first whole loaded interval from
// T(j+3)+5+c, 2.5 intervals and 5+c cycles after the step. The published
// rail current of tick k+1 is the current of the latest telemetry valid up
// to tick k, so a valid reaches the IR term one to two intervals after it
// arrives.
int owndrop_step_timing(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  Workload idle, vector;
  if (!own_drop_bring_up(env, idle, vector)) return env.finish();
  const uint64_t interval = env.cfg.interval_cycles;
  h.note("base_shift %u, %u cores on %u rails, interval %llu cycles", env.cfg.base_shift, kNumCores, kNumRails,
         static_cast<unsigned long long>(interval));

  PortLog log;
  const int callback = h.add_pre_edge_callback([&log](Harness& harness) { log.cycle(harness); });
  const uint64_t failures = env.plant->timing_failures();

  // Two intervals of the log first, so that every rail has a valid in it
  h.step(2 * interval);

  // Records of ticks j-1 and j, then the step half an interval after tick j
  std::vector<Record> records;
  for (unsigned k = 0; k < 2; ++k) {
    h.check(h.step_to_tick(2 * interval), "tick %u before the step", k);
    records.push_back(read_record(env, h.cycle() - 1));
  }
  const uint64_t tick_j = records.back().tick;
  const uint64_t step_cycle = tick_j + interval / 2;
  h.check(h.cycle() < step_cycle, "records before the step read in time");
  while (h.cycle() < step_cycle) h.step();
  env.plant->set_workload(&vector);
  h.note("step in cycle %llu, %llu cycles after the tick in cycle %llu", static_cast<unsigned long long>(step_cycle),
         static_cast<unsigned long long>(step_cycle - tick_j), static_cast<unsigned long long>(tick_j));

  // Ticks j+1 to j+6, each with reads across its own-drop pass
  std::vector<std::vector<Probe>> probes(2);
  for (unsigned k = 1; k <= 6; ++k) {
    h.check(h.step_to_tick(2 * interval), "tick j+%u after the step", k);
    const uint64_t tick = h.cycle() - 1;
    probes.push_back(probe_pass(h, tick, (k & 1) != 0));
    records.push_back(read_record(env, tick));
  }
  h.remove_callback(callback);
  for (unsigned k = 1; k < records.size(); ++k) {
    h.check(records[k].tick == records[k - 1].tick + interval, "ticks %u apart (%llu)", static_cast<unsigned>(interval),
            static_cast<unsigned long long>(records[k].tick - records[k - 1].tick));
  }

  // Own drop against the published record of the same tick
  unsigned mismatches = 0;
  for (unsigned k = 0; k < records.size(); ++k) {
    for (unsigned c = 0; c < kNumCores; ++c) {
      const uint32_t expected = record_estimate(env, records[k], c);
      const bool ok = records[k].valid[c] && records[k].own[c] == expected &&
                      records[k].own_cycle[c] >= records[k].tick + kStatusSeen + c;
      mismatches += !ok;
      h.check(ok, "tick j%+d core %u: own drop %u/16 valid %d, documented estimate %u/16", static_cast<int>(k) - 1, c,
              records[k].own[c], static_cast<int>(records[k].valid[c]), expected);
    }
  }
  h.note("own drop read after each pass against the documented estimate: %u mismatches in %zu reads", mismatches,
         records.size() * kNumCores);

  // Reads across each pass, old value up to cycle T+5+c and new from T+6+c
  unsigned probe_count = 0, probe_changes = 0;
  for (unsigned k = 2; k < records.size(); ++k) {
    for (const Probe& probe : probes[k]) {
      const bool written = probe.cycle >= records[k].tick + kStatusSeen + probe.core;
      const uint32_t expected = record_estimate(env, written ? records[k] : records[k - 1], probe.core);
      const uint32_t other = record_estimate(env, written ? records[k - 1] : records[k], probe.core);
      ++probe_count;
      probe_changes += expected != other;
      h.check(probe.valid && probe.drop == expected,
              "tick j%+d core %u read in cycle T+%llu: own drop %u/16, documented %u/16 (%s the write)",
              static_cast<int>(k) - 1, probe.core, static_cast<unsigned long long>(probe.cycle - records[k].tick),
              probe.drop, expected, written ? "after" : "before");
    }
  }
  h.note("%u reads across the passes, %u of them at a write that changed the estimate", probe_count, probe_changes);
  h.check(probe_changes > 0, "at least one read across a pass saw its write change the estimate");

  // Published power against the plant's energy. Record k (tick j+k-1)
  // covers the interval that ends one tick before its own, and both are
  // taken as shares of the step, from the idle interval that ends at tick j
  // to the mean of the last three. The droop response throttles the cores
  // after the step, so the plant's load rises over several intervals and the
  // shares are compared interval by interval. We fit the lag in ticks
  // between a record and the interval it follows, which must be the one
  // tick of the documents. With counts at full scale the meter is not
  // linear in the load, so there only the first movement is checked.
  const unsigned idle_index = 2, partial_index = 3;
  unsigned saturated = 0;
  for (unsigned k = 0; k < log.ticks.size(); ++k) saturated += log.full_scale[k];
  h.note("activity counts at full scale (%u) in the snapshots of the run: %u", (1u << kActW) - 1, saturated);
  const auto plant_energy = [&](uint64_t end_cycle, unsigned core) {
    const IntervalEnergy* record = plant_interval(*env.plant, end_cycle);
    h.check(record != nullptr, "plant record of the interval that ends in cycle %llu",
            static_cast<unsigned long long>(end_cycle));
    return record ? record->core_nj[core] : 0.0;
  };
  const unsigned last = static_cast<unsigned>(records.size()) - 1;
  unsigned lag_counts[4] = {0, 0, 0, 0};
  double worst_share = 0;
  for (unsigned c = 0; c < kNumCores; ++c) {
    double settled = 0, plant_settled = 0;
    for (unsigned k = last - 2; k <= last; ++k) {
      settled += records[k].power[c] / 3.0;
      plant_settled += plant_energy(records[k].tick - interval, c) / 3.0;
    }
    const double base = records[idle_index].power[c];
    const double plant_base = plant_energy(records[idle_index].tick - interval, c);
    if (!h.check(settled - base > 0.05 * settled, "core %u: the step is seen in the published power (%.0f to %.0f nJ)",
                 c, base, settled)) {
      continue;
    }
    const auto meter_share = [&](unsigned k) { return (records[k].power[c] - base) / (settled - base); };
    const auto plant_share = [&](uint64_t end_cycle) {
      return (plant_energy(end_cycle, c) - plant_base) / (plant_settled - plant_base);
    };
    h.check(std::fabs(meter_share(1)) <= 0.15, "core %u: record of tick j at the idle power (%.2f of the step)", c,
            meter_share(1));
    h.check(meter_share(partial_index) >= 0.1, "core %u: record of tick j+2 moved with the step (%.2f of the step)", c,
            meter_share(partial_index));

    // Lag of 1 to 3 ticks over the records of ticks j+1 to j+5
    double error[4] = {0, 0, 0, 0};
    for (unsigned lag = 1; lag <= 3; ++lag) {
      for (unsigned k = idle_index; k + 2 <= last; ++k) {
        error[lag] += std::fabs(meter_share(k) - plant_share(records[k].tick - lag * interval));
      }
    }
    const unsigned best = static_cast<unsigned>(std::min_element(error + 1, error + 4) - error);
    ++lag_counts[best];
    if (c == 0 || c + 1 == kNumCores) {
      h.note("core %u: published power %.0f nJ idle, %u at tick j+2, %u at tick j+3, %.0f settled", c, base,
             records[partial_index].power[c], records[partial_index + 1].power[c], settled);
      for (unsigned k = 1; k <= last; ++k) {
        h.note("core %u: record of tick j%+d, %.2f of the step, plant %.2f in the interval before the tick", c,
               static_cast<int>(k) - 1, meter_share(k), plant_share(records[k].tick - interval));
      }
    }
    if (saturated == 0) {
      h.check(best == 1, "core %u: the published power follows the plant's energy one tick later (best fit %u ticks)",
              c, best);
      for (unsigned k = 1; k <= last; ++k) {
        const double share = plant_share(records[k].tick - interval);
        worst_share = std::max(worst_share, std::fabs(meter_share(k) - share));
        h.check(std::fabs(meter_share(k) - share) <= 0.15,
                "core %u: record of tick j%+d holds %.2f of the step, the plant's interval before the tick %.2f", c,
                static_cast<int>(k) - 1, meter_share(k), share);
      }
    }
  }
  h.note("best-fit lag of the published power behind the plant's energy: %u cores at 1 tick, %u at 2, %u at 3",
         lag_counts[1], lag_counts[2], lag_counts[3]);
  if (saturated == 0) h.note("largest difference of the shares of the step %.2f", worst_share);
  for (unsigned c : {0u, kNumCores - 1}) {
    const uint64_t moved = records[partial_index].tick + 5 + c;
    const uint64_t landed = records[partial_index + 1].tick + 5 + c;
    h.note("core %u: estimate moves in cycle %llu (%.2f intervals after the step) and takes the first whole loaded "
           "interval from cycle %llu (%.2f intervals)",
           c, static_cast<unsigned long long>(moved), static_cast<double>(moved - step_cycle) / interval,
           static_cast<unsigned long long>(landed), static_cast<double>(landed - step_cycle) / interval);
  }

  // Published rail current against the latest valid up to the tick before
  unsigned current_checks = 0;
  for (unsigned k = 1; k < records.size(); ++k) {
    const auto tick = std::find(log.ticks.begin(), log.ticks.end(), records[k - 1].tick);
    if (!h.check(tick != log.ticks.end(), "tick j%+d in the port log", static_cast<int>(k) - 2)) continue;
    const std::vector<uint32_t>& sampled = log.sampled[tick - log.ticks.begin()];
    for (unsigned r = 0; r < kNumRails; ++r) {
      ++current_checks;
      h.check(records[k].curr[r] == sampled[r],
              "tick j%+d rail %u: published current %u, latest valid up to the tick before %u", static_cast<int>(k) - 1,
              r, records[k].curr[r], sampled[r]);
    }
  }

  // Current step through the regulator's telemetry and the meter. The
  // plant's regulator averages the current over a window of tel_period
  // cycles and raises the valid tel_latency cycles after its end, so the
  // first valid whose window lies wholly after the step is known from the
  // plant's parameters.
  const uint64_t window = env.params.tel_period, latency = env.params.tel_latency;
  for (unsigned r = 0; r < kNumRails; ++r) {
    uint32_t before = 0;
    const Valid* moved = nullptr;
    const Valid* whole = nullptr;
    for (const Valid& valid : log.valids[r]) {
      if (valid.cycle < step_cycle) before = valid.curr;
      if (valid.cycle > step_cycle + latency && !moved) moved = &valid;
      if (valid.cycle >= step_cycle + latency + window && !whole) whole = &valid;
    }
    if (!h.check(moved && whole, "rail %u: telemetry valids after the step", r)) continue;
    const auto published = [&](const Valid& valid) {
      uint64_t sample = 0;
      for (uint64_t tick : log.ticks) {
        if (tick >= valid.cycle) {
          sample = tick;
          break;
        }
      }
      return sample == 0 ? 0 : sample + interval + 1;
    };
    const uint64_t seen = published(*whole);
    unsigned shown = 0;
    for (unsigned k = 0; k < records.size(); ++k) {
      if (records[k].tick + 1 == seen) shown = k;
    }
    h.check(shown != 0 && records[shown].curr[r] == whole->curr,
            "rail %u: the valid of cycle %llu is published at the tick after the one that samples it", r,
            static_cast<unsigned long long>(whole->cycle));
    h.check(seen > whole->cycle + interval && seen <= whole->cycle + 2 * interval + 1,
            "rail %u: the IR term takes the valid %llu cycles after it arrives, within one to two intervals", r,
            static_cast<unsigned long long>(seen - whole->cycle));
    h.note("rail %u: telemetry %u before the step, first moved to %u in cycle %llu (%.2f intervals after the step), "
           "published from cycle %llu (%.2f intervals)",
           r, before, moved->curr, static_cast<unsigned long long>(moved->cycle),
           static_cast<double>(moved->cycle - step_cycle) / interval,
           static_cast<unsigned long long>(published(*moved)),
           static_cast<double>(published(*moved) - step_cycle) / interval);
    h.note("rail %u: first window wholly after the step %u in cycle %llu (%.2f intervals), published from cycle %llu "
           "(%.2f intervals), %u in the last record",
           r, whole->curr, static_cast<unsigned long long>(whole->cycle),
           static_cast<double>(whole->cycle - step_cycle) / interval, static_cast<unsigned long long>(seen),
           static_cast<double>(seen - step_cycle) / interval, records.back().curr[r]);
  }
  h.note("%u published currents checked against the port log", current_checks);
  h.check(env.plant->timing_failures() == failures, "no timing failure (%llu)",
          static_cast<unsigned long long>(env.plant->timing_failures() - failures));
  return env.finish();
}

// VECTOR WORKLOAD ESTIMATE
// Every core runs the vector workload at ratio 100 for 24 intervals, then
// the own drop of each core is read over 8 intervals. It must equal the
// estimate of Fast path, Own drop, from the record it was written from, and
// that record's power must stand for the plant's energy of the interval it
// covers, so the estimate matches the one the documented computation gives
// from the plant's energy. The tolerance of 2/16 of a code is the meter's
// error of a few percent on 18/16 plus the rounding of the estimate. No
// activity count may reach full scale, as the Interface document requires.
int owndrop_vector_estimate(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  Workload idle, vector;
  if (!own_drop_bring_up(env, idle, vector)) return env.finish();
  const uint64_t interval = env.cfg.interval_cycles;

  PortLog log;
  const int callback = h.add_pre_edge_callback([&log](Harness& harness) { log.cycle(harness); });
  env.plant->set_workload(&vector);
  h.step(24 * interval);

  std::vector<Record> records;
  for (unsigned k = 0; k < 8; ++k) {
    h.check(h.step_to_tick(2 * interval), "tick %u on the vector workload", k);
    records.push_back(read_record(env, h.cycle() - 1));
  }
  h.remove_callback(callback);

  std::vector<double> own(kNumCores, 0.0), plant_estimate(kNumCores, 0.0), meter_share(kNumCores, 0.0);
  unsigned mismatches = 0;
  for (const Record& record : records) {
    const IntervalEnergy* covered = plant_interval(*env.plant, record.tick - interval);
    if (!h.check(covered != nullptr, "plant record of the interval before the tick in cycle %llu",
                 static_cast<unsigned long long>(record.tick))) {
      continue;
    }
    for (unsigned c = 0; c < kNumCores; ++c) {
      const uint32_t expected = record_estimate(env, record, c);
      const bool ok = record.valid[c] && record.own[c] == expected;
      mismatches += !ok;
      h.check(ok, "core %u: own drop %u/16 valid %d, documented estimate %u/16", c, record.own[c],
              static_cast<int>(record.valid[c]), expected);
      const unsigned r = rail_of_core(c);
      const uint64_t energy = static_cast<uint64_t>(std::llround(covered->core_nj[c]));
      own[c] += record.own[c] / static_cast<double>(records.size());
      plant_estimate[c] +=
          documented_estimate(energy, record.vmean[r], env.cfg.own_gain[r]) / static_cast<double>(records.size());
      meter_share[c] += record.power[c] / covered->core_nj[c] / static_cast<double>(records.size());
    }
  }
  h.note("own drop against the documented estimate of its record: %u mismatches in %zu reads", mismatches,
         records.size() * kNumCores);

  unsigned saturated = 0, counts = 0;
  for (unsigned k = 1; k < log.full_scale.size(); ++k) {
    saturated += log.full_scale[k];
    counts += kNumCores * kNumEvents;
  }
  h.note("activity counts at full scale (%u): %u of %u in the snapshots read", (1u << kActW) - 1, saturated, counts);
  h.check(saturated == 0, "no activity count at full scale (%u of %u)", saturated, counts);
  const uint32_t gain_word = env.read(LM_PM_RAIL_TEL(0));
  h.note("rail 0 meter gain 0x%04x", (gain_word & LM_PM_RAIL_TEL_GAIN_MASK) >> LM_PM_RAIL_TEL_GAIN_SHIFT);
  h.note("meter coefficients scaled for dyn_shift %u", env.cfg.dyn_shift);

  double worst = 0;
  for (unsigned c = 0; c < kNumCores; ++c) {
    const double amps = env.plant->core_amps(c);
    const double drop = amps * env.params.local_r_ohm * 1e3 / 5.0 * 16.0;
    if (c < 4 || c + 1 == kNumCores) {
      h.note("core %u: own drop %.2f/16 codes, %.2f/16 from the plant's energy, published power %.3f of the plant's, "
             "plant current %.2f A (%.2f/16 codes across the local resistance)",
             c, own[c], plant_estimate[c], meter_share[c], amps, drop);
    }
    worst = std::max(worst, std::fabs(own[c] - plant_estimate[c]));
    h.check(std::fabs(own[c] - plant_estimate[c]) <= 2.0,
            "core %u: own drop %.2f/16 codes within 2/16 of the estimate from the plant's energy (%.2f/16)", c, own[c],
            plant_estimate[c]);
  }
  h.note("largest difference from the estimate of the plant's energy %.2f/16 codes", worst);
  h.note("own drop %.2f/16 to %.2f/16 codes, from the plant's energy %.2f/16 to %.2f/16, published power %.3f to "
         "%.3f of the plant's",
         *std::min_element(own.begin(), own.end()), *std::max_element(own.begin(), own.end()),
         *std::min_element(plant_estimate.begin(), plant_estimate.end()),
         *std::max_element(plant_estimate.begin(), plant_estimate.end()),
         *std::min_element(meter_share.begin(), meter_share.end()),
         *std::max_element(meter_share.begin(), meter_share.end()));
  return env.finish();
}

RegisterTest register_step_timing("owndrop_step_timing", owndrop_step_timing);
RegisterTest register_vector_estimate("owndrop_vector_estimate", owndrop_vector_estimate);

}  // namespace
}  // namespace lm
