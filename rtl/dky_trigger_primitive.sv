// Trigger-tower sums, floating codes and the frame of every TP-active crossing.
module dky_trigger_primitive
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               test_mode,
  input  logic [PHASE_W-1:0] pl_tp_phase,
  input  logic               pl_tp_capture,
  input  logic               pl_tp_start,
  input  logic               pl_tp_realign,
  /* verilator lint_off UNUSEDSIGNAL */  // only the BCID and the TP-active bit are used
  input  xing_info_t         tt_tp_xing,
  /* verilator lint_on UNUSEDSIGNAL */
  input  tp_cfg_t            cfg_tp_cfg,
  /* verilator lint_off UNUSEDSIGNAL */  // the slot index is checked, timing comes from the phase
  input  lane_tp_t           lane_tp_contrib[NUM_LANES],
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [LINK_W-1:0]  tp_data,
  output logic               tp_valid,
  output logic               tp_first
);

  localparam int NUM_TOWERS = num_towers(NUM_CHANNELS);
  localparam int TP_WORDS = tp_words(NUM_CHANNELS);
  localparam int FRAME_W = TP_WORDS * LINK_W;
  localparam int HEADER_CRC_W = LINK_W - TP_CRC_W;  // header bits [31:8] lead the CRC message
  localparam int MESSAGE_W = HEADER_CRC_W + FRAME_W;
  localparam int BUFFERS = 2;
  localparam int TABLE_SLOTS = 1 << SLOT_W;
  localparam int PAIR_W = TP_VALUE_W + 1;
  localparam int EXP_W = TP_CODE_W - TP_MANTISSA_W;
  localparam int LANE_OFFSET_W = 2;
  localparam int DELAY = TP_LANE_LATENCY - 1;  // start cycle to the cycle before slot 0 arrives
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(SLOTS_PER_LANE - 1);
  localparam logic [SLOT_W-1:0] KEPT_ALL = SLOT_W'(SLOTS_PER_LANE);
  localparam logic [SLOT_W-1:0] KEPT_PAST_STROBE = SLOT_W'(2);  // slots p and p + 1 of n - 1
  localparam logic [PHASE_W-1:0] LAST_WORD_PHASE = PHASE_W'(TP_WORDS - 1);

  // Message bit positions of the header fields
  localparam int MESSAGE_BCID_LSB = LINK_W - 1 - 12;
  localparam int MESSAGE_SATURATED = LINK_W - 1 - 11;
  localparam int MESSAGE_LOST = LINK_W - 1 - 10;

  // SLOT GEOMETRY
  function automatic int slot_offset(input int slot);
    return (slot * NUM_LANES) % TOWER_CHANNELS;
  endfunction

  function automatic int slot_base_tower(input int slot);
    return (slot * NUM_LANES) / TOWER_CHANNELS;
  endfunction

  function automatic int max_offset();
    int result;
    result = 0;
    for (int s = 0; s < SLOTS_PER_LANE; s++) begin
      if (slot_offset(s) > result) begin
        result = slot_offset(s);
      end
    end
    return result;
  endfunction

  localparam int GROUPS = (NUM_LANES + max_offset() + TOWER_CHANNELS - 1) / TOWER_CHANNELS;
  localparam int ALIGN_W = GROUPS * TOWER_CHANNELS;

  function automatic int tower_slot(input int tower);
    int last_channel;
    last_channel = TOWER_CHANNELS * tower + TOWER_CHANNELS - 1;
    if (last_channel > NUM_CHANNELS - 1) begin
      last_channel = NUM_CHANNELS - 1;
    end
    return last_channel / NUM_LANES;
  endfunction

  function automatic int tower_group(input int tower);
    return tower - slot_base_tower(tower_slot(tower));
  endfunction

  typedef logic [TABLE_SLOTS-1:0][LANE_OFFSET_W-1:0] offset_table_t;
  typedef logic [TABLE_SLOTS-1:0][NUM_LANES-1:0] lane_table_t;
  typedef logic [TABLE_SLOTS-1:0][GROUPS-1:0] group_table_t;
  typedef logic [TABLE_SLOTS-1:0] slot_flags_t;

  function automatic offset_table_t offset_table();
    offset_table_t result;
    result = '0;
    for (int s = 0; s < SLOTS_PER_LANE; s++) begin
      result[s] = LANE_OFFSET_W'(slot_offset(s));
    end
    return result;
  endfunction

  function automatic lane_table_t physics_table();
    lane_table_t result;
    result = '0;
    for (int s = 0; s < SLOTS_PER_LANE; s++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        result[s][l] = (s * NUM_LANES + l) < NUM_CHANNELS;
      end
    end
    return result;
  endfunction

  // Group g of slot s holds a tower whose last channel is in the slot
  function automatic group_table_t complete_table();
    group_table_t result;
    result = '0;
    for (int s = 0; s < SLOTS_PER_LANE; s++) begin
      for (int g = 0; g < GROUPS; g++) begin
        result[s][g] = (slot_base_tower(s) + g < NUM_TOWERS)
                    && (tower_slot(slot_base_tower(s) + g) == s);
      end
    end
    return result;
  endfunction

  // A slot that starts inside a tower takes that tower's partial sum from the slot before
  function automatic slot_flags_t carry_table();
    slot_flags_t result;
    result = '0;
    for (int s = 1; s < SLOTS_PER_LANE; s++) begin
      result[s] = slot_offset(s) != 0;
    end
    return result;
  endfunction

  function automatic group_table_t carry_source_table();
    group_table_t result;
    result = '0;
    for (int s = 1; s < SLOTS_PER_LANE; s++) begin
      if (slot_offset(s) != 0) begin
        result[s][slot_base_tower(s) - slot_base_tower(s - 1)] = 1'b1;
      end
    end
    return result;
  endfunction

  localparam offset_table_t OFFSET_TABLE = offset_table();
  localparam lane_table_t PHYSICS_TABLE = physics_table();
  localparam group_table_t COMPLETE_TABLE = complete_table();
  localparam slot_flags_t CARRY_TABLE = carry_table();
  localparam group_table_t CARRY_SOURCE_TABLE = carry_source_table();

  // CRC COLUMNS
  // The message has a fixed length, so the CRC is the initial term plus, for
  // every set message bit, a constant column. Towers can then be added in any
  // order, and fields that are known late are added last.
  typedef logic [MESSAGE_W-1:0][TP_CRC_W-1:0] crc_columns_t;
  typedef logic [TABLE_SLOTS-1:0][GROUPS-1:0][TP_CODE_W-1:0][TP_CRC_W-1:0] syndrome_table_t;

  function automatic logic [TP_CRC_W-1:0] crc_advance(input logic [TP_CRC_W-1:0] state);
    return {state[TP_CRC_W-2:0], 1'b0} ^ (state[TP_CRC_W-1] ? TP_CRC_POLY : '0);
  endfunction

  // Index 0 is the first bit sent, header bit 31
  function automatic crc_columns_t crc_columns();
    crc_columns_t result;
    logic [TP_CRC_W-1:0] column;
    column = TP_CRC_POLY;
    for (int i = MESSAGE_W - 1; i >= 0; i--) begin
      result[i] = column;
      column = crc_advance(column);
    end
    return result;
  endfunction

  localparam crc_columns_t CRC_COLUMNS = crc_columns();

  function automatic logic [TP_CRC_W-1:0] crc_base();
    logic [TP_CRC_W-1:0] result;
    result = TP_CRC_INIT;
    for (int i = 0; i < MESSAGE_W; i++) begin
      result = crc_advance(result);
    end
    for (int b = 0; b < 8; b++) begin
      if (TP_MARKER[7-b]) begin
        result = result ^ CRC_COLUMNS[b];
      end
    end
    return result;
  endfunction

  // Code bit b of tower j is string bit 7j + (6 - b)
  function automatic syndrome_table_t syndrome_table();
    syndrome_table_t result;
    int tower;
    result = '0;
    for (int s = 0; s < SLOTS_PER_LANE; s++) begin
      for (int g = 0; g < GROUPS; g++) begin
        tower = slot_base_tower(s) + g;
        if (COMPLETE_TABLE[s][g]) begin
          for (int b = 0; b < TP_CODE_W; b++) begin
            result[s][g][b] = CRC_COLUMNS[HEADER_CRC_W + TP_CODE_W * tower + TP_CODE_W - 1 - b];
          end
        end
      end
    end
    return result;
  endfunction

  localparam logic [TP_CRC_W-1:0] CRC_BASE = crc_base();
  localparam syndrome_table_t SYNDROME_TABLE = syndrome_table();

  function automatic logic [TP_CRC_W-1:0] bcid_syndrome(input logic [BCID_W-1:0] bcid);
    logic [TP_CRC_W-1:0] result;
    result = '0;
    for (int b = 0; b < BCID_W; b++) begin
      if (bcid[b]) begin
        result = result ^ CRC_COLUMNS[MESSAGE_BCID_LSB - b];
      end
    end
    return result;
  endfunction

  // FLOATING CODE
  function automatic logic [TP_CODE_W-1:0] float_code(input logic [TP_SUM_W-1:0] value);
    logic [EXP_W-1:0]         exponent;
    logic [TP_MANTISSA_W-1:0] mantissa;
    exponent = '0;
    mantissa = value[TP_MANTISSA_W-1:0];
    for (int n = TP_MANTISSA_W; n < TP_SUM_W; n++) begin
      if (value[n]) begin
        exponent = EXP_W'(n - TP_MANTISSA_W + 1);
        mantissa = value[n-1-:TP_MANTISSA_W];
      end
    end
    return {exponent, mantissa};
  endfunction

  typedef struct packed {
    logic start;
    logic active;
    logic buffer;
  } arrival_mark_t;

  typedef struct packed {
    logic              active;
    logic              lost;
    logic              empty;  // cut by the strobe before any slot, no contribution
    logic              buffer;
    logic [BCID_W-1:0] bcid;
  } frame_record_t;

  // CLOCK GATES
  logic          unit_clock_enable;
  logic          unit_clk;
  logic          buffer_clock_enable;
  logic          buffer_clk;
  frame_record_t record_now;
  frame_record_t [D_TP:1] record_q;  // crossings t - 1 .. t - D_TP during P(t)

  // A crossing needs the unit from its own period to the last word of its frame in
  // P(t + 3), when it leaves the third record. While every record is idle, the
  // frozen registers are equivalent to idle ones.
  always_comb begin
    unit_clock_enable = tt_tp_xing.tp_active;
    for (int k = 1; k <= D_TP; k++) begin
      unit_clock_enable = unit_clock_enable || record_q[k].active;
    end
  end

  dky_clock_gate u_unit_gate (
    .clk       (clk),
    .cg_enable (unit_clock_enable),
    .test_mode (test_mode),
    .gated_clk (unit_clk)
  );

  // CROSSING RECORDS
  logic parity_q;
  logic [SLOT_W-1:0] kept_strobe;
  logic lost_strobe;

  assign kept_strobe = SLOT_W'(pl_tp_phase) + KEPT_PAST_STROBE;
  assign lost_strobe = pl_tp_realign && (kept_strobe < KEPT_ALL);

  always_comb begin
    record_now = '0;
    record_now.active = tt_tp_xing.tp_active;
    record_now.buffer = parity_q;
    record_now.bcid = tt_tp_xing.bcid;
  end

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      record_q <= '0;
    end else if (pl_tp_capture) begin
      parity_q <= !parity_q;
      record_q[1] <= record_now;
      record_q[1].lost <= pl_tp_realign;
      record_q[1].empty <= pl_tp_realign;
      record_q[2] <= record_q[1];
      record_q[2].lost <= record_q[1].lost || lost_strobe;
      for (int k = 3; k <= D_TP; k++) begin
        record_q[k] <= record_q[k-1];
      end
    end
  end

  // ARRIVAL TIMING
  // Slot s of crossing t leaves the lanes TP_LANE_LATENCY cycles after phase s
  // of P(t). A realigning strobe clears the marks in flight and the one leaving
  // the line, so the crossing that it cuts is never summed.
  arrival_mark_t               mark_now;
  arrival_mark_t [DELAY-1:0]   mark_q;
  logic                        arrival_live_q;
  logic [SLOT_W-1:0]           arrival_slot_q;
  logic                        arrival_buffer_q;
  logic [SLOT_W-1:0]           arrival_kept_q;
  logic                        arrival_take;
  logic [LANE_OFFSET_W-1:0]    arrival_offset;

  always_comb begin
    mark_now.start = pl_tp_start;
    mark_now.active = tt_tp_xing.tp_active && !pl_tp_realign;
    mark_now.buffer = parity_q;
  end

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= '0;
    end else begin
      for (int i = DELAY - 1; i > 0; i--) begin
        mark_q[i] <= mark_q[i-1];
        if (pl_tp_realign) begin
          mark_q[i].active <= 1'b0;
        end
      end
      mark_q[0] <= mark_now;
    end
  end

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_live_q <= 1'b0;
      arrival_slot_q <= '0;
      arrival_buffer_q <= 1'b0;
    end else if (mark_q[DELAY-1].start) begin
      arrival_live_q <= mark_q[DELAY-1].active && !pl_tp_realign;
      arrival_slot_q <= '0;
      arrival_buffer_q <= mark_q[DELAY-1].buffer;
    end else if (arrival_live_q) begin
      arrival_live_q <= arrival_slot_q != SLOT_LAST;
      arrival_slot_q <= arrival_slot_q + 1'b1;
    end
  end

  // Slots p + 2 and later of crossing n - 1 arrive after the strobe and are dropped
  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_kept_q <= KEPT_ALL;
    end else if (pl_tp_realign) begin
      arrival_kept_q <= kept_strobe;
    end else if (mark_q[DELAY-1].start) begin
      arrival_kept_q <= KEPT_ALL;
    end
  end

  assign arrival_take = arrival_live_q && (arrival_slot_q < arrival_kept_q);
  assign arrival_offset = OFFSET_TABLE[arrival_slot_q];

  // LANE ALIGNMENT
  // Aligned entry a is channel 4 * base + a of the slot, from lane a - offset
  logic [NUM_LANES-1:0][TP_VALUE_W-1:0] lane_value;
  logic [NUM_LANES-1:0]                 lane_mark;
  logic [ALIGN_W-1:0][TP_VALUE_W-1:0]   aligned_value;
  logic [ALIGN_W-1:0]                   aligned_mark;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (arrival_take && lane_tp_contrib[l].valid && PHYSICS_TABLE[arrival_slot_q][l]) begin
        lane_value[l] = lane_tp_contrib[l].value;
        lane_mark[l] = lane_tp_contrib[l].mark;
      end else begin
        lane_value[l] = '0;
        lane_mark[l] = 1'b0;
      end
    end
  end

  always_comb begin
    aligned_value = '0;
    aligned_mark = '0;
    for (int a = 0; a < ALIGN_W; a++) begin
      for (int offset = 0; offset <= max_offset(); offset++) begin
        if (a - offset >= 0 && a - offset < NUM_LANES
            && arrival_offset == LANE_OFFSET_W'(offset)) begin
          aligned_value[a] = lane_value[a-offset];
          aligned_mark[a] = lane_mark[a-offset];
        end
      end
    end
  end

  // ADDER STAGE 1
  logic                                sum1_valid_q;
  logic [SLOT_W-1:0]                   sum1_slot_q;
  logic                                sum1_buffer_q;
  logic [GROUPS-1:0][1:0][PAIR_W-1:0]  sum1_pair_q;
  logic [GROUPS-1:0]                   sum1_mark_q;

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      sum1_valid_q <= 1'b0;
      sum1_slot_q <= '0;
      sum1_buffer_q <= 1'b0;
    end else begin
      sum1_valid_q <= arrival_live_q;
      if (arrival_live_q) begin
        sum1_slot_q <= arrival_slot_q;
        sum1_buffer_q <= arrival_buffer_q;
      end
    end
  end

  always_ff @(posedge unit_clk) begin
    if (arrival_live_q) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int h = 0; h < 2; h++) begin
          sum1_pair_q[g][h] <= PAIR_W'(aligned_value[TOWER_CHANNELS*g+2*h])
                             + PAIR_W'(aligned_value[TOWER_CHANNELS*g+2*h+1]);
        end
        sum1_mark_q[g] <= |aligned_mark[TOWER_CHANNELS*g+:TOWER_CHANNELS];
      end
    end
  end

  // ADDER STAGE 2
  // Group 0 of a slot that starts inside a tower adds the partial sum that the
  // slot before left in its group register.
  logic                              code_valid_q;
  logic [SLOT_W-1:0]                 code_slot_q;
  logic                              code_buffer_q;
  logic [GROUPS-1:0][TP_SUM_W-1:0]   code_sum_q;
  logic [GROUPS-1:0]                 code_mark_q;
  logic [TP_SHIFT_W-1:0]             code_shift_q;
  logic [TP_SUM_W-1:0]               carry_sum;
  logic                              carry_mark;

  always_comb begin
    carry_sum = '0;
    carry_mark = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      if (CARRY_TABLE[sum1_slot_q] && CARRY_SOURCE_TABLE[sum1_slot_q][g]) begin
        carry_sum = code_sum_q[g];
        carry_mark = code_mark_q[g];
      end
    end
  end

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      code_valid_q <= 1'b0;
      code_slot_q <= '0;
      code_buffer_q <= 1'b0;
      code_shift_q <= '0;
    end else begin
      code_valid_q <= sum1_valid_q;
      if (sum1_valid_q) begin
        code_slot_q <= sum1_slot_q;
        code_buffer_q <= sum1_buffer_q;
      end
      // Working copy of SHIFT for the crossing, taken as slot 0 enters the coding stage
      if (sum1_valid_q && sum1_slot_q == '0) begin
        code_shift_q <= cfg_tp_cfg.shift;
      end
    end
  end

  always_ff @(posedge unit_clk) begin
    if (sum1_valid_q) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (g == 0) begin
          code_sum_q[g] <= TP_SUM_W'(sum1_pair_q[g][0]) + TP_SUM_W'(sum1_pair_q[g][1]) + carry_sum;
          code_mark_q[g] <= sum1_mark_q[g] || carry_mark;
        end else begin
          code_sum_q[g] <= TP_SUM_W'(sum1_pair_q[g][0]) + TP_SUM_W'(sum1_pair_q[g][1]);
          code_mark_q[g] <= sum1_mark_q[g];
        end
      end
    end
  end

  // CODING
  logic [GROUPS-1:0][TP_CODE_W-1:0]                  code;
  logic [GROUPS-1:0][TP_CODE_W-1:0][TP_CRC_W-1:0]    syndrome_columns;
  logic [TP_CRC_W-1:0]                               code_syndrome;
  logic                                              code_saturated;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      if (code_mark_q[g]) begin
        code[g] = TP_CODE_MARKED;
      end else begin
        code[g] = float_code(code_sum_q[g] >> code_shift_q);
      end
    end
  end

  assign syndrome_columns = SYNDROME_TABLE[code_slot_q];

  always_comb begin
    code_syndrome = '0;
    code_saturated = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int b = 0; b < TP_CODE_W; b++) begin
        if (code[g][b]) begin
          code_syndrome = code_syndrome ^ syndrome_columns[g][b];
        end
      end
      code_saturated = code_saturated || (code_mark_q[g] && COMPLETE_TABLE[code_slot_q][g]);
    end
  end

  // FRAME BUFFERS
  // Crossing t + 2 writes the buffer of t while t is sent. Slot s is written at
  // least one cycle after the word that holds its towers has been loaded.
  logic [BUFFERS-1:0][NUM_TOWERS-1:0][TP_CODE_W-1:0] tower_code_q;
  logic [BUFFERS-1:0][TP_CRC_W-1:0]                  tower_crc_q;
  logic [BUFFERS-1:0]                                tower_saturated_q;
  logic [BUFFERS-1:0][TP_CRC_W-1:0]                  tower_crc_next;
  logic [BUFFERS-1:0]                                tower_saturated_next;
  logic [BUFFERS-1:0]                                buffer_write;

  assign buffer_clock_enable = code_valid_q;

  dky_clock_gate u_buffer_gate (
    .clk       (clk),
    .cg_enable (buffer_clock_enable),
    .test_mode (test_mode),
    .gated_clk (buffer_clk)
  );

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      buffer_write[b] = code_valid_q && (code_buffer_q == 1'(b));
      tower_crc_next[b] = tower_crc_q[b];
      tower_saturated_next[b] = tower_saturated_q[b];
      if (buffer_write[b]) begin
        tower_crc_next[b] = ((code_slot_q == '0) ? '0 : tower_crc_q[b]) ^ code_syndrome;
        tower_saturated_next[b] = ((code_slot_q == '0) ? 1'b0 : tower_saturated_q[b])
                                || code_saturated;
      end
    end
  end

  always_ff @(posedge buffer_clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (buffer_write[b]) begin
        tower_crc_q[b] <= tower_crc_next[b];
        tower_saturated_q[b] <= tower_saturated_next[b];
        for (int j = 0; j < NUM_TOWERS; j++) begin
          if (code_slot_q == SLOT_W'(tower_slot(j))) begin
            tower_code_q[b][j] <= code[tower_group(j)];
          end
        end
      end
    end
  end

  // Tower 0 at [31:25] of word 1, zeros after the last tower
  localparam int PHASES = 1 << PHASE_W;

  logic [BUFFERS-1:0][FRAME_W-1:0]              frame_bits;
  logic [BUFFERS-1:0][TP_WORDS-1:0][LINK_W-1:0] frame_words;
  logic [BUFFERS-1:0][PHASES-1:0][LINK_W-1:0]   phase_words;  // word w at phase w - 1

  always_comb begin
    frame_bits = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      for (int j = 0; j < NUM_TOWERS; j++) begin
        frame_bits[b][FRAME_W-1-TP_CODE_W*j-:TP_CODE_W] = tower_code_q[b][j];
      end
    end
  end

  assign frame_words = frame_bits;

  always_comb begin
    phase_words = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      for (int w = 1; w <= TP_WORDS; w++) begin
        phase_words[b][w-1] = frame_words[b][TP_WORDS-w];
      end
    end
  end

  // PORT
  // The header of crossing t - 3 is loaded by the capture that ends P(t - 1). At a
  // strobe at phase 0 it needs the towers of slot 10 coded in the same cycle,
  // so the CRC and the flag come from the next state of the accumulators.
  frame_record_t       header_record;
  /* verilator lint_off UNUSEDSIGNAL */  // BCID and LOST go out in the header
  frame_record_t       word_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                header_saturated;
  logic [TP_CRC_W-1:0] header_crc;
  logic [LINK_W-1:0]   header_word;
  logic                word_due;
  logic [LINK_W-1:0]   word_data;
  logic [LINK_W-1:0]   header_data;
  logic                port_load;

  assign header_record = record_q[D_TP-1];
  assign word_record = record_q[D_TP];

  always_comb begin
    header_saturated = !header_record.empty && tower_saturated_next[header_record.buffer];
    header_crc = CRC_BASE ^ bcid_syndrome(header_record.bcid);
    if (!header_record.empty) begin
      header_crc = header_crc ^ tower_crc_next[header_record.buffer];
    end
    if (header_saturated) begin
      header_crc = header_crc ^ CRC_COLUMNS[MESSAGE_SATURATED];
    end
    if (header_record.lost) begin
      header_crc = header_crc ^ CRC_COLUMNS[MESSAGE_LOST];
    end
    header_word = {TP_MARKER, header_record.bcid, header_saturated, header_record.lost, 2'b00,
                   header_crc};
  end

  assign word_due = word_record.active && (pl_tp_phase <= LAST_WORD_PHASE);
  assign word_data = (word_due && !word_record.empty)
                   ? phase_words[word_record.buffer][pl_tp_phase]
                   : '0;
  assign header_data = header_record.active ? header_word : '0;

  // The capture arrives late in its cycle, so it only makes the last select. A
  // pending header keeps the register loading, and without a capture it loads
  // the word or zero, as it would have.
  assign port_load = header_record.active || word_due || tp_valid;

  always_ff @(posedge unit_clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_data <= '0;
      tp_valid <= 1'b0;
      tp_first <= 1'b0;
    end else if (port_load) begin
      tp_data <= pl_tp_capture ? header_data : word_data;
      tp_valid <= pl_tp_capture ? header_record.active : word_due;
      tp_first <= pl_tp_capture && header_record.active;
    end
  end

endmodule
