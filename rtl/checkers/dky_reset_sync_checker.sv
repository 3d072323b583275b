// Assertions for dky_reset_sync.
module dky_reset_sync_checker (
  input logic clk,
  input logic rst_n_async,
  input logic test_mode,
  input logic rst_n_sync
);

  assert_follows_pin: assert property (
    @(posedge clk)
    !test_mode && !rst_n_async |-> !rst_n_sync
  );

  release_after_pin: assert property (
    @(posedge clk)
    !test_mode && $rose(rst_n_sync) |-> $past(rst_n_async)
  );

endmodule

bind dky_reset_sync dky_reset_sync_checker u_dky_reset_sync_checker (
  .clk         (clk),
  .rst_n_async (rst_n_async),
  .test_mode   (test_mode),
  .rst_n_sync  (rst_n_sync)
);
