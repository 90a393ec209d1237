// Need code of a ratio by parallel compare over one V-F table, three stages.

module lm_vfseq_need
  import lm_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              pipe_en,
    input  logic [VF_POINTS-1:0][RATIO_W-1:0] vf_ratio,
    input  logic [VF_POINTS-1:0][VCODE_W-1:0] vf_vcode,
    input  logic [ OFFSET_W-1:0]              vf_offset,
    input  logic [  RATIO_W-1:0]              ratio,
    output logic [  VCODE_W-1:0]              need_q
);

  localparam int unsigned SUM_W = VCODE_W + 2;

  logic        [VF_POINTS-1:0] reach_q;
  logic        [VF_POINTS-1:0] first;
  logic        [  VCODE_W-1:0] point_vcode;
  logic        [  VCODE_W-1:0] point_vcode_q;
  logic                        found_q;
  logic signed [    SUM_W-1:0] need_sum;
  logic        [  VCODE_W-1:0] need_d;

  // STAGE 1 POINT COMPARE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_q <= '0;
    end else if (pipe_en) begin
      for (int unsigned i = 0; i < VF_POINTS; i++) begin
        reach_q[i] <= (vf_ratio[i] >= ratio);
      end
    end
  end

  // STAGE 2 LOWEST REACHING POINT
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned i = 0; i < VF_POINTS; i++) begin
      first[i] = reach_q[i] && !seen;
      seen     = seen || reach_q[i];
    end
    point_vcode = '0;
    for (int unsigned i = 0; i < VF_POINTS; i++) begin
      point_vcode = point_vcode | ({VCODE_W{first[i]}} & vf_vcode[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_vcode_q <= '0;
      found_q       <= 1'b0;
    end else if (pipe_en) begin
      point_vcode_q <= point_vcode;
      found_q       <= |reach_q;
    end
  end

  // STAGE 3 FUSED OFFSET
  assign need_sum = $signed({2'b00, point_vcode_q}) + SUM_W'($signed(vf_offset));

  always_comb begin
    if (!found_q) begin
      need_d = '1;
    end else if (need_sum < 0) begin
      need_d = '0;
    end else if (need_sum > $signed(SUM_W'({VCODE_W{1'b1}}))) begin
      need_d = '1;
    end else begin
      need_d = need_sum[VCODE_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_q <= '0;
    end else if (pipe_en) begin
      need_q <= need_d;
    end
  end

endmodule
