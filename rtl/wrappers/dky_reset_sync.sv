// Reset synchronizer with asynchronous assertion and two-flop release.
module dky_reset_sync (
  input  logic clk,
  input  logic rst_n_async,
  input  logic test_mode,
  output logic rst_n_sync
);

  localparam int STAGES = 2;

  logic [STAGES-1:0] release_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[STAGES-2:0], 1'b1};
    end
  end

  // Scan drives reset directly from the pin
  assign rst_n_sync = test_mode ? rst_n_async : release_q[STAGES-1];

endmodule
