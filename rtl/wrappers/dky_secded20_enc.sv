// SECDED encoder for 14 data bits.
module dky_secded20_enc (
  input  logic [13:0] enc_data,
  output logic [19:0] enc_code
);

  dky_secded_enc #(
    .DATA_BITS  (14),
    .CHECK_BITS (6)
  ) u_enc (
    .enc_data (enc_data),
    .enc_code (enc_code)
  );

endmodule
