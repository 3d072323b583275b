// Optimal-filter energy and time of every shipped channel, with the record buffer.
module dky_optimal_filter
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS = 128
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     test_mode,
  input  logic                     lf_of_active,       // an event with OF is in the framer
  input  logic                     lf_of_frame_start,  // a frame with OF starts, the buffer empties
  input  of_item_t [1:0]           lf_of_item,
  output logic [OF_RECORD_W-1:0]   of_lf_record,       // the next record in channel order
  output logic                     of_lf_record_valid,
  input  logic                     lf_of_record_pop,
  input  of_coef_table_t           cfg_of_coef,
  input  of_set_table_t            cfg_of_set,
  input  logic [OF_TIME_MIN_W-1:0] cfg_of_time_min
);

  // Interface placeholder: the body follows the interface specification, section Optimal filter
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, test_mode, lf_of_active, lf_of_frame_start, lf_of_item,
                           lf_of_record_pop, cfg_of_coef, cfg_of_set, cfg_of_time_min};
  /* verilator lint_on UNUSEDSIGNAL */
  assign of_lf_record = '0;
  assign of_lf_record_valid = 1'b0;

endmodule
