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

  logic [DATA_BITS-1:0] data_change;

  assign data_change = dec_data ^ dec_code[DATA_BITS-1:0];

  always_comb begin
    if (!$isunknown(dec_code)) begin
      flags_exclusive: assert final (!(dec_corrected && dec_uncorrectable));
      clean_passes_data: assert final (dec_corrected || data_change == '0);
      uncorrectable_passes_data: assert final (!dec_uncorrectable || data_change == '0);
      at_most_one_flip: assert final ($countones(data_change) <= 1);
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
