// Assertions for dky_phase_lock.
module dky_phase_lock_checker
  import dky_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic               adc_strobe,
  input logic               fcmd_bcr,
  input logic               fcmd_ecr,
  input logic               fcmd_resync,
  input logic               fcmd_cal,
  input logic               fcmd_l1a,
  input logic               strobe_q,
  input logic [PHASE_W-1:0] pl_all_phase,
  input logic               pl_all_locked,
  input logic               pl_all_capture,
  input logic               pl_all_start,
  input logic               pl_tt_strobe_ok,
  input logic               pl_all_realign,
  input logic               pl_cfg_phase_error,
  input logic               pl_all_fcmd_bcr,
  input logic               pl_tt_fcmd_ecr,
  input logic               pl_all_fcmd_resync,
  input logic               pl_tt_fcmd_cal,
  input logic               pl_tt_fcmd_l1a
);

  localparam int PIN_W = 6;

  logic [PIN_W-1:0] pins;
  logic [PIN_W-1:0] registered;

  assign pins = {adc_strobe, fcmd_bcr, fcmd_ecr, fcmd_resync, fcmd_cal, fcmd_l1a};
  assign registered = {
    strobe_q, pl_all_fcmd_bcr, pl_tt_fcmd_ecr, pl_all_fcmd_resync, pl_tt_fcmd_cal, pl_tt_fcmd_l1a
  };

  // BOUNDARY REGISTERS
  boundary_clear_in_reset: assert property (
    @(posedge clk)
    !rst_n |-> (registered == '0)
  );

  // The pins of the last cycle in reset are not taken, so the first cycle out
  // of reset still sees zeros
  boundary_follows_pins: assert property (
    @(posedge clk) disable iff (!rst_n)
    registered == ($past(rst_n) ? $past(pins) : '0)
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
    pl_tt_strobe_ok == (pl_all_capture && strobe_q)
  );

  realign_is_capture: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_all_realign |-> (pl_all_capture && strobe_q && pl_cfg_phase_error)
  );

  stray_never_captures: assert property (
    @(posedge clk) disable iff (!rst_n)
    (pl_cfg_phase_error && !pl_all_realign) |-> !pl_all_capture
  );

  first_strobe_captures: assert property (
    @(posedge clk) disable iff (!rst_n)
    (strobe_q && !pl_all_locked) |-> pl_all_capture
  );

  capture_from_strobe_or_phase: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_all_capture |-> (strobe_q || pl_all_phase == PHASE_W'(PHASE_LAST))
  );

  lock_never_lost: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_all_locked |=> pl_all_locked
  );

endmodule

bind dky_phase_lock dky_phase_lock_checker u_checker (.*);
