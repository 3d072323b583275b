// Channel walker of the link framer, queueing the lanes of the shipped channels in channel order.
module dky_link_walker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS),
  localparam int LANE_INDEX_W = $clog2(NUM_LANES),
  localparam int TREE_LEAVES = 2 ** $clog2(NUM_CHANNELS),
  localparam int CHANNEL_W = CHAN_W - 1
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    lf_walk_load,
  input  logic [TREE_LEAVES-1:0]  lf_walk_mask,
  input  logic [1:0]              lf_walk_pop,
  output logic                    walk_lf_head_valid,
  output logic [LANE_INDEX_W-1:0] walk_lf_head_lane,
  output logic [CHANNEL_W-1:0]    walk_lf_head_channel,
  output logic                    walk_lf_head_last,
  output logic                    walk_lf_next_valid,
  output logic [LANE_INDEX_W-1:0] walk_lf_next_lane,
  output logic [CHANNEL_W-1:0]    walk_lf_next_channel,
  output logic                    walk_lf_next_last
);

  localparam int WALK_GROUP = 16;
  localparam int WALK_GROUPS = TREE_LEAVES / WALK_GROUP;
  localparam int WALK_LOCAL_W = $clog2(WALK_GROUP);
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_POINTER_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = QUEUE_POINTER_W + 1;

  typedef struct packed {
    logic [LANE_INDEX_W-1:0] lane;
    logic [CHANNEL_W-1:0]    channel;
    logic                    last;
  } walk_entry_t;

  // Count saturates at 3, so a node tells whether more than two channels remain
  typedef struct packed {
    logic [1:0]              count;
    logic [WALK_LOCAL_W-1:0] first;
    logic [WALK_LOCAL_W-1:0] second;
  } walk_node_t;

  // Lane of each channel, stepped along with the channel index
  function automatic logic [TREE_LEAVES-1:0][LANE_INDEX_W-1:0] channel_lane_table();
    int lane;
    channel_lane_table = '0;
    lane = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      channel_lane_table[channel] = LANE_INDEX_W'(lane);
      lane = (lane == NUM_LANES - 1) ? 0 : lane + 1;
    end
  endfunction

  localparam logic [TREE_LEAVES-1:0][LANE_INDEX_W-1:0] CHANNEL_LANE = channel_lane_table();

  function automatic walk_node_t walk_merge(input walk_node_t low, input walk_node_t high);
    logic [2:0] total;
    total = {1'b0, low.count} + {1'b0, high.count};
    walk_merge.count = (total > 3'd3) ? 2'd3 : total[1:0];
    walk_merge.first = (low.count != 2'd0) ? low.first : high.first;
    if (low.count >= 2'd2) begin
      walk_merge.second = low.second;
    end else if (low.count == 2'd1) begin
      walk_merge.second = high.first;
    end else begin
      walk_merge.second = high.second;
    end
  endfunction

  // GROUP TREES
  // Each cycle takes up to two channels from the first group that is not empty.
  // The group choice comes from registered group-not-empty bits and never spans
  // two groups, so the loop through the remaining mask holds one 16-leaf tree.
  logic [TREE_LEAVES-1:0]   remaining_q;
  logic [WALK_GROUPS-1:0]   group_any_q;
  walk_node_t               group_node [WALK_GROUPS];
  logic [WALK_GROUPS-1:0]   load_group_any;
  logic [WALK_GROUPS-1:0]   group_first;
  logic                     group_later;
  logic [QUEUE_COUNT_W-1:0] queue_count_q;

  for (genvar group = 0; group < WALK_GROUPS; group++) begin : g_walk_group
    walk_node_t node [1:2*WALK_GROUP-1];

    always_comb begin
      for (int leaf = 0; leaf < WALK_GROUP; leaf++) begin
        node[WALK_GROUP+leaf] = '{
          count: {1'b0, remaining_q[group*WALK_GROUP+leaf]},
          first: WALK_LOCAL_W'(leaf),
          second: WALK_LOCAL_W'(leaf)
        };
      end
      for (int index = WALK_GROUP - 1; index >= 1; index--) begin
        node[index] = walk_merge(node[2*index], node[2*index+1]);
      end
    end

    assign group_node[group] = node[1];
    assign load_group_any[group] = |lf_walk_mask[group*WALK_GROUP+:WALK_GROUP];
  end

  always_comb begin
    logic seen;
    seen = 1'b0;
    group_first = '0;
    group_later = 1'b0;
    for (int group = 0; group < WALK_GROUPS; group++) begin
      if (group_any_q[group]) begin
        group_first[group] = !seen;
        group_later = group_later || seen;
        seen = 1'b1;
      end
    end
  end

  // TAKE
  logic        walk_push;
  logic        walk_push_second;
  walk_node_t  walk_node;
  walk_entry_t walk_first;
  walk_entry_t walk_second;
  logic [LANE_INDEX_W-1:0] first_lane;
  logic [LANE_INDEX_W-1:0] second_lane;
  logic [CHANNEL_W-1:0]    first_channel;
  logic [CHANNEL_W-1:0]    second_channel;
  logic [TREE_LEAVES-1:0]  walk_taken;
  logic [WALK_GROUPS-1:0]  walk_group_any;

  // The walker pushes only while two entries are free
  assign walk_push = (group_any_q != '0)
                  && (queue_count_q <= QUEUE_COUNT_W'(QUEUE_DEPTH - 2));

  always_comb begin
    walk_node = '0;
    first_lane = '0;
    second_lane = '0;
    first_channel = '0;
    second_channel = '0;
    for (int group = 0; group < WALK_GROUPS; group++) begin
      if (group_first[group]) begin
        walk_node = walk_node | group_node[group];
        first_lane = first_lane | CHANNEL_LANE[group*WALK_GROUP+int'(group_node[group].first)];
        second_lane = second_lane | CHANNEL_LANE[group*WALK_GROUP+int'(group_node[group].second)];
        first_channel = first_channel | CHANNEL_W'(group * WALK_GROUP);
        second_channel = second_channel | CHANNEL_W'(group * WALK_GROUP);
      end
    end
    first_channel[WALK_LOCAL_W-1:0] = walk_node.first;
    second_channel[WALK_LOCAL_W-1:0] = walk_node.second;
  end

  assign walk_push_second = walk_push && (walk_node.count >= 2'd2);
  assign walk_first = '{
    lane: first_lane,
    channel: first_channel,
    last: !group_later && (walk_node.count == 2'd1)
  };
  assign walk_second = '{
    lane: second_lane,
    channel: second_channel,
    last: !group_later && (walk_node.count == 2'd2)
  };

  for (genvar group = 0; group < WALK_GROUPS; group++) begin : g_walk_take
    logic                  take;
    logic [WALK_GROUP-1:0] taken;

    assign take = walk_push && group_first[group];

    always_comb begin
      // A group with one channel left has the same first and second index
      taken = '0;
      taken[group_node[group].first] = take;
      taken[group_node[group].second] = taken[group_node[group].second]
                                     || (take && group_node[group].count >= 2'd2);
    end

    assign walk_taken[group*WALK_GROUP+:WALK_GROUP] = taken;

    // A count of 3 means more than two remain, so the group stays non-empty
    assign walk_group_any[group] = take ? (group_node[group].count == 2'd3) : group_any_q[group];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '0;
      group_any_q <= '0;
    end else if (lf_walk_load) begin
      remaining_q <= lf_walk_mask;
      group_any_q <= load_group_any;
    end else if (walk_push) begin
      remaining_q <= remaining_q & ~walk_taken;
      group_any_q <= walk_group_any;
    end
  end

  // QUEUE OF WALKED CHANNELS
  // A ring, so that a pop moves only the read pointer
  walk_entry_t                queue_q [QUEUE_DEPTH];
  logic [QUEUE_POINTER_W-1:0] queue_read_q;
  logic [QUEUE_POINTER_W-1:0] queue_write_q;
  walk_entry_t                queue_head;
  walk_entry_t                queue_next;

  for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_queue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_q[entry] <= '0;
      end else if (walk_push && (queue_write_q == QUEUE_POINTER_W'(entry))) begin
        queue_q[entry] <= walk_first;
      end else if (walk_push_second && (queue_write_q + 1'b1 == QUEUE_POINTER_W'(entry))) begin
        queue_q[entry] <= walk_second;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else if (walk_push || (lf_walk_pop != 2'd0)) begin
      queue_read_q <= queue_read_q + QUEUE_POINTER_W'(lf_walk_pop);
      queue_write_q <= queue_write_q + QUEUE_POINTER_W'(walk_push)
                     + QUEUE_POINTER_W'(walk_push_second);
      queue_count_q <= queue_count_q - QUEUE_COUNT_W'(lf_walk_pop)
                     + QUEUE_COUNT_W'(walk_push) + QUEUE_COUNT_W'(walk_push_second);
    end
  end

  assign queue_head = queue_q[queue_read_q];
  assign queue_next = queue_q[queue_read_q+1'b1];

  assign walk_lf_head_valid = (queue_count_q != '0);
  assign walk_lf_head_lane = queue_head.lane;
  assign walk_lf_head_channel = queue_head.channel;
  assign walk_lf_head_last = queue_head.last;
  assign walk_lf_next_valid = (queue_count_q >= QUEUE_COUNT_W'(2)) && !queue_head.last;
  assign walk_lf_next_lane = queue_next.lane;
  assign walk_lf_next_channel = queue_next.channel;
  assign walk_lf_next_last = queue_next.last;

endmodule
