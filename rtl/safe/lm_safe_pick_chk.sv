// Assertions on the pending flags and the pick order of the supervisor log.

module lm_safe_pick_chk
  import lm_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          safe_en,
    input logic [    NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_raise,
    input logic [    NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_raise,
    input logic [   SAFE_UNITS-1:0]                      pkg_raise,
    input logic [    NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_pending_q,
    input logic [    NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_pending_q,
    input logic [   SAFE_UNITS-1:0]                      pkg_pending_q,
    input logic                                          pick_valid_q,
    input logic [ FAULT_CODE_W-1:0]                      pick_code_q,
    input logic [FAULT_INDEX_W-1:0]                      pick_index_q
);

  // HISTORY
  logic past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // CODES
  function automatic logic [FAULT_CODE_W-1:0] rail_code(int unsigned kind);
    case (kind)
      RAIL_FAULT_VR_TIMEOUT:  return FAULT_VR_TIMEOUT;
      RAIL_FAULT_TEL_STALE:   return FAULT_TEL_STALE;
      RAIL_FAULT_BLIND:       return FAULT_BLIND;
      RAIL_FAULT_WAKE_BOUND:  return FAULT_WAKE_BOUND;
      RAIL_FAULT_VR_ACK:      return FAULT_VR_ACK;
      RAIL_FAULT_ALERT_STUCK: return FAULT_ALERT_STUCK;
      RAIL_FAULT_HANDOFF:     return FAULT_HANDOFF;
      default:                return '0;
    endcase
  endfunction

  function automatic logic [FAULT_CODE_W-1:0] core_code(int unsigned kind);
    case (kind)
      CORE_FAULT_CLK_TIMEOUT: return FAULT_CLK_TIMEOUT;
      CORE_FAULT_THERM:       return FAULT_THERM;
      CORE_FAULT_CRIT:        return FAULT_CRIT;
      CORE_FAULT_CLK_ACK:     return FAULT_CLK_ACK;
      default:                return '0;
    endcase
  endfunction

  // LOWEST PENDING FLAG
  // A plain search in code order, then index order, over every flag.
  logic                     lowest_found;
  logic [ FAULT_CODE_W-1:0] lowest_code;
  logic [FAULT_INDEX_W-1:0] lowest_index;

  always_comb begin
    lowest_found = 1'b0;
    lowest_code  = '0;
    lowest_index = '0;
    for (int unsigned code = 1; code <= FAULT_HANDOFF; code++) begin
      for (int unsigned u = 0; u < SAFE_UNITS; u++) begin
        if (!lowest_found && code == FAULT_OVERRUN && pkg_pending_q[u]) begin
          lowest_found = 1'b1;
          lowest_code  = FAULT_OVERRUN;
          lowest_index = FAULT_INDEX_W'(u);
        end
      end
      for (int unsigned k = 0; k < SAFE_RAIL_KINDS; k++) begin
        for (int unsigned r = 0; r < NUM_RAILS; r++) begin
          if (!lowest_found && code == rail_code(k) && rail_pending_q[r][k]) begin
            lowest_found = 1'b1;
            lowest_code  = rail_code(k);
            lowest_index = FAULT_INDEX_W'(r);
          end
        end
      end
      for (int unsigned k = 0; k < SAFE_CORE_KINDS; k++) begin
        for (int unsigned c = 0; c < NUM_CORES; c++) begin
          if (!lowest_found && code == core_code(k) && core_pending_q[c][k]) begin
            lowest_found = 1'b1;
            lowest_code  = core_code(k);
            lowest_index = FAULT_INDEX_W'(c);
          end
        end
      end
    end
  end

  logic                                          en_past_q;
  logic                                          found_past_q;
  logic [ FAULT_CODE_W-1:0]                      code_past_q;
  logic [FAULT_INDEX_W-1:0]                      index_past_q;
  logic                                          pick_valid_past_q;
  logic [ FAULT_CODE_W-1:0]                      pick_code_past_q;
  logic [FAULT_INDEX_W-1:0]                      pick_index_past_q;
  logic [    NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_pending_past_q;
  logic [    NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_pending_past_q;
  logic [   SAFE_UNITS-1:0]                      pkg_pending_past_q;
  logic [    NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_raise_past_q;
  logic [    NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_raise_past_q;
  logic [   SAFE_UNITS-1:0]                      pkg_raise_past_q;

  always_ff @(posedge clk) begin
    en_past_q           <= safe_en;
    found_past_q        <= lowest_found;
    code_past_q         <= lowest_code;
    index_past_q        <= lowest_index;
    pick_valid_past_q   <= pick_valid_q;
    pick_code_past_q    <= pick_code_q;
    pick_index_past_q   <= pick_index_q;
    core_pending_past_q <= core_pending_q;
    rail_pending_past_q <= rail_pending_q;
    pkg_pending_past_q  <= pkg_pending_q;
    core_raise_past_q   <= core_raise;
    rail_raise_past_q   <= rail_raise;
    pkg_raise_past_q    <= pkg_raise;
  end

  // PICK
  a_pick_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && en_past_q |-> pick_valid_q == found_past_q
          && (!found_past_q || (pick_code_q == code_past_q && pick_index_q == index_past_q)));

  a_pick_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && !en_past_q |-> pick_valid_q == pick_valid_past_q
          && (!pick_valid_q || (pick_code_q == pick_code_past_q && pick_index_q == pick_index_past_q)));

  // PENDING FLAGS
  // A flag clears only when it is taken, and a raise always leaves it set.
  logic                                       take_past;
  logic [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_expect;
  logic [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_expect;
  logic [SAFE_UNITS-1:0]                      pkg_expect;

  always_comb begin
    take_past = en_past_q && found_past_q;
    for (int unsigned u = 0; u < SAFE_UNITS; u++) begin
      pkg_expect[u] = pkg_raise_past_q[u] || (pkg_pending_past_q[u] && !(take_past
          && code_past_q == FAULT_OVERRUN && index_past_q == FAULT_INDEX_W'(u)));
    end
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      for (int unsigned k = 0; k < SAFE_RAIL_KINDS; k++) begin
        rail_expect[r][k] = rail_raise_past_q[r][k] || (rail_pending_past_q[r][k] && !(take_past
            && code_past_q == rail_code(k) && index_past_q == FAULT_INDEX_W'(r)));
      end
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned k = 0; k < SAFE_CORE_KINDS; k++) begin
        core_expect[c][k] = core_raise_past_q[c][k] || (core_pending_past_q[c][k] && !(take_past
            && code_past_q == core_code(k) && index_past_q == FAULT_INDEX_W'(c)));
      end
    end
  end

  a_pending_pkg :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> pkg_pending_q == pkg_expect);

  a_pending_rail :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> rail_pending_q == rail_expect);

  a_pending_core :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> core_pending_q == core_expect);

  // COVER POINTS
  c_pick_alert_stuck :
  cover property (@(posedge clk) disable iff (!rst_n) pick_valid_q && pick_code_q == FAULT_ALERT_STUCK);

  c_pick_handoff :
  cover property (@(posedge clk) disable iff (!rst_n) pick_valid_q && pick_code_q == FAULT_HANDOFF);

endmodule
