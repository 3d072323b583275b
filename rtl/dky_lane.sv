// One lane: filter, pedestal tracker, hit finder, history and channel bank for 11 slots.
module dky_lane
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 128,
  parameter int NUM_NEIGHBORS = 8,
  parameter int LANE_INDEX    = 0
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      test_mode,
  input  logic [PHASE_W-1:0]        pl_lane_phase,
  input  logic                      pl_lane_start,
  input  logic                      pl_lane_realign,
  input  xing_info_t                tt_lane_xing,
  input  logic                      tt_lane_ped_cal_gate,
  input  logic [6:0]                tt_lane_ped_bcid,
  input  lane_sample_t              ic_lane_sample,
  input  logic                      ic_lane_enable,
  input  lane_global_cfg_t          cfg_lane_global,
  input  logic [COMMIT_STAGES-1:0]  cfg_lane_commit_stage,
  input  cfg_bus_req_t              cfg_lane_req,
  output cfg_bus_rsp_t              lane_cfg_rsp,
  output logic                      lane_cfg_tmr_corrected,
  output logic [SLOTS_PER_LANE-1:0] lane_ic_mask,
  output logic                      lane_nk_hit,
  output chan_map_t                 lane_nk_map,
  input  logic [SLOTS_PER_LANE-1:0] nk_lane_keep,
  input  logic [SLOTS_PER_LANE-1:0] nk_lane_gate,
  output lb_write_t                 lane_lb_write,
  output logic                      lane_st_acq_valid,
  output logic                      lane_st_acquiring,
  output logic [ACC_W-1:0]          lane_st_acc,
  output lane_tp_t                  lane_tp_contrib
);

  localparam int NUM_LANES = num_lanes(NUM_CHANNELS);
  localparam int NUM_SLOTS = num_slots(NUM_CHANNELS);
  localparam int XING_W = 4;
  localparam int OVER_WINDOW = 2;
  localparam int WORK_HISTORY = D_GATE + 1 + OVER_WINDOW;
  localparam int BCID_LOW_W = 7;
  localparam int SLOT_RANGE = 2 ** SLOT_W;

  function automatic logic [SLOTS_PER_LANE-1:0] used_slots();
    logic [SLOTS_PER_LANE-1:0] used;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      used[slot] = (slot * NUM_LANES + LANE_INDEX < NUM_CHANNELS)
                || (slot * NUM_LANES + LANE_INDEX >= NUM_SLOTS - NUM_SHADOW);
    end
    return used;
  endfunction

  function automatic logic [SLOTS_PER_LANE-1:0] physics_slots();
    logic [SLOTS_PER_LANE-1:0] physics;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      physics[slot] = slot * NUM_LANES + LANE_INDEX < NUM_CHANNELS;
    end
    return physics;
  endfunction

  localparam logic [SLOTS_PER_LANE-1:0] USED = used_slots();
  localparam logic [SLOTS_PER_LANE-1:0] PHYSICS = physics_slots();
  localparam logic [SLOT_RANGE-1:0] PHYSICS_VECTOR = SLOT_RANGE'(PHYSICS);  // padded to the slot index range

  // Physics slot of the pedestal update prepared at each phase: slot p - 5 from
  // phase 5 on, slot p + 6 before it
  function automatic logic [SLOT_RANGE-1:0] physics_update_phases();
    physics_update_phases = '0;
    for (int phase = 0; phase < SLOTS_PER_LANE; phase++) begin
      physics_update_phases[phase] = PHYSICS[(phase >= PHASE_LAST - 5) ? phase - (PHASE_LAST - 5)
                                                                      : phase + 6];
    end
  endfunction

  localparam logic [SLOT_RANGE-1:0] PHYSICS_UPDATE = physics_update_phases();

  // LANE CLOCK
  logic lane_clk;
  logic bank_hf_clear;

  // A hit-counter clear opens the gate for its own cycle, so it also reaches an idle lane.
  // The gate is also open in reset, so that no history sampled on the lane clock
  // spans a reset.
  dky_clock_gate u_clock_gate (
    .clk       (clk),
    .cg_enable (ic_lane_enable || bank_hf_clear || !rst_n),
    .test_mode (test_mode),
    .gated_clk (lane_clk)
  );

  // CHANNEL BANK
  chan_cfg_t [SLOTS_PER_LANE-1:0] bank_lane_cfg;
  logic [SLOTS_PER_LANE-1:0]      bank_lane_mask;
  logic [SLOT_W-1:0]              bank_rb_slot;
  logic [ACC_W-1:0]               pt_bank_acc;
  logic [NOISE_W-1:0]             pt_bank_noise;
  logic                           pt_bank_acquiring;
  logic [HIT_COUNT_W-1:0]         hf_bank_hit_count;

  logic lane_bank_map_skip;

  dky_channel_bank #(
    .NUM_CHANNELS  (NUM_CHANNELS),
    .NUM_NEIGHBORS (NUM_NEIGHBORS),
    .LANE_INDEX    (LANE_INDEX)
  ) u_channel_bank (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .test_mode              (test_mode),
    .pl_bank_phase          (pl_lane_phase),
    .pl_bank_realign        (pl_lane_realign),
    .lane_bank_map_skip     (lane_bank_map_skip),
    .cfg_bank_commit_stage  (cfg_lane_commit_stage),
    .cfg_bank_req           (cfg_lane_req),
    .bank_cfg_rsp           (lane_cfg_rsp),
    .bank_cfg_tmr_corrected (lane_cfg_tmr_corrected),
    .bank_lane_cfg          (bank_lane_cfg),
    .bank_lane_mask         (bank_lane_mask),
    .bank_nk_map            (lane_nk_map),
    .bank_rb_slot           (bank_rb_slot),
    .bank_hf_clear          (bank_hf_clear),
    .pt_bank_acc            (pt_bank_acc),
    .pt_bank_noise          (pt_bank_noise),
    .pt_bank_acquiring      (pt_bank_acquiring),
    .hf_bank_hit_count      (hf_bank_hit_count)
  );

  assign lane_ic_mask = bank_lane_mask;

  // CROSSING BOOKKEEPING
  // Kept on the free-running clock, so that crossings seen while the lane was
  // gated are still counted and marked as carrying no work.
  logic [XING_W-1:0]       xing_count;
  logic [XING_W-1:0]       xing_now;
  logic                    work_now;
  logic                    work_prev;
  logic                    live_prev;
  logic [WORK_HISTORY-1:0] work_history;
  logic [1:0]              live_history;
  logic [WORK_HISTORY-1:0] work_past;  // bit k is crossing c - 1 - k
  logic [1:0]              live_past;
  logic                    skip_prev;
  logic [WORK_HISTORY-1:0] skip_history;
  logic [WORK_HISTORY-1:0] skip_past;  // physics slots of crossing c - 1 - k skipped

  assign work_now = (tt_lane_xing.mode != MODE_OFF) && |(~bank_lane_mask & USED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_prev <= 1'b0;
      live_prev <= 1'b0;
      skip_prev <= 1'b0;
    end else begin
      work_prev <= work_now;
      live_prev <= tt_lane_xing.mode != MODE_OFF;
      skip_prev <= tt_lane_xing.skip;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_count <= '0;
      work_history <= '0;
      live_history <= '0;
      skip_history <= '0;
    end else if (pl_lane_start) begin
      xing_count <= xing_count + 1'b1;
      work_history <= {work_history[WORK_HISTORY-2:0], work_prev};
      live_history <= {live_history[0], live_prev};
      skip_history <= {skip_history[WORK_HISTORY-2:0], skip_prev};
    end
  end

  assign xing_now = xing_count + XING_W'(pl_lane_start);
  assign work_past = pl_lane_start ? {work_history[WORK_HISTORY-2:0], work_prev} : work_history;
  assign live_past = pl_lane_start ? {live_history[0], live_prev} : live_history;
  assign skip_past = pl_lane_start ? {skip_history[WORK_HISTORY-2:0], skip_prev} : skip_history;

  // The map entries registered now serve S(t) of the next slot, formed in P(t + 4)
  assign lane_bank_map_skip = (pl_lane_phase == PHASE_W'(PHASE_LAST)) ? skip_past[2] : skip_past[3];

  // FILTER INPUT
  typedef struct packed {
    logic                    masked;
    logic                    noise_mode;
    logic [THR_COUNTS_W-1:0] threshold;  // THR_MULT in noise mode, else THR_COUNTS
    logic                    peak_only;
    logic [MIN_TOT_W-1:0]    min_tot;
    logic                    look_ahead;  // the crossing before this sample was processed
    logic                    start;       // acquisition start, for the noise restart
    logic                    restart;     // return to RUN
    logic                    tp_valid;    // physics slot of a TP-active crossing
    logic                    tp_qualify;  // and TP_ENABLE set and unmasked
    logic                    tp_mark;     // and saturated
  } hit_settings_t;

  chan_cfg_t                 l0_cfg;
  logic                      l0_start;
  logic                      l0_prime;
  logic                      l0_restart;
  logic                      l0_prime_pending;
  logic                      l0_restart_pending;
  logic                      l0_physics;
  logic                      l0_look_ahead;
  logic                      l0_tp_active;
  logic                      l0_tp_valid;
  logic                      l0_tp_qualify;
  logic [SLOTS_PER_LANE-1:0] prime_pending;
  logic [SLOTS_PER_LANE-1:0] restart_pending;
  logic [SLOTS_PER_LANE-1:0] hist_lane_prime_drop;
  logic [SLOTS_PER_LANE-1:0] hist_lane_restart_drop;
  logic [SLOTS_PER_LANE-1:0] hist_lane_load_cut;
  logic [SLOTS_PER_LANE-1:0] hist_lane_restart_cut;
  logic [SLOTS_PER_LANE-1:0] hist_lane_start_cut;
  logic [SLOTS_PER_LANE-1:0] start_cut_s0;
  logic [SLOTS_PER_LANE-1:0] load_cut_s0;
  logic [SLOTS_PER_LANE-1:0] restart_cut_s0;
  hit_settings_t             l0_settings;

  always_comb begin
    l0_cfg = bank_lane_cfg[0];
    l0_prime_pending = 1'b0;
    l0_restart_pending = 1'b0;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      if (ic_lane_sample.slot == SLOT_W'(slot)) begin
        l0_cfg = bank_lane_cfg[slot];
        l0_prime_pending = prime_pending[slot];
        l0_restart_pending = restart_pending[slot];
      end
    end
  end

  assign l0_start = ic_lane_sample.valid && ic_lane_sample.acquire_start;
  assign l0_prime = ic_lane_sample.valid && (l0_start || l0_prime_pending)
                 && !ic_lane_sample.masked && !ic_lane_sample.saturated;

  // A return primes the filter whatever the mask and saturation of its sample.
  // A bypassed sample cannot take a return that is still pending.
  assign l0_restart = ic_lane_sample.valid && !ic_lane_sample.bypass
                   && (ic_lane_sample.restart || l0_restart_pending);

  // A prime or a return dropped by a realignment is taken again by the slot's next sample
  logic pending_clk;

  dky_clock_gate u_pending_gate (
    .clk       (lane_clk),
    .cg_enable (ic_lane_sample.valid || pl_lane_realign),
    .test_mode (test_mode),
    .gated_clk (pending_clk)
  );

  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_prime
    logic pending_write;

    assign pending_write = ic_lane_sample.valid && (ic_lane_sample.slot == SLOT_W'(slot));

    always_ff @(posedge pending_clk or negedge rst_n) begin
      if (!rst_n) begin
        prime_pending[slot] <= 1'b0;
      end else if (pl_lane_realign && hist_lane_prime_drop[slot]) begin
        prime_pending[slot] <= 1'b1;
      end else if (pending_write) begin
        prime_pending[slot] <= (l0_start || prime_pending[slot]) && !(l0_prime && !pl_lane_realign);
      end
    end

    always_ff @(posedge pending_clk or negedge rst_n) begin
      if (!rst_n) begin
        restart_pending[slot] <= 1'b0;
      end else if (pl_lane_realign && hist_lane_restart_drop[slot]) begin
        restart_pending[slot] <= 1'b1;
      end else if (pending_write) begin
        restart_pending[slot] <= 1'b0;
      end
    end
  end

  // Options read here are those of the previous crossing, which is the one
  // whose hit bit the hit finder qualifies together with this sample. Only the
  // threshold field of the slot's mode is carried. For a physics slot the
  // previous crossing counts as processed only if it was not skipped.
  assign l0_physics = PHYSICS_VECTOR[ic_lane_sample.slot];
  assign l0_look_ahead = (pl_lane_phase == '0) ? live_past[1] && !(skip_past[1] && l0_physics)
                                               : live_past[0] && !(skip_past[0] && l0_physics);

  // Slot 10 enters at phase 0 of the next period, when the crossing record has
  // moved on, so it takes the bit held at the capture cycle
  logic tp_active_held;

  assign l0_tp_active = (pl_lane_phase == '0) ? tp_active_held : tt_lane_xing.tp_active;
  assign l0_tp_valid = l0_physics && l0_tp_active;
  assign l0_tp_qualify = l0_tp_valid && l0_cfg.tp_enable && !ic_lane_sample.masked;

  always_comb begin
    l0_settings.masked = ic_lane_sample.masked;
    l0_settings.noise_mode = l0_cfg.thr_noise_mode;
    l0_settings.threshold = l0_cfg.thr_noise_mode ? THR_COUNTS_W'(l0_cfg.thr_mult)
                                                  : l0_cfg.thr_counts;
    l0_settings.peak_only = cfg_lane_global.peak_only;
    l0_settings.min_tot = cfg_lane_global.min_tot;
    l0_settings.look_ahead = l0_look_ahead;
    l0_settings.start = l0_start;
    l0_settings.restart = l0_restart;
    l0_settings.tp_valid = l0_tp_valid;
    l0_settings.tp_qualify = l0_tp_qualify;
    l0_settings.tp_mark = l0_tp_qualify && ic_lane_sample.saturated;
  end

  // The settings travel with the sample through the filter's pass stages, to
  // the hit finder input
  logic                pz_read_valid;
  logic [SLOT_W-1:0]   pz_read_slot;
  logic                pz_out_valid;
  logic [SLOT_W-1:0]   pz_out_slot;
  logic [Y_W-1:0]      pz_out_y;
  hit_settings_t       hf_settings;

  dky_pz_filter #(
    .TAG_W ($bits(hit_settings_t))
  ) u_pz_filter (
    .clk           (lane_clk),
    .rst_n         (rst_n),
    .test_mode     (test_mode),
    .pz_flush      (pl_lane_realign),
    .pz_in_valid   (ic_lane_sample.valid),
    .pz_in_slot    (ic_lane_sample.slot),
    .pz_in_sample  (ic_lane_sample.sample),
    .pz_in_prime   (l0_prime || l0_restart),
    .pz_in_bypass  (ic_lane_sample.bypass),
    .pz_in_tag     (l0_settings),
    .pz_in_coef_a  (l0_cfg.coef_a),
    .pz_in_coef_b  (l0_cfg.coef_b),
    .pz_in_coef_g  (l0_cfg.coef_g),
    .pz_read_valid (pz_read_valid),
    .pz_read_slot  (pz_read_slot),
    .pz_out_valid  (pz_out_valid),
    .pz_out_slot   (pz_out_slot),
    .pz_out_y      (pz_out_y),
    .pz_out_tag    (hf_settings)
  );

  // PEDESTAL TRACKER
  logic [ACC_W-1:0]    pt_rd_acc;
  logic [NOISE_W-1:0]  pt_rd_noise;
  logic                pt_rd_acquiring;
  logic                pt_rd_pending;

  typedef struct packed {
    logic                valid;
    logic [SLOT_W-1:0]   slot;
    logic [SLOTS_PER_LANE-1:0] select;  // one-hot slot
    logic [Y_W-1:0]      y;
    logic                prime;
    logic                gate;
    logic                over;
    logic                saturated;
    logic                masked;
    logic                skip;
    logic                restart;
    logic                start;
    logic [K_W-1:0]      k;
    logic [NOISE_W-1:0]  noise_default;
  } ped_update_t;

  ped_update_t upd_s0;

  dky_pedestal_tracker u_pedestal_tracker (
    .clk                  (lane_clk),
    .rst_n                (rst_n),
    .test_mode            (test_mode),
    .pt_start_valid       (l0_start),
    .pt_start_slot        (ic_lane_sample.slot),
    .pt_rd_valid          (pz_read_valid),
    .pt_rd_slot           (pz_read_slot),
    .pt_rd_acc            (pt_rd_acc),
    .pt_rd_noise          (pt_rd_noise),
    .pt_rd_acquiring      (pt_rd_acquiring),
    .pt_rd_pending        (pt_rd_pending),
    .pt_upd_valid         (upd_s0.valid),
    .pt_upd_slot          (upd_s0.slot),
    .pt_upd_select        (upd_s0.select),
    .pt_upd_y             (upd_s0.y),
    .pt_upd_prime         (upd_s0.prime),
    .pt_upd_gate          (upd_s0.gate),
    .pt_upd_over          (upd_s0.over),
    .pt_upd_saturated     (upd_s0.saturated),
    .pt_upd_masked        (upd_s0.masked),
    .pt_upd_skip          (upd_s0.skip),
    .pt_upd_restart       (upd_s0.restart),
    .pt_upd_start         (upd_s0.start),
    .pt_upd_k             (upd_s0.k),
    .pt_upd_noise_default (upd_s0.noise_default),
    .pt_load_cut          (load_cut_s0),
    .pt_restart_cut       (restart_cut_s0),
    .pt_start_cut         (start_cut_s0),
    .pt_rb_slot           (bank_rb_slot),
    .pt_rb_acc            (pt_bank_acc),
    .pt_rb_noise          (pt_bank_noise),
    .pt_rb_acquiring      (pt_bank_acquiring),
    .pt_last_acc          (lane_st_acc)
  );

  // TRACKER VALUES
  // The tracker is read with the pedestal update, two cycles before y leaves the
  // filter, so its values wait a cycle here and meet y at the hit finder input.
  logic                     read_valid_s6;
  logic [ACC_W-1:0]         read_acc_s7;
  logic [NOISE_W:0]         read_sigma_s7;
  logic                     read_acquiring_s7;
  logic                     read_pending_s7;

  always_ff @(posedge lane_clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s6 <= 1'b0;
    end else begin
      read_valid_s6 <= pz_read_valid;
    end
  end

  logic read_clk;

  dky_clock_gate u_read_gate (
    .clk       (lane_clk),
    .cg_enable (read_valid_s6),
    .test_mode (test_mode),
    .gated_clk (read_clk)
  );

  always_ff @(posedge read_clk or negedge rst_n) begin
    if (!rst_n) begin
      read_acc_s7 <= '0;
      read_sigma_s7 <= '0;
      read_acquiring_s7 <= 1'b0;
      read_pending_s7 <= 1'b0;
    end else if (read_valid_s6) begin
      read_acc_s7 <= pt_rd_acc;
      read_sigma_s7 <= {1'b0, pt_rd_noise} + {3'b000, pt_rd_noise[NOISE_W-1:2]};
      read_acquiring_s7 <= pt_rd_acquiring;
      read_pending_s7 <= pt_rd_pending;
    end
  end

  // SELF-TEST TAP
  // Acquiring flag of the last slot as it enters the hit finder
  assign lane_st_acq_valid = pz_out_valid && (pz_out_slot == SLOT_W'(PHASE_LAST));
  assign lane_st_acquiring = read_acquiring_s7;

  // HIT FINDER
  logic              hf_out_valid;
  logic [SLOT_W-1:0] hf_out_slot;
  logic              hf_out_over;
  logic              hf_out_hit_prev;

  dky_hit_finder u_hit_finder (
    .clk                (lane_clk),
    .rst_n              (rst_n),
    .test_mode          (test_mode),
    .hf_flush           (pl_lane_realign),
    .hf_in_valid        (pz_out_valid),
    .hf_in_slot         (pz_out_slot),
    .hf_in_y            (pz_out_y),
    .hf_in_acc          (read_acc_s7),
    .hf_in_sigma        (read_sigma_s7),
    .hf_in_acquiring    (read_acquiring_s7),
    .hf_in_masked       (hf_settings.masked),
    .hf_in_noise_mode   (hf_settings.noise_mode),
    .hf_in_thr_counts   (hf_settings.threshold),
    .hf_in_thr_mult     (hf_settings.threshold[THR_MULT_W-1:0]),
    .hf_in_peak_only    (hf_settings.peak_only),
    .hf_in_min_tot      (hf_settings.min_tot),
    .hf_in_look_ahead   (hf_settings.look_ahead),
    .hf_in_tp_valid     (hf_settings.tp_valid),
    .hf_in_tp_qualify   (hf_settings.tp_qualify),
    .hf_in_tp_mark      (hf_settings.tp_mark),
    .hf_in_tp_threshold (cfg_lane_global.tp_threshold),
    .hf_out_valid       (hf_out_valid),
    .hf_out_slot        (hf_out_slot),
    .hf_out_over        (hf_out_over),
    .hf_out_hit_prev    (hf_out_hit_prev),
    .hf_out_tp          (lane_tp_contrib),
    .hf_rb_slot         (bank_rb_slot),
    .hf_rb_hit_count    (hf_bank_hit_count),
    .hf_rb_clear        (bank_hf_clear)
  );

  // HIT BITS
  // hit(t) of slot s leaves the hit finder in the cycle before phase s of
  // P(t+2), which is phase 10 of P(t+1) for slot 0. A physics slot has no hit
  // bit for a skipped crossing, whose over bit the finder never formed.
  logic hit_live;
  logic hit_skip;

  assign hit_skip = ((pl_lane_phase == PHASE_W'(PHASE_LAST)) ? skip_past[0] : skip_past[1])
                 && PHYSICS_VECTOR[hf_out_slot];
  assign hit_live = ((pl_lane_phase == PHASE_W'(PHASE_LAST)) ? live_past[0] : live_past[1])
                 && !hit_skip;

  always_ff @(posedge lane_clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_nk_hit <= 1'b0;
    end else begin
      lane_nk_hit <= hf_out_valid && hf_out_hit_prev && hit_live && !pl_lane_realign;
    end
  end

  // HISTORY AND BUFFER WORDS
  logic [SLOT_W-1:0] hist_lane_upd_slot;
  logic              hist_lane_upd_late;
  logic [Y_W-1:0]    hist_lane_upd_y;
  logic              hist_lane_upd_prime;
  logic              hist_lane_upd_restart;
  logic              hist_lane_upd_start;
  logic              hist_lane_upd_saturated;
  logic              hist_lane_upd_masked;
  logic [2*OVER_WINDOW:0] hist_lane_upd_over;
  record_t           l0_record;
  logic              hist_over_skip;

  assign l0_record = '{
    sample:    ic_lane_sample.sample,
    saturated: ic_lane_sample.saturated,
    pileup:    ic_lane_sample.pileup
  };

  // over(t) of slot s is written at phase s - 1 of P(t + 1), of slot 0 at phase 10 of P(t)
  assign hist_over_skip = (pl_lane_phase == PHASE_W'(PHASE_LAST)) ? tt_lane_xing.skip : skip_past[0];

  dky_lane_history #(
    .NUM_CHANNELS (NUM_CHANNELS),
    .LANE_INDEX   (LANE_INDEX)
  ) u_lane_history (
    .clk                       (lane_clk),
    .rst_n                     (rst_n),
    .test_mode                 (test_mode),
    .pl_hist_phase             (pl_lane_phase),
    .pl_hist_realign           (pl_lane_realign),
    .lane_hist_xing            (xing_now),
    .lane_hist_valid           (ic_lane_sample.valid),
    .lane_hist_slot            (ic_lane_sample.slot),
    .lane_hist_record          (l0_record),
    .lane_hist_masked          (ic_lane_sample.masked),
    .lane_hist_prime           (l0_prime),
    .lane_hist_restart         (l0_restart),
    .lane_hist_skip            ({skip_past[0], tt_lane_xing.skip}),
    .lane_hist_over_skip       (hist_over_skip),
    .pz_hist_valid             (pz_out_valid),
    .pz_hist_slot              (pz_out_slot),
    .pz_hist_y                 (pz_out_y),
    .lane_hist_y_start         (hf_settings.start),
    .lane_hist_y_restart       (hf_settings.restart && !read_pending_s7),
    .hf_hist_valid             (hf_out_valid),
    .hf_hist_over              (hf_out_over),
    .hist_lane_upd_slot        (hist_lane_upd_slot),
    .hist_lane_upd_late        (hist_lane_upd_late),
    .hist_lane_upd_y           (hist_lane_upd_y),
    .hist_lane_upd_prime       (hist_lane_upd_prime),
    .hist_lane_upd_restart     (hist_lane_upd_restart),
    .hist_lane_upd_start       (hist_lane_upd_start),
    .hist_lane_upd_saturated   (hist_lane_upd_saturated),
    .hist_lane_upd_masked      (hist_lane_upd_masked),
    .hist_lane_upd_over        (hist_lane_upd_over),
    .hist_lane_prime_drop      (hist_lane_prime_drop),
    .hist_lane_restart_drop    (hist_lane_restart_drop),
    .lane_hist_upd_work        ({work_past[D_GATE], work_past[D_GATE-1]}),
    .lane_hist_upd_skip        ({skip_past[D_GATE], skip_past[D_GATE-1]}),
    .hist_lane_load_cut        (hist_lane_load_cut),
    .hist_lane_restart_cut     (hist_lane_restart_cut),
    .hist_lane_start_cut       (hist_lane_start_cut),
    .lane_hist_write           (work_past[D_KEEP-1] && !skip_past[D_KEEP-1]),
    .lane_hist_back_end        (tt_lane_xing.back_end_active),
    .lane_hist_keep_all        (cfg_lane_global.keep_all),
    .nk_hist_keep              (nk_lane_keep),
    .hist_lb_write             (lane_lb_write)
  );

  // PEDESTAL UPDATE
  // The update of crossing t runs from phase 6 of P(t+7) to phase 5 of P(t+8).
  // Gate vector and stage-7 settings hold for t until phase 0 of P(t+8), the
  // tracker's view of t until phase 10 of P(t+7), so later updates use copies.
  typedef struct packed {
    logic [K_W-1:0]     k;
    logic [DECIM_W-1:0] decim;
    logic [NOISE_W-1:0] noise_default;
  } ped_settings_t;

  logic [SLOTS_PER_LANE-1:0] gate_held;
  ped_settings_t             ped_live;
  ped_settings_t             ped_held;
  logic                      cal_gate_held;
  logic [BCID_LOW_W-1:0]     bcid_held;

  assign ped_live = '{
    k:             cfg_lane_global.ped_k,
    decim:         cfg_lane_global.ped_decim,
    noise_default: cfg_lane_global.noise_default
  };

  logic gate_held_clk;
  logic update_held_clk;

  dky_clock_gate u_gate_held_gate (
    .clk       (lane_clk),
    .cg_enable (pl_lane_phase == '0),
    .test_mode (test_mode),
    .gated_clk (gate_held_clk)
  );

  dky_clock_gate u_update_held_gate (
    .clk       (lane_clk),
    .cg_enable (pl_lane_phase == PHASE_W'(PHASE_LAST) || pl_lane_realign),
    .test_mode (test_mode),
    .gated_clk (update_held_clk)
  );

  always_ff @(posedge gate_held_clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_held <= '0;
      ped_held <= '0;
    end else if (pl_lane_phase == '0) begin
      gate_held <= nk_lane_gate;
      ped_held <= ped_live;
    end
  end

  // A realigning capture ends the period early and loads them as phase 10 would
  always_ff @(posedge update_held_clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_gate_held <= 1'b0;
      bcid_held <= '0;
    end else if (pl_lane_phase == PHASE_W'(PHASE_LAST) || pl_lane_realign) begin
      cal_gate_held <= tt_lane_ped_cal_gate;
      bcid_held <= tt_lane_ped_bcid;
    end
  end

  // TP-active bit of the crossing whose slot 10 enters at the next phase 0
  always_ff @(posedge update_held_clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_active_held <= 1'b0;
    end else if (pl_lane_phase == PHASE_W'(PHASE_LAST) || pl_lane_realign) begin
      tp_active_held <= tt_lane_xing.tp_active;
    end
  end

  logic                  upd_use_held;
  logic                  upd_gate_bit;
  ped_settings_t         upd_settings;
  logic                  upd_cal_gate;
  logic [BCID_LOW_W-1:0] upd_bcid;
  logic [BCID_LOW_W-1:0] upd_decim_mask;
  logic [K_W-1:0]        upd_k;
  logic                  upd_work;
  logic                  upd_skipped;
  logic                  upd_physics;
  logic [2*OVER_WINDOW:0] upd_over_work;
  ped_update_t           upd_next;

  assign upd_use_held = hist_lane_upd_late && (pl_lane_phase != '0);
  // Vectors padded to the slot index range
  logic [SLOT_RANGE-1:0] upd_gate_vector;
  logic [SLOT_RANGE-1:0] upd_used_vector;

  assign upd_gate_vector = SLOT_RANGE'(upd_use_held ? gate_held : nk_lane_gate);
  assign upd_used_vector = SLOT_RANGE'(USED);
  assign upd_gate_bit = upd_gate_vector[hist_lane_upd_slot];
  assign upd_settings = upd_use_held ? ped_held : ped_live;
  assign upd_cal_gate = hist_lane_upd_late ? cal_gate_held : tt_lane_ped_cal_gate;
  assign upd_bcid = hist_lane_upd_late ? bcid_held : tt_lane_ped_bcid;
  assign upd_decim_mask = ~({BCID_LOW_W{1'b1}} << upd_settings.decim);
  assign upd_work = hist_lane_upd_late ? work_past[D_GATE] : work_past[D_GATE-1];
  // Taken from the phase, not the update slot, to keep it off the gate bit's path
  assign upd_physics = PHYSICS_UPDATE[pl_lane_phase];
  assign upd_skipped = upd_physics && (hist_lane_upd_late ? skip_past[D_GATE] : skip_past[D_GATE-1]);

  // Over bits of crossings without work are stale, because the lane was gated,
  // and so are those of physics slots in skipped crossings, which were not written
  always_comb begin
    for (int index = 0; index <= 2 * OVER_WINDOW; index++) begin
      upd_over_work[index] = hist_lane_upd_late
        ? work_past[D_GATE + OVER_WINDOW - index]
          && !(upd_physics && skip_past[D_GATE + OVER_WINDOW - index])
        : work_past[D_GATE - 1 + OVER_WINDOW - index]
          && !(upd_physics && skip_past[D_GATE - 1 + OVER_WINDOW - index]);
    end
  end

  always_comb begin
    if (upd_settings.k < K_W'(K_MIN)) begin
      upd_k = K_W'(K_MIN);
    end else if (upd_settings.k > K_W'(K_MAX)) begin
      upd_k = K_W'(K_MAX);
    end else begin
      upd_k = upd_settings.k;
    end
  end

  always_comb begin
    upd_next.valid = upd_work && upd_used_vector[hist_lane_upd_slot] && !upd_skipped;
    upd_next.slot = hist_lane_upd_slot;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      upd_next.select[slot] = hist_lane_upd_slot == SLOT_W'(slot);
    end
    upd_next.y = hist_lane_upd_y;
    upd_next.prime = hist_lane_upd_prime;
    upd_next.restart = hist_lane_upd_restart;
    upd_next.start = hist_lane_upd_start;
    upd_next.gate = upd_gate_bit || |(hist_lane_upd_over & upd_over_work);
    upd_next.over = hist_lane_upd_over[OVER_WINDOW];
    upd_next.saturated = hist_lane_upd_saturated;
    upd_next.masked = hist_lane_upd_masked;
    upd_next.skip = upd_cal_gate || ((upd_bcid & upd_decim_mask) != '0);
    upd_next.k = upd_k;
    upd_next.noise_default = upd_settings.noise_default;
  end

  // The update fields clock only for an update, its valid bit every cycle. The
  // gate alone holds the fields, so the valid stays off their data path.
  logic update_clk;
  logic cut_clk;

  dky_clock_gate u_update_gate (
    .clk       (lane_clk),
    .cg_enable (upd_next.valid),
    .test_mode (test_mode),
    .gated_clk (update_clk)
  );

  ped_update_t upd_fields_s0;
  logic        upd_valid_s0;

  always_ff @(posedge update_clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_fields_s0 <= '0;
    end else begin
      upd_fields_s0 <= upd_next;
    end
  end

  always_ff @(posedge lane_clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_s0 <= 1'b0;
    end else begin
      upd_valid_s0 <= upd_next.valid && !pl_lane_realign;
    end
  end

  always_comb begin
    upd_s0 = upd_fields_s0;
    upd_s0.valid = upd_valid_s0;
  end

  // Loads and noise restarts cut by a realignment reach the tracker a cycle
  // after the strobe, off its late path. That cycle carries no update, because
  // the update prepared with the strobe was dropped.
  dky_clock_gate u_cut_gate (
    .clk       (lane_clk),
    .cg_enable (pl_lane_realign || |load_cut_s0 || |restart_cut_s0 || |start_cut_s0),
    .test_mode (test_mode),
    .gated_clk (cut_clk)
  );

  always_ff @(posedge cut_clk or negedge rst_n) begin
    if (!rst_n) begin
      load_cut_s0 <= '0;
      restart_cut_s0 <= '0;
      start_cut_s0 <= '0;
    end else if (pl_lane_realign || |load_cut_s0 || |restart_cut_s0 || |start_cut_s0) begin
      load_cut_s0 <= hist_lane_load_cut;
      restart_cut_s0 <= hist_lane_restart_cut;
      start_cut_s0 <= hist_lane_start_cut;
    end
  end

  // The lane takes the run mode from the crossing record and its own fields from
  // the global settings. The mask comes with the sample, and the hit-finder slot
  // is checked by the lane checker.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{tt_lane_xing, cfg_lane_global, l0_cfg.mask, hf_out_slot};
  // verilator lint_on UNUSEDSIGNAL

endmodule
