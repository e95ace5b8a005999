// Register file unit testbench


module tb_apb;

  import gdp_pkg::*;
  import tb_apb_model_pkg::*;

  localparam int MAX_WAIT = 8;

  // DUT ports
  logic                                i_clk;
  logic                                i_rst_n;
  logic                                i_psel;
  logic                                i_penable;
  logic                                i_pwrite;
  logic [APB_ADDR_W-1:0]               i_paddr;
  logic [APB_DATA_W-1:0]               i_pwdata;
  logic [3:0]                          i_pstrb;
  logic [2:0]                          i_pprot;
  logic [APB_DATA_W-1:0]               o_prdata;
  logic                                o_pready;
  logic                                o_pslverr;
  logic                                o_enable;
  logic [MAX_LEN_W-1:0]                o_max_len;
  logic                                o_active_bank;
  logic [NUM_BANKS-1:0][NUM_PROGS-1:0] o_prog_valid;
  logic                                o_rb_hold;
  logic                                o_rb_en;
  logic [TABLE_ADDR_W-1:0]             o_rb_addr;
  prog_t                               i_rb_prog;
  logic                                o_wr_en;
  logic [TABLE_ADDR_W-1:0]             o_wr_addr;
  prog_t                               o_wr_prog;
  logic                                i_pkt_in;
  frame_event_t                        i_frame_event;
  logic                                i_idle;

  // Table model and bookkeeping
  prog_t                               table_entry [TABLE_DEPTH];
  int                                  write_cycles;
  int                                  read_cycles;
  int                                  idle_cycles;
  int                                  passed;
  int                                  failed;
  apb_model                            model;

  // Samples of each access cycle of the last transfer
  logic                                trace_pready [1:MAX_WAIT];
  logic                                trace_wr_en [1:MAX_WAIT];
  logic [TABLE_ADDR_W-1:0]             trace_wr_addr [1:MAX_WAIT];
  prog_t                               trace_wr_prog [1:MAX_WAIT];
  logic                                trace_rb_en [1:MAX_WAIT];
  logic                                trace_rb_hold [1:MAX_WAIT];
  logic [TABLE_ADDR_W-1:0]             trace_rb_addr [1:MAX_WAIT];

  gdp_apb_regs u_dut (.*);

  // Clock at 320 MHz
  initial begin
    i_clk = 1'b0;
    forever #1.5625ns i_clk = ~i_clk;
  end

  function automatic prog_t random_prog();
    logic [PROG_BITS-1:0] bits;
    for (int chunk = 0; chunk < PROG_BITS; chunk += 32) begin
      bits[chunk +: 32] = $urandom;
    end
    return prog_t'(bits);
  endfunction

  // Model the array: registered read, garbage when not read
  always @(posedge i_clk) begin
    if (o_wr_en) begin
      table_entry[o_wr_addr] <= o_wr_prog;
    end
    i_rb_prog <= o_rb_en ? table_entry[o_rb_addr] : random_prog();
  end

  // Count table port cycles and idle bus cycles, and watch reset
  always @(posedge i_clk) begin
    if (i_rst_n && !i_psel) idle_cycles++;
    if (o_wr_en) write_cycles++;
    if (o_rb_en && i_rst_n) read_cycles++;
    if (!i_rst_n && o_wr_en) begin
      $display("  FAIL table written in a reset cycle, address %0d", o_wr_addr);
      failed++;
    end
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("  FAIL %s", what);
    end
  endtask

  // One APB transfer with optional events in its first access cycle, or in its
  // setup cycle when event_in_setup is set. Drive at the falling edge with
  // blocking assignments, so that a transfer following at once overrides the
  // idle values left by the one before.
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strobe, output logic [31:0] rdata,
                              output logic error, output int cycles,
                              input bit event_pkt_in = 1'b0,
                              input frame_event_t event_frame = '0,
                              input bit event_in_setup = 1'b0);
    bit done;

    i_psel = 1'b1;
    i_penable = 1'b0;
    i_pwrite = write;
    i_paddr = addr;
    i_pwdata = wdata;
    i_pstrb = write ? strobe : 4'h0;
    i_pprot = 3'($urandom);
    if (event_in_setup) begin
      i_pkt_in = event_pkt_in;
      i_frame_event = event_frame;
    end
    @(negedge i_clk);

    i_penable = 1'b1;
    i_pkt_in = event_in_setup ? 1'b0 : event_pkt_in;
    i_frame_event = event_in_setup ? '0 : event_frame;
    cycles = 0;
    done = 1'b0;
    rdata = 'x;
    error = 1'bx;
    while (!done && cycles < MAX_WAIT) begin
      #1ns;
      cycles++;
      trace_pready[cycles] = o_pready;
      trace_wr_en[cycles] = o_wr_en;
      trace_wr_addr[cycles] = o_wr_addr;
      trace_wr_prog[cycles] = o_wr_prog;
      trace_rb_en[cycles] = o_rb_en;
      trace_rb_hold[cycles] = o_rb_hold;
      trace_rb_addr[cycles] = o_rb_addr;
      if (o_pready) begin
        done = 1'b1;
        rdata = o_prdata;
        error = o_pslverr;
      end
      @(negedge i_clk);
      i_pkt_in = 1'b0;
      i_frame_event = '0;
    end

    i_psel = 1'b0;
    i_penable = 1'b0;
    i_pwdata = 32'($urandom);
  endtask

  // Run a transfer and compare it with the model. A read returns the registers
  // as they are in the setup cycle and a write acts in the access cycle, so
  // events in the setup cycle come after a read and before a write.
  task automatic apb_check(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strobe, input string label,
                           input bit event_pkt_in = 1'b0,
                           input frame_event_t event_frame = '0,
                           input bit event_in_setup = 1'b0);
    response_t   expected;
    logic [31:0] rdata;
    logic        error;
    int          cycles;
    string       where;

    if (event_in_setup && write) begin
      model.count(event_pkt_in, event_frame);
    end
    expected = model.access(write, addr, wdata, strobe);
    if (!(event_in_setup && write)) begin
      model.count(event_pkt_in, event_frame);
    end
    apb_transfer(write, addr, wdata, strobe, rdata, error, cycles, event_pkt_in, event_frame,
                 event_in_setup);

    where = $sformatf("%s: %s 0x%03h data 0x%08h strobe %b", label, write ? "write" : "read",
                      addr, wdata, strobe);
    if (cycles != expected.cycles || error !== expected.error
        || (!write && rdata !== expected.data)) begin
      failed++;
      $display("  FAIL %s: expected %0d cycles, error %0b, data 0x%08h; seen %0d cycles, error %0b, data 0x%08h",
               where, expected.cycles, expected.error, write ? 32'h0 : expected.data,
               cycles, error, write ? 32'h0 : rdata);
    end else begin
      passed++;
    end
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] wdata, input string label);
    apb_check(1'b1, addr, wdata, 4'hF, label);
  endtask

  task automatic read_reg(input logic [11:0] addr, input string label);
    apb_check(1'b0, addr, '0, 4'h0, label);
  endtask

  // Compare the settings outputs with the model
  task automatic check_outputs(input string label);
    check(o_enable === model.enable && o_max_len === model.max_len
          && o_active_bank === model.active_bank && o_prog_valid === model.prog_valid,
          $sformatf("%s: outputs enable %0b max_len %0d bank %0b valid 0x%08h, expected %0b %0d %0b 0x%08h",
                    label, o_enable, o_max_len, o_active_bank, o_prog_valid, model.enable, model.max_len,
                    model.active_bank, model.prog_valid));
  endtask

  // Read every mapped register
  task automatic read_all(input string label);
    logic [11:0] offsets[$] = '{ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_SWAP, ADDR_MAX_LEN,
                                ADDR_ERR_STATUS, ADDR_PROG_VALID, ADDR_PKT_IN, ADDR_PKT_OUT,
                                ADDR_ERRORS, ADDR_TRUNCS, ADDR_DROPS, ADDR_CNT_CLEAR,
                                ADDR_COMMIT, ADDR_READBACK, ADDR_STAGE_POLICY};
    foreach (offsets[i]) begin
      read_reg(offsets[i], label);
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      read_reg(ADDR_STAGE_SLOT + 12'(4 * s), label);
    end
  endtask

  // Compare the table port cycles so far with the commands the model accepted
  task automatic check_table_ports(input string label);
    check(write_cycles == model.commits,
          $sformatf("%s: %0d table write cycles, %0d legal commits", label, write_cycles,
                    model.commits));
    check(read_cycles == model.readbacks,
          $sformatf("%s: %0d table read cycles, %0d readbacks", label, read_cycles,
                    model.readbacks));
  endtask

  task automatic apply_reset(input int cycles);
    i_rst_n = 1'b0;
    i_psel = 1'b0;
    i_penable = 1'b0;
    i_pkt_in = 1'b0;
    i_frame_event = '0;
    repeat (cycles) @(negedge i_clk);
    i_rst_n = 1'b1;
    model.reset();
  endtask

  // Start a test from reset
  task automatic begin_test(input string name, input int reset_cycles = 2);
    $display("test %s: start", name);
    apply_reset(reset_cycles);
  endtask

  // Check the table ports and close a test
  task automatic end_test(input string name);
    check_table_ports(name);
    $display("test %s: done", name);
  endtask

  task automatic pulse_events(input bit event_pkt_in, input frame_event_t event_frame);
    i_pkt_in = event_pkt_in;
    i_frame_event = event_frame;
    model.count(event_pkt_in, event_frame);
    @(negedge i_clk);
    i_pkt_in = 1'b0;
    i_frame_event = '0;
  endtask

  function automatic frame_event_t random_frame_event();
    frame_event_t frame;
    frame.pkt_out = 1'($urandom);
    frame.trunc = 1'($urandom);
    frame.drop = 1'($urandom);
    frame.err = ($urandom % 3 == 0) ? 8'($urandom) : 8'h00;
    frame.err_pkt = |frame.err;
    return frame;
  endfunction

  // Load a program into the staging buffer
  task automatic stage(input image_prog_t candidate, input string label);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      write_reg(ADDR_STAGE_SLOT + 12'(4 * s), candidate.slot[s], label);
    end
    write_reg(ADDR_STAGE_POLICY, candidate.policy, label);
  endtask

  // Stage a program and commit it with strobe 0 alone
  task automatic stage_commit(input image_prog_t candidate, input int prog, input string label);
    stage(candidate, label);
    apb_check(1'b1, ADDR_COMMIT, 32'(prog), 4'h1, label);
  endtask

  // Legal program: Ethernet, IPv4, UDP, VXLAN, inner Ethernet, inner IPv4
  function automatic image_prog_t legal_program();
    image_prog_t candidate;
    foreach (candidate.slot[s]) begin
      candidate.slot[s] = make_slot(255, 0, 0, 1'b1, 1'b1);
    end
    candidate.slot[0] = make_slot(0, 14, 0, 1'b0, 1'b0);
    candidate.slot[1] = make_slot(96, 20, 1, 1'b0, 1'b0);
    candidate.slot[2] = make_slot(116, 8, 2, 1'b0, 1'b0);
    candidate.slot[3] = make_slot(124, 8, 3, 1'b1, 1'b0);
    candidate.slot[4] = make_slot(14, 14, 4, 1'b0, 1'b0);
    candidate.slot[5] = make_slot(132, 20, 5, 1'b0, 1'b0);
    // IP4A slot 1, IP4B slot 5, UDP slot 2, PH slot 1 as IPv4
    candidate.policy = {1'b0, 1'b0, 1'b0, 5'd1, 1'b0, 1'b1, 1'b1, 5'd2,
                      1'b0, 1'b1, 1'b1, 5'd5, 1'b0, 1'b1, 1'b1, 5'd1};
    return candidate;
  endfunction

  // Same program with unused slots in the legal length range, for readback
  function automatic image_prog_t round_trip_program(int seed);
    image_prog_t candidate;
    candidate = legal_program();
    for (int s = 6; s < NUM_SLOTS; s++) begin
      candidate.slot[s] = make_slot((seed * 7 + s * 13) % 256, 1 + (seed + s) % 64, (seed + s) % 32,
                                  1'b1, 1'b1);
    end
    candidate.slot[0] = make_slot(seed % 2, 14 + seed % 3, seed % 32, 1'b0, 1'b0);
    return candidate;
  endfunction

  function automatic bit round_trips(image_prog_t candidate);
    foreach (candidate.slot[s]) begin
      if (slot_len(candidate.slot[s]) < 1 || slot_len(candidate.slot[s]) > 64) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Commit and check the result against the expected verdict
  task automatic commit_case(input image_prog_t candidate, input int prog, input bit legal,
                             input string label);
    string rule;
    rule = broken_rule(candidate);
    if ((rule == "") != legal) begin
      failed++;
      $display("  FAIL %s: reference model says '%s', case expects %s", label, rule,
               legal ? "legal" : "illegal");
    end
    stage_commit(candidate, prog, {label, legal ? " (legal)" : " (illegal)"});
  endtask

  // One slot image to write before a commit
  typedef struct {
    int        slot;
    bit [31:0] image;
    bit        legal;
    string     label;
  } slot_case_t;

  // Overwrite one slot per case and commit after each
  task automatic commit_slots(inout image_prog_t candidate, inout int prog,
                              input slot_case_t cases[]);
    foreach (cases[i]) begin
      candidate.slot[cases[i].slot] = cases[i].image;
      commit_case(candidate, prog++ % 16, cases[i].legal, cases[i].label);
    end
  endtask

  // Write a register and read it straight back
  task automatic write_read(input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strobe, input string label);
    apb_check(1'b1, addr, wdata, strobe, label);
    read_reg(addr, label);
  endtask

  // Tests

  task automatic test_reset_values();
    begin_test("reset_values", 3);
    read_all("reset value");
    check_outputs("reset value");
    check(model.max_len == 14'd9344 && !model.enable, "reset_values: model reset state");
    end_test("reset_values");
  endtask

  task automatic test_first_cycle();
    logic [31:0] rdata;
    logic        error;
    int          cycles;
    begin_test("first_cycle");
    apb_transfer(1'b0, ADDR_ID, '0, 4'h0, rdata, error, cycles);
    check(rdata === 32'h4744_0100 && error === 1'b0 && cycles == 1,
          $sformatf("first_cycle: ID read right after reset gave 0x%08h error %0b cycles %0d",
                    rdata, error, cycles));

    apply_reset(2);
    write_reg(ADDR_CTRL, 32'h1, "first_cycle ctrl");
    check_outputs("first_cycle ctrl");

    apply_reset(2);
    write_read(ADDR_STAGE_SLOT + 12'h7C, 32'hFFFF_FFFF, 4'hF, "first_cycle slot");

    apply_reset(2);
    apb_check(1'b1, ADDR_COMMIT, 32'h3, 4'hF, "first_cycle commit of reset staging");
    end_test("first_cycle");
  endtask

  task automatic test_access_types();
    logic [11:0] read_only[$] = '{ADDR_ID, ADDR_STATUS, ADDR_PROG_VALID, ADDR_PKT_IN,
                                  ADDR_PKT_OUT, ADDR_ERRORS, ADDR_TRUNCS, ADDR_DROPS};
    logic [11:0] write_only[$] = '{ADDR_SWAP, ADDR_CNT_CLEAR, ADDR_COMMIT, ADDR_READBACK};
    logic [31:0] values[$] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_5A5A, 32'h5A5A_A5A5};
    begin_test("access_types");

    // Read-write registers keep their defined bits only
    foreach (values[v]) begin
      write_read(ADDR_CTRL, values[v], 4'hF, "RW CTRL");
      write_read(ADDR_MAX_LEN, values[v] | 32'h40, 4'hF, "RW MAX_LEN");
      write_read(ADDR_STAGE_POLICY, values[v], 4'hF, "RW STAGE_POLICY");
      for (int s = 0; s < NUM_SLOTS; s++) begin
        write_reg(ADDR_STAGE_SLOT + 12'(4 * s), values[v] ^ 32'(s * 32'h0101_0101),
                  "RW STAGE_SLOT");
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        read_reg(ADDR_STAGE_SLOT + 12'(4 * s), "RW STAGE_SLOT");
      end
      check_outputs("RW");
    end

    // Read-only registers refuse writes
    pulse_events(1'b1, '{err: 8'h81, err_pkt: 1'b1, trunc: 1'b1, drop: 1'b1, pkt_out: 1'b1});
    foreach (read_only[r]) begin
      apb_check(1'b1, read_only[r], 32'hFFFF_FFFF, 4'hF, "RO write");
      apb_check(1'b1, read_only[r], 32'h0000_0000, 4'hF, "RO write");
      read_reg(read_only[r], "RO after write");
    end
    i_idle = 1'b0;
    model.idle = 1'b0;
    read_reg(ADDR_STATUS, "STATUS busy");
    i_idle = 1'b1;
    model.idle = 1'b1;
    read_reg(ADDR_STATUS, "STATUS idle");

    // Write-only registers read as zero
    foreach (write_only[w]) begin
      read_reg(write_only[w], "WO read");
    end

    // Byte address bits 1:0 are ignored
    for (int low = 1; low < 4; low++) begin
      apb_check(1'b1, ADDR_CTRL + 12'(low), 32'(low % 2), 4'hF, "CTRL at unaligned offset");
      apb_check(1'b0, ADDR_CTRL + 12'(low), '0, 4'h0, "CTRL at unaligned offset");
      apb_check(1'b0, ADDR_ID + 12'(low), '0, 4'h0, "ID at unaligned offset");
    end

    // Error status clears on ones
    read_reg(ADDR_ERR_STATUS, "W1C");
    write_read(ADDR_ERR_STATUS, 32'h0000_0001, 4'hF, "W1C bit 0");
    write_read(ADDR_ERR_STATUS, 32'hFFFF_FF00, 4'hF, "W1C upper bits");
    write_read(ADDR_ERR_STATUS, 32'h0000_00FF, 4'hF, "W1C all");
    end_test("access_types");
  endtask

  task automatic test_unmapped();
    int mapped_words[$];
    bit mapped;
    int count;
    begin_test("unmapped");
    mapped_words = '{'h000, 'h001, 'h002, 'h003, 'h004, 'h005, 'h006, 'h008, 'h009, 'h00A,
                     'h00B, 'h00C, 'h00D, 'h010, 'h011, 'h060};
    for (int s = 0; s < NUM_SLOTS; s++) mapped_words.push_back('h040 + s);

    write_reg(ADDR_CTRL, 32'h1, "unmapped setup");
    count = 0;
    for (int word = 0; word < 1024; word++) begin
      mapped = 1'b0;
      foreach (mapped_words[m]) begin
        if (mapped_words[m] == word) mapped = 1'b1;
      end
      if (!mapped) begin
        apb_check(1'b0, 12'(4 * word + $urandom % 4), '0, 4'h0, "unmapped read");
        apb_check(1'b1, 12'(4 * word), $urandom, 4'($urandom), "unmapped write");
        count++;
      end
    end
    check(count == 1024 - 48, $sformatf("unmapped: %0d unmapped words, expected 976", count));
    read_all("after unmapped writes");
    check_outputs("after unmapped writes");
    end_test("unmapped");
  endtask

  task automatic test_strobes();
    image_prog_t candidate;
    begin_test("strobes");

    // Every strobe pattern on every read-write register
    for (int strobe = 0; strobe < 16; strobe++) begin
      write_read(ADDR_CTRL, $urandom, 4'(strobe), "strobe CTRL");
      write_read(ADDR_MAX_LEN, $urandom | 32'h0000_2000, 4'(strobe), "strobe MAX_LEN");
      write_read(ADDR_STAGE_POLICY, $urandom, 4'(strobe), "strobe STAGE_POLICY");
      write_read(ADDR_STAGE_SLOT + 12'(4 * strobe), $urandom, 4'(strobe), "strobe STAGE_SLOT");
      pulse_events(1'b0, '{err: 8'hFF, err_pkt: 1'b1, trunc: 1'b0, drop: 1'b0, pkt_out: 1'b0});
      write_read(ADDR_ERR_STATUS, 32'h0000_00AA, 4'(strobe), "strobe ERR_STATUS");
      check_outputs("strobe");
    end

    // MAX_LEN floor under partial writes
    write_reg(ADDR_MAX_LEN, 32'h0000_2480, "MAX_LEN");
    apb_check(1'b1, ADDR_MAX_LEN, 32'h0000_0000, 4'h1, "MAX_LEN low byte 0, high kept");
    write_read(ADDR_MAX_LEN, 32'h0000_0040, 4'h2, "MAX_LEN high byte 0 leaves 0x40");
    write_read(ADDR_MAX_LEN, 32'h0000_003F, 4'h1, "MAX_LEN to 63");
    apb_check(1'b1, ADDR_MAX_LEN, 32'h0000_0000, 4'h3, "MAX_LEN to 0");
    apb_check(1'b1, ADDR_MAX_LEN, 32'hFFFF_0000, 4'hF, "MAX_LEN to 0 with upper bits");
    apb_check(1'b1, ADDR_MAX_LEN, 32'h0000_0040, 4'h0, "MAX_LEN no strobe");
    apb_check(1'b1, ADDR_MAX_LEN, 32'h0000_3FFF, 4'hF, "MAX_LEN to 16383");
    apb_check(1'b1, ADDR_MAX_LEN, 32'h0000_003F, 4'h1, "MAX_LEN low byte only, high kept");
    write_read(ADDR_MAX_LEN, 32'h0000_0040, 4'hF, "MAX_LEN to 64");
    check_outputs("MAX_LEN");

    // Command registers act only with strobe 0
    apb_check(1'b1, ADDR_SWAP, 32'h0000_0001, 4'hE, "SWAP without strobe 0");
    apb_check(1'b1, ADDR_SWAP, 32'h0000_0000, 4'hF, "SWAP with bit 0 clear");
    read_reg(ADDR_STATUS, "SWAP strobes");
    check_outputs("SWAP strobes");
    apb_check(1'b1, ADDR_SWAP, 32'hFFFF_FFFF, 4'h1, "SWAP with strobe 0");
    read_reg(ADDR_STATUS, "SWAP strobes");
    check_outputs("SWAP strobes");

    pulse_events(1'b1, '{err: 8'h01, err_pkt: 1'b1, trunc: 1'b1, drop: 1'b1, pkt_out: 1'b1});
    apb_check(1'b1, ADDR_CNT_CLEAR, 32'h0000_001F, 4'hE, "CNT_CLEAR without strobe 0");
    read_reg(ADDR_PKT_IN, "CNT_CLEAR strobes");
    read_reg(ADDR_DROPS, "CNT_CLEAR strobes");
    apb_check(1'b1, ADDR_CNT_CLEAR, 32'h0000_0011, 4'h1, "CNT_CLEAR with strobe 0");
    read_reg(ADDR_PKT_IN, "CNT_CLEAR strobes");
    read_reg(ADDR_PKT_OUT, "CNT_CLEAR strobes");
    read_reg(ADDR_DROPS, "CNT_CLEAR strobes");

    candidate = round_trip_program(1);
    stage(candidate, "command strobes");
    apb_check(1'b1, ADDR_COMMIT, 32'h0000_0004, 4'hE, "COMMIT without strobe 0");
    read_reg(ADDR_PROG_VALID, "COMMIT strobes");
    apb_check(1'b1, ADDR_COMMIT, 32'h0000_0004, 4'h1, "COMMIT with strobe 0");
    read_reg(ADDR_PROG_VALID, "COMMIT strobes");
    write_reg(ADDR_STAGE_POLICY, 32'h0, "command strobes");
    apb_check(1'b1, ADDR_READBACK, 32'h0000_0004, 4'hE, "READBACK without strobe 0");
    read_reg(ADDR_STAGE_POLICY, "READBACK strobes");
    apb_check(1'b1, ADDR_READBACK, 32'h0000_0004, 4'h1, "READBACK with strobe 0");
    read_reg(ADDR_STAGE_POLICY, "READBACK strobes");
    end_test("strobes");
  endtask

  task automatic test_commit_rules();
    image_prog_t base;
    image_prog_t candidate;
    int          prog;
    begin_test("commit_rules");
    base = legal_program();
    prog = 0;

    commit_case(base, prog++ % 16, 1'b1, "base program");

    // R1 length and extent, on slot 0 below the UDP slot
    candidate = base;
    commit_slots(candidate, prog, '{
      '{0, make_slot(0, 0, 0, 1'b0, 1'b0), 1'b0, "R1 LEN 0"},
      '{0, make_slot(0, 1, 0, 1'b0, 1'b0), 1'b1, "R1 LEN 1"},
      '{0, make_slot(0, 64, 0, 1'b0, 1'b0), 1'b1, "R1 LEN 64"},
      '{0, make_slot(0, 65, 0, 1'b0, 1'b0), 1'b0, "R1 LEN 65"},
      '{0, make_slot(0, 127, 0, 1'b0, 1'b0), 1'b0, "R1 LEN 127"},
      '{0, make_slot(160, 64, 0, 1'b0, 1'b0), 1'b1, "R1 BASE+LEN 224"},
      '{0, make_slot(161, 64, 0, 1'b0, 1'b0), 1'b0, "R1 BASE+LEN 225"},
      '{0, make_slot(223, 1, 0, 1'b0, 1'b0), 1'b1, "R1 BASE 223 LEN 1"},
      '{0, make_slot(224, 1, 0, 1'b0, 1'b0), 1'b0, "R1 BASE 224 LEN 1"},
      '{0, make_slot(255, 1, 0, 1'b0, 1'b0), 1'b0, "R1 BASE 255 LEN 1"},
      '{0, make_slot(200, 64, 0, 1'b0, 1'b0), 1'b0, "R1 BASE 200 LEN 64"}});
    candidate.slot[0] = make_slot(0, 14, 0, 1'b1, 1'b0);
    commit_slots(candidate, prog, '{
      '{31, make_slot(250, 0, 0, 1'b0, 1'b0), 1'b0, "R1 pushed slot 31 LEN 0"},
      '{31, make_slot(250, 0, 0, 1'b0, 1'b1), 1'b0, "R1 popped slot 31 LEN 0"}});

    // Unused slots are exempt from every rule
    candidate = base;
    candidate.slot[31] = make_slot(255, 0, 0, 1'b1, 1'b1);
    candidate.slot[30] = make_slot(201, 99, 7, 1'b1, 1'b1);
    candidate.slot[29] = make_slot(223, 65, 7, 1'b1, 1'b1);
    commit_case(candidate, prog++ % 16, 1'b1, "unused slots with bad fields above UDP");

    // R2 IPv4 shape, first and second IPv4 slot
    for (int n = 0; n < 2; n++) begin
      int slot;
      string name;
      slot = (n == 0) ? 1 : 5;
      name = (n == 0) ? "R2 IP4A" : "R2 IP4B";
      candidate = base;
      commit_slots(candidate, prog, '{
        '{slot, make_slot(96, 60, slot, 1'b0, 1'b0), 1'b1, {name, " LEN 60"}},
        '{slot, make_slot(96, 24, slot, 1'b0, 1'b0), 1'b1, {name, " LEN 24"}},
        '{slot, make_slot(96, 22, slot, 1'b0, 1'b0), 1'b0, {name, " LEN 22"}},
        '{slot, make_slot(96, 64, slot, 1'b0, 1'b0), 1'b0, {name, " LEN 64"}},
        '{slot, make_slot(96, 16, slot, 1'b0, 1'b0), 1'b0, {name, " LEN 16"}},
        '{slot, make_slot(96, 20, slot, 1'b0, 1'b0), 1'b1, {name, " LEN 20"}},
        '{slot, make_slot(97, 20, slot, 1'b0, 1'b0), 1'b0, {name, " odd BASE"}},
        '{slot, make_slot(96, 20, slot, 1'b1, 1'b1), 1'b0, {name, " slot unused"}},
        '{slot, make_slot(96, 20, slot, 1'b1, 1'b0), 1'b1, {name, " slot pushed"}}});

      // Named by one bit only, and not named at all
      candidate = base;
      candidate.slot[slot] = make_slot(96, 22, slot, 1'b0, 1'b0);
      candidate.policy[8*n + 5] = 1'b0;
      commit_case(candidate, prog++ % 16, 1'b0, {name, " named by LEN only, LEN 22"});
      candidate.policy[8*n + 5] = 1'b1;
      candidate.policy[8*n + 6] = 1'b0;
      commit_case(candidate, prog++ % 16, 1'b0, {name, " named by CSUM only, LEN 22"});
      candidate.policy[8*n + 5] = 1'b0;
      commit_case(candidate, prog++ % 16, 1'b1, {name, " not named, LEN 22"});
    end

    // IP4A not named: its slot field is free, even on the UDP slot
    candidate = base;
    candidate.policy[6:5] = 2'b00;
    candidate.policy[12:8] = 5'd5;
    candidate.policy[4:0] = 5'd2;
    candidate.policy[28:24] = 5'd5;
    commit_case(candidate, prog++ % 16, 1'b1, "R2 IP4A not named, slot field on UDP");

    // R3 UDP slot and the slots above it
    candidate = base;
    commit_slots(candidate, prog, '{
      '{2, make_slot(116, 8, 2, 1'b0, 1'b0), 1'b1, "R3 UDP LEN 8"},
      '{2, make_slot(116, 6, 2, 1'b0, 1'b0), 1'b0, "R3 UDP LEN 6"},
      '{2, make_slot(116, 7, 2, 1'b0, 1'b0), 1'b0, "R3 UDP LEN 7"},
      '{2, make_slot(116, 9, 2, 1'b0, 1'b0), 1'b0, "R3 UDP LEN 9 odd"},
      '{2, make_slot(116, 64, 2, 1'b0, 1'b0), 1'b1, "R3 UDP LEN 64"},
      '{2, make_slot(117, 8, 2, 1'b0, 1'b0), 1'b0, "R3 UDP odd BASE"},
      '{2, make_slot(116, 8, 2, 1'b1, 1'b1), 1'b0, "R3 UDP slot unused"}});
    candidate = base;
    commit_slots(candidate, prog, '{
      '{3, make_slot(125, 8, 3, 1'b0, 1'b0), 1'b0, "R3 slot above UDP odd BASE"},
      '{3, make_slot(124, 7, 3, 1'b0, 1'b0), 1'b0, "R3 slot above UDP odd LEN"},
      '{3, make_slot(125, 7, 3, 1'b1, 1'b1), 1'b1, "R3 unused slot above UDP odd"}});
    candidate = base;
    commit_slots(candidate, prog, '{
      '{31, make_slot(1, 8, 9, 1'b1, 1'b0), 1'b0, "R3 pushed slot 31 odd BASE"},
      '{31, make_slot(2, 8, 9, 1'b0, 1'b1), 1'b1, "R3 popped slot 31 even"}});
    candidate = base;
    commit_slots(candidate, prog, '{
      '{0, make_slot(1, 13, 0, 1'b0, 1'b0), 1'b1, "R3 odd slot below UDP"}});
    candidate = base;
    candidate.slot[3] = make_slot(125, 7, 3, 1'b0, 1'b0);
    candidate.policy[22:21] = 2'b00;
    commit_case(candidate, prog++ % 16, 1'b1, "R3 UDP not named, odd slot above");
    candidate.policy[22:21] = 2'b10;
    commit_case(candidate, prog++ % 16, 1'b0, "R3 UDP named by LEN only, odd slot above");

    // UDP as slot 0 and as slot 31
    candidate = base;
    candidate.policy[20:16] = 5'd0;
    commit_slots(candidate, prog, '{
      '{0, make_slot(0, 8, 0, 1'b0, 1'b0), 1'b1, "R3 UDP slot 0"},
      '{0, make_slot(0, 14, 0, 1'b0, 1'b0), 1'b1, "R3 UDP slot 0 LEN 14"},
      '{0, make_slot(0, 13, 0, 1'b0, 1'b0), 1'b0, "R3 UDP slot 0 LEN 13"}});
    candidate = base;
    candidate.slot[31] = make_slot(200, 8, 9, 1'b0, 1'b0);
    candidate.slot[2] = make_slot(117, 7, 2, 1'b0, 1'b0);
    candidate.slot[3] = make_slot(125, 7, 2, 1'b0, 1'b0);
    candidate.policy[20:16] = 5'd31;
    commit_case(candidate, prog++ % 16, 1'b1, "R3 UDP slot 31, odd slots below");

    // R4 pseudo-header slot, IPv4 and IPv6, away from the IPv4 slots
    candidate = base;
    candidate.policy[6:5] = 2'b00;
    candidate.policy[14:13] = 2'b00;
    commit_slots(candidate, prog, '{
      '{1, make_slot(96, 20, 1, 1'b0, 1'b0), 1'b1, "R4 IPv4 PH LEN 20"},
      '{1, make_slot(96, 19, 1, 1'b0, 1'b0), 1'b0, "R4 IPv4 PH LEN 19"},
      '{1, make_slot(97, 20, 1, 1'b0, 1'b0), 1'b0, "R4 IPv4 PH odd BASE"},
      '{1, make_slot(96, 20, 1, 1'b1, 1'b1), 1'b0, "R4 PH slot unused"}});
    candidate.policy[29] = 1'b1;
    commit_slots(candidate, prog, '{
      '{1, make_slot(96, 40, 1, 1'b0, 1'b0), 1'b1, "R4 IPv6 PH LEN 40"},
      '{1, make_slot(96, 39, 1, 1'b0, 1'b0), 1'b0, "R4 IPv6 PH LEN 39"},
      '{1, make_slot(96, 20, 1, 1'b0, 1'b0), 1'b0, "R4 IPv6 PH LEN 20"},
      '{1, make_slot(98, 40, 1, 1'b0, 1'b0), 1'b1, "R4 IPv6 PH BASE 98"},
      '{1, make_slot(99, 40, 1, 1'b0, 1'b0), 1'b0, "R4 IPv6 PH odd BASE"}});
    candidate.policy[21] = 1'b0;
    commit_case(candidate, prog++ % 16, 1'b1, "R4 UDP_CSUM clear, bad PH ignored");
    candidate.policy[22:21] = 2'b01;
    commit_slots(candidate, prog, '{
      '{1, make_slot(96, 39, 1, 1'b0, 1'b0), 1'b0, "R4 UDP_CSUM only, IPv6 PH LEN 39"}});
    candidate = base;
    candidate.policy[28:24] = 5'd2;
    commit_case(candidate, prog++ % 16, 1'b0, "R4 PH on the UDP slot, LEN 8");

    // R5 named slots distinct
    candidate = base;
    candidate.policy[12:8] = 5'd1;
    commit_case(candidate, prog++ % 16, 1'b0, "R5 IP4A equals IP4B");
    candidate.policy[14:13] = 2'b00;
    commit_case(candidate, prog++ % 16, 1'b1, "R5 IP4B not named, same slot field");
    candidate = base;
    candidate.slot[2] = make_slot(116, 20, 2, 1'b0, 1'b0);
    candidate.policy[4:0] = 5'd2;
    candidate.policy[28:24] = 5'd5;
    commit_case(candidate, prog++ % 16, 1'b0, "R5 IP4A equals UDP");
    candidate.policy[22:21] = 2'b00;
    commit_case(candidate, prog++ % 16, 1'b1, "R5 UDP not named, IP4A on its slot field");
    candidate = base;
    candidate.slot[2] = make_slot(116, 20, 2, 1'b0, 1'b0);
    candidate.policy[12:8] = 5'd2;
    commit_case(candidate, prog++ % 16, 1'b0, "R5 IP4B equals UDP");
    candidate.policy[14:13] = 2'b01;
    commit_case(candidate, prog++ % 16, 1'b0, "R5 IP4B named by CSUM equals UDP");
    candidate = base;
    candidate.policy[28:24] = 5'd5;
    commit_case(candidate, prog++ % 16, 1'b1, "R5 PH may equal IP4B");

    read_reg(ADDR_PROG_VALID, "commit_rules");
    check_outputs("commit_rules");
    $display("test commit_rules: %0d cases", prog);
    end_test("commit_rules");
  endtask

  task automatic test_commit_timing();
    image_prog_t candidate;
    response_t   expected;
    logic [31:0] rdata;
    logic        error;
    int          cycles;
    int          writes;
    prog_t       previous;
    begin_test("commit_timing");

    for (int bank = 0; bank < 2; bank++) begin
      candidate = round_trip_program(bank + 3);
      stage(candidate, "commit_timing");
      writes = write_cycles;
      expected = model.access(1'b1, ADDR_COMMIT, 32'h0000_0009, 4'h1);
      apb_transfer(1'b1, ADDR_COMMIT, 32'h0000_0009, 4'h1, rdata, error, cycles);
      check(cycles == 2 && error === 1'b0 && trace_pready[1] === 1'b0
            && trace_pready[2] === 1'b1,
            $sformatf("commit_timing: %0d cycles, pready %b %b, error %b", cycles,
                      trace_pready[1], trace_pready[2], error));
      check(trace_wr_en[1] === 1'b0 && trace_wr_en[2] === 1'b1 && write_cycles == writes + 1,
            $sformatf("commit_timing: write enable %b %b, %0d write cycles", trace_wr_en[1],
                      trace_wr_en[2], write_cycles - writes));
      check(trace_wr_addr[2] === expected.table_addr && expected.table_addr == 5'(16 * (1 - bank) + 9),
            $sformatf("commit_timing: write address %0d, expected %0d", trace_wr_addr[2],
                      expected.table_addr));
      check(trace_wr_prog[2] === to_prog_word(candidate),
            "commit_timing: written word differs from the staged program");
      check(table_entry[expected.table_addr] === to_prog_word(candidate),
            "commit_timing: table entry differs from the staged program");
      check(o_rb_en === 1'b0 && o_rb_hold === 1'b0, "commit_timing: readback port used");
      read_reg(ADDR_PROG_VALID, "commit_timing");
      check_outputs("commit_timing");
      write_reg(ADDR_SWAP, 32'h1, "commit_timing swap");
    end

    // A failing commit writes nothing and sets no valid bit
    candidate = round_trip_program(5);
    candidate.slot[2] = make_slot(116, 6, 2, 1'b0, 1'b0);
    stage(candidate, "commit_timing illegal");
    writes = write_cycles;
    previous = table_entry[16 + 10];
    expected = model.access(1'b1, ADDR_COMMIT, 32'h0000_000A, 4'h1);
    apb_transfer(1'b1, ADDR_COMMIT, 32'h0000_000A, 4'h1, rdata, error, cycles);
    check(cycles == 2 && error === 1'b1 && expected.error && trace_pready[1] === 1'b0,
          $sformatf("commit_timing illegal: %0d cycles, error %b", cycles, error));
    check(trace_wr_en[1] === 1'b0 && trace_wr_en[2] === 1'b0 && write_cycles == writes
          && table_entry[16 + 10] === previous, "commit_timing illegal: table written");
    read_reg(ADDR_PROG_VALID, "commit_timing illegal");

    // Back-to-back commits of the same program number overwrite
    stage_commit(round_trip_program(6), 9, "commit_timing overwrite");
    candidate = round_trip_program(7);
    stage_commit(candidate, 9, "commit_timing overwrite");
    check(table_entry[16 + 9] === to_prog_word(candidate), "commit_timing: overwrite lost");
    end_test("commit_timing");
  endtask

  task automatic test_readback();
    image_prog_t scribble;
    response_t   expected;
    logic [31:0] rdata;
    logic        error;
    int          cycles;
    int          reads;
    begin_test("readback");

    // Commit to the shadow bank, scribble over staging, read it back
    stage_commit(round_trip_program(11), 6, "readback commit");
    scribble = round_trip_program(12);
    scribble.policy = 32'h7F7F_7F7F;
    stage(scribble, "readback scribble");

    reads = read_cycles;
    expected = model.access(1'b1, ADDR_READBACK, 32'h0000_0006, 4'h1);
    apb_transfer(1'b1, ADDR_READBACK, 32'h0000_0006, 4'h1, rdata, error, cycles);
    check(cycles == 3 && error === 1'b0 && !expected.error,
          $sformatf("readback: %0d cycles, error %b", cycles, error));
    check(trace_pready[1] === 1'b0 && trace_pready[2] === 1'b0 && trace_pready[3] === 1'b1,
          $sformatf("readback: pready %b %b %b", trace_pready[1], trace_pready[2], trace_pready[3]));
    check(trace_rb_hold[1] === 1'b0 && trace_rb_hold[2] === 1'b1 && trace_rb_hold[3] === 1'b0,
          $sformatf("readback: hold %b %b %b", trace_rb_hold[1], trace_rb_hold[2], trace_rb_hold[3]));
    check(trace_rb_en[1] === 1'b0 && trace_rb_en[2] === 1'b1 && trace_rb_en[3] === 1'b0
          && read_cycles == reads + 1,
          $sformatf("readback: read enable %b %b %b", trace_rb_en[1], trace_rb_en[2], trace_rb_en[3]));
    check(trace_rb_addr[2] === 5'd22 && expected.table_addr == 5'd22,
          $sformatf("readback: read address %0d, expected 22", trace_rb_addr[2]));
    check(trace_wr_en[1] === 1'b0 && trace_wr_en[2] === 1'b0 && trace_wr_en[3] === 1'b0,
          "readback: table written");
    for (int s = 0; s < NUM_SLOTS; s++) begin
      read_reg(ADDR_STAGE_SLOT + 12'(4 * s), "readback slot");
    end
    read_reg(ADDR_STAGE_POLICY, "readback policy");

    // Uncommitted entry: error, staging unchanged
    stage(scribble, "readback scribble");
    apb_check(1'b1, ADDR_READBACK, 32'h0000_0007, 4'h1, "readback uncommitted");
    check(trace_pready[3] === 1'b1 && trace_rb_hold[2] === 1'b1, "readback uncommitted: timing");
    read_all("readback uncommitted");

    // After SWAP the entry sits in the active bank and the shadow one is empty
    write_reg(ADDR_SWAP, 32'h1, "readback swap");
    apb_check(1'b1, ADDR_READBACK, 32'h0000_0006, 4'h1, "readback after swap");
    check(trace_rb_addr[2] === 5'd6, $sformatf("readback after swap: address %0d, expected 6",
                                               trace_rb_addr[2]));
    read_all("readback after swap");
    write_reg(ADDR_SWAP, 32'h1, "readback swap back");
    apb_check(1'b1, ADDR_READBACK, 32'h0000_0006, 4'h1, "readback after swap back");
    read_all("readback after swap back");

    // Readback then commit gives the same word
    apb_check(1'b1, ADDR_COMMIT, 32'h0000_0008, 4'h1, "commit of read-back program");
    check(table_entry[24] === table_entry[22], "readback: recommitted word differs");
    end_test("readback");
  endtask

  task automatic test_swap();
    begin_test("swap");
    stage_commit(round_trip_program(21), 2, "swap commit to bank 1");
    check(trace_wr_addr[2] === 5'd18, $sformatf("swap: commit address %0d, expected 18",
                                                trace_wr_addr[2]));
    write_reg(ADDR_SWAP, 32'h1, "swap to bank 1");
    check_outputs("swap to bank 1");
    read_reg(ADDR_STATUS, "swap");
    apb_check(1'b1, ADDR_COMMIT, 32'h0000_0002, 4'h1, "swap commit to bank 0");
    check(trace_wr_addr[2] === 5'd2, $sformatf("swap: commit address %0d, expected 2",
                                               trace_wr_addr[2]));
    read_reg(ADDR_PROG_VALID, "swap");
    apb_check(1'b1, ADDR_COMMIT, 32'h0000_000F, 4'h1, "swap commit 15 to bank 0");
    check(trace_wr_addr[2] === 5'd15, $sformatf("swap: commit address %0d, expected 15",
                                                trace_wr_addr[2]));
    write_reg(ADDR_SWAP, 32'h0, "swap with bit 0 clear");
    write_reg(ADDR_SWAP, 32'hFFFF_FFFE, "swap with bit 0 clear");
    check_outputs("swap bit 0 clear");
    write_reg(ADDR_SWAP, 32'h1, "swap to bank 0");
    check_outputs("swap to bank 0");
    apb_check(1'b1, ADDR_COMMIT, 32'h0000_000F, 4'h1, "swap commit 15 to bank 1");
    check(trace_wr_addr[2] === 5'd31, $sformatf("swap: commit address %0d, expected 31",
                                                trace_wr_addr[2]));
    read_reg(ADDR_PROG_VALID, "swap");
    read_reg(ADDR_STATUS, "swap");

    // Back-to-back swaps
    for (int i = 0; i < 5; i++) begin
      write_reg(ADDR_SWAP, 32'h1, "swap repeated");
    end
    read_reg(ADDR_STATUS, "swap repeated");
    check_outputs("swap repeated");
    end_test("swap");
  endtask

  task automatic test_counters();
    frame_event_t frame;
    begin_test("counters");

    // Each event alone
    pulse_events(1'b1, '0);
    pulse_events(1'b0, '{err: 8'h00, err_pkt: 1'b0, trunc: 1'b0, drop: 1'b0, pkt_out: 1'b1});
    pulse_events(1'b0, '{err: 8'h10, err_pkt: 1'b1, trunc: 1'b0, drop: 1'b0, pkt_out: 1'b0});
    pulse_events(1'b0, '{err: 8'h00, err_pkt: 1'b0, trunc: 1'b1, drop: 1'b0, pkt_out: 1'b0});
    pulse_events(1'b0, '{err: 8'h00, err_pkt: 1'b0, trunc: 1'b0, drop: 1'b1, pkt_out: 1'b0});
    pulse_events(1'b0, '{err: 8'h00, err_pkt: 1'b0, trunc: 1'b0, drop: 1'b1, pkt_out: 1'b0});
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      read_reg(ADDR_PKT_IN + 12'(4 * c), "counter single event");
    end
    check(model.counter[COUNTER_DROPS] == 2 && model.counter[COUNTER_PKT_IN] == 1,
          "counters: model single events");
    read_reg(ADDR_ERR_STATUS, "counter single event");

    // Random events, including runs of back-to-back cycles
    for (int i = 0; i < 2000; i++) begin
      frame = random_frame_event();
      pulse_events(1'($urandom), frame);
    end
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      read_reg(ADDR_PKT_IN + 12'(4 * c), "counter random events");
    end
    read_reg(ADDR_ERR_STATUS, "counter random events");

    // Events during reads of the counters
    for (int i = 0; i < 200; i++) begin
      apb_check(1'b0, ADDR_PKT_IN + 12'(4 * ($urandom % NUM_COUNTERS)), '0, 4'h0,
                "counter read with event", 1'($urandom), random_frame_event());
    end
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      read_reg(ADDR_PKT_IN + 12'(4 * c), "counter after reads");
    end

    // Clear each counter alone
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      write_reg(ADDR_CNT_CLEAR, 32'(1 << c), "counter clear");
      for (int d = 0; d < NUM_COUNTERS; d++) begin
        read_reg(ADDR_PKT_IN + 12'(4 * d), "counter clear");
      end
    end
    end_test("counters");
  endtask

  task automatic test_same_cycle();
    frame_event_t all;
    begin_test("same_cycle");
    all = '{err: 8'hFF, err_pkt: 1'b1, trunc: 1'b1, drop: 1'b1, pkt_out: 1'b1};

    // Clear and event of one counter ends at 1, other counters count on
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      repeat (3) pulse_events(1'b1, all);
      apb_check(1'b1, ADDR_CNT_CLEAR, 32'(1 << c), 4'h1, "clear with events", 1'b1, all);
      for (int d = 0; d < NUM_COUNTERS; d++) begin
        read_reg(ADDR_PKT_IN + 12'(4 * d), "clear with events");
      end
      check(model.counter[c] == 1, $sformatf("same_cycle: model counter %0d is %0d", c,
                                             model.counter[c]));
    end

    // Clear all with all events, then clear all with no event
    apb_check(1'b1, ADDR_CNT_CLEAR, 32'h1F, 4'hF, "clear all with events", 1'b1, all);
    for (int d = 0; d < NUM_COUNTERS; d++) begin
      read_reg(ADDR_PKT_IN + 12'(4 * d), "clear all with events");
    end
    apb_check(1'b1, ADDR_CNT_CLEAR, 32'h1F, 4'hF, "clear all");
    for (int d = 0; d < NUM_COUNTERS; d++) begin
      read_reg(ADDR_PKT_IN + 12'(4 * d), "clear all");
    end

    // Clear of one counter while another counts
    apb_check(1'b1, ADDR_CNT_CLEAR, 32'h01, 4'h1, "clear PKT_IN, event on DROPS", 1'b0,
              '{err: 8'h00, err_pkt: 1'b0, trunc: 1'b0, drop: 1'b1, pkt_out: 1'b0});
    for (int d = 0; d < NUM_COUNTERS; d++) begin
      read_reg(ADDR_PKT_IN + 12'(4 * d), "clear PKT_IN, event on DROPS");
    end

    // Error status set and W1C in the same cycle ends set
    for (int bit_index = 0; bit_index < ERR_BITS; bit_index++) begin
      write_reg(ADDR_ERR_STATUS, 32'hFF, "W1C setup");
      pulse_events(1'b0, '{err: 8'(1 << bit_index), err_pkt: 1'b1, trunc: 1'b0, drop: 1'b0,
                           pkt_out: 1'b0});
      apb_check(1'b1, ADDR_ERR_STATUS, 32'hFF, 4'h1, "set and W1C of the same bit", 1'b0,
                '{err: 8'(1 << bit_index), err_pkt: 1'b1, trunc: 1'b0, drop: 1'b0, pkt_out: 1'b0});
      read_reg(ADDR_ERR_STATUS, "set and W1C of the same bit");
      check(model.err_status == 8'(1 << bit_index), "same_cycle: model error status");
    end
    write_reg(ADDR_ERR_STATUS, 32'hFF, "W1C setup");
    pulse_events(1'b0, '{err: 8'h0F, err_pkt: 1'b1, trunc: 1'b0, drop: 1'b0, pkt_out: 1'b0});
    apb_check(1'b1, ADDR_ERR_STATUS, 32'h03, 4'h1, "W1C low bits while high bits set", 1'b0,
              '{err: 8'hC0, err_pkt: 1'b1, trunc: 1'b0, drop: 1'b0, pkt_out: 1'b0});
    read_reg(ADDR_ERR_STATUS, "W1C low bits while high bits set");
    apb_check(1'b1, ADDR_ERR_STATUS, 32'hFF, 4'hE, "W1C without strobe 0");
    read_reg(ADDR_ERR_STATUS, "W1C without strobe 0");

    // CTRL write and events in one cycle
    apb_check(1'b1, ADDR_CTRL, 32'h1, 4'h1, "CTRL with events", 1'b1, all);
    read_reg(ADDR_PKT_IN, "CTRL with events");
    check_outputs("CTRL with events");
    end_test("same_cycle");
  endtask

  // Drive a command transfer by hand and reset it in access cycle stop_cycle
  task automatic reset_during_command(input logic [11:0] addr, input int prog, input int stop_cycle,
                                      input string label);
    int writes;
    i_psel = 1'b1;
    i_penable = 1'b0;
    i_pwrite = 1'b1;
    i_paddr = addr;
    i_pwdata = 32'(prog);
    i_pstrb = 4'hF;
    @(negedge i_clk);
    i_penable = 1'b1;
    for (int cycle = 1; cycle < stop_cycle; cycle++) begin
      #1ns;
      check(o_pready === 1'b0, $sformatf("%s: pready high in access cycle %0d", label, cycle));
      @(negedge i_clk);
    end
    writes = write_cycles;

    // Reset arrives while the transfer is still selected
    i_rst_n = 1'b0;
    #1ns;
    check(o_wr_en === 1'b0, $sformatf("%s: table write enable high in reset", label));
    @(negedge i_clk);
    i_psel = 1'b0;
    i_penable = 1'b0;
    repeat (2) @(negedge i_clk);
    i_rst_n = 1'b1;
    model.reset();
    check(write_cycles == writes, $sformatf("%s: table written", label));

    // Account for the table read that the readback issued before the reset
    if (addr == ADDR_READBACK && stop_cycle >= 3) begin
      model.readbacks++;
    end
  endtask

  task automatic test_reset_mid_command();
    prog_t previous;
    $display("test reset_mid_command: start");

    for (int stop = 1; stop <= 2; stop++) begin
      apply_reset(2);
      stage(round_trip_program(30 + stop), "reset in COMMIT");
      previous = table_entry[16 + 12];
      reset_during_command(ADDR_COMMIT, 12, stop, $sformatf("reset in COMMIT cycle %0d", stop));
      check(table_entry[16 + 12] === previous,
            $sformatf("reset in COMMIT cycle %0d: entry changed", stop));
      read_all($sformatf("after reset in COMMIT cycle %0d", stop));
      check_outputs("after reset in COMMIT");
    end

    for (int stop = 1; stop <= 3; stop++) begin
      apply_reset(2);
      stage_commit(round_trip_program(40 + stop), 13, "reset in READBACK commit");
      write_reg(ADDR_STAGE_POLICY, 32'h1234_5678, "reset in READBACK scribble");
      reset_during_command(ADDR_READBACK, 13, stop, $sformatf("reset in READBACK cycle %0d", stop));
      read_all($sformatf("after reset in READBACK cycle %0d", stop));
      check_outputs("after reset in READBACK");

      // The entry survives reset but its valid bit is clear
      apb_check(1'b1, ADDR_READBACK, 32'h0000_000D, 4'h1, "readback after reset");
      read_reg(ADDR_STAGE_POLICY, "readback after reset");
    end
    end_test("reset_mid_command");
  endtask

  task automatic test_random();
    image_prog_t candidate;
    logic [11:0] addr;
    int          choice;
    int          slot;
    bit          back_to_back;
    begin_test("random");
    candidate = round_trip_program(50);

    for (int i = 0; i < 4000; i++) begin
      choice = $urandom % 100;
      if (choice < 30) begin
        // Mutate one candidate slot or the policy near the legal program
        slot = $urandom % NUM_SLOTS;
        if ($urandom % 4 == 0) begin
          candidate = round_trip_program(i);
          stage(candidate, "random restage");
        end else if ($urandom % 5 == 0) begin
          candidate.policy = $urandom & POLICY_BITS_USED;
          apb_check(1'b1, ADDR_STAGE_POLICY, candidate.policy, 4'hF, "random policy");
        end else begin
          candidate.slot[slot] = make_slot($urandom % 256, ($urandom % 8 == 0) ? $urandom % 128
                                         : 1 + $urandom % 64, $urandom % 32, 1'($urandom),
                                         1'($urandom));
          apb_check(1'b1, ADDR_STAGE_SLOT + 12'(4 * slot), candidate.slot[slot], 4'hF, "random slot");
        end
      end else if (choice < 50) begin
        apb_check(1'b1, ADDR_COMMIT, 32'($urandom), 4'($urandom) | 4'h1, "random commit");
        if (model.last_rule == "") begin
          check(table_entry[trace_wr_addr[2]] === to_prog_word(model.staging),
                "random: committed word differs");
        end
      end else if (choice < 58) begin
        // Read back only entries whose lengths survive the array format
        addr = 12'(model.shadow_addr($urandom % 16));
        if (!model.prog_valid[addr] || round_trips(model.entry[addr])) begin
          apb_check(1'b1, ADDR_READBACK, 32'(addr % 16), 4'h1, "random readback");
          candidate = model.staging;
        end
      end else if (choice < 62) begin
        write_reg(ADDR_SWAP, 32'($urandom % 2), "random swap");
      end else if (choice < 85) begin
        addr = 12'($urandom % 'h190);
        if (addr[11:2] == ADDR_READBACK[11:2]) begin
          addr = ADDR_ID;
        end
        apb_check(1'($urandom), addr, $urandom, 4'($urandom), "random access", 1'($urandom),
                  random_frame_event());
        if (addr[11:2] >= 10'h40 && addr[11:2] < 10'h61) begin
          candidate = model.staging;
        end
      end else begin
        pulse_events(1'($urandom), random_frame_event());
      end
      back_to_back = 1'($urandom);
      if (!back_to_back) @(negedge i_clk);
      if (i % 1000 == 999) begin
        $display("test random: %0d operations, %0d commits, %0d readbacks", i + 1, model.commits,
                 model.readbacks);
      end
    end
    read_all("random final");
    check_outputs("random final");
    end_test("random");
  endtask

  // Transfers with no idle cycle between them, so that every setup phase falls
  // in the cycle after the last access cycle of the transfer before
  task automatic test_back_to_back();
    image_prog_t candidate;
    image_prog_t scribble;
    frame_event_t all;
    logic [11:0] addr;
    logic [31:0] value;
    int          idle_before;
    int          slot;
    begin_test("back_to_back");
    all = '{err: 8'hFF, err_pkt: 1'b1, trunc: 1'b1, drop: 1'b1, pkt_out: 1'b1};
    candidate = round_trip_program(60);
    scribble = round_trip_program(61);
    scribble.policy = 32'h0F0F_0F0F;
    idle_before = idle_cycles;

    // Read after write of the same register
    write_read(ADDR_CTRL, 32'h1, 4'hF, "back_to_back CTRL");
    write_read(ADDR_CTRL, 32'h0, 4'hF, "back_to_back CTRL");
    write_read(ADDR_MAX_LEN, 32'h0000_1234, 4'hF, "back_to_back MAX_LEN");
    write_read(ADDR_MAX_LEN, 32'h0000_003F, 4'hF, "back_to_back MAX_LEN below the floor");
    write_read(ADDR_MAX_LEN, 32'h0000_0040, 4'h1, "back_to_back MAX_LEN low byte");
    write_read(ADDR_STAGE_POLICY, 32'h1234_5678, 4'hF, "back_to_back STAGE_POLICY");

    // Staged slot writes, each read back at once
    for (int s = 0; s < NUM_SLOTS; s++) begin
      write_read(ADDR_STAGE_SLOT + 12'(4 * s), scribble.slot[s] ^ 32'(s), 4'hF,
                 "back_to_back slot");
    end
    for (int strobe = 0; strobe < 16; strobe++) begin
      write_read(ADDR_STAGE_SLOT + 12'(4 * strobe), $urandom, 4'(strobe),
                 "back_to_back slot strobe");
    end

    // Events with the write before the read, and in the read's own setup cycle
    apb_check(1'b1, ADDR_ERR_STATUS, 32'h0000_000F, 4'h1, "back_to_back W1C with events", 1'b1,
              all);
    read_reg(ADDR_ERR_STATUS, "back_to_back ERR_STATUS");
    apb_check(1'b1, ADDR_CNT_CLEAR, 32'h0000_001F, 4'h1, "back_to_back clear with events", 1'b1,
              all);
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      apb_check(1'b0, ADDR_PKT_IN + 12'(4 * c), '0, 4'h0, "back_to_back counter, setup event",
                1'b1, all, 1'b1);
    end
    apb_check(1'b0, ADDR_ERR_STATUS, '0, 4'h0, "back_to_back ERR_STATUS, setup event", 1'b0,
              '{err: 8'h20, err_pkt: 1'b1, trunc: 1'b0, drop: 1'b0, pkt_out: 1'b0}, 1'b1);
    read_reg(ADDR_ERR_STATUS, "back_to_back ERR_STATUS after the setup event");
    apb_check(1'b1, ADDR_CNT_CLEAR, 32'h0000_0001, 4'h1, "back_to_back clear, setup event", 1'b1,
              all, 1'b1);
    read_reg(ADDR_PKT_IN, "back_to_back PKT_IN after the clear");

    // Bank swap and the status read right after it
    write_reg(ADDR_SWAP, 32'h1, "back_to_back SWAP");
    read_reg(ADDR_STATUS, "back_to_back STATUS");
    write_reg(ADDR_SWAP, 32'h1, "back_to_back SWAP");
    read_reg(ADDR_STATUS, "back_to_back STATUS");
    check_outputs("back_to_back swap");

    // Commit, valid bits read at once, readback and every slot read at once
    stage_commit(candidate, 3, "back_to_back COMMIT");
    read_reg(ADDR_PROG_VALID, "back_to_back PROG_VALID");
    stage(scribble, "back_to_back scribble");
    apb_check(1'b1, ADDR_READBACK, 32'h0000_0003, 4'h1, "back_to_back READBACK");
    read_reg(ADDR_STAGE_SLOT, "back_to_back slot 0 after READBACK");
    read_all("back_to_back after READBACK");

    // Errors do not stay on the next transfer
    scribble.slot[2] = make_slot(116, 6, 2, 1'b0, 1'b0);
    stage_commit(scribble, 4, "back_to_back illegal COMMIT");
    read_reg(ADDR_ID, "back_to_back ID after an error");
    apb_check(1'b1, ADDR_READBACK, 32'h0000_0005, 4'h1, "back_to_back READBACK of an empty entry");
    write_reg(ADDR_CTRL, 32'h1, "back_to_back CTRL after an error");
    apb_check(1'b0, 12'h0FC, '0, 4'h0, "back_to_back unmapped read");
    read_reg(ADDR_CTRL, "back_to_back CTRL after an error");
    apb_check(1'b1, ADDR_ID, 32'h0, 4'hF, "back_to_back write to ID");
    read_reg(ADDR_PROG_VALID, "back_to_back PROG_VALID after an error");
    check(idle_cycles == idle_before,
          $sformatf("back_to_back: %0d idle bus cycles in the directed run",
                    idle_cycles - idle_before));

    // Random write and read pairs on one address
    for (int i = 0; i < 600; i++) begin
      slot = $urandom % NUM_SLOTS;
      case ($urandom % 6)
        0: addr = ADDR_CTRL;
        1: addr = ADDR_MAX_LEN;
        2: addr = ADDR_ERR_STATUS;
        3: addr = ADDR_STAGE_POLICY;
        4: addr = ADDR_SWAP;
        default: addr = ADDR_STAGE_SLOT + 12'(4 * slot);
      endcase
      value = ($urandom % 4 == 0) ? ($urandom & 32'h0000_007F) : $urandom;
      apb_check(1'b1, addr, value, 4'($urandom), "back_to_back random write", 1'($urandom),
                random_frame_event(), 1'($urandom));
      apb_check(1'b0, (addr == ADDR_SWAP) ? ADDR_STATUS : addr, '0, 4'h0,
                "back_to_back random read", 1'($urandom), random_frame_event(), 1'($urandom));
    end
    check(idle_cycles == idle_before,
          $sformatf("back_to_back: %0d idle bus cycles", idle_cycles - idle_before));
    check_outputs("back_to_back final");
    end_test("back_to_back");
  endtask

  // Watchdog
  initial begin
    #50ms;
    $display("  FAIL watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_apb: seed %0d", seed);
    model = new();
    passed = 0;
    failed = 0;
    write_cycles = 0;
    read_cycles = 0;
    idle_cycles = 0;
    i_rst_n = 1'b0;
    i_psel = 1'b0;
    i_penable = 1'b0;
    i_pwrite = 1'b0;
    i_paddr = '0;
    i_pwdata = '0;
    i_pstrb = '0;
    i_pprot = '0;
    i_pkt_in = 1'b0;
    i_frame_event = '0;
    i_idle = 1'b1;
    @(negedge i_clk);
    for (int entry = 0; entry < TABLE_DEPTH; entry++) begin
      table_entry[entry] = random_prog();
    end

    test_reset_values();
    test_first_cycle();
    test_access_types();
    test_unmapped();
    test_strobes();
    test_commit_rules();
    test_commit_timing();
    test_readback();
    test_swap();
    test_counters();
    test_same_cycle();
    test_reset_mid_command();
    test_random();
    test_back_to_back();


    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_apb failed");
    end
    $finish;
  end

endmodule
