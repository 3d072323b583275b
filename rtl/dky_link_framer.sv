// Frame sequencing from descriptors and prefetched items, feeding the link packer.
module dky_link_framer
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          test_mode,
  input  descriptor_t                   dr_lf_desc,
  input  logic                          dr_lf_desc_valid,
  output logic                          lf_dr_desc_pop,
  input  dr_item_t [NUM_LANES-1:0][1:0] dr_lf_item,
  output logic [NUM_LANES-1:0][1:0]     lf_dr_pop_count,
  input  logic                          cfg_lf_selftest_alarm,
  output logic [LINK_W-1:0]             link_data,
  output logic                          link_valid,
  output logic                          link_last,
  input  logic                          link_ready,
  output logic                          lf_tt_frame_done
);

  localparam int BITMAP_WORDS = bitmap_words(NUM_CHANNELS);
  localparam int CHANNEL_W = $clog2(NUM_CHANNELS);
  localparam int TREE_LEAVES = 2 ** CHANNEL_W;
  localparam int LANE_INDEX_W = $clog2(NUM_LANES);
  localparam int HEADER_WORDS = 3;
  localparam int SECTION_W = 3;
  localparam int SECTION_WORDS = 2 ** SECTION_W;
  localparam int FLAG_GROUP = 16;
  localparam int FLAG_GROUPS = (NUM_CHANNELS + FLAG_GROUP - 1) / FLAG_GROUP;
  localparam int FLAG_COUNT_W = $clog2(FLAG_GROUP + 1);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = 3;
  localparam int QUEUE_POINTER_W = 2;
  localparam int WALK_GROUP = 16;
  localparam int WALK_GROUPS = TREE_LEAVES / WALK_GROUP;
  localparam int WALK_LOCAL_W = $clog2(WALK_GROUP);
  localparam int WINDOW_COUNT_W = WINDOW_W + 1;
  localparam int CHUNK_LENGTH_W = 6;
  localparam int WORD_COUNT_W = 16;
  localparam int STATUS_W = 6;

  typedef enum logic [2:0] {
    FRAME_IDLE    = 3'd0,
    FRAME_HEADER  = 3'd1,
    FRAME_BITMAP  = 3'd2,
    FRAME_FLAGS   = 3'd3,
    FRAME_PAYLOAD = 3'd4,
    FRAME_TRAILER = 3'd5
  } frame_state_e;

  typedef struct packed {
    logic [EVENT_ID_W-1:0]  event_id;
    logic [BCID_W-1:0]      bcid;
    logic [ORBIT_W-1:0]     orbit;
    logic [WINDOW_W-1:0]    window_m1;
    logic [OFFSET_W-1:0]    offset_mag;
    logic                   keep_all;
    logic                   dropped_before;
    logic                   truncated;
    logic                   partial;
    logic                   ecc_uncorrectable;
    logic                   ecc_corrected;
    logic [7:0]             shipped_count;
    logic [TREE_LEAVES-1:0] shipped;
    logic [TREE_LEAVES-1:0] chan_saturated;
    logic [TREE_LEAVES-1:0] chan_pileup;
  } frame_desc_t;

  typedef struct packed {
    logic [LANE_INDEX_W-1:0] lane;
    logic                    last;
  } walk_entry_t;

  // Count saturates at 3, so a node tells whether more than two channels remain
  typedef struct packed {
    logic [1:0]           count;
    logic [CHANNEL_W-1:0] first;
    logic [CHANNEL_W-1:0] second;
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

  // No clock gate inside this unit
  logic unused_test_mode;
  assign unused_test_mode = test_mode;

  // DESCRIPTOR COPY
  // The descriptor is copied and popped at the frame start, which keeps the queue head mux
  // out of the packer paths and frees its entry early
  frame_desc_t                              frame_desc_q;
  logic                                     frame_load;
  logic [TREE_LEAVES-1:0]                   next_shipped_mask;
  logic [TREE_LEAVES-1:0]                   shipped_mask;
  logic [TREE_LEAVES-1:0]                   saturated_mask;
  logic [TREE_LEAVES-1:0]                   pileup_mask;
  logic [WINDOW_COUNT_W-1:0]                window_length;
  logic [OFFSET_W-1:0]                      window_offset;
  logic [LINK_W-1:0]                        header_word;
  logic [LINK_W-1:0]                        bitmap_word;
  logic [SECTION_WORDS-1:0][LINK_W-1:0]     bitmap_all;
  logic [SECTION_WORDS-1:0][FLAG_GROUP-1:0] shipped_groups;
  logic [SECTION_WORDS-1:0][FLAG_GROUP-1:0] saturated_groups;
  logic [SECTION_WORDS-1:0][FLAG_GROUP-1:0] pileup_groups;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_desc_q <= '0;
    end else if (frame_load) begin
      frame_desc_q <= '{
        event_id: dr_lf_desc.event_id,
        bcid: dr_lf_desc.bcid,
        orbit: dr_lf_desc.orbit,
        window_m1: dr_lf_desc.window_m1,
        offset_mag: dr_lf_desc.offset_mag,
        keep_all: dr_lf_desc.keep_all,
        dropped_before: dr_lf_desc.dropped_before,
        truncated: dr_lf_desc.truncated,
        partial: dr_lf_desc.partial,
        ecc_uncorrectable: dr_lf_desc.ecc_uncorrectable,
        ecc_corrected: dr_lf_desc.ecc_corrected,
        shipped_count: dr_lf_desc.shipped_count,
        shipped: next_shipped_mask,
        chan_saturated: TREE_LEAVES'(dr_lf_desc.chan_saturated[NUM_CHANNELS-1:0]),
        chan_pileup: TREE_LEAVES'(dr_lf_desc.chan_pileup[NUM_CHANNELS-1:0])
      };
    end
  end

  assign next_shipped_mask = TREE_LEAVES'(dr_lf_desc.shipped[NUM_CHANNELS-1:0]);
  assign shipped_mask = frame_desc_q.shipped;
  assign saturated_mask = frame_desc_q.chan_saturated;
  assign pileup_mask = frame_desc_q.chan_pileup;
  assign window_length = WINDOW_COUNT_W'(frame_desc_q.window_m1) + 1'b1;
  assign window_offset = (frame_desc_q.offset_mag > frame_desc_q.window_m1)
                       ? frame_desc_q.window_m1
                       : frame_desc_q.offset_mag;

  // SEQUENCER STATE
  frame_state_e              frame_state_q;
  logic [SECTION_W-1:0]      section_word_q;
  logic                      frame_has_channels_q;
  logic                      frame_uncorrectable_q;
  logic                      frame_corrected_q;
  logic [WINDOW_COUNT_W-1:0] head_remaining_q;

  always_comb begin
    case (section_word_q)
      SECTION_W'(0): header_word = {
        FRAME_MARKER,
        FRAME_VERSION,
        window_length,
        window_offset,
        frame_desc_q.keep_all,
        4'h0,
        frame_desc_q.shipped_count
      };
      SECTION_W'(1): header_word = {(LINK_W - EVENT_ID_W)'(0), frame_desc_q.event_id};
      default: header_word = {frame_desc_q.bcid, frame_desc_q.orbit};
    endcase
  end

  assign bitmap_all = (SECTION_WORDS * LINK_W)'(shipped_mask);
  assign bitmap_word = bitmap_all[section_word_q];

  // CHANNEL WALKER
  // Channels are walked sixteen to a group. Each group finds its own first two
  // remaining channels, and the registered group-not-empty bits pick the groups
  // to take them from, so the group choice stays out of the loop through the
  // remaining mask.
  logic                   walk_active_q;
  logic [TREE_LEAVES-1:0] remaining_q;
  logic [WALK_GROUPS-1:0] group_any_q;
  logic [WALK_GROUPS-1:0] next_group_any;
  walk_node_t             group_node [WALK_GROUPS];
  logic [WALK_GROUPS-1:0] group_first;
  logic [WALK_GROUPS-1:0] group_second;
  logic                   group_third;
  walk_node_t             walk_low;
  walk_node_t             walk_high;
  logic [1:0]             walk_count;
  logic                   walk_second_low;
  logic                   walk_push;
  logic                   walk_push_second;
  logic                   walk_finish;
  walk_entry_t            walk_first;
  walk_entry_t            walk_second;
  logic [TREE_LEAVES-1:0] walk_taken;
  logic [WALK_GROUPS-1:0] walk_group_any;
  logic [QUEUE_COUNT_W-1:0] queue_count_q;

  // Group trees
  for (genvar group = 0; group < WALK_GROUPS; group++) begin : g_walk_group
    walk_node_t node [1:2*WALK_GROUP-1];

    always_comb begin
      for (int leaf = 0; leaf < WALK_GROUP; leaf++) begin
        node[WALK_GROUP+leaf] = '{
          count: {1'b0, remaining_q[group*WALK_GROUP+leaf]},
          first: CHANNEL_W'(group * WALK_GROUP + leaf),
          second: CHANNEL_W'(group * WALK_GROUP + leaf)
        };
      end
      for (int index = WALK_GROUP - 1; index >= 1; index--) begin
        node[index] = walk_merge(node[2*index], node[2*index+1]);
      end
    end

    assign group_node[group] = node[1];
    assign next_group_any[group] = |next_shipped_mask[group*WALK_GROUP+:WALK_GROUP];
  end

  // First, second and third non-empty groups, from registers
  always_comb begin
    logic [1:0] seen;
    seen = 2'd0;
    group_first = '0;
    group_second = '0;
    group_third = 1'b0;
    for (int group = 0; group < WALK_GROUPS; group++) begin
      if (group_any_q[group]) begin
        group_first[group] = (seen == 2'd0);
        group_second[group] = (seen == 2'd1);
        group_third = group_third || (seen == 2'd2);
        seen = (seen == 2'd2) ? 2'd2 : seen + 1'b1;
      end
    end
  end

  always_comb begin
    walk_low = '0;
    walk_high = '0;
    for (int group = 0; group < WALK_GROUPS; group++) begin
      if (group_first[group]) begin
        walk_low = walk_low | group_node[group];
      end
      if (group_second[group]) begin
        walk_high = walk_high | group_node[group];
      end
    end
  end

  // Count of remaining channels, saturating at 3
  always_comb begin
    logic [2:0] total;
    total = {1'b0, walk_low.count} + {1'b0, walk_high.count};
    walk_count = (group_third || total > 3'd3) ? 2'd3 : total[1:0];
  end

  assign walk_second_low = (walk_low.count >= 2'd2);

  assign walk_push = walk_active_q
                   && (walk_count != 2'd0)
                   && (queue_count_q <= QUEUE_COUNT_W'(QUEUE_DEPTH - 2));
  assign walk_push_second = walk_push && (walk_count >= 2'd2);
  assign walk_finish = walk_push && (walk_count <= 2'd2);

  assign walk_first = '{
    lane: CHANNEL_LANE[walk_low.first],
    last: (walk_count == 2'd1)
  };
  assign walk_second = '{
    lane: CHANNEL_LANE[walk_second_low ? walk_low.second : walk_high.first],
    last: (walk_count == 2'd2)
  };

  // Each group clears the channels taken from it by its own indices
  for (genvar group = 0; group < WALK_GROUPS; group++) begin : g_walk_take
    logic                  take_first;
    logic                  take_second;
    logic                  take_second_high;
    logic [1:0]            take_count;
    logic [WALK_LOCAL_W-1:0] first_local;
    logic [WALK_LOCAL_W-1:0] second_local;
    logic [WALK_GROUP-1:0]   taken;

    assign take_first = walk_push && group_first[group];
    assign take_second = walk_push_second && group_first[group] && walk_second_low;
    assign take_second_high = walk_push_second && group_second[group] && !walk_second_low;
    assign take_count = {1'b0, take_first} + {1'b0, take_second} + {1'b0, take_second_high};
    assign first_local = group_node[group].first[WALK_LOCAL_W-1:0];
    assign second_local = group_node[group].second[WALK_LOCAL_W-1:0];

    always_comb begin
      // A group with one channel left has the same first and second index
      taken = '0;
      taken[first_local] = take_first || take_second_high;
      taken[second_local] = taken[second_local] || take_second;
    end

    assign walk_taken[group*WALK_GROUP+:WALK_GROUP] = taken;

    // A count of 3 means more than two remain, so the group stays non-empty
    assign walk_group_any[group] = group_node[group].count > take_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      remaining_q <= '0;
      group_any_q <= '0;
    end else if (frame_load) begin
      walk_active_q <= (next_shipped_mask != '0);
      remaining_q <= next_shipped_mask;
      group_any_q <= next_group_any;
    end else if (walk_finish) begin
      walk_active_q <= 1'b0;
      remaining_q <= '0;
      group_any_q <= '0;
    end else if (walk_push) begin
      remaining_q <= remaining_q & ~walk_taken;
      group_any_q <= walk_group_any;
    end
  end

  // QUEUE OF WALKED CHANNELS
  // A ring, so that a pop moves only the read pointer. The walker pushes only
  // while two entries are free, so a push never meets an unread entry.
  walk_entry_t                queue_q [QUEUE_DEPTH];
  logic [QUEUE_POINTER_W-1:0] queue_read_q;
  logic [QUEUE_POINTER_W-1:0] queue_write_q;
  logic [1:0]                 queue_pop;
  walk_entry_t                queue_head;
  walk_entry_t                queue_next;
  logic                       queue_has_next;

  assign queue_head = queue_q[queue_read_q];
  assign queue_next = queue_q[queue_read_q+1'b1];
  assign queue_has_next = (queue_count_q >= QUEUE_COUNT_W'(2)) && !queue_head.last;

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
    end else if (walk_push || (queue_pop != 2'd0)) begin
      queue_read_q <= queue_read_q + QUEUE_POINTER_W'(queue_pop);
      queue_write_q <= queue_write_q + QUEUE_POINTER_W'(walk_push) + QUEUE_POINTER_W'(walk_push_second);
      queue_count_q <= queue_count_q - QUEUE_COUNT_W'(queue_pop)
                     + QUEUE_COUNT_W'(walk_push) + QUEUE_COUNT_W'(walk_push_second);
    end
  end

  // PACKER INPUT
  logic                      packer_room;
  logic                      packer_empty;
  logic                      chunk_push;
  logic [LINK_W-1:0]         chunk_data;
  logic [CHUNK_LENGTH_W-1:0] chunk_length;
  logic                      chunk_pad;
  logic                      chunk_trailer;
  logic [WORD_COUNT_W-1:0]   packer_word_count;
  logic [LINK_W-1:0]         trailer_word;

  // FLAG SECTION
  // Sixteen channels a cycle, the shipped ones closed up by their rank in the group. The
  // closed-up group is registered one group ahead of the packer to cut the path into it.
  logic [SECTION_W-1:0]             flag_group_q;
  logic                             flag_ready_q;
  logic                             flag_done_q;
  logic [LINK_W-1:0]                flag_word_q;
  logic [FLAG_COUNT_W-1:0]          flag_count_q;
  logic                             flag_consume;
  logic [FLAG_GROUP-1:0]      group_shipped;
  logic [FLAG_GROUP-1:0][1:0] group_flags;
  logic [FLAG_GROUP-1:0][1:0] group_packed;
  logic [FLAG_COUNT_W-1:0]    group_count;
  logic [LINK_W-1:0]          flag_word;

  assign shipped_groups = (SECTION_WORDS * FLAG_GROUP)'(shipped_mask);
  assign saturated_groups = (SECTION_WORDS * FLAG_GROUP)'(saturated_mask);
  assign pileup_groups = (SECTION_WORDS * FLAG_GROUP)'(pileup_mask);

  always_comb begin
    for (int channel = 0; channel < FLAG_GROUP; channel++) begin
      group_shipped[channel] = shipped_groups[flag_group_q][channel];
      group_flags[channel] = {
        saturated_groups[flag_group_q][channel],
        pileup_groups[flag_group_q][channel]
      };
    end
  end

  always_comb begin
    group_packed = '0;
    for (int channel = 0; channel < FLAG_GROUP; channel++) begin
      logic [FLAG_COUNT_W-1:0] rank;
      rank = FLAG_COUNT_W'($countones(group_shipped & FLAG_GROUP'((1 << channel) - 1)));
      for (int slot = 0; slot < FLAG_GROUP; slot++) begin
        if (group_shipped[channel] && (rank == FLAG_COUNT_W'(slot))) begin
          group_packed[slot] = group_packed[slot] | group_flags[channel];
        end
      end
    end
    group_count = FLAG_COUNT_W'($countones(group_shipped));
  end

  always_comb begin
    for (int slot = 0; slot < FLAG_GROUP; slot++) begin
      flag_word[LINK_W-1-2*slot-:2] = group_packed[slot];
    end
  end

  assign flag_consume = (frame_state_q == FRAME_FLAGS) && packer_room && flag_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_group_q <= '0;
      flag_ready_q <= 1'b0;
      flag_done_q <= 1'b1;
      flag_word_q <= '0;
      flag_count_q <= '0;
    end else if (frame_load) begin
      flag_group_q <= '0;
      flag_ready_q <= 1'b0;
      flag_done_q <= 1'b0;
    end else if (!flag_done_q && (!flag_ready_q || flag_consume)) begin
      flag_group_q <= flag_group_q + 1'b1;
      flag_ready_q <= 1'b1;
      flag_done_q <= (flag_group_q == SECTION_W'(FLAG_GROUPS - 1));
      flag_word_q <= flag_word;
      flag_count_q <= group_count;
    end else if (flag_consume) begin
      flag_ready_q <= 1'b0;
    end
  end

  // PAYLOAD SECTION
  dr_item_t item_head_first;
  dr_item_t item_head_second;
  dr_item_t item_next_first;
  dr_item_t item_second;
  logic     head_split;
  logic     same_lane;
  logic     take_first;
  logic     take_second;
  logic     head_finished;
  logic     next_touched;
  logic     next_finished;
  logic     payload_done;

  // Lane indices past the last lane read as empty
  dr_item_t [2**LANE_INDEX_W-1:0][1:0] lane_items;

  assign lane_items = (2 ** LANE_INDEX_W * 2 * $bits(dr_item_t))'(dr_lf_item);
  assign item_head_first = lane_items[queue_head.lane][0];
  assign item_head_second = lane_items[queue_head.lane][1];
  assign item_next_first = lane_items[queue_next.lane][0];

  // The second item comes from the head channel or, at its last item, from the next channel
  assign head_split = (head_remaining_q == WINDOW_COUNT_W'(1));
  assign same_lane = (queue_next.lane == queue_head.lane);

  always_comb begin
    item_second = '0;
    if (!head_split || same_lane) begin
      item_second = item_head_second;
    end else begin
      item_second = item_next_first;
    end
    if (head_split && !queue_has_next) begin
      item_second.valid = 1'b0;
    end
  end

  assign take_first = (frame_state_q == FRAME_PAYLOAD)
                    && (queue_count_q != '0)
                    && packer_room
                    && item_head_first.valid;
  assign take_second = take_first && item_second.valid;

  assign head_finished = take_first
                       && (head_split || ((head_remaining_q == WINDOW_COUNT_W'(2)) && take_second));
  assign next_touched = take_second && head_split;
  assign next_finished = next_touched && (window_length == WINDOW_COUNT_W'(1));
  assign payload_done = (head_finished && queue_head.last) || (next_finished && queue_next.last);

  always_comb begin
    lf_dr_pop_count = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (take_first && (queue_head.lane == LANE_INDEX_W'(lane))) begin
        lf_dr_pop_count[lane] = (take_second && (!head_split || same_lane)) ? 2'd2 : 2'd1;
      end
      if (next_touched && !same_lane && (queue_next.lane == LANE_INDEX_W'(lane))) begin
        lf_dr_pop_count[lane] = 2'd1;
      end
    end
  end

  // SEQUENCER
  always_comb begin
    chunk_push = 1'b0;
    chunk_data = '0;
    chunk_length = '0;
    chunk_pad = 1'b0;
    chunk_trailer = 1'b0;
    queue_pop = 2'd0;
    frame_load = 1'b0;
    lf_dr_desc_pop = 1'b0;
    case (frame_state_q)
      FRAME_IDLE: begin
        frame_load = dr_lf_desc_valid;
        lf_dr_desc_pop = dr_lf_desc_valid;
      end
      FRAME_HEADER: begin
        chunk_push = packer_room;
        chunk_data = header_word;
        chunk_length = CHUNK_LENGTH_W'(LINK_W);
      end
      FRAME_BITMAP: begin
        chunk_push = packer_room;
        chunk_data = bitmap_word;
        chunk_length = CHUNK_LENGTH_W'(LINK_W);
      end
      FRAME_FLAGS: begin
        chunk_push = flag_consume;
        chunk_data = flag_word_q;
        chunk_length = CHUNK_LENGTH_W'({flag_count_q, 1'b0});
        chunk_pad = (section_word_q == SECTION_W'(FLAG_GROUPS - 1));
      end
      FRAME_PAYLOAD: begin
        chunk_push = take_first;
        chunk_data = take_second
                   ? {item_head_first.data, item_second.data, (LINK_W - 2 * SAMPLE_W)'(0)}
                   : {item_head_first.data, (LINK_W - SAMPLE_W)'(0)};
        chunk_length = take_second ? CHUNK_LENGTH_W'(2 * SAMPLE_W) : CHUNK_LENGTH_W'(SAMPLE_W);
        chunk_pad = payload_done;
        queue_pop = {1'b0, head_finished} + {1'b0, next_finished};
      end
      FRAME_TRAILER: begin
        chunk_push = packer_empty;
        chunk_data = trailer_word;
        chunk_length = CHUNK_LENGTH_W'(LINK_W);
        chunk_trailer = 1'b1;
      end
      default: begin
      end
    endcase
  end

  logic [STATUS_W-1:0] frame_status;

  assign frame_status = {
    frame_desc_q.ecc_corrected || frame_corrected_q,
    cfg_lf_selftest_alarm,
    frame_desc_q.ecc_uncorrectable || frame_uncorrectable_q,
    frame_desc_q.dropped_before,
    frame_desc_q.partial,
    frame_desc_q.truncated
  };

  assign trailer_word = {
    packer_word_count + WORD_COUNT_W'(2),
    (LINK_W - WORD_COUNT_W - STATUS_W)'(0),
    frame_status
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state_q <= FRAME_IDLE;
      section_word_q <= '0;
    end else begin
      case (frame_state_q)
        FRAME_IDLE: begin
          if (dr_lf_desc_valid) begin
            frame_state_q <= FRAME_HEADER;
            section_word_q <= '0;
          end
        end
        FRAME_HEADER: begin
          if (packer_room && (section_word_q == SECTION_W'(HEADER_WORDS - 1))) begin
            frame_state_q <= FRAME_BITMAP;
            section_word_q <= '0;
          end else if (packer_room) begin
            section_word_q <= section_word_q + 1'b1;
          end
        end
        FRAME_BITMAP: begin
          if (packer_room && (section_word_q == SECTION_W'(BITMAP_WORDS - 1))) begin
            frame_state_q <= frame_has_channels_q ? FRAME_FLAGS : FRAME_TRAILER;
            section_word_q <= '0;
          end else if (packer_room) begin
            section_word_q <= section_word_q + 1'b1;
          end
        end
        FRAME_FLAGS: begin
          if (flag_consume && chunk_pad) begin
            frame_state_q <= FRAME_PAYLOAD;
            section_word_q <= '0;
          end else if (flag_consume) begin
            section_word_q <= section_word_q + 1'b1;
          end
        end
        FRAME_PAYLOAD: begin
          if (payload_done) begin
            frame_state_q <= FRAME_TRAILER;
          end
        end
        FRAME_TRAILER: begin
          if (chunk_push) begin
            frame_state_q <= FRAME_IDLE;
          end
        end
        default: begin
          frame_state_q <= FRAME_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_has_channels_q <= 1'b0;
    end else if (frame_load) begin
      frame_has_channels_q <= (next_shipped_mask != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_uncorrectable_q <= 1'b0;
    end else if (frame_load) begin
      frame_uncorrectable_q <= 1'b0;
    end else if (take_first) begin
      frame_uncorrectable_q <= frame_uncorrectable_q
                             || item_head_first.uncorrectable
                             || (take_second && item_second.uncorrectable);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_corrected_q <= 1'b0;
    end else if (frame_load) begin
      frame_corrected_q <= 1'b0;
    end else if (take_first) begin
      frame_corrected_q <= frame_corrected_q
                         || item_head_first.corrected
                         || (take_second && item_second.corrected);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_remaining_q <= '0;
    end else if ((frame_state_q == FRAME_FLAGS) || next_finished) begin
      head_remaining_q <= window_length;
    end else if (next_touched) begin
      head_remaining_q <= window_length - 1'b1;
    end else if (head_finished) begin
      head_remaining_q <= window_length;
    end else if (take_first) begin
      head_remaining_q <= head_remaining_q - WINDOW_COUNT_W'({take_second, !take_second});
    end
  end

  // PACKER
  logic link_take;

  dky_link_packer u_packer (
    .clk               (clk),
    .rst_n             (rst_n),
    .chunk_push        (chunk_push),
    .chunk_data        (chunk_data),
    .chunk_length      (chunk_length),
    .chunk_pad         (chunk_pad),
    .chunk_trailer     (chunk_trailer),
    .packer_room       (packer_room),
    .packer_empty      (packer_empty),
    .packer_word_count (packer_word_count),
    .link_data         (link_data),
    .link_valid        (link_valid),
    .link_last         (link_last),
    .link_ready        (link_ready)
  );

  assign link_take = link_valid && link_ready;
  assign lf_tt_frame_done = link_take && link_last;

endmodule
