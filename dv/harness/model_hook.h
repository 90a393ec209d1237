// Feeds the reference model with the ports of every cycle, just before the edge.
#pragma once

#include "harness.h"
#include "lm_model.h"

namespace lm {

class ModelHook {
 public:
  ModelHook(Harness& harness, model& reference)
      : harness_(harness), model_(reference), in_(reference.size()), out_(reference.size()) {
    id_ = harness_.add_pre_edge_callback([this](Harness&) { feed(); });
  }
  ~ModelHook() { harness_.remove_callback(id_); }
  ModelHook(const ModelHook&) = delete;
  ModelHook& operator=(const ModelHook&) = delete;

 private:
  void feed() {
    const TopInputs& i = harness_.in();
    const TopOutputs& o = harness_.out();
    in_.rst_n = i.rst_n;
    in_.test_mode = i.test_mode;
    in_.apb_paddr = i.apb_paddr;
    in_.apb_psel = i.apb_psel;
    in_.apb_penable = i.apb_penable;
    in_.apb_pwrite = i.apb_pwrite;
    in_.apb_pwdata = i.apb_pwdata;
    in_.apb_pstrb = i.apb_pstrb;
    for (unsigned c = 0; c < kNumCores; ++c) {
      in_.sns_code[c] = i.sns_lm_code[c];
      in_.wake_req[c] = i.core_lm_wake_req[c];
      in_.act_count[c] = i.core_lm_act_count[c];
      in_.clk_ack[c] = i.clk_lm_ack[c] != 0;
      in_.therm_code[c] = i.therm_lm_code[c];
      out_.throttle[c] = o.lm_core_throttle[c];
      out_.stretch[c] = o.lm_core_stretch[c] != 0;
      out_.wake_gnt[c] = o.lm_core_wake_gnt[c];
      out_.clk_ratio[c] = o.lm_clk_ratio[c];
      out_.clk_req[c] = o.lm_clk_req[c] != 0;
    }
    for (unsigned r = 0; r < kNumRails; ++r) {
      in_.vr_ack[r] = i.vr_lm_ack[r] != 0;
      in_.tel_valid[r] = i.vr_lm_tel_valid[r] != 0;
      in_.tel_volt[r] = i.vr_lm_tel_volt[r];
      in_.tel_curr[r] = i.vr_lm_tel_curr[r];
      in_.fuse_vf_offset[r] = i.fuse_lm_vf_offset[r];
      in_.fuse_agb_min[r] = i.fuse_lm_agb_min[r];
      in_.fuse_agb_max[r] = i.fuse_lm_agb_max[r];
      in_.vr_alert[r] = i.vr_lm_alert[r] != 0;
      out_.vr_code[r] = o.lm_vr_code[r];
      out_.vr_slew[r] = o.lm_vr_slew[r];
      out_.vr_req[r] = o.lm_vr_req[r] != 0;
    }
    out_.apb_prdata = o.apb_prdata;
    out_.apb_pready = o.apb_pready;
    out_.apb_pslverr = o.apb_pslverr;
    out_.irq = o.lm_irq;
    out_.act_snap = o.lm_core_act_snap;
    out_.act_idx = o.lm_core_act_idx;
    model_.cycle(in_, out_);
  }

  Harness& harness_;
  model& model_;
  port_in in_;
  port_out out_;
  int id_ = -1;
};

}  // namespace lm
