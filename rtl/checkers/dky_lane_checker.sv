// Assertions for dky_lane.
// Checkers watch a few fields of shared structs, so unused bits are expected here
/* verilator lint_off UNUSEDSIGNAL */
module dky_lane_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  parameter int LANE_INDEX   = 0
) (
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
  input lb_write_t                 lane_lb_write,
  // skipped crossings
  input logic                      xing_skip,
  input logic [9:0]                skip_past,
  input logic                      pl_lane_start,
  input logic [5:0]                filter_pass_enable,
  input logic [5:0]                filter_product_enable,
  input logic                      filter_out_enable,
  input logic [1:0]                filter_commit_enable,
  input logic                      filter_state_valid,
  input logic                      hf_output_enable,
  input logic                      hf_count_valid,
  input logic                      read_valid_s6,
  input logic                      hf_out_hit_prev,
  input logic                      lane_nk_hit,
  input logic                      upd_late,
  input logic                      l0_restart,
  input logic                      restart_taken_late,
  // trigger-primitive contribution
  input logic                      xing_tp_active,
  input logic [TP_THRESHOLD_W-1:0] cfg_tp_threshold,
  input logic                      tp_unqualified_in,
  input logic [TP_THRESHOLD_W-1:0] tp_threshold_used,
  input logic                      tp_threshold_load,
  input logic                      l0_tp_valid,
  input logic                      l0_tp_enable,
  input lane_tp_t                  lane_tp_contrib
);

  localparam int NUM_LANES = num_lanes(NUM_CHANNELS);
  localparam int SLOT_RANGE = 2 ** SLOT_W;

  function automatic logic [SLOT_RANGE-1:0] physics_slots();
    physics_slots = '0;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      physics_slots[slot] = slot * NUM_LANES + LANE_INDEX < NUM_CHANNELS;
    end
  endfunction

  localparam logic [SLOT_RANGE-1:0] PHYSICS = physics_slots();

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

  // SKIPPED CROSSINGS
  // The checker keeps its own record of skipped crossings, bit k for crossing
  // c - 1 - k, and compares the lane's with it.
  localparam int SKIP_DEPTH = 10;
  localparam int STAGE_SPAN = 10;  // L0 to L0 + 9

  logic                  skip_prev_q;
  logic [SKIP_DEPTH-1:0] skip_seen_q;
  logic [SKIP_DEPTH-1:0] skip_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_prev_q <= 1'b0;
      skip_seen_q <= '0;
    end else begin
      skip_prev_q <= xing_skip;
      if (pl_lane_start) begin
        skip_seen_q <= {skip_seen_q[SKIP_DEPTH-2:0], skip_prev_q};
      end
    end
  end

  assign skip_seen = pl_lane_start ? {skip_seen_q[SKIP_DEPTH-2:0], skip_prev_q} : skip_seen_q;

  skip_record_matches: assert property (
    @(posedge clk) disable iff (!rst_n)
    skip_past == skip_seen
  );

  // Slot s of crossing t would enter at phase s + 1 of P(t), slot 10 at phase 0 of P(t + 1)
  logic [SLOT_W-1:0]       entry_slot;
  logic                    entry_skipped;
  logic [STAGE_SPAN-1:0]   skipped_q;  // bit k: the slot entering k + 1 cycles ago was skipped
  logic [STAGE_SPAN-1:0]   skipped;    // bit k: k cycles ago
  logic [STAGE_SPAN-1:0]   stage_enable;

  assign entry_slot = (pl_lane_phase == '0) ? SLOT_W'(PHASE_LAST) : SLOT_W'(pl_lane_phase - 1'b1);
  assign entry_skipped = PHYSICS[entry_slot]
                      && ((pl_lane_phase == '0) ? skip_seen[0] : xing_skip);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skipped_q <= '0;
    end else begin
      skipped_q <= {skipped_q[STAGE_SPAN-2:0], entry_skipped};
    end
  end

  assign skipped = {skipped_q[STAGE_SPAN-2:0], entry_skipped};

  // The gates that would clock the slot k cycles after its entry. Stages 1 to
  // 6 of the filter, pass and product groups, with the settings carried there
  // (k = 0 to 5), the filter output (6), the lane's and the hit finder's
  // tracker values and the hit finder input (6, 7), the filter's slot-state
  // write stages and slot state (7 to 9), the hit finder output and slot state
  // (8) and its hit counter (9). The tracker read is the filter's stage 5.
  always_comb begin
    stage_enable = '0;
    for (int k = 0; k < 6; k++) begin
      stage_enable[k] = filter_pass_enable[k] || filter_product_enable[k];
    end
    stage_enable[6] = filter_out_enable || read_valid_s6;
    stage_enable[7] = pz_out_valid || filter_commit_enable[0];
    stage_enable[8] = hf_output_enable || filter_commit_enable[1];
    stage_enable[9] = filter_state_valid || hf_count_valid;
  end

  skipped_slot_not_presented: assert property (
    @(posedge clk) disable iff (!rst_n)
    entry_skipped |-> !ic_lane_sample.valid
  );

  skipped_slot_stages_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    (skipped & stage_enable) == '0
  );

  // A skipped crossing makes no update of its physics slots
  no_update_of_skipped: assert property (
    @(posedge clk) disable iff (!rst_n)
    upd_valid |-> !(PHYSICS[upd_slot] && $past(upd_late ? skip_seen[D_GATE] : skip_seen[D_GATE-1]))
  );

  // hit(t) leaves with the look-ahead sample of t + 1, so it is never sent for
  // a skipped t nor without a processed t + 1
  hit_only_with_look_ahead: assert property (
    @(posedge clk) disable iff (!rst_n)
    lane_nk_hit |-> $past(hf_out_valid && hf_out_hit_prev)
  );

  no_hit_of_skipped: assert property (
    @(posedge clk) disable iff (!rst_n)
    hf_out_valid && PHYSICS[hf_out_slot]
      && ((pl_lane_phase == PHASE_W'(PHASE_LAST)) ? skip_seen[0] : skip_seen[1]) |=> !lane_nk_hit
  );

  // No lane writes a skipped crossing to the buffer
  no_write_of_skipped: assert property (
    @(posedge clk) disable iff (!rst_n)
    lane_lb_write.valid |-> !$past(skip_seen[D_KEEP-1])
  );

  // Bypass and return only on physics slots
  bypass_only_physics: assert property (
    @(posedge clk) disable iff (!rst_n)
    ic_lane_sample.valid && (ic_lane_sample.bypass || ic_lane_sample.restart)
      |-> PHYSICS[ic_lane_sample.slot]
  );

  // TRIGGER-PRIMITIVE CONTRIBUTION
  // Slot 0 of crossing t leaves at phase 10 of P(t) and the others in P(t + 1),
  // also in the strobe cycle of a realignment, so the crossing's TP-active bit
  // is the record's at phase 10 and the one held at the last capture otherwise.
  logic tp_active_prev_q;
  logic contrib_tp_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_active_prev_q <= 1'b0;
    end else if (pl_lane_phase == PHASE_W'(PHASE_LAST) || pl_lane_realign) begin
      tp_active_prev_q <= xing_tp_active;
    end
  end

  assign contrib_tp_active = (pl_lane_phase == PHASE_W'(PHASE_LAST)) ? xing_tp_active
                                                                    : tp_active_prev_q;

  tp_zero_without_valid: assert property (
    @(posedge clk) disable iff (!rst_n)
    !lane_tp_contrib.valid |-> lane_tp_contrib == '0
  );

  tp_zero_when_not_tp_active: assert property (
    @(posedge clk) disable iff (!rst_n)
    !contrib_tp_active |-> lane_tp_contrib == '0
  );

  tp_zero_when_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !ic_lane_enable |-> lane_tp_contrib == '0
  );

  tp_physics_only: assert property (
    @(posedge clk) disable iff (!rst_n)
    lane_tp_contrib.valid |-> PHYSICS[lane_tp_contrib.slot]
  );

  tp_slot_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    lane_tp_contrib.valid |-> lane_tp_contrib.slot == slot_at(pl_lane_phase, TP_LANE_LATENCY - 1)
  );

  tp_with_finder_output: assert property (
    @(posedge clk) disable iff (!rst_n)
    lane_tp_contrib.valid |-> hf_out_valid && hf_out_slot == lane_tp_contrib.slot
  );

  // The working threshold is the setting seen as slot 0 entered the hit finder
  tp_threshold_from_slot_0: assert property (
    @(posedge clk) disable iff (!rst_n)
    lane_tp_contrib.valid && lane_tp_contrib.slot == '0
      |-> $past(tp_threshold_used) == $past(cfg_tp_threshold, HF_LATENCY)
  );

  tp_value_above_threshold: assert property (
    @(posedge clk) disable iff (!rst_n)
    lane_tp_contrib.value != '0 |-> lane_tp_contrib.value >= TP_VALUE_W'($past(tp_threshold_used))
  );

  // Masked, disabled or acquiring at the finder input
  tp_unqualified_zero: assert property (
    @(posedge clk) disable iff (!rst_n)
    lane_tp_contrib.valid && $past(tp_unqualified_in, HF_LATENCY)
      |-> lane_tp_contrib.value == '0 && !lane_tp_contrib.mark
  );

  // COVER POINTS
  // TP_THRESHOLD and CH_CTRL.TP_ENABLE change only by a commit, so a working copy or a
  // slot setting that differs from the one taken before counts as a commit taking effect
  logic                  threshold_loaded_q;
  logic                  threshold_taken;
  logic [SLOT_RANGE-1:0] enable_seen_q;
  logic [SLOT_RANGE-1:0] enable_last_q;
  logic                  enable_taken;

  assign threshold_taken = tp_threshold_load && threshold_loaded_q
                           && cfg_tp_threshold != tp_threshold_used;
  assign enable_taken = ic_lane_sample.valid && l0_tp_valid && enable_seen_q[ic_lane_sample.slot]
                        && enable_last_q[ic_lane_sample.slot] != l0_tp_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_loaded_q <= 1'b0;
      enable_seen_q <= '0;
      enable_last_q <= '0;
    end else begin
      if (tp_threshold_load) begin
        threshold_loaded_q <= 1'b1;
      end
      if (ic_lane_sample.valid && l0_tp_valid) begin
        enable_seen_q[ic_lane_sample.slot] <= 1'b1;
        enable_last_q[ic_lane_sample.slot] <= l0_tp_enable;
      end
    end
  end

  // Sampled with arguments, as the tracker checker's, because the checker is bound once per lane
  /* verilator lint_off VARHIDDEN */
  covergroup lane_cover_cg with function sample (
      logic live, logic bypassed, logic returned, logic late_return, logic threshold_commit,
      logic channel_enable_commit
  );
  /* verilator lint_on VARHIDDEN */
    bypassed_sample: coverpoint bypassed iff (live) {bins hit = {1'b1};}
    return_primed: coverpoint returned iff (live) {bins hit = {1'b1};}
    return_taken_late: coverpoint late_return iff (live) {bins hit = {1'b1};}
    threshold_commit_taken: coverpoint threshold_commit iff (live) {bins hit = {1'b1};}
    channel_enable_commit_taken: coverpoint channel_enable_commit iff (live) {bins hit = {1'b1};}
  endgroup

  lane_cover_cg lane_cover = new();

  always @(posedge clk) begin
    lane_cover.sample(rst_n, ic_lane_sample.valid && ic_lane_sample.bypass, l0_restart,
                      restart_taken_late, threshold_taken, enable_taken);
  end

endmodule

bind dky_lane dky_lane_checker #(
  .NUM_CHANNELS (NUM_CHANNELS),
  .LANE_INDEX   (LANE_INDEX)
) u_checker (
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
  .lane_lb_write      (lane_lb_write),
  .xing_skip          (tt_lane_xing.skip),
  .skip_past          (skip_past),
  .pl_lane_start      (pl_lane_start),
  .filter_pass_enable (u_pz_filter.pass_enable),
  .filter_product_enable (u_pz_filter.product_enable),
  .filter_out_enable  (u_pz_filter.valid_s6),
  .filter_commit_enable (u_pz_filter.valid_c_next),
  .filter_state_valid (u_pz_filter.valid_c[1]),
  .hf_output_enable   (u_hit_finder.valid_h1),
  .hf_count_valid     (u_hit_finder.count_valid_h2),
  .read_valid_s6      (read_valid_s6),
  .hf_out_hit_prev    (hf_out_hit_prev),
  .lane_nk_hit        (lane_nk_hit),
  .upd_late           (hist_lane_upd_late),
  .l0_restart         (l0_restart),
  .restart_taken_late (l0_restart && !ic_lane_sample.restart),
  .xing_tp_active     (tt_lane_xing.tp_active),
  .cfg_tp_threshold   (cfg_lane_global.tp_threshold),
  .tp_unqualified_in  (pz_out_valid && (read_acquiring_s7 || !hf_settings.tp_qualify)),
  .tp_threshold_used  (u_hit_finder.tp_threshold_h1),
  .tp_threshold_load  (pz_out_valid && hf_settings.tp_valid && pz_out_slot == '0),
  .l0_tp_valid        (l0_tp_valid),
  .l0_tp_enable       (l0_cfg.tp_enable),
  .lane_tp_contrib    (lane_tp_contrib)
);
