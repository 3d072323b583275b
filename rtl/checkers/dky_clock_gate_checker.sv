// Assertions for dky_clock_gate.
module dky_clock_gate_checker (
  input logic clk,
  input logic gated_clk
);

  // The gated clock only moves with the clock, so it cannot glitch
  always @(posedge gated_clk) begin
    gated_rises_with_clock: assert (clk);
  end

  always @(negedge gated_clk) begin
    gated_falls_with_clock: assert (!clk);
  end

endmodule

bind dky_clock_gate dky_clock_gate_checker u_dky_clock_gate_checker (
  .clk       (clk),
  .gated_clk (gated_clk)
);
