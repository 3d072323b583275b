// Trigger timing with all twelve lanes, the minimum build's latency depth and an accept queue of two entries.
module dky_tt_small_env
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 128,
  parameter int LATENCY_DEPTH = 128,
  parameter int ACCEPT_DEPTH  = 2,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             test_mode,
  input  logic [PHASE_W-1:0]               pl_tt_phase,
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

  dky_trigger_timing #(
    .NUM_CHANNELS  (NUM_CHANNELS),
    .LATENCY_DEPTH (LATENCY_DEPTH),
    .ACCEPT_DEPTH  (ACCEPT_DEPTH)
  ) u_trigger_timing (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .test_mode             (test_mode),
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
    .tt_ic_skip_natural    (tt_ic_skip_natural),
    .tt_ic_skip_preset     (tt_ic_skip_preset),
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

endmodule
