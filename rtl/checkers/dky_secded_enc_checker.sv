// Assertions for dky_secded_enc.
module dky_secded_enc_checker #(
  parameter int DATA_BITS  = 64,
  parameter int CHECK_BITS = 8
) (
  input logic [CHECK_BITS+DATA_BITS-1:0] enc_code
);

  import dky_secded_pkg::*;

  // COLUMNS
  initial begin
    for (int first = 0; first < DATA_BITS; first++) begin
      columns_odd_weight: assert (
        $countones(secded_column(CHECK_BITS, first)) % 2 == 1 &&
        $countones(secded_column(CHECK_BITS, first)) >= 3
      );
      for (int second = first + 1; second < DATA_BITS; second++) begin
        columns_distinct: assert (
          secded_column(CHECK_BITS, first) != secded_column(CHECK_BITS, second)
        );
      end
    end
  end

  // Every column has odd weight, so the whole code word has even parity
  always_comb begin
    if (!$isunknown(enc_code)) begin
      code_even_parity: assert final (^enc_code == 1'b0);
    end
  end

endmodule

bind dky_secded_enc dky_secded_enc_checker #(
  .DATA_BITS  (DATA_BITS),
  .CHECK_BITS (CHECK_BITS)
) u_dky_secded_enc_checker (
  .enc_code (enc_code)
);
