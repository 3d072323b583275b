// Staged and triplicated self-test settings and shape table.
module dky_cfg_selftest
  import dky_pkg::*;
(
  input  logic                                     clk,
  input  logic                                     rst_n,
  input  logic                                     test_mode,
  input  logic                                     cfg_stc_word_write,
  input  logic [ST_WORD_INDEX_W-1:0]               cfg_stc_word_index,
  input  logic                                     cfg_stc_shape_write,
  input  logic [ST_SHAPE_INDEX_W-1:0]              cfg_stc_shape_index,
  input  logic [APB_DATA_W-1:0]                    cfg_stc_wdata,
  input  logic [APB_DATA_W-1:0]                    cfg_stc_byte_mask,
  input  logic                                     cfg_stc_commit_load,
  input  logic                                     cfg_stc_commit_done,
  output logic [APB_DATA_W-1:0]                    stc_cfg_word_value,
  output logic [APB_DATA_W-1:0]                    stc_cfg_shape_value,
  output logic                                     stc_cfg_tmr_corrected,
  output st_cfg_t                                  cfg_st_cfg,
  output st_shape_table_t                          cfg_st_shapes
);

  localparam int WORD_W = APB_DATA_W;
  localparam int NUM_SHAPE_WORDS = ST_SHAPES * ST_SHAPE_LEN;
  localparam int NUM_GROUPS = ST_WORDS + NUM_SHAPE_WORDS;
  localparam int GROUP_INDEX_W = $clog2(NUM_GROUPS);
  localparam int ST_CTRL_W = 1 + BCID_W + ST_PERIOD_W + 2 * NUM_SHADOW;

  // STAGED WORD INDEX
  localparam int WORD_CTRL = 0;
  localparam int WORD_PED_LOW = 1;
  localparam int WORD_PED_HIGH = 2;
  localparam int WORD_EXPECT_0 = 3;

  typedef logic [ST_WORDS-1:0][WORD_W-1:0] st_words_t;

  function automatic st_words_t word_field_mask();
    st_words_t mask;
    mask[WORD_CTRL] = 32'hFFFF_FFF1;
    mask[WORD_PED_LOW] = 32'h00FF_FFFF;
    mask[WORD_PED_HIGH] = 32'h00FF_FFFF;
    for (int shadow = 0; shadow < NUM_SHADOW; shadow++) begin
      mask[WORD_EXPECT_0+shadow] = 32'hFFFF_FFFF;
    end
    return mask;
  endfunction

  function automatic st_words_t word_reset_value();
    st_words_t value = '0;
    value[WORD_PED_HIGH] = 32'h00FF_FFFF;
    return value;
  endfunction

  localparam st_words_t WORD_MASK = word_field_mask();
  localparam st_words_t WORD_RESET = word_reset_value();

  // Register image of each word as stored, without the undefined bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ST_CTRL_W-1:0] ctrl_bits(input logic [WORD_W-1:0] word);
    return {word[31:4], word[0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [WORD_W-1:0] ctrl_word(input logic [ST_CTRL_W-1:0] bits);
    return {bits[ST_CTRL_W-1:1], 3'b000, bits[0]};
  endfunction

  // STAGED COPIES
  logic [ST_WORDS-1:0][WORD_W-1:0]          staged_words;
  logic [NUM_SHAPE_WORDS-1:0][SAMPLE_W-1:0] staged_shapes;
  logic [ST_WORDS-1:0]                      word_dirty;
  logic [NUM_SHAPE_WORDS-1:0]               shape_dirty;
  logic                                     staged_clk;
  logic                                     dirty_clk;

  dky_clock_gate u_staged_gate (
    .clk       (clk),
    .cg_enable (cfg_stc_word_write || cfg_stc_shape_write),
    .test_mode (test_mode),
    .gated_clk (staged_clk)
  );

  dky_clock_gate u_dirty_gate (
    .clk       (clk),
    .cg_enable (cfg_stc_word_write || cfg_stc_shape_write || cfg_stc_commit_done),
    .test_mode (test_mode),
    .gated_clk (dirty_clk)
  );

  for (genvar index = 0; index < ST_WORDS; index++) begin : g_word
    logic word_write;

    assign word_write = cfg_stc_word_write && (cfg_stc_word_index == ST_WORD_INDEX_W'(index));

    dky_cfg_staged #(
      .WIDTH       (WORD_W),
      .FIELD_MASK  (WORD_MASK[index]),
      .RESET_VALUE (WORD_RESET[index])
    ) u_word (
      .staged_clk         (staged_clk),
      .dirty_clk          (dirty_clk),
      .rst_n              (rst_n),
      .staged_write       (word_write),
      .staged_wdata       (cfg_stc_wdata),
      .staged_byte_mask   (cfg_stc_byte_mask),
      .staged_commit_done (cfg_stc_commit_done),
      .staged_value       (staged_words[index]),
      .staged_dirty       (word_dirty[index])
    );
  end

  for (genvar index = 0; index < NUM_SHAPE_WORDS; index++) begin : g_shape
    logic shape_write;

    assign shape_write = cfg_stc_shape_write && (cfg_stc_shape_index == ST_SHAPE_INDEX_W'(index));

    dky_cfg_staged #(
      .WIDTH       (SAMPLE_W),
      .FIELD_MASK  ('1),
      .RESET_VALUE ('0)
    ) u_shape (
      .staged_clk         (staged_clk),
      .dirty_clk          (dirty_clk),
      .rst_n              (rst_n),
      .staged_write       (shape_write),
      .staged_wdata       (cfg_stc_wdata[SAMPLE_W-1:0]),
      .staged_byte_mask   (cfg_stc_byte_mask[SAMPLE_W-1:0]),
      .staged_commit_done (cfg_stc_commit_done),
      .staged_value       (staged_shapes[index]),
      .staged_dirty       (shape_dirty[index])
    );
  end

  // Padded to a power of two, so that an index never runs past the end
  logic [2**ST_WORD_INDEX_W-1:0][WORD_W-1:0] word_table;

  assign word_table = (2**ST_WORD_INDEX_W * WORD_W)'(staged_words);
  assign stc_cfg_word_value = word_table[cfg_stc_word_index];
  assign stc_cfg_shape_value = WORD_W'(staged_shapes[cfg_stc_shape_index]);

  // TRIPLICATED ACTIVE COPIES
  logic [NUM_GROUPS-1:0]                    group_load;
  logic [NUM_GROUPS-1:0]                    group_scrub;
  logic [NUM_GROUPS-1:0]                    group_mismatch;
  logic [GROUP_INDEX_W-1:0]                 scrub_index_q;
  logic [NUM_GROUPS-1:0][2:0]               group_copy_write;
  logic [2:0]                               copy_clk;
  logic [ST_WORDS-1:0][WORD_W-1:0]          active_words;
  logic [NUM_SHAPE_WORDS-1:0][SAMPLE_W-1:0] active_shapes;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    assign group_scrub[group] = (scrub_index_q == GROUP_INDEX_W'(group));
  end

  assign group_load = {shape_dirty, word_dirty} & {NUM_GROUPS{cfg_stc_commit_load}};

  dky_tmr_copy_gates #(
    .NUM_REGS (NUM_GROUPS)
  ) u_copy_gates (
    .clk            (clk),
    .test_mode      (test_mode),
    .tmr_copy_write (group_copy_write),
    .tmr_copy_clk   (copy_clk)
  );

  for (genvar index = 0; index < ST_WORDS; index++) begin : g_word_tmr
    localparam int WIDTH = (index == WORD_CTRL)
        ? ST_CTRL_W
        : ((index == WORD_PED_LOW || index == WORD_PED_HIGH) ? ACC_W : WORD_W);
    logic [WIDTH-1:0] load_value;
    logic [WIDTH-1:0] voted;

    if (index == WORD_CTRL) begin : g_ctrl
      assign load_value = ctrl_bits(staged_words[index]);
      assign active_words[index] = ctrl_word(voted);
    end else begin : g_plain
      assign load_value = staged_words[index][WIDTH-1:0];
      assign active_words[index] = WORD_W'(voted);
    end

    dky_tmr_reg #(
      .WIDTH       (WIDTH),
      .RESET_VALUE ((index == WORD_CTRL)
          ? WIDTH'(ctrl_bits(WORD_RESET[index]))
          : WORD_RESET[index][WIDTH-1:0])
    ) u_tmr (
      .clk            (clk),
      .tmr_copy_clk   (copy_clk),
      .rst_n          (rst_n),
      .tmr_load       (group_load[index]),
      .tmr_load_value (load_value),
      .tmr_scrub      (group_scrub[index]),
      .tmr_voted      (voted),
      .tmr_mismatch   (group_mismatch[index]),
      .tmr_copy_write (group_copy_write[index])
    );
  end

  for (genvar index = 0; index < NUM_SHAPE_WORDS; index++) begin : g_shape_tmr
    dky_tmr_reg #(
      .WIDTH       (SAMPLE_W),
      .RESET_VALUE ('0)
    ) u_tmr (
      .clk            (clk),
      .tmr_copy_clk   (copy_clk),
      .rst_n          (rst_n),
      .tmr_load       (group_load[ST_WORDS + index]),
      .tmr_load_value (staged_shapes[index]),
      .tmr_scrub      (group_scrub[ST_WORDS + index]),
      .tmr_voted      (active_shapes[index]),
      .tmr_mismatch   (group_mismatch[ST_WORDS + index]),
      .tmr_copy_write (group_copy_write[ST_WORDS + index])
    );
  end

  // SCRUBBER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_index_q <= '0;
    end else begin
      scrub_index_q <= (scrub_index_q == GROUP_INDEX_W'(NUM_GROUPS - 1))
          ? '0
          : scrub_index_q + 1'b1;
    end
  end

  assign stc_cfg_tmr_corrected = |(group_scrub & group_mismatch & ~group_load);

  // ACTIVE OUTPUTS
  always_comb begin
    cfg_st_cfg.enable = active_words[WORD_CTRL][0];
    cfg_st_cfg.start_bcid = active_words[WORD_CTRL][15:4];
    cfg_st_cfg.period = active_words[WORD_CTRL][23:16];
    cfg_st_cfg.shape_sel = active_words[WORD_CTRL][31:24];
    cfg_st_cfg.ped_low = active_words[WORD_PED_LOW][ACC_W-1:0];
    cfg_st_cfg.ped_high = active_words[WORD_PED_HIGH][ACC_W-1:0];
    for (int shadow = 0; shadow < NUM_SHADOW; shadow++) begin
      cfg_st_cfg.expected[shadow] = active_words[WORD_EXPECT_0+shadow];
    end
  end

  assign cfg_st_shapes = st_shape_table_t'(active_shapes);

endmodule
