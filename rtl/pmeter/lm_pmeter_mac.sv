// Activity read walk, coefficient MACs and the per-core result stream.

module lm_pmeter_mac
  import lm_pkg::*;
#(
    parameter int unsigned ACC_W = 32
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               test_mode,
    input  logic                               gate_reset,
    input  logic                               flush,
    input  logic                               read_start,
    input  logic [ NUM_EVENTS-1:0][COEF_W-1:0] coef,
    input  logic [  NUM_CORES-1:0][ ACT_W-1:0] core_lm_act_count,
    output logic [EVENT_IDX_W-1:0]             lm_core_act_idx,
    output logic                               stream_valid,
    output logic                               stream_first,
    output logic                               stream_last,
    output logic                               stream_rail_first,
    output logic [ CORE_IDX_W-1:0]             stream_core,
    output logic [ RAIL_IDX_W-1:0]             stream_rail,
    output logic [      ACC_W-1:0]             stream_energy
);

  localparam int unsigned GROUPS = (NUM_CORES + NUM_MACS - 1) / NUM_MACS;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned MAC_IDX_W = $clog2(NUM_MACS);
  localparam int unsigned PROD_W = COEF_W + ACT_W;
  localparam int unsigned IN_RAIL_W = (CORES_PER_RAIL > 1) ? $clog2(CORES_PER_RAIL) : 1;

  typedef struct packed {
    logic                   valid;
    logic                   first;
    logic                   last;
    logic [EVENT_IDX_W-1:0] event_idx;
    logic [GROUP_W-1:0]     group;
  } read_tag_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } mac_tag_t;

  // READ WALK
  logic               read_active_q;
  logic               read_active;
  logic [GROUP_W-1:0] group_q;
  logic               event_last;
  logic               group_last;

  assign read_active = read_start || read_active_q;
  assign event_last  = lm_core_act_idx == EVENT_IDX_W'(NUM_EVENTS - 1);
  assign group_last  = group_q == GROUP_W'(GROUPS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q   <= 1'b0;
      lm_core_act_idx <= '0;
      group_q         <= '0;
    end else if (flush) begin
      read_active_q   <= 1'b0;
      lm_core_act_idx <= '0;
      group_q         <= '0;
    end else if (read_active) begin
      if (event_last) begin
        lm_core_act_idx <= '0;
        if (group_last) begin
          group_q       <= '0;
          read_active_q <= 1'b0;
        end else begin
          group_q       <= group_q + 1'b1;
          read_active_q <= 1'b1;
        end
      end else begin
        lm_core_act_idx <= lm_core_act_idx + 1'b1;
        read_active_q   <= 1'b1;
      end
    end
  end

  // TAG PIPELINE
  read_tag_t index_tag_q;  // index on the port
  mac_tag_t  count_tag_q;  // count registered
  mac_tag_t  prod_tag_q;  // product registered
  logic      acc_valid_q;  // accumulator registered
  logic      acc_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_tag_q <= '0;
      count_tag_q <= '0;
      prod_tag_q  <= '0;
      acc_valid_q <= 1'b0;
      acc_last_q  <= 1'b0;
    end else begin
      index_tag_q.valid <= read_active && !flush;
      if (read_active) begin
        index_tag_q.first     <= lm_core_act_idx == '0;
        index_tag_q.last      <= event_last;
        index_tag_q.event_idx <= lm_core_act_idx;
        index_tag_q.group     <= group_q;
      end
      count_tag_q.valid <= index_tag_q.valid && !flush;
      if (index_tag_q.valid) begin
        count_tag_q.first <= index_tag_q.first;
        count_tag_q.last  <= index_tag_q.last;
      end
      if (count_tag_q.valid) begin
        prod_tag_q <= count_tag_q;
      end
      prod_tag_q.valid <= count_tag_q.valid && !flush;
      acc_valid_q <= prod_tag_q.valid && !flush;
      if (prod_tag_q.valid) begin
        acc_last_q <= prod_tag_q.last;
      end
    end
  end

  // CLOCK GATES
  // The count, product, accumulator and hold flops sit behind gates opened by
  // the valid flag of their stage. Each gate is also open while the unit gate
  // is held open for reset.
  localparam int unsigned GATE_COUNT = 0;
  localparam int unsigned GATE_PROD = 1;
  localparam int unsigned GATE_ACC = 2;
  localparam int unsigned GATE_HOLD = 3;
  localparam int unsigned NUM_GATES = 4;

  logic [NUM_GATES-1:0] stage_en;
  logic [NUM_GATES-1:0] stage_clk;

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_GATES)
  ) u_stage_gates (
      .clk       (clk),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (stage_en),
      .clk_gated (stage_clk)
  );

  // COUNT SELECT
  logic [NUM_MACS-1:0][ACT_W-1:0] count_sel;
  logic [NUM_MACS-1:0][ACT_W-1:0] count_q;
  logic [  COEF_W-1:0]            coef_q;

  always_comb begin
    count_sel = '0;
    for (int unsigned m = 0; m < NUM_MACS; m++) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        if (g * NUM_MACS + m < NUM_CORES && index_tag_q.group == GROUP_W'(g)) begin
          count_sel[m] = core_lm_act_count[g*NUM_MACS+m];
        end
      end
    end
  end

  assign stage_en[GATE_COUNT] = index_tag_q.valid;

  always_ff @(posedge stage_clk[GATE_COUNT] or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      coef_q  <= '0;
    end else begin
      count_q <= count_sel;
      coef_q  <= coef[index_tag_q.event_idx];
    end
  end

  // MULTIPLY
  logic [NUM_MACS-1:0][PROD_W-1:0] prod_q;

  assign stage_en[GATE_PROD] = count_tag_q.valid;

  always_ff @(posedge stage_clk[GATE_PROD] or negedge rst_n) begin
    if (!rst_n) begin
      prod_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MACS; m++) begin
        prod_q[m] <= PROD_W'(coef_q) * PROD_W'(count_q[m]);
      end
    end
  end

  // ACCUMULATE
  logic [NUM_MACS-1:0][ACC_W-1:0] acc_q;

  assign stage_en[GATE_ACC] = prod_tag_q.valid;

  always_ff @(posedge stage_clk[GATE_ACC] or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MACS; m++) begin
        if (prod_tag_q.first) begin
          acc_q[m] <= ACC_W'(prod_q[m]);
        end else begin
          acc_q[m] <= acc_q[m] + ACC_W'(prod_q[m]);
        end
      end
    end
  end

  // CORE STREAM
  // The next group overwrites the accumulators in the cycle after its first
  // index, so the finished sums are copied to a hold bank and streamed from
  // there, one core every second cycle for the shared multipliers of the post
  // stages. Twice NUM_MACS is below NUM_EVENTS at every size, so the bank
  // is empty again before the next group finishes.
  logic [  NUM_MACS-1:0][ACC_W-1:0] hold_q;

  logic                             serial_active_q;
  logic                             serial_second_q;
  logic [ MAC_IDX_W-1:0]            serial_mac_q;
  logic [CORE_IDX_W-1:0]            serial_core_q;
  logic [RAIL_IDX_W-1:0]            serial_rail_q;
  logic [ IN_RAIL_W-1:0]            serial_in_rail_q;
  logic                             serial_group_end;
  logic                             serial_load;

  assign serial_load = acc_valid_q && acc_last_q;

  assign stage_en[GATE_HOLD] = serial_load;

  always_ff @(posedge stage_clk[GATE_HOLD] or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else begin
      hold_q <= acc_q;
    end
  end

  assign serial_group_end = serial_mac_q == MAC_IDX_W'(NUM_MACS - 1) || stream_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_active_q  <= 1'b0;
      serial_second_q  <= 1'b0;
      serial_mac_q     <= '0;
      serial_core_q    <= '0;
      serial_rail_q    <= '0;
      serial_in_rail_q <= '0;
    end else if (flush || read_start) begin
      serial_active_q  <= 1'b0;
      serial_second_q  <= 1'b0;
      serial_core_q    <= '0;
      serial_rail_q    <= '0;
      serial_in_rail_q <= '0;
    end else if (serial_load) begin
      serial_active_q <= 1'b1;
      serial_second_q <= 1'b0;
      serial_mac_q    <= '0;
    end else if (serial_active_q && !serial_second_q) begin
      serial_second_q <= 1'b1;
    end else if (serial_active_q) begin
      serial_second_q <= 1'b0;
      serial_core_q   <= serial_core_q + 1'b1;
      if (serial_in_rail_q == IN_RAIL_W'(CORES_PER_RAIL - 1)) begin
        serial_in_rail_q <= '0;
        serial_rail_q    <= serial_rail_q + 1'b1;
      end else begin
        serial_in_rail_q <= serial_in_rail_q + 1'b1;
      end
      if (serial_group_end) begin
        serial_active_q <= 1'b0;
      end else begin
        serial_mac_q <= serial_mac_q + 1'b1;
      end
    end
  end

  assign stream_valid      = serial_active_q && !serial_second_q;
  assign stream_first      = serial_core_q == '0;
  assign stream_last       = serial_core_q == CORE_IDX_W'(NUM_CORES - 1);
  assign stream_rail_first = serial_in_rail_q == '0;
  assign stream_core       = serial_core_q;
  assign stream_rail       = serial_rail_q;
  assign stream_energy     = hold_q[serial_mac_q];

endmodule
