// Assertions for dky_lane.
// Checkers watch a few fields of shared structs, so unused bits are expected here
/* verilator lint_off UNUSEDSIGNAL */
module dky_lane_checker
  import dky_pkg::*;
(
  input logic                      clk,
  input logic                      rst_n,
  input logic [PHASE_W-1:0]        pl_lane_phase,
  input lane_sample_t              ic_lane_sample,
  input logic                      ic_lane_enable,
  input logic                      pz_out_valid,
  input logic [SLOT_W-1:0]         pz_out_slot,
  input logic                      pz_read_valid,
  input logic [SLOT_W-1:0]         pz_read_slot,
  input logic                      hf_out_valid,
  input logic [SLOT_W-1:0]         hf_out_slot,
  input logic                      upd_valid,
  input logic [SLOT_W-1:0]         upd_slot,
  input logic                      upd_use_held,
  input logic                      hist_lane_upd_late,
  input logic                      pl_lane_realign,
  input logic                      tt_lane_ped_cal_gate,
  input logic [6:0]                tt_lane_ped_bcid,
  input logic                      cal_gate_held,
  input logic [6:0]                bcid_held,
  input lb_write_t                 lane_lb_write
);

  // SLOT ORDER
  // Slot s enters at phase s + 1, leaves the filter 7 cycles and the hit finder 9 cycles later
  function automatic logic [SLOT_W-1:0] slot_at(input logic [PHASE_W-1:0] phase, input int delay);
    return SLOT_W'((int'(phase) + 2 * SLOTS_PER_LANE - 1 - delay) % SLOTS_PER_LANE);
  endfunction

  input_slot_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    ic_lane_sample.valid |-> ic_lane_sample.slot == slot_at(pl_lane_phase, 0)
  );

  filter_slot_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_out_valid |-> pz_out_slot == slot_at(pl_lane_phase, PZ_LATENCY)
  );

  finder_slot_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    hf_out_valid |-> hf_out_slot == slot_at(pl_lane_phase, PZ_LATENCY + HF_LATENCY)
  );

  // NO STALL
  // A sample taken with the lane clock running comes out of the filter and the
  // hit finder at fixed latencies
  filter_never_stalls: assert property (
    @(posedge clk) disable iff (!rst_n)
    ic_lane_sample.valid && ic_lane_enable [*PZ_LATENCY + 1] |->
      pz_out_valid && pz_out_slot == $past(ic_lane_sample.slot, PZ_LATENCY)
  );

  finder_never_stalls: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_out_valid && ic_lane_enable [*HF_LATENCY + 1] |->
      hf_out_valid && hf_out_slot == $past(pz_out_slot, HF_LATENCY)
  );

  // PEDESTAL UPDATE
  // The update of a slot shares its cycle with the tracker read of the same slot
  update_with_read: assert property (
    @(posedge clk) disable iff (!rst_n)
    upd_valid && pz_read_valid |-> upd_slot == pz_read_slot
  );

  // The tracker values come out a cycle after the read and wait one more for y
  read_meets_output: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_out_valid |-> $past(pz_read_valid, PT_READ_LATENCY + 1)
      && pz_out_slot == $past(pz_read_slot, PT_READ_LATENCY + 1)
  );

  update_slot_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    upd_valid |-> upd_slot == slot_at(pl_lane_phase, PZ_READ_DELAY)
  );

  // The gate vector and the stage-7 settings are used directly only from
  // phase 5 of P(t+7) to phase 0 of P(t+8), the cycles before their change
  gate_direct_in_window: assert property (
    @(posedge clk) disable iff (!rst_n)
    !upd_use_held |-> pl_lane_phase >= PHASE_W'(PHASE_LAST - 5) || pl_lane_phase == '0
  );

  gate_held_only_late: assert property (
    @(posedge clk) disable iff (!rst_n)
    upd_use_held |-> hist_lane_upd_late && pl_lane_phase != '0
  );

  // PEDESTAL UPDATE SETTINGS
  // The late updates of a period take the calibration gate and BCID of their
  // own crossing, also after a realigning capture
  held_settings_at_capture: assert property (
    @(posedge clk) disable iff (!rst_n)
    ic_lane_enable && (pl_lane_phase == PHASE_W'(PHASE_LAST) || pl_lane_realign)
      |=> cal_gate_held == $past(tt_lane_ped_cal_gate) && bcid_held == $past(tt_lane_ped_bcid)
  );

  // BUFFER WORDS
  // Word 2, which carries the keep vector, is formed at phase 8, inside the
  // window from phase 1 of P(t+6) to phase 0 of P(t+7)
  write_phase: assert property (
    @(posedge clk) disable iff (!rst_n)
    lane_lb_write.valid |->
      (pl_lane_phase == PHASE_W'(LB_WRITE_PHASE_0 - 1) && lane_lb_write.word == 2'd0)
      || (pl_lane_phase == PHASE_W'(LB_WRITE_PHASE_1 - 1) && lane_lb_write.word == 2'd1)
      || (pl_lane_phase == PHASE_W'(LB_WRITE_PHASE_2 - 1) && lane_lb_write.word == 2'd2)
  );

  write_spare_bits_zero: assert property (
    @(posedge clk) disable iff (!rst_n)
    lane_lb_write.valid && lane_lb_write.word == 2'd2 |-> lane_lb_write.data[LB_DATA_W-1:59] == '0
  );

endmodule

bind dky_lane dky_lane_checker u_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .pl_lane_phase      (pl_lane_phase),
  .ic_lane_sample     (ic_lane_sample),
  .ic_lane_enable     (ic_lane_enable),
  .pz_out_valid       (pz_out_valid),
  .pz_out_slot        (pz_out_slot),
  .pz_read_valid      (pz_read_valid),
  .pz_read_slot       (pz_read_slot),
  .hf_out_valid       (hf_out_valid),
  .hf_out_slot        (hf_out_slot),
  .upd_valid          (upd_s0.valid),
  .upd_slot           (upd_s0.slot),
  .upd_use_held       (upd_use_held),
  .hist_lane_upd_late (hist_lane_upd_late),
  .pl_lane_realign    (pl_lane_realign),
  .tt_lane_ped_cal_gate (tt_lane_ped_cal_gate),
  .tt_lane_ped_bcid   (tt_lane_ped_bcid),
  .cal_gate_held      (cal_gate_held),
  .bcid_held          (bcid_held),
  .lane_lb_write      (lane_lb_write)
);
