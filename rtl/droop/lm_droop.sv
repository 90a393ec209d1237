// Fast droop response with per-core state, rail state, event counters and output stage.

module lm_droop
  import lm_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  lm_ctrl_cfg_t                                   regs_units_ctrl_q,
    input  lm_droop_cfg_t                                  regs_droop_cfg_q,
    input  logic           [NUM_CORES-1:0][NUM_LEVELS-1:0] snsif_droop_set_s1,
    input  logic           [NUM_CORES-1:0][NUM_LEVELS-1:0] snsif_droop_hold_s1,
    input  logic           [NUM_RAILS-1:0][NUM_LEVELS-1:0] snsif_droop_rail_set_s1,
    input  logic           [NUM_RAILS-1:0][NUM_LEVELS-1:0] snsif_droop_rail_hold_s1,
    input  logic                                           snsif_droop_ready_q,
    input  logic                                           vfseq_droop_ready_q,
    input  logic           [NUM_CORES-1:0][THROTTLE_W-1:0] therm_droop_level_q,
    input  logic           [NUM_CORES-1:0][THROTTLE_W-1:0] safe_droop_level_q,
    input  logic           [NUM_RAILS-1:0][THROTTLE_W-1:0] valert_droop_level_q,
    output logic           [NUM_CORES-1:0]                 lm_core_stretch,
    output logic           [NUM_CORES-1:0][THROTTLE_W-1:0] lm_core_throttle,
    output logic           [NUM_RAILS-1:0]                 droop_units_rail_droop_q,
    output logic           [NUM_RAILS-1:0]                 droop_agb_mitig_q,
    output logic           [NUM_RAILS-1:0]                 droop_agb_stretch_q,
    output lm_droop_stat_t                                 droop_regs_stat_q
);

  logic droop_en;

  assign droop_en = regs_units_ctrl_q.en_block && regs_units_ctrl_q.en_droop;

  // RESET PROTECTION
  logic protect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      protect_q <= 1'b1;
    end else if (vfseq_droop_ready_q && snsif_droop_ready_q) begin
      protect_q <= 1'b0;
    end
  end

  // ENABLE HISTORY
  logic droop_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      droop_en_q <= 1'b0;
    end else begin
      droop_en_q <= droop_en;
    end
  end

  // CORES
  logic [NUM_CORES-1:0][NUM_LEVELS-1:0] level_d;
  logic [NUM_CORES-1:0]                 stretch_d;
  logic [NUM_CORES-1:0]                 stretch_q;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    localparam int unsigned RAIL = c / CORES_PER_RAIL;

    lm_droop_core u_core (
        .clk          (clk),
        .rst_n        (rst_n),
        .droop_en     (droop_en),
        .protect_q    (protect_q),
        .droop_en_q   (droop_en_q),
        .cfg          (regs_droop_cfg_q),
        .set_s1       (snsif_droop_set_s1[c]),
        .hold_s1      (snsif_droop_hold_s1[c]),
        .rail_set_s1  (snsif_droop_rail_set_s1[RAIL]),
        .rail_hold_s1 (snsif_droop_rail_hold_s1[RAIL]),
        .therm_level_q(therm_droop_level_q[c]),
        .safe_level_q (safe_droop_level_q[c]),
        .alert_level_q(valert_droop_level_q[RAIL]),
        .level_d      (level_d[c]),
        .stretch_d    (stretch_d[c]),
        .stretch_q    (stretch_q[c]),
        .stretch_s2   (lm_core_stretch[c]),
        .throttle_s3  (lm_core_throttle[c])
    );
  end

  // RAIL STATE
  logic [NUM_RAILS-1:0][NUM_LEVELS-1:0] rail_level_q;
  logic [NUM_RAILS-1:0][NUM_LEVELS-1:0] rail_level_d;
  logic [NUM_RAILS-1:0][NUM_LEVELS-1:0] any_level_d;
  logic [NUM_RAILS-1:0][NUM_LEVELS-1:0] any_level_q;
  logic [NUM_RAILS-1:0][NUM_LEVELS-1:0] any_level_prev_q;
  logic [NUM_RAILS-1:0]                 rail_stretch_d;
  logic [NUM_RAILS-1:0]                 rail_start_d;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rail_level_d[r] = {NUM_LEVELS{droop_en}} & (snsif_droop_rail_set_s1[r]
          | (rail_level_q[r] & snsif_droop_rail_hold_s1[r]));
      any_level_d[r] = '0;
      rail_stretch_d[r] = 1'b0;
      rail_start_d[r] = 1'b0;
      for (int unsigned i = 0; i < CORES_PER_RAIL; i++) begin
        any_level_d[r] = any_level_d[r] | level_d[r*CORES_PER_RAIL+i];
        rail_stretch_d[r] = rail_stretch_d[r] || stretch_d[r*CORES_PER_RAIL+i];
        rail_start_d[r]   = rail_start_d[r]
            || (stretch_d[r*CORES_PER_RAIL+i] && !stretch_q[r*CORES_PER_RAIL+i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rail_level_q             <= '0;
      any_level_q              <= '0;
      any_level_prev_q         <= '0;
      droop_units_rail_droop_q <= '0;
      droop_agb_stretch_q      <= '0;
      droop_agb_mitig_q        <= '0;
    end else begin
      rail_level_q     <= rail_level_d;
      any_level_q      <= any_level_d;
      any_level_prev_q <= any_level_q;
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        droop_units_rail_droop_q[r] <= rail_level_d[r] != '0;
      end
      droop_agb_stretch_q <= rail_stretch_d;
      droop_agb_mitig_q   <= rail_start_d;
    end
  end

  // EVENT COUNTERS
  logic [NUM_RAILS-1:0][COUNT_W-1:0] l1_events_q;
  logic [NUM_RAILS-1:0][COUNT_W-1:0] l2_events_q;
  logic [NUM_RAILS-1:0][COUNT_W-1:0] stretch_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_events_q      <= '0;
      l2_events_q      <= '0;
      stretch_cycles_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (any_level_q[r][0] && !any_level_prev_q[r][0]) begin
          l1_events_q[r] <= l1_events_q[r] + 1'b1;
        end
        if (any_level_q[r][1] && !any_level_prev_q[r][1]) begin
          l2_events_q[r] <= l2_events_q[r] + 1'b1;
        end
        if (droop_agb_stretch_q[r]) begin
          stretch_cycles_q[r] <= stretch_cycles_q[r] + 1'b1;
        end
      end
    end
  end

  // STATUS
  assign droop_regs_stat_q.l1_events      = l1_events_q;
  assign droop_regs_stat_q.l2_events      = l2_events_q;
  assign droop_regs_stat_q.stretch_cycles = stretch_cycles_q;
  assign droop_regs_stat_q.rail_droop     = droop_units_rail_droop_q;

endmodule
