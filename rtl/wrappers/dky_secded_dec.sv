// Hsiao SECDED decoder, corrects one flipped bit and flags two.
module dky_secded_dec #(
  parameter int DATA_BITS  = 64,
  parameter int CHECK_BITS = 8
) (
  input  logic [CHECK_BITS+DATA_BITS-1:0] dec_code,
  output logic [DATA_BITS-1:0]            dec_data,
  output logic                            dec_corrected,
  output logic                            dec_uncorrectable
);

  import dky_secded_pkg::*;

  localparam int CODE_BITS = CHECK_BITS + DATA_BITS;

  logic [DATA_BITS-1:0]  received_data;
  logic [CHECK_BITS-1:0] received_check;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the check part of the recomputed code is compared
  logic [CODE_BITS-1:0]  recomputed_code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHECK_BITS-1:0] syndrome;
  logic [DATA_BITS-1:0]  data_flip;
  logic                  check_flip;

  assign received_data = dec_code[DATA_BITS-1:0];
  assign received_check = dec_code[CODE_BITS-1:DATA_BITS];

  // SYNDROME
  dky_secded_enc #(
    .DATA_BITS  (DATA_BITS),
    .CHECK_BITS (CHECK_BITS)
  ) u_recompute (
    .enc_data (received_data),
    .enc_code (recomputed_code)
  );

  assign syndrome = received_check ^ recomputed_code[CODE_BITS-1:DATA_BITS];

  // LOCATE
  for (genvar bit_index = 0; bit_index < DATA_BITS; bit_index++) begin : g_locate
    localparam secded_column_t COLUMN = secded_column(CHECK_BITS, bit_index);
    assign data_flip[bit_index] = (syndrome == COLUMN[CHECK_BITS-1:0]);
  end

  assign check_flip = ($countones(syndrome) == 1);

  // CORRECT
  assign dec_data = received_data ^ data_flip;
  assign dec_corrected = (|data_flip) || check_flip;
  assign dec_uncorrectable = (syndrome != '0) && !dec_corrected;

endmodule
