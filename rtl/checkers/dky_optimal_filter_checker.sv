// Assertions for dky_optimal_filter.
module dky_optimal_filter_checker
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128,
  localparam int COUNT_W = $clog2(NUM_CHANNELS + 1)
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   lf_of_active,
  input logic                   lf_of_frame_start,
  input of_item_t [1:0]         lf_of_item,
  input logic [OF_RECORD_W-1:0] of_lf_record,
  input logic                   of_lf_record_valid,
  input logic                   lf_of_record_pop,
  input of_set_table_t          cfg_of_set,
  input logic [1:0]             record_write,
  input logic [COUNT_W-1:0]     write_count,
  input logic [COUNT_W-1:0]     read_count,
  // cover points
  input logic [OF_TIME_MIN_W-1:0]    cfg_of_time_min,
  input logic [1:0]                  energy_valid,
  input logic [1:0]                  energy_saturated,
  input logic [1:0][OF_SUM_W-OF_ENERGY_SHIFT-1:0] energy_raw,
  input logic [1:0]                  tau_clamped,
  input logic [1:0]                  tau_negative
);

  localparam int CHANNEL_W = CHAN_W - 1;
  localparam int LATENCY = 7 + OF_TIME_W;  // item at the port to its record written
  localparam int RAW_W = OF_SUM_W - OF_ENERGY_SHIFT;
  localparam logic signed [RAW_W-1:0] ENERGY_MAX = RAW_W'((1 << (OF_ENERGY_W - 1)) - 1);
  localparam logic signed [RAW_W-1:0] ENERGY_MIN = -RAW_W'(1 << (OF_ENERGY_W - 1));

  typedef struct packed {
    logic [1:0]                count;
    logic [1:0][CHANNEL_W-1:0] channel;  // in write order
  } closed_t;

  // ITEM ORDER
  // Items of a channel come with indices 0 to W - 1, and channels in ascending order
  logic                 open_q;
  logic [CHANNEL_W-1:0] open_channel_q;
  logic [WINDOW_W-1:0]  next_index_q;
  logic                 closed_any_q;
  logic [CHANNEL_W-1:0] closed_channel_q;
  logic                 open_next;
  logic [CHANNEL_W-1:0] open_channel_next;
  logic [WINDOW_W-1:0]  next_index_next;
  logic                 closed_any_next;
  logic [CHANNEL_W-1:0] closed_channel_next;
  logic                 item_out_of_order;
  closed_t              closed_now;

  always_comb begin
    open_next = open_q;
    open_channel_next = open_channel_q;
    next_index_next = next_index_q;
    closed_any_next = closed_any_q;
    closed_channel_next = closed_channel_q;
    item_out_of_order = 1'b0;
    closed_now = '0;
    if (lf_of_frame_start) begin
      open_next = 1'b0;
      closed_any_next = 1'b0;
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (lf_of_item[slot].valid) begin
        if (open_next) begin
          item_out_of_order = item_out_of_order || lf_of_item[slot].channel != open_channel_next
                           || lf_of_item[slot].index != next_index_next;
        end else begin
          item_out_of_order = item_out_of_order || lf_of_item[slot].index != '0
                           || (closed_any_next && lf_of_item[slot].channel <= closed_channel_next);
        end
        open_next = !lf_of_item[slot].last;
        open_channel_next = lf_of_item[slot].channel;
        next_index_next = lf_of_item[slot].index + 1'b1;
        if (lf_of_item[slot].last) begin
          closed_any_next = 1'b1;
          closed_channel_next = lf_of_item[slot].channel;
          closed_now.channel[closed_now.count[0]] = lf_of_item[slot].channel;
          closed_now.count = closed_now.count + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_channel_q <= '0;
      next_index_q <= '0;
      closed_any_q <= 1'b0;
      closed_channel_q <= '0;
    end else begin
      open_q <= open_next;
      open_channel_q <= open_channel_next;
      next_index_q <= next_index_next;
      closed_any_q <= closed_any_next;
      closed_channel_q <= closed_channel_next;
    end
  end

  items_in_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    !item_out_of_order
  );

  item_only_while_active: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_of_item[0].valid || lf_of_item[1].valid |-> lf_of_active
  );

  // RECORD COUNTS
  // The pipeline never stalls, so the records of a cycle's closed channels are written
  // LATENCY cycles later, in the same order
  closed_t [LATENCY-1:0]                   closed_seen_q;
  logic [COUNT_W-1:0]                      closed_count_q;
  logic [COUNT_W-1:0]                      pop_count_q;
  logic                                    frame_open_q;
  logic [NUM_CHANNELS-1:0][CHANNEL_W-1:0]  closed_order_q;
  logic [NUM_CHANNELS-1:0][CHANNEL_W-1:0]  written_channel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_seen_q <= '0;
      closed_count_q <= '0;
      pop_count_q <= '0;
      frame_open_q <= 1'b0;
    end else begin
      closed_seen_q <= {closed_seen_q[LATENCY-2:0], closed_now};
      if (lf_of_frame_start) begin
        closed_count_q <= COUNT_W'(closed_now.count);
        pop_count_q <= '0;
        frame_open_q <= 1'b1;
      end else begin
        closed_count_q <= closed_count_q + COUNT_W'(closed_now.count);
        pop_count_q <= pop_count_q + COUNT_W'(lf_of_record_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (k < int'(closed_now.count)
          && int'(closed_count_q) + k < NUM_CHANNELS && !lf_of_frame_start) begin
        closed_order_q[int'(closed_count_q)+k] <= closed_now.channel[k];
      end
      if (record_write[k] && int'(write_count) + k < NUM_CHANNELS) begin
        written_channel_q[int'(write_count)+k] <= closed_seen_q[LATENCY-1].channel[k];
      end
    end
  end

  writes_follow_closed_channels: assert property (
    @(posedge clk) disable iff (!rst_n)
    2'($countones(record_write)) == closed_seen_q[LATENCY-1].count
      && (record_write != 2'b10)
  );

  write_within_buffer: assert property (
    @(posedge clk) disable iff (!rst_n)
    record_write != '0 |-> int'(write_count) + $countones(record_write) <= NUM_CHANNELS
  );

  records_within_closed_channels: assert property (
    @(posedge clk) disable iff (!rst_n)
    write_count <= closed_count_q && closed_count_q <= COUNT_W'(NUM_CHANNELS)
  );

  // POPS
  pop_only_when_valid: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_of_record_pop |-> of_lf_record_valid
  );

  record_known: assert property (
    @(posedge clk) disable iff (!rst_n)
    of_lf_record_valid |-> !$isunknown(of_lf_record)
  );

  valid_counts_records: assert property (
    @(posedge clk) disable iff (!rst_n)
    of_lf_record_valid == (read_count < write_count) && read_count == pop_count_q
  );

  pop_in_closing_order: assert property (
    @(posedge clk) disable iff (!rst_n)
    lf_of_record_pop && int'(read_count) < NUM_CHANNELS
      |-> written_channel_q[read_count] == closed_order_q[read_count]
  );

  // A frame ends when the next starts or the framer lets the event go, which may be in
  // the cycle of its last pop
  frame_ends_with_every_record: assert property (
    @(posedge clk) disable iff (!rst_n)
    frame_open_q && (lf_of_frame_start || !lf_of_active)
      |-> pop_count_q + COUNT_W'(lf_of_record_pop && !lf_of_frame_start) == closed_count_q
  );

  // COVER POINTS
  // The members that every covergroup is given are never used
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup of_item_cover_cg with function sample (
      logic live, logic [WINDOW_W-1:0] index, logic [OF_SET_W-1:0] set
  );
    of_window: coverpoint index iff (live) {
      bins w1 = {0};
      bins w2 = {1};
      bins w3 = {2};
      bins w4 = {3};
      bins w5 = {4};
      bins w6 = {5};
      bins w7 = {6};
      bins w8 = {7};
    }
    of_set: coverpoint set iff (live) {
      bins s0 = {0};
      bins s1 = {1};
      bins s2 = {2};
      bins s3 = {3};
    }
  endgroup

  covergroup of_energy_cover_cg with function sample (
      logic live, logic [1:0] invalid_cause, logic [1:0] energy_clamp
  );
    of_time_invalid: coverpoint invalid_cause iff (live) {
      bins saturated = {1};
      bins below_one = {2};
      bins below_time_min = {3};
    }
    of_energy_clamp: coverpoint energy_clamp iff (live) {
      bins high = {1};
      bins low = {2};
    }
  endgroup

  covergroup of_tau_cover_cg with function sample (logic live, logic [1:0] tau_clamp);
    of_tau_clamp: coverpoint tau_clamp iff (live) {
      bins high = {1};
      bins low = {2};
    }
  endgroup
  /* verilator lint_on VARHIDDEN */

  covergroup of_rate_cover_cg @(posedge clk);
    of_two_records: coverpoint record_write == 2'b11 iff (rst_n) {bins hit = {1'b1};}
  endgroup

  of_item_cover_cg of_item_cover = new();
  of_energy_cover_cg of_energy_cover = new();
  of_tau_cover_cg of_tau_cover = new();
  of_rate_cover_cg of_rate_cover = new();
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [1:0] invalid_cause(input logic saturated,
                                               input logic [RAW_W-1:0] raw,
                                               input logic [OF_TIME_MIN_W-1:0] time_min);
    if (saturated) begin
      return 2'd1;
    end else if ($signed(raw) < 1) begin
      return 2'd2;
    end else if ($signed(raw) < $signed(RAW_W'(time_min))) begin
      return 2'd3;
    end
    return 2'd0;
  endfunction

  always @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      of_item_cover.sample(rst_n && lf_of_item[slot].valid && lf_of_item[slot].last,
                           lf_of_item[slot].index, cfg_of_set[lf_of_item[slot].channel]);
      of_energy_cover.sample(rst_n && energy_valid[slot],
                             invalid_cause(energy_saturated[slot], energy_raw[slot],
                                           cfg_of_time_min),
                             {$signed(energy_raw[slot]) < $signed(ENERGY_MIN),
                              $signed(energy_raw[slot]) > $signed(ENERGY_MAX)});
      of_tau_cover.sample(rst_n && record_write[slot] && tau_clamped[slot],
                          {tau_negative[slot], !tau_negative[slot]});
    end
  end

endmodule

bind dky_optimal_filter dky_optimal_filter_checker #(
  .NUM_CHANNELS (NUM_CHANNELS)
) u_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .lf_of_active       (lf_of_active),
  .lf_of_frame_start  (lf_of_frame_start),
  .lf_of_item         (lf_of_item),
  .of_lf_record       (of_lf_record),
  .of_lf_record_valid (of_lf_record_valid),
  .lf_of_record_pop   (lf_of_record_pop),
  .cfg_of_set         (cfg_of_set),
  .record_write       (record_valid),
  .write_count        (write_count_q),
  .read_count         (read_count_q),
  .cfg_of_time_min    (cfg_of_time_min),
  .energy_valid       (raw_valid_q),
  .energy_saturated   ({raw_q[1].saturated, raw_q[0].saturated}),
  .energy_raw         ({raw_q[1].energy, raw_q[0].energy}),
  .tau_clamped        ({step_divide_q[STEPS-1][1] && step_q[STEPS-1][1].quotient[QUOTIENT_W-1],
                        step_divide_q[STEPS-1][0] && step_q[STEPS-1][0].quotient[QUOTIENT_W-1]}),
  .tau_negative       ({step_field_q[STEPS-1][1].negative, step_field_q[STEPS-1][0].negative})
);
