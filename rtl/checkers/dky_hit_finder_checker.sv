// Assertions for dky_hit_finder.
module dky_hit_finder_checker
  import dky_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   hf_flush,
  input logic                   hf_in_valid,
  input logic [SLOT_W-1:0]      hf_in_slot,
  input logic                   hf_in_masked,
  input logic                   hf_out_valid,
  input logic [SLOT_W-1:0]      hf_out_slot,
  input logic                   hf_out_over,
  input logic                   hf_out_hit_prev,
  input logic [SLOT_W-1:0]      hf_rb_slot,
  input logic                   hf_rb_clear,
  input logic [HIT_COUNT_W-1:0] hit_count_q [2**SLOT_W]
);

  localparam logic [HIT_COUNT_W-1:0] HIT_COUNT_MAX = '1;

  // SLOT SCHEDULE
  input_slot_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    hf_in_valid |-> int'(hf_in_slot) < SLOTS_PER_LANE
  );

  // LATENCY
  output_follows_input: assert property (
    @(posedge clk) disable iff (!rst_n)
    hf_in_valid && !hf_flush ##1 !hf_flush [*HF_LATENCY-1] |=>
      hf_out_valid && hf_out_slot == $past(hf_in_slot, HF_LATENCY)
  );

  output_only_for_input: assert property (
    @(posedge clk) disable iff (!rst_n)
    hf_out_valid |-> $past(hf_in_valid, HF_LATENCY) && !$past(hf_flush, 1) && !$past(hf_flush, 2)
  );

  masked_never_over: assert property (
    @(posedge clk) disable iff (!rst_n)
    hf_in_valid && hf_in_masked && !hf_flush ##1 !hf_flush [*HF_LATENCY-1] |=> !hf_out_over
  );

  flush_drops_outputs: assert property (
    @(posedge clk) disable iff (!rst_n)
    hf_flush |=> !hf_out_valid [*HF_LATENCY]
  );

  output_known: assert property (
    @(posedge clk) disable iff (!rst_n)
    hf_out_valid |-> !$isunknown({hf_out_slot, hf_out_over, hf_out_hit_prev})
  );

  // HIT COUNTERS
  // Module-level vectors, as in the pedestal tracker checker. Each rule covers
  // every slot in one property, because the simulator's cost per cycle grows
  // faster than the number of assertion instances in the build.
  logic [SLOTS_PER_LANE-1:0][HIT_COUNT_W-1:0] count_slots;
  logic [SLOTS_PER_LANE-1:0]                  clear_slots;

  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_slot
    assign count_slots[slot] = hit_count_q[slot];
    assign clear_slots[slot] = hf_rb_clear && hf_rb_slot == SLOT_W'(slot);
  end

  typedef logic [SLOTS_PER_LANE-1:0][HIT_COUNT_W-1:0] count_vector_t;

  function automatic logic [SLOTS_PER_LANE-1:0] stepped_wrong(input count_vector_t current,
                                                              input count_vector_t previous,
                                                              input logic [SLOTS_PER_LANE-1:0] cleared);
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      stepped_wrong[slot] = current[slot] != previous[slot] && !cleared[slot]
                         && current[slot] != previous[slot] + 1'b1;
    end
  endfunction

  function automatic logic [SLOTS_PER_LANE-1:0] left_saturation(input count_vector_t current,
                                                                input count_vector_t previous,
                                                                input logic [SLOTS_PER_LANE-1:0] cleared);
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      left_saturation[slot] = previous[slot] == HIT_COUNT_MAX && !cleared[slot]
                           && current[slot] != HIT_COUNT_MAX;
    end
  endfunction

  function automatic logic [SLOTS_PER_LANE-1:0] left_nonzero(input count_vector_t current,
                                                             input logic [SLOTS_PER_LANE-1:0] cleared);
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      left_nonzero[slot] = cleared[slot] && current[slot] != '0;
    end
  endfunction

  count_steps_by_one: assert property (
    @(posedge clk) disable iff (!rst_n)
    stepped_wrong(count_slots, $past(count_slots), $past(clear_slots)) == '0
  );

  count_saturates: assert property (
    @(posedge clk) disable iff (!rst_n)
    left_saturation(count_slots, $past(count_slots), $past(clear_slots)) == '0
  );

  clear_empties_count: assert property (
    @(posedge clk) disable iff (!rst_n)
    1'b1 |=> left_nonzero(count_slots, $past(clear_slots)) == '0
  );

endmodule

bind dky_hit_finder dky_hit_finder_checker u_checker (.*);
