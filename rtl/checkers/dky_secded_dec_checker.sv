// Assertions for dky_secded_dec.
module dky_secded_dec_checker #(
  parameter int DATA_BITS  = 64,
  parameter int CHECK_BITS = 8
) (
  input logic [CHECK_BITS+DATA_BITS-1:0] dec_code,
  input logic [DATA_BITS-1:0]            dec_data,
  input logic                            dec_corrected,
  input logic                            dec_uncorrectable
);

  import dky_secded_pkg::*;

  localparam int CODE_BITS = CHECK_BITS + DATA_BITS;

  logic [DATA_BITS-1:0]  data_change;
  logic [CHECK_BITS-1:0] reencoded_check;
  logic [CODE_BITS-1:0]  reencoded;

  assign data_change = dec_data ^ dec_code[DATA_BITS-1:0];

  // RE-ENCODE
  // Written out here because an encoder instance inside this bound checker
  // would take its own bound checker, which the standard forbids.
  for (genvar row = 0; row < CHECK_BITS; row++) begin : g_row
    logic [DATA_BITS-1:0] row_mask;
    for (genvar bit_index = 0; bit_index < DATA_BITS; bit_index++) begin : g_bit
      localparam secded_column_t COLUMN = secded_column(CHECK_BITS, bit_index);
      assign row_mask[bit_index] = COLUMN[row];
    end
    assign reencoded_check[row] = ^(dec_data & row_mask);
  end

  assign reencoded = {reencoded_check, dec_data};

  always_comb begin
    if (!$isunknown(dec_code)) begin
      flags_exclusive: assert final (!(dec_corrected && dec_uncorrectable));
      clean_passes_data: assert final (dec_corrected || data_change == '0);
      uncorrectable_passes_data: assert final (!dec_uncorrectable || data_change == '0);
      at_most_one_flip: assert final ($countones(data_change) <= 1);
      decode_within_one_flip: assert final (
        dec_uncorrectable || $countones(reencoded ^ dec_code) == int'(dec_corrected)
      );
    end
  end

endmodule

bind dky_secded_dec dky_secded_dec_checker #(
  .DATA_BITS  (DATA_BITS),
  .CHECK_BITS (CHECK_BITS)
) u_dky_secded_dec_checker (
  .dec_code          (dec_code),
  .dec_data          (dec_data),
  .dec_corrected     (dec_corrected),
  .dec_uncorrectable (dec_uncorrectable)
);
