// Saturating event counters and sticky status bits.
module dky_monitor
  import dky_pkg::*;
#(
  parameter int NUM_LANES = 12,
  localparam int NUM_COUNTERS = 13,  // 0x0100 to 0x0130
  localparam int STICKY_W = 9
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         test_mode,
  /* verilator lint_off UNUSEDSIGNAL */  // phase events are taken from the phase lock
  input  trig_events_t                 tt_mon_events,
  /* verilator lint_on UNUSEDSIGNAL */
  input  builder_events_t              eb_mon_events,
  input  logic [4:0]                   dr_mon_corrected,
  input  logic [4:0]                   dr_mon_uncorrectable,
  input  logic [NUM_LANES-1:0]         lane_mon_tmr_corrected,
  input  logic [2:0]                   cfg_mon_tmr_corrected,
  input  logic                         pl_mon_phase_error,
  input  logic                         pl_mon_realign,
  input  st_events_t                   st_mon_events,
  input  logic                         cfg_mon_counter_clear,
  input  logic [STICKY_W-1:0]          cfg_mon_sticky_clear,
  output logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] mon_cfg_counter,
  output logic [STICKY_W-1:0]          mon_cfg_sticky,
  output logic [COUNTER_W-1:0]         mon_cfg_st_count,
  output logic [NUM_SHADOW-1:0][ST_COUNT_W-1:0] mon_cfg_st_mismatch
);

  localparam int STEP_W = 5;  // largest increment per cycle is 31

  // COUNTER INDEX, word offset from 0x0100
  localparam int COUNT_ACCEPTED = 0;
  localparam int COUNT_REJECTED_MODE = 1;
  localparam int COUNT_REJECTED_FULL = 2;
  localparam int COUNT_REJECTED_SPACING = 3;
  localparam int COUNT_TRUNCATED = 4;
  localparam int COUNT_LB_CORRECTED = 5;
  localparam int COUNT_LB_UNCORRECTABLE = 6;
  localparam int COUNT_DR_CORRECTED = 7;
  localparam int COUNT_DR_UNCORRECTABLE = 8;
  localparam int COUNT_TMR_CORRECTED = 9;
  localparam int COUNT_STROBE_PHASE = 10;
  localparam int COUNT_REALIGN = 11;
  localparam int COUNT_BCR_MISALIGNED = 12;

  // STICKY BITS
  localparam int STICKY_STROBE_PHASE = 0;
  localparam int STICKY_REALIGN = 1;
  localparam int STICKY_LB_UNCORRECTABLE = 2;
  localparam int STICKY_DR_UNCORRECTABLE = 3;
  localparam int STICKY_SELFTEST = 4;
  localparam int STICKY_TMR_CORRECTED = 5;
  localparam int STICKY_BCR_MISALIGNED = 6;
  localparam int STICKY_TRUNCATED = 7;
  localparam int STICKY_L1A_REJECTED = 8;

  // INCREMENT STAGE
  logic [NUM_COUNTERS-1:0][STEP_W-1:0] step;
  logic [NUM_COUNTERS-1:0][STEP_W-1:0] step_q;
  logic [STEP_W-1:0]                   tmr_corrections;

  always_comb begin
    tmr_corrections = STEP_W'(cfg_mon_tmr_corrected[0]) + STEP_W'(cfg_mon_tmr_corrected[1])
        + STEP_W'(cfg_mon_tmr_corrected[2]);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      tmr_corrections = tmr_corrections + STEP_W'(lane_mon_tmr_corrected[lane]);
    end
  end

  always_comb begin
    step = '0;
    step[COUNT_ACCEPTED] = STEP_W'(tt_mon_events.accept);
    step[COUNT_REJECTED_MODE] = STEP_W'(tt_mon_events.reject_mode);
    step[COUNT_REJECTED_FULL] = STEP_W'(tt_mon_events.reject_full);
    step[COUNT_REJECTED_SPACING] = STEP_W'(tt_mon_events.reject_spacing);
    step[COUNT_TRUNCATED] = STEP_W'(eb_mon_events.truncated);
    step[COUNT_LB_CORRECTED] = eb_mon_events.lb_corrected;
    step[COUNT_LB_UNCORRECTABLE] = eb_mon_events.lb_uncorrectable;
    step[COUNT_DR_CORRECTED] = dr_mon_corrected;
    step[COUNT_DR_UNCORRECTABLE] = dr_mon_uncorrectable;
    step[COUNT_TMR_CORRECTED] = tmr_corrections;
    step[COUNT_STROBE_PHASE] = STEP_W'(pl_mon_phase_error);
    step[COUNT_REALIGN] = STEP_W'(pl_mon_realign);
    step[COUNT_BCR_MISALIGNED] = STEP_W'(tt_mon_events.bcr_misaligned);
  end

  // The stage clocks only while an increment enters or leaves it
  logic step_enable;
  logic step_clk;

  assign step_enable = (step != '0) || (step_q != '0);

  dky_clock_gate u_step_gate (
    .clk       (clk),
    .cg_enable (step_enable),
    .test_mode (test_mode),
    .gated_clk (step_clk)
  );

  always_ff @(posedge step_clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (step_enable) begin
      step_q <= step;
    end
  end

  // COUNTERS
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] counter_q;

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    dky_sat_counter #(
      .WIDTH  (COUNTER_W),
      .STEP_W (STEP_W)
    ) u_counter (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_mode   (test_mode),
      .count_clear (cfg_mon_counter_clear),
      .count_step  (step_q[index]),
      .count_value (counter_q[index])
    );
  end

  assign mon_cfg_counter = counter_q;

  // STICKY BITS
  logic [STICKY_W-1:0] sticky_set;
  logic [STICKY_W-1:0] sticky_q;

  always_comb begin
    sticky_set = '0;
    sticky_set[STICKY_STROBE_PHASE] = step_q[COUNT_STROBE_PHASE] != '0;
    sticky_set[STICKY_REALIGN] = step_q[COUNT_REALIGN] != '0;
    sticky_set[STICKY_LB_UNCORRECTABLE] = step_q[COUNT_LB_UNCORRECTABLE] != '0;
    sticky_set[STICKY_DR_UNCORRECTABLE] = step_q[COUNT_DR_UNCORRECTABLE] != '0;
    sticky_set[STICKY_SELFTEST] = st_mon_events.mismatch != '0;
    sticky_set[STICKY_TMR_CORRECTED] = step_q[COUNT_TMR_CORRECTED] != '0;
    sticky_set[STICKY_BCR_MISALIGNED] = step_q[COUNT_BCR_MISALIGNED] != '0;
    sticky_set[STICKY_TRUNCATED] = step_q[COUNT_TRUNCATED] != '0;
    sticky_set[STICKY_L1A_REJECTED] = (step_q[COUNT_REJECTED_MODE] != '0)
        || (step_q[COUNT_REJECTED_FULL] != '0)
        || (step_q[COUNT_REJECTED_SPACING] != '0);
  end

  logic sticky_enable;
  logic sticky_clk;

  assign sticky_enable = (sticky_set != '0) || (cfg_mon_sticky_clear != '0);

  dky_clock_gate u_sticky_gate (
    .clk       (clk),
    .cg_enable (sticky_enable),
    .test_mode (test_mode),
    .gated_clk (sticky_clk)
  );

  // A new event in the clearing cycle stays set.
  always_ff @(posedge sticky_clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q <= '0;
    end else if (sticky_enable) begin
      sticky_q <= (sticky_q & ~cfg_mon_sticky_clear) | sticky_set;
    end
  end

  assign mon_cfg_sticky = sticky_q;

  // SELF-TEST COUNTERS
  // They count in the cycle of the verdict pulse, with no increment stage,
  // because the specification fixes the edge at which they change.
  localparam int ST_STEP_W = $clog2(NUM_SHADOW + 1);
  localparam int ST_CHECKED = 0;
  localparam int ST_SUPPRESSED = 1;

  logic [NUM_SHADOW-1:0] st_checked;
  logic [1:0][ST_STEP_W-1:0] st_step;
  logic [1:0][ST_COUNT_W-1:0] st_count_q;

  // A mismatch is a checked replay whether or not its checked bit is set
  assign st_checked = st_mon_events.checked | st_mon_events.mismatch;

  always_comb begin
    st_step = '0;
    for (int shadow = 0; shadow < NUM_SHADOW; shadow++) begin
      st_step[ST_CHECKED] = st_step[ST_CHECKED] + ST_STEP_W'(st_checked[shadow]);
      st_step[ST_SUPPRESSED] = st_step[ST_SUPPRESSED]
          + ST_STEP_W'(st_mon_events.suppressed[shadow]);
    end
  end

  for (genvar index = 0; index < 2; index++) begin : g_st_count
    dky_sat_counter #(
      .WIDTH  (ST_COUNT_W),
      .STEP_W (ST_STEP_W)
    ) u_counter (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_mode   (test_mode),
      .count_clear (cfg_mon_counter_clear),
      .count_step  (st_step[index]),
      .count_value (st_count_q[index])
    );
  end

  assign mon_cfg_st_count = {st_count_q[ST_SUPPRESSED], st_count_q[ST_CHECKED]};

  for (genvar shadow = 0; shadow < NUM_SHADOW; shadow++) begin : g_st_mismatch
    dky_sat_counter #(
      .WIDTH  (ST_COUNT_W),
      .STEP_W (1)
    ) u_counter (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_mode   (test_mode),
      .count_clear (cfg_mon_counter_clear),
      .count_step  (st_mon_events.mismatch[shadow]),
      .count_value (mon_cfg_st_mismatch[shadow])
    );
  end

endmodule
