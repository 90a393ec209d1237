// Regulator telemetry capture, staleness count and per-tick samples.

module lm_pmeter_tel
  import lm_pkg::*;
(
    input  logic                            clk,
    input  logic                            clk_gated,
    input  logic                            rst_n,
    input  logic                            regs_units_tick_q,
    input  logic                            start_q,
    input  logic [          7:0]            tel_timeout,
    input  logic [NUM_RAILS-1:0]            vr_lm_tel_valid,
    input  logic [NUM_RAILS-1:0][TEL_W-1:0] vr_lm_tel_volt,
    input  logic [NUM_RAILS-1:0][TEL_W-1:0] vr_lm_tel_curr,
    output logic [NUM_RAILS-1:0][TEL_W-1:0] volt_sample_q,
    output logic [NUM_RAILS-1:0][TEL_W-1:0] curr_sample_q,
    output logic [NUM_RAILS-1:0]            stale_sample_q
);

  localparam int unsigned MISS_W = 8;

  // CAPTURE
  logic [NUM_RAILS-1:0][ TEL_W-1:0] volt_q;
  logic [NUM_RAILS-1:0][ TEL_W-1:0] curr_q;
  logic [NUM_RAILS-1:0]             seen_q;
  logic [NUM_RAILS-1:0][MISS_W-1:0] miss_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      volt_q <= '0;
      curr_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (vr_lm_tel_valid[r]) begin
          volt_q[r] <= vr_lm_tel_volt[r];
          curr_q[r] <= vr_lm_tel_curr[r];
        end
      end
    end
  end

  // MISS COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
      miss_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (regs_units_tick_q) begin
          seen_q[r] <= 1'b0;
          if (seen_q[r] || vr_lm_tel_valid[r]) begin
            miss_q[r] <= '0;
          end else if (miss_q[r] != '1) begin
            miss_q[r] <= miss_q[r] + 1'b1;
          end
        end else if (vr_lm_tel_valid[r]) begin
          seen_q[r] <= 1'b1;
        end
      end
    end
  end

  // SAMPLES
  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      volt_sample_q <= '0;
      curr_sample_q <= '0;
    end else if (regs_units_tick_q) begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        volt_sample_q[r] <= vr_lm_tel_valid[r] ? vr_lm_tel_volt[r] : volt_q[r];
        curr_sample_q[r] <= vr_lm_tel_valid[r] ? vr_lm_tel_curr[r] : curr_q[r];
      end
    end
  end

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      stale_sample_q <= '0;
    end else if (start_q) begin
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        stale_sample_q[r] <= tel_timeout != '0 && miss_q[r] >= tel_timeout;
      end
    end
  end

endmodule
