// Assertions for dky_link_packer.
module dky_link_packer_checker
  import dky_pkg::*;
#(
  localparam int CHUNK_LENGTH_W = 6,
  localparam int PACK_WORDS = 4,
  localparam int ROOM_WORDS = 3,
  localparam int PACK_FILL_W = $clog2(PACK_WORDS * LINK_W + 1)
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      chunk_push,
  input logic [CHUNK_LENGTH_W-1:0] chunk_length,
  input logic                      packer_room,
  input logic [LINK_W-1:0]         link_data,
  input logic                      link_valid,
  input logic                      link_last,
  input logic                      link_ready,
  input logic [PACK_FILL_W-1:0]    fill_q,
  input logic                      emit_word,
  input logic                      crc_pending_q,
  input logic                      main_valid_q,
  input logic                      skid_valid_q
);

  // INPUT
  push_only_with_room: assert property (
    @(posedge clk) disable iff (!rst_n)
    chunk_push |-> packer_room
  );

  chunk_fits_word: assert property (
    @(posedge clk) disable iff (!rst_n)
    chunk_push |-> int'(chunk_length) <= LINK_W
  );

  room_below_three_words: assert property (
    @(posedge clk) disable iff (!rst_n)
    packer_room == (int'(fill_q) < ROOM_WORDS * LINK_W)
  );

  fill_in_range: assert property (
    @(posedge clk) disable iff (!rst_n)
    int'(fill_q) <= PACK_WORDS * LINK_W
  );

  // ACCUMULATOR TO OUTPUT
  word_leaves_when_held: assert property (
    @(posedge clk) disable iff (!rst_n)
    emit_word == (!crc_pending_q && !skid_valid_q && int'(fill_q) >= LINK_W)
  );

  // OUTPUT
  // The packer's clock is gated and stops in reset, so a reset can fall between two of its
  // edges without any edge seeing rst_n low. A word held at the edge before such a reset is
  // gone at the edge after it.
  logic reset_since_edge_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_since_edge_q <= 1'b1;
    end else begin
      reset_since_edge_q <= 1'b0;
    end
  end

  skid_behind_main: assert property (
    @(posedge clk) disable iff (!rst_n)
    skid_valid_q |-> main_valid_q
  );

  held_until_taken: assert property (
    @(posedge clk) disable iff (!rst_n)
    link_valid && !link_ready
    |=> reset_since_edge_q || (link_valid && $stable(link_data) && $stable(link_last))
  );

  crc_leaves_at_once: assert property (
    @(posedge clk) disable iff (!rst_n)
    crc_pending_q && !skid_valid_q |=> !crc_pending_q
  );

endmodule

bind dky_link_packer dky_link_packer_checker u_checker (.*);
