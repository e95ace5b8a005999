// Match-action stage gate-level traffic check from X

`timescale 1ns / 1ps

module ma_gls_traffic;

  localparam integer PERIOD = 10;
  localparam integer RESET_CYCLES = 8;
  localparam integer WAIT_CYCLES = 2000;
  localparam integer RUN_CYCLES = 8000;
  localparam integer STALL_CYCLES = 40;
  localparam integer PHV_BYTES = 224;
  localparam integer PHV_W = 8 * PHV_BYTES;
  localparam integer NUM_PHVS = 9;
  localparam integer FIRST_BURST = 7;
  localparam integer LATENCY = 10;

  // Register map
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] ERR_STATUS = 12'h00C;
  localparam logic [11:0] CNT_IN = 12'h010;
  localparam logic [11:0] CNT_HIT = 12'h014;
  localparam logic [11:0] CNT_MISS = 12'h018;
  localparam logic [11:0] CNT_BYPASS = 12'h01C;
  localparam logic [11:0] KEY_SEL = 12'h040;
  localparam logic [11:0] GW_MASK = 12'h044;
  localparam logic [11:0] GW_VALUE = 12'h048;
  localparam logic [11:0] DEFAULT_ACTION = 12'h04C;
  localparam logic [11:0] DEFAULT_DATA = 12'h050;
  localparam logic [11:0] MATCH_MASK0 = 12'h060;
  localparam logic [11:0] REG_MASK0 = 12'h070;
  localparam logic [11:0] ACT_OP0 = 12'h100;
  localparam logic [11:0] ACT_CONST0 = 12'h104;
  localparam logic [11:0] ACT_META = 12'h120;
  localparam logic [11:0] ACT_SET = 12'h124;
  localparam logic [11:0] ACT_CLEAR = 12'h128;
  localparam logic [11:0] ACT_SALU0_CTRL = 12'h140;
  localparam logic [11:0] ACT_SALU0_UPDATE = 12'h144;
  localparam logic [11:0] ACT_SALU0_CONST = 12'h148;
  localparam logic [11:0] ACT_CMD = 12'h160;
  localparam logic [11:0] ROW_KEY0 = 12'h200;
  localparam logic [11:0] ROW_ACTION = 12'h210;
  localparam logic [11:0] ROW_DATA = 12'h214;
  localparam logic [11:0] ROW_CMD = 12'h218;
  localparam logic [11:0] RA_ADDR = 12'h300;
  localparam logic [11:0] RA_WDATA_LO = 12'h304;
  localparam logic [11:0] RA_WDATA_HI = 12'h308;
  localparam logic [11:0] RA_RDATA_LO = 12'h30C;
  localparam logic [11:0] RA_RDATA_HI = 12'h310;
  localparam logic [11:0] RA_CMD = 12'h314;
  localparam logic [31:0] ID_VALUE = 32'h474D_0001;
  localparam integer STATUS_BANK = 0;
  localparam integer STATUS_DRAIN = 1;
  localparam integer STATUS_CLEARING = 2;
  localparam integer STATUS_IDLE = 3;
  localparam integer STATUS_RA_BUSY = 4;

  // Field codes
  localparam logic [2:0] OP_SET = 3'd0;
  localparam logic [2:0] OP_ADD = 3'd1;
  localparam logic [2:0] OP_SUB = 3'd2;
  localparam logic [2:0] OP_XOR = 3'd5;
  localparam logic [2:0] OP_NONE = 3'd6;
  localparam logic [1:0] SRC_CONST = 2'd0;
  localparam logic [1:0] SRC_DATA = 2'd1;
  localparam logic [1:0] SRC_SALU0 = 2'd2;
  localparam logic [1:0] SRC_SALU1 = 2'd3;
  localparam logic [2:0] COND_ALWAYS = 3'd0;
  localparam logic [2:0] COND_LT = 3'd3;
  localparam logic [1:0] OPND_CONT = 2'd0;
  localparam logic [1:0] OPND_CONST = 2'd2;
  localparam logic [2:0] OUT_NEW_HI = 3'd3;
  localparam logic [2:0] OUT_COND = 3'd4;
  localparam logic [3:0] UPD_KEEP = 4'd0;
  localparam logic [3:0] UPD_SET = 4'd1;
  localparam logic [3:0] UPD_ADD = 4'd2;
  localparam logic [3:0] UPD_INC = 4'd4;
  localparam logic [6:0] NONE = 7'd127;

  // Bank configuration
  // The key is container 70 (32 bits), 41 (16 bits), 5 (8 bits) and none. The match mask keeps
  // the high nibble of container 5, and the register key is container 70 with the high byte
  // of container 41. The gateway takes bitmap bit 0 set and bit 1 clear.
  localparam logic [31:0] KEY_SEL_WORD = {1'b0, NONE, 1'b0, 7'd5, 1'b0, 7'd41, 1'b0, 7'd70};
  localparam logic [127:0] MATCH_MASK = {
    32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_00F0, 32'hFFFF_FFFF
  };
  localparam logic [127:0] REG_MASK = {32'hFFFF_FFFF, 32'h0000_FF00, 32'h0000_0000, 32'h0000_0000};
  localparam logic [31:0] GW_MASK_WORD = 32'h0000_0003;
  localparam logic [31:0] GW_VALUE_WORD = 32'h0000_0001;
  localparam logic [3:0] MISS_ACTION = 4'd2;
  localparam logic [31:0] MISS_DATA = 32'h0000_0BAD;
  localparam logic [31:0] HIT_DATA = 32'h1234_5678;
  localparam logic [3:0] HIT_PROG = 4'd9;
  localparam logic [31:0] HIT_SET = 32'h0000_0100;
  localparam logic [31:0] HIT_CLEAR = 32'h0000_0004;
  localparam logic [31:0] THRESHOLD = 32'd10;

  // Keys as container values: 70, 41, 5
  localparam logic [31:0] K1_C70 = 32'h0A00_0001;
  localparam logic [15:0] K1_C41 = 16'h1F90;
  localparam logic [31:0] K2_C70 = 32'hC0A8_0A2A;
  localparam logic [15:0] K2_C41 = 16'h0050;
  localparam logic [31:0] K3_C70 = 32'h0A00_0002;

  `include "ma_gls_top.svh"

  // Action words in register form: ops, constants, meta, set, clear, SALU ctrl, update, const
  reg [31:0] act_op[1:2][4];
  reg [31:0] act_const[1:2][4];
  reg [31:0] act_meta[1:2];
  reg [31:0] act_set[1:2];
  reg [31:0] act_clear[1:2];
  reg [31:0] salu_ctrl[1:2][2];
  reg [31:0] salu_update[1:2][2];
  reg [31:0] salu_const[1:2][2];

  // PHVs offered and expected
  reg [PHV_W-1:0] in_data[NUM_PHVS];
  reg [31:0] in_bitmap[NUM_PHVS];
  reg [3:0] in_prog[NUM_PHVS];
  reg [7:0] in_offset[NUM_PHVS];
  reg [15:0] in_csum[NUM_PHVS];
  reg [15:0] in_sum[NUM_PHVS];
  reg in_error[NUM_PHVS];
  reg [8*16-1:0] in_name[NUM_PHVS];
  reg [PHV_W-1:0] want_data[NUM_PHVS];
  reg [31:0] want_bitmap[NUM_PHVS];
  reg [3:0] want_prog[NUM_PHVS];

  // PHVs taken
  reg [PHV_W-1:0] seen_data[NUM_PHVS];
  reg [31:0] seen_bitmap[NUM_PHVS];
  reg [3:0] seen_prog[NUM_PHVS];
  reg [7:0] seen_offset[NUM_PHVS];
  reg [15:0] seen_csum[NUM_PHVS];
  reg [15:0] seen_sum[NUM_PHVS];
  reg seen_error[NUM_PHVS];
  integer seen_cycle[NUM_PHVS];
  integer valid_cycle[NUM_PHVS];
  integer sent_cycle[NUM_PHVS];

  // Array words the bench keeps, as the specification updates them
  reg [63:0] counter_word;
  reg [63:0] threshold_word;
  reg [8:0] counter_index;
  reg [8:0] threshold_index;

  // Monitor state
  localparam integer NUM_OUTPUTS = 12;
  reg checking;
  integer cycle;
  integer phvs_sent;
  integer phvs_seen;
  reg offered;
  reg rising_seen;
  reg [PHV_W+76:0] offer;
  integer unstable;
  integer stalled_cycles;

  // Results
  integer passed;
  integer failed;

  `include "gls_unknowns.svh"

  reg [31:0] read_value;
  reg read_error;
  integer access_cycles;

  // Stop a hung run
  initial begin
    #(PERIOD * (RESET_CYCLES + RUN_CYCLES));
    $display("gls traffic: time-out after %0d cycles", RUN_CYCLES);
    $display("gls traffic: %0d passed, %0d failed", passed, failed + 1);
    $display("gls traffic: FAIL");
    $fatal(1, "gls traffic: time-out");
  end

  // Container layout
  function integer cont_first(input integer number);
    begin
      if (number < 32) cont_first = number;
      else if (number < 64) cont_first = 32 + 2 * (number - 32);
      else cont_first = 96 + 4 * (number - 64);
    end
  endfunction

  function integer cont_bytes(input integer number);
    begin
      if (number < 32) cont_bytes = 1;
      else if (number < 64) cont_bytes = 2;
      else if (number < 96) cont_bytes = 4;
      else cont_bytes = 0;
    end
  endfunction

  // Read a container, zero-extended, its first byte the most significant
  function [31:0] cont_get(input [PHV_W-1:0] data, input integer number);
    integer position;
    begin
      cont_get = 32'd0;
      for (position = 0; position < cont_bytes(number); position = position + 1)
      cont_get = {cont_get[23:0], data[8*(cont_first(number)+position)+:8]};
    end
  endfunction

  // Write the enabled bytes of a container, BYTE_EN bit k on its k-th least significant byte
  function [PHV_W-1:0] cont_put(input [PHV_W-1:0] data, input integer number, input [31:0] value,
                                input [3:0] byte_en);
    integer position;
    integer lane;
    begin
      cont_put = data;
      for (position = 0; position < cont_bytes(number); position = position + 1) begin
        lane = cont_bytes(number) - 1 - position;
        if (byte_en[lane]) cont_put[8*(cont_first(number)+position)+:8] = value[8*lane+:8];
      end
    end
  endfunction

  // CRC over the key bytes from key byte 0, each byte MSB first, zero start, no final XOR
  function [8:0] crc(input [127:0] key, input integer width, input [8:0] poly);
    integer bit_index;
    reg feedback;
    begin
      crc = 9'd0;
      for (bit_index = 127; bit_index >= 0; bit_index = bit_index - 1) begin
        feedback = crc[width-1] ^ key[bit_index];
        crc = (crc << 1) & ((9'd1 << width) - 9'd1);
        if (feedback) crc = crc ^ poly;
      end
    end
  endfunction

  function [7:0] row_a(input [127:0] key);
    row_a = crc(key, 8, 9'h07);
  endfunction

  function [7:0] row_b(input [127:0] key);
    row_b = crc(key, 8, 9'h1D);
  endfunction

  function [8:0] index0(input [127:0] key);
    index0 = crc(key, 9, 9'h011);
  endfunction

  function [8:0] index1(input [127:0] key);
    index1 = crc(key, 9, 9'h111);
  endfunction

  // The key of a PHV under KEY_SEL_WORD
  function [127:0] key_of(input [PHV_W-1:0] data);
    key_of = {
      cont_get(data, KEY_SEL_WORD[6:0]),
      cont_get(data, KEY_SEL_WORD[14:8]),
      cont_get(data, KEY_SEL_WORD[22:16]),
      cont_get(data, KEY_SEL_WORD[30:24])
    };
  endfunction

  // Field encoders
  function [31:0] op_word(input [2:0] op, input [3:0] byte_en, input [6:0] dest, input [6:0] src_a,
                          input [1:0] src_b);
    op_word = {6'd0, src_b, 1'b0, src_a, 1'b0, dest, byte_en, 1'b0, op};
  endfunction

  function [31:0] salu_ctrl_word(input enable, input index_src, input [2:0] cond,
                                 input [1:0] opnd_src, input [6:0] opnd_cont, input [2:0] out_sel);
    salu_ctrl_word = {
      5'd0, out_sel, 1'b0, opnd_cont, 6'd0, opnd_src, 1'b0, cond, 2'd0, index_src, enable
    };
  endfunction

  function [31:0] update_word(input [3:0] lo_true, input [3:0] lo_false, input [3:0] hi_true,
                              input [3:0] hi_false);
    update_word = {16'd0, hi_false, hi_true, lo_false, lo_true};
  endfunction

  // Check the outputs in every cycle after reset
  // Outputs are sampled a quarter period after the falling edge, when the inputs driven at that
  // edge have settled and before the rising edge that takes a transfer.
  always begin
    @(negedge i_clk);
    #(PERIOD / 4);
    if (checking) begin
      if ($isunknown(o_phv_ready)) note_x(0, "o_phv_ready", 1, o_phv_ready);
      if ($isunknown(o_phv_valid)) note_x(1, "o_phv_valid", 1, o_phv_valid);
      if ($isunknown(o_phv_error)) note_x(2, "o_phv_error", 1, o_phv_error);
      if ($isunknown(o_pready)) note_x(3, "o_pready", 1, o_pready);
      if ($isunknown(o_pslverr)) note_x(4, "o_pslverr", 1, o_pslverr);
      if (o_pready === 1'b1 && $isunknown(o_prdata)) note_x(5, "o_prdata", 32, o_prdata);

      // Check every PHV offered
      if (o_phv_valid === 1'b1) begin
        if ($isunknown(o_phv_data)) note_x(6, "o_phv_data", PHV_W, o_phv_data);
        if ($isunknown(o_phv_bitmap)) note_x(7, "o_phv_bitmap", 32, o_phv_bitmap);
        if ($isunknown(o_phv_prog)) note_x(8, "o_phv_prog", 4, o_phv_prog);
        if ($isunknown(o_phv_offset)) note_x(9, "o_phv_offset", 8, o_phv_offset);
        if ($isunknown(o_phv_l4_csum)) note_x(10, "o_phv_l4_csum", 16, o_phv_l4_csum);
        if ($isunknown(o_phv_l4_sum)) note_x(11, "o_phv_l4_sum", 16, o_phv_l4_sum);
      end

      // Check that an offered PHV holds until it is taken
      if (offered && (o_phv_valid !== 1'b1 || {
              o_phv_data,
              o_phv_bitmap,
              o_phv_prog,
              o_phv_offset,
              o_phv_l4_csum,
              o_phv_l4_sum,
              o_phv_error
          } !== offer)) begin
        unstable = unstable + 1;
        $display("gls traffic: cycle %0d, PHV %0d changed before it was taken", cycle, phvs_seen);
      end
      offered = (o_phv_valid === 1'b1 && i_phv_ready !== 1'b1);
      offer = {
        o_phv_data, o_phv_bitmap, o_phv_prog, o_phv_offset, o_phv_l4_csum, o_phv_l4_sum, o_phv_error
      };
      if (o_phv_valid === 1'b1 && i_phv_ready === 1'b0) stalled_cycles = stalled_cycles + 1;
      if (o_phv_valid === 1'b1 && !rising_seen && phvs_seen < NUM_PHVS) begin
        valid_cycle[phvs_seen] = cycle;
        rising_seen = 1'b1;
      end

      // Record the PHVs taken at the next rising edge
      if (i_phv_valid === 1'b1 && o_phv_ready === 1'b1) begin
        if (phvs_sent < NUM_PHVS) sent_cycle[phvs_sent] = cycle;
        phvs_sent = phvs_sent + 1;
      end
      if (o_phv_valid === 1'b1 && i_phv_ready === 1'b1) begin
        rising_seen = 1'b0;
        if (phvs_seen < NUM_PHVS) begin
          seen_data[phvs_seen] = o_phv_data;
          seen_bitmap[phvs_seen] = o_phv_bitmap;
          seen_prog[phvs_seen] = o_phv_prog;
          seen_offset[phvs_seen] = o_phv_offset;
          seen_csum[phvs_seen] = o_phv_l4_csum;
          seen_sum[phvs_seen] = o_phv_l4_sum;
          seen_error[phvs_seen] = o_phv_error;
          seen_cycle[phvs_seen] = cycle;
        end
        phvs_seen = phvs_seen + 1;
      end
      cycle = cycle + 1;
    end
  end

  // Compare one value
  task expect_value(input [8*48-1:0] what, input [31:0] seen, input [31:0] want);
    begin
      if (seen === want) begin
        passed = passed + 1;
        $display("gls traffic:   %0s = 0x%h", what, seen);
      end else begin
        failed = failed + 1;
        $display("gls traffic:   %0s = 0x%h, expected 0x%h  FAIL", what, seen, want);
      end
    end
  endtask

  // Run one APB transfer and count its access cycles
  task apb(input write, input [11:0] address, input [31:0] data, output [31:0] rdata, output error);
    begin
      @(negedge i_clk);
      i_psel = 1'b1;
      i_penable = 1'b0;
      i_pwrite = write;
      i_paddr = address;
      i_pwdata = data;
      i_pstrb = write ? 4'hF : 4'h0;
      @(negedge i_clk);
      i_penable = 1'b1;
      access_cycles = 1;
      #(PERIOD / 4);
      while (o_pready !== 1'b1 && access_cycles <= WAIT_CYCLES) begin
        @(negedge i_clk);
        #(PERIOD / 4);
        access_cycles = access_cycles + 1;
      end
      rdata = o_prdata;
      error = o_pslverr;
      if (o_pready !== 1'b1) begin
        failed = failed + 1;
        $display("gls traffic:   APB access to 0x%h got no o_pready in %0d cycles  FAIL", address,
                 WAIT_CYCLES);
      end
      @(negedge i_clk);
      i_psel = 1'b0;
      i_penable = 1'b0;
      i_pwrite = 1'b0;
      i_pstrb = 4'h0;
    end
  endtask

  // Write a register, expect no error and the access cycles the specification gives
  task write_cycles(input [11:0] address, input [31:0] data, input integer low, input integer high);
    reg [31:0] unused;
    reg error;
    begin
      apb(1'b1, address, data, unused, error);
      if (error !== 1'b0) begin
        failed = failed + 1;
        $display("gls traffic:   write 0x%h to 0x%h ended with o_pslverr %b  FAIL", data, address,
                 error);
      end
      if (access_cycles < low || access_cycles > high) begin
        failed = failed + 1;
        $display(
            "gls traffic:   write 0x%h to 0x%h took %0d access cycles, expected %0d to %0d  FAIL",
            data, address, access_cycles, low, high);
      end
    end
  endtask

  task write_reg(input [11:0] address, input [31:0] data);
    write_cycles(address, data, 1, 1);
  endtask

  // Read a register without checking its value
  task read_reg(input [11:0] address, output [31:0] value);
    reg error;
    begin
      apb(1'b0, address, 32'd0, value, error);
      if (error !== 1'b0 || access_cycles != 1) begin
        failed = failed + 1;
        $display("gls traffic:   read of 0x%h: o_pslverr %b, %0d access cycles  FAIL", address,
                 error, access_cycles);
      end
    end
  endtask

  // Read a register and compare it
  task check_reg(input [8*48-1:0] what, input [11:0] address, input [31:0] want);
    begin
      read_reg(address, read_value);
      expect_value(what, read_value, want);
    end
  endtask

  // Poll STATUS until one bit clears
  task wait_status_clear(input integer bit_index, input [8*16-1:0] what);
    integer start;
    begin
      start = cycle;
      read_reg(STATUS, read_value);
      while (read_value[bit_index] !== 1'b0 && cycle - start < WAIT_CYCLES)
      read_reg(STATUS, read_value);
      if (read_value[bit_index] !== 1'b0) begin
        failed = failed + 1;
        $display("gls traffic:   STATUS %h, %0s still set after %0d cycles  FAIL", read_value,
                 what, WAIT_CYCLES);
      end else begin
        passed = passed + 1;
        $display("gls traffic:   STATUS %h, %0s clear after %0d cycles", read_value, what,
                 cycle - start);
      end
    end
  endtask

  // Stage one action word and commit it into the shadow bank
  task commit_action(input integer number);
    integer j;
    integer i;
    begin
      for (j = 0; j < 4; j = j + 1) begin
        write_reg(ACT_OP0 + 8 * j, act_op[number][j]);
        write_reg(ACT_CONST0 + 8 * j, act_const[number][j]);
      end
      write_reg(ACT_META, act_meta[number]);
      write_reg(ACT_SET, act_set[number]);
      write_reg(ACT_CLEAR, act_clear[number]);
      for (i = 0; i < 2; i = i + 1) begin
        write_reg(ACT_SALU0_CTRL + 16 * i, salu_ctrl[number][i]);
        write_reg(ACT_SALU0_UPDATE + 16 * i, salu_update[number][i]);
        write_reg(ACT_SALU0_CONST + 16 * i, salu_const[number][i]);
      end
      write_reg(ACT_CMD, number);
    end
  endtask

  // Commit one row, valid in bank 1 only
  task commit_row(input way, input [7:0] row, input [127:0] key, input [3:0] action,
                  input [31:0] data);
    integer w;
    begin
      for (w = 0; w < 4; w = w + 1) write_reg(ROW_KEY0 + 4 * w, key[127-32*w-:32]);
      write_reg(ROW_ACTION, {22'd0, 1'b1, 1'b0, 4'd0, action});
      write_reg(ROW_DATA, data);
      write_cycles(ROW_CMD, {23'd0, way, row}, 2, 3);
      $display("gls traffic:   row %0d of way %s: key %h, action %0d, data %h", row,
               way ? "B" : "A", key, action, data);
    end
  endtask

  // Access one array word over APB
  task array_write(input array, input [8:0] index, input [63:0] word);
    begin
      write_reg(RA_ADDR, {15'd0, array, 7'd0, index});
      write_reg(RA_WDATA_LO, word[31:0]);
      write_reg(RA_WDATA_HI, word[63:32]);
      write_reg(RA_CMD, 32'd1);
      wait_status_clear(STATUS_RA_BUSY, "RA_BUSY");
      $display("gls traffic:   array %0d word %h written with %h", array, index, word);
    end
  endtask

  task array_check(input [8*48-1:0] what, input array, input [8:0] index, input [63:0] want);
    reg [31:0] low_half;
    begin
      write_reg(RA_ADDR, {15'd0, array, 7'd0, index});
      write_reg(RA_CMD, 32'd0);
      wait_status_clear(STATUS_RA_BUSY, "RA_BUSY");
      read_reg(RA_RDATA_LO, low_half);
      read_reg(RA_RDATA_HI, read_value);
      expect_value({what, " lo"}, low_half, want[31:0]);
      expect_value({what, " hi"}, read_value, want[63:32]);
    end
  endtask

  // Describe one PHV; its data is a pattern with the key containers laid over it
  task make_phv(input integer index, input [8*16-1:0] name, input [31:0] c70, input [15:0] c41,
                input [7:0] c5, input [15:0] length, input [31:0] bitmap, input error);
    integer position;
    begin
      in_name[index] = name;
      for (position = 0; position < PHV_BYTES; position = position + 1)
      in_data[index][8*position+:8] = position * 37 + index * 11 + 5;
      in_data[index] = cont_put(in_data[index], 70, c70, 4'hF);
      in_data[index] = cont_put(in_data[index], 41, {16'd0, c41}, 4'hF);
      in_data[index] = cont_put(in_data[index], 5, {24'd0, c5}, 4'hF);
      in_data[index] = cont_put(in_data[index], 42, {16'd0, length}, 4'hF);
      in_bitmap[index] = bitmap;
      in_prog[index] = index + 2;
      in_offset[index] = 8'd42 + index;
      in_csum[index] = 16'hC000 + index;
      in_sum[index] = 16'h5000 + 3 * index;
      in_error[index] = error;
      want_data[index] = in_data[index];
      want_bitmap[index] = bitmap;
      want_prog[index] = in_prog[index];
    end
  endtask

  // Work out a hit on action 1: data to 68, container 41 plus 5, TTL byte of 70 minus 1,
  // stateful ALU 0 counts packets in lo and bytes in hi, NEW_HI to 69
  task expect_hit(input integer index);
    reg [PHV_W-1:0] data;
    begin
      data = in_data[index];
      counter_word[31:0] = counter_word[31:0] + 32'd1;
      counter_word[63:32] = counter_word[63:32] + cont_get(data, 42);
      want_data[index] = cont_put(want_data[index], 68, HIT_DATA, 4'hF);
      want_data[index] = cont_put(want_data[index], 41, cont_get(data, 41) + 32'h0001_0005, 4'h3);
      want_data[index] = cont_put(want_data[index], 70, cont_get(data, 70) - 32'h0100_0000, 4'h8);
      want_data[index] = cont_put(want_data[index], 69, counter_word[63:32], 4'hF);
      want_bitmap[index] = (in_bitmap[index] & ~HIT_CLEAR) | HIT_SET;
      want_prog[index] = HIT_PROG;
    end
  endtask

  // Work out a miss on action 2: default data to 68, byte 7 inverted, stateful ALU 1 at the
  // data's index counts while lo is under the threshold and puts the condition in byte 8
  task expect_miss(input integer index);
    reg holds;
    begin
      holds = threshold_word[31:0] < THRESHOLD;
      if (holds) threshold_word[31:0] = threshold_word[31:0] + 32'd1;
      else threshold_word[63:32] = THRESHOLD;
      want_data[index] = cont_put(want_data[index], 68, MISS_DATA, 4'hF);
      want_data[index] = cont_put(want_data[index], 7, cont_get(in_data[index], 7) ^ 32'hFF, 4'h1);
      want_data[index] = cont_put(want_data[index], 8, {31'd0, holds}, 4'h1);
    end
  endtask

  // Offer PHVs in order, holding each until it is taken
  task send_phvs(input integer first, input integer last);
    integer index;
    integer waited;
    begin
      for (index = first; index <= last; index = index + 1) begin
        @(negedge i_clk);
        i_phv_valid = 1'b1;
        i_phv_data = in_data[index];
        i_phv_bitmap = in_bitmap[index];
        i_phv_prog = in_prog[index];
        i_phv_offset = in_offset[index];
        i_phv_l4_csum = in_csum[index];
        i_phv_l4_sum = in_sum[index];
        i_phv_error = in_error[index];
        waited = 0;
        #(PERIOD / 4);
        while (o_phv_ready !== 1'b1 && waited < WAIT_CYCLES) begin
          @(negedge i_clk);
          #(PERIOD / 4);
          waited = waited + 1;
        end
        if (o_phv_ready !== 1'b1) begin
          failed = failed + 1;
          $display("gls traffic:   PHV %0d not taken in %0d cycles  FAIL", index, WAIT_CYCLES);
        end
        $display("gls traffic:   PHV %0d (%0s) offered and taken", index, in_name[index]);
      end
      @(negedge i_clk);
      i_phv_valid = 1'b0;
      i_phv_data  = '0;
      i_phv_error = 1'b0;
    end
  endtask

  // Wait until the stage has handed on every PHV sent
  task wait_phvs;
    integer waited;
    begin
      waited = 0;
      while (phvs_seen < phvs_sent && waited < WAIT_CYCLES) begin
        @(negedge i_clk);
        waited = waited + 1;
      end
      if (phvs_seen != phvs_sent) begin
        failed = failed + 1;
        $display("gls traffic:   %0d of %0d PHVs came out  FAIL", phvs_seen, phvs_sent);
      end
    end
  endtask

  // Compare one PHV taken with its expected value
  task check_phv(input integer index);
    integer byte_index;
    integer shown;
    begin
      $display("gls traffic: PHV %0d (%0s), in at cycle %0d, offered from %0d, out at %0d", index,
               in_name[index], sent_cycle[index], valid_cycle[index], seen_cycle[index]);
      shown = 0;
      for (byte_index = 0; byte_index < PHV_BYTES; byte_index = byte_index + 1) begin
        if (seen_data[index][8*byte_index+:8] !== want_data[index][8*byte_index+:8] && shown < 8)
        begin
          $display("gls traffic:   PHV byte %0d is %h, expected %h", byte_index,
                   seen_data[index][8*byte_index+:8], want_data[index][8*byte_index+:8]);
          shown = shown + 1;
        end
      end
      if (seen_data[index] === want_data[index]) begin
        passed = passed + 1;
        $display("gls traffic:   PHV data as expected, %0d bytes changed", count_changed(
                 in_data[index], want_data[index]));
      end else begin
        failed = failed + 1;
        $display("gls traffic:   PHV data differs  FAIL");
      end
      expect_value("bitmap", seen_bitmap[index], want_bitmap[index]);
      expect_value("program", {28'd0, seen_prog[index]}, {28'd0, want_prog[index]});
      expect_value("offset P", {24'd0, seen_offset[index]}, {24'd0, in_offset[index]});
      expect_value("checksum C", {16'd0, seen_csum[index]}, {16'd0, in_csum[index]});
      expect_value("sum m", {16'd0, seen_sum[index]}, {16'd0, in_sum[index]});
      expect_value("error", {31'd0, seen_error[index]}, {31'd0, in_error[index]});
    end
  endtask

  function integer count_changed(input [PHV_W-1:0] original, input [PHV_W-1:0] updated);
    integer byte_index;
    begin
      count_changed = 0;
      for (byte_index = 0; byte_index < PHV_BYTES; byte_index = byte_index + 1)
      if (original[8*byte_index+:8] !== updated[8*byte_index+:8]) count_changed = count_changed + 1;
    end
  endfunction

  // Check the bench's CRC against the vectors of the specification
  task check_crc;
    reg [127:0] key[6];
    reg [33:0] want[6];
    integer index;
    integer bad;
    begin
      key[0] = 128'h0;
      key[1] = 128'h1;
      key[2] = 128'h000102030405060708090a0b0c0d0e0f;
      key[3] = {128{1'b1}};
      key[4] = 128'h0a0000010a00000204d2162e11000000;
      key[5] = 128'hc0a80a2a000000000000000000000000;
      want[0] = {8'h00, 8'h00, 9'h000, 9'h000};
      want[1] = {8'h07, 8'h1D, 9'h011, 9'h111};
      want[2] = {8'h41, 8'h42, 9'h00D, 9'h022};
      want[3] = {8'hFA, 8'hC5, 9'h08F, 9'h1D3};
      want[4] = {8'hE8, 8'h4A, 9'h1C0, 9'h09C};
      want[5] = {8'h6A, 8'hE5, 9'h003, 9'h081};
      bad = 0;
      for (index = 0; index < 6; index = index + 1) begin
        if ({row_a(
                key[index]
            ), row_b(
                key[index]
            ), index0(
                key[index]
            ), index1(
                key[index]
            )} !== want[index]) begin
          bad = bad + 1;
          $display("gls traffic:   bench CRC of %h differs from the specification  FAIL",
                   key[index]);
        end
      end
      if (bad == 0) begin
        passed = passed + 1;
        $display("gls traffic:   bench CRC agrees with the 6 vectors of the specification");
      end else failed = failed + 1;
    end
  endtask

  integer index;
  reg [127:0] hit_key;
  reg [127:0] other_key;
  reg [127:0] register_key;

  initial begin
    passed = 0;
    failed = 0;
    checking = 1'b0;
    cycle = 0;
    clear_unknowns();
    phvs_sent = 0;
    phvs_seen = 0;
    offered = 1'b0;
    rising_seen = 1'b0;
    offer = '0;
    unstable = 0;
    stalled_cycles = 0;
    counter_word = 64'd0;
    threshold_word = 64'd0;

    // Action 1 on a hit, action 2 on a miss; action 3 stays invalid
    act_op[1][0] = op_word(OP_SET, 4'hF, 7'd68, NONE, SRC_DATA);
    act_op[1][1] = op_word(OP_ADD, 4'h3, 7'd41, 7'd41, SRC_CONST);
    act_op[1][2] = op_word(OP_SUB, 4'h8, 7'd70, 7'd70, SRC_CONST);
    act_op[1][3] = op_word(OP_SET, 4'hF, 7'd69, NONE, SRC_SALU0);
    act_const[1][0] = 32'hFFFF_FFFF;
    act_const[1][1] = 32'h0001_0005;
    act_const[1][2] = 32'h0100_0000;
    act_const[1][3] = 32'h5555_5555;
    act_meta[1] = {1'b1, 23'd0, HIT_PROG, 3'd0, 1'b1};
    act_set[1] = HIT_SET;
    act_clear[1] = HIT_CLEAR;
    salu_ctrl[1][0] = salu_ctrl_word(1'b1, 1'b0, COND_ALWAYS, OPND_CONT, 7'd42, OUT_NEW_HI);
    salu_update[1][0] = update_word(UPD_INC, UPD_KEEP, UPD_ADD, UPD_KEEP);
    salu_const[1][0] = 32'd0;
    salu_ctrl[1][1] = 32'd0;
    salu_update[1][1] = 32'd0;
    salu_const[1][1] = 32'd0;
    act_op[2][0] = op_word(OP_SET, 4'hF, 7'd68, NONE, SRC_DATA);
    act_op[2][1] = op_word(OP_XOR, 4'h1, 7'd7, 7'd7, SRC_CONST);
    act_op[2][2] = op_word(OP_SET, 4'h1, 7'd8, NONE, SRC_SALU1);
    act_op[2][3] = op_word(OP_NONE, 4'hF, 7'd68, 7'd70, SRC_CONST);
    act_const[2][0] = 32'd0;
    act_const[2][1] = 32'h0000_00FF;
    act_const[2][2] = 32'd0;
    act_const[2][3] = 32'hFFFF_FFFF;
    act_meta[2] = 32'h8000_0000;
    act_set[2] = 32'd0;
    act_clear[2] = 32'd0;
    salu_ctrl[2][0] = 32'd0;
    salu_update[2][0] = 32'd0;
    salu_const[2][0] = 32'd0;
    salu_ctrl[2][1] = salu_ctrl_word(1'b1, 1'b1, COND_LT, OPND_CONST, 7'd0, OUT_COND);
    salu_update[2][1] = update_word(UPD_INC, UPD_KEEP, UPD_KEEP, UPD_SET);
    salu_const[2][1] = THRESHOLD;

    // PHVs: a burst of seven, then two after the array writes
    make_phv(0, "hit", K1_C70, K1_C41, 8'h3C, 16'd1500, 32'h0000_00A5, 1'b0);
    make_phv(1, "hit", K1_C70, K1_C41, 8'h37, 16'd64, 32'h8000_0001, 1'b0);
    make_phv(2, "miss", K3_C70, K1_C41, 8'h3C, 16'd700, 32'h0000_0011, 1'b0);
    make_phv(3, "error flag", K1_C70, K1_C41, 8'h3C, 16'd800, 32'h0000_0001, 1'b1);
    make_phv(4, "gateway bypass", K1_C70, K1_C41, 8'h3C, 16'd900, 32'h0000_0003, 1'b0);
    make_phv(5, "invalid action", K2_C70, K2_C41, 8'h11, 16'd1000, 32'h0000_0001, 1'b0);
    make_phv(6, "miss", K3_C70, K1_C41, 8'h3C, 16'd1100, 32'h0000_0001, 1'b0);
    make_phv(7, "hit in both ways", K1_C70, K1_C41, 8'h3C, 16'd9000, 32'h0000_0001, 1'b0);
    make_phv(8, "miss", K3_C70, K1_C41, 8'h3C, 16'd1200, 32'h0000_0001, 1'b0);
    hit_key = key_of(in_data[0]) & MATCH_MASK;
    other_key = key_of(in_data[5]) & MATCH_MASK;
    register_key = key_of(in_data[0]) & REG_MASK;
    counter_index = index0(register_key);
    threshold_index = MISS_DATA[8:0];

    // Hold reset with every valid low and known data
    i_rst_n = 1'b0;
    i_test_enable = 1'b0;
    i_phv_valid = 1'b0;
    i_phv_ready = 1'b1;
    i_phv_data = '0;
    i_phv_bitmap = '0;
    i_phv_prog = '0;
    i_phv_offset = '0;
    i_phv_l4_csum = '0;
    i_phv_l4_sum = '0;
    i_phv_error = 1'b0;
    i_psel = 1'b0;
    i_penable = 1'b0;
    i_pwrite = 1'b0;
    i_paddr = '0;
    i_pwdata = '0;
    i_pstrb = '0;
    i_pprot = '0;
    $display("gls traffic: %0d cycles of reset from X", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge i_clk);

    // Release reset away from the clock edge
    @(negedge i_clk);
    i_rst_n  = 1'b1;
    checking = 1'b1;

    // Check the reset values and wait for the clear sweep
    $display("gls traffic: setup: reset values and the clear sweep");
    check_crc;
    check_reg("ID", ID, ID_VALUE);
    check_reg("STATUS during the sweep", STATUS, 32'h0000_000C);
    check_reg("CTRL", CTRL, 32'd0);
    check_reg("ERR_STATUS", ERR_STATUS, 32'd0);
    check_reg("CNT_IN", CNT_IN, 32'd0);
    wait_status_clear(STATUS_CLEARING, "CLEARING");
    check_reg("STATUS after the sweep", STATUS, 32'h0000_0008);

    // Configure the shadow bank, bank 1
    $display("gls traffic: setup: bank 1 registers, actions 1 and 2, two rows");
    write_reg(KEY_SEL, KEY_SEL_WORD);
    write_reg(GW_MASK, GW_MASK_WORD);
    write_reg(GW_VALUE, GW_VALUE_WORD);
    write_reg(DEFAULT_ACTION, {28'd0, MISS_ACTION});
    write_reg(DEFAULT_DATA, MISS_DATA);
    for (index = 0; index < 4; index = index + 1) begin
      write_reg(MATCH_MASK0 + 4 * index, MATCH_MASK[127-32*index-:32]);
      write_reg(REG_MASK0 + 4 * index, REG_MASK[127-32*index-:32]);
    end
    commit_action(1);
    commit_action(2);
    commit_row(1'b0, row_a(hit_key), hit_key, 4'd1, HIT_DATA);
    commit_row(1'b1, row_b(other_key), other_key, 4'd3, 32'hCAFE_0003);

    // Read the shadow bank and action 1 back
    check_reg("KEY_SEL", KEY_SEL, KEY_SEL_WORD);
    check_reg("MATCH_MASK2", MATCH_MASK0 + 8, MATCH_MASK[63:32]);
    write_reg(ACT_META, 32'd0);
    write_reg(ACT_OP0 + 24, 32'd0);
    write_cycles(ACT_CMD, 32'h0001_0001, 3, 4);
    check_reg("action 1 ACT_META", ACT_META, act_meta[1]);
    check_reg("action 1 ACT_OP3", ACT_OP0 + 24, act_op[1][3]);
    check_reg("action 1 ACT_CONST1", ACT_CONST0 + 8, act_const[1][1]);
    check_reg("action 1 ACT_SALU0_CTRL", ACT_SALU0_CTRL, salu_ctrl[1][0]);
    check_reg("action 1 ACT_SALU1_CTRL", ACT_SALU0_CTRL + 16, salu_ctrl[1][1]);

    // Read the way A row back
    write_reg(ROW_KEY0, 32'd0);
    write_reg(ROW_DATA, 32'd0);
    write_cycles(ROW_CMD, {15'd0, 1'b1, 7'd0, 1'b0, row_a(hit_key)}, 3, 4);
    for (index = 0; index < 4; index = index + 1)
    check_reg("row ROW_KEYw", ROW_KEY0 + 4 * index, hit_key[127-32*index-:32]);
    check_reg("row ROW_ACTION", ROW_ACTION, 32'h0000_0201);
    check_reg("row ROW_DATA", ROW_DATA, HIT_DATA);

    // Make bank 1 active and start the stage
    write_reg(CTRL, 32'h0000_0003);
    check_reg("CTRL", CTRL, 32'h0000_0001);
    check_reg("STATUS after the swap", STATUS, 32'h0000_0009);

    // Work out every PHV of the burst
    expect_hit(0);
    expect_hit(1);
    expect_miss(2);
    expect_miss(6);

    // Send the burst with the output stalled at first
    $display("gls traffic: traffic: %0d PHVs back to back, output stalled for %0d cycles",
             FIRST_BURST, STALL_CYCLES);
    i_phv_ready = 1'b0;
    fork
      send_phvs(0, FIRST_BURST - 1);
      begin
        repeat (STALL_CYCLES) @(negedge i_clk);
        i_phv_ready = 1'b1;
      end
    join
    wait_phvs;
    $display("gls traffic: %0d PHVs taken, o_phv_valid high and stalled in %0d cycles", phvs_seen,
             stalled_cycles);

    // Check the array words after the burst
    $display("gls traffic: arrays: read, write and use");
    array_check("flow counter", 1'b0, counter_index, counter_word);
    array_check("threshold counter", 1'b1, threshold_index, threshold_word);

    // Write both words, use them and read them back
    counter_word   = {32'h0000_0100, 32'd7};
    threshold_word = {32'd0, 32'd20};
    array_write(1'b0, counter_index, counter_word);
    array_write(1'b1, threshold_index, threshold_word);

    // Put the hit key in way B too, with the miss action, so that both ways hit and way A wins
    commit_row(1'b1, row_b(hit_key), hit_key, MISS_ACTION, 32'hB0B0_0002);
    expect_hit(7);
    expect_miss(8);
    send_phvs(FIRST_BURST, NUM_PHVS - 1);
    wait_phvs;
    array_check("flow counter", 1'b0, counter_index, counter_word);
    array_check("threshold counter", 1'b1, threshold_index, threshold_word);

    // Check each PHV
    repeat (8) @(negedge i_clk);
    expect_value("PHVs taken", phvs_seen, NUM_PHVS);
    expect_value("PHV changes while offered", unstable, 0);
    expect_value("PHVs taken in", phvs_sent, NUM_PHVS);
    expect_value("PHV 7 cycles from its handshake to o_phv_valid",
                 valid_cycle[FIRST_BURST] - sent_cycle[FIRST_BURST], LATENCY);
    for (index = 0; index < phvs_seen && index < NUM_PHVS; index = index + 1) check_phv(index);

    // Check the counters and ERR_STATUS
    $display("gls traffic: counters and status");
    wait_status_clear(STATUS_RA_BUSY, "RA_BUSY");
    check_reg("STATUS", STATUS, 32'h0000_0009);
    check_reg("CNT_IN", CNT_IN, NUM_PHVS);
    check_reg("CNT_HIT", CNT_HIT, 32'd4);
    check_reg("CNT_MISS", CNT_MISS, 32'd3);
    check_reg("CNT_BYPASS", CNT_BYPASS, 32'd2);
    check_reg("ERR_STATUS", ERR_STATUS, 32'h0000_0007);
    write_reg(ERR_STATUS, 32'h0000_0007);
    check_reg("ERR_STATUS after W1C", ERR_STATUS, 32'd0);

    // Report
    checking = 1'b0;
    $display("gls traffic: %0d cycles checked, %0d unknown outputs in checked cycles", cycle,
             x_count);
    report_unknowns();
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
