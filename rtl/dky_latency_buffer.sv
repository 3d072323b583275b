// Per-lane SECDED latency buffer memories and fill counts.
module dky_latency_buffer
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 128,
  parameter int LATENCY_DEPTH = 512,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             test_mode,
  input  logic [PHASE_W-1:0]               pl_lb_phase,
  input  logic                             pl_lb_start,
  input  logic                             pl_lb_realign,
  input  xing_info_t                       tt_lb_xing,
  input  lb_write_t [NUM_LANES-1:0]        lane_lb_write,
  input  lb_read_req_t                     eb_lb_read,
  input  logic                             eb_lb_next_valid,
  input  logic [LB_ADDR_W-1:0]             eb_lb_next_addr,
  output lb_read_rsp_t [NUM_LANES-1:0]     lb_eb_read,
  output logic [NUM_LANES-1:0][FILL_W-1:0] lb_tt_fill,
  output logic [NUM_LANES-1:0]             lb_tt_writing
);

  localparam int BUFFER_CROSSINGS = buffer_crossings(LATENCY_DEPTH);
  localparam int LB_DEPTH = 1 << LB_ADDR_W;
  localparam int WRITE_DELAY = D_KEEP;  // crossing t is written in P(t+6)

  localparam logic [LB_XING_W-1:0] XING_BACK = LB_XING_W'(WRITE_DELAY);
  localparam logic [LB_XING_W-1:0] XING_WRAP = LB_XING_W'(BUFFER_CROSSINGS - WRITE_DELAY);
  localparam logic [FILL_W-1:0] FILL_MAX = FILL_W'(BUFFER_CROSSINGS);
  localparam int CUT_W = 3;
  localparam logic [CUT_W-1:0] CUT_CROSSINGS = CUT_W'(D_KEEP);  // n - 5 to n after a cut P(n)

  logic                                    present_phase;
  logic                                    write_phase_next;
  logic                                    write_phase_q;
  logic                                    word_last_phase;
  logic [LB_XING_W-1:0]                    write_xing;
  logic [LB_XING_W-1:0]                    write_xing_p0_q;
  logic [LB_ADDR_W-1:0]                    write_addr_first;
  logic [LB_ADDR_W-1:0]                    write_addr_next;
  logic [LB_ADDR_W-1:0]                    write_addr_q;
  logic                                    addr_load;
  logic [LB_ADDR_W-1:0]                    addr_next;
  logic                                    read_accept;
  logic                                    read_p1_q;
  logic                                    read_p2_q;
  logic [NUM_LANES-1:0]                    write_pending_q;
  logic [NUM_LANES-1:0]                    ram_write;
  logic [NUM_LANES-1:0]                    ram_enable;
  logic [NUM_LANES-1:0][LB_ADDR_W-1:0]     ram_addr;
  logic [NUM_LANES-1:0][LB_DATA_W-1:0]     write_data_q;
  logic [NUM_LANES-1:0][LB_CODE_W-1:0]     write_code;
  logic [NUM_LANES-1:0][LB_CODE_W-1:0]     read_code;
  logic [NUM_LANES-1:0][LB_DATA_W-1:0]     read_data;
  logic [NUM_LANES-1:0]                    read_corrected;
  logic [NUM_LANES-1:0]                    read_uncorrectable;
  logic [NUM_LANES-1:0][LB_DATA_W-1:0]     read_data_q;
  logic [NUM_LANES-1:0]                    read_corrected_q;
  logic [NUM_LANES-1:0]                    read_uncorrectable_q;
  logic [NUM_LANES-1:0][FILL_W-1:0]        fill_q;
  logic [NUM_LANES-1:0]                    writing_q;
  logic [CUT_W-1:0]                        cut_left_q;

  // PHASES
  assign present_phase = (pl_lb_phase == PHASE_W'(LB_WRITE_PHASE_0 - 1)) ||
    (pl_lb_phase == PHASE_W'(LB_WRITE_PHASE_1 - 1)) ||
    (pl_lb_phase == PHASE_W'(LB_WRITE_PHASE_2 - 1));
  assign word_last_phase = pl_lb_phase == PHASE_W'(LB_WRITE_PHASE_2);

  // The write phase is decoded a cycle ahead because it steers the address of
  // every memory. A realigning capture restarts the phase at 0.
  assign write_phase_next = present_phase && !pl_lb_realign;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_phase_q <= 1'b0;
    end else begin
      write_phase_q <= write_phase_next;
    end
  end

  // CLOCK GATES
  // Write capture, write address and encoder inputs run only in the cycles of a crossing
  // that writes, and the read response only around a read. Leaving RUN keeps the write
  // side running until the outstanding count is zero, because back_end_active holds
  // until then. A stale pending bit opens the gate once more to clear itself.
  logic write_clk;
  logic write_clock_enable;
  logic read_clk;
  logic read_clock_enable;

  assign write_clock_enable = (tt_lb_xing.back_end_active || |write_pending_q)
                           && (pl_lb_start || present_phase || write_phase_q);
  assign read_clock_enable = read_accept || read_p1_q || read_p2_q;

  dky_clock_gate u_write_gate (
    .clk       (clk),
    .cg_enable (write_clock_enable),
    .test_mode (test_mode),
    .gated_clk (write_clk)
  );

  dky_clock_gate u_read_gate (
    .clk       (clk),
    .cg_enable (read_clock_enable),
    .test_mode (test_mode),
    .gated_clk (read_clk)
  );

  // WRITE ADDRESS
  // Crossing address minus six, modulo the buffer, in phase 0
  always_comb begin
    if (tt_lb_xing.xing_addr >= XING_BACK) begin
      write_xing = tt_lb_xing.xing_addr - XING_BACK;
    end else begin
      write_xing = tt_lb_xing.xing_addr + XING_WRAP;
    end
  end

  always_ff @(posedge write_clk or negedge rst_n) begin
    if (!rst_n) begin
      write_xing_p0_q <= '0;
    end else if (pl_lb_start) begin
      write_xing_p0_q <= write_xing;
    end
  end

  // Three words a crossing, then one word per write phase
  assign write_addr_first = {write_xing_p0_q, 1'b0} + LB_ADDR_W'(write_xing_p0_q);

  always_ff @(posedge write_clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else if (pl_lb_phase == PHASE_W'(LB_WRITE_PHASE_0 - 1)) begin
      write_addr_q <= write_addr_first;
    end else if (write_phase_q && !word_last_phase) begin
      write_addr_q <= write_addr_q + 1'b1;
    end
  end

  // Address of the word that the next cycle writes, seen in its presentation cycle
  assign write_addr_next = (pl_lb_phase == PHASE_W'(LB_WRITE_PHASE_0 - 1)) ? write_addr_first
                                                                           : write_addr_q;

  // WRITE CAPTURE
  always_ff @(posedge write_clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        write_pending_q[l] <= present_phase && lane_lb_write[l].valid &&
          tt_lb_xing.back_end_active;
      end
    end
  end

  always_ff @(posedge write_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (present_phase && lane_lb_write[l].valid && tt_lb_xing.back_end_active) begin
        write_data_q[l] <= lane_lb_write[l].data;
      end
    end
  end

  // MEMORY ADDRESS
  // One shared address net cannot drive every macro within its slew limit, so
  // each lane memory takes its own copy, loaded a cycle ahead with the address
  // of the write or of the builder's waiting read. The macros see the same
  // address at the same edge as from one shared register.
  logic addr_clk;

  assign addr_load = (write_phase_next && tt_lb_xing.back_end_active) || eb_lb_next_valid;
  assign addr_next = write_phase_next ? write_addr_next : eb_lb_next_addr;

  dky_clock_gate u_addr_gate (
    .clk       (clk),
    .cg_enable (addr_load),
    .test_mode (test_mode),
    .gated_clk (addr_clk)
  );

  // MEMORY ACCESS
  // The memories are enabled only for a write or an accepted read of a covered
  // lane, which keeps them idle while the back end is off and never reads a lane
  // that has not written the window.
  assign read_accept = eb_lb_read.valid && !write_phase_q;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    // Kept, so that synthesis does not merge the copies back into one register
    (* keep *) logic [LB_ADDR_W-1:0] ram_addr_q;

    always_ff @(posedge addr_clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_addr_q <= '0;
      end else if (addr_load) begin
        ram_addr_q <= addr_next;
      end
    end

    assign ram_addr[l] = ram_addr_q;
    assign ram_write[l] = write_phase_q && write_pending_q[l];
    assign ram_enable[l] = ram_write[l] || (read_accept && eb_lb_read.lanes[l]);

    dky_secded72_enc u_encoder (
      .enc_data (write_data_q[l]),
      .enc_code (write_code[l])
    );

    // The macros draw their clock power on every edge, enabled or not
    logic memory_clk;

    dky_clock_gate u_memory_gate (
      .clk       (clk),
      .cg_enable (ram_enable[l]),
      .test_mode (test_mode),
      .gated_clk (memory_clk)
    );

    dky_sram_sp #(
      .DEPTH (LB_DEPTH),
      .WIDTH (LB_CODE_W)
    ) u_memory (
      .clk       (memory_clk),
      .ram_ce    (ram_enable[l]),
      .ram_we    (ram_write[l]),
      .ram_addr  (ram_addr[l]),
      .ram_wdata (write_code[l]),
      .ram_rdata (read_code[l])
    );

    dky_secded72_dec u_decoder (
      .dec_code          (read_code[l]),
      .dec_data          (read_data[l]),
      .dec_corrected     (read_corrected[l]),
      .dec_uncorrectable (read_uncorrectable[l])
    );
  end

  // READ RESPONSE
  always_ff @(posedge read_clk or negedge rst_n) begin
    if (!rst_n) begin
      read_p1_q <= 1'b0;
      read_p2_q <= 1'b0;
      read_corrected_q <= '0;
      read_uncorrectable_q <= '0;
    end else begin
      read_p1_q <= read_accept;
      read_p2_q <= read_p1_q;
      if (read_p1_q) begin
        read_corrected_q <= read_corrected;
        read_uncorrectable_q <= read_uncorrectable;
      end
    end
  end

  always_ff @(posedge read_clk) begin
    if (read_p1_q) begin
      read_data_q <= read_data;
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lb_eb_read[l].valid = read_p2_q;
      lb_eb_read[l].data = read_data_q[l];
      lb_eb_read[l].corrected = read_corrected_q[l];
      lb_eb_read[l].uncorrectable = read_uncorrectable_q[l];
    end
  end

  // FILL COUNTS
  // Slots p to 10 of the crossing whose period a realignment cuts never reach
  // the history, so their records are stale. The count therefore restarts only
  // after that crossing is written, and no window that reaches it is covered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_left_q <= '0;
    end else if (pl_lb_realign) begin
      cut_left_q <= CUT_CROSSINGS;
    end else if (word_last_phase && cut_left_q != '0) begin
      cut_left_q <= cut_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
      writing_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (pl_lb_realign) begin
          fill_q[l] <= '0;
        end else if (word_last_phase) begin
          if (!ram_write[l] || cut_left_q != '0) begin
            fill_q[l] <= '0;
          end else if (fill_q[l] != FILL_MAX) begin
            fill_q[l] <= fill_q[l] + 1'b1;
          end
        end
        // A realignment cuts the word-2 write of the cut period, which falls at phase 10
        if (pl_lb_realign) begin
          writing_q[l] <= 1'b0;
        end else if (word_last_phase) begin
          writing_q[l] <= ram_write[l];
        end
      end
    end
  end

  assign lb_tt_fill = fill_q;
  assign lb_tt_writing = writing_q;

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = &{
    1'b0,
    tt_lb_xing,
    lane_lb_write,
    eb_lb_read.addr
  };

endmodule
