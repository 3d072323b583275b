// Input capture of the minimum build driven by the phase counter, as connected in the top level.
module dky_capture_phase_env
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 32,
  localparam int NUM_LANES = num_lanes(NUM_CHANNELS)
) (
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  logic                                      test_mode,
  input  logic                                      adc_strobe,
  input  logic [NUM_CHANNELS*SAMPLE_W-1:0]          adc_sample,
  input  logic                                      fcmd_bcr,
  input  logic                                      fcmd_resync,
  input  xing_info_t                                tt_ic_xing,
  input  logic                                      tt_ic_skip_natural,
  input  logic                                      tt_ic_skip_preset,
  input  lane_global_cfg_t                          cfg_ic_global,
  input  logic [NUM_SHADOW-1:0][SAMPLE_W-1:0]       st_ic_shadow_sample,
  input  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0]  lane_ic_mask,
  output lane_sample_t [NUM_LANES-1:0]              ic_lane_sample,
  output logic [NUM_LANES-1:0]                      ic_lane_enable
);

  logic [PHASE_W-1:0] pl_ic_phase;
  logic               pl_ic_locked;
  logic               pl_ic_capture;
  logic               pl_ic_start;
  logic               pl_ic_strobe_ok;
  logic               pl_ic_fcmd_bcr;
  logic               pl_ic_fcmd_resync;

  /* verilator lint_off PINCONNECTEMPTY */
  dky_phase_lock u_phase_lock (
    .clk                (clk),
    .rst_n              (rst_n),
    .adc_strobe         (adc_strobe),
    .fcmd_bcr           (fcmd_bcr),
    .fcmd_ecr           (1'b0),
    .fcmd_resync        (fcmd_resync),
    .fcmd_cal           (1'b0),
    .fcmd_l1a           (1'b0),
    .pl_all_phase       (pl_ic_phase),
    .pl_all_locked      (pl_ic_locked),
    .pl_all_capture     (pl_ic_capture),
    .pl_all_start       (pl_ic_start),
    .pl_tt_strobe_ok    (pl_ic_strobe_ok),
    .pl_all_realign     (),
    .pl_cfg_phase_error (),
    .pl_all_fcmd_bcr    (pl_ic_fcmd_bcr),
    .pl_tt_fcmd_ecr     (),
    .pl_all_fcmd_resync (pl_ic_fcmd_resync),
    .pl_tt_fcmd_cal     (),
    .pl_tt_fcmd_l1a     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  dky_input_capture #(
    .NUM_CHANNELS (NUM_CHANNELS)
  ) u_input_capture (
    .clk                 (clk),
    .rst_n               (rst_n),
    .test_mode           (test_mode),
    .adc_sample          (adc_sample),
    .pl_ic_phase         (pl_ic_phase),
    .pl_ic_capture       (pl_ic_capture),
    .pl_ic_start         (pl_ic_start),
    .pl_ic_locked        (pl_ic_locked),
    .pl_ic_strobe_ok     (pl_ic_strobe_ok),
    .pl_ic_fcmd_bcr      (pl_ic_fcmd_bcr),
    .pl_ic_fcmd_resync   (pl_ic_fcmd_resync),
    .tt_ic_xing          (tt_ic_xing),
    .tt_ic_skip_natural  (tt_ic_skip_natural),
    .tt_ic_skip_preset   (tt_ic_skip_preset),
    .cfg_ic_global       (cfg_ic_global),
    .st_ic_shadow_sample (st_ic_shadow_sample),
    .lane_ic_mask        (lane_ic_mask),
    .ic_lane_sample      (ic_lane_sample),
    .ic_lane_enable      (ic_lane_enable)
  );

endmodule
