// Shadow self-test: replay schedule, pulse-shape stimulus and the verdict of each replay.
module dky_self_test
  import dky_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                test_mode,
  input  logic [PHASE_W-1:0]                  pl_st_phase,
  input  logic                                pl_st_locked,
  input  logic                                pl_st_capture,
  input  logic                                pl_st_start,
  input  logic                                pl_st_strobe_ok,
  input  logic                                pl_st_realign,
  input  logic                                pl_st_fcmd_resync,
  input  xing_info_t                          tt_st_xing,
  input  logic [COMMIT_STAGES-1:0]            cfg_st_commit_stage,
  input  lane_global_cfg_t                    cfg_st_global,
  input  st_cfg_t                             cfg_st_cfg,
  input  st_shape_table_t                     cfg_st_shapes,
  input  logic [NUM_SHADOW-1:0]               lane_st_mask,
  input  logic [NUM_SHADOW-1:0]               lane_st_hit,
  input  logic [NUM_SHADOW-1:0]               lane_st_acq_valid,
  input  logic [NUM_SHADOW-1:0]               lane_st_acquiring,
  input  logic [NUM_SHADOW-1:0][ACC_W-1:0]    lane_st_acc,
  input  logic [NUM_SHADOW-1:0]               nk_st_keep,
  output logic [NUM_SHADOW-1:0][SAMPLE_W-1:0] st_ic_shadow_sample,
  output st_events_t                          st_cfg_events
);

  localparam int INDEX_W = $clog2(ST_SPAN);
  localparam int SHAPE_INDEX_W = $clog2(ST_SHAPE_LEN);
  localparam logic [INDEX_W-1:0] INDEX_LAST = INDEX_W'(ST_SPAN - 1);
  localparam logic [SAMPLE_W-1:0] SAMPLE_MAX = '1;

  // Crossing t0 + k is in progress while the replay index is k. Each window
  // names the indices whose periods carry a result of crossings t0 .. t15.
  localparam int STIM_LAST = ST_SHAPE_LEN - 1;
  localparam int ACQ_FIRST = 1;  // acquiring flag of t at the hit finder in P(t+1)
  localparam int HIT_FIRST = 2;  // H(t) of slot 10 on the lane output at phase 10 of P(t+2)
  localparam int KEEP_FIRST = D_KEEP;
  localparam int OFF_LAST = ST_SHAPE_LEN;  // run mode up to t15 + 1
  localparam logic [PHASE_W-1:0] DECIDE_PHASE = PHASE_W'(1);
  localparam logic [PHASE_W-1:0] STIM_PHASE = PHASE_W'(PHASE_LAST - 1);
  localparam logic [PHASE_W-1:0] KEEP_PHASE = PHASE_W'(LB_WRITE_PHASE_2 - 2);
  localparam logic [PHASE_W-1:0] HIT_PHASE = PHASE_W'(PHASE_LAST);

  function automatic logic in_window(input logic [INDEX_W-1:0] index, input int first,
                                     input int last);
    return (int'(index) >= first) && (int'(index) <= last);
  endfunction

  // CROSSING FLAGS
  logic resync_q;
  logic realign_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_q <= 1'b0;
      realign_q <= 1'b0;
    end else if (pl_st_capture) begin
      resync_q <= pl_st_strobe_ok && pl_st_fcmd_resync;
      realign_q <= pl_st_realign;
    end
  end

  // SCHEDULE
  logic [ST_PERIOD_W-1:0] countdown_q;
  logic                   replay_active_q;
  logic [INDEX_W-1:0]     replay_index_q;
  logic                   countdown_clear;
  logic [ST_PERIOD_W-1:0] countdown_now;
  logic                   decide;
  logic                   opportunity;
  logic                   opportunity_taken;
  logic                   replay_start;
  logic                   replay_end;

  // A commit clears at phase 0 of P(B), a RESYNC at phase 0 of its own period,
  // both ahead of the decision.
  assign countdown_clear = cfg_st_commit_stage[0] || (pl_st_start && resync_q);
  assign countdown_now = countdown_clear ? '0 : countdown_q;

  // The decision waits for phase 1, where stage-0 values are those of the
  // crossing. A period that a realignment cuts at phase 0 decides in that cycle.
  assign decide = pl_st_locked
      && ((pl_st_phase == DECIDE_PHASE) || (pl_st_phase == '0 && pl_st_capture));
  assign opportunity = cfg_st_cfg.enable
      && (tt_st_xing.mode != MODE_OFF)
      && (tt_st_xing.bcid == cfg_st_cfg.start_bcid);
  assign opportunity_taken = decide && opportunity && !replay_active_q;
  assign replay_start = opportunity_taken && (countdown_now == '0);
  assign replay_end = replay_active_q && pl_st_capture && (replay_index_q == INDEX_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      countdown_q <= '0;
    end else if (opportunity_taken) begin
      countdown_q <= (countdown_now == '0) ? cfg_st_cfg.period : countdown_now - 1'b1;
    end else if (countdown_clear) begin
      countdown_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_active_q <= 1'b0;
      replay_index_q <= '0;
    end else if (replay_start) begin
      replay_active_q <= 1'b1;
      replay_index_q <= pl_st_capture ? INDEX_W'(1) : '0;
    end else if (replay_end) begin
      replay_active_q <= 1'b0;
      replay_index_q <= '0;
    end else if (replay_active_q && pl_st_capture) begin
      replay_index_q <= replay_index_q + 1'b1;
    end
  end

  // REPLAY CLOCK
  st_events_t events_q;
  logic       clock_enable;
  logic       st_clk;

  assign clock_enable = replay_active_q || replay_start || (events_q != '0);

  dky_clock_gate u_clock_gate (
    .clk       (clk),
    .cg_enable (clock_enable),
    .test_mode (test_mode),
    .gated_clk (st_clk)
  );

  // WINDOWS
  logic stim_load;
  logic stim_window;
  logic acq_window;
  logic off_window;
  logic commit_window;
  logic hit_load;
  logic keep_load;

  assign stim_load = replay_active_q && (pl_st_phase == STIM_PHASE);
  assign stim_window = replay_index_q <= INDEX_W'(STIM_LAST);
  assign acq_window = replay_active_q && in_window(replay_index_q, ACQ_FIRST, ACQ_FIRST + STIM_LAST);
  assign off_window = replay_active_q && pl_st_start && in_window(replay_index_q, 1, OFF_LAST);
  assign commit_window = replay_active_q && cfg_st_commit_stage[0] && (replay_index_q != '0);
  assign hit_load = replay_active_q && (pl_st_phase == HIT_PHASE)
      && in_window(replay_index_q, HIT_FIRST, HIT_FIRST + STIM_LAST);
  assign keep_load = replay_active_q && (pl_st_phase == KEEP_PHASE)
      && in_window(replay_index_q, KEEP_FIRST, KEEP_FIRST + STIM_LAST);

  // STIMULUS
  // Formed at phase 9 of P(t) for the select of slot 10 at phase 10
  logic [SHAPE_INDEX_W-1:0]                 stim_index;
  logic [ST_SHAPES-1:0][SAMPLE_W-1:0]       shape_sample;
  logic [NUM_SHADOW-1:0][SAMPLE_W-1:0]      stim_next;
  logic [NUM_SHADOW-1:0][SAMPLE_W-1:0]      stim_q;
  logic                                     stim_live_q;

  assign stim_index = replay_index_q[SHAPE_INDEX_W-1:0];

  always_comb begin
    for (int shape = 0; shape < ST_SHAPES; shape++) begin
      shape_sample[shape] = cfg_st_shapes[shape][stim_index];
    end
  end

  for (genvar shadow = 0; shadow < NUM_SHADOW; shadow++) begin : g_stimulus
    logic [SAMPLE_W:0] sum;

    assign sum = {1'b0, cfg_st_global.shadow_baseline}
        + {1'b0, shape_sample[cfg_st_cfg.shape_sel[shadow]]};
    assign stim_next[shadow] = sum[SAMPLE_W] ? SAMPLE_MAX : sum[SAMPLE_W-1:0];
    assign st_ic_shadow_sample[shadow] = stim_live_q ? stim_q[shadow]
                                                     : cfg_st_global.shadow_baseline;
  end

  always_ff @(posedge st_clk or negedge rst_n) begin
    if (!rst_n) begin
      stim_live_q <= 1'b0;
    end else if (replay_end) begin
      stim_live_q <= 1'b0;
    end else if (stim_load) begin
      stim_live_q <= stim_window;
    end
  end

  always_ff @(posedge st_clk or negedge rst_n) begin
    if (!rst_n) begin
      stim_q <= '0;
    end else if (stim_load && stim_window) begin
      stim_q <= stim_next;
    end
  end

  // RESULTS OF THE SHADOW SLOTS
  // Shifted in from the top, so bit i holds crossing t_i once all 16 are in
  logic [NUM_SHADOW-1:0][ST_SHAPE_LEN-1:0] hit_q;
  logic [NUM_SHADOW-1:0][ST_SHAPE_LEN-1:0] keep_q;

  always_ff @(posedge st_clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= '0;
    end else if (replay_start) begin
      hit_q <= '0;
    end else if (hit_load) begin
      for (int shadow = 0; shadow < NUM_SHADOW; shadow++) begin
        hit_q[shadow] <= {lane_st_hit[shadow], hit_q[shadow][ST_SHAPE_LEN-1:1]};
      end
    end
  end

  always_ff @(posedge st_clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q <= '0;
    end else if (replay_start) begin
      keep_q <= '0;
    end else if (keep_load) begin
      for (int shadow = 0; shadow < NUM_SHADOW; shadow++) begin
        keep_q[shadow] <= {
          nk_st_keep[shadow] || cfg_st_global.keep_all, keep_q[shadow][ST_SHAPE_LEN-1:1]
        };
      end
    end
  end

  // SUPPRESSION
  logic [NUM_SHADOW-1:0] masked_seen_q;
  logic [NUM_SHADOW-1:0] acquiring_seen_q;
  logic                  off_seen_q;
  logic                  commit_seen_q;
  logic                  realign_seen_q;

  always_ff @(posedge st_clk or negedge rst_n) begin
    if (!rst_n) begin
      masked_seen_q <= '0;
    end else if (replay_start) begin
      masked_seen_q <= '0;
    end else if (stim_load && stim_window) begin
      masked_seen_q <= masked_seen_q | lane_st_mask;
    end
  end

  always_ff @(posedge st_clk or negedge rst_n) begin
    if (!rst_n) begin
      acquiring_seen_q <= '0;
    end else if (replay_start) begin
      acquiring_seen_q <= '0;
    end else if (acq_window) begin
      acquiring_seen_q <= acquiring_seen_q | (lane_st_acq_valid & lane_st_acquiring);
    end
  end

  always_ff @(posedge st_clk or negedge rst_n) begin
    if (!rst_n) begin
      off_seen_q <= 1'b0;
    end else if (replay_start) begin
      off_seen_q <= 1'b0;
    end else if (off_window) begin
      off_seen_q <= off_seen_q || (tt_st_xing.mode == MODE_OFF);
    end
  end

  always_ff @(posedge st_clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_seen_q <= 1'b0;
    end else if (replay_start) begin
      commit_seen_q <= 1'b0;
    end else if (commit_window) begin
      commit_seen_q <= 1'b1;
    end
  end

  // The capture of t0 counts, and so does the capture that ends the replay
  always_ff @(posedge st_clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_seen_q <= 1'b0;
    end else if (replay_start) begin
      realign_seen_q <= realign_q || pl_st_realign;
    end else if (replay_active_q && pl_st_realign) begin
      realign_seen_q <= 1'b1;
    end
  end

  // VERDICT
  // Taken in the capture cycle of t15 + 9. The update of t15 reaches the
  // accumulator of slot 10 at the end of phase 8 of P(t15 + 8), and commits
  // from t15 + 9 on change the expected values only after this cycle.
  st_events_t            verdict;
  logic [NUM_SHADOW-1:0] suppress;
  logic [NUM_SHADOW-1:0] differs;

  for (genvar shadow = 0; shadow < NUM_SHADOW; shadow++) begin : g_verdict
    assign suppress[shadow] = masked_seen_q[shadow] || acquiring_seen_q[shadow] || off_seen_q
        || commit_seen_q || realign_seen_q || pl_st_realign;
    assign differs[shadow] = (hit_q[shadow] != cfg_st_cfg.expected[shadow][ST_SHAPE_LEN-1:0])
        || (keep_q[shadow] != cfg_st_cfg.expected[shadow][2*ST_SHAPE_LEN-1:ST_SHAPE_LEN])
        || (lane_st_acc[shadow] < cfg_st_cfg.ped_low)
        || (lane_st_acc[shadow] > cfg_st_cfg.ped_high);
  end

  assign verdict.checked = ~suppress;
  assign verdict.suppressed = suppress;
  assign verdict.mismatch = ~suppress & differs;

  always_ff @(posedge st_clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else if (replay_end) begin
      events_q <= verdict;
    end else if (events_q != '0) begin
      events_q <= '0;
    end
  end

  assign st_cfg_events = events_q;

  // Only the run mode and the BCID of the crossing record, the baseline and
  // keep-all of the global settings and the stage-0 pulse are used here
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{tt_st_xing, cfg_st_global, cfg_st_commit_stage};
  // verilator lint_on UNUSEDSIGNAL

endmodule
