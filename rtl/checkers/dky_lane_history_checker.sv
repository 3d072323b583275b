// Assertions for dky_lane_history.
module dky_lane_history_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  parameter int LANE_INDEX   = 0
) (
  input logic              clk,
  input logic              rst_n,
  input logic [PHASE_W-1:0] pl_hist_phase,
  input logic              pl_hist_realign,
  input logic              lane_hist_valid,
  input logic [SLOT_W-1:0] lane_hist_slot,
  input logic              lane_hist_prime,
  input logic [SLOTS_PER_LANE-1:0] hist_lane_prime_drop,
  input logic [SLOTS_PER_LANE-1:0] hist_lane_restart_drop,
  input logic              pz_hist_valid,
  input logic [SLOT_W-1:0] pz_hist_slot,
  input logic [SLOT_W-1:0] hist_lane_upd_slot,
  input logic              test_mode,
  input logic              lane_hist_back_end,
  input logic [SLOTS_PER_LANE-1:0] record_clock_enable,
  input logic [SLOTS_PER_LANE-1:0] y_clock_enable,
  input logic [SLOTS_PER_LANE-1:0] over_clock_enable,
  input logic              lane_hist_over_skip,
  input logic [SLOT_W-1:0] over_slot,
  input record_t [SLOTS_PER_LANE-1:0][7:0] record_mem,
  input logic [SLOTS_PER_LANE-1:0][7:0] masked_mem,
  input logic [SLOTS_PER_LANE-1:0][7:0][Y_W-1:0] y_mem,
  input logic [SLOTS_PER_LANE-1:0][8:0] over_mem,
  input logic [3:0]        over_base_q,
  input logic              pack_clock_enable,
  input logic [1:0]        pack_word_q,
  input logic [LB_DATA_W-1:0] pack_data_q
);

  // CLOCK GATES
  // A closed gate leaves its bank as it was. Each bank is checked for every
  // slot in one property, because the simulator's cost per cycle grows faster
  // than the number of assertion instances in the build.
  typedef record_t [SLOTS_PER_LANE-1:0][7:0] record_vector_t;
  typedef logic [SLOTS_PER_LANE-1:0][7:0] masked_vector_t;
  typedef logic [SLOTS_PER_LANE-1:0][7:0][Y_W-1:0] y_vector_t;
  typedef logic [SLOTS_PER_LANE-1:0][8:0] over_vector_t;

  function automatic logic [SLOTS_PER_LANE-1:0] record_moved(input record_vector_t record_current,
                                                             input record_vector_t record_previous,
                                                             input masked_vector_t masked_current,
                                                             input masked_vector_t masked_previous);
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      record_moved[slot] = record_current[slot] != record_previous[slot]
                        || masked_current[slot] != masked_previous[slot];
    end
  endfunction

  function automatic logic [SLOTS_PER_LANE-1:0] y_moved(input y_vector_t current,
                                                        input y_vector_t previous);
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      y_moved[slot] = current[slot] != previous[slot];
    end
  endfunction

  function automatic logic [SLOTS_PER_LANE-1:0] over_moved(input over_vector_t current,
                                                           input over_vector_t previous);
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      over_moved[slot] = current[slot] != previous[slot];
    end
  endfunction

  record_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !test_mode |=> (record_moved(record_mem, $past(record_mem), masked_mem, $past(masked_mem))
                    & ~$past(record_clock_enable)) == '0
  );

  y_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !test_mode |=> (y_moved(y_mem, $past(y_mem)) & ~$past(y_clock_enable)) == '0
  );

  over_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !test_mode |=> (over_moved(over_mem, $past(over_mem)) & ~$past(over_clock_enable)) == '0
  );

  // The over bits of physics slots in a skipped crossing are not clocked
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS);

  function automatic logic [SLOTS_PER_LANE-1:0] physics_slots();
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      physics_slots[slot] = slot * NUM_LANES + LANE_INDEX < NUM_CHANNELS;
    end
  endfunction

  localparam logic [SLOTS_PER_LANE-1:0] PHYSICS = physics_slots();

  skipped_over_still: assert property (
    @(posedge clk) disable iff (!rst_n)
    lane_hist_over_skip && !pl_hist_realign
      |-> (over_clock_enable & PHYSICS & (SLOTS_PER_LANE'(1) << over_slot)) == '0
  );

  // Buffer words stay still while the back end is idle
  pack_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !pack_clock_enable && !test_mode |=> $stable(pack_word_q) && $stable(pack_data_q)
  );

  pack_only_with_back_end: assert property (
    @(posedge clk) disable iff (!rst_n)
    pack_clock_enable |-> lane_hist_back_end
  );

  over_entry_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    over_base_q < 4'd9
  );

  // A slot's entry is written at its own phase, so one entry per slot and crossing
  record_at_slot_phase: assert property (
    @(posedge clk) disable iff (!rst_n)
    lane_hist_valid |-> int'(pl_hist_phase) == (int'(lane_hist_slot) + 1) % SLOTS_PER_LANE
  );

  // The record that arrives with a realigning strobe is dropped with its own prime
  logic [2**SLOT_W-1:0] prime_drop_padded;

  assign prime_drop_padded = (2**SLOT_W)'(hist_lane_prime_drop);

  prime_drop_of_strobe_record: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_hist_realign && lane_hist_valid |-> prime_drop_padded[lane_hist_slot] == lane_hist_prime
  );

  // UNWRITTEN ENTRIES
  // A slot's record phase is phase s + 1, and its latest one wrote the entry
  // that a realignment reads. Unlike the design, this copy is cleared in
  // skipped crossings too.
  logic [SLOTS_PER_LANE-1:0] record_phase;
  logic [SLOTS_PER_LANE-1:0] record_here;
  logic [SLOTS_PER_LANE-1:0] written_q;
  logic [SLOTS_PER_LANE-1:0] written_now;

  always_comb begin
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      record_phase[slot] = int'(pl_hist_phase) == (slot + 1) % SLOTS_PER_LANE;
      record_here[slot] = lane_hist_valid && int'(lane_hist_slot) == slot;
    end
  end

  assign written_now = record_here | (written_q & ~record_phase);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      written_q <= (record_here & record_phase) | (written_q & ~record_phase);
    end
  end

  restart_drop_only_written: assert property (
    @(posedge clk) disable iff (!rst_n)
    (hist_lane_restart_drop & ~written_now) == '0
  );

  prime_drop_only_written: assert property (
    @(posedge clk) disable iff (!rst_n)
    (hist_lane_prime_drop & ~written_now) == '0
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

bind dky_lane_history dky_lane_history_checker #(
  .NUM_CHANNELS (NUM_CHANNELS),
  .LANE_INDEX   (LANE_INDEX)
) u_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .pl_hist_phase      (pl_hist_phase),
  .lane_hist_valid    (lane_hist_valid),
  .lane_hist_slot     (lane_hist_slot),
  .pz_hist_valid      (pz_hist_valid),
  .pz_hist_slot       (pz_hist_slot),
  .hist_lane_upd_slot (hist_lane_upd_slot),
  .*
);
