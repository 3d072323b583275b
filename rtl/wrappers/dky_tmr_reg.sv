// Triplicated register with majority vote and scrub, one clock per copy.
module dky_tmr_reg #(
  parameter int               WIDTH       = 8,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  /* verilator lint_off UNUSEDSIGNAL */  // sampling clock of the bound checker
  input  logic             clk,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [2:0]       tmr_copy_clk,
  input  logic             rst_n,
  input  logic             tmr_load,
  input  logic [WIDTH-1:0] tmr_load_value,
  input  logic             tmr_scrub,
  output logic [WIDTH-1:0] tmr_voted,
  output logic             tmr_mismatch,
  output logic [2:0]       tmr_copy_write
);

  // Copies are public so that a testbench can upset one of them. They are
  // kept because synthesis would otherwise merge the three identical registers.
  (* keep *) logic [WIDTH-1:0] copy_a  /* verilator public_flat_rw */;
  (* keep *) logic [WIDTH-1:0] copy_b  /* verilator public_flat_rw */;
  (* keep *) logic [WIDTH-1:0] copy_c  /* verilator public_flat_rw */;
  logic [WIDTH-1:0] copy_next;

  // VOTE
  assign tmr_voted = (copy_a & copy_b) | (copy_b & copy_c) | (copy_a & copy_c);
  assign tmr_mismatch = (copy_a != copy_b) || (copy_b != copy_c);

  // UPDATE
  // A scrub rewrites only the copies that differ from the vote, so that it
  // opens the clock of one copy for a single upset.
  assign tmr_copy_write[0] = tmr_load || (tmr_scrub && (copy_a != tmr_voted));
  assign tmr_copy_write[1] = tmr_load || (tmr_scrub && (copy_b != tmr_voted));
  assign tmr_copy_write[2] = tmr_load || (tmr_scrub && (copy_c != tmr_voted));
  assign copy_next = tmr_load ? tmr_load_value : tmr_voted;

  always_ff @(posedge tmr_copy_clk[0] or negedge rst_n) begin
    if (!rst_n) begin
      copy_a <= RESET_VALUE;
    end else if (tmr_copy_write[0]) begin
      copy_a <= copy_next;
    end
  end

  always_ff @(posedge tmr_copy_clk[1] or negedge rst_n) begin
    if (!rst_n) begin
      copy_b <= RESET_VALUE;
    end else if (tmr_copy_write[1]) begin
      copy_b <= copy_next;
    end
  end

  always_ff @(posedge tmr_copy_clk[2] or negedge rst_n) begin
    if (!rst_n) begin
      copy_c <= RESET_VALUE;
    end else if (tmr_copy_write[2]) begin
      copy_c <= copy_next;
    end
  end

endmodule
