// Assertions for dky_monitor.
module dky_monitor_checker
  import dky_pkg::*;
#(
  parameter int NUM_COUNTERS = 13,
  parameter int STICKY_W     = 9,
  parameter int ST_STEP_W    = 3
) (
  input logic                                    clk,
  input logic                                    rst_n,
  input logic                                    cfg_mon_counter_clear,
  input logic [STICKY_W-1:0]                     cfg_mon_sticky_clear,
  /* verilator lint_off UNUSEDSIGNAL */  // only the mismatch pulses are checked
  input st_events_t                              st_mon_events,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                                    step_enable,
  input logic [NUM_COUNTERS-1:0][4:0]            step,
  input logic [NUM_COUNTERS-1:0][4:0]            step_q,
  input logic [NUM_COUNTERS-1:0][COUNTER_W-1:0]  counter_q,
  input logic                                    sticky_enable,
  input logic [STICKY_W-1:0]                     sticky_set,
  input logic [STICKY_W-1:0]                     sticky_q,
  input logic [1:0][ST_STEP_W-1:0]               st_step,
  input logic [1:0][ST_COUNT_W-1:0]              st_count_q,
  input logic [NUM_SHADOW-1:0][ST_COUNT_W-1:0]   mon_cfg_st_mismatch
);

  // GATED STATE
  step_still_while_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    !step_enable |=> $stable(step_q)
  );

  sticky_still_while_closed: assert property (
    @(posedge clk) disable iff (!rst_n)
    !sticky_enable |=> $stable(sticky_q)
  );

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    counter_still_while_closed: assert property (
      @(posedge clk) disable iff (!rst_n)
      !(cfg_mon_counter_clear || step_q[index] != '0) |=> $stable(counter_q[index])
    );
  end

  for (genvar index = 0; index < 2; index++) begin : g_st_count
    st_count_still_while_closed: assert property (
      @(posedge clk) disable iff (!rst_n)
      !(cfg_mon_counter_clear || st_step[index] != '0) |=> $stable(st_count_q[index])
    );
  end

  for (genvar shadow = 0; shadow < NUM_SHADOW; shadow++) begin : g_st_mismatch
    st_mismatch_still_while_closed: assert property (
      @(posedge clk) disable iff (!rst_n)
      !(cfg_mon_counter_clear || st_mon_events.mismatch[shadow]) |=>
          $stable(mon_cfg_st_mismatch[shadow])
    );

    // A verdict counts at the edge that ends its own cycle
    st_mismatch_counts: assert property (
      @(posedge clk) disable iff (!rst_n)
      (st_mon_events.mismatch[shadow] && !cfg_mon_counter_clear
          && mon_cfg_st_mismatch[shadow] != '1) |=>
          mon_cfg_st_mismatch[shadow] == $past(mon_cfg_st_mismatch[shadow]) + 1'b1
    );
  end

  // COUNT EDGE
  // An event at the monitor's inputs changes its counter at the edge that ends
  // the following cycle, unless a clear acts on that edge
  function automatic logic [COUNTER_W-1:0] add_saturated(input logic [COUNTER_W-1:0] value,
                                                         input logic [4:0] increment);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, value} + (COUNTER_W + 1)'(increment);
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_count_edge
    counter_changes_after_event: assert property (
      @(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !cfg_mon_counter_clear |=>
          counter_q[index] == add_saturated($past(counter_q[index]), $past(step[index], 2))
    );
  end

  // COUNTER CLEAR
  // The clear wins over every count that lands on its edge
  clear_empties_counters: assert property (
    @(posedge clk) disable iff (!rst_n)
    cfg_mon_counter_clear |=> (counter_q == '0 && st_count_q == '0
        && mon_cfg_st_mismatch == '0)
  );

  // STICKY CLEAR
  // A set on the edge of the clear wins, and a bit cleared without one reads 0
  for (genvar index = 0; index < STICKY_W; index++) begin : g_sticky
    sticky_set_wins: assert property (
      @(posedge clk) disable iff (!rst_n)
      sticky_set[index] |=> sticky_q[index]
    );

    sticky_clear_takes_effect: assert property (
      @(posedge clk) disable iff (!rst_n)
      (cfg_mon_sticky_clear[index] && !sticky_set[index]) |=> !sticky_q[index]
    );
  end

endmodule

bind dky_monitor dky_monitor_checker #(
  .NUM_COUNTERS (NUM_COUNTERS),
  .STICKY_W     (STICKY_W),
  .ST_STEP_W    (ST_STEP_W)
) u_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .cfg_mon_counter_clear (cfg_mon_counter_clear),
  .cfg_mon_sticky_clear  (cfg_mon_sticky_clear),
  .st_mon_events         (st_mon_events),
  .step_enable           (step_enable),
  .step                  (step),
  .step_q                (step_q),
  .counter_q             (counter_q),
  .sticky_enable         (sticky_enable),
  .sticky_set            (sticky_set),
  .sticky_q              (sticky_q),
  .st_step               (st_step),
  .st_count_q            (st_count_q),
  .mon_cfg_st_mismatch   (mon_cfg_st_mismatch)
);
