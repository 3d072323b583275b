// Zero-suppression and readout block: capture, lanes, keep, buffer, trigger, builder and link.
module dky_top
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 128,
  parameter int NUM_NEIGHBORS = 8,
  parameter int LATENCY_DEPTH = 512
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             test_mode,
  input  logic [NUM_CHANNELS*SAMPLE_W-1:0] adc_sample,
  input  logic                             adc_strobe,
  input  logic                             fcmd_bcr,
  input  logic                             fcmd_ecr,
  input  logic                             fcmd_resync,
  input  logic                             fcmd_cal,
  input  logic                             fcmd_l1a,
  input  logic                             apb_psel,
  input  logic                             apb_penable,
  input  logic                             apb_pwrite,
  input  logic [APB_ADDR_W-1:0]            apb_paddr,
  input  logic [APB_DATA_W-1:0]            apb_pwdata,
  input  logic [3:0]                       apb_pstrb,
  input  logic [2:0]                       apb_pprot,
  output logic [APB_DATA_W-1:0]            apb_prdata,
  output logic                             apb_pready,
  output logic                             apb_pslverr,
  output logic [LINK_W-1:0]                link_data,
  output logic                             link_valid,
  output logic                             link_last,
  input  logic                             link_ready,
  output logic [LINK_W-1:0]                tp_data,
  output logic                             tp_valid,
  output logic                             tp_first,
  output logic [EDGE_W-1:0]                edge_left_out,
  output logic [EDGE_W-1:0]                edge_right_out,
  input  logic [EDGE_W-1:0]                edge_left_in,
  input  logic [EDGE_W-1:0]                edge_right_in,
  output logic                             cal_inject,
  output logic                             alarm
);

  localparam int NUM_LANES = num_lanes(NUM_CHANNELS);

  // RESET
  logic rst_n_core;

  dky_reset_sync u_reset_sync (
    .clk         (clk),
    .rst_n_async (rst_n),
    .test_mode   (test_mode),
    .rst_n_sync  (rst_n_core)
  );

  // STROBE, FAST COMMANDS AND CROSSING PHASE
  logic [PHASE_W-1:0] pl_all_phase;
  logic               pl_all_locked;
  logic               pl_all_capture;
  logic               pl_all_start;
  logic               pl_all_strobe_ok;
  logic               pl_all_realign;
  logic               pl_cfg_phase_error;
  logic               pl_all_fcmd_bcr;
  logic               pl_tt_fcmd_ecr;
  logic               pl_all_fcmd_resync;
  logic               pl_tt_fcmd_cal;
  logic               pl_tt_fcmd_l1a;

  dky_phase_lock u_phase_lock (
    .clk                (clk),
    .rst_n              (rst_n_core),
    .adc_strobe         (adc_strobe),
    .fcmd_bcr           (fcmd_bcr),
    .fcmd_ecr           (fcmd_ecr),
    .fcmd_resync        (fcmd_resync),
    .fcmd_cal           (fcmd_cal),
    .fcmd_l1a           (fcmd_l1a),
    .pl_all_phase       (pl_all_phase),
    .pl_all_locked      (pl_all_locked),
    .pl_all_capture     (pl_all_capture),
    .pl_all_start       (pl_all_start),
    .pl_tt_strobe_ok    (pl_all_strobe_ok),
    .pl_all_realign     (pl_all_realign),
    .pl_cfg_phase_error (pl_cfg_phase_error),
    .pl_all_fcmd_bcr    (pl_all_fcmd_bcr),
    .pl_tt_fcmd_ecr     (pl_tt_fcmd_ecr),
    .pl_all_fcmd_resync (pl_all_fcmd_resync),
    .pl_tt_fcmd_cal     (pl_tt_fcmd_cal),
    .pl_tt_fcmd_l1a     (pl_tt_fcmd_l1a)
  );

  // CONFIGURATION SIGNALS
  reg_req_t                                apb_cfg_req;
  reg_rsp_t                                cfg_apb_rsp;
  logic [COMMIT_STAGES-1:0]                cfg_all_commit_stage;
  run_mode_e                               cfg_all_mode;
  lane_global_cfg_t                        cfg_all_global;
  trig_cfg_t                               cfg_tt_trig;
  tp_cfg_t                                 cfg_tp_cfg;
  cfg_bus_req_t                            cfg_lane_req;
  cfg_bus_rsp_t [NUM_LANES-1:0]            lane_cfg_rsp;
  logic [NUM_LANES-1:0]                    lane_cfg_tmr_corrected;
  logic                                    cfg_lf_selftest_alarm;
  logic                                    cfg_dr_high_water_clear;
  // verilator lint_off UNUSEDSIGNAL
  of_coef_table_t                          cfg_of_coef;
  of_set_table_t                           cfg_of_set;
  logic [OF_TIME_MIN_W-1:0]                cfg_of_time_min;
  // verilator lint_on UNUSEDSIGNAL
  logic                                    tt_cfg_of_outstanding;

  // TIMING SIGNALS
  xing_info_t                              tt_all_xing;
  logic                                    tt_ic_skip_natural;
  logic                                    tt_ic_skip_preset;
  logic                                    tt_lane_ped_cal_gate;
  logic [6:0]                              tt_lane_ped_bcid;
  accept_entry_t                           tt_eb_accept;
  logic                                    tt_eb_accept_valid;
  logic                                    eb_tt_accept_pop;
  trig_events_t                            tt_cfg_events;
  logic [OUTSTANDING_W-1:0]                tt_cfg_outstanding;
  logic [EVENT_ID_W-1:0]                   tt_cfg_event_count;

  // LANE SIGNALS
  lane_sample_t [NUM_LANES-1:0]            ic_lane_sample;
  logic [NUM_LANES-1:0]                    ic_lane_enable;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] lane_ic_mask;
  logic [NUM_LANES-1:0]                    lane_nk_hit;
  chan_map_t [NUM_LANES-1:0]               lane_nk_map;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] nk_lane_keep;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] nk_lane_gate;
  lb_write_t [NUM_LANES-1:0]               lane_lb_write;
  lane_tp_t                                lane_tp_contrib [NUM_LANES];

  // READOUT SIGNALS
  lb_read_req_t                            eb_lb_read;
  logic                                    eb_lb_next_valid;
  logic [LB_ADDR_W-1:0]                    eb_lb_next_addr;
  lb_read_rsp_t [NUM_LANES-1:0]            lb_eb_read;
  logic [NUM_LANES-1:0][FILL_W-1:0]        lb_tt_fill;
  logic [NUM_LANES-1:0]                    lb_tt_writing;
  dr_write_t [NUM_LANES-1:0]               eb_dr_write;
  dr_commit_t [NUM_LANES-1:0]              eb_dr_commit;
  logic [NUM_LANES-1:0][DR_COUNT_W-1:0]    dr_eb_free;
  logic [NUM_LANES-1:0][DR_ADDR_W-1:0]     dr_eb_wr_base;
  descriptor_t                             eb_dr_desc;
  logic                                    eb_dr_desc_push;
  logic                                    dr_eb_desc_full;
  builder_events_t                         eb_cfg_events;
  descriptor_t                             dr_lf_desc;
  logic                                    dr_lf_desc_valid;
  logic                                    lf_dr_desc_pop;
  dr_item_t [NUM_LANES-1:0][1:0]           dr_lf_item;
  logic [NUM_LANES-1:0][1:0]               lf_dr_pop_count;
  logic [DR_COUNT_W-1:0]                   dr_cfg_high_water;
  logic [4:0]                              dr_cfg_corrected;
  logic [4:0]                              dr_cfg_uncorrectable;
  logic                                    lf_tt_frame_done;

  // SELF-TEST SIGNALS
  // Every lane has the tap, only the last NUM_SHADOW lanes carry a shadow slot
  localparam int SHADOW_LANE = NUM_LANES - NUM_SHADOW;

  st_cfg_t                                 cfg_st_cfg;
  st_shape_table_t                         cfg_st_shapes;
  st_events_t                              st_cfg_events;
  logic [NUM_SHADOW-1:0][SAMPLE_W-1:0]     st_ic_shadow_sample;
  logic [NUM_SHADOW-1:0]                   lane_st_mask;
  logic [NUM_SHADOW-1:0]                   nk_st_keep;
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_LANES-1:0]                    lane_st_acq_valid;
  logic [NUM_LANES-1:0]                    lane_st_acquiring;
  logic [NUM_LANES-1:0][ACC_W-1:0]         lane_st_acc;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar shadow = 0; shadow < NUM_SHADOW; shadow++) begin : g_shadow_slot
    assign lane_st_mask[shadow] = lane_ic_mask[SHADOW_LANE+shadow][PHASE_LAST];
    assign nk_st_keep[shadow] = nk_lane_keep[SHADOW_LANE+shadow][PHASE_LAST];
  end

  // CONFIGURATION
  dky_apb_regs u_apb_regs (
    .clk         (clk),
    .rst_n       (rst_n_core),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pwrite  (apb_pwrite),
    .apb_paddr   (apb_paddr),
    .apb_pwdata  (apb_pwdata),
    .apb_pstrb   (apb_pstrb),
    .apb_pprot   (apb_pprot),
    .apb_prdata  (apb_prdata),
    .apb_pready  (apb_pready),
    .apb_pslverr (apb_pslverr),
    .apb_cfg_req (apb_cfg_req),
    .cfg_apb_rsp (cfg_apb_rsp)
  );

  dky_cfg_regs #(
    .NUM_CHANNELS  (NUM_CHANNELS),
    .NUM_NEIGHBORS (NUM_NEIGHBORS),
    .LATENCY_DEPTH (LATENCY_DEPTH)
  ) u_cfg_regs (
    .clk                     (clk),
    .rst_n                   (rst_n_core),
    .test_mode               (test_mode),
    .apb_cfg_req             (apb_cfg_req),
    .cfg_apb_rsp             (cfg_apb_rsp),
    .pl_cfg_phase            (pl_all_phase),
    .pl_cfg_locked           (pl_all_locked),
    .pl_cfg_start            (pl_all_start),
    .pl_cfg_phase_error      (pl_cfg_phase_error),
    .pl_cfg_realign          (pl_all_realign),
    .tt_cfg_xing             (tt_all_xing),
    .tt_cfg_events           (tt_cfg_events),
    .tt_cfg_outstanding      (tt_cfg_outstanding),
    .tt_cfg_of_outstanding   (tt_cfg_of_outstanding),
    .tt_cfg_event_count      (tt_cfg_event_count),
    .eb_cfg_events           (eb_cfg_events),
    .dr_cfg_high_water       (dr_cfg_high_water),
    .dr_cfg_corrected        (dr_cfg_corrected),
    .dr_cfg_uncorrectable    (dr_cfg_uncorrectable),
    .lane_cfg_tmr_corrected  (lane_cfg_tmr_corrected),
    .cfg_lane_req            (cfg_lane_req),
    .lane_cfg_rsp            (lane_cfg_rsp),
    .cfg_all_commit_stage    (cfg_all_commit_stage),
    .cfg_all_mode            (cfg_all_mode),
    .cfg_all_global          (cfg_all_global),
    .cfg_tt_trig             (cfg_tt_trig),
    .cfg_tp_cfg              (cfg_tp_cfg),
    .cfg_dr_high_water_clear (cfg_dr_high_water_clear),
    .cfg_lf_selftest_alarm   (cfg_lf_selftest_alarm),
    .alarm                   (alarm),
    .cfg_st_cfg              (cfg_st_cfg),
    .cfg_st_shapes           (cfg_st_shapes),
    .st_cfg_events           (st_cfg_events),
    .cfg_of_coef             (cfg_of_coef),
    .cfg_of_set              (cfg_of_set),
    .cfg_of_time_min         (cfg_of_time_min)
  );

  // Driven by the trigger timing, which counts the outstanding events with OF
  assign tt_cfg_of_outstanding = 1'b0;

  // TRIGGER AND TIMING
  dky_trigger_timing #(
    .NUM_CHANNELS  (NUM_CHANNELS),
    .LATENCY_DEPTH (LATENCY_DEPTH)
  ) u_trigger_timing (
    .clk                  (clk),
    .rst_n                (rst_n_core),
    .test_mode            (test_mode),
    .pl_tt_phase          (pl_all_phase),
    .pl_tt_capture        (pl_all_capture),
    .pl_tt_start          (pl_all_start),
    .pl_tt_strobe_ok      (pl_all_strobe_ok),
    .pl_tt_fcmd_bcr       (pl_all_fcmd_bcr),
    .pl_tt_fcmd_ecr       (pl_tt_fcmd_ecr),
    .pl_tt_fcmd_resync    (pl_all_fcmd_resync),
    .pl_tt_fcmd_cal       (pl_tt_fcmd_cal),
    .pl_tt_fcmd_l1a       (pl_tt_fcmd_l1a),
    .cfg_tt_mode          (cfg_all_mode),
    .cfg_tt_trig          (cfg_tt_trig),
    .lb_tt_fill           (lb_tt_fill),
    .lb_tt_writing        (lb_tt_writing),
    .lf_tt_frame_done     (lf_tt_frame_done),
    .eb_tt_accept_pop     (eb_tt_accept_pop),
    .tt_all_xing          (tt_all_xing),
    .tt_ic_skip_natural   (tt_ic_skip_natural),
    .tt_ic_skip_preset    (tt_ic_skip_preset),
    .tt_lane_ped_cal_gate (tt_lane_ped_cal_gate),
    .tt_lane_ped_bcid     (tt_lane_ped_bcid),
    .tt_eb_accept         (tt_eb_accept),
    .tt_eb_accept_valid   (tt_eb_accept_valid),
    .tt_cfg_events        (tt_cfg_events),
    .tt_cfg_outstanding   (tt_cfg_outstanding),
    .tt_cfg_event_count   (tt_cfg_event_count),
    .cal_inject           (cal_inject)
  );

  // INPUT CAPTURE
  dky_input_capture #(
    .NUM_CHANNELS (NUM_CHANNELS)
  ) u_input_capture (
    .clk                 (clk),
    .rst_n               (rst_n_core),
    .test_mode           (test_mode),
    .adc_sample          (adc_sample),
    .pl_ic_phase         (pl_all_phase),
    .pl_ic_capture       (pl_all_capture),
    .pl_ic_start         (pl_all_start),
    .pl_ic_locked        (pl_all_locked),
    .pl_ic_strobe_ok     (pl_all_strobe_ok),
    .pl_ic_fcmd_bcr      (pl_all_fcmd_bcr),
    .pl_ic_fcmd_resync   (pl_all_fcmd_resync),
    .tt_ic_xing          (tt_all_xing),
    .tt_ic_skip_natural  (tt_ic_skip_natural),
    .tt_ic_skip_preset   (tt_ic_skip_preset),
    .cfg_ic_global       (cfg_all_global),
    .st_ic_shadow_sample (st_ic_shadow_sample),
    .lane_ic_mask        (lane_ic_mask),
    .ic_lane_sample      (ic_lane_sample),
    .ic_lane_enable      (ic_lane_enable)
  );

  // LANES
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    dky_lane #(
      .NUM_CHANNELS  (NUM_CHANNELS),
      .NUM_NEIGHBORS (NUM_NEIGHBORS),
      .LANE_INDEX    (lane)
    ) u_lane (
      .clk                    (clk),
      .rst_n                  (rst_n_core),
      .test_mode              (test_mode),
      .pl_lane_phase          (pl_all_phase),
      .pl_lane_start          (pl_all_start),
      .pl_lane_realign        (pl_all_realign),
      .tt_lane_xing           (tt_all_xing),
      .tt_lane_ped_cal_gate   (tt_lane_ped_cal_gate),
      .tt_lane_ped_bcid       (tt_lane_ped_bcid),
      .ic_lane_sample         (ic_lane_sample[lane]),
      .ic_lane_enable         (ic_lane_enable[lane]),
      .cfg_lane_global        (cfg_all_global),
      .cfg_lane_commit_stage  (cfg_all_commit_stage),
      .cfg_lane_req           (cfg_lane_req),
      .lane_cfg_rsp           (lane_cfg_rsp[lane]),
      .lane_cfg_tmr_corrected (lane_cfg_tmr_corrected[lane]),
      .lane_ic_mask           (lane_ic_mask[lane]),
      .lane_nk_hit            (lane_nk_hit[lane]),
      .lane_nk_map            (lane_nk_map[lane]),
      .nk_lane_keep           (nk_lane_keep[lane]),
      .nk_lane_gate           (nk_lane_gate[lane]),
      .lane_lb_write          (lane_lb_write[lane]),
      .lane_st_acq_valid      (lane_st_acq_valid[lane]),
      .lane_st_acquiring      (lane_st_acquiring[lane]),
      .lane_st_acc            (lane_st_acc[lane]),
      .lane_tp_contrib        (lane_tp_contrib[lane])
    );
  end

  // SHADOW SELF-TEST
  dky_self_test u_self_test (
    .clk                 (clk),
    .rst_n               (rst_n_core),
    .test_mode           (test_mode),
    .pl_st_phase         (pl_all_phase),
    .pl_st_locked        (pl_all_locked),
    .pl_st_capture       (pl_all_capture),
    .pl_st_start         (pl_all_start),
    .pl_st_strobe_ok     (pl_all_strobe_ok),
    .pl_st_realign       (pl_all_realign),
    .pl_st_fcmd_resync   (pl_all_fcmd_resync),
    .tt_st_xing          (tt_all_xing),
    .cfg_st_commit_stage (cfg_all_commit_stage),
    .cfg_st_global       (cfg_all_global),
    .cfg_st_cfg          (cfg_st_cfg),
    .cfg_st_shapes       (cfg_st_shapes),
    .lane_st_mask        (lane_st_mask),
    .lane_st_hit         (lane_nk_hit[SHADOW_LANE+:NUM_SHADOW]),
    .lane_st_acq_valid   (lane_st_acq_valid[SHADOW_LANE+:NUM_SHADOW]),
    .lane_st_acquiring   (lane_st_acquiring[SHADOW_LANE+:NUM_SHADOW]),
    .lane_st_acc         (lane_st_acc[SHADOW_LANE+:NUM_SHADOW]),
    .nk_st_keep          (nk_st_keep),
    .st_ic_shadow_sample (st_ic_shadow_sample),
    .st_cfg_events       (st_cfg_events)
  );

  // NEIGHBOR KEEP
  dky_neighbor_keep #(
    .NUM_CHANNELS  (NUM_CHANNELS),
    .NUM_NEIGHBORS (NUM_NEIGHBORS)
  ) u_neighbor_keep (
    .clk            (clk),
    .rst_n          (rst_n_core),
    .test_mode      (test_mode),
    .pl_nk_phase    (pl_all_phase),
    .pl_nk_start    (pl_all_start),
    .pl_nk_capture  (pl_all_capture),
    .tt_nk_xing     (tt_all_xing),
    .cfg_nk_global  (cfg_all_global),
    .lane_nk_hit    (lane_nk_hit),
    .lane_nk_map    (lane_nk_map),
    .edge_left_in   (edge_left_in),
    .edge_right_in  (edge_right_in),
    .edge_left_out  (edge_left_out),
    .edge_right_out (edge_right_out),
    .nk_lane_keep   (nk_lane_keep),
    .nk_lane_gate   (nk_lane_gate)
  );

  // LATENCY BUFFER
  dky_latency_buffer #(
    .NUM_CHANNELS  (NUM_CHANNELS),
    .LATENCY_DEPTH (LATENCY_DEPTH)
  ) u_latency_buffer (
    .clk              (clk),
    .rst_n            (rst_n_core),
    .test_mode        (test_mode),
    .pl_lb_phase      (pl_all_phase),
    .pl_lb_start      (pl_all_start),
    .pl_lb_realign    (pl_all_realign),
    .tt_lb_xing       (tt_all_xing),
    .lane_lb_write    (lane_lb_write),
    .eb_lb_read       (eb_lb_read),
    .eb_lb_next_valid (eb_lb_next_valid),
    .eb_lb_next_addr  (eb_lb_next_addr),
    .lb_eb_read       (lb_eb_read),
    .lb_tt_fill       (lb_tt_fill),
    .lb_tt_writing    (lb_tt_writing)
  );

  // EVENT BUILDER
  dky_event_builder #(
    .NUM_CHANNELS  (NUM_CHANNELS),
    .LATENCY_DEPTH (LATENCY_DEPTH)
  ) u_event_builder (
    .clk                (clk),
    .rst_n              (rst_n_core),
    .test_mode          (test_mode),
    .pl_eb_phase        (pl_all_phase),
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

  // DERANDOMIZER
  dky_derandomizer #(
    .NUM_CHANNELS (NUM_CHANNELS)
  ) u_derandomizer (
    .clk                     (clk),
    .rst_n                   (rst_n_core),
    .test_mode               (test_mode),
    .eb_dr_write             (eb_dr_write),
    .eb_dr_commit            (eb_dr_commit),
    .eb_dr_desc              (eb_dr_desc),
    .eb_dr_desc_push         (eb_dr_desc_push),
    .dr_eb_free              (dr_eb_free),
    .dr_eb_wr_base           (dr_eb_wr_base),
    .dr_eb_desc_full         (dr_eb_desc_full),
    .dr_lf_desc              (dr_lf_desc),
    .dr_lf_desc_valid        (dr_lf_desc_valid),
    .lf_dr_desc_pop          (lf_dr_desc_pop),
    .dr_lf_item              (dr_lf_item),
    .lf_dr_pop_count         (lf_dr_pop_count),
    .cfg_dr_high_water_clear (cfg_dr_high_water_clear),
    .dr_cfg_high_water       (dr_cfg_high_water),
    .dr_cfg_corrected        (dr_cfg_corrected),
    .dr_cfg_uncorrectable    (dr_cfg_uncorrectable)
  );

  // LINK FRAMER
  dky_link_framer #(
    .NUM_CHANNELS (NUM_CHANNELS)
  ) u_link_framer (
    .clk                   (clk),
    .rst_n                 (rst_n_core),
    .test_mode             (test_mode),
    .dr_lf_desc            (dr_lf_desc),
    .dr_lf_desc_valid      (dr_lf_desc_valid),
    .lf_dr_desc_pop        (lf_dr_desc_pop),
    .dr_lf_item            (dr_lf_item),
    .lf_dr_pop_count       (lf_dr_pop_count),
    .cfg_lf_selftest_alarm (cfg_lf_selftest_alarm),
    .link_data             (link_data),
    .link_valid            (link_valid),
    .link_last             (link_last),
    .link_ready            (link_ready),
    .lf_tt_frame_done      (lf_tt_frame_done)
  );

  // TRIGGER PRIMITIVES
  dky_trigger_primitive #(
    .NUM_CHANNELS (NUM_CHANNELS)
  ) u_trigger_primitive (
    .clk             (clk),
    .rst_n           (rst_n_core),
    .test_mode       (test_mode),
    .pl_tp_phase     (pl_all_phase),
    .pl_tp_capture   (pl_all_capture),
    .pl_tp_start     (pl_all_start),
    .pl_tp_realign   (pl_all_realign),
    .tt_tp_xing      (tt_all_xing),
    .cfg_tp_cfg      (cfg_tp_cfg),
    .lane_tp_contrib (lane_tp_contrib),
    .tp_data         (tp_data),
    .tp_valid        (tp_valid),
    .tp_first        (tp_first)
  );

endmodule
