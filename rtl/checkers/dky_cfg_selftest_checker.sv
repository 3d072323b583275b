// Assertions for dky_cfg_selftest.
module dky_cfg_selftest_checker
  import dky_pkg::*;
#(
  parameter int NUM_SHAPE_WORDS = 64,
  parameter int NUM_GROUPS      = ST_WORDS + 64
) (
  input logic                                       clk,
  input logic                                       rst_n,
  input logic                                       cfg_stc_word_write,
  input logic                                       cfg_stc_shape_write,
  input logic                                       cfg_stc_commit_load,
  input logic                                       cfg_stc_commit_done,
  input logic [ST_WORDS-1:0][APB_DATA_W-1:0]        staged_words,
  input logic [NUM_SHAPE_WORDS-1:0][SAMPLE_W-1:0]   staged_shapes,
  input logic [ST_WORDS-1:0]                        word_dirty,
  input logic [NUM_SHAPE_WORDS-1:0]                 shape_dirty,
  input logic [NUM_GROUPS-1:0][2:0]                 group_copy_write,
  input st_cfg_t                                    cfg_st_cfg,
  input st_shape_table_t                            cfg_st_shapes
);

  logic [2:0] copy_enable;

  always_comb begin
    copy_enable = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      copy_enable |= group_copy_write[group];
    end
  end

  // GATED STATE
  staged_still_while_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    !(cfg_stc_word_write || cfg_stc_shape_write) |=> ($stable(staged_words)
        && $stable(staged_shapes))
  );

  dirty_still_while_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    !(cfg_stc_word_write || cfg_stc_shape_write || cfg_stc_commit_done) |=>
        ($stable(word_dirty) && $stable(shape_dirty))
  );

  // The copies themselves can be upset by a testbench, so the vote is what
  // is checked. A load opens all three clocks, and a scrub writes the vote.
  active_still_while_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    (copy_enable != '1) |=> ($stable(cfg_st_cfg) && $stable(cfg_st_shapes))
  );

  // COMMIT
  // The active copies change only at stage 0 of a commit
  active_changes_at_stage_zero: assert property (
    @(posedge clk) disable iff (!rst_n)
    !cfg_stc_commit_load |=> ($stable(cfg_st_cfg) && $stable(cfg_st_shapes))
  );

endmodule

bind dky_cfg_selftest dky_cfg_selftest_checker #(
  .NUM_SHAPE_WORDS (NUM_SHAPE_WORDS),
  .NUM_GROUPS      (NUM_GROUPS)
) u_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .cfg_stc_word_write  (cfg_stc_word_write),
  .cfg_stc_shape_write (cfg_stc_shape_write),
  .cfg_stc_commit_load (cfg_stc_commit_load),
  .cfg_stc_commit_done (cfg_stc_commit_done),
  .staged_words        (staged_words),
  .staged_shapes       (staged_shapes),
  .word_dirty          (word_dirty),
  .shape_dirty         (shape_dirty),
  .group_copy_write    (group_copy_write),
  .cfg_st_cfg          (cfg_st_cfg),
  .cfg_st_shapes       (cfg_st_shapes)
);
