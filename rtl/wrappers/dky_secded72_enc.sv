// SECDED encoder for 64 data bits.
module dky_secded72_enc (
  input  logic [63:0] enc_data,
  output logic [71:0] enc_code
);

  dky_secded_enc #(
    .DATA_BITS  (64),
    .CHECK_BITS (8)
  ) u_enc (
    .enc_data (enc_data),
    .enc_code (enc_code)
  );

endmodule
