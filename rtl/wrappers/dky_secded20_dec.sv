// SECDED decoder for 14 data bits.
module dky_secded20_dec (
  input  logic [19:0] dec_code,
  output logic [13:0] dec_data,
  output logic        dec_corrected,
  output logic        dec_uncorrectable
);

  dky_secded_dec #(
    .DATA_BITS  (14),
    .CHECK_BITS (6)
  ) u_dec (
    .dec_code          (dec_code),
    .dec_data          (dec_data),
    .dec_corrected     (dec_corrected),
    .dec_uncorrectable (dec_uncorrectable)
  );

endmodule
