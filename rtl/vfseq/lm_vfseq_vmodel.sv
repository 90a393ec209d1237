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

  localparam int unsigned FRACTION_W = 16;
  localparam int unsigned RAMP_W = VCODE_W + FRACTION_W;
  localparam int unsigned SUM_W = VMODEL_W + 15;

  logic [  RAMP_W-1:0] ramp_q;
  logic [  RAMP_W-1:0] ramp_d;
  logic [  RAMP_W-1:0] ramp_goal;
  logic [    RAMP_W:0] ramp_up;
  logic [  RAMP_W-1:0] ramp_down;
  logic                ramp_en;

  logic [   SUM_W-1:0] sum_q;
  logic [   SUM_W-1:0] sum_d;
  logic [VMODEL_W-1:0] sum_shifted;
  logic [VMODEL_W-1:0] vmean_d;

  // RAMP
  assign ramp_goal = {vr_code, {FRACTION_W{1'b0}}};
  assign ramp_up = {1'b0, ramp_q} + {{(RAMP_W + 1 - CYCLE_W) {1'b0}}, slew_step};
  assign ramp_down = (ramp_q > {{(RAMP_W - CYCLE_W) {1'b0}}, slew_step})
                  ? ramp_q - {{(RAMP_W - CYCLE_W) {1'b0}}, slew_step} : '0;

  always_comb begin
    ramp_d = ramp_q;
    if (vr_take) begin
      ramp_d = ramp_goal;
    end else if (vr_req) begin
      if (ramp_q < ramp_goal) begin
        ramp_d = (ramp_up > {1'b0, ramp_goal}) ? ramp_goal : ramp_up[RAMP_W-1:0];
      end else if (ramp_down < ramp_goal) begin
        ramp_d = ramp_goal;
      end else begin
        ramp_d = ramp_down;
      end
    end else if (boot_load) begin
      ramp_d = {boot_vcode, {FRACTION_W{1'b0}}};
    end
  end

  assign ramp_en = vr_take || vr_req || boot_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_q <= '0;
    end else if (ramp_en) begin
      ramp_q <= ramp_d;
    end
  end

  assign vmodel_q    = ramp_q[RAMP_W-1-:VMODEL_W];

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
