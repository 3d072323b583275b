// Per-lane item memories with prefetch, and the descriptor queue toward the link framer.
module dky_derandomizer
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                                 test_mode,
  input  dr_write_t [NUM_LANES-1:0]            eb_dr_write,
  input  dr_commit_t [NUM_LANES-1:0]           eb_dr_commit,
  input  descriptor_t                          eb_dr_desc,
  input  logic                                 eb_dr_desc_push,
  output logic [NUM_LANES-1:0][DR_COUNT_W-1:0] dr_eb_free,
  output logic [NUM_LANES-1:0][DR_ADDR_W-1:0]  dr_eb_wr_base,
  output logic                                 dr_eb_desc_full,
  output descriptor_t                          dr_lf_desc,
  output logic                                 dr_lf_desc_valid,
  input  logic                                 lf_dr_desc_pop,
  output dr_item_t [NUM_LANES-1:0][1:0]        dr_lf_item,
  input  logic [NUM_LANES-1:0][1:0]            lf_dr_pop_count,
  input  logic                                 cfg_dr_high_water_clear,
  output logic [DR_COUNT_W-1:0]                dr_cfg_high_water,
  output logic [4:0]                           dr_cfg_corrected,
  output logic [4:0]                           dr_cfg_uncorrectable
);

  localparam int PREFETCH_DEPTH = 8;
  localparam int PREFETCH_PTR_W = $clog2(PREFETCH_DEPTH);
  localparam int PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int ECC_COUNT_W = 5;
  localparam int TREE_LEAVES = 2 ** $clog2(NUM_LANES);
  localparam logic [DR_COUNT_W-1:0] WRAP_BIT = DR_COUNT_W'(DR_DEPTH);

  typedef struct packed {
    logic [SAMPLE_W-1:0] data;
    logic                uncorrectable;
    logic                corrected;
  } prefetch_entry_t;

  // PER-LANE STATE
  logic [NUM_LANES-1:0][DR_COUNT_W-1:0]       commit_pointer_q;
  logic [NUM_LANES-1:0][DR_COUNT_W-1:0]       fetch_pointer_q;
  logic [NUM_LANES-1:0]                       fetch_issue;
  logic [NUM_LANES-1:0]                       fetch_pending_q;
  logic [NUM_LANES-1:0][PREFETCH_COUNT_W-1:0] prefetch_count_q;
  logic [NUM_LANES-1:0]                       item_corrected;
  logic [NUM_LANES-1:0]                       item_uncorrectable;
  logic [NUM_LANES-1:0]                       item_corrected_q;
  logic [NUM_LANES-1:0]                       item_uncorrectable_q;
  logic [NUM_LANES-1:0][DR_COUNT_W-1:0]       occupancy_q;
  logic [NUM_LANES-1:0]                       commit_pending_q;
  logic [NUM_LANES-1:0]                       lane_clock_enable;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane

    logic [DR_CODE_W-1:0]      ram_wdata;
    logic [DR_CODE_W-1:0]      ram_rdata;
    logic                      ram_ce;
    logic [DR_ADDR_W-1:0]      ram_addr;
    logic [SAMPLE_W-1:0]       decoded_data;
    logic [DR_COUNT_W-1:0]     committed_items;
    logic [PREFETCH_COUNT_W:0] prefetch_claimed;
    prefetch_entry_t           prefetch_entry_q [PREFETCH_DEPTH];
    logic [PREFETCH_PTR_W-1:0] prefetch_second;
    logic [1:0]                pop_count;
    logic                      lane_clk;
    logic [DR_COUNT_W-1:0]       lane_commit_pointer_q;
    logic [DR_COUNT_W-1:0]       lane_fetch_pointer_q;
    logic                        lane_fetch_pending_q;
    logic                        lane_commit_pending_q;
    logic [PREFETCH_COUNT_W-1:0] lane_prefetch_count_q;
    logic [PREFETCH_PTR_W-1:0]   lane_prefetch_read_q;
    logic [PREFETCH_PTR_W-1:0]   lane_prefetch_write_q;
    logic [DR_COUNT_W-1:0]       lane_occupancy_q;

    // Each lane's registers sit on its own clock, and the module arrays are views of them
    assign commit_pointer_q[lane] = lane_commit_pointer_q;
    assign fetch_pointer_q[lane] = lane_fetch_pointer_q;
    assign fetch_pending_q[lane] = lane_fetch_pending_q;
    assign commit_pending_q[lane] = lane_commit_pending_q;
    assign prefetch_count_q[lane] = lane_prefetch_count_q;
    assign occupancy_q[lane] = lane_occupancy_q;

    // LANE CLOCK
    // A lane is clocked only while the builder writes or commits, a fetch is
    // issued or lands, the framer pops, or the occupancy follows a moved pointer.
    // It also runs in reset, so that the bound checkers of the memory see the reset.
    assign lane_clock_enable[lane] = eb_dr_write[lane].valid
                                  || eb_dr_commit[lane].valid
                                  || lane_commit_pending_q
                                  || fetch_issue[lane]
                                  || lane_fetch_pending_q
                                  || (pop_count != 2'd0)
                                  || !rst_n;

    dky_clock_gate u_lane_gate (
      .clk       (clk),
      .cg_enable (lane_clock_enable[lane]),
      .test_mode (test_mode),
      .gated_clk (lane_clk)
    );

    // COMMIT AND FREE SPACE
    always_ff @(posedge lane_clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_commit_pointer_q <= '0;
      end else if (eb_dr_commit[lane].valid) begin
        lane_commit_pointer_q <= lane_commit_pointer_q + eb_dr_commit[lane].items;
      end
    end

    assign dr_eb_wr_base[lane] = lane_commit_pointer_q[DR_ADDR_W-1:0];

    // Flipping the wrap bit adds one memory size, so free space is a single subtraction
    assign dr_eb_free[lane] = (lane_fetch_pointer_q ^ WRAP_BIT) - lane_commit_pointer_q;

    assign committed_items = lane_commit_pointer_q - lane_fetch_pointer_q;

    always_ff @(posedge lane_clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_commit_pending_q <= 1'b0;
      end else begin
        lane_commit_pending_q <= eb_dr_commit[lane].valid;
      end
    end

    // Committed items change only in the cycle after a commit or a fetch
    always_ff @(posedge lane_clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_occupancy_q <= '0;
      end else if (lane_commit_pending_q || lane_fetch_pending_q) begin
        lane_occupancy_q <= committed_items;
      end
    end

    // PREFETCH READ
    // A fetch is issued only when the prefetch queue can take it, counting the one in flight
    assign prefetch_claimed = (PREFETCH_COUNT_W + 1)'(lane_prefetch_count_q)
                            + (PREFETCH_COUNT_W + 1)'(lane_fetch_pending_q);

    assign fetch_issue[lane] = !eb_dr_write[lane].valid
                             && (committed_items != '0)
                             && (prefetch_claimed < (PREFETCH_COUNT_W + 1)'(PREFETCH_DEPTH));

    always_ff @(posedge lane_clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_fetch_pointer_q <= '0;
      end else if (fetch_issue[lane]) begin
        lane_fetch_pointer_q <= lane_fetch_pointer_q + 1'b1;
      end
    end

    always_ff @(posedge lane_clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_fetch_pending_q <= 1'b0;
      end else begin
        lane_fetch_pending_q <= fetch_issue[lane];
      end
    end

    // ITEM MEMORY
    dky_secded20_enc u_encoder (
      .enc_data (eb_dr_write[lane].data),
      .enc_code (ram_wdata)
    );

    assign ram_ce = eb_dr_write[lane].valid || fetch_issue[lane];
    assign ram_addr = eb_dr_write[lane].valid ? eb_dr_write[lane].addr
                                              : lane_fetch_pointer_q[DR_ADDR_W-1:0];

    dky_sram_sp #(
      .DEPTH (DR_DEPTH),
      .WIDTH (DR_CODE_W)
    ) u_item_ram (
      .clk       (lane_clk),
      .ram_ce    (ram_ce),
      .ram_we    (eb_dr_write[lane].valid),
      .ram_addr  (ram_addr),
      .ram_wdata (ram_wdata),
      .ram_rdata (ram_rdata)
    );

    dky_secded20_dec u_decoder (
      .dec_code          (ram_rdata),
      .dec_data          (decoded_data),
      .dec_corrected     (item_corrected[lane]),
      .dec_uncorrectable (item_uncorrectable[lane])
    );

    // PREFETCH QUEUE
    always_ff @(posedge lane_clk) begin
      if (lane_fetch_pending_q) begin
        prefetch_entry_q[lane_prefetch_write_q] <= '{
          data: decoded_data,
          uncorrectable: item_uncorrectable[lane],
          corrected: item_corrected[lane]
        };
      end
    end

    assign pop_count = lf_dr_pop_count[lane];

    always_ff @(posedge lane_clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_prefetch_write_q <= '0;
      end else if (lane_fetch_pending_q) begin
        lane_prefetch_write_q <= lane_prefetch_write_q + 1'b1;
      end
    end

    always_ff @(posedge lane_clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_prefetch_read_q <= '0;
      end else if (pop_count != 2'd0) begin
        lane_prefetch_read_q <= lane_prefetch_read_q + PREFETCH_PTR_W'(pop_count);
      end
    end

    always_ff @(posedge lane_clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_prefetch_count_q <= '0;
      end else if (lane_fetch_pending_q || (pop_count != 2'd0)) begin
        lane_prefetch_count_q <= lane_prefetch_count_q
                                + PREFETCH_COUNT_W'(lane_fetch_pending_q)
                                - PREFETCH_COUNT_W'(pop_count);
      end
    end

    // OLDEST TWO ITEMS
    assign prefetch_second = lane_prefetch_read_q + 1'b1;

    always_comb begin
      dr_lf_item[lane] = '0;
      if (lane_prefetch_count_q != '0) begin
        dr_lf_item[lane][0].valid = 1'b1;
        dr_lf_item[lane][0].data = prefetch_entry_q[lane_prefetch_read_q].data;
        dr_lf_item[lane][0].uncorrectable = prefetch_entry_q[lane_prefetch_read_q].uncorrectable;
        dr_lf_item[lane][0].corrected = prefetch_entry_q[lane_prefetch_read_q].corrected;
      end
      if (lane_prefetch_count_q > PREFETCH_COUNT_W'(1)) begin
        dr_lf_item[lane][1].valid = 1'b1;
        dr_lf_item[lane][1].data = prefetch_entry_q[prefetch_second].data;
        dr_lf_item[lane][1].uncorrectable = prefetch_entry_q[prefetch_second].uncorrectable;
        dr_lf_item[lane][1].corrected = prefetch_entry_q[prefetch_second].corrected;
      end
    end

  end

  // STATUS CLOCK
  // The maximum tree settles within its depth after the last occupancy change,
  // and the ECC counts return to zero two cycles after the last fetch. A clear
  // of the mark keeps the clock running for the tree's depth, so that the mark
  // takes up the occupancy that is held at the clear.
  localparam int TREE_DEPTH = $clog2(TREE_LEAVES);

  logic [TREE_DEPTH:0] tree_busy_q;
  logic                status_clock_enable;
  logic                status_clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_busy_q <= '0;
    end else begin
      tree_busy_q <= {tree_busy_q[TREE_DEPTH-1:0],
                      |(commit_pending_q | fetch_pending_q) || cfg_dr_high_water_clear};
    end
  end

  assign status_clock_enable = (|tree_busy_q)
                            || cfg_dr_high_water_clear
                            || (|fetch_pending_q)
                            || (|item_corrected_q)
                            || (|item_uncorrectable_q)
                            || (dr_cfg_corrected != '0)
                            || (dr_cfg_uncorrectable != '0);

  dky_clock_gate u_status_gate (
    .clk       (clk),
    .cg_enable (status_clock_enable),
    .test_mode (test_mode),
    .gated_clk (status_clk)
  );

  // ECC COUNTS
  // Every item is counted once, as it comes out of the memory
  always_ff @(posedge status_clk or negedge rst_n) begin
    if (!rst_n) begin
      item_corrected_q <= '0;
      item_uncorrectable_q <= '0;
    end else begin
      item_corrected_q <= item_corrected & fetch_pending_q;
      item_uncorrectable_q <= item_uncorrectable & fetch_pending_q;
    end
  end

  always_ff @(posedge status_clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_cfg_corrected <= '0;
      dr_cfg_uncorrectable <= '0;
    end else begin
      dr_cfg_corrected <= ECC_COUNT_W'($countones(item_corrected_q));
      dr_cfg_uncorrectable <= ECC_COUNT_W'($countones(item_uncorrectable_q));
    end
  end

  // HIGH-WATER MARK
  // Occupancy is committed items not yet fetched, reduced by a registered maximum tree
  // Node 1 is the root and node n has children 2n and 2n+1; the leaves are the lanes
  logic [DR_COUNT_W-1:0] tree_node_q [1:TREE_LEAVES-1];
  logic [DR_COUNT_W-1:0] high_water_q;

  for (genvar node = 1; node < TREE_LEAVES; node++) begin : g_max_node
    logic [1:0][DR_COUNT_W-1:0] child;

    for (genvar side = 0; side < 2; side++) begin : g_child
      localparam int CHILD = 2 * node + side;
      if (CHILD < TREE_LEAVES) begin : g_inner
        assign child[side] = tree_node_q[CHILD];
      end else if (CHILD - TREE_LEAVES < NUM_LANES) begin : g_leaf
        assign child[side] = occupancy_q[CHILD-TREE_LEAVES];
      end else begin : g_empty
        assign child[side] = '0;
      end
    end

    always_ff @(posedge status_clk or negedge rst_n) begin
      if (!rst_n) begin
        tree_node_q[node] <= '0;
      end else begin
        tree_node_q[node] <= (child[0] > child[1]) ? child[0] : child[1];
      end
    end
  end

  always_ff @(posedge status_clk or negedge rst_n) begin
    if (!rst_n) begin
      high_water_q <= '0;
    end else if (cfg_dr_high_water_clear) begin
      high_water_q <= '0;
    end else if (tree_node_q[1] > high_water_q) begin
      high_water_q <= tree_node_q[1];
    end
  end

  assign dr_cfg_high_water = high_water_q;

  // DESCRIPTOR QUEUE
  // Two flop FIFOs, pushed and popped together, so that neither array passes
  // the flop-array size limit. The per-channel flags go in the second.
  localparam int DESC_CHAN_W = 2 * MAX_CHANNELS;
  localparam int DESC_MAIN_W = $bits(descriptor_t) - DESC_CHAN_W;

  logic [DESC_MAIN_W-1:0]          desc_main_push;
  logic [DESC_MAIN_W-1:0]          desc_main_head;
  logic [DESC_CHAN_W-1:0]          desc_chan_push;
  logic [DESC_CHAN_W-1:0]          desc_chan_head;
  logic                            desc_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the checker only
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_count;
  // The second FIFO holds the same count as the first
  logic                            desc_chan_empty;
  logic                            desc_chan_full;
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_chan_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Saturation and pile-up bits are the last fields of the descriptor
  assign desc_main_push = eb_dr_desc[$bits(descriptor_t)-1:DESC_CHAN_W];
  assign desc_chan_push = {eb_dr_desc.chan_saturated, eb_dr_desc.chan_pileup};
  assign dr_lf_desc = {desc_main_head, desc_chan_head};

  // Both queues change only on a push or a pop, and their checkers see the reset
  logic desc_clock_enable;
  logic desc_clk;

  assign desc_clock_enable = eb_dr_desc_push || lf_dr_desc_pop || !rst_n;

  dky_clock_gate u_desc_gate (
    .clk       (clk),
    .cg_enable (desc_clock_enable),
    .test_mode (test_mode),
    .gated_clk (desc_clk)
  );

  dky_fifo #(
    .WIDTH (DESC_MAIN_W),
    .DEPTH (DESC_DEPTH)
  ) u_desc_fifo (
    .clk            (desc_clk),
    .rst_n          (rst_n),
    .fifo_push      (eb_dr_desc_push),
    .fifo_push_data (desc_main_push),
    .fifo_pop       (lf_dr_desc_pop),
    .fifo_head      (desc_main_head),
    .fifo_empty     (desc_empty),
    .fifo_full      (dr_eb_desc_full),
    .fifo_count     (desc_count)
  );

  dky_fifo #(
    .WIDTH (DESC_CHAN_W),
    .DEPTH (DESC_DEPTH)
  ) u_desc_chan_fifo (
    .clk            (desc_clk),
    .rst_n          (rst_n),
    .fifo_push      (eb_dr_desc_push),
    .fifo_push_data (desc_chan_push),
    .fifo_pop       (lf_dr_desc_pop),
    .fifo_head      (desc_chan_head),
    .fifo_empty     (desc_chan_empty),
    .fifo_full      (desc_chan_full),
    .fifo_count     (desc_chan_count)
  );

  assign dr_lf_desc_valid = !desc_empty;

endmodule
