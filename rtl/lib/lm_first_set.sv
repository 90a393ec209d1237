// Lowest set bit of a vector and its index, by a balanced tree of two-way selects.

module lm_first_set #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned INDEX_W = 3
) (
    input  logic [  WIDTH-1:0] bits,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  localparam int unsigned LEAVES = 1 << $clog2(WIDTH);

  logic [2*LEAVES-1:1]              node_found;
  logic [2*LEAVES-1:1][INDEX_W-1:0] node_index;

  // LEAVES
  for (genvar k = 0; k < LEAVES; k++) begin : g_leaf
    if (k < int'(WIDTH)) begin : g_used
      assign node_found[LEAVES+k] = bits[k];
    end else begin : g_pad
      assign node_found[LEAVES+k] = 1'b0;
    end
    assign node_index[LEAVES+k] = INDEX_W'(k);
  end

  // TREE
  for (genvar n = 1; n < LEAVES; n++) begin : g_node
    assign node_found[n] = node_found[2*n] || node_found[2*n+1];
    assign node_index[n] = node_found[2*n] ? node_index[2*n] : node_index[2*n+1];
  end

  assign found = node_found[1];
  assign index = node_index[1];

endmodule
