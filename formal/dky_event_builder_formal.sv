// Formal harness for the descriptor queue of the event builder.
module dky_event_builder_formal
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 7,
  parameter int LATENCY_DEPTH = 16,
  parameter int EVENT_DEPTH   = 2,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic [PHASE_W-1:0]                   pl_eb_phase,
  input accept_entry_t                        tt_eb_accept,
  input logic                                 tt_eb_accept_valid,
  input lb_read_rsp_t [NUM_LANES-1:0]         lb_eb_read,
  input logic [NUM_LANES-1:0][DR_COUNT_W-1:0] dr_eb_free,
  input logic [NUM_LANES-1:0][DR_ADDR_W-1:0]  dr_eb_wr_base,
  input logic                                 dr_eb_desc_full,
  input logic                                 track_pop
);

  localparam int PENDING_W = 4;

  logic                             eb_tt_accept_pop;
  lb_read_req_t                     eb_lb_read;
  logic                             eb_lb_next_valid;
  logic [LB_ADDR_W-1:0]             eb_lb_next_addr;
  dr_write_t [NUM_LANES-1:0]        eb_dr_write;
  dr_commit_t [NUM_LANES-1:0]       eb_dr_commit;
  descriptor_t                      eb_dr_desc;
  logic                             eb_dr_desc_push;
  builder_events_t                  eb_cfg_events;

  dky_event_builder #(
    .NUM_CHANNELS  (NUM_CHANNELS),
    .LATENCY_DEPTH (LATENCY_DEPTH),
    .EVENT_DEPTH   (EVENT_DEPTH)
  ) u_eb (
    .clk                (clk),
    .rst_n              (rst_n),
    .test_mode          (1'b0),
    .pl_eb_phase        (pl_eb_phase),
    .tt_eb_accept       (tt_eb_accept),
    .tt_eb_accept_valid (tt_eb_accept_valid),
    .eb_tt_accept_pop   (eb_tt_accept_pop),
    .eb_lb_read         (eb_lb_read),
    .eb_lb_next_valid   (eb_lb_next_valid),
    .eb_lb_next_addr    (eb_lb_next_addr),
    .lb_eb_read         (lb_eb_read),
    .dr_eb_free         (dr_eb_free),
    .dr_eb_wr_base      (dr_eb_wr_base),
    .dr_eb_desc_full    (dr_eb_desc_full),
    .eb_dr_write        (eb_dr_write),
    .eb_dr_commit       (eb_dr_commit),
    .eb_dr_desc         (eb_dr_desc),
    .eb_dr_desc_push    (eb_dr_desc_push),
    .eb_cfg_events      (eb_cfg_events)
  );

  // ENVIRONMENT
  // The solver starts from any state, so the first cycle must be in reset
  logic                 started_q = 1'b0;
  logic                 offered_q;
  accept_entry_t        offered_entry_q;
  logic [LB_READ_LATENCY-1:0] read_delay_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
      offered_entry_q <= '0;
      read_delay_q <= '0;
    end else begin
      offered_q <= tt_eb_accept_valid && !eb_tt_accept_pop;
      offered_entry_q <= tt_eb_accept;
      read_delay_q <= {read_delay_q[LB_READ_LATENCY-2:0], eb_lb_read.valid};
    end
  end

  // The accept queue keeps its head until the pop, and the buffer answers
  // every lane a fixed latency after the read
  reset_first: assume property (@(posedge clk) started_q || !rst_n);
  head_held_to_pop: assume property (
    @(posedge clk) !rst_n || !offered_q || (tt_eb_accept_valid && tt_eb_accept == offered_entry_q)
  );
  answer_in_time: assume property (
    @(posedge clk) !rst_n || lb_eb_read[0].valid == read_delay_q[LB_READ_LATENCY-1]
  );

  for (genvar l = 1; l < NUM_LANES; l++) begin : g_lane
    answers_in_lock_step: assume property (
      @(posedge clk) lb_eb_read[l].valid == lb_eb_read[0].valid
    );
  end : g_lane

  // EVENT ACCOUNTING
  // Popped events whose descriptor is not yet pushed
  logic [PENDING_W-1:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PENDING_W'(eb_tt_accept_pop) - PENDING_W'(eb_dr_desc_push);
    end
  end

  pop_only_valid: assert property (
    @(posedge clk) !rst_n || !eb_tt_accept_pop || tt_eb_accept_valid
  );

  push_of_popped_event: assert property (
    @(posedge clk) !rst_n || !eb_dr_desc_push || pending_q != '0
  );

  pending_within_depth: assert property (
    @(posedge clk) !rst_n || int'(pending_q) <= EVENT_DEPTH + 1
  );

  // Every popped event is in the event queue, captured, or being pushed
  logic pending_all_held;

  assign pending_all_held = pending_q == PENDING_W'(u_eb.event_count)
      + PENDING_W'(u_eb.desc_valid_q) + PENDING_W'(u_eb.desc_push_q);

  pending_held: assert property (@(posedge clk) !rst_n || pending_all_held);

  event_queue_within_depth: assert property (
    @(posedge clk) !rst_n || int'(u_eb.event_count) <= EVENT_DEPTH
  );

  // TRACKED POP
  // One popped accept, picked by a free input, is followed to its descriptor.
  // Its push is the one that finds no earlier event left unpushed, so push
  // number n carries pop number n for every n.
  typedef struct packed {
    logic [EVENT_ID_W-1:0] event_id;
    logic [BCID_W-1:0]     bcid;
    logic [ORBIT_W-1:0]    orbit;
    logic [WINDOW_W-1:0]   window_m1;
    logic [OFFSET_W-1:0]   offset_mag;
    logic                  keep_all;
    logic                  dropped_before;
  } fields_t;

  fields_t              popped;
  fields_t              pushed;
  fields_t              tracked_fields_q;
  logic                 tracked_q;
  logic [PENDING_W-1:0] ahead_q;  // earlier events not yet pushed
  logic                 track_start;
  logic                 tracked_push;

  always_comb begin
    popped.event_id = tt_eb_accept.event_id;
    popped.bcid = tt_eb_accept.bcid;
    popped.orbit = tt_eb_accept.orbit;
    popped.window_m1 = tt_eb_accept.window_m1;
    popped.offset_mag = (tt_eb_accept.offset_mag > tt_eb_accept.window_m1)
        ? tt_eb_accept.window_m1
        : tt_eb_accept.offset_mag;
    popped.keep_all = tt_eb_accept.keep_all;
    popped.dropped_before = tt_eb_accept.dropped_before;
  end

  always_comb begin
    pushed.event_id = eb_dr_desc.event_id;
    pushed.bcid = eb_dr_desc.bcid;
    pushed.orbit = eb_dr_desc.orbit;
    pushed.window_m1 = eb_dr_desc.window_m1;
    pushed.offset_mag = eb_dr_desc.offset_mag;
    pushed.keep_all = eb_dr_desc.keep_all;
    pushed.dropped_before = eb_dr_desc.dropped_before;
  end

  assign track_start = eb_tt_accept_pop && track_pop && !tracked_q;
  assign tracked_push = tracked_q && eb_dr_desc_push && ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      tracked_fields_q <= '0;
      ahead_q <= '0;
    end else if (track_start) begin
      tracked_q <= 1'b1;
      tracked_fields_q <= popped;
      ahead_q <= pending_q - PENDING_W'(eb_dr_desc_push);
    end else if (tracked_push) begin
      tracked_q <= 1'b0;
    end else if (tracked_q && eb_dr_desc_push) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // Where the tracked event sits: the event queue slot behind the older
  // events still queued, then the captured descriptor fields
  localparam int POINTER_W = (EVENT_DEPTH > 1) ? $clog2(EVENT_DEPTH) : 1;

  typedef struct packed {
    accept_entry_t       entry;
    logic [OFFSET_W-1:0] off;
  } queued_event_t;

  logic                 in_descriptor;
  logic [PENDING_W-1:0] queued_ahead;
  logic [POINTER_W-1:0] tracked_slot;
  queued_event_t        slot_event;
  fields_t              slot;
  fields_t              captured;

  assign in_descriptor = u_eb.desc_valid_q || u_eb.desc_push_q;
  assign queued_ahead = ahead_q - PENDING_W'(in_descriptor);
  assign tracked_slot = POINTER_W'(u_eb.u_event_fifo.read_pointer_q + POINTER_W'(queued_ahead));
  assign slot_event = queued_event_t'(u_eb.u_event_fifo.entry_q[tracked_slot]);

  always_comb begin
    slot.event_id = slot_event.entry.event_id;
    slot.bcid = slot_event.entry.bcid;
    slot.orbit = slot_event.entry.orbit;
    slot.window_m1 = slot_event.entry.window_m1;
    slot.offset_mag = slot_event.off;
    slot.keep_all = slot_event.entry.keep_all;
    slot.dropped_before = slot_event.entry.dropped_before;
    captured.event_id = u_eb.desc_info_q.entry.event_id;
    captured.bcid = u_eb.desc_info_q.entry.bcid;
    captured.orbit = u_eb.desc_info_q.entry.orbit;
    captured.window_m1 = u_eb.desc_info_q.entry.window_m1;
    captured.offset_mag = u_eb.desc_info_q.off;
    captured.keep_all = u_eb.desc_info_q.entry.keep_all;
    captured.dropped_before = u_eb.desc_info_q.entry.dropped_before;
  end

  // The steps are proved as one property, so that each serves the solver as
  // a lemma for the others
  logic tracked_in_its_slot;
  logic tracked_captured;
  logic tracked_pushed_in_turn;
  logic tracked_still_pending;

  assign tracked_in_its_slot = !tracked_q || (ahead_q == '0 && in_descriptor)
      || (PENDING_W'(u_eb.event_count) > queued_ahead && slot == tracked_fields_q);
  assign tracked_captured = !tracked_q || !(ahead_q == '0 && in_descriptor)
      || captured == tracked_fields_q;
  assign tracked_pushed_in_turn = !tracked_push || pushed == tracked_fields_q;
  assign tracked_still_pending = !tracked_q || ahead_q < pending_q;

  logic queue_pointers_agree;

  assign queue_pointers_agree = u_eb.u_event_fifo.write_pointer_q
      == POINTER_W'(u_eb.u_event_fifo.read_pointer_q + POINTER_W'(u_eb.u_event_fifo.count_q));

  tracked_event_in_order: assert property (
    @(posedge clk) !rst_n
        || (tracked_in_its_slot && tracked_captured && tracked_pushed_in_turn
            && tracked_still_pending && pending_all_held && queue_pointers_agree
            && !(in_descriptor && u_eb.desc_capture))
  );

endmodule
