// Digital power meter with activity MACs, voltage scaling, leakage and gain calibration.

module lm_pmeter
  import lm_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           test_mode,
    input  logic                                           regs_units_tick_q,
    input  lm_ctrl_cfg_t                                   regs_units_ctrl_q,
    input  lm_pmeter_cfg_t                                 regs_pmeter_cfg_q,
    output logic                                           lm_core_act_snap,
    output logic           [EVENT_IDX_W-1:0]               lm_core_act_idx,
    input  logic           [  NUM_CORES-1:0][   ACT_W-1:0] core_lm_act_count,
    input  logic           [  NUM_RAILS-1:0]               vr_lm_tel_valid,
    input  logic           [  NUM_RAILS-1:0][   TEL_W-1:0] vr_lm_tel_volt,
    input  logic           [  NUM_RAILS-1:0][   TEL_W-1:0] vr_lm_tel_curr,
    input  logic           [  NUM_RAILS-1:0][VMODEL_W-1:0] vfseq_pmeter_vmean_q,
    input  lm_therm_pub_t                                  therm_pmeter_pub_q,
    output lm_pmeter_pub_t                                 pmeter_units_pub_q,
    output logic                                           pmeter_regs_busy_q
);

  localparam int unsigned ACC_W = 32;  // exact core activity sum

  logic enable;
  logic cal_on;
  logic clk_gated;
  logic gate_en;
  logic gate_reset_q;

  assign enable = regs_units_ctrl_q.en_block && regs_units_ctrl_q.en_pmeter;
  assign cal_on = enable && regs_units_ctrl_q.en_cal;

  // CLOCK GATE
  // The gate is held open by a flop through reset and the first cycle after
  // it. A reset that is low from time zero has no falling edge in simulation,
  // so the gated flops take it on a clock edge, and the reset itself stays off
  // the enable path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_reset_q <= 1'b1;
    end else begin
      gate_reset_q <= 1'b0;
    end
  end

  assign gate_en = regs_units_tick_q || pmeter_regs_busy_q || gate_reset_q;

  lm_clk_gate u_clk_gate (
      .clk      (clk),
      .en       (gate_en),
      .test_mode(test_mode),
      .clk_gated(clk_gated)
  );

  // SNAPSHOT STROBE
  // The strobe must be high in the tick cycle itself, and the tick is already
  // a flop output of the register file, so it goes out without another flop.
  assign lm_core_act_snap = regs_units_tick_q;

  // PASS CONTROL
  // Every tick empties the pipelines, and one that finds a pass still running
  // also taints the calibration window, because the pass may have written the
  // sums of some rails and not of others.
  logic start_q;
  logic pass_ran_q;
  logic read_start;
  logic post_done_q;
  logic cal_done;
  logic pass_done;
  logic cal_taint;

  assign read_start = start_q && enable;
  assign cal_taint  = regs_units_tick_q && pmeter_regs_busy_q && cal_on;
  assign pass_done  = (start_q && !enable) || (post_done_q && !cal_on) || cal_done;

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      start_q            <= 1'b0;
      pmeter_regs_busy_q <= 1'b0;
      pass_ran_q         <= 1'b0;
    end else begin
      start_q <= regs_units_tick_q;
      if (regs_units_tick_q) begin
        pmeter_regs_busy_q <= 1'b1;
      end else if (pass_done) begin
        pmeter_regs_busy_q <= 1'b0;
      end
      if (start_q) begin
        pass_ran_q <= enable;
      end
    end
  end

  // ACTIVITY MACS
  logic                  stream_valid;
  logic                  stream_first;
  logic                  stream_last;
  logic                  stream_rail_first;
  logic [CORE_IDX_W-1:0] stream_core;
  logic [RAIL_IDX_W-1:0] stream_rail;
  logic [     ACC_W-1:0] stream_energy;

  lm_pmeter_mac #(
      .ACC_W(ACC_W)
  ) u_mac (
      .clk              (clk_gated),
      .rst_n            (rst_n),
      .test_mode        (test_mode),
      .gate_reset       (gate_reset_q),
      .flush            (regs_units_tick_q),
      .read_start       (read_start),
      .coef             (regs_pmeter_cfg_q.coef),
      .core_lm_act_count(core_lm_act_count),
      .lm_core_act_idx  (lm_core_act_idx),
      .stream_valid     (stream_valid),
      .stream_first     (stream_first),
      .stream_last      (stream_last),
      .stream_rail_first(stream_rail_first),
      .stream_core      (stream_core),
      .stream_rail      (stream_rail),
      .stream_energy    (stream_energy)
  );

  // SHARED MULTIPLIER
  // The voltage law multiplies in the first cycles of the pass and
  // calibration after the post stages, so one 16 x 16 multiplier with its
  // operand flops serves both.
  localparam int unsigned MUL_W = 16;

  logic               vlaw_mul_load;
  logic [  MUL_W-1:0] vlaw_mul_left;
  logic [  MUL_W-1:0] vlaw_mul_right;
  logic               cal_mul_load;
  logic [  MUL_W-1:0] cal_mul_left;
  logic [  MUL_W-1:0] cal_mul_right;
  logic [  MUL_W-1:0] mul_left_q;
  logic [  MUL_W-1:0] mul_right_q;
  logic [2*MUL_W-1:0] mul_product;

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      mul_left_q  <= '0;
      mul_right_q <= '0;
    end else if (vlaw_mul_load) begin
      mul_left_q  <= vlaw_mul_left;
      mul_right_q <= vlaw_mul_right;
    end else if (cal_mul_load) begin
      mul_left_q  <= cal_mul_left;
      mul_right_q <= cal_mul_right;
    end
  end

  assign mul_product = (2 * MUL_W)'(mul_left_q) * (2 * MUL_W)'(mul_right_q);

  // VOLTAGE LAW
  logic [NUM_RAILS-1:0][VSCALE_W-1:0] vscale_q;

  lm_pmeter_vlaw u_vlaw (
      .clk                 (clk_gated),
      .rst_n               (rst_n),
      .flush               (regs_units_tick_q),
      .read_start          (read_start),
      .vfseq_pmeter_vmean_q(vfseq_pmeter_vmean_q),
      .vlaw_slope          (regs_pmeter_cfg_q.vlaw_slope),
      .vlaw_vref           (regs_pmeter_cfg_q.vlaw_vref),
      .mul_load            (vlaw_mul_load),
      .mul_left            (vlaw_mul_left),
      .mul_right           (vlaw_mul_right),
      .mul_product         (mul_product),
      .vscale_q            (vscale_q)
  );

  // CORE POWER
  logic [NUM_CORES-1:0][POWER_W-1:0] core_power_q;
  logic [NUM_RAILS-1:0][POWER_W-1:0] rail_power_q;
  logic [  POWER_W-1:0]              pkg_power_q;
  logic [NUM_RAILS-1:0][ GAIN_W-1:0] gain_applied_q;

  lm_pmeter_post #(
      .ACC_W(ACC_W)
  ) u_post (
      .clk                 (clk_gated),
      .rst_n               (rst_n),
      .test_mode           (test_mode),
      .gate_reset          (gate_reset_q),
      .flush               (regs_units_tick_q),
      .stream_valid        (stream_valid),
      .stream_first        (stream_first),
      .stream_last         (stream_last),
      .stream_rail_first   (stream_rail_first),
      .stream_core         (stream_core),
      .stream_rail         (stream_rail),
      .stream_energy       (stream_energy),
      .vfseq_pmeter_vmean_q(vfseq_pmeter_vmean_q),
      .vscale_q            (vscale_q),
      .therm_pmeter_temp_q (therm_pmeter_pub_q.temp),
      .leak                (regs_pmeter_cfg_q.leak),
      .dyn_shift           (regs_pmeter_cfg_q.dyn_shift),
      .gain_applied_q      (gain_applied_q),
      .core_power_q        (core_power_q),
      .rail_power_q        (rail_power_q),
      .pkg_power_q         (pkg_power_q),
      .post_done_q         (post_done_q)
  );

  // TELEMETRY
  logic [NUM_RAILS-1:0][TEL_W-1:0] volt_sample_q;
  logic [NUM_RAILS-1:0][TEL_W-1:0] curr_sample_q;
  logic [NUM_RAILS-1:0]            stale_sample_q;

  lm_pmeter_tel u_tel (
      .clk              (clk),
      .clk_gated        (clk_gated),
      .rst_n            (rst_n),
      .regs_units_tick_q(regs_units_tick_q),
      .start_q          (start_q),
      .tel_timeout      (regs_pmeter_cfg_q.tel_timeout),
      .vr_lm_tel_valid  (vr_lm_tel_valid),
      .vr_lm_tel_volt   (vr_lm_tel_volt),
      .vr_lm_tel_curr   (vr_lm_tel_curr),
      .volt_sample_q    (volt_sample_q),
      .curr_sample_q    (curr_sample_q),
      .stale_sample_q   (stale_sample_q)
  );

  // GAIN CALIBRATION
  lm_pmeter_cal u_cal (
      .clk           (clk_gated),
      .rst_n         (rst_n),
      .test_mode     (test_mode),
      .gate_reset    (gate_reset_q),
      .flush         (regs_units_tick_q),
      .taint         (cal_taint),
      .start_q       (start_q),
      .cal_on        (cal_on),
      .cal_start     (post_done_q && cal_on),
      .gain_init     (regs_pmeter_cfg_q.gain_init),
      .cal_log2      (regs_pmeter_cfg_q.cal_log2),
      .cal_step_shift(regs_pmeter_cfg_q.cal_step_shift),
      .rail_power_q  (rail_power_q),
      .volt_sample_q (volt_sample_q),
      .curr_sample_q (curr_sample_q),
      .stale_sample_q(stale_sample_q),
      .mul_load      (cal_mul_load),
      .mul_left      (cal_mul_left),
      .mul_right     (cal_mul_right),
      .mul_product   (mul_product),
      .gain_applied_q(gain_applied_q),
      .cal_done      (cal_done)
  );

  // PUBLISH
  // A tick that finds the pass still running leaves the whole record as it was.
  logic publish;
  logic pub_clk;

  assign publish = regs_units_tick_q && !pmeter_regs_busy_q;

  lm_clk_gate u_pub_gate (
      .clk      (clk_gated),
      .en       (publish || gate_reset_q),
      .test_mode(test_mode),
      .clk_gated(pub_clk)
  );

  always_ff @(posedge pub_clk or negedge rst_n) begin
    if (!rst_n) begin
      pmeter_units_pub_q <= '0;
    end else begin
      if (pass_ran_q) begin
        pmeter_units_pub_q.core_power <= core_power_q;
        pmeter_units_pub_q.rail_power <= rail_power_q;
        pmeter_units_pub_q.pkg_power  <= pkg_power_q;
      end else begin
        pmeter_units_pub_q.core_power <= '0;
        pmeter_units_pub_q.rail_power <= '0;
        pmeter_units_pub_q.pkg_power  <= '0;
      end
      pmeter_units_pub_q.rail_curr <= curr_sample_q;
      pmeter_units_pub_q.tel_stale <= stale_sample_q;
      pmeter_units_pub_q.gain      <= gain_applied_q;
    end
  end

endmodule
