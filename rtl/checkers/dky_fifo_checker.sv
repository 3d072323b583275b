// Assertions for dky_fifo.
module dky_fifo_checker #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       fifo_push,
  input logic [WIDTH-1:0]           fifo_push_data,
  input logic                       fifo_pop,
  input logic [WIDTH-1:0]           fifo_head,
  input logic                       fifo_empty,
  input logic                       fifo_full,
  input logic [$clog2(DEPTH+1)-1:0] fifo_count
);

  localparam int POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_WIDTH-1:0] LAST_ENTRY = POINTER_WIDTH'(DEPTH - 1);

  // HANDSHAKE
  no_push_when_full: assert property (
    @(posedge clk) disable iff (!rst_n)
    fifo_full |-> !fifo_push
  );

  no_pop_when_empty: assert property (
    @(posedge clk) disable iff (!rst_n)
    fifo_empty |-> !fifo_pop
  );

  // FILL
  count_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    int'(fifo_count) <= DEPTH
  );

  empty_matches_count: assert property (
    @(posedge clk) disable iff (!rst_n)
    fifo_empty == (fifo_count == '0)
  );

  full_matches_count: assert property (
    @(posedge clk) disable iff (!rst_n)
    fifo_full == (int'(fifo_count) == DEPTH)
  );

  count_follows_handshake: assert property (
    @(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> fifo_count == $past(fifo_count) + $past(fifo_push) - $past(fifo_pop)
  );

  head_known_when_filled: assert property (
    @(posedge clk) disable iff (!rst_n)
    !fifo_empty |-> !$isunknown(fifo_head)
  );

  // ORDER AND LOSS
  logic [WIDTH-1:0]         order_entry_q [DEPTH];
  logic [POINTER_WIDTH-1:0] order_push_q;
  logic [POINTER_WIDTH-1:0] order_pop_q;

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      order_entry_q[order_push_q] <= fifo_push_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_push_q <= '0;
    end else if (fifo_push) begin
      order_push_q <= (order_push_q == LAST_ENTRY) ? '0 : order_push_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_pop_q <= '0;
    end else if (fifo_pop) begin
      order_pop_q <= (order_pop_q == LAST_ENTRY) ? '0 : order_pop_q + 1'b1;
    end
  end

  head_is_oldest: assert property (
    @(posedge clk) disable iff (!rst_n)
    !fifo_empty |-> fifo_head == order_entry_q[order_pop_q]
  );

endmodule

bind dky_fifo dky_fifo_checker #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH)
) u_dky_fifo_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .fifo_push      (fifo_push),
  .fifo_push_data (fifo_push_data),
  .fifo_pop       (fifo_pop),
  .fifo_head      (fifo_head),
  .fifo_empty     (fifo_empty),
  .fifo_full      (fifo_full),
  .fifo_count     (fifo_count)
);
