// Age matrix of one rail that picks the oldest waiting requester.

module lm_didt_age #(
    parameter int unsigned NUM_REQ = 16
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [NUM_REQ-1:0] enter,     // first cycle seen waiting
    input  logic [NUM_REQ-1:0] eligible,  // waiting and entered in an earlier cycle
    output logic [NUM_REQ-1:0] oldest
);

  localparam int unsigned NUM_PAIRS = NUM_REQ * (NUM_REQ - 1) / 2;

  // Pair (i, j) with i > j sits at bit i * (i - 1) / 2 + j.
  function automatic int unsigned pair_index(input int unsigned upper, input int unsigned lower);
    return upper * (upper - 1) / 2 + lower;
  endfunction

  // PAIR ORDER
  // Bit (i, j) is set when j entered before i. Entries of one cycle take the
  // lower index first, so an entering i sets every bit of its row and clears
  // every bit of its column against requesters that do not enter with it.
  // The matrix is built with generate loops, because at 128 requesters it is
  // past the unroll limit of the elaboration flow for procedural loops.
  logic [NUM_PAIRS-1:0] lower_first_q;

  for (genvar i = 1; i < NUM_REQ; i++) begin : gen_upper
    for (genvar j = 0; j < i; j++) begin : gen_lower
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lower_first_q[pair_index(i, j)] <= 1'b0;
        end else if (enter[i] || enter[j]) begin
          lower_first_q[pair_index(i, j)] <= enter[i];
        end
      end
    end
  end

  // ROWS
  logic [NUM_REQ-1:0][NUM_REQ-1:0] ahead;  // ahead[i][j]: j entered before i

  for (genvar i = 0; i < NUM_REQ; i++) begin : gen_row
    for (genvar j = 0; j < NUM_REQ; j++) begin : gen_column
      if (j < i) begin : gen_below
        assign ahead[i][j] = lower_first_q[pair_index(i, j)];
      end else if (j > i) begin : gen_above
        assign ahead[i][j] = !lower_first_q[pair_index(j, i)];
      end else begin : gen_self
        assign ahead[i][j] = 1'b0;
      end
    end

    // OLDEST ELIGIBLE
    assign oldest[i] = eligible[i] && ((eligible & ahead[i]) == '0);
  end

endmodule
