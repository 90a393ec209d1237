// Highest ratio of one V-F table whose need is covered by a code, two stages.

module lm_vfseq_fmax
  import lm_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              pipe_en,
    input  logic [VF_POINTS-1:0][RATIO_W-1:0] vf_ratio,
    input  logic [VF_POINTS-1:0][VCODE_W-1:0] vf_vcode,
    input  logic [ OFFSET_W-1:0]              vf_offset,
    input  logic [  VCODE_W-1:0]              vcode,
    output logic [  RATIO_W-1:0]              fmax_q
);

  localparam int unsigned SUM_W = VCODE_W + 2;

  logic signed [SUM_W-1:0] point_need[VF_POINTS];
  logic [VF_POINTS-1:0] covered_q;
  logic [VF_POINTS-1:0] last;
  logic [RATIO_W-1:0] point_ratio;

  // STAGE 1 POINT COMPARE
  // The point need saturates to [0, 255]. The compare takes the unsaturated
  // sum, so the top code covers every point explicitly.
  always_comb begin
    for (int unsigned i = 0; i < VF_POINTS; i++) begin
      point_need[i] = $signed({2'b00, vf_vcode[i]}) + SUM_W'($signed(vf_offset));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      covered_q <= '0;
    end else if (pipe_en) begin
      for (int unsigned i = 0; i < VF_POINTS; i++) begin
        covered_q[i] <= (point_need[i] <= $signed({2'b00, vcode})) || (vcode == '1);
      end
    end
  end

  // STAGE 2 HIGHEST COVERED POINT
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned j = 0; j < VF_POINTS; j++) begin
      last[VF_POINTS-1-j] = covered_q[VF_POINTS-1-j] && !seen;
      seen                = seen || covered_q[VF_POINTS-1-j];
    end
    point_ratio = '0;
    for (int unsigned i = 0; i < VF_POINTS; i++) begin
      point_ratio = point_ratio | ({RATIO_W{last[i]}} & vf_ratio[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmax_q <= '0;
    end else if (pipe_en) begin
      fmax_q <= point_ratio;
    end
  end

endmodule
