// Parser gate-level reset check from X

`timescale 1ns / 1ps

module prs_gls_reset;

  localparam integer PERIOD = 10;
  localparam integer RESET_CYCLES = 4;
  localparam integer CHECK_CYCLES = 64;
  localparam integer PHV_W = 1792;
  localparam integer BEAT_W = 512;
  localparam integer BEAT_BYTES = 64;
  localparam integer CAUSE_BITS = 6;
  localparam logic [11:0] ID = 12'h000;
  localparam logic [31:0] ID_VALUE = 32'h4750_0001;

  `include "prs_gls_top.svh"

  // Control outputs checked in every cycle
  localparam integer NUM_OUTPUTS = 9;
  localparam integer SHOWN = 20;

  reg fill;
  integer cycle;
  integer errors;
  integer checks;
  integer output_index;
  reg [8*12-1:0] output_name[NUM_OUTPUTS];
  integer x_cycles[NUM_OUTPUTS];
  integer x_first[NUM_OUTPUTS];
  integer x_last[NUM_OUTPUTS];

  // Check one control output
  task check_known(input integer index, input [8*12-1:0] name, input [CAUSE_BITS-1:0] value);
    begin
      checks = checks + 1;
      output_name[index] = name;
      if ($isunknown(value)) begin
        errors = errors + 1;
        if (x_cycles[index] == 0) x_first[index] = cycle;
        x_cycles[index] = x_cycles[index] + 1;
        x_last[index]   = cycle;
        if (errors <= SHOWN)
          $display(
              "gls reset: cycle %0d after reset, %0s is %b",
              cycle,
              name,
              name == "o_phv_cause" ? value : value[0]
          );
      end
    end
  endtask

  // Check one output against its value
  task check_value(input [8*12-1:0] name, input [31:0] value, input [31:0] want);
    begin
      checks = checks + 1;
      if (value !== want) begin
        errors = errors + 1;
        $display("gls reset: cycle %0d after reset, %0s is %h, expected %h", cycle, name, value,
                 want);
      end
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle  = -RESET_CYCLES;
    for (output_index = 0; output_index < NUM_OUTPUTS; output_index = output_index + 1) begin
      output_name[output_index] = "";
      x_cycles[output_index] = 0;
      x_first[output_index] = -1;
      x_last[output_index] = -1;
    end

    // Hold reset with every valid low and the data at zero
    // With +DATA_X the data inputs are unknown instead. Gate-level X pessimism can then show X
    // on an output whose logic ignores that data.
    i_rst_n = 1'b0;
    i_test_enable = 1'b0;
    i_s_tvalid = 1'b0;
    i_m_tready = 1'b1;
    i_phv_ready = 1'b1;
    i_psel = 1'b0;
    i_penable = 1'b0;
    fill = $test$plusargs("DATA_X") ? 1'bx : 1'b0;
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

    // Check that reset holds the four handshake outputs low
    repeat (RESET_CYCLES) begin
      #(PERIOD / 4);
      check_value("o_s_tready", {31'd0, o_s_tready}, 32'd0);
      check_value("o_m_tvalid", {31'd0, o_m_tvalid}, 32'd0);
      check_value("o_phv_valid", {31'd0, o_phv_valid}, 32'd0);
      check_value("o_pready", {31'd0, o_pready}, 32'd0);
      @(negedge i_clk);
      cycle = cycle + 1;
    end

    // Release reset and start the ID read in the same cycle
    i_rst_n = 1'b1;
    i_psel = 1'b1;
    i_penable = 1'b0;
    i_pwrite = 1'b0;
    i_paddr = ID;
    i_pstrb = 4'h0;
    $display("gls reset: reset released, setup phase of an ID read in cycle 0");

    // Check the control outputs in every cycle after reset
    // The first check is in the first cycle after reset ends, before its closing edge.
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      #(PERIOD / 4);
      check_known(0, "o_s_tready", o_s_tready);
      check_known(1, "o_m_tvalid", o_m_tvalid);
      check_known(2, "o_m_tlast", o_m_tlast);
      check_known(3, "o_m_tuser", o_m_tuser);
      check_known(4, "o_phv_valid", o_phv_valid);
      check_known(5, "o_phv_error", o_phv_error);
      check_known(6, "o_phv_cause", o_phv_cause);
      check_known(7, "o_pready", o_pready);
      check_known(8, "o_pslverr", o_pslverr);

      // Check the access phase of the ID read
      if (cycle == 1) begin
        check_value("o_pready", {31'd0, o_pready}, 32'd1);
        check_value("o_prdata", o_prdata, ID_VALUE);
        check_value("o_pslverr", {31'd0, o_pslverr}, 32'd0);
        $display("gls reset: ID read returned %h, o_pready %b, o_pslverr %b", o_prdata, o_pready,
                 o_pslverr);
      end
      @(negedge i_clk);
      if (cycle == 0) i_penable = 1'b1;
      if (cycle == 1) begin
        i_psel = 1'b0;
        i_penable = 1'b0;
        i_paddr = {12{fill}};
        i_pstrb = {4{fill}};
      end
    end

    // Sum up the unknown outputs
    if (errors > SHOWN) $display("gls reset: %0d more failures not shown", errors - SHOWN);
    for (output_index = 0; output_index < NUM_OUTPUTS; output_index = output_index + 1) begin
      if (x_cycles[output_index] > 0)
        $display(
            "gls reset: %0s unknown in %0d of %0d cycles, cycles %0d to %0d",
            output_name[output_index],
            x_cycles[output_index],
            CHECK_CYCLES,
            x_first[output_index],
            x_last[output_index]
        );
    end
    $display("gls reset: %0d checks over %0d cycles of reset and %0d after it", checks,
             RESET_CYCLES, CHECK_CYCLES);
    $display("gls reset: %0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $finish;
    else $fatal(1, "gls reset: failed");
  end

endmodule
