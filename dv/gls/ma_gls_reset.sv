// Match-action stage gate-level reset check from X

`timescale 1ns / 1ps

module ma_gls_reset;

  localparam integer PERIOD = 10;
  localparam integer RESET_CYCLES = 4;
  localparam integer CHECK_CYCLES = 600;
  localparam integer PHV_W = 1792;
  localparam integer SHOWN = 20;

  // Registers read after reset
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] UNMAPPED = 12'h020;
  localparam logic [31:0] ID_VALUE = 32'h474D_0001;
  localparam logic [31:0] STATUS_CLEARING = 32'h0000_000C;
  localparam logic [31:0] STATUS_IDLE = 32'h0000_0008;

  // Reads: setup cycle, address, expected data and PSLVERR
  localparam integer NUM_READS = 4;
  localparam integer LAST_READ = CHECK_CYCLES - 4;
  integer read_cycle[NUM_READS];
  reg [11:0] read_address[NUM_READS];
  reg [31:0] read_want[NUM_READS];
  reg read_error[NUM_READS];
  reg [8*12-1:0] read_name[NUM_READS];

  `include "ma_gls_top.svh"

  // Control outputs checked in every cycle
  localparam integer NUM_OUTPUTS = 5;

  reg fill;
  integer cycle;
  integer errors;
  integer checks;
  integer index;
  integer reads_done;
  reg [8*12-1:0] output_name[NUM_OUTPUTS];
  integer x_cycles[NUM_OUTPUTS];
  integer x_first[NUM_OUTPUTS];
  integer x_last[NUM_OUTPUTS];

  // Check that one control output is known
  task check_known(input integer slot, input [8*12-1:0] name, input value);
    begin
      checks = checks + 1;
      output_name[slot] = name;
      if (value !== 1'b0 && value !== 1'b1) begin
        errors = errors + 1;
        if (x_cycles[slot] == 0) x_first[slot] = cycle;
        x_cycles[slot] = x_cycles[slot] + 1;
        x_last[slot]   = cycle;
        if (errors <= SHOWN) $display("gls reset: cycle %0d, %0s is %b", cycle, name, value);
      end
    end
  endtask

  // Check one output against its value
  task check_value(input [8*12-1:0] name, input [31:0] value, input [31:0] want);
    begin
      checks = checks + 1;
      if (value !== want) begin
        errors = errors + 1;
        if (errors <= SHOWN)
          $display("gls reset: cycle %0d, %0s is %h, expected %h", cycle, name, value, want);
      end
    end
  endtask

  // Describe one read
  task set_read(input integer slot, input integer setup, input [8*12-1:0] name,
                input [11:0] address, input [31:0] want, input error);
    begin
      read_cycle[slot] = setup;
      read_name[slot] = name;
      read_address[slot] = address;
      read_want[slot] = want;
      read_error[slot] = error;
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    reads_done = 0;
    cycle = -RESET_CYCLES;
    for (index = 0; index < NUM_OUTPUTS; index = index + 1) begin
      output_name[index] = "";
      x_cycles[index] = 0;
      x_first[index] = -1;
      x_last[index] = -1;
    end

    // Plan the reads, the first one in the first cycle after reset
    set_read(0, 0, "ID", ID, ID_VALUE, 1'b0);
    set_read(1, 2, "STATUS", STATUS, STATUS_CLEARING, 1'b0);
    set_read(2, 4, "unmapped", UNMAPPED, 32'd0, 1'b1);
    set_read(3, LAST_READ, "STATUS", STATUS, STATUS_IDLE, 1'b0);

    // Hold reset with every valid low and the data at zero
    // With +DATA_X the data inputs are unknown instead. Gate-level X pessimism can then show X
    // on an output whose logic ignores that data.
    i_rst_n = 1'b0;
    i_test_enable = 1'b0;
    i_phv_valid = 1'b0;
    i_phv_ready = 1'b1;
    i_psel = 1'b0;
    i_penable = 1'b0;
    fill = $test$plusargs("DATA_X") ? 1'bx : 1'b0;
    i_phv_data = {PHV_W{fill}};
    i_phv_bitmap = {32{fill}};
    i_phv_prog = {4{fill}};
    i_phv_offset = {8{fill}};
    i_phv_l4_csum = {16{fill}};
    i_phv_l4_sum = {16{fill}};
    i_phv_error = fill;
    i_pwrite = fill;
    i_paddr = {12{fill}};
    i_pwdata = {32{fill}};
    i_pstrb = {4{fill}};
    i_pprot = {3{fill}};
    $display("gls reset: %0d cycles of reset from X", RESET_CYCLES);

    // Check that reset holds the handshake outputs low, and the APB outputs at zero once
    // an edge has passed in reset
    repeat (RESET_CYCLES) begin
      #(PERIOD / 4);
      check_value("o_phv_ready", {31'd0, o_phv_ready}, 32'd0);
      check_value("o_phv_valid", {31'd0, o_phv_valid}, 32'd0);
      check_value("o_pready", {31'd0, o_pready}, 32'd0);
      if (cycle > -RESET_CYCLES) begin
        check_value("o_pslverr", {31'd0, o_pslverr}, 32'd0);
        check_value("o_prdata", o_prdata, 32'd0);
      end
      @(negedge i_clk);
      cycle = cycle + 1;
    end

    // Release reset
    i_rst_n = 1'b1;
    $display("gls reset: reset released, %0d cycles checked after it", CHECK_CYCLES);

    // Check the control outputs in every cycle after reset
    // Each cycle is checked before its closing edge, and an APB read is started in the setup
    // cycles that the plan names.
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      for (index = 0; index < NUM_READS; index = index + 1) begin
        if (cycle == read_cycle[index]) begin
          i_psel = 1'b1;
          i_penable = 1'b0;
          i_pwrite = 1'b0;
          i_paddr = read_address[index];
          i_pstrb = 4'h0;
          $display("gls reset: cycle %0d, setup phase of a %0s read", cycle, read_name[index]);
        end
      end
      #(PERIOD / 4);
      check_known(0, "o_phv_ready", o_phv_ready);
      check_known(1, "o_phv_valid", o_phv_valid);
      check_known(2, "o_phv_error", o_phv_error);
      check_known(3, "o_pready", o_pready);
      check_known(4, "o_pslverr", o_pslverr);

      // Keep the PHV ports quiet, because CTRL.ENABLE is clear and no PHV was offered
      check_value("o_phv_ready", {31'd0, o_phv_ready}, 32'd0);
      check_value("o_phv_valid", {31'd0, o_phv_valid}, 32'd0);

      // Check the access phase of each read
      for (index = 0; index < NUM_READS; index = index + 1) begin
        if (cycle == read_cycle[index] + 1) begin
          check_value("o_pready", {31'd0, o_pready}, 32'd1);
          check_value("o_prdata", o_prdata, read_want[index]);
          check_value("o_pslverr", {31'd0, o_pslverr}, {31'd0, read_error[index]});
          $display("gls reset: cycle %0d, %0s read returned %h, o_pready %b, o_pslverr %b", cycle,
                   read_name[index], o_prdata, o_pready, o_pslverr);
          reads_done = reads_done + 1;
        end else if (cycle == read_cycle[index]) begin
          check_value("o_pready", {31'd0, o_pready}, 32'd0);
        end
      end
      @(negedge i_clk);
      for (index = 0; index < NUM_READS; index = index + 1) begin
        if (cycle == read_cycle[index]) i_penable = 1'b1;
        if (cycle == read_cycle[index] + 1) begin
          i_psel = 1'b0;
          i_penable = 1'b0;
          i_paddr = {12{fill}};
          i_pstrb = {4{fill}};
        end
      end
    end

    // Sum up the unknown outputs
    if (errors > SHOWN) $display("gls reset: %0d more failures not shown", errors - SHOWN);
    for (index = 0; index < NUM_OUTPUTS; index = index + 1) begin
      if (x_cycles[index] > 0)
        $display(
            "gls reset: %0s unknown in %0d of %0d cycles, cycles %0d to %0d",
            output_name[index],
            x_cycles[index],
            CHECK_CYCLES,
            x_first[index],
            x_last[index]
        );
    end
    if (reads_done != NUM_READS) begin
      errors = errors + 1;
      $display("gls reset: %0d of %0d reads checked", reads_done, NUM_READS);
    end
    $display("gls reset: %0d checks over %0d cycles of reset and %0d after it, %0d reads", checks,
             RESET_CYCLES, CHECK_CYCLES, reads_done);
    $display("gls reset: %0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $finish;
    else $fatal(1, "gls reset: failed");
  end

endmodule
