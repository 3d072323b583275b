// Clock gates of the three copies of a set of triplicated registers.
module dky_tmr_copy_gates #(
  parameter int NUM_REGS = 1
) (
  input  logic                     clk,
  input  logic                     test_mode,
  input  logic [NUM_REGS-1:0][2:0] tmr_copy_write,
  output logic [2:0]               tmr_copy_clk
);

  logic [2:0] copy_enable;

  // A copy clocks when any register writes it, for a load or a scrub
  always_comb begin
    copy_enable = '0;
    for (int index = 0; index < NUM_REGS; index++) begin
      copy_enable |= tmr_copy_write[index];
    end
  end

  for (genvar copy = 0; copy < 3; copy++) begin : g_copy
    dky_clock_gate u_gate (
      .clk       (clk),
      .cg_enable (copy_enable[copy]),
      .test_mode (test_mode),
      .gated_clk (tmr_copy_clk[copy])
    );
  end

endmodule
