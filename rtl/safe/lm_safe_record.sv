// Sticky fault records of the supervisor and the fail-safe flags derived from them.

module lm_safe_record
  import lm_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       safe_en,
    input  logic [THROTTLE_W-1:0]                      failsafe_throttle,
    input  logic [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_cause,
    input  logic [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_cause,
    input  logic [SAFE_UNITS-1:0]                      pkg_cause,
    input  logic [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_clr,
    input  logic [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_clr,
    input  logic [SAFE_UNITS-1:0]                      pkg_clr,
    output logic [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_raise,
    output logic [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_raise,
    output logic [SAFE_UNITS-1:0]                      pkg_raise,
    output logic [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_fault_q,
    output logic [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_fault_q,
    output logic [SAFE_UNITS-1:0]                      pkg_fault_q,
    output logic                                       raise_q,
    output logic [ NUM_CORES-1:0]                      core_failsafe_q,
    output logic [ NUM_RAILS-1:0]                      rail_failsafe_q,
    output logic                                       pkg_failsafe_q,
    output logic [ NUM_CORES-1:0][     THROTTLE_W-1:0] core_level_q
);

  // RAISE
  // A cause raises its bit only while the bit is low. A clear in the same
  // cycle as a raise therefore meets a low bit and the raise wins.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_raise[c] = safe_en ? core_cause[c] & ~core_fault_q[c] : '0;
    end
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rail_raise[r] = safe_en ? rail_cause[r] & ~rail_fault_q[r] : '0;
    end
    pkg_raise = safe_en ? pkg_cause & ~pkg_fault_q : '0;
  end

  // RECORDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_fault_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        for (int unsigned k = 0; k < SAFE_CORE_KINDS; k++) begin
          if (core_raise[c][k] || core_clr[c][k]) begin
            core_fault_q[c][k] <= core_raise[c][k];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rail_fault_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        for (int unsigned k = 0; k < SAFE_RAIL_KINDS; k++) begin
          if (rail_raise[r][k] || rail_clr[r][k]) begin
            rail_fault_q[r][k] <= rail_raise[r][k];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkg_fault_q <= '0;
    end else begin
      for (int unsigned u = 0; u < SAFE_UNITS; u++) begin
        if (pkg_raise[u] || pkg_clr[u]) begin
          pkg_fault_q[u] <= pkg_raise[u];
        end
      end
    end
  end

  // RAISE PULSE
  logic raise_any;

  assign raise_any = (core_raise != '0) || (rail_raise != '0) || (pkg_raise != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raise_q <= 1'b0;
    end else begin
      raise_q <= raise_any;
    end
  end

  // FAIL-SAFE DERIVATION
  // The flags take the records together with the raises of the cycle. A
  // clear of a bit whose cause stays high leaves the record low for one
  // cycle, and its raise in that cycle keeps the force from dropping.
  logic [ NUM_CORES-1:0][SAFE_CORE_KINDS-1:0] core_held;
  logic [ NUM_RAILS-1:0][SAFE_RAIL_KINDS-1:0] rail_held;
  logic [SAFE_UNITS-1:0]                      pkg_held;
  logic                                       pkg_hold;
  logic [ NUM_RAILS-1:0]                      rail_hold;
  logic [ NUM_CORES-1:0]                      core_hold;

  always_comb begin
    core_held = core_fault_q | core_raise;
    rail_held = rail_fault_q | rail_raise;
    pkg_held  = pkg_fault_q | pkg_raise;
    pkg_hold  = pkg_held != '0;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rail_hold[r] = rail_held[r][RAIL_FAULT_VR_TIMEOUT] || rail_held[r][RAIL_FAULT_WAKE_BOUND]
          || rail_held[r][RAIL_FAULT_ALERT_STUCK] || rail_held[r][RAIL_FAULT_HANDOFF] || pkg_hold;
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_hold[c] = core_held[c][CORE_FAULT_CLK_TIMEOUT] || core_held[c][CORE_FAULT_THERM]
          || rail_hold[rail_of_core(c)];
    end
  end

  // OUTPUT FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkg_failsafe_q  <= 1'b0;
      rail_failsafe_q <= '0;
      core_failsafe_q <= '0;
      core_level_q    <= '0;
    end else begin
      pkg_failsafe_q  <= safe_en && pkg_hold;
      rail_failsafe_q <= safe_en ? rail_hold : '0;
      core_failsafe_q <= safe_en ? core_hold : '0;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        core_level_q[c] <= (safe_en && core_hold[c]) ? failsafe_throttle : '0;
      end
    end
  end

endmodule
