// Pedestal tracker with its update slot held to the phases of a lane, as the lane drives it.
module dky_tracker_slot_env
  import dky_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        test_mode,
  input  logic                        pt_start_valid,
  input  logic [SLOT_W-1:0]           pt_start_slot,
  input  logic                        pt_rd_valid,
  input  logic [SLOT_W-1:0]           pt_rd_slot,
  output logic [ACC_W-1:0]            pt_rd_acc,
  output logic [NOISE_W-1:0]          pt_rd_noise,
  output logic                        pt_rd_acquiring,
  output logic                        pt_rd_pending,
  input  logic                        pt_upd_valid,
  input  logic [SLOT_W-1:0]           pt_upd_slot,
  input  logic [SLOTS_PER_LANE-1:0]   pt_upd_select,
  input  logic [Y_W-1:0]              pt_upd_y,
  input  logic                        pt_upd_prime,
  input  logic                        pt_upd_gate,
  input  logic                        pt_upd_over,
  input  logic                        pt_upd_saturated,
  input  logic                        pt_upd_masked,
  input  logic                        pt_upd_skip,
  input  logic                        pt_upd_restart,
  input  logic                        pt_upd_start,
  input  logic [K_W-1:0]              pt_upd_k,
  input  logic [NOISE_W-1:0]          pt_upd_noise_default,
  input  logic [SLOTS_PER_LANE-1:0]   pt_load_cut,
  input  logic [SLOTS_PER_LANE-1:0]   pt_restart_cut,
  input  logic [SLOTS_PER_LANE-1:0]   pt_start_cut,
  input  logic [SLOT_W-1:0]           pt_rb_slot,
  output logic [ACC_W-1:0]            pt_rb_acc,
  output logic [NOISE_W-1:0]          pt_rb_noise,
  output logic                        pt_rb_acquiring,
  output logic [ACC_W-1:0]            pt_last_acc
);

  // The lane loads the update slot only from a phase, 0 to PHASE_LAST
  logic [SLOT_W-1:0] upd_slot;

  assign upd_slot = (pt_upd_slot > SLOT_W'(PHASE_LAST)) ? SLOT_W'(PHASE_LAST) : pt_upd_slot;

  dky_pedestal_tracker u_pedestal_tracker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .test_mode            (test_mode),
    .pt_start_valid       (pt_start_valid),
    .pt_start_slot        (pt_start_slot),
    .pt_rd_valid          (pt_rd_valid),
    .pt_rd_slot           (pt_rd_slot),
    .pt_rd_acc            (pt_rd_acc),
    .pt_rd_noise          (pt_rd_noise),
    .pt_rd_acquiring      (pt_rd_acquiring),
    .pt_rd_pending        (pt_rd_pending),
    .pt_upd_valid         (pt_upd_valid),
    .pt_upd_slot          (upd_slot),
    .pt_upd_select        (pt_upd_select),
    .pt_upd_y             (pt_upd_y),
    .pt_upd_prime         (pt_upd_prime),
    .pt_upd_gate          (pt_upd_gate),
    .pt_upd_over          (pt_upd_over),
    .pt_upd_saturated     (pt_upd_saturated),
    .pt_upd_masked        (pt_upd_masked),
    .pt_upd_skip          (pt_upd_skip),
    .pt_upd_restart       (pt_upd_restart),
    .pt_upd_start         (pt_upd_start),
    .pt_upd_k             (pt_upd_k),
    .pt_upd_noise_default (pt_upd_noise_default),
    .pt_load_cut          (pt_load_cut),
    .pt_restart_cut       (pt_restart_cut),
    .pt_start_cut         (pt_start_cut),
    .pt_rb_slot           (pt_rb_slot),
    .pt_rb_acc            (pt_rb_acc),
    .pt_rb_noise          (pt_rb_noise),
    .pt_rb_acquiring      (pt_rb_acquiring),
    .pt_last_acc          (pt_last_acc)
  );

endmodule
