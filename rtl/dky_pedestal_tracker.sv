// Per-slot pedestal and noise averages with their acquisition state.
module dky_pedestal_tracker
  import dky_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      test_mode,
    // acquisition start of a slot, with the sample that enters the filter
    input  logic                      pt_start_valid,
    input  logic [        SLOT_W-1:0] pt_start_slot,
    // read for D(t), in the cycle the slot's y(t) leaves the filter
    input  logic                      pt_rd_valid,
    input  logic [        SLOT_W-1:0] pt_rd_slot,
    output logic [         ACC_W-1:0] pt_rd_acc,
    output logic [       NOISE_W-1:0] pt_rd_noise,
    output logic                      pt_rd_acquiring,
    output logic                      pt_rd_pending,  // started, not yet loaded
    // update of crossing t-7 for a slot, same cycle as a read of that slot
    input  logic                      pt_upd_valid,
    input  logic [        SLOT_W-1:0] pt_upd_slot,
    input  logic [SLOTS_PER_LANE-1:0] pt_upd_select,  // one-hot pt_upd_slot
    input  logic [           Y_W-1:0] pt_upd_y,
    input  logic                      pt_upd_prime,
    input  logic                      pt_upd_gate,
    input  logic                      pt_upd_over,
    input  logic                      pt_upd_saturated,
    input  logic                      pt_upd_masked,
    input  logic                      pt_upd_skip,
    input  logic                      pt_upd_restart,  // return outside a started acquisition
    input  logic                      pt_upd_start,    // acquisition start of the crossing
    input  logic [           K_W-1:0] pt_upd_k,
    input  logic [       NOISE_W-1:0] pt_upd_noise_default,
    // slots whose load or noise restart a realignment cut, in a cycle without an update
    input  logic [SLOTS_PER_LANE-1:0] pt_load_cut,
    input  logic [SLOTS_PER_LANE-1:0] pt_restart_cut,
    input  logic [SLOTS_PER_LANE-1:0] pt_start_cut,
    // readback, combinational from the slot storage
    input  logic [        SLOT_W-1:0] pt_rb_slot,
    output logic [         ACC_W-1:0] pt_rb_acc,
    output logic [       NOISE_W-1:0] pt_rb_noise,
    output logic                      pt_rb_acquiring,
    // accumulator of the last slot, for the shadow self-test
    output logic [         ACC_W-1:0] pt_last_acc
);

  // WIDTHS AND CONSTANTS
  localparam int ERROR_W = ACC_W + 1;  // e, signed
  localparam int U_W = ACC_W + 2;  // e + R, signed
  localparam int ACC_SUM_W = ACC_W + 3;
  localparam int UN_W = NOISE_W + 2;  // (m - N) + RN, signed
  localparam int NOISE_SUM_W = NOISE_W + 3;
  localparam int COUNT_W = $clog2(ACQUIRE_UPDATES);
  localparam int RESTART_UPDATES = 64;
  localparam int RESTART_W = $clog2(RESTART_UPDATES);
  localparam logic [RESTART_W-1:0] RESTART_LAST = RESTART_W'(RESTART_UPDATES - 1);
  localparam int RUN_W = $clog2(ACQUIRE_STUCK_LIMIT);
  localparam logic [COUNT_W-1:0] COUNT_LAST = COUNT_W'(ACQUIRE_UPDATES - 1);
  localparam logic [RUN_W-1:0] RUN_LAST = RUN_W'(ACQUIRE_STUCK_LIMIT - 1);
  localparam logic [REM_W-1:0] LOAD_REMAINDER = REM_W'(8);
  localparam logic [K_W-1:0] K_LOW = K_W'(K_MIN);
  localparam logic [K_W-1:0] K_HIGH = K_W'(K_MAX);
  localparam logic [K_W-1:0] K_FAST = K_W'(K_ACQUIRE);
  localparam logic [ACC_W-1:0] ACC_MAX = '1;
  localparam logic [NOISE_W-1:0] NOISE_MAX = '1;

  typedef enum logic [1:0] {
    ACQ_DONE   = 2'd0,
    ACQ_FAST   = 2'd1,
    ACQ_RELOAD = 2'd2   // stuck on own over or load cut, next clean sample loads
  } acq_phase_e;

  typedef enum logic [1:0] {
    ACTION_SKIP   = 2'd0,
    ACTION_UPDATE = 2'd1,
    ACTION_LOAD   = 2'd2
  } action_e;

  // SLOT STATE
  // Entries past the last slot read as zero, so any slot index reads a known value
  localparam int SLOT_ENTRIES = 2 ** SLOT_W;

  logic       [  ACC_W-1:0] acc_q        [SLOT_ENTRIES];
  logic       [  REM_W-1:0] acc_rem_q    [SLOT_ENTRIES];
  logic       [NOISE_W-1:0] noise_q      [SLOT_ENTRIES];
  logic       [  REM_W-1:0] noise_rem_q  [SLOT_ENTRIES];
  logic                     acq_pending_q[SLOT_ENTRIES];  // started, load not yet seen
  acq_phase_e               acq_phase_q  [SLOT_ENTRIES];
  logic       [COUNT_W-1:0] acq_count_q  [SLOT_ENTRIES];
  logic       [  RUN_W-1:0] acq_run_q    [SLOT_ENTRIES];
  logic                     restart_due_q[SLOT_ENTRIES];  // restart cut, next made update takes it
  logic                     restart_fast_q[SLOT_ENTRIES];  // noise restart in progress
  logic     [RESTART_W-1:0] restart_count_q[SLOT_ENTRIES];

  for (genvar slot = SLOTS_PER_LANE; slot < SLOT_ENTRIES; slot++) begin : g_unused
    assign acc_q[slot] = '0;
    assign acc_rem_q[slot] = '0;
    assign noise_q[slot] = '0;
    assign noise_rem_q[slot] = '0;
    assign acq_pending_q[slot] = 1'b0;
    assign acq_phase_q[slot] = ACQ_DONE;
    assign acq_count_q[slot] = '0;
    assign acq_run_q[slot] = '0;
    assign restart_due_q[slot] = 1'b0;
    assign restart_fast_q[slot] = 1'b0;
    assign restart_count_q[slot] = '0;
  end

  logic [SLOT_ENTRIES-1:0] fast_acquiring;
  logic [SLOT_ENTRIES-1:0] slot_acquiring;

  for (genvar slot = 0; slot < SLOT_ENTRIES; slot++) begin : g_flags
    assign fast_acquiring[slot] = (acq_phase_q[slot] != ACQ_DONE);
    assign slot_acquiring[slot] = acq_pending_q[slot] || fast_acquiring[slot];
  end

  // Stage fields used ahead of their stages by the clock enables, the close
  // updates and the noise forward
  logic                      valid_u1;
  logic                      valid_u2;
  logic                      valid_u3;
  logic                      valid_u4;
  logic        [ SLOT_W-1:0] slot_u2;
  logic        [ SLOT_W-1:0] slot_u3;
  logic                      acc_write_u2;
  logic                      acc_write_u3;
  logic                      noise_load_u3;
  logic        [NOISE_W-1:0] noise_default_u4;

  // STAGE 0: DECISION AND ERROR
  // Updates of crossings from before a start keep the phase of the acquisition
  // they belong to. Only the load of the primed crossing clears a pending start,
  // or the cut of that load, which hands it to the slot's next clean update.
  acq_phase_e                phase_u0;
  logic        [COUNT_W-1:0] count_u0;
  logic        [  RUN_W-1:0] run_u0;
  logic                      clean_u0;
  action_e                   action_u0;
  acq_phase_e                next_phase_u0;
  logic        [COUNT_W-1:0] next_count_u0;
  logic        [  RUN_W-1:0] next_run_u0;
  logic        [    K_W-1:0] k_u0;
  logic        [  ACC_W-1:0] y_scaled_u0;
  logic        [  ACC_W-1:0] acc_read_u0;
  logic signed [ERROR_W-1:0] error_u0;

  assign phase_u0 = acq_phase_q[pt_upd_slot];
  assign count_u0 = acq_count_q[pt_upd_slot];
  assign run_u0   = acq_run_q[pt_upd_slot];
  assign clean_u0 = !pt_upd_masked && !pt_upd_saturated;

  always_comb begin
    action_u0 = ACTION_SKIP;
    next_phase_u0 = phase_u0;
    next_count_u0 = count_u0;
    next_run_u0 = run_u0;
    if (pt_upd_prime) begin
      action_u0 = ACTION_LOAD;
      next_phase_u0 = ACQ_FAST;
      next_count_u0 = '0;
      next_run_u0 = '0;
    end else begin
      unique case (phase_u0)
        ACQ_FAST: begin
          if (!clean_u0) begin
            next_run_u0 = '0;
          end else if (pt_upd_over) begin
            if (run_u0 == RUN_LAST) begin
              next_phase_u0 = ACQ_RELOAD;
              next_run_u0   = '0;
            end else begin
              next_run_u0 = run_u0 + 1'b1;
            end
          end else begin
            action_u0   = ACTION_UPDATE;
            next_run_u0 = '0;
            if (count_u0 == COUNT_LAST) begin
              next_phase_u0 = ACQ_DONE;
              next_count_u0 = '0;
            end else begin
              next_count_u0 = count_u0 + 1'b1;
            end
          end
        end
        ACQ_RELOAD: begin
          if (clean_u0) begin
            action_u0 = ACTION_LOAD;
            next_phase_u0 = ACQ_FAST;
            next_count_u0 = '0;
            next_run_u0 = '0;
          end
        end
        default: begin
          if (clean_u0 && !pt_upd_gate && !pt_upd_skip) begin
            action_u0 = ACTION_UPDATE;
          end
        end
      endcase
    end
  end

  always_comb begin
    if (phase_u0 != ACQ_DONE) begin
      k_u0 = K_FAST;
    end else if (pt_upd_k < K_LOW) begin
      k_u0 = K_LOW;
    end else if (pt_upd_k > K_HIGH) begin
      k_u0 = K_HIGH;
    end else begin
      k_u0 = pt_upd_k;
    end
  end

  // NOISE RESTART
  // The update of a return sets N and RN as a load does, applied or not, unless
  // the slot acquires. The next applied updates move N with the acquisition k.
  // The lane clears the return bit of a crossing that a started acquisition
  // covers at its read, and the start of the crossing comes with its update, so
  // both are taken in the order of the crossings.
  logic                 restart_u0;
  logic                 noise_reset_u0;
  logic                 restart_fast_u0;
  logic [RESTART_W-1:0] restart_count_u0;
  logic [      K_W-1:0] noise_k_u0;

  assign restart_u0 = pt_upd_restart || restart_due_q[pt_upd_slot];
  assign noise_reset_u0 = restart_u0 && !pt_upd_start && !pt_upd_prime && phase_u0 == ACQ_DONE;
  assign restart_fast_u0 = restart_fast_q[pt_upd_slot];
  assign restart_count_u0 = restart_count_q[pt_upd_slot];
  assign noise_k_u0 = restart_fast_u0 ? K_FAST : k_u0;

  // CLOSE UPDATES
  // A slot updated again two or three cycles after an applied update, which
  // only a realignment gives, would form e and m - N from values the first has
  // not written yet. Such an update is not made at all, unless it loads. A
  // gated noise reset in flight writes no accumulator, so it does not count.
  logic close_u0;
  logic take_u0;

  assign close_u0 = !pt_upd_prime
      && ((valid_u2 && acc_write_u2 && slot_u2 == pt_upd_slot)
          || (valid_u3 && acc_write_u3 && slot_u3 == pt_upd_slot));
  assign take_u0 = pt_upd_valid && !close_u0;

  // A skipped update, decimated or gated, loads no stage register: stages 1 to 4
  // clock only for an applied update or a noise reset. The subtractor inputs are
  // not isolated, because the decision would sit in front of the subtractor on a
  // path without slack.
  logic apply_u0;
  logic acc_write_u0;
  logic noise_only_u0;
  logic pipe_u0;

  // A noise reset of a gated update runs the pipeline with its accumulator
  // writes off. It loads only the control fields of stage 1, so the enable of
  // the error register stays as it was.
  assign acc_write_u0 = action_u0 != ACTION_SKIP;
  assign apply_u0 = take_u0 && acc_write_u0;
  assign noise_only_u0 = take_u0 && noise_reset_u0 && !acc_write_u0;
  assign pipe_u0 = apply_u0 || noise_only_u0;
  assign y_scaled_u0 = {pt_upd_y, 2'b00};

  // The accumulator for e is picked with the one-hot copy of the slot, because
  // the decode of the binary slot and its fan-out left the subtractor no slack.
  always_comb begin
    acc_read_u0 = '0;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      acc_read_u0 = acc_read_u0 | (acc_q[slot] & {ACC_W{pt_upd_select[slot]}});
    end
  end

  assign error_u0 = $signed({1'b0, y_scaled_u0}) - $signed({1'b0, acc_read_u0});

  // PIPELINE CLOCK
  // Stages 1 to 4 are clocked only while an applied update is in flight
  logic pipe_clock_enable;
  logic pipe_clk;

  assign pipe_clock_enable = pipe_u0 || valid_u1 || valid_u2 || valid_u3 || valid_u4;

  dky_clock_gate u_pipe_gate (
      .clk      (clk),
      .cg_enable(pipe_clock_enable),
      .test_mode(test_mode),
      .gated_clk(pipe_clk)
  );

  // SLOT CLOCKS
  // A slot's state is clocked only for its start, an update that moves its
  // acquisition, and the writes of an applied update, so a decimated or gated
  // update leaves its registers without a clock edge. The gates decode slot_u3,
  // not the one-hot select, which is kept for the accumulator's write enables.
  logic [SLOTS_PER_LANE-1:0] slot_clock_enable;
  logic [SLOTS_PER_LANE-1:0] slot_clk;
  logic [SLOTS_PER_LANE-1:0] slot_select_u3;  // one-hot slot_u3
  logic [        SLOT_W-1:0] slot_u4;

  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_slot_clock
    assign slot_clock_enable[slot] =
      (pt_start_valid && pt_start_slot == SLOT_W'(slot))
      || pt_load_cut[slot]
      || pt_restart_cut[slot] || pt_start_cut[slot]
      || (pt_upd_valid && pt_upd_slot == SLOT_W'(slot) && (restart_u0 || pt_upd_start))
      || (take_u0 && pt_upd_slot == SLOT_W'(slot)
          && (pt_upd_prime || phase_u0 != ACQ_DONE || restart_fast_u0))
      || (valid_u2 && slot_u2 == SLOT_W'(slot))
      || (valid_u3 && slot_u3 == SLOT_W'(slot))
      || (valid_u4 && slot_u4 == SLOT_W'(slot));

    dky_clock_gate u_slot_gate (
        .clk      (clk),
        .cg_enable(slot_clock_enable[slot]),
        .test_mode(test_mode),
        .gated_clk(slot_clk[slot])
    );
  end

  // ACQUISITION STATE
  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_acquisition
    logic                     slot_acq_pending_q;
    acq_phase_e               slot_acq_phase_q;
    logic       [COUNT_W-1:0] slot_acq_count_q;
    logic       [  RUN_W-1:0] slot_acq_run_q;
    logic                     start_here;
    logic                     update_here;
    logic                     cut_here;

    assign acq_pending_q[slot] = slot_acq_pending_q;
    assign acq_phase_q[slot] = slot_acq_phase_q;
    assign acq_count_q[slot] = slot_acq_count_q;
    assign acq_run_q[slot] = slot_acq_run_q;

    assign start_here = pt_start_valid && pt_start_slot == SLOT_W'(slot);
    assign update_here = take_u0 && pt_upd_slot == SLOT_W'(slot);
    assign cut_here = pt_load_cut[slot];

    always_ff @(posedge slot_clk[slot] or negedge rst_n) begin
      if (!rst_n) begin
        slot_acq_pending_q <= 1'b0;
      end else if (start_here) begin
        slot_acq_pending_q <= 1'b1;
      end else if (cut_here || (update_here && pt_upd_prime)) begin
        slot_acq_pending_q <= 1'b0;
      end
    end

    always_ff @(posedge slot_clk[slot] or negedge rst_n) begin
      if (!rst_n) begin
        slot_acq_phase_q <= ACQ_DONE;
        slot_acq_count_q <= '0;
        slot_acq_run_q   <= '0;
      end else if (cut_here) begin
        slot_acq_phase_q <= ACQ_RELOAD;
        slot_acq_count_q <= '0;
        slot_acq_run_q   <= '0;
      end else if (update_here) begin
        slot_acq_phase_q <= next_phase_u0;
        slot_acq_count_q <= next_count_u0;
        slot_acq_run_q   <= next_run_u0;
      end
    end
  end

  // NOISE RESTART STATE
  // The start of a crossing, made or not, or a load ends a restart. A restart cut
  // by a realignment, or carried by an update too close to be made, waits for the
  // next made update.
  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_restart
    logic                 slot_restart_due_q;
    logic                 slot_restart_fast_q;
    logic [RESTART_W-1:0] slot_restart_count_q;
    logic                 start_here;
    logic                 update_here;
    logic                 close_here;

    assign restart_due_q[slot] = slot_restart_due_q;
    assign restart_fast_q[slot] = slot_restart_fast_q;
    assign restart_count_q[slot] = slot_restart_count_q;

    assign start_here = (pt_upd_valid && pt_upd_start && pt_upd_slot == SLOT_W'(slot))
                     || pt_start_cut[slot];
    assign update_here = take_u0 && pt_upd_slot == SLOT_W'(slot);
    assign close_here = pt_upd_valid && close_u0 && pt_upd_slot == SLOT_W'(slot) && restart_u0;

    always_ff @(posedge slot_clk[slot] or negedge rst_n) begin
      if (!rst_n) begin
        slot_restart_due_q <= 1'b0;
      end else if (start_here) begin
        slot_restart_due_q <= 1'b0;
      end else if (pt_restart_cut[slot] || close_here) begin
        slot_restart_due_q <= 1'b1;
      end else if (update_here) begin
        slot_restart_due_q <= 1'b0;
      end
    end

    always_ff @(posedge slot_clk[slot] or negedge rst_n) begin
      if (!rst_n) begin
        slot_restart_fast_q <= 1'b0;
        slot_restart_count_q <= '0;
      end else if (start_here) begin
        slot_restart_fast_q <= 1'b0;
        slot_restart_count_q <= '0;
      end else if (update_here) begin
        if (noise_reset_u0) begin
          slot_restart_fast_q <= 1'b1;
          slot_restart_count_q <= '0;
        end else if (action_u0 == ACTION_LOAD) begin
          slot_restart_fast_q <= 1'b0;
          slot_restart_count_q <= '0;
        end else if (restart_fast_u0 && action_u0 == ACTION_UPDATE) begin
          slot_restart_fast_q <= restart_count_u0 != RESTART_LAST;
          slot_restart_count_q <= restart_count_u0 + 1'b1;
        end
      end
    end
  end

  // STAGE 1: REMAINDER SUM AND MAGNITUDE
  logic                      load_u1;
  logic                      acc_write_u1;
  logic                      noise_load_u1;
  logic        [ SLOT_W-1:0] slot_u1;
  logic        [    K_W-1:0] k_u1;
  logic        [    K_W-1:0] noise_k_u1;
  logic        [  ACC_W-1:0] y_scaled_u1;
  logic        [NOISE_W-1:0] noise_default_u1;
  logic signed [ERROR_W-1:0] error_u1;
  logic signed [    U_W-1:0] sum_u1;
  logic        [ERROR_W-1:0] magnitude_u1;
  logic        [NOISE_W-1:0] deviation_u1;

  always_ff @(posedge pipe_clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_u1 <= 1'b0;
    end else begin
      valid_u1 <= pipe_u0;
    end
  end

  always_ff @(posedge pipe_clk or negedge rst_n) begin
    if (!rst_n) begin
      load_u1 <= 1'b0;
      acc_write_u1 <= 1'b0;
      noise_load_u1 <= 1'b0;
      slot_u1 <= '0;
      k_u1 <= '0;
      noise_k_u1 <= '0;
      noise_default_u1 <= '0;
    end else if (pipe_u0) begin
      load_u1 <= (action_u0 == ACTION_LOAD);
      acc_write_u1 <= acc_write_u0;
      noise_load_u1 <= (action_u0 == ACTION_LOAD) || noise_reset_u0;
      slot_u1 <= pt_upd_slot;
      k_u1 <= k_u0;
      noise_k_u1 <= noise_k_u0;
      noise_default_u1 <= pt_upd_noise_default;
    end
  end

  always_ff @(posedge pipe_clk or negedge rst_n) begin
    if (!rst_n) begin
      y_scaled_u1 <= '0;
      error_u1 <= '0;
    end else if (apply_u0) begin
      y_scaled_u1 <= y_scaled_u0;
      error_u1 <= error_u0;
    end
  end

  assign sum_u1 = U_W'(error_u1) + $signed({{(U_W - REM_W) {1'b0}}, acc_rem_q[slot_u1]});
  assign magnitude_u1 = error_u1[ERROR_W-1] ? ERROR_W'(-error_u1) : ERROR_W'(error_u1);
  assign deviation_u1 = (|magnitude_u1[ERROR_W-1:NOISE_W]) ? NOISE_MAX : magnitude_u1[NOISE_W-1:0];

  // STAGE 2: ACCUMULATOR STEP AND NOISE DIFFERENCE
  logic                      load_u2;
  logic                      noise_load_u2;
  logic        [    K_W-1:0] k_u2;
  logic        [    K_W-1:0] noise_k_u2;
  logic        [  ACC_W-1:0] y_scaled_u2;
  logic        [NOISE_W-1:0] noise_default_u2;
  logic signed [    U_W-1:0] sum_u2;
  logic        [NOISE_W-1:0] deviation_u2;
  logic                      noise_forward_u2;  // noise reset of the slot in stage 4
  logic        [NOISE_W-1:0] noise_base_u2;
  logic        [  REM_W-1:0] k_mask_u2;
  logic signed [    U_W-1:0] step_u2;
  logic        [  REM_W-1:0] acc_rem_next_u2;
  logic signed [   UN_W-1:0] noise_diff_u2;
  logic        [  ACC_W-1:0] acc_read_u2;

  always_ff @(posedge pipe_clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_u2 <= 1'b0;
    end else begin
      valid_u2 <= valid_u1;
    end
  end

  always_ff @(posedge pipe_clk or negedge rst_n) begin
    if (!rst_n) begin
      load_u2 <= 1'b0;
      acc_write_u2 <= 1'b0;
      noise_load_u2 <= 1'b0;
      slot_u2 <= '0;
      k_u2 <= '0;
      noise_k_u2 <= '0;
      y_scaled_u2 <= '0;
      noise_default_u2 <= '0;
      sum_u2 <= '0;
      deviation_u2 <= '0;
      noise_forward_u2 <= 1'b0;
    end else if (valid_u1) begin
      load_u2 <= load_u1;
      acc_write_u2 <= acc_write_u1;
      noise_load_u2 <= noise_load_u1;
      slot_u2 <= slot_u1;
      k_u2 <= k_u1;
      noise_k_u2 <= noise_k_u1;
      y_scaled_u2 <= y_scaled_u1;
      noise_default_u2 <= noise_default_u1;
      sum_u2 <= sum_u1;
      deviation_u2 <= deviation_u1;
      noise_forward_u2 <= valid_u3 && noise_load_u3 && slot_u3 == slot_u1;
    end
  end

  assign k_mask_u2 = ~({REM_W{1'b1}} << k_u2);
  assign step_u2 = sum_u2 >>> k_u2;

  // An update made two cycles after a gated noise reset of its slot reads N in
  // the cycle that the reset writes it, so it takes the default from stage 4.
  // Applied updates are never that close, so nothing else is forwarded.
  assign noise_base_u2 = noise_forward_u2 ? noise_default_u4 : noise_q[slot_u2];
  assign noise_diff_u2 = $signed({2'b00, deviation_u2}) - $signed({2'b00, noise_base_u2});
  assign acc_rem_next_u2 = load_u2 ? LOAD_REMAINDER : sum_u2[REM_W-1:0] & k_mask_u2;

  // The add of stage 3 takes the accumulator read here, out of its path. Two
  // applied updates of a slot are at least four cycles apart unless the second
  // loads, which does not use this read, so it needs no forward.
  assign acc_read_u2 = acc_q[slot_u2];

  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_acc_rem
    logic [REM_W-1:0] slot_acc_rem_q;

    assign acc_rem_q[slot] = slot_acc_rem_q;

    always_ff @(posedge slot_clk[slot] or negedge rst_n) begin
      if (!rst_n) begin
        slot_acc_rem_q <= '0;
      end else if (valid_u2 && acc_write_u2 && slot_u2 == SLOT_W'(slot)) begin
        slot_acc_rem_q <= acc_rem_next_u2;
      end
    end
  end

  // STAGE 3: ACCUMULATOR AND NOISE REMAINDER SUM
  // The accumulator lands four cycles after its update, one cycle after its
  // remainder.
  logic                        load_u3;
  logic        [      K_W-1:0] noise_k_u3;
  logic        [    ACC_W-1:0] y_scaled_u3;
  logic signed [      U_W-1:0] step_u3;
  logic        [  NOISE_W-1:0] noise_default_u3;
  logic signed [     UN_W-1:0] noise_diff_u3;
  logic signed [     UN_W-1:0] noise_sum_u3;
  logic        [    ACC_W-1:0] acc_read_u3;
  logic signed [ACC_SUM_W-1:0] acc_sum_u3;
  logic        [    ACC_W-1:0] acc_next_u3;

  always_ff @(posedge pipe_clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_u3 <= 1'b0;
    end else begin
      valid_u3 <= valid_u2;
    end
  end

  always_ff @(posedge pipe_clk or negedge rst_n) begin
    if (!rst_n) begin
      load_u3 <= 1'b0;
      acc_write_u3 <= 1'b0;
      noise_load_u3 <= 1'b0;
      slot_u3 <= '0;
      noise_k_u3 <= '0;
      y_scaled_u3 <= '0;
      step_u3 <= '0;
      slot_select_u3 <= '0;
      noise_default_u3 <= '0;
      noise_diff_u3 <= '0;
      acc_read_u3 <= '0;
    end else if (valid_u2) begin
      load_u3 <= load_u2;
      acc_write_u3 <= acc_write_u2;
      noise_load_u3 <= noise_load_u2;
      slot_u3 <= slot_u2;
      noise_k_u3 <= noise_k_u2;
      y_scaled_u3 <= y_scaled_u2;
      step_u3 <= step_u2;
      for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
        slot_select_u3[slot] <= slot_u2 == SLOT_W'(slot);
      end
      noise_default_u3 <= noise_default_u2;
      noise_diff_u3 <= noise_diff_u2;
      acc_read_u3 <= acc_read_u2;
    end
  end

  assign noise_sum_u3 = noise_diff_u3 + $signed({{(UN_W - REM_W) {1'b0}}, noise_rem_q[slot_u3]});

  assign acc_sum_u3   = $signed({3'b000, acc_read_u3}) + ACC_SUM_W'(step_u3);

  // A remainder left by a larger k can push the sum past full scale once k
  // drops, so the top is clamped. The sum never goes negative.
  always_comb begin
    if (load_u3) begin
      acc_next_u3 = y_scaled_u3;
    end else begin
      acc_next_u3 = (|acc_sum_u3[ACC_SUM_W-1:ACC_W]) ? ACC_MAX : acc_sum_u3[ACC_W-1:0];
    end
  end

  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_acc
    logic [ACC_W-1:0] slot_acc_q;

    assign acc_q[slot] = slot_acc_q;

    always_ff @(posedge slot_clk[slot] or negedge rst_n) begin
      if (!rst_n) begin
        slot_acc_q <= '0;
      end else if (valid_u3 && acc_write_u3 && slot_select_u3[slot]) begin
        slot_acc_q <= acc_next_u3;
      end
    end
  end

  // STAGE 4: NOISE ESTIMATE
  logic                          noise_load_u4;
  logic        [        K_W-1:0] noise_k_u4;
  logic signed [       UN_W-1:0] noise_sum_u4;
  logic        [      REM_W-1:0] k_mask_u4;
  logic signed [       UN_W-1:0] noise_step_u4;
  logic signed [NOISE_SUM_W-1:0] noise_total_u4;
  logic        [    NOISE_W-1:0] noise_next_u4;
  logic        [      REM_W-1:0] noise_rem_next_u4;

  always_ff @(posedge pipe_clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_u4 <= 1'b0;
    end else begin
      valid_u4 <= valid_u3;
    end
  end

  always_ff @(posedge pipe_clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_load_u4 <= 1'b0;
      slot_u4 <= '0;
      noise_k_u4 <= '0;
      noise_default_u4 <= '0;
      noise_sum_u4 <= '0;
    end else if (valid_u3) begin
      noise_load_u4 <= noise_load_u3;
      slot_u4 <= slot_u3;
      noise_k_u4 <= noise_k_u3;
      noise_default_u4 <= noise_default_u3;
      noise_sum_u4 <= noise_sum_u3;
    end
  end

  assign k_mask_u4 = ~({REM_W{1'b1}} << noise_k_u4);
  assign noise_step_u4 = noise_sum_u4 >>> noise_k_u4;
  assign noise_total_u4 = $signed({3'b000, noise_q[slot_u4]}) + NOISE_SUM_W'(noise_step_u4);

  always_comb begin
    if (noise_load_u4) begin
      noise_next_u4 = noise_default_u4;
      noise_rem_next_u4 = LOAD_REMAINDER;
    end else begin
      noise_next_u4 = (|noise_total_u4[NOISE_SUM_W-1:NOISE_W]) ? NOISE_MAX
                                                              : noise_total_u4[NOISE_W-1:0];
      noise_rem_next_u4 = REM_W'(noise_sum_u4) & k_mask_u4;
    end
  end

  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_noise
    logic [NOISE_W-1:0] slot_noise_q;
    logic [  REM_W-1:0] slot_noise_rem_q;

    assign noise_q[slot] = slot_noise_q;
    assign noise_rem_q[slot] = slot_noise_rem_q;

    always_ff @(posedge slot_clk[slot] or negedge rst_n) begin
      if (!rst_n) begin
        slot_noise_q <= '0;
        slot_noise_rem_q <= '0;
      end else if (valid_u4 && slot_u4 == SLOT_W'(slot)) begin
        slot_noise_q <= noise_next_u4;
        slot_noise_rem_q <= noise_rem_next_u4;
      end
    end
  end

  // READ PORT
  logic read_clk;

  dky_clock_gate u_read_gate (
      .clk      (clk),
      .cg_enable(pt_rd_valid),
      .test_mode(test_mode),
      .gated_clk(read_clk)
  );

  always_ff @(posedge read_clk or negedge rst_n) begin
    if (!rst_n) begin
      pt_rd_acc <= '0;
      pt_rd_noise <= '0;
      pt_rd_acquiring <= 1'b0;
      pt_rd_pending <= 1'b0;
    end else if (pt_rd_valid) begin
      pt_rd_acc <= acc_q[pt_rd_slot];
      pt_rd_noise <= noise_q[pt_rd_slot];
      pt_rd_acquiring <= slot_acquiring[pt_rd_slot];
      pt_rd_pending <= acq_pending_q[pt_rd_slot];
    end
  end

  // READBACK
  assign pt_rb_acc = acc_q[pt_rb_slot];
  assign pt_rb_noise = noise_q[pt_rb_slot];
  assign pt_rb_acquiring = slot_acquiring[pt_rb_slot];
  assign pt_last_acc = acc_q[SLOTS_PER_LANE-1];

endmodule
