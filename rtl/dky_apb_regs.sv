// APB4 slave that hands each access to the register block as one request.
module dky_apb_regs
  import dky_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  apb_psel,
  input  logic                  apb_penable,
  input  logic                  apb_pwrite,
  /* verilator lint_off UNUSEDSIGNAL */  // byte address bits are ignored
  input  logic [APB_ADDR_W-1:0] apb_paddr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [APB_DATA_W-1:0] apb_pwdata,
  input  logic [3:0]            apb_pstrb,
  /* verilator lint_off UNUSEDSIGNAL */  // protection is ignored
  input  logic [2:0]            apb_pprot,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [APB_DATA_W-1:0] apb_prdata,
  output logic                  apb_pready,
  output logic                  apb_pslverr,
  output reg_req_t              apb_cfg_req,
  input  reg_rsp_t              cfg_apb_rsp
);

  localparam int BYTE_ADDR_W = 2;

  reg_req_t request_q;
  logic     first_cycle_q;  // first cycle after reset
  logic     setup_phase;
  logic     complete;

  // FIRST CYCLE AFTER RESET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_cycle_q <= 1'b1;
    end else if (first_cycle_q) begin
      first_cycle_q <= 1'b0;
    end
  end

  // REQUEST
  // Reset cuts the setup phase of an access that the master holds through it, so the first
  // cycle after reset stands in for that setup phase
  assign setup_phase = apb_psel && (!apb_penable || first_cycle_q) && !request_q.valid;
  assign complete = request_q.valid && cfg_apb_rsp.ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q.valid <= 1'b0;
    end else if (setup_phase) begin
      request_q.valid <= 1'b1;
    end else if (complete) begin
      request_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q.write <= 1'b0;
      request_q.addr <= '0;
      request_q.wdata <= '0;
      request_q.wstrb <= '0;
    end else if (setup_phase) begin
      request_q.write <= apb_pwrite;
      request_q.addr <= {apb_paddr[APB_ADDR_W-1:BYTE_ADDR_W], BYTE_ADDR_W'(0)};
      request_q.wdata <= apb_pwrite ? apb_pwdata : '0;
      request_q.wstrb <= apb_pwrite ? apb_pstrb : '0;
    end
  end

  assign apb_cfg_req = request_q;

  // RESPONSE
  assign apb_pready = complete;
  assign apb_prdata = complete ? cfg_apb_rsp.rdata : '0;
  assign apb_pslverr = complete && cfg_apb_rsp.slverr;

endmodule
