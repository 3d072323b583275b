// SECDED decoder for 64 data bits.
module dky_secded72_dec (
  input  logic [71:0] dec_code,
  output logic [63:0] dec_data,
  output logic        dec_corrected,
  output logic        dec_uncorrectable
);

  dky_secded_dec #(
    .DATA_BITS  (64),
    .CHECK_BITS (8)
  ) u_dec (
    .dec_code          (dec_code),
    .dec_data          (dec_data),
    .dec_corrected     (dec_corrected),
    .dec_uncorrectable (dec_uncorrectable)
  );

endmodule
