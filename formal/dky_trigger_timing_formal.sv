// Formal harness for the accept queue and outstanding count of trigger timing.
module dky_trigger_timing_formal
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 7,
  parameter int LATENCY_DEPTH = 16,
  parameter int ACCEPT_DEPTH  = 4,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic [PHASE_W-1:0]               pl_tt_phase,
  input logic                             pl_tt_capture,
  input logic                             pl_tt_start,
  input logic                             pl_tt_strobe_ok,
  input logic                             pl_tt_fcmd_bcr,
  input logic                             pl_tt_fcmd_ecr,
  input logic                             pl_tt_fcmd_resync,
  input logic                             pl_tt_fcmd_cal,
  input logic                             pl_tt_fcmd_l1a,
  input run_mode_e                        cfg_tt_mode,
  input trig_cfg_t                        cfg_tt_trig,
  input logic [NUM_LANES-1:0][FILL_W-1:0] lb_tt_fill,
  input logic [NUM_LANES-1:0]             lb_tt_writing,
  input logic                             lf_tt_frame_done,
  input logic                             lf_tt_frame_of,
  input logic                             eb_tt_accept_pop,
  input logic                             track_accept
);

  localparam int OPEN_W = OUTSTANDING_W;
  localparam logic [OPEN_W-1:0] OPEN_LIMIT = OPEN_W'(ACCEPT_DEPTH);
  localparam int BUFFER_CROSSINGS = buffer_crossings(LATENCY_DEPTH);
  localparam int COUNT_W = $clog2(ACCEPT_DEPTH + 1);
  localparam int POINTER_W = (ACCEPT_DEPTH > 1) ? $clog2(ACCEPT_DEPTH) : 1;

  xing_info_t                 tt_all_xing;
  logic                       tt_lane_ped_cal_gate;
  logic [6:0]                 tt_lane_ped_bcid;
  accept_entry_t              tt_eb_accept;
  logic                       tt_eb_accept_valid;
  trig_events_t               tt_cfg_events;
  logic [OUTSTANDING_W-1:0]   tt_cfg_outstanding;
  logic                       tt_cfg_of_outstanding;
  logic [EVENT_ID_W-1:0]      tt_cfg_event_count;
  logic                       cal_inject;

  dky_trigger_timing #(
    .NUM_CHANNELS  (NUM_CHANNELS),
    .LATENCY_DEPTH (LATENCY_DEPTH),
    .ACCEPT_DEPTH  (ACCEPT_DEPTH)
  ) u_tt (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .test_mode             (1'b0),
    .pl_tt_phase           (pl_tt_phase),
    .pl_tt_capture         (pl_tt_capture),
    .pl_tt_start           (pl_tt_start),
    .pl_tt_strobe_ok       (pl_tt_strobe_ok),
    .pl_tt_fcmd_bcr        (pl_tt_fcmd_bcr),
    .pl_tt_fcmd_ecr        (pl_tt_fcmd_ecr),
    .pl_tt_fcmd_resync     (pl_tt_fcmd_resync),
    .pl_tt_fcmd_cal        (pl_tt_fcmd_cal),
    .pl_tt_fcmd_l1a        (pl_tt_fcmd_l1a),
    .cfg_tt_mode           (cfg_tt_mode),
    .cfg_tt_trig           (cfg_tt_trig),
    .lb_tt_fill            (lb_tt_fill),
    .lb_tt_writing         (lb_tt_writing),
    .lf_tt_frame_done      (lf_tt_frame_done),
    .lf_tt_frame_of        (lf_tt_frame_of),
    .eb_tt_accept_pop      (eb_tt_accept_pop),
    .tt_all_xing           (tt_all_xing),
    .tt_lane_ped_cal_gate  (tt_lane_ped_cal_gate),
    .tt_lane_ped_bcid      (tt_lane_ped_bcid),
    .tt_eb_accept          (tt_eb_accept),
    .tt_eb_accept_valid    (tt_eb_accept_valid),
    .tt_cfg_events         (tt_cfg_events),
    .tt_cfg_outstanding    (tt_cfg_outstanding),
    .tt_cfg_of_outstanding (tt_cfg_of_outstanding),
    .tt_cfg_event_count    (tt_cfg_event_count),
    .cal_inject            (cal_inject)
  );

  // The accept decision, its ID and the queue handshake are internal
  logic                  accept;
  logic [EVENT_ID_W-1:0] accept_id;
  logic                  queue_push;
  logic [EVENT_ID_W-1:0] queue_push_id;
  logic                  queue_full;
  logic [OPEN_W-1:0]     queue_count;
  logic [BCID_W-1:0]     accept_bcid;
  logic [ORBIT_W-1:0]    accept_orbit;
  logic [LB_XING_W-1:0]  accept_xing_addr;
  logic                  gate_open;

  assign accept = u_tt.accept_now;
  assign accept_id = u_tt.eval_id_q;
  assign accept_bcid = u_tt.eval_bcid_q;
  assign accept_orbit = u_tt.eval_orbit_q;
  assign accept_xing_addr = u_tt.eval_xing_addr_q;
  assign queue_push = u_tt.entry2_valid_q;
  assign queue_push_id = u_tt.entry_push.event_id;
  assign queue_full = u_tt.queue_full;
  assign queue_count = OPEN_W'(u_tt.queue_count);
  assign gate_open = u_tt.queue_gate_open;

  // EVENT ACCOUNTING
  logic [OPEN_W-1:0] queued_q;  // accepted, not yet popped
  logic [OPEN_W-1:0] building_q;  // popped, frame not yet done
  logic [OPEN_W-1:0] open_q;  // accepted, frame not yet done

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
      building_q <= '0;
      open_q <= '0;
    end else begin
      queued_q <= queued_q + OPEN_W'(accept) - OPEN_W'(eb_tt_accept_pop);
      building_q <= building_q + OPEN_W'(eb_tt_accept_pop) - OPEN_W'(lf_tt_frame_done);
      open_q <= open_q + OPEN_W'(accept) - OPEN_W'(lf_tt_frame_done);
    end
  end

  // ENVIRONMENT
  // The solver starts from any state, so the first cycle must be in reset
  logic started_q = 1'b0;
  logic capture_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= 1'b0;
    end else begin
      capture_q <= pl_tt_capture;
    end
  end

  reset_first: assume property (@(posedge clk) started_q || !rst_n);
  start_after_capture: assume property (@(posedge clk) pl_tt_start == capture_q);
  pop_needs_entry: assume property (@(posedge clk) !eb_tt_accept_pop || tt_eb_accept_valid);
  done_needs_popped_event: assume property (@(posedge clk) !lf_tt_frame_done || building_q != '0);

  // ACCEPT PIPELINE
  // An accepted event reaches the queue two cycles after its decision
  logic                  accept_1_q;
  logic                  accept_2_q;
  logic [EVENT_ID_W-1:0] accept_id_1_q;
  logic [EVENT_ID_W-1:0] accept_id_2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_1_q <= 1'b0;
      accept_2_q <= 1'b0;
      accept_id_1_q <= '0;
      accept_id_2_q <= '0;
    end else begin
      accept_1_q <= accept;
      accept_2_q <= accept_1_q;
      accept_id_1_q <= accept_id;
      accept_id_2_q <= accept_id_1_q;
    end
  end

  // OUTSTANDING
  outstanding_limit: assert property (
    @(posedge clk) !rst_n || tt_cfg_outstanding <= OPEN_LIMIT
  );

  outstanding_counts_open_events: assert property (
    @(posedge clk) !rst_n || tt_cfg_outstanding == open_q
  );

  all_done_outstanding_zero: assert property (
    @(posedge clk) !rst_n || open_q != '0 || tt_cfg_outstanding == '0
  );

  // QUEUE
  push_follows_accept: assert property (@(posedge clk) !rst_n || queue_push == accept_2_q);

  push_carries_accept_id: assert property (
    @(posedge clk) !rst_n || !accept_2_q || queue_push_id == accept_id_2_q
  );

  no_push_when_full: assert property (@(posedge clk) !rst_n || !(queue_push && queue_full));

  queue_holds_every_accept: assert property (
    @(posedge clk) !rst_n
        || int'(queue_count) + int'(accept_1_q) + int'(accept_2_q) == int'(queued_q)
  );

  // TRACKED ACCEPT
  // One accept, picked by a free input, is followed from its decision to its
  // pop and on to its frame done. Its pop is the one that finds no earlier
  // accept left unpopped, so pop number n returns accept number n for every n.
  typedef struct packed {
    logic [EVENT_ID_W-1:0] event_id;
    logic [BCID_W-1:0]     bcid;
    logic [ORBIT_W-1:0]    orbit;
    logic [LB_XING_W-1:0]  xing_addr;
    logic [WINDOW_W-1:0]   window_m1;
    logic [OFFSET_W-1:0]   offset_mag;
    logic                  keep_all;
  } decision_t;

  logic [LATENCY_W-1:0] latency;
  logic                 before_t0;
  decision_t            decision;
  decision_t            head;

  always_comb begin
    latency = cfg_tt_trig.latency;
    if (int'(cfg_tt_trig.latency) < 16) begin
      latency = LATENCY_W'(16);
    end else if (int'(cfg_tt_trig.latency) > LATENCY_DEPTH) begin
      latency = LATENCY_W'(LATENCY_DEPTH);
    end
  end

  // The triggered crossing t0 lies L crossings back, in the previous orbit
  // when the BCID is below L
  assign before_t0 = int'(accept_bcid) < int'(latency);

  always_comb begin
    decision.event_id = accept_id;
    decision.bcid = before_t0
        ? BCID_W'(int'(accept_bcid) + int'(cfg_tt_trig.orbit_len) - int'(latency))
        : BCID_W'(int'(accept_bcid) - int'(latency));
    decision.orbit = before_t0 ? accept_orbit - 1'b1 : accept_orbit;
    decision.xing_addr = (int'(accept_xing_addr) < int'(latency))
        ? LB_XING_W'(int'(accept_xing_addr) + BUFFER_CROSSINGS - int'(latency))
        : LB_XING_W'(int'(accept_xing_addr) - int'(latency));
    decision.window_m1 = cfg_tt_trig.window_m1;
    decision.offset_mag = (cfg_tt_trig.offset_mag > cfg_tt_trig.window_m1)
        ? cfg_tt_trig.window_m1
        : cfg_tt_trig.offset_mag;
    decision.keep_all = cfg_tt_trig.keep_all;
  end

  always_comb begin
    head.event_id = tt_eb_accept.event_id;
    head.bcid = tt_eb_accept.bcid;
    head.orbit = tt_eb_accept.orbit;
    head.xing_addr = tt_eb_accept.xing_addr;
    head.window_m1 = tt_eb_accept.window_m1;
    head.offset_mag = tt_eb_accept.offset_mag;
    head.keep_all = tt_eb_accept.keep_all;
  end

  logic              queued_tracked_q;  // accepted, not yet popped
  logic              building_tracked_q;  // popped, frame not yet done
  logic [1:0]        pipe_tracked_q;  // on its way to the queue
  decision_t         tracked_q;
  logic [OPEN_W-1:0] ahead_q;  // earlier accepts not yet popped
  logic [OPEN_W-1:0] done_ahead_q;  // earlier events with no frame done yet
  logic              track_start;
  logic              tracked_pop;
  logic              tracked_done;

  assign track_start = accept && track_accept && !queued_tracked_q && !building_tracked_q;
  assign tracked_pop = queued_tracked_q && eb_tt_accept_pop && ahead_q == '0;
  assign tracked_done = building_tracked_q && lf_tt_frame_done && done_ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_tracked_q <= 1'b0;
      building_tracked_q <= 1'b0;
      pipe_tracked_q <= '0;
      tracked_q <= '0;
      ahead_q <= '0;
      done_ahead_q <= '0;
    end else begin
      pipe_tracked_q <= {pipe_tracked_q[0], track_start};
      if (track_start) begin
        queued_tracked_q <= 1'b1;
        tracked_q <= decision;
        ahead_q <= queued_q - OPEN_W'(eb_tt_accept_pop);
      end else if (tracked_pop) begin
        queued_tracked_q <= 1'b0;
        building_tracked_q <= 1'b1;
        done_ahead_q <= building_q - OPEN_W'(lf_tt_frame_done);
      end else if (queued_tracked_q && eb_tt_accept_pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (tracked_done) begin
        building_tracked_q <= 1'b0;
      end else if (building_tracked_q && lf_tt_frame_done) begin
        done_ahead_q <= done_ahead_q - 1'b1;
      end
    end
  end

  // Where the tracked accept sits: the entry stages, then the queue slot
  // that is ahead_q places behind the head
  logic [LATENCY_W-1:0] tracked_latency_q;
  logic [BCID_W-1:0]    tracked_bcid_q;
  logic [ORBIT_W-1:0]   tracked_orbit_q;
  logic [LB_XING_W-1:0] tracked_xing_addr_q;
  logic [BCID_W-1:0]    tracked_orbit_len_q;
  logic [POINTER_W-1:0] tracked_slot;
  decision_t            slot;
  decision_t            pushed;
  accept_entry_t        slot_entry;

  always_ff @(posedge clk) begin
    if (track_start) begin
      tracked_latency_q <= latency;
      tracked_bcid_q <= accept_bcid;
      tracked_orbit_q <= accept_orbit;
      tracked_xing_addr_q <= accept_xing_addr;
      tracked_orbit_len_q <= cfg_tt_trig.orbit_len;
    end
  end

  assign tracked_slot = POINTER_W'(u_tt.u_accept_queue.read_pointer_q + POINTER_W'(ahead_q));
  assign slot_entry = accept_entry_t'(u_tt.u_accept_queue.entry_q[tracked_slot]);

  always_comb begin
    slot.event_id = slot_entry.event_id;
    slot.bcid = slot_entry.bcid;
    slot.orbit = slot_entry.orbit;
    slot.xing_addr = slot_entry.xing_addr;
    slot.window_m1 = slot_entry.window_m1;
    slot.offset_mag = slot_entry.offset_mag;
    slot.keep_all = slot_entry.keep_all;
    pushed.event_id = u_tt.entry_push.event_id;
    pushed.bcid = u_tt.entry_push.bcid;
    pushed.orbit = u_tt.entry_push.orbit;
    pushed.xing_addr = u_tt.entry_push.xing_addr;
    pushed.window_m1 = u_tt.entry_push.window_m1;
    pushed.offset_mag = u_tt.entry_push.offset_mag;
    pushed.keep_all = u_tt.entry_push.keep_all;
  end

  // The steps are proved as one property, so that each serves the solver as
  // a lemma for the others
  logic tracked_in_stage_1;
  logic tracked_pushed_with_decision;
  logic tracked_in_its_slot;
  logic tracked_popped_in_turn;
  logic queue_holds_all;
  logic queue_pointers_agree;
  logic accounts_agree;

  assign tracked_in_stage_1 = !pipe_tracked_q[0]
      || (u_tt.entry1_valid_q
          && u_tt.entry1_id_q == tracked_q.event_id
          && u_tt.entry1_bcid_q == tracked_bcid_q
          && u_tt.entry1_orbit_q == tracked_orbit_q
          && u_tt.entry1_xing_addr_q == tracked_xing_addr_q
          && u_tt.entry1_latency_q == tracked_latency_q
          && u_tt.entry1_orbit_len_q == tracked_orbit_len_q
          && u_tt.entry1_window_m1_q == tracked_q.window_m1
          && u_tt.entry1_offset_q == tracked_q.offset_mag
          && u_tt.entry1_keep_all_q == tracked_q.keep_all);
  assign tracked_pushed_with_decision = !pipe_tracked_q[1] || (queue_push && pushed == tracked_q);
  assign tracked_in_its_slot = !queued_tracked_q || pipe_tracked_q != '0
      || (queue_count > ahead_q && slot == tracked_q);
  assign tracked_popped_in_turn = !tracked_pop || head == tracked_q;
  assign queue_holds_all = int'(queue_count) + int'(accept_1_q) + int'(accept_2_q)
      == int'(queued_q);
  assign accounts_agree = int'(open_q) == int'(queued_q) + int'(building_q)
      && queued_q <= OPEN_LIMIT && building_q <= OPEN_LIMIT
      && accept_1_q == u_tt.entry1_valid_q && accept_2_q == u_tt.entry2_valid_q
      && (!pipe_tracked_q[0] || accept_1_q) && (!pipe_tracked_q[1] || accept_2_q)
      && (!queued_tracked_q || ahead_q < queued_q)
      && (!building_tracked_q || done_ahead_q < building_q);
  assign queue_pointers_agree = u_tt.u_accept_queue.write_pointer_q
      == POINTER_W'(u_tt.u_accept_queue.read_pointer_q + POINTER_W'(u_tt.u_accept_queue.count_q));

  tracked_accept_in_order: assert property (
    @(posedge clk) !rst_n
        || (tracked_in_stage_1 && tracked_pushed_with_decision && tracked_in_its_slot
            && tracked_popped_in_turn && queue_holds_all && queue_pointers_agree
            && tt_cfg_outstanding == open_q && accounts_agree)
  );

  // Nothing younger than the tracked accept can be ahead of it in the entry stages
  tracked_ahead_in_entry_stages: assert property (
    @(posedge clk) !rst_n || !queued_tracked_q
        || (pipe_tracked_q[0] ? ahead_q == queued_q - 1'b1
            : !pipe_tracked_q[1] || ahead_q == queued_q - 1'b1 - OPEN_W'(accept_1_q))
  );

  tracked_outstanding_until_done: assert property (
    @(posedge clk) !rst_n || !building_tracked_q || tt_cfg_outstanding > done_ahead_q
  );

  tracked_outstanding_while_queued: assert property (
    @(posedge clk) !rst_n || !queued_tracked_q || tt_cfg_outstanding > ahead_q
  );

  // QUEUE CLOCK GATE
  // The gate is held open here, and the proof shows that closing it in the
  // cycles where its enable is low would leave every queue flop unchanged.
  // The slots load only on a push, which opens the gate, so the count and the
  // pointers stand for the whole queue.
  logic                     closed_q;
  logic [COUNT_W-1:0]       closed_count_q;
  logic [POINTER_W-1:0]     closed_read_q;
  logic [POINTER_W-1:0]     closed_write_q;

  always_ff @(posedge clk) begin
    closed_q <= rst_n && !gate_open;
    closed_count_q <= u_tt.u_accept_queue.count_q;
    closed_read_q <= u_tt.u_accept_queue.read_pointer_q;
    closed_write_q <= u_tt.u_accept_queue.write_pointer_q;
  end

  gate_open_on_change: assert property (
    @(posedge clk) !rst_n || !(queue_push || eb_tt_accept_pop) || gate_open
  );

  queue_holds_while_closed: assert property (
    @(posedge clk) !rst_n || !closed_q
        || (u_tt.u_accept_queue.count_q == closed_count_q
            && u_tt.u_accept_queue.read_pointer_q == closed_read_q
            && u_tt.u_accept_queue.write_pointer_q == closed_write_q)
  );

endmodule
