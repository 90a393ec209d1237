// Energy accumulators, throttle residency, overrun capture and interrupts.

module lm_regs_count
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                test_mode,
    input  logic                                                gate_reload,
    input  lm_addr_t                                            apb_regs_addr_q,
    input  logic          [        NUM_IRQ-1:0]                 apb_regs_wdata_q,
    input  logic                                                apb_regs_read_try,
    input  logic                                                apb_regs_write_q,
    input  logic                                                time_regs_tick_q,
    input  logic          [        CYCLE_W-1:0]                 time_regs_cycle_q,
    input  logic                                                cfg_count_apply_done,
    input  logic                                                cfg_count_apply_reject,
    input  logic          [      NUM_CORES-1:0][THROTTLE_W-1:0] droop_regs_throttle_s3,
    input  logic          [NUM_TIMED_UNITS-1:0]                 units_regs_busy_q,
    input  logic          [      NUM_CORES-1:0]                 snsif_regs_bad_q,
    input  logic          [      NUM_RAILS-1:0]                 snsif_regs_blind_q,
    input  logic          [      NUM_CORES-1:0]                 therm_regs_warn_q,
    input  logic          [      NUM_CORES-1:0]                 therm_regs_high_q,
    input  logic          [      NUM_CORES-1:0]                 therm_regs_crit_q,
    input  logic          [      NUM_CORES-1:0]                 therm_regs_fault_q,
    input  logic          [      NUM_RAILS-1:0][   POWER_W-1:0] pmeter_regs_rail_power_q,
    input  logic          [        POWER_W-1:0]                 pmeter_regs_pkg_power_q,
    input  logic          [      NUM_RAILS-1:0]                 pmeter_regs_tel_stale_q,
    input  logic          [      NUM_RAILS-1:0]                 didt_regs_violation_q,
    input  logic                                                alloc_regs_infeasible_q,
    input  lm_vfseq_evt_t                                       vfseq_regs_evt_q,
    input  logic                                                safe_regs_raise_q,
    input  logic          [    LOG_COUNT_W-1:0]                 safe_regs_log_count_q,
    input  logic                                                safe_regs_log_drop_q,
    input  logic          [      NUM_CORES-1:0]                 safe_regs_failsafe_q,
    input  logic          [      NUM_RAILS-1:0]                 valert_regs_trip_q,
    output lm_regs_rsp_t                                        count_apb_rsp,
    output logic                                                lm_irq
);

  localparam int unsigned NUM_ACC = NUM_RAILS + 1;  // rails, then the package
  localparam int unsigned HALF_W = ENERGY_W / 2;

  lm_addr_t                                    addr;
  logic     [        NUM_IRQ-1:0]              wdata;
  logic                                        write_here;
  logic                                        aligned;
  logic     [                2:0]              rail_index;
  logic     [                5:0]              core_index;

  logic                                        add_stage_q;
  logic                                        commit_stage_q;
  logic     [        NUM_ACC-1:0][POWER_W-1:0] energy_in;
  logic     [        NUM_ACC-1:0][ HALF_W-1:0] energy_lo_q;
  logic     [        NUM_ACC-1:0][ HALF_W-1:0] energy_hi_q;
  logic     [        NUM_ACC-1:0][ HALF_W-1:0] sum_lo_q;
  logic     [        NUM_ACC-1:0]              carry_q;
  logic     [        NUM_ACC-1:0][ HALF_W-1:0] snap_hi_q;
  logic     [        NUM_ACC-1:0]              snap_en;
  logic     [        NUM_ACC-1:0]              snap_clk;
  logic     [        NUM_ACC-1:0]              lo_sel;
  logic     [        NUM_ACC-1:0]              hi_sel;
  logic                                        add_clk;
  logic                                        commit_clk;

  lm_data_t                                    resid_q           [       64];
  logic                                        resid_hit;
  logic     [      NUM_CORES-1:0]              resid_throttled;
  logic     [      NUM_CORES-1:0]              resid_clear;
  logic     [      NUM_CORES-1:0]              resid_en;
  logic     [      NUM_CORES-1:0]              resid_clk;

  logic     [NUM_TIMED_UNITS-1:0]              busy_prev_q;
  logic     [NUM_TIMED_UNITS-1:0]              busy_fall;
  logic     [NUM_TIMED_UNITS-1:0]              overrun_event;
  logic     [NUM_TIMED_UNITS-1:0]              overrun_q;
  logic     [NUM_TIMED_UNITS-1:0]              done_sel;
  logic     [NUM_TIMED_UNITS-1:0][CYCLE_W-1:0] done_q;

  logic     [      NUM_CORES-1:0]              warn_prev_q;
  logic     [      NUM_CORES-1:0]              high_prev_q;
  logic     [      NUM_CORES-1:0]              crit_prev_q;
  logic     [      NUM_CORES-1:0]              fault_prev_q;
  logic     [      NUM_CORES-1:0]              bad_prev_q;
  logic     [      NUM_RAILS-1:0]              blind_prev_q;
  logic     [      NUM_RAILS-1:0]              stale_prev_q;
  logic                                        infeasible_prev_q;
  logic     [      NUM_RAILS-1:0]              violation_prev_q;
  logic                                        log_filled;
  logic                                        log_filled_prev_q;
  logic     [      NUM_CORES-1:0]              failsafe_prev_q;
  logic     [      NUM_RAILS-1:0]              trips_hit;
  logic     [      NUM_RAILS-1:0]              trips_en;
  logic     [  ALERT_COUNT_W-1:0]              trips_q           [NUM_RAILS];
  logic     [        NUM_IRQ-1:0]              irq_event;
  logic     [        NUM_IRQ-1:0]              irq_clear;
  logic     [        NUM_IRQ-1:0]              irq_status_q;
  logic     [        NUM_IRQ-1:0]              irq_enable_q;
  logic                                        irq_q;

  assign addr       = apb_regs_addr_q;
  assign wdata      = apb_regs_wdata_q;
  assign write_here = apb_regs_write_q;
  assign aligned    = addr[1:0] == 2'b00;
  assign rail_index = addr[4:2];
  assign core_index = addr[7:2];

  // ENERGY ACCUMULATORS
  // The 64-bit add is split over the two cycles after the tick, and both
  // halves are written together so a read never sees a half-carried value.
  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      energy_in[r] = pmeter_regs_rail_power_q[r];
    end
    energy_in[NUM_RAILS] = pmeter_regs_pkg_power_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_stage_q    <= 1'b0;
      commit_stage_q <= 1'b0;
    end else begin
      add_stage_q    <= time_regs_tick_q;
      commit_stage_q <= add_stage_q;
    end
  end

  // Adder stage gate
  lm_clk_gate u_add_gate (
      .clk      (clk),
      .en       (add_stage_q || gate_reload),
      .test_mode(test_mode),
      .clk_gated(add_clk)
  );

  lm_clk_gate u_commit_gate (
      .clk      (clk),
      .en       (commit_stage_q || gate_reload),
      .test_mode(test_mode),
      .clk_gated(commit_clk)
  );

  always_ff @(posedge add_clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_lo_q <= '0;
      carry_q  <= '0;
    end else begin
      for (int unsigned a = 0; a < NUM_ACC; a++) begin
        {carry_q[a], sum_lo_q[a]} <= {1'b0, energy_lo_q[a]} + (HALF_W + 1)'(energy_in[a]);
      end
    end
  end

  // The reload edge after reset takes the reset sums, so the accumulators stay at zero.
  always_ff @(posedge commit_clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_lo_q <= '0;
      energy_hi_q <= '0;
    end else begin
      for (int unsigned a = 0; a < NUM_ACC; a++) begin
        energy_lo_q[a] <= sum_lo_q[a];
        energy_hi_q[a] <= energy_hi_q[a] + HALF_W'(carry_q[a]);
      end
    end
  end

  // Snapshot on a low-word read
  always_comb begin
    lo_sel = '0;
    hi_sel = '0;
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      lo_sel[r] = aligned && addr[15:5] == ADDR_ENERGY_RAIL_LO[15:5] && 32'(rail_index) == r;
      hi_sel[r] = aligned && addr[15:5] == ADDR_ENERGY_RAIL_HI[15:5] && 32'(rail_index) == r;
    end
    lo_sel[NUM_RAILS] = addr == ADDR_ENERGY_PKG_LO;
    hi_sel[NUM_RAILS] = addr == ADDR_ENERGY_PKG_HI;
  end

  // A low-word address always decodes, so the snapshot does not wait for the
  // error decision of the whole map.
  assign snap_en = apb_regs_read_try ? lo_sel : '0;

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_ACC)
  ) u_snap_gates (
      .clk       (clk),
      .test_mode (test_mode),
      .gate_reset(gate_reload),
      .en        (snap_en),
      .clk_gated (snap_clk)
  );

  for (genvar a = 0; a < NUM_ACC; a++) begin : g_snap
    logic [HALF_W-1:0] hi_q;

    always_ff @(posedge snap_clk[a] or negedge rst_n) begin
      if (!rst_n) begin
        hi_q <= '0;
      end else begin
        hi_q <= energy_hi_q[a];
      end
    end

    assign snap_hi_q[a] = hi_q;
  end

  // THROTTLE RESIDENCY
  // A clear restarts the count from the clear cycle itself. Each counter is
  // on its own clock gate, open in a throttled cycle and for a clear, and it
  // adds the throttle bit, so the reload edge after reset adds nothing to an
  // unthrottled core.
  assign resid_hit = aligned && addr[15:8] == ADDR_RESID[15:8] && 32'(core_index) < NUM_CORES;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      resid_throttled[c] = droop_regs_throttle_s3[c] != '0;
      resid_clear[c]     = write_here && resid_hit && 32'(core_index) == c;
      resid_en[c]        = resid_throttled[c] || resid_clear[c];
    end
  end

  lm_clk_gate_bank #(
      .NUM_GATES(NUM_CORES)
  ) u_resid_gates (
      .clk       (clk),
      .test_mode (test_mode),
      .gate_reset(gate_reload),
      .en        (resid_en),
      .clk_gated (resid_clk)
  );

  for (genvar c = 0; c < 64; c++) begin : g_resid
    if (c < int'(NUM_CORES)) begin : g_used
      logic [COUNT_W-1:0] count_q;

      always_ff @(posedge resid_clk[c] or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else begin
          count_q <= (resid_clear[c] ? '0 : count_q) + COUNT_W'(resid_throttled[c]);
        end
      end

      assign resid_q[c] = count_q;
    end else begin : g_unused
      assign resid_q[c] = '0;
    end
  end

  // ALERT TRIPS
  // A clear in a trip cycle leaves that trip counted.
  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      trips_hit[r] = aligned && addr[15:5] == ADDR_ALERT_TRIPS[15:5] && 32'(rail_index) == r;
      trips_en[r]  = valert_regs_trip_q[r] || (write_here && trips_hit[r]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trips_q <= '{default: '0};
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (trips_en[r]) begin
          if (write_here && trips_hit[r]) begin
            trips_q[r] <= ALERT_COUNT_W'(valert_regs_trip_q[r]);
          end else if (trips_q[r] != '1) begin
            trips_q[r] <= trips_q[r] + 1'b1;
          end
        end
      end
    end
  end

  // OVERRUN AND DONE CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_prev_q <= '0;
    end else begin
      busy_prev_q <= units_regs_busy_q;
    end
  end

  assign busy_fall     = busy_prev_q & ~units_regs_busy_q;
  assign overrun_event = time_regs_tick_q ? units_regs_busy_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_q <= '0;
    end else if (|overrun_event || (write_here && addr == ADDR_OVERRUN)) begin
      overrun_q <= (overrun_q & ~((write_here && addr == ADDR_OVERRUN)
          ? wdata[NUM_TIMED_UNITS-1:0] : '0)) | overrun_event;
    end
  end

  always_comb begin
    for (int unsigned u = 0; u < NUM_TIMED_UNITS; u++) begin
      done_sel[u] = write_here && addr == ADDR_DONE_CYCLE + ADDR_W'(4 * u);
    end
  end

  // A clear in the done cycle keeps that done cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      for (int unsigned u = 0; u < NUM_TIMED_UNITS; u++) begin
        if (done_sel[u]) begin
          done_q[u] <= busy_fall[u] ? time_regs_cycle_q : '0;
        end else if (busy_fall[u] && time_regs_cycle_q > done_q[u]) begin
          done_q[u] <= time_regs_cycle_q;
        end
      end
    end
  end

  // INTERRUPT SOURCES
  assign log_filled = safe_regs_log_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warn_prev_q       <= '0;
      high_prev_q       <= '0;
      crit_prev_q       <= '0;
      fault_prev_q      <= '0;
      bad_prev_q        <= '0;
      blind_prev_q      <= '1;  // every rail is blind out of reset
      stale_prev_q      <= '0;
      infeasible_prev_q <= 1'b0;
      violation_prev_q  <= '0;
      log_filled_prev_q <= 1'b0;
      failsafe_prev_q   <= '0;
    end else begin
      warn_prev_q       <= therm_regs_warn_q;
      high_prev_q       <= therm_regs_high_q;
      crit_prev_q       <= therm_regs_crit_q;
      fault_prev_q      <= therm_regs_fault_q;
      bad_prev_q        <= snsif_regs_bad_q;
      blind_prev_q      <= snsif_regs_blind_q;
      stale_prev_q      <= pmeter_regs_tel_stale_q;
      infeasible_prev_q <= alloc_regs_infeasible_q;
      violation_prev_q  <= didt_regs_violation_q;
      log_filled_prev_q <= log_filled;
      failsafe_prev_q   <= safe_regs_failsafe_q;
    end
  end

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_APPLY_REJECT] = cfg_count_apply_reject;
    irq_event[IRQ_APPLY_DONE] = cfg_count_apply_done;
    irq_event[IRQ_OVERRUN] = |overrun_event;
    irq_event[IRQ_THERM_WARN] = |(therm_regs_warn_q & ~warn_prev_q);
    irq_event[IRQ_THERM_HIGH] = |(therm_regs_high_q & ~high_prev_q);
    irq_event[IRQ_THERM_CRIT] = |(therm_regs_crit_q & ~crit_prev_q);
    irq_event[IRQ_THERM_FAULT] = |(therm_regs_fault_q & ~fault_prev_q);
    irq_event[IRQ_SNS_BAD] = |(snsif_regs_bad_q & ~bad_prev_q);
    irq_event[IRQ_SNS_BLIND] = |(snsif_regs_blind_q & ~blind_prev_q);
    irq_event[IRQ_VR_TIMEOUT] = |vfseq_regs_evt_q.vr_timeout;
    irq_event[IRQ_CLK_TIMEOUT] = |vfseq_regs_evt_q.clk_timeout;
    irq_event[IRQ_UNEXPECTED_ACK]   = |vfseq_regs_evt_q.vr_unexpected_ack
        || |vfseq_regs_evt_q.clk_unexpected_ack;
    irq_event[IRQ_ALLOC_INFEASIBLE] = alloc_regs_infeasible_q && !infeasible_prev_q;
    irq_event[IRQ_TEL_STALE] = |(pmeter_regs_tel_stale_q & ~stale_prev_q);
    irq_event[IRQ_DIDT_VIOLATION] = |(didt_regs_violation_q & ~violation_prev_q);
    irq_event[IRQ_FAULT] = safe_regs_raise_q;
    irq_event[IRQ_LOG_NOT_EMPTY] = log_filled && !log_filled_prev_q;
    irq_event[IRQ_LOG_OVERFLOW] = safe_regs_log_drop_q;
    irq_event[IRQ_FAILSAFE] = |(safe_regs_failsafe_q & ~failsafe_prev_q);
    irq_event[IRQ_ALERT_TRIP] = |valert_regs_trip_q;
  end

  // INTERRUPT STATUS
  // A source firing in the cycle of a write-1-to-clear keeps its bit set.
  assign irq_clear = (write_here && addr == ADDR_IRQ_STATUS) ? wdata[NUM_IRQ-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (|irq_event || |irq_clear) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_here && addr == ADDR_IRQ_ENABLE) begin
      irq_enable_q <= wdata[NUM_IRQ-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign lm_irq = irq_q;

  // READ AND DECODE
  always_comb begin
    count_apb_rsp = '{hit: 1'b0, writable: 1'b0, rdata: '0};
    case (addr)
      ADDR_IRQ_STATUS: begin
        count_apb_rsp.hit      = 1'b1;
        count_apb_rsp.writable = 1'b1;
        count_apb_rsp.rdata    = DATA_W'(irq_status_q);
      end
      ADDR_IRQ_ENABLE: begin
        count_apb_rsp.hit      = 1'b1;
        count_apb_rsp.writable = 1'b1;
        count_apb_rsp.rdata    = DATA_W'(irq_enable_q);
      end
      ADDR_OVERRUN: begin
        count_apb_rsp.hit      = 1'b1;
        count_apb_rsp.writable = 1'b1;
        count_apb_rsp.rdata    = DATA_W'(overrun_q);
      end
      default: begin
        for (int unsigned u = 0; u < NUM_TIMED_UNITS; u++) begin
          if (addr == ADDR_DONE_CYCLE + ADDR_W'(4 * u)) begin
            count_apb_rsp.hit      = 1'b1;
            count_apb_rsp.writable = 1'b1;
            count_apb_rsp.rdata    = DATA_W'(done_q[u]);
          end
        end
        if (resid_hit) begin
          count_apb_rsp.hit      = 1'b1;
          count_apb_rsp.writable = 1'b1;
          count_apb_rsp.rdata    = resid_q[core_index];
        end
        for (int unsigned r = 0; r < NUM_RAILS; r++) begin
          if (trips_hit[r]) begin
            count_apb_rsp.hit      = 1'b1;
            count_apb_rsp.writable = 1'b1;
            count_apb_rsp.rdata    = DATA_W'(trips_q[r]);
          end
        end
        for (int unsigned a = 0; a < NUM_ACC; a++) begin
          if (lo_sel[a]) begin
            count_apb_rsp.hit   = 1'b1;
            count_apb_rsp.rdata = energy_lo_q[a];
          end
          if (hi_sel[a]) begin
            count_apb_rsp.hit   = 1'b1;
            count_apb_rsp.rdata = snap_hi_q[a];
          end
        end
      end
    endcase
  end

endmodule
