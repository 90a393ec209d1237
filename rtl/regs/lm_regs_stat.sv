// Read mux of the identification, timebase and published status registers.

module lm_regs_stat
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  lm_addr_t                                     apb_regs_addr_q,
    input  logic            [  CYCLE_W-1:0]              time_regs_cycle_q,
    input  logic            [  STAMP_W-1:0]              time_regs_stamp_q,
    input  lm_snsif_stat_t                               snsif_regs_stat_q,
    input  lm_droop_stat_t                               droop_regs_stat_q,
    input  lm_therm_pub_t                                therm_regs_pub_q,
    input  lm_pmeter_pub_t                               pmeter_regs_pub_q,
    input  lm_limit_pub_t                                limit_regs_pub_q,
    input  lm_alloc_pub_t                                alloc_regs_pub_q,
    input  lm_vfseq_stat_t                               vfseq_regs_stat_q,
    input  lm_didt_stat_t                                didt_regs_stat_q,
    input  lm_agb_stat_t                                 agb_regs_stat_q,
    input  lm_valert_stat_t                              valert_regs_stat_q,
    input  logic            [NUM_RAILS-1:0][RATIO_W-1:0] valert_regs_ceiling_q,
    output lm_regs_rsp_t                                 stat_apb_rsp
);

  localparam int unsigned BASELINE_W = SENSOR_W + 9;
  localparam int unsigned TRIM_W = POWER_W + 1;

  lm_addr_t        addr;
  logic            aligned;
  logic     [ 5:0] core_index;
  logic     [ 2:0] rail_index;
  lm_data_t        core_data;
  logic            core_hit;
  lm_data_t        rail_data;
  logic            rail_hit;
  lm_data_t        scalar_data;
  lm_data_t        core_flags_word[64];
  lm_data_t        baseline_word  [64];
  lm_data_t        own_drop_word  [64];
  lm_data_t        temp_word      [64];
  lm_data_t        core_power_word[64];
  lm_data_t        core_ratio_word[64];
  lm_data_t        rail_flags_word[ 8];
  lm_data_t        l1_word        [ 8];
  lm_data_t        l2_word        [ 8];
  lm_data_t        stretch_word   [ 8];
  lm_data_t        rail_power_word[ 8];
  lm_data_t        rail_tel_word  [ 8];
  lm_data_t        vcode_word     [ 8];
  lm_data_t        need_word      [ 8];
  lm_data_t        rail_ceil_word [ 8];
  lm_data_t        vmodel_word    [ 8];
  lm_data_t        didt_wait_word [ 8];
  lm_data_t        didt_grant_word[ 8];
  lm_data_t        agb_word       [ 8];
  lm_data_t        agb_steps_word [ 8];
  lm_data_t        alert_word     [ 8];
  logic            core_valid;
  logic            rail_valid;
  logic     [63:0] core_sel;
  logic     [ 7:0] rail_sel;
  logic     [ 5:0] core_region;
  logic     [14:0] rail_region;
  logic            scalar_hit;

  assign addr = apb_regs_addr_q;

  // REGIONS
  // Per-core arrays are 0x100-byte blocks and per-rail arrays 0x20-byte blocks.
  assign aligned    = addr[1:0] == 2'b00;
  assign core_index = addr[7:2];
  assign rail_index = addr[4:2];

  // SCALAR REGISTERS
  always_comb begin
    scalar_hit  = 1'b1;
    scalar_data = '0;
    case (addr)
      ADDR_ID: scalar_data = ID_VALUE;
      ADDR_PARAM: begin
        scalar_data[7:0]   = 8'(NUM_CORES);
        scalar_data[11:8]  = 4'(NUM_RAILS);
        scalar_data[15:12] = 4'(SENSOR_W);
        scalar_data[20:16] = 5'(NUM_EVENTS);
        scalar_data[28:24] = 5'(ACT_W);
      end
      ADDR_CYCLE: scalar_data = {16'd0, time_regs_cycle_q};
      ADDR_STAMP: scalar_data = time_regs_stamp_q;
      ADDR_PM_PKG_POWER: scalar_data = {8'd0, pmeter_regs_pub_q.pkg_power};
      ADDR_LIM_BUDGET: scalar_data = {16'd0, limit_regs_pub_q.budget};
      ADDR_LIM_SUB_BUDGET: begin
        scalar_data = {limit_regs_pub_q.burst_budget, limit_regs_pub_q.sust_budget};
      end
      ADDR_LIM_TRIM: begin
        scalar_data = {
          {(DATA_W - TRIM_W) {limit_regs_pub_q.trim[TRIM_W-1]}}, limit_regs_pub_q.trim
        };
      end
      ADDR_LIM_SUST_EWMA: scalar_data = {8'd0, limit_regs_pub_q.sust_ewma};
      ADDR_LIM_BURST_EWMA: scalar_data = {8'd0, limit_regs_pub_q.burst_ewma};
      ADDR_ALLOC_LEVEL: scalar_data = {alloc_regs_pub_q.sum, alloc_regs_pub_q.level};
      ADDR_PKG_FLAGS: begin
        scalar_data[0] = alloc_regs_pub_q.infeasible;
        scalar_data[1] = vfseq_regs_stat_q.boot_done;
      end
      default: scalar_hit = 1'b0;
    endcase
  end

  // PER-CORE WORDS
  // Arrays are laid out for the largest build, and slots past the size
  // parameters read zero and are not decoded.
  for (genvar c = 0; c < 64; c++) begin : g_core
    if (c < int'(NUM_CORES)) begin : g_used
      assign core_flags_word[c] = {
        24'd0,
        vfseq_regs_stat_q.clk_fault[c],
        vfseq_regs_stat_q.clk_busy[c],
        therm_regs_pub_q.fault[c],
        therm_regs_pub_q.crit[c],
        therm_regs_pub_q.high[c],
        therm_regs_pub_q.warn[c],
        snsif_regs_stat_q.warm[c],
        snsif_regs_stat_q.bad[c]
      };
      assign baseline_word[c] = {
        {(DATA_W - BASELINE_W) {snsif_regs_stat_q.baseline[c][BASELINE_W-1]}},
        snsif_regs_stat_q.baseline[c]
      };
      assign own_drop_word[c] = {
        23'd0, snsif_regs_stat_q.own_valid[c], snsif_regs_stat_q.own_drop[c]
      };
      assign temp_word[c] = {18'd0, therm_regs_pub_q.temp[c]};
      assign core_power_word[c] = {8'd0, pmeter_regs_pub_q.core_power[c]};
      assign core_ratio_word[c] = {
        vfseq_regs_stat_q.ratio[c],
        alloc_regs_pub_q.target[c],
        limit_regs_pub_q.therm_ceil[c],
        limit_regs_pub_q.cap[c]
      };
    end else begin : g_unused
      assign core_flags_word[c] = '0;
      assign baseline_word[c]   = '0;
      assign own_drop_word[c]   = '0;
      assign temp_word[c]       = '0;
      assign core_power_word[c] = '0;
      assign core_ratio_word[c] = '0;
    end
  end

  // PER-RAIL WORDS
  for (genvar r = 0; r < 8; r++) begin : g_rail
    if (r < int'(NUM_RAILS)) begin : g_used
      assign rail_flags_word[r] = {
        24'd0,
        agb_regs_stat_q.frozen[r],
        didt_regs_stat_q.violation[r],
        vfseq_regs_stat_q.table_pending[r],
        vfseq_regs_stat_q.vr_fault[r],
        vfseq_regs_stat_q.vr_busy[r],
        pmeter_regs_pub_q.tel_stale[r],
        droop_regs_stat_q.rail_droop[r],
        snsif_regs_stat_q.blind[r]
      };
      assign l1_word[r] = droop_regs_stat_q.l1_events[r];
      assign l2_word[r] = droop_regs_stat_q.l2_events[r];
      assign stretch_word[r] = droop_regs_stat_q.stretch_cycles[r];
      assign rail_power_word[r] = {8'd0, pmeter_regs_pub_q.rail_power[r]};
      assign rail_tel_word[r] = {pmeter_regs_pub_q.gain[r], pmeter_regs_pub_q.rail_curr[r]};
      assign vcode_word[r] = {
        vfseq_regs_stat_q.vcode_target[r],
        vfseq_regs_stat_q.vcode_safe[r],
        vfseq_regs_stat_q.vcode_req[r],
        vfseq_regs_stat_q.vcode_ack[r]
      };
      assign need_word[r] = {24'd0, vfseq_regs_stat_q.need[r]};
      assign rail_ceil_word[r] = {24'd0, limit_regs_pub_q.rail_ceil[r]};
      assign vmodel_word[r] = {4'd0, vfseq_regs_stat_q.vmean[r], 4'd0, vfseq_regs_stat_q.vmodel[r]};
      assign didt_wait_word[r] = {
        8'd0, didt_regs_stat_q.tokens[r], 6'd0, didt_regs_stat_q.worst_wait[r]
      };
      assign didt_grant_word[r] = didt_regs_stat_q.grants[r];
      assign agb_word[r] = {agb_regs_stat_q.count[r], 8'd0, agb_regs_stat_q.offset[r]};
      assign agb_steps_word[r] = {agb_regs_stat_q.steps_down[r], agb_regs_stat_q.steps_up[r]};
      assign alert_word[r] = {
        16'd0,
        valert_regs_ceiling_q[r],
        4'd0,
        valert_regs_stat_q.hold[r],
        valert_regs_stat_q.trip[r],
        valert_regs_stat_q.filtered[r],
        valert_regs_stat_q.alert[r]
      };
    end else begin : g_unused
      assign rail_flags_word[r] = '0;
      assign l1_word[r]         = '0;
      assign l2_word[r]         = '0;
      assign stretch_word[r]    = '0;
      assign rail_power_word[r] = '0;
      assign rail_tel_word[r]   = '0;
      assign vcode_word[r]      = '0;
      assign need_word[r]       = '0;
      assign rail_ceil_word[r]  = '0;
      assign vmodel_word[r]     = '0;
      assign didt_wait_word[r]  = '0;
      assign didt_grant_word[r] = '0;
      assign agb_word[r]        = '0;
      assign agb_steps_word[r]  = '0;
      assign alert_word[r]      = '0;
    end
  end

  // ARRAY MUX
  // The region is decoded one-hot, and one-hot element selects gate each word
  // into an OR.
  assign core_valid = aligned && 32'(core_index) < NUM_CORES;
  assign rail_valid = aligned && 32'(rail_index) < NUM_RAILS;
  assign core_sel   = 64'(1'b1) << core_index;
  assign rail_sel   = 8'(1'b1) << rail_index;

  always_comb begin
    core_region = '0;
    case (addr[15:8])
      ADDR_CORE_FLAGS[15:8]:    core_region[0] = core_valid;
      ADDR_SNS_BASELINE[15:8]:  core_region[1] = core_valid;
      ADDR_THERM_TEMP[15:8]:    core_region[2] = core_valid;
      ADDR_PM_CORE_POWER[15:8]: core_region[3] = core_valid;
      ADDR_CORE_RATIO[15:8]:    core_region[4] = core_valid;
      ADDR_SNS_OWN_DROP[15:8]:  core_region[5] = core_valid;
      default:                  core_region = '0;
    endcase
    core_hit  = |core_region;
    core_data = '0;
    for (int unsigned c = 0; c < 64; c++) begin
      core_data |= core_flags_word[c] & {DATA_W{core_region[0] && core_sel[c]}};
      core_data |= baseline_word[c] & {DATA_W{core_region[1] && core_sel[c]}};
      core_data |= temp_word[c] & {DATA_W{core_region[2] && core_sel[c]}};
      core_data |= core_power_word[c] & {DATA_W{core_region[3] && core_sel[c]}};
      core_data |= core_ratio_word[c] & {DATA_W{core_region[4] && core_sel[c]}};
      core_data |= own_drop_word[c] & {DATA_W{core_region[5] && core_sel[c]}};
    end
  end

  always_comb begin
    rail_region = '0;
    case (addr[15:5])
      ADDR_RAIL_FLAGS[15:5]:           rail_region[0] = rail_valid;
      ADDR_DROOP_L1_EVENTS[15:5]:      rail_region[1] = rail_valid;
      ADDR_DROOP_L2_EVENTS[15:5]:      rail_region[2] = rail_valid;
      ADDR_DROOP_STRETCH_CYCLES[15:5]: rail_region[3] = rail_valid;
      ADDR_PM_RAIL_POWER[15:5]:        rail_region[4] = rail_valid;
      ADDR_PM_RAIL_TEL[15:5]:          rail_region[5] = rail_valid;
      ADDR_VF_RAIL_VCODE[15:5]:        rail_region[6] = rail_valid;
      ADDR_VF_RAIL_NEED[15:5]:         rail_region[7] = rail_valid;
      ADDR_LIM_RAIL_CEIL[15:5]:        rail_region[8] = rail_valid;
      ADDR_VF_RAIL_VMODEL[15:5]:       rail_region[9] = rail_valid;
      ADDR_DIDT_RAIL_WAIT[15:5]:       rail_region[10] = rail_valid;
      ADDR_DIDT_RAIL_GRANTS[15:5]:     rail_region[11] = rail_valid;
      ADDR_AGB_RAIL[15:5]:             rail_region[12] = rail_valid;
      ADDR_AGB_RAIL_STEPS[15:5]:       rail_region[13] = rail_valid;
      ADDR_ALERT_RAIL[15:5]:           rail_region[14] = rail_valid;
      default:                         rail_region = '0;
    endcase
    rail_hit  = |rail_region;
    rail_data = '0;
    for (int unsigned r = 0; r < 8; r++) begin
      rail_data |= rail_flags_word[r] & {DATA_W{rail_region[0] && rail_sel[r]}};
      rail_data |= l1_word[r] & {DATA_W{rail_region[1] && rail_sel[r]}};
      rail_data |= l2_word[r] & {DATA_W{rail_region[2] && rail_sel[r]}};
      rail_data |= stretch_word[r] & {DATA_W{rail_region[3] && rail_sel[r]}};
      rail_data |= rail_power_word[r] & {DATA_W{rail_region[4] && rail_sel[r]}};
      rail_data |= rail_tel_word[r] & {DATA_W{rail_region[5] && rail_sel[r]}};
      rail_data |= vcode_word[r] & {DATA_W{rail_region[6] && rail_sel[r]}};
      rail_data |= need_word[r] & {DATA_W{rail_region[7] && rail_sel[r]}};
      rail_data |= rail_ceil_word[r] & {DATA_W{rail_region[8] && rail_sel[r]}};
      rail_data |= vmodel_word[r] & {DATA_W{rail_region[9] && rail_sel[r]}};
      rail_data |= didt_wait_word[r] & {DATA_W{rail_region[10] && rail_sel[r]}};
      rail_data |= didt_grant_word[r] & {DATA_W{rail_region[11] && rail_sel[r]}};
      rail_data |= agb_word[r] & {DATA_W{rail_region[12] && rail_sel[r]}};
      rail_data |= agb_steps_word[r] & {DATA_W{rail_region[13] && rail_sel[r]}};
      rail_data |= alert_word[r] & {DATA_W{rail_region[14] && rail_sel[r]}};
    end
  end

  assign stat_apb_rsp.hit      = scalar_hit || core_hit || rail_hit;
  assign stat_apb_rsp.writable = 1'b0;
  assign stat_apb_rsp.rdata    = scalar_data | core_data | rail_data;

endmodule
