// Assertions on one rail of the di/dt wake scheduler.

module lm_didt_chk
  import lm_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             didt_en,
    input lm_didt_cfg_t                     cfg,
    input logic                             violation_clr,
    input logic         [WAKE_PER_RAIL-1:0] core_lm_wake_req,
    input logic         [WAKE_PER_RAIL-1:0] lm_core_wake_gnt,
    input logic         [WAKE_PER_RAIL-1:0] grant_set,
    input logic         [      TOKEN_W-1:0] tokens_q,
    input logic         [      COUNT_W-1:0] grants_q,
    input logic                             violation_q,
    input logic                             violation_set_q
);

  // The checker keeps its own request flops, wait counters and entry stamps,
  // and every property is a same-cycle implication on them.

  localparam int unsigned NUM_REQ = WAKE_PER_RAIL;
  localparam int unsigned STAMP_BITS = 32;
  localparam int unsigned COUNT_BITS = 16;

  // HISTORY
  logic [1:0] past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= '0;
    end else begin
      past_valid_q <= {past_valid_q[0], 1'b1};
    end
  end

  logic         [ NUM_REQ-1:0]              req_q;
  logic         [ NUM_REQ-1:0]              req_past_q;
  logic         [ NUM_REQ-1:0]              req_past2_q;
  logic         [ NUM_REQ-1:0]              gnt_past_q;
  logic         [ NUM_REQ-1:0]              waiting_past_q;
  logic                                     en_past_q;
  logic         [ TOKEN_W-1:0]              tokens_past_q;
  logic         [ TOKEN_W-1:0]              capacity_past_q;
  logic         [NUM_WAKE-1:0][TOKEN_W-1:0] cost_past_q;
  lm_didt_cfg_t                             cfg_past_q;
  logic         [ COUNT_W-1:0]              grants_past_q;
  logic                                     violation_past_q;
  logic                                     violation_clr_past_q;
  logic         [ NUM_REQ-1:0]              waiting;

  logic         [ TOKEN_W-1:0]              tokens_now;

  assign waiting    = req_q & ~lm_core_wake_gnt;
  assign tokens_now = (tokens_q > cfg.capacity) ? cfg.capacity : tokens_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      req_q <= core_lm_wake_req;
    end
  end

  always_ff @(posedge clk) begin
    req_past_q           <= req_q;
    req_past2_q          <= req_past_q;
    gnt_past_q           <= lm_core_wake_gnt;
    waiting_past_q       <= waiting;
    en_past_q            <= didt_en;
    tokens_past_q        <= tokens_now;
    capacity_past_q      <= cfg.capacity;
    cost_past_q          <= cfg.cost;
    cfg_past_q           <= cfg;
    grants_past_q        <= grants_q;
    violation_past_q     <= violation_q;
    violation_clr_past_q <= violation_clr;
  end

  // LEGAL CONFIGURATION
  int unsigned cost_max;
  int unsigned slack;
  logic        cfg_legal;

  always_comb begin
    cost_max = (cfg.cost[1] > cfg.cost[0]) ? int'(cfg.cost[1]) : int'(cfg.cost[0]);
    slack = int'(cfg.wait_bound) - DIDT_LATENCY;
    cfg_legal = cfg.refill >= 1 && cfg.cost[0] >= 1 && cfg.cost[1] >= 1
        && int'(cfg.capacity) >= cost_max + int'(cfg.refill) - 1
        && int'(cfg.wait_bound) >= DIDT_LATENCY && slack >= NUM_REQ
        && slack * int'(cfg.refill) >= NUM_REQ * cost_max;
  end

  // WAIT COUNTERS
  // A count restarts when the request enters, at enable and at a change of
  // configuration, so the bound is measured under one legal configuration.
  logic [NUM_REQ-1:0][COUNT_BITS-1:0] count_q;
  logic [NUM_REQ-1:0][COUNT_BITS-1:0] count_now;
  logic                               cfg_changed;

  assign cfg_changed = past_valid_q[0] && (cfg != cfg_past_q);

  always_comb begin
    for (int unsigned i = 0; i < NUM_REQ; i++) begin
      count_now[i] = (cfg_changed ? '0 : count_q[i]) + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_REQ; i++) begin
        if (waiting[i] && didt_en) begin
          if (count_now[i] != '1) begin
            count_q[i] <= count_now[i];
          end
        end else begin
          count_q[i] <= '0;
        end
      end
    end
  end

  // ENTRY STAMPS
  logic [STAMP_BITS-1:0]                 stamp_q;
  logic [   NUM_REQ-1:0][STAMP_BITS-1:0] entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
      entry_q <= '0;
    end else begin
      stamp_q <= stamp_q + 1'b1;
      for (int unsigned i = 0; i < NUM_REQ; i++) begin
        if (waiting[i] && !waiting_past_q[i]) begin
          entry_q[i] <= stamp_q;
        end
      end
    end
  end

  // Oldest earlier entry, stamp then index
  logic        any_eligible;
  int unsigned first;

  always_comb begin
    any_eligible = 1'b0;
    first        = 0;
    for (int unsigned i = 0; i < NUM_REQ; i++) begin
      if (waiting[i] && waiting_past_q[i] && past_valid_q[0]) begin
        if (!any_eligible || entry_q[i] < entry_q[first]) begin
          first = i;
        end
        any_eligible = 1'b1;
      end
    end
  end

  // BUCKET
  int spent;
  int expect_next;
  logic [TOKEN_W-1:0] expect_q;

  always_comb begin
    spent = 0;
    for (int unsigned i = 0; i < NUM_REQ; i++) begin
      if (grant_set[i]) begin
        spent = int'(cfg.cost[i%NUM_WAKE]);
      end
    end
    expect_next = int'(tokens_now) - spent + int'(cfg.refill);
    if (expect_next > int'(cfg.capacity)) begin
      expect_next = int'(cfg.capacity);
    end
  end

  always_ff @(posedge clk) begin
    expect_q <= TOKEN_W'(expect_next);
  end

  a_tokens_step :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q[0] |-> tokens_q == expect_q);

  a_tokens_spent :
  assert property (@(posedge clk) disable iff (!rst_n) spent <= int'(tokens_now));

  // An eligible request left waiting while enabled means the bucket is below
  // its cost, so under a legal configuration the refill is never clamped.
  logic kept;
  logic kept_past_q;
  logic [TOKEN_W-1:0] refill_past_q;

  assign kept = any_eligible && didt_en && grant_set == '0 && cfg_legal;

  always_ff @(posedge clk) begin
    kept_past_q   <= kept;
    refill_past_q <= cfg.refill;
  end

  a_tokens_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q[0] && kept_past_q |-> int'(tokens_q) == int'(tokens_past_q) + int'(refill_past_q));

  a_tokens_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q[0] |-> tokens_q <= capacity_past_q);

  // GRANTS
  logic [NUM_REQ-1:0] rise;

  assign rise = lm_core_wake_gnt & ~gnt_past_q;

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q[0] |-> $onehot0(rise));

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_set));

  // A reset that is low from time zero has no falling edge in simulation, so
  // the grant flops take it at the first clock edge. The check therefore
  // starts at the second edge of a reset.
  a_grant_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> lm_core_wake_gnt == '0);

  a_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_set != '0 |-> any_eligible && grant_set[first]);

  a_oldest_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_eligible && didt_en && tokens_now >= cfg.cost[first%NUM_WAKE] |-> grant_set != '0);

  a_disabled_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !didt_en |-> grant_set == '0);

  for (genvar i = 0; i < NUM_REQ; i++) begin : gen_req
    localparam int unsigned KIND = i % NUM_WAKE;

    a_grant_tokens :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] && rise[i] |-> tokens_past_q >= cost_past_q[KIND] && en_past_q);

    a_grant_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[1] && rise[i] |-> req_past_q[i] && req_past2_q[i]);

    a_grant_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] && gnt_past_q[i] && req_past_q[i] |-> lm_core_wake_gnt[i]);

    a_grant_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q[0] && gnt_past_q[i] && !req_past_q[i] |-> !lm_core_wake_gnt[i]);

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting[i] && didt_en && cfg_legal |-> count_now[i] <= COUNT_BITS'(cfg.wait_bound));
  end

  // STATUS
  a_grant_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q[0] |-> grants_q - grants_past_q <= 1);

  a_violation_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q[0] && violation_past_q && !violation_clr_past_q |-> violation_q);

  a_violation_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q[0] && violation_past_q && violation_clr_past_q |-> !violation_q);

  a_violation_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q[0] |-> violation_set_q == (violation_q && !violation_past_q));

  // COVER POINTS
  c_violation :
  cover property (@(posedge clk) disable iff (!rst_n) violation_set_q);

  c_request_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      didt_en && (core_lm_wake_req & ~lm_core_wake_gnt) != '0 && grant_set == '0);

  c_all_request :
  cover property (@(posedge clk) disable iff (!rst_n) didt_en && core_lm_wake_req == '1);

endmodule
