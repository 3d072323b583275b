// Assertions for dky_latency_buffer.
module dky_latency_buffer_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 128,
  parameter int LATENCY_DEPTH = 512,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic [PHASE_W-1:0]                   pl_lb_phase,
  input logic                                 pl_lb_start,
  input logic                                 pl_lb_realign,
  input xing_info_t                           tt_lb_xing,
  input lb_write_t [NUM_LANES-1:0]            lane_lb_write,
  input lb_read_req_t                         eb_lb_read,
  input lb_read_rsp_t [NUM_LANES-1:0]         lb_eb_read,
  input logic [NUM_LANES-1:0][FILL_W-1:0]     lb_tt_fill,
  input logic [NUM_LANES-1:0]                 lb_tt_writing,
  input logic                                 write_phase_q,
  input logic [NUM_LANES-1:0]                 ram_write,
  input logic [NUM_LANES-1:0]                 ram_enable,
  input logic [NUM_LANES-1:0][LB_ADDR_W-1:0]  ram_addr,
  input logic [NUM_LANES-1:0][LB_DATA_W-1:0]  write_data_q,
  input logic                                 test_mode,
  input logic                                 write_clock_enable,
  input logic                                 read_clock_enable,
  input logic [NUM_LANES-1:0]                 write_pending_q,
  input logic [LB_ADDR_W-1:0]                 write_addr_q,
  input logic                                 read_p1_q,
  input logic                                 read_p2_q,
  input logic [2:0]                           cut_left_q
);

  localparam int BUFFER_CROSSINGS = buffer_crossings(LATENCY_DEPTH);
  localparam int LB_DEPTH = 1 << LB_ADDR_W;
  localparam int WRITE_DELAY = D_KEEP;

  function automatic logic is_write_phase(input logic [PHASE_W-1:0] phase);
    return phase == PHASE_W'(LB_WRITE_PHASE_0) || phase == PHASE_W'(LB_WRITE_PHASE_1) ||
      phase == PHASE_W'(LB_WRITE_PHASE_2);
  endfunction

  // MEMORY ADDRESS
  // Every lane copy holds the address of one shared register: the write word in
  // a write phase, else the builder's request
  logic [LB_ADDR_W-1:0] access_addr;

  assign access_addr = write_phase_q ? write_addr_q : eb_lb_read.addr;

  // WRITE PRESENTATION
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    lane_address_as_shared: assert property (
      @(posedge clk) disable iff (!rst_n)
      ram_enable[l] |-> ram_addr[l] == access_addr
    );

    write_word_on_its_phase: assert property (
      @(posedge clk) disable iff (!rst_n)
      lane_lb_write[l].valid |->
      (pl_lb_phase == PHASE_W'(LB_WRITE_PHASE_0 - 1) && lane_lb_write[l].word == 2'd0) ||
      (pl_lb_phase == PHASE_W'(LB_WRITE_PHASE_1 - 1) && lane_lb_write[l].word == 2'd1) ||
      (pl_lb_phase == PHASE_W'(LB_WRITE_PHASE_2 - 1) && lane_lb_write[l].word == 2'd2)
    );

    read_returns_after_latency: assert property (
      @(posedge clk) disable iff (!rst_n)
      lb_eb_read[l].valid == $past(eb_lb_read.valid, LB_READ_LATENCY)
    );

    fill_within_buffer: assert property (
      @(posedge clk) disable iff (!rst_n)
      int'(lb_tt_fill[l]) <= BUFFER_CROSSINGS
    );

    fill_cleared_on_realign: assert property (
      @(posedge clk) disable iff (!rst_n)
      pl_lb_realign |=> lb_tt_fill[l] == '0
    );

    writing_cleared_on_realign: assert property (
      @(posedge clk) disable iff (!rst_n)
      pl_lb_realign |=> !lb_tt_writing[l]
    );

    // The count restarts after the cut crossing, six word-2 writes after the strobe
    fill_held_after_realign: assert property (
      @(posedge clk) disable iff (!rst_n)
      cut_left_q != '0 |=> lb_tt_fill[l] == '0
    );
  end

  // SKIPPED CROSSINGS
  // Bit k holds the skip of crossing n - k after the start of P(n), whose words are
  // those of crossing n - 6. No lane writes a skipped crossing, so the counts restart.
  logic [WRITE_DELAY:0] skip_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_seen_q <= '0;
    end else if (pl_lb_start) begin
      skip_seen_q <= {skip_seen_q[WRITE_DELAY-1:0], tt_lb_xing.skip};
    end
  end

  skipped_crossing_not_written: assert property (
    @(posedge clk) disable iff (!rst_n)
    skip_seen_q[WRITE_DELAY] |-> ram_write == '0
  );

  fill_restarts_after_skip: assert property (
    @(posedge clk) disable iff (!rst_n)
    skip_seen_q[WRITE_DELAY] && pl_lb_phase == PHASE_W'(LB_WRITE_PHASE_2) |=> lb_tt_fill == '0
  );

  cut_count_loaded_on_realign: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_lb_realign |=> cut_left_q == 3'(D_KEEP)
  );

  // PHASE SEPARATION
  read_off_write_phases: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_lb_read.valid |-> !is_write_phase(pl_lb_phase)
  );

  memory_written_on_write_phases: assert property (
    @(posedge clk) disable iff (!rst_n)
    |ram_write |-> is_write_phase(pl_lb_phase)
  );

  write_phase_decoded: assert property (
    @(posedge clk) disable iff (!rst_n)
    write_phase_q == is_write_phase(pl_lb_phase)
  );

  // CLOCK GATES
  write_gated_state_holds: assert property (
    @(posedge clk) disable iff (!rst_n)
    !write_clock_enable && !test_mode |=> $stable({write_data_q, write_pending_q, write_addr_q})
  );

  read_gated_state_holds: assert property (
    @(posedge clk) disable iff (!rst_n)
    !read_clock_enable && !test_mode |=> $stable({read_p1_q, read_p2_q, lb_eb_read})
  );

  // A closed write gate never hides a write of the memory
  no_write_behind_closed_gate: assert property (
    @(posedge clk) disable iff (!rst_n)
    |ram_write |-> write_clock_enable
  );

  // WRITE RECORDS
  // Each word address remembers the crossing last written to it in any lane,
  // and each lane its own data, to check the age and contents of every read.
  int                   xing_q;
  int                   written_xing_q [LB_DEPTH];
  logic [LB_DEPTH-1:0]  written_q;
  logic [LB_DATA_W-1:0] lane_data_q [NUM_LANES][LB_DEPTH];
  logic [LB_DEPTH-1:0]  lane_written_q [NUM_LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_q <= 0;
      written_q <= '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_written_q[l] <= '0;
      end
    end else begin
      if (pl_lb_start) begin
        xing_q <= xing_q + 1;
      end
      if (|ram_write) begin
        written_q[access_addr] <= 1'b1;
        written_xing_q[access_addr] <= xing_q - WRITE_DELAY;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (ram_write[l]) begin
          lane_written_q[l][ram_addr[l]] <= 1'b1;
          lane_data_q[l][ram_addr[l]] <= write_data_q[l];
        end
      end
    end
  end

  // READ TARGETS
  logic read_written;
  int   read_age;

  always_comb begin
    read_written = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (eb_lb_read.lanes[l] && !lane_written_q[l][eb_lb_read.addr]) begin
        read_written = 1'b0;
      end
    end
  end
  assign read_age = xing_q - written_xing_q[eb_lb_read.addr];

  read_after_write: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_lb_read.valid |-> read_written
  );

  // A request that selects no lane, as for an event that no lane covers, reads no memory
  read_within_buffer: assert property (
    @(posedge clk) disable iff (!rst_n)
    (eb_lb_read.valid && (|eb_lb_read.lanes) && read_written && written_q[eb_lb_read.addr])
      |-> read_age >= WRITE_DELAY &&
      read_age <= BUFFER_CROSSINGS
  );

  // READ DATA
  logic [NUM_LANES-1:0]                 expect_known_p1_q;
  logic [NUM_LANES-1:0]                 expect_known_p2_q;
  logic [NUM_LANES-1:0][LB_DATA_W-1:0]  expect_data_p1_q;
  logic [NUM_LANES-1:0][LB_DATA_W-1:0]  expect_data_p2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_known_p1_q <= '0;
      expect_known_p2_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        expect_known_p1_q[l] <= eb_lb_read.valid && eb_lb_read.lanes[l] &&
                                lane_written_q[l][eb_lb_read.addr];
        expect_data_p1_q[l] <= lane_data_q[l][eb_lb_read.addr];
      end
      expect_known_p2_q <= expect_known_p1_q;
      expect_data_p2_q <= expect_data_p1_q;
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_data
    read_data_as_written: assert property (
      @(posedge clk) disable iff (!rst_n)
      (lb_eb_read[l].valid && expect_known_p2_q[l] && !lb_eb_read[l].uncorrectable)
      |-> lb_eb_read[l].data == expect_data_p2_q[l]
    );
  end

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = &{1'b0, lane_lb_write, lb_eb_read, tt_lb_xing};

endmodule

bind dky_latency_buffer dky_latency_buffer_checker #(
  .NUM_CHANNELS  (NUM_CHANNELS),
  .LATENCY_DEPTH (LATENCY_DEPTH)
) u_checker (.*);
