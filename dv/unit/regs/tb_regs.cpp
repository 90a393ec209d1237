#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <type_traits>

#include "Vlm_regs.h"
#include "regs_model.h"
#include "verilated.h"

// PORT COPY
template <typename T>
static typename std::enable_if<std::is_integral<T>::value>::type put_port(T& port, const Bits& b) {
  port = (T)b.get(0, b.n);
}
template <std::size_t N>
static void put_port(VlWide<N>& port, const Bits& b) {
  for (std::size_t i = 0; i < N; i++) port[i] = i < b.w.size() ? b.w[i] : 0;
}
template <typename T>
static typename std::enable_if<std::is_integral<T>::value, uint64_t>::type port_bits(
    const T& port, unsigned i) {
  return (uint64_t)(port >> i) & 1u;
}
template <std::size_t N>
static uint64_t port_bits(const VlWide<N>& port, unsigned i) {
  return (port[i / 32] >> (i % 32)) & 1u;
}

// TESTBENCH
class Tb {
 public:
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vlm_regs> top;
  RegsModel model;
  Inputs in;
  std::mt19937 rng;
  uint64_t checks = 0, errors = 0, cycles = 0;
  bool in_reset = false;

  // Transfer events of the current cycle
  bool wr_now = false, rd_now = false;
  uint32_t wr_addr = 0, wr_data = 0, rd_addr = 0;

  // Per-cycle input hook, run after each clock edge for the next cycle
  std::function<void()> on_cycle;

  // A quiet sequencer adopts a pending table after adopt_delay cycles, and a
  // test may drive in.adopt itself instead.
  bool auto_adopt = true;
  unsigned adopt_delay = 0;
  unsigned adopt_age[LM_MAX_RAILS] = {};
  uint32_t adopt_extra = 0;  // pulses of rails that need not be pending
  uint64_t adopt_pulses = 0;

  Tb(int argc, char** argv, uint32_t seed) : rng(seed) {
    ctx.reset(new VerilatedContext);
    ctx->commandArgs(argc, argv);
    top.reset(new Vlm_regs{ctx.get()});
  }

  void check(bool ok, const char* what) {
    checks++;
    if (!ok) {
      errors++;
      if (errors < 20)
        std::printf("ERROR cycle %llu (CYCLE %u): %s\n", (unsigned long long)cycles,
                    model.cycle_count(), what);
    }
  }

  void drive() {
    put_port(top->snsif_regs_stat_q, in.sns.bits);
    put_port(top->droop_regs_stat_q, in.droop.bits);
    put_port(top->therm_regs_pub_q, in.therm.bits);
    put_port(top->pmeter_regs_pub_q, in.pm.bits);
    put_port(top->limit_regs_pub_q, in.lim.bits);
    put_port(top->alloc_regs_pub_q, in.alloc.bits);
    put_port(top->vfseq_regs_stat_q, in.vf.bits);
    put_port(top->vfseq_regs_evt_q, in.evt.bits);
    put_port(top->didt_regs_stat_q, in.didt.bits);
    put_port(top->agb_regs_stat_q, in.agb.bits);
    put_port(top->safe_regs_stat_q, in.safe.bits);
    put_port(top->valert_regs_stat_q, in.alert.bits);
    put_port(top->valert_regs_pub_q, in.alert_pub.bits);
    top->agb_regs_busy_q = in.agb_busy;
    Bits thr(3 * NC);
    for (unsigned c = 0; c < NC; c++) thr.set(3 * c, 3, in.throttle[c]);
    put_port(top->droop_regs_throttle_s3, thr);
    top->therm_regs_busy_q = in.busy[LM_UNIT_THERM];
    top->pmeter_regs_busy_q = in.busy[LM_UNIT_PMETER];
    top->limit_regs_busy_q = in.busy[LM_UNIT_LIMIT];
    top->alloc_regs_busy_q = in.busy[LM_UNIT_ALLOC];
    top->apb_pprot = rng() & 7u;
    top->vfseq_regs_adopt_q = in.adopt;
  }

  // regs_vfseq_table_q is {active, shadow, pending}, pending in the low
  // bits, and each table is {vf_ratio, vf_vcode}. The words are compared
  // every 16th cycle to keep the run short.
  bool table_port_ok() const {
    bool ok = true;
    for (unsigned r = 0; r < NR; r++) ok &= port_bits(top->regs_vfseq_table_q, r) == model.table_pending(r);
    if (cycles % 16 != 0) return ok;
    const unsigned table_bits = 16 * NR * LM_VF_POINTS;
    for (unsigned r = 0; r < NR; r++) {
      for (unsigned p = 0; p < LM_VF_POINTS; p++) {
        unsigned at = r * LM_VF_POINTS + p;
        for (unsigned copy = 0; copy < 2; copy++) {
          uint32_t word = copy ? model.active(LM_VF_TABLE(r, p)) : model.shadow(LM_VF_TABLE(r, p));
          unsigned base = NR + copy * table_bits;
          ok &= port_field(top->regs_vfseq_table_q, base + 8 * at, 8) == ((word >> 8) & 0xFFu);
          ok &= port_field(top->regs_vfseq_table_q, base + 8 * (NR * LM_VF_POINTS + at), 8) ==
                (word & 0xFFu);
        }
      }
    }
    return ok;
  }

  // Compare the outputs of the current cycle with the model, then advance
  void step() {
    if (auto_adopt) {
      in.adopt = adopt_extra;
      adopt_extra = 0;
      for (unsigned r = 0; r < NR; r++) {
        adopt_age[r] = model.table_pending(r) ? adopt_age[r] + 1 : 0;
        if (adopt_age[r] > adopt_delay) in.adopt |= 1u << r;
      }
    }
    if (!in_reset) adopt_pulses += __builtin_popcount(in.adopt);
    drive();
    top->clk = 0;
    top->eval();
    if (!in_reset) {
      check(top->regs_units_tick_q == model.tick(), "tick");
      check(top->regs_units_applied_q == model.applied(), "applied");
      check(top->lm_irq == model.irq(), "lm_irq");
      check(top->regs_units_stamp_q == model.stamp(), "stamp");
      bool cmd_ok = true;
      for (unsigned c = 0; c < NC; c++) {
        cmd_ok &= port_bits(top->regs_snsif_cmd_q, c) == model.bad_clr()[c];
        cmd_ok &= port_bits(top->regs_therm_cmd_q, c) == model.fault_clr()[c];
      }
      check(cmd_ok, "command pulses");
      // regs_didt_cmd_q is {violation_clr, worst_clr}, worst_clr in the low bits
      bool didt_ok = true;
      for (unsigned r = 0; r < NR; r++) {
        didt_ok &= port_bits(top->regs_didt_cmd_q, r) == model.worst_clr()[r];
        didt_ok &= port_bits(top->regs_didt_cmd_q, NR + r) == model.violation_clr()[r];
      }
      check(didt_ok, "di/dt command pulses");
      check(safe_cmd_ok(), "supervision command pulses");
      check(unit_cfg_ok(), "di/dt, guardband and stagger outputs follow the active copy");
      check(table_port_ok(), "shadow tables and pending flags to the sequencer");
      model.cycle(in, wr_now, wr_addr, wr_data, rd_now, rd_addr);
    } else {
      check(!top->apb_pready && !top->apb_pslverr && !top->regs_units_tick_q && !top->lm_irq,
            "outputs low in reset");
    }
    top->clk = 1;
    top->eval();
    ctx->timeInc(1);
    cycles++;
    if (on_cycle) on_cycle();
  }

  // regs_safe_cmd_q from the low bits: overflow_clr, log_pop, pkg_clr,
  // rail_clr per rail, core_clr per core
  static const unsigned CMD_PKG = 2, CMD_RAIL = CMD_PKG + SAFE_UNITS,
                        CMD_CORE = CMD_RAIL + SAFE_RAIL_KINDS * NR;
  uint32_t cmd_core(unsigned c) const {
    return (uint32_t)port_field(top->regs_safe_cmd_q, CMD_CORE + SAFE_CORE_KINDS * c,
                                SAFE_CORE_KINDS);
  }
  uint32_t cmd_rail(unsigned r) const {
    return (uint32_t)port_field(top->regs_safe_cmd_q, CMD_RAIL + SAFE_RAIL_KINDS * r,
                                SAFE_RAIL_KINDS);
  }
  uint32_t cmd_pkg() const { return (uint32_t)port_field(top->regs_safe_cmd_q, CMD_PKG, SAFE_UNITS); }
  bool cmd_pop() const { return port_bits(top->regs_safe_cmd_q, 1); }
  bool cmd_overflow_clr() const { return port_bits(top->regs_safe_cmd_q, 0); }
  bool cmd_none() const {
    for (unsigned c = 0; c < NC; c++)
      if (cmd_core(c)) return false;
    for (unsigned r = 0; r < NR; r++)
      if (cmd_rail(r)) return false;
    return !cmd_pkg() && !cmd_pop() && !cmd_overflow_clr();
  }
  bool safe_cmd_ok() const {
    bool ok = cmd_pkg() == model.safe_pkg_clr() && cmd_pop() == model.safe_log_pop() &&
              cmd_overflow_clr() == model.safe_overflow_clr();
    for (unsigned c = 0; c < NC; c++) ok &= cmd_core(c) == model.safe_core_clr()[c];
    for (unsigned r = 0; r < NR; r++) ok &= cmd_rail(r) == model.safe_rail_clr()[r];
    return ok;
  }

  // Active di/dt, guardband and stagger fields on the unit outputs
  template <typename T>
  static uint64_t port_field(const T& port, unsigned off, unsigned width) {
    uint64_t v = 0;
    for (unsigned i = 0; i < width; i++) v |= port_bits(port, off + i) << i;
    return v;
  }
  bool unit_cfg_ok() const {
    uint32_t bucket = model.active(LM_DIDT_BUCKET), cost = model.active(LM_DIDT_COST);
    uint32_t window = model.active(LM_AGB_WINDOW), target = model.active(LM_AGB_TARGET);
    uint32_t burst = model.active(LM_AGB_BURST);
    uint32_t stagger = model.active(LM_VF_STAGGER);
    // lm_didt_cfg_t: capacity, refill, cost[1], cost[0], wait_bound (10 bits)
    bool ok = port_field(top->regs_didt_cfg_q, 0, 10) == model.active(LM_DIDT_BOUND) &&
              port_field(top->regs_didt_cfg_q, 10, 8) == (cost & 0xFFu) &&
              port_field(top->regs_didt_cfg_q, 18, 8) == ((cost >> 8) & 0xFFu) &&
              port_field(top->regs_didt_cfg_q, 26, 8) == ((bucket >> 8) & 0xFFu) &&
              port_field(top->regs_didt_cfg_q, 34, 8) == (bucket & 0xFFu);
    // lm_agb_cfg_t: window, low_target, high_target, step, hold, quiet_gap, residency
    ok &= port_field(top->regs_agb_cfg_q, 0, 8) == ((burst >> 8) & 0xFFu) &&
          port_field(top->regs_agb_cfg_q, 8, 8) == (burst & 0xFFu) &&
          port_field(top->regs_agb_cfg_q, 16, 8) == ((window >> 16) & 0xFFu) &&
          port_field(top->regs_agb_cfg_q, 24, 4) == ((window >> 8) & 0xFu) &&
          port_field(top->regs_agb_cfg_q, 28, 16) == (target >> 16) &&
          port_field(top->regs_agb_cfg_q, 44, 16) == (target & 0xFFFFu) &&
          port_field(top->regs_agb_cfg_q, 60, 8) == (window & 0xFFu);
    // lm_vfseq_cfg_t ends with incr_spacing, incr_step
    ok &= port_field(top->regs_vfseq_cfg_q, 0, 8) == ((stagger >> 16) & 0xFFu) &&
          port_field(top->regs_vfseq_cfg_q, 8, 16) == (stagger & 0xFFFFu);
    // lm_valert_cfg_t: enable, filter, level, step, hold, stuck_timeout, handoff_timeout
    uint32_t response = model.active(LM_ALERT_RESPONSE), timeout = model.active(LM_ALERT_TIMEOUT);
    ok &= port_field(top->regs_valert_cfg_q, 0, 16) == (timeout >> 16) &&
          port_field(top->regs_valert_cfg_q, 16, 16) == (timeout & 0xFFFFu) &&
          port_field(top->regs_valert_cfg_q, 32, 8) == model.active(LM_ALERT_HOLD) &&
          port_field(top->regs_valert_cfg_q, 40, 8) == ((response >> 16) & 0xFFu) &&
          port_field(top->regs_valert_cfg_q, 48, 3) == ((response >> 8) & 7u) &&
          port_field(top->regs_valert_cfg_q, 51, 4) == (response & 0xFu) &&
          port_field(top->regs_valert_cfg_q, 55, NR) == model.active(LM_ALERT_ENABLE);
    return ok;
  }

  void idle(unsigned n) {
    top->apb_psel = 0;
    top->apb_penable = 0;
    for (unsigned i = 0; i < n; i++) step();
  }

  void reset_assert() {
    top->rst_n = 0;
    top->eval();
    in_reset = true;
    model.reset();
  }

  void reset_release() {
    top->rst_n = 1;
    top->eval();
    in_reset = false;
  }

  void power_on() {
    top->clk = 0;
    top->test_mode = 0;
    top->rst_n = 1;
    top->apb_psel = 0;
    top->apb_penable = 0;
    top->eval();
    reset_assert();
    for (int i = 0; i < 4; i++) step();
    reset_release();
  }

  // One APB transfer with the model deciding the response
  struct Result {
    uint32_t data;
    bool err;
  };
  Result apb(bool write, uint32_t addr, uint32_t data, unsigned strb = 0xFu) {
    top->apb_psel = 1;
    top->apb_penable = 0;
    top->apb_pwrite = write;
    top->apb_paddr = addr;
    top->apb_pwdata = data;
    top->apb_pstrb = write ? strb : 0;
    step();
    top->apb_penable = 1;
    check(!top->apb_pready, "pready low in the first access cycle");
    Access exp = model.access(write, addr, data, strb, in);
    rd_now = !write && !exp.err;
    rd_addr = addr;
    step();
    rd_now = false;
    check(top->apb_pready, "pready high in the second access cycle");
    check(top->apb_pslverr == exp.err, "pslverr");
    Result res{top->apb_prdata, (bool)top->apb_pslverr};
    if (!write) {
      checks++;
      if (res.data != exp.rdata) {
        errors++;
        if (errors < 20)
          std::printf("ERROR read 0x%04x: got 0x%08x expected 0x%08x\n", addr, res.data, exp.rdata);
      }
    }
    wr_now = write && !exp.err;
    wr_addr = addr;
    wr_data = data;
    step();
    wr_now = false;
    top->apb_psel = 0;
    top->apb_penable = 0;
    return res;
  }
  uint32_t read(uint32_t a) { return apb(false, a, 0).data; }
  bool write(uint32_t a, uint32_t d, unsigned strb = 0xFu) { return !apb(true, a, d, strb).err; }

  // Idle until the setup cycle is n cycles before a tick cycle
  void align_to_tick(unsigned setup_before_tick) {
    top->apb_psel = 0;
    top->apb_penable = 0;
    unsigned want = model.interval() - 1 - setup_before_tick;
    unsigned guard = 0;
    while (model.cycle_count() != want && guard++ < 70000) step();
  }

  void wait_ticks(unsigned n) {
    for (unsigned i = 0; i < n; i++) {
      idle(1);
      while (!model.tick()) idle(1);
    }
    idle(1);
  }

  // Let the pending apply happen. A tick that a late shadow write deferred
  // leaves COMMIT pending, and the next tick takes it.
  void settle() {
    wait_ticks(1);
    if (read(LM_COMMIT) & LM_COMMIT_GO_MASK) wait_ticks(1);
  }

  void commit() {
    write(LM_COMMIT, 1);
    settle();
  }

  void randomize_status() {
    for (auto* r : {&in.sns, &in.droop, &in.therm, &in.pm, &in.lim, &in.alloc, &in.vf, &in.didt,
                    &in.agb, &in.safe, &in.alert, &in.alert_pub})
      for (auto& w : r->bits.w) w = rng();
    in.agb_busy = rng() & 1u;
    // Keep only the declared bits
    for (auto* r : {&in.sns, &in.droop, &in.therm, &in.pm, &in.lim, &in.alloc, &in.vf, &in.didt,
                    &in.agb, &in.safe, &in.alert, &in.alert_pub}) {
      unsigned n = r->bits.n;
      if (n % 32) r->bits.w.back() &= (1u << (n % 32)) - 1u;
    }
  }

  int finish(const char* name) {
    top->final();
    if (errors == 0 && checks > 0) {
      std::printf("PASS %s: %llu checks, %llu cycles\n", name, (unsigned long long)checks,
                  (unsigned long long)cycles);
      return 0;
    }
    std::printf("FAIL %s: %llu errors in %llu checks\n", name, (unsigned long long)errors,
                (unsigned long long)checks);
    return 1;
  }
};

// TESTS
// Reset values and access rules of every register, and every PSLVERR case
static void test_access(Tb& tb) {
  tb.check(tb.read(LM_PARAM) == LM_PARAM_VALUE(NC, NR, SW, NE, AW), "PARAM matches the build");
  tb.check(tb.read(LM_ID) == LM_ID_RESET, "ID");
  std::vector<uint32_t> mapped = tb.model.mapped_addresses();
  tb.check(!mapped.empty(), "map not empty");

  // Reset value of every register
  for (uint32_t a : mapped) tb.read(a);
  for (auto& m : tb.model.cfg_map()) {
    tb.check(tb.read(m.first) == m.second.reset, "shadow reset value");
    tb.check(tb.read(LM_ACTIVE(m.first)) == m.second.reset, "active reset value");
  }

  // Every configuration register: all ones, zero, a random value, then restore
  for (auto& m : tb.model.cfg_map()) {
    uint32_t a = m.first;
    tb.check(tb.write(a, 0xFFFFFFFFu), "write accepted");
    tb.check(tb.read(a) == m.second.mask, "write all ones reads the field mask");
    tb.write(a, 0);
    tb.check(tb.read(a) == 0, "write zero");
    tb.write(a, tb.rng());
    tb.read(a);
    tb.check(!tb.write(a, 0x5A5A5A5Au, 0x7u), "partial strobe rejected");
    tb.check(!tb.write(a, 0x5A5A5A5Au, 0x0u), "empty strobe rejected");
    tb.read(a);
    tb.write(a, m.second.reset);
    tb.check(!tb.write(LM_ACTIVE(a), 0xFFFFFFFFu), "active copy is read only");
    tb.check(tb.read(LM_ACTIVE(a)) == m.second.reset, "active copy unchanged by shadow writes");
  }

  // Writes to every other register, read back through the model
  for (uint32_t a : mapped) {
    if (tb.model.cfg_map().count(a) || a == LM_LOCK || a == LM_COMMIT) continue;
    tb.write(a, tb.rng());
    tb.read(a);
    tb.write(a, 0xFFFFFFFFu, 0x3u);
  }

  // Every word address of the used windows and a sample of the rest
  for (uint32_t a = 0; a < 0x0CA0u; a += 4) tb.read(a);
  for (uint32_t a = 0x4000; a < 0x4CA0u; a += 4) tb.read(a);
  for (uint32_t a = 0x8000; a < 0x8A00u; a += 4) {
    tb.read(a);
    tb.write(a, 0);
  }
  for (uint32_t a = 0x8C00; a < 0x8E00u; a += 4) {
    tb.read(a);
    tb.write(a, 0);
  }
  for (int i = 0; i < 400; i++) {
    uint32_t a = tb.rng() & 0xFFFFu;
    if (i & 1) tb.read(a);
    else tb.write(a, tb.rng(), (i & 2) ? 0xFu : tb.rng() & 0xFu);
  }

  // Misaligned addresses, per-element slots past the build's size
  for (uint32_t base : {LM_CTRL, LM_LIM_CORE(0), LM_VF_TABLE(0, 0), LM_ID, LM_CORE_FLAGS(0)})
    for (uint32_t off = 1; off < 4; off++) {
      tb.check(tb.apb(false, base + off, 0).err, "misaligned read errors");
      tb.check(tb.apb(true, base + off, 0).err, "misaligned write errors");
    }
  if (NC < LM_MAX_CORES) {
    tb.check(tb.apb(false, LM_LIM_CORE(NC), 0).err, "core slot at NUM_CORES errors");
    tb.check(tb.apb(true, LM_ALLOC_CORE(NC), 0).err, "core slot write at NUM_CORES errors");
    tb.check(tb.apb(false, LM_CORE_RATIO(NC), 0).err, "status slot at NUM_CORES errors");
  }
  tb.check(tb.apb(false, LM_RESID(NC), 0).err, "residency slot at NUM_CORES errors");
  // The slot after the sixteenth event is PM_VLAW(0).
  if (NE < LM_MAX_EVENTS) tb.check(tb.apb(false, LM_PM_COEF(NE), 0).err, "event slot at NUM_EVENTS errors");
  if (NR < LM_MAX_RAILS) {
    tb.check(tb.apb(false, LM_PM_VLAW(NR), 0).err, "voltage law of a missing rail errors");
    tb.check(tb.apb(false, LM_VF_TABLE(NR, 0), 0).err, "table of a missing rail errors");
    tb.check(tb.apb(true, LM_VF_GUARD(NR), 0).err, "guard of a missing rail errors");
    tb.check(tb.apb(false, LM_ENERGY_RAIL_LO(NR), 0).err, "energy of a missing rail errors");
  }
  if (WORDS < LM_BITMAP_WORDS) tb.check(tb.apb(true, LM_SNS_OFF(1), 0).err, "bit map word errors");

  // Read-only registers keep their value after a refused write
  for (uint32_t a : {LM_ID, LM_PARAM, LM_APPLY_STATUS, LM_CYCLE, LM_STAMP, LM_PM_PKG_POWER}) {
    tb.check(tb.apb(true, a, 0xFFFFFFFFu).err, "read-only write errors");
  }
  tb.check(tb.read(LM_ID) == LM_ID_RESET, "ID unchanged");

  // A write-only command reads zero without an error
  tb.check(!tb.apb(false, LM_SNS_BAD_CLR(0), 0).err, "command read is not an error");
}

// A shadow write in the tick cycle, COMMIT in the tick cycle, rejection of each check
static void test_apply(Tb& tb) {
  // Shadow write completing in the tick cycle, COMMIT already pending
  tb.write(LM_COMMIT, 1);
  tb.align_to_tick(2);
  tb.write(LM_DROOP_CTRL, 0x00100433u);
  tb.check(tb.read(LM_ACTIVE(LM_DROOP_CTRL)) == LM_DROOP_CTRL_RESET,
           "write in the tick cycle defers the apply");
  tb.check(tb.read(LM_COMMIT) == 1, "COMMIT still pending after the deferred tick");
  tb.wait_ticks(1);
  tb.check(tb.read(LM_ACTIVE(LM_DROOP_CTRL)) == 0x00100433u, "applied at the next tick");
  tb.check(tb.read(LM_COMMIT) == 0, "pending cleared by the apply");

  // Write completing in the cycle after the tick waits for the next COMMIT
  tb.write(LM_COMMIT, 1);
  tb.align_to_tick(1);
  tb.write(LM_DROOP_CTRL, 0x00200555u);
  tb.check(tb.read(LM_ACTIVE(LM_DROOP_CTRL)) == 0x00100433u, "write after the tick not applied");
  tb.wait_ticks(1);
  tb.check(tb.read(LM_ACTIVE(LM_DROOP_CTRL)) == 0x00100433u, "no apply without COMMIT");

  // COMMIT completing in the tick cycle is applied at that tick
  uint32_t count = tb.read(LM_APPLY_STATUS) >> 16;
  tb.align_to_tick(2);
  tb.write(LM_COMMIT, 1);
  tb.idle(1);
  tb.check(tb.read(LM_ACTIVE(LM_DROOP_CTRL)) == 0x00200555u, "COMMIT in the tick cycle applied");
  tb.check((tb.read(LM_APPLY_STATUS) >> 16) == count + 1, "apply count");

  // COMMIT completing one cycle before the tick
  tb.write(LM_DROOP_CTRL, 0x00300666u);
  tb.align_to_tick(3);
  tb.write(LM_COMMIT, 1);
  tb.idle(2);
  tb.check(tb.read(LM_ACTIVE(LM_DROOP_CTRL)) == 0x00300666u, "COMMIT before the tick applied");

  // COMMIT completing in the cycle after the tick
  tb.write(LM_DROOP_CTRL, LM_DROOP_CTRL_RESET);
  tb.align_to_tick(1);
  tb.write(LM_COMMIT, 1);
  tb.check(tb.read(LM_COMMIT) == 1, "COMMIT after the tick stays pending");
  tb.wait_ticks(1);
  tb.check(tb.read(LM_ACTIVE(LM_DROOP_CTRL)) == LM_DROOP_CTRL_RESET, "applied at the next tick");

  // Each check: an illegal value is rejected whole and the active copy holds
  struct Bad {
    uint32_t addr, value;
    unsigned check, index;
  };
  uint32_t last = LM_VF_TABLE(NR - 1, 31);
  std::vector<Bad> cases = {
      {LM_INTERVAL, 383, LM_CHECK_INTERVAL, 0},
      {LM_SNS_CTRL, 0x00100600u, LM_CHECK_SNS_VOTE, 0},
      {LM_SNS_RANGE, 0x00050005u, LM_CHECK_SNS_RANGE, 0},
      {LM_SNS_MARGIN, 0x060A0C08u, LM_CHECK_SNS_MARGIN_REL, 1},
      {LM_SNS_MARGIN, 0x06070408u, LM_CHECK_SNS_MARGIN_REL, 0},
      {LM_DROOP_CTRL, 0x00400870u, LM_CHECK_DROOP_L1, 0},
      {LM_DROOP_CTRL, 0x00400823u, LM_CHECK_DROOP_ORDER, 0},
      {LM_THERM_WARN, 0x02A902A8u, LM_CHECK_THERM_WARN_HYST, 0},
      {LM_THERM_HIGH, 0x02F902F8u, LM_CHECK_THERM_HIGH_HYST, 0},
      {LM_THERM_CRIT, 0x03490348u, LM_CHECK_THERM_CRIT_HYST, 0},
      {LM_THERM_WARN, 0x029402F9u, LM_CHECK_THERM_TRIP_ORDER, 0},
      {LM_THERM_HIGH, 0x02E40349u, LM_CHECK_THERM_TRIP_ORDER, 0},
      {LM_THERM_RANGE, 0x00080008u, LM_CHECK_THERM_RANGE, 0},
      {LM_PM_GAIN_INIT(NR - 1), 0x1FFFu, LM_CHECK_PM_GAIN_INIT, NR - 1},
      {LM_PM_GAIN_INIT(0), 0x8000u, LM_CHECK_PM_GAIN_INIT, 0},
      {LM_LIM_SHIFT, 0x00000515u, LM_CHECK_LIM_SUST_SHIFT, 0},
      {LM_LIM_SHIFT, 0x00000D0Au, LM_CHECK_LIM_BURST_SHIFT, 0},
      {LM_VF_VRANGE, 0x0063E664u, LM_CHECK_VF_BOOT, 0},
      {LM_VF_VRANGE, 0x00E7E664u, LM_CHECK_VF_BOOT, 0},
      {LM_VF_TABLE(0, 5), (LM_VF_TABLE_RESET(5) & 0xFF00u) | 0x0Eu, LM_CHECK_VF_TABLE, 5},
      {LM_VF_TABLE(0, 5), (LM_VF_TABLE_RESET(5) & 0x00FFu) | 0x7700u, LM_CHECK_VF_TABLE, 5},
      {last, 0, LM_CHECK_VF_TABLE, (NR - 1) * 32 + 31},
      {LM_VF_VMEAN, 0x00000020u, LM_CHECK_NONE, 0},
      {LM_VF_VMEAN, 0x00050011u, LM_CHECK_VF_VMEAN, 0},
      {LM_VF_VMEAN, 0x00040000u, LM_CHECK_VF_VMEAN, 0},
      {LM_SAFE, 0x0004E728u, LM_CHECK_SAFE_VCODE, 0},
      {LM_SAFE, 0x00046328u, LM_CHECK_SAFE_VCODE, 0},
  };
  // vmean_log2 of 0 with spacing 32 is legal, so that row must be accepted
  for (auto& bad : cases) {
    uint32_t before = tb.read(LM_ACTIVE(bad.addr));
    uint32_t probe = tb.read(LM_ACTIVE(LM_SNS_TIME));
    tb.write(LM_SNS_TIME, probe ^ 0x00010001u);
    tb.write(bad.addr, bad.value);
    tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
    tb.commit();
    uint32_t status = tb.read(LM_APPLY_STATUS);
    bool legal = bad.addr == LM_VF_VMEAN && bad.value == 0x00000020u;
    if (legal) {
      tb.check((status & 0xFFu) == 0, "legal row accepted");
      tb.check(tb.read(LM_ACTIVE(LM_SNS_TIME)) == (probe ^ 0x00010001u), "legal apply taken");
    } else {
      tb.check((status & 0xFFu) == bad.check, "CHECK names the failing check");
      tb.check(((status >> 8) & 0xFFu) == bad.index, "INDEX names the element");
      tb.check(tb.read(LM_ACTIVE(bad.addr)) == before, "active copy unchanged");
      tb.check(tb.read(LM_ACTIVE(LM_SNS_TIME)) == probe, "whole apply rejected");
      tb.check(tb.read(LM_IRQ_STATUS) & (1u << LM_IRQ_APPLY_REJECT_SHIFT), "reject interrupt");
    }
    tb.write(bad.addr, tb.model.cfg_map().at(bad.addr).reset);
    tb.write(LM_SNS_TIME, probe);
    tb.commit();
    tb.check((tb.read(LM_APPLY_STATUS) & 0xFFu) == 0, "legal again after restore");
  }

  // A new interval length takes effect after the tick that applies it
  tb.write(LM_INTERVAL, 400);
  tb.write(LM_VF_VMEAN, 0x00040019u);
  tb.commit();
  tb.wait_ticks(2);
  tb.check(tb.model.interval() == 400, "interval applied");
  tb.write(LM_INTERVAL, LM_INTERVAL_RESET);
  tb.write(LM_VF_VMEAN, LM_VF_VMEAN_RESET);
  tb.commit();
  tb.wait_ticks(1);

  // LOCK: locked registers refuse writes, a pending apply still takes the shadow
  tb.write(LM_SAFE, 0x0003B030u);
  tb.write(LM_COMMIT, 1);
  tb.check(tb.write(LM_LOCK, 1), "LOCK set");
  tb.check(!tb.write(LM_SAFE, 0x0004B428u), "SAFE locked");
  tb.check(!tb.write(LM_VF_TABLE(0, 0), 0), "table locked");
  tb.check(!tb.write(LM_VF_GUARD(0), 0), "guard locked");
  tb.check(!tb.write(LM_VF_VRANGE, 0), "range locked");
  tb.check(!tb.write(LM_LOCK, 0), "LOCK read only once set");
  tb.check(tb.write(LM_VF_SLEW, 0x01000003u), "unlocked register still writable");
  tb.settle();
  tb.check(tb.read(LM_ACTIVE(LM_SAFE)) == 0x0003B030u, "pending apply taken after LOCK");

  // Refused writes carrying illegal values, the last writes before the tick
  tb.check(tb.write(LM_COMMIT, 0), "COMMIT of zero accepted");
  tb.check(tb.read(LM_COMMIT) == 0, "COMMIT of zero requests nothing");
  for (unsigned round = 0; round < 2; round++) {
    uint32_t stuck = 0x1234u + round;
    tb.write(LM_SNS_STUCK, stuck);
    tb.write(LM_COMMIT, 1);
    if (round == 0)
      tb.check(!tb.write(LM_VF_VRANGE, 0x00FFE664u), "locked write refused");
    else
      tb.check(!tb.write(LM_INTERVAL, 10, 0x3u), "partial strobe refused");
    tb.settle();
    tb.check((tb.read(LM_APPLY_STATUS) & 0xFFu) == 0, "refused write does not reach the check");
    tb.check(tb.read(LM_ACTIVE(LM_SNS_STUCK)) == stuck, "apply after a refused write");
  }
}

// Reset in mid-traffic and an access in the first cycle after reset
static void test_reset(Tb& tb) {
  for (int round = 0; round < 3; round++) {
    tb.write(LM_LIM_SUST_LIMIT, 0x123456u);
    tb.write(LM_LOCK, 1);
    tb.write(LM_IRQ_ENABLE, LM_IRQ_ALL_MASK);
    tb.idle(37 * round);

    // Cut a write off in its first access cycle
    tb.top->apb_psel = 1;
    tb.top->apb_penable = 0;
    tb.top->apb_pwrite = 1;
    tb.top->apb_paddr = LM_LIM_BURST_LIMIT;
    tb.top->apb_pwdata = 0x00ABCDEFu;
    tb.top->apb_pstrb = 0xFu;
    tb.step();
    tb.top->apb_penable = 1;
    tb.top->eval();
    tb.reset_assert();
    tb.check(!tb.top->apb_pready, "pready low at once in reset");
    for (int i = 0; i < 3; i++) tb.step();

    if (round == 1) {
      // The master holds the transfer through the reset, so it is served anew
      tb.reset_release();
      tb.check(!tb.top->apb_pready, "no ready in the first cycle after reset");
      Access exp = tb.model.access(true, LM_LIM_BURST_LIMIT, 0x00ABCDEFu, 0xFu, tb.in);
      tb.step();
      tb.check(!tb.top->apb_pready, "one wait state for the held transfer");
      tb.step();
      tb.check(tb.top->apb_pready && !tb.top->apb_pslverr && !exp.err, "held transfer served");
      tb.wr_now = true;
      tb.wr_addr = LM_LIM_BURST_LIMIT;
      tb.wr_data = 0x00ABCDEFu;
      tb.step();
      tb.wr_now = false;
      tb.top->apb_psel = 0;
      tb.top->apb_penable = 0;
      tb.check(tb.read(LM_LIM_BURST_LIMIT) == 0x00ABCDEFu, "held write done after reset");
    } else {
      // The master abandons the transfer, and a read starts in the first cycle
      tb.top->apb_psel = 0;
      tb.top->apb_penable = 0;
      tb.reset_release();
      uint32_t first = round == 0 ? LM_LIM_BURST_LIMIT : LM_LIM_SUST_LIMIT;
      tb.check(tb.read(first) == tb.model.cfg_map().at(first).reset, "reset value after reset");
    }
    tb.check(tb.read(LM_LOCK) == 0, "LOCK cleared by reset");
    tb.check(tb.read(LM_IRQ_ENABLE) == 0, "IRQ_ENABLE cleared by reset");
    tb.check(tb.read(LM_LIM_SUST_LIMIT) == LM_LIM_SUST_LIMIT_RESET, "shadow reset");
    tb.check(tb.read(LM_CYCLE) < 20, "timebase restarted");
    tb.check(tb.write(LM_SAFE, 0x0004B429u), "write after reset");
  }
  for (auto& m : tb.model.cfg_map()) tb.read(LM_ACTIVE(m.first));
}

// Interrupt sources, enables and the W1C collision
static void test_irq(Tb& tb) {
  tb.write(LM_IRQ_ENABLE, LM_IRQ_ALL_MASK);
  struct Source {
    const char* field;
    Record* rec;
    unsigned count;
    unsigned bit;
    bool pulse;
  };
  std::vector<Source> sources = {
      {"warn", &tb.in.therm, NC, LM_IRQ_THERM_WARN_SHIFT, false},
      {"high", &tb.in.therm, NC, LM_IRQ_THERM_HIGH_SHIFT, false},
      {"crit", &tb.in.therm, NC, LM_IRQ_THERM_CRIT_SHIFT, false},
      {"fault", &tb.in.therm, NC, LM_IRQ_THERM_FAULT_SHIFT, false},
      {"bad", &tb.in.sns, NC, LM_IRQ_SNS_BAD_SHIFT, false},
      {"blind", &tb.in.sns, NR, LM_IRQ_SNS_BLIND_SHIFT, false},
      {"vr_timeout", &tb.in.evt, NR, LM_IRQ_VR_TIMEOUT_SHIFT, true},
      {"clk_timeout", &tb.in.evt, NC, LM_IRQ_CLK_TIMEOUT_SHIFT, true},
      {"vr_unexpected_ack", &tb.in.evt, NR, LM_IRQ_UNEXPECTED_ACK_SHIFT, true},
      {"clk_unexpected_ack", &tb.in.evt, NC, LM_IRQ_UNEXPECTED_ACK_SHIFT, true},
      {"infeasible", &tb.in.alloc, 1, LM_IRQ_ALLOC_INFEASIBLE_SHIFT, false},
      {"tel_stale", &tb.in.pm, NR, LM_IRQ_TEL_STALE_SHIFT, false},
      {"violation", &tb.in.didt, NR, LM_IRQ_DIDT_VIOLATION_SHIFT, false},
      {"raise", &tb.in.safe, 1, LM_IRQ_FAULT_SHIFT, true},
      {"log_drop", &tb.in.safe, 1, LM_IRQ_LOG_OVERFLOW_SHIFT, true},
      {"core_failsafe", &tb.in.safe, NC, LM_IRQ_FAILSAFE_SHIFT, false},
      {"trip_pulse", &tb.in.alert, NR, LM_IRQ_ALERT_TRIP_SHIFT, true},
  };
  for (auto& s : sources) {
    unsigned element = s.count - 1;
    tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
    tb.check(tb.read(LM_IRQ_STATUS) == 0, "status clear");
    tb.idle(2);
    tb.check(!tb.top->lm_irq, "irq low with no status");
    s.rec->set(s.field, element, 1);
    tb.idle(1);
    if (s.pulse) s.rec->set(s.field, element, 0);
    tb.idle(2);
    tb.check(tb.top->lm_irq, "irq raised by the source");
    tb.check(tb.read(LM_IRQ_STATUS) == (1u << s.bit), "status names the source");

    // Disabled source keeps its status but not the interrupt
    tb.write(LM_IRQ_ENABLE, LM_IRQ_ALL_MASK & ~(1u << s.bit));
    tb.idle(2);
    tb.check(!tb.top->lm_irq, "irq masked by the enable");
    tb.write(LM_IRQ_ENABLE, LM_IRQ_ALL_MASK);

    // A level source held high does not raise the status again after a clear
    tb.write(LM_IRQ_STATUS, 1u << s.bit);
    tb.check(tb.read(LM_IRQ_STATUS) == 0, "edge source held high does not refire");

    // W1C completing in the cycle the source fires keeps the bit
    if (!s.pulse) s.rec->set(s.field, element, 0);
    tb.idle(3);
    bool fired = false;
    tb.on_cycle = [&]() {
      if (!fired && tb.top->apb_pready && tb.top->apb_pwrite) {
        s.rec->set(s.field, element, 1);
        fired = true;
      } else if (fired && s.pulse) {
        s.rec->set(s.field, element, 0);
      }
    };
    tb.write(LM_IRQ_STATUS, 1u << s.bit);
    tb.on_cycle = nullptr;
    if (s.pulse) s.rec->set(s.field, element, 0);
    tb.check(tb.read(LM_IRQ_STATUS) & (1u << s.bit), "event wins over W1C in the same cycle");
    s.rec->set(s.field, element, 0);
    tb.idle(2);
  }
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);

  // Apply interrupts
  tb.commit();
  tb.check(tb.read(LM_IRQ_STATUS) == (1u << LM_IRQ_APPLY_DONE_SHIFT), "apply done interrupt");
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
}

// Energy accumulation, atomic read, residency, overrun and done cycle
static void test_counters(Tb& tb) {
  // Energy, with values near the top so the low word carries. The shortest
  // legal interval keeps the run short.
  uint64_t expect[LM_MAX_RAILS + 1] = {};
  for (unsigned r = 0; r < NR; r++) tb.in.pm.set("rail_power", r, 0xFFFFFFu - r);
  tb.in.pm.set("pkg_power", 0, 0xFFFFF0u);
  tb.write(LM_INTERVAL, LM_INTERVAL_CYCLES_MIN);
  tb.write(LM_VF_VMEAN, 0x00040018u);
  tb.write(LM_COMMIT, 1);
  unsigned intervals = 262;
  for (unsigned k = 0; k < intervals; k++) {
    tb.wait_ticks(1);
  }
  // The tick just before the loop started may also have been counted, so the
  // expected total comes from the ticks seen by the harness.
  for (unsigned r = 0; r < NR; r++) {
    uint32_t lo = tb.read(LM_ENERGY_RAIL_LO(r));
    uint32_t hi = tb.read(LM_ENERGY_RAIL_HI(r));
    uint64_t value = (uint64_t)hi << 32 | lo;
    expect[r] = (uint64_t)(0xFFFFFFu - r) * (tb.model.stamp());
    tb.check(value == expect[r] || value + (0xFFFFFFu - r) == expect[r], "rail energy");
    tb.check(hi >= 1, "energy carried into the high word");
  }
  uint32_t lo = tb.read(LM_ENERGY_PKG_LO);
  uint32_t hi = tb.read(LM_ENERGY_PKG_HI);
  uint64_t pkg = (uint64_t)hi << 32 | lo;
  tb.check(pkg % 0xFFFFF0u == 0 && pkg >= (uint64_t)0xFFFFF0u * (intervals - 1), "package energy");

  // Low-word reads whose first access cycle is the commit cycle and its neighbours
  for (unsigned setup = 0; setup < 6; setup++) {
    tb.align_to_tick(1);
    tb.idle(1 + setup);
    tb.read(LM_ENERGY_PKG_LO);
    tb.read(LM_ENERGY_PKG_HI);
  }

  // Residency with random throttle, and a clear in a throttled cycle
  tb.on_cycle = [&]() {
    for (unsigned c = 0; c < NC; c++) tb.in.throttle[c] = (tb.rng() % 3 == 0) ? tb.rng() & 7u : 0;
  };
  tb.idle(200);
  for (unsigned c = 0; c < NC; c++) tb.read(LM_RESID(c));
  tb.on_cycle = [&]() {
    for (unsigned c = 0; c < NC; c++) tb.in.throttle[c] = 5;
  };
  tb.write(LM_RESID(0), 0);
  tb.on_cycle = nullptr;
  for (unsigned c = 0; c < NC; c++) tb.in.throttle[c] = 0;
  tb.check(tb.read(LM_RESID(0)) == 1, "clear in a throttled cycle restarts at one");
  tb.write(LM_RESID(NC - 1), 0);
  tb.check(tb.read(LM_RESID(NC - 1)) == 0, "clear in an idle cycle");

  // Done cycle: busy falls at chosen cycles of the interval
  for (unsigned u = 0; u < LM_NUM_UNITS_TIMED; u++) {
    tb.write(LM_DONE_CYCLE(u), 0);
    unsigned fall_at = 100 + 50 * u;
    tb.wait_ticks(1);
    tb.on_cycle = [&]() { tb.in.busy[u] = tb.model.cycle_count() < fall_at; };
    tb.wait_ticks(1);
    tb.on_cycle = nullptr;
    tb.in.busy[u] = false;
    tb.check(tb.read(LM_DONE_CYCLE(u)) == fall_at, "done cycle recorded");
    tb.check(tb.read(LM_OVERRUN) == 0, "no overrun");
  }

  // Done-cycle clear in the done cycle keeps that cycle
  tb.check(tb.read(LM_DONE_CYCLE(LM_UNIT_LIMIT)) == 200, "done cycle held before the clear");
  tb.on_cycle = [&]() { tb.in.busy[LM_UNIT_LIMIT] = tb.model.cycle_count() < 40; };
  tb.wait_ticks(1);
  tb.align_to_tick(tb.model.interval() - 1 - 38);
  tb.write(LM_DONE_CYCLE(LM_UNIT_LIMIT), 0);
  tb.on_cycle = nullptr;
  tb.in.busy[LM_UNIT_LIMIT] = false;
  tb.check(tb.read(LM_DONE_CYCLE(LM_UNIT_LIMIT)) == 40, "clear in the done cycle keeps it");

  // Overrun: busy high in a tick cycle, and W1C against a new overrun
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  tb.in.busy[LM_UNIT_PMETER] = true;
  tb.wait_ticks(1);
  tb.check(tb.read(LM_OVERRUN) == (1u << LM_OVERRUN_PMETER_SHIFT), "overrun recorded");
  tb.check(tb.read(LM_IRQ_STATUS) & (1u << LM_IRQ_OVERRUN_SHIFT), "overrun interrupt");
  tb.align_to_tick(2);
  tb.write(LM_OVERRUN, LM_OVERRUN_MASK);
  tb.check(tb.read(LM_OVERRUN) == (1u << LM_OVERRUN_PMETER_SHIFT), "overrun wins over W1C");
  tb.in.busy[LM_UNIT_PMETER] = false;
  tb.idle(3);
  tb.write(LM_OVERRUN, LM_OVERRUN_MASK);
  tb.check(tb.read(LM_OVERRUN) == 0, "overrun cleared");
}

// Di/dt, guardband and stagger registers: reset values, access, apply, checks,
// status words, DIDT_CLR and LOCK
// One apply of a set of configuration writes: CHECK and INDEX name the
// failing check, a rejected apply leaves every active copy as it was, and
// the reset values are restored and applied afterwards.
template <typename Writes>
static void check_apply(Tb& tb, const Writes& writes, unsigned check, unsigned index) {
  uint32_t probe = tb.read(LM_ACTIVE(LM_SNS_TIME));
  std::vector<uint32_t> before;
  for (auto& w : writes) before.push_back(tb.read(LM_ACTIVE(w.addr)));
  tb.write(LM_SNS_TIME, probe ^ 0x00010001u);
  for (auto& w : writes) tb.write(w.addr, w.value);
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  tb.commit();
  uint32_t status = tb.read(LM_APPLY_STATUS);
  uint32_t irq = tb.read(LM_IRQ_STATUS);
  tb.check((status & LM_APPLY_STATUS_CHECK_MASK) == check, "CHECK names the failing check");
  tb.check(((status & LM_APPLY_STATUS_INDEX_MASK) >> LM_APPLY_STATUS_INDEX_SHIFT) == index,
           "INDEX names the element");
  if (check == LM_CHECK_NONE) {
    tb.check(tb.read(LM_ACTIVE(LM_SNS_TIME)) == (probe ^ 0x00010001u), "legal set applied");
    for (auto& w : writes)
      tb.check(tb.read(LM_ACTIVE(w.addr)) == tb.model.shadow(w.addr), "legal value active");
    tb.check(irq & (1u << LM_IRQ_APPLY_DONE_SHIFT), "apply done interrupt");
  } else {
    tb.check(tb.read(LM_ACTIVE(LM_SNS_TIME)) == probe, "whole apply rejected");
    for (unsigned k = 0; k < writes.size(); k++)
      tb.check(tb.read(LM_ACTIVE(writes[k].addr)) == before[k], "active copy unchanged");
    tb.check(irq & (1u << LM_IRQ_APPLY_REJECT_SHIFT), "reject interrupt");
  }
  for (auto& w : writes) tb.write(w.addr, tb.model.cfg_map().at(w.addr).reset);
  tb.write(LM_SNS_TIME, probe);
  tb.commit();
  tb.check((tb.read(LM_APPLY_STATUS) & LM_APPLY_STATUS_CHECK_MASK) == 0, "legal after restore");
}

static void test_didt_agb(Tb& tb) {
  const uint32_t n = NWAKE;
  const uint32_t latency = LM_DIDT_LATENCY;
  struct Reset {
    uint32_t addr, value;
  };
  std::vector<Reset> resets = {{LM_VF_STAGGER, LM_VF_STAGGER_RESET},
                               {LM_DIDT_BUCKET, LM_DIDT_BUCKET_RESET},
                               {LM_DIDT_COST, LM_DIDT_COST_RESET},
                               {LM_DIDT_BOUND, LM_DIDT_BOUND_RESET(n)},
                               {LM_AGB_WINDOW, LM_AGB_WINDOW_RESET},
                               {LM_AGB_TARGET, LM_AGB_TARGET_RESET},
                               {LM_AGB_BURST, LM_AGB_BURST_RESET}};
  for (auto& r : resets) {
    tb.check(tb.read(r.addr) == r.value, "shadow reset value from the header");
    tb.check(tb.read(LM_ACTIVE(r.addr)) == r.value, "active reset value from the header");
  }

  // The reset set passes every check at this size
  tb.commit();
  tb.check(tb.read(LM_APPLY_STATUS) == (1u << LM_APPLY_STATUS_COUNT_SHIFT), "reset set applies");

  // A legal set of new values reaches the active copy and the unit outputs
  uint32_t bound = latency + 4 * n + 3;
  std::vector<Reset> values = {{LM_VF_STAGGER, 0x00AB1234u},
                               {LM_DIDT_BUCKET, (5u << 8) | 40u},
                               {LM_DIDT_COST, (20u << 8) | 7u},
                               {LM_DIDT_BOUND, bound},
                               {LM_AGB_WINDOW, 0x00080305u},
                               {LM_AGB_TARGET, 0x00200004u},
                               {LM_AGB_BURST, 0x00008005u}};
  for (auto& v : values) tb.write(v.addr, v.value);
  for (auto& v : values) tb.check(tb.read(LM_ACTIVE(v.addr)) != v.value, "not active before COMMIT");
  tb.commit();
  tb.check((tb.read(LM_APPLY_STATUS) & LM_APPLY_STATUS_CHECK_MASK) == 0, "new values legal");
  for (auto& v : values) tb.check(tb.read(LM_ACTIVE(v.addr)) == v.value, "active after apply");
  for (auto& r : resets) tb.write(r.addr, r.value);
  tb.commit();

  // Each check rejects the apply whole
  struct Case {
    std::vector<Reset> writes;
    unsigned check, index;
  };
  std::vector<Case> cases = {
      {{{LM_DIDT_BUCKET, 0x00000020u}}, LM_CHECK_DIDT_REFILL, 0},
      {{{LM_DIDT_COST, 0x00001000u}}, LM_CHECK_DIDT_COST, 0},
      {{{LM_DIDT_COST, 0x00000008u}}, LM_CHECK_DIDT_COST, 1},
      {{{LM_DIDT_COST, 0x00000000u}}, LM_CHECK_DIDT_COST, 0},
      {{{LM_DIDT_BUCKET, (4u << 8) | 18u}}, LM_CHECK_DIDT_CAPACITY, 0},
      {{{LM_DIDT_BUCKET, (4u << 8) | 19u}}, LM_CHECK_NONE, 0},
      {{{LM_DIDT_BUCKET, 0x0000FFFFu}, {LM_DIDT_COST, 0x0000FFFFu}}, LM_CHECK_DIDT_CAPACITY, 0},
      {{{LM_DIDT_BOUND, 0}}, LM_CHECK_DIDT_BOUND, 0},
      {{{LM_DIDT_BOUND, latency - 1}}, LM_CHECK_DIDT_BOUND, 0},
      {{{LM_DIDT_BOUND, latency}}, LM_CHECK_DIDT_BOUND, 0},
      {{{LM_DIDT_BOUND, latency + n - 1}}, LM_CHECK_DIDT_BOUND, 0},
      {{{LM_DIDT_BOUND, latency + n}}, LM_CHECK_DIDT_RATE, 0},
      {{{LM_DIDT_BOUND, latency + 4 * n - 1}}, LM_CHECK_DIDT_RATE, 0},
      {{{LM_DIDT_BOUND, latency + 4 * n}}, LM_CHECK_NONE, 0},
      {{{LM_DIDT_BUCKET, (16u << 8) | 31u}, {LM_DIDT_BOUND, latency + n}}, LM_CHECK_NONE, 0},
      {{{LM_DIDT_BUCKET, (1u << 8) | 255u}, {LM_DIDT_COST, 0xFF01u}, {LM_DIDT_BOUND, latency + n}},
       LM_CHECK_DIDT_RATE,
       0},
      {{{LM_DIDT_BUCKET, (255u << 8) | 255u}, {LM_DIDT_COST, 0x0101u}, {LM_DIDT_BOUND, 1023}},
       LM_CHECK_NONE,
       0},
      {{{LM_AGB_WINDOW, 0x00040100u}}, LM_CHECK_AGB_WINDOW, 0},
      {{{LM_AGB_TARGET, 0x00100011u}}, LM_CHECK_AGB_TARGET, 0},
      {{{LM_AGB_TARGET, 0x00100010u}}, LM_CHECK_NONE, 0},
      {{{LM_AGB_TARGET, 0x00100011u}, {LM_DIDT_BUCKET, 0x00000020u}}, LM_CHECK_DIDT_REFILL, 0},
      {{{LM_SAFE, 0x0004E728u}, {LM_DIDT_COST, 0}}, LM_CHECK_SAFE_VCODE, 0},
      {{{LM_VF_STAGGER, 0}}, LM_CHECK_NONE, 0},
      // Level references. Margins are signed, set[0] [7:0], set[1] [15:8],
      // rel[0] [23:16], rel[1] [31:24].
      {{{LM_SNS_L1, 0x00200000u}, {LM_SNS_MARGIN, 0x0A0A0908u}}, LM_CHECK_SNS_MARGIN_ORDER, 0},
      {{{LM_SNS_L1, 0x00200000u}, {LM_SNS_MARGIN, 0x060A0408u}}, LM_CHECK_NONE, 0},
      {{{LM_SNS_L1, 0x00200000u}, {LM_SNS_MARGIN, 0x06FF04FDu}}, LM_CHECK_SNS_MARGIN_ORDER, 0},
      {{{LM_SNS_MARGIN, 0x0A0A0908u}}, LM_CHECK_SNS_L1_VNET, 0},
      {{{LM_SNS_MARGIN, 0x0600FCFDu}}, LM_CHECK_SNS_L2_MARGIN, 0},
      {{{LM_SNS_MARGIN, 0xF9FFFAFDu}}, LM_CHECK_SNS_MARGIN_REL, 1},
      {{{LM_SNS_MARGIN, 0xFFFF80FDu}}, LM_CHECK_SNS_L2_MARGIN, 0},
      {{{LM_SNS_MARGIN, 0x0600FFFDu}}, LM_CHECK_SNS_L2_MARGIN, 0},
      {{{LM_SNS_MARGIN, 0xFF00FFFDu}}, LM_CHECK_SNS_L2_MARGIN, 0},
      {{{LM_SNS_MARGIN, 0x0600001Du}}, LM_CHECK_SNS_MARGIN_REL, 0},
      {{{LM_SNS_MARGIN, 0x060004FDu}}, LM_CHECK_SNS_L1_VNET, 0},
      {{{LM_SNS_MARGIN, 0x06FE04FEu}}, LM_CHECK_SNS_L1_VNET, 0},
      {{{LM_SNS_MARGIN, 0x067F04FDu}}, LM_CHECK_SNS_L1_VNET, 0},
      {{{LM_SNS_MARGIN, 0x06FF04FEu}}, LM_CHECK_NONE, 0},
      {{{LM_SNS_MARGIN, 0x06FF0480u}}, LM_CHECK_NONE, 0},
      {{{LM_SNS_MARGIN, 0x06000400u}}, LM_CHECK_SNS_L1_VNET, 0},
      {{{LM_SNS_MARGIN, 0x00FF00FDu}}, LM_CHECK_NONE, 0},
      {{{LM_SNS_L1, 0x00FF0001u}}, LM_CHECK_NONE, 0},
      {{{LM_SNS_L1, 0x01000001u}}, LM_CHECK_SNS_L1_WINDOW, 0},
      {{{LM_SNS_L1, 0xFFFF0001u}}, LM_CHECK_SNS_L1_WINDOW, 0},
      {{{LM_SNS_L1, 0x00000001u}}, LM_CHECK_NONE, 0},
      {{{LM_SNS_L1, 0x01000001u}, {LM_AGB_TARGET, 0x00100011u}}, LM_CHECK_AGB_TARGET, 0},
  };
  // The review case needs 16 requesters on a rail
  if (n == 16) {
    cases.push_back({{{LM_DIDT_COST, 0x0A0Au}, {LM_DIDT_BUCKET, 0x030Au}, {LM_DIDT_BOUND, 56}},
                     LM_CHECK_DIDT_CAPACITY,
                     0});
    cases.push_back({{{LM_DIDT_COST, 0x0A0Au}, {LM_DIDT_BUCKET, 0x030Cu}, {LM_DIDT_BOUND, 56}},
                     LM_CHECK_NONE,
                     0});
  }
  for (auto& c : cases) check_apply(tb, c.writes, c.check, c.index);

  // Status words with random inputs, and slots past the last rail
  for (unsigned round = 0; round < 8; round++) {
    for (auto* rec : {&tb.in.didt, &tb.in.agb}) {
      for (auto& w : rec->bits.w) w = tb.rng();
      if (rec->bits.n % 32) rec->bits.w.back() &= (1u << (rec->bits.n % 32)) - 1u;
    }
    tb.in.agb_busy = tb.rng() & 1u;
    tb.idle(1);
    for (unsigned r = 0; r < NR; r++) {
      uint32_t flags = tb.read(LM_RAIL_FLAGS(r));
      tb.check(((flags >> LM_RAIL_FLAGS_DIDT_VIOLATION_SHIFT) & 1u) == tb.in.didt.get("violation", r),
               "RAIL_FLAGS violation bit");
      tb.check(((flags >> LM_RAIL_FLAGS_AGB_FROZEN_SHIFT) & 1u) == tb.in.agb.get("frozen", r),
               "RAIL_FLAGS frozen bit");
      tb.read(LM_DIDT_RAIL_WAIT(r));
      tb.check(tb.read(LM_DIDT_RAIL_GRANTS(r)) == tb.in.didt.get("grants", r), "grants word");
      tb.check((tb.read(LM_AGB_RAIL(r)) & 0xFFu) == tb.in.agb.get("offset", r), "offset field");
      tb.read(LM_AGB_RAIL_STEPS(r));
      tb.check(tb.apb(true, LM_DIDT_RAIL_WAIT(r), 0).err, "status word is read only");
    }
    if (NR < LM_MAX_RAILS) {
      for (uint32_t a : {LM_DIDT_RAIL_WAIT(NR), LM_DIDT_RAIL_GRANTS(NR), LM_AGB_RAIL(NR),
                         LM_AGB_RAIL_STEPS(NR)})
        tb.check(tb.apb(false, a, 0).err, "status slot of a missing rail errors");
    }
  }
  for (auto* rec : {&tb.in.didt, &tb.in.agb})
    for (auto& w : rec->bits.w) w = 0;
  tb.in.agb_busy = false;

  // DIDT_CLR pulses, compared every cycle with the model, bits past the rails ignored
  tb.check(tb.apb(false, LM_DIDT_CLR, 0).data == 0, "DIDT_CLR reads zero");
  tb.check(tb.write(LM_DIDT_CLR, 0xFFFFFFFFu), "DIDT_CLR all ones");
  for (unsigned r = 0; r < NR; r++) {
    tb.write(LM_DIDT_CLR, 1u << r);
    tb.write(LM_DIDT_CLR, 1u << (8 + r));
  }
  tb.check(!tb.write(LM_DIDT_CLR, 0x1u, 0x1u), "DIDT_CLR partial strobe refused");

  // A cleared violation that is still present: the stand-in scheduler drops
  // the flag for one cycle after the pulse and sets it again
  unsigned rail = NR - 1;
  tb.write(LM_IRQ_ENABLE, 1u << LM_IRQ_DIDT_VIOLATION_SHIFT);
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  tb.in.didt.set("violation", rail, 1);
  tb.idle(3);
  tb.check(tb.read(LM_IRQ_STATUS) == (1u << LM_IRQ_DIDT_VIOLATION_SHIFT), "violation interrupt");
  tb.check(tb.top->lm_irq, "lm_irq from a violation");
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  tb.check(tb.read(LM_IRQ_STATUS) == 0, "violation held high does not refire");
  int phase = -1;
  tb.on_cycle = [&]() {
    if (phase < 0 && tb.model.violation_clr()[rail]) {
      phase = 0;
    } else if (phase == 0) {
      tb.in.didt.set("violation", rail, 0);
      phase = 1;
    } else if (phase == 1) {
      tb.in.didt.set("violation", rail, 1);
      phase = 2;
    }
  };
  tb.write(LM_DIDT_CLR, 1u << rail);
  tb.idle(4);
  tb.on_cycle = nullptr;
  tb.check(phase == 2, "violation_clr pulse seen");
  tb.check(tb.read(LM_IRQ_STATUS) == (1u << LM_IRQ_DIDT_VIOLATION_SHIFT), "violation raised again");

  // A clear in the cycle a low flag sets: the set wins and its edge raises the interrupt
  tb.in.didt.set("violation", rail, 0);
  tb.idle(2);
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  bool pulsed = false;
  tb.on_cycle = [&]() {
    if (!pulsed && tb.model.violation_clr()[rail]) {
      pulsed = true;
    } else if (pulsed) {
      tb.in.didt.set("violation", rail, 1);
    }
  };
  tb.write(LM_DIDT_CLR, 1u << rail);
  tb.idle(4);
  tb.on_cycle = nullptr;
  tb.check(pulsed, "violation_clr pulse seen");
  tb.check(tb.read(LM_IRQ_STATUS) == (1u << LM_IRQ_DIDT_VIOLATION_SHIFT), "set wins, edge seen");
  tb.check((tb.read(LM_RAIL_FLAGS(rail)) >> LM_RAIL_FLAGS_DIDT_VIOLATION_SHIFT) & 1u, "flag high");

  // worst_clr against a new worst wait: the stand-in takes the new wait
  tb.in.didt.set("worst_wait", rail, 300);
  tb.on_cycle = [&]() {
    if (tb.model.worst_clr()[rail]) tb.in.didt.set("worst_wait", rail, 17);
  };
  tb.write(LM_DIDT_CLR, 1u << (8 + rail));
  tb.idle(2);
  tb.on_cycle = nullptr;
  tb.check((tb.read(LM_DIDT_RAIL_WAIT(rail)) & LM_DIDT_RAIL_WAIT_WORST_WAIT_MASK) == 17,
           "worst wait of the colliding grant");
  tb.in.didt.set("violation", rail, 0);
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);

  // LOCK covers the guardband registers and not the di/dt or stagger ones
  tb.write(LM_AGB_WINDOW, 0x00020203u);
  tb.check(tb.write(LM_LOCK, 1), "LOCK set");
  tb.check(!tb.write(LM_AGB_WINDOW, LM_AGB_WINDOW_RESET), "AGB_WINDOW locked");
  tb.check(!tb.write(LM_AGB_TARGET, 0x00300001u), "AGB_TARGET locked");
  tb.check(tb.read(LM_AGB_WINDOW) == 0x00020203u, "locked AGB_WINDOW unchanged");
  tb.check(tb.read(LM_AGB_TARGET) == LM_AGB_TARGET_RESET, "locked AGB_TARGET unchanged");
  for (uint32_t a : {LM_DIDT_BUCKET, LM_DIDT_COST, LM_DIDT_BOUND, LM_VF_STAGGER}) {
    tb.check(tb.write(a, tb.model.shadow(a)), "unlocked register writable");
  }
  tb.check(tb.write(LM_DIDT_CLR, 1u), "DIDT_CLR writable under LOCK");
  tb.commit();
  tb.check(tb.read(LM_ACTIVE(LM_AGB_WINDOW)) == 0x00020203u, "value written before LOCK applied");
}

// Supervision records, fault log, their commands and interrupts
static void test_safe(Tb& tb) {
  auto clear_safe = [&]() {
    for (auto& w : tb.in.safe.bits.w) w = 0;
  };

  // Reset values and every word of the supervision window
  for (unsigned c = 0; c < NC; c++) tb.check(tb.read(LM_SAFE_CORE(c)) == 0, "SAFE_CORE reset");
  for (unsigned r = 0; r < NR; r++) tb.check(tb.read(LM_SAFE_RAIL(r)) == 0, "SAFE_RAIL reset");
  for (uint32_t a : {LM_SAFE_PKG, LM_SAFE_LOG_STAMP, LM_SAFE_LOG_ENTRY, LM_SAFE_LOG_POP,
                     LM_SAFE_LOG_OVERFLOW})
    tb.check(tb.read(a) == 0, "supervision scalar reset");
  for (uint32_t a = 0x8A00u; a < 0x8C00u; a += 4) {
    tb.read(a);
    tb.apb(true, a, 0);
  }

  // Field positions, one bit at a time, against the document's layout
  for (unsigned c : {0u, NC / 2, NC - 1}) {
    for (unsigned k = 0; k < SAFE_CORE_KINDS; k++) {
      clear_safe();
      tb.in.safe.set("core_fault", c, 1u << k);
      tb.idle(1);
      tb.check(tb.read(LM_SAFE_CORE(c)) == (1u << k), "SAFE_CORE fault bit");
    }
    clear_safe();
    tb.in.safe.set("core_failsafe", c, 1);
    tb.idle(1);
    tb.check(tb.read(LM_SAFE_CORE(c)) == LM_SAFE_FAILSAFE_MASK, "SAFE_CORE fail-safe bit 8");
    if (c > 0) tb.check(tb.read(LM_SAFE_CORE(c - 1)) == 0, "neighbour core clear");
  }
  for (unsigned r : {0u, NR - 1}) {
    for (unsigned k = 0; k < SAFE_RAIL_KINDS; k++) {
      clear_safe();
      tb.in.safe.set("rail_fault", r, 1u << k);
      tb.idle(1);
      tb.check(tb.read(LM_SAFE_RAIL(r)) == (1u << k), "SAFE_RAIL fault bit");
    }
    clear_safe();
    tb.in.safe.set("rail_failsafe", r, 1);
    tb.idle(1);
    tb.check(tb.read(LM_SAFE_RAIL(r)) == LM_SAFE_FAILSAFE_MASK, "SAFE_RAIL fail-safe bit 8");
  }
  clear_safe();
  tb.in.safe.set("pkg_fault", 0, 0x15u);
  tb.in.safe.set("pkg_failsafe", 0, 1);
  tb.idle(1);
  tb.check(tb.read(LM_SAFE_PKG) == 0x115u, "SAFE_PKG fields");
  clear_safe();
  tb.in.safe.set("head_stamp", 0, 0xDEADBEEFu);
  tb.in.safe.set("head_code", 0, LM_FAULT_CLK_ACK);
  tb.in.safe.set("head_index", 0, 0x2Au);
  tb.in.safe.set("log_count", 0, LM_LOG_DEPTH);
  tb.in.safe.set("log_overflow", 0, 0xFFFFu);
  tb.idle(1);
  tb.check(tb.read(LM_SAFE_LOG_STAMP) == 0xDEADBEEFu, "SAFE_LOG_STAMP");
  tb.check(tb.read(LM_SAFE_LOG_ENTRY) == 0x00102A0Au, "SAFE_LOG_ENTRY code, index and count");
  tb.check(tb.read(LM_SAFE_LOG_OVERFLOW) == 0xFFFFu, "SAFE_LOG_OVERFLOW");
  tb.check(tb.read(LM_SAFE_LOG_POP) == 0, "SAFE_LOG_POP reads zero");

  // Random records, every register read through the model
  for (unsigned round = 0; round < 6; round++) {
    for (auto& w : tb.in.safe.bits.w) w = tb.rng();
    if (tb.in.safe.bits.n % 32) tb.in.safe.bits.w.back() &= (1u << (tb.in.safe.bits.n % 32)) - 1u;
    tb.idle(1);
    for (unsigned c = 0; c < NC; c++) tb.read(LM_SAFE_CORE(c));
    for (unsigned r = 0; r < NR; r++) tb.read(LM_SAFE_RAIL(r));
    for (uint32_t a : {LM_SAFE_PKG, LM_SAFE_LOG_STAMP, LM_SAFE_LOG_ENTRY, LM_SAFE_LOG_OVERFLOW})
      tb.read(a);
  }
  clear_safe();
  tb.idle(2);

  // Access types and PSLVERR cases
  tb.check(tb.apb(true, LM_SAFE_LOG_STAMP, 0).err, "SAFE_LOG_STAMP write errors");
  tb.check(tb.apb(true, LM_SAFE_LOG_ENTRY, 0xFFFFFFFFu).err, "SAFE_LOG_ENTRY write errors");
  tb.check(tb.cmd_none(), "refused write drives no command");
  if (NC < LM_MAX_CORES) {
    tb.check(tb.apb(false, LM_SAFE_CORE(NC), 0).err, "SAFE_CORE(NUM_CORES) read errors");
    tb.check(tb.apb(true, LM_SAFE_CORE(NC), 0xFu).err, "SAFE_CORE(NUM_CORES) write errors");
    tb.check(tb.cmd_none(), "no clear for a missing core");
    tb.check(tb.apb(false, LM_SAFE_CORE(LM_MAX_CORES - 1), 0).err, "last core slot errors");
  }
  if (NR < LM_MAX_RAILS) {
    tb.check(tb.apb(false, LM_SAFE_RAIL(NR), 0).err, "SAFE_RAIL(NUM_RAILS) read errors");
    tb.check(tb.apb(true, LM_SAFE_RAIL(NR), 0x1Fu).err, "SAFE_RAIL(NUM_RAILS) write errors");
    tb.check(tb.cmd_none(), "no clear for a missing rail");
  }
  for (uint32_t a : {LM_SAFE_CORE(0) + 1, LM_SAFE_RAIL(0) + 2, LM_SAFE_PKG + 3, LM_SAFE_LOG_POP + 1})
    tb.check(tb.apb(true, a, 0xFFFFFFFFu).err, "misaligned supervision address errors");
  for (uint32_t a = LM_SAFE_LOG_OVERFLOW + 4; a < 0x8C00u; a += 4)
    tb.check(tb.apb(false, a, 0).err, "unmapped address after the log errors");
  tb.check(tb.apb(true, LM_SAFE_CORE(0), 0xFu, 0x1u).err, "partial strobe errors");
  tb.check(tb.cmd_none(), "partial strobe drives no clear");
  tb.check(tb.apb(true, LM_SAFE_LOG_POP, 1u, 0xEu).err, "partial strobe pop errors");
  tb.check(tb.cmd_none(), "partial strobe drives no pop");

  // W1C clears, one cycle after the write completes. tb.write returns in
  // that cycle.
  for (unsigned c : {0u, NC - 1}) {
    for (uint32_t mask : {0x1u, 0x6u, 0xFu}) {
      tb.check(tb.write(LM_SAFE_CORE(c), mask | 0xFFFFFE00u), "SAFE_CORE write");
      tb.check(tb.cmd_core(c) == mask, "core_clr pulse carries the written bits");
      for (unsigned o = 0; o < NC; o++)
        if (o != c) tb.check(tb.cmd_core(o) == 0, "no clear of another core");
      tb.idle(1);
      tb.check(tb.cmd_none(), "core_clr lasts one cycle");
    }
  }
  tb.check(tb.write(LM_SAFE_CORE(0), LM_SAFE_FAILSAFE_MASK), "write of the RO bit accepted");
  tb.check(tb.cmd_none(), "RO bit 8 ignored");
  for (unsigned r : {0u, NR - 1}) {
    tb.check(tb.write(LM_SAFE_RAIL(r), 0xFFFFFFFFu), "SAFE_RAIL write");
    tb.check(tb.cmd_rail(r) == LM_SAFE_RAIL_FAULT_MASK, "rail_clr pulse of every fault bit");
    tb.idle(1);
    tb.check(tb.cmd_none(), "rail_clr lasts one cycle");
    tb.check(tb.write(LM_SAFE_RAIL(r), 1u << LM_SAFE_RAIL_WAKE_BOUND_SHIFT), "SAFE_RAIL one bit");
    tb.check(tb.cmd_rail(r) == 0x8u, "rail_clr of WAKE_BOUND only");
    tb.check(tb.write(LM_SAFE_RAIL(r), 1u << LM_SAFE_RAIL_ALERT_STUCK_SHIFT), "SAFE_RAIL bit 5");
    tb.check(tb.cmd_rail(r) == 0x20u, "rail_clr of ALERT_STUCK only");
    tb.check(tb.write(LM_SAFE_RAIL(r), 1u << LM_SAFE_RAIL_HANDOFF_SHIFT), "SAFE_RAIL bit 6");
    tb.check(tb.cmd_rail(r) == 0x40u, "rail_clr of HANDOFF only");
    tb.check(tb.write(LM_SAFE_RAIL(r), 0x80u), "SAFE_RAIL bit 7");
    tb.check(tb.cmd_none(), "bit 7 is no fault bit");
  }
  tb.check(tb.write(LM_SAFE_PKG, 0x1FFu), "SAFE_PKG write");
  tb.check(tb.cmd_pkg() == 0x1Fu && !tb.cmd_pop(), "pkg_clr pulse");
  tb.idle(1);
  tb.check(tb.cmd_none(), "pkg_clr lasts one cycle");

  // Pop and overflow clear
  tb.check(tb.write(LM_SAFE_LOG_POP, 1u), "pop write");
  tb.check(tb.cmd_pop(), "log_pop pulse");
  tb.idle(1);
  tb.check(tb.cmd_none(), "log_pop lasts one cycle");
  tb.check(tb.write(LM_SAFE_LOG_POP, 0xFFFFFFFEu), "pop write without bit 0");
  tb.check(tb.cmd_none(), "no pop without bit 0");
  tb.check(tb.write(LM_SAFE_LOG_OVERFLOW, 0u), "overflow write of zero");
  tb.check(tb.cmd_overflow_clr() && !tb.cmd_pop(), "any write clears the overflow count");
  tb.idle(1);
  tb.check(tb.cmd_none(), "overflow_clr lasts one cycle");
  tb.check(tb.write(LM_SAFE_LOG_OVERFLOW, 0xFFFFFFFFu), "overflow write of ones");
  tb.check(tb.cmd_overflow_clr(), "overflow_clr again");
  tb.idle(1);

  // Interrupt sources
  tb.write(LM_IRQ_ENABLE, LM_IRQ_ALL_MASK);
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  const uint32_t not_empty = 1u << LM_IRQ_LOG_NOT_EMPTY_SHIFT;
  tb.in.safe.set("log_count", 0, 1);
  tb.idle(3);
  tb.check(tb.read(LM_IRQ_STATUS) == not_empty, "LOG_NOT_EMPTY when the count leaves 0");
  tb.check(tb.top->lm_irq, "lm_irq from LOG_NOT_EMPTY");
  tb.write(LM_IRQ_STATUS, not_empty);
  tb.in.safe.set("log_count", 0, 5);
  tb.idle(2);
  tb.in.safe.set("log_count", 0, LM_LOG_DEPTH);
  tb.idle(2);
  tb.check(tb.read(LM_IRQ_STATUS) == 0, "no LOG_NOT_EMPTY while the count grows from 1");
  tb.in.safe.set("log_count", 0, 0);
  tb.idle(1);
  tb.check(tb.read(LM_IRQ_STATUS) == 0, "no interrupt when the log empties");
  tb.in.safe.set("log_count", 0, 2);
  tb.idle(2);
  tb.check(tb.read(LM_IRQ_STATUS) == not_empty, "LOG_NOT_EMPTY after 0 again");
  tb.write(LM_IRQ_ENABLE, LM_IRQ_ALL_MASK & ~not_empty);
  tb.idle(2);
  tb.check(!tb.top->lm_irq, "LOG_NOT_EMPTY masked");
  tb.write(LM_IRQ_ENABLE, LM_IRQ_ALL_MASK);
  tb.in.safe.set("log_count", 0, 0);
  tb.idle(1);
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);

  // Count rising from 0 in the cycle the W1C of its bit completes
  bool fired = false;
  tb.on_cycle = [&]() {
    if (!fired && tb.top->apb_pready && tb.top->apb_pwrite) {
      tb.in.safe.set("log_count", 0, 1);
      fired = true;
    }
  };
  tb.write(LM_IRQ_STATUS, not_empty);
  tb.on_cycle = nullptr;
  tb.check(fired && (tb.read(LM_IRQ_STATUS) & not_empty), "LOG_NOT_EMPTY wins over its W1C");
  tb.in.safe.set("log_count", 0, 0);
  tb.idle(1);

  // FAILSAFE follows the cores only
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  tb.in.safe.set("rail_failsafe", NR - 1, 1);
  tb.in.safe.set("pkg_failsafe", 0, 1);
  tb.idle(2);
  tb.check(tb.read(LM_IRQ_STATUS) == 0, "rail and package fail-safe raise no interrupt");
  tb.in.safe.set("core_failsafe", 0, 1);
  tb.idle(2);
  tb.check(tb.read(LM_IRQ_STATUS) == (1u << LM_IRQ_FAILSAFE_SHIFT), "FAILSAFE on a core");
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  tb.in.safe.set("core_failsafe", NC - 1, 1);
  tb.idle(2);
  tb.check(tb.read(LM_IRQ_STATUS) == (1u << LM_IRQ_FAILSAFE_SHIFT), "FAILSAFE on a second core");
  clear_safe();
  tb.idle(2);
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);

  // Raise and drop pulses, one cycle each, in the same cycle
  tb.in.safe.set("raise", 0, 1);
  tb.in.safe.set("log_drop", 0, 1);
  tb.idle(1);
  tb.in.safe.set("raise", 0, 0);
  tb.in.safe.set("log_drop", 0, 0);
  tb.idle(2);
  tb.check(tb.read(LM_IRQ_STATUS) ==
               ((1u << LM_IRQ_FAULT_SHIFT) | (1u << LM_IRQ_LOG_OVERFLOW_SHIFT)),
           "FAULT and LOG_OVERFLOW");
  tb.write(LM_IRQ_STATUS, 1u << LM_IRQ_FAULT_SHIFT);
  tb.check(tb.read(LM_IRQ_STATUS) == (1u << LM_IRQ_LOG_OVERFLOW_SHIFT), "W1C of one bit");
  tb.write(LM_IRQ_ENABLE, 1u << LM_IRQ_FAULT_SHIFT);
  tb.idle(2);
  tb.check(!tb.top->lm_irq, "LOG_OVERFLOW masked");
  tb.check(tb.read(LM_IRQ_ENABLE) == (1u << LM_IRQ_FAULT_SHIFT), "IRQ_ENABLE bit 15");
  tb.write(LM_IRQ_ENABLE, 0xFFFFFFFFu);
  tb.check(tb.read(LM_IRQ_ENABLE) == LM_IRQ_ALL_MASK, "IRQ_ENABLE has 20 bits");
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);

  // LOCK covers the configuration and not the supervision commands
  tb.check(tb.write(LM_LOCK, 1), "LOCK set");
  for (uint32_t a : {LM_SAFE, LM_VF_TABLE(NR - 1, 7), LM_VF_GUARD(NR - 1), LM_VF_VRANGE,
                     LM_AGB_WINDOW, LM_AGB_TARGET, LM_AGB_BURST})
    tb.check(tb.apb(true, a, tb.model.shadow(a)).err, "locked register refuses writes");
  tb.check(tb.write(LM_SAFE_CORE(NC - 1), 0x2u) && tb.cmd_core(NC - 1) == 0x2u,
           "SAFE_CORE clear under LOCK");
  tb.check(tb.write(LM_SAFE_LOG_POP, 1u) && tb.cmd_pop(), "pop under LOCK");
  tb.idle(1);
}

// The apply waits while a shadow write is inside the check window
// V-F table adoption. A written table becomes pending only at an apply that
// passes, the words of a pending rail refuse writes, an adopt copies exactly
// the committed words, and the active read-back is the table in use.
static void test_table(Tb& tb) {
  tb.auto_adopt = false;
  tb.in.adopt = 0;
  const unsigned last = NR - 1;
  const uint32_t interval_reset = tb.model.cfg_map().at(LM_INTERVAL).reset;
  auto word = [](unsigned p, unsigned raise) {
    return ((120u + 3u * p + raise) << 8) | (8u + 7u * p);
  };
  auto pending = [&tb](unsigned r) { return port_bits(tb.top->regs_vfseq_table_q, r) != 0; };
  auto active_is = [&tb, &word](unsigned r, unsigned raise) {
    bool same = true;
    for (unsigned p = 0; p < LM_VF_POINTS; p++) same &= tb.read(LM_ACTIVE(LM_VF_TABLE(r, p))) == word(p, raise);
    return same;
  };
  auto adopt_pulse = [&tb](uint32_t rails) {
    tb.in.adopt = rails;
    tb.idle(1);
    tb.in.adopt = 0;
    tb.idle(1);
  };
  // Write to a table word with an adopt of rail 0 in the first access cycle
  // (at 0) or in the cycle the write completes (at 1).
  auto write_with_adopt = [&tb](uint32_t a, uint32_t d, unsigned at) {
    unsigned n = 0;
    tb.on_cycle = [&tb, &n, at]() { tb.in.adopt = (n++ == at) ? 1u : 0u; };
    bool ok = tb.write(a, d);
    tb.on_cycle = nullptr;
    tb.in.adopt = 0;
    return ok;
  };

  // Written and not applied
  for (unsigned p = 0; p < LM_VF_POINTS; p++)
    tb.check(tb.write(LM_VF_TABLE(0, p), word(p, 5)), "table write accepted");
  tb.wait_ticks(1);
  tb.check(!pending(0), "a written table is not pending without an apply");

  // A rejected apply leaves the rail dirty and not pending
  tb.write(LM_INTERVAL, 383);
  tb.commit();
  tb.check((tb.read(LM_APPLY_STATUS) & 0xFFu) == LM_CHECK_INTERVAL, "apply rejected");
  tb.check(!pending(0), "rejected apply leaves the rail not pending");
  tb.check(active_is(0, 0), "active table unchanged by a rejected apply");

  // An apply that passes makes the rail pending and applies the rest
  tb.write(LM_INTERVAL, interval_reset);
  tb.write(LM_DROOP_CTRL, 0x00100433u);
  tb.commit();
  tb.check(pending(0), "rail 0 pending after the apply");
  for (unsigned r = 1; r < NR; r++) tb.check(!pending(r), "untouched rails not pending");
  tb.check(tb.read(LM_ACTIVE(LM_DROOP_CTRL)) == 0x00100433u, "other registers applied");
  tb.check(active_is(0, 0), "active table is still the one in use while pending");
  for (unsigned p = 0; p < LM_VF_POINTS; p++)
    tb.check(tb.read(LM_VF_TABLE(0, p)) == word(p, 5), "shadow holds the pending table");

  // A write to a pending rail is refused and changes nothing
  tb.check(!tb.write(LM_VF_TABLE(0, 7), word(7, 9)), "write to a pending rail refused");
  tb.check(tb.read(LM_VF_TABLE(0, 7)) == word(7, 5), "refused write changed nothing");
  if (NR > 1) {
    tb.check(tb.write(LM_VF_TABLE(last, 7), word(7, 0)), "write to a rail not pending accepted");
    tb.commit();
    tb.check(pending(last), "a rewrite of the same value makes the rail pending");
    tb.check(pending(0), "rail 0 still pending across a second apply");
  }

  // Adoption copies exactly the committed words
  adopt_pulse(1u);
  tb.check(!pending(0), "pending falls after the adoption");
  tb.check(active_is(0, 5), "active read-back is the adopted table");
  if (NR > 1) {
    tb.check(pending(last), "another rail stays pending");
    adopt_pulse(1u << last);
    tb.check(!pending(last) && active_is(last, 0), "rail adopted its unchanged table");
  }

  // An adopt of a rail that is not pending copies nothing
  for (unsigned p = 0; p < LM_VF_POINTS; p++) tb.write(LM_VF_TABLE(0, p), word(p, 11));
  adopt_pulse(1u);
  tb.check(active_is(0, 5), "adopt of a rail that is not pending copies nothing");

  // Adoption in the first access cycle of a table write
  tb.commit();
  tb.check(pending(0), "rail 0 pending again");
  tb.check(!write_with_adopt(LM_VF_TABLE(0, 3), word(3, 30), 0),
           "write with the adoption in its first access cycle refused");
  tb.idle(1);
  tb.check(!pending(0), "adopted in the first access cycle");
  tb.check(active_is(0, 11), "adoption took the committed words");
  tb.check(tb.read(LM_VF_TABLE(0, 3)) == word(3, 11), "refused write left the shadow word");

  // Adoption in the cycle the table write completes
  for (unsigned p = 0; p < LM_VF_POINTS; p++) tb.write(LM_VF_TABLE(0, p), word(p, 13));
  tb.commit();
  tb.check(pending(0), "rail 0 pending for the completion case");
  tb.check(!write_with_adopt(LM_VF_TABLE(0, 4), word(4, 30), 1),
           "write with the adoption in its completion cycle refused");
  tb.idle(1);
  tb.check(!pending(0) && active_is(0, 13), "adoption in the completion cycle took the committed words");

  // A table write whose first access cycle is the tick of the apply that
  // makes its rail pending
  tb.write(LM_VF_TABLE(0, 9), word(9, 15));
  tb.write(LM_COMMIT, 1);
  tb.align_to_tick(1);
  tb.check(!tb.write(LM_VF_TABLE(0, 9), word(9, 40)), "write in the apply tick refused");
  tb.check(pending(0), "rail pending after the apply");
  tb.check(tb.read(LM_VF_TABLE(0, 9)) == word(9, 15), "shadow word is the committed one");
  adopt_pulse(1u);
  tb.check(tb.read(LM_ACTIVE(LM_VF_TABLE(0, 9))) == word(9, 15), "adopted the committed word");

  // A table write completing in the tick cycle defers the apply, and the rail
  // becomes pending at the next tick
  tb.write(LM_COMMIT, 1);
  tb.align_to_tick(2);
  tb.check(tb.write(LM_VF_TABLE(0, 1), word(1, 15)), "write completing in the tick accepted");
  tb.idle(2);
  tb.check(!pending(0), "deferred apply leaves the rail not pending");
  tb.wait_ticks(1);
  tb.check(pending(0), "pending at the next tick");

  // Reset clears the flags and returns both copies to the reset table
  tb.reset_assert();
  for (int i = 0; i < 4; i++) tb.step();
  tb.reset_release();
  tb.idle(2);
  for (unsigned r = 0; r < NR; r++) tb.check(!pending(r), "no rail pending after reset");
  tb.check(active_is(0, 0), "reset table active after reset");
  tb.check(tb.write(LM_VF_TABLE(0, 2), word(2, 1)), "table writable after reset");
  tb.check(tb.model.table_dirty(0), "model sees the rail dirty");
  tb.commit();
  tb.check(pending(0), "pending after the first apply after reset");
  tb.auto_adopt = true;
  tb.idle(4);
  tb.check(!pending(0) && tb.read(LM_ACTIVE(LM_VF_TABLE(0, 2))) == word(2, 1), "adopted after reset");
}

static void test_defer(Tb& tb) {
  uint32_t value = 0x2000u;
  auto count = [&]() { return tb.read(LM_APPLY_STATUS) >> LM_APPLY_STATUS_COUNT_SHIFT; };

  // A shadow write completing d cycles before the tick
  for (unsigned d = 0; d <= 10; d++) {
    uint32_t old_value = tb.read(LM_ACTIVE(LM_SNS_STUCK));
    uint32_t applies = count();
    value++;
    tb.write(LM_COMMIT, 1);
    tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
    tb.align_to_tick(d + 2);
    tb.write(LM_SNS_STUCK, value);
    tb.idle(d);
    if (d < LM_APPLY_CHECK_CYCLES) {
      tb.check(tb.read(LM_ACTIVE(LM_SNS_STUCK)) == old_value, "late write defers the apply");
      tb.check(tb.read(LM_COMMIT) == 1, "COMMIT stays pending");
      tb.check(count() == applies, "no apply counted");
      tb.check(tb.read(LM_IRQ_STATUS) == 0, "no apply interrupt");
      tb.wait_ticks(1);
    }
    tb.check(tb.read(LM_ACTIVE(LM_SNS_STUCK)) == value, "write applied");
    tb.check(tb.read(LM_COMMIT) == 0, "pending cleared");
    tb.check(count() == applies + 1, "one apply");
    tb.check(tb.read(LM_IRQ_STATUS) == (1u << LM_IRQ_APPLY_DONE_SHIFT), "apply done");
  }

  // An illegal late write is neither applied nor rejected at that tick
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  tb.write(LM_COMMIT, 1);
  tb.align_to_tick(5);
  tb.write(LM_DIDT_BUCKET, 0x00000020u);
  tb.idle(3);
  tb.check(tb.read(LM_IRQ_STATUS) == 0, "no reject at the deferred tick");
  tb.check((tb.read(LM_APPLY_STATUS) & LM_APPLY_STATUS_CHECK_MASK) == 0, "status holds");
  tb.wait_ticks(1);
  tb.check((tb.read(LM_APPLY_STATUS) & LM_APPLY_STATUS_CHECK_MASK) == LM_CHECK_DIDT_REFILL,
           "rejected at the next tick");
  tb.write(LM_DIDT_BUCKET, LM_DIDT_BUCKET_RESET);
  tb.commit();

  // COMMIT alone, in the tick cycle and in each of the seven cycles before it
  for (unsigned d = 0; d < LM_APPLY_CHECK_CYCLES; d++) {
    uint32_t applies = count();
    value++;
    tb.write(LM_SNS_STUCK, value);
    tb.idle(LM_APPLY_CHECK_CYCLES + 2);
    tb.align_to_tick(d + 2);
    tb.write(LM_COMMIT, 1);
    tb.idle(d);
    tb.check(tb.read(LM_ACTIVE(LM_SNS_STUCK)) == value, "COMMIT alone does not defer");
    tb.check(count() == applies + 1, "applied at that tick");
  }

  // Writes that are not shadow writes, in the tick cycle and the cycles before it
  for (unsigned d = 0; d < LM_APPLY_CHECK_CYCLES; d++) {
    uint32_t applies = count();
    value++;
    tb.write(LM_SNS_STUCK, value);
    tb.write(LM_COMMIT, 1);
    tb.idle(LM_APPLY_CHECK_CYCLES + 2);
    tb.align_to_tick(d + 2);
    switch (d % 4) {
      case 0: tb.check(tb.write(LM_IRQ_ENABLE, 0), "IRQ_ENABLE write"); break;
      case 1: tb.check(!tb.write(LM_SNS_STUCK, 0, 0x3u), "partial strobe refused"); break;
      case 2: tb.check(!tb.write(LM_ACTIVE(LM_SNS_STUCK), 0), "active copy refused"); break;
      default: tb.check(tb.write(LM_DIDT_CLR, 0), "command write"); break;
    }
    tb.idle(d);
    tb.check(tb.read(LM_ACTIVE(LM_SNS_STUCK)) == value, "not a shadow write, no deferral");
    tb.check(count() == applies + 1, "applied at that tick");
  }

  // Two deferred ticks in a row take every write at the third
  uint32_t applies = count();
  tb.write(LM_COMMIT, 1);
  tb.align_to_tick(4);
  tb.write(LM_SNS_STUCK, value + 1);
  tb.idle(2);
  tb.align_to_tick(9);
  tb.write(LM_DROOP_CTRL, 0x00100433u);
  tb.idle(7);
  tb.check(count() == applies && tb.read(LM_COMMIT) == 1, "two ticks deferred");
  tb.wait_ticks(1);
  tb.check(tb.read(LM_ACTIVE(LM_SNS_STUCK)) == value + 1, "first write applied");
  tb.check(tb.read(LM_ACTIVE(LM_DROOP_CTRL)) == 0x00100433u, "second write applied with it");
  tb.check(count() == applies + 1, "one apply for both");
  tb.write(LM_DROOP_CTRL, LM_DROOP_CTRL_RESET);
  tb.commit();

  // A locked write in the window is refused and does not defer
  tb.check(tb.write(LM_LOCK, 1), "LOCK set");
  applies = count();
  value += 2;
  tb.write(LM_SNS_STUCK, value);
  tb.write(LM_COMMIT, 1);
  tb.idle(LM_APPLY_CHECK_CYCLES + 2);
  tb.align_to_tick(2);
  tb.check(!tb.write(LM_AGB_TARGET, 0), "locked write refused");
  tb.check(tb.read(LM_ACTIVE(LM_SNS_STUCK)) == value && count() == applies + 1,
           "refused locked write does not defer");
}

// Regulator alert registers: reset values, shadow and active copies, checks
// 30 to 33, LOCK, status words, trip counters and interrupt source 19
static void test_alert(Tb& tb) {
  const uint32_t enable_reset = LM_ALERT_ENABLE_RESET(NR);
  struct Reset {
    uint32_t addr, value;
  };
  std::vector<Reset> resets = {{LM_ALERT_ENABLE, enable_reset},
                               {LM_ALERT_RESPONSE, LM_ALERT_RESPONSE_RESET},
                               {LM_ALERT_HOLD, LM_ALERT_HOLD_RESET},
                               {LM_ALERT_TIMEOUT, LM_ALERT_TIMEOUT_RESET}};
  tb.check(enable_reset == (NR == 8 ? 0xFFu : (1u << NR) - 1u), "one enable bit per rail");
  for (auto& r : resets) {
    tb.check(tb.read(r.addr) == r.value, "shadow reset value from the header");
    tb.check(tb.read(LM_ACTIVE(r.addr)) == r.value, "active reset value from the header");
  }
  tb.check(tb.write(LM_ALERT_ENABLE, 0xFFFFFFFFu) && tb.read(LM_ALERT_ENABLE) == enable_reset,
           "enable bits of missing rails read 0");
  tb.check(!tb.write(LM_ACTIVE(LM_ALERT_HOLD), 9), "active copy read only");
  if (NR < LM_MAX_RAILS) {
    tb.check(tb.apb(false, LM_ALERT_RAIL(NR), 0).err, "ALERT_RAIL of a missing rail errors");
    tb.check(tb.apb(true, LM_ALERT_TRIPS(NR), 0).err, "ALERT_TRIPS of a missing rail errors");
  }
  for (uint32_t a : {LM_ALERT_TIMEOUT + 4, LM_ALERT_RAIL(0) + 2, LM_ALERT_TRIPS(LM_MAX_RAILS)})
    tb.check(tb.apb(false, a, 0).err, "unmapped address next to the alert registers errors");

  // The reset set passes every check at this size
  tb.commit();
  tb.check(tb.read(LM_APPLY_STATUS) == (1u << LM_APPLY_STATUS_COUNT_SHIFT), "reset set applies");

  // New values wait in the shadow copy until an apply
  std::vector<Reset> values = {{LM_ALERT_ENABLE, enable_reset & 0x5u},
                               {LM_ALERT_RESPONSE, 0x00FF0708u},
                               {LM_ALERT_HOLD, 0x000000FFu},
                               {LM_ALERT_TIMEOUT, 0xFFFF0001u}};
  for (auto& v : values) tb.write(v.addr, v.value);
  tb.wait_ticks(1);
  for (auto& v : values) tb.check(tb.read(LM_ACTIVE(v.addr)) != v.value || v.addr == LM_ALERT_ENABLE,
                                  "not active before COMMIT");
  tb.check(tb.read(LM_ACTIVE(LM_ALERT_HOLD)) == LM_ALERT_HOLD_RESET, "hold waits for COMMIT");
  tb.commit();
  tb.check((tb.read(LM_APPLY_STATUS) & LM_APPLY_STATUS_CHECK_MASK) == 0, "new values legal");
  for (auto& v : values) tb.check(tb.read(LM_ACTIVE(v.addr)) == v.value, "active after apply");
  for (auto& v : values) tb.check(tb.read(v.addr) == v.value, "shadow holds the written value");
  for (auto& r : resets) tb.write(r.addr, r.value);
  tb.commit();

  // Each check rejects the apply whole, and its boundary is accepted. With
  // interval 512 and clk_timeout 4096 the handoff bound is 3 + 8 intervals.
  const uint32_t timeout_reset = LM_ALERT_TIMEOUT_RESET;
  auto handoff = [&](uint32_t h) { return (h << 16) | (timeout_reset & 0xFFFFu); };
  auto response = [](uint32_t filter) { return 0x00040400u | filter; };
  struct Case {
    std::vector<Reset> writes;
    unsigned check;
  };
  const uint32_t vmean_512 = 0x00040020u;  // 32 << 4 = 512 cycles
  std::vector<Case> cases = {
      {{{LM_ALERT_RESPONSE, response(0)}}, LM_CHECK_ALERT_FILTER},
      {{{LM_ALERT_RESPONSE, response(1)}}, LM_CHECK_NONE},
      {{{LM_ALERT_RESPONSE, response(8)}}, LM_CHECK_NONE},
      {{{LM_ALERT_RESPONSE, response(9)}}, LM_CHECK_ALERT_FILTER},
      {{{LM_ALERT_RESPONSE, response(15)}}, LM_CHECK_ALERT_FILTER},
      {{{LM_ALERT_HOLD, 0}}, LM_CHECK_ALERT_HOLD},
      {{{LM_ALERT_HOLD, LM_ALERT_HOLD_MIN - 1}}, LM_CHECK_ALERT_HOLD},
      {{{LM_ALERT_HOLD, LM_ALERT_HOLD_MIN}}, LM_CHECK_NONE},
      {{{LM_ALERT_TIMEOUT, handoff(16) & 0xFFFF0000u}}, LM_CHECK_ALERT_STUCK},
      {{{LM_ALERT_TIMEOUT, (handoff(16) & 0xFFFF0000u) | 1u}}, LM_CHECK_NONE},
      {{{LM_ALERT_TIMEOUT, handoff(0)}}, LM_CHECK_ALERT_HANDOFF},
      {{{LM_ALERT_TIMEOUT, handoff(2)}}, LM_CHECK_ALERT_HANDOFF},
      {{{LM_ALERT_TIMEOUT, handoff(3)}, {LM_VF_TIMEOUT, 0x00004000u}}, LM_CHECK_NONE},
      {{{LM_ALERT_TIMEOUT, handoff(3)}, {LM_VF_TIMEOUT, 0x00014000u}}, LM_CHECK_ALERT_HANDOFF},
      {{{LM_ALERT_TIMEOUT, handoff(10)}, {LM_INTERVAL, 512}, {LM_VF_VMEAN, vmean_512}},
       LM_CHECK_ALERT_HANDOFF},
      {{{LM_ALERT_TIMEOUT, handoff(11)}, {LM_INTERVAL, 512}, {LM_VF_VMEAN, vmean_512}},
       LM_CHECK_NONE},
      // 256 x 512 is 2^17, zero in 16 bits
      {{{LM_ALERT_TIMEOUT, handoff(259)}, {LM_INTERVAL, 512}, {LM_VF_VMEAN, vmean_512}},
       LM_CHECK_NONE},
      {{{LM_ALERT_TIMEOUT, handoff(0xFFFF)}, {LM_INTERVAL, 0xFFFF}, {LM_VF_TIMEOUT, 0xFFFF4000u}},
       LM_CHECK_NONE},
      {{{LM_VF_TIMEOUT, 0xFFFF4000u}}, LM_CHECK_ALERT_HANDOFF},
      {{{LM_ALERT_TIMEOUT, handoff(11)}}, LM_CHECK_NONE},
      {{{LM_ALERT_TIMEOUT, handoff(10)}}, LM_CHECK_ALERT_HANDOFF},
      // First failing check wins
      {{{LM_ALERT_RESPONSE, response(0)}, {LM_ALERT_HOLD, 0}}, LM_CHECK_ALERT_FILTER},
      {{{LM_ALERT_HOLD, 0}, {LM_ALERT_TIMEOUT, 0}}, LM_CHECK_ALERT_HOLD},
      {{{LM_ALERT_TIMEOUT, 0}}, LM_CHECK_ALERT_STUCK},
      {{{LM_ALERT_RESPONSE, response(0)}, {LM_SNS_L1, 0x01000001u}}, LM_CHECK_SNS_L1_WINDOW},
      {{{LM_ALERT_TIMEOUT, handoff(0)}, {LM_INTERVAL, 383}}, LM_CHECK_INTERVAL},
  };
  for (auto& c : cases) check_apply(tb, c.writes, c.check, 0);

  // Status words, field positions one at a time, then random records
  const char* flags[] = {"alert", "filtered", "trip", "hold"};
  for (unsigned r : {0u, NR - 1}) {
    for (unsigned k = 0; k < 4; k++) {
      for (auto& w : tb.in.alert.bits.w) w = 0;
      tb.in.alert.set(flags[k], r, 1);
      tb.idle(1);
      tb.check(tb.read(LM_ALERT_RAIL(r)) == (1u << k), "ALERT_RAIL flag bit");
    }
    for (auto& w : tb.in.alert.bits.w) w = 0;
    tb.in.alert_pub.set("ceiling", r, 0xA5u);
    tb.idle(1);
    tb.check(tb.read(LM_ALERT_RAIL(r)) == 0xA500u, "ALERT_RAIL ceiling");
    tb.in.alert_pub.set("ceiling", r, 0);
  }
  for (unsigned round = 0; round < 6; round++) {
    for (auto* rec : {&tb.in.alert, &tb.in.alert_pub}) {
      for (auto& w : rec->bits.w) w = tb.rng();
      if (rec->bits.n % 32) rec->bits.w.back() &= (1u << (rec->bits.n % 32)) - 1u;
    }
    tb.in.alert.bits.set(L_ALERT.at("trip_pulse").offset, NR, 0);
    tb.idle(1);
    for (unsigned r = 0; r < NR; r++) {
      tb.read(LM_ALERT_RAIL(r));
      tb.check(tb.apb(true, LM_ALERT_RAIL(r), 0).err, "ALERT_RAIL is read only");
    }
  }
  for (auto* rec : {&tb.in.alert, &tb.in.alert_pub})
    for (auto& w : rec->bits.w) w = 0;
  tb.idle(1);

  // Trip counters: one count per trip cycle, on its own rail, and the interrupt
  tb.write(LM_IRQ_ENABLE, 1u << LM_IRQ_ALERT_TRIP_SHIFT);
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  const unsigned last = NR - 1;
  for (unsigned k = 0; k < 3; k++) {
    tb.in.alert.set("trip_pulse", last, 1);
    tb.idle(1);
    tb.in.alert.set("trip_pulse", last, 0);
    tb.idle(5);
  }
  tb.check(tb.read(LM_ALERT_TRIPS(last)) == 3, "three trips counted");
  if (NR > 1) tb.check(tb.read(LM_ALERT_TRIPS(0)) == 0, "other rail not counted");
  tb.check(tb.read(LM_IRQ_STATUS) == (1u << LM_IRQ_ALERT_TRIP_SHIFT), "ALERT_TRIP interrupt");
  tb.check(tb.top->lm_irq, "lm_irq from ALERT_TRIP");
  tb.write(LM_IRQ_STATUS, 1u << LM_IRQ_ALERT_TRIP_SHIFT);
  tb.idle(2);
  tb.check(!tb.top->lm_irq && tb.read(LM_IRQ_STATUS) == 0, "ALERT_TRIP cleared");

  // Every rail at once counts on every rail and sets the one source
  for (unsigned r = 0; r < NR; r++) tb.in.alert.set("trip_pulse", r, 1);
  tb.idle(1);
  for (unsigned r = 0; r < NR; r++) tb.in.alert.set("trip_pulse", r, 0);
  tb.idle(2);
  for (unsigned r = 0; r < NR; r++) tb.read(LM_ALERT_TRIPS(r));
  tb.check(tb.read(LM_ALERT_TRIPS(last)) == 4, "rail counted once more");
  tb.check(tb.read(LM_IRQ_STATUS) == (1u << LM_IRQ_ALERT_TRIP_SHIFT), "one interrupt source");

  // Any write clears, and a write in a trip cycle leaves that trip
  tb.check(tb.write(LM_ALERT_TRIPS(last), 0x1234u), "ALERT_TRIPS write");
  tb.check(tb.read(LM_ALERT_TRIPS(last)) == 0, "any write clears");
  tb.check(!tb.write(LM_ALERT_TRIPS(last), 0, 0x3u), "partial strobe refused");
  for (unsigned k = 0; k < 2; k++) {
    tb.in.alert.set("trip_pulse", last, 1);
    tb.idle(1);
    tb.in.alert.set("trip_pulse", last, 0);
    tb.idle(1);
  }
  bool fired = false;
  tb.on_cycle = [&]() {
    if (!fired && tb.top->apb_pready && tb.top->apb_pwrite) {
      tb.in.alert.set("trip_pulse", last, 1);
      fired = true;
    } else {
      tb.in.alert.set("trip_pulse", last, 0);
    }
  };
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  tb.check(tb.read(LM_ALERT_TRIPS(last)) == 3, "trip during another write counted");
  fired = false;
  tb.write(LM_ALERT_TRIPS(last), 0);
  tb.on_cycle = nullptr;
  tb.in.alert.set("trip_pulse", last, 0);
  tb.check(fired && tb.read(LM_ALERT_TRIPS(last)) == 1, "clear in a trip cycle leaves 1");
  tb.check(tb.read(LM_IRQ_STATUS) & (1u << LM_IRQ_ALERT_TRIP_SHIFT), "that trip interrupts");

  // Saturation at 0xFFFF
  tb.in.alert.set("trip_pulse", 0, 1);
  tb.idle(0x10000u + 7);
  tb.in.alert.set("trip_pulse", 0, 0);
  tb.idle(1);
  tb.check(tb.read(LM_ALERT_TRIPS(0)) == 0xFFFFu, "counter saturates");
  tb.in.alert.set("trip_pulse", 0, 1);
  tb.idle(3);
  tb.in.alert.set("trip_pulse", 0, 0);
  tb.check(tb.read(LM_ALERT_TRIPS(0)) == 0xFFFFu, "counter stays saturated");
  tb.write(LM_ALERT_TRIPS(0), 0xFFFFFFFFu);
  tb.check(tb.read(LM_ALERT_TRIPS(0)) == 0, "saturated counter cleared");
  tb.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);

  // LOCK covers ALERT_ENABLE and not the other three or the counters
  uint32_t locked_enable = enable_reset & ~1u;
  tb.write(LM_ALERT_ENABLE, locked_enable);
  tb.write(LM_COMMIT, 1);
  tb.check(tb.write(LM_LOCK, 1), "LOCK set");
  tb.check(!tb.write(LM_ALERT_ENABLE, enable_reset), "ALERT_ENABLE locked");
  tb.check(tb.read(LM_ALERT_ENABLE) == locked_enable, "locked ALERT_ENABLE unchanged");
  tb.check(tb.write(LM_ALERT_RESPONSE, response(2)), "ALERT_RESPONSE writable under LOCK");
  tb.check(tb.write(LM_ALERT_HOLD, 5), "ALERT_HOLD writable under LOCK");
  tb.check(tb.write(LM_ALERT_TIMEOUT, handoff(20)), "ALERT_TIMEOUT writable under LOCK");
  tb.check(tb.write(LM_ALERT_TRIPS(0), 0), "ALERT_TRIPS writable under LOCK");
  tb.settle();
  tb.check(tb.read(LM_ACTIVE(LM_ALERT_ENABLE)) == locked_enable, "value written before LOCK applied");
  tb.commit();
  tb.check(tb.read(LM_ACTIVE(LM_ALERT_HOLD)) == 5, "unlocked register applied under LOCK");
}

// Random traffic against the register image of the model
static void test_random(Tb& tb, unsigned transfers) {
  std::vector<uint32_t> mapped = tb.model.mapped_addresses();
  std::vector<uint32_t> cfg;
  for (auto& m : tb.model.cfg_map()) cfg.push_back(m.first);
  tb.on_cycle = [&]() {
    unsigned pick = tb.rng() % 64;
    if (pick == 0) tb.randomize_status();
    if (pick < 8) {
      for (unsigned c = 0; c < NC; c++) tb.in.throttle[c] = tb.rng() % 4 == 0 ? tb.rng() & 7u : 0;
    }
    for (auto& w : tb.in.evt.bits.w) w = 0;
    if (pick == 9) tb.in.evt.set("clk_timeout", tb.rng() % NC, 1);
    if (pick == 10) tb.in.evt.set("vr_unexpected_ack", tb.rng() % NR, 1);
    if (pick == 11) tb.in.busy[tb.rng() % 4] ^= true;
    if (pick == 12) tb.adopt_delay = tb.rng() % 40;
    if (pick == 13) tb.adopt_extra |= 1u << (tb.rng() % NR);
  };
  for (unsigned i = 0; i < transfers; i++) {
    unsigned kind = tb.rng() % 100;
    uint32_t a;
    if (kind < 45) a = cfg[tb.rng() % cfg.size()];
    else if (kind < 80) a = mapped[tb.rng() % mapped.size()];
    else if (kind < 85) a = LM_ACTIVE(cfg[tb.rng() % cfg.size()]);
    else if (kind < 90) a = tb.rng() & 0xFFFFu;
    else if (kind < 96) a = LM_COMMIT;
    else a = LM_IRQ_STATUS;
    bool write = tb.rng() % 2;
    uint32_t data = tb.rng();
    // Mostly small legal-looking values so that some applies are accepted
    if (tb.rng() % 2 && tb.model.cfg_map().count(a)) data = tb.model.shadow(a) ^ (1u << (tb.rng() % 32));
    if (a == LM_LOCK && i < transfers * 3 / 4) write = false;
    unsigned strb = tb.rng() % 8 == 0 ? tb.rng() & 0xFu : 0xFu;
    if (a == LM_COMMIT) data |= 1u;
    tb.apb(write, a, data, strb);
    if (tb.rng() % 4 == 0) tb.idle(tb.rng() % 200);
    if (tb.rng() % 64 == 0) tb.idle(tb.rng() % 1200);
  }
  tb.on_cycle = nullptr;
  for (auto& m : tb.model.cfg_map()) {
    tb.read(m.first);
    tb.read(LM_ACTIVE(m.first));
  }
  for (uint32_t a : mapped) tb.read(a);
}

int main(int argc, char** argv) {
  std::string test = "random";
  uint32_t seed = 1;
  unsigned transfers = 4000;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) test = argv[++i];
    else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoul(argv[++i], nullptr, 0);
    else if (!std::strcmp(argv[i], "--transfers") && i + 1 < argc)
      transfers = std::strtoul(argv[++i], nullptr, 0);
  }
  Tb tb(argc, argv, seed);
  tb.power_on();
  std::string name = "regs_" + test;
  if (test == "access") test_access(tb);
  else if (test == "apply") test_apply(tb);
  else if (test == "reset") test_reset(tb);
  else if (test == "irq") test_irq(tb);
  else if (test == "counters") test_counters(tb);
  else if (test == "didt_agb") test_didt_agb(tb);
  else if (test == "defer") test_defer(tb);
  else if (test == "safe") test_safe(tb);
  else if (test == "table") test_table(tb);
  else if (test == "alert") test_alert(tb);
  else if (test == "random") test_random(tb, transfers);
  else {
    std::printf("FAIL unknown test %s\n", test.c_str());
    return 1;
  }
  tb.idle(10);
  return tb.finish(name.c_str());
}
