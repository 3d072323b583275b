// Commit sequencing: finds crossing B and pulses the eight copy stages.
module dky_commit_ctrl
  import dky_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic [PHASE_W-1:0]       pl_commit_phase,
  input  logic                     pl_commit_locked,
  input  logic                     pl_commit_start,
  input  logic [BCID_W-1:0]        tt_commit_bcid,
  input  logic [BCID_W-1:0]        cfg_commit_orbit_len,
  input  logic                     cfg_commit_request,
  output logic                     commit_cfg_pending,
  output logic                     commit_cfg_done,
  output logic [COMMIT_STAGES-1:0] commit_all_stage
);

  localparam int STAGE_W = $clog2(COMMIT_STAGES);
  localparam logic [STAGE_W-1:0] STAGE_LAST = STAGE_W'(COMMIT_STAGES - 1);
  localparam int ARM_W = 2;
  // The write completes in the cycle after the request, and B must start two
  // cycles after that.
  localparam logic [ARM_W-1:0] ARM_CYCLES = ARM_W'(2);
  localparam int SEEK_W = BCID_W + 1;

  typedef enum logic [1:0] {
    COMMIT_IDLE   = 2'd0,
    COMMIT_SEEK   = 2'd1,
    COMMIT_COPY   = 2'd2,
    COMMIT_DRAIN  = 2'd3
  } commit_state_e;

  commit_state_e      state_q;
  logic [ARM_W-1:0]   arm_q;
  logic [STAGE_W-1:0] stage_q;
  logic [SEEK_W-1:0]  seek_left_q;   // candidate crossings before the limit
  logic               seek_unlocked;
  logic               seek_candidate;
  logic               seek_found;
  logic               stage_step;

  // STAGE EVENTS
  assign seek_unlocked = (state_q == COMMIT_SEEK) && !pl_commit_locked;
  assign seek_candidate = (state_q == COMMIT_SEEK)
      && pl_commit_locked
      && pl_commit_start
      && (arm_q == '0);
  assign seek_found = seek_candidate && (tt_commit_bcid == '0 || seek_left_q == '0);
  assign stage_step = (state_q == COMMIT_COPY) && pl_commit_start;

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= COMMIT_IDLE;
    end else begin
      unique case (state_q)
        COMMIT_IDLE: begin
          if (cfg_commit_request) begin
            state_q <= COMMIT_SEEK;
          end
        end
        COMMIT_SEEK: begin
          if (seek_unlocked) begin
            state_q <= COMMIT_IDLE;
          end else if (seek_found) begin
            state_q <= COMMIT_COPY;
          end
        end
        COMMIT_COPY: begin
          if (stage_step && stage_q == STAGE_LAST) begin
            state_q <= COMMIT_DRAIN;
          end
        end
        COMMIT_DRAIN: begin
          if (pl_commit_start || pl_commit_phase == PHASE_W'(PHASE_LAST)) begin
            state_q <= COMMIT_IDLE;
          end
        end
        default: begin
          state_q <= COMMIT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q <= '0;
    end else if (cfg_commit_request) begin
      arm_q <= ARM_CYCLES;
    end else if (arm_q != '0) begin
      arm_q <= arm_q - 1'b1;
    end
  end

  // BCR or RESYNC commands can keep the BCID from ever reaching 0, so B is taken
  // 2 * ORBIT_LEN candidates after the first one at the latest.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seek_left_q <= '0;
    end else if (cfg_commit_request) begin
      seek_left_q <= {cfg_commit_orbit_len, 1'b0};
    end else if (seek_candidate) begin
      seek_left_q <= seek_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (seek_found) begin
      stage_q <= STAGE_W'(1);
    end else if (stage_step) begin
      stage_q <= stage_q + 1'b1;
    end
  end

  // OUTPUTS
  always_comb begin
    commit_all_stage = '0;
    if (seek_unlocked) begin
      commit_all_stage = '1;
    end else if (seek_found) begin
      commit_all_stage[0] = 1'b1;
    end else if (stage_step) begin
      commit_all_stage[stage_q] = 1'b1;
    end
  end

  assign commit_cfg_pending = (state_q != COMMIT_IDLE);
  assign commit_cfg_done = seek_unlocked || (stage_step && stage_q == STAGE_LAST);

endmodule
