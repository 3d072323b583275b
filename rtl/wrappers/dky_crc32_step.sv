// Ethernet CRC-32 update over one 32-bit word, most significant byte first.
module dky_crc32_step (
  input  logic [31:0] crc_state,
  input  logic [31:0] crc_word,
  output logic [31:0] crc_next
);

  localparam int WORD_BITS = 32;
  localparam int BYTE_BITS = 8;
  localparam int WORD_BYTES = WORD_BITS / BYTE_BITS;
  localparam logic [WORD_BITS-1:0] POLY_REFLECTED = 32'hEDB8_8320;

  // Bytes go in from the top of the word and bits least significant first,
  // because the register runs reflected
  always_comb begin
    logic [WORD_BITS-1:0] state;
    logic                 feedback;
    state = crc_state;
    for (int byte_index = WORD_BYTES - 1; byte_index >= 0; byte_index--) begin
      for (int bit_index = 0; bit_index < BYTE_BITS; bit_index++) begin
        feedback = state[0] ^ crc_word[byte_index*BYTE_BITS+bit_index];
        state = (state >> 1) ^ (feedback ? POLY_REFLECTED : '0);
      end
    end
    crc_next = state;
  end

endmodule
