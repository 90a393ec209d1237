// Step state machine of one rail, with its settle count, regulator fault and core requests.

module lm_vfseq_step
  import lm_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   run,
    input  logic                                   enable,
    input  logic                                   rail_droop,
    input  logic                                   table_pending_q,
    input  logic                                   tick_guard_done,
    input  logic                                   lookup_ready,
    input  logic                                   need_new_valid,
    input  logic [       VCODE_W-1:0]              need_new_q,
    input  logic                                   need_new_found_q,
    input  logic [       VCODE_W-1:0]              need_q,
    input  logic [       VCODE_W-1:0]              vreq_q,
    input  logic [       VCODE_W-1:0]              base_floor_q,
    input  logic [       VCODE_W-1:0]              failsafe_vcode,
    input  logic [       VCODE_W-1:0]              boot_vcode,
    input  logic [       VCODE_W-1:0]              vcode_ack_q,
    input  logic [       VCODE_W-1:0]              vcode_safe,
    input  logic                                   vr_busy,
    input  logic                                   vr_late,
    input  logic                                   target_diff,
    input  logic                                   target_diff_q,
    input  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] run_target,
    input  logic [       RATIO_W-1:0]              lowest_ratio,
    input  logic [       RATIO_W-1:0]              effective_failsafe_ratio,
    input  logic [CORES_PER_RAIL-1:0]              core_idle,
    input  logic [CORES_PER_RAIL-1:0]              decrease_set,
    input  logic [CORES_PER_RAIL-1:0]              increase_set,
    input  logic [CORES_PER_RAIL-1:0]              failsafe_set,
    input  logic                                   any_awaited,
    input  logic                                   any_live,
    input  logic [CORES_PER_RAIL-1:0]              up_issue,
    input  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] up_ratio,
    input  logic                                   up_held,
    input  logic                                   queue_busy,
    output logic [CORES_PER_RAIL-1:0]              core_issue,
    output logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] core_issue_ratio,
    output logic                                   vr_issue,
    output logic [       VCODE_W-1:0]              vr_issue_code,
    output logic                                   desired_load,
    output logic                                   desired_clear,
    output logic                                   queue_clear,
    output logic                                   send_allow,
    output logic                                   table_load,                // adopt the new table
    output logic                                   boot_load,
    output logic                                   run_target_en,
    output logic                                   vr_fault_q,
    output logic                                   freq_ready_q,
    output logic                                   boot_done_q
);

  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned SETTLE_W = 4;

  typedef enum logic [3:0] {
    RAIL_OFF,
    RAIL_BOOT_LOAD,
    RAIL_BOOT_ISSUE,
    RAIL_BOOT_FREQ,
    RAIL_BOOT_SETTLE,
    RAIL_BOOT_VOLT,
    RAIL_IDLE,
    RAIL_DOWN,
    RAIL_VDOWN_PREP,
    RAIL_VDOWN,
    RAIL_UP_PREP,
    RAIL_UP_NEED,
    RAIL_UP,
    RAIL_VR_HOLD,
    RAIL_FS_PREP,
    RAIL_FS_VOLT
  } rail_state_e;

  typedef enum logic [2:0] {
    ISSUE_NONE,
    ISSUE_LOWEST,
    ISSUE_DOWN,
    ISSUE_FAILSAFE,
    ISSUE_UP
  } issue_kind_e;

  rail_state_e                state_q;
  rail_state_e                state_d;
  issue_kind_e                issue_kind;

  logic                       pending_start_q;
  logic                       pending_rose;
  logic                       raise_first;
  logic                       vr_fault_set;
  logic                       vr_fault_clear;
  logic        [ VCODE_W-1:0] failsafe_code;
  logic        [ VCODE_W-1:0] boot_code;
  logic        [SETTLE_W-1:0] settle_q;
  logic                       settle_clear;
  logic                       settled;
  logic                       adopt;
  logic                       leave_step;

  // STATE USE
  assign table_load    = (state_q == RAIL_BOOT_LOAD) || adopt;
  assign run_target_en = (state_q == RAIL_IDLE) || (state_q == RAIL_OFF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_start_q <= 1'b0;
    end else if (state_q == RAIL_IDLE) begin
      pending_start_q <= table_pending_q;
    end
  end

  assign pending_rose = table_pending_q && !pending_start_q;

  // CORE REQUESTS
  always_comb begin
    for (int unsigned c = 0; c < CORES_PER_RAIL; c++) begin
      case (issue_kind)
        ISSUE_LOWEST: begin
          core_issue[c]       = core_idle[c];
          core_issue_ratio[c] = lowest_ratio;
        end
        ISSUE_DOWN: begin
          core_issue[c]       = decrease_set[c];
          core_issue_ratio[c] = run_target[c];
        end
        ISSUE_FAILSAFE: begin
          core_issue[c]       = failsafe_set[c];
          core_issue_ratio[c] = effective_failsafe_ratio;
        end
        ISSUE_UP: begin
          core_issue[c]       = up_issue[c];
          core_issue_ratio[c] = up_ratio[c];
        end
        ISSUE_NONE: begin
          core_issue[c]       = 1'b0;
          core_issue_ratio[c] = run_target[c];
        end
        default: begin
          core_issue[c]       = 1'b0;
          core_issue_ratio[c] = run_target[c];
        end
      endcase
    end
  end

  // REGULATOR CODES AND FAULT
  always_comb begin
    failsafe_code = (need_q > failsafe_vcode) ? need_q : failsafe_vcode;
    if (base_floor_q > failsafe_code) begin
      failsafe_code = base_floor_q;
    end
    boot_code = (need_q > boot_vcode) ? need_q : boot_vcode;
    if (base_floor_q > boot_code) begin
      boot_code = base_floor_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vr_fault_q <= 1'b0;
    end else if (vr_fault_set) begin
      vr_fault_q <= 1'b1;
    end else if (vr_fault_clear) begin
      vr_fault_q <= 1'b0;
    end
  end

  // SETTLE COUNTER
  assign settled = (settle_q == SETTLE_W'(SETTLE_CYCLES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_clear || (state_d != state_q)) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // SEQUENCER
  assign leave_step  = target_diff_q || pending_rose;
  assign raise_first = (vreq_q > vcode_ack_q);

  always_comb begin
    state_d        = state_q;
    issue_kind     = ISSUE_NONE;
    vr_issue       = 1'b0;
    vr_issue_code  = vreq_q;
    vr_fault_set   = vr_late && !vr_fault_q;
    vr_fault_clear = 1'b0;
    settle_clear   = 1'b0;
    desired_load   = 1'b0;
    desired_clear  = 1'b0;
    queue_clear    = 1'b0;
    send_allow     = 1'b0;
    adopt          = 1'b0;
    boot_load      = 1'b0;
    case (state_q)
      RAIL_OFF: begin
        if (run && enable) begin
          state_d   = RAIL_BOOT_LOAD;
          boot_load = 1'b1;
        end
      end
      RAIL_BOOT_LOAD: begin
        state_d = RAIL_BOOT_ISSUE;
      end
      RAIL_BOOT_ISSUE: begin
        if (enable) begin
          issue_kind = ISSUE_LOWEST;
          state_d    = RAIL_BOOT_FREQ;
        end
      end
      RAIL_BOOT_FREQ: begin
        if (!any_awaited) begin
          state_d = RAIL_BOOT_SETTLE;
        end
      end
      RAIL_BOOT_SETTLE: begin
        if (settled && enable && lookup_ready) begin
          vr_issue      = 1'b1;
          vr_issue_code = boot_code;
          state_d       = RAIL_BOOT_VOLT;
        end
      end
      RAIL_BOOT_VOLT: begin
        if (vr_late) begin
          state_d = RAIL_VR_HOLD;
        end else if (!vr_busy) begin
          state_d = RAIL_IDLE;
        end
      end
      RAIL_IDLE: begin
        settle_clear = target_diff || target_diff_q;
        if (settled && enable) begin
          if (table_pending_q && tick_guard_done && need_new_valid && need_new_found_q
              && (need_new_q <= vcode_safe) && !vr_busy) begin
            adopt        = 1'b1;
            settle_clear = 1'b1;
          end else if (lookup_ready && ((|decrease_set) || (|increase_set) || (vreq_q != vcode_ack_q))) begin
            issue_kind = ISSUE_DOWN;
            vr_issue   = (vreq_q > vcode_safe);
            state_d    = RAIL_DOWN;
          end
        end
      end
      RAIL_DOWN: begin
        if (vr_late) begin
          state_d = RAIL_VR_HOLD;
        end else if (!any_awaited && !vr_busy) begin
          state_d = RAIL_VDOWN_PREP;
        end
      end
      RAIL_VDOWN_PREP: begin
        if (settled && lookup_ready) begin
          if (leave_step) begin
            state_d = RAIL_IDLE;
          end else if (vreq_q < vcode_ack_q) begin
            // A fail-safe request of a core that recovers from a clock fault
            // is a frequency decrease too, so it holds the voltage decrease.
            if (enable && !rail_droop && !any_live) begin
              vr_issue = 1'b1;
              state_d  = RAIL_VDOWN;
            end
          end else begin
            state_d = RAIL_UP_PREP;
          end
        end
      end
      RAIL_VDOWN: begin
        if (vr_late) begin
          state_d = RAIL_VR_HOLD;
        end else if (!vr_busy) begin
          state_d = RAIL_UP_PREP;
        end
      end
      RAIL_UP_PREP: begin
        if (settled && lookup_ready) begin
          if (leave_step || !(|increase_set) || raise_first) begin
            state_d = RAIL_IDLE;
          end else begin
            desired_load = 1'b1;
            state_d      = RAIL_UP_NEED;
          end
        end
      end
      RAIL_UP_NEED: begin
        if (settled) begin
          if (!queue_busy) begin
            desired_clear = 1'b1;
            state_d       = RAIL_UP;
          end else if ((leave_step || raise_first) && up_held) begin
            // A raise of Vreq while droop holds the queue is an offset step
            // up, which may be what ends the droop, so the queue is abandoned
            // and the raise goes out at the boundary.
            desired_clear = 1'b1;
            queue_clear   = 1'b1;
            state_d       = RAIL_UP;
          end else begin
            issue_kind = ISSUE_UP;
            send_allow = enable && !up_held;
          end
        end
      end
      RAIL_UP: begin
        if (!any_awaited) begin
          state_d = RAIL_IDLE;
        end
      end
      RAIL_VR_HOLD: begin
        if (enable) begin
          issue_kind = ISSUE_FAILSAFE;
        end
        if (!vr_busy) begin
          state_d = RAIL_FS_PREP;
        end
      end
      RAIL_FS_PREP: begin
        if (enable) begin
          issue_kind = ISSUE_FAILSAFE;
        end
        settle_clear = any_awaited || (|failsafe_set);
        // The settle count sees a new fail-safe decrease a cycle late, so the
        // code also waits for the clock requests of this very cycle.
        if (settled && enable && lookup_ready && !any_live && !(|failsafe_set)) begin
          if (failsafe_code == vcode_ack_q) begin
            vr_fault_clear = 1'b1;
            state_d        = RAIL_IDLE;
          end else if ((failsafe_code > vcode_ack_q) || !rail_droop) begin
            vr_issue      = 1'b1;
            vr_issue_code = failsafe_code;
            state_d       = RAIL_FS_VOLT;
          end
        end
      end
      RAIL_FS_VOLT: begin
        if (vr_late) begin
          state_d = RAIL_VR_HOLD;
        end else if (!vr_busy) begin
          vr_fault_clear = 1'b1;
          state_d        = RAIL_IDLE;
        end
      end
      default: state_d = RAIL_OFF;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RAIL_OFF;
    end else begin
      state_q <= state_d;
    end
  end

  // BRING-UP FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_ready_q <= 1'b0;
      boot_done_q  <= 1'b0;
    end else begin
      if (state_q == RAIL_BOOT_SETTLE) begin
        freq_ready_q <= 1'b1;
      end
      if (state_q == RAIL_IDLE) begin
        boot_done_q <= 1'b1;
      end
    end
  end

endmodule
