// Clock-generator handshake and known ratio of one core.

module lm_vfseq_core
  import lm_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    discard,
    input  logic                    rail_issue,
    input  logic [     RATIO_W-1:0] rail_ratio,
    input  logic [     RATIO_W-1:0] failsafe_ratio,     // effective fail-safe ratio of the rail
    input  logic [     RATIO_W-1:0] top_ratio,          // exposure while the ratio is unknown
    input  logic [WAIT_STAMP_W-1:0] stamp_next,
    input  logic [WAIT_STAMP_W-1:0] clk_stamp_limit,
    input  logic                    clk_lm_ack,
    output logic                    lm_clk_req,
    output logic [     RATIO_W-1:0] lm_clk_ratio,
    output logic                    core_idle,          // free for a rail request
    output logic                    core_awaited,       // open and not timed out
    output logic                    core_live,          // same, a fail-safe request included
    output logic                    core_busy,
    output logic                    core_fault_q,
    output logic                    core_known_q,
    output logic [     RATIO_W-1:0] core_ratio_q,
    output logic [     RATIO_W-1:0] core_exposure,
    output logic                    event_timeout_q,
    output logic                    event_unexpected_q
);

  logic               handshake_issue;
  logic [RATIO_W-1:0] handshake_ratio;
  logic               handshake_late;
  logic               handshake_take;
  logic               recover_q;
  logic               recover_d;
  logic               fault_d;
  logic               ratio_en;

  // HANDSHAKE
  assign handshake_issue = recover_q || (rail_issue && !core_fault_q);
  assign handshake_ratio = !recover_q ? rail_ratio
                        : (failsafe_ratio < core_ratio_q) ? failsafe_ratio : core_ratio_q;

  lm_vfseq_hs #(
      .DATA_W(RATIO_W)
  ) u_hs (
      .clk               (clk),
      .rst_n             (rst_n),
      .discard           (discard),
      .issue             (handshake_issue),
      .issue_data        (handshake_ratio),
      .stamp_next        (stamp_next),
      .stamp_limit       (clk_stamp_limit),
      .agent_ack         (clk_lm_ack),
      .req_q             (lm_clk_req),
      .data_q            (lm_clk_ratio),
      .busy              (core_busy),
      .late              (handshake_late),
      .take              (handshake_take),
      .event_timeout_q   (event_timeout_q),
      .event_unexpected_q(event_unexpected_q)
  );

  // KNOWN RATIO
  assign ratio_en = handshake_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_ratio_q <= '0;
      core_known_q <= 1'b0;
    end else if (ratio_en) begin
      core_ratio_q <= lm_clk_ratio;
      core_known_q <= 1'b1;
    end
  end

  // FAULT AND RECOVERY
  // A late acknowledge above the fail-safe ratio is followed by a fail-safe
  // request, and the fault is held until that one is acknowledged.
  always_comb begin
    fault_d   = core_fault_q;
    recover_d = 1'b0;
    if (handshake_take) begin
      if (handshake_late && (lm_clk_ratio > failsafe_ratio)) begin
        fault_d   = 1'b1;
        recover_d = 1'b1;
      end else begin
        fault_d = 1'b0;
      end
    end else if (event_timeout_q) begin
      fault_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_fault_q <= 1'b0;
      recover_q    <= 1'b0;
    end else begin
      core_fault_q <= fault_d;
      recover_q    <= recover_d;
    end
  end

  // STATE SEEN BY THE RAIL
  assign core_idle = !core_busy && !core_fault_q && !recover_q;
  assign core_awaited = core_busy && !handshake_late && !core_fault_q;
  assign core_live = core_busy && !handshake_late;
  assign core_exposure = !core_known_q ? top_ratio
                       : core_busy && (lm_clk_ratio > core_ratio_q) ? lm_clk_ratio
                       : core_ratio_q;

endmodule
