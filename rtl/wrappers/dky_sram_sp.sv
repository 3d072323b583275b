// Single-port RAM built from flops when small and from ASAP7 fakeram macros otherwise.
module dky_sram_sp #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 20
) (
  input  logic                     clk,
  input  logic                     ram_ce,
  input  logic                     ram_we,
  input  logic [$clog2(DEPTH)-1:0] ram_addr,
  input  logic [WIDTH-1:0]         ram_wdata,
  output logic [WIDTH-1:0]         ram_rdata
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam int SMALL_DEPTH = 256;
  localparam int SMALL_WIDTH = 32;
  localparam int SMALL_ADDR_WIDTH = 8;
  localparam int LARGE_DEPTH = 2048;
  localparam int LARGE_WIDTH = 39;
  localparam int LARGE_ADDR_WIDTH = 11;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_q [DEPTH];

    always_ff @(posedge clk) begin
      if (ram_ce && ram_we) begin
        mem_q[ram_addr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_ce && !ram_we) begin
        ram_rdata <= mem_q[ram_addr];
      end
    end

  end else if (DEPTH <= SMALL_DEPTH) begin : g_small

    localparam int MACROS = (WIDTH + SMALL_WIDTH - 1) / SMALL_WIDTH;
    localparam int TILED_WIDTH = MACROS * SMALL_WIDTH;

    logic [SMALL_ADDR_WIDTH-1:0] macro_addr;
    logic [TILED_WIDTH-1:0]      macro_wdata;
    /* verilator lint_off UNUSEDSIGNAL */
    // Top bits of the last macro are tied off and never read
    logic [TILED_WIDTH-1:0]      macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_addr = SMALL_ADDR_WIDTH'(ram_addr);
    assign macro_wdata = TILED_WIDTH'(ram_wdata);
    assign ram_rdata = macro_rdata[WIDTH-1:0];

    for (genvar macro = 0; macro < MACROS; macro++) begin : g_macro
      fakeram7_256x32 u_ram (
        .clk     (clk),
        .ce_in   (ram_ce),
        .we_in   (ram_we),
        .addr_in (macro_addr),
        .wd_in   (macro_wdata[macro*SMALL_WIDTH+:SMALL_WIDTH]),
        .rd_out  (macro_rdata[macro*SMALL_WIDTH+:SMALL_WIDTH])
      );
    end

  end else if (DEPTH <= LARGE_DEPTH) begin : g_large

    localparam int MACROS = (WIDTH + LARGE_WIDTH - 1) / LARGE_WIDTH;
    localparam int TILED_WIDTH = MACROS * LARGE_WIDTH;

    logic [LARGE_ADDR_WIDTH-1:0] macro_addr;
    logic [TILED_WIDTH-1:0]      macro_wdata;
    /* verilator lint_off UNUSEDSIGNAL */
    // Top bits of the last macro are tied off and never read
    logic [TILED_WIDTH-1:0]      macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_addr = LARGE_ADDR_WIDTH'(ram_addr);
    assign macro_wdata = TILED_WIDTH'(ram_wdata);
    assign ram_rdata = macro_rdata[WIDTH-1:0];

    for (genvar macro = 0; macro < MACROS; macro++) begin : g_macro
      fakeram7_2048x39 u_ram (
        .clk     (clk),
        .ce_in   (ram_ce),
        .we_in   (ram_we),
        .addr_in (macro_addr),
        .wd_in   (macro_wdata[macro*LARGE_WIDTH+:LARGE_WIDTH]),
        .rd_out  (macro_rdata[macro*LARGE_WIDTH+:LARGE_WIDTH])
      );
    end

  end else begin : g_unsupported

    $error("dky_sram_sp: no macro holds %0d words", DEPTH);

  end

endmodule
