// Formal wrapper of the supervisor picker and fault log against a queue model.

module lm_safe_log_formal
  import lm_pkg::*;
(
    input logic                                       clk,
    input logic                                       safe_en,
    input logic [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_raise,
    input logic [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_raise,
    input logic [SAFE_UNITS-1:0]                      pkg_raise,
    input logic [   STAMP_W-1:0]                      stamp,
    input logic                                       log_pop,
    input logic                                       overflow_clr
);

  localparam int unsigned RAIL_FLAGS = SAFE_RAIL_KINDS * NUM_RAILS;
  localparam int unsigned CORE_FLAGS = SAFE_CORE_KINDS * NUM_CORES;
  localparam int unsigned NUM_FLAGS = SAFE_UNITS + RAIL_FLAGS + CORE_FLAGS;
  // The alert rail faults have codes above the core faults.
  localparam int unsigned CORE_BASE = SAFE_UNITS + RAIL_FAULT_ALERT_STUCK * NUM_RAILS;
  localparam int unsigned ALERT_BASE = CORE_BASE + CORE_FLAGS;
  localparam int unsigned SLOT_W = $clog2(LOG_DEPTH);
  localparam logic [LOG_COUNT_W-1:0] LOG_FULL = LOG_COUNT_W'(LOG_DEPTH);

  // RESET
  // The solver may start from any state, so reset is held in the first cycle
  // and never again. This is the one initial value of the wrapper.
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // DESIGN
  logic                                 pick_valid_q;
  logic            [  FAULT_CODE_W-1:0] pick_code_q;
  logic            [ FAULT_INDEX_W-1:0] pick_index_q;
  lm_fault_entry_t                      log_head_q;
  logic            [   LOG_COUNT_W-1:0] log_count_q;
  logic            [LOG_OVERFLOW_W-1:0] log_overflow_q;
  logic                                 log_drop_q;

  lm_safe_pick u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .safe_en     (safe_en),
      .core_raise  (core_raise),
      .rail_raise  (rail_raise),
      .pkg_raise   (pkg_raise),
      .pick_valid_q(pick_valid_q),
      .pick_code_q (pick_code_q),
      .pick_index_q(pick_index_q)
  );

  lm_safe_log u_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .safe_en       (safe_en),
      .pick_valid_q  (pick_valid_q),
      .pick_code_q   (pick_code_q),
      .pick_index_q  (pick_index_q),
      .stamp         (stamp),
      .log_pop       (log_pop),
      .overflow_clr  (overflow_clr),
      .log_head_q    (log_head_q),
      .log_count_q   (log_count_q),
      .log_overflow_q(log_overflow_q),
      .log_drop_q    (log_drop_q)
  );

  // FLAGS IN LOG ORDER
  // Flag f stands for one code and index, numbered in code order and then
  // index order, so the lowest owed flag is the one the log must take next.
  logic [NUM_FLAGS-1:0]                    raise;
  logic [NUM_FLAGS-1:0][ FAULT_CODE_W-1:0] flag_code;
  logic [NUM_FLAGS-1:0][FAULT_INDEX_W-1:0] flag_index;

  always_comb begin
    for (int unsigned u = 0; u < SAFE_UNITS; u++) begin
      raise[u]      = pkg_raise[u];
      flag_code[u]  = FAULT_OVERRUN;
      flag_index[u] = FAULT_INDEX_W'(u);
    end
    for (int unsigned k = 0; k < RAIL_FAULT_ALERT_STUCK; k++) begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        raise[SAFE_UNITS+k*NUM_RAILS+r]      = rail_raise[r][k];
        flag_code[SAFE_UNITS+k*NUM_RAILS+r]  = FAULT_VR_TIMEOUT + FAULT_CODE_W'(k);
        flag_index[SAFE_UNITS+k*NUM_RAILS+r] = FAULT_INDEX_W'(r);
      end
    end
    for (int unsigned k = 0; k < SAFE_CORE_KINDS; k++) begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        raise[CORE_BASE+k*NUM_CORES+c]      = core_raise[c][k];
        flag_code[CORE_BASE+k*NUM_CORES+c]  = FAULT_CLK_TIMEOUT + FAULT_CODE_W'(k);
        flag_index[CORE_BASE+k*NUM_CORES+c] = FAULT_INDEX_W'(c);
      end
    end
    for (int unsigned k = RAIL_FAULT_ALERT_STUCK; k < SAFE_RAIL_KINDS; k++) begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        raise[ALERT_BASE+(k-RAIL_FAULT_ALERT_STUCK)*NUM_RAILS+r] = rail_raise[r][k];
        flag_code[ALERT_BASE+(k-RAIL_FAULT_ALERT_STUCK)*NUM_RAILS+r]  = FAULT_ALERT_STUCK
            + FAULT_CODE_W'(k - RAIL_FAULT_ALERT_STUCK);
        flag_index[ALERT_BASE+(k-RAIL_FAULT_ALERT_STUCK)*NUM_RAILS+r] = FAULT_INDEX_W'(r);
      end
    end
  end

  // OWED ENTRIES
  // A flag is owed from the cycle after its raise until it is taken. A raise
  // while it is owed merges into the one entry, except in the cycle it is
  // taken, when the raise owes a second entry.
  logic        [NUM_FLAGS-1:0] owed_q;
  logic        [NUM_FLAGS-1:0] taken;
  logic                        owed_any;
  int unsigned                 owed_first;

  always_comb begin
    owed_any   = 1'b0;
    owed_first = 0;
    for (int unsigned f = 0; f < NUM_FLAGS; f++) begin
      if (!owed_any && owed_q[f]) begin
        owed_any   = 1'b1;
        owed_first = f;
      end
    end
    taken = '0;
    if (safe_en && owed_any) begin
      taken[owed_first] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= raise | (owed_q & ~taken);
    end
  end

  // EXPECTED PICK
  logic                     expect_valid_q;
  logic [ FAULT_CODE_W-1:0] expect_code_q;
  logic [FAULT_INDEX_W-1:0] expect_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= 1'b0;
      expect_code_q  <= '0;
      expect_index_q <= '0;
    end else if (safe_en) begin
      expect_valid_q <= owed_any;
      if (owed_any) begin
        expect_code_q  <= flag_code[owed_first];
        expect_index_q <= flag_index[owed_first];
      end
    end
  end

  // QUEUE MODEL
  // A ring with a head pointer, unlike the shifting entries of the log.
  lm_fault_entry_t [     LOG_DEPTH-1:0] model_q;
  logic            [        SLOT_W-1:0] model_head_q;
  logic            [   LOG_COUNT_W-1:0] model_count_q;
  logic            [LOG_OVERFLOW_W-1:0] model_overflow_q;
  logic                                 model_drop_q;
  logic                                 request;
  logic                                 accept;
  logic                                 drop;
  logic                                 pop_taken;
  logic            [        SLOT_W-1:0] tail;
  lm_fault_entry_t                      entry;
  lm_fault_entry_t                      head_expect;

  assign request     = safe_en && pick_valid_q;
  assign pop_taken   = log_pop && model_count_q != '0;
  assign accept      = request && (model_count_q != LOG_FULL || log_pop);
  assign drop        = request && model_count_q == LOG_FULL && !log_pop;
  assign tail        = model_head_q + SLOT_W'(model_count_q);
  assign entry.stamp = stamp;
  assign entry.code  = pick_code_q;
  assign entry.index = pick_index_q;
  assign head_expect = (model_count_q == '0) ? '0 : model_q[model_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head_q     <= '0;
      model_count_q    <= '0;
      model_overflow_q <= '0;
      model_drop_q     <= 1'b0;
    end else begin
      if (pop_taken) begin
        model_head_q <= model_head_q + 1'b1;
      end
      model_count_q <= model_count_q + LOG_COUNT_W'(accept) - LOG_COUNT_W'(pop_taken);
      if (drop) begin
        model_overflow_q <= overflow_clr ? LOG_OVERFLOW_W'(1)
            : model_overflow_q + LOG_OVERFLOW_W'(model_overflow_q != '1);
      end else if (overflow_clr) begin
        model_overflow_q <= '0;
      end
      model_drop_q <= drop;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      model_q[tail] <= entry;
    end
  end

  // HISTORY
  logic                   past_valid_q;
  logic                   request_past_q;
  logic                   pop_taken_past_q;
  logic [LOG_COUNT_W-1:0] count_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q     <= 1'b0;
      request_past_q   <= 1'b0;
      pop_taken_past_q <= 1'b0;
      count_past_q     <= '0;
    end else begin
      past_valid_q     <= 1'b1;
      request_past_q   <= request;
      pop_taken_past_q <= pop_taken;
      count_past_q     <= log_count_q;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_pick_order :
      assert (pick_valid_q == expect_valid_q
          && (!pick_valid_q || (pick_code_q == expect_code_q && pick_index_q == expect_index_q)));
      a_count_conserved : assert (log_count_q == model_count_q);
      a_head_order : assert (log_head_q == head_expect);
      a_overflow_count : assert (log_overflow_q == model_overflow_q);
      a_drop_pulse : assert (log_drop_q == model_drop_q);
    end
    if (past_valid_q && request_past_q) begin
      a_write_accounted :
      assert ((log_count_q + LOG_COUNT_W'(pop_taken_past_q) == count_past_q + 1'b1) != log_drop_q);
    end
  end

  // LEMMAS
  // Links from the models to the flags and entries of the design, so that
  // induction closes. Each is proved with the properties above.
  logic [NUM_FLAGS-1:0] pending;

  always_comb begin
    for (int unsigned u = 0; u < SAFE_UNITS; u++) begin
      pending[u] = u_pick.pkg_pending_q[u];
    end
    for (int unsigned k = 0; k < SAFE_RAIL_KINDS; k++) begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        pending[SAFE_UNITS+k*NUM_RAILS+r] = u_pick.rail_pending_q[r][k];
      end
    end
    for (int unsigned k = 0; k < SAFE_CORE_KINDS; k++) begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        pending[SAFE_UNITS+RAIL_FLAGS+k*NUM_CORES+c] = u_pick.core_pending_q[c][k];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      l_pending : assert (pending == owed_q);
      l_count_range : assert (model_count_q <= LOG_FULL);
    end
  end

  for (genvar i = 0; i < LOG_DEPTH; i++) begin : gen_lemma_entry
    always_comb begin
      if (rst_n) begin
        l_entry :
        assert (u_log.entry_q[i]
            == ((LOG_COUNT_W'(i) < model_count_q) ? model_q[model_head_q+SLOT_W'(i)] : '0));
      end
    end
  end

endmodule
