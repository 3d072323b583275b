// Assertions for dky_crc32_step.
module dky_crc32_step_checker (
  input logic [31:0] crc_state,
  input logic [31:0] crc_word,
  input logic [31:0] crc_next
);

  localparam logic [31:0] POLY = 32'h04C1_1DB7;

  logic [31:0] expected_next;

  // Reference in the unreflected form: the register and each byte are
  // mirrored and shifted out from the top
  always_comb begin
    logic [31:0] state;
    logic [7:0]  mirrored_byte;
    logic        feedback;
    state = {<<{crc_state}};
    for (int byte_index = 3; byte_index >= 0; byte_index--) begin
      mirrored_byte = {<<{crc_word[byte_index*8+:8]}};
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        feedback = state[31] ^ mirrored_byte[bit_index];
        state = {state[30:0], 1'b0} ^ (feedback ? POLY : 32'h0);
      end
    end
    expected_next = {<<{state}};
  end

  always_comb begin
    if (!$isunknown({crc_state, crc_word})) begin
      matches_reference: assert final (crc_next == expected_next);
    end
  end

endmodule

bind dky_crc32_step dky_crc32_step_checker u_dky_crc32_step_checker (
  .crc_state (crc_state),
  .crc_word  (crc_word),
  .crc_next  (crc_next)
);
