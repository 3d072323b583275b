// Hsiao SECDED encoder, code word {check, data}.
module dky_secded_enc #(
  parameter int DATA_BITS  = 64,
  parameter int CHECK_BITS = 8
) (
  input  logic [DATA_BITS-1:0]            enc_data,
  output logic [CHECK_BITS+DATA_BITS-1:0] enc_code
);

  import dky_secded_pkg::*;

  logic [CHECK_BITS-1:0] check_bits;

  for (genvar row = 0; row < CHECK_BITS; row++) begin : g_row
    logic [DATA_BITS-1:0] row_mask;
    for (genvar bit_index = 0; bit_index < DATA_BITS; bit_index++) begin : g_bit
      localparam secded_column_t COLUMN = secded_column(CHECK_BITS, bit_index);
      assign row_mask[bit_index] = COLUMN[row];
    end
    assign check_bits[row] = ^(enc_data & row_mask);
  end

  assign enc_code = {check_bits, enc_data};

endmodule
