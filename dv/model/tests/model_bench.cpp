// Bench that runs lm_top beside the reference model and simple port agents.
#include "model_bench.h"

#include <cstdio>

namespace lm {

model_bench::model_bench(int argc, char** argv, uint32_t seed)
    : harness_(argc, argv), model_(model_size()), rng_(seed) {
  const model_size size;
  activity.assign(size.cores, std::vector<uint32_t>(size.events, 0));
  running_ = activity;
  snapshot_ = activity;
  tel_volt.assign(size.rails, 0);
  tel_curr.assign(size.rails, 0);
  clk_wait_.assign(size.cores, -1);
  vr_fixed.assign(size.rails, -1);
  clk_fixed.assign(size.cores, -1);
  vr_wait_.assign(size.rails, -1);
  clk_seen_.assign(size.cores, false);
  vr_seen_.assign(size.rails, false);

  harness_.add_pre_edge_callback([this](Harness&) { on_edge(); });
  harness_.add_callback(Stage::kStimulus, [this](Harness&) { drive_agents(); });

}

// MODEL STEP
void model_bench::on_edge() {
  const model_size& size = model_.size();
  const TopInputs& in = harness_.in();

  port_in pin(size);
  pin.rst_n = in.rst_n;
  pin.test_mode = in.test_mode;
  pin.apb_paddr = in.apb_paddr;
  pin.apb_psel = in.apb_psel;
  pin.apb_penable = in.apb_penable;
  pin.apb_pwrite = in.apb_pwrite;
  pin.apb_pwdata = in.apb_pwdata;
  pin.apb_pstrb = in.apb_pstrb;
  for (int c = 0; c < size.cores; c++) {
    pin.sns_code[c] = in.sns_lm_code[c];
    pin.wake_req[c] = in.core_lm_wake_req[c];
    pin.act_count[c] = in.core_lm_act_count[c];
    pin.clk_ack[c] = in.clk_lm_ack[c] != 0;
    pin.therm_code[c] = in.therm_lm_code[c];
  }
  for (int r = 0; r < size.rails; r++) {
    pin.vr_ack[r] = in.vr_lm_ack[r] != 0;
    pin.tel_valid[r] = in.vr_lm_tel_valid[r] != 0;
    pin.tel_volt[r] = in.vr_lm_tel_volt[r];
    pin.tel_curr[r] = in.vr_lm_tel_curr[r];
    pin.fuse_vf_offset[r] = in.fuse_lm_vf_offset[r];
    pin.fuse_agb_min[r] = in.fuse_lm_agb_min[r];
    pin.fuse_agb_max[r] = in.fuse_lm_agb_max[r];
    pin.vr_alert[r] = in.vr_lm_alert[r] != 0;
  }

  const TopOutputs& out = harness_.out();
  port_out pout(size);
  pout.apb_prdata = out.apb_prdata;
  pout.apb_pready = out.apb_pready;
  pout.apb_pslverr = out.apb_pslverr;
  pout.irq = out.lm_irq;
  pout.act_snap = out.lm_core_act_snap;
  pout.act_idx = out.lm_core_act_idx;
  for (int c = 0; c < size.cores; c++) {
    pout.throttle[c] = out.lm_core_throttle[c];
    pout.stretch[c] = out.lm_core_stretch[c] != 0;
    pout.wake_gnt[c] = out.lm_core_wake_gnt[c];
    pout.clk_ratio[c] = out.lm_clk_ratio[c];
    pout.clk_req[c] = out.lm_clk_req[c] != 0;
  }
  for (int r = 0; r < size.rails; r++) {
    pout.vr_code[r] = out.lm_vr_code[r];
    pout.vr_slew[r] = out.lm_vr_slew[r];
    pout.vr_req[r] = out.lm_vr_req[r] != 0;
  }
  if (trace_apb && in.apb_psel && in.apb_penable && out.apb_pready) {
    std::printf("apb cycle %llu model %llu %s 0x%04x data 0x%08x err %d irq %d\n",
                static_cast<unsigned long long>(harness_.cycle()),
                static_cast<unsigned long long>(model_.cycles_since_reset()), in.apb_pwrite ? "write" : "read",
                in.apb_paddr, in.apb_pwrite ? in.apb_pwdata : out.apb_prdata, out.apb_pslverr, out.lm_irq);
  }
  model_.cycle(pin, pout);
}

// AGENTS
void model_bench::drive_agents() {
  const model_size& size = model_.size();
  TopInputs& in = harness_.in();
  const TopOutputs& out = harness_.out();

  // Activity: the snapshot is taken at the edge that ends the strobe cycle,
  // and a count answers the index of the previous cycle.
  if (agent_snap_) {
    snapshot_ = activity;
  }
  for (int c = 0; c < size.cores; c++) {
    in.core_lm_act_count[c] = agent_idx_ < uint32_t(size.events) ? snapshot_[c][agent_idx_] : 0;
  }
  agent_snap_ = in.rst_n && out.lm_core_act_snap;
  agent_idx_ = out.lm_core_act_idx;
  if (agent_snap_) {
    ticks_++;
    count_in_interval_ = 0;
  } else {
    count_in_interval_++;
  }

  // Clock generators
  auto draw = [this](int lo, int hi) {
    if (hi < 0) return -1;
    std::uniform_int_distribution<int> dist(lo, hi);
    return dist(rng_);
  };
  for (int c = 0; c < size.cores; c++) {
    in.clk_lm_ack[c] = 0;
    if (out.lm_clk_req[c] && !clk_seen_[c]) {
      clk_seen_[c] = true;
      clk_wait_[c] = clk_fixed[c] >= 0 ? clk_fixed[c] : draw(clk_lo_, clk_hi_);
    }
    if (!out.lm_clk_req[c]) clk_seen_[c] = false;
    if (clk_seen_[c] && clk_wait_[c] >= 0) {
      if (clk_wait_[c] == 0) {
        in.clk_lm_ack[c] = 1;
        clk_wait_[c] = -1;
      } else {
        clk_wait_[c]--;
      }
    }
  }

  // Regulators
  for (int r = 0; r < size.rails; r++) {
    in.vr_lm_ack[r] = 0;
    if (out.lm_vr_req[r] && !vr_seen_[r]) {
      vr_seen_[r] = true;
      vr_wait_[r] = vr_fixed[r] >= 0 ? vr_fixed[r] : draw(vr_lo_, vr_hi_);
    }
    if (!out.lm_vr_req[r]) vr_seen_[r] = false;
    if (vr_seen_[r] && vr_wait_[r] >= 0) {
      if (vr_wait_[r] == 0) {
        in.vr_lm_ack[r] = 1;
        vr_wait_[r] = -1;
      } else {
        vr_wait_[r]--;
      }
    }
  }

  // Telemetry, once per interval
  for (int r = 0; r < size.rails; r++) {
    const bool valid = tel_enable && count_in_interval_ == uint32_t(tel_cycle);
    in.vr_lm_tel_valid[r] = valid;
    in.vr_lm_tel_volt[r] = tel_volt[r];
    in.vr_lm_tel_curr[r] = tel_curr[r];
  }
}

// APB
bool model_bench::write(uint32_t addr, uint32_t data, uint32_t strobe) {
  ApbTransfer transfer;
  transfer.write = true;
  transfer.addr = addr;
  transfer.wdata = data;
  transfer.strb = strobe;
  auto entry = harness_.apb_post(transfer);
  harness_.step_until([&] { return entry->done; }, 256);
  harness_.check(entry->done && !entry->aborted, "APB write to 0x%04x did not complete", addr);
  return !entry->error;
}

uint32_t model_bench::read(uint32_t addr, bool* error) {
  ApbTransfer transfer;
  transfer.write = false;
  transfer.addr = addr;
  auto entry = harness_.apb_post(transfer);
  harness_.step_until([&] { return entry->done; }, 256);
  harness_.check(entry->done && !entry->aborted, "APB read of 0x%04x did not complete", addr);
  if (error) *error = entry->error;
  return entry->rdata;
}

void model_bench::compare_read(uint32_t addr) { read(addr); }

void model_bench::reset(unsigned hold) { harness_.reset(hold); }

bool model_bench::step_to_tick() { return harness_.step_to_tick(1u << 17); }

// VERDICT
void model_bench::print_mismatches(size_t limit) const {
  size_t shown = 0;
  for (const mismatch& m : model_.mismatches()) {
    if (shown++ >= limit) break;
    std::printf("MISMATCH interval %llu cycle %llu %s: expected 0x%llx seen 0x%llx\n",
                static_cast<unsigned long long>(m.interval), static_cast<unsigned long long>(m.cycle),
                m.name.c_str(), static_cast<unsigned long long>(m.expected),
                static_cast<unsigned long long>(m.seen));
  }
}

int model_bench::finish(const std::string& name) {
  std::printf("model: %llu checks, %llu mismatches, %llu reads not predicted, %llu core-cycles of "
              "fast-path outputs not decided\n",
              static_cast<unsigned long long>(model_.checks()),
              static_cast<unsigned long long>(model_.mismatch_count()),
              static_cast<unsigned long long>(model_.unchecked_reads()),
              static_cast<unsigned long long>(model_.fast_skipped()));
  uint64_t l1 = 0, l2 = 0, stretch = 0;
  for (size_t r = 0; r < model_.droop().l1_events.size(); r++) {
    l1 += model_.droop().l1_events[r];
    l2 += model_.droop().l2_events[r];
    stretch += model_.droop().stretch_cycles[r];
  }
  std::printf("model droop counters: %llu level-1 events, %llu level-2 events, %llu stretch cycles\n",
              static_cast<unsigned long long>(l1), static_cast<unsigned long long>(l2),
              static_cast<unsigned long long>(stretch));
  if (!model_.ok()) {
    std::printf("first mismatch: %s\n", model_.first_mismatch_text().c_str());
    print_mismatches();
  }
  harness_.check(model_.checks() > 0, "the model made no checks");
  harness_.check(model_.ok(), "%llu model mismatches",
                 static_cast<unsigned long long>(model_.mismatch_count()));
  return harness_.finish(name);
}

}  // namespace lm
