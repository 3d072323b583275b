// Register map, staged and triplicated settings, and the channel bus.
module dky_cfg_regs
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 128,
  parameter int NUM_NEIGHBORS = 8,
  parameter int LATENCY_DEPTH = 512,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         test_mode,
  input  reg_req_t                     apb_cfg_req,
  output reg_rsp_t                     cfg_apb_rsp,
  input  logic [PHASE_W-1:0]           pl_cfg_phase,
  input  logic                         pl_cfg_locked,
  input  logic                         pl_cfg_start,
  input  logic                         pl_cfg_phase_error,
  input  logic                         pl_cfg_realign,
  /* verilator lint_off UNUSEDSIGNAL */  // crossing address, mode and gate are not registers
  input  xing_info_t                   tt_cfg_xing,
  /* verilator lint_on UNUSEDSIGNAL */
  input  trig_events_t                 tt_cfg_events,
  input  logic [OUTSTANDING_W-1:0]     tt_cfg_outstanding,
  input  logic                         tt_cfg_of_outstanding,
  input  logic [EVENT_ID_W-1:0]        tt_cfg_event_count,
  input  builder_events_t              eb_cfg_events,
  input  logic [DR_COUNT_W-1:0]        dr_cfg_high_water,
  input  logic [4:0]                   dr_cfg_corrected,
  input  logic [4:0]                   dr_cfg_uncorrectable,
  input  logic [NUM_LANES-1:0]         lane_cfg_tmr_corrected,
  output cfg_bus_req_t                 cfg_lane_req,
  input  cfg_bus_rsp_t [NUM_LANES-1:0] lane_cfg_rsp,
  output logic [COMMIT_STAGES-1:0]     cfg_all_commit_stage,
  output run_mode_e                    cfg_all_mode,
  output lane_global_cfg_t             cfg_all_global,
  output trig_cfg_t                    cfg_tt_trig,
  output tp_cfg_t                      cfg_tp_cfg,
  output logic                         cfg_dr_high_water_clear,
  output logic                         cfg_lf_selftest_alarm,
  output logic                         alarm,
  output st_cfg_t                      cfg_st_cfg,
  output st_shape_table_t              cfg_st_shapes,
  input  st_events_t                   st_cfg_events,
  output of_coef_table_t               cfg_of_coef,
  output of_set_table_t                cfg_of_set,
  output logic [OF_TIME_MIN_W-1:0]     cfg_of_time_min
);

  localparam int WORD_W = APB_DATA_W;
  localparam int NUM_COUNTERS = 13;
  localparam int COUNTER_INDEX_W = 4;
  localparam int STICKY_W = 9;
  localparam int STICKY_SELFTEST = 4;
  localparam int ALARM_LOW = 2;
  localparam int ALARM_HIGH = 4;
  localparam int CHAN_INDEX_COUNT = 256;
  localparam int OF_SET_WORDS = (NUM_CHANNELS + OF_SET_PER_WORD - 1) / OF_SET_PER_WORD;

  // ADDRESS MAP
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_RUN_MODE = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_STICKY = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER_CLEAR = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_DR_HIGH_WATER = 16'h0134;
  localparam logic [APB_ADDR_W-1:0] ADDR_BCID = 16'h0138;
  localparam logic [APB_ADDR_W-1:0] ADDR_ORBIT = 16'h013C;
  localparam logic [APB_ADDR_W-1:0] ADDR_EVENT_COUNT = 16'h0140;
  localparam logic [APB_ADDR_W-1:0] ADDR_OUTSTANDING = 16'h0144;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER_FIRST = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER_LAST = 16'h0130;
  localparam logic [APB_ADDR_W-1:0] ADDR_ST_MISMATCH_FIRST = 16'h00A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_ST_MISMATCH_LAST = 16'h00AC;
  localparam logic [APB_ADDR_W-1:0] ADDR_GLOBAL_STAGED_FIRST = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_GLOBAL_STAGED_LAST = 16'h007C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TP_OF_STAGED_FIRST = 16'h00C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_TP_OF_STAGED_LAST = 16'h00C8;
  localparam logic [APB_ADDR_W-1:0] ADDR_ST_CTRL = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] ADDR_ST_PED_HIGH = 16'h0088;
  localparam logic [APB_ADDR_W-1:0] ADDR_ST_COUNT = 16'h008C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ST_EXPECT_FIRST = 16'h0090;
  localparam logic [APB_ADDR_W-1:0] ADDR_ST_EXPECT_LAST = 16'h009C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHAPE_FIRST = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHAPE_LAST = 16'h04FC;
  localparam logic [APB_ADDR_W-1:0] ADDR_OF_TIME_MIN = 16'h00CC;
  localparam logic [APB_ADDR_W-1:0] ADDR_OF_COEF_FIRST = 16'h0500;
  localparam logic [APB_ADDR_W-1:0] ADDR_OF_COEF_LAST = 16'h05FC;
  localparam logic [APB_ADDR_W-1:0] ADDR_OF_SET_FIRST = 16'h0600;
  localparam logic [APB_ADDR_W-1:0] ADDR_OF_SET_LAST = ADDR_OF_SET_FIRST + APB_ADDR_W'(4 * (OF_SET_WORDS - 1));
  localparam logic [3:0] PAGE_CHANNEL = 4'h1;
  localparam logic [3:0] PAGE_SHADOW = 4'h2;
  localparam logic [3:0] PAGE_LANE_VALUE = 4'h3;

  localparam logic [WORD_W-1:0] ID_VALUE = 32'h444B_5A01;
  localparam logic [WORD_W-1:0] BUILD_VALUE = {
    6'd0, 10'(LATENCY_DEPTH), 4'(NUM_LANES), 4'(NUM_NEIGHBORS), 8'(NUM_CHANNELS)
  };

  // CHANNEL ROUTES
  typedef struct packed {
    logic              present;
    logic [LANE_W-1:0] lane;
    logic [SLOT_W-1:0] slot;
  } chan_route_t;

  function automatic logic [CHAN_INDEX_COUNT-1:0][$bits(chan_route_t)-1:0] build_routes();
    logic [CHAN_INDEX_COUNT-1:0][$bits(chan_route_t)-1:0] routes = '0;
    for (int chan = 0; chan < CHAN_INDEX_COUNT; chan++) begin
      int gslot;
      chan_route_t route;
      route = '0;
      if (chan < NUM_CHANNELS
          || (chan >= SHADOW_INDEX_BASE && chan < SHADOW_INDEX_BASE + NUM_SHADOW)) begin
        gslot = chan_to_gslot(NUM_CHANNELS, chan);
        route.present = 1'b1;
        route.lane = LANE_W'(gslot % NUM_LANES);
        route.slot = SLOT_W'(gslot / NUM_LANES);
      end
      routes[chan] = route;
    end
    return routes;
  endfunction

  localparam logic [CHAN_INDEX_COUNT-1:0][$bits(chan_route_t)-1:0] CHAN_ROUTE = build_routes();

  // REQUEST DECODE
  reg_req_t             request;
  logic [WORD_W-1:0]    request_byte_mask;
  logic                 dec_global;
  logic                 dec_read_ok;
  logic                 dec_write_ok;
  logic                 dec_write_waits;
  logic [WORD_W-1:0]    dec_read_value;
  logic                 dec_run_mode;
  logic                 dec_commit;
  logic                 dec_sticky;
  logic                 dec_counter_clear;
  logic                 dec_staged;
  logic [GLOBAL_INDEX_W-1:0] dec_staged_index;
  logic                 dec_st_word;
  logic [ST_WORD_INDEX_W-1:0] dec_st_word_index;
  logic                 dec_shape;
  logic [ST_SHAPE_INDEX_W-1:0] dec_shape_index;
  logic                 dec_of_coef;
  logic                 dec_of_set;
  logic                 dec_of_time_min;
  logic                 dec_of_direct;
  logic [OF_WORD_INDEX_W-1:0] dec_of_index;
  logic                 dec_of_refused;
  logic                 dec_channel;
  logic                 dec_channel_ok;
  logic                 dec_channel_waits;
  logic [CHAN_W-1:0]    dec_chan;
  chan_route_t          dec_route;
  cfg_field_e           dec_field;
  logic                 dec_run_mode_refused;

  logic [WORD_W-1:0]                            global_staged_value;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0]       monitor_counter;
  logic [STICKY_W-1:0]                          monitor_sticky;
  logic [COUNTER_W-1:0]                         monitor_st_count;
  logic [NUM_SHADOW-1:0][ST_COUNT_W-1:0]        monitor_st_mismatch;
  logic [WORD_W-1:0]                            selftest_word_value;
  logic [WORD_W-1:0]                            selftest_shape_value;
  logic [WORD_W-1:0]                            of_coef_value;
  logic [WORD_W-1:0]                            of_set_value;
  logic [WORD_W-1:0]                            of_time_min_value;
  logic                                         of_busy;
  logic                                         commit_pending;

  assign request = apb_cfg_req;

  // Both tables are padded to a power of two, so that an index never runs past the end.
  logic [2**COUNTER_INDEX_W-1:0][COUNTER_W-1:0] counter_words;
  cfg_bus_rsp_t [2**LANE_W-1:0]                 lane_answers;

  assign counter_words = (2**COUNTER_INDEX_W * COUNTER_W)'(monitor_counter);
  assign lane_answers = ($bits(cfg_bus_rsp_t) * 2**LANE_W)'(lane_cfg_rsp);

  for (genvar byte_index = 0; byte_index < WORD_W / 8; byte_index++) begin : g_byte_mask
    assign request_byte_mask[8*byte_index+:8] = {8{request.wstrb[byte_index]}};
  end

  // 0x40 to 0x7C are words 0 to 15, TP_CTRL, TP_THRESHOLD and OF_CTRL words 16 to 18
  assign dec_staged_index = {request.addr[7], request.addr[5:2]};
  assign dec_shape_index = request.addr[ST_SHAPE_INDEX_W+1:2];
  assign dec_of_index = request.addr[OF_WORD_INDEX_W+1:2];

  // ST_CTRL to ST_PED_HIGH are words 0 to 2, ST_EXPECT_0 to 3 are words 3 to 6
  assign dec_st_word_index = request.addr[4]
      ? ST_WORD_INDEX_W'(3) + ST_WORD_INDEX_W'(request.addr[3:2])
      : ST_WORD_INDEX_W'(request.addr[3:2]);

  always_comb begin
    dec_global = 1'b1;
    dec_read_ok = 1'b0;
    dec_write_ok = 1'b0;
    dec_write_waits = 1'b0;
    dec_read_value = '0;
    dec_run_mode = 1'b0;
    dec_commit = 1'b0;
    dec_sticky = 1'b0;
    dec_counter_clear = 1'b0;
    dec_staged = 1'b0;
    dec_st_word = 1'b0;
    dec_shape = 1'b0;
    dec_of_coef = 1'b0;
    dec_of_set = 1'b0;
    dec_of_time_min = 1'b0;
    unique case (request.addr)
      ADDR_ID: begin
        dec_read_ok = 1'b1;
        dec_read_value = ID_VALUE;
      end
      ADDR_BUILD: begin
        dec_read_ok = 1'b1;
        dec_read_value = BUILD_VALUE;
      end
      ADDR_RUN_MODE: begin
        dec_read_ok = 1'b1;
        dec_write_ok = 1'b1;
        dec_run_mode = 1'b1;
        dec_read_value = WORD_W'(cfg_all_mode);
      end
      ADDR_COMMIT: begin
        dec_read_ok = 1'b1;
        dec_write_ok = 1'b1;
        dec_write_waits = 1'b1;
        dec_commit = 1'b1;
        dec_read_value = WORD_W'(commit_pending);
      end
      ADDR_STATUS: begin
        dec_read_ok = 1'b1;
        dec_read_value = WORD_W'({
          of_busy,
          tt_cfg_outstanding,
          alarm,
          tt_cfg_xing.back_end_active,
          commit_pending,
          pl_cfg_locked
        });
      end
      ADDR_STICKY: begin
        dec_read_ok = 1'b1;
        dec_write_ok = 1'b1;
        dec_sticky = 1'b1;
        dec_read_value = WORD_W'(monitor_sticky);
      end
      ADDR_COUNTER_CLEAR: begin
        dec_read_ok = 1'b1;
        dec_write_ok = 1'b1;
        dec_counter_clear = 1'b1;
      end
      ADDR_DR_HIGH_WATER: begin
        dec_read_ok = 1'b1;
        dec_read_value = WORD_W'(dr_cfg_high_water);
      end
      ADDR_BCID: begin
        dec_read_ok = 1'b1;
        dec_read_value = WORD_W'(tt_cfg_xing.bcid);
      end
      ADDR_ORBIT: begin
        dec_read_ok = 1'b1;
        dec_read_value = WORD_W'(tt_cfg_xing.orbit);
      end
      ADDR_EVENT_COUNT: begin
        dec_read_ok = 1'b1;
        dec_read_value = WORD_W'(tt_cfg_event_count);
      end
      ADDR_OUTSTANDING: begin
        dec_read_ok = 1'b1;
        dec_read_value = WORD_W'(tt_cfg_outstanding);
      end
      ADDR_ST_COUNT: begin
        dec_read_ok = 1'b1;
        dec_read_value = monitor_st_count;
      end
      ADDR_OF_TIME_MIN: begin
        dec_read_ok = 1'b1;
        dec_write_ok = 1'b1;
        dec_of_time_min = 1'b1;
        dec_read_value = of_time_min_value;
      end
      default: begin
        if (request.addr inside {[ADDR_COUNTER_FIRST : ADDR_COUNTER_LAST]}) begin
          dec_read_ok = 1'b1;
          dec_read_value = counter_words[request.addr[5:2]];
        end else if (request.addr inside {[ADDR_ST_MISMATCH_FIRST : ADDR_ST_MISMATCH_LAST]}) begin
          dec_read_ok = 1'b1;
          dec_read_value = WORD_W'(monitor_st_mismatch[request.addr[3:2]]);
        end else if (request.addr inside {[ADDR_GLOBAL_STAGED_FIRST:ADDR_GLOBAL_STAGED_LAST]}) begin
          dec_staged = 1'b1;
        end else if (request.addr inside {[ADDR_TP_OF_STAGED_FIRST : ADDR_TP_OF_STAGED_LAST]}) begin
          dec_staged = 1'b1;
        end else if (request.addr inside {[ADDR_ST_CTRL : ADDR_ST_PED_HIGH]}) begin
          dec_st_word = 1'b1;
          dec_read_value = selftest_word_value;
        end else if (request.addr inside {[ADDR_ST_EXPECT_FIRST : ADDR_ST_EXPECT_LAST]}) begin
          dec_st_word = 1'b1;
          dec_read_value = selftest_word_value;
        end else if (request.addr inside {[ADDR_SHAPE_FIRST : ADDR_SHAPE_LAST]}) begin
          dec_shape = 1'b1;
          dec_read_value = selftest_shape_value;
        end else if (request.addr inside {[ADDR_OF_COEF_FIRST : ADDR_OF_COEF_LAST]}) begin
          dec_of_coef = 1'b1;
          dec_read_ok = 1'b1;
          dec_write_ok = 1'b1;
          dec_read_value = of_coef_value;
        end else if (request.addr inside {[ADDR_OF_SET_FIRST : ADDR_OF_SET_LAST]}) begin
          dec_of_set = 1'b1;
          dec_read_ok = 1'b1;
          dec_write_ok = 1'b1;
          dec_read_value = of_set_value;
        end else begin
          dec_global = 1'b0;
        end
        if (dec_staged) begin
          dec_read_value = global_staged_value;
        end
        if (dec_staged || dec_st_word || dec_shape) begin
          dec_read_ok = 1'b1;
          dec_write_ok = 1'b1;
          dec_write_waits = 1'b1;
        end
      end
    endcase
  end

  assign dec_run_mode_refused = dec_run_mode && request.wstrb[0] && (request.wdata[1:0] == 2'd3);

  // Direct OF writes are refused while an event may use the tables
  assign of_busy = cfg_tt_trig.of_enable || tt_cfg_of_outstanding;
  assign dec_of_direct = dec_of_coef || dec_of_set || dec_of_time_min;
  assign dec_of_refused = dec_of_direct && of_busy;

  // CHANNEL DECODE
  always_comb begin
    dec_channel = 1'b0;
    dec_channel_ok = 1'b0;
    dec_channel_waits = 1'b0;
    dec_chan = '0;
    dec_field = FIELD_CTRL;
    unique case (request.addr[15:12])
      PAGE_CHANNEL, PAGE_SHADOW: begin
        dec_channel = 1'b1;
        dec_chan = {request.addr[13], request.addr[11:5]};
        dec_field = cfg_field_e'(CFG_FIELD_W'(request.addr[4:2]));
        dec_channel_waits = 1'b1;
        dec_channel_ok = (request.addr[15:12] == PAGE_CHANNEL) || (request.addr[11:7] == '0);
        if (request.addr[4:2] == 3'd7
            || (request.addr[4:2] == 3'd6 && NUM_NEIGHBORS < MAX_NEIGHBORS)) begin
          dec_channel_ok = 1'b0;
        end
      end
      PAGE_LANE_VALUE: begin
        dec_channel = 1'b1;
        dec_chan = {request.addr[11], request.addr[10:4]};
        dec_field = cfg_field_e'(CFG_FIELD_W'(FIELD_PEDESTAL) + CFG_FIELD_W'(request.addr[3:2]));
        dec_channel_ok = !request.addr[11] || (request.addr[10:6] == '0);
        if (request.write && dec_field != FIELD_HIT_COUNT) begin
          dec_channel_ok = 1'b0;
        end
      end
      default: begin
      end
    endcase
  end

  assign dec_route = chan_route_t'(CHAN_ROUTE[dec_chan]);

  // ACCEPT
  reg_rsp_t response_q;
  logic     bus_busy_q;
  logic     request_waits;
  logic     accept;
  logic     accept_bus;
  logic     accept_local;
  logic     local_error;

  assign request_waits = request.write
      && commit_pending
      && ((dec_global && dec_write_waits)
          || (dec_channel && dec_channel_ok && dec_route.present && dec_channel_waits));
  assign accept = request.valid && !bus_busy_q && !response_q.ready && !request_waits;
  assign accept_bus = accept && dec_channel && dec_channel_ok && dec_route.present;
  assign accept_local = accept && !accept_bus;
  assign local_error = request.write
      ? (!dec_global || !dec_write_ok || dec_run_mode_refused || dec_of_refused)
      : (!dec_global || !dec_read_ok);

  // WRITE EFFECTS
  logic                  write_local;
  logic                  mode_write;
  run_mode_e             mode_write_value;
  logic                  commit_request;
  logic                  counter_clear_q;
  logic [STICKY_W-1:0]   sticky_clear_q;

  assign write_local = accept_local && request.write && !local_error;
  assign mode_write = write_local && dec_run_mode && request.wstrb[0];
  assign mode_write_value = run_mode_e'(request.wdata[1:0]);
  assign commit_request = write_local && dec_commit && request.wstrb[0] && request.wdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_clear_q <= 1'b0;
      sticky_clear_q <= '0;
    end else begin
      counter_clear_q <= write_local && dec_counter_clear;
      sticky_clear_q <= (write_local && dec_sticky)
          ? STICKY_W'(request.wdata & request_byte_mask)
          : '0;
    end
  end

  assign cfg_dr_high_water_clear = counter_clear_q;

  // GLOBAL REGISTER SET
  logic commit_done;
  logic global_corrected;

  dky_cfg_global #(
    .LATENCY_DEPTH(LATENCY_DEPTH)
  ) u_global (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .test_mode             (test_mode),
    .cfg_glb_write         (write_local && dec_staged),
    .cfg_glb_index         (dec_staged_index),
    .cfg_glb_wdata         (request.wdata),
    .cfg_glb_byte_mask     (request_byte_mask),
    .cfg_glb_mode_write    (mode_write),
    .cfg_glb_mode_value    (mode_write_value),
    .cfg_glb_commit_stage  (cfg_all_commit_stage),
    .cfg_glb_commit_done   (commit_done),
    .glb_cfg_staged_value  (global_staged_value),
    .glb_cfg_tmr_corrected (global_corrected),
    .cfg_all_mode          (cfg_all_mode),
    .cfg_all_global        (cfg_all_global),
    .cfg_tt_trig           (cfg_tt_trig),
    .cfg_tp_cfg            (cfg_tp_cfg)
  );

  // SELF-TEST TABLES
  logic selftest_corrected;

  dky_cfg_selftest u_selftest (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .test_mode             (test_mode),
    .cfg_stc_word_write    (write_local && dec_st_word),
    .cfg_stc_word_index    (dec_st_word_index),
    .cfg_stc_shape_write   (write_local && dec_shape),
    .cfg_stc_shape_index   (dec_shape_index),
    .cfg_stc_wdata         (request.wdata),
    .cfg_stc_byte_mask     (request_byte_mask),
    .cfg_stc_commit_load   (cfg_all_commit_stage[0]),
    .cfg_stc_commit_done   (commit_done),
    .stc_cfg_word_value    (selftest_word_value),
    .stc_cfg_shape_value   (selftest_shape_value),
    .stc_cfg_tmr_corrected (selftest_corrected),
    .cfg_st_cfg            (cfg_st_cfg),
    .cfg_st_shapes         (cfg_st_shapes)
  );

  // OPTIMAL-FILTER REGISTERS
  logic of_corrected;

  dky_cfg_optimal_filter #(
    .NUM_CHANNELS (NUM_CHANNELS)
  ) u_optimal_filter (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .test_mode              (test_mode),
    .cfg_ofc_coef_write     (write_local && dec_of_coef),
    .cfg_ofc_set_write      (write_local && dec_of_set),
    .cfg_ofc_time_min_write (write_local && dec_of_time_min),
    .cfg_ofc_index          (dec_of_index),
    .cfg_ofc_wdata          (request.wdata),
    .cfg_ofc_byte_mask      (request_byte_mask),
    .ofc_cfg_coef_value     (of_coef_value),
    .ofc_cfg_set_value      (of_set_value),
    .ofc_cfg_time_min_value (of_time_min_value),
    .ofc_cfg_tmr_corrected  (of_corrected),
    .cfg_of_coef            (cfg_of_coef),
    .cfg_of_set             (cfg_of_set),
    .cfg_of_time_min        (cfg_of_time_min)
  );

  // COMMIT
  dky_commit_ctrl u_commit_ctrl (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pl_commit_phase      (pl_cfg_phase),
    .pl_commit_locked     (pl_cfg_locked),
    .pl_commit_start      (pl_cfg_start),
    .tt_commit_bcid       (tt_cfg_xing.bcid),
    .cfg_commit_orbit_len (cfg_tt_trig.orbit_len),
    .cfg_commit_request   (commit_request),
    .commit_cfg_pending   (commit_pending),
    .commit_cfg_done      (commit_done),
    .commit_all_stage     (cfg_all_commit_stage)
  );

  // CHANNEL BUS
  cfg_bus_req_t                bus_request_q;
  logic [CFGBUS_LATENCY-1:0]   bus_wait_q;
  logic [LANE_W-1:0]           bus_lane_q;
  logic                        bus_write_q;
  logic                        bus_answer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_request_q <= '0;
    end else if (accept_bus) begin
      bus_request_q.valid <= 1'b1;
      bus_request_q.write <= request.write;
      bus_request_q.lane <= dec_route.lane;
      bus_request_q.slot <= dec_route.slot;
      bus_request_q.field <= dec_field;
      bus_request_q.wdata <= request.wdata;
      bus_request_q.wstrb <= request.wstrb;
    end else begin
      bus_request_q.valid <= 1'b0;
    end
  end

  assign cfg_lane_req = bus_request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_wait_q <= '0;
    end else begin
      bus_wait_q <= {bus_wait_q[CFGBUS_LATENCY-2:0], bus_request_q.valid};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_lane_q <= '0;
      bus_write_q <= 1'b0;
    end else if (accept_bus) begin
      bus_lane_q <= dec_route.lane;
      bus_write_q <= request.write;
    end
  end

  assign bus_answer = bus_wait_q[CFGBUS_LATENCY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_busy_q <= 1'b0;
    end else if (accept_bus) begin
      bus_busy_q <= 1'b1;
    end else if (bus_answer) begin
      bus_busy_q <= 1'b0;
    end
  end

  // RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_q <= '0;
    end else if (accept_local) begin
      response_q.ready <= 1'b1;
      response_q.slverr <= local_error;
      response_q.rdata <= (request.write || local_error) ? '0 : dec_read_value;
    end else if (bus_answer) begin
      response_q.ready <= 1'b1;
      response_q.slverr <= 1'b0;
      response_q.rdata <= bus_write_q ? '0 : lane_answers[bus_lane_q].rdata;
    end else begin
      response_q <= '0;
    end
  end

  assign cfg_apb_rsp = response_q;

  // MONITOR
  dky_monitor #(
    .NUM_LANES(NUM_LANES)
  ) u_monitor (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .test_mode              (test_mode),
    .tt_mon_events          (tt_cfg_events),
    .eb_mon_events          (eb_cfg_events),
    .dr_mon_corrected       (dr_cfg_corrected),
    .dr_mon_uncorrectable   (dr_cfg_uncorrectable),
    .lane_mon_tmr_corrected (lane_cfg_tmr_corrected),
    .cfg_mon_tmr_corrected  ({of_corrected, selftest_corrected, global_corrected}),
    .pl_mon_phase_error     (pl_cfg_phase_error),
    .pl_mon_realign         (pl_cfg_realign),
    .st_mon_events          (st_cfg_events),
    .cfg_mon_counter_clear  (counter_clear_q),
    .cfg_mon_sticky_clear   (sticky_clear_q),
    .mon_cfg_counter        (monitor_counter),
    .mon_cfg_sticky         (monitor_sticky),
    .mon_cfg_st_count       (monitor_st_count),
    .mon_cfg_st_mismatch    (monitor_st_mismatch)
  );

  assign alarm = |monitor_sticky[ALARM_HIGH:ALARM_LOW];
  assign cfg_lf_selftest_alarm = monitor_sticky[STICKY_SELFTEST];

endmodule
