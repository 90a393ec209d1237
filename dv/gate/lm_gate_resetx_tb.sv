// Reset check of the gate-level netlist, every flop starting at X.

`timescale 1ns / 1ps

module lm_gate_resetx_tb
  import lm_pkg::*;
;

  localparam realtime ClockHalf = 0.938;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned SettleCycles = 32;
  localparam int unsigned ReadTimeout = 64;
  localparam int unsigned ReportMax = 20;

  // Register addresses, one hex word a line, from +regs=FILE
  localparam int unsigned MaxAddresses = 4096;
  logic [APB_ADDR_W-1:0] address_list[MaxAddresses];

  // PORTS
  logic                                           clk;
  logic                                           rst_n;
  logic                                           test_mode;
  logic           [            APB_ADDR_W-1:0]    apb_paddr;
  logic                                           apb_psel;
  logic                                           apb_penable;
  logic                                           apb_pwrite;
  logic           [            APB_DATA_W-1:0]    apb_pwdata;
  logic           [          APB_DATA_W/8-1:0]    apb_pstrb;
  logic           [                       2:0]    apb_pprot;
  logic           [            APB_DATA_W-1:0]    apb_prdata;
  logic                                           apb_pready;
  logic                                           apb_pslverr;
  logic                                           lm_irq;
  logic           [NUM_CORES-1:0][SENSOR_W-1:0]   sns_lm_code;
  logic           [NUM_CORES-1:0][THROTTLE_W-1:0] lm_core_throttle;
  logic           [NUM_CORES-1:0]                 lm_core_stretch;
  logic           [NUM_CORES-1:0][  NUM_WAKE-1:0] core_lm_wake_req;
  logic           [NUM_CORES-1:0][  NUM_WAKE-1:0] lm_core_wake_gnt;
  logic                                           lm_core_act_snap;
  logic           [           EVENT_IDX_W-1:0]    lm_core_act_idx;
  logic           [NUM_CORES-1:0][     ACT_W-1:0] core_lm_act_count;
  logic           [NUM_CORES-1:0][   RATIO_W-1:0] lm_clk_ratio;
  logic           [NUM_CORES-1:0]                 lm_clk_req;
  logic           [NUM_CORES-1:0]                 clk_lm_ack;
  logic           [NUM_CORES-1:0][   THERM_W-1:0] therm_lm_code;
  logic           [NUM_RAILS-1:0][   VCODE_W-1:0] lm_vr_code;
  logic           [NUM_RAILS-1:0][    SLEW_W-1:0] lm_vr_slew;
  logic           [NUM_RAILS-1:0]                 lm_vr_req;
  logic           [NUM_RAILS-1:0]                 vr_lm_ack;
  logic           [NUM_RAILS-1:0]                 vr_lm_tel_valid;
  logic           [NUM_RAILS-1:0][     TEL_W-1:0] vr_lm_tel_volt;
  logic           [NUM_RAILS-1:0][     TEL_W-1:0] vr_lm_tel_curr;
  logic           [NUM_RAILS-1:0]                 vr_lm_alert;
  logic           [NUM_RAILS-1:0][  OFFSET_W-1:0] fuse_lm_vf_offset;
  logic           [NUM_RAILS-1:0][  OFFSET_W-1:0] fuse_lm_agb_min;
  logic           [NUM_RAILS-1:0][  OFFSET_W-1:0] fuse_lm_agb_max;

  lm_top u_top (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_mode        (test_mode),
      .apb_paddr        (apb_paddr),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .lm_irq           (lm_irq),
      .sns_lm_code      (sns_lm_code),
      .lm_core_throttle (lm_core_throttle),
      .lm_core_stretch  (lm_core_stretch),
      .core_lm_wake_req (core_lm_wake_req),
      .lm_core_wake_gnt (lm_core_wake_gnt),
      .lm_core_act_snap (lm_core_act_snap),
      .lm_core_act_idx  (lm_core_act_idx),
      .core_lm_act_count(core_lm_act_count),
      .lm_clk_ratio     (lm_clk_ratio),
      .lm_clk_req       (lm_clk_req),
      .clk_lm_ack       (clk_lm_ack),
      .therm_lm_code    (therm_lm_code),
      .lm_vr_code       (lm_vr_code),
      .lm_vr_slew       (lm_vr_slew),
      .lm_vr_req        (lm_vr_req),
      .vr_lm_ack        (vr_lm_ack),
      .vr_lm_tel_valid  (vr_lm_tel_valid),
      .vr_lm_tel_volt   (vr_lm_tel_volt),
      .vr_lm_tel_curr   (vr_lm_tel_curr),
      .vr_lm_alert      (vr_lm_alert),
      .fuse_lm_vf_offset(fuse_lm_vf_offset),
      .fuse_lm_agb_min  (fuse_lm_agb_min),
      .fuse_lm_agb_max  (fuse_lm_agb_max)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = ~clk;
  end

  // OUTPUT CHECK
  int unsigned x_outputs;

  task automatic check_output(input string name, input logic value_has_x);
    if (value_has_x) begin
      x_outputs++;
      $display("resetx: output %s holds X after reset", name);
    end
  endtask

  task automatic check_outputs();
    check_output("apb_prdata", $isunknown(apb_prdata));
    check_output("apb_pready", $isunknown(apb_pready));
    check_output("apb_pslverr", $isunknown(apb_pslverr));
    check_output("lm_irq", $isunknown(lm_irq));
    check_output("lm_core_throttle", $isunknown(lm_core_throttle));
    check_output("lm_core_stretch", $isunknown(lm_core_stretch));
    check_output("lm_core_wake_gnt", $isunknown(lm_core_wake_gnt));
    check_output("lm_core_act_snap", $isunknown(lm_core_act_snap));
    check_output("lm_core_act_idx", $isunknown(lm_core_act_idx));
    check_output("lm_clk_ratio", $isunknown(lm_clk_ratio));
    check_output("lm_clk_req", $isunknown(lm_clk_req));
    check_output("lm_vr_code", $isunknown(lm_vr_code));
    check_output("lm_vr_slew", $isunknown(lm_vr_slew));
    check_output("lm_vr_req", $isunknown(lm_vr_req));
  endtask

  // APB READ
  // Inputs change on the falling edge, so the zero-delay netlist never sees
  // them move with the clock.
  string list_file;
  int unsigned listed;
  int unsigned reads;
  int unsigned x_reads;
  int unsigned error_reads;
  int unsigned timeouts;

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr);
    int unsigned waited;
    @(negedge clk);
    apb_paddr   = addr;
    apb_pwrite  = 1'b0;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    @(negedge clk);
    apb_penable = 1'b1;
    waited = 0;
    @(posedge clk);
    while (apb_pready !== 1'b1 && waited < ReadTimeout) begin
      waited++;
      @(posedge clk);
    end
    reads++;
    if (waited == ReadTimeout) begin
      timeouts++;
      if (timeouts + x_reads <= ReportMax) begin
        $display("resetx: read of 0x%04h has no PREADY after %0d cycles", addr, ReadTimeout);
      end
    end else if ($isunknown(apb_prdata) || $isunknown(apb_pslverr)) begin
      x_reads++;
      if (timeouts + x_reads <= ReportMax) begin
        $display("resetx: read of 0x%04h returns %h with PSLVERR %b", addr, apb_prdata,
                 apb_pslverr);
      end
    end else if (apb_pslverr) begin
      error_reads++;
    end
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  // SEQUENCE
  initial begin
    x_outputs = 0;
    reads = 0;
    x_reads = 0;
    error_reads = 0;
    timeouts = 0;

    // Every input is driven from time 0
    rst_n = 1'b0;
    test_mode = 1'b0;
    apb_paddr = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_pwdata = '0;
    apb_pstrb = '1;
    apb_pprot = '0;
    sns_lm_code = '1;
    core_lm_wake_req = '0;
    core_lm_act_count = '0;
    clk_lm_ack = '0;
    therm_lm_code = '0;
    vr_lm_ack = '0;
    vr_lm_tel_valid = '0;
    vr_lm_tel_volt = '0;
    vr_lm_tel_curr = '0;
    vr_lm_alert = '0;
    fuse_lm_vf_offset = '0;
    fuse_lm_agb_min = '0;
    fuse_lm_agb_max = '0;

    // Reset
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (SettleCycles) @(negedge clk);
    check_outputs();
    $display("resetx: reset released, outputs checked at %0t", $time);
    $fflush();

    // Register map
    for (int unsigned index = 0; index < MaxAddresses; index++) begin
      address_list[index] = 'x;
    end
    if (!$value$plusargs("regs=%s", list_file)) begin
      $display("resetx: no +regs=FILE given");
      $display("resetx: FAIL");
      $finish;
    end
    $readmemh(list_file, address_list);
    listed = 0;
    while (listed < MaxAddresses && !$isunknown(address_list[listed])) begin
      listed++;
    end
    for (int unsigned index = 0; index < listed; index++) begin
      apb_read(address_list[index]);
      if (index % 64 == 63) begin
        $display("resetx: %0d reads by %0t", index + 1, $time);
        $fflush();
      end
    end
    check_outputs();

    $display("resetx: %0d output checks with X, %0d reads, %0d with X, %0d without PREADY, %0d PSLVERR",
             x_outputs, reads, x_reads, timeouts, error_reads);
    if (x_outputs == 0 && x_reads == 0 && timeouts == 0 && listed > 0 && reads == listed) begin
      $display("resetx: PASS");
    end else begin
      $display("resetx: FAIL");
    end
    $finish;
  end

endmodule
