// Formal harness for the triplicated register under one upset.
module dky_tmr_reg_formal #(
  parameter int               WIDTH       = 4,
  parameter logic [WIDTH-1:0] RESET_VALUE = 4'b1010
) (
  input logic             clk,
  input logic             rst_n,
  input logic             tmr_load,
  input logic [WIDTH-1:0] tmr_load_value,
  input logic             tmr_scrub,
  input logic [WIDTH-1:0] upset_value,
  input logic [1:0]       upset_copy,  // 0 for no upset
  input logic [WIDTH-1:0] upset_flip
);

  localparam logic [1:0] COPY_A = 2'd1;
  localparam logic [1:0] COPY_B = 2'd2;
  localparam logic [1:0] COPY_C = 2'd3;

  logic [WIDTH-1:0] tmr_voted;
  logic             tmr_mismatch;
  logic [2:0]       tmr_copy_write;

  dky_tmr_reg #(
    .WIDTH       (WIDTH),
    .RESET_VALUE (RESET_VALUE)
  ) u_tmr (
    .clk            (clk),
    .tmr_copy_clk   ({3{clk}}),
    .rst_n          (rst_n),
    .tmr_load       (tmr_load),
    .tmr_load_value (tmr_load_value),
    .tmr_scrub      (tmr_scrub),
    .tmr_voted      (tmr_voted),
    .tmr_mismatch   (tmr_mismatch),
    .tmr_copy_write (tmr_copy_write)
  );

  // SINGLE UPSET
  // The three copies are the whole state, so starting from every state that
  // one upset of one bit can leave covers an upset in any cycle. The first
  // cycle holds the copies that a load of upset_value and then the flip of
  // bit upset_flip in copy upset_copy leave, and the reference starts at
  // upset_value.
  logic             started_q = 1'b0;
  logic [WIDTH-1:0] expected_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  upset_one_bit: assume property (
    @(posedge clk) (upset_flip & (upset_flip - 1'b1)) == '0
  );

  upset_start_a: assume property (
    @(posedge clk) started_q
        || u_tmr.copy_a == (upset_copy == COPY_A ? upset_value ^ upset_flip : upset_value)
  );

  upset_start_b: assume property (
    @(posedge clk) started_q
        || u_tmr.copy_b == (upset_copy == COPY_B ? upset_value ^ upset_flip : upset_value)
  );

  upset_start_c: assume property (
    @(posedge clk) started_q
        || u_tmr.copy_c == (upset_copy == COPY_C ? upset_value ^ upset_flip : upset_value)
  );

  start_out_of_reset: assume property (@(posedge clk) started_q || rst_n);

  // REFERENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= RESET_VALUE;
    end else if (!started_q) begin
      expected_q <= tmr_load ? tmr_load_value : upset_value;
    end else if (tmr_load) begin
      expected_q <= tmr_load_value;
    end
  end

  // PAST INPUTS
  logic             load_q;
  logic             scrub_q;
  logic [WIDTH-1:0] load_value_q;
  logic             active_q;

  always_ff @(posedge clk) begin
    load_q <= tmr_load;
    scrub_q <= tmr_scrub;
    load_value_q <= tmr_load_value;
    active_q <= rst_n;
  end

  // VOTE
  voted_is_loaded: assert property (
    @(posedge clk) !started_q || tmr_voted == expected_q
  );

  first_vote_is_loaded: assert property (
    @(posedge clk) started_q || tmr_voted == upset_value
  );

  // COPY CLOCKS
  // With one upset, a scrub opens the clock of the upset copy alone
  logic single_copy_write;

  assign single_copy_write = (tmr_copy_write != '0)
      && ((tmr_copy_write & (tmr_copy_write - 1'b1)) == '0);

  scrub_writes_upset_copy: assert property (
    @(posedge clk) !started_q || !rst_n || tmr_load || !tmr_scrub || !tmr_mismatch
        || single_copy_write
  );

  idle_copies_closed: assert property (
    @(posedge clk) !started_q || !rst_n || tmr_load || (tmr_scrub && tmr_mismatch)
        || tmr_copy_write == '0
  );

  // SCRUB AND LOAD
  scrub_restores_agreement: assert property (
    @(posedge clk) !started_q || !rst_n || !active_q || !scrub_q || !tmr_mismatch
  );

  load_restores_agreement: assert property (
    @(posedge clk) !started_q || !rst_n || !active_q || !load_q || !tmr_mismatch
  );

  load_wins_over_scrub: assert property (
    @(posedge clk) !started_q || !rst_n || !active_q || !(load_q && scrub_q)
        || tmr_voted == load_value_q
  );

endmodule
