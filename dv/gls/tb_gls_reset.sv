// Gate-level reset check from X

`timescale 1ns / 1ps

module tb_gls_reset;

  localparam integer PERIOD = 10;
  localparam integer RESET_CYCLES = 4;
  localparam integer CHECK_CYCLES = 64;
  localparam integer PHV_W = 1792;
  localparam integer BEAT_W = 512;
  localparam integer BEAT_BYTES = 64;

  `include "gls_top.svh"

  reg fill;
  integer cycle;
  integer errors;
  integer checks;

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
    i_rst_n = 1'b0;
    i_test_enable = 1'b0;
    i_phv_valid = 1'b0;
    i_s_tvalid = 1'b0;
    i_m_tready = 1'b1;
    i_psel = 1'b0;
    i_penable = 1'b0;
    fill = $test$plusargs("DATA_X") ? 1'bx : 1'b0;
    i_phv_data = {PHV_W{fill}};
    i_phv_bitmap = {32{fill}};
    i_phv_prog = {4{fill}};
    i_phv_offset = {8{fill}};
    i_phv_l4_csum = {16{fill}};
    i_phv_l4_sum = {16{fill}};
    i_s_tdata = {BEAT_W{fill}};
    i_s_tkeep = {BEAT_BYTES{fill}};
    i_s_tlast = fill;
    i_s_tuser = fill;
    i_pwrite = fill;
    i_paddr = {12{fill}};
    i_pwdata = {32{fill}};
    i_pstrb = {4{fill}};
    i_pprot = {3{fill}};
    $display("gls reset: %0d cycles of reset from X", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge i_clk);

    // Release reset away from the clock edge
    @(negedge i_clk);
    i_rst_n = 1'b1;

    // Check the control outputs in every cycle after reset
    // The first check is in the first cycle after reset ends, before its closing edge.
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      #(PERIOD / 4);
      check_known("o_phv_ready", o_phv_ready);
      check_known("o_s_tready", o_s_tready);
      check_known("o_m_tvalid", o_m_tvalid);
      check_known("o_m_tlast", o_m_tlast);
      check_known("o_m_tuser", o_m_tuser);
      check_known("o_pready", o_pready);
      check_known("o_pslverr", o_pslverr);
      @(negedge i_clk);
    end

    $display("gls reset: %0d checks over %0d cycles", checks, CHECK_CYCLES);
    $display("gls reset: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
