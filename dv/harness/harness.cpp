// Cycle-level Verilator harness around lm_top, driven through its ports only.
#include "harness.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <type_traits>

#include "Vlm_top.h"
#include "verilated.h"

namespace lm {

namespace {

// PACKED PORT ACCESS
// Verilator maps a packed port to an integer up to 64 bits and to VlWide
// beyond, so the same field access is written once for both.
template <typename T>
typename std::enable_if<std::is_integral<T>::value>::type put_field(
    T& port, unsigned lsb, unsigned width, uint64_t value) {
  const uint64_t mask = (width >= 64) ? ~0ull : ((1ull << width) - 1);
  uint64_t word = static_cast<uint64_t>(port);
  word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
  port = static_cast<T>(word);
}

template <typename T>
typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get_field(
    const T& port, unsigned lsb, unsigned width) {
  const uint64_t mask = (width >= 64) ? ~0ull : ((1ull << width) - 1);
  return (static_cast<uint64_t>(port) >> lsb) & mask;
}

template <std::size_t N>
void put_field(VlWide<N>& port, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width;) {
    const unsigned pos = lsb + bit;
    const unsigned word = pos / 32;
    const unsigned offset = pos % 32;
    const unsigned chunk = std::min(width - bit, 32 - offset);
    const uint32_t mask =
        (chunk == 32) ? 0xFFFFFFFFu : (((1u << chunk) - 1) << offset);
    const uint32_t part = static_cast<uint32_t>(value >> bit) << offset;
    port[word] = (port[word] & ~mask) | (part & mask);
    bit += chunk;
  }
}

template <std::size_t N>
uint64_t get_field(const VlWide<N>& port, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width;) {
    const unsigned pos = lsb + bit;
    const unsigned word = pos / 32;
    const unsigned offset = pos % 32;
    const unsigned chunk = std::min(width - bit, 32 - offset);
    const uint32_t mask = (chunk == 32) ? 0xFFFFFFFFu : ((1u << chunk) - 1);
    value |= static_cast<uint64_t>((port[word] >> offset) & mask) << bit;
    bit += chunk;
  }
  return value;
}

template <typename P, typename V>
void put_vector(P& port, const std::vector<V>& values, unsigned width) {
  for (std::size_t i = 0; i < values.size(); ++i) {
    put_field(port, static_cast<unsigned>(i * width), width,
              static_cast<uint64_t>(values[i]));
  }
}

template <typename P>
void get_vector(const P& port, std::vector<uint32_t>& values, unsigned width) {
  for (std::size_t i = 0; i < values.size(); ++i) {
    values[i] = static_cast<uint32_t>(
        get_field(port, static_cast<unsigned>(i * width), width));
  }
}

unsigned event_idx_width() {
  unsigned width = 0;
  while ((1u << width) < kNumEvents) ++width;
  return width;
}

}  // namespace

TopInputs::TopInputs()
    : sns_lm_code(kNumCores, 0),
      core_lm_wake_req(kNumCores, 0),
      core_lm_act_count(kNumCores, 0),
      clk_lm_ack(kNumCores, 0),
      therm_lm_code(kNumCores, 0),
      vr_lm_ack(kNumRails, 0),
      vr_lm_tel_valid(kNumRails, 0),
      vr_lm_tel_volt(kNumRails, 0),
      vr_lm_tel_curr(kNumRails, 0),
      vr_lm_alert(kNumRails, 0),
      fuse_lm_vf_offset(kNumRails, 0),
      fuse_lm_agb_min(kNumRails, 0),
      fuse_lm_agb_max(kNumRails, 0) {}

TopOutputs::TopOutputs()
    : lm_core_throttle(kNumCores, 0),
      lm_core_stretch(kNumCores, 0),
      lm_core_wake_gnt(kNumCores, 0),
      lm_clk_ratio(kNumCores, 0),
      lm_clk_req(kNumCores, 0),
      lm_vr_code(kNumRails, 0),
      lm_vr_slew(kNumRails, 0),
      lm_vr_req(kNumRails, 0) {}

// CONSTRUCTION
Harness::Harness(int argc, char** argv)
    : context_(new VerilatedContext), top_(nullptr), alert_(kNumRails) {
  set_alert_seed(1);
  context_->commandArgs(argc, argv);
  // Assertion failures are counted and reported in the verdict rather than
  // stopping the run at the first one.
  context_->fatalOnError(false);
  context_->errorLimit(1 << 30);
  top_.reset(new Vlm_top(context_.get(), "lm_top"));
  // Give the synchronized reset a falling edge before the first check.
  // Driving rst_n from high to low is not enough, because the synchronizer
  // flops start at random values and may already hold the block reset low,
  // and then the units' flops keep their random values until the first
  // clock edge. test_mode passes rst_n straight through for these two
  // evaluations and is low again before any clock edge.
  inputs_.rst_n = true;
  inputs_.test_mode = true;
  top_->clk = 0;
  apply_inputs();
  top_->eval();
  inputs_.rst_n = false;
  apply_inputs();
  top_->eval();
  inputs_.test_mode = false;
  apply_inputs();
  top_->eval();
  sample_outputs();
}

Harness::~Harness() {
  if (top_) top_->final();
}

// PORT TRANSFER
void Harness::apply_inputs() {
  Vlm_top& t = *top_;
  t.rst_n = inputs_.rst_n;
  t.test_mode = inputs_.test_mode;
  t.apb_paddr = inputs_.apb_paddr & 0xFFFF;
  t.apb_psel = inputs_.apb_psel;
  t.apb_penable = inputs_.apb_penable;
  t.apb_pwrite = inputs_.apb_pwrite;
  t.apb_pwdata = inputs_.apb_pwdata;
  t.apb_pstrb = inputs_.apb_pstrb & 0xF;
  t.apb_pprot = inputs_.apb_pprot & 0x7;
  put_vector(t.sns_lm_code, inputs_.sns_lm_code, kSensorW);
  put_vector(t.core_lm_wake_req, inputs_.core_lm_wake_req, kNumWake);
  put_vector(t.core_lm_act_count, inputs_.core_lm_act_count, kActW);
  put_vector(t.clk_lm_ack, inputs_.clk_lm_ack, 1);
  put_vector(t.therm_lm_code, inputs_.therm_lm_code, kThermW);
  put_vector(t.vr_lm_ack, inputs_.vr_lm_ack, 1);
  put_vector(t.vr_lm_tel_valid, inputs_.vr_lm_tel_valid, 1);
  put_vector(t.vr_lm_tel_volt, inputs_.vr_lm_tel_volt, kTelW);
  put_vector(t.vr_lm_tel_curr, inputs_.vr_lm_tel_curr, kTelW);
  put_vector(t.vr_lm_alert, inputs_.vr_lm_alert, 1);
  put_vector(t.fuse_lm_vf_offset, inputs_.fuse_lm_vf_offset, 8);
  put_vector(t.fuse_lm_agb_min, inputs_.fuse_lm_agb_min, 8);
  put_vector(t.fuse_lm_agb_max, inputs_.fuse_lm_agb_max, 8);
}

void Harness::sample_outputs() {
  const Vlm_top& t = *top_;
  outputs_.apb_prdata = t.apb_prdata;
  outputs_.apb_pready = t.apb_pready;
  outputs_.apb_pslverr = t.apb_pslverr;
  outputs_.lm_irq = t.lm_irq;
  get_vector(t.lm_core_throttle, outputs_.lm_core_throttle, kThrottleW);
  get_vector(t.lm_core_stretch, outputs_.lm_core_stretch, 1);
  get_vector(t.lm_core_wake_gnt, outputs_.lm_core_wake_gnt, kNumWake);
  outputs_.lm_core_act_snap = t.lm_core_act_snap;
  outputs_.lm_core_act_idx =
      static_cast<uint32_t>(get_field(t.lm_core_act_idx, 0, event_idx_width()));
  get_vector(t.lm_clk_ratio, outputs_.lm_clk_ratio, kRatioW);
  get_vector(t.lm_clk_req, outputs_.lm_clk_req, 1);
  get_vector(t.lm_vr_code, outputs_.lm_vr_code, kVcodeW);
  get_vector(t.lm_vr_slew, outputs_.lm_vr_slew, kSlewW);
  get_vector(t.lm_vr_req, outputs_.lm_vr_req, 1);
}

// CLOCK AND RESET
void Harness::step(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) {
    apb_before_edge();
    drive_alert();
    apply_inputs();
    top_->eval();
    if (!pre_edge_callbacks_.empty()) {
      sample_outputs();
      std::vector<Entry> current = pre_edge_callbacks_;
      for (const Entry& entry : current) entry.callback(*this);
    }

    // APB completion is judged on pready as the edge will sample it, which
    // also covers a pready that depends on the inputs of this cycle.
    apb_completing_ = false;
    if (apb_active_ && apb_access_ && inputs_.rst_n) {
      if (top_->apb_pready) {
        apb_completing_ = true;
        apb_active_->rdata = top_->apb_prdata;
        apb_active_->error = top_->apb_pslverr;
        apb_active_->complete_cycle = cycle_;
      }
    }

    top_->clk = 1;
    top_->eval();
    ++cycle_;
    if (context_->errorCount() != assert_count_) {
      const int previous = assert_count_;
      assert_count_ = context_->errorCount();
      if (previous < 20) {
        std::printf("cycle %llu: RTL assertion failure reported at this edge\n",
                    static_cast<unsigned long long>(cycle_));
      }
    }
    context_->timeInc(1);
    sample_outputs();
    if (outputs_.lm_core_act_snap) last_tick_cycle_ = cycle_;
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    apb_after_edge();

    // Callbacks may add or remove callbacks, so walk a copy.
    std::vector<Entry> current = callbacks_;
    for (const Entry& entry : current) entry.callback(*this);
  }
}

void Harness::set_reset(bool asserted) {
  inputs_.rst_n = !asserted;
  top_->rst_n = inputs_.rst_n;
  if (asserted) {
    // A transfer cut off by reset is dropped, and APB goes idle.
    if (apb_active_) {
      apb_active_->aborted = true;
      apb_active_->done = true;
      apb_active_.reset();
    }
    for (auto& queued : apb_queue_) {
      queued->aborted = true;
      queued->done = true;
    }
    apb_queue_.clear();
    apb_access_ = false;
    inputs_.apb_psel = false;
    inputs_.apb_penable = false;
    top_->apb_psel = 0;
    top_->apb_penable = 0;
  }
  top_->eval();
  sample_outputs();
}

void Harness::reset(unsigned hold_cycles) {
  set_reset(true);
  step(hold_cycles);
  set_reset(false);
}

bool Harness::step_until(const std::function<bool()>& pred, uint64_t limit) {
  for (uint64_t n = 0; n < limit; ++n) {
    if (pred()) return true;
    step();
  }
  return pred();
}

bool Harness::step_to_tick(uint64_t limit) {
  if (!step_until([this] { return tick(); }, limit)) return false;
  step();
  return true;
}

// REGULATOR ALERT
void Harness::set_alert_delay_all(AlertDelay delay) {
  for (AlertRail& rail : alert_) rail.delay = delay;
}

void Harness::set_alert_seed(uint64_t seed) {
  for (unsigned r = 0; r < kNumRails; ++r) {
    std::seed_seq sequence{seed, static_cast<uint64_t>(r)};
    alert_[r].draw.seed(sequence);
  }
}

void Harness::alert_pulse(unsigned rail, uint64_t first_cycle, uint64_t cycles) {
  const uint64_t end = (cycles > ~0ull - first_cycle) ? ~0ull : first_cycle + cycles;
  alert_[rail].pulses.push_back(AlertPulse{first_cycle, end});
}

void Harness::clear_alert_edges() {
  for (AlertRail& rail : alert_) rail.edges.clear();
}

// An edge is delayed by holding the port at the old level for its first
// cycle. A delayed rise followed at once by a fall therefore never reaches
// the port, as a pulse of one cycle may be missed by a synchronizer.
void Harness::drive_alert() {
  for (unsigned r = 0; r < kNumRails; ++r) {
    AlertRail& rail = alert_[r];
    bool level = rail.source == AlertSource::kHigh ||
                 (rail.source == AlertSource::kPlant && rail.plant);
    auto& pulses = rail.pulses;
    pulses.erase(std::remove_if(pulses.begin(), pulses.end(),
                                [this](const AlertPulse& pulse) { return pulse.end <= cycle_; }),
                 pulses.end());
    for (const AlertPulse& pulse : pulses) level |= pulse.first <= cycle_;

    bool port = level;
    if (level != rail.level) {
      bool delayed = rail.delay == AlertDelay::kAlways;
      if (rail.delay == AlertDelay::kRandom) delayed = (rail.draw() >> 63) != 0;
      rail.edges.push_back(AlertEdge{cycle_, level, delayed});
      if (delayed) port = rail.level;
    }
    rail.level = level;
    inputs_.vr_lm_alert[r] = port;
  }
}

// CALLBACKS
int Harness::add_callback(Stage stage, Callback callback) {
  const int id = next_id_++;
  Entry entry{id, stage, std::move(callback)};
  auto pos = std::upper_bound(
      callbacks_.begin(), callbacks_.end(), entry,
      [](const Entry& a, const Entry& b) { return a.stage < b.stage; });
  callbacks_.insert(pos, std::move(entry));
  return id;
}

int Harness::add_pre_edge_callback(Callback callback) {
  const int id = next_id_++;
  pre_edge_callbacks_.push_back(Entry{id, Stage::kModel, std::move(callback)});
  return id;
}

void Harness::remove_callback(int id) {
  auto matches = [id](const Entry& entry) { return entry.id == id; };
  callbacks_.erase(
      std::remove_if(callbacks_.begin(), callbacks_.end(), matches),
      callbacks_.end());
  pre_edge_callbacks_.erase(std::remove_if(pre_edge_callbacks_.begin(),
                                           pre_edge_callbacks_.end(), matches),
                            pre_edge_callbacks_.end());
}

// APB
void Harness::apb_before_edge() {
  if (!inputs_.rst_n) return;
  if (!apb_active_ && !apb_queue_.empty()) {
    apb_active_ = apb_queue_.front();
    apb_queue_.pop_front();
    apb_access_ = false;
    apb_wait_ = 0;
    apb_active_->setup_cycle = cycle_;
  }
  if (apb_active_) {
    inputs_.apb_psel = true;
    inputs_.apb_penable = apb_access_;
    inputs_.apb_pwrite = apb_active_->write;
    inputs_.apb_paddr = apb_active_->addr;
    inputs_.apb_pwdata = apb_active_->write ? apb_active_->wdata : 0;
    inputs_.apb_pstrb = apb_active_->write ? apb_active_->strb : 0;
  } else {
    inputs_.apb_psel = false;
    inputs_.apb_penable = false;
    inputs_.apb_pwrite = false;
    inputs_.apb_pstrb = 0;
  }
}

void Harness::apb_after_edge() {
  if (!apb_active_) return;
  if (apb_completing_) {
    apb_active_->done = true;
    apb_active_.reset();
    apb_access_ = false;
    apb_completing_ = false;
    return;
  }
  if (!apb_access_) {
    apb_access_ = true;
    return;
  }
  if (++apb_wait_ > apb_timeout_) {
    check(false, "APB transfer to 0x%04x hung without pready",
          apb_active_->addr);
    apb_active_->done = true;
    apb_active_->error = true;
    apb_active_.reset();
    apb_access_ = false;
  }
}

std::shared_ptr<ApbTransfer> Harness::apb_post(const ApbTransfer& transfer) {
  auto entry = std::make_shared<ApbTransfer>(transfer);
  entry->done = false;
  entry->aborted = false;
  apb_queue_.push_back(entry);
  return entry;
}

bool Harness::apb_write(uint32_t addr, uint32_t data, uint32_t strb) {
  ApbTransfer transfer;
  transfer.write = true;
  transfer.addr = addr;
  transfer.wdata = data;
  transfer.strb = strb;
  auto entry = apb_post(transfer);
  step_until([&] { return entry->done; }, apb_timeout_ + 1024);
  check(entry->done && !entry->aborted, "APB write to 0x%04x did not complete",
        addr);
  return entry->error;
}

uint32_t Harness::apb_read(uint32_t addr, bool* error) {
  ApbTransfer transfer;
  transfer.write = false;
  transfer.addr = addr;
  auto entry = apb_post(transfer);
  step_until([&] { return entry->done; }, apb_timeout_ + 1024);
  check(entry->done && !entry->aborted, "APB read of 0x%04x did not complete",
        addr);
  if (error) *error = entry->error;
  return entry->rdata;
}

// CHECKS AND VERDICT
bool Harness::check(bool condition, const char* format, ...) {
  ++checks_;
  if (condition) return true;
  ++failures_;
  if (failures_ <= print_limit_) {
    std::printf("ERROR cycle %llu: ", static_cast<unsigned long long>(cycle_));
    va_list args;
    va_start(args, format);
    std::vprintf(format, args);
    va_end(args);
    std::printf("\n");
  }
  return false;
}

void Harness::note(const char* format, ...) {
  std::printf("cycle %llu: ", static_cast<unsigned long long>(cycle_));
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
}

int Harness::assertion_failures() const { return context_->errorCount(); }

int Harness::finish(const std::string& name) {
  const int assert_failures = context_->errorCount();
  if (assert_failures > 0) {
    failures_ += static_cast<uint64_t>(assert_failures);
    std::printf("ERROR: %d assertion failures in the RTL\n", assert_failures);
  }
  std::fflush(stdout);
  if (failures_ == 0 && checks_ > 0) {
    std::printf("PASS %s: %llu checks\n", name.c_str(),
                static_cast<unsigned long long>(checks_));
    return 0;
  }
  std::printf("FAIL %s: %llu of %llu checks failed\n", name.c_str(),
              static_cast<unsigned long long>(failures_),
              static_cast<unsigned long long>(checks_));
  return 1;
}

}  // namespace lm
