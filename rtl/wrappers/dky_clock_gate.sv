// Integrated clock gate with a test override.
module dky_clock_gate (
  input  logic clk,
  input  logic cg_enable,
  input  logic test_mode,
  output logic gated_clk
);

`ifdef SYNTHESIS

  ICGx1_ASAP7_75t_R u_icg (
    .CLK  (clk),
    .ENA  (cg_enable),
    .SE   (test_mode),
    .GCLK (gated_clk)
  );

`else

  logic enable_latched;

  // Enable is transparent while the clock is low
  always_latch begin
    if (!clk) begin
      enable_latched = cg_enable || test_mode;
    end
  end

  assign gated_clk = clk && enable_latched;

`endif

endmodule
