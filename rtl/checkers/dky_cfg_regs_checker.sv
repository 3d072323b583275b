// Assertions for dky_cfg_regs.
module dky_cfg_regs_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 128,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS),
  localparam int NUM_COUNTERS = 13,
  localparam int STICKY_W = 9
) (
  /* verilator lint_off UNUSEDSIGNAL */  // each property looks at part of a bus
  input logic                         clk,
  input logic                         rst_n,
  input reg_req_t                     apb_cfg_req,
  input reg_rsp_t                     cfg_apb_rsp,
  input logic [PHASE_W-1:0]           pl_cfg_phase,
  input logic                         pl_cfg_locked,
  input logic                         pl_cfg_start,
  input xing_info_t                   tt_cfg_xing,
  input cfg_bus_req_t                 cfg_lane_req,
  input cfg_bus_rsp_t [NUM_LANES-1:0] lane_cfg_rsp,
  input logic [COMMIT_STAGES-1:0]     cfg_all_commit_stage,
  input run_mode_e                    cfg_all_mode,
  input trig_cfg_t                    cfg_tt_trig,
  input logic                         commit_pending,
  input logic [APB_DATA_W-1:0]        request_byte_mask,
  input logic                         counter_clear_q,
  input logic [STICKY_W-1:0]          sticky_clear_q,
  input logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] monitor_counter,
  input logic [COUNTER_W-1:0]         monitor_st_count,
  input logic [NUM_SHADOW-1:0][ST_COUNT_W-1:0] monitor_st_mismatch,
  input builder_events_t              eb_cfg_events,
  input st_events_t                   st_cfg_events,
  input logic [4:0]                   dr_cfg_corrected,
  input logic [4:0]                   dr_cfg_uncorrectable,
  input logic [NUM_LANES-1:0]         lane_cfg_tmr_corrected,
  input logic                         global_corrected,
  input logic                         selftest_corrected,
  input logic [DR_COUNT_W-1:0]        dr_cfg_high_water,
  input logic                         accept,
  input logic                         accept_bus,
  input logic                         request_waits,
  input logic                         dec_global,
  input logic                         dec_channel,
  input logic                         dec_channel_ok,
  input logic                         dec_run_mode_refused,
  input logic                         write_local,
  input logic                         of_busy,
  input logic                         dec_of_coef,
  input logic                         dec_of_set,
  input logic                         dec_of_time_min,
  input logic                         dec_of_direct,
  input logic                         dec_of_refused,
  input logic                         of_corrected,
  input of_coef_table_t               cfg_of_coef,
  input of_set_table_t                cfg_of_set,
  input logic [OF_TIME_MIN_W-1:0]     cfg_of_time_min
  /* verilator lint_on UNUSEDSIGNAL */
);

  // COMMIT STAGES
  stage_at_phase_zero: assert property (
    @(posedge clk) disable iff (!rst_n)
    (pl_cfg_locked && cfg_all_commit_stage != '0) |-> (pl_cfg_start && pl_cfg_phase == '0)
  );

  // Crossing B: cycles pending, period starts from cycle w + 2 on, and the limit of
  // 2 * ORBIT_LEN taken from the request, since the commit itself may change ORBIT_LEN
  logic [16:0]       commit_age_q;
  logic [13:0]       commit_candidates_q;
  logic [BCID_W-1:0] commit_orbit_len_q;
  logic              commit_copying_q;
  logic              commit_candidate;
  logic              commit_at_limit;

  assign commit_candidate = commit_pending && pl_cfg_locked && pl_cfg_start && commit_age_q >= 2
      && !commit_copying_q;
  assign commit_at_limit = int'(commit_candidates_q) == 2 * int'(commit_orbit_len_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_age_q <= '0;
      commit_candidates_q <= '0;
      commit_orbit_len_q <= '0;
      commit_copying_q <= 1'b0;
    end else if (!commit_pending) begin
      commit_age_q <= '0;
      commit_candidates_q <= '0;
      commit_orbit_len_q <= cfg_tt_trig.orbit_len;
      commit_copying_q <= 1'b0;
    end else begin
      commit_age_q <= commit_age_q + 1'b1;
      if (commit_candidate) begin
        commit_candidates_q <= commit_candidates_q + 1'b1;
      end
      if (cfg_all_commit_stage[0]) begin
        commit_copying_q <= 1'b1;
      end
    end
  end

  stage_zero_at_bcid_zero_or_limit: assert property (
    @(posedge clk) disable iff (!rst_n)
    (pl_cfg_locked && cfg_all_commit_stage[0]) |->
        (commit_candidate && (tt_cfg_xing.bcid == '0 || commit_at_limit))
  );

  stage_zero_at_first_chance: assert property (
    @(posedge clk) disable iff (!rst_n)
    (commit_candidate && (tt_cfg_xing.bcid == '0 || commit_at_limit)) |-> cfg_all_commit_stage[0]
  );

  // The last pending cycle is at most 10 + 22 * ORBIT_LEN + 87 cycles after w + 2
  commit_within_bound: assert property (
    @(posedge clk) disable iff (!rst_n)
    commit_pending |-> (int'(commit_age_q) <= 11 * (2 * int'(commit_orbit_len_q) + 9))
  );

  one_stage_while_locked: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_cfg_locked |-> $onehot0(cfg_all_commit_stage)
  );

  all_stages_while_unlocked: assert property (
    @(posedge clk) disable iff (!rst_n)
    (!pl_cfg_locked && cfg_all_commit_stage != '0) |-> (cfg_all_commit_stage == '1)
  );

  stages_in_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    (pl_cfg_locked && cfg_all_commit_stage[COMMIT_STAGES-1:1] != '0) |->
        $past(commit_pending) && commit_pending
  );

  stage_only_while_pending: assert property (
    @(posedge clk) disable iff (!rst_n)
    (cfg_all_commit_stage != '0) |-> commit_pending
  );

  // RUN MODE
  mode_is_legal: assert property (
    @(posedge clk) disable iff (!rst_n)
    cfg_all_mode inside {MODE_OFF, MODE_PEDESTAL, MODE_RUN}
  );

  // REGISTER REQUESTS
  response_needs_request: assert property (
    @(posedge clk) disable iff (!rst_n)
    cfg_apb_rsp.ready |-> apb_cfg_req.valid
  );

  response_is_a_pulse: assert property (
    @(posedge clk) disable iff (!rst_n)
    cfg_apb_rsp.ready |=> !cfg_apb_rsp.ready
  );

  quiet_response: assert property (
    @(posedge clk) disable iff (!rst_n)
    !cfg_apb_rsp.ready |-> (cfg_apb_rsp.rdata == '0 && !cfg_apb_rsp.slverr)
  );

  // CLEARS
  // The response cycle is the last of the access phase, so a clear must reach
  // the counters in that same cycle
  logic write_done;
  logic counter_clear_done;
  logic sticky_write_done;

  assign write_done = apb_cfg_req.valid && cfg_apb_rsp.ready && apb_cfg_req.write
      && !cfg_apb_rsp.slverr;
  assign counter_clear_done = write_done && apb_cfg_req.addr == APB_ADDR_W'('h18);
  assign sticky_write_done = write_done && apb_cfg_req.addr == APB_ADDR_W'('h14);

  counter_clear_at_access_end: assert property (
    @(posedge clk) disable iff (!rst_n)
    counter_clear_q == counter_clear_done
  );

  sticky_clear_at_access_end: assert property (
    @(posedge clk) disable iff (!rst_n)
    sticky_clear_q == (sticky_write_done
        ? STICKY_W'(apb_cfg_req.wdata & request_byte_mask)
        : '0)
  );

  counter_clear_reads_zero: assert property (
    @(posedge clk) disable iff (!rst_n)
    counter_clear_done |=> (monitor_counter == '0 && monitor_st_count == '0
        && monitor_st_mismatch == '0 && dr_cfg_high_water == '0)
  );

  // CHANNEL BUS
  bus_request_is_a_pulse: assert property (
    @(posedge clk) disable iff (!rst_n)
    cfg_lane_req.valid |=> !cfg_lane_req.valid
  );

  bus_lane_exists: assert property (
    @(posedge clk) disable iff (!rst_n)
    cfg_lane_req.valid |-> (int'(cfg_lane_req.lane) < NUM_LANES)
  );

  bus_answer_after_latency: assert property (
    @(posedge clk) disable iff (!rst_n)
    cfg_lane_req.valid |->
        ##CFGBUS_LATENCY lane_cfg_rsp[$past(cfg_lane_req.lane, CFGBUS_LATENCY)].valid
  );

  // OPTIMAL-FILTER REGISTERS
  // A write taken in cycle a lands at the edge that ends a + 1, so a refusal or a busy
  // cycle a is seen in the values of a + 2 against a + 1
  logic of_write_refused;

  assign of_write_refused = accept && apb_cfg_req.write && dec_of_refused;

  of_refused_raises_error: assert property (
    @(posedge clk) disable iff (!rst_n)
    of_write_refused |=> (cfg_apb_rsp.ready && cfg_apb_rsp.slverr)
  );

  of_refused_changes_nothing: assert property (
    @(posedge clk) disable iff (!rst_n)
    of_write_refused |-> ##2 ($stable(cfg_of_coef) && $stable(cfg_of_set)
        && $stable(cfg_of_time_min))
  );

  of_write_only_when_idle: assert property (
    @(posedge clk) disable iff (!rst_n)
    (write_local && dec_of_direct) |-> !of_busy
  );

  of_tables_still_while_busy: assert property (
    @(posedge clk) disable iff (!rst_n)
    of_busy |-> ##2 ($stable(cfg_of_coef) && $stable(cfg_of_set) && $stable(cfg_of_time_min))
  );

  of_busy_in_status: assert property (
    @(posedge clk) disable iff (!rst_n)
    (accept && !apb_cfg_req.write && apb_cfg_req.addr == APB_ADDR_W'('h10)) |=>
        cfg_apb_rsp.rdata[9] == $past(of_busy)
  );

  // COVER POINTS
  logic cover_coef_write;

  assign cover_coef_write = cfg_lane_req.valid && cfg_lane_req.write
      && cfg_lane_req.field inside {FIELD_COEF_A, FIELD_COEF_B, FIELD_COEF_G};

  // Register class of an access as it completes
  logic [1:0] cover_class;

  always_comb begin
    cover_class = 2'd0;
    if (dec_global) begin
      cover_class = 2'd1;
    end else if (apb_cfg_req.addr[15:12] inside {4'h1, 4'h2}) begin
      cover_class = 2'd2;
    end else if (apb_cfg_req.addr[15:12] == 4'h3) begin
      cover_class = 2'd3;
    end
  end

  // Cycles out of reset, up to three
  logic [1:0] cover_cycles_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_cycles_out_q <= '0;
    end else if (cover_cycles_out_q != '1) begin
      cover_cycles_out_q <= cover_cycles_out_q + 1'b1;
    end
  end

  // A clear one cycle before, in or one cycle after a self-test mismatch verdict
  logic       cover_verdict;
  logic       cover_verdict_q;
  logic       cover_counter_clear_q;
  logic       cover_selftest_clear;
  logic       cover_selftest_clear_q;
  logic [1:0] cover_counter_clear_at_verdict;
  logic [1:0] cover_sticky_clear_at_verdict;

  assign cover_verdict = st_cfg_events.mismatch != '0;
  assign cover_selftest_clear = sticky_clear_q[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_verdict_q <= 1'b0;
      cover_counter_clear_q <= 1'b0;
      cover_selftest_clear_q <= 1'b0;
    end else begin
      cover_verdict_q <= cover_verdict;
      cover_counter_clear_q <= counter_clear_q;
      cover_selftest_clear_q <= cover_selftest_clear;
    end
  end

  assign cover_counter_clear_at_verdict = (cover_counter_clear_q && cover_verdict) ? 2'd1
      : (counter_clear_q && cover_verdict) ? 2'd2
      : (counter_clear_q && cover_verdict_q) ? 2'd3 : 2'd0;
  assign cover_sticky_clear_at_verdict = (cover_selftest_clear_q && cover_verdict) ? 2'd1
      : (cover_selftest_clear && cover_verdict) ? 2'd2
      : (cover_selftest_clear && cover_verdict_q) ? 2'd3 : 2'd0;

  // Pending commit before a reset, kept through it. The flag is set in the first cycle
  // out of reset, so the random start state gives no hit.
  logic cover_awake;
  logic cover_commit_kept;

  initial cover_awake = 1'b0;

  // Kind of a refused direct OF write
  logic [1:0] cover_of_refused_kind;
  logic       cover_records_only_q;

  assign cover_of_refused_kind = dec_of_coef ? 2'd1
      : dec_of_set ? 2'd2
      : dec_of_time_min ? 2'd3 : 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_records_only_q <= 1'b0;
    end else begin
      cover_records_only_q <= cfg_tt_trig.of_records_only;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover_awake <= 1'b1;
      cover_commit_kept <= commit_pending;
    end
  end

  // The members that every covergroup is given are never used
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup config_cover_cg @(posedge clk);
    coefficient_write_while_running: coverpoint cover_coef_write && cfg_all_mode == MODE_RUN
        iff (rst_n) {
      bins hit = {1'b1};
    }
    // Stage bits of a commit at the orbit boundary, one at a time while locked
    commit_stage_at_orbit_boundary: coverpoint cfg_all_commit_stage iff (rst_n && pl_cfg_locked) {
      bins stage_0 = {8'b0000_0001};
      bins stage_1 = {8'b0000_0010};
      bins stage_2 = {8'b0000_0100};
      bins stage_3 = {8'b0000_1000};
      bins stage_4 = {8'b0001_0000};
      bins stage_5 = {8'b0010_0000};
      bins stage_6 = {8'b0100_0000};
      bins stage_7 = {8'b1000_0000};
    }
    buffer_single_error: coverpoint eb_cfg_events.lb_corrected != '0 iff (rst_n) {
      bins hit = {1'b1};
    }
    buffer_double_error: coverpoint eb_cfg_events.lb_uncorrectable != '0 iff (rst_n) {
      bins hit = {1'b1};
    }
    derandomizer_single_error: coverpoint dr_cfg_corrected != '0 iff (rst_n) {bins hit = {1'b1};}
    derandomizer_double_error: coverpoint dr_cfg_uncorrectable != '0 iff (rst_n) {
      bins hit = {1'b1};
    }
    tmr_correction_global: coverpoint global_corrected iff (rst_n) {bins hit = {1'b1};}
    tmr_correction_selftest: coverpoint selftest_corrected iff (rst_n) {bins hit = {1'b1};}
    tmr_correction_channel: coverpoint lane_cfg_tmr_corrected != '0 iff (rst_n) {bins hit = {1'b1};}
    replay_checked: coverpoint st_cfg_events.checked != '0 iff (rst_n) {bins hit = {1'b1};}
    replay_suppressed: coverpoint st_cfg_events.suppressed != '0 iff (rst_n) {bins hit = {1'b1};}
    replay_mismatched: coverpoint st_cfg_events.mismatch != '0 iff (rst_n) {bins hit = {1'b1};}
    replay_mismatched_alone: coverpoint $onehot(st_cfg_events.mismatch) iff (rst_n) {
      bins hit = {1'b1};
    }
    access_completed: coverpoint cover_class iff (rst_n && cfg_apb_rsp.ready) {
      bins global_register = {2'd1};
      bins channel = {2'd2};
      bins lane_resident = {2'd3};
    }
    staged_write_waits_for_commit: coverpoint apb_cfg_req.valid && request_waits iff (rst_n) {
      bins hit = {1'b1};
    }
    unmapped_access: coverpoint accept && !dec_global && !dec_channel iff (rst_n) {
      bins hit = {1'b1};
    }
    absent_channel_access: coverpoint accept && dec_channel && dec_channel_ok && !accept_bus
        iff (rst_n) {
      bins hit = {1'b1};
    }
    neighbors_1_refused: coverpoint accept && apb_cfg_req.addr[15:12] == 4'h1
        && apb_cfg_req.addr[4:2] == 3'd6 && !dec_channel_ok iff (rst_n) {
      bins hit = {1'b1};
    }
    run_mode_3_refused: coverpoint accept && dec_run_mode_refused iff (rst_n) {bins hit = {1'b1};}
    request_at_reset_release: coverpoint apb_cfg_req.valid && cover_cycles_out_q <= 2'd1
        iff (rst_n) {
      bins hit = {1'b1};
    }
    commit_pending_unlocked: coverpoint commit_pending && !pl_cfg_locked iff (rst_n) {
      bins hit = {1'b1};
    }
    counter_clear_at_verdict: coverpoint cover_counter_clear_at_verdict iff (rst_n) {
      bins cycle_before = {2'd1};
      bins same_cycle = {2'd2};
      bins cycle_after = {2'd3};
    }
    selftest_clear_at_verdict: coverpoint cover_sticky_clear_at_verdict iff (rst_n) {
      bins cycle_before = {2'd1};
      bins same_cycle = {2'd2};
      bins cycle_after = {2'd3};
    }
    of_write_refused: coverpoint cover_of_refused_kind iff (rst_n && of_write_refused) {
      bins coefficient = {2'd1};
      bins of_set = {2'd2};
      bins time_min = {2'd3};
    }
    tmr_correction_optimal_filter: coverpoint of_corrected iff (rst_n) {bins hit = {1'b1};}
    commit_sets_records_only: coverpoint cfg_tt_trig.of_records_only && !cover_records_only_q
        iff (rst_n) {
      bins hit = {1'b1};
    }
    reset_with_commit_pending: coverpoint cover_commit_kept iff (!rst_n && cover_awake) {
      bins hit = {1'b1};
    }
  endgroup

  config_cover_cg config_cover = new();
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind dky_cfg_regs dky_cfg_regs_checker #(
  .NUM_CHANNELS (NUM_CHANNELS)
) u_checker (.*);
