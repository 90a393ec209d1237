// Serial need and fmax lookups on one V-F table, one binary search at a time.

module lm_vfseq_lookup
  import lm_pkg::*;
#(
    parameter int unsigned                NUM_JOBS = 2,
    parameter logic        [NUM_JOBS-1:0] JOB_FMAX = '0  // fmax lookup, else need
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              pipe_en,
    input  logic                              flush,       // the table changed
    input  logic [VF_POINTS-1:0][RATIO_W-1:0] vf_ratio,
    input  logic [VF_POINTS-1:0][VCODE_W-1:0] vf_vcode,
    input  logic [ OFFSET_W-1:0]              vf_offset,
    input  logic [ NUM_JOBS-1:0][RATIO_W-1:0] job_key,     // ratio of a need, code of an fmax
    input  logic [ NUM_JOBS-1:0]              load,        // take a result computed elsewhere
    input  logic [  RATIO_W-1:0]              load_key,
    input  logic [  RATIO_W-1:0]              load_value,
    input  logic                              load_found,
    output logic [ NUM_JOBS-1:0][RATIO_W-1:0] result_q,
    output logic [ NUM_JOBS-1:0]              found_q,     // some point passed
    output logic [ NUM_JOBS-1:0]              valid
);

  localparam int unsigned INDEX_W = $clog2(VF_POINTS);
  localparam int unsigned SUM_W = VCODE_W + 2;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned FINAL_STEP = INDEX_W;
  localparam int unsigned JOB_W = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;
  localparam logic [INDEX_W-1:0] TOP_BIT = INDEX_W'(1) << (INDEX_W - 1);

  typedef enum logic [0:0] {
    ENGINE_IDLE,
    ENGINE_BUSY
  } engine_state_e;

  engine_state_e                             state_q;
  logic          [   JOB_W-1:0]              job_q;
  logic          [  STEP_W-1:0]              step_q;
  logic          [ INDEX_W-1:0]              index_q;
  logic          [ RATIO_W-1:0]              key_q;
  logic          [NUM_JOBS-1:0][RATIO_W-1:0] job_key_q;
  logic          [NUM_JOBS-1:0]              done_q;
  logic          [NUM_JOBS-1:0]              dirty;
  logic                                      fmax_mode;
  logic          [ INDEX_W-1:0]              probe;
  logic          [ INDEX_W-1:0]              point;
  logic          [ RATIO_W-1:0]              point_ratio;
  logic          [ VCODE_W-1:0]              point_vcode;
  logic signed   [   SUM_W-1:0]              point_sum;
  logic          [ VCODE_W-1:0]              point_need;
  logic                                      point_ok;
  logic                                      final_step;
  logic                                      busy;
  logic          [NUM_JOBS-1:0]              pick;
  logic                                      start;
  logic          [   JOB_W-1:0]              start_job;
  logic                                      start_found;
  logic          [ RATIO_W-1:0]              lookup_result;

  // JOB STATE
  // A job is valid while its result was computed on the present table for
  // the key it sees now, so a changed key makes it dirty at once.
  always_comb begin
    for (int unsigned j = 0; j < NUM_JOBS; j++) begin
      valid[j] = done_q[j] && !flush && (job_key_q[j] == job_key[j]);
      dirty[j] = !valid[j];
      pick[j]  = dirty[j] && !(busy && (JOB_W'(j) == job_q));
    end
  end

  // NEXT JOB
  // Round robin from the job after the last one, so every dirty job is served
  // within one pass. The next job starts in the final step of the last one,
  // which is left out of the pick and comes round again if its key moved.
  assign busy = (state_q == ENGINE_BUSY);

  always_comb begin
    start_found = 1'b0;
    start_job   = '0;
    for (int unsigned j = 0; j < NUM_JOBS; j++) begin
      if (!start_found && pick[j] && (JOB_W'(j) > job_q)) begin
        start_found = 1'b1;
        start_job   = JOB_W'(j);
      end
    end
    for (int unsigned j = 0; j < NUM_JOBS; j++) begin
      if (!start_found && pick[j]) begin
        start_found = 1'b1;
        start_job   = JOB_W'(j);
      end
    end
  end

  assign start       = pipe_en && (!busy || final_step) && start_found && !flush;

  // PROBE
  // The search runs on the point index for an fmax and on its complement for
  // a need, so both look for the last point that passes from the low end.
  assign fmax_mode   = JOB_FMAX[job_q];
  assign final_step  = (step_q == STEP_W'(FINAL_STEP));
  assign probe       = final_step ? index_q : (index_q | (TOP_BIT >> step_q));
  assign point       = fmax_mode ? probe : ~probe;
  assign point_ratio = vf_ratio[point];
  assign point_vcode = vf_vcode[point];
  assign point_sum   = $signed({2'b00, point_vcode}) + SUM_W'($signed(vf_offset));

  // With no passing point the final probe fails, so found_q is low and the
  // result is 0 for an fmax and 255 for a need.
  always_comb begin
    if (point_sum < 0) begin
      point_need = '0;
    end else if (point_sum > $signed(SUM_W'({VCODE_W{1'b1}}))) begin
      point_need = '1;
    end else begin
      point_need = point_sum[VCODE_W-1:0];
    end
    point_ok = fmax_mode ? (point_need <= key_q) : (point_ratio >= key_q);
    if (fmax_mode) begin
      lookup_result = point_ok ? point_ratio : '0;
    end else begin
      lookup_result = point_ok ? point_need : '1;
    end
  end

  // ENGINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENGINE_IDLE;
      job_q   <= '0;
      step_q  <= '0;
      index_q <= '0;
      key_q   <= '0;
    end else if (flush) begin
      state_q <= ENGINE_IDLE;
    end else if (start) begin
      state_q <= ENGINE_BUSY;
      job_q   <= start_job;
      step_q  <= '0;
      index_q <= '0;
      key_q   <= job_key[start_job];
    end else if (busy) begin
      if (final_step) begin
        state_q <= ENGINE_IDLE;
      end else begin
        step_q <= step_q + 1'b1;
        if (point_ok) begin
          index_q <= probe;
        end
      end
    end
  end

  // RESULTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q    <= '0;
      job_key_q <= '0;
      result_q  <= '0;
      found_q   <= '0;
    end else begin
      if (flush) begin
        done_q <= '0;
      end else begin
        if (start) begin
          done_q[start_job]    <= 1'b0;
          job_key_q[start_job] <= job_key[start_job];
        end
        if (busy && final_step) begin
          done_q[job_q]   <= 1'b1;
          result_q[job_q] <= lookup_result;
          found_q[job_q]  <= point_ok;
        end
      end
      for (int unsigned j = 0; j < NUM_JOBS; j++) begin
        if (load[j]) begin
          done_q[j]    <= 1'b1;
          job_key_q[j] <= load_key;
          result_q[j]  <= load_value;
          found_q[j]   <= load_found;
        end
      end
    end
  end

endmodule
