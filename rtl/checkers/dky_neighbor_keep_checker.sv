// Assertions for dky_neighbor_keep.
module dky_neighbor_keep_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input logic                                     clk,
  input logic                                     rst_n,
  input logic [PHASE_W-1:0]                       pl_nk_phase,
  input logic                                     pl_nk_start,
  input logic                                     pl_nk_capture,
  input xing_info_t                               tt_nk_xing,
  input lane_global_cfg_t                         cfg_nk_global,
  input logic [NUM_LANES-1:0]                     lane_nk_hit,
  input logic [EDGE_W-1:0]                        edge_left_in,
  input logic [EDGE_W-1:0]                        edge_right_in,
  input logic [EDGE_W-1:0]                        edge_left_out,
  input logic [EDGE_W-1:0]                        edge_right_out,
  input logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] nk_lane_keep,
  input logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] nk_lane_gate,
  input logic [NUM_LANES-1:0]                     spatial_p4,
  input logic                                     test_mode,
  input logic [1:0][SLOTS_PER_LANE-1:0]           hit_clock_enable,
  input logic [1:0][SLOTS_PER_LANE-1:0]           history_clock_enable,
  input logic                                     boundary_clock_enable,
  input logic                                     near_clock_enable,
  input logic                                     far_clock_enable,
  input logic                                     remote_clock_enable,
  input logic                                     gate_clock_enable,
  input logic                                     gate_physics_clock_enable,
  input logic                                     keep_clock_enable,
  input logic [SLOTS_PER_LANE-1:0][NUM_LANES-1:0] hit_p2_q,
  input logic [SLOTS_PER_LANE-1:0][NUM_LANES-1:0] hit_p3_q,
  input logic [SLOTS_PER_LANE-1:0][NUM_LANES-1:0] hit_p4_q,
  input logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0][4:0] spatial_history_q,
  input logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] keep_physics_q,
  input logic [2*EDGE_W-1:0]                      remote_p3_q,
  input logic [2*EDGE_W-1:0]                      remote_p4_q,
  input logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] gate_physics_q,
  input logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] gate_shadow_q,
  input logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] keep_shadow_q
);

  localparam int NUM_SLOTS = num_slots(NUM_CHANNELS);
  localparam int HIT_STAGE = 2;  // H(t) arrives in P(t+2)
  localparam int EDGE_STAGE = 3;  // H(t) on the edge outputs in P(t+3)
  localparam int STARTS_W = 2;
  localparam int SPATIAL_STAGE = 4;  // S(t) formed in P(t+4)
  localparam int RING_W = 3;
  localparam int RING = 1 << RING_W;  // periods remembered, more than D_GATE
  localparam int SETTLE = (D_GATE + 2) * SLOTS_PER_LANE;
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  typedef logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] slot_vector_t;

  function automatic slot_vector_t used_slots();
    slot_vector_t result;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int s = 0; s < SLOTS_PER_LANE; s++) begin
        result[l][s] = (s * NUM_LANES + l < NUM_CHANNELS) ||
          (s * NUM_LANES + l >= NUM_SLOTS - NUM_SHADOW);
      end
    end
    return result;
  endfunction

  function automatic slot_vector_t shadow_slots();
    slot_vector_t result;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int s = 0; s < SLOTS_PER_LANE; s++) begin
        result[l][s] = s * NUM_LANES + l >= NUM_SLOTS - NUM_SHADOW;
      end
    end
    return result;
  endfunction

  function automatic slot_vector_t physics_slots();
    slot_vector_t result;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int s = 0; s < SLOTS_PER_LANE; s++) begin
        result[l][s] = s * NUM_LANES + l < NUM_CHANNELS;
      end
    end
    return result;
  endfunction

  localparam slot_vector_t USED_SLOTS = used_slots();
  localparam slot_vector_t SHADOW_SLOTS = shadow_slots();
  localparam slot_vector_t PHYSICS_SLOTS = physics_slots();
  localparam int SHADOW_BASE_SLOT = NUM_SLOTS - NUM_SHADOW;

  // CLOCK GATES
  // A closed gate leaves its registers as they were. The slot gates are checked
  // for every slot in one property, because the simulator's cost per cycle
  // grows faster than the number of assertion instances in the build.
  typedef logic [SLOTS_PER_LANE-1:0][NUM_LANES-1:0] hit_vector_t;
  typedef logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0][4:0] history_vector_t;

  function automatic hit_vector_t shadow_hits();
    for (int s = 0; s < SLOTS_PER_LANE; s++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        shadow_hits[s][l] = s * NUM_LANES + l >= SHADOW_BASE_SLOT;
      end
    end
  endfunction

  localparam hit_vector_t SHADOW_HITS = shadow_hits();

  // Bank 1 of a slot holds its shadow bits, bank 0 the others
  function automatic logic slot_moved_while_gated(input hit_vector_t hit_current,
                                                  input hit_vector_t hit_previous,
                                                  input history_vector_t history_current,
                                                  input history_vector_t history_previous,
                                                  input logic [1:0][SLOTS_PER_LANE-1:0] hit_enable,
                                                  input logic [1:0][SLOTS_PER_LANE-1:0] history_enable);
    int bank;
    slot_moved_while_gated = 1'b0;
    for (int s = 0; s < SLOTS_PER_LANE; s++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        bank = int'(SHADOW_SLOTS[l][s]);
        if (!hit_enable[bank][s] && hit_current[s][l] != hit_previous[s][l]) begin
          slot_moved_while_gated = 1'b1;
        end
        if (!history_enable[bank][s] && history_current[l][s] != history_previous[l][s]) begin
          slot_moved_while_gated = 1'b1;
        end
      end
    end
  endfunction

  slot_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !test_mode |=> !slot_moved_while_gated(hit_p2_q, $past(hit_p2_q), spatial_history_q,
                                           $past(spatial_history_q), $past(hit_clock_enable),
                                           $past(history_clock_enable))
  );

  boundary_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !boundary_clock_enable && !test_mode
      |=> $stable(hit_p3_q & SHADOW_HITS) && $stable(hit_p4_q & SHADOW_HITS)
  );

  near_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !near_clock_enable && !test_mode
      |=> $stable(hit_p3_q & ~SHADOW_HITS) && $stable({edge_left_out, edge_right_out})
  );

  far_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !far_clock_enable && !test_mode |=> $stable(hit_p4_q & ~SHADOW_HITS) && $stable(remote_p4_q)
  );

  remote_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !remote_clock_enable && !test_mode |=> $stable(remote_p3_q)
  );

  gate_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !gate_clock_enable && !test_mode |=> $stable(gate_shadow_q) && $stable(keep_shadow_q)
  );

  gate_physics_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !gate_physics_clock_enable && !test_mode |=> $stable(gate_physics_q)
  );

  keep_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !keep_clock_enable && !test_mode |=> $stable(keep_physics_q)
  );

  // Physics keep bits go only to the buffer, so they hold while the back end is idle
  physics_keep_held_while_idle: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_nk_start && !tt_nk_xing.back_end_active |=> $stable(nk_lane_keep & ~SHADOW_SLOTS)
  );

  // REGULAR PERIODS
  // Timing is checked once the last nine periods all lasted eleven cycles
  logic                phase_last_q;
  logic                irregular;
  logic [SETTLE_W-1:0] regular_cycles_q;
  logic                settled;

  assign irregular = (pl_nk_phase == '0 && !pl_nk_start) || (pl_nk_start && !phase_last_q);
  assign settled = regular_cycles_q == SETTLE_W'(SETTLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_last_q <= 1'b0;
      regular_cycles_q <= '0;
    end else begin
      phase_last_q <= pl_nk_phase == PHASE_W'(PHASE_LAST);
      if (irregular) begin
        regular_cycles_q <= '0;
      end else if (!settled) begin
        regular_cycles_q <= regular_cycles_q + 1'b1;
      end
    end
  end

  // PERIOD RECORDS
  logic [RING_W-1:0] period_q;
  logic [RING_W-1:0] period;
  slot_vector_t      spatial_seen_q [RING];
  slot_vector_t      hit_seen_q [RING];
  logic [RING-1:0]   off_seen_q;
  logic [RING-1:0]   skip_seen_q;

  assign period = pl_nk_start ? period_q + 1'b1 : period_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q <= '0;
      off_seen_q <= '1;
      skip_seen_q <= '0;
      for (int p = 0; p < RING; p++) begin
        spatial_seen_q[p] <= '0;
        hit_seen_q[p] <= '0;
      end
    end else begin
      period_q <= period;
      off_seen_q[period] <= tt_nk_xing.mode == MODE_OFF;
      skip_seen_q[period] <= tt_nk_xing.skip;
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < SLOTS_PER_LANE; s++) begin
          if (pl_nk_phase == PHASE_W'(s)) begin
            spatial_seen_q[period][l][s] <= spatial_p4[l];
            hit_seen_q[period][l][s] <= lane_nk_hit[l];
          end
        end
      end
    end
  end

  function automatic logic [RING_W-1:0] back(input logic [RING_W-1:0] current, input int periods);
    return RING_W'(int'(current) - periods);
  endfunction

  // EXPECTED KEEP AND GATE
  slot_vector_t keep_expected;
  slot_vector_t gate_expected;
  slot_vector_t keep_by_own_hit;
  slot_vector_t gate_by_own_hit;

  always_comb begin
    keep_expected = '0;
    gate_expected = '0;
    for (int d = -1; d <= 1; d++) begin
      keep_expected |= spatial_seen_q[back(period, D_KEEP - SPATIAL_STAGE - d)];
    end
    for (int d = -2; d <= 2; d++) begin
      gate_expected |= spatial_seen_q[back(period, D_GATE - SPATIAL_STAGE - d)];
    end
    keep_by_own_hit = off_seen_q[back(period, D_KEEP)] ? '0 :
      hit_seen_q[back(period, D_KEEP - HIT_STAGE)] & USED_SLOTS
        & ~(skip_seen_q[back(period, D_KEEP)] ? PHYSICS_SLOTS : '0);
    gate_by_own_hit = off_seen_q[back(period, D_GATE)] ? '0 :
      hit_seen_q[back(period, D_GATE - HIT_STAGE)] & USED_SLOTS
        & ~(skip_seen_q[back(period, D_GATE)] ? PHYSICS_SLOTS : '0);
  end

  // KEEP AND GATE TIMING
  // Physics keep bits are checked while the back end is active, shadow keep bits always
  slot_vector_t keep_checked;

  assign keep_checked = tt_nk_xing.back_end_active ? '1 : SHADOW_SLOTS;

  keep_at_d_keep: assert property (
    @(posedge clk) disable iff (!rst_n)
    (settled && pl_nk_phase == PHASE_W'(1))
      |-> (nk_lane_keep & keep_checked) == (keep_expected & keep_checked)
  );

  gate_at_d_gate: assert property (
    @(posedge clk) disable iff (!rst_n)
    (settled && pl_nk_phase == PHASE_W'(1)) |-> nk_lane_gate == gate_expected
  );

  own_hit_kept: assert property (
    @(posedge clk) disable iff (!rst_n)
    (settled && pl_nk_phase == PHASE_W'(1)) |-> (keep_by_own_hit & keep_checked & ~nk_lane_keep) == '0
  );

  own_hit_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    (settled && pl_nk_phase == PHASE_W'(1)) |-> (gate_by_own_hit & ~nk_lane_gate) == '0
  );

  unused_slot_never_kept: assert property (
    @(posedge clk) disable iff (!rst_n)
    ((nk_lane_keep | nk_lane_gate) & ~USED_SLOTS) == '0
  );

  keep_held_for_period: assert property (
    @(posedge clk) disable iff (!rst_n)
    $changed({nk_lane_keep, nk_lane_gate}) |-> $past(pl_nk_start)
  );

  // EDGE BITS
  // H(t) arrives in P(t+2) and leaves for P(t+3), a cut P(t+2) included, so
  // every start puts out the hits of the period that it ends, and the remote
  // snapshot takes that period's phase-5 sample or zero.
  slot_vector_t          hit_period_q;
  slot_vector_t          hit_period;
  logic [2*EDGE_W-1:0]   remote_period_q;
  logic [2*EDGE_W-1:0]   remote_period;
  logic [2*EDGE_W-1:0]   remote_taken;
  logic [STARTS_W-1:0]   starts_q;
  logic                  edge_crossing_live;
  logic [2*EDGE_W-1:0]   edge_expected;

  function automatic logic [EDGE_W-1:0] edge_bits(
      input logic [EDGE_W-1:0][EDGE_SEL_W-1:0] select, input slot_vector_t hits);
    int channel;
    edge_bits = '0;
    for (int i = 0; i < EDGE_W; i++) begin
      channel = int'(select[i][EDGE_SEL_W-2:0]);
      if (select[i][EDGE_SEL_W-1] && channel < NUM_CHANNELS) begin
        edge_bits[i] = hits[channel%NUM_LANES][channel/NUM_LANES];
      end
    end
  endfunction

  always_comb begin
    hit_period = pl_nk_start ? '0 : hit_period_q;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int s = 0; s < SLOTS_PER_LANE; s++) begin
        if (pl_nk_phase == PHASE_W'(s)) begin
          hit_period[l][s] = lane_nk_hit[l];
        end
      end
    end
    remote_period = pl_nk_start ? '0 : remote_period_q;
    if (pl_nk_phase == PHASE_W'(EDGE_SAMPLE_PHASE)) begin
      remote_period = {edge_right_in, edge_left_in};
    end
  end

  // Crossings before the first count as OFF
  assign edge_crossing_live = (int'(starts_q) + int'(pl_nk_start) >= EDGE_STAGE)
                           && !off_seen_q[back(period, EDGE_STAGE - 1)]
                           && !skip_seen_q[back(period, EDGE_STAGE - 1)];
  assign remote_taken = skip_seen_q[back(period, EDGE_STAGE)] ? '0 : remote_period;
  assign edge_expected = edge_crossing_live
      ? {edge_bits(cfg_nk_global.edge_right_sel, hit_period),
         edge_bits(cfg_nk_global.edge_left_sel, hit_period)}
      : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_period_q <= '0;
      remote_period_q <= '0;
      starts_q <= '0;
    end else begin
      hit_period_q <= hit_period;
      remote_period_q <= remote_period;
      if (pl_nk_start && starts_q != '1) begin
        starts_q <= starts_q + 1'b1;
      end
    end
  end

  edge_changes_at_boundary: assert property (
    @(posedge clk) disable iff (!rst_n)
    $changed({edge_left_out, edge_right_out}) |-> pl_nk_start
  );

  edge_carries_three_back: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_nk_start |-> {edge_right_out, edge_left_out} == $past(edge_expected)
  );

  edge_inputs_of_ended_period: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_nk_start |-> remote_p4_q == $past(remote_taken)
  );

  // SKIPPED CROSSINGS
  // In P(n) the edge outputs and the near snapshot hold crossing n - 3, the
  // sampled edge inputs belong to n - 3, and S is formed for n - 4.
  function automatic logic [NUM_LANES-1:0] physics_lanes(input logic [PHASE_W-1:0] phase);
    physics_lanes = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int s = 0; s < SLOTS_PER_LANE; s++) begin
        if (phase == PHASE_W'(s)) begin
          physics_lanes[l] = PHYSICS_SLOTS[l][s];
        end
      end
    end
  endfunction

  skipped_edge_outputs_zero: assert property (
    @(posedge clk) disable iff (!rst_n)
    skip_seen_q[back(period, EDGE_STAGE)] |-> {edge_right_out, edge_left_out} == '0
  );

  skipped_hit_snapshot_zero: assert property (
    @(posedge clk) disable iff (!rst_n)
    skip_seen_q[back(period, EDGE_STAGE)] |-> (hit_p3_q & ~SHADOW_HITS) == '0
  );

  skipped_edge_inputs_not_sampled: assert property (
    @(posedge clk) disable iff (!rst_n)
    skip_seen_q[back(period, EDGE_STAGE)]
      |-> remote_p3_q == '0 && (remote_clock_enable == pl_nk_capture)
  );

  skipped_physics_spatial_zero: assert property (
    @(posedge clk) disable iff (!rst_n)
    skip_seen_q[back(period, SPATIAL_STAGE)] |-> (spatial_p4 & physics_lanes(pl_nk_phase)) == '0
  );

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = &{1'b0, tt_nk_xing, cfg_nk_global, hit_p4_q};

  // COVER POINTS
  // The members that every covergroup is given are never used
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup edge_cover_cg @(posedge clk);
    hit_sent_left: coverpoint edge_left_out != '0 iff (rst_n) {bins hit = {1'b1};}
    hit_sent_right: coverpoint edge_right_out != '0 iff (rst_n) {bins hit = {1'b1};}
    hit_from_left: coverpoint remote_p4_q[EDGE_W-1:0] != '0 iff (rst_n) {bins hit = {1'b1};}
    hit_from_right: coverpoint remote_p4_q[2*EDGE_W-1:EDGE_W] != '0 iff (rst_n) {bins hit = {1'b1};}
    pedestal_k: coverpoint cfg_nk_global.ped_k iff (rst_n && pl_nk_start) {
      bins k4 = {4};
      bins k8 = {8};
      bins k12 = {12};
    }
    keep_all_mode: coverpoint cfg_nk_global.keep_all iff (rst_n && pl_nk_start) {bins hit = {1'b1};}
    edge_input_in_skipped_crossing: coverpoint pl_nk_phase == PHASE_W'(EDGE_SAMPLE_PHASE)
        && skip_seen_q[back(period, EDGE_STAGE)] && {edge_right_in, edge_left_in} != '0 iff (rst_n) {
      bins hit = {1'b1};
    }
    shadow_spatial_in_skipped_crossing: coverpoint skip_seen_q[back(period, SPATIAL_STAGE)]
        && (spatial_p4 & ~physics_lanes(pl_nk_phase)) != '0 iff (rst_n) {
      bins hit = {1'b1};
    }
    hit_with_peak_only: coverpoint lane_nk_hit != '0 && cfg_nk_global.peak_only iff (rst_n) {
      bins hit = {1'b1};
    }
  endgroup

  edge_cover_cg edge_cover = new();
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind dky_neighbor_keep dky_neighbor_keep_checker #(
  .NUM_CHANNELS (NUM_CHANNELS)
) u_checker (.*);
