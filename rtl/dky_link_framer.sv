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
  output logic                          lf_tt_frame_done,
  output logic                          lf_tt_frame_of,     // the finished frame's event had OF
  output logic                          lf_of_active,
  output logic                          lf_of_frame_start,
  output of_item_t [1:0]                lf_of_item,
  input  logic [OF_RECORD_W-1:0]        of_lf_record,
  input  logic                          of_lf_record_valid,
  output logic                          lf_of_record_pop
);

  localparam int BITMAP_WORDS = bitmap_words(NUM_CHANNELS);
  localparam int TREE_LEAVES = 2 ** $clog2(NUM_CHANNELS);
  localparam int LANE_INDEX_W = $clog2(NUM_LANES);
  localparam int HEADER_WORDS = 3;
  localparam int SECTION_W = 3;
  localparam int SECTION_WORDS = 2 ** SECTION_W;
  localparam int FLAG_BLOCK = 32;
  localparam int FLAG_BLOCKS = (NUM_CHANNELS + FLAG_BLOCK - 1) / FLAG_BLOCK;
  localparam int BLOCK_INDEX_W = $clog2(MAX_CHANNELS / FLAG_BLOCK);
  localparam int BLOCK_SLOTS = 2 ** BLOCK_INDEX_W;
  localparam int FLAG_STAGES = $clog2(FLAG_BLOCK);
  localparam int FLAG_COUNT_W = $clog2(FLAG_BLOCK + 1);
  localparam int FLAG_WORDS = (2 * NUM_CHANNELS + LINK_W - 1) / LINK_W;
  localparam int FLAG_OFFSET_W = $clog2(2 * MAX_CHANNELS + 1);
  localparam int BIT_INDEX_W = $clog2(LINK_W);
  localparam int FLAG_BASE_W = FLAG_OFFSET_W - BIT_INDEX_W;
  localparam int WINDOW_COUNT_W = WINDOW_W + 1;
  localparam int CHUNK_LENGTH_W = 6;
  localparam int WORD_COUNT_W = 16;
  localparam int STATUS_W = 6;
  localparam int CHANNEL_W = CHAN_W - 1;
  localparam int LEAF_W = $clog2(TREE_LEAVES);

  typedef enum logic [2:0] {
    FRAME_IDLE    = 3'd0,
    FRAME_HEADER  = 3'd1,
    FRAME_BITMAP  = 3'd2,
    FRAME_FLAGS   = 3'd3,
    FRAME_PAYLOAD = 3'd4,
    FRAME_TRAILER = 3'd5,
    FRAME_RECORDS = 3'd6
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
    logic                   of_enable;
    logic                   of_records_only;  // with of_enable only
    logic [7:0]             shipped_count;
    logic [TREE_LEAVES-1:0] shipped;
    logic [TREE_LEAVES-1:0] chan_saturated;
    logic [TREE_LEAVES-1:0] chan_pileup;
  } frame_desc_t;

  // FRAME CLOCK
  // The framer, walker, packer and CRC run only while a descriptor waits or a frame is
  // in flight, up to the link taking its CRC word. Every register that could change
  // outside that time is reloaded at the next frame start.
  logic frame_clk;
  logic frame_idle;
  logic frame_clock_enable;
  logic packer_busy;

  dky_clock_gate u_clock_gate (
    .clk       (clk),
    .cg_enable (frame_clock_enable),
    .test_mode (test_mode),
    .gated_clk (frame_clk)
  );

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

  always_ff @(posedge frame_clk or negedge rst_n) begin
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
        of_enable: dr_lf_desc.of_enable,
        of_records_only: dr_lf_desc.of_enable && dr_lf_desc.of_records_only,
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
        2'b00,
        frame_desc_q.of_records_only,
        frame_desc_q.of_enable,
        frame_desc_q.shipped_count
      };
      SECTION_W'(1): header_word = {(LINK_W - EVENT_ID_W)'(0), frame_desc_q.event_id};
      default: header_word = {frame_desc_q.bcid, frame_desc_q.orbit};
    endcase
  end

  assign bitmap_all = (SECTION_WORDS * LINK_W)'(shipped_mask);
  assign bitmap_word = bitmap_all[section_word_q];

  // CHANNEL WALKER
  logic                    walk_lf_head_valid;
  logic [LANE_INDEX_W-1:0] walk_lf_head_lane;
  logic [CHANNEL_W-1:0]    walk_lf_head_channel;
  logic                    walk_lf_head_last;
  logic                    walk_lf_next_valid;
  logic [LANE_INDEX_W-1:0] walk_lf_next_lane;
  logic [CHANNEL_W-1:0]    walk_lf_next_channel;
  logic                    walk_lf_next_last;
  logic [1:0]              lf_walk_pop;

  dky_link_walker #(
    .NUM_CHANNELS (NUM_CHANNELS)
  ) u_walker (
    .clk                (frame_clk),
    .rst_n              (rst_n),
    .lf_walk_load       (frame_load),
    .lf_walk_mask       (next_shipped_mask),
    .lf_walk_pop        (lf_walk_pop),
    .walk_lf_head_valid (walk_lf_head_valid),
    .walk_lf_head_lane    (walk_lf_head_lane),
    .walk_lf_head_channel (walk_lf_head_channel),
    .walk_lf_head_last    (walk_lf_head_last),
    .walk_lf_next_valid   (walk_lf_next_valid),
    .walk_lf_next_lane    (walk_lf_next_lane),
    .walk_lf_next_channel (walk_lf_next_channel),
    .walk_lf_next_last    (walk_lf_next_last)
  );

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
  // The flags are formed into a buffer of whole words while the header and bitmap are sent,
  // one block of 32 channels a cycle, so the section then leaves at a word a cycle whatever
  // the event ships. A block is picked from the masks, closed up and placed in three cycles,
  // with a register after each step, and the buffer stands between them and the packer.
  typedef struct packed {
    logic                   shipped;
    logic [1:0]             flags;
    logic [FLAG_STAGES-1:0] distance;  // unshipped channels below
  } flag_slot_t;

  logic [BLOCK_SLOTS-1:0][FLAG_BLOCK-1:0] shipped_blocks;
  logic [BLOCK_SLOTS-1:0][FLAG_BLOCK-1:0] saturated_blocks;
  logic [BLOCK_SLOTS-1:0][FLAG_BLOCK-1:0] pileup_blocks;
  logic [FLAG_BLOCK-1:0][1:0]             block_flags;
  logic                                   block_last;
  logic [BLOCK_INDEX_W-1:0]               pick_block_q;
  logic                                   pick_done_q;
  logic                                   pick_valid_q;
  logic                                   pick_last_q;
  logic [FLAG_BLOCK-1:0]                  pick_shipped_q;
  logic [FLAG_BLOCK-1:0][1:0]             pick_flags_q;
  logic [FLAG_COUNT_W-1:0]                pick_count_q;

  assign shipped_blocks = (BLOCK_SLOTS * FLAG_BLOCK)'(shipped_mask);
  assign saturated_blocks = (BLOCK_SLOTS * FLAG_BLOCK)'(saturated_mask);
  assign pileup_blocks = (BLOCK_SLOTS * FLAG_BLOCK)'(pileup_mask);
  assign block_last = (pick_block_q == BLOCK_INDEX_W'(FLAG_BLOCKS - 1));

  always_comb begin
    for (int channel = 0; channel < FLAG_BLOCK; channel++) begin
      block_flags[channel] = {
        saturated_blocks[pick_block_q][channel],
        pileup_blocks[pick_block_q][channel]
      };
    end
  end

  // BLOCK PICK
  always_ff @(posedge frame_clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_block_q <= '0;
      pick_done_q <= 1'b1;
      pick_valid_q <= 1'b0;
      pick_last_q <= 1'b0;
    end else if (frame_load) begin
      pick_block_q <= '0;
      pick_done_q <= 1'b0;
      pick_valid_q <= 1'b0;
      pick_last_q <= 1'b0;
    end else if (!pick_done_q) begin
      pick_block_q <= pick_block_q + 1'b1;
      pick_done_q <= block_last;
      pick_valid_q <= 1'b1;
      pick_last_q <= block_last;
    end else if (pick_valid_q) begin
      pick_valid_q <= 1'b0;
      pick_last_q <= 1'b0;
    end
  end

  always_ff @(posedge frame_clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_shipped_q <= '0;
      pick_flags_q <= '0;
      pick_count_q <= '0;
    end else if (!frame_load && !pick_done_q) begin
      pick_shipped_q <= shipped_blocks[pick_block_q];
      pick_flags_q <= block_flags;
      pick_count_q <= FLAG_COUNT_W'($countones(shipped_blocks[pick_block_q]));
    end
  end

  // CLOSE-UP
  // Each shipped channel moves down by the unshipped channels below it, one bit of that
  // distance a stage from the lowest. Shipped channels keep their order at every stage, so no
  // two meet on one slot.
  logic [FLAG_STAGES-1:0]  unshipped_below [FLAG_STAGES+1][FLAG_BLOCK];
  flag_slot_t              close_stage [FLAG_STAGES+1][FLAG_BLOCK];
  logic [2*FLAG_BLOCK-1:0] block_closed;
  logic                    closed_valid_q;
  logic                    closed_last_q;
  logic [2*FLAG_BLOCK-1:0] closed_flags_q;
  logic [FLAG_COUNT_W-1:0] closed_count_q;

  always_comb begin
    unshipped_below[0][0] = '0;
    for (int channel = 1; channel < FLAG_BLOCK; channel++) begin
      unshipped_below[0][channel] = FLAG_STAGES'(!pick_shipped_q[channel-1]);
    end
    for (int stage = 0; stage < FLAG_STAGES; stage++) begin
      for (int channel = 0; channel < FLAG_BLOCK; channel++) begin
        unshipped_below[stage+1][channel] = unshipped_below[stage][channel];
        if (channel >= 2 ** stage) begin
          unshipped_below[stage+1][channel] = unshipped_below[stage][channel]
                                            + unshipped_below[stage][channel-2**stage];
        end
      end
    end
  end

  always_comb begin
    for (int channel = 0; channel < FLAG_BLOCK; channel++) begin
      close_stage[0][channel] = '{
        shipped: pick_shipped_q[channel],
        flags: pick_flags_q[channel],
        distance: unshipped_below[FLAG_STAGES][channel]
      };
    end
    for (int stage = 0; stage < FLAG_STAGES; stage++) begin
      for (int slot = 0; slot < FLAG_BLOCK; slot++) begin
        flag_slot_t stay;
        flag_slot_t move;
        stay = close_stage[stage][slot];
        move = '0;
        if (slot + 2 ** stage < FLAG_BLOCK) begin
          move = close_stage[stage][slot+2**stage];
        end
        if (move.shipped && move.distance[stage]) begin
          close_stage[stage+1][slot] = move;
        end else if (stay.shipped && !stay.distance[stage]) begin
          close_stage[stage+1][slot] = stay;
        end else begin
          close_stage[stage+1][slot] = '0;
        end
      end
    end
    for (int slot = 0; slot < FLAG_BLOCK; slot++) begin
      block_closed[2*FLAG_BLOCK-1-2*slot-:2] = close_stage[FLAG_STAGES][slot].flags;
    end
  end

  always_ff @(posedge frame_clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_valid_q <= 1'b0;
      closed_last_q <= 1'b0;
    end else if (frame_load) begin
      closed_valid_q <= 1'b0;
      closed_last_q <= 1'b0;
    end else if (pick_valid_q || closed_valid_q) begin
      closed_valid_q <= pick_valid_q;
      closed_last_q <= pick_last_q;
    end
  end

  always_ff @(posedge frame_clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_flags_q <= '0;
      closed_count_q <= '0;
    end else if (pick_valid_q) begin
      closed_flags_q <= block_closed;
      closed_count_q <= pick_count_q;
    end
  end

  // FLAG BUFFER
  // A block lands at the running bit offset. A word is written whole when the offset first
  // reaches it and later blocks OR into it, so its padding needs no clear.
  logic [FLAG_OFFSET_W-1:0]             flag_offset_q;
  logic                                 flag_formed_q;
  logic [SECTION_W-1:0]                 flag_last_word_q;
  logic [FLAG_WORDS-1:0][LINK_W-1:0]    flag_buffer_q;
  logic [FLAG_OFFSET_W-1:0]             flag_end;
  logic [FLAG_BASE_W-1:0]               place_first_word;
  logic [FLAG_BASE_W-1:0]               place_word_limit;
  logic [3*LINK_W-1:0]                  place_window;
  logic                                 frame_in_flags;
  logic                                 flag_push;
  logic [SECTION_WORDS-1:0][LINK_W-1:0] flag_all;

  assign flag_end = flag_offset_q + FLAG_OFFSET_W'({closed_count_q, 1'b0});
  assign place_first_word = flag_offset_q[FLAG_OFFSET_W-1:BIT_INDEX_W];
  assign place_word_limit = FLAG_BASE_W'((flag_end + FLAG_OFFSET_W'(LINK_W - 1)) >> BIT_INDEX_W);
  assign place_window = {closed_flags_q, LINK_W'(0)} >> flag_offset_q[BIT_INDEX_W-1:0];

  always_ff @(posedge frame_clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_offset_q <= '0;
      flag_formed_q <= 1'b1;
      flag_last_word_q <= '0;
    end else if (frame_load) begin
      flag_offset_q <= '0;
      flag_formed_q <= 1'b0;
    end else if (closed_valid_q) begin
      flag_offset_q <= flag_end;
      flag_formed_q <= closed_last_q;
      if (closed_last_q) begin
        flag_last_word_q <= SECTION_W'(place_word_limit - 1'b1);
      end
    end
  end

  for (genvar word = 0; word < FLAG_WORDS; word++) begin : g_flag_word
    logic              write;
    logic              fresh;
    logic [LINK_W-1:0] part;

    assign write = closed_valid_q
                && (closed_count_q != '0)
                && (FLAG_BASE_W'(word) >= place_first_word)
                && (FLAG_BASE_W'(word) < place_word_limit);
    assign fresh = (FLAG_BASE_W'(word) != place_first_word)
                || (flag_offset_q[BIT_INDEX_W-1:0] == '0);

    always_comb begin
      if (FLAG_BASE_W'(word) == place_first_word) begin
        part = place_window[3*LINK_W-1-:LINK_W];
      end else if (FLAG_BASE_W'(word) == place_first_word + 1'b1) begin
        part = place_window[2*LINK_W-1-:LINK_W];
      end else begin
        part = place_window[LINK_W-1:0];
      end
    end

    always_ff @(posedge frame_clk or negedge rst_n) begin
      if (!rst_n) begin
        flag_buffer_q[word] <= '0;
      end else if (write) begin
        flag_buffer_q[word] <= (fresh ? '0 : flag_buffer_q[word]) | part;
      end
    end
  end

  assign flag_all = (SECTION_WORDS * LINK_W)'(flag_buffer_q);
  assign frame_in_flags = (frame_state_q == FRAME_FLAGS);
  assign flag_push = frame_in_flags && packer_room && flag_formed_q;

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
  assign item_head_first = lane_items[walk_lf_head_lane][0];
  assign item_head_second = lane_items[walk_lf_head_lane][1];
  assign item_next_first = lane_items[walk_lf_next_lane][0];

  // The second item comes from the head channel or, at its last item, from the next channel
  assign head_split = (head_remaining_q == WINDOW_COUNT_W'(1));
  assign same_lane = (walk_lf_next_lane == walk_lf_head_lane);

  always_comb begin
    item_second = '0;
    if (!head_split || same_lane) begin
      item_second = item_head_second;
    end else begin
      item_second = item_next_first;
    end
    if (head_split && !walk_lf_next_valid) begin
      item_second.valid = 1'b0;
    end
  end

  // A records-only frame takes its items for the records alone, so the packer's room
  // does not hold them back
  assign take_first = (frame_state_q == FRAME_PAYLOAD)
                    && walk_lf_head_valid
                    && (packer_room || frame_desc_q.of_records_only)
                    && item_head_first.valid;
  assign take_second = take_first && item_second.valid;

  assign head_finished = take_first
                       && (head_split || ((head_remaining_q == WINDOW_COUNT_W'(2)) && take_second));
  assign next_touched = take_second && head_split;
  assign next_finished = next_touched && (window_length == WINDOW_COUNT_W'(1));
  assign payload_done = (head_finished && walk_lf_head_last) || (next_finished && walk_lf_next_last);

  always_comb begin
    lf_dr_pop_count = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (take_first && (walk_lf_head_lane == LANE_INDEX_W'(lane))) begin
        lf_dr_pop_count[lane] = (take_second && (!head_split || same_lane)) ? 2'd2 : 2'd1;
      end
      if (next_touched && !same_lane && (walk_lf_next_lane == LANE_INDEX_W'(lane))) begin
        lf_dr_pop_count[lane] = 2'd1;
      end
    end
  end

  // ITEMS TO THE OPTIMAL FILTER
  logic [WINDOW_COUNT_W-1:0] head_index;

  assign head_index = window_length - head_remaining_q;

  always_comb begin
    lf_of_item = '0;
    lf_of_item[0].valid = take_first && frame_desc_q.of_enable;
    lf_of_item[0].channel = walk_lf_head_channel;
    lf_of_item[0].index = head_index[WINDOW_W-1:0];
    lf_of_item[0].last = head_split;
    lf_of_item[0].saturated = saturated_mask[walk_lf_head_channel[LEAF_W-1:0]];
    lf_of_item[0].sample = item_head_first.data;
    lf_of_item[1].valid = take_second && frame_desc_q.of_enable;
    if (head_split) begin
      lf_of_item[1].channel = walk_lf_next_channel;
      lf_of_item[1].index = '0;
      lf_of_item[1].last = (window_length == WINDOW_COUNT_W'(1));
      lf_of_item[1].saturated = saturated_mask[walk_lf_next_channel[LEAF_W-1:0]];
    end else begin
      lf_of_item[1].channel = walk_lf_head_channel;
      lf_of_item[1].index = WINDOW_W'(head_index + 1'b1);
      lf_of_item[1].last = (head_remaining_q == WINDOW_COUNT_W'(2));
      lf_of_item[1].saturated = saturated_mask[walk_lf_head_channel[LEAF_W-1:0]];
    end
    lf_of_item[1].sample = item_second.data;
  end

  // OF SECTION
  // One record a shipped channel, popped as the packer has room
  logic [7:0] records_left_q;
  logic       record_take;
  logic       records_done;

  assign record_take = (frame_state_q == FRAME_RECORDS) && of_lf_record_valid && packer_room;
  assign records_done = record_take && (records_left_q == 8'd1);
  assign lf_of_record_pop = record_take;

  always_ff @(posedge frame_clk or negedge rst_n) begin
    if (!rst_n) begin
      records_left_q <= '0;
    end else if (frame_load) begin
      records_left_q <= dr_lf_desc.shipped_count;
    end else if (record_take) begin
      records_left_q <= records_left_q - 1'b1;
    end
  end

  assign lf_of_frame_start = frame_load && dr_lf_desc.of_enable;
  assign lf_of_active = lf_of_frame_start
                     || (frame_desc_q.of_enable
                         && (frame_state_q != FRAME_IDLE)
                         && (frame_state_q != FRAME_TRAILER));

  // SEQUENCER
  always_comb begin
    chunk_push = 1'b0;
    chunk_data = '0;
    chunk_length = '0;
    chunk_pad = 1'b0;
    chunk_trailer = 1'b0;
    lf_walk_pop = 2'd0;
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
        chunk_push = flag_push;
        chunk_data = flag_all[section_word_q];
        chunk_length = CHUNK_LENGTH_W'(LINK_W);
        chunk_pad = (section_word_q == flag_last_word_q);
      end
      FRAME_PAYLOAD: begin
        chunk_push = take_first && !frame_desc_q.of_records_only;
        chunk_data = take_second
                   ? {item_head_first.data, item_second.data, (LINK_W - 2 * SAMPLE_W)'(0)}
                   : {item_head_first.data, (LINK_W - SAMPLE_W)'(0)};
        chunk_length = take_second ? CHUNK_LENGTH_W'(2 * SAMPLE_W) : CHUNK_LENGTH_W'(SAMPLE_W);
        chunk_pad = payload_done;
        lf_walk_pop = {1'b0, head_finished} + {1'b0, next_finished};
      end
      FRAME_RECORDS: begin
        chunk_push = record_take;
        chunk_data = of_lf_record;
        chunk_length = CHUNK_LENGTH_W'(LINK_W);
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

  logic                link_first_q;  // the next word taken is an H0
  logic                selftest_at_h0_q;
  logic [STATUS_W-1:0] frame_status;

  assign frame_status = {
    frame_desc_q.ecc_corrected || frame_corrected_q,
    selftest_at_h0_q,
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

  always_ff @(posedge frame_clk or negedge rst_n) begin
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
          if (flag_push && chunk_pad) begin
            frame_state_q <= FRAME_PAYLOAD;
            section_word_q <= '0;
          end else if (flag_push) begin
            section_word_q <= section_word_q + 1'b1;
          end
        end
        FRAME_PAYLOAD: begin
          if (payload_done) begin
            frame_state_q <= frame_desc_q.of_enable ? FRAME_RECORDS : FRAME_TRAILER;
          end
        end
        FRAME_RECORDS: begin
          if (records_done) begin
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

  always_ff @(posedge frame_clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_has_channels_q <= 1'b0;
    end else if (frame_load) begin
      frame_has_channels_q <= (next_shipped_mask != '0);
    end
  end

  always_ff @(posedge frame_clk or negedge rst_n) begin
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

  always_ff @(posedge frame_clk or negedge rst_n) begin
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

  always_ff @(posedge frame_clk or negedge rst_n) begin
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
    .clk               (frame_clk),
    .rst_n             (rst_n),
    .chunk_push        (chunk_push),
    .chunk_data        (chunk_data),
    .chunk_length      (chunk_length),
    .chunk_pad         (chunk_pad),
    .chunk_trailer     (chunk_trailer),
    .packer_room       (packer_room),
    .packer_empty      (packer_empty),
    .packer_word_count (packer_word_count),
    .packer_busy       (packer_busy),
    .link_data         (link_data),
    .link_valid        (link_valid),
    .link_last         (link_last),
    .link_ready        (link_ready)
  );

  assign link_take = link_valid && link_ready;
  assign lf_tt_frame_done = link_take && link_last;

  // The next descriptor can be loaded before the CRC word leaves, so the OF bit is kept
  // from the trailer push. The next trailer needs an empty packer, which comes only
  // after this CRC word has been taken.
  logic tail_of_q;

  always_ff @(posedge frame_clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_of_q <= 1'b0;
    end else if (chunk_push && chunk_trailer) begin
      tail_of_q <= frame_desc_q.of_enable;
    end
  end

  assign lf_tt_frame_of = tail_of_q;

  assign frame_idle = (frame_state_q == FRAME_IDLE);
  assign frame_clock_enable = dr_lf_desc_valid || !frame_idle || packer_busy;

  // SELF-TEST BIT
  // The trailer is formed after H0 has left the two-word output buffer, so the bit
  // taken with H0 is always there in time.
  always_ff @(posedge frame_clk or negedge rst_n) begin
    if (!rst_n) begin
      link_first_q <= 1'b1;
    end else if (link_take) begin
      link_first_q <= link_last;
    end
  end

  always_ff @(posedge frame_clk or negedge rst_n) begin
    if (!rst_n) begin
      selftest_at_h0_q <= 1'b0;
    end else if (link_take && link_first_q) begin
      selftest_at_h0_q <= cfg_lf_selftest_alarm;
    end
  end

endmodule
