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
  input logic                 eb_tt_accept_pop,
  input xing_info_t           tt_all_xing,
  input accept_entry_t        tt_eb_accept,
  input logic                 tt_eb_accept_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // only the decision events are checked
  input trig_events_t         tt_cfg_events,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [OUTSTANDING_W-1:0] tt_cfg_outstanding,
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
  input logic                 reject_now
);

  localparam int BUFFER_CROSSINGS = buffer_crossings(LATENCY_DEPTH);
  localparam int TAG_W = $clog2(MAX_OUTSTANDING);
  localparam int SEQ_W = 6;
  localparam int SEQ_DEPTH = 1 << SEQ_W;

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
  end

  always_comb begin
    popped.event_id = tt_eb_accept.event_id;
    popped.bcid = tt_eb_accept.bcid;
    popped.orbit = tt_eb_accept.orbit;
    popped.xing_addr = tt_eb_accept.xing_addr;
    popped.window_m1 = tt_eb_accept.window_m1;
    popped.offset_mag = tt_eb_accept.offset_mag;
    popped.keep_all = tt_eb_accept.keep_all;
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
  endgroup

  trigger_cover_cg trigger_cover = new();
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind dky_trigger_timing dky_trigger_timing_checker #(
  .LATENCY_DEPTH (LATENCY_DEPTH),
  .ACCEPT_DEPTH  (ACCEPT_DEPTH)
) u_checker (.*);
