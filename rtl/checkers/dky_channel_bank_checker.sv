// Assertions for dky_channel_bank.
// Checkers watch a few fields of shared structs, so unused bits are expected here
/* verilator lint_off UNUSEDSIGNAL */
module dky_channel_bank_checker
  import dky_pkg::*;
#(
  parameter int LANE_INDEX = 0,
  parameter int MAP_BITS   = 64
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic [COMMIT_STAGES-1:0] cfg_bank_commit_stage,
  input cfg_bus_req_t             cfg_bank_req,
  input cfg_bus_rsp_t             bank_cfg_rsp,
  input logic                     map_commit,
  input logic [PHASE_W-1:0]       pl_bank_phase,
  input logic                     pl_bank_realign,
  input logic                     lane_bank_map_skip,
  input logic                     map_enable,
  input logic                     staged_enable,
  input logic [SLOTS_PER_LANE-1:0][2:0]            cfg_copy_write,
  input logic [SLOTS_PER_LANE-1:0][2:0]            map_copy_write,
  input chan_cfg_t [SLOTS_PER_LANE-1:0]            staged_cfg,
  input logic [SLOTS_PER_LANE-1:0][MAP_BITS-1:0]   staged_map,
  input chan_cfg_t [SLOTS_PER_LANE-1:0]            active_cfg,
  input logic [SLOTS_PER_LANE-1:0][MAP_BITS-1:0]   active_map,
  input chan_map_t                                 bank_nk_map
);

  logic       request_here;
  logic [2:0] copy_enable;

  always_comb begin
    copy_enable = '0;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      copy_enable |= cfg_copy_write[slot] | map_copy_write[slot];
    end
  end

  assign request_here = cfg_bank_req.valid && cfg_bank_req.lane == LANE_W'(LANE_INDEX);

  // Exactly CFGBUS_LATENCY cycles, for reads and writes
  answer_in_time: assert property (
    @(posedge clk) disable iff (!rst_n)
    request_here |-> ##CFGBUS_LATENCY bank_cfg_rsp.valid
  );

  answer_only_to_request: assert property (
    @(posedge clk) disable iff (!rst_n)
    bank_cfg_rsp.valid |-> $past(request_here, CFGBUS_LATENCY)
  );

  // The map copy is made at phase 9 of the stage-3 period, or on stage 4 itself
  map_copy_timing: assert property (
    @(posedge clk) disable iff (!rst_n)
    map_commit && !cfg_bank_commit_stage[4] |-> pl_bank_phase == PHASE_W'(PHASE_LAST - 1)
      && $past(cfg_bank_commit_stage[3], PHASE_LAST - 1)
  );

  // CHANNEL TP_ENABLE
  logic [SLOTS_PER_LANE-1:0] active_tp_enable;
  logic                      ctrl_read_s1;
  logic                      ctrl_read_s2;
  logic [SLOT_W-1:0]         ctrl_slot_s1;
  logic                      ctrl_tp_enable_s2;

  always_comb begin
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      active_tp_enable[slot] = active_cfg[slot].tp_enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_read_s1 <= 1'b0;
      ctrl_read_s2 <= 1'b0;
      ctrl_slot_s1 <= '0;
      ctrl_tp_enable_s2 <= 1'b0;
    end else begin
      ctrl_read_s1 <= request_here && !cfg_bank_req.write && cfg_bank_req.field == FIELD_CTRL;
      ctrl_read_s2 <= ctrl_read_s1;
      ctrl_slot_s1 <= cfg_bank_req.slot;
      ctrl_tp_enable_s2 <= (int'(ctrl_slot_s1) < SLOTS_PER_LANE)
          && staged_cfg[ctrl_slot_s1].tp_enable;
    end
  end

  tp_enable_at_stage_0: assert property (
    @(posedge clk) disable iff (!rst_n)
    !cfg_bank_commit_stage[0] |=> $stable(active_tp_enable)
  );

  ctrl_reads_staged_tp_enable: assert property (
    @(posedge clk) disable iff (!rst_n)
    ctrl_read_s2 |-> bank_cfg_rsp.rdata[2] == ctrl_tp_enable_s2
  );

  // NEIGHBOUR MAP OUTPUT
  // Outside a commit a period starts with the active entries of slot 0, after
  // a realigning strobe as after phase 10, unless the crossing of that slot 0 was
  // skipped. After stage 4 the entries of slot 1 are the active ones, whether
  // the early copy was made or not.
  logic map_window_q;  // from stage 3 to stage 4
  logic map_is_first;
  logic map_is_second;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_window_q <= 1'b0;
    end else if (cfg_bank_commit_stage[3] || cfg_bank_commit_stage[4]) begin
      map_window_q <= cfg_bank_commit_stage[3] && !cfg_bank_commit_stage[4];
    end
  end

  always_comb begin
    map_is_first = 1'b1;
    map_is_second = 1'b1;
    for (int entry = 0; entry < MAP_BITS / MAP_W; entry++) begin
      if (bank_nk_map[entry] != active_map[0][entry*MAP_W+:MAP_W]) begin
        map_is_first = 1'b0;
      end
      if (bank_nk_map[entry] != active_map[1][entry*MAP_W+:MAP_W]) begin
        map_is_second = 1'b0;
      end
    end
  end

  map_slot0_at_start: assert property (
    @(posedge clk) disable iff (!rst_n)
    ($past(pl_bank_realign) || ($past(pl_bank_phase) == PHASE_W'(PHASE_LAST) && !$past(lane_bank_map_skip)))
      && !$past(map_window_q) && !$past(cfg_bank_commit_stage[3]) |-> map_is_first
  );

  map_slot1_after_stage4: assert property (
    @(posedge clk) disable iff (!rst_n)
    $past(cfg_bank_commit_stage[4]) && !$past(pl_bank_realign) |-> map_is_second
  );

  // GATED STATE
  map_still_while_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    !map_enable |=> $stable(bank_nk_map)
  );

  staged_still_while_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    !staged_enable |=> ($stable(staged_cfg) && $stable(staged_map))
  );

  // The copies themselves can be upset by a testbench, so the vote is what
  // is checked. A load opens all three clocks, and a scrub writes the vote.
  active_still_while_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    (copy_enable != '1) |=> ($stable(active_cfg) && $stable(active_map))
  );

endmodule

bind dky_channel_bank dky_channel_bank_checker #(
  .LANE_INDEX (LANE_INDEX),
  .MAP_BITS   (MAP_BITS)
) u_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .cfg_bank_commit_stage (cfg_bank_commit_stage),
  .cfg_bank_req          (cfg_bank_req),
  .bank_cfg_rsp          (bank_cfg_rsp),
  .map_commit            (map_commit),
  .pl_bank_phase         (pl_bank_phase),
  .pl_bank_realign       (pl_bank_realign),
  .lane_bank_map_skip    (lane_bank_map_skip),
  .map_enable            (map_enable),
  .staged_enable         (staged_enable),
  .cfg_copy_write        (cfg_copy_write),
  .map_copy_write        (map_copy_write),
  .staged_cfg            (staged_cfg),
  .staged_map            (staged_map),
  .active_cfg            (active_cfg),
  .active_map            (active_map),
  .bank_nk_map           (bank_nk_map)
);
