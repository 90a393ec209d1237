// Sampling schedule of the interval mean, shared by every rail.

module lm_vfseq_vsched
  import lm_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               tick,
    input  logic [        3:0] vmean_log2,
    input  logic [CYCLE_W-1:0] vmean_spacing,
    output logic               sample_due,     // every rail adds its sample in this cycle
    output logic               mean_full       // the sample count of the mean is reached
);

  localparam int unsigned COUNT_W_MEAN = 17;

  logic [     CYCLE_W-1:0] spacing_q;
  logic [COUNT_W_MEAN-1:0] taken_q;
  logic [COUNT_W_MEAN-1:0] samples;
  logic [COUNT_W_MEAN-1:0] taken_d;
  logic [     CYCLE_W-1:0] spacing_next;

  assign samples      = COUNT_W_MEAN'(1'b1) << vmean_log2;
  assign sample_due   = (spacing_q == '0) && (taken_q < samples);
  assign taken_d      = taken_q + COUNT_W_MEAN'(sample_due);
  assign mean_full    = (taken_d == samples);
  assign spacing_next = (spacing_q + 1'b1 >= vmean_spacing) ? '0 : spacing_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spacing_q <= '0;
      taken_q   <= '0;
    end else if (tick) begin
      spacing_q <= '0;
      taken_q   <= '0;
    end else begin
      spacing_q <= spacing_next;
      taken_q   <= taken_d;
    end
  end

endmodule
