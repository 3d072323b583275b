// One staged configuration word with its dirty bit.
module dky_cfg_staged #(
  parameter int               WIDTH       = 32,
  parameter logic [WIDTH-1:0] FIELD_MASK  = '1,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             staged_clk,
  input  logic             dirty_clk,
  input  logic             rst_n,
  input  logic             staged_write,
  input  logic [WIDTH-1:0] staged_wdata,
  input  logic [WIDTH-1:0] staged_byte_mask,
  input  logic             staged_commit_done,
  output logic [WIDTH-1:0] staged_value,
  output logic             staged_dirty
);

  logic [WIDTH-1:0] write_mask;

  assign write_mask = staged_byte_mask & FIELD_MASK;

  // WORD
  always_ff @(posedge staged_clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_value <= RESET_VALUE;
    end else if (staged_write) begin
      staged_value <= (staged_value & ~write_mask) | (staged_wdata & write_mask);
    end
  end

  // DIRTY BIT
  // A write in the cycle of the commit's end belongs to the next commit
  always_ff @(posedge dirty_clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_dirty <= 1'b0;
    end else if (staged_write) begin
      staged_dirty <= 1'b1;
    end else if (staged_commit_done) begin
      staged_dirty <= 1'b0;
    end
  end

endmodule
