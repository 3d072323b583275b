// One lane of the event builder: keep selection, truncation and the transpose into item writes.
module dky_event_builder_lane
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  parameter int LANE = 0,
  parameter int STAGE_DEPTH = 4,
  localparam int STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1),
  localparam int RANK_W = 4
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      read_lane_valid,
  input  logic                      read_lane_first,
  input  logic                      read_lane_last,
  input  logic [WINDOW_W-1:0]       read_lane_xing,
  input  logic [1:0]                read_lane_word,
  input  lb_read_rsp_t              lb_lane_read,
  output logic [STAGE_COUNT_W-1:0]  lane_read_stage_count,
  input  logic                      event_lane_valid,
  input  logic                      event_lane_covered,
  input  logic [WINDOW_W-1:0]       event_lane_window_m1,
  input  logic [DR_COUNT_W-1:0]     dr_lane_free,
  input  logic [DR_ADDR_W-1:0]      dr_lane_wr_base,
  output dr_write_t                 lane_dr_write,
  output dr_commit_t                lane_dr_commit,
  input  logic                      desc_lane_capture,
  output logic                      lane_desc_done,
  output logic [SLOTS_PER_LANE-1:0] lane_desc_shipped,
  output logic [SLOTS_PER_LANE-1:0] lane_desc_saturated,
  output logic [SLOTS_PER_LANE-1:0] lane_desc_pileup,
  output logic [RANK_W-1:0]         lane_desc_count,
  output logic                      lane_desc_truncated,
  output logic                      lane_desc_corrected,
  output logic                      lane_desc_uncorrectable,
  output logic                      lane_mon_corrected,
  output logic                      lane_mon_uncorrectable,
  output logic                      lane_start,
  output logic                      lane_busy
);

  // CONSTANTS
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS);
  localparam int SIZE_W = WINDOW_W + 1;  // W itself, 1 to 8
  localparam int SPAN_W = 7;  // up to 11 * 8 items
  localparam int WORD_SLOTS = 4;
  localparam int WORD_ENTRIES = 4;  // range of the 2-bit word index
  localparam int KEEP_LSB = 48;
  localparam int PLAN_STEP_W = 3;
  localparam logic [PLAN_STEP_W-1:0] PLAN_LAST = PLAN_STEP_W'(5);
  localparam int COMMIT_SETTLE = 2;  // cycles for a commit to reach free and base

  function automatic logic [SLOTS_PER_LANE-1:0] physics_slots();
    logic [SLOTS_PER_LANE-1:0] slots;
    for (int s = 0; s < SLOTS_PER_LANE; s++) begin
      slots[s] = (s * NUM_LANES + LANE) < NUM_CHANNELS;
    end
    return slots;
  endfunction

  localparam logic [SLOTS_PER_LANE-1:0] PHYSICS_SLOTS = physics_slots();

  // TYPES
  typedef struct packed {
    logic [LB_DATA_W-1:0] data;
    logic                 corrected;
    logic                 uncorrectable;
    logic                 first;  // word 2 of t0, read ahead of the window
    logic                 last;
    logic [WINDOW_W-1:0]  xing;  // crossing index in the window
    logic [1:0]           word;
  } stage_word_t;

  typedef enum logic [2:0] {
    LANE_IDLE,
    LANE_PLAN,
    LANE_RUN,
    LANE_COMMIT,
    LANE_DONE
  } lane_state_e;

  // STAGING
  stage_word_t                            stage_push_word;
  stage_word_t                            stage_head;
  logic                                   stage_empty;
  logic                                   stage_full;

  // PLAN
  lane_state_e                            state_q;
  logic [PLAN_STEP_W-1:0]                 plan_step_q;
  logic                                   plan_step_0;
  logic                                   plan_step_1;
  logic                                   plan_step_2;
  logic                                   plan_step_3;
  logic                                   plan_step_4;
  logic                                   plan_step_5;
  logic                                   covered_q;
  logic [SLOTS_PER_LANE-1:0]              select_q;
  logic [DR_COUNT_W-1:0]                  free_q;
  logic [DR_ADDR_W-1:0]                   base_q;
  logic [SIZE_W-1:0]                      size_q;
  logic [SLOTS_PER_LANE-1:0][RANK_W-1:0]  rank_q;
  logic [SLOTS_PER_LANE-1:0][SPAN_W-1:0]  span_q;  // (s + 1) * W
  logic [SLOTS_PER_LANE-1:0]              fits_q;  // s + 1 channels fit
  logic [SLOTS_PER_LANE-1:0]              ship_q;
  logic [RANK_W-1:0]                      count_word1_q;
  logic [RANK_W-1:0]                      count_word2_q;
  logic [RANK_W-1:0]                      count_q;
  logic                                   truncated_q;
  logic [SPAN_W-1:0]                      offset_word1_q;
  logic [SPAN_W-1:0]                      offset_word2_q;
  logic [LB_WORDS-1:0][DR_ADDR_W-1:0]     word_base_q;
  // Padded to the full index range, so every index reads a known value
  logic [2**RANK_W-1:0]                   fits_index;
  logic [WORD_ENTRIES-1:0][DR_ADDR_W-1:0] word_base_index;

  // UNPACK
  logic                                   run;
  logic                                   pop;
  logic                                   write;
  logic [WORD_SLOTS-1:0]                  word_ship;
  logic [WORD_SLOTS-1:0]                  word_active;
  logic [WORD_SLOTS-1:0]                  word_pick;
  logic [1:0]                             pick_index;
  logic [RECORD_W-1:0]                    pick_record;
  logic [SLOTS_PER_LANE-1:0]              pick_slot;
  logic [DR_ADDR_W-1:0]                   item_addr;
  logic [WORD_SLOTS-1:0]                  done_mask_q;
  logic [DR_ADDR_W-1:0]                   last_addr_q;
  logic [DR_COUNT_W-1:0]                  items_q;
  logic [SLOTS_PER_LANE-1:0]              saturated_q;
  logic [SLOTS_PER_LANE-1:0]              pileup_q;
  logic                                   ecc_corrected;
  logic                                   ecc_uncorrectable;
  logic                                   corrected_q;
  logic                                   uncorrectable_q;

  // DERANDOMIZER PORT
  logic                                   write_valid_q;
  logic [DR_ADDR_W-1:0]                   write_addr_q;
  logic [SAMPLE_W-1:0]                    write_data_q;
  dr_commit_t                             commit_q;
  logic [COMMIT_SETTLE-1:0]               settle_q;
  logic                                   settled;

  // STAGING
  assign stage_push_word.data = lb_lane_read.data;
  assign stage_push_word.corrected = lb_lane_read.corrected;
  assign stage_push_word.uncorrectable = lb_lane_read.uncorrectable;
  assign stage_push_word.first = read_lane_first;
  assign stage_push_word.last = read_lane_last;
  assign stage_push_word.xing = read_lane_xing;
  assign stage_push_word.word = read_lane_word;

  dky_fifo #(
    .WIDTH ($bits(stage_word_t)),
    .DEPTH (STAGE_DEPTH)
  ) u_stage_fifo (
    .clk            (clk),
    .rst_n          (rst_n),
    .fifo_push      (read_lane_valid),
    .fifo_push_data (stage_push_word),
    .fifo_pop       (pop),
    .fifo_head      (stage_head),
    .fifo_empty     (stage_empty),
    .fifo_full      (stage_full),
    .fifo_count     (lane_read_stage_count)
  );

  // EVENT START
  // Free space and base are sampled only once the previous commit has settled in the
  // derandomizer, so they never count items of that event twice.
  assign settled = !commit_q.valid && (settle_q == '0);
  assign lane_start = (state_q == LANE_IDLE) && !stage_empty && stage_head.first && event_lane_valid && settled;
  assign lane_desc_done = (state_q == LANE_DONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[COMMIT_SETTLE-2:0], commit_q.valid};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= LANE_IDLE;
      plan_step_q <= '0;
    end else begin
      unique case (state_q)
        LANE_IDLE: begin
          if (lane_start) begin
            state_q     <= LANE_PLAN;
            plan_step_q <= '0;
          end
        end
        LANE_PLAN: begin
          if (plan_step_q == PLAN_LAST) begin
            state_q <= LANE_RUN;
          end
          plan_step_q <= plan_step_q + 1'b1;
        end
        LANE_RUN: begin
          if (pop && stage_head.last) begin
            state_q <= LANE_COMMIT;
          end
        end
        LANE_COMMIT: state_q <= LANE_DONE;
        LANE_DONE: begin
          if (desc_lane_capture) begin
            state_q <= LANE_IDLE;
          end
        end
        default: state_q <= LANE_IDLE;
      endcase
    end
  end

  // Keep bits of t0, free space and base
  always_ff @(posedge clk) begin
    if (lane_start) begin
      covered_q <= event_lane_covered;
      select_q  <= stage_head.data[KEEP_LSB+:SLOTS_PER_LANE] & PHYSICS_SLOTS &
                   {SLOTS_PER_LANE{event_lane_covered}};
      free_q    <= dr_lane_free;
      base_q    <= dr_lane_wr_base;
      size_q    <= SIZE_W'(event_lane_window_m1) + 1'b1;
    end
  end

  // PLAN
  assign plan_step_0 = (state_q == LANE_PLAN) && (plan_step_q == PLAN_STEP_W'(0));
  assign plan_step_1 = (state_q == LANE_PLAN) && (plan_step_q == PLAN_STEP_W'(1));
  assign plan_step_2 = (state_q == LANE_PLAN) && (plan_step_q == PLAN_STEP_W'(2));
  assign plan_step_3 = (state_q == LANE_PLAN) && (plan_step_q == PLAN_STEP_W'(3));
  assign plan_step_4 = (state_q == LANE_PLAN) && (plan_step_q == PLAN_STEP_W'(4));
  assign plan_step_5 = (state_q == LANE_PLAN) && (plan_step_q == PLAN_STEP_W'(5));

  // Rank of each slot among the selected, items of the first s + 1 channels
  always_ff @(posedge clk) begin
    if (plan_step_0) begin
      for (int s = 0; s < SLOTS_PER_LANE; s++) begin
        rank_q[s] <= RANK_W'($countones(select_q & SLOTS_PER_LANE'((1 << s) - 1)));
        span_q[s] <= SPAN_W'(size_q) * SPAN_W'(s + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (plan_step_1) begin
      for (int s = 0; s < SLOTS_PER_LANE; s++) begin
        fits_q[s] <= DR_COUNT_W'(span_q[s]) <= free_q;
      end
    end
  end

  // Only the first floor(F / W) selected channels are shipped
  assign fits_index = (2**RANK_W)'(fits_q);

  always_ff @(posedge clk) begin
    if (plan_step_2) begin
      for (int s = 0; s < SLOTS_PER_LANE; s++) begin
        ship_q[s] <= select_q[s] && fits_index[rank_q[s]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (plan_step_3) begin
      count_word1_q <= RANK_W'($countones(ship_q[WORD_SLOTS-1:0]));
      count_word2_q <= RANK_W'($countones(ship_q[2*WORD_SLOTS-1:0]));
      count_q       <= RANK_W'($countones(ship_q));
      truncated_q   <= |(select_q & ~ship_q);
    end
  end

  always_ff @(posedge clk) begin
    if (plan_step_4) begin
      offset_word1_q <= SPAN_W'(count_word1_q) * SPAN_W'(size_q);
      offset_word2_q <= SPAN_W'(count_word2_q) * SPAN_W'(size_q);
    end
  end

  // First item of each buffer word, modulo the memory size
  always_ff @(posedge clk) begin
    if (plan_step_5) begin
      word_base_q[0] <= base_q;
      word_base_q[1] <= base_q + DR_ADDR_W'(offset_word1_q);
      word_base_q[2] <= base_q + DR_ADDR_W'(offset_word2_q);
    end
  end

  // UNPACK
  always_comb begin
    unique case (stage_head.word)
      2'd0:    word_ship = ship_q[WORD_SLOTS-1:0];
      2'd1:    word_ship = ship_q[2*WORD_SLOTS-1:WORD_SLOTS];
      default: word_ship = {1'b0, ship_q[SLOTS_PER_LANE-1:2*WORD_SLOTS]};
    endcase
  end

  assign run = (state_q == LANE_RUN) && !stage_empty;
  assign word_active = word_ship & ~done_mask_q;
  assign word_pick = word_active & (~word_active + 1'b1);

  always_comb begin
    pick_index = 2'd0;
    for (int k = WORD_SLOTS - 1; k >= 0; k--) begin
      if (word_pick[k]) begin
        pick_index = 2'(k);
      end
    end
  end

  assign pick_record = stage_head.data[RECORD_W*int'(pick_index)+:RECORD_W];
  assign pick_slot = SLOTS_PER_LANE'(word_pick) << (WORD_SLOTS * stage_head.word);
  assign write = run && (word_active != '0);
  assign pop = run && ((word_active & ~word_pick) == '0);

  assign word_base_index = {DR_ADDR_W'(0), word_base_q};

  // Channel items are W apart, so the next item of a word is one stride on
  assign item_addr = (done_mask_q == '0) ? word_base_index[stage_head.word] + DR_ADDR_W'(stage_head.xing) :
                                           last_addr_q + DR_ADDR_W'(size_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_mask_q <= '0;
    end else if (pop) begin
      done_mask_q <= '0;
    end else if (write) begin
      done_mask_q <= done_mask_q | word_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      last_addr_q <= item_addr;
    end
  end

  // Items and window flags
  always_ff @(posedge clk) begin
    if (lane_start) begin
      items_q     <= '0;
      saturated_q <= '0;
      pileup_q    <= '0;
    end else if (write) begin
      items_q     <= items_q + 1'b1;
      saturated_q <= saturated_q | (pick_slot & {SLOTS_PER_LANE{pick_record[1]}});
      pileup_q    <= pileup_q | (pick_slot & {SLOTS_PER_LANE{pick_record[0]}});
    end
  end

  // Buffer ECC of covered lanes
  assign ecc_corrected = pop && covered_q && stage_head.corrected;
  assign ecc_uncorrectable = pop && covered_q && stage_head.uncorrectable;

  always_ff @(posedge clk) begin
    if (lane_start) begin
      corrected_q     <= 1'b0;
      uncorrectable_q <= 1'b0;
    end else if (pop) begin
      corrected_q     <= corrected_q | ecc_corrected;
      uncorrectable_q <= uncorrectable_q | ecc_uncorrectable;
    end
  end

  // DERANDOMIZER PORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      write_addr_q <= item_addr;
      write_data_q <= pick_record[RECORD_W-1:RECORD_W-SAMPLE_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= '0;
    end else begin
      commit_q.valid <= (state_q == LANE_COMMIT);
      commit_q.items <= (state_q == LANE_COMMIT) ? items_q : '0;
    end
  end

  assign lane_dr_write.valid = write_valid_q;
  assign lane_dr_write.addr = write_addr_q;
  assign lane_dr_write.data = write_data_q;
  assign lane_dr_commit = commit_q;

  // RESULTS
  assign lane_desc_shipped = ship_q;
  assign lane_desc_saturated = saturated_q & ship_q;
  assign lane_desc_pileup = pileup_q & ship_q;
  assign lane_desc_count = count_q;
  assign lane_desc_truncated = truncated_q;
  assign lane_desc_corrected = corrected_q;
  assign lane_desc_uncorrectable = uncorrectable_q;
  assign lane_mon_corrected = ecc_corrected;
  assign lane_mon_uncorrectable = ecc_uncorrectable;
  assign lane_busy = (state_q != LANE_IDLE) || !stage_empty || (settle_q != '0) || commit_q.valid ||
                     write_valid_q;

  // Full is excluded by the read credit, and the answer valid by the read tags
  logic unused_inputs;
  assign unused_inputs = ^{stage_full, lb_lane_read.valid};

endmodule
