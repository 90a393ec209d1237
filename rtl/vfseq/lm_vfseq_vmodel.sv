// Modelled voltage of one rail and its interval mean.

module lm_vfseq_vmodel
  import lm_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                tick,
    input  logic                boot_load,   // start of bring-up
    input  logic [ VCODE_W-1:0] boot_vcode,
    input  logic                vr_req,
    input  logic [ VCODE_W-1:0] vr_code,
    input  logic                vr_take,
    input  logic [ CYCLE_W-1:0] slew_step,
    input  logic [         3:0] vmean_log2,
    input  logic                sample_due,  // shared mean schedule
    input  logic                mean_full,
    output logic [VMODEL_W-1:0] vmodel_q,
    output logic [VMODEL_W-1:0] vmean_q
);

  localparam int unsigned FRAC_W = 16;
  localparam int unsigned ACC_W = VCODE_W + FRAC_W;
  localparam int unsigned SUM_W = VMODEL_W + 15;

  logic [   ACC_W-1:0] acc_q;
  logic [   ACC_W-1:0] acc_d;
  logic [   ACC_W-1:0] acc_goal;
  logic [     ACC_W:0] acc_up;
  logic [   ACC_W-1:0] acc_down;
  logic                acc_en;

  logic [   SUM_W-1:0] sum_q;
  logic [   SUM_W-1:0] sum_d;
  logic [VMODEL_W-1:0] sum_shifted;
  logic [VMODEL_W-1:0] vmean_d;

  // RAMP
  assign acc_goal = {vr_code, {FRAC_W{1'b0}}};
  assign acc_up = {1'b0, acc_q} + {{(ACC_W + 1 - CYCLE_W) {1'b0}}, slew_step};
  assign acc_down = (acc_q > {{(ACC_W - CYCLE_W) {1'b0}}, slew_step})
                  ? acc_q - {{(ACC_W - CYCLE_W) {1'b0}}, slew_step} : '0;

  always_comb begin
    acc_d = acc_q;
    if (vr_take) begin
      acc_d = acc_goal;
    end else if (vr_req) begin
      if (acc_q < acc_goal) begin
        acc_d = (acc_up > {1'b0, acc_goal}) ? acc_goal : acc_up[ACC_W-1:0];
      end else if (acc_down < acc_goal) begin
        acc_d = acc_goal;
      end else begin
        acc_d = acc_down;
      end
    end else if (boot_load) begin
      acc_d = {boot_vcode, {FRAC_W{1'b0}}};
    end
  end

  assign acc_en = vr_take || vr_req || boot_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (acc_en) begin
      acc_q <= acc_d;
    end
  end

  assign vmodel_q    = acc_q[ACC_W-1-:VMODEL_W];

  // INTERVAL MEAN
  assign sum_d       = sum_q + (sample_due ? SUM_W'(vmodel_q) : '0);
  assign sum_shifted = VMODEL_W'(sum_d >> vmean_log2);
  assign vmean_d     = mean_full ? sum_shifted : vmodel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (tick) begin
      sum_q <= '0;
    end else begin
      sum_q <= sum_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vmean_q <= '0;
    end else if (tick) begin
      vmean_q <= vmean_d;
    end
  end

endmodule
