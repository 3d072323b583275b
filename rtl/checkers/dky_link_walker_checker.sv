// Assertions for dky_link_walker.
module dky_link_walker_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  localparam int TREE_LEAVES = 2 ** $clog2(NUM_CHANNELS),
  localparam int WALK_GROUP = 16,
  localparam int WALK_GROUPS = TREE_LEAVES / WALK_GROUP,
  localparam int QUEUE_DEPTH = 8
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   lf_walk_load,
  input logic [1:0]             lf_walk_pop,
  input logic                   walk_lf_head_valid,
  input logic                   walk_lf_next_valid,
  input logic [TREE_LEAVES-1:0] remaining_q,
  input logic [WALK_GROUPS-1:0] group_any_q,
  input logic [3:0]             queue_count_q
);

  // GROUP BITS
  for (genvar group = 0; group < WALK_GROUPS; group++) begin : g_walk_group
    group_any_matches_remaining: assert property (
      @(posedge clk) disable iff (!rst_n)
      group_any_q[group] == (remaining_q[group*WALK_GROUP+:WALK_GROUP] != '0)
    );
  end

  // QUEUE
  queue_within_depth: assert property (
    @(posedge clk) disable iff (!rst_n)
    int'(queue_count_q) <= QUEUE_DEPTH
  );

  pop_only_held: assert property (
    @(posedge clk) disable iff (!rst_n)
    (lf_walk_pop == 2'd0 || walk_lf_head_valid) && (lf_walk_pop != 2'd2 || walk_lf_next_valid)
  );

  load_only_when_done: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_walk_load |-> remaining_q == '0 && queue_count_q == '0
  );

endmodule

bind dky_link_walker dky_link_walker_checker #(
  .NUM_CHANNELS (NUM_CHANNELS)
) u_checker (.*);
