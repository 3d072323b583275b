// Triplicated register with majority vote and scrub.
module dky_tmr_reg #(
  parameter int               WIDTH       = 8,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             tmr_load,
  input  logic [WIDTH-1:0] tmr_load_value,
  input  logic             tmr_scrub,
  output logic [WIDTH-1:0] tmr_voted,
  output logic             tmr_mismatch
);

  // Copies are public so that a testbench can upset one of them. They are
  // kept because synthesis would otherwise merge the three identical registers.
  (* keep *) logic [WIDTH-1:0] copy_a  /* verilator public_flat_rw */;
  (* keep *) logic [WIDTH-1:0] copy_b  /* verilator public_flat_rw */;
  (* keep *) logic [WIDTH-1:0] copy_c  /* verilator public_flat_rw */;
  logic             copy_update;
  logic [WIDTH-1:0] copy_next;

  // VOTE
  assign tmr_voted = (copy_a & copy_b) | (copy_b & copy_c) | (copy_a & copy_c);
  assign tmr_mismatch = (copy_a != copy_b) || (copy_b != copy_c);

  // UPDATE
  assign copy_update = tmr_load || (tmr_scrub && tmr_mismatch);
  assign copy_next = tmr_load ? tmr_load_value : tmr_voted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_a <= RESET_VALUE;
    end else if (copy_update) begin
      copy_a <= copy_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_b <= RESET_VALUE;
    end else if (copy_update) begin
      copy_b <= copy_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_c <= RESET_VALUE;
    end else if (copy_update) begin
      copy_c <= copy_next;
    end
  end

endmodule
