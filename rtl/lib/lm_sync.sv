// Two-flop synchronizer for one asynchronous level, reset to 0.

module lm_sync (
    input  logic clk,
    input  logic rst_n,
    input  logic data_async,
    output logic data_sync
);

  logic [1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], data_async};
    end
  end

  assign data_sync = stage_q[1];

endmodule
