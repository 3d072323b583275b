// Pole-zero tail cancellation filter, time-shared by the eleven slots of a lane.
module dky_pz_filter
  import dky_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  logic                pz_flush,
  input  logic                pz_in_valid,
  input  logic [SLOT_W-1:0]   pz_in_slot,
  input  logic [SAMPLE_W-1:0] pz_in_sample,
  input  logic                pz_in_prime,
  input  logic [COEF_W-1:0]   pz_in_coef_a,
  input  logic [COEF_W-1:0]   pz_in_coef_b,
  input  logic [COEF_W-1:0]   pz_in_coef_g,
  output logic                pz_out_valid,
  output logic [SLOT_W-1:0]   pz_out_slot,
  output logic [Y_W-1:0]      pz_out_y
);

  // WIDTHS
  localparam int ZERO_PRODUCT_W = COEF_W + SAMPLE_W;  // a * x1
  localparam int V_W = SAMPLE_W + 17;  // signed, units 2^-16
  localparam int V8_W = V_W - 8;  // signed, units 2^-8
  localparam int V8_LOW_W = 12;
  localparam int PART_W = COEF_W + V8_LOW_W;  // each partial product of g * v8
  localparam int Y1_LOW_W = Y_W / 2;
  localparam int POLE_PART_W = COEF_W + Y1_LOW_W;  // each partial product of b * y1
  localparam int P_W = COEF_W + V8_W + 1;  // signed, units 2^-18
  localparam int R_W = COEF_W + Y_W + 1;  // unsigned, units 2^-24, rounding included
  localparam int S_W = P_W + 7;  // signed, units 2^-24
  localparam int Y_WIDE_W = S_W - 16;
  localparam logic [POLE_PART_W-1:0] Y_ROUND = POLE_PART_W'(1) << 15;
  localparam logic [7:0] V_ROUND = 8'h80;
  localparam logic [Y_W-1:0] Y_MAX = '1;
  localparam int STATE_STAGES = 4;  // output to slot state write

  // SLOT STATE
  // Entries past the last slot read as zero, so any slot index reads a known value
  localparam int SLOT_ENTRIES = 2 ** SLOT_W;

  logic [SAMPLE_W-1:0] x1_q [SLOT_ENTRIES];
  logic [Y_W-1:0]      y1_q [SLOT_ENTRIES];

  for (genvar slot = SLOTS_PER_LANE; slot < SLOT_ENTRIES; slot++) begin : g_unused
    assign x1_q[slot] = '0;
    assign y1_q[slot] = '0;
  end

  // STAGE 1: SLOT READ
  logic                valid_s1;
  logic [SLOT_W-1:0]   slot_s1;
  logic [SAMPLE_W-1:0] sample_s1;
  logic                prime_s1;
  logic [COEF_W-1:0]   coef_a_s1;
  logic [COEF_W-1:0]   coef_b_s1;
  logic [COEF_W-1:0]   coef_g_s1;
  logic [SAMPLE_W-1:0] x1_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= pz_in_valid && !pz_flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s1 <= '0;
      sample_s1 <= '0;
      prime_s1 <= 1'b0;
      coef_a_s1 <= '0;
      coef_b_s1 <= '0;
      coef_g_s1 <= '0;
      x1_s1 <= '0;
    end else if (pz_in_valid) begin
      slot_s1 <= pz_in_slot;
      sample_s1 <= pz_in_sample;
      prime_s1 <= pz_in_prime;
      coef_a_s1 <= pz_in_coef_a;
      coef_b_s1 <= pz_in_coef_b;
      coef_g_s1 <= pz_in_coef_g;
      x1_s1 <= x1_q[pz_in_slot];
    end
  end

  // STAGE 2: ZERO AND Y1 READ
  // The rounding constant sits in the zero low bits of x << 16, so the
  // subtraction is one more row of the a * x1 multiply.
  /* verilator lint_off UNUSEDSIGNAL */  // rounded away
  logic signed [V_W-1:0]  v_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   valid_s2;
  logic [SLOT_W-1:0]      slot_s2;
  logic [SAMPLE_W-1:0]    sample_s2;
  logic                   prime_s2;
  logic [COEF_W-1:0]      coef_b_s2;
  logic [COEF_W-1:0]      coef_g_s2;
  logic signed [V8_W-1:0] v8_s2;
  logic [Y_W-1:0]         y1_s2;

  assign v_s1 = $signed({1'b0, sample_s1, 8'h00, V_ROUND})
              - $signed({1'b0, ZERO_PRODUCT_W'(coef_a_s1 * x1_s1)});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !pz_flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s2 <= '0;
      sample_s2 <= '0;
      prime_s2 <= 1'b0;
      coef_b_s2 <= '0;
      coef_g_s2 <= '0;
      v8_s2 <= '0;
      y1_s2 <= '0;
    end else if (valid_s1) begin
      slot_s2 <= slot_s1;
      sample_s2 <= sample_s1;
      prime_s2 <= prime_s1;
      coef_b_s2 <= coef_b_s1;
      coef_g_s2 <= coef_g_s1;
      v8_s2 <= v_s1[V_W-1:8];
      y1_s2 <= y1_q[slot_s1];
    end
  end

  // STAGE 3: PARTIAL PRODUCTS
  // g * v8 is 16 x 23 bits, so it is split at bit 12 of v8 into two 16x12
  // products, and b * y1 is split at bit 11 of y1 in the same way. The next
  // stage adds each pair.
  logic                     valid_s3;
  logic [SLOT_W-1:0]        slot_s3;
  logic [SAMPLE_W-1:0]      sample_s3;
  logic                     prime_s3;
  logic [PART_W-1:0]        gain_low_s3;
  logic signed [PART_W-1:0] gain_high_s3;
  logic [POLE_PART_W-1:0]   pole_low_s3;  // rounding included
  logic [POLE_PART_W-1:0]   pole_high_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2 && !pz_flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s3 <= '0;
      sample_s3 <= '0;
      prime_s3 <= 1'b0;
      gain_low_s3 <= '0;
      gain_high_s3 <= '0;
      pole_low_s3 <= '0;
      pole_high_s3 <= '0;
    end else if (valid_s2) begin
      slot_s3 <= slot_s2;
      sample_s3 <= sample_s2;
      prime_s3 <= prime_s2;
      gain_low_s3 <= coef_g_s2 * v8_s2[V8_LOW_W-1:0];
      gain_high_s3 <= $signed({1'b0, coef_g_s2}) * $signed(v8_s2[V8_W-1:V8_LOW_W]);
      pole_low_s3 <= coef_b_s2 * y1_s2[Y1_LOW_W-1:0] + Y_ROUND;
      pole_high_s3 <= coef_b_s2 * y1_s2[Y_W-1:Y1_LOW_W];
    end
  end

  // STAGE 4: GAIN AND POLE SUMS
  logic signed [P_W-1:0] gain_s3;
  logic [R_W-1:0]        pole_s3;
  logic                  valid_s4;
  logic [SLOT_W-1:0]     slot_s4;
  logic [SAMPLE_W-1:0]   sample_s4;
  logic                  prime_s4;
  logic signed [P_W-1:0] gain_s4;
  logic [R_W-1:0]        pole_s4;

  assign gain_s3 = $signed({gain_high_s3, {V8_LOW_W{1'b0}}})
                 + $signed({{(P_W - PART_W) {1'b0}}, gain_low_s3});
  assign pole_s3 = R_W'({pole_high_s3, {Y1_LOW_W{1'b0}}}) + R_W'(pole_low_s3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 && !pz_flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s4 <= '0;
      sample_s4 <= '0;
      prime_s4 <= 1'b0;
      gain_s4 <= '0;
      pole_s4 <= '0;
    end else if (valid_s3) begin
      slot_s4 <= slot_s3;
      sample_s4 <= sample_s3;
      prime_s4 <= prime_s3;
      gain_s4 <= gain_s3;
      pole_s4 <= pole_s3;
    end
  end

  // STAGE 5: SUM AND CLAMP
  /* verilator lint_off UNUSEDSIGNAL */  // rounded away
  logic signed [S_W-1:0]      sum_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [Y_WIDE_W-1:0] y_wide_s4;
  logic [Y_W-1:0]             y_s4;

  assign sum_s4 = $signed({gain_s4[P_W-1], gain_s4, 6'b0})
                + $signed({{(S_W - R_W) {1'b0}}, pole_s4});
  assign y_wide_s4 = sum_s4[S_W-1:16];

  always_comb begin
    if (prime_s4) begin
      y_s4 = {sample_s4, {Y_FRAC{1'b0}}};
    end else if (y_wide_s4[Y_WIDE_W-1]) begin
      y_s4 = '0;
    end else if (|y_wide_s4[Y_WIDE_W-2:Y_W]) begin
      y_s4 = Y_MAX;
    end else begin
      y_s4 = y_wide_s4[Y_W-1:0];
    end
  end

  // OUTPUT
  logic [SAMPLE_W-1:0] sample_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pz_out_valid <= 1'b0;
    end else begin
      pz_out_valid <= valid_s4 && !pz_flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pz_out_slot <= '0;
      pz_out_y <= '0;
      sample_s5 <= '0;
    end else if (valid_s4) begin
      pz_out_slot <= slot_s4;
      pz_out_y <= y_s4;
      sample_s5 <= sample_s4;
    end
  end

  // SLOT STATE WRITE
  // x1 and y1 are written only once the slot has also left the lane's hit
  // finder, so that a flush leaves the state of every dropped slot unchanged.
  // The next entry of the slot reads them no earlier than a cycle later.
  logic [STATE_STAGES-1:0]               valid_c;
  logic [STATE_STAGES-1:0][SLOT_W-1:0]   slot_c;
  logic [STATE_STAGES-1:0][SAMPLE_W-1:0] sample_c;
  logic [STATE_STAGES-1:0][Y_W-1:0]      y_c;
  logic [STATE_STAGES-1:0]               valid_c_next;
  logic [STATE_STAGES-1:0][SLOT_W-1:0]   slot_c_next;
  logic [STATE_STAGES-1:0][SAMPLE_W-1:0] sample_c_next;
  logic [STATE_STAGES-1:0][Y_W-1:0]      y_c_next;

  assign valid_c_next = {valid_c[STATE_STAGES-2:0], pz_out_valid};
  assign slot_c_next = {slot_c[STATE_STAGES-2:0], pz_out_slot};
  assign sample_c_next = {sample_c[STATE_STAGES-2:0], sample_s5};
  assign y_c_next = {y_c[STATE_STAGES-2:0], pz_out_y};

  for (genvar stage = 0; stage < STATE_STAGES; stage++) begin : g_commit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_c[stage] <= 1'b0;
      end else begin
        valid_c[stage] <= valid_c_next[stage] && !pz_flush;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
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

  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_state
    logic state_write;

    assign state_write = valid_c[STATE_STAGES-1] && slot_c[STATE_STAGES-1] == SLOT_W'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        x1_q[slot] <= '0;
        y1_q[slot] <= '0;
      end else if (state_write) begin
        x1_q[slot] <= sample_c[STATE_STAGES-1];
        y1_q[slot] <= y_c[STATE_STAGES-1];
      end
    end
  end

endmodule
