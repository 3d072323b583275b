// Flop FIFO with the head word shown ahead of the pop.
module dky_fifo #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       fifo_push,
  input  logic [WIDTH-1:0]           fifo_push_data,
  input  logic                       fifo_pop,
  output logic [WIDTH-1:0]           fifo_head,
  output logic                       fifo_empty,
  output logic                       fifo_full,
  output logic [$clog2(DEPTH+1)-1:0] fifo_count
);

  localparam int POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam logic [POINTER_WIDTH-1:0] LAST_ENTRY = POINTER_WIDTH'(DEPTH - 1);

  logic [WIDTH-1:0]         entry_q [DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer_q;
  logic [POINTER_WIDTH-1:0] read_pointer_q;
  logic [COUNT_WIDTH-1:0]   count_q;

  // STORAGE
  always_ff @(posedge clk) begin
    if (fifo_push) begin
      entry_q[write_pointer_q] <= fifo_push_data;
    end
  end

  assign fifo_head = entry_q[read_pointer_q];

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (fifo_push) begin
      write_pointer_q <= (write_pointer_q == LAST_ENTRY) ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (fifo_pop) begin
      read_pointer_q <= (read_pointer_q == LAST_ENTRY) ? '0 : read_pointer_q + 1'b1;
    end
  end

  // FILL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (fifo_push != fifo_pop) begin
      count_q <= fifo_push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign fifo_count = count_q;
  assign fifo_empty = (count_q == '0);
  assign fifo_full = (count_q == COUNT_WIDTH'(DEPTH));

endmodule
