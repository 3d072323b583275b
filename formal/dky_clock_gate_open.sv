// Clock gate held open, for proofs that check the gate enable instead.
module dky_clock_gate (
  input  logic clk,
  input  logic cg_enable,
  input  logic test_mode,
  output logic gated_clk
);

  logic unused_enable;

  assign unused_enable = cg_enable ^ test_mode;
  assign gated_clk = clk;

endmodule
