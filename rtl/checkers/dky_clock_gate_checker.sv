// Assertions for dky_clock_gate.
module dky_clock_gate_checker (
  input logic clk,
  input logic gated_clk
);

  // The gated clock only moves with the clock, so it cannot glitch. One
  // process takes both edges, because the gate is bound in every instance and
  // each process adds to the simulator's cost per cycle.
  always @(gated_clk) begin
    gated_moves_with_clock: assert (gated_clk === clk);
  end

endmodule

bind dky_clock_gate dky_clock_gate_checker u_dky_clock_gate_checker (
  .clk       (clk),
  .gated_clk (gated_clk)
);
