// Assertions for dky_pz_filter.
module dky_pz_filter_checker
  import dky_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                pz_flush,
  input logic                pz_in_valid,
  input logic [SLOT_W-1:0]   pz_in_slot,
  input logic [SAMPLE_W-1:0] pz_in_sample,
  input logic                pz_in_bypass,
  input logic [SAMPLE_W-1:0] x1_q [2**SLOT_W],
  input logic [Y_W-1:0]      y1_q [2**SLOT_W],
  input logic [6:1]          pass_enable,
  input logic [6:1]          product_enable,
  input logic                pz_read_valid,
  input logic [SLOT_W-1:0]   pz_read_slot,
  input logic                pz_out_valid,
  input logic [SLOT_W-1:0]   pz_out_slot,
  input logic [Y_W-1:0]      pz_out_y
);

  localparam int STATE_DELAY = PZ_LATENCY + 2;  // entry to x1 and y1 write

  // Bit k is high when a flush came k + 1 cycles ago
  logic [STATE_DELAY-1:0] flush_seen;
  // Bit k is high when an input came k + 1 cycles ago. It is reset, unlike the
  // history of $past, which a gated lane clock may not have filled since reset.
  logic [STATE_DELAY-1:0] valid_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_seen <= '0;
      valid_seen <= '0;
    end else begin
      flush_seen <= {flush_seen[STATE_DELAY-2:0], pz_flush};
      valid_seen <= {valid_seen[STATE_DELAY-2:0], pz_in_valid};
    end
  end

  // SLOT SCHEDULE
  input_slot_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_in_valid |-> int'(pz_in_slot) < SLOTS_PER_LANE
  );

  // A slot's x1 and y1 are written nine cycles after its entry and read in the
  // cycle of its next entry, so an earlier entry of the same slot within that
  // time must have been flushed. Every distance is checked in one property,
  // because the simulator's cost per cycle grows faster than the number of
  // assertion instances in the build.
  logic [STATE_DELAY-1:0][SLOT_W-1:0] slot_seen;  // entry k + 1 cycles ago

  always_ff @(posedge clk) begin
    slot_seen <= {slot_seen[STATE_DELAY-2:0], pz_in_slot};
  end

  function automatic logic reentry_unflushed(input logic [SLOT_W-1:0] slot,
                                             input logic [STATE_DELAY-1:0][SLOT_W-1:0] seen,
                                             input logic [STATE_DELAY-1:0] valid,
                                             input logic [STATE_DELAY-1:0] flush);
    reentry_unflushed = 1'b0;
    for (int distance = 1; distance <= STATE_DELAY; distance++) begin
      if (valid[distance-1] && slot == seen[distance-1] && (flush & ((1 << distance) - 1)) == '0) begin
        reentry_unflushed = 1'b1;
      end
    end
  endfunction

  slot_reentry_spacing: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_in_valid |-> !reentry_unflushed(pz_in_slot, slot_seen, valid_seen, flush_seen)
  );

  // LATENCY
  output_follows_input: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_in_valid && !pz_flush ##1 !pz_flush [*PZ_LATENCY-1] |=>
      pz_out_valid && pz_out_slot == $past(pz_in_slot, PZ_LATENCY)
  );

  read_follows_input: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_in_valid && !pz_flush ##1 !pz_flush [*PZ_READ_DELAY-1] |=>
      pz_read_valid && pz_read_slot == $past(pz_in_slot, PZ_READ_DELAY)
  );

  read_only_for_input: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_read_valid |-> $past(pz_in_valid, PZ_READ_DELAY) && flush_seen[PZ_READ_DELAY-1:0] == '0
  );

  output_only_for_input: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_out_valid |-> valid_seen[PZ_LATENCY-1] && flush_seen[PZ_LATENCY-1:0] == '0
  );

  output_known: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_out_valid |-> !$isunknown({pz_out_slot, pz_out_y})
  );

  // BYPASS
  // A bypassed sample leaves as x << 8 and never writes x1 or y1. A slot's state
  // changes only STATE_DELAY cycles after an unflushed, filtered entry of it.
  logic [STATE_DELAY-1:0]                 filtered_seen;
  logic [PZ_LATENCY-1:0]                  bypass_seen;
  logic [PZ_LATENCY-1:0][SAMPLE_W-1:0]    sample_seen;
  logic [SLOTS_PER_LANE-1:0]              state_written;
  logic [SLOTS_PER_LANE-1:0][SAMPLE_W-1:0] x1_slots;
  logic [SLOTS_PER_LANE-1:0][Y_W-1:0]      y1_slots;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filtered_seen <= '0;
      bypass_seen <= '0;
    end else begin
      filtered_seen <= {filtered_seen[STATE_DELAY-2:0], pz_in_valid && !pz_in_bypass};
      bypass_seen <= {bypass_seen[PZ_LATENCY-2:0], pz_in_valid && pz_in_bypass};
    end
  end

  always_ff @(posedge clk) begin
    sample_seen <= {sample_seen[PZ_LATENCY-2:0], pz_in_sample};
  end

  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_state_view
    assign x1_slots[slot] = x1_q[slot];
    assign y1_slots[slot] = y1_q[slot];
    assign state_written[slot] = filtered_seen[STATE_DELAY-1]
                              && slot_seen[STATE_DELAY-1] == SLOT_W'(slot)
                              && flush_seen == '0;
  end

  typedef logic [SLOTS_PER_LANE-1:0][SAMPLE_W-1:0] x1_vector_t;
  typedef logic [SLOTS_PER_LANE-1:0][Y_W-1:0] y1_vector_t;

  function automatic logic [SLOTS_PER_LANE-1:0] state_moved(input x1_vector_t x1_current,
                                                            input x1_vector_t x1_previous,
                                                            input y1_vector_t y1_current,
                                                            input y1_vector_t y1_previous);
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      state_moved[slot] = x1_current[slot] != x1_previous[slot]
                       || y1_current[slot] != y1_previous[slot];
    end
  endfunction

  state_only_from_filtered_sample: assert property (
    @(posedge clk) disable iff (!rst_n)
    1'b1 |=> (state_moved(x1_slots, $past(x1_slots), y1_slots, $past(y1_slots))
              & ~$past(state_written)) == '0
  );

  bypass_output_is_sample: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_out_valid && bypass_seen[PZ_LATENCY-1]
      |-> pz_out_y == {sample_seen[PZ_LATENCY-1], {Y_FRAC{1'b0}}}
  );

  // STAGE CLOCKS
  // Pass stages clock only for an entering sample, product stages only for a
  // filtered one
  stage_clocks_follow_samples: assert property (
    @(posedge clk) disable iff (!rst_n)
    (pass_enable & ~{valid_seen[4:0], pz_in_valid}) == '0
      && (product_enable & ~{filtered_seen[4:0], pz_in_valid && !pz_in_bypass}) == '0
  );

endmodule

bind dky_pz_filter dky_pz_filter_checker u_checker (.*);
