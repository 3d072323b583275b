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
  logic             differ_ab;
  logic             differ_bc;
  logic             differ_ac;

  // VOTE
  assign tmr_voted = (copy_a & copy_b) | (copy_b & copy_c) | (copy_a & copy_c);
  assign differ_ab = copy_a != copy_b;
  assign differ_bc = copy_b != copy_c;
  assign differ_ac = copy_a != copy_c;
  assign tmr_mismatch = differ_ab || differ_bc;

  // UPDATE
  // A scrub rewrites a copy that differs from both others, which every copy
  // that differs from the vote does. One upset then opens one copy's clock.
  assign tmr_copy_write[0] = tmr_load || (tmr_scrub && differ_ab && differ_ac);
  assign tmr_copy_write[1] = tmr_load || (tmr_scrub && differ_ab && differ_bc);
  assign tmr_copy_write[2] = tmr_load || (tmr_scrub && differ_ac && differ_bc);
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
