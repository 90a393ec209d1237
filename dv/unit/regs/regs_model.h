#ifndef REGS_MODEL_H
#define REGS_MODEL_H

#include <cstdint>
#include <initializer_list>
#include <map>
#include <string>
#include <tuple>
#include <vector>

#include "lm_regs.h"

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

static const unsigned NC = LM_NUM_CORES;
static const unsigned NR = LM_NUM_RAILS;
static const unsigned SW = LM_SENSOR_W;
static const unsigned NE = LM_NUM_EVENTS;
static const unsigned AW = LM_ACT_W;
static const unsigned NACC = NR + 1;
static const unsigned WORDS = (NC + 31) / 32;
static const unsigned NWAKE = LM_DIDT_REQUESTERS(NC / NR);  // requesters of a rail

// BIT VECTORS AND PACKED RECORDS
struct Bits {
  std::vector<uint32_t> w;
  unsigned n = 0;
  explicit Bits(unsigned width = 0) : w((width + 31) / 32, 0), n(width) {}
  void set(unsigned off, unsigned width, uint64_t v) {
    for (unsigned i = 0; i < width; i++) {
      unsigned k = off + i;
      if ((v >> i) & 1u)
        w[k / 32] |= 1u << (k % 32);
      else
        w[k / 32] &= ~(1u << (k % 32));
    }
  }
  uint64_t get(unsigned off, unsigned width) const {
    uint64_t v = 0;
    for (unsigned i = 0; i < width; i++) {
      unsigned k = off + i;
      if ((w[k / 32] >> (k % 32)) & 1u) v |= 1ull << i;
    }
    return v;
  }
};

// Fields in declaration order, the first one in the most significant bits
struct Layout {
  struct Field {
    std::string name;
    unsigned width, count, offset;
  };
  std::vector<Field> fields;
  unsigned total = 0;
  Layout(std::initializer_list<std::tuple<const char*, unsigned, unsigned>> list) {
    for (auto& t : list) total += std::get<1>(t) * std::get<2>(t);
    unsigned top = total;
    for (auto& t : list) {
      top -= std::get<1>(t) * std::get<2>(t);
      fields.push_back({std::get<0>(t), std::get<1>(t), std::get<2>(t), top});
    }
  }
  const Field& at(const std::string& name) const;
};

struct Record {
  const Layout* layout;
  Bits bits;
  explicit Record(const Layout& l) : layout(&l), bits(l.total) {}
  void set(const std::string& f, unsigned i, uint64_t v);
  uint64_t get(const std::string& f, unsigned i = 0) const;
};

extern const Layout L_SNS, L_DROOP, L_THERM, L_PM, L_LIM, L_ALLOC, L_VF, L_EVT, L_DIDT, L_AGB,
    L_SAFE, L_ALERT, L_ALERT_PUB;

// Widths of the supervision records
static const unsigned SAFE_CORE_KINDS = 4, SAFE_RAIL_KINDS = 7, SAFE_UNITS = 5;

// INPUTS SEEN BY THE REGISTER FILE IN ONE CYCLE
struct Inputs {
  Record sns{L_SNS}, droop{L_DROOP}, therm{L_THERM}, pm{L_PM}, lim{L_LIM}, alloc{L_ALLOC},
      vf{L_VF}, evt{L_EVT}, didt{L_DIDT}, agb{L_AGB}, safe{L_SAFE}, alert{L_ALERT},
      alert_pub{L_ALERT_PUB};
  std::vector<unsigned> throttle = std::vector<unsigned>(NC, 0);
  bool busy[LM_NUM_UNITS_TIMED] = {false, false, false, false};
  bool agb_busy = false;  // not counted by the register file
  uint32_t adopt = 0;     // vfseq_regs_adopt_q, one bit per rail
};

// ONE ACCESS AS THE MODEL SEES IT IN THE FIRST ACCESS CYCLE
struct Access {
  bool err = false;
  uint32_t rdata = 0;
};

struct CfgReg {
  uint32_t reset, mask;
  bool lockable;
};

// TRANSACTION-LEVEL MODEL OF THE REGISTER FILE, CYCLE BY CYCLE
class RegsModel {
 public:
  RegsModel();
  void reset();

  // Decide a transfer in its first access cycle
  Access access(bool write, uint32_t addr, uint32_t data, unsigned strb, const Inputs& in) const;

  // Advance one cycle. wr is a write completing in this cycle, rd a read in
  // its first access cycle.
  void cycle(const Inputs& in, bool wr, uint32_t wr_addr, uint32_t wr_data, bool rd,
             uint32_t rd_addr);

  // Outputs during the current cycle
  bool tick() const { return cycle_ == interval() - 1; }
  bool applied() const { return applied_; }
  bool irq() const { return irq_out_; }
  uint32_t stamp() const { return stamp_; }
  uint32_t cycle_count() const { return cycle_; }
  uint32_t interval() const { return active_.at(LM_INTERVAL) & 0xFFFFu; }
  const std::vector<bool>& bad_clr() const { return cmd_bad_; }
  const std::vector<bool>& fault_clr() const { return cmd_fault_; }
  const std::vector<bool>& violation_clr() const { return cmd_violation_; }
  const std::vector<bool>& worst_clr() const { return cmd_worst_; }
  // Supervision commands, one mask per core and rail
  const std::vector<uint32_t>& safe_core_clr() const { return cmd_core_clr_; }
  const std::vector<uint32_t>& safe_rail_clr() const { return cmd_rail_clr_; }
  uint32_t safe_pkg_clr() const { return cmd_pkg_clr_; }
  bool safe_log_pop() const { return cmd_log_pop_; }
  bool safe_overflow_clr() const { return cmd_overflow_clr_; }
  bool deferring() const { return shadow_write_age_ <= LM_APPLY_CHECK_CYCLES - 1; }

  // Map queries for the tests
  const std::map<uint32_t, CfgReg>& cfg_map() const { return meta_; }
  uint32_t shadow(uint32_t a) const { return shadow_.at(a); }
  uint32_t active(uint32_t a) const { return active_.at(a); }
  bool lock() const { return lock_; }
  bool pending() const { return pending_; }
  bool table_pending(unsigned r) const { return table_pending_[r]; }
  bool table_dirty(unsigned r) const { return table_dirty_[r]; }
  uint32_t irq_status() const { return irq_status_; }
  uint32_t trips(unsigned r) const { return trips_[r]; }
  std::vector<uint32_t> mapped_addresses() const;

  // Legality of a shadow set, returns the check number and its index
  static unsigned legality(const std::map<uint32_t, uint32_t>& sh, unsigned& index);

 private:
  bool decode(uint32_t addr, bool& writable, uint32_t& rdata, const Inputs& in) const;
  bool status_read(uint32_t addr, uint32_t& rdata, const Inputs& in) const;
  bool apply_ok_now() const;
  static int table_rail(uint32_t addr);

  std::map<uint32_t, CfgReg> meta_;
  std::map<uint32_t, uint32_t> shadow_, active_;
  bool lock_ = false, pending_ = false, applied_ = false;
  uint32_t apply_check_ = 0, apply_index_ = 0, apply_count_ = 0;
  uint32_t cycle_ = 0, stamp_ = 0;
  bool tick_prev_ = false, tick_prev2_ = false;
  uint64_t acc_[LM_MAX_RAILS + 1] = {};
  uint64_t pend_[LM_MAX_RAILS + 1] = {};
  uint32_t snap_[LM_MAX_RAILS + 1] = {};
  std::vector<uint32_t> resid_;
  bool busy_prev_[LM_NUM_UNITS_TIMED] = {};
  uint32_t overrun_ = 0;
  uint32_t done_[LM_NUM_UNITS_TIMED] = {};
  Inputs prev_;
  uint32_t irq_status_ = 0, irq_enable_ = 0;
  bool irq_out_ = false;
  std::vector<bool> cmd_bad_, cmd_fault_, cmd_violation_, cmd_worst_;
  std::vector<uint32_t> cmd_core_clr_, cmd_rail_clr_;
  uint32_t cmd_pkg_clr_ = 0;
  bool cmd_log_pop_ = false, cmd_overflow_clr_ = false;
  uint32_t shadow_write_age_ = 1;  // cycles since the last shadow write completed
  bool table_dirty_[LM_MAX_RAILS] = {}, table_pending_[LM_MAX_RAILS] = {};
  uint32_t trips_[LM_MAX_RAILS] = {};
};

#endif
