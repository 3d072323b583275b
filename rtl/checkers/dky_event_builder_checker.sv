// Assertions for dky_event_builder.
// verilator lint_off UNUSEDSIGNAL
module dky_event_builder_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 128,
  parameter int LATENCY_DEPTH = 512,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic [PHASE_W-1:0]                   pl_eb_phase,
  input accept_entry_t                        tt_eb_accept,
  input logic                                 tt_eb_accept_valid,
  input logic                                 eb_tt_accept_pop,
  input lb_read_req_t                         eb_lb_read,
  input lb_read_rsp_t [NUM_LANES-1:0]         lb_eb_read,
  input logic [NUM_LANES-1:0][DR_COUNT_W-1:0] dr_eb_free,
  input logic [NUM_LANES-1:0][DR_ADDR_W-1:0]  dr_eb_wr_base,
  input logic                                 dr_eb_desc_full,
  input dr_write_t [NUM_LANES-1:0]            eb_dr_write,
  input dr_commit_t [NUM_LANES-1:0]           eb_dr_commit,
  input descriptor_t                          eb_dr_desc,
  input logic                                 eb_dr_desc_push,
  input builder_events_t                      eb_cfg_events,
  input logic [NUM_LANES-1:0]                 lane_start,
  input logic                                 desc_capture,
  input logic                                 desc_valid_q,
  input logic                                 desc_push_q
);

  localparam int BUFFER_CROSSINGS = buffer_crossings(LATENCY_DEPTH);
  localparam int SEQ_W = 5;
  localparam int SEQ_DEPTH = 1 << SEQ_W;
  localparam int WINDOW_WORDS = LB_WORDS * (1 << WINDOW_W);

  function automatic logic [MAX_CHANNELS-1:0] physics_channels();
    logic [MAX_CHANNELS-1:0] channels;
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      channels[c] = c < NUM_CHANNELS;
    end
    return channels;
  endfunction

  localparam logic [MAX_CHANNELS-1:0] PHYSICS_CHANNELS = physics_channels();

  // EVENTS IN ACCEPT ORDER
  accept_entry_t          seq_entry_q [SEQ_DEPTH];
  logic [SEQ_W-1:0]       seq_pop_q;
  logic [SEQ_W-1:0]       seq_read_q;
  logic [SEQ_W-1:0]       seq_desc_q;
  logic [WINDOW_WORDS-1:0] read_seen_q;
  int unsigned            read_count_q;

  accept_entry_t          read_entry;
  accept_entry_t          desc_entry;
  int unsigned            read_size;
  int unsigned            read_off;
  int unsigned            read_start;
  int unsigned            read_xing;
  int unsigned            read_word;
  int unsigned            read_index;
  logic                   read_in_window;
  logic                   read_repeated;
  logic                   read_first_is_keep;
  logic                   read_has_event;
  logic                   read_event_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_pop_q <= '0;
    end else if (eb_tt_accept_pop) begin
      seq_entry_q[seq_pop_q] <= tt_eb_accept;
      seq_pop_q <= seq_pop_q + 1'b1;
    end
  end

  // READ WINDOW
  assign read_entry = seq_entry_q[seq_read_q];
  assign read_has_event = (seq_read_q != seq_pop_q);
  assign read_size = int'(read_entry.window_m1) + 1;
  assign read_off = (int'(read_entry.offset_mag) < read_size) ? int'(read_entry.offset_mag) : read_size - 1;
  assign read_start = (int'(read_entry.xing_addr) + BUFFER_CROSSINGS - read_off) % BUFFER_CROSSINGS;
  assign read_xing = int'(eb_lb_read.addr) / LB_WORDS;
  assign read_word = int'(eb_lb_read.addr) % LB_WORDS;
  assign read_index = (read_xing + BUFFER_CROSSINGS - read_start) % BUFFER_CROSSINGS;
  assign read_in_window = (read_xing < BUFFER_CROSSINGS) && (read_index < read_size);
  assign read_repeated = read_in_window && read_seen_q[read_index*LB_WORDS+read_word];
  assign read_first_is_keep = (read_count_q != 0) ||
                              ((read_index == read_off) && (read_word == LB_WORDS - 1));
  assign read_event_done = eb_lb_read.valid && (read_count_q + 1 == LB_WORDS * read_size);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_read_q   <= '0;
      read_seen_q  <= '0;
      read_count_q <= 0;
    end else if (read_event_done) begin
      seq_read_q   <= seq_read_q + 1'b1;
      read_seen_q  <= '0;
      read_count_q <= 0;
    end else if (eb_lb_read.valid && read_in_window) begin
      read_seen_q[read_index*LB_WORDS+read_word] <= 1'b1;
      read_count_q <= read_count_q + 1;
    end
  end

  read_only_in_read_phases: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_lb_read.valid |-> !(pl_eb_phase inside {PHASE_W'(LB_WRITE_PHASE_0), PHASE_W'(LB_WRITE_PHASE_1),
                                               PHASE_W'(LB_WRITE_PHASE_2)})
  );

  read_belongs_to_event: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_lb_read.valid |-> read_has_event && read_in_window
  );

  read_once_per_event: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_lb_read.valid |-> !read_repeated
  );

  read_keep_word_first: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_lb_read.valid |-> read_first_is_keep
  );

  read_answer_in_time: assert property (
    @(posedge clk) disable iff (!rst_n)
    lb_eb_read[0].valid == $past(eb_lb_read.valid, LB_READ_LATENCY)
  );

  // ACCEPT QUEUE
  pop_only_when_valid: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_tt_accept_pop |-> tt_eb_accept_valid
  );

  events_in_flight_bounded: assert property (
    @(posedge clk) disable iff (!rst_n)
    SEQ_W'(seq_pop_q - seq_desc_q) <= SEQ_W'(MAX_OUTSTANDING)
  );

  // DESCRIPTORS IN ACCEPT ORDER
  assign desc_entry = seq_entry_q[seq_desc_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_desc_q <= '0;
    end else if (eb_dr_desc_push) begin
      seq_desc_q <= seq_desc_q + 1'b1;
    end
  end

  desc_after_its_reads: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_dr_desc_push |-> (seq_desc_q != seq_read_q)
  );

  desc_of_popped_event: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_dr_desc_push |-> (seq_desc_q != seq_pop_q)
  );

  desc_in_accept_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_dr_desc_push |-> (eb_dr_desc.event_id == desc_entry.event_id) &&
                        (eb_dr_desc.bcid == desc_entry.bcid) &&
                        (eb_dr_desc.orbit == desc_entry.orbit) &&
                        (eb_dr_desc.window_m1 == desc_entry.window_m1) &&
                        (eb_dr_desc.keep_all == desc_entry.keep_all) &&
                        (eb_dr_desc.dropped_before == desc_entry.dropped_before) &&
                        (eb_dr_desc.of_enable == desc_entry.of_enable) &&
                        (eb_dr_desc.of_records_only == desc_entry.of_records_only)
  );

  desc_offset_within_window: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_dr_desc_push |-> eb_dr_desc.offset_mag == ((desc_entry.offset_mag > desc_entry.window_m1)
                                                  ? desc_entry.window_m1 : desc_entry.offset_mag)
  );

  desc_never_full: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_dr_desc_push |-> !dr_eb_desc_full
  );

  desc_count_matches_bitmap: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_dr_desc_push |-> (int'(eb_dr_desc.shipped_count) == $countones(eb_dr_desc.shipped))
  );

  desc_flags_on_shipped: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_dr_desc_push |-> ((eb_dr_desc.chan_saturated | eb_dr_desc.chan_pileup) & ~eb_dr_desc.shipped) == '0
  );

  desc_physics_only: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_dr_desc_push |-> (eb_dr_desc.shipped & ~PHYSICS_CHANNELS) == '0
  );

  truncated_with_push: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_cfg_events.truncated |-> eb_dr_desc_push && eb_dr_desc.truncated
  );

  // The descriptor is pushed from the captured fields, so no capture comes
  // between a capture and its push
  capture_holds_to_push: assert property (
    @(posedge clk) disable iff (!rst_n)
    desc_valid_q || desc_push_q |-> !desc_capture
  );

  // PER LANE
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic                  committed_q;
    logic [DR_COUNT_W-1:0] start_free_q;
    logic [DR_ADDR_W-1:0]  start_base_q;
    logic [DR_COUNT_W-1:0] written_q;
    logic [DR_ADDR_W-1:0]  write_offset;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        committed_q <= 1'b0;
      end else if (eb_dr_desc_push) begin
        committed_q <= 1'b0;
      end else if (eb_dr_commit[l].valid) begin
        committed_q <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_free_q <= '0;
        start_base_q <= '0;
        written_q    <= '0;
      end else if (lane_start[l]) begin
        start_free_q <= dr_eb_free[l];
        start_base_q <= dr_eb_wr_base[l];
        written_q    <= '0;
      end else if (eb_dr_write[l].valid) begin
        written_q <= written_q + 1'b1;
      end
    end

    assign write_offset = eb_dr_write[l].addr - start_base_q;

    one_commit_per_event: assert property (
      @(posedge clk) disable iff (!rst_n)
      eb_dr_commit[l].valid |-> !committed_q
    );

    every_lane_committed: assert property (
      @(posedge clk) disable iff (!rst_n)
      eb_dr_desc_push |-> committed_q
    );

    write_in_free_space: assert property (
      @(posedge clk) disable iff (!rst_n)
      eb_dr_write[l].valid |-> (DR_COUNT_W'(write_offset) < start_free_q) && (written_q < start_free_q)
    );

    commit_counts_writes: assert property (
      @(posedge clk) disable iff (!rst_n)
      eb_dr_commit[l].valid |-> (eb_dr_commit[l].items == written_q) && !eb_dr_write[l].valid
    );

    answers_in_lock_step: assert property (
      @(posedge clk) disable iff (!rst_n)
      lb_eb_read[l].valid == lb_eb_read[0].valid
    );
  end : g_lane

  // COVER POINTS
  logic [NUM_LANES-1:0] cover_start_full;
  logic                 cover_full_q;  // a lane started this event with its memory full

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      cover_start_full[lane] = lane_start[lane] && dr_eb_free[lane] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_full_q <= 1'b0;
    end else if (eb_dr_desc_push) begin
      cover_full_q <= 1'b0;
    end else if (cover_start_full != '0) begin
      cover_full_q <= 1'b1;
    end
  end

  // The members that every covergroup is given are never used
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup builder_cover_cg @(posedge clk);
    truncated_with_lane_full: coverpoint eb_cfg_events.truncated && cover_full_q iff (rst_n) {
      bins hit = {1'b1};
    }
    event_truncated: coverpoint eb_cfg_events.truncated iff (rst_n) {bins hit = {1'b1};}
    event_partial: coverpoint eb_dr_desc.partial iff (rst_n && eb_dr_desc_push) {
      bins hit = {1'b1};
    }
    event_keep_all: coverpoint eb_dr_desc.keep_all iff (rst_n && eb_dr_desc_push) {
      bins hit = {1'b1};
    }
    event_without_channels: coverpoint eb_dr_desc.shipped_count == '0 iff (rst_n && eb_dr_desc_push) {
      bins hit = {1'b1};
    }
  endgroup

  builder_cover_cg builder_cover = new();
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
// verilator lint_on UNUSEDSIGNAL

bind dky_event_builder dky_event_builder_checker #(
  .NUM_CHANNELS  (NUM_CHANNELS),
  .LATENCY_DEPTH (LATENCY_DEPTH)
) u_checker (.*);
