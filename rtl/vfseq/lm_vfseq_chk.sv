// Assertions on one rail of the V-F sequencer.

module lm_vfseq_chk
  import lm_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [     VF_POINTS-1:0][RATIO_W-1:0] use_ratio,
    input logic [     VF_POINTS-1:0][VCODE_W-1:0] use_vcode,
    input logic [      OFFSET_W-1:0]              use_offset_q,
    input logic                                   volt_known_q,
    input logic [       VCODE_W-1:0]              vcode_ack_q,
    input logic [CORES_PER_RAIL-1:0]              core_known_q,
    input logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] core_ratio_q,
    input logic [CORES_PER_RAIL-1:0]              core_issue,
    input logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] lm_clk_ratio,
    input logic [CORES_PER_RAIL-1:0]              lm_clk_req,
    input logic [CORES_PER_RAIL-1:0]              clk_lm_ack,
    input logic [       VCODE_W-1:0]              lm_vr_code,
    input logic [        SLEW_W-1:0]              lm_vr_slew,
    input logic                                   lm_vr_req,
    input logic                                   vr_lm_ack,
    input logic                                   rail_droop,
    input logic                                   alert_hold,
    input logic [       VCODE_W-1:0]              snsif_need,
    input logic [       CYCLE_W-1:0]              incr_spacing,
    input logic [       RATIO_W-1:0]              incr_step,
    input logic [     VF_POINTS-1:0][RATIO_W-1:0] cfg_vf_ratio,
    input logic [     VF_POINTS-1:0][VCODE_W-1:0] cfg_vf_vcode,
    input logic [     VF_POINTS-1:0][RATIO_W-1:0] shadow_vf_ratio,
    input logic [     VF_POINTS-1:0][VCODE_W-1:0] shadow_vf_vcode,
    input logic                                   shadow_pending,
    input logic                                   use_loaded_q,
    input logic                                   table_load,
    input logic                                   table_load_q,
    input logic                                   table_pending_q,
    input logic [      OFFSET_W-1:0]              fuse_vf_offset,
    input logic [       VCODE_W-1:0]              vmax,
    input logic [       VCODE_W-1:0]              vcode_safe,
    input logic [       RATIO_W-1:0]              reach_max_q,
    input logic [       RATIO_W-1:0]              target_max_q,
    input logic [       RATIO_W-1:0]              fmax_safe_q,
    input logic [       VCODE_W-1:0]              need_q,
    input logic [       VCODE_W-1:0]              need_target_q,
    input logic [       RATIO_W-1:0]              fmax_new_vmax_q,
    input logic [       VCODE_W-1:0]              need_new_q,
    input logic                                   need_found_q,
    input logic                                   need_target_found_q,
    input logic                                   fmax_new_found_q,
    input logic                                   need_new_found_q,
    input logic                                   fmax_safe_valid,
    input logic                                   need_valid,
    input logic                                   need_target_valid,
    input logic                                   fmax_new_valid,
    input logic                                   need_new_valid
);
  localparam int unsigned SUM_W = VCODE_W + 2;

  logic [VF_POINTS-1:0][RATIO_W-1:0] new_ratio;
  logic [VF_POINTS-1:0][VCODE_W-1:0] new_vcode;
  logic [VF_POINTS-1:0][RATIO_W-1:0] use_table_ratio;
  logic [VF_POINTS-1:0][VCODE_W-1:0] use_table_vcode;

  // REFERENCE LOOKUPS
  function automatic logic [VCODE_W-1:0] table_point_need(
      input logic [VF_POINTS-1:0][VCODE_W-1:0] vcode, input logic [OFFSET_W-1:0] offset,
      input int unsigned i);
    logic signed [SUM_W-1:0] sum;
    sum = $signed({2'b00, vcode[i]}) + SUM_W'($signed(offset));
    if (sum < 0) return '0;
    if (sum > 255) return '1;
    return sum[VCODE_W-1:0];
  endfunction

  function automatic logic [RATIO_W-1:0] table_fmax(input logic [VF_POINTS-1:0][RATIO_W-1:0] ratio,
                                                    input logic [VF_POINTS-1:0][VCODE_W-1:0] vcode,
                                                    input logic [OFFSET_W-1:0] offset,
                                                    input logic [VCODE_W-1:0] code);
    logic [RATIO_W-1:0] best;
    best = '0;
    for (int unsigned i = 0; i < VF_POINTS; i++) begin
      if (table_point_need(vcode, offset, i) <= code) best = ratio[i];
    end
    return best;
  endfunction

  function automatic logic [VCODE_W-1:0] table_need(input logic [VF_POINTS-1:0][RATIO_W-1:0] ratio,
                                                    input logic [VF_POINTS-1:0][VCODE_W-1:0] vcode,
                                                    input logic [OFFSET_W-1:0] offset,
                                                    input logic [RATIO_W-1:0] point_ratio);
    for (int unsigned i = 0; i < VF_POINTS; i++) begin
      if (ratio[i] >= point_ratio) return table_point_need(vcode, offset, i);
    end
    return '1;
  endfunction

  function automatic logic table_fmax_found(input logic [VF_POINTS-1:0][VCODE_W-1:0] vcode,
                                            input logic [OFFSET_W-1:0] offset,
                                            input logic [VCODE_W-1:0] code);
    for (int unsigned i = 0; i < VF_POINTS; i++) begin
      if (table_point_need(vcode, offset, i) <= code) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic table_need_found(input logic [VF_POINTS-1:0][RATIO_W-1:0] ratio,
                                            input logic [RATIO_W-1:0] point_ratio);
    for (int unsigned i = 0; i < VF_POINTS; i++) begin
      if (ratio[i] >= point_ratio) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [RATIO_W-1:0] fmax_of(input logic [VCODE_W-1:0] code);
    return table_fmax(use_table_ratio, use_table_vcode, use_offset_q, code);
  endfunction

  function automatic logic [VCODE_W-1:0] need_of(input logic [RATIO_W-1:0] ratio);
    return table_need(use_table_ratio, use_table_vcode, use_offset_q, ratio);
  endfunction

  // TABLES
  // The table in use is the register file's active copy once bring-up has
  // loaded it, and the new table is the shadow copy of a pending rail. In
  // the cycle of the adoption strobe the table in use is already the new
  // table, which the register file copies at the end of that cycle.
  assign new_ratio = shadow_pending ? shadow_vf_ratio : cfg_vf_ratio;
  assign new_vcode = shadow_pending ? shadow_vf_vcode : cfg_vf_vcode;
  assign use_table_ratio = table_load_q ? new_ratio : use_ratio;
  assign use_table_vcode = table_load_q ? new_vcode : use_vcode;

  a_table_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    (use_ratio == (use_loaded_q ? cfg_vf_ratio : '0))
    && (use_vcode == (use_loaded_q ? cfg_vf_vcode : '0)));

  a_table_copy :
  assert property (@(posedge clk) disable iff (!rst_n) table_load_q |=> cfg_vf_ratio == $past(
      new_ratio
  ) && cfg_vf_vcode == $past(
      new_vcode
  ));

  // The register file still holds the rail pending in the strobe cycle,
  // which neither loads again nor makes the rail pending.
  a_table_strobe_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_load_q |-> !table_load ##1 !table_pending_q);

  // The new table holds still while the rail is pending, so the words
  // adopted are those the lookups ran on.
  a_table_new_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      shadow_pending
  ) && shadow_pending |-> $stable(
      new_ratio
  ) && $stable(
      new_vcode
  ));

  a_table_adopt_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_load && use_loaded_q |-> table_pending_q);

  // SAFE VOLTAGE FROM THE PORTS
  logic [VCODE_W-1:0] safe_vcode;
  logic [RATIO_W-1:0] safe_fmax;

  assign safe_vcode = (lm_vr_req && (lm_vr_code < vcode_ack_q)) ? lm_vr_code : vcode_ack_q;
  assign safe_fmax  = fmax_of(safe_vcode);

  // REGULATOR HANDSHAKE
  logic vr_acked_q;
  logic vr_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vr_acked_q <= 1'b0;
    end else begin
      vr_acked_q <= lm_vr_req && (vr_acked_q || vr_lm_ack);
    end
  end

  assign vr_open = lm_vr_req && !vr_acked_q;

  a_vr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    vr_open && !vr_lm_ack |=> lm_vr_req && $stable(
      lm_vr_code
  ) && $stable(
      lm_vr_slew
  ));

  a_vr_drop :
  assert property (@(posedge clk) disable iff (!rst_n) vr_open && vr_lm_ack |=> ##1 !lm_vr_req);

  a_vr_decrease_droop :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      lm_vr_req
  ) && volt_known_q && (lm_vr_code < vcode_ack_q) |-> !$past(
      rail_droop
  ));

  // CLOCK HANDSHAKES AND THE INVARIANT
  logic [CORES_PER_RAIL-1:0] clk_req_q;
  logic [CORES_PER_RAIL-1:0] increase_rise;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_req_q <= '0;
    end else begin
      clk_req_q <= lm_clk_req;
    end
  end

  for (genvar c = 0; c < CORES_PER_RAIL; c++) begin : gen_core
    logic               clk_acked_q;
    logic               clk_open;
    logic [RATIO_W-1:0] exposure;
    logic               increase;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clk_acked_q <= 1'b0;
      end else begin
        clk_acked_q <= lm_clk_req[c] && (clk_acked_q || clk_lm_ack[c]);
      end
    end

    assign clk_open = lm_clk_req[c] && !clk_acked_q;
    assign exposure = (lm_clk_req[c] && (lm_clk_ratio[c] > core_ratio_q[c]))
                    ? lm_clk_ratio[c] : core_ratio_q[c];
    assign increase = core_known_q[c] && (lm_clk_ratio[c] > core_ratio_q[c]);

    a_clk_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      clk_open && !clk_lm_ack[c] |=> lm_clk_req[c] && $stable(
        lm_clk_ratio[c]
    ));

    a_clk_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
      clk_open && clk_lm_ack[c] |=> ##1 !lm_clk_req[c]);

    a_clk_issue_free :
    assert property (@(posedge clk) disable iff (!rst_n) core_issue[c] |-> !lm_clk_req[c]);

    a_clk_invariant :
    assert property (@(posedge clk) disable iff (!rst_n)
      volt_known_q && core_known_q[c] |-> exposure <= safe_fmax);

    // Also a request to a core whose ratio is not known yet, as the formal
    // wrapper needs it for induction
    a_clk_invariant_open :
    assert property (@(posedge clk) disable iff (!rst_n)
      volt_known_q && lm_clk_req[c] |-> lm_clk_ratio[c] <= safe_fmax);

    a_clk_increase_droop :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        lm_clk_req[c]
    ) && increase |-> !$past(
        rail_droop
    ));

    a_clk_increase_alert :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        lm_clk_req[c]
    ) && increase |-> !$past(
        alert_hold
    ));

    a_clk_increase_need :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        lm_clk_req[c]
    ) && increase |-> $past(
        snsif_need
    ) >= need_of(
        lm_clk_ratio[c]
    ));

    a_clk_increase_step :
    assert property (@(posedge clk) disable iff (!rst_n) increase_rise[c] && ($past(
        incr_step
    ) != '0) |-> {1'b0, lm_clk_ratio[c]} <= {1'b0, core_ratio_q[c]} + {1'b0, $past(
        incr_step
    )});

    assign increase_rise[c] = lm_clk_req[c] && !clk_req_q[c] && increase;
  end

  // INCREASE SPACING
  logic [CYCLE_W-1:0] increase_gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increase_gap_q <= '1;
    end else if (|increase_rise) begin
      increase_gap_q <= CYCLE_W'(1);
    end else if (increase_gap_q != '1) begin
      increase_gap_q <= increase_gap_q + 1'b1;
    end
  end

  a_increase_single :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      incr_spacing
  ) != '0) |-> $onehot0(
      increase_rise
  ));

  a_increase_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) (|increase_rise) && ($past(
      incr_spacing
  ) != '0) |-> increase_gap_q >= $past(
      incr_spacing
  ));

  // LOOKUPS
  // A result that the engine reports valid equals the lookup over the whole
  // table, given that the register checks keep both columns non-decreasing.
  a_lookup_fmax_safe :
  assert property (@(posedge clk) disable iff (!rst_n) fmax_safe_valid |-> fmax_safe_q == fmax_of(
      vcode_safe
  ));

  a_lookup_need :
  assert property (@(posedge clk) disable iff (!rst_n) need_valid |-> need_q == need_of(
      reach_max_q
  ));

  a_lookup_need_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    need_target_valid |-> need_target_q == need_of(
      target_max_q
  ));

  a_lookup_fmax_new :
  assert property (@(posedge clk) disable iff (!rst_n)
    fmax_new_valid |-> fmax_new_vmax_q == table_fmax(
      new_ratio, new_vcode, fuse_vf_offset, vmax
  ) && fmax_new_found_q == table_fmax_found(
      new_vcode, fuse_vf_offset, vmax
  ));

  a_lookup_need_new :
  assert property (@(posedge clk) disable iff (!rst_n) need_new_valid |-> need_new_q == table_need(
      new_ratio, new_vcode, fuse_vf_offset, reach_max_q
  ) && need_new_found_q == table_need_found(
      new_ratio, reach_max_q
  ));

  // The reach and the targets never lie above the top ratio of the table in
  // use, so its need lookups always find a point.
  a_lookup_need_found :
  assert property (@(posedge clk) disable iff (!rst_n) need_valid |-> need_found_q);

  a_lookup_need_target_found :
  assert property (@(posedge clk) disable iff (!rst_n) need_target_valid |-> need_target_found_q);

  // COVER POINTS
  c_droop_in_vr_request :
  cover property (@(posedge clk) disable iff (!rst_n) rail_droop && lm_vr_req);

  c_droop_in_clk_request :
  cover property (@(posedge clk) disable iff (!rst_n) rail_droop && lm_clk_req != '0);

  c_alert_hold_in_clk_request :
  cover property (@(posedge clk) disable iff (!rst_n) alert_hold && lm_clk_req != '0);

  c_alert_hold_vr_decrease :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      lm_vr_req
  ) && volt_known_q && (lm_vr_code < vcode_ack_q) && $past(
      alert_hold
  ));

  c_vr_ack :
  cover property (@(posedge clk) disable iff (!rst_n) lm_vr_req && vr_lm_ack);

  c_parallel_clk_requests :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(lm_clk_req) > 1);

endmodule
