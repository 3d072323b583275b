// Hit collection, edge bits, spatial OR and the keep and gate history.
module dky_neighbor_keep
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 128,
  parameter int NUM_NEIGHBORS = 8,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  logic                                      test_mode,
  input  logic [PHASE_W-1:0]                        pl_nk_phase,
  input  logic                                      pl_nk_start,
  input  logic                                      pl_nk_capture,
  input  xing_info_t                                tt_nk_xing,
  input  lane_global_cfg_t                          cfg_nk_global,
  input  logic [NUM_LANES-1:0]                      lane_nk_hit,
  input  chan_map_t [NUM_LANES-1:0]                 lane_nk_map,
  input  logic [EDGE_W-1:0]                         edge_left_in,
  input  logic [EDGE_W-1:0]                         edge_right_in,
  output logic [EDGE_W-1:0]                         edge_left_out,
  output logic [EDGE_W-1:0]                         edge_right_out,
  output logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0]  nk_lane_keep,
  output logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0]  nk_lane_gate
);

  localparam int NUM_SLOTS = num_slots(NUM_CHANNELS);
  localparam int PHYS_INDEX_W = $clog2(NUM_CHANNELS);
  localparam int PHYS_PAD = 1 << PHYS_INDEX_W;
  localparam int SHADOW_INDEX_W = $clog2(NUM_SHADOW);
  localparam int SHADOW_BASE_SLOT = NUM_SLOTS - NUM_SHADOW;
  localparam int REMOTE_W = 2 * EDGE_W;
  localparam int REMOTE_INDEX_W = $clog2(REMOTE_W);
  localparam int OFF_DEPTH = 4;  // crossings current - 1 .. current - 4
  localparam int EDGE_OFF_AGE = 2;  // H(t) loaded at the end of P(t+2)
  localparam int SPATIAL_OFF_AGE = 4;  // S(t) formed in P(t+4)
  localparam int HISTORY = 5;  // S(t+2) .. S(t-2) at the gate load
  localparam int KEEP_SPAN = 3;  // S(t+1) .. S(t-1) at the keep load

  localparam logic [MAP_W-SHADOW_INDEX_W-1:0] MAP_SHADOW_TAG =
    (MAP_W - SHADOW_INDEX_W)'(SHADOW_INDEX_BASE >> SHADOW_INDEX_W);
  localparam logic [MAP_W-REMOTE_INDEX_W-1:0] MAP_EDGE_TAG = MAP_EDGE_LEFT[MAP_W-1:REMOTE_INDEX_W];

  // Bit s * NUM_LANES + l is global slot q of lane l, slot s
  typedef logic [SLOTS_PER_LANE-1:0][NUM_LANES-1:0] hit_vector_t;

  // SLOT CLASSES
  function automatic logic [SLOTS_PER_LANE-1:0] lane_physics_slots(input int lane);
    logic [SLOTS_PER_LANE-1:0] result;
    for (int s = 0; s < SLOTS_PER_LANE; s++) begin
      result[s] = (s * NUM_LANES + lane) < NUM_CHANNELS;
    end
    return result;
  endfunction

  function automatic logic [SLOTS_PER_LANE-1:0] lane_shadow_slots(input int lane);
    logic [SLOTS_PER_LANE-1:0] result;
    for (int s = 0; s < SLOTS_PER_LANE; s++) begin
      result[s] = (s * NUM_LANES + lane) >= SHADOW_BASE_SLOT;
    end
    return result;
  endfunction

  function automatic logic edge_select(input logic [EDGE_SEL_W-1:0] select,
                                       input logic [PHYS_PAD-1:0] hits);
    logic [CHAN_W-1:0] channel;
    channel = CHAN_W'(select[EDGE_SEL_W-2:0]);
    return select[EDGE_SEL_W-1] && (channel < CHAN_W'(NUM_CHANNELS)) &&
      hits[channel[PHYS_INDEX_W-1:0]];
  endfunction

  localparam int BANKS = 2;  // physics (with unused slots) and shadow
  localparam int BANK_PHYSICS = 0;
  localparam int BANK_SHADOW = 1;

  logic                             locked_q;
  logic                             period_boundary;
  logic                             edge_sample;
  logic                             xing_off_now;
  logic [OFF_DEPTH:1]               xing_off_q;  // bit k: crossing current - k is OFF
  logic [OFF_DEPTH:1]               xing_skip_q;  // bit k: crossing current - k is skipped
  hit_vector_t                      hit_p2_q;
  hit_vector_t                      hit_p2_full;
  hit_vector_t                      hit_p2_taken;
  hit_vector_t                      hit_p3_q;
  hit_vector_t                      hit_p4_q;
  logic [NUM_SLOTS-1:0]             hit_p2_flat;
  logic [NUM_SLOTS-1:0]             hit_p4_flat;
  logic [SHADOW_BASE_SLOT-1:0]      hit_p3_physics_q;
  logic [SHADOW_BASE_SLOT-1:0]      hit_p4_physics_q;
  logic [NUM_SHADOW-1:0]            hit_p3_shadow_q;
  logic [NUM_SHADOW-1:0]            hit_p4_shadow_q;
  logic [PHYS_PAD-1:0]              edge_hits_p2;
  logic [EDGE_W-1:0]                edge_left_p2;
  logic [EDGE_W-1:0]                edge_right_p2;
  logic [REMOTE_W-1:0]              remote_now;
  logic [REMOTE_W-1:0]              remote_p3_q;
  logic [REMOTE_W-1:0]              remote_p3_full;
  logic [REMOTE_W-1:0]              remote_p4_q;
  logic [PHYS_PAD-1:0]              spatial_physics_p4;
  logic [NUM_SHADOW-1:0]            spatial_shadow_p4;
  logic [NUM_LANES-1:0]             spatial_p4;
  logic [SLOTS_PER_LANE-1:0]        phase_slot;  // one-hot slot of this phase
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0][HISTORY-1:0] spatial_history_q;
  logic                             nk_idle;
  logic                             boundary_clock_enable;
  logic                             boundary_clk;
  logic                             near_clock_enable;
  logic                             near_clk;
  logic                             far_clock_enable;
  logic                             far_clk;
  logic                             remote_clock_enable;
  logic                             remote_clk;
  logic [BANKS-1:0][SLOTS_PER_LANE-1:0] hit_clock_enable;
  logic [BANKS-1:0][SLOTS_PER_LANE-1:0] history_clock_enable;
  logic                             gate_clock_enable;
  logic                             gate_clk;
  logic                             gate_physics_clock_enable;
  logic                             gate_physics_clk;
  logic                             keep_clock_enable;
  logic                             keep_clk;
  logic                             history_physics_any;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] gate_next;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] gate_physics_q;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] gate_shadow_q;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] keep_next;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] keep_physics_q;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] keep_shadow_q;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] shadow_slots;

  // PERIOD BOUNDARY
  // Every capture ends a period, a realigning one at any phase. Loading at the
  // capture keeps the edge outputs at their fixed latency across a cut.
  assign period_boundary = pl_nk_capture;
  assign edge_sample = pl_nk_phase == PHASE_W'(EDGE_SAMPLE_PHASE);
  assign xing_off_now = !locked_q || (tt_nk_xing.mode == MODE_OFF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
    end else begin
      if (pl_nk_start) begin
        locked_q <= 1'b1;
      end
    end
  end

  // CLOCK GATES
  // With four OFF crossings behind, no hit coming in and every history bit clear,
  // each register would load the value it holds, so the slot, gate and keep
  // clocks stop. The crossing registers keep their boundary clock to see the
  // mode change. Physics keep bits go only to the buffer, so they load only
  // while the back end is active. Shadow keep bits load in every mode for the
  // self-test.
  //
  // Physics bits of a skipped crossing are zero. A physics register that would
  // take a skipped crossing's bits over another skipped crossing's, or an S
  // history or gate bank that is clear throughout, keeps its clock shut.
  assign nk_idle = (&xing_off_q) && (lane_nk_hit == '0) && (hit_p2_q == '0)
                && (spatial_history_q == '0) && (nk_lane_gate == '0)
                && (keep_shadow_q == '0);

  assign boundary_clock_enable = period_boundary;

  dky_clock_gate u_boundary_gate (
    .clk       (clk),
    .cg_enable (boundary_clock_enable),
    .test_mode (test_mode),
    .gated_clk (boundary_clk)
  );

  // H(t-2) and the edge outputs move at the boundary unless t-2 and t-3 are
  // skipped. The flops keep the boundary as their data enable, because the
  // strobe reaches it late and the gate alone can take the skip.
  assign near_clock_enable = period_boundary && !(xing_skip_q[2] && xing_skip_q[3]);

  dky_clock_gate u_near_gate (
    .clk       (clk),
    .cg_enable (near_clock_enable),
    .test_mode (test_mode),
    .gated_clk (near_clk)
  );

  assign far_clock_enable = period_boundary && !(xing_skip_q[3] && xing_skip_q[4]);

  dky_clock_gate u_far_gate (
    .clk       (clk),
    .cg_enable (far_clock_enable),
    .test_mode (test_mode),
    .gated_clk (far_clk)
  );

  // The clear at the boundary stays ungated, so that the late capture passes
  // one gate on its way to the clock gate
  assign remote_clock_enable = period_boundary || (edge_sample && !xing_skip_q[3]);

  dky_clock_gate u_remote_gate (
    .clk       (clk),
    .cg_enable (remote_clock_enable),
    .test_mode (test_mode),
    .gated_clk (remote_clk)
  );

  // Gate and shadow keep
  assign gate_clock_enable = pl_nk_start && !nk_idle;

  dky_clock_gate u_gate_gate (
    .clk       (clk),
    .cg_enable (gate_clock_enable),
    .test_mode (test_mode),
    .gated_clk (gate_clk)
  );

  assign gate_physics_clock_enable = gate_clock_enable
                                  && (history_physics_any || (gate_physics_q != '0));

  dky_clock_gate u_gate_physics_gate (
    .clk       (clk),
    .cg_enable (gate_physics_clock_enable),
    .test_mode (test_mode),
    .gated_clk (gate_physics_clk)
  );

  assign keep_clock_enable = pl_nk_start && tt_nk_xing.back_end_active;

  dky_clock_gate u_keep_gate (
    .clk       (clk),
    .cg_enable (keep_clock_enable),
    .test_mode (test_mode),
    .gated_clk (keep_clk)
  );

  // CROSSING MODE HISTORY
  always_ff @(posedge boundary_clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_off_q <= '1;
      xing_skip_q <= '0;
    end else if (period_boundary) begin
      xing_off_q <= {xing_off_q[OFF_DEPTH-1:1], xing_off_now};
      xing_skip_q <= {xing_skip_q[OFF_DEPTH-1:1], tt_nk_xing.skip};
    end
  end

  // SLOT BANKS
  // Each slot's hit bits and S history sit in a physics bank and a shadow bank.
  // Bits are cleared once snapshot, so slots that a cut period never reached
  // read as zero instead of the previous crossing's bits. The slot of the
  // capture cycle, slot 10 or the one a realigning strobe meets, goes into the
  // snapshot straight from the lane. Every S history shifts at the start, so a
  // cut period leaves zeros, not a skew, and a clear bank need not shift.
  for (genvar s = 0; s < SLOTS_PER_LANE; s++) begin : g_slot
    localparam int FIRST = s * NUM_LANES;
    localparam int SPLIT = (SHADOW_BASE_SLOT - FIRST < 0) ? 0
                         : (SHADOW_BASE_SLOT - FIRST > NUM_LANES) ? NUM_LANES
                         : SHADOW_BASE_SLOT - FIRST;  // first shadow lane of the slot
    localparam logic [NUM_LANES:0] SPLIT_BIT = (NUM_LANES + 1)'(1) << SPLIT;
    localparam logic [NUM_LANES-1:0] PHYSICS_LANES = NUM_LANES'(SPLIT_BIT - 1'b1);

    logic [BANKS-1:0][NUM_LANES-1:0]              bank_hit;
    logic [BANKS-1:0][NUM_LANES-1:0][HISTORY-1:0] bank_history;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      localparam logic [NUM_LANES-1:0] MEMBERS = (bank == BANK_PHYSICS) ? PHYSICS_LANES
                                                                        : ~PHYSICS_LANES;

      if (MEMBERS != '0) begin : g_used
        logic                                 hit_skip;
        logic                                 spatial_skip;
        logic                                 history_any;
        logic                                 hit_clk;
        logic                                 history_clk;
        logic [NUM_LANES-1:0]                 hit_q;
        logic [NUM_LANES-1:0][HISTORY-1:0]    history_q;

        assign hit_skip = (bank == BANK_PHYSICS) && xing_skip_q[2];
        assign spatial_skip = (bank == BANK_PHYSICS) && xing_skip_q[4];
        assign history_any = history_q != '0;

        assign hit_clock_enable[bank][s] = !nk_idle && !hit_skip
                                        && (phase_slot[s] || period_boundary);
        assign history_clock_enable[bank][s] = !nk_idle
            && ((phase_slot[s] && !spatial_skip) || (pl_nk_start && history_any));

        dky_clock_gate u_hit_gate (
          .clk       (clk),
          .cg_enable (hit_clock_enable[bank][s]),
          .test_mode (test_mode),
          .gated_clk (hit_clk)
        );

        dky_clock_gate u_history_gate (
          .clk       (clk),
          .cg_enable (history_clock_enable[bank][s]),
          .test_mode (test_mode),
          .gated_clk (history_clk)
        );

        always_ff @(posedge hit_clk or negedge rst_n) begin
          if (!rst_n) begin
            hit_q <= '0;
          end else if (period_boundary) begin
            hit_q <= '0;
          end else if (phase_slot[s]) begin
            hit_q <= lane_nk_hit & MEMBERS;
          end
        end

        always_ff @(posedge history_clk or negedge rst_n) begin
          if (!rst_n) begin
            history_q <= '0;
          end else if (pl_nk_start) begin
            for (int l = 0; l < NUM_LANES; l++) begin
              history_q[l] <= {history_q[l][HISTORY-2:0],
                               MEMBERS[l] && phase_slot[s] && spatial_p4[l]};
            end
          end else if (phase_slot[s]) begin
            for (int l = 0; l < NUM_LANES; l++) begin
              history_q[l][0] <= MEMBERS[l] && spatial_p4[l];
            end
          end
        end

        assign bank_hit[bank] = hit_q;
        assign bank_history[bank] = history_q;
      end else begin : g_empty
        assign hit_clock_enable[bank][s] = 1'b0;
        assign history_clock_enable[bank][s] = 1'b0;
        assign bank_hit[bank] = '0;
        assign bank_history[bank] = '0;
      end
    end

    assign hit_p2_q[s] = bank_hit[BANK_PHYSICS] | bank_hit[BANK_SHADOW];

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_view
      assign spatial_history_q[l][s] = bank_history[BANK_PHYSICS][l] | bank_history[BANK_SHADOW][l];
    end
  end

  // HIT COLLECTION
  // The physics bits of a skipped crossing are taken as zero
  for (genvar s = 0; s < SLOTS_PER_LANE; s++) begin : g_hit
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      localparam logic PHYSICS = s * NUM_LANES + l < SHADOW_BASE_SLOT;

      assign hit_p2_full[s][l] = phase_slot[s] ? lane_nk_hit[l] : hit_p2_q[s][l];
      assign hit_p2_taken[s][l] = hit_p2_full[s][l] && !(PHYSICS && xing_skip_q[2]);
    end
  end

  // SNAPSHOTS
  assign hit_p2_flat = hit_p2_taken;

  always_ff @(posedge boundary_clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_p3_shadow_q <= '0;
      hit_p4_shadow_q <= '0;
    end else if (period_boundary) begin
      hit_p3_shadow_q <= hit_p2_flat[SHADOW_BASE_SLOT+:NUM_SHADOW];
      hit_p4_shadow_q <= hit_p3_shadow_q;
    end
  end

  always_ff @(posedge near_clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_p3_physics_q <= '0;
    end else if (period_boundary) begin
      hit_p3_physics_q <= hit_p2_flat[SHADOW_BASE_SLOT-1:0];
    end
  end

  always_ff @(posedge far_clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_p4_physics_q <= '0;
      remote_p4_q <= '0;
    end else if (period_boundary) begin
      hit_p4_physics_q <= hit_p3_physics_q;
      remote_p4_q <= remote_p3_full;
    end
  end

  assign hit_p3_q = {hit_p3_shadow_q, hit_p3_physics_q};
  assign hit_p4_q = {hit_p4_shadow_q, hit_p4_physics_q};

  // EDGE OUTPUTS
  // The selects are read in the last cycle of P(t+2), so the copy for crossing t
  // must be active by then. A cut at phase 0 of the commit's stage-2 period
  // reads them a cycle before the copy, so that crossing keeps the old selects.
  assign edge_hits_p2 = PHYS_PAD'(hit_p2_flat[NUM_CHANNELS-1:0]);

  always_comb begin
    for (int i = 0; i < EDGE_W; i++) begin
      edge_left_p2[i] = edge_select(cfg_nk_global.edge_left_sel[i], edge_hits_p2);
      edge_right_p2[i] = edge_select(cfg_nk_global.edge_right_sel[i], edge_hits_p2);
    end
  end

  always_ff @(posedge near_clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_left_out <= '0;
      edge_right_out <= '0;
    end else if (period_boundary) begin
      edge_left_out <= (xing_off_q[EDGE_OFF_AGE] || xing_skip_q[EDGE_OFF_AGE]) ? '0 : edge_left_p2;
      edge_right_out <= (xing_off_q[EDGE_OFF_AGE] || xing_skip_q[EDGE_OFF_AGE]) ? '0 : edge_right_p2;
    end
  end

  // EDGE INPUTS
  // Cleared once snapshot, for a cut period that ends before the sample. A cut
  // at the sample phase passes the sample straight to the snapshot. The inputs
  // of a skipped crossing are neither sampled nor passed.
  assign remote_now = {edge_right_in, edge_left_in};
  assign remote_p3_full = xing_skip_q[3] ? '0 : edge_sample ? remote_now : remote_p3_q;

  always_ff @(posedge remote_clk or negedge rst_n) begin
    if (!rst_n) begin
      remote_p3_q <= '0;
    end else if (period_boundary) begin
      remote_p3_q <= '0;
    end else if (edge_sample && !xing_skip_q[3]) begin
      remote_p3_q <= remote_now;
    end
  end

  // SPATIAL OR
  always_comb begin
    for (int s = 0; s < SLOTS_PER_LANE; s++) begin
      phase_slot[s] = pl_nk_phase == PHASE_W'(s);
    end
  end

  assign hit_p4_flat = hit_p4_q;
  assign spatial_physics_p4 = PHYS_PAD'(hit_p4_flat[NUM_CHANNELS-1:0]);
  assign spatial_shadow_p4 = hit_p4_flat[SHADOW_BASE_SLOT+:NUM_SHADOW];

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    localparam logic [SLOTS_PER_LANE-1:0] PHYSICS_SLOTS = lane_physics_slots(l);
    localparam logic [SLOTS_PER_LANE-1:0] SHADOW_SLOTS = lane_shadow_slots(l);

    logic [SLOTS_PER_LANE-1:0] lane_hits;
    logic own_hit;
    logic physics_any;
    logic shadow_any;

    always_comb begin
      for (int s = 0; s < SLOTS_PER_LANE; s++) begin
        lane_hits[s] = hit_p4_q[s][l];
      end
      own_hit = |(lane_hits & phase_slot);
      physics_any = 1'b0;
      shadow_any = 1'b0;
      for (int j = 0; j < NUM_NEIGHBORS; j++) begin
        if (lane_nk_map[l][j] < MAP_W'(NUM_CHANNELS)) begin
          physics_any |= spatial_physics_p4[lane_nk_map[l][j][PHYS_INDEX_W-1:0]];
        end
        if (lane_nk_map[l][j][MAP_W-1:REMOTE_INDEX_W] == MAP_EDGE_TAG) begin
          physics_any |= remote_p4_q[lane_nk_map[l][j][REMOTE_INDEX_W-1:0]];
        end
        if (lane_nk_map[l][j][MAP_W-1:SHADOW_INDEX_W] == MAP_SHADOW_TAG) begin
          shadow_any |= spatial_shadow_p4[lane_nk_map[l][j][SHADOW_INDEX_W-1:0]];
        end
      end
      spatial_p4[l] = !xing_off_q[SPATIAL_OFF_AGE] &&
        ((|(PHYSICS_SLOTS & phase_slot) && !xing_skip_q[SPATIAL_OFF_AGE] &&
          (own_hit || physics_any)) ||
         (|(SHADOW_SLOTS & phase_slot) && (own_hit || shadow_any)));
    end
  end

  // KEEP AND GATE
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      shadow_slots[l] = lane_shadow_slots(l);
      for (int s = 0; s < SLOTS_PER_LANE; s++) begin
        keep_next[l][s] = |spatial_history_q[l][s][KEEP_SPAN-1:0];
        gate_next[l][s] = |spatial_history_q[l][s];
      end
    end
    history_physics_any = (gate_next & ~shadow_slots) != '0;
  end

  always_ff @(posedge gate_clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_shadow_q <= '0;
      keep_shadow_q <= '0;
    end else if (gate_clock_enable) begin
      gate_shadow_q <= gate_next & shadow_slots;
      keep_shadow_q <= keep_next & shadow_slots;
    end
  end

  always_ff @(posedge gate_physics_clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_physics_q <= '0;
    end else if (gate_physics_clock_enable) begin
      gate_physics_q <= gate_next & ~shadow_slots;
    end
  end

  always_ff @(posedge keep_clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_physics_q <= '0;
    end else if (keep_clock_enable) begin
      keep_physics_q <= keep_next & ~shadow_slots;
    end
  end

  assign nk_lane_gate = gate_physics_q | gate_shadow_q;
  assign nk_lane_keep = keep_physics_q | keep_shadow_q;

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = &{
    1'b0,
    test_mode,
    tt_nk_xing,
    cfg_nk_global,
    lane_nk_map,
    hit_p2_flat,
    hit_p4_flat
  };

endmodule
