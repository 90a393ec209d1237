// Shadow registers of the V-F sequencer and table, adaptive guardband and di/dt scheduler.

module lm_regs_cfg_write_vf
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  logic                                            rst_n,
    input  logic                                            test_mode,
    input  logic                                            gate_reset,
    input  lm_regs_write_select_t                           word_clk,
    input  logic                  [          NUM_RAILS-1:0] rail_select,
    input  logic                  [NUM_RAILS*VF_POINTS-1:0] point_select,
    input  lm_vfseq_cfg_t                                   load_vfseq,
    input  lm_vf_table_t                                    load_table,
    input  lm_agb_cfg_t                                     load_agb,
    input  lm_didt_cfg_t                                    load_didt,
    output lm_vfseq_cfg_t                                   shadow_vfseq_q,
    output lm_vf_table_t                                    shadow_table_q,
    output lm_agb_cfg_t                                     shadow_agb_q,
    output lm_didt_cfg_t                                    shadow_didt_q
);

  localparam lm_regs_cfg_t RESET = cfg_reset_value();
  localparam lm_vf_table_t TABLE_RESET = table_reset_value();

  logic [          NUM_RAILS-1:0] vf_guard_clk;
  logic [NUM_RAILS*VF_POINTS-1:0] vf_point_clk;

  // V-F SEQUENCER
  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_vf_guard_gates (
      .clk       (word_clk.vf_guard),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (rail_select),
      .clk_gated (vf_guard_clk)
  );

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS * VF_POINTS)
  ) u_vf_point_gates (
      .clk       (word_clk.vf_table),
      .test_mode (test_mode),
      .gate_reset(gate_reset),
      .en        (point_select),
      .clk_gated (vf_point_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_vf_rail
    always_ff @(posedge vf_guard_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        shadow_vfseq_q.guardband[r] <= RESET.vfseq.guardband[r];
      end else begin
        shadow_vfseq_q.guardband[r] <= load_vfseq.guardband[r];
      end
    end

    for (genvar p = 0; p < VF_POINTS; p++) begin : g_point
      always_ff @(posedge vf_point_clk[r*VF_POINTS+p] or negedge rst_n) begin
        if (!rst_n) begin
          shadow_table_q.vf_ratio[r][p] <= TABLE_RESET.vf_ratio[r][p];
          shadow_table_q.vf_vcode[r][p] <= TABLE_RESET.vf_vcode[r][p];
        end else begin
          shadow_table_q.vf_ratio[r][p] <= load_table.vf_ratio[r][p];
          shadow_table_q.vf_vcode[r][p] <= load_table.vf_vcode[r][p];
        end
      end
    end
  end

  always_ff @(posedge word_clk.vf_vrange or negedge rst_n) begin
    if (!rst_n) begin
      shadow_vfseq_q.vmin       <= RESET.vfseq.vmin;
      shadow_vfseq_q.vmax       <= RESET.vfseq.vmax;
      shadow_vfseq_q.boot_vcode <= RESET.vfseq.boot_vcode;
    end else begin
      shadow_vfseq_q.vmin       <= load_vfseq.vmin;
      shadow_vfseq_q.vmax       <= load_vfseq.vmax;
      shadow_vfseq_q.boot_vcode <= load_vfseq.boot_vcode;
    end
  end

  always_ff @(posedge word_clk.vf_slew or negedge rst_n) begin
    if (!rst_n) begin
      shadow_vfseq_q.slew      <= RESET.vfseq.slew;
      shadow_vfseq_q.slew_step <= RESET.vfseq.slew_step;
    end else begin
      shadow_vfseq_q.slew      <= load_vfseq.slew;
      shadow_vfseq_q.slew_step <= load_vfseq.slew_step;
    end
  end

  always_ff @(posedge word_clk.vf_timeout or negedge rst_n) begin
    if (!rst_n) begin
      shadow_vfseq_q.vr_timeout  <= RESET.vfseq.vr_timeout;
      shadow_vfseq_q.clk_timeout <= RESET.vfseq.clk_timeout;
    end else begin
      shadow_vfseq_q.vr_timeout  <= load_vfseq.vr_timeout;
      shadow_vfseq_q.clk_timeout <= load_vfseq.clk_timeout;
    end
  end

  always_ff @(posedge word_clk.vf_vmean or negedge rst_n) begin
    if (!rst_n) begin
      shadow_vfseq_q.vmean_spacing <= RESET.vfseq.vmean_spacing;
      shadow_vfseq_q.vmean_log2    <= RESET.vfseq.vmean_log2;
    end else begin
      shadow_vfseq_q.vmean_spacing <= load_vfseq.vmean_spacing;
      shadow_vfseq_q.vmean_log2    <= load_vfseq.vmean_log2;
    end
  end

  always_ff @(posedge word_clk.vf_stagger or negedge rst_n) begin
    if (!rst_n) begin
      shadow_vfseq_q.incr_spacing <= RESET.vfseq.incr_spacing;
      shadow_vfseq_q.incr_step    <= RESET.vfseq.incr_step;
    end else begin
      shadow_vfseq_q.incr_spacing <= load_vfseq.incr_spacing;
      shadow_vfseq_q.incr_step    <= load_vfseq.incr_step;
    end
  end

  // ADAPTIVE GUARDBAND
  always_ff @(posedge word_clk.agb_window or negedge rst_n) begin
    if (!rst_n) begin
      shadow_agb_q.window <= RESET.agb.window;
      shadow_agb_q.step   <= RESET.agb.step;
      shadow_agb_q.hold   <= RESET.agb.hold;
    end else begin
      shadow_agb_q.window <= load_agb.window;
      shadow_agb_q.step   <= load_agb.step;
      shadow_agb_q.hold   <= load_agb.hold;
    end
  end

  always_ff @(posedge word_clk.agb_target or negedge rst_n) begin
    if (!rst_n) begin
      shadow_agb_q.low_target  <= RESET.agb.low_target;
      shadow_agb_q.high_target <= RESET.agb.high_target;
    end else begin
      shadow_agb_q.low_target  <= load_agb.low_target;
      shadow_agb_q.high_target <= load_agb.high_target;
    end
  end

  always_ff @(posedge word_clk.agb_burst or negedge rst_n) begin
    if (!rst_n) begin
      shadow_agb_q.quiet_gap <= RESET.agb.quiet_gap;
      shadow_agb_q.residency <= RESET.agb.residency;
    end else begin
      shadow_agb_q.quiet_gap <= load_agb.quiet_gap;
      shadow_agb_q.residency <= load_agb.residency;
    end
  end

  // DI/DT SCHEDULER
  always_ff @(posedge word_clk.didt_bucket or negedge rst_n) begin
    if (!rst_n) begin
      shadow_didt_q.capacity <= RESET.didt.capacity;
      shadow_didt_q.refill   <= RESET.didt.refill;
    end else begin
      shadow_didt_q.capacity <= load_didt.capacity;
      shadow_didt_q.refill   <= load_didt.refill;
    end
  end

  always_ff @(posedge word_clk.didt_cost or negedge rst_n) begin
    if (!rst_n) begin
      shadow_didt_q.cost <= RESET.didt.cost;
    end else begin
      shadow_didt_q.cost <= load_didt.cost;
    end
  end

  always_ff @(posedge word_clk.didt_bound or negedge rst_n) begin
    if (!rst_n) begin
      shadow_didt_q.wait_bound <= RESET.didt.wait_bound;
    end else begin
      shadow_didt_q.wait_bound <= load_didt.wait_bound;
    end
  end

endmodule
