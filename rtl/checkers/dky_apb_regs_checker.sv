// Assertions for dky_apb_regs.
module dky_apb_regs_checker
  import dky_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  apb_psel,
  input logic                  apb_penable,
  input logic                  apb_pwrite,
  input logic [APB_ADDR_W-1:0] apb_paddr,
  input logic [APB_DATA_W-1:0] apb_pwdata,
  input logic [3:0]            apb_pstrb,
  input logic [APB_DATA_W-1:0] apb_prdata,
  input logic                  apb_pready,
  input logic                  apb_pslverr,
  input reg_req_t              apb_cfg_req,
  /* verilator lint_off UNUSEDSIGNAL */  // only the ready bit is checked
  input reg_rsp_t              cfg_apb_rsp
  /* verilator lint_on UNUSEDSIGNAL */
);

  // MASTER SEQUENCING
  enable_needs_select: assert property (
    @(posedge clk) disable iff (!rst_n)
    apb_penable |-> apb_psel
  );

  setup_then_access: assert property (
    @(posedge clk) disable iff (!rst_n)
    (apb_psel && !apb_penable) |=> (apb_psel && apb_penable)
  );

  // An access held through reset passes, since apb_pready is low in reset
  access_follows_setup: assert property (
    @(posedge clk) disable iff (!rst_n)
    (apb_psel && apb_penable) |->
        $past(apb_psel && !apb_penable) || $past(apb_psel && apb_penable && !apb_pready)
  );

  // Write data and strobes are held only in a write
  access_held_while_waiting: assert property (
    @(posedge clk) disable iff (!rst_n)
    (apb_psel && apb_penable && !apb_pready) |=>
        (apb_psel && apb_penable && $stable(apb_pwrite) && $stable(apb_paddr)
         && (!apb_pwrite || ($stable(apb_pwdata) && $stable(apb_pstrb))))
  );

  // SLAVE RESPONSE
  quiet_in_reset: assert property (
    @(posedge clk)
    !rst_n |-> (!apb_pready && !apb_pslverr && apb_prdata == '0)
  );

  ready_only_in_access: assert property (
    @(posedge clk) disable iff (!rst_n)
    apb_pready |-> (apb_psel && apb_penable)
  );

  error_only_on_completion: assert property (
    @(posedge clk) disable iff (!rst_n)
    apb_pslverr |-> apb_pready
  );

  // REQUEST HANDOFF
  access_has_request: assert property (
    @(posedge clk) disable iff (!rst_n)
    (apb_psel && apb_penable && $past(rst_n)) |-> apb_cfg_req.valid
  );

  request_held_until_ready: assert property (
    @(posedge clk) disable iff (!rst_n)
    (apb_cfg_req.valid && !cfg_apb_rsp.ready) |=> (apb_cfg_req.valid && $stable(apb_cfg_req))
  );

  request_address_matches: assert property (
    @(posedge clk) disable iff (!rst_n)
    (apb_cfg_req.valid && apb_psel && apb_penable) |->
        (apb_cfg_req.addr[APB_ADDR_W-1:2] == apb_paddr[APB_ADDR_W-1:2]
         && apb_cfg_req.write == apb_pwrite)
  );

endmodule

bind dky_apb_regs dky_apb_regs_checker u_checker (.*);
