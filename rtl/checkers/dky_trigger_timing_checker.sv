// Assertions for dky_trigger_timing.
module dky_trigger_timing_checker
  import dky_pkg::*;
#(
  parameter int LATENCY_DEPTH = 512,
  localparam int QUEUE_COUNT_W = $clog2(MAX_OUTSTANDING + 1)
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
  input logic                 entry2_valid_q,
  input accept_entry_t        entry_push,
  input logic [QUEUE_COUNT_W-1:0] queue_count,
  input logic                 cmd_l1a,
  input logic                 eval_valid_q,
  input logic                 accept_now,
  input logic                 reject_now
);

  localparam int BUFFER_CROSSINGS = buffer_crossings(LATENCY_DEPTH);
  localparam int TAG_W = $clog2(MAX_OUTSTANDING);

  // OUTSTANDING
  outstanding_limit: assert property (
    @(posedge clk) disable iff (!rst_n)
    int'(tt_cfg_outstanding) <= MAX_OUTSTANDING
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

endmodule

bind dky_trigger_timing dky_trigger_timing_checker #(
  .LATENCY_DEPTH (LATENCY_DEPTH)
) u_checker (.*);
