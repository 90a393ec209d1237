// APB4 slave front end of the register file, one wait state on every transfer.

module lm_regs_apb
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic         [  APB_ADDR_W-1:0] apb_paddr,
    input  logic                            apb_psel,
    input  logic                            apb_pwrite,
    input  logic         [  APB_DATA_W-1:0] apb_pwdata,
    input  logic         [APB_DATA_W/8-1:0] apb_pstrb,
    output logic         [  APB_DATA_W-1:0] apb_prdata,
    output logic                            apb_pready,
    output logic                            apb_pslverr,
    output lm_regs_req_t                    apb_regs_req_q,
    input  lm_regs_rsp_t                    regs_apb_rsp,
    output logic                            apb_regs_write_try,
    output logic                            apb_regs_read_try,
    output logic                            apb_regs_write_q
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ACCESS,
    ST_DONE
  } state_e;

  state_e                    state_q;
  state_e                    state_d;
  logic                      capture_en;
  logic                      addr_write_q;
  lm_addr_t                  addr_q;
  lm_data_t                  wdata_q;
  logic                      strb_full_q;
  logic                      error;
  logic     [APB_DATA_W-1:0] prdata_q;
  logic                      pready_q;
  logic                      pslverr_q;
  logic                      write_q;
  logic                      read_ok;

  // TRANSFER STATE
  // Any idle cycle with psel starts a transfer, so an access phase left open
  // by a reset is served from the start and penable is not needed.
  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE:   if (apb_psel) state_d = ST_ACCESS;
      ST_ACCESS: state_d = ST_DONE;
      ST_DONE:   state_d = ST_IDLE;
      default:   state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // REQUEST CAPTURE
  assign capture_en = (state_q == ST_IDLE) && apb_psel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_write_q <= 1'b0;
      addr_q       <= '0;
      wdata_q      <= '0;
      strb_full_q  <= 1'b0;
    end else if (capture_en) begin
      addr_write_q <= apb_pwrite;
      addr_q       <= apb_paddr;
      wdata_q      <= apb_pwdata;
      strb_full_q  <= &apb_pstrb;
    end
  end

  assign apb_regs_req_q.addr = addr_q;
  assign apb_regs_req_q.wdata = wdata_q;

  // ERROR DECISION
  assign error = !regs_apb_rsp.hit || (addr_write_q && (!regs_apb_rsp.writable || !strb_full_q));

  assign apb_regs_write_try = (state_q == ST_ACCESS) && addr_write_q && strb_full_q;
  assign read_ok = (state_q == ST_ACCESS) && !addr_write_q && !error;
  assign apb_regs_read_try = (state_q == ST_ACCESS) && !addr_write_q;

  // RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q  <= '0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      write_q   <= 1'b0;
    end else begin
      prdata_q  <= read_ok ? regs_apb_rsp.rdata : '0;
      pready_q  <= (state_q == ST_ACCESS);
      pslverr_q <= (state_q == ST_ACCESS) && error;
      write_q   <= (state_q == ST_ACCESS) && addr_write_q && !error;
    end
  end

  assign apb_prdata       = prdata_q;
  assign apb_pready       = pready_q;
  assign apb_pslverr      = pslverr_q;
  assign apb_regs_write_q = write_q;

endmodule
