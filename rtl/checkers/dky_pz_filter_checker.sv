// Assertions for dky_pz_filter.
module dky_pz_filter_checker
  import dky_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                pz_in_valid,
  input logic [SLOT_W-1:0]   pz_in_slot,
  input logic                pz_out_valid,
  input logic [SLOT_W-1:0]   pz_out_slot,
  input logic [Y_W-1:0]      pz_out_y
);

  // SLOT SCHEDULE
  input_slot_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_in_valid |-> int'(pz_in_slot) < SLOTS_PER_LANE
  );

  // A slot's y1 is read two cycles after its input and taken from the output
  // register when the slot came two cycles earlier, so entries of one slot
  // must be at least two cycles apart.
  slot_reentry_spacing: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_in_valid |=> !(pz_in_valid && pz_in_slot == $past(pz_in_slot))
  );

  // LATENCY
  output_follows_input: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_in_valid |-> ##PZ_LATENCY pz_out_valid && pz_out_slot == $past(pz_in_slot, PZ_LATENCY)
  );

  output_only_for_input: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_out_valid |-> $past(pz_in_valid, PZ_LATENCY)
  );

  output_known: assert property (
    @(posedge clk) disable iff (!rst_n)
    pz_out_valid |-> !$isunknown({pz_out_slot, pz_out_y})
  );

endmodule

bind dky_pz_filter dky_pz_filter_checker u_checker (.*);
