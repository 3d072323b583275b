// Assertions for dky_sram_sp.
module dky_sram_sp_checker #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 20
) (
  input logic                     clk,
  input logic                     ram_ce,
  input logic                     ram_we,
  input logic [$clog2(DEPTH)-1:0] ram_addr,
  input logic [WIDTH-1:0]         ram_rdata
);

  control_known: assert property (
    @(posedge clk)
    !$isunknown(ram_ce) && (ram_ce -> !$isunknown({ram_we, ram_addr}))
  );

  address_in_range: assert property (
    @(posedge clk)
    ram_ce |-> int'(ram_addr) < DEPTH
  );

  read_data_held: assert property (
    @(posedge clk)
    !(ram_ce && !ram_we) |=> $stable(ram_rdata)
  );

endmodule

bind dky_sram_sp dky_sram_sp_checker #(
  .DEPTH (DEPTH),
  .WIDTH (WIDTH)
) u_dky_sram_sp_checker (
  .clk       (clk),
  .ram_ce    (ram_ce),
  .ram_we    (ram_we),
  .ram_addr  (ram_addr),
  .ram_rdata (ram_rdata)
);
