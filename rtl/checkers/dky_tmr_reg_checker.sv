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

  // A single upset between edges leaves the vote unchanged, so these hold
  // while a testbench injects faults
  load_takes_value: assert property (
    @(posedge clk) disable iff (!rst_n)
    tmr_load |=> tmr_voted == $past(tmr_load_value)
  );

  scrub_keeps_vote: assert property (
    @(posedge clk) disable iff (!rst_n)
    !tmr_load |=> tmr_voted == $past(tmr_voted)
  );

  // COPY CLOCKS
  // A load opens every copy, and a scrub of agreeing copies opens none
  load_writes_every_copy: assert property (
    @(posedge clk) disable iff (!rst_n)
    tmr_load |-> tmr_copy_write == '1
  );

  agreeing_copies_idle: assert property (
    @(posedge clk) disable iff (!rst_n)
    (!tmr_load && !tmr_mismatch) |-> tmr_copy_write == '0
  );

  control_known: assert property (
    @(posedge clk) disable iff (!rst_n)
    !$isunknown({tmr_load, tmr_scrub})
  );

  // Checked only where there is a disagreement to repair, so an upset that
  // lands just after a scrub or load, while the copies agree, is not flagged.
  // A second upset before the first is repaired is not modelled.
  scrub_restores_agreement: assert property (
    @(posedge clk) disable iff (!rst_n)
    (tmr_scrub || tmr_load) && tmr_mismatch |=> !tmr_mismatch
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
