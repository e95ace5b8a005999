// Parser register file unit testbench

module tb_apb;

  import gdp_pkg::*;
  import gdp_prs_pkg::*;

  localparam int MAX_WAIT = 40;

  // Register offsets
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_START = 12'h00C;
  localparam logic [11:0] A_START_OFFSETS = 12'h010;
  localparam logic [11:0] A_PROGS = 12'h014;
  localparam logic [11:0] A_ERR_STATUS = 12'h018;
  localparam logic [11:0] A_PKT_IN = 12'h020;
  localparam logic [11:0] A_PHV_OUT = 12'h024;
  localparam logic [11:0] A_ERRORS = 12'h028;
  localparam logic [11:0] A_CNT_CLEAR = 12'h02C;
  localparam logic [11:0] A_COMMIT = 12'h040;
  localparam logic [11:0] A_READBACK = 12'h044;
  localparam logic [11:0] A_VALUE0 = 12'h080;
  localparam logic [11:0] A_VALUE1 = 12'h084;
  localparam logic [11:0] A_MASK0 = 12'h088;
  localparam logic [11:0] A_MASK1 = 12'h08C;
  localparam logic [11:0] A_VALID = 12'h090;
  localparam logic [11:0] A_ACTION0 = 12'h0A0;
  localparam logic [11:0] A_ACTION1 = 12'h0A4;
  localparam logic [11:0] A_ACTION2 = 12'h0A8;
  localparam logic [11:0] A_ACTION3 = 12'h0AC;

  localparam logic [11:0] RW_ADDRS[13] = '{
      A_CTRL,
      A_START,
      A_START_OFFSETS,
      A_PROGS,
      A_VALUE0,
      A_VALUE1,
      A_MASK0,
      A_MASK1,
      A_VALID,
      A_ACTION0,
      A_ACTION1,
      A_ACTION2,
      A_ACTION3
  };

  localparam logic [11:0] RO_ADDRS[5] = '{A_ID, A_STATUS, A_PKT_IN, A_PHV_OUT, A_ERRORS};
  localparam logic [11:0] WO_ADDRS[3] = '{A_CNT_CLEAR, A_COMMIT, A_READBACK};
  localparam logic [11:0] HOLE_ADDRS[9] = '{
      12'h01C,
      12'h030,
      12'h03C,
      12'h048,
      12'h07C,
      12'h094,
      12'h09C,
      12'h0B0,
      12'hFFC
  };

  // DUT ports
  logic                               i_clk;
  logic                               i_rst_n;
  logic                               i_psel;
  logic                               i_penable;
  logic                               i_pwrite;
  logic       [ APB_ADDR_W-1:0]       i_paddr;
  logic       [ APB_DATA_W-1:0]       i_pwdata;
  logic       [            3:0]       i_pstrb;
  logic       [            2:0]       i_pprot;
  logic       [ APB_DATA_W-1:0]       o_prdata;
  logic                               o_pready;
  logic                               o_pslverr;
  logic                               o_enable;
  start_t                             o_start;
  logic       [ PROG_IDX_W-1:0]       o_default_prog;
  logic       [ PROG_IDX_W-1:0]       o_error_prog;
  logic                               o_commit;
  logic       [ENTRY_IDX_W-1:0]       o_commit_idx;
  entry_t                             o_commit_entry;
  logic       [ENTRY_IDX_W-1:0]       o_read_idx;
  entry_t                             i_read_entry;
  logic                               i_ingress_idle;
  logic       [ NUM_STAGES-1:0]       i_stage_busy;
  logic                               i_extract_busy;
  logic                               i_csum_busy;
  logic                               i_out_busy;
  logic                               i_ingress_old_gen;
  logic       [ NUM_STAGES-1:0]       i_old_gen;
  logic                               i_pkt_in;
  prs_event_t                         i_phv_event;

  // TCAM stand-in, which writes the action one cycle after the key
  entry_t                             tcam                [NUM_ENTRIES];
  logic                               tcam_pending;
  logic       [ENTRY_IDX_W-1:0]       tcam_pending_idx;
  action_t                            tcam_pending_action;

  // Specification model
  logic       [           31:0]       image               [logic         [11:0]];
  logic       [           31:0]       active_off;
  logic       [           31:0]       err_status;
  logic       [            2:0][31:0] counter;

  // Bus request of the current cycle
  logic                               bus_psel;
  logic                               bus_penable;
  logic                               bus_pwrite;
  logic       [           11:0]       bus_paddr;
  logic       [           31:0]       bus_pwdata;
  logic       [            3:0]       bus_pstrb;

  // Events of the current cycle
  bit                                 events_on;
  bit                                 force_event;

  // Per-transfer bookkeeping
  logic       [           31:0]       expect_data;
  logic                               expect_error;
  bit                                 commit_seen;
  int                                 commit_cycle;
  int                                 access_cycle;
  int                                 last_commit_done;
  int                                 cycle;
  int                                 passed;
  int                                 failed;

  gdp_prs_apb_regs u_dut (.*);

  // Clock at 320 MHz
  initial begin
    i_clk = 1'b0;
    forever #1.5625ns i_clk = ~i_clk;
  end

  assign i_read_entry = tcam[o_read_idx];

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("  FAIL %s", what);
    end
  endtask

  // Implemented bits of each RW register
  function automatic logic [31:0] rw_bits(input logic [11:0] addr);
    case (addr)
      A_CTRL: return 32'h0000_0001;
      A_START: return 32'h0000_01FF;
      A_START_OFFSETS: return 32'h3F3F_3F3F;
      A_PROGS: return 32'h0000_0F0F;
      A_VALUE0, A_MASK0: return 32'hFFFF_FFFF;
      A_VALUE1, A_MASK1: return 32'h0000_01FF;
      A_VALID: return 32'h0000_0001;
      A_ACTION0: return 32'h3F3F_3FFF;
      A_ACTION1: return 32'h010F_FF3F;
      A_ACTION2: return 32'h01F1_FF9F;
      A_ACTION3: return 32'hFF3F_0303;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] lanes(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // Status bits from the unit inputs
  function automatic logic [31:0] status_word();
    logic idle;
    logic drain;
    idle  = i_ingress_idle && !(|i_stage_busy) && !i_extract_busy && !i_csum_busy && !i_out_busy;
    drain = i_ingress_old_gen || (|i_old_gen);
    return {30'd0, drain, idle};
  endfunction

  // Read of the model, with the error flag of the access
  function automatic logic [32:0] model_read(input logic [11:0] addr, input bit write);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (rw_bits(word) != 0) return {1'b0, image[word]};
    case (word)
      A_ID: return {write, 32'h4750_0001};
      A_STATUS: return {write, status_word()};
      A_ERR_STATUS: return {1'b0, err_status};
      A_PKT_IN: return {write, counter[0]};
      A_PHV_OUT: return {write, counter[1]};
      A_ERRORS: return {write, counter[2]};
      A_CNT_CLEAR, A_COMMIT, A_READBACK: return {1'b0, 32'h0};
      default: return {1'b1, 32'h0};
    endcase
  endfunction

  // Entry from the staging images, as the register map lays it out
  function automatic entry_t staged_entry();
    entry_t entry;
    entry.value = {image[A_VALUE1][8:0], image[A_VALUE0]};
    entry.mask = {image[A_MASK1][8:0], image[A_MASK0]};
    entry.valid = image[A_VALID][0];
    entry.action.next_state = image[A_ACTION0][7:0];
    entry.action.next_off[0] = image[A_ACTION0][13:8];
    entry.action.next_off[1] = image[A_ACTION0][21:16];
    entry.action.next_off[2] = image[A_ACTION0][29:24];
    entry.action.next_off[3] = image[A_ACTION1][5:0];
    entry.action.len_const = image[A_ACTION1][15:8];
    entry.action.len_sel = image[A_ACTION1][17:16];
    entry.action.len_mode = len_mode_e'(image[A_ACTION1][19:18]);
    entry.action.done = image[A_ACTION1][24];
    entry.action.inst = image[A_ACTION2][4:0];
    entry.action.inst_en = image[A_ACTION2][7];
    entry.action.ext_base = image[A_ACTION2][15:8];
    entry.action.ext_en = image[A_ACTION2][16];
    entry.action.prog = image[A_ACTION2][23:20];
    entry.action.prog_en = image[A_ACTION2][24];
    entry.action.ip_mark = image[A_ACTION3][0];
    entry.action.ip_v6 = image[A_ACTION3][1];
    entry.action.l4_mark = image[A_ACTION3][8];
    entry.action.l4_udp_len = image[A_ACTION3][9];
    entry.action.l4_csum_off = image[A_ACTION3][21:16];
    entry.action.l4_proto = image[A_ACTION3][31:24];
    return entry;
  endfunction

  // Staging images from an entry
  task automatic load_staging(input entry_t entry);
    action_t action;
    action = entry.action;
    image[A_VALUE0] = entry.value[31:0];
    image[A_VALUE1] = {23'd0, entry.value[40:32]};
    image[A_MASK0] = entry.mask[31:0];
    image[A_MASK1] = {23'd0, entry.mask[40:32]};
    image[A_VALID] = {31'd0, entry.valid};
    image[A_ACTION0] = {
      2'd0,
      action.next_off[2],
      2'd0,
      action.next_off[1],
      2'd0,
      action.next_off[0],
      action.next_state
    };
    image[A_ACTION1] = {
      7'd0,
      action.done,
      4'd0,
      action.len_mode,
      action.len_sel,
      action.len_const,
      2'd0,
      action.next_off[3]
    };
    image[A_ACTION2] = {
      7'd0,
      action.prog_en,
      action.prog,
      3'd0,
      action.ext_en,
      action.ext_base,
      action.inst_en,
      2'd0,
      action.inst
    };
    image[A_ACTION3] = {
      action.l4_proto,
      2'd0,
      action.l4_csum_off,
      6'd0,
      action.l4_udp_len,
      action.l4_mark,
      6'd0,
      action.ip_v6,
      action.ip_mark
    };
  endtask

  task automatic model_reset();
    foreach (RW_ADDRS[index]) image[RW_ADDRS[index]] = '0;
    active_off = '0;
    err_status = '0;
    counter = '0;
  endtask

  // Run one cycle: drive at the falling edge, sample, check and step the model
  task automatic step(input bit setup = 1'b0);
    bit            command;
    bit            is_commit;
    bit            is_readback;
    bit            complete;
    logic   [32:0] read;
    cause_t        cause;
    logic   [ 2:0] count_event;
    logic   [ 2:0] count_clear;
    logic   [ 5:0] err_clear;

    @(negedge i_clk);
    i_psel = bus_psel;
    i_penable = bus_penable;
    i_pwrite = bus_pwrite;
    i_paddr = bus_paddr;
    i_pwdata = bus_pwdata;
    i_pstrb = bus_pstrb;
    i_pprot = 3'($urandom);
    cycle++;

    // Draw the events
    i_pkt_in = 1'b0;
    i_phv_event = '0;
    if (events_on || force_event) begin
      i_pkt_in = force_event || ($urandom_range(2) == 0);
      if (force_event || $urandom_range(2) == 0) begin
        cause = cause_t'($urandom_range(3) == 0 ? $urandom : 0);
        i_phv_event.phv_out = 1'b1;
        i_phv_event.cause = cause;
        i_phv_event.err_pkt = |cause;
      end
    end
    #1ps;

    // Snapshot a read in the setup cycle
    if (setup) begin
      read = model_read(bus_paddr, bus_pwrite);
      expect_data = read[31:0];
      expect_error = read[32];
    end

    // Compare the settings outputs
    check(o_enable === image[A_CTRL][0], "o_enable");
    check(o_start.state === image[A_START][7:0] && o_start.gen === image[A_START][8], $sformatf(
          "o_start state/gen 0x%0h", o_start));
    check(
        o_start.off[0] === active_off[5:0] && o_start.off[1] === active_off[13:8]
          && o_start.off[2] === active_off[21:16] && o_start.off[3] === active_off[29:24],
        "o_start offsets");
    check(o_default_prog === image[A_PROGS][3:0] && o_error_prog === image[A_PROGS][11:8],
          "o_default_prog/o_error_prog");

    command = bus_pwrite && bus_pstrb[0];
    is_commit = bus_psel && bus_penable && command && ({bus_paddr[11:2], 2'b00} == A_COMMIT);
    is_readback = bus_psel && bus_penable && command && ({bus_paddr[11:2], 2'b00} == A_READBACK);
    complete = bus_psel && bus_penable && o_pready;
    if (bus_psel && bus_penable) access_cycle++;

    // Check the commit pulse
    if (o_commit) begin
      check(is_commit && !o_pready && access_cycle == 1 && !commit_seen, "commit pulse placement");
      check(o_commit_idx === bus_pwdata[5:0], "commit index");
      check(o_commit_entry === staged_entry(), "commit entry");
      check(!tcam_pending, "commit in the cycle after a commit");
      commit_seen  = 1'b1;
      commit_cycle = access_cycle;
    end else if (is_commit && !commit_seen) begin
      check(1'b0, "COMMIT not issued in its first access cycle");
    end

    // Check the response
    if (complete) begin
      check(o_pslverr === expect_error, $sformatf(
            "pslverr of 0x%03h: %b, expected %b", bus_paddr, o_pslverr, expect_error));
      if (!bus_pwrite) begin
        check(o_prdata === expect_data, $sformatf(
              "read 0x%03h: 0x%08h, expected 0x%08h", bus_paddr, o_prdata, expect_data));
      end
      if (is_commit) begin
        check(commit_seen && access_cycle == commit_cycle + 1, $sformatf(
              "COMMIT ready %0d cycles after the pulse", access_cycle - commit_cycle));
        last_commit_done = cycle;
      end
      if (is_readback) begin
        check(access_cycle == 1, $sformatf("READBACK ready in access cycle %0d", access_cycle));
        check(!tcam_pending, "READBACK loads while a COMMIT's action is pending");
      end
    end

    // Step the model: events, then the write of a completing access
    count_event = {i_phv_event.err_pkt, i_phv_event.phv_out, i_pkt_in};
    count_clear = '0;
    err_clear   = '0;
    if (complete && bus_pwrite && !expect_error) begin
      logic [11:0] word;
      word = {bus_paddr[11:2], 2'b00};
      if (rw_bits(word) != 0) begin
        image[word] = (image[word] & ~lanes(bus_pstrb)) |
            (bus_pwdata & lanes(bus_pstrb) & rw_bits(word));
      end
      if (word == A_START) active_off = image[A_START_OFFSETS];
      if (word == A_ERR_STATUS && bus_pstrb[0]) err_clear = bus_pwdata[5:0];
      if (word == A_CNT_CLEAR && bus_pstrb[0]) count_clear = bus_pwdata[2:0];
      if (is_readback) load_staging(tcam[bus_pwdata[5:0]]);
    end
    for (int index = 0; index < 3; index++) begin
      counter[index] = count_clear[index] ? 32'(count_event[index])
                                          : counter[index] + 32'(count_event[index]);
    end
    err_status = (err_status & ~{26'd0, err_clear}) | {26'd0, i_phv_event.cause};

    // Step the TCAM stand-in
    if (tcam_pending) begin
      tcam[tcam_pending_idx].action = tcam_pending_action;
      tcam_pending = 1'b0;
    end
    if (o_commit) begin
      tcam[o_commit_idx].value = o_commit_entry.value;
      tcam[o_commit_idx].mask = o_commit_entry.mask;
      tcam[o_commit_idx].valid = o_commit_entry.valid;
      tcam_pending = 1'b1;
      tcam_pending_idx = o_commit_idx;
      tcam_pending_action = o_commit_entry.action;
    end
  endtask

  // One APB transfer, checked in step against the model
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, output int cycles);
    bus_psel = 1'b1;
    bus_penable = 1'b0;
    bus_pwrite = write;
    bus_paddr = addr;
    bus_pwdata = data;
    bus_pstrb = write ? strobe : 4'h0;
    commit_seen = 1'b0;
    access_cycle = 0;
    step(1'b1);

    bus_penable = 1'b1;
    cycles = 0;
    do begin
      step();
      cycles++;
    end while (!o_pready && cycles < MAX_WAIT);
    check(cycles < MAX_WAIT, $sformatf("transfer to 0x%03h completes", addr));

    bus_psel = 1'b0;
    bus_penable = 1'b0;
    bus_pwdata = $urandom;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strobe = 4'hF);
    int cycles;
    apb(1'b1, addr, data, strobe, cycles);
  endtask

  task automatic rd(input logic [11:0] addr);
    int cycles;
    apb(1'b0, addr, '0, 4'h0, cycles);
    check(cycles == 1, $sformatf("read of 0x%03h in one access cycle", addr));
  endtask

  task automatic idle(input int count);
    repeat (count) step();
  endtask

  task automatic read_all();
    foreach (RW_ADDRS[index]) rd(RW_ADDRS[index]);
    foreach (RO_ADDRS[index]) rd(RO_ADDRS[index]);
    rd(A_ERR_STATUS);
  endtask

  function automatic entry_t random_entry();
    logic [$bits(entry_t)-1:0] bits;
    for (int chunk = 0; chunk < $bits(entry_t); chunk += 32) bits[chunk+:32] = $urandom;
    return entry_t'(bits);
  endfunction

  // Tests
  task automatic hold_reset(input int count);
    i_rst_n = 1'b0;
    for (int index = 0; index < count; index++) begin
      @(negedge i_clk);
      check(o_pready === 1'b0, "o_pready low in reset");
    end
    i_rst_n = 1'b1;
  endtask

  task automatic test_reset();
    $display("test reset values");
    read_all();
    foreach (WO_ADDRS[index]) rd(WO_ADDRS[index]);
    rd(A_ID);
    check(o_prdata === 32'h4750_0001, "ID value");
  endtask

  task automatic test_round_trip();
    $display("test RW round trips with strobes");
    for (int round = 0; round < 40; round++) begin
      foreach (RW_ADDRS[index]) begin
        wr(RW_ADDRS[index], $urandom, 4'($urandom));
      end
      read_all();
    end
  endtask

  task automatic test_errors();
    int cycles;
    $display("test RO writes and unmapped addresses");
    foreach (RO_ADDRS[index]) begin
      apb(1'b1, RO_ADDRS[index], $urandom, 4'hF, cycles);
      check(cycles == 1, "RO write in one access cycle");
    end
    foreach (HOLE_ADDRS[index]) begin
      rd(HOLE_ADDRS[index]);
      apb(1'b1, HOLE_ADDRS[index], $urandom, 4'hF, cycles);
      check(cycles == 1, "unmapped write in one access cycle");
    end
    // Low address bits select nothing
    wr(A_PROGS | 12'h3, 32'h0000_0A05);
    rd(A_PROGS | 12'h1);
    read_all();
  endtask

  task automatic test_w1c_and_counters();
    $display("test ERR_STATUS and counters");
    events_on = 1'b1;
    for (int round = 0; round < 200; round++) begin
      case ($urandom_range(
          5
      ))
        0: wr(A_ERR_STATUS, $urandom, 4'($urandom));
        1: wr(A_CNT_CLEAR, $urandom, 4'($urandom));
        2: rd(A_ERR_STATUS);
        3: rd(A_PKT_IN);
        4: rd(A_PHV_OUT);
        default: rd(A_ERRORS);
      endcase
    end
    // An event in every cycle meets each clear
    events_on   = 1'b0;
    force_event = 1'b1;
    wr(A_CNT_CLEAR, 32'h7);
    wr(A_ERR_STATUS, 32'h3F);
    force_event = 1'b0;
    read_all();
    wr(A_CNT_CLEAR, 32'h7);
    wr(A_ERR_STATUS, 32'h3F);
    read_all();
  endtask

  task automatic test_status();
    $display("test STATUS");
    for (int round = 0; round < 60; round++) begin
      i_ingress_idle = $urandom_range(3) != 0;
      i_stage_busy = ($urandom_range(2) == 0) ? NUM_STAGES'(1 << $urandom_range(NUM_STAGES - 1)) :
          '0;
      i_extract_busy = $urandom_range(7) == 0;
      i_csum_busy = $urandom_range(7) == 0;
      i_out_busy = $urandom_range(7) == 0;
      i_ingress_old_gen = $urandom_range(3) == 0;
      i_old_gen = ($urandom_range(2) == 0) ? NUM_STAGES'(1 << $urandom_range(NUM_STAGES - 1)) : '0;
      rd(A_STATUS);
    end
    i_ingress_idle = 1'b1;
    i_stage_busy = '0;
    i_extract_busy = 1'b0;
    i_csum_busy = 1'b0;
    i_out_busy = 1'b0;
    i_ingress_old_gen = 1'b0;
    i_old_gen = '0;
    rd(A_STATUS);
  endtask

  task automatic test_start();
    $display("test START_OFFSETS made active by START");
    for (int round = 0; round < 20; round++) begin
      wr(A_START_OFFSETS, $urandom, 4'($urandom));
      idle(2);
      wr(A_START, $urandom, 4'($urandom));
      idle(1);
      rd(A_START);
      rd(A_START_OFFSETS);
    end
  endtask

  task automatic stage_entry(input entry_t entry);
    load_staging(entry);
    wr(A_VALUE0, image[A_VALUE0]);
    wr(A_VALUE1, image[A_VALUE1]);
    wr(A_MASK0, image[A_MASK0]);
    wr(A_MASK1, image[A_MASK1]);
    wr(A_VALID, image[A_VALID]);
    wr(A_ACTION0, image[A_ACTION0]);
    wr(A_ACTION1, image[A_ACTION1]);
    wr(A_ACTION2, image[A_ACTION2]);
    wr(A_ACTION3, image[A_ACTION3]);
  endtask

  task automatic test_commit();
    int     cycles;
    int     index;
    entry_t entry;
    $display("test COMMIT timing and commands right after a COMMIT");

    // Pulse in the first access cycle, ready in the second
    for (int round = 0; round < 16; round++) begin
      stage_entry(random_entry());
      index = $urandom_range(NUM_ENTRIES - 1);
      apb(1'b1, A_COMMIT, 32'(index), 4'hF, cycles);
      check(cycles == 2, $sformatf("COMMIT takes 2 access cycles, took %0d", cycles));
      idle(1);
    end

    // A COMMIT or READBACK in the first setup cycle after a COMMIT takes no longer
    for (int round = 0; round < 16; round++) begin
      entry = random_entry();
      index = $urandom_range(NUM_ENTRIES - 1);
      stage_entry(entry);
      apb(1'b1, A_COMMIT, 32'(index), 4'hF, cycles);
      check(cycles == 2, "first COMMIT of a pair takes 2 access cycles");
      if (round[0]) begin
        apb(1'b1, A_READBACK, 32'(index), 4'hF, cycles);
        check(cycles == 1, $sformatf("READBACK after a COMMIT took %0d access cycles", cycles));
        check(cycle == last_commit_done + 2,
              "READBACK not in the first setup cycle after the COMMIT");
        read_all();
        check(staged_entry() == entry, "READBACK after a COMMIT returns the committed entry");
      end else begin
        apb(1'b1, A_COMMIT, 32'($urandom_range(NUM_ENTRIES - 1)), 4'hF, cycles);
        check(cycles == 2, $sformatf("second COMMIT of a pair took %0d access cycles", cycles));
      end
    end

    // Commands without strobe 0 do nothing and take one cycle
    apb(1'b1, A_COMMIT, 32'h5, 4'hE, cycles);
    check(cycles == 1, "COMMIT without strobe 0 takes one access cycle");
    apb(1'b1, A_READBACK, 32'h5, 4'hE, cycles);
    check(cycles == 1, "READBACK without strobe 0 takes one access cycle");
    apb(1'b0, A_COMMIT, 32'h5, 4'h0, cycles);
    check(cycles == 1, "COMMIT read takes one access cycle");
  endtask

  task automatic test_readback();
    int cycles;
    $display("test READBACK into staging");
    for (int round = 0; round < 24; round++) begin
      apb(1'b1, A_READBACK, $urandom, 4'hF, cycles);
      check(cycles == 1, "READBACK takes one access cycle");
      read_all();
      if (round % 4 == 0) begin
        stage_entry(random_entry());
        apb(1'b1, A_COMMIT, $urandom_range(NUM_ENTRIES - 1), 4'hF, cycles);
      end
    end
  endtask

  task automatic test_back_to_back();
    $display("test back-to-back transfers with events");
    events_on = 1'b1;
    for (int round = 0; round < 400; round++) begin
      logic [11:0] addr;
      int cycles;
      case ($urandom_range(
          3
      ))
        0: addr = RW_ADDRS[$urandom_range(12)];
        1: addr = RO_ADDRS[$urandom_range(4)];
        2: addr = WO_ADDRS[$urandom_range(2)];
        default: addr = ($urandom_range(3) == 0) ? HOLE_ADDRS[$urandom_range(8)] : A_ERR_STATUS;
      endcase
      apb($urandom_range(1), addr, $urandom, 4'($urandom), cycles);
    end
    events_on = 1'b0;
    idle(4);
    read_all();
  endtask

  // Watchdog
  initial begin
    #200us;
    $display("  FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  initial begin
    passed = 0;
    failed = 0;
    events_on = 1'b0;
    force_event = 1'b0;
    cycle = 0;
    last_commit_done = 0;
    bus_psel = 1'b0;
    bus_penable = 1'b0;
    bus_pwrite = 1'b0;
    bus_paddr = '0;
    bus_pwdata = '0;
    bus_pstrb = '0;
    i_psel = 1'b0;
    i_penable = 1'b0;
    i_pwrite = 1'b0;
    i_paddr = '0;
    i_pwdata = '0;
    i_pstrb = '0;
    i_pprot = '0;
    i_pkt_in = 1'b0;
    i_phv_event = '0;
    i_ingress_idle = 1'b1;
    i_stage_busy = '0;
    i_extract_busy = 1'b0;
    i_csum_busy = 1'b0;
    i_out_busy = 1'b0;
    i_ingress_old_gen = 1'b0;
    i_old_gen = '0;
    tcam_pending = 1'b0;
    foreach (tcam[index]) tcam[index] = random_entry();
    model_reset();

    hold_reset(8);
    test_reset();
    test_round_trip();
    test_errors();
    test_w1c_and_counters();
    test_status();
    test_start();
    test_commit();
    test_readback();
    test_back_to_back();

    // Reset in the middle of traffic clears the registers
    $display("test reset after traffic");
    tcam_pending = 1'b0;
    model_reset();
    hold_reset(4);
    test_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_apb failed");
    end
    $finish;
  end

endmodule
