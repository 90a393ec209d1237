// Token bucket of one rail with refill, grant cost and capacity clamp.

module lm_didt_bucket
  import lm_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [ TOKEN_W-1:0]              capacity,
    input  logic [ TOKEN_W-1:0]              refill,
    input  logic [NUM_WAKE-1:0][TOKEN_W-1:0] cost,
    input  logic [NUM_WAKE-1:0]              spend,     // kind granted in this cycle, one-hot
    output logic [NUM_WAKE-1:0]              enough,    // tokens cover the kind's cost
    output logic [ TOKEN_W-1:0]              tokens_q
);

  localparam int unsigned MARGIN_W = TOKEN_W + 2;

  // CLAMP TO CAPACITY
  // A lower capacity applied while the bucket holds more counts as the
  // capacity from its first cycle. Both cases are computed side by side and
  // the clamp selects at the end, to keep the compare off the adders.
  logic clamp;

  assign clamp = tokens_q > capacity;

  always_comb begin
    for (int unsigned k = 0; k < NUM_WAKE; k++) begin
      enough[k] = clamp ? (capacity >= cost[k]) : (tokens_q >= cost[k]);
    end
  end

  // LEVELS FROM THE REGISTER
  // The overflow past capacity is the sign of one wider sum, so it does not
  // wait for the level sum. A level sum is used only when it lies between zero
  // and capacity, so its carry out is dropped.
  logic [ TOKEN_W-1:0]               keep_sum;
  logic [MARGIN_W-1:0]               keep_margin;
  logic [ TOKEN_W-1:0]               keep_level;
  logic [NUM_WAKE-1:0][ TOKEN_W-1:0] spend_sum;
  logic [NUM_WAKE-1:0][MARGIN_W-1:0] spend_margin;
  logic [NUM_WAKE-1:0][ TOKEN_W-1:0] spend_level;

  assign keep_sum = tokens_q + refill;
  assign keep_margin = MARGIN_W'(tokens_q) + MARGIN_W'(refill) - MARGIN_W'(capacity) - 1'b1;
  assign keep_level = keep_margin[MARGIN_W-1] ? keep_sum : capacity;

  always_comb begin
    for (int unsigned k = 0; k < NUM_WAKE; k++) begin
      spend_sum[k] = tokens_q - cost[k] + refill;
      spend_margin[k] = MARGIN_W'(tokens_q) - MARGIN_W'(cost[k]) + MARGIN_W'(refill)
          - MARGIN_W'(capacity) - 1'b1;
      spend_level[k] = spend_margin[k][MARGIN_W-1] ? spend_sum[k] : capacity;
    end
  end

  // LEVELS FROM A CLAMPED BUCKET
  logic [NUM_WAKE-1:0][TOKEN_W-1:0] clamp_sum;
  logic [NUM_WAKE-1:0][TOKEN_W-1:0] clamp_level;

  always_comb begin
    for (int unsigned k = 0; k < NUM_WAKE; k++) begin
      clamp_sum[k]   = capacity - cost[k] + refill;
      clamp_level[k] = (refill > cost[k]) ? capacity : clamp_sum[k];
    end
  end

  // NEXT LEVEL
  logic [TOKEN_W-1:0] tokens_d;

  always_comb begin
    tokens_d = clamp ? capacity : keep_level;
    for (int unsigned k = 0; k < NUM_WAKE; k++) begin
      if (spend[k]) begin
        tokens_d = clamp ? clamp_level[k] : spend_level[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else begin
      tokens_q <= tokens_d;
    end
  end

endmodule
