// Reset of the synthesized netlist from an unknown start, checked at the top ports.
module dky_netlist_reset_tb;

  timeunit 1ps; timeprecision 1ps;

  localparam int NUM_CHANNELS = 128;
  localparam int CLOCK_PERIOD = 2272;
  localparam int RESET_CYCLES = 8;
  localparam int RELEASE_CYCLES = 2;  // synchroniser depth
  localparam int CROSSING_CYCLES = 11;
  localparam int APB_WAIT_LIMIT = 2;
  localparam int DEFAULT_RUN_CYCLES = 220;
  localparam int ERROR_PRINT_LIMIT = 20;
  localparam logic [15:0] ID_ADDRESS = 16'h0000;
  localparam logic [31:0] ID_VALUE = 32'h444B_5A01;
  localparam logic [13:0] IDLE_SAMPLE = 14'd400;

  logic                        clk;
  logic                        rst_n;
  logic                        test_mode;
  logic [14*NUM_CHANNELS-1:0]  adc_sample;
  logic                        adc_strobe;
  logic                        fcmd_bcr;
  logic                        fcmd_ecr;
  logic                        fcmd_resync;
  logic                        fcmd_cal;
  logic                        fcmd_l1a;
  logic                        apb_psel;
  logic                        apb_penable;
  logic                        apb_pwrite;
  logic [15:0]                 apb_paddr;
  logic [31:0]                 apb_pwdata;
  logic [3:0]                  apb_pstrb;
  logic [2:0]                  apb_pprot;
  logic [31:0]                 apb_prdata;
  logic                        apb_pready;
  logic                        apb_pslverr;
  logic [31:0]                 link_data;
  logic                        link_valid;
  logic                        link_last;
  logic                        link_ready;
  logic [7:0]                  edge_left_out;
  logic [7:0]                  edge_right_out;
  logic [7:0]                  edge_left_in;
  logic [7:0]                  edge_right_in;
  logic                        cal_inject;
  logic                        alarm;

  int                          errors;
  int                          run_cycles;
  int                          cycle;
  bit                          strobing;

  dky_top u_top (
    .clk           (clk),
    .rst_n         (rst_n),
    .test_mode     (test_mode),
    .adc_sample    (adc_sample),
    .adc_strobe    (adc_strobe),
    .fcmd_bcr      (fcmd_bcr),
    .fcmd_ecr      (fcmd_ecr),
    .fcmd_resync   (fcmd_resync),
    .fcmd_cal      (fcmd_cal),
    .fcmd_l1a      (fcmd_l1a),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_pstrb     (apb_pstrb),
    .apb_pprot     (apb_pprot),
    .apb_prdata    (apb_prdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .link_data     (link_data),
    .link_valid    (link_valid),
    .link_last     (link_last),
    .link_ready    (link_ready),
    .edge_left_out (edge_left_out),
    .edge_right_out(edge_right_out),
    .edge_left_in  (edge_left_in),
    .edge_right_in (edge_right_in),
    .cal_inject    (cal_inject),
    .alarm         (alarm)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // CHECKS
  function automatic void fail(string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) $error("cycle %0d: %s", cycle, message);
  endfunction

  // Case equality, so an unknown bit fails as a wrong value does
  function automatic void expect_reset_outputs(string when);
    if (apb_pready !== 1'b0 || apb_pslverr !== 1'b0 || apb_prdata !== '0)
      fail($sformatf("%s: APB response %b %b %h, expected idle", when, apb_pready, apb_pslverr,
                     apb_prdata));
    if (link_valid !== 1'b0 || link_last !== 1'b0 || link_data !== '0)
      fail($sformatf("%s: link %b %b %h, expected idle", when, link_valid, link_last, link_data));
    if (edge_left_out !== '0 || edge_right_out !== '0 || cal_inject !== 1'b0 || alarm !== 1'b0)
      fail($sformatf("%s: edge %b %b, cal_inject %b, alarm %b, expected zero", when, edge_left_out,
                     edge_right_out, cal_inject, alarm));
  endfunction

  function automatic void expect_known_controls();
    if ($isunknown(
            {link_valid, link_last, apb_pready, apb_pslverr, alarm, cal_inject, edge_left_out,
             edge_right_out}
        ))
      fail($sformatf("unknown control: link %b %b, APB %b %b, alarm %b, cal %b, edge %b %b",
                     link_valid, link_last, apb_pready, apb_pslverr, alarm, cal_inject,
                     edge_left_out, edge_right_out));

    // No L1A is sent, so no frame may start
    if (link_valid === 1'b1) fail("link_valid without a trigger");
  endfunction

  // STIMULUS
  // Inputs change on the falling edge and outputs are sampled there
  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    adc_strobe = strobing && (cycle % CROSSING_CYCLES == 0);
  endtask

  task automatic read_first_cycle(logic [15:0] address, logic [31:0] expected);
    int waits;

    apb_psel = 1'b1;
    apb_paddr = address;
    apb_pwrite = 1'b0;
    next_cycle();
    apb_penable = 1'b1;
    waits = 0;
    while (apb_pready !== 1'b1) begin
      expect_known_controls();
      if (waits++ == APB_WAIT_LIMIT) begin
        fail($sformatf("read of %h took more than %0d wait states", address, APB_WAIT_LIMIT));
        break;
      end
      next_cycle();
    end
    if (apb_pslverr !== 1'b0) fail($sformatf("read of %h: apb_pslverr %b", address, apb_pslverr));
    if (apb_prdata !== expected)
      fail($sformatf("read of %h: %h, expected %h", address, apb_prdata, expected));
    next_cycle();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    strobing = 1'b0;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = DEFAULT_RUN_CYCLES;

    // Every input known from time 0, every flop and memory left unknown
    rst_n = 1'b0;
    test_mode = 1'b0;
    adc_sample = {NUM_CHANNELS{IDLE_SAMPLE}};
    adc_strobe = 1'b0;
    fcmd_bcr = 1'b0;
    fcmd_ecr = 1'b0;
    fcmd_resync = 1'b0;
    fcmd_cal = 1'b0;
    fcmd_l1a = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    link_ready = 1'b1;
    edge_left_in = '0;
    edge_right_in = '0;

    // Reset held, before and after the first clock edges, with a read of ID waiting in it
    #(CLOCK_PERIOD / 4);
    expect_reset_outputs("reset before the first edge");
    apb_psel  = 1'b1;
    apb_paddr = ID_ADDRESS;
    repeat (RESET_CYCLES) begin
      next_cycle();
      apb_penable = 1'b1;
      expect_reset_outputs("reset held");
    end
    apb_psel    = 1'b0;
    apb_penable = 1'b0;

    // Synchronised release
    rst_n = 1'b1;
    repeat (RELEASE_CYCLES) begin
      expect_reset_outputs("reset release");
      next_cycle();
    end

    // First cycle out of reset: a read and the first strobe
    cycle = 0;
    strobing = 1'b1;
    adc_strobe = 1'b1;
    expect_known_controls();
    read_first_cycle(ID_ADDRESS, ID_VALUE);
    repeat (run_cycles) begin
      expect_known_controls();
      next_cycle();
    end

    $display("%s netlist reset: %0d cycles after release, %0d errors",
             errors == 0 ? "PASS" : "FAIL", run_cycles, errors);
    $finish;
  end

endmodule
