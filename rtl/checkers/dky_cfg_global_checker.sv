// Assertions for dky_cfg_global.
module dky_cfg_global_checker
  import dky_pkg::*;
#(
  parameter int NUM_STAGED = GLOBAL_STAGED,
  parameter int NUM_GROUPS = 9
) (
  input logic                                   clk,
  input logic                                   rst_n,
  input logic                                   cfg_glb_write,
  /* verilator lint_off UNUSEDSIGNAL */  // stages of the trigger-primitive settings only
  input logic [COMMIT_STAGES-1:0]               cfg_glb_commit_stage,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                                   cfg_glb_commit_done,
  input logic [NUM_STAGED-1:0][APB_DATA_W-1:0]  staged_q,
  input logic [NUM_STAGED-1:0]                  dirty_q,
  input logic [NUM_GROUPS-1:0][2:0]             group_copy_write,
  input run_mode_e                              cfg_all_mode,
  input lane_global_cfg_t                       cfg_all_global,
  input trig_cfg_t                              cfg_tt_trig,
  input tp_cfg_t                                cfg_tp_cfg
);

  localparam int STAGED_TP_CTRL = 16;
  localparam int STAGED_TP_THRESHOLD = 17;
  localparam int STAGED_OF_CTRL = 18;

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
    !cfg_glb_write |=> $stable(staged_q)
  );

  dirty_still_while_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    !(cfg_glb_write || cfg_glb_commit_done) |=> $stable(dirty_q)
  );

  // The copies themselves can be upset by a testbench, so the vote is what
  // is checked. A load opens all three clocks, and a scrub writes the vote.
  active_still_while_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    (copy_enable != '1) |=> ($stable(cfg_all_mode) && $stable(cfg_all_global)
        && $stable(cfg_tt_trig) && $stable(cfg_tp_cfg))
  );

  // TRIGGER-PRIMITIVE SETTINGS
  // Each active copy changes only at the edge that ends its own stage pulse
  tp_threshold_at_stage_0: assert property (
    @(posedge clk) disable iff (!rst_n)
    !cfg_glb_commit_stage[0] |=> $stable(cfg_all_global.tp_threshold)
  );

  tp_enable_at_stage_0: assert property (
    @(posedge clk) disable iff (!rst_n)
    !cfg_glb_commit_stage[0] |=> $stable(cfg_tt_trig.tp_enable)
  );

  tp_shift_at_stage_0: assert property (
    @(posedge clk) disable iff (!rst_n)
    !cfg_glb_commit_stage[0] |=> $stable(cfg_tp_cfg)
  );

  // Once a commit ends, every active copy holds the staged value it committed
  tp_active_after_commit: assert property (
    @(posedge clk) disable iff (!rst_n)
    cfg_glb_commit_done |=>
      cfg_all_global.tp_threshold == $past(staged_q[STAGED_TP_THRESHOLD][TP_THRESHOLD_W-1:0])
      && cfg_tt_trig.tp_enable == $past(staged_q[STAGED_TP_CTRL][0])
      && cfg_tp_cfg.shift == $past(staged_q[STAGED_TP_CTRL][6:4])
  );

  // OPTIMAL-FILTER SETTING
  of_ctrl_at_stage_0: assert property (
    @(posedge clk) disable iff (!rst_n)
    !cfg_glb_commit_stage[0] |=> ($stable(cfg_tt_trig.of_enable)
        && $stable(cfg_tt_trig.of_records_only))
  );

  of_ctrl_active_after_commit: assert property (
    @(posedge clk) disable iff (!rst_n)
    cfg_glb_commit_done |=>
      cfg_tt_trig.of_enable == $past(staged_q[STAGED_OF_CTRL][0])
      && cfg_tt_trig.of_records_only == $past(staged_q[STAGED_OF_CTRL][1])
  );

  // The capture-time copy of DECIM and the pedestal copy agree once a commit ends
  decim_copies_agree: assert property (
    @(posedge clk) disable iff (!rst_n)
    cfg_glb_commit_done |=> cfg_tt_trig.ped_decim == cfg_all_global.ped_decim
  );

endmodule

bind dky_cfg_global dky_cfg_global_checker #(
  .NUM_STAGED           (NUM_STAGED),
  .NUM_GROUPS           (NUM_GROUPS)
) u_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .cfg_glb_write        (cfg_glb_write),
  .cfg_glb_commit_stage (cfg_glb_commit_stage),
  .cfg_glb_commit_done  (cfg_glb_commit_done),
  .staged_q             (staged_q),
  .dirty_q              (dirty_q),
  .group_copy_write     (group_copy_write),
  .cfg_all_mode         (cfg_all_mode),
  .cfg_all_global       (cfg_all_global),
  .cfg_tt_trig          (cfg_tt_trig),
  .cfg_tp_cfg           (cfg_tp_cfg)
);
