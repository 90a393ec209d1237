// Interval timebase, cycle counter, tick and interval stamp.

module lm_regs_time
  import lm_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic [CYCLE_W-1:0] cfg_time_interval_q,
    output logic [CYCLE_W-1:0] time_regs_cycle_q,
    output logic               time_regs_tick_q,
    output logic [STAMP_W-1:0] time_regs_stamp_q
);

  logic [CYCLE_W-1:0] cycle_q;
  logic [CYCLE_W-1:0] cycle_d;
  logic [CYCLE_W-1:0] last_but_one;
  logic               tick_q;
  logic               tick_d;
  logic [STAMP_W-1:0] stamp_q;

  // CYCLE COUNTER
  // The tick is registered, so it is raised from the cycle before the last.
  // interval_cycles is at least INTERVAL_CYCLES_MIN here, which the apply
  // check guarantees.
  assign last_but_one = cfg_time_interval_q - CYCLE_W'(2'd2);
  assign cycle_d      = tick_q ? '0 : cycle_q + CYCLE_W'(1'b1);
  assign tick_d       = !tick_q && (cycle_q == last_but_one);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      tick_q  <= 1'b0;
    end else begin
      cycle_q <= cycle_d;
      tick_q  <= tick_d;
    end
  end

  // STAMP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
    end else if (tick_q) begin
      stamp_q <= stamp_q + STAMP_W'(1'b1);
    end
  end

  assign time_regs_cycle_q = cycle_q;
  assign time_regs_tick_q  = tick_q;
  assign time_regs_stamp_q = stamp_q;

endmodule
