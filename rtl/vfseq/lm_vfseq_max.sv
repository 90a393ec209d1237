// Largest of a set of ratios, in trees of eight and then across the trees.

module lm_vfseq_max
  import lm_pkg::*;
#(
    parameter int unsigned NUM_IN = 8
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            pipe_en,
    input  logic [ NUM_IN-1:0][RATIO_W-1:0] ratio_in,
    output logic [RATIO_W-1:0]              max_q
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned NUM_GROUPS = (NUM_IN + GROUP - 1) / GROUP;

  typedef logic [GROUP-1:0][RATIO_W-1:0] group_t;

  group_t [NUM_GROUPS-1:0]              group_in;
  logic   [NUM_GROUPS-1:0][RATIO_W-1:0] group_max;
  logic   [NUM_GROUPS-1:0][RATIO_W-1:0] group_max_q;
  group_t                               across_in;
  logic   [   RATIO_W-1:0]              all_max;

  function automatic logic [RATIO_W-1:0] max_of_eight(input group_t value);
    logic [3:0][RATIO_W-1:0] level_one;
    logic [1:0][RATIO_W-1:0] level_two;
    for (int unsigned i = 0; i < 4; i++) begin
      level_one[i] = (value[2*i] > value[2*i+1]) ? value[2*i] : value[2*i+1];
    end
    for (int unsigned i = 0; i < 2; i++) begin
      level_two[i] = (level_one[2*i] > level_one[2*i+1]) ? level_one[2*i] : level_one[2*i+1];
    end
    return (level_two[0] > level_two[1]) ? level_two[0] : level_two[1];
  endfunction

  // PARAMETER CHECK
  if (NUM_GROUPS > GROUP) begin : gen_size_error
    $error("lm_vfseq_max: more than 64 inputs");
  end

  // STAGE 1 GROUPS
  always_comb begin
    group_in = '0;
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      group_in[i/GROUP][i%GROUP] = ratio_in[i];
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_max[g] = max_of_eight(group_in[g]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_max_q <= '0;
    end else if (pipe_en) begin
      group_max_q <= group_max;
    end
  end

  // STAGE 2 ACROSS GROUPS
  always_comb begin
    across_in = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      across_in[g] = group_max_q[g];
    end
    all_max = max_of_eight(across_in);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_q <= '0;
    end else if (pipe_en) begin
      max_q <= all_max;
    end
  end

endmodule
