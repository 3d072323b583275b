// Assertions for dky_link_framer.
module dky_link_framer_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS),
  localparam int FLAG_OFFSET_W = $clog2(2 * MAX_CHANNELS + 1)
) (
  input logic                          clk,
  input logic                          rst_n,
  input descriptor_t                   dr_lf_desc,
  input logic                          dr_lf_desc_valid,
  input logic                          lf_dr_desc_pop,
  input dr_item_t [NUM_LANES-1:0][1:0] dr_lf_item,
  input logic [NUM_LANES-1:0][1:0]     lf_dr_pop_count,
  input logic [LINK_W-1:0]             link_data,
  input logic                          link_valid,
  input logic                          link_last,
  input logic                          link_ready,
  input logic                          lf_tt_frame_done,
  input logic                          frame_load,
  input logic                          packer_empty,
  input logic                          chunk_push,
  input logic                          chunk_trailer,
  input logic                          test_mode,
  input logic                          frame_clock_enable,
  input logic                          frame_idle,
  input logic                          link_first_q,
  input logic                          selftest_at_h0_q,
  input logic                          cfg_lf_selftest_alarm,
  input logic                          frame_in_payload,
  input logic [EVENT_ID_W-1:0]         frame_event_id,
  input logic                          walk_lf_head_valid,
  input logic                          walk_lf_next_valid,
  input logic                          head_split,
  input logic                          head_item_valid,
  input logic                          second_item_valid,
  input logic                          packer_trailer_held,
  input logic                          packer_crc_pending,
  input logic                          packer_main_last,
  input logic                          packer_skid_last,
  input logic                          lf_tt_frame_of,
  input logic                          lf_of_active,
  input logic                          lf_of_frame_start,
  input of_item_t [1:0]                lf_of_item,
  input logic                          of_lf_record_valid,
  input logic                          lf_of_record_pop,
  input logic                          take_first,
  input logic                          take_second,
  input logic                          frame_in_records,
  input logic                          frame_of,
  input logic                          frame_records_only,
  input logic [7:0]                    frame_shipped_count,
  input logic [WINDOW_W-1:0]           frame_window_m1,
  input logic                          frame_in_flags,
  input logic                          flag_push,
  input logic                          flag_formed,
  input logic [FLAG_OFFSET_W-1:0]      flag_offset
);

  localparam int MAX_FRAMES = 4;
  localparam int PENDING_LIMIT = 3;
  localparam int FLAG_WORDS = (2 * NUM_CHANNELS + LINK_W - 1) / LINK_W;
  // Eight samples a channel at two a cycle, the header, bitmap and flag words, and the tail
  localparam int PROGRESS_BOUND = 4 * NUM_CHANNELS + bitmap_words(NUM_CHANNELS) + FLAG_WORDS
                                 + 32;
  // and one record word a channel when a frame with OF is in flight
  localparam int PROGRESS_BOUND_OF = PROGRESS_BOUND + NUM_CHANNELS;

  // LINK HANDSHAKE
  outputs_zero_in_reset: assert property (
    @(posedge clk)
    !rst_n ##1 !rst_n |-> !link_valid && !link_last && link_data == '0
  );

  valid_held_until_ready: assert property (
    @(posedge clk) disable iff (!rst_n)
    link_valid && !link_ready |=> link_valid && $stable(link_data) && $stable(link_last)
  );

  last_only_when_valid: assert property (
    @(posedge clk) disable iff (!rst_n)
    link_last |-> link_valid
  );

  frame_done_on_last_take: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_tt_frame_done == (link_valid && link_ready && link_last)
  );

  // PACKER
  trailer_into_empty_packer: assert property (
    @(posedge clk) disable iff (!rst_n)
    chunk_push && chunk_trailer |-> packer_empty
  );

  // FRAME CLOCK
  // Nothing is in flight while the clock is stopped, and the state holds
  gate_closed_when_idle: assert property (
    @(posedge clk) disable iff (!rst_n)
    !frame_clock_enable |-> !link_valid && !dr_lf_desc_valid && frame_idle
  );

  gated_state_holds: assert property (
    @(posedge clk) disable iff (!rst_n)
    !frame_clock_enable && !test_mode |=>
      $stable({frame_idle, link_first_q, selftest_at_h0_q, link_data, link_last})
  );

  // FLAG BUFFER
  // The flags of every shipped channel are in the buffer before the section starts
  flags_formed_in_section: assert property (
    @(posedge clk) disable iff (!rst_n)
    frame_in_flags |-> flag_formed && int'(flag_offset) == 2 * int'(frame_shipped_count)
  );

  flag_push_when_formed: assert property (
    @(posedge clk) disable iff (!rst_n)
    flag_push |-> frame_in_flags && flag_formed && chunk_push
  );

  // DESCRIPTORS AND ITEMS
  desc_pop_only_valid: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_dr_desc_pop |-> dr_lf_desc_valid
  );

  load_pops_descriptor: assert property (
    @(posedge clk) disable iff (!rst_n)
    frame_load == lf_dr_desc_pop
  );

  shipped_count_of_mask: assert property (
    @(posedge clk) disable iff (!rst_n)
    frame_load |-> int'(dr_lf_desc.shipped_count) == $countones(dr_lf_desc.shipped)
  );

  desc_known: assert property (
    @(posedge clk) disable iff (!rst_n)
    dr_lf_desc_valid |-> !$isunknown(dr_lf_desc)
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    items_known: assert property (
      @(posedge clk) disable iff (!rst_n)
      dr_lf_item[lane][1].valid |-> !$isunknown(dr_lf_item[lane])
    );

    pop_count_legal: assert property (
      @(posedge clk) disable iff (!rst_n)
      lf_dr_pop_count[lane] != 2'd3
    );

    pop_only_valid_first: assert property (
      @(posedge clk) disable iff (!rst_n)
      lf_dr_pop_count[lane] != 2'd0 |-> dr_lf_item[lane][0].valid
    );

    pop_only_valid_second: assert property (
      @(posedge clk) disable iff (!rst_n)
      lf_dr_pop_count[lane] == 2'd2 |-> dr_lf_item[lane][1].valid
    );
  end

  // FRAME ORDER
  // Event IDs of loaded descriptors come back in H1 of the frames, in the same order
  logic [EVENT_ID_W-1:0] loaded_id_q [MAX_FRAMES];
  int                    loaded_count_q;
  int                    loaded_kept;
  int                    word_index_q;
  logic                  link_take;
  logic                  header_taken;
  logic                  header_id_matches;

  assign link_take = link_valid && link_ready;
  assign header_taken = link_take && (word_index_q == 1) && (loaded_count_q > 0);
  assign header_id_matches = (loaded_count_q > 0) && (link_data[EVENT_ID_W-1:0] == loaded_id_q[0]);
  assign loaded_kept = header_taken ? loaded_count_q - 1 : loaded_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_count_q <= 0;
    end else begin
      loaded_count_q <= loaded_kept + int'(frame_load && (loaded_kept < MAX_FRAMES));
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < MAX_FRAMES; entry++) begin
      if (frame_load && (entry == loaded_kept)) begin
        loaded_id_q[entry] <= dr_lf_desc.event_id;
      end else if (header_taken && (entry < MAX_FRAMES - 1)) begin
        loaded_id_q[entry] <= loaded_id_q[entry+1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index_q <= 0;
    end else if (link_take) begin
      word_index_q <= link_last ? 0 : word_index_q + 1;
    end
  end

  marker_first: assert property (
    @(posedge clk) disable iff (!rst_n)
    link_take && word_index_q == 0 |-> link_data[LINK_W-1-:8] == FRAME_MARKER
  );

  frames_in_descriptor_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    link_take && word_index_q == 1 |-> header_id_matches
  );

  loaded_not_lost: assert property (
    @(posedge clk) disable iff (!rst_n)
    frame_load |-> loaded_count_q < MAX_FRAMES
  );

  // SELF-TEST BIT
  // Status bit 4 of T0, the word before the CRC, is the alarm as it was when the
  // link took the frame's H0
  logic selftest_seen_q;
  logic taken_selftest_q;  // bit 4 of the word taken last

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selftest_seen_q <= 1'b0;
      taken_selftest_q <= 1'b0;
    end else if (link_take) begin
      taken_selftest_q <= link_data[4];
      if (word_index_q == 0) begin
        selftest_seen_q <= cfg_lf_selftest_alarm;
      end
    end
  end

  trailer_selftest_from_h0: assert property (
    @(posedge clk) disable iff (!rst_n)
    link_take && link_last |-> taken_selftest_q == selftest_seen_q
  );

  // FRAME DONE
  // Every popped descriptor gives exactly one frame done, and done number n ends
  // the frame whose H1 carries the ID of pop number n
  int                    pending_q;
  logic [EVENT_ID_W-1:0] pending_id_q [MAX_FRAMES];
  logic [MAX_FRAMES-1:0] pending_of_q;
  logic                  pending_of_any;
  logic [EVENT_ID_W-1:0] frame_id_q;  // H1 of the frame on the link
  logic [EVENT_ID_W-1:0] copy_id_q;  // ID of the frame in the sequencer
  int                    pending_held;
  int                    pending_kept;

  assign pending_held = int'(!frame_idle) + int'(packer_trailer_held) + int'(packer_crc_pending)
                      + int'(packer_main_last) + int'(packer_skid_last);
  assign pending_kept = lf_tt_frame_done ? pending_q - 1 : pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 0;
    end else begin
      pending_q <= pending_kept + int'(frame_load);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < MAX_FRAMES; entry++) begin
      if (frame_load && (entry == pending_kept)) begin
        pending_id_q[entry] <= dr_lf_desc.event_id;
        pending_of_q[entry] <= dr_lf_desc.of_enable;
      end else if (lf_tt_frame_done && (entry < MAX_FRAMES - 1)) begin
        pending_id_q[entry] <= pending_id_q[entry+1];
        pending_of_q[entry] <= pending_of_q[entry+1];
      end
    end
    if (link_take && (word_index_q == 1)) begin
      frame_id_q <= link_data[EVENT_ID_W-1:0];
    end
    if (frame_load) begin
      copy_id_q <= dr_lf_desc.event_id;
    end
  end

  done_only_for_popped: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_tt_frame_done |-> pending_q > 0
  );

  frames_accounted: assert property (
    @(posedge clk) disable iff (!rst_n)
    pending_q == pending_held && pending_q <= PENDING_LIMIT
  );

  copy_holds_loaded_id: assert property (
    @(posedge clk) disable iff (!rst_n)
    !frame_idle |-> frame_event_id == copy_id_q
  );

  done_ends_popped_frame: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_tt_frame_done |-> word_index_q >= 2 && frame_id_q == pending_id_q[0]
  );

  done_with_of_of_its_frame: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_tt_frame_done |-> lf_tt_frame_of == pending_of_q[0]
  );

  always_comb begin
    pending_of_any = 1'b0;
    for (int entry = 0; entry < MAX_FRAMES; entry++) begin
      pending_of_any = pending_of_any || ((entry < pending_q) && pending_of_q[entry]);
    end
  end

  // ITEMS TO THE OPTIMAL FILTER
  // Items go out only for a frame with OF, exactly as the framer takes them, in channel
  // order with each channel's W items in window order
  logic                  item_seen_q;
  of_item_t              item_last_q;  // the last item given in the frame
  of_item_t              item_after_first;
  int                    item_count_q;
  int                    record_count_q;
  logic [WINDOW_W-1:0]   window_last;

  assign window_last = frame_window_m1;

  /* verilator lint_off UNUSEDSIGNAL */  // position fields only
  function automatic logic item_follows(input of_item_t earlier, input logic earlier_seen,
                                        input of_item_t later, input logic [WINDOW_W-1:0] last);
    logic in_order;
    if (!earlier_seen) begin
      in_order = (later.index == '0);
    end else if (earlier.last) begin
      in_order = (later.index == '0) && (later.channel > earlier.channel);
    end else begin
      in_order = (later.index == earlier.index + 1'b1) && (later.channel == earlier.channel);
    end
    return in_order && (later.last == (later.index == last));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign item_after_first = lf_of_item[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_seen_q <= 1'b0;
      item_last_q <= '0;
      item_count_q <= 0;
      record_count_q <= 0;
    end else if (frame_load) begin
      item_seen_q <= 1'b0;
      item_count_q <= 0;
      record_count_q <= 0;
    end else begin
      if (lf_of_item[0].valid) begin
        item_seen_q <= 1'b1;
        item_last_q <= lf_of_item[1].valid ? lf_of_item[1] : lf_of_item[0];
      end
      item_count_q <= item_count_q + int'(lf_of_item[0].valid) + int'(lf_of_item[1].valid);
      record_count_q <= record_count_q + int'(lf_of_record_pop);
    end
  end

  items_only_for_of: assert property (
    @(posedge clk) disable iff (!rst_n)
    (lf_of_item[0].valid || lf_of_item[1].valid) |-> frame_of && frame_in_payload && lf_of_active
  );

  items_as_taken: assert property (
    @(posedge clk) disable iff (!rst_n)
    frame_of |-> (lf_of_item[0].valid == take_first) && (lf_of_item[1].valid == take_second)
  );

  first_item_in_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_of_item[0].valid |-> item_follows(item_last_q, item_seen_q, lf_of_item[0], window_last)
  );

  second_item_in_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_of_item[1].valid |-> item_follows(item_after_first, 1'b1, lf_of_item[1], window_last)
  );

  items_known_to_unit: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_of_item[0].valid |-> !$isunknown(lf_of_item[0])
        && (!lf_of_item[1].valid || !$isunknown(lf_of_item[1]))
  );

  start_with_of_load: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_of_frame_start == (frame_load && dr_lf_desc.of_enable)
  );

  start_while_active: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_of_frame_start |-> lf_of_active
  );

  active_only_for_of: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_of_active && !lf_of_frame_start |-> frame_of && !frame_idle
  );

  // OF SECTION
  records_only_no_payload_chunk: assert property (
    @(posedge clk) disable iff (!rst_n)
    frame_in_payload && frame_records_only |-> !chunk_push
  );

  records_only_with_of: assert property (
    @(posedge clk) disable iff (!rst_n)
    !frame_idle && frame_records_only |-> frame_of
  );

  pop_only_valid_record: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_of_record_pop |-> of_lf_record_valid && frame_in_records && frame_of && lf_of_active
        && chunk_push
  );

  section_after_every_item: assert property (
    @(posedge clk) disable iff (!rst_n)
    frame_in_records |-> item_count_q == int'(frame_shipped_count) * (int'(frame_window_m1) + 1)
  );

  section_of_n_records: assert property (
    @(posedge clk) disable iff (!rst_n)
    chunk_push && chunk_trailer |->
        record_count_q == (frame_of ? int'(frame_shipped_count) : 0)
        && item_count_q == (frame_of ? int'(frame_shipped_count) * (int'(frame_window_m1) + 1)
                                     : 0)
  );

  records_keep_clock: assert property (
    @(posedge clk) disable iff (!rst_n)
    frame_in_records |-> frame_clock_enable
  );

  // PROGRESS
  // A frame done comes within PROGRESS_BOUND cycles in which a popped frame is not
  // done, link_ready is high and the payload has the items it reads
  logic items_short;
  int   stall_q;

  assign items_short = (frame_in_payload && walk_lf_head_valid
      && (!head_item_valid || (!second_item_valid && !(head_split && !walk_lf_next_valid))))
      || (frame_in_records && !of_lf_record_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 0;
    end else if (lf_tt_frame_done || pending_q == 0 || !link_ready || items_short) begin
      stall_q <= 0;
    end else begin
      stall_q <= stall_q + 1;
    end
  end

  done_within_bound: assert property (
    @(posedge clk) disable iff (!rst_n)
    stall_q < (pending_of_any ? PROGRESS_BOUND_OF : PROGRESS_BOUND)
  );

  // COVER POINTS
  // Frame on the link before a reset, kept through it. The flag is set in the first
  // cycle out of reset, so the random start state gives no hit.
  logic cover_awake;
  logic cover_frame_kept;

  initial cover_awake = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      cover_awake <= 1'b1;
      cover_frame_kept <= link_valid || !link_first_q;
    end
  end

  // The members that every covergroup is given are never used
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup link_cover_cg @(posedge clk);
    stall_inside_frame: coverpoint link_valid && !link_ready && !link_last && !link_first_q
        iff (rst_n) {
      bins hit = {1'b1};
    }
    stall_at_last_word: coverpoint link_valid && !link_ready && link_last iff (rst_n) {
      bins hit = {1'b1};
    }
    frame_with_selftest_alarm: coverpoint link_valid && link_ready && link_first_q
        && cfg_lf_selftest_alarm iff (rst_n) {
      bins hit = {1'b1};
    }
    reset_in_frame: coverpoint cover_frame_kept iff (!rst_n && cover_awake) {bins hit = {1'b1};}
    records_only_frame: coverpoint chunk_push && chunk_trailer && frame_records_only
        && (frame_shipped_count != '0) iff (rst_n) {
      bins hit = {1'b1};
    }
    of_frame_without_channels: coverpoint chunk_push && chunk_trailer && frame_of
        && (frame_shipped_count == '0) iff (rst_n) {
      bins hit = {1'b1};
    }
  endgroup

  link_cover_cg link_cover = new();
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind dky_link_framer dky_link_framer_checker #(
  .NUM_CHANNELS (NUM_CHANNELS)
) u_checker (
  .*,
  .frame_in_payload    (frame_state_q == FRAME_PAYLOAD),
  .frame_event_id      (frame_desc_q.event_id),
  .frame_in_records    (frame_state_q == FRAME_RECORDS),
  .frame_of            (frame_desc_q.of_enable),
  .frame_records_only  (frame_desc_q.of_records_only),
  .frame_shipped_count (frame_desc_q.shipped_count),
  .frame_window_m1     (frame_desc_q.window_m1),
  .flag_formed         (flag_formed_q),
  .flag_offset         (flag_offset_q),
  .head_item_valid     (item_head_first.valid),
  .second_item_valid   (item_second.valid),
  .packer_trailer_held (u_packer.trailer_in_acc_q),
  .packer_crc_pending  (u_packer.crc_pending_q),
  .packer_main_last    (u_packer.main_valid_q && u_packer.main_last_q),
  .packer_skid_last    (u_packer.skid_valid_q && u_packer.skid_last_q)
);
