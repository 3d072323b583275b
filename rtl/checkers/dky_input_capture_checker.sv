// Assertions for dky_input_capture.
// Checkers watch a few fields of shared structs, so unused bits are expected here
/* verilator lint_off UNUSEDSIGNAL */
module dky_input_capture_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input logic                                     clk,
  input logic                                     rst_n,
  input logic [PHASE_W-1:0]                       pl_ic_phase,
  input logic                                     pl_ic_capture,
  input logic                                     pl_ic_locked,
  input xing_info_t                               tt_ic_xing,
  input logic                                     capture_skip,
  input logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] lane_ic_mask,
  input lane_sample_t [NUM_LANES-1:0]             ic_lane_sample,
  input logic [NUM_LANES-1:0]                     ic_lane_enable,
  input logic [NUM_LANES-1:0]                     ic_lane_feed,
  input logic                                     test_mode,
  input logic [NUM_CHANNELS-1:0][SAMPLE_W-1:0]    capture_sample,
  input logic                                     capture_clock_enable,
  input logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] state_clock_enable,
  input logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0][SAMPLE_W-1:0] state_sample_prev,
  input logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] state_pedestal_prev
);

  // CLOCK GATES
  // The capture register takes a clock only at the capture cycle, and a slot's
  // pile-up state only in its presentation cycle
  capture_still_between_captures: assert property (
    @(posedge clk) disable iff (!rst_n)
    !pl_ic_capture && !test_mode |=> $stable(capture_sample)
  );

  // A skipped crossing's capture cycle gives the capture register no clock edge,
  // and the crossing record carries the same decision
  capture_shut_when_skipped: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_ic_capture && capture_skip |-> !capture_clock_enable
  );

  capture_still_when_skipped: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_ic_capture && capture_skip && !test_mode |=> $stable(capture_sample)
  );

  record_skip_matches_capture: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_ic_capture |=> tt_ic_xing.skip == $past(capture_skip)
  );

  // Every slot in one property, because the simulator's cost per cycle grows
  // faster than the number of assertion instances in the build
  typedef logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] slot_flags_t;
  typedef logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0][SAMPLE_W-1:0] slot_samples_t;

  function automatic logic state_moved_while_gated(input slot_samples_t current, input slot_samples_t previous,
                                                   input slot_flags_t enable_previous);
    state_moved_while_gated = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int s = 0; s < SLOTS_PER_LANE; s++) begin
        if (!enable_previous[l][s] && current[l][s] != previous[l][s]) begin
          state_moved_while_gated = 1'b1;
        end
      end
    end
  endfunction

  pileup_state_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !test_mode |=> !state_moved_while_gated(state_sample_prev, $past(state_sample_prev),
                                            $past(state_clock_enable))
  );

  localparam int NUM_SLOTS = num_slots(NUM_CHANNELS);
  localparam int DRAIN_CYCLES = 10;  // last load to the last write of the lane pipeline

  function automatic logic slot_used(input int lane, input int slot);
    return slot * NUM_LANES + lane < NUM_CHANNELS || slot * NUM_LANES + lane >= NUM_SLOTS - NUM_SHADOW;
  endfunction

  function automatic logic [SLOTS_PER_LANE-1:0] physics_slots(input int lane);
    logic [SLOTS_PER_LANE-1:0] physics;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      physics[slot] = slot * NUM_LANES + lane < NUM_CHANNELS;
    end
    return physics;
  endfunction

  function automatic logic [SLOTS_PER_LANE-1:0] used_slots(input int lane);
    logic [SLOTS_PER_LANE-1:0] used;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      used[slot] = slot_used(lane, slot);
    end
    return used;
  endfunction

  logic period_open;

  assign period_open = pl_ic_locked && tt_ic_xing.mode != MODE_OFF
                    && !(pl_ic_capture && pl_ic_phase != PHASE_W'(PHASE_LAST));

  // Crossing of the slot selected in the previous cycle, which is presented now
  logic      select_skip_q;
  run_mode_e select_mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_skip_q <= 1'b0;
      select_mode_q <= MODE_OFF;
    end else begin
      select_skip_q <= tt_ic_xing.skip;
      select_mode_q <= tt_ic_xing.mode;
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam logic [SLOTS_PER_LANE-1:0] USED = used_slots(lane);
    localparam logic [SLOTS_PER_LANE-1:0] PHYSICS = physics_slots(lane);

    // Slot s is presented at phase s + 1, slot 10 at phase 0
    slot_follows_phase: assert property (
      @(posedge clk) disable iff (!rst_n)
      ic_lane_sample[lane].valid |->
        ic_lane_sample[lane].slot == ((pl_ic_phase == '0) ? SLOT_W'(PHASE_LAST) : SLOT_W'(pl_ic_phase - 1'b1))
    );

    // The lane never stalls: every used slot is presented in every processed crossing
    // of a lane that takes samples
    every_slot_presented: assert property (
      @(posedge clk) disable iff (!rst_n)
      period_open && USED[pl_ic_phase] && !(tt_ic_xing.skip && PHYSICS[pl_ic_phase])
        |=> ic_lane_sample[lane].valid || !ic_lane_feed[lane]
    );

    // A skipped crossing presents no physics slot and writes no physics pile-up state
    skipped_physics_not_presented: assert property (
      @(posedge clk) disable iff (!rst_n)
      select_skip_q && ic_lane_sample[lane].valid |-> !PHYSICS[ic_lane_sample[lane].slot]
    );

    skipped_physics_state_shut: assert property (
      @(posedge clk) disable iff (!rst_n)
      select_skip_q |-> (state_clock_enable[lane] & PHYSICS) == '0
    );

    // Bypass on every physics sample of a PEDESTAL crossing, and the return on the
    // first RUN sample after the slot's last presented crossing was PEDESTAL
    bypass_on_pedestal_physics: assert property (
      @(posedge clk) disable iff (!rst_n)
      ic_lane_sample[lane].valid |-> ic_lane_sample[lane].bypass
        == (PHYSICS[ic_lane_sample[lane].slot] && select_mode_q == MODE_PEDESTAL)
    );

    restart_at_return: assert property (
      @(posedge clk) disable iff (!rst_n)
      ic_lane_sample[lane].valid |-> ic_lane_sample[lane].restart
        == (PHYSICS[ic_lane_sample[lane].slot] && select_mode_q == MODE_RUN
            && state_pedestal_prev[lane][ic_lane_sample[lane].slot]
            && (~lane_ic_mask[lane] & USED) != '0)
    );

    flags_only_when_valid: assert property (
      @(posedge clk) disable iff (!rst_n)
      !ic_lane_sample[lane].valid |-> !ic_lane_sample[lane].bypass && !ic_lane_sample[lane].restart
    );

    // The slot's PEDESTAL flag follows every presented crossing
    pedestal_prev_follows: assert property (
      @(posedge clk) disable iff (!rst_n)
      ic_lane_sample[lane].valid |=> state_pedestal_prev[lane][$past(ic_lane_sample[lane].slot)]
        == ($past(select_mode_q) == MODE_PEDESTAL && PHYSICS[$past(ic_lane_sample[lane].slot)])
    );

    // CLOCK STOP
    // A valid sample loads the lane pipeline, and so does a capture while the
    // feed is high, because a crossing with work among the last seven still has
    // updates to make. The clock must run DRAIN_CYCLES past the last load, and
    // through a whole period after it, in which every slot clears its written flag.
    logic       lane_loaded;
    logic [4:0] since_load_q;
    logic       period_closed_q;  // a capture at phase 10 since the last load

    assign lane_loaded = ic_lane_sample[lane].valid || (ic_lane_feed[lane] && pl_ic_capture);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_load_q <= '1;
      end else if (lane_loaded) begin
        since_load_q <= '0;
      end else if (since_load_q != '1) begin
        since_load_q <= since_load_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        period_closed_q <= 1'b1;
      end else if (lane_loaded) begin
        period_closed_q <= 1'b0;
      end else if (pl_ic_capture && pl_ic_phase == PHASE_W'(PHASE_LAST)) begin
        period_closed_q <= 1'b1;
      end
    end

    // A realigning strobe at phase p of either period after the feed stops ends
    // that period early, so the clock stops p + 12 cycles after the feed and not
    // 22. The strobe drops the updates prepared from it on, and the others have
    // written by then.
    clock_stops_when_empty: assert property (
      @(posedge clk) disable iff (!rst_n)
      $fell(ic_lane_enable[lane]) |-> since_load_q >= 5'(DRAIN_CYCLES) && period_closed_q
    );

    fed_lane_is_clocked: assert property (
      @(posedge clk) disable iff (!rst_n)
      ic_lane_feed[lane] |-> ic_lane_enable[lane]
    );

    unused_slot_idle: assert property (
      @(posedge clk) disable iff (!rst_n)
      ic_lane_sample[lane].valid |-> USED[ic_lane_sample[lane].slot]
    );

    valid_needs_lock: assert property (
      @(posedge clk) disable iff (!rst_n)
      ic_lane_sample[lane].valid |-> $past(pl_ic_locked)
    );

    start_only_when_valid: assert property (
      @(posedge clk) disable iff (!rst_n)
      ic_lane_sample[lane].acquire_start |-> ic_lane_sample[lane].valid
    );

    mask_follows_bank: assert property (
      @(posedge clk) disable iff (!rst_n)
      ic_lane_sample[lane].valid |-> ic_lane_sample[lane].masked == lane_ic_mask[lane][ic_lane_sample[lane].slot]
    );

    // An unmasked sample always finds the lane clock running
    work_has_clock: assert property (
      @(posedge clk) disable iff (!rst_n)
      ic_lane_sample[lane].valid && !ic_lane_sample[lane].masked |-> ic_lane_enable[lane]
    );
  end

  // COVER POINTS
  logic [NUM_LANES-1:0] cover_restart;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      cover_restart[lane] = ic_lane_sample[lane].restart;
    end
  end

  // The members that every covergroup is given are never used
  covergroup capture_cover_cg @(posedge clk);
    slot_returns_to_run: coverpoint cover_restart != '0 iff (rst_n) {bins hit = {1'b1};}
    capture_skipped: coverpoint pl_ic_capture && capture_skip iff (rst_n) {
      bins hit = {1'b1};
    }
  endgroup

  capture_cover_cg capture_cover = new();

endmodule

bind dky_input_capture dky_input_capture_checker #(
  .NUM_CHANNELS (NUM_CHANNELS)
) u_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .pl_ic_phase    (pl_ic_phase),
  .pl_ic_capture  (pl_ic_capture),
  .pl_ic_locked   (pl_ic_locked),
  .tt_ic_xing     (tt_ic_xing),
  .lane_ic_mask   (lane_ic_mask),
  .ic_lane_sample (ic_lane_sample),
  .ic_lane_enable (ic_lane_enable),
  .ic_lane_feed   (ic_lane_feed),
  .*
);
