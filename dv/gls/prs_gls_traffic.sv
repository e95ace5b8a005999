// Parser gate-level traffic check from X

`timescale 1ns / 1ps

module prs_gls_traffic;

  localparam integer PERIOD = 10;
  localparam integer RESET_CYCLES = 8;
  localparam integer WAIT_CYCLES = 300;
  localparam integer RUN_CYCLES = 6000;
  localparam integer STALL_CYCLES = 60;
  localparam integer PHV_BYTES = 224;
  localparam integer PHV_W = 8 * PHV_BYTES;
  localparam integer BEAT_BYTES = 64;
  localparam integer BEAT_W = 8 * BEAT_BYTES;
  localparam integer CAUSE_BITS = 6;
  localparam integer NUM_PACKETS = 4;
  localparam integer MAX_BYTES = 320;
  localparam integer MAX_BEATS = 16;

  // Register map
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] START = 12'h00C;
  localparam logic [11:0] START_OFFSETS = 12'h010;
  localparam logic [11:0] PROGS = 12'h014;
  localparam logic [11:0] ERR_STATUS = 12'h018;
  localparam logic [11:0] PKT_IN = 12'h020;
  localparam logic [11:0] PHV_OUT = 12'h024;
  localparam logic [11:0] ERRORS = 12'h028;
  localparam logic [11:0] CNT_CLEAR = 12'h02C;
  localparam logic [11:0] COMMIT = 12'h040;
  localparam logic [11:0] READBACK = 12'h044;
  localparam logic [11:0] STAGE_VALUE0 = 12'h080;
  localparam logic [11:0] STAGE_VALUE1 = 12'h084;
  localparam logic [11:0] STAGE_MASK0 = 12'h088;
  localparam logic [11:0] STAGE_MASK1 = 12'h08C;
  localparam logic [11:0] STAGE_VALID = 12'h090;
  localparam logic [11:0] STAGE_ACTION0 = 12'h0A0;
  localparam logic [11:0] STAGE_ACTION1 = 12'h0A4;
  localparam logic [11:0] STAGE_ACTION2 = 12'h0A8;
  localparam logic [11:0] STAGE_ACTION3 = 12'h0AC;
  localparam logic [31:0] ID_VALUE = 32'h4750_0001;
  localparam logic [31:0] STATUS_IDLE = 32'h0000_0001;
  localparam logic [31:0] CAUSE_ALL = 32'h0000_003F;

  // Start of the parse: state 0, key bytes 0 and 1 on the EtherType
  localparam logic [31:0] START_WORD = 32'h0000_0000;
  localparam logic [31:0] START_OFFSETS_WORD = 32'h0000_0D0C;
  localparam logic [31:0] PROGS_WORD = 32'h0000_0F04;
  localparam logic [3:0] PROG_DEFAULT = 4'd4;
  localparam logic [3:0] PROG_ERROR = 4'd15;

  // Graph size and expected totals
  localparam integer NUM_ENTRIES = 4;
  localparam integer HEADER_BYTES = 54;
  localparam logic [31:0] WANT_ERR_STATUS = 32'h0000_0029;
  localparam integer WANT_ERRORS = 2;

  `include "prs_gls_top.svh"

  // Parse graph, one row per entry
  reg [40:0] entry_value[NUM_ENTRIES];
  reg [40:0] entry_mask[NUM_ENTRIES];
  reg [127:0] entry_action[NUM_ENTRIES];

  // Packets and their expected results
  reg [8*HEADER_BYTES-1:0] header[NUM_PACKETS];
  integer header_len[NUM_PACKETS];
  integer packet_len[NUM_PACKETS];
  reg [7:0] seed[NUM_PACKETS];
  reg packet_user[NUM_PACKETS];
  integer ext_base[NUM_PACKETS];
  integer ext_len[NUM_PACKETS];
  reg [31:0] want_bitmap[NUM_PACKETS];
  reg [3:0] want_prog[NUM_PACKETS];
  reg [7:0] want_offset[NUM_PACKETS];
  reg [15:0] want_csum[NUM_PACKETS];
  reg [15:0] want_sum[NUM_PACKETS];
  reg [5:0] want_cause[NUM_PACKETS];
  reg [7:0] packet[NUM_PACKETS][MAX_BYTES];
  reg [PHV_W-1:0] want_phv[NUM_PACKETS];
  integer total_beats;

  // Store one entry
  task automatic set_entry(input integer entry, input [40:0] value, input [40:0] mask,
                           input [127:0] action);
    begin
      entry_value[entry]  = value;
      entry_mask[entry]   = mask;
      entry_action[entry] = action;
    end
  endtask

  // Write the graph, one entry per line: value, mask, action words 3 to 0
  // Entry 0 takes Ethernet with EtherType 0x0800 into bitmap bit 0 and PHV byte 0, entry 1
  // IPv4 with IHL 5 and protocol 17 into bit 1 and byte 14 (program 2), entry 2 UDP into bit 2
  // and byte 34 (program 3, DONE, L4 mark), and entry 3 an Ethernet header with EtherType
  // 0x88B5 into bit 3 and byte 100 (DONE). Key bytes 0 and 1 of state 0 are the EtherType.
  task automatic make_graph;
    begin
      set_entry(0, {1'b0, 8'd0, 32'h0000_0008}, {9'h1FF, 32'h0000_FFFF}, {
                32'h0000_0000, 32'h0001_0080, 32'h0000_0E00, 32'h0009_0001});
      set_entry(1, {1'b0, 8'd1, 32'h0000_1145}, {9'h1FF, 32'h0000_FFFF}, {
                32'h0000_0001, 32'h0121_0E81, 32'h0004_0000, 32'h0000_0002});
      set_entry(2, {1'b0, 8'd2, 32'h0000_0000}, {9'h1FF, 32'h0000_0000}, {
                32'h1106_0300, 32'h0131_2282, 32'h0100_0800, 32'h0000_0000});
      set_entry(3, {1'b0, 8'd0, 32'h0000_B588}, {9'h1FF, 32'h0000_FFFF}, {
                32'h0000_0000, 32'h0001_6483, 32'h0100_0E00, 32'h0000_0000});
    end
  endtask

  // Describe one packet and its expected PHV
  task automatic set_packet(input integer index, input [8*HEADER_BYTES-1:0] bytes,
                            input integer bytes_len, input integer length, input [7:0] start,
                            input user, input integer base, input integer extracted,
                            input [31:0] bitmap, input [3:0] prog, input [7:0] offset,
                            input [15:0] csum, input [15:0] sum, input [5:0] cause);
    begin
      header[index] = bytes;
      header_len[index] = bytes_len;
      packet_len[index] = length;
      seed[index] = start;
      packet_user[index] = user;
      ext_base[index] = base;
      ext_len[index] = extracted;
      want_bitmap[index] = bitmap;
      want_prog[index] = prog;
      want_offset[index] = offset;
      want_csum[index] = csum;
      want_sum[index] = sum;
      want_cause[index] = cause;
    end
  endtask

  // Make the packets, worked out from the specification
  // The headers are in wire order, and byte i after them is 13 i + seed. A is Ethernet, IPv4
  // and UDP in 92 bytes, B Ethernet, IPv4 and TCP in 300 bytes (five beats), C Ethernet, IPv4
  // and 6 bytes of UDP in 40 bytes with tuser set, and D an 0x88B5 frame of 64 bytes. Each PHV
  // holds the packet's first bytes from the extraction base on and zero elsewhere. B ends with
  // NO_MATCH after Ethernet, and C with SHORT and UPSTREAM before UDP. The sum m of A adds its
  // IPv4 addresses, 0x0011, the UDP length and the UDP header with a zero checksum field. Its
  // C is the UDP checksum that scapy put in the packet.
  task automatic make_packets;
    begin
      set_packet(0, {
                 112'h020000000002_020000000001_0800,
                 160'h4500004e_00010000_4011669c_0a000001_0a000002,
                 64'h04d2162e_003a50b4,
                 96'h0
                 }, 42, 92, 8'h11, 1'b0, 0, 42, 32'h7, 4'd3, 8'd42, 16'h50B4, 16'h2F88, 6'h00);
      set_packet(1, {
                 112'h020000000002_020000000001_0800,
                 160'h4500011e_00020000_400665d2_0a000003_0a000004,
                 160'h00501f90_00000000_00000000_50102000_116f0000
                 }, 54, 300, 8'h27, 1'b0, 0, 14, 32'h1, PROG_ERROR, 8'd14, 16'h0, 16'h0, 6'h01);
      set_packet(2, {
                 112'h020000000002_020000000001_0800,
                 160'h4500002e_00030000_401166b2_0a000005_0a000006,
                 48'h00350035_001a,
                 112'h0
                 }, 40, 40, 8'h35, 1'b1, 0, 34, 32'h3, PROG_ERROR, 8'd34, 16'h0, 16'h0, 6'h28);
      set_packet(3, {112'h020000000002_020000000001_88b5, 320'h0}, 14, 64, 8'h4B, 1'b0, 100, 14,
                 32'h8, PROG_DEFAULT, 8'd14, 16'h0, 16'h0, 6'h00);
    end
  endtask

  // Monitor state
  reg checking;
  integer cycle;
  localparam integer NUM_OUTPUTS = 17;
  integer first_beat_cycle;
  integer first_phv_cycle;
  integer beats_in;
  integer beats_out;
  reg [BEAT_W-1:0] in_data[MAX_BEATS];
  reg [BEAT_BYTES-1:0] in_keep[MAX_BEATS];
  reg [1:0] in_flags[MAX_BEATS];
  reg [BEAT_W-1:0] out_data[MAX_BEATS];
  reg [BEAT_BYTES-1:0] out_keep[MAX_BEATS];
  reg [1:0] out_flags[MAX_BEATS];
  integer phvs;
  reg [PHV_W-1:0] seen_phv[NUM_PACKETS];
  reg [31:0] seen_bitmap[NUM_PACKETS];
  reg [3:0] seen_prog[NUM_PACKETS];
  reg [7:0] seen_offset[NUM_PACKETS];
  reg [15:0] seen_csum[NUM_PACKETS];
  reg [15:0] seen_sum[NUM_PACKETS];
  reg seen_error[NUM_PACKETS];
  reg [5:0] seen_cause[NUM_PACKETS];
  integer phv_cycle[NUM_PACKETS];
  reg offered;
  reg [PHV_W+83:0] offer;
  integer unstable;
  integer stalled_cycles;

  // Results
  integer passed;
  integer failed;

  `include "gls_unknowns.svh"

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

  // Check the outputs in every cycle after reset
  // Outputs are sampled a quarter period after the falling edge, when the inputs driven at that
  // edge have settled and before the rising edge that takes a transfer.
  always begin
    @(negedge i_clk);
    #(PERIOD / 4);
    if (checking) begin
      if ($isunknown(o_s_tready)) note_x(0, "o_s_tready", 1, o_s_tready);
      if ($isunknown(o_m_tvalid)) note_x(1, "o_m_tvalid", 1, o_m_tvalid);
      if ($isunknown(o_m_tlast)) note_x(2, "o_m_tlast", 1, o_m_tlast);
      if ($isunknown(o_m_tuser)) note_x(3, "o_m_tuser", 1, o_m_tuser);
      if ($isunknown(o_phv_valid)) note_x(4, "o_phv_valid", 1, o_phv_valid);
      if ($isunknown(o_phv_error)) note_x(5, "o_phv_error", 1, o_phv_error);
      if ($isunknown(o_phv_cause)) note_x(6, "o_phv_cause", CAUSE_BITS, o_phv_cause);
      if ($isunknown(o_pready)) note_x(7, "o_pready", 1, o_pready);
      if ($isunknown(o_pslverr)) note_x(8, "o_pslverr", 1, o_pslverr);

      // Check the data of every beat and PHV offered
      if (o_m_tvalid === 1'b1) begin
        if ($isunknown(o_m_tdata)) note_x(9, "o_m_tdata", BEAT_W, o_m_tdata);
        if ($isunknown(o_m_tkeep)) note_x(10, "o_m_tkeep", BEAT_BYTES, o_m_tkeep);
      end
      if (o_phv_valid === 1'b1) begin
        if ($isunknown(o_phv_data)) note_x(11, "o_phv_data", PHV_W, o_phv_data);
        if ($isunknown(o_phv_bitmap)) note_x(12, "o_phv_bitmap", 32, o_phv_bitmap);
        if ($isunknown(o_phv_prog)) note_x(13, "o_phv_prog", 4, o_phv_prog);
        if ($isunknown(o_phv_offset)) note_x(14, "o_phv_offset", 8, o_phv_offset);
        if ($isunknown(o_phv_l4_csum)) note_x(15, "o_phv_l4_csum", 16, o_phv_l4_csum);
        if ($isunknown(o_phv_l4_sum)) note_x(16, "o_phv_l4_sum", 16, o_phv_l4_sum);
      end

      // Check that an offered PHV holds until it is taken
      if (offered && (o_phv_valid !== 1'b1 || {
              o_phv_data,
              o_phv_bitmap,
              o_phv_prog,
              o_phv_offset,
              o_phv_l4_csum,
              o_phv_l4_sum,
              o_phv_error,
              o_phv_cause
          } !== offer)) begin
        unstable = unstable + 1;
        $display("gls traffic: cycle %0d, PHV %0d changed before it was taken", cycle, phvs);
      end
      offered = (o_phv_valid === 1'b1 && i_phv_ready !== 1'b1);
      offer = {
        o_phv_data,
        o_phv_bitmap,
        o_phv_prog,
        o_phv_offset,
        o_phv_l4_csum,
        o_phv_l4_sum,
        o_phv_error,
        o_phv_cause
      };
      if (o_phv_valid === 1'b1 && i_phv_ready === 1'b0) stalled_cycles = stalled_cycles + 1;

      // Note the first beat and PHV offered
      if (o_m_tvalid === 1'b1 && first_beat_cycle < 0) first_beat_cycle = cycle;
      if (o_phv_valid === 1'b1 && first_phv_cycle < 0) first_phv_cycle = cycle;

      // Record the transfers taken at the next rising edge
      if (i_s_tvalid === 1'b1 && o_s_tready === 1'b1 && beats_in < MAX_BEATS) begin
        in_data[beats_in] = i_s_tdata;
        in_keep[beats_in] = i_s_tkeep;
        in_flags[beats_in] = {i_s_tlast, i_s_tuser};
        beats_in = beats_in + 1;
      end
      if (o_m_tvalid === 1'b1 && i_m_tready === 1'b1 && beats_out < MAX_BEATS) begin
        out_data[beats_out] = o_m_tdata;
        out_keep[beats_out] = o_m_tkeep;
        out_flags[beats_out] = {o_m_tlast, o_m_tuser};
        beats_out = beats_out + 1;
      end
      if (o_phv_valid === 1'b1 && i_phv_ready === 1'b1 && phvs < NUM_PACKETS) begin
        seen_phv[phvs] = o_phv_data;
        seen_bitmap[phvs] = o_phv_bitmap;
        seen_prog[phvs] = o_phv_prog;
        seen_offset[phvs] = o_phv_offset;
        seen_csum[phvs] = o_phv_l4_csum;
        seen_sum[phvs] = o_phv_l4_sum;
        seen_error[phvs] = o_phv_error;
        seen_cause[phvs] = o_phv_cause;
        phv_cycle[phvs] = cycle;
        phvs = phvs + 1;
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
        $display("gls traffic:   %0s = 0x%h, expected 0x%h", what, seen, want);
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
        $display("gls traffic:   APB access to 0x%h got no o_pready in %0d cycles", address,
                 WAIT_CYCLES);
      end
      @(negedge i_clk);
      i_psel = 1'b0;
      i_penable = 1'b0;
      i_pwrite = 1'b0;
      i_pstrb = 4'h0;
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
        $display("gls traffic:   read of 0x%h ended with o_pslverr %b", address, read_error);
      end
      expect_value(what, read_value, want);
    end
  endtask

  // Stage one entry and commit it
  task automatic load_entry(input integer entry);
    begin
      write_reg(STAGE_VALUE0, entry_value[entry][31:0]);
      write_reg(STAGE_VALUE1, {23'd0, entry_value[entry][40:32]});
      write_reg(STAGE_MASK0, entry_mask[entry][31:0]);
      write_reg(STAGE_MASK1, {23'd0, entry_mask[entry][40:32]});
      write_reg(STAGE_VALID, 32'd1);
      write_reg(STAGE_ACTION0, entry_action[entry][31:0]);
      write_reg(STAGE_ACTION1, entry_action[entry][63:32]);
      write_reg(STAGE_ACTION2, entry_action[entry][95:64]);
      write_reg(STAGE_ACTION3, entry_action[entry][127:96]);
      write_reg(COMMIT, entry);
    end
  endtask

  // Send every packet, back to back
  task automatic send_packets;
    integer index;
    integer beat;
    integer lane;
    integer waited;
    begin
      for (index = 0; index < NUM_PACKETS; index = index + 1) begin
        for (beat = 0; beat * BEAT_BYTES < packet_len[index]; beat = beat + 1) begin
          @(negedge i_clk);
          i_s_tvalid = 1'b1;
          i_s_tdata  = '0;
          i_s_tkeep  = '0;
          for (lane = 0; lane < BEAT_BYTES; lane = lane + 1) begin
            if (beat * BEAT_BYTES + lane < packet_len[index]) begin
              i_s_tdata[8*lane+:8] = packet[index][beat*BEAT_BYTES+lane];
              i_s_tkeep[lane] = 1'b1;
            end
          end
          i_s_tlast = (beat + 1) * BEAT_BYTES >= packet_len[index];
          i_s_tuser = i_s_tlast && packet_user[index];
          waited = 0;
          #(PERIOD / 4);
          while (o_s_tready !== 1'b1 && waited < WAIT_CYCLES) begin
            @(negedge i_clk);
            #(PERIOD / 4);
            waited = waited + 1;
          end
          if (o_s_tready !== 1'b1) begin
            failed = failed + 1;
            $display("gls traffic:   packet %0d beat %0d not taken in %0d cycles", index, beat,
                     WAIT_CYCLES);
          end
        end
        $display("gls traffic:   packet %0d sent, %0d bytes, by cycle %0d", index,
                 packet_len[index], cycle);
      end
      @(negedge i_clk);
      i_s_tvalid = 1'b0;
      i_s_tlast  = 1'b0;
      i_s_tuser  = 1'b0;
      i_s_tdata  = '0;
      i_s_tkeep  = '0;
    end
  endtask

  // Compare the packet output with the input, beat for beat
  task automatic check_beats;
    integer beat;
    integer differ;
    begin
      differ = 0;
      for (beat = 0; beat < beats_in && beat < beats_out; beat = beat + 1) begin
        if (out_data[beat] !== in_data[beat] || out_keep[beat] !== in_keep[beat] ||
            out_flags[beat] !== in_flags[beat]) begin
          differ = differ + 1;
          $display("gls traffic:   output beat %0d differs: tkeep %h/%h, tlast and tuser %b/%b",
                   beat, out_keep[beat], in_keep[beat], out_flags[beat], in_flags[beat]);
        end
      end
      $display("gls traffic:   %0d beats in, %0d beats out, %0d differ", beats_in, beats_out,
               differ);
      if (beats_in == total_beats && beats_out == beats_in && differ == 0) passed = passed + 1;
      else begin
        failed = failed + 1;
        $display("gls traffic:   expected %0d beats out equal to the %0d beats in", total_beats,
                 total_beats);
      end
    end
  endtask

  // Compare one PHV with its expected value
  task automatic check_phv(input integer index);
    integer byte_index;
    integer shown;
    begin
      $display("gls traffic: packet %0d, PHV taken in cycle %0d", index, phv_cycle[index]);
      shown = 0;
      for (byte_index = 0; byte_index < PHV_BYTES; byte_index = byte_index + 1) begin
        if (seen_phv[index][8*byte_index+:8] !== want_phv[index][8*byte_index+:8] && shown < 8)
        begin
          $display("gls traffic:   PHV byte %0d is %h, expected %h", byte_index,
                   seen_phv[index][8*byte_index+:8], want_phv[index][8*byte_index+:8]);
          shown = shown + 1;
        end
      end
      if (seen_phv[index] === want_phv[index]) begin
        passed = passed + 1;
        $display("gls traffic:   PHV as expected, bytes %0d to %0d extracted", ext_base[index],
                 ext_base[index] + ext_len[index] - 1);
      end else begin
        failed = failed + 1;
      end
      expect_value("bitmap", seen_bitmap[index], want_bitmap[index]);
      expect_value("program", {28'd0, seen_prog[index]}, {28'd0, want_prog[index]});
      expect_value("offset P", {24'd0, seen_offset[index]}, {24'd0, want_offset[index]});
      expect_value("checksum C", {16'd0, seen_csum[index]}, {16'd0, want_csum[index]});
      expect_value("sum m", {16'd0, seen_sum[index]}, {16'd0, want_sum[index]});
      expect_value("error", {31'd0, seen_error[index]}, {31'd0, want_cause[index] != 6'd0});
      expect_value("causes", {26'd0, seen_cause[index]}, {26'd0, want_cause[index]});
    end
  endtask

  integer index;
  integer position;
  integer waited;

  initial begin
    passed = 0;
    failed = 0;
    checking = 1'b0;
    cycle = 0;
    clear_unknowns();
    first_beat_cycle = -1;
    first_phv_cycle = -1;
    beats_in = 0;
    beats_out = 0;
    phvs = 0;
    offered = 1'b0;
    offer = '0;
    unstable = 0;
    stalled_cycles = 0;

    // Build the packets and their PHVs
    make_graph;
    make_packets;
    total_beats = 0;
    for (index = 0; index < NUM_PACKETS; index = index + 1) begin
      want_phv[index] = '0;
      for (position = 0; position < MAX_BYTES; position = position + 1) begin
        if (position < header_len[index])
          packet[index][position] = header[index][8*(HEADER_BYTES-1-position)+:8];
        else if (position < packet_len[index])
          packet[index][position] = position[7:0] * 8'd13 + seed[index];
        else packet[index][position] = 8'h00;
      end
      total_beats = total_beats + (packet_len[index] + BEAT_BYTES - 1) / BEAT_BYTES;
      for (position = 0; position < ext_len[index]; position = position + 1)
      want_phv[index][8*(ext_base[index]+position)+:8] = packet[index][position];
    end

    // Hold reset with every valid low and known data
    i_rst_n = 1'b0;
    i_test_enable = 1'b0;
    i_s_tvalid = 1'b0;
    i_m_tready = 1'b1;
    i_phv_ready = 1'b1;
    i_psel = 1'b0;
    i_penable = 1'b0;
    i_pwrite = 1'b0;
    i_paddr = '0;
    i_pwdata = '0;
    i_pstrb = '0;
    i_pprot = '0;
    i_s_tdata = '0;
    i_s_tkeep = '0;
    i_s_tlast = 1'b0;
    i_s_tuser = 1'b0;
    $display("gls traffic: %0d cycles of reset from X", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge i_clk);

    // Release reset away from the clock edge
    @(negedge i_clk);
    i_rst_n  = 1'b1;
    checking = 1'b1;

    // Check the reset values
    $display("gls traffic: setup: register reset values");
    check_reg("ID", ID, ID_VALUE);
    check_reg("STATUS", STATUS, STATUS_IDLE);
    check_reg("CTRL", CTRL, 32'd0);
    check_reg("ERR_STATUS", ERR_STATUS, 32'd0);
    check_reg("PKT_IN", PKT_IN, 32'd0);

    // Load the graph and start the parser
    $display("gls traffic: setup: %0d entries, START, PROGS and CTRL.ENABLE", NUM_ENTRIES);
    for (index = 0; index < NUM_ENTRIES; index = index + 1) load_entry(index);
    write_reg(START_OFFSETS, START_OFFSETS_WORD);
    write_reg(START, START_WORD);
    write_reg(PROGS, PROGS_WORD);
    write_reg(READBACK, 32'd2);
    check_reg("entry 2 STAGE_VALUE1", STAGE_VALUE1, {23'd0, entry_value[2][40:32]});
    check_reg("entry 2 STAGE_ACTION3", STAGE_ACTION3, entry_action[2][127:96]);
    write_reg(CTRL, 32'd1);
    check_reg("CTRL", CTRL, 32'd1);

    // Send the packets with the PHV port stalled at first
    $display("gls traffic: traffic: %0d packets back to back, PHV port stalled for %0d cycles",
             NUM_PACKETS, STALL_CYCLES);
    i_phv_ready = 1'b0;
    fork
      send_packets;
      begin
        repeat (STALL_CYCLES) @(negedge i_clk);
        i_phv_ready = 1'b1;
      end
    join

    // Wait for every PHV and beat
    waited = 0;
    while ((phvs < NUM_PACKETS || beats_out < beats_in) && waited < WAIT_CYCLES) begin
      @(negedge i_clk);
      waited = waited + 1;
    end
    repeat (20) @(negedge i_clk);
    $display("gls traffic: %0d PHVs taken, o_phv_valid high and stalled in %0d cycles", phvs,
             stalled_cycles);
    expect_value("PHVs taken", phvs, NUM_PACKETS);
    expect_value("PHV changes while offered", unstable, 0);

    // Check each PHV
    for (index = 0; index < phvs; index = index + 1) check_phv(index);

    // Check the packet output
    $display("gls traffic: packet output");
    check_beats;

    // Check the counters and ERR_STATUS
    $display("gls traffic: counters and status");
    check_reg("PKT_IN", PKT_IN, NUM_PACKETS);
    check_reg("PHV_OUT", PHV_OUT, NUM_PACKETS);
    check_reg("ERRORS", ERRORS, WANT_ERRORS);
    check_reg("ERR_STATUS", ERR_STATUS, WANT_ERR_STATUS);
    check_reg("STATUS", STATUS, STATUS_IDLE);
    write_reg(ERR_STATUS, CAUSE_ALL);
    check_reg("ERR_STATUS after W1C", ERR_STATUS, 32'd0);
    write_reg(CNT_CLEAR, 32'h7);
    check_reg("PKT_IN after CNT_CLEAR", PKT_IN, 32'd0);
    check_reg("PHV_OUT after CNT_CLEAR", PHV_OUT, 32'd0);
    check_reg("ERRORS after CNT_CLEAR", ERRORS, 32'd0);

    // Report
    checking = 1'b0;
    $display("gls traffic: %0d cycles checked, %0d unknown outputs in checked cycles", cycle,
             x_count);
    $display("gls traffic: first beat offered in cycle %0d, first PHV offered in cycle %0d",
             first_beat_cycle, first_phv_cycle);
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
