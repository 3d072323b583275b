// Hsiao SECDED parity-check columns shared by the encoders and decoders.
package dky_secded_pkg;

  localparam int MAX_CHECK_BITS = 8;

  typedef logic [MAX_CHECK_BITS-1:0] secded_column_t;

  // Data column INDEX of a code with CHECK_BITS check bits. Columns are the
  // weight-3 values in ascending order, then the weight-5 values.
  function automatic secded_column_t secded_column(int check_bits, int index);
    int found;
    secded_column_t column;
    found = 0;
    column = '0;
    for (int weight = 3; weight <= check_bits; weight += 2) begin
      for (int value = 0; value < (1 << check_bits); value++) begin
        if ($countones(value) == weight) begin
          if (found == index) begin
            column = secded_column_t'(value);
          end
          found++;
        end
      end
    end
    return column;
  endfunction

endpackage
