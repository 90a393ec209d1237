// Assertions on the status stage of the V-F sequencer.

module lm_vfseq_stat_chk
  import lm_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input lm_vfseq_stat_t                              vfseq_regs_stat_q,
    input logic           [NUM_RAILS-1:0]              vfseq_units_vr_fault_q,
    input logic           [NUM_CORES-1:0]              vfseq_safe_clk_fault_q,
    input logic           [NUM_RAILS-1:0]              vfseq_snsif_busy,
    input logic           [NUM_RAILS-1:0][VCODE_W-1:0] vfseq_snsif_req_q,
    input logic           [NUM_RAILS-1:0][VCODE_W-1:0] vfseq_snsif_need_q,
    input logic           [NUM_RAILS-1:0]              vfseq_snsif_valid_q
);

  logic primed_q;  // one cycle out of reset

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed_q <= 1'b0;
    end else begin
      primed_q <= 1'b1;
    end
  end

  // ONE CYCLE BEHIND THE UNIT PORTS
  assert property (@(posedge clk) disable iff (!rst_n)
      primed_q |-> vfseq_regs_stat_q.vr_fault == $past(
      vfseq_units_vr_fault_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      primed_q |-> vfseq_regs_stat_q.clk_fault == $past(
      vfseq_safe_clk_fault_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      primed_q |-> vfseq_regs_stat_q.vr_busy == $past(
      vfseq_snsif_busy
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      primed_q |-> vfseq_regs_stat_q.vcode_req == $past(
      vfseq_snsif_req_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n) primed_q |-> vfseq_regs_stat_q.need == $past(
      vfseq_snsif_need_q
  ));

  // SAFE CODE OF ONE CYCLE
  // The fields of a status word come from the same cycle, so the safe code is
  // the acknowledged code, or the open request's code when that is lower.
  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_rail
    assert property (@(posedge clk) disable iff (!rst_n) primed_q && $past(
        vfseq_snsif_valid_q[r]
    ) |-> vfseq_regs_stat_q.vcode_safe[r] ==
        ((vfseq_regs_stat_q.vr_busy[r] &&
          (vfseq_regs_stat_q.vcode_req[r] < vfseq_regs_stat_q.vcode_ack[r])) ?
         vfseq_regs_stat_q.vcode_req[r] : vfseq_regs_stat_q.vcode_ack[r]));
    assert property (@(posedge clk) disable iff (!rst_n) primed_q && !$past(
        vfseq_snsif_valid_q[r]
    ) |-> vfseq_regs_stat_q.vcode_safe[r] == '0);
  end

endmodule
