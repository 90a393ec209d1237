// Protocol and invariant assertions of the register file.

module lm_regs_chk
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic         [   APB_ADDR_W-1:0] apb_paddr,
    input logic                             apb_psel,
    input logic                             apb_penable,
    input logic                             apb_pwrite,
    input logic         [   APB_DATA_W-1:0] apb_pwdata,
    input logic                             apb_pready,
    input logic                             apb_pslverr,
    input logic         [   APB_DATA_W-1:0] apb_prdata,
    input logic                             lm_irq,
    input logic                             regs_units_tick_q,
    input logic                             regs_units_applied_q,
    input lm_regs_cfg_t                     active_q,
    input lm_regs_cfg_t                     shadow_q,
    input lm_vf_table_t                     active_table_q,
    input lm_vf_table_t                     shadow_table_q,
    input logic                             shadow_write,
    input logic         [    NUM_RAILS-1:0] table_pending_q,
    input logic         [    NUM_RAILS-1:0] table_adopt,
    input logic         [    NUM_CORES-1:0] bad_clr_q,
    input logic         [    NUM_CORES-1:0] fault_clr_q,
    input lm_didt_cmd_t                     didt_cmd_q,
    input lm_safe_cmd_t                     safe_cmd_q,
    input logic                             lock_q,
    input logic                             pending_q,
    input logic                             apply_defer,
    input logic         [      NUM_IRQ-1:0] irq_status_q,
    input logic         [      NUM_IRQ-1:0] irq_enable_q,
    input logic         [    NUM_RAILS-1:0] trip_q,
    input logic         [    NUM_RAILS-1:0] trips_hit,
    input logic         [ALERT_COUNT_W-1:0] trips_q             [NUM_RAILS]
);

  default clocking cb @(posedge clk);
  endclocking

  // RESET
  a_reset_no_ready :
  assert property (!rst_n |-> !apb_pready);

  // APB SLAVE
  a_error_with_ready :
  assert property (disable iff (!rst_n) apb_pslverr |-> apb_pready);

  a_ready_in_access :
  assert property (disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  a_one_wait_state :
  assert property (disable iff (!rst_n) apb_psel && !apb_penable |=> !apb_pready ##1 apb_pready);

  a_read_data_zero_when_idle :
  assert property (disable iff (!rst_n) !apb_pready |-> apb_prdata == '0);

  // APB MASTER
  a_setup_then_access :
  assert property (disable iff (!rst_n) apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_master_holds_transfer :
  assert property (disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready
    |=> apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ));

  // TIMEBASE AND APPLY
  a_tick_one_cycle :
  assert property (disable iff (!rst_n) regs_units_tick_q |=> !regs_units_tick_q);

  a_applied_after_tick :
  assert property (disable iff (!rst_n) regs_units_applied_q |-> $past(regs_units_tick_q));

  a_active_changes_on_apply :
  assert property (disable iff (!rst_n) $changed(active_q) |-> regs_units_applied_q);

  a_shadow_changes_on_write :
  assert property (disable iff (!rst_n) $changed(
      shadow_q
  ) || $changed(
      shadow_table_q
  ) |-> $past(
      shadow_write
  ));

  a_pending_cleared_at_tick :
  assert property (disable iff (!rst_n) regs_units_tick_q && !apply_defer |=> !pending_q);

  a_no_apply_when_deferred :
  assert property (disable iff (!rst_n) apply_defer |=> !regs_units_applied_q);

  // V-F TABLE ADOPTION
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_table_rail
    a_table_changes_on_adopt :
    assert property (disable iff (!rst_n) $changed(
        active_table_q.vf_ratio[r]
    ) || $changed(
        active_table_q.vf_vcode[r]
    ) |-> $past(
        table_adopt[r]
    ));

    a_table_adopted_is_committed :
    assert property (disable iff (!rst_n) table_adopt[r] |=> active_table_q.vf_ratio[r] == $past(
        shadow_table_q.vf_ratio[r]
    ) && active_table_q.vf_vcode[r] == $past(
        shadow_table_q.vf_vcode[r]
    ) && !table_pending_q[r]);

    a_table_pending_frozen :
    assert property (disable iff (!rst_n) $past(
        table_pending_q[r]
    ) |-> $stable(
        shadow_table_q.vf_ratio[r]
    ) && $stable(
        shadow_table_q.vf_vcode[r]
    ));

    a_table_pending_on_apply :
    assert property (disable iff (!rst_n) $rose(table_pending_q[r]) |-> regs_units_applied_q);

    c_table_adopt :
    cover property (@(posedge clk) disable iff (!rst_n) table_adopt[r]);
  end

  a_lock_holds :
  assert property (disable iff (!rst_n) lock_q |=> lock_q);

  // COMMANDS
  a_bad_clr_pulse :
  assert property (disable iff (!rst_n) bad_clr_q != '0 |=> bad_clr_q == '0);

  a_fault_clr_pulse :
  assert property (disable iff (!rst_n) fault_clr_q != '0 |=> fault_clr_q == '0);

  a_didt_clr_pulse :
  assert property (disable iff (!rst_n) didt_cmd_q != '0 |=> didt_cmd_q == '0);

  a_safe_cmd_pulse :
  assert property (disable iff (!rst_n) safe_cmd_q != '0 |=> safe_cmd_q == '0);

  a_safe_cmd_after_write :
  assert property (disable iff (!rst_n) safe_cmd_q != '0 |-> $past(
      apb_pready && apb_pwrite && !apb_pslverr
  ));

  // INTERRUPT
  a_irq_follows_status :
  assert property (disable iff (!rst_n) |(irq_status_q & irq_enable_q) |=> lm_irq);

  a_irq_low_without_status :
  assert property (disable iff (!rst_n) !(|(irq_status_q & irq_enable_q)) |=> !lm_irq);

  // ALERT TRIPS
  a_alert_trip_irq :
  assert property (disable iff (!rst_n) |trip_q |=> irq_status_q[IRQ_ALERT_TRIP]);

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_trips_rail
    logic [ALERT_COUNT_W-1:0] count;
    logic                     clear;
    logic [ALERT_COUNT_W-1:0] count_prev_q;
    logic                     trip_prev_q;
    logic                     clear_prev_q;

    assign count = trips_q[r];
    assign clear = apb_pready && apb_pwrite && !apb_pslverr && trips_hit[r];

    // The previous cycle is kept in flops here, since $past of the counter
    // gave values of the wrong cycle under Verilator.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_prev_q <= '0;
        trip_prev_q  <= 1'b0;
        clear_prev_q <= 1'b0;
      end else begin
        count_prev_q <= count;
        trip_prev_q  <= trip_q[r];
        clear_prev_q <= clear;
      end
    end

    a_trips_counts :
    assert property (disable iff (!rst_n)
      trip_prev_q && !clear_prev_q && count_prev_q != '1 |-> count == count_prev_q + 1'b1);

    a_trips_saturate :
    assert property (disable iff (!rst_n)
      trip_prev_q && !clear_prev_q && count_prev_q == '1 |-> count == '1);

    a_trips_held :
    assert property (disable iff (!rst_n) !trip_prev_q && !clear_prev_q |-> count == count_prev_q);

    a_trips_clear :
    assert property (disable iff (!rst_n) clear_prev_q |-> count == ALERT_COUNT_W'(trip_prev_q));

    c_trips_saturated :
    cover property (@(posedge clk) disable iff (!rst_n) count == '1 && trip_q[r]);

    c_trips_clear_on_trip :
    cover property (@(posedge clk) disable iff (!rst_n) clear && trip_q[r]);
  end

  // COVER POINTS
  c_pslverr :
  cover property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && apb_pready && apb_pslverr);

  c_write_locked :
  cover property (@(posedge clk) disable iff (!rst_n) lock_q && apb_psel && apb_penable && apb_pwrite);

  c_apply_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) regs_units_tick_q && pending_q && apply_defer);

  c_applied :
  cover property (@(posedge clk) disable iff (!rst_n) regs_units_applied_q);

  c_interrupt :
  cover property (@(posedge clk) disable iff (!rst_n) lm_irq);

endmodule
