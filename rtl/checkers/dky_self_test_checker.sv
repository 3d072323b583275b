// Assertions for dky_self_test.
// Checkers watch a few fields of shared structs, so unused bits are expected here
/* verilator lint_off UNUSEDSIGNAL */
module dky_self_test_checker
  import dky_pkg::*;
(
  input logic                                clk,
  input logic                                rst_n,
  input logic                                test_mode,
  input logic [PHASE_W-1:0]                  pl_st_phase,
  input logic                                pl_st_capture,
  input logic                                pl_st_realign,
  input lane_global_cfg_t                    cfg_st_global,
  input st_cfg_t                             cfg_st_cfg,
  input logic [ST_PERIOD_W-1:0]              countdown_q,
  input logic                                countdown_clear,
  input logic                                decide,
  input logic                                opportunity_taken,
  input logic                                replay_active_q,
  input logic [$clog2(ST_SPAN)-1:0]          replay_index_q,
  input logic                                replay_start,
  input logic                                replay_end,
  input logic                                clock_enable,
  input logic                                stim_live_q,
  input st_events_t                          events_q,
  input logic [NUM_SHADOW-1:0][SAMPLE_W-1:0] st_ic_shadow_sample
);

  localparam int INDEX_W = $clog2(ST_SPAN);

  // REPLAY SPAN
  index_in_span :
  assert property (@(posedge clk) disable iff (!rst_n) replay_index_q <= INDEX_W'(ST_SPAN - 1));

  index_zero_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !replay_active_q |-> replay_index_q == '0);

  index_counts_captures :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    replay_active_q && pl_st_capture && !replay_end |=>
      replay_active_q && replay_index_q == $past(
      replay_index_q
  ) + 1'b1);

  index_holds_between_captures :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    replay_active_q && !pl_st_capture |=> replay_active_q && $stable(
      replay_index_q
  ));

  no_start_in_progress :
  assert property (@(posedge clk) disable iff (!rst_n) replay_active_q |-> !replay_start);

  // COUNTDOWN
  countdown_loads_period :
  assert property (@(posedge clk) disable iff (!rst_n) replay_start |=> countdown_q == $past(
      cfg_st_cfg.period
  ));

  countdown_moves_only_on_decision :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    !opportunity_taken && !countdown_clear |=> $stable(
      countdown_q
  ));

  countdown_skipped_in_progress :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    decide && replay_active_q && !countdown_clear |=> $stable(
      countdown_q
  ));

  start_needs_zero_countdown :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    replay_start |-> countdown_clear || countdown_q == '0
  );

  // VERDICT
  // One verdict per replay, for one cycle at phase 0 after the last capture
  verdict_after_last_capture :
  assert property (@(posedge clk) disable iff (!rst_n) replay_end |=> events_q != '0);

  verdict_only_after_replay :
  assert property (@(posedge clk) disable iff (!rst_n) events_q != '0 |-> $past(
      replay_end
  ) && pl_st_phase == '0);

  verdict_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) events_q != '0 |=> events_q == '0);

  verdict_covers_every_shadow :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    events_q != '0 |-> (events_q.checked ^ events_q.suppressed) == '1
  );

  suppressed_never_mismatches :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (events_q.mismatch & ~events_q.checked) == '0
  );

  realign_suppresses :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    replay_end && pl_st_realign |=> events_q.checked == '0
  );

  // CLOCK GATE
  clock_closed_when_idle :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    !replay_active_q && !replay_start && events_q == '0 |-> !clock_enable
  );

  clock_closed_when_disabled :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    !cfg_st_cfg.enable && !replay_active_q && events_q == '0 |-> !clock_enable
  );

  // ISOLATION
  // Outside a replay the shadow slots see the baseline alone
  stimulus_only_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) !replay_active_q |-> !stim_live_q);

  baseline_outside_replay :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    !stim_live_q |-> st_ic_shadow_sample == {NUM_SHADOW{cfg_st_global.shadow_baseline}}
  );

  // Formed at phase 9 with the baseline that still holds at phase 10
  stimulus_not_below_baseline :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    stim_live_q && pl_st_phase == PHASE_W'(PHASE_LAST) |->
      st_ic_shadow_sample[0] >= cfg_st_global.shadow_baseline
      && st_ic_shadow_sample[1] >= cfg_st_global.shadow_baseline
      && st_ic_shadow_sample[2] >= cfg_st_global.shadow_baseline
      && st_ic_shadow_sample[3] >= cfg_st_global.shadow_baseline
  );

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind dky_self_test dky_self_test_checker u_checker (.*);
