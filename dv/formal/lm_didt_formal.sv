// Formal wrapper of the di/dt wake scheduler with one-expression properties on its ports.

module lm_didt_formal
  import lm_pkg::*;
#(
    parameter int unsigned CAPACITY_MAX = 255,
    parameter int unsigned REFILL_MAX = 255,
    parameter int unsigned COST_MAX = 255,
    parameter int unsigned BOUND_MAX = 1023
) (
    input logic                                       clk,
    input logic                                       en_block,
    input logic                                       en_didt,
    input lm_didt_cfg_t                               regs_didt_cfg_q,
    input lm_didt_cmd_t                               regs_didt_cmd_q,
    input logic         [NUM_CORES-1:0][NUM_WAKE-1:0] core_lm_wake_req
);

  localparam int unsigned NUM_REQ = WAKE_PER_RAIL;
  localparam int unsigned COUNT_BITS = WAIT_W + 1;

  // RESET
  // The solver may start from any state, so reset is held in the first cycle
  // and never again. This is the one initial value of the wrapper.
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // CONFIGURATION
  // One legal configuration, constant for the whole trace. read_slang drops
  // the anyconst attribute, so the configuration is an input held by an
  // assumption on its own history.
  localparam int unsigned CREDIT_W = TOKEN_W + WAIT_W + 2;

  lm_didt_cfg_t                       cfg;
  lm_didt_cfg_t                       cfg_q;
  lm_ctrl_cfg_t                       ctrl;
  int unsigned                        cost_max;
  logic                               cfg_legal;
  logic         signed [CREDIT_W-1:0] credit_start;  // refill x (B - L)

  always_comb begin
    cfg = regs_didt_cfg_q;
    ctrl = '0;
    ctrl.en_block = en_block;
    ctrl.en_didt = en_didt;
    cost_max = (cfg.cost[1] > cfg.cost[0]) ? int'(cfg.cost[1]) : int'(cfg.cost[0]);
    // The product is formed once at its own width, so the credit below and
    // the legality share one multiplier.
    credit_start = $signed(CREDIT_W'(cfg.refill) * CREDIT_W'(cfg.wait_bound - WAIT_W'(DIDT_LATENCY)));
    cfg_legal     = cfg.refill >= 1 && cfg.cost[0] >= 1 && cfg.cost[1] >= 1
        && int'(cfg.capacity) >= cost_max + int'(cfg.refill) - 1
        && int'(cfg.wait_bound) >= DIDT_LATENCY + NUM_REQ
        && credit_start >= $signed(CREDIT_W'(NUM_REQ * cost_max));
  end

  always_ff @(posedge clk) begin
    cfg_q <= cfg;
  end

  // The unbounded wait proof narrows the ranges with the parameters above.
  always_comb begin
    assume (cfg_legal);
    assume (int'(cfg.capacity) <= CAPACITY_MAX && int'(cfg.refill) <= REFILL_MAX
        && int'(cfg.cost[0]) <= COST_MAX && int'(cfg.cost[1]) <= COST_MAX
        && int'(cfg.wait_bound) <= BOUND_MAX);
    if (started_q) begin
      assume (cfg == cfg_q);
    end
  end

  // DESIGN
  logic          [NUM_CORES-1:0][NUM_WAKE-1:0] lm_core_wake_gnt;
  lm_didt_stat_t                               didt_regs_stat_q;
  logic          [NUM_RAILS-1:0]               didt_safe_violation_q;

  lm_didt u_didt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_units_ctrl_q    (ctrl),
      .regs_didt_cfg_q      (cfg),
      .regs_didt_cmd_q      (regs_didt_cmd_q),
      .core_lm_wake_req     (core_lm_wake_req),
      .lm_core_wake_gnt     (lm_core_wake_gnt),
      .didt_regs_stat_q     (didt_regs_stat_q),
      .didt_safe_violation_q(didt_safe_violation_q)
  );

  // PORT VIEW OF RAIL 0
  // Requester 2c + k is bit 2c + k of the flattened request vector.
  logic [NUM_REQ-1:0] req;
  logic [NUM_REQ-1:0] gnt;
  logic [TOKEN_W-1:0] tokens;
  logic               didt_en;

  assign req     = core_lm_wake_req[CORES_PER_RAIL-1:0];
  assign gnt     = lm_core_wake_gnt[CORES_PER_RAIL-1:0];
  assign tokens  = didt_regs_stat_q.tokens[0];
  assign didt_en = en_block && en_didt;

  // HISTORY
  logic               past_valid_q;
  logic [NUM_REQ-1:0] req_q;
  logic [NUM_REQ-1:0] gnt_past_q;
  logic [NUM_REQ-1:0] waiting_past_q;
  logic [NUM_REQ-1:0] eligible_past_q;
  logic               en_past_q;
  logic [TOKEN_W-1:0] tokens_past_q;
  logic [NUM_REQ-1:0] waiting;
  logic [NUM_REQ-1:0] entering;
  logic [NUM_REQ-1:0] eligible;
  logic [NUM_REQ-1:0] rise;
  logic [TOKEN_W-1:0] tokens_now;

  assign waiting    = req_q & ~gnt;
  assign entering   = waiting & ~waiting_past_q;
  assign eligible   = waiting & waiting_past_q;
  assign rise       = gnt & ~gnt_past_q;
  assign tokens_now = (tokens > cfg.capacity) ? cfg.capacity : tokens;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q    <= 1'b0;
      req_q           <= '0;
      gnt_past_q      <= '0;
      waiting_past_q  <= '0;
      eligible_past_q <= '0;
      en_past_q       <= 1'b0;
      tokens_past_q   <= '0;
    end else begin
      past_valid_q    <= 1'b1;
      req_q           <= req;
      gnt_past_q      <= gnt;
      waiting_past_q  <= waiting;
      eligible_past_q <= eligible;
      en_past_q       <= didt_en;
      tokens_past_q   <= tokens_now;
    end
  end

  // REQUESTS AHEAD
  // Each requester keeps the set of waiting requesters ahead of it. On entry
  // that is every request already waiting and the lower indices entering with
  // it, and a requester leaves every set in its first cycle not waiting.
  logic [NUM_REQ-1:0][NUM_REQ-1:0] ahead_q;
  logic [NUM_REQ-1:0][NUM_REQ-1:0] ahead_now;

  always_comb begin
    for (int unsigned i = 0; i < NUM_REQ; i++) begin
      ahead_now[i] = waiting & (entering[i] ? (waiting_past_q | NUM_REQ'((1 << i) - 1)) : ahead_q[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else begin
      ahead_q <= ahead_now;
    end
  end

  // BUCKET EXPECTATION
  int spent;
  int level_next;

  always_comb begin
    spent = 0;
    for (int unsigned i = 0; i < NUM_REQ; i++) begin
      if (rise[i]) begin
        spent = spent + int'(cfg.cost[i%NUM_WAKE]);
      end
    end
    level_next = int'(tokens_past_q) - spent + int'(cfg.refill);
    if (level_next > int'(cfg.capacity)) begin
      level_next = int'(cfg.capacity);
    end
  end

  // WAIT COUNTERS
  // A count runs while the request waits with the scheduler enabled and
  // restarts otherwise, as the wait bound is defined.
  logic [NUM_REQ-1:0][COUNT_BITS-1:0] count_q;
  logic [NUM_REQ-1:0][COUNT_BITS-1:0] count_now;

  always_comb begin
    for (int unsigned i = 0; i < NUM_REQ; i++) begin
      count_now[i] = (count_q[i] == '1) ? count_q[i] : count_q[i] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_REQ; i++) begin
        count_q[i] <= (waiting[i] && didt_en) ? count_now[i] : '0;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (past_valid_q) begin
      a_one_grant : assert ((rise & (rise - 1'b1)) == '0);
      a_tokens_floor : assert (spent <= int'(tokens_past_q));
      a_tokens_step : assert (int'(tokens) == level_next);
      a_tokens_kept :
      assert (!(en_past_q && eligible_past_q != '0 && rise == '0)
          || int'(tokens) == int'(tokens_past_q) + int'(cfg.refill));
    end
  end

  for (genvar i = 0; i < NUM_REQ; i++) begin : gen_req
    localparam int unsigned KIND = i % NUM_WAKE;

    always_comb begin
      if (past_valid_q) begin
        a_oldest_first : assert (!rise[i] || (en_past_q && eligible_past_q[i] && ahead_q[i] == '0));
        a_grant_cost : assert (!rise[i] || tokens_past_q >= cfg.cost[KIND]);
        a_oldest_served :
        assert (!(en_past_q && eligible_past_q[i] && ahead_q[i] == '0
            && tokens_past_q >= cfg.cost[KIND]) || rise != '0);
      end
      if (rst_n) begin
        a_wait_bound :
        assert (!(waiting[i] && didt_en) || count_now[i] <= COUNT_BITS'(cfg.wait_bound));
      end
    end
  end

  // WAIT LEMMAS
  // For a request waiting in an enabled cycle, with a requests ahead of it,
  // n the count of this cycle and T the tokens, the rest of its wait is at
  // most a + 1 grant cycles and at most enough refills to cover a + 1 of the
  // largest costs. Both must fit in the bound, so each is kept as a lemma.
  for (genvar i = 0; i < NUM_REQ; i++) begin : gen_wait_lemma
    int unsigned ahead_count;
    int          slack;

    always_comb begin
      ahead_count = 0;
      for (int unsigned j = 0; j < NUM_REQ; j++) begin
        ahead_count = ahead_count + int'(ahead_now[i][j]);
      end
      slack = int'(cfg.wait_bound) - DIDT_LATENCY + 1 - int'(count_now[i]);
      if (rst_n && waiting[i] && didt_en) begin
        l_wait_grants : assert (slack >= int'(ahead_count));
        l_wait_tokens :
        assert (int'(cfg.refill) * slack >= (int'(ahead_count) + 1) * int'(cost_max) - int'(tokens_now));
      end
    end
  end

  // CREDIT LEMMAS
  // The credit of a waiting request is the refill of the cycles it may still
  // wait. It starts at refill x (B - L) in its first counted cycle and falls
  // by the refill in each further one, so the wrapper keeps it as a running
  // sum and no lemma multiplies two free terms. With a requests ahead and T
  // tokens, the credit covers the costs still to be paid, and it stays above
  // refill x (a - 1), so it never falls below 1 - refill. That is the wait
  // bound in credit form: the count of a request whose credit is
  // refill x (B - L + 1 - n) is then at most B - 1.
  localparam int unsigned AHEAD_W = $clog2(NUM_REQ + 1) + 1;

  logic signed [CREDIT_W-1:0] refill_credit;
  logic signed [CREDIT_W-1:0] cost_credit;

  assign refill_credit = $signed(CREDIT_W'(cfg.refill));
  assign cost_credit   = $signed(CREDIT_W'(cost_max));

  for (genvar i = 0; i < NUM_REQ; i++) begin : gen_credit
    logic        [ AHEAD_W-1:0] ahead_total;
    logic signed [CREDIT_W-1:0] credit_q;
    logic signed [CREDIT_W-1:0] credit_now;
    logic signed [CREDIT_W-1:0] owed;
    logic signed [CREDIT_W-1:0] reserve;

    always_comb begin
      ahead_total = '0;
      for (int unsigned j = 0; j < NUM_REQ; j++) begin
        ahead_total = ahead_total + AHEAD_W'(ahead_now[i][j]);
      end
      credit_now = (count_q[i] == '0) ? credit_start : credit_q - refill_credit;
      owed = $signed(CREDIT_W'(ahead_total + 1'b1)) * cost_credit - $signed(CREDIT_W'(tokens_now));
      reserve = $signed(CREDIT_W'(ahead_total)) * refill_credit - refill_credit + $signed(CREDIT_W'(1));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q <= '0;
      end else if (waiting[i] && didt_en) begin
        credit_q <= credit_now;
      end
    end

    always_comb begin
      if (rst_n) begin
        l_credit_count : assert ((count_q[i] != '0) == (waiting_past_q[i] && en_past_q));
      end
      if (rst_n && waiting[i] && didt_en) begin
        l_credit_owed : assert (credit_now >= owed);
        l_credit_reserve : assert (credit_now >= reserve);
        a_wait_credit : assert (credit_now >= $signed(CREDIT_W'(1)) - refill_credit);
      end
    end
  end

  // No request waits in the first cycle after reset. With a refill of at
  // least the larger cost, every grant is covered from the next cycle on, so
  // only entry cycles pass without a grant.
  always_comb begin
    if (rst_n && !past_valid_q) begin
      l_credit_first : assert (req_q == '0 && waiting_past_q == '0 && tokens == '0);
    end
    if (past_valid_q && int'(cfg.refill) >= cost_max) begin
      l_credit_rich : assert (int'(tokens_now) >= cost_max);
    end
    l_credit_start : assert (credit_start >= $signed(CREDIT_W'(NUM_REQ)) * refill_credit);
  end

  // LEMMAS
  // Links from the port view to the rail's own flops, so that induction
  // closes. Each is proved with the properties above.
  logic [NUM_REQ-1:0][NUM_REQ-1:0] rail_ahead;

  assign rail_ahead = u_didt.gen_rail[0].u_rail.u_age.ahead;

  always_comb begin
    if (rst_n) begin
      l_req_flops : assert (req_q == u_didt.gen_rail[0].u_rail.req_q);
      l_waiting_flops : assert (waiting_past_q == u_didt.gen_rail[0].u_rail.waiting_q);
    end
    if (past_valid_q) begin
      l_tokens_capacity : assert (tokens <= cfg.capacity);
    end
  end

  for (genvar i = 0; i < NUM_REQ; i++) begin : gen_lemma_row
    always_comb begin
      l_ahead_waiting : assert ((ahead_q[i] & ~waiting_past_q) == '0);
      l_ahead_self : assert (!ahead_q[i][i]);
    end

    for (genvar j = 0; j < NUM_REQ; j++) begin : gen_lemma_column
      if (i != j) begin : gen_pair
        always_comb begin
          if (waiting_past_q[i] && waiting_past_q[j]) begin
            l_ahead_matrix : assert (ahead_q[i][j] == rail_ahead[i][j]);
            l_ahead_total : assert (ahead_q[i][j] != ahead_q[j][i]);
          end
        end

        // The order is transitive, so the waiting requests always have one oldest.
        for (genvar k = 0; k < NUM_REQ; k++) begin : gen_third
          always_comb begin
            l_ahead_transitive : assert (!(ahead_q[i][j] && ahead_q[j][k]) || ahead_q[i][k]);
          end
        end
      end
    end
  end

endmodule
