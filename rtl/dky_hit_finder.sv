// Threshold, local-peak and time-over-threshold decisions of a lane.
module dky_hit_finder
  import dky_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      test_mode,
  input  logic                      hf_flush,
  input  logic                      hf_in_valid,
  input  logic [SLOT_W-1:0]         hf_in_slot,
  input  logic [Y_W-1:0]            hf_in_y,
  input  logic [ACC_W-1:0]          hf_in_acc,
  input  logic [NOISE_W:0]          hf_in_sigma,  // N + (N >> 2)
  input  logic                      hf_in_acquiring,
  input  logic                      hf_in_masked,
  input  logic                      hf_in_noise_mode,
  input  logic [THR_COUNTS_W-1:0]   hf_in_thr_counts,
  input  logic [THR_MULT_W-1:0]     hf_in_thr_mult,
  input  logic                      hf_in_peak_only,
  input  logic [MIN_TOT_W-1:0]      hf_in_min_tot,
  input  logic                      hf_in_look_ahead,  // the previous crossing was processed
  input  logic                      hf_in_tp_valid,    // physics slot of a TP-active crossing
  input  logic                      hf_in_tp_qualify,  // and enabled and unmasked
  input  logic                      hf_in_tp_mark,     // and saturated
  input  logic [TP_THRESHOLD_W-1:0] hf_in_tp_threshold,
  output logic                      hf_out_valid,
  output logic [SLOT_W-1:0]         hf_out_slot,
  output logic                      hf_out_over,
  output logic                      hf_out_hit_prev,
  output lane_tp_t                  hf_out_tp,
  // hit counter readback and clear
  input  logic [SLOT_W-1:0]         hf_rb_slot,
  output logic [HIT_COUNT_W-1:0]    hf_rb_hit_count,
  input  logic                      hf_rb_clear
);

  // WIDTHS AND CONSTANTS
  localparam int SIGMA_W = NOISE_W + 1;
  localparam int MULT_LOW_W = 4;  // fraction bits of THR_MULT
  localparam int NOISE_PART_W = MULT_LOW_W + SIGMA_W;  // each row of THR_MULT * sigma
  localparam int THR_W = THR_COUNTS_W + 10;
  localparam int D_W = DIFF_W - 1;  // (y << 2) - A lies within +-2^24
  localparam logic [TOT_W-1:0] TOT_MAX = '1;
  localparam logic [HIT_COUNT_W-1:0] HIT_COUNT_MAX = '1;

  // SLOT STATE
  // Entries past the last slot read as zero, so any slot index reads a known value
  localparam int SLOT_ENTRIES = 2 ** SLOT_W;

  logic signed [D_W-1:0]    diff_prev_q [SLOT_ENTRIES];  // D(t-1)
  logic                     rising_prev_q [SLOT_ENTRIES];  // D(t-1) >= D(t-2)
  logic                     over_prev_q [SLOT_ENTRIES];
  logic [TOT_W-1:0]         tot_prev_q [SLOT_ENTRIES];
  logic                     acquiring_prev_q [SLOT_ENTRIES];
  logic [HIT_COUNT_W-1:0]   hit_count_q [SLOT_ENTRIES];

  for (genvar slot = SLOTS_PER_LANE; slot < SLOT_ENTRIES; slot++) begin : g_unused
    assign diff_prev_q[slot] = '0;
    assign rising_prev_q[slot] = 1'b0;
    assign over_prev_q[slot] = 1'b0;
    assign tot_prev_q[slot] = '0;
    assign acquiring_prev_q[slot] = 1'b0;
    assign hit_count_q[slot] = '0;
  end

  // STAGE 0: DIFFERENCE AND NOISE THRESHOLD ROWS
  // THR_MULT * sigma is taken as two rows split at the binary point of THR_MULT,
  // and the next stage adds them, so the multiply does not limit this stage.
  // Only the low row has fraction bits, so dropping them there rounds the sum
  // down as the shift of the whole product did.
  logic signed [D_W-1:0]    diff_h0;
  logic [NOISE_PART_W-1:0]  noise_high_h0;
  /* verilator lint_off UNUSEDSIGNAL */  // below the threshold's units
  logic [NOISE_PART_W-1:0]  noise_low_h0;
  /* verilator lint_on UNUSEDSIGNAL */

  assign diff_h0 = $signed({1'b0, hf_in_y, 2'b00}) - $signed({1'b0, hf_in_acc});
  assign noise_high_h0 = hf_in_thr_mult[THR_MULT_W-1:MULT_LOW_W] * hf_in_sigma;
  assign noise_low_h0 = hf_in_thr_mult[MULT_LOW_W-1:0] * hf_in_sigma;

  logic                       valid_h1;
  logic [SLOT_W-1:0]          slot_h1;
  logic signed [D_W-1:0]      diff_h1;
  logic                       acquiring_h1;
  logic                       masked_h1;
  logic                       noise_mode_h1;
  logic [THR_COUNTS_W-1:0]    thr_counts_h1;
  logic [NOISE_PART_W-1:0]    noise_high_h1;
  logic [SIGMA_W-1:0]         noise_low_h1;
  logic                       peak_only_h1;
  logic [MIN_TOT_W-1:0]       min_tot_h1;
  logic                       look_ahead_h1;
  logic                       rising_prev_h1;
  logic                       over_prev_h1;
  logic [TOT_W-1:0]           tot_prev_h1;
  logic                       acquiring_prev_h1;
  logic                       tp_valid_h1;
  logic                       tp_qualify_h1;
  logic                       tp_mark_h1;
  logic [TP_THRESHOLD_W-1:0]  tp_threshold_h1;

  // STAGE CLOCKS
  // The input and output registers clock only for a slot that enters them
  logic input_clk;
  logic output_clk;

  dky_clock_gate u_input_gate (
    .clk       (clk),
    .cg_enable (hf_in_valid),
    .test_mode (test_mode),
    .gated_clk (input_clk)
  );

  dky_clock_gate u_output_gate (
    .clk       (clk),
    .cg_enable (valid_h1),
    .test_mode (test_mode),
    .gated_clk (output_clk)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_h1 <= 1'b0;
    end else begin
      valid_h1 <= hf_in_valid && !hf_flush;
    end
  end

  always_ff @(posedge input_clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_h1 <= '0;
      diff_h1 <= '0;
      acquiring_h1 <= 1'b0;
      masked_h1 <= 1'b0;
      noise_mode_h1 <= 1'b0;
      thr_counts_h1 <= '0;
      noise_high_h1 <= '0;
      noise_low_h1 <= '0;
      peak_only_h1 <= 1'b0;
      min_tot_h1 <= '0;
      look_ahead_h1 <= 1'b0;
      rising_prev_h1 <= 1'b0;
      over_prev_h1 <= 1'b0;
      tot_prev_h1 <= '0;
      acquiring_prev_h1 <= 1'b0;
      tp_valid_h1 <= 1'b0;
      tp_qualify_h1 <= 1'b0;
      tp_mark_h1 <= 1'b0;
    end else if (hf_in_valid) begin
      slot_h1 <= hf_in_slot;
      diff_h1 <= diff_h0;
      acquiring_h1 <= hf_in_acquiring;
      masked_h1 <= hf_in_masked;
      noise_mode_h1 <= hf_in_noise_mode;
      thr_counts_h1 <= hf_in_thr_counts;
      noise_high_h1 <= noise_high_h0;
      noise_low_h1 <= noise_low_h0[NOISE_PART_W-1:MULT_LOW_W];
      peak_only_h1 <= hf_in_peak_only;
      min_tot_h1 <= hf_in_min_tot;
      look_ahead_h1 <= hf_in_look_ahead;
      rising_prev_h1 <= rising_prev_q[hf_in_slot];
      over_prev_h1 <= over_prev_q[hf_in_slot];
      tot_prev_h1 <= tot_prev_q[hf_in_slot];
      acquiring_prev_h1 <= acquiring_prev_q[hf_in_slot];
      tp_valid_h1 <= hf_in_tp_valid;
      tp_qualify_h1 <= hf_in_tp_qualify;
      tp_mark_h1 <= hf_in_tp_mark;
    end
  end

  // TP_THRESHOLD is copied when slot 0 of crossing t enters stage 1, from the
  // input cycle at phase 8 of P(t), and held for the other slots, the last of
  // which enters at phase 7 of P(t + 1). A commit loads it at stage 0, so that
  // crossing B takes the new value in every slot.
  always_ff @(posedge input_clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_threshold_h1 <= '0;
    end else if (hf_in_valid && hf_in_tp_valid && hf_in_slot == '0) begin
      tp_threshold_h1 <= hf_in_tp_threshold;
    end
  end

  // STAGE 1: OVER, PEAK AND HIT
  logic               falling_h1;
  logic               rising_h1;
  logic [THR_W-1:0]   noise_threshold_h1;
  logic [THR_W-1:0]   threshold_h1;
  logic               over_h1;
  logic [TOT_W-1:0]   tot_h1;
  logic [TOT_W:0]     tot_prev_next_h1;
  logic               peak_prev_h1;
  logic               tot_ok_h1;
  logic               hit_prev_h1;

  assign falling_h1 = diff_prev_q[slot_h1] > diff_h1;
  assign rising_h1 = diff_h1 >= diff_prev_q[slot_h1];
  assign noise_threshold_h1 = THR_W'(noise_high_h1) + THR_W'(noise_low_h1);
  assign threshold_h1 = noise_mode_h1 ? noise_threshold_h1 : {thr_counts_h1, 10'b0};
  assign over_h1 = !masked_h1 && (diff_h1 > $signed({{(D_W - THR_W) {1'b0}}, threshold_h1}));
  assign tot_h1 = !over_h1 ? '0 : (tot_prev_h1 == TOT_MAX) ? TOT_MAX : tot_prev_h1 + 1'b1;
  assign tot_prev_next_h1 = {1'b0, tot_prev_h1} + 1'b1;

  assign peak_prev_h1 = over_prev_h1 && rising_prev_h1 && falling_h1;
  assign tot_ok_h1 = (min_tot_h1 == '0)
                  || (tot_prev_h1 >= TOT_W'(min_tot_h1))
                  || (over_h1 && tot_prev_next_h1 >= (TOT_W + 1)'(min_tot_h1));
  assign hit_prev_h1 = over_prev_h1 && (!peak_only_h1 || peak_prev_h1) && tot_ok_h1;

  // STAGE 1: TRIGGER-PRIMITIVE CONTRIBUTION
  // A negative D is below any threshold, so only the count bits of D >= 0 are compared
  logic [TP_VALUE_W-1:0] tp_counts_h1;
  logic                  tp_qualified_h1;
  logic                  tp_above_h1;

  assign tp_counts_h1 = diff_h1[ACC_FRAC+:TP_VALUE_W];
  assign tp_qualified_h1 = tp_qualify_h1 && !acquiring_h1;
  assign tp_above_h1 = !diff_h1[D_W-1] && tp_counts_h1 >= TP_VALUE_W'(tp_threshold_h1);

  // HIT COUNT REQUEST
  // The count lands a cycle after its decision, so that the flush, which comes
  // late in the cycle from the strobe, meets only this register and not the
  // counter enables. A crossing followed by an unprocessed one has no peak.
  logic              count_valid_h2;
  logic [SLOT_W-1:0] count_slot_h2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_h2 <= 1'b0;
    end else begin
      count_valid_h2 <= valid_h1 && !hf_flush && peak_prev_h1 && !acquiring_prev_h1
                     && look_ahead_h1;
    end
  end

  always_ff @(posedge output_clk or negedge rst_n) begin
    if (!rst_n) begin
      count_slot_h2 <= '0;
    end else if (valid_h1) begin
      count_slot_h2 <= slot_h1;
    end
  end

  // Each slot's state clocks for its own decision and in the cycle after a
  // flush, and its hit counter for a count or a clear. The over run is cleared
  // a cycle after the flush, off the strobe's late path. No slot is read in that
  // cycle, because the flush also empties the stage in front.
  logic flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= hf_flush;
    end
  end

  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_slot_state
    logic write_here;
    logic count_here;
    logic clear_here;
    logic state_clk;
    logic count_clk;

    assign write_here = valid_h1 && !hf_flush && slot_h1 == SLOT_W'(slot);
    assign count_here = count_valid_h2 && count_slot_h2 == SLOT_W'(slot)
                     && hit_count_q[slot] != HIT_COUNT_MAX;
    assign clear_here = hf_rb_clear && hf_rb_slot == SLOT_W'(slot);

    dky_clock_gate u_state_gate (
      .clk       (clk),
      .cg_enable ((valid_h1 && slot_h1 == SLOT_W'(slot)) || flush_q),
      .test_mode (test_mode),
      .gated_clk (state_clk)
    );

    dky_clock_gate u_count_gate (
      .clk       (clk),
      .cg_enable (count_here || clear_here),
      .test_mode (test_mode),
      .gated_clk (count_clk)
    );

    logic signed [D_W-1:0]  slot_diff_prev_q;
    logic                   slot_rising_prev_q;
    logic                   slot_acquiring_prev_q;
    logic                   slot_over_prev_q;
    logic [TOT_W-1:0]       slot_tot_prev_q;
    logic [HIT_COUNT_W-1:0] slot_hit_count_q;

    assign diff_prev_q[slot] = slot_diff_prev_q;
    assign rising_prev_q[slot] = slot_rising_prev_q;
    assign acquiring_prev_q[slot] = slot_acquiring_prev_q;
    assign over_prev_q[slot] = slot_over_prev_q;
    assign tot_prev_q[slot] = slot_tot_prev_q;
    assign hit_count_q[slot] = slot_hit_count_q;

    always_ff @(posedge state_clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_diff_prev_q <= '0;
        slot_rising_prev_q <= 1'b0;
        slot_acquiring_prev_q <= 1'b0;
      end else if (write_here) begin
        slot_diff_prev_q <= diff_h1;
        slot_rising_prev_q <= rising_h1;
        slot_acquiring_prev_q <= acquiring_h1;
      end
    end

    // After a flush the next crossing of every slot is not the one after its
    // last decision, so the over run restarts and no hit is found for the gap.
    always_ff @(posedge state_clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_over_prev_q <= 1'b0;
        slot_tot_prev_q <= '0;
      end else if (flush_q) begin
        slot_over_prev_q <= 1'b0;
        slot_tot_prev_q <= '0;
      end else if (write_here) begin
        slot_over_prev_q <= over_h1;
        slot_tot_prev_q <= tot_h1;
      end
    end

    // A clear wins over a count in the same cycle
    always_ff @(posedge count_clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_hit_count_q <= '0;
      end else if (clear_here) begin
        slot_hit_count_q <= '0;
      end else if (count_here) begin
        slot_hit_count_q <= slot_hit_count_q + 1'b1;
      end
    end
  end

  // OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hf_out_valid <= 1'b0;
    end else begin
      hf_out_valid <= valid_h1 && !hf_flush;
    end
  end

  always_ff @(posedge output_clk or negedge rst_n) begin
    if (!rst_n) begin
      hf_out_slot <= '0;
      hf_out_over <= 1'b0;
      hf_out_hit_prev <= 1'b0;
    end else if (valid_h1) begin
      hf_out_slot <= slot_h1;
      hf_out_over <= over_h1;
      hf_out_hit_prev <= hit_prev_h1 && !acquiring_prev_h1;
    end
  end

  // TRIGGER-PRIMITIVE OUTPUT
  // Fields load only for a contribution and are masked by its valid bit, so
  // the port stays at zero in crossings that send no frame.
  logic                  tp_valid_out;
  logic [SLOT_W-1:0]     tp_slot_out;
  logic                  tp_mark_out;
  logic [TP_VALUE_W-1:0] tp_value_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_out <= 1'b0;
    end else begin
      tp_valid_out <= valid_h1 && tp_valid_h1 && !hf_flush;
    end
  end

  always_ff @(posedge output_clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_slot_out <= '0;
      tp_mark_out <= 1'b0;
      tp_value_out <= '0;
    end else if (valid_h1 && tp_valid_h1) begin
      tp_slot_out <= slot_h1;
      tp_mark_out <= tp_qualified_h1 && tp_mark_h1;
      tp_value_out <= (tp_qualified_h1 && tp_above_h1) ? tp_counts_h1 : '0;
    end
  end

  always_comb begin
    hf_out_tp = '0;
    if (tp_valid_out) begin
      hf_out_tp.valid = 1'b1;
      hf_out_tp.slot = tp_slot_out;
      hf_out_tp.mark = tp_mark_out;
      hf_out_tp.value = tp_value_out;
    end
  end

  // READBACK
  assign hf_rb_hit_count = hit_count_q[hf_rb_slot];

endmodule
