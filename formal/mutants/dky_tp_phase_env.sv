// Trigger-primitive unit of the minimum build timed by the phase counter, as connected in the top level.
module dky_tp_phase_env
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 32,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               test_mode,
  input  logic               adc_strobe,
  input  xing_info_t         xing_next,
  input  tp_cfg_t            cfg_tp_cfg,
  input  lane_tp_t           lane_tp_contrib[NUM_LANES],
  output logic [LINK_W-1:0]  tp_data,
  output logic               tp_valid,
  output logic               tp_first
);

  logic [PHASE_W-1:0] pl_tp_phase;
  logic               pl_tp_capture;
  logic               pl_tp_start;
  logic               pl_tp_realign;
  xing_info_t         tt_tp_xing;

  /* verilator lint_off PINCONNECTEMPTY */
  dky_phase_lock u_phase_lock (
    .clk                (clk),
    .rst_n              (rst_n),
    .adc_strobe         (adc_strobe),
    .fcmd_bcr           (1'b0),
    .fcmd_ecr           (1'b0),
    .fcmd_resync        (1'b0),
    .fcmd_cal           (1'b0),
    .fcmd_l1a           (1'b0),
    .pl_all_phase       (pl_tp_phase),
    .pl_all_locked      (),
    .pl_all_capture     (pl_tp_capture),
    .pl_all_start       (pl_tp_start),
    .pl_tt_strobe_ok    (),
    .pl_all_realign     (pl_tp_realign),
    .pl_cfg_phase_error (),
    .pl_all_fcmd_bcr    (),
    .pl_tt_fcmd_ecr     (),
    .pl_all_fcmd_resync (),
    .pl_tt_fcmd_cal     (),
    .pl_tt_fcmd_l1a     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The crossing record changes only at a capture, as the trigger timing's does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_tp_xing <= '0;
    end else if (pl_tp_capture) begin
      tt_tp_xing <= xing_next;
    end
  end

  dky_trigger_primitive #(
    .NUM_CHANNELS (NUM_CHANNELS)
  ) u_trigger_primitive (
    .clk             (clk),
    .rst_n           (rst_n),
    .test_mode       (test_mode),
    .pl_tp_phase     (pl_tp_phase),
    .pl_tp_capture   (pl_tp_capture),
    .pl_tp_start     (pl_tp_start),
    .pl_tp_realign   (pl_tp_realign),
    .tt_tp_xing      (tt_tp_xing),
    .cfg_tp_cfg      (cfg_tp_cfg),
    .lane_tp_contrib (lane_tp_contrib),
    .tp_data         (tp_data),
    .tp_valid        (tp_valid),
    .tp_first        (tp_first)
  );

endmodule
