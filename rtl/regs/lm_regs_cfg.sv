// Shadow and active configuration, COMMIT, LOCK and firmware commands.

module lm_regs_cfg
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            test_mode,
    input  logic                            gate_reload,
    input  lm_regs_req_t                    apb_regs_req_q,
    input  logic                            apb_regs_write_try,
    input  logic                            apb_regs_write_q,
    input  logic                            time_regs_tick_q,
    input  logic            [NUM_RAILS-1:0] vfseq_regs_adopt_q,
    output lm_regs_rsp_t                    cfg_apb_rsp,
    output lm_regs_cfg_t                    cfg_units_active_q,
    output lm_vfseq_table_t                 cfg_vfseq_table_q,
    output logic                            cfg_units_applied_q,
    output logic                            cfg_count_apply_done,
    output logic                            cfg_count_apply_reject,
    output lm_snsif_cmd_t                   cfg_snsif_cmd_q,
    output lm_therm_cmd_t                   cfg_therm_cmd_q,
    output lm_didt_cmd_t                    cfg_didt_cmd_q
);

  localparam lm_regs_cfg_t CFG_RESET = cfg_reset_value();
  localparam lm_vf_table_t TABLE_RESET = table_reset_value();
  localparam int unsigned COUNT_APPLY_W = 16;

  lm_addr_t                                  addr;
  lm_data_t                                  wdata;
  lm_regs_cfg_t                              shadow_q;
  lm_regs_cfg_t                              active_q;
  lm_vf_table_t                              shadow_table_q;
  lm_vf_table_t                              active_table_q;
  logic                                      active_en;
  logic                                      active_clk;
  logic                                      read_hit;
  logic                                      read_lockable;
  lm_data_t                                  read_data;
  logic                                      check_ok_q;
  lm_check_result_t                          check_result_q;
  logic                                      shadow_select_d;
  logic                                      shadow_select_q;
  logic                                      commit_select_d;
  logic                                      commit_select_q;
  lm_regs_write_select_t                     write_select_d;
  lm_regs_write_select_t                     write_select_q;
  logic                  [WRITE_INDEX_W-1:0] write_index_q;
  lm_regs_table_index_t                      write_table_index;
  logic                                      shadow_write;
  logic                  [ CHECK_STAGES-1:0] shadow_recent_q;
  logic                                      apply_defer;
  logic                                      apply_due;
  logic                                      commit_write;
  logic                                      lock_write;
  logic                                      apply_request;
  logic                                      apply_ok;
  logic                                      apply_reject;
  logic                                      pending_q;
  logic                  [    NUM_RAILS-1:0] table_write;
  logic                  [    NUM_RAILS-1:0] table_dirty_q;
  logic                  [    NUM_RAILS-1:0] table_pending_q;
  logic                  [    NUM_RAILS-1:0] table_pending_set;
  logic                  [    NUM_RAILS-1:0] table_adopt;
  logic                  [    NUM_RAILS-1:0] table_hold;
  logic                  [    NUM_RAILS-1:0] table_clk;
  logic                                      table_addr_hit;
  lm_regs_table_index_t                      table_addr_index;
  logic                                      lock_q;
  logic                                      applied_q;
  lm_check_result_t                          status_result_q;
  logic                  [COUNT_APPLY_W-1:0] apply_count_q;
  logic                  [    NUM_CORES-1:0] bad_clr_d;
  logic                  [    NUM_CORES-1:0] fault_clr_d;
  lm_snsif_cmd_t                             snsif_cmd_q;
  lm_therm_cmd_t                             therm_cmd_q;
  logic                                      didt_clr_write;
  lm_didt_cmd_t                              didt_cmd_d;
  lm_didt_cmd_t                              didt_cmd_q;

  assign addr  = apb_regs_req_q.addr;
  assign wdata = apb_regs_req_q.wdata;

  // WRITE DECODE
  // Writes are decoded in the first access cycle and take effect in the cycle
  // they complete, so the merge into the shadow set and the apply enable that
  // fans out to every active flop both start from flops and not from the APB
  // address.
  lm_regs_cfg_decode u_decode (
      .cfg_decode_addr  (addr),
      .cfg_decode_lock  (lock_q),
      .cfg_decode_select(write_select_d)
  );

  assign shadow_select_d = !addr[15] && !addr[14] && read_hit;
  assign commit_select_d = (addr == ADDR_COMMIT) && wdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_select_q  <= '0;
      write_index_q   <= '0;
      shadow_select_q <= 1'b0;
      commit_select_q <= 1'b0;
    end else if (apb_regs_write_try) begin
      write_select_q  <= write_select_d;
      write_index_q   <= addr[WRITE_INDEX_W+1:2];
      shadow_select_q <= shadow_select_d;
      commit_select_q <= commit_select_d;
    end
  end

  assign write_table_index = write_index_q;
  assign shadow_write      = apb_regs_write_q && shadow_select_q;
  assign commit_write      = apb_regs_write_q && commit_select_q;

  // SHADOW REGISTERS
  lm_regs_cfg_write u_write (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_mode         (test_mode),
      .cfg_write_reload  (gate_reload),
      .cfg_write_en      (apb_regs_write_q),
      .cfg_write_select  (write_select_q),
      .cfg_write_index   (write_index_q),
      .cfg_write_data    (wdata),
      .cfg_write_shadow_q(shadow_q),
      .cfg_write_table_q (shadow_table_q)
  );

  // SHADOW WRITE HISTORY
  // Bit k is a shadow write that completed k + 1 cycles ago. Reset counts as
  // a write, so the check pipeline refills before the first apply.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_recent_q <= '1;
    end else if (shadow_write || |shadow_recent_q) begin
      shadow_recent_q <= {shadow_recent_q[CHECK_STAGES-2:0], shadow_write};
    end
  end

  // LEGALITY CHECK
  // The check runs on the shadow flops, one stage a cycle behind each write.
  // Its result is therefore that of a shadow set left unwritten for the
  // whole check, and an apply inside that window is deferred.
  lm_regs_check u_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_mode         (test_mode),
      .cfg_check_advance (shadow_recent_q),
      .cfg_check_view    (shadow_q),
      .cfg_check_table   (shadow_table_q),
      .check_cfg_ok_q    (check_ok_q),
      .check_cfg_result_q(check_result_q)
  );

  // APPLY
  assign apply_defer   = shadow_write || |shadow_recent_q;
  assign apply_due     = time_regs_tick_q && (pending_q || commit_write);
  assign apply_request = apply_due && !apply_defer;
  assign apply_ok      = apply_request && check_ok_q;
  assign apply_reject  = apply_request && !check_ok_q;

  // The active set has one clock gate, and in the cycle after reset it takes
  // the shadow set, which then holds the reset values.
  assign active_en     = apply_ok || gate_reload;

  lm_clk_gate u_active_gate (
      .clk      (clk),
      .en       (active_en),
      .test_mode(test_mode),
      .clk_gated(active_clk)
  );

  always_ff @(posedge active_clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= CFG_RESET;
    end else begin
      active_q <= shadow_q;
    end
  end

  // V-F TABLE ADOPTION
  // An apply makes a rail with a written table pending instead of copying
  // it. The shadow words of a pending rail are then frozen, and the rail's
  // sequencer moves them into the active copy when it adopts.
  lm_clk_gate_bank #(
      .NUM_GATES(NUM_RAILS)
  ) u_table_gates (
      .clk       (clk),
      .test_mode (test_mode),
      .gate_reset(gate_reload),
      .en        (table_adopt),
      .clk_gated (table_clk)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_table_rail
    assign table_write[r] = shadow_write && write_select_q.vf_table
                         && (int'(write_table_index.rail) == r);
    assign table_pending_set[r] = apply_ok && table_dirty_q[r];
    assign table_adopt[r] = vfseq_regs_adopt_q[r] && table_pending_q[r];
    assign table_hold[r] = table_pending_q[r] || table_pending_set[r];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_dirty_q[r] <= 1'b0;
      end else if (table_write[r]) begin
        table_dirty_q[r] <= 1'b1;
      end else if (table_pending_set[r]) begin
        table_dirty_q[r] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_pending_q[r] <= 1'b0;
      end else if (table_pending_set[r]) begin
        table_pending_q[r] <= 1'b1;
      end else if (table_adopt[r]) begin
        table_pending_q[r] <= 1'b0;
      end
    end

    always_ff @(posedge table_clk[r] or negedge rst_n) begin
      if (!rst_n) begin
        active_table_q.vf_ratio[r] <= TABLE_RESET.vf_ratio[r];
        active_table_q.vf_vcode[r] <= TABLE_RESET.vf_vcode[r];
      end else begin
        active_table_q.vf_ratio[r] <= shadow_table_q.vf_ratio[r];
        active_table_q.vf_vcode[r] <= shadow_table_q.vf_vcode[r];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      applied_q <= 1'b0;
    end else begin
      pending_q <= (pending_q || commit_write) && !apply_request;
      applied_q <= apply_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_result_q <= '{check: CHECK_NONE, index: '0};
      apply_count_q   <= '0;
    end else if (apply_request) begin
      status_result_q <= apply_ok ? '{check: CHECK_NONE, index: '0} : check_result_q;
      apply_count_q   <= apply_count_q + COUNT_APPLY_W'(apply_ok);
    end
  end

  // LOCK
  assign lock_write = apb_regs_write_q && (addr == ADDR_LOCK) && wdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
    end else if (lock_write) begin
      lock_q <= 1'b1;
    end
  end

  // COMMANDS
  always_comb begin
    bad_clr_d   = '0;
    fault_clr_d = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (apb_regs_write_q && addr == ADDR_SNS_BAD_CLR + ADDR_W'(4 * (c / 32))) begin
        bad_clr_d[c] = wdata[c%32];
      end
      if (apb_regs_write_q && addr == ADDR_THERM_FAULT_CLR + ADDR_W'(4 * (c / 32))) begin
        fault_clr_d[c] = wdata[c%32];
      end
    end
  end

  assign didt_clr_write = apb_regs_write_q && addr == ADDR_DIDT_CLR;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      didt_cmd_d.violation_clr[r] = didt_clr_write && wdata[r];
      didt_cmd_d.worst_clr[r]     = didt_clr_write && wdata[8+r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snsif_cmd_q <= '0;
      therm_cmd_q <= '0;
      didt_cmd_q  <= '0;
    end else begin
      snsif_cmd_q.bad_clr   <= bad_clr_d;
      therm_cmd_q.fault_clr <= fault_clr_d;
      didt_cmd_q            <= didt_cmd_d;
    end
  end

  // READ AND DECODE
  // Bit 14 of the address selects the active copy, which is read only.
  lm_regs_cfg_read u_read (
      .cfg_read_addr        (addr),
      .cfg_read_shadow      (shadow_q),
      .cfg_read_active      (active_q),
      .cfg_read_shadow_table(shadow_table_q),
      .cfg_read_active_table(active_table_q),
      .cfg_read_hit         (read_hit),
      .cfg_read_lockable    (read_lockable),
      .cfg_read_data        (read_data)
  );

  // A table write to a rail that is pending, or becomes pending at this
  // tick, is refused like a locked one.
  assign table_addr_hit   = addr[15:10] == ADDR_VF_TABLE[15:10];
  assign table_addr_index = addr[WRITE_INDEX_W+1:2];

  always_comb begin
    cfg_apb_rsp = '{hit: 1'b0, writable: 1'b0, rdata: '0};
    if (!addr[15] && read_hit) begin
      cfg_apb_rsp.hit      = 1'b1;
      cfg_apb_rsp.writable = !addr[14] && !(read_lockable && lock_q);
      cfg_apb_rsp.rdata    = read_data;
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (table_addr_hit && (32'(table_addr_index.rail) == r) && table_hold[r]) begin
          cfg_apb_rsp.writable = 1'b0;
        end
      end
    end
    case (addr)
      ADDR_COMMIT: begin
        cfg_apb_rsp.hit      = 1'b1;
        cfg_apb_rsp.writable = 1'b1;
        cfg_apb_rsp.rdata    = {31'd0, pending_q};
      end
      ADDR_APPLY_STATUS: begin
        cfg_apb_rsp.hit   = 1'b1;
        cfg_apb_rsp.rdata = {apply_count_q, status_result_q.index, status_result_q.check};
      end
      ADDR_LOCK: begin
        cfg_apb_rsp.hit      = 1'b1;
        cfg_apb_rsp.writable = !lock_q;
        cfg_apb_rsp.rdata    = {31'd0, lock_q};
      end
      ADDR_DIDT_CLR: begin
        cfg_apb_rsp.hit      = 1'b1;
        cfg_apb_rsp.writable = 1'b1;
      end
      default: begin
        for (int unsigned w = 0; w < BITMAP_WORDS; w++) begin
          if (addr == ADDR_SNS_BAD_CLR + ADDR_W'(4 * w)
              || addr == ADDR_THERM_FAULT_CLR + ADDR_W'(4 * w)) begin
            cfg_apb_rsp.hit      = 1'b1;
            cfg_apb_rsp.writable = 1'b1;
          end
        end
      end
    endcase
  end

  // OUTPUTS
  assign cfg_units_active_q        = active_q;
  assign cfg_vfseq_table_q.active  = active_table_q;
  assign cfg_vfseq_table_q.shadow  = shadow_table_q;
  assign cfg_vfseq_table_q.pending = table_pending_q;
  assign cfg_units_applied_q       = applied_q;
  assign cfg_count_apply_done      = apply_ok;
  assign cfg_count_apply_reject    = apply_reject;
  assign cfg_snsif_cmd_q           = snsif_cmd_q;
  assign cfg_therm_cmd_q           = therm_cmd_q;
  assign cfg_didt_cmd_q            = didt_cmd_q;

endmodule
