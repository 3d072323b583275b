// Bit packer from variable chunks into link words, with CRC-32 and the output skid buffer.
module dky_link_packer
  import dky_pkg::*;
#(
  localparam int CHUNK_LENGTH_W = 6,
  localparam int WORD_COUNT_W = 16
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      chunk_push,
  input  logic [LINK_W-1:0]         chunk_data,
  input  logic [CHUNK_LENGTH_W-1:0] chunk_length,
  input  logic                      chunk_pad,
  input  logic                      chunk_trailer,
  output logic                      packer_room,
  output logic                      packer_empty,
  output logic [WORD_COUNT_W-1:0]   packer_word_count,
  output logic                      packer_busy,  // a word is held or still to come
  output logic [LINK_W-1:0]         link_data,
  output logic                      link_valid,
  output logic                      link_last,
  input  logic                      link_ready
);

  // Chunks are taken up to three held words, so the cycles in which the serializer is not
  // ready fill the fourth and the ready cycles after them do not wait for the framer
  localparam int PACK_WORDS = 4;
  localparam int ROOM_WORDS = 3;
  localparam int PACK_W = PACK_WORDS * LINK_W;
  localparam int PACK_FILL_W = $clog2(PACK_W + 1);
  localparam int WORD_OFFSET = $clog2(LINK_W);
  localparam logic [LINK_W-1:0] CRC_INIT = '1;

  // ACCUMULATOR
  // Chunks enter left-aligned below the bits already held, and whole words leave from the top
  logic [PACK_W-1:0]       acc_q;
  logic [PACK_FILL_W-1:0]  fill_q;
  logic [PACK_W-1:0]       acc_shifted;
  logic [PACK_FILL_W-1:0]  fill_base;
  logic [PACK_FILL_W-1:0]  fill_sum;
  logic [PACK_W-1:0]       chunk_placed;
  logic                    out_ready;
  logic                    emit_word;
  logic                    emit_crc;
  logic [LINK_W-1:0]       emit_data;
  logic                    trailer_in_acc_q;
  logic                    crc_pending_q;
  logic [LINK_W-1:0]       crc_q;
  logic [LINK_W-1:0]       crc_next;
  logic [WORD_COUNT_W-1:0] word_count_q;

  assign packer_room = (fill_q < PACK_FILL_W'(ROOM_WORDS * LINK_W));
  assign packer_empty = (fill_q == '0);
  assign packer_word_count = word_count_q;

  assign emit_crc = crc_pending_q && out_ready;
  assign emit_word = !crc_pending_q && (fill_q >= PACK_FILL_W'(LINK_W)) && out_ready;
  assign emit_data = crc_pending_q ? ~crc_q : acc_q[PACK_W-1-:LINK_W];

  assign acc_shifted = emit_word ? {acc_q[PACK_W-LINK_W-1:0], LINK_W'(0)} : acc_q;
  assign fill_base = emit_word ? (fill_q - PACK_FILL_W'(LINK_W)) : fill_q;
  assign chunk_placed = {chunk_data, (PACK_W - LINK_W)'(0)} >> fill_base;
  assign fill_sum = fill_base + PACK_FILL_W'(chunk_length);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
      fill_q <= '0;
    end else if (chunk_push) begin
      acc_q <= acc_shifted | chunk_placed;
      // Padding rounds the fill up to a whole word, and the bits below are already zero
      if (chunk_pad && (fill_sum[WORD_OFFSET-1:0] != '0)) begin
        fill_q <= {fill_sum[PACK_FILL_W-1:WORD_OFFSET] + 1'b1, WORD_OFFSET'(0)};
      end else begin
        fill_q <= fill_sum;
      end
    end else if (emit_word) begin
      acc_q <= acc_shifted;
      fill_q <= fill_base;
    end
  end

  // The word after the trailer is the CRC, which takes the next free output slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trailer_in_acc_q <= 1'b0;
      crc_pending_q <= 1'b0;
    end else begin
      if (chunk_push && chunk_trailer) begin
        trailer_in_acc_q <= 1'b1;
      end else if (emit_word) begin
        trailer_in_acc_q <= 1'b0;
      end
      if (emit_word && trailer_in_acc_q) begin
        crc_pending_q <= 1'b1;
      end else if (emit_crc) begin
        crc_pending_q <= 1'b0;
      end
    end
  end

  // WORD COUNT AND CRC
  dky_crc32_step u_crc_step (
    .crc_state (crc_q),
    .crc_word  (acc_q[PACK_W-1-:LINK_W]),
    .crc_next  (crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CRC_INIT;
      word_count_q <= '0;
    end else if (emit_crc) begin
      crc_q <= CRC_INIT;
      word_count_q <= '0;
    end else if (emit_word) begin
      crc_q <= crc_next;
      word_count_q <= word_count_q + 1'b1;
    end
  end

  // SKID BUFFER
  logic              main_valid_q;
  logic [LINK_W-1:0] main_data_q;
  logic              main_last_q;
  logic              skid_valid_q;
  logic [LINK_W-1:0] skid_data_q;
  logic              skid_last_q;
  logic              link_take;
  logic              emit;

  assign out_ready = !skid_valid_q;
  assign emit = emit_word || emit_crc;
  assign link_take = main_valid_q && link_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      main_data_q <= '0;
      main_last_q <= 1'b0;
    end else if (!main_valid_q || link_take) begin
      if (skid_valid_q) begin
        main_valid_q <= 1'b1;
        main_data_q <= skid_data_q;
        main_last_q <= skid_last_q;
      end else if (emit) begin
        main_valid_q <= 1'b1;
        main_data_q <= emit_data;
        main_last_q <= emit_crc;
      end else begin
        main_valid_q <= 1'b0;
        main_last_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
      skid_data_q <= '0;
      skid_last_q <= 1'b0;
    end else if (skid_valid_q && (!main_valid_q || link_take)) begin
      skid_valid_q <= 1'b0;
    end else if (emit && main_valid_q && !link_take) begin
      skid_valid_q <= 1'b1;
      skid_data_q <= emit_data;
      skid_last_q <= emit_crc;
    end
  end

  assign packer_busy = !packer_empty || trailer_in_acc_q || crc_pending_q || main_valid_q;

  assign link_valid = main_valid_q;
  assign link_data = main_data_q;
  assign link_last = main_last_q;

endmodule
