// Lemmas that tie the internal state of rail 0 of the V-F sequencer to the agents of the formal wrapper.

module lm_vfseq_formal_lemmas
  import lm_pkg::*;
#(
    parameter bit          FROM_RESET      = 1'b1,
    parameter int unsigned USE_LOOKUP_JOBS = 3,
    parameter int unsigned NEW_LOOKUP_JOBS = 2
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     started_q,
    // Agents of the wrapper
    input logic                                     vr_req_q,
    input logic                                     vr_acked_q,
    input logic                                     volt_known_q,
    input logic [         VCODE_W-1:0]              vcode_ack_q,
    input logic [  CORES_PER_RAIL-1:0]              clk_req_q,
    input logic [  CORES_PER_RAIL-1:0]              clk_acked_q,
    input logic [  CORES_PER_RAIL-1:0]              core_known_q,
    input logic [  CORES_PER_RAIL-1:0][RATIO_W-1:0] core_ratio_q,
    input logic                                     lm_vr_req,
    input logic [         VCODE_W-1:0]              lm_vr_code,
    input logic [  CORES_PER_RAIL-1:0]              lm_clk_req,
    input logic [  CORES_PER_RAIL-1:0][RATIO_W-1:0] lm_clk_ratio,
    input logic [       VF_POINTS-1:0][RATIO_W-1:0] cfg_vf_ratio,
    input logic [       VF_POINTS-1:0][VCODE_W-1:0] cfg_vf_vcode,
    input logic [        OFFSET_W-1:0]              fuse_vf_offset,
    // Rail 0 of the design
    input logic                                     run,
    input logic [                 3:0]              rail_state_q,
    input logic [                 1:0]              vr_hs_state_q,
    input logic                                     vr_hs_ack_q,
    input logic                                     rail_volt_known_q,
    input logic [         VCODE_W-1:0]              rail_vcode_ack_q,
    input logic                                     rail_vr_fault_q,
    input logic [                 3:0]              settle_q,
    input logic [         VCODE_W-1:0]              vcode_safe,
    input logic [  CORES_PER_RAIL-1:0][        1:0] clk_hs_state_q,
    input logic [  CORES_PER_RAIL-1:0]              clk_hs_ack_q,
    input logic [  CORES_PER_RAIL-1:0]              clk_recover_q,
    input logic [  CORES_PER_RAIL-1:0]              clk_fault_q,
    input logic [  CORES_PER_RAIL-1:0]              rail_core_known_q,
    input logic [  CORES_PER_RAIL-1:0][RATIO_W-1:0] rail_core_ratio_q,
    input logic [       VF_POINTS-1:0][RATIO_W-1:0] use_ratio,
    input logic [       VF_POINTS-1:0][VCODE_W-1:0] use_vcode,
    input logic [        OFFSET_W-1:0]              use_offset_q,
    input logic                                     use_loaded_q,
    input logic                                     table_pending_q,
    input logic                                     desired_valid_q,
    input logic [  CORES_PER_RAIL-1:0][RATIO_W-1:0] desired_q,
    input logic [  CORES_PER_RAIL-1:0][RATIO_W-1:0] target_q,
    input logic [  CORES_PER_RAIL-1:0][RATIO_W-1:0] run_target_q,
    input logic                                     use_engine_busy,
    input logic [USE_LOOKUP_JOBS-1:0]               use_done_q,
    input logic [USE_LOOKUP_JOBS-1:0][RATIO_W-1:0]  use_key_q,
    input logic [USE_LOOKUP_JOBS-1:0][RATIO_W-1:0]  use_result_q,
    input logic                                     new_engine_busy,
    input logic [NEW_LOOKUP_JOBS-1:0]               new_done_q,
    input logic [NEW_LOOKUP_JOBS-1:0][RATIO_W-1:0]  new_key_q,
    input logic [NEW_LOOKUP_JOBS-1:0][RATIO_W-1:0]  new_result_q
);

  localparam int unsigned CPR = CORES_PER_RAIL;
  localparam int unsigned SUM_W = VCODE_W + 2;
  localparam logic [3:0] RAIL_OFF = 4'd0;
  localparam logic [3:0] RAIL_BOOT_LOAD = 4'd1;
  localparam logic [3:0] RAIL_BOOT_VOLT = 4'd5;
  localparam logic [3:0] RAIL_IDLE = 4'd6;
  localparam logic [3:0] RAIL_VDOWN_PREP = 4'd8;
  localparam logic [3:0] RAIL_UP_PREP = 4'd10;
  localparam logic [3:0] RAIL_UP_NEED = 4'd11;
  localparam logic [3:0] RAIL_UP = 4'd12;
  localparam logic [3:0] RAIL_VR_HOLD = 4'd13;
  localparam logic [3:0] RAIL_FS_PREP = 4'd14;
  localparam logic [1:0] HS_IDLE = 2'd0;
  localparam logic [1:0] HS_RISE = 2'd1;

  // Job order of the two lookup engines of lm_vfseq_plan
  localparam int unsigned USE_FMAX_SAFE = 0;
  localparam int unsigned NEW_FMAX_VMAX = 0;

  // A lemma is asserted in every cycle out of reset. Started from an
  // arbitrary state it is also assumed in the first cycle, which makes
  // that state a legal one.
  logic check;
  logic first;

  assign check = rst_n;
  assign first = !FROM_RESET && !started_q;

  // REFERENCE LOOKUPS
  // The need of a point saturates to the code range. fmax is the ratio of
  // the highest point whose need is at or below the code, 0 when none is,
  // and the need of a ratio is that of the lowest point at or above it, all
  // ones when none is.
  function automatic logic [VCODE_W-1:0] point_need(input logic [VCODE_W-1:0] vcode,
                                                    input logic [OFFSET_W-1:0] offset);
    logic signed [SUM_W-1:0] sum;
    sum = $signed({2'b00, vcode}) + SUM_W'($signed(offset));
    if (sum < 0) begin
      return '0;
    end else if (sum > $signed(SUM_W'({VCODE_W{1'b1}}))) begin
      return '1;
    end
    return sum[VCODE_W-1:0];
  endfunction

  function automatic logic [RATIO_W-1:0] fmax_of(input logic [VF_POINTS-1:0][RATIO_W-1:0] ratio,
                                                 input logic [VF_POINTS-1:0][VCODE_W-1:0] vcode,
                                                 input logic [OFFSET_W-1:0] offset,
                                                 input logic [VCODE_W-1:0] code);
    logic [RATIO_W-1:0] fmax;
    fmax = '0;
    for (int unsigned p = 0; p < VF_POINTS; p++) begin
      if (point_need(vcode[p], offset) <= code) begin
        fmax = ratio[p];
      end
    end
    return fmax;
  endfunction

  function automatic logic [VCODE_W-1:0] need_of(input logic [VF_POINTS-1:0][RATIO_W-1:0] ratio,
                                                 input logic [VF_POINTS-1:0][VCODE_W-1:0] vcode,
                                                 input logic [OFFSET_W-1:0] offset,
                                                 input logic [RATIO_W-1:0] key);
    logic [VCODE_W-1:0] need;
    need = '1;
    for (int p = VF_POINTS - 1; p >= 0; p--) begin
      if (ratio[p] >= key) begin
        need = point_need(vcode[p], offset);
      end
    end
    return need;
  endfunction

  // REGULATOR HANDSHAKE
  // The handshake is in its rise state exactly in the first request cycle,
  // and its registered acknowledge is the agent's acknowledge of the cycle
  // before, so it is taken in the cycle after the pulse.
  // The states that wait for no regulator transfer
  logic vr_quiet;

  assign vr_quiet = rail_state_q < RAIL_BOOT_VOLT || rail_state_q == RAIL_IDLE
      || rail_state_q == RAIL_VDOWN_PREP || rail_state_q == RAIL_UP_PREP
      || rail_state_q == RAIL_UP_NEED || rail_state_q == RAIL_UP || rail_state_q == RAIL_FS_PREP;

  logic vr_take;
  logic vr_lemma;

  assign vr_take = vr_hs_ack_q && (vr_hs_state_q != HS_IDLE) && (vr_hs_state_q != HS_RISE);

  always_comb begin
    vr_lemma = (lm_vr_req == (vr_hs_state_q != HS_IDLE))
        && ((vr_hs_state_q == HS_RISE) == (lm_vr_req && !vr_req_q))
        && (vr_hs_ack_q == (vr_acked_q && lm_vr_req))
        && (vr_take ? (volt_known_q && vcode_ack_q == lm_vr_code)
                    : (rail_volt_known_q == volt_known_q && vcode_ack_q == rail_vcode_ack_q))
        && (run || (!lm_vr_req && !volt_known_q))
        && (rail_state_q > RAIL_BOOT_VOLT || !rail_volt_known_q
            || (rail_state_q == RAIL_BOOT_VOLT && !lm_vr_req))
        && (rail_state_q >= RAIL_BOOT_VOLT || !lm_vr_req)
        && (rail_state_q < RAIL_IDLE || rail_state_q > RAIL_UP || rail_volt_known_q)
        && (!vr_quiet || !lm_vr_req)
        && (rail_state_q != RAIL_BOOT_VOLT || lm_vr_req || rail_volt_known_q)
        && (rail_state_q != RAIL_FS_PREP || rail_volt_known_q)
        && (rail_state_q < RAIL_VR_HOLD || rail_state_q == RAIL_FS_PREP || lm_vr_req
            || rail_volt_known_q)
        && (settle_q <= 4'd8)
        && (rail_state_q < RAIL_VR_HOLD || rail_vr_fault_q);
    if (first) begin
      assume (vr_lemma);
    end else if (check) begin
      l_vr_agent : assert (vr_lemma);
    end
  end

  // CLOCK HANDSHAKES
  for (genvar c = 0; c < CPR; c++) begin : gen_core
    logic take;
    logic lemma;

    assign take = clk_hs_ack_q[c] && (clk_hs_state_q[c] != HS_IDLE) && (clk_hs_state_q[c] != HS_RISE);

    always_comb begin
      lemma = (lm_clk_req[c] == (clk_hs_state_q[c] != HS_IDLE))
          && ((clk_hs_state_q[c] == HS_RISE) == (lm_clk_req[c] && !clk_req_q[c]))
          && (clk_hs_ack_q[c] == (clk_acked_q[c] && lm_clk_req[c]))
          && (take ? (core_known_q[c] && core_ratio_q[c] == lm_clk_ratio[c])
                   : (rail_core_known_q[c] == core_known_q[c] && core_ratio_q[c] == rail_core_ratio_q[c]))
          && (run || (!lm_clk_req[c] && !core_known_q[c]))
          && (core_known_q[c] || core_ratio_q[c] == '0)
          && (rail_core_known_q[c] || rail_core_ratio_q[c] == '0)
          && (!clk_recover_q[c] || (clk_hs_state_q[c] == HS_IDLE && rail_core_known_q[c]));
      if (first) begin
        assume (lemma);
      end else if (check) begin
        l_clk_agent : assert (lemma);
      end
    end
  end

  // TABLE IN USE
  // The configuration is constant and no rail is pending in the register
  // file, so the table in use is the active one from bring-up on.
  logic loaded;
  logic table_lemma;
  logic ratios_below_top;

  assign loaded = (rail_state_q != RAIL_OFF) && (rail_state_q != RAIL_BOOT_LOAD);

  always_comb begin
    ratios_below_top = 1'b1;
    for (int unsigned c = 0; c < CPR; c++) begin
      ratios_below_top = ratios_below_top
          && (!lm_clk_req[c] || lm_clk_ratio[c] <= cfg_vf_ratio[VF_POINTS-1]
              || (rail_core_known_q[c] && lm_clk_ratio[c] <= rail_core_ratio_q[c]))
          && (!rail_core_known_q[c] || rail_core_ratio_q[c] <= cfg_vf_ratio[VF_POINTS-1])
          && (!loaded || (target_q[c] <= cfg_vf_ratio[VF_POINTS-1]
                          && run_target_q[c] <= cfg_vf_ratio[VF_POINTS-1]));
    end
  end

  always_comb begin
    table_lemma = !table_pending_q && (use_loaded_q == loaded)
        && (!loaded || (use_ratio == cfg_vf_ratio && use_vcode == cfg_vf_vcode
                        && use_offset_q == fuse_vf_offset))
        && (run || rail_state_q == RAIL_OFF) && (loaded || (!lm_vr_req && lm_clk_req == '0))
        && (!loaded || ratios_below_top);
    if (first) begin
      assume (table_lemma && run && loaded);
    end else if (check) begin
      l_table : assert (table_lemma);
    end
  end

  // LOOKUP RESULTS
  // A finished job holds the lookup of its own key on its engine's table.
  // Both engines search the committed table, as the table in use is that.
  logic lookup_lemma;

  always_comb begin
    lookup_lemma = 1'b1;
    for (int unsigned j = 0; j < USE_LOOKUP_JOBS; j++) begin
      if (use_done_q[j] && loaded) begin
        lookup_lemma = lookup_lemma && (use_result_q[j] == ((j == USE_FMAX_SAFE)
            ? fmax_of(cfg_vf_ratio, cfg_vf_vcode, fuse_vf_offset, use_key_q[j])
            : need_of(cfg_vf_ratio, cfg_vf_vcode, fuse_vf_offset, use_key_q[j])));
      end
    end
    for (int unsigned j = 0; j < NEW_LOOKUP_JOBS; j++) begin
      if (new_done_q[j]) begin
        lookup_lemma = lookup_lemma && (new_result_q[j] == ((j == NEW_FMAX_VMAX)
            ? fmax_of(cfg_vf_ratio, cfg_vf_vcode, fuse_vf_offset, new_key_q[j])
            : need_of(cfg_vf_ratio, cfg_vf_vcode, fuse_vf_offset, new_key_q[j])));
      end
    end
    if (first) begin
      assume (lookup_lemma);
    end else if (check) begin
      l_lookup : assert (lookup_lemma);
    end
  end

  // QUIESCENT START
  // Started from an arbitrary state, the rail is idle at a step boundary
  // with no transfer open, no fault, both lookup engines between searches
  // and no step ratios latched. The targets, the maximum trees, the stagger
  // queue and every counter are free, and the settle windows of the
  // sequencer flush them before they are used for a voltage decrease or a
  // ratio increase.
  always_comb begin
    if (first) begin
      assume (rail_state_q == RAIL_IDLE && !lm_vr_req && lm_clk_req == '0 && !vr_hs_ack_q
          && clk_hs_ack_q == '0 && !rail_vr_fault_q && clk_fault_q == '0 && clk_recover_q == '0
          && !use_engine_busy && !new_engine_busy && !desired_valid_q);
    end
  end

  // INCREASE PATH
  // While the step ratios are latched no regulator transfer is open, so they
  // stay at or below fmax of the safe code.
  logic [RATIO_W-1:0] fmax;
  logic               up_lemma;

  assign fmax = fmax_of(cfg_vf_ratio, cfg_vf_vcode, fuse_vf_offset, vcode_safe);

  always_comb begin
    up_lemma = 1'b1;
    for (int unsigned c = 0; c < CPR; c++) begin
      up_lemma = up_lemma && (!(rail_state_q == RAIL_UP_NEED || rail_state_q == RAIL_UP)
          || !desired_valid_q || desired_q[c] <= fmax);
    end
    if (check && !first) begin
      l_up : assert (up_lemma);
    end
  end

endmodule
