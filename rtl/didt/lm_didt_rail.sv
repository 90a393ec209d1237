// One rail of the di/dt wake scheduler with its requesters, age order and bucket.

module lm_didt_rail
  import lm_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             didt_en,
    input  lm_didt_cfg_t                     cfg,
    input  logic                             violation_clr,
    input  logic                             worst_clr,
    input  logic         [WAKE_PER_RAIL-1:0] core_lm_wake_req,  // requester order
    output logic         [WAKE_PER_RAIL-1:0] lm_core_wake_gnt,
    output logic         [      TOKEN_W-1:0] tokens_q,
    output logic         [       WAIT_W-1:0] worst_wait_q,
    output logic         [      COUNT_W-1:0] grants_q,
    output logic                             violation_q,
    output logic                             violation_set_q
);

  localparam int unsigned NUM_REQ = WAKE_PER_RAIL;

  // INPUT FLOPS
  logic [NUM_REQ-1:0] req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      req_q <= core_lm_wake_req;
    end
  end

  // WAITING REQUESTS
  logic [NUM_REQ-1:0] gnt_q;
  logic [NUM_REQ-1:0] waiting;
  logic [NUM_REQ-1:0] waiting_q;
  logic [NUM_REQ-1:0] enter;
  logic [NUM_REQ-1:0] eligible;

  assign waiting  = req_q & ~gnt_q;
  assign enter    = waiting & ~waiting_q;
  assign eligible = waiting & waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting;
    end
  end

  // AGE ORDER
  logic [NUM_REQ-1:0] oldest;

  lm_didt_age #(
      .NUM_REQ(NUM_REQ)
  ) u_age (
      .clk     (clk),
      .rst_n   (rst_n),
      .enter   (enter),
      .eligible(eligible),
      .oldest  (oldest)
  );

  // GRANT DECISION
  logic [ NUM_REQ-1:0] grant_set;
  logic [NUM_WAKE-1:0] spend;
  logic [NUM_WAKE-1:0] enough;

  always_comb begin
    spend = '0;
    for (int unsigned i = 0; i < NUM_REQ; i++) begin
      grant_set[i] = oldest[i] && didt_en && enough[i%NUM_WAKE];
      spend[i%NUM_WAKE] = spend[i%NUM_WAKE] || grant_set[i];
    end
  end

  lm_didt_bucket u_bucket (
      .clk     (clk),
      .rst_n   (rst_n),
      .capacity(cfg.capacity),
      .refill  (cfg.refill),
      .cost    (cfg.cost),
      .spend   (spend),
      .enough  (enough),
      .tokens_q(tokens_q)
  );

  // GRANT FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_q <= '0;
    end else begin
      gnt_q <= (gnt_q & req_q) | grant_set;
    end
  end

  assign lm_core_wake_gnt = gnt_q;

  // WAIT COUNTERS
  // A counter runs only while its request waits with the scheduler enabled,
  // so time spent disabled restarts it.
  logic [NUM_REQ-1:0][WAIT_W-1:0] wait_q;
  logic [ WAIT_W-1:0]             oldest_wait;
  logic                           over_bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_REQ; i++) begin
        if (waiting[i] && didt_en) begin
          if (wait_q[i] != '1) begin
            wait_q[i] <= wait_q[i] + 1'b1;
          end
        end else if (wait_q[i] != '0) begin
          wait_q[i] <= '0;
        end
      end
    end
  end

  // VIOLATION
  // Waiting counters restart together at an enable and otherwise at entry,
  // so only the count of the oldest eligible request, also selected for the
  // status, is compared with the bound. A count holds the cycles already
  // waited, one fewer than the wait, and a request in its entry cycle counts
  // zero, which passes only a zero bound.
  logic violation_d;

  assign over_bound = ((eligible != '0) && (oldest_wait >= cfg.wait_bound))
      || ((waiting != '0) && (cfg.wait_bound == '0));

  // A clear drops a set flag even while the cause stays, so the flag and its
  // pulse come back a cycle later. A clear never hides a flag that sets.
  assign violation_d = violation_q ? !violation_clr : (didt_en && over_bound);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      violation_q     <= 1'b0;
      violation_set_q <= 1'b0;
    end else begin
      violation_q     <= violation_d;
      violation_set_q <= violation_d && !violation_q;
    end
  end

  // STATUS
  // The wait of the oldest request is selected before the grant is known, so
  // the status counts a grant at the same edge as its output rises.
  logic [WAIT_W-1:0] granted_wait;
  logic              granted;

  always_comb begin
    oldest_wait = '0;
    for (int unsigned i = 0; i < NUM_REQ; i++) begin
      oldest_wait = oldest_wait | ({WAIT_W{oldest[i]}} & wait_q[i]);
    end
  end

  assign granted      = spend != '0;
  assign granted_wait = (oldest_wait == '1) ? oldest_wait : oldest_wait + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants_q     <= '0;
      worst_wait_q <= '0;
    end else begin
      if (granted) begin
        grants_q <= grants_q + 1'b1;
      end
      if (worst_clr) begin
        worst_wait_q <= granted ? granted_wait : '0;
      end else if (granted && (oldest_wait >= worst_wait_q)) begin
        worst_wait_q <= granted_wait;
      end
    end
  end

endmodule
