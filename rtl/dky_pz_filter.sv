// Pole-zero tail cancellation filter, time-shared by the eleven slots of a lane.
module dky_pz_filter
  import dky_pkg::*;
#(
  parameter int TAG_W = 1
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic                test_mode,
  input  logic                pz_flush,
  input  logic                pz_in_valid,
  input  logic [SLOT_W-1:0]   pz_in_slot,
  input  logic [SAMPLE_W-1:0] pz_in_sample,
  input  logic                pz_in_prime,
  input  logic                pz_in_bypass,  // y = x << 8, state and product stages still
  input  logic [TAG_W-1:0]    pz_in_tag,     // carried alongside the sample
  input  logic [COEF_W-1:0]   pz_in_coef_a,
  input  logic [COEF_W-1:0]   pz_in_coef_b,
  input  logic [COEF_W-1:0]   pz_in_coef_g,
  output logic                pz_read_valid,  // slot due for its tracker read
  output logic [SLOT_W-1:0]   pz_read_slot,
  output logic                pz_out_valid,
  output logic [SLOT_W-1:0]   pz_out_slot,
  output logic [Y_W-1:0]      pz_out_y,
  output logic [TAG_W-1:0]    pz_out_tag
);

  // WIDTHS
  // Products are kept in carry-save form, a sum and a carry vector per row of eight
  // multiplier bits, and the rows are added in the next stage. The registers that
  // feed a product reach many cells, so a product stage holds no carry chain.
  localparam int ROW_BITS = 8;
  localparam int ROW_W = COEF_W + ROW_BITS;
  localparam int X1_SPLIT = 7;
  localparam int ZERO_ROW_W = COEF_W + X1_SPLIT;  // a * 7 bits of x1
  localparam int ZERO_LOW_W = 15;  // bits of a * x1 + 127 summed in the first half
  localparam int ZERO_LOW_SUM_W = ZERO_LOW_W + 2;  // two carry bits
  localparam int ZERO_HIGH_W = ZERO_ROW_W + X1_SPLIT - ZERO_LOW_W + 1;  // (a * x1 + 127) >> 15
  localparam int Y1_TOP_W = Y_W - 2 * ROW_BITS;
  localparam int POLE_TOP_W = COEF_W + Y1_TOP_W;
  localparam int POLE_MID_W = COEF_W + 2 * ROW_BITS;  // b * y1[15:0]
  localparam int POLE_W = COEF_W + Y_W;  // b * y1 + 2^15
  localparam int V8_W = SAMPLE_W + 9;  // signed, units 2^-8
  localparam int V8_TOP_W = V8_W - 2 * ROW_BITS;
  localparam int GAIN_TOP_W = COEF_W + V8_TOP_W + 1;  // signed
  localparam int SUM_SPLIT = 22;  // bit of s where the low half ends
  localparam int LOW_SUM_W = SUM_SPLIT + 3;  // five operands, three carry bits
  localparam int Y_LOW_W = SUM_SPLIT - 16;  // bits of y_wide from the low half
  localparam int HIGH_PART_W = 18;  // unsigned high parts of gain rows 0, 1 and the pole
  localparam int HIGH_W = GAIN_TOP_W + 1;  // signed
  localparam int Y_WIDE_W = HIGH_W + Y_LOW_W;
  localparam logic [ZERO_LOW_SUM_W-1:0] V_ROUND = ZERO_LOW_SUM_W'(127);  // (v + 128) >>> 8
  localparam logic [POLE_W-1:0] Y_ROUND = POLE_W'(1) << 15;
  localparam logic [Y_W-1:0] Y_MAX = '1;
  localparam int STATE_STAGES = 2;  // output to slot state write

  typedef struct packed {
    logic [ROW_W-1:0] sum;
    logic [ROW_W-1:0] carry;
  } row_t;

  // Coefficient times up to eight bits, as a sum and a carry vector whose total is the
  // product. The total never reaches 2^ROW_W, so no carry is lost at the top.
  function automatic row_t row_product(input logic [COEF_W-1:0] coef,
                                       input logic [ROW_BITS-1:0] bits);
    row_t             acc;
    logic [ROW_W-1:0] term;
    logic [ROW_W-1:0] next_sum;
    logic [ROW_W-1:0] next_carry;
    acc = '0;
    for (int index = 0; index < ROW_BITS; index++) begin
      term = bits[index] ? (ROW_W'(coef) << index) : '0;
      next_sum = acc.sum ^ acc.carry ^ term;
      next_carry = ((acc.sum & acc.carry) | (acc.sum & term) | (acc.carry & term)) << 1;
      acc.sum = next_sum;
      acc.carry = next_carry;
    end
    return acc;
  endfunction

  // SLOT STATE
  // Entries past the last slot read as zero, so any slot index reads a known value
  localparam int SLOT_ENTRIES = 2 ** SLOT_W;

  logic [SAMPLE_W-1:0] x1_q [SLOT_ENTRIES];
  logic [Y_W-1:0]      y1_q [SLOT_ENTRIES];

  for (genvar slot = SLOTS_PER_LANE; slot < SLOT_ENTRIES; slot++) begin : g_unused
    assign x1_q[slot] = '0;
    assign y1_q[slot] = '0;
  end

  // STAGE CLOCKS
  // Each stage has a pass group (slot, sample, flags and tag), clocked for every
  // sample that enters the stage, and a product group, clocked only for samples
  // that are filtered. The valid bits run on the filter clock.
  localparam int STAGES = 6;

  logic [STAGES:1] pass_enable;
  logic [STAGES:1] product_enable;
  logic [STAGES:1] pass_clk;
  logic [STAGES:1] product_clk;
  logic            out_clk;

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic bypass_s1;
  logic bypass_s2;
  logic bypass_s3;
  logic bypass_s4;
  logic bypass_s5;

  assign pass_enable = {valid_s5, valid_s4, valid_s3, valid_s2, valid_s1, pz_in_valid};
  assign product_enable = pass_enable & ~{bypass_s5, bypass_s4, bypass_s3, bypass_s2, bypass_s1,
                                          pz_in_bypass};

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage_gate
    dky_clock_gate u_pass_gate (
      .clk       (clk),
      .cg_enable (pass_enable[stage]),
      .test_mode (test_mode),
      .gated_clk (pass_clk[stage])
    );

    dky_clock_gate u_product_gate (
      .clk       (clk),
      .cg_enable (product_enable[stage]),
      .test_mode (test_mode),
      .gated_clk (product_clk[stage])
    );
  end

  dky_clock_gate u_out_gate (
    .clk       (clk),
    .cg_enable (valid_s6),
    .test_mode (test_mode),
    .gated_clk (out_clk)
  );

  // VALID BITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      pz_out_valid <= 1'b0;
    end else begin
      valid_s1 <= pz_in_valid && !pz_flush;
      valid_s2 <= valid_s1 && !pz_flush;
      valid_s3 <= valid_s2 && !pz_flush;
      valid_s4 <= valid_s3 && !pz_flush;
      valid_s5 <= valid_s4 && !pz_flush;
      valid_s6 <= valid_s5 && !pz_flush;
      pz_out_valid <= valid_s6 && !pz_flush;
    end
  end

  // STAGE 1: SLOT READ
  logic [SLOT_W-1:0]   slot_s1;
  logic [SAMPLE_W-1:0] sample_s1;
  logic                prime_s1;
  logic [TAG_W-1:0]    tag_s1;
  logic [COEF_W-1:0]   coef_a_s1;
  logic [COEF_W-1:0]   coef_b_s1;
  logic [COEF_W-1:0]   coef_g_s1;
  logic [SAMPLE_W-1:0] x1_s1;
  logic [Y_W-1:0]      y1_s1;

  always_ff @(posedge pass_clk[1] or negedge rst_n) begin
    if (!rst_n) begin
      slot_s1 <= '0;
      sample_s1 <= '0;
      prime_s1 <= 1'b0;
      bypass_s1 <= 1'b0;
      tag_s1 <= '0;
    end else if (pz_in_valid) begin
      slot_s1 <= pz_in_slot;
      sample_s1 <= pz_in_sample;
      prime_s1 <= pz_in_prime;
      bypass_s1 <= pz_in_bypass;
      tag_s1 <= pz_in_tag;
    end
  end

  always_ff @(posedge product_clk[1] or negedge rst_n) begin
    if (!rst_n) begin
      coef_a_s1 <= '0;
      coef_b_s1 <= '0;
      coef_g_s1 <= '0;
      x1_s1 <= '0;
      y1_s1 <= '0;
    end else if (product_enable[1]) begin
      coef_a_s1 <= pz_in_coef_a;
      coef_b_s1 <= pz_in_coef_b;
      coef_g_s1 <= pz_in_coef_g;
      x1_s1 <= x1_q[pz_in_slot];
      y1_s1 <= y1_q[pz_in_slot];
    end
  end

  // STAGE 2: ZERO AND POLE ROWS
  logic [SLOT_W-1:0]   slot_s2;
  logic [SAMPLE_W-1:0] sample_s2;
  logic                prime_s2;
  logic [TAG_W-1:0]    tag_s2;
  logic [COEF_W-1:0]   coef_g_s2;
  row_t                zero_low_row_s2;  // a * x1[6:0]
  row_t                zero_high_row_s2;  // a * x1[13:7]
  row_t                pole_row0_s2;
  row_t                pole_row1_s2;
  row_t                pole_row2_s2;

  always_ff @(posedge pass_clk[2] or negedge rst_n) begin
    if (!rst_n) begin
      slot_s2 <= '0;
      sample_s2 <= '0;
      prime_s2 <= 1'b0;
      bypass_s2 <= 1'b0;
      tag_s2 <= '0;
    end else if (valid_s1) begin
      slot_s2 <= slot_s1;
      sample_s2 <= sample_s1;
      prime_s2 <= prime_s1;
      bypass_s2 <= bypass_s1;
      tag_s2 <= tag_s1;
    end
  end

  always_ff @(posedge product_clk[2] or negedge rst_n) begin
    if (!rst_n) begin
      coef_g_s2 <= '0;
      zero_low_row_s2 <= '0;
      zero_high_row_s2 <= '0;
      pole_row0_s2 <= '0;
      pole_row1_s2 <= '0;
      pole_row2_s2 <= '0;
    end else if (product_enable[2]) begin
      coef_g_s2 <= coef_g_s1;
      zero_low_row_s2 <= row_product(coef_a_s1, ROW_BITS'(x1_s1[X1_SPLIT-1:0]));
      zero_high_row_s2 <= row_product(coef_a_s1, ROW_BITS'(x1_s1[SAMPLE_W-1:X1_SPLIT]));
      pole_row0_s2 <= row_product(coef_b_s1, y1_s1[ROW_BITS-1:0]);
      pole_row1_s2 <= row_product(coef_b_s1, y1_s1[2*ROW_BITS-1:ROW_BITS]);
      pole_row2_s2 <= row_product(coef_b_s1, ROW_BITS'(y1_s1[Y_W-1:2*ROW_BITS]));
    end
  end

  // STAGE 3: A * X1 IN TWO HALVES, POLE ROWS 0 AND 1
  // (x << 16) + 128 - a * x1, shifted down by 8, is (x << 8) - ((a * x1 + 127) >> 8),
  // so only the carries and the bits 8 to 14 of the low half go on.
  /* verilator lint_off UNUSEDSIGNAL */  // below the units of v8, and bits past the products
  logic [ZERO_LOW_SUM_W-1:0] zero_low_sum;
  row_t                      zero_low_row;
  row_t                      zero_high_row;
  row_t                      pole_row2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOT_W-1:0]         slot_s3;
  logic [SAMPLE_W-1:0]       sample_s3;
  logic                      prime_s3;
  logic [TAG_W-1:0]          tag_s3;
  logic [COEF_W-1:0]         coef_g_s3;
  logic [ZERO_LOW_SUM_W-9:0] zero_low_s3;  // bits 8 up of the low half
  logic [ZERO_HIGH_W-1:0]    zero_high_s3;
  logic [POLE_MID_W-1:0]     pole_mid_s3;
  logic [POLE_TOP_W-1:0]     pole_row2_s3;

  assign zero_low_row = zero_low_row_s2;
  assign zero_high_row = zero_high_row_s2;
  assign pole_row2 = pole_row2_s2;
  assign zero_low_sum = ZERO_LOW_SUM_W'(zero_low_row.sum[ZERO_LOW_W-1:0])
                      + ZERO_LOW_SUM_W'(zero_low_row.carry[ZERO_LOW_W-1:0])
                      + ZERO_LOW_SUM_W'({zero_high_row.sum[ZERO_LOW_W-X1_SPLIT-1:0], X1_SPLIT'(0)})
                      + ZERO_LOW_SUM_W'({zero_high_row.carry[ZERO_LOW_W-X1_SPLIT-1:0], X1_SPLIT'(0)})
                      + V_ROUND;

  always_ff @(posedge pass_clk[3] or negedge rst_n) begin
    if (!rst_n) begin
      slot_s3 <= '0;
      sample_s3 <= '0;
      prime_s3 <= 1'b0;
      bypass_s3 <= 1'b0;
      tag_s3 <= '0;
    end else if (valid_s2) begin
      slot_s3 <= slot_s2;
      sample_s3 <= sample_s2;
      prime_s3 <= prime_s2;
      bypass_s3 <= bypass_s2;
      tag_s3 <= tag_s2;
    end
  end

  always_ff @(posedge product_clk[3] or negedge rst_n) begin
    if (!rst_n) begin
      coef_g_s3 <= '0;
      zero_low_s3 <= '0;
      zero_high_s3 <= '0;
      pole_mid_s3 <= '0;
      pole_row2_s3 <= '0;
    end else if (product_enable[3]) begin
      coef_g_s3 <= coef_g_s2;
      zero_low_s3 <= zero_low_sum[ZERO_LOW_SUM_W-1:8];
      zero_high_s3 <= ZERO_HIGH_W'(zero_low_row.sum[ZERO_ROW_W-1:ZERO_LOW_W])
                    + ZERO_HIGH_W'(zero_low_row.carry[ZERO_ROW_W-1:ZERO_LOW_W])
                    + ZERO_HIGH_W'(zero_high_row.sum[ZERO_ROW_W-1:ZERO_LOW_W-X1_SPLIT])
                    + ZERO_HIGH_W'(zero_high_row.carry[ZERO_ROW_W-1:ZERO_LOW_W-X1_SPLIT]);
      pole_mid_s3 <= POLE_MID_W'(pole_row0_s2.sum) + POLE_MID_W'(pole_row0_s2.carry)
                   + POLE_MID_W'({pole_row1_s2.sum, ROW_BITS'(0)})
                   + POLE_MID_W'({pole_row1_s2.carry, ROW_BITS'(0)});
      pole_row2_s3 <= POLE_TOP_W'(pole_row2.sum) + POLE_TOP_W'(pole_row2.carry);
    end
  end

  // STAGE 4: V8 AND POLE
  logic [ZERO_HIGH_W-1:0]  zero_top;
  logic signed [V8_W-1:0] v8_s3;
  logic [SLOT_W-1:0]      slot_s4;
  logic [SAMPLE_W-1:0]    sample_s4;
  logic                   prime_s4;
  logic [TAG_W-1:0]       tag_s4;
  logic [COEF_W-1:0]      coef_g_s4;
  logic signed [V8_W-1:0] v8_s4;
  logic [POLE_W-1:0]      pole_s4;  // rounding included

  assign zero_top = ZERO_HIGH_W'(zero_high_s3)
                  + ZERO_HIGH_W'(zero_low_s3[ZERO_LOW_SUM_W-9:ZERO_LOW_W-8]);
  assign v8_s3 = $signed({1'b0, sample_s3, 8'h00})
               - $signed(V8_W'({zero_top, zero_low_s3[ZERO_LOW_W-9:0]}));

  always_ff @(posedge pass_clk[4] or negedge rst_n) begin
    if (!rst_n) begin
      slot_s4 <= '0;
      sample_s4 <= '0;
      prime_s4 <= 1'b0;
      bypass_s4 <= 1'b0;
      tag_s4 <= '0;
    end else if (valid_s3) begin
      slot_s4 <= slot_s3;
      sample_s4 <= sample_s3;
      prime_s4 <= prime_s3;
      bypass_s4 <= bypass_s3;
      tag_s4 <= tag_s3;
    end
  end

  always_ff @(posedge product_clk[4] or negedge rst_n) begin
    if (!rst_n) begin
      coef_g_s4 <= '0;
      v8_s4 <= '0;
      pole_s4 <= '0;
    end else if (product_enable[4]) begin
      coef_g_s4 <= coef_g_s3;
      v8_s4 <= v8_s3;
      pole_s4 <= POLE_W'(pole_mid_s3) + POLE_W'({pole_row2_s3, (2 * ROW_BITS)'(0)}) + Y_ROUND;
    end
  end

  // STAGE 5: GAIN ROWS
  // The top row takes bits 16 to 22 of v8 as unsigned, and the next stage subtracts
  // g << 7 when v8 is negative.
  logic [SLOT_W-1:0]   slot_s5;
  logic [SAMPLE_W-1:0] sample_s5;
  logic                prime_s5;
  logic [TAG_W-1:0]    tag_s5;
  logic [COEF_W-1:0]   coef_g_s5;
  logic                v8_negative_s5;
  row_t                gain_row0_s5;
  row_t                gain_row1_s5;
  row_t                gain_row2_s5;
  logic [POLE_W-1:0]   pole_s5;

  always_ff @(posedge pass_clk[5] or negedge rst_n) begin
    if (!rst_n) begin
      slot_s5 <= '0;
      sample_s5 <= '0;
      prime_s5 <= 1'b0;
      bypass_s5 <= 1'b0;
      tag_s5 <= '0;
    end else if (valid_s4) begin
      slot_s5 <= slot_s4;
      sample_s5 <= sample_s4;
      prime_s5 <= prime_s4;
      bypass_s5 <= bypass_s4;
      tag_s5 <= tag_s4;
    end
  end

  always_ff @(posedge product_clk[5] or negedge rst_n) begin
    if (!rst_n) begin
      coef_g_s5 <= '0;
      v8_negative_s5 <= 1'b0;
      gain_row0_s5 <= '0;
      gain_row1_s5 <= '0;
      gain_row2_s5 <= '0;
      pole_s5 <= '0;
    end else if (product_enable[5]) begin
      coef_g_s5 <= coef_g_s4;
      v8_negative_s5 <= v8_s4[V8_W-1];
      gain_row0_s5 <= row_product(coef_g_s4, v8_s4[ROW_BITS-1:0]);
      gain_row1_s5 <= row_product(coef_g_s4, v8_s4[2*ROW_BITS-1:ROW_BITS]);
      gain_row2_s5 <= row_product(coef_g_s4, ROW_BITS'(v8_s4[V8_W-1:2*ROW_BITS]));
      pole_s5 <= pole_s4;
    end
  end

  assign pz_read_valid = valid_s5;
  assign pz_read_slot = slot_s5;

  // STAGE 6: LOW HALF OF S, HIGH PARTS AND SIGNED TOP ROW
  // s = (g * v8 << 6) + b * y1 + 2^15, with the gain rows at bits 6, 14 and 22
  /* verilator lint_off UNUSEDSIGNAL */  // rounded away, and bits past the top row
  logic [LOW_SUM_W-1:0]         low_sum;
  row_t                         gain_row2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOT_W-1:0]            slot_s6;
  logic [SAMPLE_W-1:0]          sample_s6;
  logic                         prime_s6;
  logic                         bypass_s6;
  logic [TAG_W-1:0]             tag_s6;
  logic [LOW_SUM_W-17:0]        low_s6;  // bits 16 up of the low half, carries included
  logic [HIGH_PART_W-1:0]       high_part_s6;
  logic signed [GAIN_TOP_W-1:0] gain_top_s6;

  assign gain_row2 = gain_row2_s5;
  assign low_sum = LOW_SUM_W'({gain_row0_s5.sum[SUM_SPLIT-7:0], 6'b0})
                 + LOW_SUM_W'({gain_row0_s5.carry[SUM_SPLIT-7:0], 6'b0})
                 + LOW_SUM_W'({gain_row1_s5.sum[SUM_SPLIT-15:0], 14'b0})
                 + LOW_SUM_W'({gain_row1_s5.carry[SUM_SPLIT-15:0], 14'b0})
                 + LOW_SUM_W'(pole_s5[SUM_SPLIT-1:0]);

  // A bypassed sample leaves the filter as x << 8, the same value a prime gives
  always_ff @(posedge pass_clk[6] or negedge rst_n) begin
    if (!rst_n) begin
      slot_s6 <= '0;
      sample_s6 <= '0;
      prime_s6 <= 1'b0;
      bypass_s6 <= 1'b0;
      tag_s6 <= '0;
    end else if (valid_s5) begin
      slot_s6 <= slot_s5;
      sample_s6 <= sample_s5;
      prime_s6 <= prime_s5 || bypass_s5;
      bypass_s6 <= bypass_s5;
      tag_s6 <= tag_s5;
    end
  end

  always_ff @(posedge product_clk[6] or negedge rst_n) begin
    if (!rst_n) begin
      low_s6 <= '0;
      high_part_s6 <= '0;
      gain_top_s6 <= '0;
    end else if (product_enable[6]) begin
      low_s6 <= low_sum[LOW_SUM_W-1:16];
      high_part_s6 <= HIGH_PART_W'(gain_row0_s5.sum[ROW_W-1:SUM_SPLIT-6])
                    + HIGH_PART_W'(gain_row0_s5.carry[ROW_W-1:SUM_SPLIT-6])
                    + HIGH_PART_W'(gain_row1_s5.sum[ROW_W-1:SUM_SPLIT-14])
                    + HIGH_PART_W'(gain_row1_s5.carry[ROW_W-1:SUM_SPLIT-14])
                    + HIGH_PART_W'(pole_s5[POLE_W-1:SUM_SPLIT]);
      gain_top_s6 <= $signed(GAIN_TOP_W'(gain_row2.sum[GAIN_TOP_W-2:0]))
                   + $signed(GAIN_TOP_W'(gain_row2.carry[GAIN_TOP_W-2:0]))
                   - $signed(v8_negative_s5 ? GAIN_TOP_W'({coef_g_s5, 7'b0}) : GAIN_TOP_W'(0));
    end
  end

  // STAGE 7: HIGH HALF AND CLAMP
  logic signed [HIGH_W-1:0]   high_s6;
  logic signed [Y_WIDE_W-1:0] y_wide_s6;
  logic [Y_W-1:0]             y_s6;

  assign high_s6 = HIGH_W'(gain_top_s6)
                 + $signed(HIGH_W'(high_part_s6))
                 + $signed(HIGH_W'(low_s6[LOW_SUM_W-17:Y_LOW_W]));
  assign y_wide_s6 = {high_s6, low_s6[Y_LOW_W-1:0]};

  always_comb begin
    if (prime_s6) begin
      y_s6 = {sample_s6, {Y_FRAC{1'b0}}};
    end else if (y_wide_s6[Y_WIDE_W-1]) begin
      y_s6 = '0;
    end else if (|y_wide_s6[Y_WIDE_W-2:Y_W]) begin
      y_s6 = Y_MAX;
    end else begin
      y_s6 = y_wide_s6[Y_W-1:0];
    end
  end

  // OUTPUT
  logic [SAMPLE_W-1:0] sample_s7;
  logic                bypass_s7;

  always_ff @(posedge out_clk or negedge rst_n) begin
    if (!rst_n) begin
      pz_out_slot <= '0;
      pz_out_y <= '0;
      pz_out_tag <= '0;
      sample_s7 <= '0;
      bypass_s7 <= 1'b0;
    end else if (valid_s6) begin
      pz_out_slot <= slot_s6;
      pz_out_y <= y_s6;
      pz_out_tag <= tag_s6;
      sample_s7 <= sample_s6;
      bypass_s7 <= bypass_s6;
    end
  end

  // SLOT STATE WRITE
  // x1 and y1 are written only once the slot has also left the lane's hit
  // finder, so that a flush leaves the state of every dropped slot unchanged.
  // The next entry of the slot reads them no earlier than a cycle later. A
  // bypassed sample writes nothing.
  logic [STATE_STAGES-1:0]               valid_c;
  logic [STATE_STAGES-1:0][SLOT_W-1:0]   slot_c;
  logic [STATE_STAGES-1:0][SAMPLE_W-1:0] sample_c;
  logic [STATE_STAGES-1:0][Y_W-1:0]      y_c;
  logic [STATE_STAGES-1:0]               valid_c_next;
  logic [STATE_STAGES-1:0][SLOT_W-1:0]   slot_c_next;
  logic [STATE_STAGES-1:0][SAMPLE_W-1:0] sample_c_next;
  logic [STATE_STAGES-1:0][Y_W-1:0]      y_c_next;

  assign valid_c_next = {valid_c[STATE_STAGES-2:0], pz_out_valid && !bypass_s7};
  assign slot_c_next = {slot_c[STATE_STAGES-2:0], pz_out_slot};
  assign sample_c_next = {sample_c[STATE_STAGES-2:0], sample_s7};
  assign y_c_next = {y_c[STATE_STAGES-2:0], pz_out_y};

  for (genvar stage = 0; stage < STATE_STAGES; stage++) begin : g_commit
    logic commit_clk;

    dky_clock_gate u_commit_gate (
      .clk       (clk),
      .cg_enable (valid_c_next[stage]),
      .test_mode (test_mode),
      .gated_clk (commit_clk)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_c[stage] <= 1'b0;
      end else begin
        valid_c[stage] <= valid_c_next[stage] && !pz_flush;
      end
    end

    always_ff @(posedge commit_clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_c[stage] <= '0;
        sample_c[stage] <= '0;
        y_c[stage] <= '0;
      end else if (valid_c_next[stage]) begin
        slot_c[stage] <= slot_c_next[stage];
        sample_c[stage] <= sample_c_next[stage];
        y_c[stage] <= y_c_next[stage];
      end
    end
  end

  // Each slot's x1 and y1 are clocked only for their own write
  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_state
    logic state_write;
    logic state_clk;

    assign state_write = valid_c[STATE_STAGES-1] && slot_c[STATE_STAGES-1] == SLOT_W'(slot);

    dky_clock_gate u_state_gate (
      .clk       (clk),
      .cg_enable (state_write),
      .test_mode (test_mode),
      .gated_clk (state_clk)
    );

    logic [SAMPLE_W-1:0] slot_x1_q;
    logic [Y_W-1:0]      slot_y1_q;

    assign x1_q[slot] = slot_x1_q;
    assign y1_q[slot] = slot_y1_q;

    always_ff @(posedge state_clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_x1_q <= '0;
        slot_y1_q <= '0;
      end else if (state_write) begin
        slot_x1_q <= sample_c[STATE_STAGES-1];
        slot_y1_q <= y_c[STATE_STAGES-1];
      end
    end
  end

endmodule
