// Gate-level reset check from X

`timescale 1ns / 1ps

module tb_gls_reset;

  localparam integer PERIOD = 10;
  localparam integer RESET_CYCLES = 4;
  localparam integer CHECK_CYCLES = 64;
  localparam integer PHV_W = 1792;
  localparam integer BEAT_W = 512;
  localparam integer KEEP_W = 64;

  reg clk;
  reg rst_n;
  reg test_enable;
  reg phv_valid;
  reg [PHV_W-1:0] phv_data;
  reg [31:0] phv_bitmap;
  reg [3:0] phv_prog;
  reg [7:0] phv_offset;
  reg [15:0] phv_l4_csum;
  reg [15:0] phv_l4_sum;
  reg s_tvalid;
  reg [BEAT_W-1:0] s_tdata;
  reg [KEEP_W-1:0] s_tkeep;
  reg s_tlast;
  reg s_tuser;
  reg m_tready;
  reg psel;
  reg penable;
  reg pwrite;
  reg [11:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;

  wire phv_ready;
  wire s_tready;
  wire m_tvalid;
  wire [BEAT_W-1:0] m_tdata;
  wire [KEEP_W-1:0] m_tkeep;
  wire m_tlast;
  wire m_tuser;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  reg fill;
  integer cycle;
  integer errors;
  integer checks;

  gdp_top dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_enable(test_enable),
      .i_phv_valid  (phv_valid),
      .o_phv_ready  (phv_ready),
      .i_phv_data   (phv_data),
      .i_phv_bitmap (phv_bitmap),
      .i_phv_prog   (phv_prog),
      .i_phv_offset (phv_offset),
      .i_phv_l4_csum(phv_l4_csum),
      .i_phv_l4_sum (phv_l4_sum),
      .i_s_tvalid   (s_tvalid),
      .o_s_tready   (s_tready),
      .i_s_tdata    (s_tdata),
      .i_s_tkeep    (s_tkeep),
      .i_s_tlast    (s_tlast),
      .i_s_tuser    (s_tuser),
      .o_m_tvalid   (m_tvalid),
      .i_m_tready   (m_tready),
      .o_m_tdata    (m_tdata),
      .o_m_tkeep    (m_tkeep),
      .o_m_tlast    (m_tlast),
      .o_m_tuser    (m_tuser),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr)
  );

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Check one control output
  task check_known(input [8*12-1:0] name, input value);
    begin
      checks = checks + 1;
      if (value !== 1'b0 && value !== 1'b1) begin
        errors = errors + 1;
        $display("gls reset: cycle %0d after reset, %0s is %b", cycle, name, value);
      end
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;

    // Hold reset with every valid low and the data at zero
    // With +DATA_X the data inputs are unknown instead. Gate-level X pessimism can then show X
    // on an output whose logic ignores that data.
    rst_n = 1'b0;
    test_enable = 1'b0;
    phv_valid = 1'b0;
    s_tvalid = 1'b0;
    m_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    fill = $test$plusargs("DATA_X") ? 1'bx : 1'b0;
    phv_data = {PHV_W{fill}};
    phv_bitmap = {32{fill}};
    phv_prog = {4{fill}};
    phv_offset = {8{fill}};
    phv_l4_csum = {16{fill}};
    phv_l4_sum = {16{fill}};
    s_tdata = {BEAT_W{fill}};
    s_tkeep = {KEEP_W{fill}};
    s_tlast = fill;
    s_tuser = fill;
    pwrite = fill;
    paddr = {12{fill}};
    pwdata = {32{fill}};
    pstrb = {4{fill}};
    pprot = {3{fill}};
    $display("gls reset: %0d cycles of reset from X", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);

    // Release reset away from the clock edge
    @(negedge clk);
    rst_n = 1'b1;

    // Check the control outputs in every cycle after reset
    // The first check is in the first cycle after reset ends, before its closing edge.
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      #(PERIOD / 4);
      check_known("o_phv_ready", phv_ready);
      check_known("o_s_tready", s_tready);
      check_known("o_m_tvalid", m_tvalid);
      check_known("o_m_tlast", m_tlast);
      check_known("o_m_tuser", m_tuser);
      check_known("o_pready", pready);
      check_known("o_pslverr", pslverr);
      @(negedge clk);
    end

    $display("gls reset: %0d checks over %0d cycles", checks, CHECK_CYCLES);
    $display("gls reset: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
