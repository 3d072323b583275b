// Formal harness for frame order and frame done of the link framer.
module dky_link_framer_formal
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 32,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input logic                          clk,
  input logic                          rst_n,
  input descriptor_t                   dr_lf_desc,
  input logic                          dr_lf_desc_valid,
  input dr_item_t [NUM_LANES-1:0][1:0] dr_lf_item,
  input logic                          cfg_lf_selftest_alarm,
  input logic                          link_ready,
  input logic [OF_RECORD_W-1:0]        of_lf_record,
  input logic                          of_lf_record_valid,
  input logic                          track_pick
);

  localparam int PENDING_W = 3;
  localparam logic [PENDING_W-1:0] PENDING_LIMIT = PENDING_W'(3);

  logic                      lf_dr_desc_pop;
  logic [NUM_LANES-1:0][1:0] lf_dr_pop_count;
  logic [LINK_W-1:0]         link_data;
  logic                      link_valid;
  logic                      link_last;
  logic                      lf_tt_frame_done;
  logic                      lf_tt_frame_of;
  logic                      lf_of_active;
  logic                      lf_of_frame_start;
  of_item_t [1:0]            lf_of_item;
  logic                      lf_of_record_pop;

  dky_link_framer #(
    .NUM_CHANNELS (NUM_CHANNELS)
  ) u_lf (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .test_mode             (1'b0),
    .dr_lf_desc            (dr_lf_desc),
    .dr_lf_desc_valid      (dr_lf_desc_valid),
    .lf_dr_desc_pop        (lf_dr_desc_pop),
    .dr_lf_item            (dr_lf_item),
    .lf_dr_pop_count       (lf_dr_pop_count),
    .cfg_lf_selftest_alarm (cfg_lf_selftest_alarm),
    .link_data             (link_data),
    .link_valid            (link_valid),
    .link_last             (link_last),
    .link_ready            (link_ready),
    .lf_tt_frame_done      (lf_tt_frame_done),
    .lf_tt_frame_of        (lf_tt_frame_of),
    .lf_of_active          (lf_of_active),
    .lf_of_frame_start     (lf_of_frame_start),
    .lf_of_item            (lf_of_item),
    .of_lf_record          (of_lf_record),
    .of_lf_record_valid    (of_lf_record_valid),
    .lf_of_record_pop      (lf_of_record_pop)
  );

  // ENVIRONMENT
  // The solver starts from any state, so the first cycle must be in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  reset_first: assume property (@(posedge clk) started_q || !rst_n);

  // FRAME ACCOUNTING
  // Every popped descriptor is in the sequencer, has its trailer in the
  // accumulator, its CRC pending, or its CRC word in the output buffer
  logic                 frame_busy;
  logic                 trailer_push;
  logic [PENDING_W-1:0] pending_q;  // popped, frame not yet done
  logic [PENDING_W-1:0] pending_held;

  assign frame_busy = !u_lf.frame_idle;
  assign trailer_push = u_lf.chunk_push && u_lf.chunk_trailer;
  assign pending_held = PENDING_W'(frame_busy)
      + PENDING_W'(u_lf.u_packer.trailer_in_acc_q)
      + PENDING_W'(u_lf.u_packer.crc_pending_q)
      + PENDING_W'(u_lf.u_packer.main_valid_q && u_lf.u_packer.main_last_q)
      + PENDING_W'(u_lf.u_packer.skid_valid_q && u_lf.u_packer.skid_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PENDING_W'(lf_dr_desc_pop) - PENDING_W'(lf_tt_frame_done);
    end
  end

  desc_pop_only_valid: assert property (
    @(posedge clk) !rst_n || ((!lf_dr_desc_pop || dr_lf_desc_valid)
        && lf_dr_desc_pop == u_lf.frame_load)
  );

  done_only_for_popped: assert property (
    @(posedge clk) !rst_n || !lf_tt_frame_done || pending_q != '0
  );

  done_is_last_taken: assert property (
    @(posedge clk) !rst_n || lf_tt_frame_done == (link_valid && link_ready && link_last)
  );

  frames_accounted: assert property (
    @(posedge clk) !rst_n || (pending_q == pending_held && pending_q <= PENDING_LIMIT)
  );

  // TRACKED DESCRIPTOR
  // One popped descriptor, picked by a free input, is followed to its frame
  // done. It stays in the sequencer, with its event ID in the frame copy,
  // until its trailer is pushed, and its done is the one that finds no
  // earlier frame left, so done number n ends the frame of pop number n.
  logic                  tracking_q;
  logic                  tracked_busy_q;  // still in the sequencer
  logic [EVENT_ID_W-1:0] tracked_id_q;
  logic                  tracked_of_q;
  logic [PENDING_W-1:0]  earlier_q;  // earlier frames not yet done
  logic                  track_start;
  logic                  tracked_done;

  assign track_start = lf_dr_desc_pop && track_pick && !tracking_q;
  assign tracked_done = tracking_q && lf_tt_frame_done && earlier_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      tracked_busy_q <= 1'b0;
      tracked_id_q <= '0;
      tracked_of_q <= 1'b0;
      earlier_q <= '0;
    end else if (track_start) begin
      tracking_q <= 1'b1;
      tracked_busy_q <= 1'b1;
      tracked_id_q <= dr_lf_desc.event_id;
      tracked_of_q <= dr_lf_desc.of_enable;
      earlier_q <= pending_q - PENDING_W'(lf_tt_frame_done);
    end else begin
      if (tracked_done) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && lf_tt_frame_done) begin
        earlier_q <= earlier_q - 1'b1;
      end
      if (trailer_push) begin
        tracked_busy_q <= 1'b0;
      end
    end
  end

  tracked_frame_in_order: assert property (
    @(posedge clk) !rst_n
        || ((!tracked_busy_q
             || (tracking_q && frame_busy && !u_lf.frame_load
                 && u_lf.frame_desc_q.event_id == tracked_id_q
                 && earlier_q == pending_q - 1'b1))
            && (!tracking_q || tracked_busy_q
                || earlier_q == pending_q - 1'b1 - PENDING_W'(frame_busy))
            && (!tracked_done || !tracked_busy_q))
  );

  // The OF bit at the done is that of the tracked descriptor, although the sequencer may
  // hold the next one by then
  tracked_done_with_its_of: assert property (
    @(posedge clk) !rst_n || !tracked_done || lf_tt_frame_of == tracked_of_q
  );

  // FLAG BUFFER
  // Every block is closed up before the flag section starts, so the section never waits
  flags_formed_in_section: assert property (
    @(posedge clk) !rst_n || !u_lf.frame_in_flags || u_lf.flag_formed_q
  );

  // FRAME CLOCK GATE
  // The gate is held open here. In a cycle with its enable low no flop behind
  // it loads: the data flops have their enables low, and the control flops
  // are compared with the next cycle.
  logic closed_q;
  logic closed_data_held;
  logic [2*MAX_CHANNELS-1:0] control;  // room for the walker mask at 128 channels
  logic [2*MAX_CHANNELS-1:0] closed_control_q;

  assign control = (2 * MAX_CHANNELS)'({
    u_lf.frame_state_q,
    u_lf.section_word_q,
    u_lf.frame_has_channels_q,
    u_lf.frame_uncorrectable_q,
    u_lf.frame_corrected_q,
    u_lf.head_remaining_q,
    u_lf.pick_block_q,
    u_lf.pick_done_q,
    u_lf.pick_valid_q,
    u_lf.pick_last_q,
    u_lf.closed_valid_q,
    u_lf.closed_last_q,
    u_lf.flag_offset_q,
    u_lf.flag_formed_q,
    u_lf.flag_last_word_q,
    u_lf.link_first_q,
    u_lf.selftest_at_h0_q,
    u_lf.records_left_q,
    u_lf.tail_of_q,
    u_lf.u_walker.remaining_q,
    u_lf.u_walker.group_any_q,
    u_lf.u_walker.queue_read_q,
    u_lf.u_walker.queue_write_q,
    u_lf.u_walker.queue_count_q,
    u_lf.u_packer.fill_q,
    u_lf.u_packer.trailer_in_acc_q,
    u_lf.u_packer.crc_pending_q,
    u_lf.u_packer.main_valid_q,
    u_lf.u_packer.main_last_q,
    u_lf.u_packer.skid_valid_q,
    u_lf.u_packer.skid_last_q
  });

  assign closed_data_held = !u_lf.frame_load && !u_lf.chunk_push && !u_lf.u_packer.emit
      && !link_valid && !u_lf.u_walker.walk_push && u_lf.lf_walk_pop == '0
      && u_lf.pick_done_q && !u_lf.pick_valid_q && !u_lf.closed_valid_q && !u_lf.take_first;

  always_ff @(posedge clk) begin
    closed_q <= rst_n && !u_lf.frame_clock_enable;
    closed_control_q <= control;
  end

  gate_open_on_change: assert property (
    @(posedge clk) !rst_n || u_lf.frame_clock_enable || closed_data_held
  );

  control_holds_while_closed: assert property (
    @(posedge clk) !rst_n || !closed_q || control == closed_control_q
  );

endmodule
