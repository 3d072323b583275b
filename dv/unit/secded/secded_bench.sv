// Both SECDED codecs side by side for the unit test.
module secded_bench (
  input  logic [63:0] wide_data,
  input  logic [71:0] wide_code_in,
  output logic [71:0] wide_code,
  output logic [63:0] wide_decoded,
  output logic        wide_corrected,
  output logic        wide_uncorrectable,
  input  logic [13:0] narrow_data,
  input  logic [19:0] narrow_code_in,
  output logic [19:0] narrow_code,
  output logic [13:0] narrow_decoded,
  output logic        narrow_corrected,
  output logic        narrow_uncorrectable
);

  dky_secded72_enc u_wide_enc (
    .enc_data (wide_data),
    .enc_code (wide_code)
  );

  dky_secded72_dec u_wide_dec (
    .dec_code          (wide_code_in),
    .dec_data          (wide_decoded),
    .dec_corrected     (wide_corrected),
    .dec_uncorrectable (wide_uncorrectable)
  );

  dky_secded20_enc u_narrow_enc (
    .enc_data (narrow_data),
    .enc_code (narrow_code)
  );

  dky_secded20_dec u_narrow_dec (
    .dec_code          (narrow_code_in),
    .dec_data          (narrow_decoded),
    .dec_corrected     (narrow_corrected),
    .dec_uncorrectable (narrow_uncorrectable)
  );

endmodule
