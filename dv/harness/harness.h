// Cycle-level Verilator harness around lm_top, driven through its ports only.
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

// SIZE PARAMETERS
// The C++ build gets the same -D size macros as the Verilator build.
#ifndef LM_NUM_CORES
#define LM_NUM_CORES 32
#endif
#ifndef LM_NUM_RAILS
#define LM_NUM_RAILS 4
#endif
#ifndef LM_SENSOR_W
#define LM_SENSOR_W 8
#endif
#ifndef LM_NUM_EVENTS
#define LM_NUM_EVENTS 16
#endif
#ifndef LM_ACT_W
#define LM_ACT_W 16
#endif

class Vlm_top;
class VerilatedContext;

namespace lm {

constexpr unsigned kNumCores = LM_NUM_CORES;
constexpr unsigned kNumRails = LM_NUM_RAILS;
constexpr unsigned kSensorW = LM_SENSOR_W;
constexpr unsigned kNumEvents = LM_NUM_EVENTS;
constexpr unsigned kActW = LM_ACT_W;
constexpr unsigned kCoresPerRail = kNumCores / kNumRails;
constexpr unsigned kThermW = 10;
constexpr unsigned kVcodeW = 8;
constexpr unsigned kRatioW = 8;
constexpr unsigned kSlewW = 3;
constexpr unsigned kTelW = 16;
constexpr unsigned kThrottleW = 3;
constexpr unsigned kNumWake = 2;
constexpr unsigned kIntervalCyclesReset = 533;
constexpr double kCyclePs = 1876.0;

inline unsigned rail_of_core(unsigned core) { return core / kCoresPerRail; }

// PORT VALUES
// Vectors are indexed by core or rail, element 0 in the least significant
// position of the packed port.
struct TopInputs {
  bool rst_n = false;
  bool test_mode = false;

  uint32_t apb_paddr = 0;
  bool apb_psel = false;
  bool apb_penable = false;
  bool apb_pwrite = false;
  uint32_t apb_pwdata = 0;
  uint32_t apb_pstrb = 0;
  uint32_t apb_pprot = 0;

  std::vector<uint32_t> sns_lm_code;        // core, SENSOR_W
  std::vector<uint32_t> core_lm_wake_req;   // core, bit 0 vector, bit 1 matrix
  std::vector<uint32_t> core_lm_act_count;  // core, ACT_W
  std::vector<uint32_t> clk_lm_ack;         // core
  std::vector<uint32_t> therm_lm_code;      // core, 10 bits
  std::vector<uint32_t> vr_lm_ack;          // rail
  std::vector<uint32_t> vr_lm_tel_valid;    // rail
  std::vector<uint32_t> vr_lm_tel_volt;     // rail, 1/32 mV
  std::vector<uint32_t> vr_lm_tel_curr;     // rail, 1/32 A
  std::vector<uint32_t> vr_lm_alert;        // rail, written by the harness
  std::vector<int32_t> fuse_lm_vf_offset;   // rail, signed codes
  std::vector<int32_t> fuse_lm_agb_min;     // rail, signed codes
  std::vector<int32_t> fuse_lm_agb_max;     // rail, signed codes

  TopInputs();
};

struct TopOutputs {
  uint32_t apb_prdata = 0;
  bool apb_pready = false;
  bool apb_pslverr = false;
  bool lm_irq = false;

  std::vector<uint32_t> lm_core_throttle;  // core, 3 bits
  std::vector<uint32_t> lm_core_stretch;   // core
  std::vector<uint32_t> lm_core_wake_gnt;  // core, bit 0 vector, bit 1 matrix
  bool lm_core_act_snap = false;
  uint32_t lm_core_act_idx = 0;

  std::vector<uint32_t> lm_clk_ratio;  // core
  std::vector<uint32_t> lm_clk_req;    // core

  std::vector<uint32_t> lm_vr_code;  // rail
  std::vector<uint32_t> lm_vr_slew;  // rail
  std::vector<uint32_t> lm_vr_req;   // rail

  TopOutputs();
};

// APB TRANSFERS
struct ApbTransfer {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  uint32_t strb = 0xF;

  // Filled in when the transfer completes
  bool done = false;
  bool aborted = false;  // cut off by a reset
  bool error = false;
  uint32_t rdata = 0;
  uint64_t setup_cycle = 0;     // cycle of the setup phase
  uint64_t complete_cycle = 0;  // cycle whose closing edge samples pready high
};

// REGULATOR ALERT
// The harness drives vr_lm_alert itself. Each rail's level before the delay
// comes from the plant's comparator or is forced by a test, and a pulse
// raises it over either. An edge of that level reaches the port in its own
// cycle, or one cycle later when it is delayed, which is how the first
// synchronizer flop sees an edge in its setup window.
enum class AlertSource { kPlant, kLow, kHigh };
enum class AlertDelay { kRandom, kNever, kAlways };

struct AlertEdge {
  uint64_t cycle = 0;  // first cycle of the new level before the delay
  bool level = false;
  bool delayed = false;  // the port took the level one cycle later
};

// CALLBACK ORDER
// Edge callbacks run after every rising edge, in stage order and then in
// registration order. A plant sets the inputs for the next edge, checkers
// then see the same outputs and the inputs about to be applied.
// Pre-edge callbacks run once per cycle after the inputs have been applied
// and the model evaluated, just before the rising edge, with in() and out()
// holding the settled ports of the cycle. They must not change in().
enum class Stage : int { kPlant = 0, kStimulus = 1, kChecker = 2, kModel = 3 };

class Harness {
 public:
  using Callback = std::function<void(Harness&)>;

  // argv is passed to Verilated::commandArgs, so +verilator+seed+N and
  // +verilator+rand+reset+2 reach the model.
  Harness(int argc, char** argv);
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  // PORTS
  // in() holds the values applied before the next rising edge. out() holds the
  // outputs sampled after the last rising edge.
  TopInputs& in() { return inputs_; }
  const TopInputs& in() const { return inputs_; }
  const TopOutputs& out() const { return outputs_; }

  // Number of rising edges since construction. Cycle n is the time between
  // edge n and edge n+1, so out() describes cycle cycle().
  uint64_t cycle() const { return cycle_; }

  // The tick is visible at the ports as the activity snapshot strobe.
  bool tick() const { return outputs_.lm_core_act_snap; }

  // CLOCK AND RESET
  void step(uint64_t cycles = 1);
  // Asynchronous: the new level is evaluated at once, away from the edge.
  void set_reset(bool asserted);
  // Assert reset, hold for the given rising edges, release, and step past the
  // release so that the next cycle is the first one after reset.
  void reset(unsigned hold_cycles = 4);
  bool in_reset() const { return !inputs_.rst_n; }

  // Step until pred() holds or the limit passes. Returns whether it held.
  bool step_until(const std::function<bool()>& pred, uint64_t limit);
  // Step until the cycle after the next tick cycle.
  bool step_to_tick(uint64_t limit = 1u << 20);

  // Cycle of the last tick seen at the ports, 0 before the first one.
  uint64_t last_tick_cycle() const { return last_tick_cycle_; }

  // REGULATOR ALERT
  // The level of cycle n is decided just before edge n+1, after every edge
  // callback of edge n, so a source, pulse or delay set from a callback or
  // between two steps takes effect in the cycle cycle(). Edge callbacks see
  // in().vr_lm_alert of the previous cycle, and pre-edge callbacks see the
  // port value of their own cycle.
  void set_alert_source(unsigned rail, AlertSource source) { alert_[rail].source = source; }
  void set_alert_delay(unsigned rail, AlertDelay delay) { alert_[rail].delay = delay; }
  void set_alert_delay_all(AlertDelay delay);
  // Reseeds every rail's delay draw, each rail from its own stream.
  void set_alert_seed(uint64_t seed);
  // Comparator output of the plant for this cycle.
  void set_plant_alert(unsigned rail, bool level) { alert_[rail].plant = level; }
  // High before the delay for the given cycles from first_cycle on, over any
  // source. Pulses of a rail may overlap.
  void alert_pulse(unsigned rail, uint64_t first_cycle, uint64_t cycles);
  void clear_alert_pulses(unsigned rail) { alert_[rail].pulses.clear(); }
  // Level before the delay and at the port, of the last cycle decided.
  bool alert_level(unsigned rail) const { return alert_[rail].level; }
  bool alert_port(unsigned rail) const { return inputs_.vr_lm_alert[rail] != 0; }
  // Every edge before the delay since construction or the last clear.
  const std::vector<AlertEdge>& alert_edges(unsigned rail) const { return alert_[rail].edges; }
  void clear_alert_edges();

  // CALLBACKS
  int add_callback(Stage stage, Callback callback);
  int add_pre_edge_callback(Callback callback);
  void remove_callback(int id);

  // APB
  // Blocking transfers step the clock, so every callback keeps running.
  // Both return pslverr and fail the test if the transfer never completes.
  bool apb_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  uint32_t apb_read(uint32_t addr, bool* error = nullptr);
  // Queued transfers start in the cycle after the previous one completes, or
  // in the next cycle when idle. The pointer stays valid until the harness is
  // destroyed.
  std::shared_ptr<ApbTransfer> apb_post(const ApbTransfer& transfer);
  bool apb_idle() const { return apb_queue_.empty() && !apb_active_; }
  // Cycles without pready before a transfer is declared hung.
  void set_apb_timeout(unsigned cycles) { apb_timeout_ = cycles; }

  // CHECKS AND VERDICT
  // Every call counts one check. A failure prints the message with the cycle.
  bool check(bool condition, const char* format, ...)
      __attribute__((format(printf, 3, 4)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  uint64_t checks() const { return checks_; }
  uint64_t failures() const { return failures_; }
  // RTL assertion failures so far, which finish() adds to the failures
  int assertion_failures() const;
  // Prints "PASS name: N checks" or "FAIL name: ..." and returns the exit code.
  int finish(const std::string& name);
  // Stop printing failures after this many, counting continues.
  void set_failure_print_limit(unsigned limit) { print_limit_ = limit; }

  // Direct access for tracing or the model.
  Vlm_top& top() { return *top_; }

 private:
  void apply_inputs();
  void sample_outputs();
  void apb_before_edge();
  void apb_after_edge();
  void drive_alert();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vlm_top> top_;
  TopInputs inputs_;
  TopOutputs outputs_;
  uint64_t cycle_ = 0;

  struct Entry {
    int id;
    Stage stage;
    Callback callback;
  };
  std::vector<Entry> callbacks_;
  std::vector<Entry> pre_edge_callbacks_;
  int next_id_ = 0;

  std::deque<std::shared_ptr<ApbTransfer>> apb_queue_;
  std::shared_ptr<ApbTransfer> apb_active_;
  bool apb_access_ = false;
  bool apb_completing_ = false;
  unsigned apb_wait_ = 0;
  unsigned apb_timeout_ = 64;

  struct AlertPulse {
    uint64_t first = 0;
    uint64_t end = 0;
  };
  struct AlertRail {
    AlertSource source = AlertSource::kPlant;
    AlertDelay delay = AlertDelay::kRandom;
    bool plant = false;
    bool level = false;
    std::vector<AlertPulse> pulses;
    std::vector<AlertEdge> edges;
    std::mt19937_64 draw;
  };
  std::vector<AlertRail> alert_;
  uint64_t last_tick_cycle_ = 0;

  uint64_t checks_ = 0;
  uint64_t failures_ = 0;
  int assert_count_ = 0;
  unsigned print_limit_ = 20;
};

}  // namespace lm
