// Capture register, per-lane slot mux, saturation, pile-up and acquisition starts.
module dky_input_capture
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  logic                                      test_mode,
  input  logic [NUM_CHANNELS*SAMPLE_W-1:0]          adc_sample,
  input  logic [PHASE_W-1:0]                        pl_ic_phase,
  input  logic                                      pl_ic_capture,
  input  logic                                      pl_ic_start,
  input  logic                                      pl_ic_locked,
  input  logic                                      pl_ic_strobe_ok,
  input  logic                                      pl_ic_fcmd_bcr,
  input  logic                                      pl_ic_fcmd_resync,
  input  xing_info_t                                tt_ic_xing,
  input  logic                                      tt_ic_skip_natural,
  input  logic                                      tt_ic_skip_preset,
  input  lane_global_cfg_t                          cfg_ic_global,
  input  logic [NUM_SHADOW-1:0][SAMPLE_W-1:0]       st_ic_shadow_sample,
  input  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0]  lane_ic_mask,
  output lane_sample_t [NUM_LANES-1:0]              ic_lane_sample,
  output logic [NUM_LANES-1:0]                      ic_lane_enable
);

  localparam int NUM_SLOTS = num_slots(NUM_CHANNELS);
  localparam int SHADOW_FIRST = NUM_SLOTS - NUM_SHADOW;
  localparam int WORK_HISTORY = 9;  // crossings a lane keeps its clock after its last work
  localparam int FEED_HISTORY = WORK_HISTORY - 2;  // crossings a lane keeps taking samples
  localparam int DIFF_SAMPLE_W = SAMPLE_W + 1;
  localparam int SINCE_W = PILEUP_WINDOW_W;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  logic [NUM_LANES-1:0] ic_lane_feed;

  // SLOT KINDS
  function automatic logic slot_is_physics(input int lane, input int slot);
    return slot * NUM_LANES + lane < NUM_CHANNELS;
  endfunction

  function automatic logic slot_is_shadow(input int lane, input int slot);
    return slot * NUM_LANES + lane >= SHADOW_FIRST;
  endfunction

  function automatic logic [SLOTS_PER_LANE-1:0] used_slots(input int lane);
    logic [SLOTS_PER_LANE-1:0] used;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      used[slot] = slot_is_physics(lane, slot) || slot_is_shadow(lane, slot);
    end
    return used;
  endfunction

  // CAPTURE CLOCKS
  // Registers loaded only at the capture cycle take a clock only then. The
  // physics samples of a skipped crossing are never presented, so the capture
  // register keeps its clock shut for that crossing. A BCR or RESYNC with the
  // strobe selects the skip of the preset BCID, both tests being ready early,
  // so the strobe reaches the gate through a select and an AND.
  logic crossing_clk;
  logic capture_skip;
  logic capture_clock_enable;
  logic capture_clk;

  dky_clock_gate u_crossing_gate (
    .clk       (clk),
    .cg_enable (pl_ic_capture),
    .test_mode (test_mode),
    .gated_clk (crossing_clk)
  );

  assign capture_skip = (pl_ic_strobe_ok && (pl_ic_fcmd_bcr || pl_ic_fcmd_resync))
      ? tt_ic_skip_preset : tt_ic_skip_natural;
  assign capture_clock_enable = pl_ic_capture && !capture_skip;

  dky_clock_gate u_capture_gate (
    .clk       (clk),
    .cg_enable (capture_clock_enable),
    .test_mode (test_mode),
    .gated_clk (capture_clk)
  );

  // CAPTURE REGISTER
  logic [NUM_CHANNELS-1:0][SAMPLE_W-1:0] capture_sample;

  always_ff @(posedge capture_clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_sample <= '0;
    end else if (pl_ic_capture) begin
      capture_sample <= adc_sample;
    end
  end

  // CROSSING MODE
  logic mode_live;
  logic mode_pedestal;
  logic mode_run;

  assign mode_live = tt_ic_xing.mode != MODE_OFF;
  assign mode_pedestal = tt_ic_xing.mode == MODE_PEDESTAL;
  assign mode_run = tt_ic_xing.mode == MODE_RUN;

  // A realigning capture ends the period early. Its slot would reach the lane
  // in phase 0 of the new period, out of order, so it is dropped.
  logic select_open;

  assign select_open = pl_ic_locked && !(pl_ic_capture && pl_ic_phase != PHASE_W'(PHASE_LAST));

  // PER LANE
  // Pile-up state views for the checker
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0]               state_clock_enable;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0][SAMPLE_W-1:0] state_sample_prev;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0]               state_pedestal_prev;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam logic [SLOTS_PER_LANE-1:0] USED = used_slots(lane);

    logic [SLOTS_PER_LANE-1:0]               phase_slot;
    logic [SLOTS_PER_LANE-1:0]               slot_physics;
    logic [SLOTS_PER_LANE-1:0][SAMPLE_W-1:0] slot_sample;
    logic [SLOTS_PER_LANE-1:0][SAMPLE_W-1:0] sample_prev;
    logic [SLOTS_PER_LANE-1:0][SINCE_W-1:0]  since;
    logic [SLOTS_PER_LANE-1:0]               mask_prev;
    logic [SLOTS_PER_LANE-1:0]               live_prev;
    logic [SLOTS_PER_LANE-1:0]               pedestal_prev;

    // Select stage, phase s
    // One slot index per lane, kept so that synthesis does not merge them
    // into a single register that fans out to every lane.
    logic                            sel_present_s0;
    (* keep *) logic [SLOT_W-1:0]    sel_slot_s0;
    logic [SAMPLE_W-1:0]             sel_sample_s0;
    logic signed [DIFF_SAMPLE_W-1:0] sel_step_s0;
    logic [SINCE_W-1:0]              sel_since_s0;
    logic                            sel_mask_prev_s0;
    logic                            sel_live_s0;
    logic                            sel_first_s0;
    logic                            sel_bypass_s0;
    logic                            sel_restart_s0;
    logic                            sel_pedestal_s0;

    logic [SAMPLE_W-1:0]             mux_sample;
    logic [SAMPLE_W-1:0]             mux_sample_prev;
    logic [SINCE_W-1:0]              mux_since;
    logic                            mux_mask_prev;
    logic                            mux_live_prev;
    logic                            mux_pedestal_prev;
    logic                            mux_used;
    logic                            mux_physics;
    logic                            mux_present;

    // Presentation stage, phase s + 1
    logic out_masked_s1;
    logic out_saturated_s1;
    logic out_rise_s1;
    logic out_pileup_s1;
    logic out_start_s1;
    logic out_gated_s1;
    logic work_now;
    logic [WORK_HISTORY-1:0] work_history;

    for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_slot
      localparam int GSLOT = slot * NUM_LANES + lane;

      assign phase_slot[slot] = pl_ic_phase == PHASE_W'(slot);

      if (slot_is_physics(lane, slot)) begin : g_physics
        assign slot_sample[slot] = capture_sample[GSLOT];
        assign slot_physics[slot] = 1'b1;
      end else if (slot_is_shadow(lane, slot)) begin : g_shadow
        assign slot_sample[slot] = st_ic_shadow_sample[GSLOT-SHADOW_FIRST];
        assign slot_physics[slot] = 1'b0;
      end else begin : g_unused
        assign slot_sample[slot] = '0;
        assign slot_physics[slot] = 1'b0;
      end
    end

    // SLOT MUX
    always_comb begin
      mux_sample = '0;
      mux_sample_prev = '0;
      mux_since = '0;
      mux_mask_prev = 1'b0;
      mux_live_prev = 1'b0;
      mux_pedestal_prev = 1'b0;
      mux_used = 1'b0;
      mux_physics = 1'b0;
      for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
        if (phase_slot[slot]) begin
          mux_sample = slot_sample[slot];
          mux_sample_prev = sample_prev[slot];
          mux_since = since[slot];
          mux_mask_prev = mask_prev[slot];
          mux_live_prev = live_prev[slot];
          mux_pedestal_prev = pedestal_prev[slot];
          mux_used = USED[slot];
          mux_physics = slot_physics[slot];
        end
      end
    end

    // Physics slots of a skipped crossing are handled as unused slots
    assign mux_present = select_open && mux_used && !(mux_physics && tt_ic_xing.skip);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sel_present_s0 <= 1'b0;
        sel_slot_s0 <= '0;
        sel_sample_s0 <= '0;
        sel_step_s0 <= '0;
        sel_since_s0 <= '0;
        sel_mask_prev_s0 <= 1'b0;
        sel_live_s0 <= 1'b0;
        sel_first_s0 <= 1'b0;
        sel_bypass_s0 <= 1'b0;
        sel_restart_s0 <= 1'b0;
        sel_pedestal_s0 <= 1'b0;
      end else begin
        sel_present_s0 <= mux_present;
        if (mux_present) begin
          sel_slot_s0 <= pl_ic_phase;
          sel_sample_s0 <= mux_sample;
          sel_step_s0 <= $signed({1'b0, mux_sample}) - $signed({1'b0, mux_sample_prev});
          sel_since_s0 <= mux_since;
          sel_mask_prev_s0 <= mux_mask_prev;
          sel_live_s0 <= mode_live;
          sel_first_s0 <= mode_live && !mux_live_prev;
          sel_bypass_s0 <= mux_physics && mode_pedestal;
          sel_restart_s0 <= mux_physics && mode_run && mux_pedestal_prev;
          sel_pedestal_s0 <= mode_pedestal;
        end
      end
    end

    // FLAGS
    // Stage-0 settings and masks change at the end of phase 0, so the flags are
    // formed in the presentation cycle, where every slot sees its crossing's values.
    logic [2**SLOT_W-1:0] mask_vector;

    assign mask_vector = {{(2**SLOT_W - SLOTS_PER_LANE){1'b1}}, lane_ic_mask[lane]};
    assign out_masked_s1 = mask_vector[sel_slot_s0];
    assign out_saturated_s1 = sel_sample_s0 >= cfg_ic_global.sat_level;
    assign out_rise_s1 = sel_step_s0 > $signed({1'b0, cfg_ic_global.pileup_step});
    assign out_pileup_s1 = out_rise_s1 && (sel_since_s0 < cfg_ic_global.pileup_window);
    assign out_start_s1 = sel_first_s0 || (!out_masked_s1 && sel_mask_prev_s0);
    assign out_gated_s1 = (~lane_ic_mask[lane] & USED) == '0;

    always_comb begin
      ic_lane_sample[lane] = '0;
      ic_lane_sample[lane].valid = sel_present_s0 && sel_live_s0 && ic_lane_feed[lane];
      ic_lane_sample[lane].slot = sel_slot_s0;
      ic_lane_sample[lane].sample = sel_sample_s0;
      ic_lane_sample[lane].saturated = out_saturated_s1;
      ic_lane_sample[lane].pileup = out_pileup_s1;
      ic_lane_sample[lane].masked = out_masked_s1;
      ic_lane_sample[lane].acquire_start = sel_present_s0 && sel_live_s0 && ic_lane_feed[lane] &&
                                           out_start_s1;
      ic_lane_sample[lane].bypass = ic_lane_sample[lane].valid && sel_bypass_s0;
      ic_lane_sample[lane].restart = ic_lane_sample[lane].valid && sel_restart_s0 && !out_gated_s1;
    end

    // PILE-UP STATE
    // Each slot's state is clocked only in its own presentation cycle
    for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_state
      logic                state_write;
      logic                state_clk;
      logic [SAMPLE_W-1:0] slot_sample_prev_q;
      logic [SINCE_W-1:0]  slot_since_q;
      logic                slot_mask_prev_q;
      logic                slot_live_prev_q;  // mode of the slot's last presented crossing
      logic                slot_pedestal_prev_q;

      assign state_write = sel_present_s0 && (sel_slot_s0 == SLOT_W'(slot)) && USED[slot];
      assign state_clock_enable[lane][slot] = state_write;
      assign state_sample_prev[lane][slot] = slot_sample_prev_q;
      assign sample_prev[slot] = slot_sample_prev_q;
      assign since[slot] = slot_since_q;
      assign mask_prev[slot] = slot_mask_prev_q;
      assign live_prev[slot] = slot_live_prev_q;
      assign pedestal_prev[slot] = slot_pedestal_prev_q;
      assign state_pedestal_prev[lane][slot] = slot_pedestal_prev_q;

      dky_clock_gate u_state_gate (
        .clk       (clk),
        .cg_enable (state_write),
        .test_mode (test_mode),
        .gated_clk (state_clk)
      );

      always_ff @(posedge state_clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_sample_prev_q <= '0;
          slot_since_q <= SINCE_MAX;
          slot_mask_prev_q <= 1'b0;
          slot_live_prev_q <= 1'b0;
          slot_pedestal_prev_q <= 1'b0;
        end else if (state_write) begin
          slot_sample_prev_q <= sel_sample_s0;
          slot_since_q <= out_rise_s1 ? '0
                                      : (slot_since_q == SINCE_MAX) ? SINCE_MAX : slot_since_q + 1'b1;
          slot_mask_prev_q <= out_masked_s1;
          slot_live_prev_q <= sel_live_s0;
          slot_pedestal_prev_q <= sel_pedestal_s0 && slot_physics[slot];
        end
      end
    end

    // LANE ENABLE
    // Combinational, so that an unmask at the stage-0 pulse opens the lane clock
    // in time for slot 0. A skipped crossing counts as work, because its shadow
    // slots run and the lane pipeline still drains the crossings before it.
    assign work_now = pl_ic_locked && mode_live && |(~lane_ic_mask[lane] & USED);

    always_ff @(posedge crossing_clk or negedge rst_n) begin
      if (!rst_n) begin
        work_history <= '0;
      end else if (pl_ic_capture) begin
        work_history <= {work_history[WORK_HISTORY-2:0], work_now};
      end
    end

    // Samples stop two crossings before the clock does, so that the lane pipeline
    // is empty when its clock stops and nothing stale comes out when it restarts.
    assign ic_lane_feed[lane] = work_now || |work_history[FEED_HISTORY-1:0];
    assign ic_lane_enable[lane] = work_now || |work_history;
  end

  // Slots are selected by phase, and only the run mode, the skip and the
  // capture settings are taken from the crossing record and the global settings
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{pl_ic_start, tt_ic_xing, cfg_ic_global};
  // verilator lint_on UNUSEDSIGNAL

endmodule
