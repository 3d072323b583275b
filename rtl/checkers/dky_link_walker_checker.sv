// Assertions for dky_link_walker.
module dky_link_walker_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  localparam int TREE_LEAVES = 2 ** $clog2(NUM_CHANNELS),
  localparam int WALK_GROUP = 16,
  localparam int WALK_GROUPS = TREE_LEAVES / WALK_GROUP,
  localparam int QUEUE_DEPTH = 8,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS),
  localparam int LANE_INDEX_W = $clog2(NUM_LANES),
  localparam int CHANNEL_W = CHAN_W - 1
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   lf_walk_load,
  input logic [1:0]             lf_walk_pop,
  input logic                   walk_lf_head_valid,
  input logic                   walk_lf_next_valid,
  input logic [LANE_INDEX_W-1:0] walk_lf_head_lane,
  input logic [CHANNEL_W-1:0]   walk_lf_head_channel,
  input logic [LANE_INDEX_W-1:0] walk_lf_next_lane,
  input logic [CHANNEL_W-1:0]   walk_lf_next_channel,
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

  // CHANNELS
  // Channel c sits in lane c mod NUM_LANES, and the queue holds channels in ascending order
  head_channel_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    walk_lf_head_valid |-> int'(walk_lf_head_channel) < NUM_CHANNELS
        && int'(walk_lf_head_lane) == int'(walk_lf_head_channel) % NUM_LANES
  );

  next_channel_after_head: assert property (
    @(posedge clk) disable iff (!rst_n)
    walk_lf_next_valid |-> int'(walk_lf_next_channel) < NUM_CHANNELS
        && int'(walk_lf_next_lane) == int'(walk_lf_next_channel) % NUM_LANES
        && walk_lf_next_channel > walk_lf_head_channel
  );

  logic                 popped_valid_q;
  logic [CHANNEL_W-1:0] popped_channel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_valid_q <= 1'b0;
      popped_channel_q <= '0;
    end else if (lf_walk_load) begin
      popped_valid_q <= 1'b0;
    end else if (lf_walk_pop != 2'd0) begin
      popped_valid_q <= 1'b1;
      popped_channel_q <= (lf_walk_pop == 2'd2) ? walk_lf_next_channel : walk_lf_head_channel;
    end
  end

  head_after_popped: assert property (
    @(posedge clk) disable iff (!rst_n)
    walk_lf_head_valid && popped_valid_q |-> walk_lf_head_channel > popped_channel_q
  );

  load_only_when_done: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_walk_load |-> remaining_q == '0 && queue_count_q == '0
  );

endmodule

bind dky_link_walker dky_link_walker_checker #(
  .NUM_CHANNELS (NUM_CHANNELS)
) u_checker (.*);
