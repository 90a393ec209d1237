// Supervision records, fault log access and the clear and pop commands.

module lm_regs_safe
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  lm_addr_t                       apb_regs_addr_q,
    input  logic          [SAFE_CLR_W-1:0] apb_regs_wdata_q,
    input  logic                           apb_regs_write_q,
    input  lm_safe_stat_t                  safe_regs_stat_q,
    output lm_regs_rsp_t                   safe_apb_rsp,
    output lm_safe_cmd_t                   regs_safe_cmd_q
);

  lm_addr_t                      addr;
  logic         [SAFE_CLR_W-1:0] wdata;
  logic                          aligned;
  logic         [           5:0] core_index;
  logic         [           2:0] rail_index;
  logic                          in_core;
  logic                          in_rail;
  logic                          core_valid;
  logic                          rail_valid;
  lm_data_t                      core_word       [NUM_CORES_MAX];
  lm_data_t                      rail_word       [NUM_RAILS_MAX];
  lm_data_t                      pkg_word;
  lm_data_t                      entry_word;
  lm_data_t                      scalar_data;
  logic                          scalar_hit;
  logic                          scalar_writable;
  lm_data_t                      array_data;
  logic                          array_hit;
  lm_safe_cmd_t                  cmd_d;
  lm_safe_cmd_t                  cmd_q;

  assign addr  = apb_regs_addr_q;
  assign wdata = apb_regs_wdata_q;

  // REGIONS
  assign aligned    = addr[1:0] == 2'b00;
  assign core_index = addr[7:2];
  assign rail_index = addr[4:2];
  assign in_core    = aligned && addr[15:8] == ADDR_SAFE_CORE[15:8];
  assign in_rail    = aligned && addr[15:5] == ADDR_SAFE_RAIL[15:5];
  assign core_valid = in_core && 32'(core_index) < NUM_CORES;
  assign rail_valid = in_rail && 32'(rail_index) < NUM_RAILS;

  // RECORD WORDS
  // Slots past the size parameters read zero and are not decoded.
  for (genvar c = 0; c < NUM_CORES_MAX; c++) begin : g_core
    if (c < int'(NUM_CORES)) begin : g_used
      always_comb begin
        core_word[c] = '0;
        core_word[c][SAFE_CORE_KINDS-1:0] = safe_regs_stat_q.core_fault[c];
        core_word[c][SAFE_FAILSAFE_BIT] = safe_regs_stat_q.core_failsafe[c];
      end
    end else begin : g_unused
      assign core_word[c] = '0;
    end
  end

  for (genvar r = 0; r < NUM_RAILS_MAX; r++) begin : g_rail
    if (r < int'(NUM_RAILS)) begin : g_used
      always_comb begin
        rail_word[r] = '0;
        rail_word[r][SAFE_RAIL_KINDS-1:0] = safe_regs_stat_q.rail_fault[r];
        rail_word[r][SAFE_FAILSAFE_BIT] = safe_regs_stat_q.rail_failsafe[r];
      end
    end else begin : g_unused
      assign rail_word[r] = '0;
    end
  end

  always_comb begin
    pkg_word = '0;
    pkg_word[SAFE_UNITS-1:0] = safe_regs_stat_q.pkg_fault;
    pkg_word[SAFE_FAILSAFE_BIT] = safe_regs_stat_q.pkg_failsafe;

    entry_word = '0;
    entry_word[FAULT_CODE_W-1:0] = safe_regs_stat_q.log_head.code;
    entry_word[8+:FAULT_INDEX_W] = safe_regs_stat_q.log_head.index;
    entry_word[16+:LOG_COUNT_W] = safe_regs_stat_q.log_count;
  end

  // READ AND DECODE
  always_comb begin
    scalar_hit      = 1'b1;
    scalar_writable = 1'b1;
    scalar_data     = '0;
    case (addr)
      ADDR_SAFE_PKG:          scalar_data = pkg_word;
      ADDR_SAFE_LOG_STAMP: begin
        scalar_writable = 1'b0;
        scalar_data     = safe_regs_stat_q.log_head.stamp;
      end
      ADDR_SAFE_LOG_ENTRY: begin
        scalar_writable = 1'b0;
        scalar_data     = entry_word;
      end
      ADDR_SAFE_LOG_POP:      scalar_data = '0;
      ADDR_SAFE_LOG_OVERFLOW: scalar_data = DATA_W'(safe_regs_stat_q.log_overflow);
      default: begin
        scalar_hit      = 1'b0;
        scalar_writable = 1'b0;
      end
    endcase
  end

  always_comb begin
    array_hit  = core_valid || rail_valid;
    array_data = '0;
    if (core_valid) begin
      array_data = core_word[core_index];
    end
    if (rail_valid) begin
      array_data = rail_word[rail_index];
    end
  end

  assign safe_apb_rsp.hit      = scalar_hit || array_hit;
  assign safe_apb_rsp.writable = scalar_writable || array_hit;
  assign safe_apb_rsp.rdata    = scalar_data | array_data;

  // COMMANDS
  // Decoded in the cycle the write completes from the captured address, and
  // driven from flops in the next cycle.
  always_comb begin
    cmd_d = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (apb_regs_write_q && in_core && 32'(core_index) == c) begin
        cmd_d.core_clr[c] = wdata[SAFE_CORE_KINDS-1:0];
      end
    end
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      if (apb_regs_write_q && in_rail && 32'(rail_index) == r) begin
        cmd_d.rail_clr[r] = wdata[SAFE_RAIL_KINDS-1:0];
      end
    end
    if (apb_regs_write_q && addr == ADDR_SAFE_PKG) begin
      cmd_d.pkg_clr = wdata[SAFE_UNITS-1:0];
    end
    cmd_d.log_pop      = apb_regs_write_q && addr == ADDR_SAFE_LOG_POP && wdata[0];
    cmd_d.overflow_clr = apb_regs_write_q && addr == ADDR_SAFE_LOG_OVERFLOW;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd_d;
    end
  end

  assign regs_safe_cmd_q = cmd_q;

endmodule
