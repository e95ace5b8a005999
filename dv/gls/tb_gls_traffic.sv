// Gate-level traffic check from X

`timescale 1ns / 1ps

module tb_gls_traffic;

  localparam integer PERIOD = 10;
  localparam integer RESET_CYCLES = 8;
  localparam integer WAIT_CYCLES = 300;
  localparam integer RUN_CYCLES = 5000;
  localparam integer PHV_BYTES = 224;
  localparam integer PHV_W = 8 * PHV_BYTES;
  localparam integer BEAT_BYTES = 64;
  localparam integer BEAT_W = 8 * BEAT_BYTES;
  localparam integer MAX_BEATS = 8;
  localparam integer MAX_BYTES = MAX_BEATS * BEAT_BYTES;

  // Register map
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] SWAP = 12'h00C;
  localparam logic [11:0] ERR_STATUS = 12'h014;
  localparam logic [11:0] PROG_VALID = 12'h018;
  localparam logic [11:0] PKT_IN = 12'h020;
  localparam logic [11:0] PKT_OUT = 12'h024;
  localparam logic [11:0] ERRORS = 12'h028;
  localparam logic [11:0] DROPS = 12'h030;
  localparam logic [11:0] COMMIT = 12'h040;
  localparam logic [11:0] STAGE_SLOT = 12'h100;
  localparam logic [11:0] STAGE_POLICY = 12'h180;
  localparam logic [31:0] ID_VALUE = 32'h4744_0100;
  localparam logic [31:0] CTRL_ENABLE = 32'h0000_0001;
  localparam logic [31:0] STATUS_BANK = 32'h0000_0001;
  localparam logic [31:0] STATUS_IDLE = 32'h0000_0002;
  localparam logic [31:0] ERR_NO_PROG = 32'h0000_0080;
  localparam logic [31:0] ERR_ALL = 32'h0000_00FF;
  localparam logic [31:0] SLOT_UNUSED = 32'h0300_0000;
  localparam integer SLOT_LEN_SHIFT = 8;
  localparam integer SLOT_INDEX_SHIFT = 16;
  localparam integer NUM_SLOTS = 32;
  localparam integer BANK1_SHIFT = 16;

  // Case parameters
  localparam logic [3:0] PROG_UNWRITTEN = 4'd5;
  localparam logic [3:0] PROG_ETH = 4'd1;
  localparam integer ETH_BASE = 32;
  localparam integer ETH_LEN = 14;
  localparam integer ETH_INDEX = 0;

  `include "gls_top.svh"

  // Monitor state
  reg checking;
  integer cycle;
  integer x_count;
  integer x_first_cycle;
  reg [8*12-1:0] x_first_name;
  integer beats;
  reg [BEAT_W-1:0] beat_data[MAX_BEATS];
  reg [BEAT_BYTES-1:0] beat_keep[MAX_BEATS];
  reg beat_last[MAX_BEATS];
  reg beat_user[MAX_BEATS];
  integer beat_cycle[MAX_BEATS];
  integer extra_beats;
  reg first_beat_seen;
  integer idle_before;
  integer idle_after;
  integer data_x_before;
  integer keep_x_before;
  integer data_x_after;
  integer keep_x_after;

  // Results
  integer passed;
  integer failed;
  integer case_failed;
  integer case_x_start;
  integer case_x_cycle;
  reg [8*12-1:0] case_x_name;
  reg [7:0] packet[MAX_BYTES];
  reg [7:0] expected[MAX_BYTES];
  integer expected_len;
  reg [31:0] read_value;
  reg read_error;

  // Stop a hung run
  initial begin
    #(PERIOD * (RESET_CYCLES + RUN_CYCLES));
    $display("gls traffic: time-out after %0d cycles", RUN_CYCLES);
    $display("gls traffic: %0d passed, %0d failed", passed, failed + 1);
    $display("gls traffic: FAIL");
    $fatal(1, "gls traffic: time-out");
  end

  // Record one unknown output
  task automatic note_x(input [8*12-1:0] name, input integer width, input [BEAT_W-1:0] value);
    integer bit_index;
    integer unknown;
    begin
      x_count = x_count + 1;
      if (x_first_cycle < 0) begin
        x_first_cycle = cycle;
        x_first_name  = name;
      end
      if (x_count - case_x_start == 1) begin
        case_x_cycle = cycle;
        case_x_name  = name;
      end
      unknown = 0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1)
      if ($isunknown(value[bit_index])) unknown = unknown + 1;
      if (x_count <= 20)
        $display(
            "gls traffic: cycle %0d, %0s has %0d unknown bits of %0d", cycle, name, unknown, width
        );
    end
  endtask

  // Check the outputs in every cycle after reset
  // Outputs are sampled a quarter period after the falling edge, when the inputs driven at that
  // edge have settled and before the rising edge that takes a transfer.
  always begin
    @(negedge i_clk);
    #(PERIOD / 4);
    if (checking) begin
      if ($isunknown(o_phv_ready)) note_x("o_phv_ready", 1, o_phv_ready);
      if ($isunknown(o_s_tready)) note_x("o_s_tready", 1, o_s_tready);
      if ($isunknown(o_m_tvalid)) note_x("o_m_tvalid", 1, o_m_tvalid);
      if ($isunknown(o_m_tlast)) note_x("o_m_tlast", 1, o_m_tlast);
      if ($isunknown(o_m_tuser)) note_x("o_m_tuser", 1, o_m_tuser);
      if ($isunknown(o_pready)) note_x("o_pready", 1, o_pready);
      if ($isunknown(o_pslverr)) note_x("o_pslverr", 1, o_pslverr);
      if (o_m_tvalid === 1'b1) begin
        if ($isunknown(o_m_tdata)) note_x("o_m_tdata", BEAT_W, o_m_tdata);
        if ($isunknown(o_m_tkeep)) note_x("o_m_tkeep", BEAT_BYTES, o_m_tkeep);
      end

      // Count unknown data while no beat is offered
      if (o_m_tvalid === 1'b0) begin
        if (!first_beat_seen) begin
          idle_before = idle_before + 1;
          if ($isunknown(o_m_tdata)) data_x_before = data_x_before + 1;
          if ($isunknown(o_m_tkeep)) keep_x_before = keep_x_before + 1;
        end else begin
          idle_after = idle_after + 1;
          if ($isunknown(o_m_tdata)) data_x_after = data_x_after + 1;
          if ($isunknown(o_m_tkeep)) keep_x_after = keep_x_after + 1;
        end
      end

      // Capture the beat taken at the next rising edge
      if (o_m_tvalid === 1'b1 && i_m_tready === 1'b1) begin
        first_beat_seen = 1'b1;
        if (beats < MAX_BEATS) begin
          beat_data[beats] = o_m_tdata;
          beat_keep[beats] = o_m_tkeep;
          beat_last[beats] = o_m_tlast;
          beat_user[beats] = o_m_tuser;
          beat_cycle[beats] = cycle;
          beats = beats + 1;
        end else begin
          extra_beats = extra_beats + 1;
        end
      end
      cycle = cycle + 1;
    end
  end

  // Compare one value
  task automatic expect_value(input [8*40-1:0] what, input [31:0] seen, input [31:0] want);
    begin
      if (seen === want) begin
        passed = passed + 1;
        $display("gls traffic:   %0s = 0x%h", what, seen);
      end else begin
        failed = failed + 1;
        case_failed = case_failed + 1;
        $display("gls traffic:   %0s = 0x%h, expected 0x%h", what, seen, want);
        if ($isunknown(seen))
          $display("gls traffic:   %0s read in cycle %0d as %b", what, cycle, seen);
      end
    end
  endtask

  // Run one APB transfer
  task automatic apb(input write, input [11:0] address, input [31:0] data, output [31:0] rdata,
                     output error);
    integer waited;
    begin
      @(negedge i_clk);
      i_psel = 1'b1;
      i_penable = 1'b0;
      i_pwrite = write;
      i_paddr = address;
      i_pwdata = data;
      i_pstrb = 4'hF;
      @(negedge i_clk);
      i_penable = 1'b1;
      waited = 0;
      #(PERIOD / 4);
      while (o_pready !== 1'b1 && waited < WAIT_CYCLES) begin
        @(negedge i_clk);
        #(PERIOD / 4);
        waited = waited + 1;
      end
      rdata = o_prdata;
      error = o_pslverr;
      if (o_pready !== 1'b1) begin
        failed = failed + 1;
        case_failed = case_failed + 1;
        $display("gls traffic:   APB access to 0x%h got no o_pready in %0d cycles", address,
                 WAIT_CYCLES);
      end
      @(negedge i_clk);
      i_psel = 1'b0;
      i_penable = 1'b0;
    end
  endtask

  // Write a register and expect no error
  task automatic write_reg(input [11:0] address, input [31:0] data);
    reg [31:0] unused;
    reg error;
    begin
      apb(1'b1, address, data, unused, error);
      if (error !== 1'b0) begin
        failed = failed + 1;
        case_failed = case_failed + 1;
        $display("gls traffic:   write 0x%h to 0x%h ended with o_pslverr %b", data, address, error);
      end
    end
  endtask

  // Read a register and compare it
  task automatic check_reg(input [8*40-1:0] what, input [11:0] address, input [31:0] want);
    begin
      apb(1'b0, address, 32'd0, read_value, read_error);
      if (read_error !== 1'b0) begin
        failed = failed + 1;
        case_failed = case_failed + 1;
        $display("gls traffic:   read of 0x%h ended with o_pslverr %b", address, read_error);
      end
      expect_value(what, read_value, want);
    end
  endtask

  // Offer a PHV until it is taken
  task automatic send_phv(input [3:0] prog, input [31:0] bitmap, input [7:0] offset);
    integer waited;
    begin
      @(negedge i_clk);
      i_phv_valid = 1'b1;
      i_phv_prog = prog;
      i_phv_bitmap = bitmap;
      i_phv_offset = offset;
      waited = 0;
      #(PERIOD / 4);
      while (o_phv_ready !== 1'b1 && waited < WAIT_CYCLES) begin
        @(negedge i_clk);
        #(PERIOD / 4);
        waited = waited + 1;
      end
      if (o_phv_ready !== 1'b1) begin
        failed = failed + 1;
        case_failed = case_failed + 1;
        $display("gls traffic:   PHV not taken in %0d cycles", WAIT_CYCLES);
      end
      @(negedge i_clk);
      i_phv_valid = 1'b0;
    end
  endtask

  // Send the input packet of the given length
  task automatic send_payload(input integer length);
    integer beat;
    integer lane;
    integer waited;
    begin
      for (beat = 0; beat * BEAT_BYTES < length; beat = beat + 1) begin
        @(negedge i_clk);
        i_s_tvalid = 1'b1;
        i_s_tdata  = '0;
        i_s_tkeep  = '0;
        for (lane = 0; lane < BEAT_BYTES; lane = lane + 1) begin
          if (beat * BEAT_BYTES + lane < length) begin
            i_s_tdata[8*lane+:8] = packet[beat*BEAT_BYTES+lane];
            i_s_tkeep[lane] = 1'b1;
          end
        end
        i_s_tlast = (beat + 1) * BEAT_BYTES >= length;
        waited = 0;
        #(PERIOD / 4);
        while (o_s_tready !== 1'b1 && waited < WAIT_CYCLES) begin
          @(negedge i_clk);
          #(PERIOD / 4);
          waited = waited + 1;
        end
        if (o_s_tready !== 1'b1) begin
          failed = failed + 1;
          case_failed = case_failed + 1;
          $display("gls traffic:   payload beat %0d not taken in %0d cycles", beat, WAIT_CYCLES);
        end
      end
      @(negedge i_clk);
      i_s_tvalid = 1'b0;
      i_s_tlast  = 1'b0;
      i_s_tdata  = '0;
      i_s_tkeep  = '0;
    end
  endtask

  // Fill the input packet with a byte pattern
  task automatic make_packet(input integer length, input [7:0] seed);
    integer index;
    begin
      for (index = 0; index < MAX_BYTES; index = index + 1)
      packet[index] = (index < length) ? index[7:0] * 8'd13 + seed : 8'h00;
    end
  endtask

  // Wait for the tlast beat and compare the output packet
  task automatic check_packet(input reg want_user);
    integer waited;
    integer beat;
    integer lane;
    integer length;
    integer mismatches;
    integer keep_errors;
    reg [BEAT_BYTES-1:0] want_keep;
    begin
      waited = 0;
      while ((beats == 0 || beat_last[beats-1] !== 1'b1) && beats < MAX_BEATS &&
             waited < WAIT_CYCLES) begin
        @(negedge i_clk);
        waited = waited + 1;
      end

      // Wait a little longer for any beat that should not be there
      repeat (20) @(negedge i_clk);

      length = 0;
      mismatches = 0;
      keep_errors = 0;
      if (beats == 0 || beat_last[beats-1] !== 1'b1) begin
        failed = failed + 1;
        case_failed = case_failed + 1;
        $display("gls traffic:   no tlast beat in %0d cycles, %0d beats", WAIT_CYCLES, beats);
      end else begin
        for (beat = 0; beat < beats; beat = beat + 1) begin
          want_keep = '0;
          for (lane = 0; lane < BEAT_BYTES; lane = lane + 1)
          want_keep[lane] = (beat * BEAT_BYTES + lane < expected_len);
          if (beat_keep[beat] !== want_keep) begin
            keep_errors = keep_errors + 1;
            $display("gls traffic:   beat %0d tkeep %h, expected %h", beat, beat_keep[beat],
                     want_keep);
          end
          if (beat_last[beat] !== (beat == beats - 1)) begin
            keep_errors = keep_errors + 1;
            $display("gls traffic:   beat %0d tlast %b", beat, beat_last[beat]);
          end
          for (lane = 0; lane < BEAT_BYTES; lane = lane + 1) begin
            if (beat_keep[beat][lane] === 1'b1) begin
              if (length < MAX_BYTES && beat_data[beat][8*lane+:8] !== expected[length]) begin
                if (mismatches < 8)
                  $display(
                      "gls traffic:   byte %0d is %h, expected %h",
                      length,
                      beat_data[beat][8*lane+:8],
                      expected[length]
                  );
                mismatches = mismatches + 1;
              end
              length = length + 1;
            end
          end
        end
        $display("gls traffic:   %0d beats, %0d bytes, tuser %b on the tlast beat in cycle %0d",
                 beats, length, beat_user[beats-1], beat_cycle[beats-1]);
        if (beats == (expected_len + BEAT_BYTES - 1) / BEAT_BYTES && length == expected_len &&
            mismatches == 0 && keep_errors == 0 && extra_beats == 0 &&
            beat_user[beats-1] === want_user) begin
          passed = passed + 1;
        end else begin
          failed = failed + 1;
          case_failed = case_failed + 1;
          $display("gls traffic:   packet differs: expected %0d bytes in %0d beats with tuser %b",
                   expected_len, (expected_len + BEAT_BYTES - 1) / BEAT_BYTES, want_user);
        end
      end
    end
  endtask

  // Start a case
  task automatic open_case(input [8*80-1:0] title);
    begin
      $display("gls traffic: %0s", title);
      case_failed = 0;
      case_x_start = x_count;
      beats = 0;
      extra_beats = 0;
    end
  endtask

  // Close a case with its verdict
  task automatic close_case(input [8*8-1:0] label);
    begin
      if (x_count > case_x_start) begin
        failed = failed + 1;
        case_failed = case_failed + 1;
        $display("gls traffic:   %0d unknown outputs in checked cycles, the first %0s in cycle %0d",
                 x_count - case_x_start, case_x_name, case_x_cycle);
      end
      $display("gls traffic: %0s %0s", label, case_failed == 0 ? "PASS" : "FAIL");
    end
  endtask

  integer index;
  integer slot;

  initial begin
    passed = 0;
    failed = 0;
    checking = 1'b0;
    cycle = 0;
    x_count = 0;
    x_first_cycle = -1;
    x_first_name = "";
    case_x_start = 0;
    case_x_cycle = -1;
    case_x_name = "";
    beats = 0;
    extra_beats = 0;
    first_beat_seen = 1'b0;
    idle_before = 0;
    idle_after = 0;
    data_x_before = 0;
    keep_x_before = 0;
    data_x_after = 0;
    keep_x_after = 0;

    // Hold reset with every valid low and known data
    i_rst_n = 1'b0;
    i_test_enable = 1'b0;
    i_phv_valid = 1'b0;
    i_s_tvalid = 1'b0;
    i_m_tready = 1'b1;
    i_psel = 1'b0;
    i_penable = 1'b0;
    i_pwrite = 1'b0;
    i_paddr = '0;
    i_pwdata = '0;
    i_pstrb = '0;
    i_pprot = '0;
    i_phv_bitmap = '0;
    i_phv_prog = '0;
    i_phv_offset = '0;
    i_phv_l4_csum = '0;
    i_phv_l4_sum = '0;
    i_s_tdata = '0;
    i_s_tkeep = '0;
    i_s_tlast = 1'b0;
    i_s_tuser = 1'b0;

    // Fill the PHV, with an Ethernet header in the Ethernet slot
    for (index = 0; index < PHV_BYTES; index = index + 1)
    i_phv_data[8*index+:8] = index[7:0] ^ 8'h5A;
    for (index = 0; index < ETH_LEN; index = index + 1)
    i_phv_data[8*(ETH_BASE+index)+:8] = {8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h01,
                                       8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h02,
                                       8'h08, 8'h00} >> (8 * (ETH_LEN - 1 - index));

    $display("gls traffic: %0d cycles of reset from X", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge i_clk);

    // Release reset away from the clock edge
    @(negedge i_clk);
    i_rst_n  = 1'b1;
    checking = 1'b1;

    // Bring the block up
    open_case("setup: register reset values and CTRL.ENABLE");
    check_reg("ID", ID, ID_VALUE);
    check_reg("STATUS", STATUS, STATUS_IDLE);
    check_reg("PROG_VALID", PROG_VALID, 32'd0);
    check_reg("ERR_STATUS", ERR_STATUS, 32'd0);
    write_reg(CTRL, CTRL_ENABLE);
    check_reg("CTRL", CTRL, CTRL_ENABLE);
    close_case("setup");

    // Case 1: program entry never written
    // The program is not valid in bank 0, so the packet is sent without a header, with bytes P
    // onward of the input, and carries the NO_PROG error on its tlast beat.
    open_case("case 1: program 5 never written, bitmap all ones, P = 14, L = 64");
    make_packet(64, 8'h11);
    expected_len = 64 - 14;
    for (index = 0; index < MAX_BYTES; index = index + 1)
    expected[index] = (index < expected_len) ? packet[14+index] : 8'h00;
    fork
      send_phv(PROG_UNWRITTEN, 32'hFFFF_FFFF, 8'd14);
      send_payload(64);
    join
    check_packet(1'b1);
    check_reg("ERR_STATUS", ERR_STATUS, ERR_NO_PROG);
    check_reg("ERRORS", ERRORS, 32'd1);
    check_reg("PKT_IN", PKT_IN, 32'd1);
    check_reg("PKT_OUT", PKT_OUT, 32'd1);
    check_reg("DROPS", DROPS, 32'd0);
    close_case("case 1");

    // Case 2: committed Ethernet program
    // Every other staged slot must be marked unused, because a used slot of LEN 0 breaks R1.
    open_case("case 2: program 1 with a 14-byte Ethernet slot, P = 14, L = 100");
    write_reg(STAGE_SLOT, ETH_BASE | (ETH_LEN << SLOT_LEN_SHIFT) | (ETH_INDEX << SLOT_INDEX_SHIFT));
    for (slot = 1; slot < NUM_SLOTS; slot = slot + 1) write_reg(STAGE_SLOT + 4 * slot, SLOT_UNUSED);
    write_reg(STAGE_POLICY, 32'd0);
    write_reg(COMMIT, {28'd0, PROG_ETH});
    check_reg("PROG_VALID", PROG_VALID, 32'd1 << (BANK1_SHIFT + PROG_ETH));
    write_reg(SWAP, 32'd1);
    check_reg("STATUS", STATUS, STATUS_BANK | STATUS_IDLE);
    write_reg(ERR_STATUS, ERR_NO_PROG);
    check_reg("ERR_STATUS", ERR_STATUS, 32'd0);

    // Clear every cause bit
    // An unknown cause bit left by case 1 would otherwise hide whether this packet sets one.
    write_reg(ERR_STATUS, ERR_ALL);
    check_reg("ERR_STATUS after clearing all", ERR_STATUS, 32'd0);
    make_packet(100, 8'h27);
    expected_len = ETH_LEN + 100 - 14;
    for (index = 0; index < MAX_BYTES; index = index + 1) begin
      if (index < ETH_LEN) expected[index] = i_phv_data[8*(ETH_BASE+index)+:8];
      else if (index < expected_len) expected[index] = packet[14+index-ETH_LEN];
      else expected[index] = 8'h00;
    end
    fork
      send_phv(PROG_ETH, 32'd1 << ETH_INDEX, 8'd14);
      send_payload(100);
    join
    check_packet(1'b0);
    check_reg("ERR_STATUS", ERR_STATUS, 32'd0);
    check_reg("ERRORS", ERRORS, 32'd1);
    check_reg("PKT_OUT", PKT_OUT, 32'd2);
    close_case("case 2");

    // Case 3: data outputs while no beat is offered
    $display(
        "gls traffic: case 3 (informative): o_m_tvalid low in %0d cycles before the first beat,",
        idle_before);
    $display("gls traffic:   o_m_tdata unknown in %0d of them, o_m_tkeep unknown in %0d",
             data_x_before, keep_x_before);
    $display("gls traffic:   after the first beat, o_m_tvalid low in %0d cycles,", idle_after);
    $display("gls traffic:   o_m_tdata unknown in %0d of them, o_m_tkeep unknown in %0d",
             data_x_after, keep_x_after);

    // Report
    checking = 1'b0;
    $display("gls traffic: %0d cycles checked, %0d unknown outputs in checked cycles", cycle,
             x_count);
    if (x_count > 0)
      $display(
          "gls traffic: first unknown output %0s in cycle %0d after reset",
          x_first_name,
          x_first_cycle
      );
    if (x_count > 0 && failed == 0) failed = 1;
    $display("gls traffic: %0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) begin
      $display("gls traffic: PASS");
      $finish;
    end else begin
      $display("gls traffic: FAIL");
      $fatal(1, "gls traffic: failed");
    end
  end

endmodule
