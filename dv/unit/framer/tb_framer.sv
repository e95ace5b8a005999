// Framer unit testbench

module tb_framer;
  import gdp_pkg::*;
  import framer_model_pkg::*;

  import "DPI-C" function void tb_exit(input int status);
  import "DPI-C" function void tb_error_limit(input int limit);
  import "DPI-C" function int tb_error_count();

  localparam int unsigned DRAIN_CYCLES = 50000;
  localparam int unsigned WATCHDOG_CYCLES = 5000000;
  localparam int unsigned MAX_REPORTS = 12;
  localparam int unsigned MAX_LEN_TOP = (1 << MAX_LEN_W) - 1;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Framer ports
  logic [MAX_LEN_W-1:0]  max_len;
  logic                  beat_valid;
  out_beat_t             beat;
  logic                  beat_ready;
  logic                  m_tvalid;
  logic                  m_tready;
  logic [BEAT_W-1:0]     m_tdata;
  logic [BEAT_BYTES-1:0] m_tkeep;
  logic                  m_tlast;
  logic                  m_tuser;
  frame_event_t          frame_event;
  logic                  idle;

  // Program table ports
  logic                    rd_en;
  logic [TABLE_ADDR_W-1:0] rd_addr;
  prog_t                   prog;
  logic                    rb_en;
  logic [TABLE_ADDR_W-1:0] rb_addr;
  prog_t                   rb_prog;
  logic                    wr_en;
  logic [TABLE_ADDR_W-1:0] wr_addr;
  prog_t                   wr_prog;

  gdp_out_framer u_framer (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_test_enable(1'b0),
    .i_max_len    (max_len),
    .i_beat_valid (beat_valid),
    .i_beat       (beat),
    .o_beat_ready (beat_ready),
    .o_m_tvalid   (m_tvalid),
    .i_m_tready   (m_tready),
    .o_m_tdata    (m_tdata),
    .o_m_tkeep    (m_tkeep),
    .o_m_tlast    (m_tlast),
    .o_m_tuser    (m_tuser),
    .o_event      (frame_event),
    .o_idle       (idle)
  );

  gdp_prog_table u_prog_table (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_rd_en    (rd_en),
    .i_rd_addr  (rd_addr),
    .o_prog     (prog),
    .i_rb_en    (rb_en),
    .i_rb_addr  (rb_addr),
    .o_rb_prog  (rb_prog),
    .i_wr_en    (wr_en),
    .i_wr_addr  (wr_addr),
    .i_wr_prog  (wr_prog)
  );

  // Scoreboard
  exp_beat_t   exp_q[$];
  exp_drop_t   drop_q[$];
  int unsigned packet_id;
  int unsigned mismatches;
  int unsigned reports;
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  string       test_name;
  int unsigned test_start;
  int          assert_start;
  int unsigned beats_checked;
  int unsigned packets_checked;
  int unsigned drops_checked;
  int unsigned truncs_checked;
  int unsigned words_checked;

  // Stimulus controls
  int unsigned ready_percent = 100;
  bit          stall_on_last;
  int unsigned valid_percent = 100;
  bit          scramble_max_len;
  bit          abort_source;

  // Handshake record for the throughput check
  int unsigned in_count;
  int unsigned out_count;
  int unsigned first_in;
  int unsigned last_in;
  int unsigned first_out;
  int unsigned last_out;

  // Count a mismatch and report the first few of each test
  function automatic void fail(string message);
    mismatches++;
    if (reports < MAX_REPORTS) begin
      $display("    mismatch at cycle %0d: %s", cycle, message);
      reports++;
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Stop a hung run
  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("[tb_framer] watchdog expired in %s", test_name);
      $display("%0d passed, %0d failed", passed, failed + 1);
      tb_exit(1);
    end
  end

  // Drive the sink ready
  initial begin
    m_tready = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      m_tready = ($urandom_range(99) < ready_percent);
      if (stall_on_last && m_tvalid && m_tlast && $urandom_range(1) == 0) begin
        m_tready = 1'b0;
      end
    end
  end

  // Check one output handshake against the model
  function automatic void check_beat();
    exp_beat_t         expected;
    logic [BEAT_W-1:0] mask;
    err_t              want_err;
    logic              want_err_pkt;

    if (exp_q.size() == 0) begin
      fail($sformatf("unexpected beat tkeep=%h tlast=%0b", m_tkeep, m_tlast));
      return;
    end
    expected = exp_q.pop_front();
    beats_checked++;
    packets_checked += expected.last;
    truncs_checked += expected.trunc;

    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      mask[8*lane+:8] = {8{expected.keep[lane]}};
    end
    if (m_tkeep !== expected.keep) begin
      fail($sformatf("packet %0d tkeep %h, expected %h", expected.packet, m_tkeep, expected.keep));
    end
    if (m_tlast !== expected.last) begin
      fail($sformatf("packet %0d tlast %0b, expected %0b", expected.packet, m_tlast, expected.last));
    end
    if (m_tuser !== expected.user) begin
      fail($sformatf("packet %0d tuser %0b, expected %0b", expected.packet, m_tuser, expected.user));
    end
    if ((m_tdata & mask) !== expected.data) begin
      fail($sformatf("packet %0d data differs in kept lanes", expected.packet));
    end

    // Events at the handshake, merged with a drop in the same cycle
    want_err = expected.err;
    want_err_pkt = expected.user;
    if (frame_event.drop) begin
      exp_drop_t drop;
      if (take_drop(drop)) begin
        if (want_err_pkt && drop.err_pkt) begin
          fail($sformatf("packets %0d and %0d both carry errors in one event cycle",
                         expected.packet, drop.packet));
        end
        want_err = want_err | drop.err;
        want_err_pkt = want_err_pkt | drop.err_pkt;
      end
    end
    if (frame_event.pkt_out !== expected.last || frame_event.trunc !== expected.trunc
        || frame_event.err_pkt !== want_err_pkt || frame_event.err !== want_err) begin
      fail($sformatf("packet %0d event %b, expected pkt_out=%0b trunc=%0b err_pkt=%0b err=%b",
                     expected.packet, frame_event, expected.last, expected.trunc, want_err_pkt,
                     want_err));
    end
  endfunction

  // Take the next expected drop
  function automatic bit take_drop(output exp_drop_t drop);
    if (drop_q.size() == 0) begin
      fail("unexpected drop event");
      return 1'b0;
    end
    drop = drop_q.pop_front();
    drops_checked++;
    return 1'b1;
  endfunction

  // Check events in a cycle without an output handshake
  function automatic void check_quiet_event();
    exp_drop_t drop;
    if (frame_event.drop) begin
      if (frame_event.pkt_out || frame_event.trunc) begin
        fail($sformatf("event %b without an output handshake", frame_event));
      end
      if (take_drop(drop) && (frame_event.err_pkt !== drop.err_pkt || frame_event.err !== drop.err)) begin
        fail($sformatf("packet %0d drop err_pkt=%0b err=%b, expected %0b %b", drop.packet,
                       frame_event.err_pkt, frame_event.err, drop.err_pkt, drop.err));
      end
    end else if (frame_event != '0) begin
      fail($sformatf("event %b without an output handshake", frame_event));
    end
  endfunction

  // Record one handshake for the throughput check
  function automatic void note_handshake(inout int unsigned count, inout int unsigned first,
                                         inout int unsigned last);
    if (count == 0) begin
      first = cycle;
    end
    last = cycle;
    count++;
  endfunction

  // Monitor both streams between clock edges
  logic                  stalled;
  logic [BEAT_W-1:0]     held_data;
  logic [BEAT_BYTES-1:0] held_keep;
  logic                  held_last;
  logic                  held_user;

  always @(negedge clk) begin
    if (!rst_n) begin
      stalled = 1'b0;
    end else begin
      if (stalled) begin
        if (!m_tvalid) begin
          fail("tvalid dropped before the beat was taken");
        end else if (m_tdata !== held_data || m_tkeep !== held_keep || m_tlast !== held_last
                     || m_tuser !== held_user) begin
          fail("output beat changed while stalled");
        end
      end

      if (beat_valid && beat_ready) begin
        note_handshake(in_count, first_in, last_in);
      end

      if (m_tvalid && m_tready) begin
        note_handshake(out_count, first_out, last_out);
        check_beat();
      end else begin
        check_quiet_event();
      end

      stalled = m_tvalid && !m_tready;
      held_data = m_tdata;
      held_keep = m_tkeep;
      held_last = m_tlast;
      held_user = m_tuser;
    end
  end

  // Wait for the next drive point
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // Offer junk while no beat is valid
  function automatic void idle_beat();
    beat_valid = 1'b0;
    beat.data = random_beat();
    beat.count = COUNT_W'($urandom);
    beat.last = 1'($urandom);
    beat.err = err_t'($urandom);
  endfunction

  // Hand one packet to the framer beat by beat
  task automatic send_packet(framer_packet packet);
    bit taken;
    packet.predict(exp_q, drop_q);
    foreach (packet.beats[index]) begin
      while ($urandom_range(99) >= valid_percent) begin
        idle_beat();
        next_cycle();
      end
      if (index == 0) begin
        max_len = MAX_LEN_W'(packet.max_len);
      end
      beat_valid = 1'b1;
      beat = packet.beats[index];
      do begin
        @(negedge clk);
        taken = beat_ready;
        next_cycle();
        if (abort_source) begin
          idle_beat();
          return;
        end
      end while (!taken);
      idle_beat();
      if (index == 0 && scramble_max_len) begin
        max_len = MAX_LEN_W'($urandom_range(MAX_LEN_TOP, MAX_LEN_MIN));
      end
    end
  endtask

  function automatic framer_packet new_packet(int unsigned length, int unsigned limit);
    framer_packet packet;
    packet_id++;
    packet = new(packet_id, length, limit, random_phv_causes(30), random_stream_causes(30));
    return packet;
  endfunction

  task automatic send(int unsigned length, int unsigned limit);
    send_packet(new_packet(length, limit));
  endtask

  // Draw a length of 0 to max_beats beats with a random last count
  function automatic int unsigned random_length(int unsigned max_beats);
    int unsigned beats = $urandom_range(max_beats);
    if (beats == 0) begin
      return 0;
    end
    return (beats - 1) * BEAT_BYTES + $urandom_range(BEAT_BYTES, 1);
  endfunction

  function automatic int unsigned random_max_len();
    case ($urandom_range(6))
      0: return 64;
      1: return 65;
      2: return 127;
      3: return 128;
      4: return MAX_LEN_RESET;
      5: return $urandom_range(MAX_LEN_TOP, MAX_LEN_MIN);
      default: return $urandom_range(2600, MAX_LEN_MIN);
    endcase
  endfunction

  // Let every expected beat and drop come out, then look for strays
  task automatic drain();
    int unsigned waited = 0;
    while ((exp_q.size() != 0 || drop_q.size() != 0 || !idle) && waited < DRAIN_CYCLES) begin
      next_cycle();
      waited++;
    end
    if (waited >= DRAIN_CYCLES) begin
      fail($sformatf("drain timed out with %0d beats and %0d drops outstanding, idle=%0b",
                     exp_q.size(), drop_q.size(), idle));
    end
    repeat (8) next_cycle();
  endtask

  task automatic begin_test(string name, int unsigned ready = 100, int unsigned valid = 100,
                            bit stall = 1'b0, bit scramble = 1'b0);
    test_name = name;
    test_start = mismatches;
    assert_start = tb_error_count();
    reports = 0;
    beats_checked = 0;
    packets_checked = 0;
    drops_checked = 0;
    truncs_checked = 0;
    words_checked = 0;
    ready_percent = ready;
    stall_on_last = stall;
    valid_percent = valid;
    scramble_max_len = scramble;
    $display("[tb_framer] %s: running", name);
  endtask

  task automatic end_test();
    int unsigned assertions = tb_error_count() - assert_start;
    int unsigned errors = mismatches - test_start + assertions;
    if (words_checked != 0) begin
      $display("    %0d program words checked", words_checked);
    end else begin
      $display("    %0d beats checked in %0d packets, %0d truncated, %0d dropped", beats_checked,
               packets_checked, truncs_checked, drops_checked);
    end
    if (errors == 0) begin
      passed++;
      $display("[tb_framer] %s: PASS", test_name);
    end else begin
      failed++;
      $display("[tb_framer] %s: FAIL, %0d mismatches, %0d assertion failures", test_name,
               mismatches - test_start, assertions);
    end
  endtask

  task automatic reset_block(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) next_cycle();
    rst_n = 1'b1;
    next_cycle();
  endtask

  // Tests

  task automatic test_reset_state();
    begin_test("reset_state");
    repeat (4) begin
      if (m_tvalid !== 1'b0 || beat_ready !== 1'b1 || idle !== 1'b1 || frame_event !== '0) begin
        fail($sformatf("after reset tvalid=%0b ready=%0b idle=%0b event=%b", m_tvalid, beat_ready,
                       idle, frame_event));
      end
      next_cycle();
    end
    end_test();
  endtask

  task automatic test_latency();
    begin_test("latency_one_cycle");
    for (int trial = 0; trial < 8; trial++) begin
      send(random_length(3) + 1, MAX_LEN_RESET);
      if (m_tvalid !== 1'b1) begin
        fail("beat accepted into an empty buffer is not on the port in the next cycle");
      end
      drain();
    end
    end_test();
  endtask

  task automatic test_throughput();
    int unsigned beats = 0;
    int unsigned in_gaps;
    int unsigned out_gaps;
    begin_test("throughput");
    in_count = 0;
    out_count = 0;
    for (int count = 0; count < 200; count++) begin
      framer_packet packet = new_packet(random_length(39) + 1, MAX_LEN_RESET);
      beats += packet.beats.size();
      send_packet(packet);
    end
    drain();
    in_gaps = last_in - first_in + 1 - in_count;
    out_gaps = last_out - first_out + 1 - out_count;
    $display("    %0d beats in, %0d out, %0d idle input cycles, %0d idle output cycles", in_count,
             out_count, in_gaps, out_gaps);
    if (in_count != beats || out_count != beats) begin
      fail($sformatf("%0d beats sent, %0d taken, %0d out", beats, in_count, out_count));
    end
    if (in_gaps != 0 || out_gaps != 0) begin
      fail("the framer did not move one beat per cycle");
    end
    if (first_out != first_in + 1) begin
      fail($sformatf("first beat in at %0d, out at %0d", first_in, first_out));
    end
    end_test();
  endtask

  task automatic test_max_len(int unsigned limit);
    int unsigned lengths[$];
    begin_test($sformatf("max_len_%0d", limit), .ready(60), .valid(70), .stall(1'b1));
    lengths = '{0, 1, limit - 1, limit, limit + 1, limit + 63, limit + 64, limit + 65, 2 * limit,
                (limit / BEAT_BYTES) * BEAT_BYTES, (limit / BEAT_BYTES + 1) * BEAT_BYTES,
                (limit / BEAT_BYTES + 1) * BEAT_BYTES + 1};
    for (int count = 0; count < 20; count++) begin
      lengths.push_back($urandom_range(limit + 200));
    end
    foreach (lengths[index]) begin
      send(lengths[index], limit);
    end
    drain();
    end_test();
  endtask

  task automatic test_exact_and_one_over();
    begin_test("exact_max_len_and_one_over", .ready(70), .valid(80));
    for (int count = 0; count < 60; count++) begin
      int unsigned limit = $urandom_range(3000, MAX_LEN_MIN);
      send(limit, limit);
      send(limit + 1, limit);
    end
    drain();
    end_test();
  endtask

  task automatic test_cut_mid_beat();
    begin_test("cut_mid_beat", .ready(70), .valid(80));
    for (int count = 0; count < 60; count++) begin
      int unsigned limit;
      do begin
        limit = $urandom_range(3000, MAX_LEN_MIN);
      end while (limit % BEAT_BYTES == 0);
      send(limit + $urandom_range(300, 1), limit);
    end
    drain();
    end_test();
  endtask

  task automatic test_cut_on_boundary();
    begin_test("cut_on_beat_boundary", .ready(70), .valid(80));
    for (int count = 0; count < 60; count++) begin
      int unsigned limit = BEAT_BYTES * $urandom_range(48, 1);
      send(limit + $urandom_range(BEAT_BYTES, 1), limit);
      send(limit + $urandom_range(600, 1), limit);
    end
    send(MAX_LEN_RESET + 1, MAX_LEN_RESET);
    send(MAX_LEN_RESET + BEAT_BYTES, MAX_LEN_RESET);
    drain();
    end_test();
  endtask

  task automatic test_empty_packets();
    begin_test("empty_packets", .ready(30));
    for (int count = 0; count < 200; count++) begin
      int unsigned length = ($urandom_range(99) < 60) ? 0 : random_length(3);
      valid_percent = ($urandom_range(1) == 0) ? 100 : 50;
      send(length, random_max_len());
    end
    drain();
    end_test();
  endtask

  task automatic test_max_len_sampling();
    begin_test("max_len_sampled_at_first_beat", .ready(80), .valid(80), .scramble(1'b1));
    for (int count = 0; count < 150; count++) begin
      send(random_length(12), random_max_len());
    end
    drain();
    end_test();
  endtask

  task automatic test_tlast_stall();
    begin_test("tlast_backpressure", .ready(75), .stall(1'b1));
    for (int count = 0; count < 200; count++) begin
      send(random_length(6), random_max_len());
    end
    drain();
    end_test();
  endtask

  task automatic test_random_mixed();
    begin_test("random_mixed");
    for (int count = 0; count < 600; count++) begin
      valid_percent = $urandom_range(100, 20);
      ready_percent = $urandom_range(100, 20);
      stall_on_last = 1'($urandom);
      scramble_max_len = 1'($urandom);
      send(random_length(40), random_max_len());
    end
    drain();
    end_test();
  endtask

  task automatic test_reset_in_traffic();
    begin_test("reset_in_traffic", .ready(0));
    fork
      send(40 * BEAT_BYTES, MAX_LEN_RESET);
    join_none
    repeat (10) next_cycle();
    if (beat_ready !== 1'b0 || m_tvalid !== 1'b1) begin
      fail($sformatf("stalled sink left ready=%0b tvalid=%0b", beat_ready, m_tvalid));
    end

    // Reset with the buffer full, then drop the source and the model
    abort_source = 1'b1;
    rst_n = 1'b0;
    next_cycle();
    for (int count = 0; count < 3; count++) begin
      if (m_tvalid !== 1'b0 || frame_event !== '0) begin
        fail($sformatf("in reset tvalid=%0b event=%b", m_tvalid, frame_event));
      end
      next_cycle();
    end
    wait fork;
    abort_source = 1'b0;
    exp_q.delete();
    drop_q.delete();
    rst_n = 1'b1;
    next_cycle();
    if (m_tvalid !== 1'b0 || idle !== 1'b1 || beat_ready !== 1'b1) begin
      fail($sformatf("after reset tvalid=%0b idle=%0b ready=%0b", m_tvalid, idle, beat_ready));
    end

    // Check that traffic resumes cleanly
    ready_percent = 100;
    send(100, MAX_LEN_RESET);
    send(0, MAX_LEN_RESET);
    send(65, 64);
    drain();
    end_test();
  endtask

  // Program table tests

  function automatic prog_t random_prog();
    logic [2*BEAT_W-1:0] wide;
    wide = {random_beat(), random_beat()};
    return prog_t'(wide[PROG_BITS-1:0]);
  endfunction

  task automatic table_write(int unsigned addr, prog_t word);
    wr_en = 1'b1;
    wr_addr = TABLE_ADDR_W'(addr);
    wr_prog = word;
    next_cycle();
    wr_en = 1'b0;
  endtask

  task automatic table_check(string what, prog_t seen, prog_t expected);
    words_checked++;
    if (seen !== expected) begin
      fail($sformatf("%s differs from the model", what));
    end
  endtask

  // Read one entry on the packet port and compare it with the model
  task automatic table_read(int unsigned addr, string what, prog_t expected);
    rd_en = 1'b1;
    rd_addr = TABLE_ADDR_W'(addr);
    next_cycle();
    rd_en = 1'b0;
    table_check(what, prog, expected);
  endtask

  // Read one entry on the readback port and compare it with the model
  task automatic table_readback(int unsigned addr, string what, prog_t expected);
    rb_en = 1'b1;
    rb_addr = TABLE_ADDR_W'(addr);
    next_cycle();
    rb_en = 1'b0;
    table_check(what, rb_prog, expected);
  endtask

  prog_t table_model[TABLE_DEPTH];

  task automatic test_table_write_read();
    begin_test("prog_table_write_read");

    // Fill every entry back to back
    for (int addr = 0; addr < TABLE_DEPTH; addr++) begin
      table_model[addr] = random_prog();
      table_write(addr, table_model[addr]);
    end

    // Read each entry on both ports
    for (int addr = 0; addr < TABLE_DEPTH; addr++) begin
      table_read(addr, $sformatf("packet read of %0d", addr), table_model[addr]);
      table_readback(TABLE_DEPTH - 1 - addr, $sformatf("readback of %0d", TABLE_DEPTH - 1 - addr),
                     table_model[TABLE_DEPTH-1-addr]);
    end

    // Read an entry in the cycle after its write
    for (int trial = 0; trial < 8; trial++) begin
      int unsigned addr = $urandom_range(TABLE_DEPTH - 1);
      table_model[addr] = random_prog();
      table_write(addr, table_model[addr]);
      table_read(addr, "packet read right after a write", table_model[addr]);
    end

    // Write one bank while reading the other
    for (int trial = 0; trial < 8; trial++) begin
      int unsigned read_addr = $urandom_range(NUM_PROGS - 1);
      int unsigned write_addr = NUM_PROGS + $urandom_range(NUM_PROGS - 1);
      table_model[write_addr] = random_prog();
      rd_en = 1'b1;
      rd_addr = TABLE_ADDR_W'(read_addr);
      wr_en = 1'b1;
      wr_addr = TABLE_ADDR_W'(write_addr);
      wr_prog = table_model[write_addr];
      next_cycle();
      rd_en = 1'b0;
      wr_en = 1'b0;
      table_check("packet read beside a write", prog, table_model[read_addr]);
      table_readback(write_addr, "readback of the written entry", table_model[write_addr]);
    end
    end_test();
  endtask

  task automatic test_table_capture();
    int unsigned packet_addr;
    int unsigned other_addr;
    prog_t       held;
    begin_test("prog_table_capture_across_readback");
    for (int trial = 0; trial < 8; trial++) begin
      packet_addr = $urandom_range(TABLE_DEPTH - 1);
      other_addr = (packet_addr + $urandom_range(TABLE_DEPTH - 1, 1)) % TABLE_DEPTH;
      held = table_model[packet_addr];

      // Read for a packet, then stall
      table_read(packet_addr, "packet read", held);
      repeat ($urandom_range(4, 0)) begin
        next_cycle();
        table_check("captured program while stalled", prog, held);
      end

      // Read back another entry during the stall
      table_readback(other_addr, "readback during a stall", table_model[other_addr]);
      table_check("captured program in the readback cycle", prog, held);

      // Overwrite the packet's entry, which must not reach the held copy
      table_model[packet_addr] = random_prog();
      table_write(packet_addr, table_model[packet_addr]);
      repeat (3) begin
        next_cycle();
        table_check("captured program after readback and commit", prog, held);
      end
    end
    end_test();
  endtask

  initial begin
    rst_n = 1'b0;
    idle_beat();
    max_len = MAX_LEN_W'(MAX_LEN_RESET);
    rd_en = 1'b0;
    rd_addr = '0;
    rb_en = 1'b0;
    rb_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_prog = '0;
    tb_error_limit(1000000);
    $display("[tb_framer] starting");
    reset_block(5);

    test_reset_state();
    test_latency();
    test_throughput();
    test_max_len(64);
    test_max_len(65);
    test_max_len(127);
    test_max_len(128);
    test_max_len(MAX_LEN_RESET);
    test_exact_and_one_over();
    test_cut_mid_beat();
    test_cut_on_boundary();
    test_empty_packets();
    test_max_len_sampling();
    test_tlast_stall();
    test_random_mixed();
    test_reset_in_traffic();
    test_table_write_read();
    test_table_capture();

    $display("%0d passed, %0d failed", passed, failed);
    tb_exit(failed == 0 ? 0 : 1);
  end

endmodule
