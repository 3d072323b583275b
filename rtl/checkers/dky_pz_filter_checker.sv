// Assertions for dky_pz_filter.
module dky_pz_filter_checker
  import dky_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                pz_flush,
  input logic                pz_in_valid,
  input logic [SLOT_W-1:0]   pz_in_slot,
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

endmodule

bind dky_pz_filter dky_pz_filter_checker u_checker (.*);
