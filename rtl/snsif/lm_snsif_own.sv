// Per-core own-drop estimate from the meter's published core power.

module lm_snsif_own
  import lm_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 meter_on,
    input  logic                                 tick,
    input  logic                                 meter_busy,
    input  logic [NUM_CORES-1:0][   POWER_W-1:0] core_power,
    input  logic [NUM_RAILS-1:0][  VMODEL_W-1:0] vmean,
    input  logic [NUM_RAILS-1:0][OWN_GAIN_W-1:0] own_gain,
    input  logic [NUM_RAILS-1:0][OWN_DROP_W-1:0] own_worst,
    output logic [NUM_CORES-1:0][OWN_DROP_W-1:0] own_drop,
    output logic [NUM_CORES-1:0]                 own_valid_q
);

  localparam int unsigned RECIPROCAL_W = 12;
  localparam int unsigned RECIPROCAL_ENTRIES = 64;
  localparam int unsigned RECIPROCAL_FIRST = 16;  // 64 voltage codes, lower voltages read this entry
  localparam int unsigned RECIPROCAL_INDEX_W = $clog2(RECIPROCAL_ENTRIES);
  localparam int unsigned CURRENT_SHIFT = 12;
  localparam int unsigned PRODUCT_W = POWER_W + RECIPROCAL_W;
  localparam int unsigned DROP_SHIFT = 16;
  localparam int unsigned ROUND_HALF = 1 << (DROP_SHIFT - 1);
  localparam int unsigned POS_W = (CORES_PER_RAIL > 1) ? $clog2(CORES_PER_RAIL) : 1;

  localparam logic [OWN_DROP_W-1:0] DROP_MAX = '1;

  typedef logic [CORE_IDX_W-1:0] core_index_t;
  typedef logic [RAIL_IDX_W-1:0] rail_index_t;

  // RECIPROCAL TABLE
  // Entry i is round(2^17 / (2i + 1)), 2^18 over the middle voltage code of
  // the four codes the entry covers. The divide runs at elaboration only.
  typedef logic [RECIPROCAL_ENTRIES-1:0][RECIPROCAL_W-1:0] reciprocal_table_t;

  function automatic reciprocal_table_t reciprocal_table();
    reciprocal_table_t table_value;
    for (int unsigned i = 0; i < RECIPROCAL_ENTRIES; i++) begin
      int unsigned point;
      point          = (i < RECIPROCAL_FIRST) ? RECIPROCAL_FIRST : i;
      table_value[i] = RECIPROCAL_W'(((1 << 18) + 2 * point + 1) / (4 * point + 2));
    end
    return table_value;
  endfunction

  localparam reciprocal_table_t RECIPROCAL = reciprocal_table();

  // PASS SCHEDULE
  // A fresh publish starts the pass at core 0, and any tick stops it.
  logic                    fresh;
  logic                    overrun;
  logic                    read_on_q;
  logic                    issue;
  core_index_t             read_core_q;
  rail_index_t             read_rail_q;
  logic        [POS_W-1:0] read_pos_q;

  assign fresh   = tick && !meter_busy && meter_on;
  assign overrun = tick && meter_busy;
  assign issue   = read_on_q && !tick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_on_q   <= 1'b0;
      read_core_q <= '0;
      read_rail_q <= '0;
      read_pos_q  <= '0;
    end else if (fresh) begin
      read_on_q   <= 1'b1;
      read_core_q <= '0;
      read_rail_q <= '0;
      read_pos_q  <= '0;
    end else if (tick) begin
      read_on_q <= 1'b0;
    end else if (issue) begin
      if (read_core_q == core_index_t'(NUM_CORES - 1)) begin
        read_on_q <= 1'b0;
      end else if (read_pos_q == POS_W'(CORES_PER_RAIL - 1)) begin
        read_core_q <= read_core_q + 1'b1;
        read_rail_q <= read_rail_q + 1'b1;
        read_pos_q  <= '0;
      end else begin
        read_core_q <= read_core_q + 1'b1;
        read_pos_q  <= read_pos_q + 1'b1;
      end
    end
  end

  // STAGE VALIDS
  logic read_valid_q;
  logic current_valid_q;
  logic drop_valid_q;
  logic write_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      current_valid_q <= 1'b0;
      drop_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
      current_valid_q <= read_valid_q && !tick;
      drop_valid_q <= current_valid_q && !tick;
    end
  end

  assign write_en = drop_valid_q && !tick;

  // READ
  logic        [           POWER_W-1:0] power_q;
  logic        [      RECIPROCAL_W-1:0] reciprocal_q;
  logic        [        OWN_GAIN_W-1:0] read_gain_q;
  core_index_t                          read_tag_q;
  logic        [RECIPROCAL_INDEX_W-1:0] reciprocal_index;

  assign reciprocal_index = vmean[read_rail_q][VMODEL_W-1-:RECIPROCAL_INDEX_W];

  always_ff @(posedge clk) begin
    if (issue) begin
      power_q      <= core_power[read_core_q];
      reciprocal_q <= RECIPROCAL[reciprocal_index];
      read_gain_q  <= own_gain[read_rail_q];
      read_tag_q   <= read_core_q;
    end
  end

  // CURRENT PRODUCT
  logic        [ PRODUCT_W-1:0] current_product_q;
  logic        [OWN_GAIN_W-1:0] current_gain_q;
  core_index_t                  current_tag_q;

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      current_product_q <= PRODUCT_W'(power_q) * PRODUCT_W'(reciprocal_q);
      current_gain_q <= read_gain_q;
      current_tag_q <= read_tag_q;
    end
  end

  // DROP PRODUCT
  // The current term is exact, since P x q < 2^36 leaves floor(P x q / 2^12)
  // below 2^24, and so is its product with the 12-bit gain.
  logic        [PRODUCT_W-1:0] drop_product_q;
  core_index_t                 drop_tag_q;

  always_ff @(posedge clk) begin
    if (current_valid_q) begin
      drop_product_q <= (current_product_q >> CURRENT_SHIFT) * PRODUCT_W'(current_gain_q);
      drop_tag_q <= current_tag_q;
    end
  end

  // ROUND AND SATURATE
  logic [   PRODUCT_W:0]                 rounded;
  logic [OWN_DROP_W-1:0]                 estimate_new;
  logic [ NUM_CORES-1:0][OWN_DROP_W-1:0] own_estimate_q;

  assign rounded = ({1'b0, drop_product_q} + (PRODUCT_W + 1)'(ROUND_HALF)) >> DROP_SHIFT;
  assign estimate_new = (rounded > (PRODUCT_W + 1)'(DROP_MAX)) ? DROP_MAX : OWN_DROP_W'(rounded);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_estimate_q <= '0;
    end else if (write_en) begin
      own_estimate_q[drop_tag_q] <= estimate_new;
    end
  end

  // VALID ESTIMATES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        own_valid_q[c] <= meter_on && !overrun
            && (own_valid_q[c] || (write_en && drop_tag_q == core_index_t'(c)));
      end
    end
  end

  // DROP IN USE
  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      own_drop[c] = own_valid_q[c] ? own_estimate_q[c] : own_worst[c/CORES_PER_RAIL];
    end
  end

endmodule
