// Saturating event counter with a clear and its own clock gate.
module dky_sat_counter #(
  parameter int WIDTH  = 32,
  parameter int STEP_W = 1
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              test_mode,
  input  logic              count_clear,
  input  logic [STEP_W-1:0] count_step,
  output logic [WIDTH-1:0]  count_value
);

  localparam logic [WIDTH-1:0] FULL = '1;

  logic             count_enable;
  logic             count_clk;
  logic [WIDTH:0]   sum;

  assign sum = {1'b0, count_value} + (WIDTH + 1)'(count_step);
  assign count_enable = count_clear || (count_step != '0);

  dky_clock_gate u_gate (
    .clk       (clk),
    .cg_enable (count_enable),
    .test_mode (test_mode),
    .gated_clk (count_clk)
  );

  // A clear wins over a step in the same cycle
  always_ff @(posedge count_clk or negedge rst_n) begin
    if (!rst_n) begin
      count_value <= '0;
    end else if (count_clear) begin
      count_value <= '0;
    end else if (count_step != '0) begin
      count_value <= sum[WIDTH] ? FULL : sum[WIDTH-1:0];
    end
  end

endmodule
