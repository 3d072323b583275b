// Formal harness that follows one pushed word through the flop FIFO.
module dky_fifo_formal #(
  parameter int WIDTH = 4,
  parameter int DEPTH = 4
) (
  input logic             clk,
  input logic             rst_n,
  input logic             fifo_push,
  input logic [WIDTH-1:0] fifo_push_data,
  input logic             fifo_pop,
  input logic             track_push
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0]       fifo_head;
  logic                   fifo_empty;
  logic                   fifo_full;
  logic [COUNT_WIDTH-1:0] fifo_count;

  dky_fifo #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_fifo (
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

  // ENVIRONMENT
  // The solver starts from any state, so the first cycle must be in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  reset_first: assume property (@(posedge clk) started_q || !rst_n);
  no_push_when_full: assume property (@(posedge clk) !(fifo_full && fifo_push));
  no_pop_when_empty: assume property (@(posedge clk) !(fifo_empty && fifo_pop));

  // FILL MODEL
  logic [COUNT_WIDTH-1:0] model_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + COUNT_WIDTH'(fifo_push) - COUNT_WIDTH'(fifo_pop);
    end
  end

  // TRACKED WORD
  // The tracked word leaves with the pop that finds no older word ahead of it,
  // so pop number n returns push number n for every n.
  logic                   tracked_q;
  logic [WIDTH-1:0]       tracked_data_q;
  logic [COUNT_WIDTH-1:0] tracked_ahead_q;  // older words still queued
  logic                   track_start;

  assign track_start = fifo_push && track_push && !tracked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      tracked_data_q <= '0;
      tracked_ahead_q <= '0;
    end else if (track_start) begin
      tracked_q <= 1'b1;
      tracked_data_q <= fifo_push_data;
      tracked_ahead_q <= fifo_count - COUNT_WIDTH'(fifo_pop);
    end else if (tracked_q && fifo_pop) begin
      if (tracked_ahead_q == '0) begin
        tracked_q <= 1'b0;
      end else begin
        tracked_ahead_q <= tracked_ahead_q - 1'b1;
      end
    end
  end

  // FILL
  count_in_range: assert property (@(posedge clk) !rst_n || int'(fifo_count) <= DEPTH);
  count_matches_handshakes: assert property (@(posedge clk) !rst_n || fifo_count == model_count_q);
  empty_matches_count: assert property (@(posedge clk) fifo_empty == (fifo_count == '0));
  full_matches_count: assert property (@(posedge clk) fifo_full == (int'(fifo_count) == DEPTH));

  // ORDER AND LOSS
  // The tracked word sits tracked_ahead_q slots behind the read pointer, and the
  // write pointer is fifo_count slots ahead of it. The steps are proved as one
  // property, so that each serves the solver as a lemma for the others.
  logic [POINTER_WIDTH-1:0] tracked_slot;
  logic [POINTER_WIDTH-1:0] write_slot;
  logic [WIDTH-1:0]         tracked_slot_data;

  assign tracked_slot = POINTER_WIDTH'((int'(u_fifo.read_pointer_q) + int'(tracked_ahead_q))
      % DEPTH);
  assign write_slot = POINTER_WIDTH'((int'(u_fifo.read_pointer_q) + int'(fifo_count)) % DEPTH);
  assign tracked_slot_data = u_fifo.entry_q[tracked_slot];

  tracked_word_in_order: assert property (
    @(posedge clk) !rst_n
        || (fifo_count == model_count_q && int'(fifo_count) <= DEPTH
            && u_fifo.write_pointer_q == write_slot
            && (!tracked_q
                || (tracked_ahead_q < fifo_count && tracked_slot_data == tracked_data_q
                    && (tracked_ahead_q != '0 || fifo_head == tracked_data_q))))
  );

endmodule
