// Direct optimal-filter registers, triplicated and scrubbed.
module dky_cfg_optimal_filter
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       test_mode,
  input  logic                       cfg_ofc_coef_write,
  input  logic                       cfg_ofc_set_write,
  input  logic                       cfg_ofc_time_min_write,
  input  logic [OF_WORD_INDEX_W-1:0] cfg_ofc_index,
  input  logic [APB_DATA_W-1:0]      cfg_ofc_wdata,
  /* verilator lint_off UNUSEDSIGNAL */  // one bit per byte is enough
  input  logic [APB_DATA_W-1:0]      cfg_ofc_byte_mask,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [APB_DATA_W-1:0]      ofc_cfg_coef_value,
  output logic [APB_DATA_W-1:0]      ofc_cfg_set_value,
  output logic [APB_DATA_W-1:0]      ofc_cfg_time_min_value,
  output logic                       ofc_cfg_tmr_corrected,
  output of_coef_table_t             cfg_of_coef,
  output of_set_table_t              cfg_of_set,
  output logic [OF_TIME_MIN_W-1:0]   cfg_of_time_min
);

  localparam int WORD_W = APB_DATA_W;
  localparam int BYTES = WORD_W / 8;
  localparam int COEF_WORDS = OF_SETS * 2 * OF_TAPS;
  localparam int SET_WORDS = (NUM_CHANNELS + OF_SET_PER_WORD - 1) / OF_SET_PER_WORD;
  localparam int SET_INDEX_W = $clog2(OF_SET_WORDS_MAX);
  localparam int GROUP_SET_FIRST = COEF_WORDS;
  localparam int GROUP_TIME_MIN = COEF_WORDS + SET_WORDS;
  localparam int NUM_GROUPS = GROUP_TIME_MIN + 1;
  localparam int GROUP_INDEX_W = $clog2(NUM_GROUPS);

  // Field bits of OF_SET_k, without the channels that the build does not have
  function automatic int set_word_width(input int word);
    int channels = NUM_CHANNELS - OF_SET_PER_WORD * word;
    return OF_SET_W * ((channels < OF_SET_PER_WORD) ? channels : OF_SET_PER_WORD);
  endfunction

  // Every group is visited once per NUM_GROUPS cycles, well inside the scrub period
  if (NUM_GROUPS > 256) begin : g_scrub_period_check
    $error("optimal-filter scrub period exceeds 256 cycles");
  end

  // WRITE STAGE
  // A taken write is held for a cycle, so that it lands at the edge that ends its access
  logic                       write_coef_q;
  logic                       write_set_q;
  logic                       write_time_min_q;
  logic [OF_WORD_INDEX_W-1:0] write_index_q;
  logic [WORD_W-1:0]          write_data_q;
  logic [BYTES-1:0]           write_strobe_q;
  logic [WORD_W-1:0]          write_mask;
  logic                       write_taken;

  assign write_taken = cfg_ofc_coef_write || cfg_ofc_set_write || cfg_ofc_time_min_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_coef_q <= 1'b0;
      write_set_q <= 1'b0;
      write_time_min_q <= 1'b0;
    end else begin
      write_coef_q <= cfg_ofc_coef_write;
      write_set_q <= cfg_ofc_set_write;
      write_time_min_q <= cfg_ofc_time_min_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      write_data_q <= '0;
      write_strobe_q <= '0;
    end else if (write_taken) begin
      write_index_q <= cfg_ofc_index;
      write_data_q <= cfg_ofc_wdata;
      for (int lane = 0; lane < BYTES; lane++) begin
        write_strobe_q[lane] <= cfg_ofc_byte_mask[8*lane];
      end
    end
  end

  for (genvar lane = 0; lane < BYTES; lane++) begin : g_write_mask
    assign write_mask[8*lane+:8] = {8{write_strobe_q[lane]}};
  end

  // TRIPLICATED GROUPS
  logic [NUM_GROUPS-1:0]                    group_load;
  logic [NUM_GROUPS-1:0]                    group_scrub;
  logic [NUM_GROUPS-1:0]                    group_mismatch;
  logic [NUM_GROUPS-1:0][2:0]               group_copy_write;
  logic [2:0]                               copy_clk;
  logic [GROUP_INDEX_W-1:0]                 scrub_index_q;
  logic [COEF_WORDS-1:0][OF_COEF_W-1:0]     coef_voted;
  logic [OF_SET_WORDS_MAX-1:0][WORD_W-1:0]  set_voted;
  logic [OF_TIME_MIN_W-1:0]                 time_min_voted;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_scrub_select
    assign group_scrub[group] = (scrub_index_q == GROUP_INDEX_W'(group));
  end

  dky_tmr_copy_gates #(
    .NUM_REGS (NUM_GROUPS)
  ) u_copy_gates (
    .clk            (clk),
    .test_mode      (test_mode),
    .tmr_copy_write (group_copy_write),
    .tmr_copy_clk   (copy_clk)
  );

  // Coefficient a_i of set s is word {s, 0, i}, b_i is word {s, 1, i}
  for (genvar word = 0; word < COEF_WORDS; word++) begin : g_coef
    logic [OF_COEF_W-1:0] load_value;

    assign group_load[word] = write_coef_q && (write_index_q == OF_WORD_INDEX_W'(word));
    assign load_value = (coef_voted[word] & ~write_mask[OF_COEF_W-1:0])
        | (write_data_q[OF_COEF_W-1:0] & write_mask[OF_COEF_W-1:0]);

    dky_tmr_reg #(
      .WIDTH       (OF_COEF_W),
      .RESET_VALUE ('0)
    ) u_tmr (
      .clk            (clk),
      .tmr_copy_clk   (copy_clk),
      .rst_n          (rst_n),
      .tmr_load       (group_load[word]),
      .tmr_load_value (load_value),
      .tmr_scrub      (group_scrub[word]),
      .tmr_voted      (coef_voted[word]),
      .tmr_mismatch   (group_mismatch[word]),
      .tmr_copy_write (group_copy_write[word])
    );
  end

  for (genvar word = 0; word < OF_SET_WORDS_MAX; word++) begin : g_set
    if (word < SET_WORDS) begin : g_present
      localparam int WIDTH = set_word_width(word);
      localparam int GROUP = GROUP_SET_FIRST + word;
      logic [WIDTH-1:0] load_value;
      logic [WIDTH-1:0] voted;

      assign group_load[GROUP] = write_set_q
          && (write_index_q[SET_INDEX_W-1:0] == SET_INDEX_W'(word));
      assign load_value = (voted & ~write_mask[WIDTH-1:0])
          | (write_data_q[WIDTH-1:0] & write_mask[WIDTH-1:0]);
      assign set_voted[word] = WORD_W'(voted);

      dky_tmr_reg #(
        .WIDTH       (WIDTH),
        .RESET_VALUE ('0)
      ) u_tmr (
        .clk            (clk),
        .tmr_copy_clk   (copy_clk),
        .rst_n          (rst_n),
        .tmr_load       (group_load[GROUP]),
        .tmr_load_value (load_value),
        .tmr_scrub      (group_scrub[GROUP]),
        .tmr_voted      (voted),
        .tmr_mismatch   (group_mismatch[GROUP]),
        .tmr_copy_write (group_copy_write[GROUP])
      );
    end else begin : g_absent
      assign set_voted[word] = '0;
    end
  end

  logic [OF_TIME_MIN_W-1:0] time_min_load_value;

  assign group_load[GROUP_TIME_MIN] = write_time_min_q;
  assign time_min_load_value = (time_min_voted & ~write_mask[OF_TIME_MIN_W-1:0])
      | (write_data_q[OF_TIME_MIN_W-1:0] & write_mask[OF_TIME_MIN_W-1:0]);

  dky_tmr_reg #(
    .WIDTH       (OF_TIME_MIN_W),
    .RESET_VALUE (OF_TIME_MIN_W'(OF_TIME_MIN_RESET))
  ) u_time_min_tmr (
    .clk            (clk),
    .tmr_copy_clk   (copy_clk),
    .rst_n          (rst_n),
    .tmr_load       (group_load[GROUP_TIME_MIN]),
    .tmr_load_value (time_min_load_value),
    .tmr_scrub      (group_scrub[GROUP_TIME_MIN]),
    .tmr_voted      (time_min_voted),
    .tmr_mismatch   (group_mismatch[GROUP_TIME_MIN]),
    .tmr_copy_write (group_copy_write[GROUP_TIME_MIN])
  );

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

  // A write that meets the scrub of its own group loads all three copies and is no correction
  assign ofc_cfg_tmr_corrected = |(group_scrub & group_mismatch & ~group_load);

  // READ BACK
  assign ofc_cfg_coef_value = WORD_W'(coef_voted[cfg_ofc_index]);
  assign ofc_cfg_set_value = set_voted[cfg_ofc_index[SET_INDEX_W-1:0]];
  assign ofc_cfg_time_min_value = WORD_W'(time_min_voted);

  // ACTIVE OUTPUTS
  always_comb begin
    for (int set = 0; set < OF_SETS; set++) begin
      for (int tap = 0; tap < OF_TAPS; tap++) begin
        cfg_of_coef[set].a[tap] = coef_voted[2*OF_TAPS*set+tap];
        cfg_of_coef[set].b[tap] = coef_voted[2*OF_TAPS*set+OF_TAPS+tap];
      end
    end
  end

  always_comb begin
    cfg_of_set = '0;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      cfg_of_set[chan] = set_voted[chan/OF_SET_PER_WORD][OF_SET_W*(chan%OF_SET_PER_WORD)+:OF_SET_W];
    end
  end

  assign cfg_of_time_min = time_min_voted;

endmodule
