// Request and acknowledge port with one transfer in flight and a timeout.

module lm_vfseq_hs
  import lm_pkg::*;
#(
    parameter int unsigned DATA_W = 8
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               discard,          // drop acknowledges silently
    input  logic               issue,
    input  logic [ DATA_W-1:0] issue_data,
    input  logic [CYCLE_W-1:0] timeout,
    input  logic               agent_ack,
    output logic               req_q,
    output logic [ DATA_W-1:0] data_q,
    output logic               busy,
    output logic               late,
    output logic               take,
    output logic               evt_timeout_q,
    output logic               evt_unexpected_q
);

  typedef enum logic [1:0] {
    HS_IDLE,
    HS_WAIT,
    HS_LATE
  } hs_state_e;

  hs_state_e               state_q;
  hs_state_e               state_d;
  logic                    ack_q;
  logic                    req_seen_q;
  logic      [CYCLE_W-1:0] timer_q;
  logic                    timer_en;
  logic      [CYCLE_W-1:0] timer_d;
  logic                    timeout_hit;
  logic                    unexpected;

  // INPUT FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q      <= 1'b0;
      req_seen_q <= 1'b0;
    end else begin
      ack_q      <= agent_ack;
      req_seen_q <= req_q;
    end
  end

  // ACKNOWLEDGE PAIRING
  assign busy        = (state_q != HS_IDLE);
  assign late        = (state_q == HS_LATE);
  assign take        = ack_q && req_seen_q && busy;
  assign unexpected  = ack_q && !take && !discard;
  assign timeout_hit = (state_q == HS_WAIT) && !take && (timer_q >= timeout);

  // STATE
  always_comb begin
    state_d = state_q;
    case (state_q)
      HS_IDLE: begin
        if (issue) begin
          state_d = HS_WAIT;
        end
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
  // The timer runs only while waiting, and the top count meets every timeout,
  // so it leaves the wait before it could wrap.
  assign timer_en = (state_q == HS_IDLE) ? issue : (state_q == HS_WAIT);
  assign timer_d  = (state_q == HS_IDLE) ? '0 : timer_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (timer_en) begin
      timer_q <= timer_d;
    end
  end

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_timeout_q    <= 1'b0;
      evt_unexpected_q <= 1'b0;
    end else begin
      evt_timeout_q    <= timeout_hit;
      evt_unexpected_q <= unexpected;
    end
  end

endmodule
