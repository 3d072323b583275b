// Assertions for dky_phase_lock.
module dky_phase_lock_checker
  import dky_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic               adc_strobe,
  input logic [PHASE_W-1:0] pl_all_phase,
  input logic               pl_all_locked,
  input logic               pl_all_capture,
  input logic               pl_all_start,
  input logic               pl_tt_strobe_ok,
  input logic               pl_all_realign,
  input logic               pl_cfg_phase_error
);

  // PHASE
  phase_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_all_phase <= PHASE_W'(PHASE_LAST)
  );

  phase_zero_unlocked: assert property (
    @(posedge clk) disable iff (!rst_n)
    !pl_all_locked |-> (pl_all_phase == '0)
  );

  capture_at_last_phase: assert property (
    @(posedge clk) disable iff (!rst_n)
    (pl_all_locked && pl_all_phase == PHASE_W'(PHASE_LAST)) |-> pl_all_capture
  );

  start_after_capture: assert property (
    @(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> (pl_all_start == $past(pl_all_capture))
  );

  start_at_phase_zero: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_all_start |-> (pl_all_phase == '0 && pl_all_locked)
  );

  // STROBES
  strobe_ok_is_capture_strobe: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_tt_strobe_ok == (pl_all_capture && adc_strobe)
  );

  realign_is_capture: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_all_realign |-> (pl_all_capture && adc_strobe && pl_cfg_phase_error)
  );

  stray_never_captures: assert property (
    @(posedge clk) disable iff (!rst_n)
    (pl_cfg_phase_error && !pl_all_realign) |-> !pl_all_capture
  );

  lock_never_lost: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_all_locked |=> pl_all_locked
  );

endmodule

bind dky_phase_lock dky_phase_lock_checker u_checker (.*);
