// Assertions for dky_derandomizer.
module dky_derandomizer_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  parameter int PREFETCH_DEPTH = 8,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS),
  localparam int PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1)
) (
  input logic                                       clk,
  input logic                                       rst_n,
  input logic                                       test_mode,
  input dr_write_t [NUM_LANES-1:0]                  eb_dr_write,
  input dr_commit_t [NUM_LANES-1:0]                 eb_dr_commit,
  input logic                                       eb_dr_desc_push,
  input logic [NUM_LANES-1:0][DR_COUNT_W-1:0]       dr_eb_free,
  input logic                                       dr_eb_desc_full,
  input logic                                       dr_lf_desc_valid,
  input logic                                       lf_dr_desc_pop,
  input dr_item_t [NUM_LANES-1:0][1:0]              dr_lf_item,
  input logic [NUM_LANES-1:0][1:0]                  lf_dr_pop_count,
  input logic                                       cfg_dr_high_water_clear,
  input logic [DR_COUNT_W-1:0]                      dr_cfg_high_water,
  input logic [4:0]                                 dr_cfg_corrected,
  input logic [4:0]                                 dr_cfg_uncorrectable,
  input logic [NUM_LANES-1:0][DR_COUNT_W-1:0]       commit_pointer_q,
  input logic [NUM_LANES-1:0][DR_COUNT_W-1:0]       fetch_pointer_q,
  input logic [NUM_LANES-1:0]                       fetch_issue,
  input logic [NUM_LANES-1:0]                       fetch_pending_q,
  input logic [NUM_LANES-1:0][PREFETCH_COUNT_W-1:0] prefetch_count_q,
  input logic [$clog2(DESC_DEPTH+1)-1:0]            desc_count,
  input logic [$clog2(DESC_DEPTH+1)-1:0]            desc_chan_count,
  input logic [NUM_LANES-1:0][DR_COUNT_W-1:0]       occupancy_q,
  input logic [NUM_LANES-1:0]                       lane_clock_enable,
  input logic                                       status_clock_enable,
  input logic                                       desc_clock_enable
);

  // CLOCK GATES
  // A closed gate leaves its state as it was
  status_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !status_clock_enable && !test_mode
      |=> $stable(dr_cfg_high_water) && $stable(dr_cfg_corrected) && $stable(dr_cfg_uncorrectable)
  );

  desc_still_while_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !desc_clock_enable && !test_mode |=> $stable(desc_count) && $stable(dr_lf_desc_valid)
  );

  desc_gate_open_for_traffic: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_dr_desc_push || lf_dr_desc_pop |-> desc_clock_enable
  );

  // DESCRIPTOR QUEUE
  desc_push_not_full: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_dr_desc_push |-> !dr_eb_desc_full
  );

  desc_pop_only_valid: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_dr_desc_pop |-> dr_lf_desc_valid
  );

  desc_count_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    int'(desc_count) <= DESC_DEPTH
  );

  desc_halves_in_step: assert property (
    @(posedge clk) disable iff (!rst_n)
    desc_chan_count == desc_count
  );

  // COUNTERS
  corrected_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    int'(dr_cfg_corrected) <= NUM_LANES && int'(dr_cfg_uncorrectable) <= NUM_LANES
  );

  high_water_only_rises: assert property (
    @(posedge clk) disable iff (!rst_n)
    $past(rst_n) && !$past(cfg_dr_high_water_clear)
      |-> dr_cfg_high_water >= $past(dr_cfg_high_water)
  );

  high_water_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    int'(dr_cfg_high_water) <= DR_DEPTH
  );

  // PER LANE
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [DR_COUNT_W-1:0] committed;
    logic [DR_ADDR_W-1:0]  write_distance;

    assign committed = commit_pointer_q[lane] - fetch_pointer_q[lane];
    assign write_distance = eb_dr_write[lane].addr - fetch_pointer_q[lane][DR_ADDR_W-1:0];

    occupancy_in_range: assert property (
      @(posedge clk) disable iff (!rst_n)
      int'(committed) <= DR_DEPTH
    );

    free_matches_occupancy: assert property (
      @(posedge clk) disable iff (!rst_n)
      int'(dr_eb_free[lane]) == DR_DEPTH - int'(committed)
    );

    commit_within_free: assert property (
      @(posedge clk) disable iff (!rst_n)
      eb_dr_commit[lane].valid |-> eb_dr_commit[lane].items <= dr_eb_free[lane]
    );

    write_misses_unfetched: assert property (
      @(posedge clk) disable iff (!rst_n)
      eb_dr_write[lane].valid |-> DR_COUNT_W'(write_distance) >= committed
    );

    fetch_only_committed: assert property (
      @(posedge clk) disable iff (!rst_n)
      fetch_issue[lane] |-> committed != '0 && !eb_dr_write[lane].valid
    );

    prefetch_no_overflow: assert property (
      @(posedge clk) disable iff (!rst_n)
      int'(prefetch_count_q[lane]) + int'(fetch_pending_q[lane]) - int'(lf_dr_pop_count[lane])
        <= PREFETCH_DEPTH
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

    items_in_order: assert property (
      @(posedge clk) disable iff (!rst_n)
      dr_lf_item[lane][1].valid |-> dr_lf_item[lane][0].valid
    );

    valid_matches_count: assert property (
      @(posedge clk) disable iff (!rst_n)
      dr_lf_item[lane][0].valid == (prefetch_count_q[lane] != '0)
    );

    items_known: assert property (
      @(posedge clk) disable iff (!rst_n)
      dr_lf_item[lane][1].valid |-> !$isunknown(dr_lf_item[lane])
    );

    lane_still_while_gated: assert property (
      @(posedge clk) disable iff (!rst_n)
      !lane_clock_enable[lane] && !test_mode
        |=> $stable(commit_pointer_q[lane]) && $stable(fetch_pointer_q[lane])
            && $stable(fetch_pending_q[lane]) && $stable(prefetch_count_q[lane])
            && $stable(occupancy_q[lane]) && $stable(dr_lf_item[lane])
    );

    lane_gate_open_for_traffic: assert property (
      @(posedge clk) disable iff (!rst_n)
      eb_dr_write[lane].valid || eb_dr_commit[lane].valid || lf_dr_pop_count[lane] != 2'd0
        |-> lane_clock_enable[lane]
    );

    // The occupancy register has caught up with the pointers whenever the lane is still
    occupancy_follows_pointers: assert property (
      @(posedge clk) disable iff (!rst_n)
      !lane_clock_enable[lane] |-> occupancy_q[lane] == committed
    );

    write_known: assert property (
      @(posedge clk) disable iff (!rst_n)
      eb_dr_write[lane].valid |-> !$isunknown(eb_dr_write[lane])
    );
  end

endmodule

bind dky_derandomizer dky_derandomizer_checker #(
  .NUM_CHANNELS   (NUM_CHANNELS),
  .PREFETCH_DEPTH (PREFETCH_DEPTH)
) u_checker (.*);
