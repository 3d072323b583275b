// Assertions for dky_pedestal_tracker.
module dky_pedestal_tracker_checker
  import dky_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             test_mode,
    input logic                             pt_start_valid,
    input logic        [        SLOT_W-1:0] pt_start_slot,
    input logic                             pt_rd_valid,
    input logic        [        SLOT_W-1:0] pt_rd_slot,
    input logic                             pt_upd_valid,
    input logic        [        SLOT_W-1:0] pt_upd_slot,
    input logic        [SLOTS_PER_LANE-1:0] pt_upd_select,
    input logic                             pt_upd_prime,
    input logic                             pt_upd_gate,
    input logic                             pt_upd_saturated,
    input logic                             pt_upd_masked,
    input logic                             pt_upd_skip,
    input logic        [       NOISE_W-1:0] pt_upd_noise_default,
    input logic        [SLOTS_PER_LANE-1:0] pt_load_cut,
    input logic        [SLOTS_PER_LANE-1:0] pt_restart_cut,
    input logic                             noise_reset_u0,
    input logic                             restart_u0,
    input logic                             restart_done_u0,
    input logic                             restart_due_q    [2**SLOT_W],
    input logic                             take_u0,
    input logic        [         ACC_W-1:0] acc_q            [2**SLOT_W],
    input logic        [       NOISE_W-1:0] noise_q          [2**SLOT_W],
    input logic                             acq_pending_q    [2**SLOT_W],
    input logic        [     2**SLOT_W-1:0] fast_acquiring,
    input logic        [SLOTS_PER_LANE-1:0] slot_clock_enable,
    input logic                             pipe_clock_enable,
    input logic                             apply_u0,
    input logic                             noise_only_u0,
    input logic                             valid_u1,
    input logic                             valid_u2,
    input logic                             valid_u3,
    input logic                             valid_u4,
    input logic                             load_u1,
    input logic                             acc_write_u3,
    input logic                             noise_load_u2,
    input logic        [        SLOT_W-1:0] slot_u1,
    input logic        [        SLOT_W-1:0] slot_u3,
    input logic        [        SLOT_W-1:0] slot_u4,
    input logic signed [           ACC_W:0] error_u1,
    input logic signed [         ACC_W+1:0] sum_u2,
    input logic signed [         ACC_W+1:0] step_u3,
    input logic        [         ACC_W-1:0] acc_read_u3,
    input logic        [       NOISE_W-1:0] noise_base_u2,
    input logic signed [       NOISE_W+1:0] noise_sum_u4,
    input logic                             acquire_stuck_u0
);

  // Cycles from an update to its written accumulator and noise
  localparam int ACC_DELAY = 4;
  localparam int NOISE_DELAY = 5;

  // verilog_format: off
  // SLOT INDICES
  start_slot_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    pt_start_valid |-> int'(pt_start_slot) < SLOTS_PER_LANE
  );

  read_slot_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    pt_rd_valid |-> int'(pt_rd_slot) < SLOTS_PER_LANE
  );

  update_slot_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    pt_upd_valid |-> int'(pt_upd_slot) < SLOTS_PER_LANE
  );

  update_select_is_slot: assert property (
    @(posedge clk) disable iff (!rst_n)
    pt_upd_valid |-> pt_upd_select == SLOTS_PER_LANE'(1) << pt_upd_slot
  );

  update_with_read_of_same_slot: assert property (
    @(posedge clk) disable iff (!rst_n)
    pt_upd_valid && pt_rd_valid |-> pt_upd_slot == pt_rd_slot
  );

  // The stage-2 accumulator read has no forward
  no_update_of_same_slot_next_cycle: assert property (
    @(posedge clk) disable iff (!rst_n)
    pt_upd_valid |=> !(pt_upd_valid && pt_upd_slot == $past(pt_upd_slot))
  );

  // An update two or three cycles after an applied one of its slot is not made, unless it loads.
  // One after a skipped update is made, also when the skipped one resets the noise of a return.
  logic applied_u4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_u4 <= 1'b0;
    end else begin
      applied_u4 <= valid_u3 && acc_write_u3;
    end
  end

  close_update_not_applied: assert property (
    @(posedge clk) disable iff (!rst_n)
    valid_u1 && !load_u1
      |-> !(valid_u3 && acc_write_u3 && slot_u3 == slot_u1) && !(applied_u4 && slot_u4 == slot_u1)
  );

  close_update_only_after_applied: assert property (
    @(posedge clk) disable iff (!rst_n)
    pt_upd_valid && !take_u0
      |-> ($past(apply_u0, 2) && $past(pt_upd_slot, 2) == pt_upd_slot)
          || ($past(apply_u0, 3) && $past(pt_upd_slot, 3) == pt_upd_slot)
  );

  // m - N is formed from the N that stage 4 steps from, also right after a noise reset
  noise_difference_from_written_noise: assert property (
    @(posedge clk) disable iff (!rst_n)
    valid_u2 && !noise_load_u2 |-> ##2 noise_q[slot_u4] == $past(noise_base_u2, 2)
  );

  prime_only_in_acquisition: assert property (
    @(posedge clk) disable iff (!rst_n)
    pt_upd_valid && pt_upd_prime |-> acq_pending_q[pt_upd_slot] || fast_acquiring[pt_upd_slot]
  );

  // CLOCK GATES
  // A skipped update, decimated or gated, leaves the stage registers without a
  // clock edge, unless it resets the noise of a return, and a closed slot gate
  // leaves the slot's state as it was
  skipped_update_keeps_pipe_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    !apply_u0 && !noise_only_u0 && !valid_u1 && !valid_u2 && !valid_u3 && !valid_u4 |-> !pipe_clock_enable
  );

  pipe_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !pipe_clock_enable && !test_mode
      |=> $stable(error_u1) && $stable(sum_u2) && $stable(step_u3) && $stable(acc_read_u3)
          && $stable(noise_sum_u4)
          && !valid_u1 && !valid_u2 && !valid_u3 && !valid_u4
  );

  // GATED UPDATES
  // Each write lands a fixed number of cycles after its update, so a change of
  // a slot's accumulator or noise is traced back to the update that made it.
  // Per-slot values are module-level vectors, because plain Verilator gives $past and
  // $stable of a net declared inside a generate block wrong values in all but the first
  // iteration.
  logic [SLOTS_PER_LANE-1:0]              update_slots;
  logic [SLOTS_PER_LANE-1:0]              held_slots;
  logic [SLOTS_PER_LANE-1:0]              reset_slots;  // noise reset of a return
  logic [SLOTS_PER_LANE-1:0][ACC_W-1:0]   acc_slots;
  logic [SLOTS_PER_LANE-1:0][NOISE_W-1:0] noise_slots;
  logic [SLOTS_PER_LANE-1:0]              pending_slots;
  logic [SLOTS_PER_LANE-1:0]              clean_take_slots;
  logic [SLOTS_PER_LANE-1:0]              cut_waiting;  // load cut, no clean made update since

  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_slot
    assign update_slots[slot] = pt_upd_valid && pt_upd_slot == SLOT_W'(slot);
    assign held_slots[slot] = update_slots[slot] && !pt_upd_prime
                           && (pt_upd_saturated || pt_upd_masked
                               || (!fast_acquiring[slot] && (pt_upd_gate || pt_upd_skip)));
    assign reset_slots[slot] = take_u0 && noise_reset_u0 && pt_upd_slot == SLOT_W'(slot);
    assign acc_slots[slot] = acc_q[slot];
    assign noise_slots[slot] = noise_q[slot];
    assign pending_slots[slot] = acq_pending_q[slot];
    assign clean_take_slots[slot] = take_u0 && pt_upd_slot == SLOT_W'(slot)
                                 && !pt_upd_masked && !pt_upd_saturated;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_waiting <= '0;
    end else begin
      cut_waiting <= (cut_waiting & ~clean_take_slots) | pt_load_cut;
    end
  end
  // verilog_format: on

  // Each rule covers every slot in one property, because the simulator's cost
  // per cycle grows faster than the number of assertion instances in the build
  typedef logic [SLOTS_PER_LANE-1:0][ACC_W-1:0] acc_vector_t;
  typedef logic [SLOTS_PER_LANE-1:0][NOISE_W-1:0] noise_vector_t;

  function automatic logic [SLOTS_PER_LANE-1:0] acc_moved(input acc_vector_t current,
                                                          input acc_vector_t previous);
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      acc_moved[slot] = current[slot] != previous[slot];
    end
  endfunction

  function automatic logic [SLOTS_PER_LANE-1:0] noise_moved(input noise_vector_t current,
                                                            input noise_vector_t previous);
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      noise_moved[slot] = current[slot] != previous[slot];
    end
  endfunction

  slot_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !test_mode |=> ((acc_moved(acc_slots, $past(acc_slots)) | noise_moved(noise_slots, $past(noise_slots))
                     | (pending_slots ^ $past(pending_slots))
                     | (fast_acquiring[SLOTS_PER_LANE-1:0] ^ $past(fast_acquiring[SLOTS_PER_LANE-1:0])))
                    & ~$past(slot_clock_enable)) == '0
  );

  acc_changes_only_on_update: assert property (
    @(posedge clk) disable iff (!rst_n)
    (acc_moved(acc_slots, $past(acc_slots)) & ~$past(update_slots, ACC_DELAY)) == '0
  );

  noise_changes_only_on_update: assert property (
    @(posedge clk) disable iff (!rst_n)
    (noise_moved(noise_slots, $past(noise_slots)) & ~$past(update_slots, NOISE_DELAY)) == '0
  );

  gated_update_keeps_acc: assert property (
    @(posedge clk) disable iff (!rst_n)
    (acc_moved(acc_slots, $past(acc_slots)) & $past(held_slots, ACC_DELAY)) == '0
  );

  gated_update_keeps_noise: assert property (
    @(posedge clk) disable iff (!rst_n)
    (noise_moved(noise_slots, $past(noise_slots))
     & $past(held_slots, NOISE_DELAY) & ~$past(reset_slots, NOISE_DELAY)) == '0
  );

  // NOISE RESTART
  // The update of a return sets N to the default, applied or gated, unless the
  // slot acquires, and only a return or a restart cut by a realignment does
  noise_reset_sets_default: assert property (
    @(posedge clk) disable iff (!rst_n)
    take_u0 && noise_reset_u0 |-> ##NOISE_DELAY
      noise_q[$past(pt_upd_slot, NOISE_DELAY)] == $past(pt_upd_noise_default, NOISE_DELAY)
  );

  noise_reset_only_outside_acquisition: assert property (
    @(posedge clk) disable iff (!rst_n)
    noise_reset_u0 |-> restart_u0 && !pt_upd_prime && !fast_acquiring[pt_upd_slot]
  );

  restart_cut_meets_no_update: assert property (
    @(posedge clk) disable iff (!rst_n)
    pt_restart_cut != '0 |-> !pt_upd_valid
  );

  // A restart waiting after a cut is taken by the slot's next made update
  restart_due_taken: assert property (
    @(posedge clk) disable iff (!rst_n)
    take_u0 && restart_due_q[pt_upd_slot] |=> !restart_due_q[$past(pt_upd_slot)]
  );

  // LOADS CUT BY A REALIGNMENT
  // A slot whose load was cut stays acquiring and loads at its next made update
  // with an unmasked, unsaturated sample, whatever its gate or over bit
  cut_load_meets_no_update: assert property (
    @(posedge clk) disable iff (!rst_n)
    pt_load_cut != '0 |-> !pt_upd_valid
  );

  cut_waiting_slot_acquiring: assert property (
    @(posedge clk) disable iff (!rst_n)
    (cut_waiting & ~fast_acquiring[SLOTS_PER_LANE-1:0]) == '0
  );

  cut_load_taken_by_next_clean_update: assert property (
    @(posedge clk) disable iff (!rst_n)
    (cut_waiting & clean_take_slots) != '0 |=> valid_u1 && load_u1 && slot_u1 == $past(pt_upd_slot)
  );

  // COVER POINTS
  // The covergroup takes every value as a sample argument from a process of this
  // instance. A covergroup that reads the module's signals itself samples those of
  // one lane in every lane under plain Verilator.
  logic [3:0] held_causes;  // saturated, gate, calibration or decimation, masked
  logic       update_held_here;

  assign held_causes = {pt_upd_saturated,
                        pt_upd_gate && !fast_acquiring[pt_upd_slot],
                        pt_upd_skip && !fast_acquiring[pt_upd_slot],
                        pt_upd_masked};
  assign update_held_here = take_u0 && !pt_upd_prime && held_causes != '0;

  // The members that every covergroup is given are never used. Lint reports each
  // sample argument as hiding a declaration that is the argument itself.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup pedestal_cover_cg with function sample (
      logic live, logic saturated_gated, logic cut_taken, logic reload, logic held, logic [3:0] causes,
      logic restart_begun, logic restart_done, logic restart_late
  );
  /* verilator lint_on VARHIDDEN */
    saturated_in_gate: coverpoint saturated_gated iff (live) {bins hit = {1'b1};}
    cut_load_taken: coverpoint cut_taken iff (live) {bins hit = {1'b1};}
    acquire_reload: coverpoint reload iff (live) {bins hit = {1'b1};}
    noise_restart_begun: coverpoint restart_begun iff (live) {bins hit = {1'b1};}
    noise_restart_done: coverpoint restart_done iff (live) {bins hit = {1'b1};}
    noise_restart_after_cut: coverpoint restart_late iff (live) {bins hit = {1'b1};}
    // What keeps an update from being made, alone or with another cause, once per update
    update_held: coverpoint causes iff (live && held) {
      bins saturated = {4'b1000};
      bins gate = {4'b0100};
      bins calibration_or_decimation = {4'b0010};
      bins masked = {4'b0001};
      bins several = {4'b0011, 4'b0101, 4'b0110, 4'b0111, [4'b1001:4'b1111]};
    }
  endgroup

  pedestal_cover_cg pedestal_cover = new();

  always @(posedge clk) begin
    pedestal_cover.sample(rst_n, pt_upd_valid && pt_upd_saturated && pt_upd_gate,
                          (cut_waiting & clean_take_slots) != '0, take_u0 && acquire_stuck_u0,
                          update_held_here, held_causes, take_u0 && noise_reset_u0,
                          take_u0 && restart_done_u0,
                          take_u0 && noise_reset_u0 && restart_due_q[pt_upd_slot]);
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind dky_pedestal_tracker dky_pedestal_tracker_checker u_checker (
  .*,
  .acquire_stuck_u0 (phase_u0 == ACQ_FAST && next_phase_u0 == ACQ_RELOAD),
  .restart_done_u0  (restart_fast_u0 && action_u0 == ACTION_UPDATE && restart_count_u0 == RESTART_LAST)
);
