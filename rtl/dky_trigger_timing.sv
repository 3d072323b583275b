// Crossing counters, fast commands, L1A accept and the accept queue.
module dky_trigger_timing
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 128,
  parameter int LATENCY_DEPTH = 512,
  parameter int ACCEPT_DEPTH  = MAX_OUTSTANDING,  // queue entries and outstanding limit
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             test_mode,
  /* verilator lint_off UNUSEDSIGNAL */  // crossing edges come from capture and start
  input  logic [PHASE_W-1:0]               pl_tt_phase,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                             pl_tt_capture,
  input  logic                             pl_tt_start,
  input  logic                             pl_tt_strobe_ok,
  input  logic                             pl_tt_fcmd_bcr,
  input  logic                             pl_tt_fcmd_ecr,
  input  logic                             pl_tt_fcmd_resync,
  input  logic                             pl_tt_fcmd_cal,
  input  logic                             pl_tt_fcmd_l1a,
  input  run_mode_e                        cfg_tt_mode,
  input  trig_cfg_t                        cfg_tt_trig,
  input  logic [NUM_LANES-1:0][FILL_W-1:0] lb_tt_fill,
  input  logic [NUM_LANES-1:0]             lb_tt_writing,
  input  logic                             lf_tt_frame_done,
  input  logic                             lf_tt_frame_of,
  input  logic                             eb_tt_accept_pop,
  output xing_info_t                       tt_all_xing,
  output logic                             tt_ic_skip_natural,
  output logic                             tt_ic_skip_preset,
  output logic                             tt_lane_ped_cal_gate,
  output logic [6:0]                       tt_lane_ped_bcid,
  output accept_entry_t                    tt_eb_accept,
  output logic                             tt_eb_accept_valid,
  output trig_events_t                     tt_cfg_events,
  output logic [OUTSTANDING_W-1:0]         tt_cfg_outstanding,
  output logic                             tt_cfg_of_outstanding,
  output logic [EVENT_ID_W-1:0]            tt_cfg_event_count,
  output logic                             cal_inject
);

  localparam int BUFFER_CROSSINGS = buffer_crossings(LATENCY_DEPTH);
  localparam logic [LB_XING_W-1:0] XING_LAST = LB_XING_W'(BUFFER_CROSSINGS - 1);
  localparam logic [LB_XING_W:0] XING_MODULUS = (LB_XING_W + 1)'(BUFFER_CROSSINGS);
  localparam logic [LATENCY_W-1:0] LATENCY_MIN = LATENCY_W'(16);
  localparam logic [LATENCY_W-1:0] LATENCY_MAX = LATENCY_W'(LATENCY_DEPTH);
  localparam int PED_DELAY = D_GATE;
  localparam int PED_BCID_W = 7;
  localparam int SINCE_W = SPACING_W + 1;
  localparam logic [SINCE_W-1:0] SINCE_NONE = '1;  // no accept since reset or RESYNC
  localparam logic [OUTSTANDING_W-1:0] OUTSTANDING_FULL = OUTSTANDING_W'(ACCEPT_DEPTH);
  localparam int BCID_DIFF_W = BCID_W + 1;
  localparam int XDIFF_W = LB_XING_W + 1;
  localparam int THR_W = FILL_W + 1;
  localparam logic [THR_W-1:0] COVER_BIAS = THR_W'(D_KEEP);
  localparam int ACCEPT_W = $bits(accept_entry_t);
  localparam int QUEUE_COUNT_W = $clog2(ACCEPT_DEPTH + 1);

  typedef struct packed {
    logic [PED_BCID_W-1:0] bcid;
    logic                  cal_gate;
  } ped_info_t;

  // FAST COMMANDS OF THE CAPTURE
  logic cmd_resync;
  logic cmd_bcr;
  logic cmd_ecr;
  logic cmd_cal;
  logic cmd_l1a;

  assign cmd_resync = pl_tt_capture && pl_tt_strobe_ok && pl_tt_fcmd_resync;
  assign cmd_bcr = pl_tt_capture && pl_tt_strobe_ok && pl_tt_fcmd_bcr && !pl_tt_fcmd_resync;
  assign cmd_ecr = pl_tt_capture && pl_tt_strobe_ok && pl_tt_fcmd_ecr;
  assign cmd_cal = pl_tt_capture && pl_tt_strobe_ok && pl_tt_fcmd_cal;
  assign cmd_l1a = pl_tt_capture && pl_tt_strobe_ok && pl_tt_fcmd_l1a;

  // CROSSING COUNTERS
  xing_info_t          xing_q;
  logic                first_q;
  logic [BCID_W-1:0]   bcid_plus_q;
  logic [ORBIT_W-1:0]  orbit_plus_q;
  logic                bcid_wrap;
  logic [BCID_W-1:0]   bcid_natural;
  logic [ORBIT_W-1:0]  orbit_natural;
  logic [BCID_W-1:0]   bcid_capture;
  logic [BCID_W-1:0]   bcid_natural_next;
  logic [BCID_W-1:0]   bcid_preset_next;
  logic [BCID_W-1:0]   bcid_plus_capture;
  logic [ORBIT_W-1:0]  orbit_natural_next;
  logic [ORBIT_W-1:0]  orbit_capture;
  logic [ORBIT_W-1:0]  orbit_plus_capture;
  logic [LB_XING_W-1:0] xing_addr_capture;
  logic                bcr_misaligned;
  logic [OUTSTANDING_W-1:0] outstanding_q;

  // The increments are kept as sums of their own. Otherwise synthesis folds the
  // capture enable and the command select back into their carry chains.
  (* keep *) logic [BCID_W-1:0]  bcid_plus_next;
  (* keep *) logic [ORBIT_W-1:0] orbit_held_next;
  (* keep *) logic [ORBIT_W-1:0] orbit_bcr_next;

  assign bcid_wrap = !first_q && (bcid_plus_q >= cfg_tt_trig.orbit_len);
  assign bcid_natural = bcid_wrap ? '0 : bcid_plus_q;
  assign orbit_natural = bcid_wrap ? orbit_plus_q : xing_q.orbit;
  assign bcr_misaligned = cmd_bcr && (bcid_natural != cfg_tt_trig.bcid_preset);

  always_comb begin
    bcid_capture = bcid_natural;
    orbit_capture = orbit_natural;
    if (cmd_resync) begin
      bcid_capture = cfg_tt_trig.bcid_preset;
      orbit_capture = '0;
    end else if (cmd_bcr) begin
      bcid_capture = cfg_tt_trig.bcid_preset;
      orbit_capture = orbit_plus_q;
    end
  end

  // The BCID and orbit increments are taken ahead of the command select, so the
  // late strobe only drives a multiplexer into bcid_plus_q and orbit_plus_q.
  assign bcid_plus_next = bcid_plus_q + 1'b1;
  assign bcid_natural_next = bcid_wrap ? BCID_W'(1) : bcid_plus_next;
  assign bcid_preset_next = cfg_tt_trig.bcid_preset + 1'b1;

  always_comb begin
    bcid_plus_capture = bcid_natural_next;
    if (cmd_resync || cmd_bcr) begin
      bcid_plus_capture = bcid_preset_next;
    end
  end

  // The orbit wrap selects between two increments, so that the compare with the
  // orbit length stays off the carry chain
  assign orbit_held_next = xing_q.orbit + 1'b1;
  assign orbit_bcr_next = orbit_plus_q + 1'b1;
  assign orbit_natural_next = bcid_wrap ? orbit_bcr_next : orbit_held_next;

  always_comb begin
    orbit_plus_capture = orbit_natural_next;
    if (cmd_resync) begin
      orbit_plus_capture = ORBIT_W'(1);
    end else if (cmd_bcr) begin
      orbit_plus_capture = orbit_bcr_next;
    end
  end

  assign xing_addr_capture = (first_q || xing_q.xing_addr == XING_LAST)
      ? '0
      : xing_q.xing_addr + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b1;
    end else if (pl_tt_capture) begin
      first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcid_plus_q <= '0;
      orbit_plus_q <= ORBIT_W'(1);
    end else if (pl_tt_capture) begin
      bcid_plus_q <= bcid_plus_capture;
      orbit_plus_q <= orbit_plus_capture;
    end
  end

  // SKIP DECISION
  // Both candidates of the captured BCID are tested from registers and settings
  // alone. The strobe and the commands only select one, here for the record and
  // in the input capture for its clock gate, so that the late path to the gate
  // stays inside that unit.
  logic [BCID_W-1:0] decim_mask;
  logic              skip_mode;
  logic              skip_capture;

  (* keep *) logic skip_natural;
  (* keep *) logic skip_preset;

  assign decim_mask = ~({BCID_W{1'b1}} << cfg_tt_trig.ped_decim);
  assign skip_mode = cfg_tt_mode == MODE_PEDESTAL;
  assign skip_natural = skip_mode && !bcid_wrap && ((bcid_plus_q & decim_mask) != '0);
  assign skip_preset = skip_mode && ((cfg_tt_trig.bcid_preset & decim_mask) != '0);
  assign skip_capture = (cmd_resync || cmd_bcr) ? skip_preset : skip_natural;

  assign tt_ic_skip_natural = skip_natural;
  assign tt_ic_skip_preset = skip_preset;

  // CALIBRATION
  logic                   cal_pending_q;
  logic [CAL_DELAY_W-1:0] cal_delay_q;
  logic [CAL_GATE_W-1:0]  cal_gate_left_q;
  logic                   cal_inject_q;
  logic                   cal_pending_now;
  logic [CAL_DELAY_W-1:0] cal_delay_now;
  logic                   cal_fire;
  logic                   cal_gate_capture;

  assign cal_pending_now = cmd_cal || cal_pending_q;
  assign cal_delay_now = cmd_cal ? cfg_tt_trig.cal_delay : cal_delay_q;
  assign cal_fire = cal_pending_now && (cal_delay_now == '0);
  assign cal_gate_capture = cal_fire ? (cfg_tt_trig.cal_gate_len != '0) : (cal_gate_left_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_pending_q <= 1'b0;
      cal_delay_q <= '0;
    end else if (pl_tt_capture) begin
      cal_pending_q <= cal_pending_now && !cal_fire;
      cal_delay_q <= cal_fire ? '0 : cal_delay_now - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_gate_left_q <= '0;
    end else if (pl_tt_capture) begin
      if (cal_fire) begin
        cal_gate_left_q <= (cfg_tt_trig.cal_gate_len == '0) ? '0 : cfg_tt_trig.cal_gate_len - 1'b1;
      end else if (cal_gate_left_q != '0) begin
        cal_gate_left_q <= cal_gate_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_inject_q <= 1'b0;
    end else if (pl_tt_capture) begin
      cal_inject_q <= cal_fire;
    end
  end

  assign cal_inject = cal_inject_q;

  // CROSSING RECORD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_q <= '0;
    end else if (pl_tt_capture) begin
      xing_q.bcid <= bcid_capture;
      xing_q.orbit <= orbit_capture;
      xing_q.xing_addr <= xing_addr_capture;
      xing_q.mode <= cfg_tt_mode;
      xing_q.cal_gate <= cal_gate_capture;
      xing_q.back_end_active <= (cfg_tt_mode == MODE_RUN) || (outstanding_q != '0);
      xing_q.skip <= skip_capture;
      xing_q.tp_active <= (cfg_tt_mode == MODE_RUN) && cfg_tt_trig.tp_enable;
    end
  end

  assign tt_all_xing = xing_q;

  // PEDESTAL HISTORY
  ped_info_t [PED_DELAY-1:0] ped_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ped_history_q <= '0;
    end else if (pl_tt_capture) begin
      ped_history_q <= {
        ped_history_q[PED_DELAY-2:0],
        ped_info_t'({xing_q.bcid[PED_BCID_W-1:0], xing_q.cal_gate})
      };
    end
  end

  assign tt_lane_ped_bcid = ped_history_q[PED_DELAY-1].bcid;
  assign tt_lane_ped_cal_gate = ped_history_q[PED_DELAY-1].cal_gate;

  // EVENT COUNTER
  logic [EVENT_ID_W-1:0] event_count_q;
  logic [EVENT_ID_W-1:0] event_count_next;
  logic [EVENT_ID_W-1:0] event_count_d;
  logic [EVENT_ID_W-1:0] event_base;
  logic                  l1a_cap_q;
  logic [EVENT_ID_W-1:0] l1a_cap_id_q;

  // The fast commands come from the strobe late in the capture cycle, so the
  // increment is formed from the count alone and the commands only select.
  assign event_count_next = event_count_q + 1'b1;
  assign event_base = (cmd_resync || cmd_ecr) ? '0 : event_count_q;

  always_comb begin
    if (cmd_resync || cmd_ecr) begin
      event_count_d = EVENT_ID_W'(cmd_l1a);
    end else if (cmd_l1a) begin
      event_count_d = event_count_next;
    end else begin
      event_count_d = event_count_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_count_q <= '0;
    end else if (pl_tt_capture) begin
      event_count_q <= event_count_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1a_cap_q <= 1'b0;
      l1a_cap_id_q <= '0;
    end else if (pl_tt_capture) begin
      l1a_cap_q <= cmd_l1a;
      l1a_cap_id_q <= event_base;
    end
  end

  assign tt_cfg_event_count = event_count_q;

  // L1A SNAPSHOT AT PHASE 0
  // The decision waits one more cycle, because settings committed at stage 0
  // are seen from phase 1 of the new crossing on.
  logic                             eval_valid_q;
  logic [EVENT_ID_W-1:0]            eval_id_q;
  logic [BCID_W-1:0]                eval_bcid_q;
  logic [ORBIT_W-1:0]               eval_orbit_q;
  logic [LB_XING_W-1:0]             eval_xing_addr_q;
  run_mode_e                        eval_mode_q;
  logic [NUM_LANES-1:0][FILL_W-1:0] eval_fill_q;
  logic [NUM_LANES-1:0]             eval_writing_q;
  logic                             eval_ahead_q;  // next crossing already captured
  logic                             eval_ahead_resync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_valid_q <= 1'b0;
    end else begin
      eval_valid_q <= pl_tt_start && l1a_cap_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_id_q <= '0;
      eval_bcid_q <= '0;
      eval_orbit_q <= '0;
      eval_xing_addr_q <= '0;
      eval_mode_q <= MODE_OFF;
      eval_fill_q <= '0;
      eval_writing_q <= '0;
      eval_ahead_q <= 1'b0;
      eval_ahead_resync_q <= 1'b0;
    end else if (pl_tt_start) begin
      eval_id_q <= l1a_cap_id_q;
      eval_bcid_q <= xing_q.bcid;
      eval_orbit_q <= xing_q.orbit;
      eval_xing_addr_q <= xing_q.xing_addr;
      eval_mode_q <= xing_q.mode;
      eval_fill_q <= lb_tt_fill;
      eval_writing_q <= lb_tt_writing;
      eval_ahead_q <= pl_tt_capture;
      eval_ahead_resync_q <= cmd_resync;
    end
  end

  // L1A DECISION
  logic [SINCE_W-1:0]   since_accept_q;
  logic [SPACING_W-1:0] spacing_min;
  logic                 reject_mode;
  logic                 reject_full;
  logic                 reject_spacing;
  logic                 accept_now;
  logic                 reject_now;
  logic                 dropped_q;
  logic [LATENCY_W-1:0] latency_clamped;
  logic [OFFSET_W-1:0]  offset_clamped;

  assign spacing_min = (cfg_tt_trig.min_spacing == '0) ? SPACING_W'(1) : cfg_tt_trig.min_spacing;
  assign reject_mode = eval_mode_q != MODE_RUN;
  assign reject_full = !reject_mode && (outstanding_q == OUTSTANDING_FULL);
  assign reject_spacing = !reject_mode && !reject_full && (eval_ahead_q
      ? (since_accept_q <= SINCE_W'(spacing_min))
      : (since_accept_q < SINCE_W'(spacing_min)));
  assign accept_now = eval_valid_q && !reject_mode && !reject_full && !reject_spacing;
  assign reject_now = eval_valid_q && !accept_now;

  always_comb begin
    latency_clamped = cfg_tt_trig.latency;
    if (cfg_tt_trig.latency < LATENCY_MIN) begin
      latency_clamped = LATENCY_MIN;
    end else if (cfg_tt_trig.latency > LATENCY_MAX) begin
      latency_clamped = LATENCY_MAX;
    end
  end

  assign offset_clamped = (cfg_tt_trig.offset_mag > cfg_tt_trig.window_m1)
      ? cfg_tt_trig.window_m1
      : cfg_tt_trig.offset_mag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_accept_q <= SINCE_NONE;
    end else if (cmd_resync) begin
      since_accept_q <= SINCE_NONE;
    end else if (accept_now) begin
      if (eval_ahead_resync_q) begin
        since_accept_q <= SINCE_NONE;
      end else begin
        since_accept_q <= SINCE_W'(eval_ahead_q || pl_tt_capture);
      end
    end else if (pl_tt_capture && since_accept_q != SINCE_NONE) begin
      since_accept_q <= since_accept_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
    end else if (reject_now) begin
      dropped_q <= 1'b1;
    end else if (accept_now) begin
      dropped_q <= 1'b0;
    end
  end

  // OUTSTANDING EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (accept_now && !lf_tt_frame_done) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (lf_tt_frame_done && !accept_now) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  assign tt_cfg_outstanding = outstanding_q;

  // OUTSTANDING EVENTS WITH OF
  logic [OUTSTANDING_W-1:0] of_outstanding_q;
  logic                     of_accept;
  logic                     of_frame_done;

  assign of_accept = accept_now && cfg_tt_trig.of_enable;
  assign of_frame_done = lf_tt_frame_done && lf_tt_frame_of;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      of_outstanding_q <= '0;
    end else if (of_accept && !of_frame_done) begin
      of_outstanding_q <= of_outstanding_q + 1'b1;
    end else if (of_frame_done && !of_accept) begin
      of_outstanding_q <= of_outstanding_q - 1'b1;
    end
  end

  assign tt_cfg_of_outstanding = (of_outstanding_q != '0);

  // MONITOR EVENTS
  trig_events_t events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q.accept <= accept_now;
      events_q.reject_mode <= eval_valid_q && reject_mode;
      events_q.reject_full <= eval_valid_q && reject_full;
      events_q.reject_spacing <= eval_valid_q && reject_spacing;
      events_q.bcr_misaligned <= bcr_misaligned;
      events_q.strobe_phase_error <= 1'b0;
      events_q.phase_realign <= 1'b0;
    end
  end

  assign tt_cfg_events = events_q;

  // ENTRY STAGE 1
  logic                             entry1_valid_q;
  logic [EVENT_ID_W-1:0]            entry1_id_q;
  logic [BCID_W-1:0]                entry1_bcid_q;
  logic [ORBIT_W-1:0]               entry1_orbit_q;
  logic [LB_XING_W-1:0]             entry1_xing_addr_q;
  logic [LATENCY_W-1:0]             entry1_latency_q;
  logic [WINDOW_W-1:0]              entry1_window_m1_q;
  logic [OFFSET_W-1:0]              entry1_offset_q;
  logic                             entry1_keep_all_q;
  logic                             entry1_dropped_q;
  logic                             entry1_of_enable_q;
  logic                             entry1_of_records_only_q;
  logic [BCID_W-1:0]                entry1_orbit_len_q;
  logic [NUM_LANES-1:0][FILL_W-1:0] entry1_fill_q;
  logic [NUM_LANES-1:0]             entry1_writing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry1_valid_q <= 1'b0;
    end else begin
      entry1_valid_q <= accept_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry1_id_q <= '0;
      entry1_bcid_q <= '0;
      entry1_orbit_q <= '0;
      entry1_xing_addr_q <= '0;
      entry1_latency_q <= '0;
      entry1_window_m1_q <= '0;
      entry1_offset_q <= '0;
      entry1_keep_all_q <= 1'b0;
      entry1_dropped_q <= 1'b0;
      entry1_of_enable_q <= 1'b0;
      entry1_of_records_only_q <= 1'b0;
      entry1_orbit_len_q <= '0;
      entry1_fill_q <= '0;
      entry1_writing_q <= '0;
    end else if (accept_now) begin
      entry1_id_q <= eval_id_q;
      entry1_bcid_q <= eval_bcid_q;
      entry1_orbit_q <= eval_orbit_q;
      entry1_xing_addr_q <= eval_xing_addr_q;
      entry1_latency_q <= latency_clamped;
      entry1_window_m1_q <= cfg_tt_trig.window_m1;
      entry1_offset_q <= offset_clamped;
      entry1_keep_all_q <= cfg_tt_trig.keep_all;
      entry1_dropped_q <= dropped_q;
      entry1_of_enable_q <= cfg_tt_trig.of_enable;
      entry1_of_records_only_q <= cfg_tt_trig.of_records_only;
      entry1_orbit_len_q <= cfg_tt_trig.orbit_len;
      entry1_fill_q <= eval_fill_q;
      entry1_writing_q <= eval_writing_q;
    end
  end

  // ENTRY STAGE 2
  logic                             entry2_valid_q;
  logic [EVENT_ID_W-1:0]            entry2_id_q;
  logic [BCID_DIFF_W-1:0]           entry2_bcid_diff_q;
  logic [ORBIT_W-1:0]               entry2_orbit_q;
  logic [ORBIT_W-1:0]               entry2_orbit_m1_q;
  logic [XDIFF_W-1:0]               entry2_xing_diff_q;
  logic [WINDOW_W-1:0]              entry2_window_m1_q;
  logic [OFFSET_W-1:0]              entry2_offset_q;
  logic                             entry2_keep_all_q;
  logic                             entry2_dropped_q;
  logic                             entry2_of_enable_q;
  logic                             entry2_of_records_only_q;
  logic [BCID_W-1:0]                entry2_orbit_len_q;
  logic [NUM_LANES-1:0]             entry2_writing_q;
  logic [NUM_LANES-1:0]             entry2_covered_q;
  logic [THR_W-1:0]                 cover_thr;
  logic [NUM_LANES-1:0]             lane_covered;

  // A lane covers the window when its fill count reaches L + off - 6
  assign cover_thr = THR_W'(entry1_latency_q) + THR_W'(entry1_offset_q) - COVER_BIAS;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_covered[lane] = entry1_writing_q[lane] && (THR_W'(entry1_fill_q[lane]) >= cover_thr);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry2_valid_q <= 1'b0;
    end else begin
      entry2_valid_q <= entry1_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry2_id_q <= '0;
      entry2_bcid_diff_q <= '0;
      entry2_orbit_q <= '0;
      entry2_orbit_m1_q <= '0;
      entry2_xing_diff_q <= '0;
      entry2_window_m1_q <= '0;
      entry2_offset_q <= '0;
      entry2_keep_all_q <= 1'b0;
      entry2_dropped_q <= 1'b0;
      entry2_of_enable_q <= 1'b0;
      entry2_of_records_only_q <= 1'b0;
      entry2_orbit_len_q <= '0;
      entry2_writing_q <= '0;
      entry2_covered_q <= '0;
    end else if (entry1_valid_q) begin
      entry2_id_q <= entry1_id_q;
      entry2_bcid_diff_q <= {1'b0, entry1_bcid_q} - BCID_DIFF_W'(entry1_latency_q);
      entry2_orbit_q <= entry1_orbit_q;
      entry2_orbit_m1_q <= entry1_orbit_q - 1'b1;
      entry2_xing_diff_q <= {1'b0, entry1_xing_addr_q} - XDIFF_W'(entry1_latency_q);
      entry2_window_m1_q <= entry1_window_m1_q;
      entry2_offset_q <= entry1_offset_q;
      entry2_keep_all_q <= entry1_keep_all_q;
      entry2_dropped_q <= entry1_dropped_q;
      entry2_of_enable_q <= entry1_of_enable_q;
      entry2_of_records_only_q <= entry1_of_records_only_q;
      entry2_orbit_len_q <= entry1_orbit_len_q;
      entry2_writing_q <= entry1_writing_q;
      entry2_covered_q <= lane_covered;
    end
  end

  // ENTRY BORROW
  accept_entry_t        entry_push;
  logic                 bcid_borrow;
  logic                 xing_borrow;

  assign bcid_borrow = entry2_bcid_diff_q[BCID_DIFF_W-1];
  assign xing_borrow = entry2_xing_diff_q[XDIFF_W-1];

  always_comb begin
    entry_push = '0;
    entry_push.event_id = entry2_id_q;
    entry_push.bcid = bcid_borrow
        ? entry2_bcid_diff_q[BCID_W-1:0] + entry2_orbit_len_q
        : entry2_bcid_diff_q[BCID_W-1:0];
    entry_push.orbit = bcid_borrow ? entry2_orbit_m1_q : entry2_orbit_q;
    entry_push.xing_addr = xing_borrow
        ? LB_XING_W'(entry2_xing_diff_q + XING_MODULUS)
        : entry2_xing_diff_q[LB_XING_W-1:0];
    entry_push.window_m1 = entry2_window_m1_q;
    entry_push.offset_mag = entry2_offset_q;
    entry_push.keep_all = entry2_keep_all_q;
    entry_push.dropped_before = entry2_dropped_q;
    entry_push.of_enable = entry2_of_enable_q;
    entry_push.of_records_only = entry2_of_records_only_q;
    entry_push.lane_covered[NUM_LANES-1:0] = entry2_covered_q;
    entry_push.lane_writing[NUM_LANES-1:0] = entry2_writing_q;
  end

  // ACCEPT QUEUE
  logic [ACCEPT_W-1:0]      queue_head;
  logic                     queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic                     queue_full;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     queue_gate_open;
  logic                     clk_queue;

  // The gate stays open in reset, so that no history sampled on the queue
  // clock spans a reset
  assign queue_gate_open = !rst_n || entry2_valid_q || eb_tt_accept_pop;

  dky_clock_gate u_queue_clock_gate (
    .clk       (clk),
    .cg_enable (queue_gate_open),
    .test_mode (test_mode),
    .gated_clk (clk_queue)
  );

  dky_fifo #(
    .WIDTH (ACCEPT_W),
    .DEPTH (ACCEPT_DEPTH)
  ) u_accept_queue (
    .clk            (clk_queue),
    .rst_n          (rst_n),
    .fifo_push      (entry2_valid_q),
    .fifo_push_data (entry_push),
    .fifo_pop       (eb_tt_accept_pop),
    .fifo_head      (queue_head),
    .fifo_empty     (queue_empty),
    .fifo_full      (queue_full),
    .fifo_count     (queue_count)
  );

  assign tt_eb_accept = accept_entry_t'(queue_head);
  assign tt_eb_accept_valid = !queue_empty;

endmodule
