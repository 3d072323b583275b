// Shared constants, records and interface types of the zero-suppression block.
package dky_pkg;

  // BUILD LIMITS
  localparam int SAMPLE_W = 14;
  localparam int SLOTS_PER_LANE = 11;
  localparam int NUM_SHADOW = 4;
  localparam int MAX_CHANNELS = 128;
  localparam int MAX_LANES = 12;
  localparam int MAX_NEIGHBORS = 8;
  localparam int BUFFER_MARGIN = 160;

  // INDEX WIDTHS
  localparam int PHASE_W = 4;
  localparam int SLOT_W = 4;
  localparam int LANE_W = 4;
  localparam int CHAN_W = 8;  // channel index space of registers and the map

  // CHANNEL INDEX SPACE
  localparam int SHADOW_INDEX_BASE = 128;
  localparam int MAP_W = 8;
  localparam logic [MAP_W-1:0] MAP_EDGE_LEFT = 8'hE0;  // left 0xE0..0xE7, right 0xE8..0xEF
  localparam logic [MAP_W-1:0] MAP_NONE = 8'hFF;
  localparam int EDGE_W = 8;
  localparam int EDGE_SEL_W = 8;  // {enable, channel[6:0]}

  // CROSSING TIMELINE
  localparam int PHASE_LAST = SLOTS_PER_LANE - 1;
  localparam int EDGE_SAMPLE_PHASE = 5;
  localparam int D_KEEP = 6;
  localparam int D_GATE = 7;
  localparam int COMMIT_STAGES = 8;

  // LANE ARITHMETIC
  localparam int COEF_W = 16;
  localparam int Y_FRAC = 8;
  localparam int Y_W = SAMPLE_W + Y_FRAC;  // U14.8
  localparam int ACC_FRAC = 10;
  localparam int ACC_W = SAMPLE_W + ACC_FRAC;  // U14.10
  localparam int REM_W = 12;
  localparam int NOISE_W = 16;
  localparam int DIFF_W = ACC_W + 2;  // signed, units of 2^-10 count
  localparam int K_W = 4;
  localparam int K_MIN = 4;
  localparam int K_MAX = 12;
  localparam int K_ACQUIRE = 4;
  localparam int ACQUIRE_UPDATES = 64;
  localparam int ACQUIRE_STUCK_LIMIT = 16;
  localparam int DECIM_W = 3;
  localparam int THR_COUNTS_W = 12;
  localparam int THR_MULT_W = 8;  // U4.4
  localparam int TOT_W = 4;
  localparam int MIN_TOT_W = 2;
  localparam int HIT_COUNT_W = 16;
  localparam int PILEUP_WINDOW_W = 4;
  localparam int PZ_LATENCY = 7;  // filter input to y
  localparam int PZ_READ_DELAY = 5;  // filter input to the tracker read of the same slot
  localparam int PT_READ_LATENCY = 1;  // tracker read slot to accumulator out
  localparam int HF_LATENCY = 2;  // hit finder input to over and hit out

  // LATENCY BUFFER
  localparam int RECORD_W = 16;
  localparam int LB_WORDS = 3;
  localparam int LB_DATA_W = 64;
  localparam int LB_CODE_W = 72;
  localparam int LB_XING_W = 10;  // crossing address modulo BUFFER_CROSSINGS
  localparam int LB_ADDR_W = 11;  // word address, 3 words a crossing
  localparam int LB_READ_LATENCY = 2;
  localparam int LB_WRITE_PHASE_0 = 2;
  localparam int LB_WRITE_PHASE_1 = 6;
  localparam int LB_WRITE_PHASE_2 = 10;
  localparam int FILL_W = 10;

  // TRIGGER AND TIMING
  localparam int BCID_W = 12;
  localparam int ORBIT_W = 20;
  localparam int EVENT_ID_W = 24;
  localparam int LATENCY_W = 10;
  localparam int WINDOW_W = 3;  // W - 1
  localparam int OFFSET_W = 3;  // magnitude of a non-positive offset
  localparam int SPACING_W = 8;
  localparam int CAL_DELAY_W = 8;
  localparam int CAL_GATE_W = 4;
  localparam int MAX_OUTSTANDING = 16;
  localparam int OUTSTANDING_W = 5;
  localparam int ORBIT_LEN_RESET = 3564;

  // DERANDOMIZER AND LINK
  localparam int DR_DEPTH = 256;
  localparam int DR_ADDR_W = 8;
  localparam int DR_COUNT_W = 9;
  localparam int DR_CODE_W = 20;
  localparam int DESC_DEPTH = 16;
  localparam int LINK_W = 32;
  localparam logic [7:0] FRAME_MARKER = 8'hDC;
  localparam logic [3:0] FRAME_VERSION = 4'h1;

  // TRIGGER PRIMITIVES
  localparam int TOWER_CHANNELS = 4;
  localparam int TP_VALUE_W = SAMPLE_W;  // contribution in whole counts
  localparam int TP_SUM_W = 16;
  localparam int TP_CODE_W = 7;
  localparam int TP_MANTISSA_W = 3;
  localparam int TP_SHIFT_W = 3;
  localparam int TP_THRESHOLD_W = 12;
  localparam int TP_THRESHOLD_RESET = 4;
  localparam int D_TP = 3;
  localparam logic [7:0] TP_MARKER = 8'hB5;
  localparam logic [TP_CODE_W-1:0] TP_CODE_MARKED = 7'd127;
  localparam int TP_CRC_W = 8;
  localparam logic [TP_CRC_W-1:0] TP_CRC_POLY = 8'h07;
  localparam logic [TP_CRC_W-1:0] TP_CRC_INIT = 8'hFF;
  localparam int TP_LANE_LATENCY = 10;  // phase s of P(t) to the lane's contribution of slot s

  // OPTIMAL FILTER
  localparam int OF_SETS = 4;
  localparam int OF_SET_W = 2;
  localparam int OF_TAPS = 8;
  localparam int OF_COEF_W = 16;  // S3.12
  localparam int OF_SUM_W = 33;  // exact sum of eight products of a sample and a coefficient
  localparam int OF_ENERGY_W = 18;  // quarter counts
  localparam int OF_ENERGY_SHIFT = 10;  // sum units (2^-12 count) to the energy field
  localparam int OF_TIME_W = 12;  // 1/256 crossing
  localparam int OF_TIME_SCALE_W = 8;  // tau = 2^8 * S_F / S_A
  localparam int OF_TIME_MIN_W = 17;
  localparam int OF_TIME_MIN_RESET = 400;
  localparam int OF_RECORD_W = 32;
  localparam int OF_SET_PER_WORD = 16;
  localparam int OF_SET_WORDS_MAX = MAX_CHANNELS / OF_SET_PER_WORD;

  // CONFIGURATION BUS
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int CFG_FIELD_W = 4;
  localparam int CFGBUS_LATENCY = 2;
  localparam int COUNTER_W = 32;

  // DERIVED SIZES
  function automatic int num_lanes(input int num_channels);
    return (num_channels + NUM_SHADOW + SLOTS_PER_LANE - 1) / SLOTS_PER_LANE;
  endfunction

  function automatic int num_slots(input int num_channels);
    return SLOTS_PER_LANE * num_lanes(num_channels);
  endfunction

  function automatic int buffer_crossings(input int latency_depth);
    return latency_depth + BUFFER_MARGIN;
  endfunction

  function automatic int bitmap_words(input int num_channels);
    return (num_channels + LINK_W - 1) / LINK_W;
  endfunction

  function automatic int num_towers(input int num_channels);
    return (num_channels + TOWER_CHANNELS - 1) / TOWER_CHANNELS;
  endfunction

  function automatic int tp_words(input int num_channels);
    return (TP_CODE_W * num_towers(num_channels) + LINK_W - 1) / LINK_W;
  endfunction

  // Global slot of a register channel index; physics channel c is slot c,
  // shadow channel 128+j is one of the last four slots.
  function automatic int chan_to_gslot(input int num_channels, input int chan);
    if (chan >= SHADOW_INDEX_BASE) begin
      return num_slots(num_channels) - NUM_SHADOW + (chan - SHADOW_INDEX_BASE);
    end
    return chan;
  endfunction

  typedef enum logic [1:0] {
    MODE_OFF      = 2'd0,
    MODE_PEDESTAL = 2'd1,
    MODE_RUN      = 2'd2
  } run_mode_e;

  // PER-CROSSING TIMING
  typedef struct packed {
    logic [BCID_W-1:0]    bcid;
    logic [ORBIT_W-1:0]   orbit;
    logic [LB_XING_W-1:0] xing_addr;  // crossing modulo BUFFER_CROSSINGS
    run_mode_e            mode;
    logic                 cal_gate;
    logic                 back_end_active;
    logic                 skip;  // physics slots not processed, decimated pedestal run
    logic                 tp_active;  // RUN with TP_CTRL.ENABLE at capture, frame sent
  } xing_info_t;

  // LANE INPUT
  typedef struct packed {
    logic                valid;
    logic [SLOT_W-1:0]   slot;
    logic [SAMPLE_W-1:0] sample;
    logic                saturated;
    logic                pileup;
    logic                masked;
    logic                acquire_start;
    logic                bypass;   // physics slot in PEDESTAL mode, filter passes x
    logic                restart;  // first RUN sample after the slot's PEDESTAL ones
  } lane_sample_t;

  typedef struct packed {
    logic [SAMPLE_W-1:0] sample;
    logic                saturated;
    logic                pileup;
  } record_t;

  // CHANNEL CONFIGURATION
  typedef struct packed {
    logic                    mask;
    logic                    thr_noise_mode;
    logic [THR_COUNTS_W-1:0] thr_counts;
    logic [THR_MULT_W-1:0]   thr_mult;
    logic [COEF_W-1:0]       coef_a;
    logic [COEF_W-1:0]       coef_b;
    logic [COEF_W-1:0]       coef_g;
    logic                    tp_enable;
  } chan_cfg_t;

  typedef logic [MAX_NEIGHBORS-1:0][MAP_W-1:0] chan_map_t;

  // Global settings, each field valid for the crossing that uses it.
  typedef struct packed {
    logic [SAMPLE_W-1:0]        sat_level;
    logic [SAMPLE_W-1:0]        pileup_step;
    logic [PILEUP_WINDOW_W-1:0] pileup_window;
    logic [SAMPLE_W-1:0]        shadow_baseline;
    logic                       peak_only;
    logic [MIN_TOT_W-1:0]       min_tot;
    logic [K_W-1:0]             ped_k;
    logic [DECIM_W-1:0]         ped_decim;
    logic [NOISE_W-1:0]         noise_default;
    logic                       keep_all;
    logic [TP_THRESHOLD_W-1:0]  tp_threshold;
    logic [EDGE_W-1:0][EDGE_SEL_W-1:0] edge_left_sel;
    logic [EDGE_W-1:0][EDGE_SEL_W-1:0] edge_right_sel;
  } lane_global_cfg_t;

  typedef struct packed {
    logic [BCID_W-1:0]      orbit_len;
    logic [BCID_W-1:0]      bcid_preset;
    logic [LATENCY_W-1:0]   latency;
    logic [WINDOW_W-1:0]    window_m1;
    logic [OFFSET_W-1:0]    offset_mag;
    logic                   keep_all;
    logic [SPACING_W-1:0]   min_spacing;
    logic [CAL_DELAY_W-1:0] cal_delay;
    logic [CAL_GATE_W-1:0]  cal_gate_len;
    logic [DECIM_W-1:0]     ped_decim;  // copy for the skip decision at capture
    logic                   tp_enable;  // copy for the TP-active bit at capture
    logic                   of_enable;  // OF_CTRL, copied into the accept queue
    logic                   of_records_only;
  } trig_cfg_t;

  // TRIGGER-PRIMITIVE SETTINGS AND LANE CONTRIBUTION
  typedef struct packed {
    logic [TP_SHIFT_W-1:0] shift;
  } tp_cfg_t;

  // Slot `slot` of a processed crossing; value and mark are zero unless the channel qualifies
  typedef struct packed {
    logic                  valid;
    logic [SLOT_W-1:0]     slot;
    logic                  mark;
    logic [TP_VALUE_W-1:0] value;
  } lane_tp_t;

  // LATENCY BUFFER PORTS
  typedef struct packed {
    logic                 valid;
    logic [1:0]           word;
    logic [LB_DATA_W-1:0] data;
  } lb_write_t;

  typedef struct packed {
    logic                 valid;
    logic [MAX_LANES-1:0] lanes;  // lanes whose memory is read
    logic [LB_ADDR_W-1:0] addr;
  } lb_read_req_t;

  typedef struct packed {
    logic                 valid;
    logic [LB_DATA_W-1:0] data;
    logic                 corrected;
    logic                 uncorrectable;
  } lb_read_rsp_t;

  // ACCEPT QUEUE
  typedef struct packed {
    logic [EVENT_ID_W-1:0] event_id;
    logic [BCID_W-1:0]     bcid;
    logic [ORBIT_W-1:0]    orbit;
    logic [LB_XING_W-1:0]  xing_addr;
    logic [WINDOW_W-1:0]   window_m1;
    logic [OFFSET_W-1:0]   offset_mag;
    logic                  keep_all;
    logic                  dropped_before;
    logic                  of_enable;
    logic                  of_records_only;
    logic [MAX_LANES-1:0]  lane_covered;
    logic [MAX_LANES-1:0]  lane_writing;
  } accept_entry_t;

  // DERANDOMIZER PORTS
  typedef struct packed {
    logic                 valid;
    logic [DR_ADDR_W-1:0] addr;
    logic [SAMPLE_W-1:0]  data;
  } dr_write_t;

  typedef struct packed {
    logic                  valid;
    logic [DR_COUNT_W-1:0] items;
  } dr_commit_t;

  typedef struct packed {
    logic [EVENT_ID_W-1:0]         event_id;
    logic [BCID_W-1:0]             bcid;
    logic [ORBIT_W-1:0]            orbit;
    logic [WINDOW_W-1:0]           window_m1;
    logic [OFFSET_W-1:0]           offset_mag;
    logic                          keep_all;
    logic                          dropped_before;
    logic                          truncated;
    logic                          partial;
    logic                          ecc_uncorrectable;
    logic                          ecc_corrected;
    logic                          of_enable;
    logic                          of_records_only;
    logic [7:0]                    shipped_count;
    logic [MAX_CHANNELS-1:0]       shipped;
    logic [MAX_CHANNELS-1:0]       chan_saturated;
    logic [MAX_CHANNELS-1:0]       chan_pileup;
  } descriptor_t;

  typedef struct packed {
    logic                valid;
    logic [SAMPLE_W-1:0] data;
    logic                uncorrectable;
    logic                corrected;
  } dr_item_t;

  // OPTIMAL-FILTER TABLES AND ITEM PATH
  typedef logic [OF_TAPS-1:0][OF_COEF_W-1:0] of_taps_t;

  typedef struct packed {
    of_taps_t a;
    of_taps_t b;
  } of_coef_set_t;

  typedef of_coef_set_t [OF_SETS-1:0] of_coef_table_t;
  typedef logic [MAX_CHANNELS-1:0][OF_SET_W-1:0] of_set_table_t;

  // One item as the link framer takes it; of two items in a cycle, item 0 comes first
  typedef struct packed {
    logic                valid;
    logic [CHAN_W-2:0]   channel;    // physics channel
    logic [WINDOW_W-1:0] index;      // position in the window, 0 is the earliest crossing
    logic                last;       // the channel's last item, index W - 1
    logic                saturated;  // the channel's saturated flag
    logic [SAMPLE_W-1:0] sample;
  } of_item_t;

  // CONFIGURATION BUS
  typedef enum logic [CFG_FIELD_W-1:0] {
    FIELD_CTRL       = 4'd0,
    FIELD_THRESHOLD  = 4'd1,
    FIELD_COEF_A     = 4'd2,
    FIELD_COEF_B     = 4'd3,
    FIELD_COEF_G     = 4'd4,
    FIELD_NEIGHBOR_0 = 4'd5,
    FIELD_NEIGHBOR_1 = 4'd6,
    FIELD_PEDESTAL   = 4'd8,
    FIELD_NOISE      = 4'd9,
    FIELD_HIT_COUNT  = 4'd10,
    FIELD_STATUS     = 4'd11
  } cfg_field_e;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [LANE_W-1:0]     lane;
    logic [SLOT_W-1:0]     slot;
    cfg_field_e            field;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0]            wstrb;
  } cfg_bus_req_t;

  typedef struct packed {
    logic                  valid;
    logic [APB_DATA_W-1:0] rdata;
  } cfg_bus_rsp_t;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0]            wstrb;
  } reg_req_t;

  typedef struct packed {
    logic                  ready;
    logic [APB_DATA_W-1:0] rdata;
    logic                  slverr;
  } reg_rsp_t;

  // MONITOR EVENTS, one-cycle pulses into the counters
  typedef struct packed {
    logic accept;
    logic reject_mode;
    logic reject_full;
    logic reject_spacing;
    logic bcr_misaligned;
    logic strobe_phase_error;
    logic phase_realign;
  } trig_events_t;

  typedef struct packed {
    logic truncated;
    logic [4:0] lb_corrected;
    logic [4:0] lb_uncorrectable;
  } builder_events_t;

  // SHADOW SELF-TEST
  localparam int ST_SHAPES = 4;
  localparam int ST_SHAPE_LEN = 16;
  localparam int ST_PERIOD_W = 8;
  localparam int ST_COUNT_W = 16;
  localparam int ST_SPAN = 24;  // crossings t0 .. t0 + 23 of one replay

  // Active self-test settings, each field valid for the crossing that uses it
  typedef struct packed {
    logic                                        enable;
    logic [BCID_W-1:0]                           start_bcid;
    logic [ST_PERIOD_W-1:0]                      period;
    logic [NUM_SHADOW-1:0][1:0]                  shape_sel;
    logic [ACC_W-1:0]                            ped_low;
    logic [ACC_W-1:0]                            ped_high;
    logic [NUM_SHADOW-1:0][2*ST_SHAPE_LEN-1:0]   expected;  // {keep, hit} per shadow
  } st_cfg_t;

  typedef logic [ST_SHAPES-1:0][ST_SHAPE_LEN-1:0][SAMPLE_W-1:0] st_shape_table_t;

  // One-cycle pulses at the verdict, per shadow channel
  typedef struct packed {
    logic [NUM_SHADOW-1:0] checked;
    logic [NUM_SHADOW-1:0] suppressed;
    logic [NUM_SHADOW-1:0] mismatch;
  } st_events_t;

  // STAGED REGISTER TABLES
  localparam int GLOBAL_STAGED = 19;  // ORBIT_LEN to EDGE_RIGHT_1, TP_CTRL, TP_THRESHOLD, OF_CTRL
  localparam int GLOBAL_INDEX_W = 5;
  localparam int ST_WORDS = 7;  // ST_CTRL, ST_PED_LOW, ST_PED_HIGH, ST_EXPECT_0 to 3
  localparam int ST_WORD_INDEX_W = 3;
  localparam int ST_SHAPE_INDEX_W = 6;
  localparam int OF_WORD_INDEX_W = 6;  // OF_COEF word, and OF_SET_k in its low bits

endpackage
