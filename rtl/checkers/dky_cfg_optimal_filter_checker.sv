// Assertions for dky_cfg_optimal_filter.
module dky_cfg_optimal_filter_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  parameter int NUM_GROUPS   = 73
) (
  input logic                                      clk,
  input logic                                      rst_n,
  input logic                                      cfg_ofc_coef_write,
  input logic                                      cfg_ofc_set_write,
  input logic                                      cfg_ofc_time_min_write,
  input logic                                      write_coef_q,
  input logic                                      write_set_q,
  input logic                                      write_time_min_q,
  input logic [OF_WORD_INDEX_W-1:0]                write_index_q,
  input logic [APB_DATA_W-1:0]                     write_data_q,
  input logic [APB_DATA_W-1:0]                     write_mask,
  input logic [OF_SETS*2*OF_TAPS-1:0][OF_COEF_W-1:0] coef_voted,
  input logic [OF_SET_WORDS_MAX-1:0][APB_DATA_W-1:0] set_voted,
  input logic [OF_TIME_MIN_W-1:0]                  time_min_voted,
  input logic [NUM_GROUPS-1:0]                     group_load,
  input logic [NUM_GROUPS-1:0]                     group_scrub,
  input logic [NUM_GROUPS-1:0][2:0]                group_copy_write,
  input logic                                      ofc_cfg_tmr_corrected,
  input of_coef_table_t                            cfg_of_coef,
  input of_set_table_t                             cfg_of_set,
  input logic [OF_TIME_MIN_W-1:0]                  cfg_of_time_min
);

  localparam int SET_INDEX_W = $clog2(OF_SET_WORDS_MAX);
  localparam int SET_WORDS = (NUM_CHANNELS + OF_SET_PER_WORD - 1) / OF_SET_PER_WORD;

  logic [2:0]            copy_enable;
  logic                  write_any;
  logic                  write_any_q;
  logic [APB_DATA_W-1:0] set_field_mask;

  always_comb begin
    copy_enable = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      copy_enable |= group_copy_write[group];
    end
  end

  assign write_any = cfg_ofc_coef_write || cfg_ofc_set_write || cfg_ofc_time_min_write;
  assign write_any_q = write_coef_q || write_set_q || write_time_min_q;

  // Bits of OF_SET_k that belong to channels of the build
  always_comb begin
    set_field_mask = '0;
    for (int chan = 0; chan < OF_SET_PER_WORD; chan++) begin
      if (OF_SET_PER_WORD * int'(write_index_q[SET_INDEX_W-1:0]) + chan < NUM_CHANNELS) begin
        set_field_mask[OF_SET_W*chan+:OF_SET_W] = '1;
      end
    end
  end

  // WRITES
  one_write_at_a_time: assert property (
    @(posedge clk) disable iff (!rst_n)
    $onehot0({cfg_ofc_coef_write, cfg_ofc_set_write, cfg_ofc_time_min_write})
  );

  set_write_in_build: assert property (
    @(posedge clk) disable iff (!rst_n)
    write_set_q |-> (int'(write_index_q) < SET_WORDS)
  );

  // A taken write lands one edge later, at the end of its access, with its byte lanes only
  logic                             check_coef_q;
  logic                             check_set_q;
  logic                             check_time_min_q;
  logic [OF_WORD_INDEX_W-1:0]       check_index_q;
  logic [APB_DATA_W-1:0]            check_value_q;
  logic [OF_COEF_W-1:0]             coef_expect;
  logic [APB_DATA_W-1:0]            set_expect;
  logic [OF_TIME_MIN_W-1:0]         time_min_expect;

  assign coef_expect = (coef_voted[write_index_q] & ~write_mask[OF_COEF_W-1:0])
      | (write_data_q[OF_COEF_W-1:0] & write_mask[OF_COEF_W-1:0]);
  assign set_expect = (set_voted[write_index_q[SET_INDEX_W-1:0]] & ~(write_mask & set_field_mask))
      | (write_data_q & write_mask & set_field_mask);
  assign time_min_expect = (time_min_voted & ~write_mask[OF_TIME_MIN_W-1:0])
      | (write_data_q[OF_TIME_MIN_W-1:0] & write_mask[OF_TIME_MIN_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_coef_q <= 1'b0;
      check_set_q <= 1'b0;
      check_time_min_q <= 1'b0;
      check_index_q <= '0;
      check_value_q <= '0;
    end else begin
      check_coef_q <= write_coef_q;
      check_set_q <= write_set_q;
      check_time_min_q <= write_time_min_q;
      check_index_q <= write_index_q;
      if (write_coef_q) begin
        check_value_q <= APB_DATA_W'(coef_expect);
      end else if (write_set_q) begin
        check_value_q <= set_expect;
      end else begin
        check_value_q <= APB_DATA_W'(time_min_expect);
      end
    end
  end

  coef_write_lands: assert property (
    @(posedge clk) disable iff (!rst_n)
    check_coef_q |-> APB_DATA_W'(coef_voted[check_index_q]) == check_value_q
  );

  set_write_lands: assert property (
    @(posedge clk) disable iff (!rst_n)
    check_set_q |-> set_voted[check_index_q[SET_INDEX_W-1:0]] == check_value_q
  );

  time_min_write_lands: assert property (
    @(posedge clk) disable iff (!rst_n)
    check_time_min_q |-> APB_DATA_W'(time_min_voted) == check_value_q
  );

  // Only the written word changes
  coef_write_touches_one_word: assert property (
    @(posedge clk) disable iff (!rst_n)
    write_coef_q |=> ($stable(set_voted) && $stable(time_min_voted))
  );

  set_write_touches_one_word: assert property (
    @(posedge clk) disable iff (!rst_n)
    write_set_q |=> ($stable(coef_voted) && $stable(time_min_voted))
  );

  time_min_write_touches_one_word: assert property (
    @(posedge clk) disable iff (!rst_n)
    write_time_min_q |=> ($stable(coef_voted) && $stable(set_voted))
  );

  // The copies themselves can be upset by a testbench, so the vote is what is checked.
  // A scrub writes the vote, so only a taken write changes it.
  tables_still_without_write: assert property (
    @(posedge clk) disable iff (!rst_n)
    !write_any_q |=> ($stable(cfg_of_coef) && $stable(cfg_of_set) && $stable(cfg_of_time_min))
  );

  tables_still_while_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    (copy_enable != '1) |=> ($stable(cfg_of_coef) && $stable(cfg_of_set)
        && $stable(cfg_of_time_min))
  );

  write_held_one_cycle: assert property (
    @(posedge clk) disable iff (!rst_n)
    write_any |=> write_any_q
  );

  // SCRUB
  one_group_scrubbed: assert property (
    @(posedge clk) disable iff (!rst_n)
    $onehot(group_scrub)
  );

  // A write that meets the scrub of its group is no correction
  write_wins_over_scrub: assert property (
    @(posedge clk) disable iff (!rst_n)
    ((group_load & group_scrub) != '0) |-> !ofc_cfg_tmr_corrected
  );

  // ABSENT CHANNELS
  if (NUM_CHANNELS < MAX_CHANNELS) begin : g_absent
    absent_channels_read_zero: assert property (
      @(posedge clk) disable iff (!rst_n)
      (cfg_of_set >> (OF_SET_W * NUM_CHANNELS)) == '0
    );

    absent_words_read_zero: assert property (
      @(posedge clk) disable iff (!rst_n)
      (set_voted >> (APB_DATA_W * SET_WORDS)) == '0
    );
  end

endmodule

bind dky_cfg_optimal_filter dky_cfg_optimal_filter_checker #(
  .NUM_CHANNELS (NUM_CHANNELS),
  .NUM_GROUPS   (NUM_GROUPS)
) u_checker (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .cfg_ofc_coef_write     (cfg_ofc_coef_write),
  .cfg_ofc_set_write      (cfg_ofc_set_write),
  .cfg_ofc_time_min_write (cfg_ofc_time_min_write),
  .write_coef_q           (write_coef_q),
  .write_set_q            (write_set_q),
  .write_time_min_q       (write_time_min_q),
  .write_index_q          (write_index_q),
  .write_data_q           (write_data_q),
  .write_mask             (write_mask),
  .coef_voted             (coef_voted),
  .set_voted              (set_voted),
  .time_min_voted         (time_min_voted),
  .group_load             (group_load),
  .group_scrub            (group_scrub),
  .group_copy_write       (group_copy_write),
  .ofc_cfg_tmr_corrected  (ofc_cfg_tmr_corrected),
  .cfg_of_coef            (cfg_of_coef),
  .cfg_of_set             (cfg_of_set),
  .cfg_of_time_min        (cfg_of_time_min)
);
