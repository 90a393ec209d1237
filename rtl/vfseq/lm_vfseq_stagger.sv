// Queue of the frequency increases of one rail, served one core at a time.

module lm_vfseq_stagger
  import lm_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [       CYCLE_W-1:0]              incr_spacing,
    input  logic [       RATIO_W-1:0]              incr_step,
    input  logic                                   queue_load,
    input  logic [CORES_PER_RAIL-1:0]              queue_init,
    input  logic                                   queue_clear,
    input  logic                                   send_allow,    // rail may request increases
    input  logic [CORES_PER_RAIL-1:0]              core_idle,
    input  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] core_ratio,
    input  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] desired,
    input  logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] target,
    output logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] step_cap,
    output logic [CORES_PER_RAIL-1:0]              up_issue,
    output logic [CORES_PER_RAIL-1:0][RATIO_W-1:0] up_ratio,
    output logic                                   queue_busy
);
  localparam int unsigned INDEX_W = (CORES_PER_RAIL > 1) ? $clog2(CORES_PER_RAIL) : 1;

  logic [CORES_PER_RAIL-1:0][RATIO_W:0] step_sum;
  logic [CORES_PER_RAIL-1:0]            queue_q;
  logic [CORES_PER_RAIL-1:0]            queue_leave;
  logic                                 queue_en;
  logic                                 pick_found;
  logic [       INDEX_W-1:0]            pick_index;
  logic [CORES_PER_RAIL-1:0]            pick_q;
  logic [CORES_PER_RAIL-1:0]            head;
  logic [CORES_PER_RAIL-1:0]            ready;
  logic                                 paced;
  logic                                 spaced;
  logic                                 decide;
  logic [       CYCLE_W-1:0]            since_q;
  logic                                 since_en;
  logic                                 sent;

  // STEP LIMIT AND REQUEST RATIO
  always_comb begin
    for (int unsigned c = 0; c < CORES_PER_RAIL; c++) begin
      step_sum[c] = {1'b0, core_ratio[c]} + {1'b0, incr_step};
      if ((incr_step == '0) || step_sum[c][RATIO_W]) begin
        step_cap[c] = '1;
      end else begin
        step_cap[c] = step_sum[c][RATIO_W-1:0];
      end

      up_ratio[c] = desired[c];
      if (target[c] < up_ratio[c]) begin
        up_ratio[c] = target[c];
      end
      if (step_cap[c] < up_ratio[c]) begin
        up_ratio[c] = step_cap[c];
      end
      ready[c] = core_idle[c] && (up_ratio[c] > core_ratio[c]);
    end
  end

  // HEAD OF THE QUEUE
  // The pick is one cycle old, so a core that has just left still sits in it
  // for a cycle. Masking with the queue drops that stale pick, and a pick
  // still in the queue is its lowest index because the queue only shrinks.
  lm_first_set #(
      .WIDTH  (CORES_PER_RAIL),
      .INDEX_W(INDEX_W)
  ) u_pick (
      .bits (queue_q),
      .found(pick_found),
      .index(pick_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q <= '0;
    end else begin
      for (int unsigned c = 0; c < CORES_PER_RAIL; c++) begin
        pick_q[c] <= !queue_load && pick_found && (pick_index == INDEX_W'(c));
      end
    end
  end

  assign head   = pick_q & queue_q;

  // SPACING
  assign paced  = (incr_spacing != '0);
  assign spaced = (since_q >= incr_spacing);
  assign decide = send_allow && spaced;

  always_comb begin
    for (int unsigned c = 0; c < CORES_PER_RAIL; c++) begin
      if (paced) begin
        queue_leave[c] = decide && head[c];
      end else begin
        queue_leave[c] = send_allow && queue_q[c];
      end
      up_issue[c] = queue_leave[c] && ready[c];
    end
  end

  assign sent     = |up_issue;
  assign since_en = sent || (since_q != '1);

  // Saturated from reset, so the first increase after bring-up is not held.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '1;
    end else if (since_en) begin
      since_q <= sent ? CYCLE_W'(1) : since_q + 1'b1;
    end
  end

  // QUEUE
  assign queue_en = queue_load || queue_clear || (|queue_leave);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
    end else if (queue_en) begin
      if (queue_load) begin
        queue_q <= queue_init;
      end else if (queue_clear) begin
        queue_q <= '0;
      end else begin
        queue_q <= queue_q & ~queue_leave;
      end
    end
  end

  assign queue_busy = |queue_q;

endmodule
