// Shadow configuration registers, each register word on its own gated clock.

module lm_regs_cfg_write
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      test_mode,
    input  logic                                      cfg_write_reload,
    input  logic                                      cfg_write_en,
    input  lm_regs_write_select_t                     cfg_write_select,
    input  logic                  [WRITE_INDEX_W-1:0] cfg_write_index,
    input  lm_data_t                                  cfg_write_data,
    output lm_regs_cfg_t                              cfg_write_shadow_q,
    output lm_vf_table_t                              cfg_write_table_q
);

  localparam lm_regs_cfg_t RESET = cfg_reset_value();
  localparam lm_vf_table_t TABLE_RESET = table_reset_value();

  lm_regs_write_select_t       word_en;
  lm_regs_write_select_t       word_clk;
  lm_data_t                    data_zero;
  lm_data_t                    data_one;
  lm_regs_cfg_t                load;
  lm_regs_cfg_t                shadow_q;
  lm_ctrl_cfg_t                shadow_ctrl_q;
  lm_safe_cfg_t                shadow_safe_q;
  lm_valert_cfg_t              shadow_valert_q;
  lm_vf_table_t                table_zero;
  lm_vf_table_t                table_one;
  lm_vf_table_t                load_table;
  lm_vf_table_t                shadow_table_q;
  logic                  [2:0] rail_index;
  lm_regs_table_index_t        table_index;
  logic                  [3:0] event_index;
  logic                  [5:0] entry_index;
  logic                        word_index;

  // WORD VALUES
  // The gates are open during reset and in the first cycle after it, and a
  // word then loads its own reset value, so the gated flops are reset on a
  // clock edge even by a reset that has no falling edge in simulation.
  assign data_zero   = cfg_write_reload ? '0 : cfg_write_data;
  assign data_one    = cfg_write_reload ? '1 : cfg_write_data;
  assign load        = (cfg_word_layout(data_zero) & ~RESET) | (cfg_word_layout(data_one) & RESET);
  assign table_zero  = table_word_layout(data_zero[TABLE_WORD_W-1:0]);
  assign table_one   = table_word_layout(data_one[TABLE_WORD_W-1:0]);
  assign load_table  = (table_zero & ~TABLE_RESET) | (table_one & TABLE_RESET);

  // ELEMENT INDEX
  assign word_index  = cfg_write_index[0];
  assign rail_index  = cfg_write_index[2:0];
  assign event_index = cfg_write_index[3:0];
  assign entry_index = cfg_write_index[5:0];
  assign table_index = cfg_write_index;

  // CLOCK GATES
  // One gate per register or register array. An array gate opens for a write
  // anywhere in the array, and a second gate per element below it opens for
  // the element addressed.
  assign word_en     = cfg_write_en ? cfg_write_select : '0;

  lm_clk_gate_bank #(
      .NUM_GATES($bits(lm_regs_write_select_t))
  ) u_word_gates (
      .clk       (clk),
      .test_mode (test_mode),
      .gate_reset(cfg_write_reload),
      .en        (word_en),
      .clk_gated (word_clk)
  );

  // ELEMENT SELECTS
  logic [       BITMAP_WORDS-1:0] off_select;
  logic [          NUM_RAILS-1:0] rail_select;
  logic [         NUM_EVENTS-1:0] event_select;
  logic [       LEAK_ENTRIES-1:0] leak_select;
  logic [          NUM_CORES-1:0] core_select;
  logic [NUM_RAILS*VF_POINTS-1:0] point_select;

  always_comb begin
    for (int unsigned w = 0; w < BITMAP_WORDS; w++) begin
      off_select[w] = 32'(word_index) == w;
    end
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rail_select[r] = 32'(rail_index) == r;
      for (int unsigned p = 0; p < VF_POINTS; p++) begin
        point_select[r*VF_POINTS+p] = 32'(table_index.rail) == r && 32'(table_index.point) == p;
      end
    end
    for (int unsigned e = 0; e < NUM_EVENTS; e++) begin
      event_select[e] = 32'(event_index) == e;
    end
    for (int unsigned i = 0; i < LEAK_ENTRIES; i++) begin
      leak_select[i] = 32'(entry_index) == i;
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_select[c] = 32'(entry_index) == c;
    end
  end

  // GLOBAL CONTROL
  always_ff @(posedge word_clk.ctrl or negedge rst_n) begin
    if (!rst_n) begin
      shadow_ctrl_q.en_block  <= RESET.ctrl.en_block;
      shadow_ctrl_q.en_droop  <= RESET.ctrl.en_droop;
      shadow_ctrl_q.en_therm  <= RESET.ctrl.en_therm;
      shadow_ctrl_q.en_pmeter <= RESET.ctrl.en_pmeter;
      shadow_ctrl_q.en_cal    <= RESET.ctrl.en_cal;
      shadow_ctrl_q.en_limit  <= RESET.ctrl.en_limit;
      shadow_ctrl_q.en_alloc  <= RESET.ctrl.en_alloc;
      shadow_ctrl_q.en_vfseq  <= RESET.ctrl.en_vfseq;
      shadow_ctrl_q.en_agb    <= RESET.ctrl.en_agb;
      shadow_ctrl_q.en_didt   <= RESET.ctrl.en_didt;
      shadow_ctrl_q.en_safe   <= RESET.ctrl.en_safe;
    end else begin
      shadow_ctrl_q.en_block  <= load.ctrl.en_block;
      shadow_ctrl_q.en_droop  <= load.ctrl.en_droop;
      shadow_ctrl_q.en_therm  <= load.ctrl.en_therm;
      shadow_ctrl_q.en_pmeter <= load.ctrl.en_pmeter;
      shadow_ctrl_q.en_cal    <= load.ctrl.en_cal;
      shadow_ctrl_q.en_limit  <= load.ctrl.en_limit;
      shadow_ctrl_q.en_alloc  <= load.ctrl.en_alloc;
      shadow_ctrl_q.en_vfseq  <= load.ctrl.en_vfseq;
      shadow_ctrl_q.en_agb    <= load.ctrl.en_agb;
      shadow_ctrl_q.en_didt   <= load.ctrl.en_didt;
      shadow_ctrl_q.en_safe   <= load.ctrl.en_safe;
    end
  end

  always_ff @(posedge word_clk.interval or negedge rst_n) begin
    if (!rst_n) begin
      shadow_ctrl_q.interval_cycles <= RESET.ctrl.interval_cycles;
    end else begin
      shadow_ctrl_q.interval_cycles <= load.ctrl.interval_cycles;
    end
  end

  // SENSING
  lm_regs_cfg_write_sense u_sense (
      .rst_n         (rst_n),
      .test_mode     (test_mode),
      .gate_reset    (cfg_write_reload),
      .word_clk      (word_clk),
      .off_select    (off_select),
      .rail_select   (rail_select),
      .load_snsif    (load.snsif),
      .load_droop    (load.droop),
      .load_therm    (load.therm),
      .shadow_snsif_q(shadow_q.snsif),
      .shadow_droop_q(shadow_q.droop),
      .shadow_therm_q(shadow_q.therm)
  );

  // POWER AND ALLOCATION
  lm_regs_cfg_write_power u_power (
      .rst_n          (rst_n),
      .test_mode      (test_mode),
      .gate_reset     (cfg_write_reload),
      .word_clk       (word_clk),
      .event_select   (event_select),
      .leak_select    (leak_select),
      .rail_select    (rail_select),
      .core_select    (core_select),
      .load_pmeter    (load.pmeter),
      .load_limit     (load.limit),
      .load_alloc     (load.alloc),
      .shadow_pmeter_q(shadow_q.pmeter),
      .shadow_limit_q (shadow_q.limit),
      .shadow_alloc_q (shadow_q.alloc)
  );

  // V-F, GUARDBAND AND DI/DT
  lm_regs_cfg_write_vf u_vf (
      .rst_n         (rst_n),
      .test_mode     (test_mode),
      .gate_reset    (cfg_write_reload),
      .word_clk      (word_clk),
      .rail_select   (rail_select),
      .point_select  (point_select),
      .load_vfseq    (load.vfseq),
      .load_table    (load_table),
      .load_agb      (load.agb),
      .load_didt     (load.didt),
      .shadow_vfseq_q(shadow_q.vfseq),
      .shadow_table_q(shadow_table_q),
      .shadow_agb_q  (shadow_q.agb),
      .shadow_didt_q (shadow_q.didt)
  );

  // SUPERVISION
  always_ff @(posedge word_clk.safe or negedge rst_n) begin
    if (!rst_n) begin
      shadow_safe_q <= RESET.safe;
    end else begin
      shadow_safe_q <= load.safe;
    end
  end

  // REGULATOR ALERT
  always_ff @(posedge word_clk.alert_enable or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valert_q.enable <= RESET.valert.enable;
    end else begin
      shadow_valert_q.enable <= load.valert.enable;
    end
  end

  always_ff @(posedge word_clk.alert_response or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valert_q.filter <= RESET.valert.filter;
      shadow_valert_q.level  <= RESET.valert.level;
      shadow_valert_q.step   <= RESET.valert.step;
    end else begin
      shadow_valert_q.filter <= load.valert.filter;
      shadow_valert_q.level  <= load.valert.level;
      shadow_valert_q.step   <= load.valert.step;
    end
  end

  always_ff @(posedge word_clk.alert_hold or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valert_q.hold <= RESET.valert.hold;
    end else begin
      shadow_valert_q.hold <= load.valert.hold;
    end
  end

  always_ff @(posedge word_clk.alert_timeout or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valert_q.stuck_timeout   <= RESET.valert.stuck_timeout;
      shadow_valert_q.handoff_timeout <= RESET.valert.handoff_timeout;
    end else begin
      shadow_valert_q.stuck_timeout   <= load.valert.stuck_timeout;
      shadow_valert_q.handoff_timeout <= load.valert.handoff_timeout;
    end
  end

  assign shadow_q.ctrl = shadow_ctrl_q;
  assign shadow_q.safe = shadow_safe_q;
  assign shadow_q.valert = shadow_valert_q;

  assign cfg_write_shadow_q = shadow_q;
  assign cfg_write_table_q = shadow_table_q;

endmodule
