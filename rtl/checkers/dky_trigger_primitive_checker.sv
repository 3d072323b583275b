// Assertions for dky_trigger_primitive.
module dky_trigger_primitive_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  parameter int GROUPS = 1,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input logic               clk,
  input logic               rst_n,
  input logic [PHASE_W-1:0] pl_tp_phase,
  input logic               pl_tp_capture,
  input logic               pl_tp_start,
  input logic               pl_tp_realign,
  /* verilator lint_off UNUSEDSIGNAL */  // the TP-active bit and the run mode
  input xing_info_t         tt_tp_xing,
  /* verilator lint_on UNUSEDSIGNAL */
  input lane_tp_t           lane_tp_contrib[NUM_LANES],
  input logic [LINK_W-1:0]  tp_data,
  input logic               tp_valid,
  input logic               tp_first,
  input logic               unit_clock_enable,
  input logic               arrival_start,
  input logic               arrival_live_q,
  input logic [SLOT_W-1:0]  arrival_slot_q,
  input logic               sum1_valid_q,
  input logic [SLOT_W-1:0]  sum1_slot_q,
  input logic               sum1_buffer_q,
  input logic               code_valid_q,
  input logic [SLOT_W-1:0]  code_slot_q,
  input logic               code_buffer_q,
  input logic               header_active,
  input logic               header_empty,
  input logic               header_buffer,
  // cover points
  input tp_cfg_t                                cfg_tp_cfg,
  input logic [TP_SHIFT_W-1:0]                  code_shift_q,
  input logic [GROUPS-1:0][TP_CODE_W-1:0]       code,
  input logic [GROUPS-1:0]                      code_complete,
  input logic                                   tower_carried
);

  localparam int TP_WORDS = tp_words(NUM_CHANNELS);
  localparam int LAST_PHYSICS_SLOT = (NUM_CHANNELS - 1) / NUM_LANES;
  localparam int CODE_STAGE = 2;  // arrival to the coding cycle
  localparam int ACTIVE_DEPTH = D_TP + 1;
  localparam logic [PHASE_W-1:0] LAST_WORD_PHASE = PHASE_W'(TP_WORDS);

  // BUILD LIMITS
  // Below this latency slot p + 2 of crossing n - 1 arrives before the strobe,
  // above it slot p + 1 arrives after the cut crossing's start, and past the
  // last bound the header of n - 2 after a strobe at phase 0 is due before its
  // last slot is coded. Crossing t + 2 overwrites the buffer of t while t is sent.
  initial begin
    latency_not_early: assert (TP_LANE_LATENCY >= SLOTS_PER_LANE - 1);
    latency_not_late: assert (TP_LANE_LATENCY <= SLOTS_PER_LANE);
    header_in_time: assert (TP_LANE_LATENCY + LAST_PHYSICS_SLOT + CODE_STAGE
                            <= (D_TP - 1) * SLOTS_PER_LANE);
    two_buffers_suffice: assert (D_TP <= 3);
    towers_span_two_slots: assert (NUM_LANES >= TOWER_CHANNELS);
  end

  // A crossing whose start leaves the delay line in a realigning strobe cycle
  // is the one the strobe cuts, so it never starts an arrival
  cut_crossing_not_summed: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_tp_realign && arrival_start |=> !arrival_live_q
  );

  // TP-ACTIVE HISTORY
  // Bit k is crossing t - k - 1 in the start cycle of P(t), and crossing t - k after it
  logic [ACTIVE_DEPTH-1:0] active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (pl_tp_start) begin
      active_q <= {active_q[ACTIVE_DEPTH-2:0], tt_tp_xing.tp_active};
    end
  end

  // PORT
  idle_in_reset: assert property (
    @(posedge clk)
    !rst_n |-> (!tp_valid && !tp_first && tp_data == '0)
  );

  zero_between_words: assert property (
    @(posedge clk) disable iff (!rst_n)
    !tp_valid |-> (!tp_first && tp_data == '0)
  );

  words_on_frame_phases: assert property (
    @(posedge clk) disable iff (!rst_n)
    tp_valid |-> pl_tp_phase <= LAST_WORD_PHASE
  );

  first_is_header_at_phase_zero: assert property (
    @(posedge clk) disable iff (!rst_n)
    tp_first |-> (tp_valid && pl_tp_phase == '0 && tp_data[LINK_W-1-:8] == TP_MARKER
                  && tp_data[9:8] == 2'b00)
  );

  phase_zero_word_is_header: assert property (
    @(posedge clk) disable iff (!rst_n)
    (tp_valid && pl_tp_phase == '0) |-> tp_first
  );

  header_for_active_crossing: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_tp_start |-> (tp_first == active_q[D_TP-1])
  );

  words_for_active_crossing: assert property (
    @(posedge clk) disable iff (!rst_n)
    (tp_valid && !pl_tp_start) |-> active_q[D_TP]
  );

  frame_runs_to_last_word: assert property (
    @(posedge clk) disable iff (!rst_n)
    (tp_valid && pl_tp_phase < LAST_WORD_PHASE && !pl_tp_capture) |=> tp_valid
  );

  frame_cut_at_strobe: assert property (
    @(posedge clk) disable iff (!rst_n)
    pl_tp_realign |=> (!tp_valid || tp_first)
  );

  // PIPELINE
  slots_in_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    (sum1_valid_q && sum1_slot_q != '0) |->
      ($past(sum1_valid_q) && $past(sum1_slot_q) + 1'b1 == sum1_slot_q)
  );

  // A slot that starts inside a tower adds the partial sum in the coding stage
  carry_from_same_crossing: assert property (
    @(posedge clk) disable iff (!rst_n)
    (sum1_valid_q && ((32'(sum1_slot_q) * NUM_LANES) % TOWER_CHANNELS != 0)) |->
      (code_valid_q && code_slot_q + 1'b1 == sum1_slot_q && code_buffer_q == sum1_buffer_q)
  );

  coding_follows_sums: assert property (
    @(posedge clk) disable iff (!rst_n)
    code_valid_q == $past(sum1_valid_q)
  );

  // A header loaded while its buffer is coded takes the last slot of its own
  // crossing; crossing t + 2 must not have started there
  header_after_own_slots: assert property (
    @(posedge clk) disable iff (!rst_n)
    (pl_tp_capture && header_active && !header_empty && code_valid_q
     && code_buffer_q == header_buffer) |-> code_slot_q == SLOT_W'(SLOTS_PER_LANE - 1)
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    contribution_on_its_slot: assert property (
      @(posedge clk) disable iff (!rst_n)
      (lane_tp_contrib[lane].valid && arrival_live_q) |->
        lane_tp_contrib[lane].slot == arrival_slot_q
    );

    nothing_outside_summed_crossing: assert property (
      @(posedge clk) disable iff (!rst_n)
      (lane_tp_contrib[lane].valid && !arrival_live_q) |->
        (!lane_tp_contrib[lane].mark && lane_tp_contrib[lane].value == '0)
    );
  end

  // CLOCK GATE
  idle_when_gated: assert property (
    @(posedge clk) disable iff (!rst_n)
    !unit_clock_enable |-> (!tp_valid && !arrival_live_q && !sum1_valid_q && !code_valid_q)
  );


  // COVER POINTS
  // A slot codes up to GROUPS towers in one cycle, so the covergroup is sampled once
  // per group. The points other than the codes count on group 0 only.
  localparam int EXP_W = TP_CODE_W - TP_MANTISSA_W;

  logic               shift_loaded_q;
  logic               shift_load;
  logic               shift_taken;
  run_mode_e          mode_q;
  logic [1:0]         enable_taken;
  logic               frame_abandoned;
  logic               frame_lost;

  assign shift_load = sum1_valid_q && sum1_slot_q == '0;
  assign shift_taken = shift_load && shift_loaded_q && cfg_tp_cfg.shift != code_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_loaded_q <= 1'b0;
      mode_q <= MODE_OFF;
    end else begin
      if (shift_load) begin
        shift_loaded_q <= 1'b1;
      end
      if (pl_tp_start) begin
        mode_q <= tt_tp_xing.mode;
      end
    end
  end

  // ENABLE is staged, so between two RUN crossings the TP-active bit changes only by a commit
  always_comb begin
    enable_taken = 2'd0;
    if (pl_tp_start && tt_tp_xing.mode == MODE_RUN && mode_q == MODE_RUN
        && tt_tp_xing.tp_active != active_q[0]) begin
      enable_taken = tt_tp_xing.tp_active ? 2'd1 : 2'd2;
    end
  end

  assign frame_abandoned = pl_tp_realign && tp_valid && pl_tp_phase < LAST_WORD_PHASE;
  assign frame_lost = tp_first && tp_data[10];

  // The members that every covergroup is given are never used. Lint reports each
  // sample argument as hiding a declaration that is the argument itself.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup tp_cover_cg with function sample (
      logic live, logic coded, logic [EXP_W-1:0] exponent, logic marked, logic carried,
      logic abandoned, logic lost, logic shift_commit, logic [1:0] enable_commit
  );
  /* verilator lint_on VARHIDDEN */
    tower_code_exponent: coverpoint exponent iff (coded && !marked) {
      bins exponent_0 = {0};
      bins exponent_1 = {1};
      bins exponent_2 = {2};
      bins exponent_3 = {3};
      bins exponent_4 = {4};
      bins exponent_5 = {5};
      bins exponent_6 = {6};
      bins exponent_7 = {7};
      bins exponent_8 = {8};
      bins exponent_9 = {9};
      bins exponent_10 = {10};
      bins exponent_11 = {11};
      bins exponent_12 = {12};
      bins exponent_13 = {13};
    }
    tower_marked: coverpoint marked iff (coded) {bins hit = {1'b1};}
    tower_across_slots: coverpoint carried iff (live) {bins hit = {1'b1};}
    frame_abandoned_at_realign: coverpoint abandoned iff (live) {bins hit = {1'b1};}
    frame_lost: coverpoint lost iff (live) {bins hit = {1'b1};}
    shift_commit_taken: coverpoint shift_commit iff (live) {bins hit = {1'b1};}
    enable_commit_taken: coverpoint enable_commit iff (live) {
      bins enabled = {2'd1};
      bins disabled = {2'd2};
    }
  endgroup

  tp_cover_cg tp_cover = new();

  always @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      tp_cover.sample(rst_n && g == 0, rst_n && code_valid_q && code_complete[g],
                      code[g][TP_CODE_W-1:TP_MANTISSA_W], code[g] == TP_CODE_MARKED,
                      tower_carried, frame_abandoned, frame_lost, shift_taken, enable_taken);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind dky_trigger_primitive dky_trigger_primitive_checker #(
  .NUM_CHANNELS (NUM_CHANNELS),
  .GROUPS       (GROUPS)
) u_checker (
  .arrival_start (mark_q[DELAY-1].start),
  .header_active (header_record.active),
  .header_empty  (header_record.empty),
  .header_buffer (header_record.buffer),
  .code_complete (COMPLETE_TABLE[code_slot_q]),
  .tower_carried (sum1_valid_q && CARRY_TABLE[sum1_slot_q] && (carry_sum != '0 || carry_mark)),
  .*
);
