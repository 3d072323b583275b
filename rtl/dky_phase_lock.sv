// Boundary unit for the ADC strobe and fast commands, and the crossing phase counter.
module dky_phase_lock
  import dky_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  input  logic               adc_strobe,
  input  logic               fcmd_bcr,
  input  logic               fcmd_ecr,
  input  logic               fcmd_resync,
  input  logic               fcmd_cal,
  input  logic               fcmd_l1a,
  output logic [PHASE_W-1:0] pl_all_phase,
  output logic               pl_all_locked,
  output logic               pl_all_capture,
  output logic               pl_all_start,
  output logic               pl_tt_strobe_ok,
  output logic               pl_all_realign,
  output logic               pl_cfg_phase_error,
  output logic               pl_all_fcmd_bcr,
  output logic               pl_tt_fcmd_ecr,
  output logic               pl_all_fcmd_resync,
  output logic               pl_tt_fcmd_cal,
  output logic               pl_tt_fcmd_l1a
);

  localparam int GAP_W = 4;
  localparam logic [GAP_W-1:0] GAP_PERIOD = GAP_W'(SLOTS_PER_LANE);
  localparam logic [GAP_W-1:0] GAP_MAX = '1;
  localparam int ROW_W = 2;
  localparam logic [ROW_W-1:0] ROW_REALIGN = ROW_W'(2);  // stray strobes before the third

  logic               strobe_q;
  logic               fcmd_bcr_q;
  logic               fcmd_ecr_q;
  logic               fcmd_resync_q;
  logic               fcmd_cal_q;
  logic               fcmd_l1a_q;
  logic               lock_seen_q;
  logic [PHASE_W-1:0] phase_q;
  logic               start_q;
  logic [GAP_W-1:0]   stray_gap_q;
  logic [ROW_W-1:0]   stray_row_q;

  logic               phase_last;
  logic               strobe_first;
  logic               strobe_stray;
  logic               stray_in_row;
  logic               realign_now;
  logic               capture_now;

  // BOUNDARY REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_q <= 1'b0;
      fcmd_bcr_q <= 1'b0;
      fcmd_ecr_q <= 1'b0;
      fcmd_resync_q <= 1'b0;
      fcmd_cal_q <= 1'b0;
      fcmd_l1a_q <= 1'b0;
    end else begin
      strobe_q <= adc_strobe;
      fcmd_bcr_q <= fcmd_bcr;
      fcmd_ecr_q <= fcmd_ecr;
      fcmd_resync_q <= fcmd_resync;
      fcmd_cal_q <= fcmd_cal;
      fcmd_l1a_q <= fcmd_l1a;
    end
  end

  // STROBE CLASSES
  assign phase_last = (phase_q == PHASE_W'(PHASE_LAST));
  assign strobe_first = strobe_q && !lock_seen_q;
  assign strobe_stray = strobe_q && lock_seen_q && !phase_last;
  assign stray_in_row = (stray_row_q != '0) && (stray_gap_q == GAP_PERIOD);
  assign realign_now = strobe_stray && stray_in_row && (stray_row_q == ROW_REALIGN);
  assign capture_now = (lock_seen_q && phase_last) || strobe_first || realign_now;

  // LOCK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_seen_q <= 1'b0;
    end else if (strobe_first) begin
      lock_seen_q <= 1'b1;
    end
  end

  // PHASE COUNTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (capture_now) begin
      phase_q <= '0;
    end else if (lock_seen_q) begin
      phase_q <= phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= capture_now;
    end
  end

  // STRAY STROBE ROW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_gap_q <= GAP_MAX;
    end else if (strobe_stray) begin
      stray_gap_q <= GAP_W'(1);
    end else if (stray_gap_q != GAP_MAX) begin
      stray_gap_q <= stray_gap_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_row_q <= '0;
    end else if (strobe_q) begin
      if (!strobe_stray || realign_now) begin
        stray_row_q <= '0;
      end else if (stray_in_row) begin
        stray_row_q <= stray_row_q + 1'b1;
      end else begin
        stray_row_q <= ROW_W'(1);
      end
    end
  end

  // OUTPUTS
  assign pl_all_phase = phase_q;
  assign pl_all_locked = lock_seen_q;
  assign pl_all_capture = capture_now;
  assign pl_all_start = start_q;
  assign pl_tt_strobe_ok = capture_now && strobe_q;
  assign pl_all_realign = realign_now;
  assign pl_cfg_phase_error = strobe_stray;
  assign pl_all_fcmd_bcr = fcmd_bcr_q;
  assign pl_tt_fcmd_ecr = fcmd_ecr_q;
  assign pl_all_fcmd_resync = fcmd_resync_q;
  assign pl_tt_fcmd_cal = fcmd_cal_q;
  assign pl_tt_fcmd_l1a = fcmd_l1a_q;

endmodule
