// Request and acknowledge port with one transfer in flight and a timeout.

module lm_vfseq_hs
  import lm_pkg::*;
#(
    parameter int unsigned DATA_W = 8
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    discard,            // drop acknowledges silently
    input  logic                    issue,
    input  logic [      DATA_W-1:0] issue_data,
    input  logic [WAIT_STAMP_W-1:0] stamp_next,         // timebase of the next cycle
    input  logic [WAIT_STAMP_W-1:0] stamp_limit,        // timebase less the timeout
    input  logic                    agent_ack,
    output logic                    req_q,
    output logic [      DATA_W-1:0] data_q,
    output logic                    busy,
    output logic                    late,
    output logic                    take,
    output logic                    event_timeout_q,
    output logic                    event_unexpected_q
);

  typedef enum logic [1:0] {
    HS_IDLE,
    HS_RISE,
    HS_WAIT,
    HS_LATE
  } handshake_state_e;

  handshake_state_e                    state_q;
  handshake_state_e                    state_d;
  logic                                ack_q;
  logic             [WAIT_STAMP_W-1:0] stamp_q;
  logic             [WAIT_STAMP_W-1:0] stamp_left;
  logic                                timeout_hit;
  logic                                unexpected;

  // INPUT FLOP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= agent_ack;
    end
  end

  // ACKNOWLEDGE PAIRING
  // The registered acknowledge of the first request cycle was sampled before
  // the request rose, so it is never taken there.
  assign busy = (state_q != HS_IDLE);
  assign late = (state_q == HS_LATE);
  assign take = ack_q && ((state_q == HS_WAIT) || (state_q == HS_LATE));
  assign unexpected = ack_q && !take && !discard;
  assign timeout_hit = ((state_q == HS_RISE) || (state_q == HS_WAIT)) && !take
                    && !stamp_left[WAIT_STAMP_W-1];

  // STATE
  always_comb begin
    state_d = state_q;
    case (state_q)
      HS_IDLE: begin
        if (issue) begin
          state_d = HS_RISE;
        end
      end
      HS_RISE: begin
        state_d = timeout_hit ? HS_LATE : HS_WAIT;
      end
      HS_WAIT: begin
        if (take) begin
          state_d = HS_IDLE;
        end else if (timeout_hit) begin
          state_d = HS_LATE;
        end
      end
      HS_LATE: begin
        if (take) begin
          state_d = HS_IDLE;
        end
      end
      default: state_d = HS_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HS_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // REQUEST AND DATA
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= 1'b0;
    end else if (state_q == HS_IDLE) begin
      req_q <= issue;
    end else if (take) begin
      req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= '0;
    end else if ((state_q == HS_IDLE) && issue) begin
      data_q <= issue_data;
    end
  end

  // TIMER
  // The request is stamped with the timebase of its first cycle. The wait is
  // never longer than the top timeout, so the difference to the limit keeps
  // its sign in one bit above the timeout width and the compare is exact.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
    end else if ((state_q == HS_IDLE) && issue) begin
      stamp_q <= stamp_next;
    end
  end

  assign stamp_left = stamp_limit - stamp_q;

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_timeout_q    <= 1'b0;
      event_unexpected_q <= 1'b0;
    end else begin
      event_timeout_q    <= timeout_hit;
      event_unexpected_q <= unexpected;
    end
  end

endmodule
