// Assertions for dky_tmr_reg.
module dky_tmr_reg_checker #(
  parameter int WIDTH = 8
) (
  input logic             clk,
  input logic             rst_n,
  input logic             tmr_load,
  input logic [WIDTH-1:0] tmr_load_value,
  input logic             tmr_scrub,
  input logic [WIDTH-1:0] tmr_voted,
  input logic             tmr_mismatch,
  input logic [2:0]       tmr_copy_write
);

  // The register is bound in every configuration field, so its checks are
  // folded into two properties per instance. The simulator's cost per cycle
  // grows faster than the number of assertion instances in the build.

  // CONTROL AND COPY CLOCKS
  // A load opens every copy, and a scrub of agreeing copies opens none
  copy_clocks_follow_control: assert property (
    @(posedge clk) disable iff (!rst_n)
    !$isunknown({tmr_load, tmr_scrub})
      && (tmr_load ? tmr_copy_write == '1 : (tmr_mismatch || tmr_copy_write == '0))
  );

  // VOTE AND REPAIR
  // A single upset between edges leaves the vote unchanged, so the vote takes
  // the loaded value or keeps its own while a testbench injects faults. The
  // repair is checked only where there is a disagreement to repair, so an upset
  // that lands just after a scrub or load, while the copies agree, is not
  // flagged. A second upset before the first is repaired is not modelled.
  logic             edge_sampled;  // a rising edge out of reset
  logic             repair_due;
  logic [WIDTH-1:0] vote_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_sampled  <= 1'b0;
      repair_due    <= 1'b0;
      vote_expected <= '0;
    end else begin
      edge_sampled  <= 1'b1;
      repair_due    <= (tmr_scrub || tmr_load) && tmr_mismatch;
      vote_expected <= tmr_load ? tmr_load_value : tmr_voted;
    end
  end

  // The result of an edge is checked at the falling edge that follows it.
  // A testbench upsets a copy only while the clock is low, so an upset made
  // right after a repair is never taken for a missed repair.
  vote_and_repair_after_edge: assert property (
    @(negedge clk) disable iff (!rst_n)
    edge_sampled |-> tmr_voted == vote_expected && !(repair_due && tmr_mismatch)
  );

endmodule

bind dky_tmr_reg dky_tmr_reg_checker #(
  .WIDTH (WIDTH)
) u_dky_tmr_reg_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .tmr_load       (tmr_load),
  .tmr_load_value (tmr_load_value),
  .tmr_scrub      (tmr_scrub),
  .tmr_voted      (tmr_voted),
  .tmr_mismatch   (tmr_mismatch),
  .tmr_copy_write (tmr_copy_write)
);
