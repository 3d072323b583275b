// Optimal-filter energy and time of every shipped channel, with the record buffer.
module dky_optimal_filter
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     test_mode,
  input  logic                     lf_of_active,       // an event with OF is in the framer
  input  logic                     lf_of_frame_start,  // a frame with OF starts, the buffer empties
  input  of_item_t [1:0]           lf_of_item,
  output logic [OF_RECORD_W-1:0]   of_lf_record,       // the next record in channel order
  output logic                     of_lf_record_valid,
  input  logic                     lf_of_record_pop,
  input  of_coef_table_t           cfg_of_coef,
  /* verilator lint_off UNUSEDSIGNAL */  // the indices of channels the build does not have
  input  of_set_table_t            cfg_of_set,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [OF_TIME_MIN_W-1:0] cfg_of_time_min
);

  localparam int SLOTS = 2;  // items, and records, a cycle
  localparam int PAIR_W = SAMPLE_W + OF_COEF_W + 2;  // two products, signed
  localparam int RAW_ENERGY_W = OF_SUM_W - OF_ENERGY_SHIFT;
  localparam int MAGNITUDE_W = OF_SUM_W - 1;  // eight products never reach 2^32 in magnitude
  localparam int DIVIDEND_W = MAGNITUDE_W + OF_TIME_SCALE_W + 2;  // 512 * |S_F| + S_A
  localparam int QUOTIENT_W = OF_TIME_W;  // bit 11 set: q >= 2048, clamped
  localparam int STEPS = QUOTIENT_W;
  localparam int LOW_W = QUOTIENT_W - 1;  // dividend bits shifted in after the first step
  localparam int HIGH_W = DIVIDEND_W - LOW_W;
  localparam int DIVISOR_W = MAGNITUDE_W + 1;  // 2 * S_A
  localparam int TRIAL_W = DIVISOR_W + 1;
  localparam int ADD_W = TRIAL_W;  // widest add on a stage's critical path
  localparam int ADD_LOW_W = ADD_W / 2;
  localparam int COUNT_W = $clog2(NUM_CHANNELS + 1);
  localparam int GROUP = 16;  // buffer entries behind one clock gate
  localparam int GROUPS = (NUM_CHANNELS + GROUP - 1) / GROUP;

  localparam logic [OF_SUM_W-1:0] ENERGY_ROUND = OF_SUM_W'(1) << (OF_ENERGY_SHIFT - 1);
  localparam logic signed [OF_ENERGY_W-1:0] ENERGY_MAX = {1'b0, {(OF_ENERGY_W - 1) {1'b1}}};
  localparam logic signed [OF_ENERGY_W-1:0] ENERGY_MIN = {1'b1, {(OF_ENERGY_W - 1) {1'b0}}};
  localparam logic [OF_TIME_W-1:0] TAU_MAX = {1'b0, {(OF_TIME_W - 1) {1'b1}}};
  localparam logic [OF_TIME_W-1:0] TAU_MIN = {1'b1, {(OF_TIME_W - 1) {1'b0}}};

  typedef struct packed {
    logic [CHAN_W-2:0]   channel;
    logic [WINDOW_W-1:0] index;
    logic                last;
    logic                saturated;
    logic [SAMPLE_W-1:0] sample;
  } item_t;

  typedef struct packed {
    logic                 first;
    logic                 last;
    logic                 saturated;
    logic [SAMPLE_W-1:0]  sample_a;  // a copy for each product, to halve the load
    logic [SAMPLE_W-1:0]  sample_b;
    logic [OF_COEF_W-1:0] coef_a;
    logic [OF_COEF_W-1:0] coef_b;
  } tap_t;

  typedef struct packed {
    logic [PAIR_W-1:0] sum;
    logic [PAIR_W-1:0] carry;
  } carry_save_t;

  typedef struct packed {
    logic        first;
    logic        last;
    logic        saturated;
    carry_save_t product_a;
    carry_save_t product_b;
  } product_t;

  typedef struct packed {
    logic              first;
    logic              last;
    logic              saturated;
    logic [PAIR_W-1:0] sum_a;
    logic [PAIR_W-1:0] sum_b;
  } segment_t;

  typedef struct packed {
    logic                saturated;
    logic [OF_SUM_W-1:0] sum_a;
    logic [OF_SUM_W-1:0] sum_b;
  } sum_t;

  typedef struct packed {
    logic                    saturated;
    logic                    negative;
    logic [RAW_ENERGY_W-1:0] energy;
    logic [MAGNITUDE_W-1:0]  sum_a;
    logic [MAGNITUDE_W-1:0]  magnitude_b;
  } raw_t;

  // Fields that pass the divider unchanged
  typedef struct packed {
    logic                   saturated;
    logic                   negative;
    logic [OF_ENERGY_W-1:0] energy;
  } record_field_t;

  typedef struct packed {
    logic [HIGH_W-1:0]      high;
    logic [LOW_W-1:0]       low;
    logic [MAGNITUDE_W-1:0] sum_a;  // half the divisor
  } dividend_t;

  typedef struct packed {
    logic [DIVISOR_W-1:0]   remainder;
    logic [LOW_W-1:0]       low;
    logic [MAGNITUDE_W-1:0] sum_a;
    logic [QUOTIENT_W-1:0]  quotient;
  } step_t;

  // SPLIT ADDER
  // The long adds of the pipeline form their upper half for both carries and pick one by
  // the carry of the lower half, because a ripple chain over the whole width left no room
  // in the period. The top bit is the carry out.
  function automatic logic [ADD_W:0] split_add(input logic [ADD_W-1:0] augend,
                                               input logic [ADD_W-1:0] addend,
                                               input logic             carry_in);
    logic [ADD_LOW_W:0]           low;
    logic [ADD_W-ADD_LOW_W:0]     high_without;
    logic [ADD_W-ADD_LOW_W:0]     high_with;
    low = {1'b0, augend[ADD_LOW_W-1:0]} + {1'b0, addend[ADD_LOW_W-1:0]}
        + (ADD_LOW_W + 1)'(carry_in);
    high_without = {1'b0, augend[ADD_W-1:ADD_LOW_W]} + {1'b0, addend[ADD_W-1:ADD_LOW_W]};
    high_with = {1'b0, augend[ADD_W-1:ADD_LOW_W]} + {1'b0, addend[ADD_W-1:ADD_LOW_W]}
              + (ADD_W - ADD_LOW_W + 1)'(1);
    return {low[ADD_LOW_W] ? high_with : high_without, low[ADD_LOW_W-1:0]};
  endfunction

  // UNIT CLOCK
  logic                                   unit_clock_enable;
  logic                                   unit_clk;
  logic [SLOTS-1:0]                       item_valid_q;
  logic [SLOTS-1:0]                       tap_valid_q;
  logic [SLOTS-1:0]                       product_valid_q;
  logic [SLOTS-1:0]                       segment_valid_q;
  logic [SLOTS-1:0]                       sum_valid_q;
  logic [SLOTS-1:0]                       raw_valid_q;
  logic [SLOTS-1:0]                       dividend_valid_q;
  logic [STEPS-1:0][SLOTS-1:0]            step_valid_q;
  logic                                   pipe_busy;

  always_comb begin
    pipe_busy = |{item_valid_q, tap_valid_q, product_valid_q, segment_valid_q, sum_valid_q, raw_valid_q,
                  dividend_valid_q, step_valid_q};
  end

  assign unit_clock_enable = lf_of_active || lf_of_frame_start || lf_of_record_pop
                          || lf_of_item[0].valid || lf_of_item[1].valid || pipe_busy;

  dky_clock_gate u_unit_gate (
    .clk       (clk),
    .cg_enable (unit_clock_enable),
    .test_mode (test_mode),
    .gated_clk (unit_clk)
  );

  // ITEMS
  // The items arrive late in their cycle, so they go straight into flops and both lookups
  // follow in the next cycle
  item_t [SLOTS-1:0] item_q;

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        item_valid_q[slot] <= lf_of_item[slot].valid;
      end
    end
  end

  always_ff @(posedge unit_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (lf_of_item[slot].valid) begin
        item_q[slot] <= '{
          channel: lf_of_item[slot].channel,
          index: lf_of_item[slot].index,
          last: lf_of_item[slot].last,
          saturated: lf_of_item[slot].saturated,
          sample: lf_of_item[slot].sample
        };
      end
    end
  end

  // COEFFICIENT LOOKUP
  // The index picks the tap of every set while the channel's set is found, and the set
  // picks last
  logic [SLOTS-1:0][OF_SET_W-1:0]               item_set;
  logic [SLOTS-1:0][OF_SETS-1:0][OF_COEF_W-1:0] set_coef_a;  // the item's tap in each set
  logic [SLOTS-1:0][OF_SETS-1:0][OF_COEF_W-1:0] set_coef_b;
  tap_t [SLOTS-1:0]                             tap_q;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      item_set[slot] = '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (item_q[slot].channel == (CHAN_W - 1)'(channel)) begin
          item_set[slot] = cfg_of_set[channel];
        end
      end
      for (int set = 0; set < OF_SETS; set++) begin
        set_coef_a[slot][set] = cfg_of_coef[set].a[item_q[slot].index];
        set_coef_b[slot][set] = cfg_of_coef[set].b[item_q[slot].index];
      end
    end
  end

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_q <= '0;
    end else begin
      tap_valid_q <= item_valid_q;
    end
  end

  always_ff @(posedge unit_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (item_valid_q[slot]) begin
        tap_q[slot] <= '{
          first: item_q[slot].index == '0,
          last: item_q[slot].last,
          saturated: item_q[slot].saturated,
          sample_a: item_q[slot].sample,
          sample_b: item_q[slot].sample,
          coef_a: set_coef_a[slot][item_set[slot]],
          coef_b: set_coef_b[slot][item_set[slot]]
        };
      end
    end
  end

  // PRODUCTS
  // A product is kept as a sum and a carry vector, whose total modulo 2^PAIR_W is the
  // product, and the segment stage adds them. The synthesized multiplier's own final
  // adder did not fit the period after the row tree.
  //
  // A row holds the low coefficient bits and the inverted sign bit, and one constant row
  // stands for the sign extension of every row, so a row is OF_COEF_W bits wide. The rows
  // meet in a balanced tree of 3:2 compressors to keep the stage shallow.
  localparam int ROWS = SAMPLE_W + 1;
  localparam logic [PAIR_W-1:0] SIGN_ROW = -(PAIR_W'((1 << SAMPLE_W) - 1) << (OF_COEF_W - 1));

  function automatic carry_save_t compress(input logic [PAIR_W-1:0] first_term,
                                           input logic [PAIR_W-1:0] second_term,
                                           input logic [PAIR_W-1:0] third_term);
    compress.sum = first_term ^ second_term ^ third_term;
    compress.carry = ((first_term & second_term) | (first_term & third_term)
                   | (second_term & third_term)) << 1;
  endfunction

  function automatic carry_save_t carry_save_product(input logic [SAMPLE_W-1:0] sample,
                                                     input logic [OF_COEF_W-1:0] coef);
    logic [ROWS-1:0][PAIR_W-1:0] rows;
    logic [ROWS-1:0][PAIR_W-1:0] next;
    carry_save_t                 compressed;
    int                          count;
    int                          grouped;

    // Rows
    for (int row = 0; row < SAMPLE_W; row++) begin
      rows[row] = PAIR_W'({~(sample[row] & coef[OF_COEF_W-1]),
                           sample[row] ? coef[OF_COEF_W-2:0] : (OF_COEF_W - 1)'(0)}) << row;
    end
    rows[SAMPLE_W] = SIGN_ROW;

    // Tree, whole groups of three rows a level
    count = ROWS;
    for (int level = 0; level < ROWS; level++) begin
      if (count > 2) begin
        grouped = count / 3 * 3;
        next = '0;
        for (int group = 0; group < ROWS / 3; group++) begin
          if (3 * group < grouped) begin
            compressed = compress(rows[3*group], rows[3*group+1], rows[3*group+2]);
            next[2*group] = compressed.sum;
            next[2*group+1] = compressed.carry;
          end
        end
        for (int row = 0; row < ROWS; row++) begin
          if (row >= grouped && row < count) begin
            next[row-grouped/3] = rows[row];
          end
        end
        rows = next;
        count = count - count / 3;
      end
    end
    return '{sum: rows[0], carry: rows[1]};
  endfunction

  product_t [SLOTS-1:0] product_q;
  logic                 pair_q;  // both products are of one channel, decided from the taps

  // Pair decision taken from the taps
  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q <= '0;
      pair_q <= 1'b0;
    end else begin
      product_valid_q <= tap_valid_q;
      pair_q <= tap_valid_q[0] && tap_valid_q[1] && !tap_q[0].last;
    end
  end

  always_ff @(posedge unit_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (tap_valid_q[slot]) begin
        product_q[slot].first <= tap_q[slot].first;
        product_q[slot].last <= tap_q[slot].last;
        product_q[slot].saturated <= tap_q[slot].saturated;
        product_q[slot].product_a <= carry_save_product(tap_q[slot].sample_a, tap_q[slot].coef_a);
        product_q[slot].product_b <= carry_save_product(tap_q[slot].sample_b, tap_q[slot].coef_b);
      end
    end
  end

  // SEGMENTS
  // Item 1 joins item 0 when both are of one channel. Otherwise it starts the next
  // channel, so segment 1 is always a first item and never adds to the accumulator.
  logic                         pair;
  logic [SLOTS-1:0][PAIR_W-1:0] alone_a;  // each slot's products alone
  logic [SLOTS-1:0][PAIR_W-1:0] alone_b;
  segment_t                     segment_alone;
  logic [SLOTS-1:0]             segment_valid;
  segment_t [SLOTS-1:0]         segment_next;
  segment_t [SLOTS-1:0]         segment_q;

  // Both products of a pair in one carry-propagate add
  function automatic logic [PAIR_W-1:0] pair_total(input carry_save_t first_product,
                                                   input carry_save_t second_product);
    carry_save_t partial;
    carry_save_t total;
    partial = compress(first_product.sum, first_product.carry, second_product.sum);
    total = compress(partial.sum, partial.carry, second_product.carry);
    return PAIR_W'(split_add(ADD_W'(total.sum), ADD_W'(total.carry), 1'b0));
  endfunction

  // The pair decision picks one of two finished totals, which keeps its load on every bit
  // off the adds' paths
  assign pair = pair_q;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      alone_a[slot] = product_q[slot].product_a.sum + product_q[slot].product_a.carry;
      alone_b[slot] = product_q[slot].product_b.sum + product_q[slot].product_b.carry;
    end
  end

  always_comb begin
    segment_alone = '{
      first: product_q[1].first,
      last: product_q[1].last,
      saturated: product_q[1].saturated,
      sum_a: alone_a[1],
      sum_b: alone_b[1]
    };
    segment_valid = '0;
    segment_next = '0;
    if (product_valid_q[0]) begin
      segment_valid[0] = 1'b1;
      segment_valid[1] = product_valid_q[1] && !pair;
      segment_next[0] = '{
        first: product_q[0].first,
        last: pair ? product_q[1].last : product_q[0].last,
        saturated: product_q[0].saturated,
        sum_a: pair ? pair_total(product_q[0].product_a, product_q[1].product_a) : alone_a[0],
        sum_b: pair ? pair_total(product_q[0].product_b, product_q[1].product_b) : alone_b[0]
      };
      segment_next[1] = segment_alone;
    end else begin
      segment_valid[0] = product_valid_q[1];
      segment_next[0] = segment_alone;
    end
  end

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_valid_q <= '0;
    end else begin
      segment_valid_q <= segment_valid;
    end
  end

  always_ff @(posedge unit_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (segment_valid[slot]) begin
        segment_q[slot] <= segment_next[slot];
      end
    end
  end

  // CHANNEL SUMS
  // Record 0 closes the channel in the accumulator, record 1 a channel of one item
  logic [OF_SUM_W-1:0] accumulator_a_q;
  logic [OF_SUM_W-1:0] accumulator_b_q;
  logic [OF_SUM_W-1:0] head_a;
  logic [OF_SUM_W-1:0] head_b;
  logic [OF_SUM_W-1:0] tail_a;
  logic [OF_SUM_W-1:0] tail_b;
  logic [SLOTS-1:0]    sum_valid;
  sum_t [SLOTS-1:0]    sum_q;

  assign tail_a = OF_SUM_W'($signed(segment_q[1].sum_a));
  assign tail_b = OF_SUM_W'($signed(segment_q[1].sum_b));

  always_comb begin
    head_a = OF_SUM_W'($signed(segment_q[0].sum_a));
    head_b = OF_SUM_W'($signed(segment_q[0].sum_b));
    if (!segment_q[0].first) begin
      head_a = OF_SUM_W'(split_add(ADD_W'(accumulator_a_q), ADD_W'(head_a), 1'b0));
      head_b = OF_SUM_W'(split_add(ADD_W'(accumulator_b_q), ADD_W'(head_b), 1'b0));
    end
  end

  always_ff @(posedge unit_clk) begin
    if (segment_valid_q[1] && !segment_q[1].last) begin
      accumulator_a_q <= tail_a;
      accumulator_b_q <= tail_b;
    end else if (segment_valid_q[0] && !segment_q[0].last) begin
      accumulator_a_q <= head_a;
      accumulator_b_q <= head_b;
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      sum_valid[slot] = segment_valid_q[slot] && segment_q[slot].last;
    end
  end

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= '0;
    end else begin
      sum_valid_q <= sum_valid;
    end
  end

  always_ff @(posedge unit_clk) begin
    if (sum_valid[0]) begin
      sum_q[0] <= '{saturated: segment_q[0].saturated, sum_a: head_a, sum_b: head_b};
    end
    if (sum_valid[1]) begin
      sum_q[1] <= '{saturated: segment_q[1].saturated, sum_a: tail_a, sum_b: tail_b};
    end
  end

  // ENERGY AND TIME MAGNITUDE
  raw_t [SLOTS-1:0] raw_q;

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_valid_q <= '0;
    end else begin
      raw_valid_q <= sum_valid_q;
    end
  end

  // The low sum bits of a divided record are those of a positive S_A
  always_ff @(posedge unit_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (sum_valid_q[slot]) begin
        raw_q[slot].saturated <= sum_q[slot].saturated;
        raw_q[slot].negative <= sum_q[slot].sum_b[OF_SUM_W-1];
        raw_q[slot].energy <= RAW_ENERGY_W'((sum_q[slot].sum_a + ENERGY_ROUND) >> OF_ENERGY_SHIFT);
        raw_q[slot].sum_a <= sum_q[slot].sum_a[MAGNITUDE_W-1:0];
        raw_q[slot].magnitude_b <= MAGNITUDE_W'(sum_q[slot].sum_b[OF_SUM_W-1]
                                                ? -sum_q[slot].sum_b
                                                : sum_q[slot].sum_b);
      end
    end
  end

  // ENERGY CLAMP AND DIVIDEND
  logic [SLOTS-1:0][OF_ENERGY_W-1:0] energy;
  logic [SLOTS-1:0]                  time_valid;
  logic [SLOTS-1:0]                  dividend_divide_q;
  record_field_t [SLOTS-1:0]         dividend_field_q;
  dividend_t [SLOTS-1:0]             dividend_q;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [RAW_ENERGY_W-1:0] raw;
      raw = raw_q[slot].energy;
      if ($signed(raw) > $signed(RAW_ENERGY_W'(ENERGY_MAX))) begin
        energy[slot] = ENERGY_MAX;
      end else if ($signed(raw) < $signed(RAW_ENERGY_W'(ENERGY_MIN))) begin
        energy[slot] = ENERGY_MIN;
      end else begin
        energy[slot] = raw[OF_ENERGY_W-1:0];
      end
      time_valid[slot] = !raw_q[slot].saturated && !energy[slot][OF_ENERGY_W-1]
                      && energy[slot] != '0
                      && energy[slot][OF_ENERGY_W-2:0] >= cfg_of_time_min;
    end
  end

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      dividend_valid_q <= '0;
      dividend_divide_q <= '0;
    end else begin
      dividend_valid_q <= raw_valid_q;
      dividend_divide_q <= raw_valid_q & time_valid;
    end
  end

  always_ff @(posedge unit_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (raw_valid_q[slot]) begin
        dividend_field_q[slot] <= '{
          saturated: raw_q[slot].saturated,
          negative: raw_q[slot].negative,
          energy: energy[slot]
        };
      end
      if (raw_valid_q[slot] && time_valid[slot]) begin
        {dividend_q[slot].high, dividend_q[slot].low} <=
            (DIVIDEND_W'(raw_q[slot].magnitude_b) << (OF_TIME_SCALE_W + 1))
            + DIVIDEND_W'(raw_q[slot].sum_a);
        dividend_q[slot].sum_a <= raw_q[slot].sum_a;
      end
    end
  end

  // RESTORING DIVIDER
  // Step s finds quotient bit 11 - s of (512 * |S_F| + S_A) / (2 * S_A), one
  // subtract a step. Bit 11 alone decides the clamp, so the later bits may be
  // wrong once it is set.
  logic [STEPS-1:0][SLOTS-1:0] step_divide_q;
  record_field_t [STEPS-1:0][SLOTS-1:0] step_field_q;
  step_t [STEPS-1:0][SLOTS-1:0] step_q;
  step_t [STEPS-1:0][SLOTS-1:0] step_next;
  logic [STEPS-1:0][SLOTS-1:0] step_in_valid;
  logic [STEPS-1:0][SLOTS-1:0] step_in_divide;
  record_field_t [STEPS-1:0][SLOTS-1:0] step_in_field;

  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [TRIAL_W-1:0]   trial;
        logic [TRIAL_W-1:0]   divisor;
        logic [ADD_W:0]       difference;
        step_t                previous;
        if (step == 0) begin
          step_in_valid[step][slot] = dividend_valid_q[slot];
          step_in_divide[step][slot] = dividend_divide_q[slot];
          step_in_field[step][slot] = dividend_field_q[slot];
          previous = '{
            remainder: '0,
            low: dividend_q[slot].low,
            sum_a: dividend_q[slot].sum_a,
            quotient: '0
          };
          trial = TRIAL_W'(dividend_q[slot].high);
        end else begin
          step_in_valid[step][slot] = step_valid_q[step-1][slot];
          step_in_divide[step][slot] = step_divide_q[step-1][slot];
          step_in_field[step][slot] = step_field_q[step-1][slot];
          previous = step_q[step-1][slot];
          trial = {previous.remainder, previous.low[LOW_W-step]};
        end
        divisor = {1'b0, previous.sum_a, 1'b0};
        difference = split_add(trial, ~divisor, 1'b1);
        step_next[step][slot] = previous;
        if (difference[ADD_W]) begin
          step_next[step][slot].remainder = difference[DIVISOR_W-1:0];
          step_next[step][slot].quotient[QUOTIENT_W-1-step] = 1'b1;
        end else begin
          step_next[step][slot].remainder = trial[DIVISOR_W-1:0];
          step_next[step][slot].quotient[QUOTIENT_W-1-step] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= '0;
      step_divide_q <= '0;
    end else begin
      step_valid_q <= step_in_valid;
      step_divide_q <= step_in_divide;
    end
  end

  always_ff @(posedge unit_clk) begin
    for (int step = 0; step < STEPS; step++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (step_in_valid[step][slot]) begin
          step_field_q[step][slot] <= step_in_field[step][slot];
        end
        if (step_in_divide[step][slot]) begin
          step_q[step][slot] <= step_next[step][slot];
        end
      end
    end
  end

  // RECORDS
  logic [SLOTS-1:0]                  record_valid;
  logic [SLOTS-1:0][OF_RECORD_W-1:0] record_word;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      record_field_t         field;
      logic [QUOTIENT_W-1:0] quotient;
      logic [OF_TIME_W-1:0]  tau;
      field = step_field_q[STEPS-1][slot];
      quotient = step_q[STEPS-1][slot].quotient;
      if (!step_divide_q[STEPS-1][slot]) begin
        tau = '0;
      end else if (quotient[QUOTIENT_W-1]) begin
        tau = field.negative ? TAU_MIN : TAU_MAX;
      end else begin
        tau = field.negative ? -quotient : quotient;
      end
      record_valid[slot] = step_valid_q[STEPS-1][slot];
      record_word[slot] = {field.energy, tau, !step_divide_q[STEPS-1][slot], field.saturated};
    end
  end

  // RECORD BUFFER
  // Record 1 goes to the entry after record 0 when both are written
  logic [COUNT_W-1:0]                     write_count_q;
  logic [COUNT_W-1:0]                     read_count_q;
  logic [NUM_CHANNELS-1:0][SLOTS-1:0]     entry_take;
  logic [GROUPS-1:0]                      group_clock_enable;
  logic [GROUPS-1:0]                      group_clk;
  logic [NUM_CHANNELS-1:0][OF_RECORD_W-1:0] entry_word;

  always_comb begin
    for (int entry = 0; entry < NUM_CHANNELS; entry++) begin
      entry_take[entry][0] = record_valid[0] && write_count_q == COUNT_W'(entry);
      entry_take[entry][1] = record_valid[1]
                          && (record_valid[0] ? write_count_q == COUNT_W'(entry - 1)
                                              : write_count_q == COUNT_W'(entry));
    end
    group_clock_enable = '0;
    for (int entry = 0; entry < NUM_CHANNELS; entry++) begin
      group_clock_enable[entry / GROUP] = group_clock_enable[entry / GROUP]
                                       || (|entry_take[entry]);
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group_gate
    dky_clock_gate u_group_gate (
      .clk       (clk),
      .cg_enable (group_clock_enable[group]),
      .test_mode (test_mode),
      .gated_clk (group_clk[group])
    );

    for (genvar entry = GROUP * group; entry < GROUP * group + GROUP && entry < NUM_CHANNELS;
         entry++) begin : g_entry
      logic [OF_RECORD_W-1:0] entry_q;

      always_ff @(posedge group_clk[group]) begin
        if (entry_take[entry][0]) begin
          entry_q <= record_word[0];
        end else if (entry_take[entry][1]) begin
          entry_q <= record_word[1];
        end
      end

      assign entry_word[entry] = entry_q;
    end
  end

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count_q <= '0;
      read_count_q <= '0;
    end else if (lf_of_frame_start) begin
      write_count_q <= '0;
      read_count_q <= '0;
    end else begin
      if (|record_valid) begin
        write_count_q <= write_count_q + COUNT_W'(record_valid[0]) + COUNT_W'(record_valid[1]);
      end
      if (lf_of_record_pop && of_lf_record_valid) begin
        read_count_q <= read_count_q + 1'b1;
      end
    end
  end

  // READ PORT
  always_comb begin
    of_lf_record = '0;
    for (int entry = 0; entry < NUM_CHANNELS; entry++) begin
      if (read_count_q == COUNT_W'(entry)) begin
        of_lf_record = entry_word[entry];
      end
    end
  end

  assign of_lf_record_valid = read_count_q != write_count_q;

endmodule
