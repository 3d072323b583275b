// Assertions for dky_trigger_timing.
module dky_trigger_timing_checker
  import dky_pkg::*;
#(
  parameter int LATENCY_DEPTH = 512,
  parameter int ACCEPT_DEPTH  = MAX_OUTSTANDING,
  localparam int QUEUE_COUNT_W = $clog2(ACCEPT_DEPTH + 1)
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic                 pl_tt_capture,
  input logic                 pl_tt_start,
  input logic                 lf_tt_frame_done,
  input logic                 lf_tt_frame_of,
  input logic                 eb_tt_accept_pop,
  input xing_info_t           tt_all_xing,
  input accept_entry_t        tt_eb_accept,
  input logic                 tt_eb_accept_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // only the decision events are checked
  input trig_events_t         tt_cfg_events,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [OUTSTANDING_W-1:0] tt_cfg_outstanding,
  input logic                 tt_cfg_of_outstanding,
  input logic [OUTSTANDING_W-1:0] of_outstanding_q,
  input logic                 cal_inject,
  input logic [EVENT_ID_W-1:0] eval_id_q,
  input logic [BCID_W-1:0]    eval_bcid_q,
  input logic [ORBIT_W-1:0]   eval_orbit_q,
  input logic [LB_XING_W-1:0] eval_xing_addr_q,
  input logic                 accept_now,
  /* verilator lint_off UNUSEDSIGNAL */  // window and orbit fields only
  input trig_cfg_t            cfg_tt_trig,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [LATENCY_W-1:0] latency_clamped,
  input logic [OFFSET_W-1:0]  offset_clamped,
  input logic                 queue_gate_open,
  input logic                 entry2_valid_q,
  input accept_entry_t        entry_push,
  input logic                 bcid_borrow,
  input logic [QUEUE_COUNT_W-1:0] queue_count,
  input logic                 cmd_l1a,
  input logic                 eval_valid_q,
  input logic                 reject_now,
  input logic                 cmd_resync,
  input logic                 cmd_cal,
  input logic                 cal_pending_q,
  input run_mode_e            cfg_tt_mode,
  input logic                 cmd_bcr,
  input logic                 skip_capture
);

  localparam int BUFFER_CROSSINGS = buffer_crossings(LATENCY_DEPTH);
  localparam int TAG_W = $clog2(MAX_OUTSTANDING);
  localparam int SEQ_W = 6;
  localparam int SEQ_DEPTH = 1 << SEQ_W;

  // SKIP DECISION
  // Every record carries the skip of its own BCID and run mode, with the DECIM in
  // place in its capture cycle
  logic [BCID_W-1:0] skip_low_mask;

  assign skip_low_mask = BCID_W'((1 << cfg_tt_trig.ped_decim) - 1);

  skip_follows_bcid: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_tt_capture |=> tt_all_xing.skip == ($past(cfg_tt_mode) == MODE_PEDESTAL
        && (tt_all_xing.bcid & $past(skip_low_mask)) != '0)
  );

  // TP-ACTIVE BIT
  // RUN and the ENABLE in place in the capture cycle, so crossing B of a commit
  // still takes the old ENABLE
  tp_active_at_capture: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_tt_capture |=> tt_all_xing.tp_active == ($past(cfg_tt_mode) == MODE_RUN
        && $past(cfg_tt_trig.tp_enable))
  );

  tp_active_held: assert property (
    @(posedge clk) disable iff (!rst_n)
    !pl_tt_capture |=> $stable(tt_all_xing.tp_active)
  );

  tp_active_only_in_run: assert property (
    @(posedge clk) disable iff (!rst_n)
    tt_all_xing.tp_active |-> tt_all_xing.mode == MODE_RUN
  );

  // OUTSTANDING
  outstanding_limit: assert property (
    @(posedge clk) disable iff (!rst_n)
    int'(tt_cfg_outstanding) <= ACCEPT_DEPTH
  );

  done_needs_outstanding: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_tt_frame_done |-> (tt_cfg_outstanding != '0)
  );

  queue_within_outstanding: assert property (
    @(posedge clk) disable iff (!rst_n)
    tt_eb_accept_valid |-> (tt_cfg_outstanding != '0)
  );

  pop_needs_entry: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_tt_accept_pop |-> tt_eb_accept_valid
  );

  // The event flags are registered like the count, so accept is not delayed
  outstanding_follows_events: assert property (
    @(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> tt_cfg_outstanding == $past(tt_cfg_outstanding)
        + OUTSTANDING_W'(tt_cfg_events.accept) - OUTSTANDING_W'($past(lf_tt_frame_done))
  );

  // QUEUE PUSH
  push_follows_accept: assert property (
    @(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> entry2_valid_q == $past(tt_cfg_events.accept)
  );

  push_carries_accept_id: assert property (
    @(posedge clk) disable iff (!rst_n)
    entry2_valid_q |-> entry_push.event_id == $past(eval_id_q, 2)
  );

  logic [QUEUE_COUNT_W-1:0] queued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else if (entry2_valid_q != eb_tt_accept_pop) begin
      queued_q <= entry2_valid_q ? queued_q + 1'b1 : queued_q - 1'b1;
    end
  end

  queue_holds_every_push: assert property (
    @(posedge clk) disable iff (!rst_n)
    queue_count == queued_q
  );

  // QUEUE ORDER
  accept_entry_t        order_entry_q [MAX_OUTSTANDING];
  logic [TAG_W-1:0]     order_push_q;
  logic [TAG_W-1:0]     order_pop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_push_q <= '0;
    end else if (entry2_valid_q) begin
      order_push_q <= order_push_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (entry2_valid_q) begin
      order_entry_q[order_push_q] <= entry_push;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_pop_q <= '0;
    end else if (eb_tt_accept_pop) begin
      order_pop_q <= order_pop_q + 1'b1;
    end
  end

  head_is_oldest: assert property (
    @(posedge clk) disable iff (!rst_n)
    tt_eb_accept_valid |-> (tt_eb_accept == order_entry_q[order_pop_q])
  );

  // DECISION TO POP
  // Each accept is numbered at its decision with the fields it took, and pop
  // number n must return accept number n with those fields.
  typedef struct packed {
    logic [EVENT_ID_W-1:0] event_id;
    logic [BCID_W-1:0]     bcid;
    logic [ORBIT_W-1:0]    orbit;
    logic [LB_XING_W-1:0]  xing_addr;
    logic [WINDOW_W-1:0]   window_m1;
    logic [OFFSET_W-1:0]   offset_mag;
    logic                  keep_all;
    logic                  of_enable;
    logic                  of_records_only;
  } decision_t;

  decision_t        decision;
  decision_t        popped;
  decision_t        decision_q [SEQ_DEPTH];
  logic [SEQ_W-1:0] accepted_q;
  logic [SEQ_W-1:0] popped_q;
  logic [SEQ_W-1:0] done_q;
  logic             triggered_before_t0;

  assign triggered_before_t0 = int'(eval_bcid_q) < int'(latency_clamped);

  always_comb begin
    decision.event_id = eval_id_q;
    decision.bcid = triggered_before_t0
        ? BCID_W'(int'(eval_bcid_q) + int'(cfg_tt_trig.orbit_len) - int'(latency_clamped))
        : BCID_W'(int'(eval_bcid_q) - int'(latency_clamped));
    decision.orbit = triggered_before_t0 ? eval_orbit_q - 1'b1 : eval_orbit_q;
    decision.xing_addr = (int'(eval_xing_addr_q) < int'(latency_clamped))
        ? LB_XING_W'(int'(eval_xing_addr_q) + BUFFER_CROSSINGS - int'(latency_clamped))
        : LB_XING_W'(int'(eval_xing_addr_q) - int'(latency_clamped));
    decision.window_m1 = cfg_tt_trig.window_m1;
    decision.offset_mag = offset_clamped;
    decision.keep_all = cfg_tt_trig.keep_all;
    decision.of_enable = cfg_tt_trig.of_enable;
    decision.of_records_only = cfg_tt_trig.of_records_only;
  end

  always_comb begin
    popped.event_id = tt_eb_accept.event_id;
    popped.bcid = tt_eb_accept.bcid;
    popped.orbit = tt_eb_accept.orbit;
    popped.xing_addr = tt_eb_accept.xing_addr;
    popped.window_m1 = tt_eb_accept.window_m1;
    popped.offset_mag = tt_eb_accept.offset_mag;
    popped.keep_all = tt_eb_accept.keep_all;
    popped.of_enable = tt_eb_accept.of_enable;
    popped.of_records_only = tt_eb_accept.of_records_only;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
    end else if (accept_now) begin
      accepted_q <= accepted_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_now) begin
      decision_q[accepted_q] <= decision;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q <= '0;
      done_q <= '0;
    end else begin
      if (eb_tt_accept_pop) begin
        popped_q <= popped_q + 1'b1;
      end
      if (lf_tt_frame_done) begin
        done_q <= done_q + 1'b1;
      end
    end
  end

  pop_of_accepted: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_tt_accept_pop |-> (popped_q != accepted_q)
  );

  pop_in_accept_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    eb_tt_accept_pop |-> (popped == decision_q[popped_q])
  );

  accepts_within_depth: assert property (
    @(posedge clk) disable iff (!rst_n)
    int'(SEQ_W'(accepted_q - done_q)) <= ACCEPT_DEPTH
  );

  done_after_pop: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_tt_frame_done |-> (done_q != popped_q)
  );

  outstanding_until_done: assert property (
    @(posedge clk) disable iff (!rst_n)
    tt_cfg_outstanding == OUTSTANDING_W'(SEQ_W'(accepted_q - done_q))
  );

  // OUTSTANDING EVENTS WITH OF
  // The finished frame is the oldest outstanding accept, so its OF bit is that accept's
  logic [OUTSTANDING_W-1:0] of_accepted_count;

  always_comb begin
    of_accepted_count = '0;
    for (int age = 0; age < MAX_OUTSTANDING; age++) begin
      if (age < int'(SEQ_W'(accepted_q - done_q))) begin
        of_accepted_count = of_accepted_count
                          + OUTSTANDING_W'(decision_q[SEQ_W'(done_q + SEQ_W'(age))].of_enable);
      end
    end
  end

  frame_of_of_its_accept: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_tt_frame_done |-> (lf_tt_frame_of == decision_q[done_q].of_enable)
  );

  of_outstanding_until_done: assert property (
    @(posedge clk) disable iff (!rst_n)
    of_outstanding_q == of_accepted_count
  );

  of_outstanding_flag: assert property (
    @(posedge clk) disable iff (!rst_n)
    tt_cfg_of_outstanding == (of_outstanding_q != '0)
  );

  // QUEUE CLOCK GATE
  gate_open_on_change: assert property (
    @(posedge clk) disable iff (!rst_n)
    (entry2_valid_q || eb_tt_accept_pop) |-> queue_gate_open
  );

  queue_holds_while_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    !$past(queue_gate_open) |-> $stable(queue_count) && $stable(tt_eb_accept)
  );

  // ENTRY FIELDS
  entry_xing_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    entry2_valid_q |-> (int'(entry_push.xing_addr) < BUFFER_CROSSINGS)
  );

  entry_offset_in_window: assert property (
    @(posedge clk) disable iff (!rst_n)
    entry2_valid_q |-> (entry_push.offset_mag <= entry_push.window_m1)
  );

  entry_covered_is_writing: assert property (
    @(posedge clk) disable iff (!rst_n)
    entry2_valid_q |-> ((entry_push.lane_covered & ~entry_push.lane_writing) == '0)
  );

  // CROSSING RECORD
  xing_changes_at_capture: assert property (
    @(posedge clk) disable iff (!rst_n)
    !$past(pl_tt_capture) |-> $stable(tt_all_xing)
  );

  xing_address_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    int'(tt_all_xing.xing_addr) < BUFFER_CROSSINGS
  );

  cal_inject_changes_at_capture: assert property (
    @(posedge clk) disable iff (!rst_n)
    !$past(pl_tt_capture) |-> $stable(cal_inject)
  );

  cal_inject_low_in_reset: assert property (
    @(posedge clk)
    !rst_n |-> !cal_inject
  );

  // EVENTS
  one_decision: assert property (
    @(posedge clk) disable iff (!rst_n)
    $onehot0({tt_cfg_events.accept, tt_cfg_events.reject_mode,
              tt_cfg_events.reject_full, tt_cfg_events.reject_spacing})
  );

  // An L1A is decided two cycles after its capture, and the decision reaches
  // the monitor in the next cycle
  l1a_always_decided: assert property (
    @(posedge clk) disable iff (!rst_n)
    cmd_l1a |-> ##2 eval_valid_q && (accept_now != reject_now)
  );

  decision_reaches_monitor: assert property (
    @(posedge clk) disable iff (!rst_n)
    eval_valid_q |=> (tt_cfg_events.accept || tt_cfg_events.reject_mode
                      || tt_cfg_events.reject_full || tt_cfg_events.reject_spacing)
  );

  start_after_capture: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_tt_start |-> $past(pl_tt_capture)
  );

  // COVER POINTS
  // Window starts of the last two accepts, to see windows of two and three accepts overlap
  logic        [    LB_XING_W-1:0] cover_start;
  logic        [    LB_XING_W-1:0] cover_start_q       [2];
  logic        [     WINDOW_W-1:0] cover_window_q      [2];
  logic        [              1:0] cover_pushed_q;
  int unsigned                     cover_gap_one;
  int unsigned                     cover_gap_two;
  logic                            cover_overlap_two;
  logic                            cover_overlap_three;
  logic        [OUTSTANDING_W-1:0] cover_outstanding_q;
  run_mode_e                       cover_mode_q;
  logic                            cover_mode_change;

  assign cover_start = LB_XING_W'((int'(entry_push.xing_addr) + BUFFER_CROSSINGS
      - int'(entry_push.offset_mag)) % BUFFER_CROSSINGS);
  assign cover_gap_one = (int'(cover_start) + BUFFER_CROSSINGS - int'(cover_start_q[0]))
      % BUFFER_CROSSINGS;
  assign cover_gap_two = (int'(cover_start) + BUFFER_CROSSINGS - int'(cover_start_q[1]))
      % BUFFER_CROSSINGS;
  assign cover_overlap_two = entry2_valid_q && cover_pushed_q[0]
      && cover_gap_one <= int'(cover_window_q[0]);
  assign cover_overlap_three = cover_overlap_two && cover_pushed_q[1]
      && cover_gap_two <= int'(cover_window_q[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_pushed_q <= '0;
    end else if (entry2_valid_q) begin
      cover_pushed_q <= {cover_pushed_q[0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (entry2_valid_q) begin
      cover_start_q[0]  <= cover_start;
      cover_start_q[1]  <= cover_start_q[0];
      cover_window_q[0] <= entry_push.window_m1;
      cover_window_q[1] <= cover_window_q[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_outstanding_q <= '0;
      cover_mode_q <= MODE_OFF;
    end else begin
      cover_outstanding_q <= tt_cfg_outstanding;
      cover_mode_q <= tt_all_xing.mode;
    end
  end

  assign cover_mode_change = tt_all_xing.mode != cover_mode_q && tt_cfg_outstanding != '0;

  // Mode of the crossing under decision and of the two before, and a mode reject in each
  run_mode_e   cover_eval_mode_q;
  run_mode_e   cover_eval_prev_mode_q;
  run_mode_e   cover_eval_prev2_mode_q;
  run_mode_e   cover_pause_mode;
  logic [1:0]  cover_mode_reject_q;
  logic        cover_xing_step_q;
  logic [1:0]  cover_l1a_at_wrap;
  logic [3:0]  cover_gap_at_eight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_eval_mode_q <= MODE_OFF;
      cover_eval_prev_mode_q <= MODE_OFF;
      cover_eval_prev2_mode_q <= MODE_OFF;
      cover_mode_reject_q <= '0;
      cover_xing_step_q <= 1'b0;
    end else begin
      cover_xing_step_q <= pl_tt_start;
      if (pl_tt_start) begin
        cover_eval_mode_q <= tt_all_xing.mode;
        cover_eval_prev_mode_q <= cover_eval_mode_q;
        cover_eval_prev2_mode_q <= cover_eval_prev_mode_q;
        cover_mode_reject_q <= {cover_mode_reject_q[0], 1'b0};
      end else if (tt_cfg_events.reject_mode) begin
        cover_mode_reject_q[0] <= 1'b1;
      end
    end
  end

  assign cover_pause_mode = (cover_eval_prev_mode_q != MODE_RUN) ? cover_eval_prev_mode_q
      : cover_eval_prev2_mode_q;

  always_comb begin
    cover_l1a_at_wrap = 2'd0;
    if (eval_bcid_q == cfg_tt_trig.orbit_len - 1'b1) begin
      cover_l1a_at_wrap = 2'd1;
    end else if (eval_bcid_q == '0) begin
      cover_l1a_at_wrap = 2'd2;
    end else if (eval_bcid_q == BCID_W'(1)) begin
      cover_l1a_at_wrap = 2'd3;
    end
  end

  assign cover_gap_at_eight = (entry2_valid_q && cover_pushed_q[0] && entry_push.window_m1 == '1
      && cover_window_q[0] == '1 && cover_gap_one <= 8) ? 4'(cover_gap_one) : 4'd0;

  // Outstanding count before a reset, kept through it. The flag is set in the first
  // cycle out of reset, so the random start state gives no hit.
  logic                     cover_awake;
  logic [OUTSTANDING_W-1:0] cover_outstanding_kept;

  initial cover_awake = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      cover_awake <= 1'b1;
      cover_outstanding_kept <= tt_cfg_outstanding;
    end
  end

  // The members that every covergroup is given are never used
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup trigger_cover_cg @(posedge clk);
    windows_overlap_two: coverpoint cover_overlap_two iff (rst_n) {bins hit = {1'b1};}
    windows_overlap_three: coverpoint cover_overlap_three iff (rst_n) {bins hit = {1'b1};}
    accept_at_orbit_wrap: coverpoint entry2_valid_q && bcid_borrow iff (rst_n) {bins hit = {1'b1};}
    accept_with_fifteen_outstanding: coverpoint tt_cfg_events.accept
        && int'(cover_outstanding_q) == MAX_OUTSTANDING - 1 iff (rst_n) {
      bins hit = {1'b1};
    }
    l1a_with_sixteen_outstanding: coverpoint tt_cfg_events.reject_full iff (rst_n) {
      bins hit = {1'b1};
    }
    // Mode of the last crossing and of this one, on a change with events outstanding
    mode_change_with_events_outstanding: coverpoint {
      cover_mode_q, tt_all_xing.mode
    } iff (rst_n && cover_mode_change) {
      bins off_to_pedestal = {{MODE_OFF, MODE_PEDESTAL}};
      bins off_to_run = {{MODE_OFF, MODE_RUN}};
      bins pedestal_to_off = {{MODE_PEDESTAL, MODE_OFF}};
      bins pedestal_to_run = {{MODE_PEDESTAL, MODE_RUN}};
      bins run_to_off = {{MODE_RUN, MODE_OFF}};
      bins run_to_pedestal = {{MODE_RUN, MODE_PEDESTAL}};
    }
    // Window W and offset register of an accept, W - 1 in the upper three bits
    window_offset: coverpoint {cfg_tt_trig.window_m1, cfg_tt_trig.offset_mag} iff (rst_n && accept_now) {
      bins w1_offset[] = {[6'o00:6'o07]};
      bins w2_offset[] = {[6'o10:6'o17]};
      bins w3_offset[] = {[6'o20:6'o27]};
      bins w4_offset[] = {[6'o30:6'o37]};
      bins w5_offset[] = {[6'o40:6'o47]};
      bins w6_offset[] = {[6'o50:6'o57]};
      bins w7_offset[] = {[6'o60:6'o67]};
      bins w8_offset[] = {[6'o70:6'o77]};
    }
    latency_at_accept: coverpoint cfg_tt_trig.latency iff (rst_n && accept_now) {
      bins zero_clamped = {0};
      bins sixteen = {16};
      bins seventeen = {17};
      bins depth_less_one = {LATENCY_DEPTH - 1};
      bins depth = {LATENCY_DEPTH};
      bins largest_clamped = {1023};
    }
    accept_pair_at_window_eight: coverpoint cover_gap_at_eight iff (rst_n) {
      bins distance_1 = {1};
      bins distance_2 = {2};
      bins distance_3 = {3};
      bins distance_4 = {4};
      bins distance_5 = {5};
      bins distance_6 = {6};
      bins distance_7 = {7};
      bins distance_8 = {8};
    }
    l1a_rejected_for_spacing: coverpoint tt_cfg_events.reject_spacing iff (rst_n) {
      bins hit = {1'b1};
    }
    l1a_rejected_for_mode: coverpoint tt_cfg_events.reject_mode iff (rst_n) {bins hit = {1'b1};}
    accept_dropped_before: coverpoint entry2_valid_q && entry_push.dropped_before iff (rst_n) {
      bins hit = {1'b1};
    }
    accept_l1a_at_wrap: coverpoint cover_l1a_at_wrap iff (rst_n && accept_now) {
      bins orbit_last = {2'd1};
      bins orbit_first = {2'd2};
      bins orbit_second = {2'd3};
    }
    accept_at_longest_orbit_wrap: coverpoint entry2_valid_q && bcid_borrow
        && cfg_tt_trig.orbit_len == '1 iff (rst_n) {
      bins hit = {1'b1};
    }
    // An accept in the first or second RUN crossing after a pause
    accept_soon_after_pause: coverpoint cover_pause_mode iff (rst_n && accept_now) {
      bins after_pedestal = {MODE_PEDESTAL};
      bins after_off = {MODE_OFF};
    }
    // A mode reject in the last crossing of a pause, seen as the next crossing runs
    pause_ends_after_mode_reject: coverpoint cover_eval_prev_mode_q iff (rst_n
        && cover_xing_step_q && cover_mode_reject_q[1] && cover_eval_mode_q == MODE_RUN) {
      bins pedestal = {MODE_PEDESTAL};
      bins off = {MODE_OFF};
    }
    l1a_with_resync: coverpoint cmd_l1a && cmd_resync iff (rst_n) {bins hit = {1'b1};}
    bcr_away_from_preset: coverpoint tt_cfg_events.bcr_misaligned iff (rst_n) {
      bins hit = {1'b1};
    }
    skipped_at_decim: coverpoint cfg_tt_trig.ped_decim iff (rst_n && pl_tt_capture && skip_capture) {
      bins decim_1 = {1};
      bins decim_2 = {2};
      bins decim_3 = {3};
    }
    skipped_after_command: coverpoint {cmd_resync, cmd_bcr} iff (rst_n && skip_capture) {
      bins bcr = {2'b01};
      bins resync = {2'b10};
    }
    cal_while_pending: coverpoint cmd_cal && cal_pending_q iff (rst_n) {bins hit = {1'b1};}
    reset_with_events_outstanding: coverpoint cover_outstanding_kept != '0
        iff (!rst_n && cover_awake) {
      bins hit = {1'b1};
    }
  endgroup

  trigger_cover_cg trigger_cover = new();
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind dky_trigger_timing dky_trigger_timing_checker #(
  .LATENCY_DEPTH (LATENCY_DEPTH),
  .ACCEPT_DEPTH  (ACCEPT_DEPTH)
) u_checker (.*);
