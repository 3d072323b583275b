// Assertions for dky_lane_history.
module dky_lane_history_checker
  import dky_pkg::*;
(
  input logic              clk,
  input logic              rst_n,
  input logic [PHASE_W-1:0] pl_hist_phase,
  input logic              lane_hist_valid,
  input logic [SLOT_W-1:0] lane_hist_slot,
  input logic              pz_hist_valid,
  input logic [SLOT_W-1:0] pz_hist_slot,
  input logic [SLOT_W-1:0] hist_lane_upd_slot
);

  // A slot's entry is written at its own phase, so one entry per slot and crossing
  record_at_slot_phase: assert property (
    @(posedge clk) disable iff (!rst_n)
    lane_hist_valid |-> int'(pl_hist_phase) == (int'(lane_hist_slot) + 1) % SLOTS_PER_LANE
  );

  y_at_slot_phase: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_hist_valid |-> int'(pl_hist_phase) == (int'(pz_hist_slot) + 1 + PZ_LATENCY) % SLOTS_PER_LANE
  );

  // The update read of a slot comes before the same slot's new y is written
  update_read_slot: assert property (
    @(posedge clk) disable iff (!rst_n)
    int'(hist_lane_upd_slot) == (int'(pl_hist_phase) + 6) % SLOTS_PER_LANE
  );

endmodule

bind dky_lane_history dky_lane_history_checker u_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .pl_hist_phase      (pl_hist_phase),
  .lane_hist_valid    (lane_hist_valid),
  .lane_hist_slot     (lane_hist_slot),
  .pz_hist_valid      (pz_hist_valid),
  .pz_hist_slot       (pz_hist_slot),
  .hist_lane_upd_slot (hist_lane_upd_slot)
);
