// Fault log of the supervisor, a shifting FIFO in flops with its overflow counter.

module lm_safe_log
  import lm_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 safe_en,
    input  logic                                 pick_valid_q,
    input  logic            [  FAULT_CODE_W-1:0] pick_code_q,
    input  logic            [ FAULT_INDEX_W-1:0] pick_index_q,
    input  logic            [       STAMP_W-1:0] stamp,
    input  logic                                 log_pop,
    input  logic                                 overflow_clr,
    output lm_fault_entry_t                      log_head_q,
    output logic            [   LOG_COUNT_W-1:0] log_count_q,
    output logic            [LOG_OVERFLOW_W-1:0] log_overflow_q,
    output logic                                 log_drop_q
);

  localparam logic [LOG_COUNT_W-1:0] LOG_FULL = LOG_COUNT_W'(LOG_DEPTH);

  // Entry 0 is the head. Entries at and above the count are zero, so the
  // head reads zero when the log is empty and a pop shifts zero in at the top.
  lm_fault_entry_t [  LOG_DEPTH-1:0] entry_q;

  // WRITE AND POP
  logic                              log_full;
  logic                              log_write;
  logic                              log_drop;
  logic                              log_shift;
  logic            [LOG_COUNT_W-1:0] write_slot;
  lm_fault_entry_t                   write_entry;

  assign log_full          = log_count_q == LOG_FULL;
  assign log_shift         = log_pop && (log_count_q != '0);
  assign log_write         = safe_en && pick_valid_q && (!log_full || log_pop);
  assign log_drop          = safe_en && pick_valid_q && log_full && !log_pop;

  assign write_slot        = log_shift ? log_count_q - 1'b1 : log_count_q;
  assign write_entry.stamp = stamp;
  assign write_entry.code  = pick_code_q;
  assign write_entry.index = pick_index_q;

  // ENTRIES
  lm_fault_entry_t [LOG_DEPTH-1:0] entry_above;

  always_comb begin
    entry_above[LOG_DEPTH-1] = '0;
    for (int unsigned i = 0; i + 1 < LOG_DEPTH; i++) begin
      entry_above[i] = entry_q[i+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      for (int unsigned i = 0; i < LOG_DEPTH; i++) begin
        if (log_write && write_slot == LOG_COUNT_W'(i)) begin
          entry_q[i] <= write_entry;
        end else if (log_shift) begin
          entry_q[i] <= entry_above[i];
        end
      end
    end
  end

  assign log_head_q = entry_q[0];

  // COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_count_q <= '0;
    end else if (log_write != log_shift) begin
      log_count_q <= log_write ? log_count_q + 1'b1 : log_count_q - 1'b1;
    end
  end

  // OVERFLOW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_overflow_q <= '0;
    end else if (log_drop) begin
      if (overflow_clr) begin
        log_overflow_q <= LOG_OVERFLOW_W'(1);
      end else if (log_overflow_q != '1) begin
        log_overflow_q <= log_overflow_q + 1'b1;
      end
    end else if (overflow_clr) begin
      log_overflow_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_drop_q <= 1'b0;
    end else begin
      log_drop_q <= log_drop;
    end
  end

endmodule
