// Event builder: reads each triggered window from the latency buffer and fills the derandomizers.
module dky_event_builder
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 128,
  parameter int LATENCY_DEPTH = 512,
  parameter int EVENT_DEPTH   = 4,  // events between accept pop and descriptor
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                                 test_mode,
  input  logic [PHASE_W-1:0]                   pl_eb_phase,
  input  accept_entry_t                        tt_eb_accept,
  input  logic                                 tt_eb_accept_valid,
  output logic                                 eb_tt_accept_pop,
  output lb_read_req_t                         eb_lb_read,
  output logic                                 eb_lb_next_valid,
  output logic [LB_ADDR_W-1:0]                 eb_lb_next_addr,
  input  lb_read_rsp_t [NUM_LANES-1:0]         lb_eb_read,
  input  logic [NUM_LANES-1:0][DR_COUNT_W-1:0] dr_eb_free,
  input  logic [NUM_LANES-1:0][DR_ADDR_W-1:0]  dr_eb_wr_base,
  input  logic                                 dr_eb_desc_full,
  output dr_write_t [NUM_LANES-1:0]            eb_dr_write,
  output dr_commit_t [NUM_LANES-1:0]           eb_dr_commit,
  output descriptor_t                          eb_dr_desc,
  output logic                                 eb_dr_desc_push,
  output builder_events_t                      eb_cfg_events
);

  // CONSTANTS
  localparam int BUFFER_CROSSINGS = buffer_crossings(LATENCY_DEPTH);
  localparam logic [LB_ADDR_W-1:0] XING_COUNT = LB_ADDR_W'(BUFFER_CROSSINGS);
  localparam logic [LB_ADDR_W-1:0] BUFFER_WORDS = LB_ADDR_W'(LB_WORDS * BUFFER_CROSSINGS);
  localparam int RANK_W = 4;
  localparam int STAGE_DEPTH = 4;  // buffer words held per lane
  localparam int STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int GROUP_LANES = 4;
  localparam int NUM_GROUPS = (NUM_LANES + GROUP_LANES - 1) / GROUP_LANES;
  localparam int GROUP_SUM_W = 6;

  function automatic logic read_phase(input logic [PHASE_W-1:0] phase);
    return !(phase == PHASE_W'(LB_WRITE_PHASE_0) ||
             phase == PHASE_W'(LB_WRITE_PHASE_1) ||
             phase == PHASE_W'(LB_WRITE_PHASE_2));
  endfunction

  // TYPES
  typedef struct packed {
    accept_entry_t        entry;
    logic [OFFSET_W-1:0]  off;  // clamped to W - 1
  } event_info_t;

  typedef struct packed {
    logic                first;  // word 2 of t0, read ahead of the window
    logic                last;
    logic [WINDOW_W-1:0] xing;  // crossing index in the window
    logic [1:0]          word;
  } read_tag_t;

  typedef struct packed {
    logic      valid;
    read_tag_t tag;
  } read_pipe_t;

  typedef enum logic [1:0] {
    PREP_EMPTY,
    PREP_DIFF,
    PREP_WRAP,
    PREP_READY
  } prep_state_e;

  // EVENT QUEUE
  event_info_t                  event_push_info;
  event_info_t                  event_head;
  logic                         event_push;
  logic                         event_pop;
  logic                         event_empty;
  logic                         event_full;
  logic [EVENT_COUNT_W-1:0]     event_count;

  // WINDOW PREPARATION
  prep_state_e                  prep_state_q;
  logic [LB_XING_W-1:0]         prep_t0_q;
  logic [OFFSET_W-1:0]          prep_off_q;
  logic [WINDOW_W-1:0]          prep_wm1_q;
  logic [LB_ADDR_W:0]           prep_start_diff_q;  // t0 - off with borrow
  logic [LB_ADDR_W-1:0]         prep_keep_x3_q;
  logic [LB_ADDR_W-1:0]         prep_start_q;
  logic [LB_ADDR_W-1:0]         prep_keep_addr_q;
  logic                         prep_take;

  // READ ISSUE
  logic                         issue_active_q;
  logic [MAX_LANES-1:0]         prep_covered_q;
  logic [MAX_LANES-1:0]         issue_covered_q;
  logic [MAX_LANES-1:0]         req_lanes_q;
  logic                         issue_first_q;
  logic [WINDOW_W-1:0]          issue_xing_q;
  logic [1:0]                   issue_word_q;
  logic [LB_ADDR_W-1:0]         issue_row_q;
  logic [LB_ADDR_W-1:0]         issue_keep_addr_q;
  logic [OFFSET_W-1:0]          issue_off_q;
  logic [WINDOW_W-1:0]          issue_wm1_q;
  logic                         issue_load_event;
  logic                         issue_next_row;
  logic                         issue_last;
  logic                         req_valid_q;
  logic                         req_valid_next;
  logic [LB_ADDR_W-1:0]         req_addr_q;
  logic [LB_ADDR_W-1:0]         req_addr_next;
  read_tag_t                    req_tag_q;
  logic                         req_load;
  logic                         read_fire;
  logic                         read_credit_ok;
  read_pipe_t                   read_d1_q;
  read_pipe_t                   read_d2_q;
  logic [1:0]                   read_in_flight;

  // LANES
  logic [NUM_LANES-1:0][STAGE_COUNT_W-1:0]        stage_count;
  logic [NUM_LANES-1:0]                           stage_room;
  logic [NUM_LANES-1:0]                           lane_start;
  logic [NUM_LANES-1:0]                           lane_done;
  logic [NUM_LANES-1:0]                           lane_busy;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0]       lane_shipped;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0]       lane_saturated;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0]       lane_pileup;
  logic [NUM_LANES-1:0][RANK_W-1:0]               lane_count;
  logic [NUM_LANES-1:0]                           lane_truncated;
  logic [NUM_LANES-1:0]                           lane_corrected;
  logic [NUM_LANES-1:0]                           lane_uncorrectable;
  logic [NUM_LANES-1:0]                           lane_ecc_corrected;
  logic [NUM_LANES-1:0]                           lane_ecc_uncorrectable;

  // DESCRIPTOR
  logic                                           desc_capture;
  logic                                           desc_valid_q;
  event_info_t                                    desc_info_q;
  logic [MAX_CHANNELS-1:0]                        desc_shipped_q;
  logic [MAX_CHANNELS-1:0]                        desc_saturated_q;
  logic [MAX_CHANNELS-1:0]                        desc_pileup_q;
  logic                                           desc_truncated_q;
  logic                                           desc_corrected_q;
  logic                                           desc_uncorrectable_q;
  logic [NUM_GROUPS-1:0][GROUP_SUM_W-1:0]         desc_group_count_q;
  logic [NUM_GROUPS-1:0][GROUP_SUM_W-1:0]         group_count;
  logic [MAX_CHANNELS-1:0]                        channel_shipped;
  logic [MAX_CHANNELS-1:0]                        channel_saturated;
  logic [MAX_CHANNELS-1:0]                        channel_pileup;
  logic [7:0]                                     shipped_total;
  logic [7:0]                                     desc_shipped_total_q;
  logic                                           desc_partial_q;
  descriptor_t                                    desc_out;
  logic                                           desc_push_q;
  logic [NUM_LANES-1:0]                           ecc_corrected_q;
  logic [NUM_LANES-1:0]                           ecc_uncorrectable_q;
  builder_events_t                                events_q;

  // CLOCK GATE
  logic clk_builder;
  logic builder_busy;

  // Descriptor room is checked by assertion only
  logic unused_inputs;
  assign unused_inputs = ^{dr_eb_desc_full, event_count};

  // The clock runs from an accept until the last output pulse has cleared, and
  // in reset, so that no history sampled on this clock spans a reset
  always_comb begin
    builder_busy = !rst_n || tt_eb_accept_valid || !event_empty || (prep_state_q != PREP_EMPTY) || issue_active_q ||
                   req_valid_q || read_d1_q.valid || read_d2_q.valid || (|lane_busy) || desc_valid_q ||
                   desc_push_q || (|ecc_corrected_q) || (|ecc_uncorrectable_q) || (events_q != '0);
  end

  dky_clock_gate u_clock_gate (
    .clk       (clk),
    .cg_enable (builder_busy),
    .test_mode (test_mode),
    .gated_clk (clk_builder)
  );

  // EVENT QUEUE
  assign prep_take = (prep_state_q == PREP_EMPTY) && tt_eb_accept_valid && !event_full;
  assign eb_tt_accept_pop = prep_take;

  assign event_push = prep_take;
  assign event_push_info.entry = tt_eb_accept;
  assign event_push_info.off = (tt_eb_accept.offset_mag > tt_eb_accept.window_m1) ?
                               tt_eb_accept.window_m1 : tt_eb_accept.offset_mag;

  dky_fifo #(
    .WIDTH ($bits(event_info_t)),
    .DEPTH (EVENT_DEPTH)
  ) u_event_fifo (
    .clk            (clk_builder),
    .rst_n          (rst_n),
    .fifo_push      (event_push),
    .fifo_push_data (event_push_info),
    .fifo_pop       (event_pop),
    .fifo_head      (event_head),
    .fifo_empty     (event_empty),
    .fifo_full      (event_full),
    .fifo_count     (event_count)
  );

  // WINDOW PREPARATION
  always_ff @(posedge clk_builder or negedge rst_n) begin
    if (!rst_n) begin
      prep_state_q <= PREP_EMPTY;
    end else begin
      unique case (prep_state_q)
        PREP_EMPTY: if (prep_take) prep_state_q <= PREP_DIFF;
        PREP_DIFF:  prep_state_q <= PREP_WRAP;
        PREP_WRAP:  prep_state_q <= PREP_READY;
        PREP_READY: if (issue_load_event) prep_state_q <= PREP_EMPTY;
        default:    prep_state_q <= PREP_EMPTY;
      endcase
    end
  end

  // Entry fields
  always_ff @(posedge clk_builder) begin
    if (prep_take) begin
      prep_t0_q  <= tt_eb_accept.xing_addr;
      prep_off_q <= event_push_info.off;
      prep_wm1_q <= tt_eb_accept.window_m1;
      prep_covered_q <= tt_eb_accept.lane_covered;
    end
  end

  // Window start before wrap, t0 times three
  always_ff @(posedge clk_builder) begin
    if (prep_state_q == PREP_DIFF) begin
      prep_start_diff_q <= {2'b00, prep_t0_q} - {{(LB_ADDR_W + 1 - OFFSET_W){1'b0}}, prep_off_q};
      prep_keep_x3_q    <= {1'b0, prep_t0_q} + {prep_t0_q, 1'b0};
    end
  end

  // Word 0 of the window start, word 2 of t0
  always_ff @(posedge clk_builder) begin
    if (prep_state_q == PREP_WRAP) begin
      if (prep_start_diff_q[LB_ADDR_W]) begin
        prep_start_q <= prep_start_diff_q[LB_ADDR_W-1:0] + XING_COUNT;
      end else begin
        prep_start_q <= prep_start_diff_q[LB_ADDR_W-1:0];
      end
      prep_keep_addr_q <= prep_keep_x3_q + LB_ADDR_W'(2);
    end
  end

  // READ ISSUE
  assign issue_load_event = !issue_active_q && (prep_state_q == PREP_READY);
  assign req_load = !req_valid_q || read_fire;

  // Word 2 of t0 was read first, so the row of t0 stops after word 1
  assign issue_next_row = (issue_word_q == 2'd2) ||
                          ((issue_word_q == 2'd1) && (issue_xing_q == WINDOW_W'(issue_off_q)));
  assign issue_last = !issue_first_q && issue_next_row && (issue_xing_q == issue_wm1_q);

  always_ff @(posedge clk_builder or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_first_q  <= 1'b0;
      issue_xing_q   <= '0;
      issue_word_q   <= '0;
    end else if (issue_load_event) begin
      issue_active_q <= 1'b1;
      issue_first_q  <= 1'b1;
      issue_xing_q   <= '0;
      issue_word_q   <= '0;
    end else if (issue_active_q && req_load) begin
      if (issue_first_q) begin
        issue_first_q <= 1'b0;
      end else if (issue_last) begin
        issue_active_q <= 1'b0;
      end else if (issue_next_row) begin
        issue_xing_q <= issue_xing_q + 1'b1;
        issue_word_q <= '0;
      end else begin
        issue_word_q <= issue_word_q + 1'b1;
      end
    end
  end

  // Window row, wrapping at the end of the buffer
  always_ff @(posedge clk_builder) begin
    if (issue_load_event) begin
      issue_row_q       <= (prep_start_q << 1) + prep_start_q;
      issue_keep_addr_q <= prep_keep_addr_q;
      issue_off_q       <= prep_off_q;
      issue_wm1_q       <= prep_wm1_q;
      issue_covered_q   <= prep_covered_q;
    end else if (issue_active_q && req_load && !issue_first_q && issue_next_row) begin
      if (issue_row_q == BUFFER_WORDS - LB_ADDR_W'(LB_WORDS)) begin
        issue_row_q <= '0;
      end else begin
        issue_row_q <= issue_row_q + LB_ADDR_W'(LB_WORDS);
      end
    end
  end

  // Request register
  // Its next contents also go to the buffer, which registers the address next
  // to each lane memory for the cycle in which the request may fire.
  assign req_valid_next = req_load ? issue_active_q : req_valid_q;

  always_comb begin
    if (req_load && issue_active_q) begin
      req_addr_next = issue_first_q ? issue_keep_addr_q
                                    : issue_row_q + LB_ADDR_W'(issue_word_q);
    end else begin
      req_addr_next = req_addr_q;
    end
  end

  always_ff @(posedge clk_builder or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= issue_active_q;
    end
  end

  always_ff @(posedge clk_builder) begin
    if (req_load && issue_active_q) begin
      req_lanes_q <= issue_covered_q;
      req_addr_q  <= req_addr_next;
      if (issue_first_q) begin
        req_tag_q <= '{first: 1'b1, last: 1'b0, xing: WINDOW_W'(issue_off_q), word: 2'd2};
      end else begin
        req_tag_q <= '{first: 1'b0, last: issue_last, xing: issue_xing_q, word: issue_word_q};
      end
    end
  end

  // Reads go out only while every lane has room for the answer
  assign read_in_flight = 2'(read_d1_q.valid) + 2'(read_d2_q.valid);

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      stage_room[l] = (stage_count[l] + STAGE_COUNT_W'(read_in_flight)) < STAGE_COUNT_W'(STAGE_DEPTH);
    end
  end

  assign read_credit_ok = &stage_room;
  assign read_fire = req_valid_q && read_phase(pl_eb_phase) && read_credit_ok;

  assign eb_lb_read.valid = read_fire;
  assign eb_lb_read.lanes = req_lanes_q;
  assign eb_lb_read.addr = req_addr_q;
  assign eb_lb_next_valid = req_valid_next;
  assign eb_lb_next_addr = req_addr_next;

  // Tags follow the buffer read latency
  always_ff @(posedge clk_builder or negedge rst_n) begin
    if (!rst_n) begin
      read_d1_q <= '0;
      read_d2_q <= '0;
    end else begin
      read_d1_q <= '{valid: read_fire, tag: req_tag_q};
      read_d2_q <= read_d1_q;
    end
  end

  // LANES
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    dky_event_builder_lane #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .LANE         (l),
      .STAGE_DEPTH  (STAGE_DEPTH)
    ) u_lane (
      .clk                     (clk_builder),
      .rst_n                   (rst_n),
      .read_lane_valid         (read_d2_q.valid),
      .read_lane_first         (read_d2_q.tag.first),
      .read_lane_last          (read_d2_q.tag.last),
      .read_lane_xing          (read_d2_q.tag.xing),
      .read_lane_word          (read_d2_q.tag.word),
      .lb_lane_read            (lb_eb_read[l]),
      .lane_read_stage_count   (stage_count[l]),
      .event_lane_valid        (!event_empty),
      .event_lane_covered      (event_head.entry.lane_covered[l]),
      .event_lane_window_m1    (event_head.entry.window_m1),
      .dr_lane_free            (dr_eb_free[l]),
      .dr_lane_wr_base         (dr_eb_wr_base[l]),
      .lane_dr_write           (eb_dr_write[l]),
      .lane_dr_commit          (eb_dr_commit[l]),
      .desc_lane_capture       (desc_capture),
      .lane_desc_done          (lane_done[l]),
      .lane_desc_shipped       (lane_shipped[l]),
      .lane_desc_saturated     (lane_saturated[l]),
      .lane_desc_pileup        (lane_pileup[l]),
      .lane_desc_count         (lane_count[l]),
      .lane_desc_truncated     (lane_truncated[l]),
      .lane_desc_corrected     (lane_corrected[l]),
      .lane_desc_uncorrectable (lane_uncorrectable[l]),
      .lane_mon_corrected      (lane_ecc_corrected[l]),
      .lane_mon_uncorrectable  (lane_ecc_uncorrectable[l]),
      .lane_start              (lane_start[l]),
      .lane_busy               (lane_busy[l])
    );
  end : g_lane

  // DESCRIPTOR
  assign desc_capture = (&lane_done) && !event_empty;
  assign event_pop = desc_capture;

  // Channel c sits in lane c mod NUM_LANES, slot c / NUM_LANES
  always_comb begin
    channel_shipped   = '0;
    channel_saturated = '0;
    channel_pileup    = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int s = 0; s < SLOTS_PER_LANE; s++) begin
        if (s * NUM_LANES + l < NUM_CHANNELS) begin
          channel_shipped[s*NUM_LANES+l]   = lane_shipped[l][s];
          channel_saturated[s*NUM_LANES+l] = lane_saturated[l][s];
          channel_pileup[s*NUM_LANES+l]    = lane_pileup[l][s];
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_count[g] = '0;
      for (int l = g * GROUP_LANES; l < (g + 1) * GROUP_LANES && l < NUM_LANES; l++) begin
        group_count[g] = group_count[g] + GROUP_SUM_W'(lane_count[l]);
      end
    end
  end

  always_ff @(posedge clk_builder or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q <= 1'b0;
    end else begin
      desc_valid_q <= desc_capture;
    end
  end

  always_ff @(posedge clk_builder) begin
    if (desc_capture) begin
      desc_info_q          <= event_head;
      desc_shipped_q       <= channel_shipped;
      desc_saturated_q     <= channel_saturated;
      desc_pileup_q        <= channel_pileup;
      desc_truncated_q     <= |lane_truncated;
      desc_corrected_q     <= |lane_corrected;
      desc_uncorrectable_q <= |lane_uncorrectable;
      desc_group_count_q   <= group_count;
    end
  end

  always_comb begin
    shipped_total = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      shipped_total = shipped_total + 8'(desc_group_count_q[g]);
    end
  end

  always_ff @(posedge clk_builder or negedge rst_n) begin
    if (!rst_n) begin
      desc_push_q <= 1'b0;
    end else begin
      desc_push_q <= desc_valid_q;
    end
  end

  // The next capture comes only after every lane has planned, read and
  // committed the next event, so the captured fields still hold at the push.
  // Only the channel total and the partial flag take a cycle of their own.
  always_ff @(posedge clk_builder) begin
    if (desc_valid_q) begin
      desc_shipped_total_q <= shipped_total;
      desc_partial_q       <= |(desc_info_q.entry.lane_writing[NUM_LANES-1:0] &
                                ~desc_info_q.entry.lane_covered[NUM_LANES-1:0]);
    end
  end

  always_comb begin
    desc_out.event_id          = desc_info_q.entry.event_id;
    desc_out.bcid              = desc_info_q.entry.bcid;
    desc_out.orbit             = desc_info_q.entry.orbit;
    desc_out.window_m1         = desc_info_q.entry.window_m1;
    desc_out.offset_mag        = desc_info_q.off;
    desc_out.keep_all          = desc_info_q.entry.keep_all;
    desc_out.dropped_before    = desc_info_q.entry.dropped_before;
    desc_out.truncated         = desc_truncated_q;
    desc_out.partial           = desc_partial_q;
    desc_out.ecc_uncorrectable = desc_uncorrectable_q;
    desc_out.ecc_corrected     = desc_corrected_q;
    desc_out.of_enable         = desc_info_q.entry.of_enable;
    desc_out.of_records_only   = desc_info_q.entry.of_records_only;
    desc_out.shipped_count     = desc_shipped_total_q;
    desc_out.shipped           = desc_shipped_q;
    desc_out.chan_saturated    = desc_saturated_q;
    desc_out.chan_pileup       = desc_pileup_q;
  end

  assign eb_dr_desc = desc_out;
  assign eb_dr_desc_push = desc_push_q;

  // MONITOR EVENTS
  always_ff @(posedge clk_builder or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corrected_q     <= '0;
      ecc_uncorrectable_q <= '0;
      events_q            <= '0;
    end else begin
      ecc_corrected_q               <= lane_ecc_corrected;
      ecc_uncorrectable_q           <= lane_ecc_uncorrectable;
      events_q.lb_corrected         <= 5'($countones(ecc_corrected_q));
      events_q.lb_uncorrectable     <= 5'($countones(ecc_uncorrectable_q));
      events_q.truncated            <= desc_valid_q && desc_truncated_q;
    end
  end

  assign eb_cfg_events = events_q;

endmodule
