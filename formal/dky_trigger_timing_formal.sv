// Formal harness for the accept queue and outstanding count of trigger timing.
module dky_trigger_timing_formal
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 7,
  parameter int LATENCY_DEPTH = 16,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic [PHASE_W-1:0]               pl_tt_phase,
  input logic                             pl_tt_capture,
  input logic                             pl_tt_start,
  input logic                             pl_tt_strobe_ok,
  input logic                             fcmd_bcr,
  input logic                             fcmd_ecr,
  input logic                             fcmd_resync,
  input logic                             fcmd_cal,
  input logic                             fcmd_l1a,
  input run_mode_e                        cfg_tt_mode,
  input trig_cfg_t                        cfg_tt_trig,
  input logic [NUM_LANES-1:0][FILL_W-1:0] lb_tt_fill,
  input logic [NUM_LANES-1:0]             lb_tt_writing,
  input logic                             lf_tt_frame_done,
  input logic                             eb_tt_accept_pop
);

  localparam int OPEN_W = OUTSTANDING_W;
  localparam logic [OPEN_W-1:0] OPEN_LIMIT = OPEN_W'(MAX_OUTSTANDING);

  xing_info_t                 tt_all_xing;
  logic                       tt_lane_ped_cal_gate;
  logic [6:0]                 tt_lane_ped_bcid;
  accept_entry_t              tt_eb_accept;
  logic                       tt_eb_accept_valid;
  trig_events_t               tt_cfg_events;
  logic [OUTSTANDING_W-1:0]   tt_cfg_outstanding;
  logic [EVENT_ID_W-1:0]      tt_cfg_event_count;
  logic                       cal_inject;

  dky_trigger_timing #(
    .NUM_CHANNELS  (NUM_CHANNELS),
    .LATENCY_DEPTH (LATENCY_DEPTH)
  ) u_tt (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pl_tt_phase          (pl_tt_phase),
    .pl_tt_capture        (pl_tt_capture),
    .pl_tt_start          (pl_tt_start),
    .pl_tt_strobe_ok      (pl_tt_strobe_ok),
    .fcmd_bcr             (fcmd_bcr),
    .fcmd_ecr             (fcmd_ecr),
    .fcmd_resync          (fcmd_resync),
    .fcmd_cal             (fcmd_cal),
    .fcmd_l1a             (fcmd_l1a),
    .cfg_tt_mode          (cfg_tt_mode),
    .cfg_tt_trig          (cfg_tt_trig),
    .lb_tt_fill           (lb_tt_fill),
    .lb_tt_writing        (lb_tt_writing),
    .lf_tt_frame_done     (lf_tt_frame_done),
    .eb_tt_accept_pop     (eb_tt_accept_pop),
    .tt_all_xing          (tt_all_xing),
    .tt_lane_ped_cal_gate (tt_lane_ped_cal_gate),
    .tt_lane_ped_bcid     (tt_lane_ped_bcid),
    .tt_eb_accept         (tt_eb_accept),
    .tt_eb_accept_valid   (tt_eb_accept_valid),
    .tt_cfg_events        (tt_cfg_events),
    .tt_cfg_outstanding   (tt_cfg_outstanding),
    .tt_cfg_event_count   (tt_cfg_event_count),
    .cal_inject           (cal_inject)
  );

  // The accept decision, its ID and the queue handshake are internal
  logic                  accept;
  logic [EVENT_ID_W-1:0] accept_id;
  logic                  queue_push;
  logic [EVENT_ID_W-1:0] queue_push_id;
  logic                  queue_full;
  logic [OPEN_W-1:0]     queue_count;

  assign accept = u_tt.accept_now;
  assign accept_id = u_tt.eval_id_q;
  assign queue_push = u_tt.entry2_valid_q;
  assign queue_push_id = u_tt.entry_push.event_id;
  assign queue_full = u_tt.queue_full;
  assign queue_count = u_tt.queue_count;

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
        || queue_count + OPEN_W'(accept_1_q) + OPEN_W'(accept_2_q) == queued_q
  );

endmodule
