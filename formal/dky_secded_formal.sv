// Formal harness for the SECDED codecs of the latency buffer and derandomizer.
module dky_secded_formal (
  input logic [63:0] wide_data,
  input logic [6:0]  wide_flip_first,
  input logic [6:0]  wide_flip_second,
  input logic [1:0]  wide_flip_count,
  input logic [13:0] narrow_data,
  input logic [4:0]  narrow_flip_first,
  input logic [4:0]  narrow_flip_second,
  input logic [1:0]  narrow_flip_count
);

  localparam int WIDE_DATA_BITS = 64;
  localparam int WIDE_CODE_BITS = 72;
  localparam int NARROW_DATA_BITS = 14;
  localparam int NARROW_CODE_BITS = 20;

  // FLIP PATTERNS
  // Two flips name two different bits, so a count of 2 never cancels itself
  logic [WIDE_CODE_BITS-1:0]   wide_flip;
  logic [NARROW_CODE_BITS-1:0] narrow_flip;

  always_comb begin
    wide_flip = '0;
    if (wide_flip_count >= 2'd1) begin
      wide_flip[wide_flip_first] = 1'b1;
    end
    if (wide_flip_count == 2'd2) begin
      wide_flip[wide_flip_second] = 1'b1;
    end
  end

  always_comb begin
    narrow_flip = '0;
    if (narrow_flip_count >= 2'd1) begin
      narrow_flip[narrow_flip_first] = 1'b1;
    end
    if (narrow_flip_count == 2'd2) begin
      narrow_flip[narrow_flip_second] = 1'b1;
    end
  end

  always_comb begin
    wide_count_legal: assume (wide_flip_count <= 2'd2);
    wide_first_in_code: assume (int'(wide_flip_first) < WIDE_CODE_BITS);
    wide_second_in_code: assume (int'(wide_flip_second) < WIDE_CODE_BITS);
    wide_flips_distinct: assume (wide_flip_first != wide_flip_second);
    narrow_count_legal: assume (narrow_flip_count <= 2'd2);
    narrow_first_in_code: assume (int'(narrow_flip_first) < NARROW_CODE_BITS);
    narrow_second_in_code: assume (int'(narrow_flip_second) < NARROW_CODE_BITS);
    narrow_flips_distinct: assume (narrow_flip_first != narrow_flip_second);
  end

  // 72-BIT CODE
  logic [WIDE_CODE_BITS-1:0] wide_code;
  logic [WIDE_DATA_BITS-1:0] wide_decoded;
  logic                      wide_corrected;
  logic                      wide_uncorrectable;

  dky_secded72_enc u_wide_enc (
    .enc_data (wide_data),
    .enc_code (wide_code)
  );

  dky_secded72_dec u_wide_dec (
    .dec_code          (wide_code ^ wide_flip),
    .dec_data          (wide_decoded),
    .dec_corrected     (wide_corrected),
    .dec_uncorrectable (wide_uncorrectable)
  );

  always_comb begin
    if (wide_flip_count != 2'd2) begin
      wide_data_returned: assert (wide_decoded == wide_data);
    end
    if (wide_flip_count == 2'd0) begin
      wide_clean_flags: assert (!wide_corrected && !wide_uncorrectable);
    end
    if (wide_flip_count == 2'd1) begin
      wide_single_corrected: assert (wide_corrected && !wide_uncorrectable);
    end
    if (wide_flip_count == 2'd2) begin
      wide_double_flagged: assert (wide_uncorrectable && !wide_corrected);
    end
  end

  // 20-BIT CODE
  logic [NARROW_CODE_BITS-1:0] narrow_code;
  logic [NARROW_DATA_BITS-1:0] narrow_decoded;
  logic                        narrow_corrected;
  logic                        narrow_uncorrectable;

  dky_secded20_enc u_narrow_enc (
    .enc_data (narrow_data),
    .enc_code (narrow_code)
  );

  dky_secded20_dec u_narrow_dec (
    .dec_code          (narrow_code ^ narrow_flip),
    .dec_data          (narrow_decoded),
    .dec_corrected     (narrow_corrected),
    .dec_uncorrectable (narrow_uncorrectable)
  );

  always_comb begin
    if (narrow_flip_count != 2'd2) begin
      narrow_data_returned: assert (narrow_decoded == narrow_data);
    end
    if (narrow_flip_count == 2'd0) begin
      narrow_clean_flags: assert (!narrow_corrected && !narrow_uncorrectable);
    end
    if (narrow_flip_count == 2'd1) begin
      narrow_single_corrected: assert (narrow_corrected && !narrow_uncorrectable);
    end
    if (narrow_flip_count == 2'd2) begin
      narrow_double_flagged: assert (narrow_uncorrectable && !narrow_corrected);
    end
  end

endmodule
