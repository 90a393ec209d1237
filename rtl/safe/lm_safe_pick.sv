// Pending log flags per fault code and index, and the picker that takes one per cycle.

module lm_safe_pick
  import lm_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          safe_en,
    input  logic [    NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_raise,
    input  logic [    NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_raise,
    input  logic [   SAFE_UNITS-1:0]                      pkg_raise,
    output logic                                          pick_valid_q,
    output logic [ FAULT_CODE_W-1:0]                      pick_code_q,
    output logic [FAULT_INDEX_W-1:0]                      pick_index_q
);

  // Group g of the picker holds fault code g + 1. The package group comes
  // first, then one group per rail record bit up to the regulator
  // acknowledge, one per core record bit and one per alert rail bit, so the
  // group order is the code order only while the codes follow this order.
  localparam int unsigned RAIL_GROUP = 1;
  localparam int unsigned RAIL_EARLY_KINDS = RAIL_FAULT_ALERT_STUCK;  // rail bits ahead of the cores
  localparam int unsigned CORE_GROUP = RAIL_GROUP + RAIL_EARLY_KINDS;
  localparam int unsigned ALERT_GROUP = CORE_GROUP + SAFE_CORE_KINDS;
  localparam int unsigned NUM_GROUPS = ALERT_GROUP + SAFE_RAIL_KINDS - RAIL_EARLY_KINDS;
  localparam int unsigned GROUP_IDX_W = $clog2(NUM_GROUPS);

  function automatic int unsigned rail_group(int unsigned kind);
    return (kind < RAIL_EARLY_KINDS) ? RAIL_GROUP + kind : ALERT_GROUP + kind - RAIL_EARLY_KINDS;
  endfunction

  if (FAULT_OVERRUN != 1 || FAULT_VR_TIMEOUT != FAULT_CODE_W'(RAIL_GROUP + 1)
      || FAULT_VR_ACK != FAULT_CODE_W'(RAIL_GROUP + 1 + RAIL_FAULT_VR_ACK)
      || FAULT_WAKE_BOUND != FAULT_CODE_W'(RAIL_GROUP + 1 + RAIL_FAULT_WAKE_BOUND)
      || FAULT_CLK_TIMEOUT != FAULT_CODE_W'(CORE_GROUP + 1)
      || FAULT_CLK_ACK != FAULT_CODE_W'(CORE_GROUP + 1 + CORE_FAULT_CLK_ACK)
      || FAULT_ALERT_STUCK != FAULT_CODE_W'(ALERT_GROUP + 1)
      || FAULT_HANDOFF != FAULT_CODE_W'(ALERT_GROUP + 1 + RAIL_FAULT_HANDOFF - RAIL_FAULT_ALERT_STUCK)
      || FAULT_CODE_W'(NUM_GROUPS) != FAULT_HANDOFF) begin : g_code_order
    $error("lm_safe_pick: fault codes do not follow the record bit order");
  end

  // PENDING FLAGS
  logic [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_pending_q;
  logic [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_pending_q;
  logic [SAFE_UNITS-1:0]                      pkg_pending_q;
  logic [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_taken;
  logic [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_taken;
  logic [SAFE_UNITS-1:0]                      pkg_taken;

  // A raise in the cycle its flag is taken keeps the flag set, so the fault
  // is logged once more.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_pending_q <= '0;
      rail_pending_q <= '0;
      pkg_pending_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        for (int unsigned k = 0; k < SAFE_CORE_KINDS; k++) begin
          if (core_raise[c][k] || core_taken[c][k]) begin
            core_pending_q[c][k] <= core_raise[c][k];
          end
        end
      end
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        for (int unsigned k = 0; k < SAFE_RAIL_KINDS; k++) begin
          if (rail_raise[r][k] || rail_taken[r][k]) begin
            rail_pending_q[r][k] <= rail_raise[r][k];
          end
        end
      end
      for (int unsigned u = 0; u < SAFE_UNITS; u++) begin
        if (pkg_raise[u] || pkg_taken[u]) begin
          pkg_pending_q[u] <= pkg_raise[u];
        end
      end
    end
  end

  // LOWEST INDEX PER CODE
  logic [SAFE_RAIL_KINDS-1:0][    NUM_RAILS-1:0] rail_column;
  logic [SAFE_CORE_KINDS-1:0][    NUM_CORES-1:0] core_column;
  logic [     NUM_GROUPS-1:0]                    group_found;
  logic [     NUM_GROUPS-1:0][FAULT_INDEX_W-1:0] group_index;

  always_comb begin
    for (int unsigned k = 0; k < SAFE_RAIL_KINDS; k++) begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        rail_column[k][r] = rail_pending_q[r][k];
      end
    end
    for (int unsigned k = 0; k < SAFE_CORE_KINDS; k++) begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        core_column[k][c] = core_pending_q[c][k];
      end
    end
  end

  lm_first_set #(
      .WIDTH  (SAFE_UNITS),
      .INDEX_W(FAULT_INDEX_W)
  ) u_pkg_first (
      .bits (pkg_pending_q),
      .found(group_found[0]),
      .index(group_index[0])
  );

  for (genvar k = 0; k < SAFE_RAIL_KINDS; k++) begin : g_rail_first
    lm_first_set #(
        .WIDTH  (NUM_RAILS),
        .INDEX_W(FAULT_INDEX_W)
    ) u_first (
        .bits (rail_column[k]),
        .found(group_found[rail_group(k)]),
        .index(group_index[rail_group(k)])
    );
  end

  for (genvar k = 0; k < SAFE_CORE_KINDS; k++) begin : g_core_first
    lm_first_set #(
        .WIDTH  (NUM_CORES),
        .INDEX_W(FAULT_INDEX_W)
    ) u_first (
        .bits (core_column[k]),
        .found(group_found[CORE_GROUP+k]),
        .index(group_index[CORE_GROUP+k])
    );
  end

  // LOWEST CODE
  logic                     pick_found;
  logic [  GROUP_IDX_W-1:0] pick_group;
  logic [FAULT_INDEX_W-1:0] pick_index;
  logic                     pick_take;

  lm_first_set #(
      .WIDTH  (NUM_GROUPS),
      .INDEX_W(GROUP_IDX_W)
  ) u_group_first (
      .bits (group_found),
      .found(pick_found),
      .index(pick_group)
  );

  assign pick_index = group_index[pick_group];
  assign pick_take  = safe_en && pick_found;

  // TAKEN FLAG
  always_comb begin
    for (int unsigned u = 0; u < SAFE_UNITS; u++) begin
      pkg_taken[u] = pick_take && pick_group == '0 && pick_index == FAULT_INDEX_W'(u);
    end
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      for (int unsigned k = 0; k < SAFE_RAIL_KINDS; k++) begin
        rail_taken[r][k] = pick_take && pick_group == GROUP_IDX_W'(rail_group(k)) &&
            pick_index == FAULT_INDEX_W'(r);
      end
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned k = 0; k < SAFE_CORE_KINDS; k++) begin
        core_taken[c][k] = pick_take && pick_group == GROUP_IDX_W'(CORE_GROUP + k)
            && pick_index == FAULT_INDEX_W'(c);
      end
    end
  end

  // PICK STAGE
  // The pick is registered before the log write, so the pending flags and
  // the log never share a combinational path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_code_q  <= '0;
      pick_index_q <= '0;
    end else if (safe_en) begin
      pick_valid_q <= pick_found;
      if (pick_found) begin
        pick_code_q  <= pick_group + 1'b1;
        pick_index_q <= pick_index;
      end
    end
  end

endmodule
