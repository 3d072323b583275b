// Assertions for dky_link_framer.
module dky_link_framer_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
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
  input logic                          packer_skid_last
);

  localparam int MAX_FRAMES = 4;
  localparam int PENDING_LIMIT = 3;
  localparam int FLAG_GROUPS = (NUM_CHANNELS + 15) / 16;
  // Eight samples a channel at two a cycle, the header, bitmap and flag words, and the tail
  localparam int PROGRESS_BOUND = 4 * NUM_CHANNELS + bitmap_words(NUM_CHANNELS) + FLAG_GROUPS
                                 + 32;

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

  // DESCRIPTORS AND ITEMS
  desc_pop_only_valid: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_dr_desc_pop |-> dr_lf_desc_valid
  );

  load_pops_descriptor: assert property (
    @(posedge clk) disable iff (!rst_n)
    frame_load == lf_dr_desc_pop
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
      end else if (lf_tt_frame_done && (entry < MAX_FRAMES - 1)) begin
        pending_id_q[entry] <= pending_id_q[entry+1];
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

  // PROGRESS
  // A frame done comes within PROGRESS_BOUND cycles in which a popped frame is not
  // done, link_ready is high and the payload has the items it reads
  logic items_short;
  int   stall_q;

  assign items_short = frame_in_payload && walk_lf_head_valid
      && (!head_item_valid || (!second_item_valid && !(head_split && !walk_lf_next_valid)));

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
    stall_q < PROGRESS_BOUND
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
  .head_item_valid     (item_head_first.valid),
  .second_item_valid   (item_second.valid),
  .packer_trailer_held (u_packer.trailer_in_acc_q),
  .packer_crc_pending  (u_packer.crc_pending_q),
  .packer_main_last    (u_packer.main_valid_q && u_packer.main_last_q),
  .packer_skid_last    (u_packer.skid_valid_q && u_packer.skid_last_q)
);
