// Payload merger testbench

module tb_merger;
  import gdp_pkg::*;
  import tb_merger_pkg::*;

  // The crossbar presents header beat 0 nine cycles after the offset push
  localparam int XBAR_DELAY = 9;
  localparam int MAX_REPORTS = 8;

  logic      clk;
  logic      rst_n;

  // DUT ports
  logic                  offset_push;
  logic [7:0]            offset;
  logic                  offset_full;
  logic                  s_tvalid;
  logic                  s_tready;
  logic [BEAT_W-1:0]     s_tdata;
  logic [BEAT_BYTES-1:0] s_tkeep;
  logic                  s_tlast;
  logic                  s_tuser;
  logic                  hdr_valid;
  hdr_beat_t             hdr;
  logic                  hdr_ready;
  logic                  beat_valid;
  out_beat_t             beat;
  logic                  beat_ready;
  logic                  idle;

  // Phase state
  merger_packet packets[$];
  int           phv_next;
  logic         phv_valid;
  xbar_beat_t   xbar_q[$];
  longint       xbar_avail[$];
  in_beat_t     stream_q[$];
  exp_beat_t    exp_q[$];
  int           frame_level;
  longint       cycle;
  int           phv_gap;
  int           hdr_gap;
  int           stream_gap;
  int           drain_gap;
  bit           serial;
  int           errors;
  int           reports;
  int           fires;
  longint       first_fire;
  longint       last_fire;
  int           packets_done;

  // Results
  int           passed;
  int           failed;
  int           count_seen[BEAT_BYTES+1];
  int           runt_seen;
  int           keep_seen;
  int           in_err_seen;
  int           direct_seen;
  int           carry_seen;
  int           next_id;

  gdp_payload_merger u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_test_enable (1'b0),
    .i_offset_push (offset_push),
    .i_offset      (offset),
    .o_offset_full (offset_full),
    .i_s_tvalid    (s_tvalid),
    .o_s_tready    (s_tready),
    .i_s_tdata     (s_tdata),
    .i_s_tkeep     (s_tkeep),
    .i_s_tlast     (s_tlast),
    .i_s_tuser     (s_tuser),
    .i_hdr_valid   (hdr_valid),
    .i_hdr         (hdr),
    .o_hdr_ready   (hdr_ready),
    .o_beat_valid  (beat_valid),
    .o_beat        (beat),
    .i_beat_ready  (beat_ready),
    .o_idle        (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Return 1 with a chance of (100 - gap) percent
  function automatic bit go(int gap);
    return $urandom_range(99) >= gap;
  endfunction

  function automatic void report(string text);
    errors++;
    if (reports < MAX_REPORTS) $display("  error: %s", text);
    reports++;

    // Stop at the first error when asked, for the planted-fault runs
    if ($test$plusargs("STOP_AT_FAIL")) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Push offsets the way the top does at each PHV handshake
  assign offset_push = phv_valid & ~offset_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      phv_valid <= 1'b0;
    end else begin
      bit pending;
      pending = phv_valid;
      if (phv_valid && !offset_full) begin
        merger_packet packet;
        packet = packets[phv_next];
        packet.push_cycle = cycle;
        foreach (packet.hdr_beats[k]) begin
          int delay;
          delay = XBAR_DELAY + k;
          xbar_q.push_back('{beat: packet.hdr_beats[k], packet: phv_next, index: k});
          xbar_avail.push_back(cycle + longint'(delay));
        end
        phv_next++;
        pending = 1'b0;
      end
      if (!pending) begin
        phv_valid <= 1'b0;
        if (phv_next < packets.size() && go(phv_gap) && (!serial || serial_ready())) begin
          phv_valid <= 1'b1;
          offset <= 8'(packets[phv_next].offset);
        end
      end
    end
  end

  // Start a packet only on an idle unit in serial mode
  function automatic bit serial_ready();
    return idle && !phv_valid && xbar_q.size() == 0 && !hdr_valid && exp_q.size() == stream_beats_left()
           && frame_level == 0;
  endfunction

  function automatic int stream_beats_left();
    int n;
    n = 0;
    for (int p = phv_next; p < packets.size(); p++) n += packets[p].exp_beats.size();
    return n;
  endfunction

  // Model crossbar with its X2 register
  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_valid <= 1'b0;
    end else if (!hdr_valid || hdr_ready) begin
      hdr_valid <= 1'b0;
      if (xbar_q.size() > 0 && xbar_avail[0] <= cycle + 1 && go(hdr_gap)) begin
        xbar_beat_t next;
        next = xbar_q.pop_front();
        void'(xbar_avail.pop_front());
        hdr <= next.beat;
        hdr_valid <= 1'b1;
        if (next.index == 0) packets[next.packet].hdr_first_cycle = cycle + 1;
      end
    end
  end

  // Packet buffer
  always @(posedge clk) begin
    if (!rst_n) begin
      s_tvalid <= 1'b0;
    end else if (!s_tvalid || s_tready) begin
      s_tvalid <= 1'b0;
      if (stream_q.size() > 0 && go(stream_gap)) begin
        in_beat_t next;
        next = stream_q.pop_front();
        s_tdata <= next.data;
        s_tkeep <= next.keep;
        s_tlast <= next.last;
        s_tuser <= next.user;
        s_tvalid <= 1'b1;
      end
    end
  end

  // Model framer with a two-entry buffer and a registered ready
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_level <= 0;
      beat_ready <= 1'b0;
    end else begin
      int level;
      level = frame_level;
      if (beat_valid && beat_ready) begin
        check_beat();
        level++;
      end
      if (level > 2) report("framer buffer overrun");
      if (level > 0 && go(drain_gap)) level--;
      frame_level <= level;
      beat_ready <= (level <= 1);
    end
  end

  // Compare one output beat with the model
  function automatic void check_beat();
    exp_beat_t exp;
    merger_packet packet;
    bit data_ok;

    if (fires == 0) first_fire = cycle;
    last_fire = cycle;
    fires++;

    if (exp_q.size() == 0) begin
      report($sformatf("unexpected beat count=%0d last=%0d", beat.count, beat.last));
      return;
    end
    exp = exp_q.pop_front();
    packet = packets[exp.packet];
    if (packet.out_first_cycle < 0) packet.out_first_cycle = cycle;

    data_ok = 1;
    for (int j = 0; j < exp.count; j++) begin
      if (beat.data[8*j+:8] !== exp.data[8*j+:8]) data_ok = 0;
    end
    if (!data_ok || beat.count !== COUNT_W'(exp.count) || beat.last !== exp.last || beat.err !== exp.err) begin
      report($sformatf("%s: beat %0d expected count=%0d last=%0d err=%02h, seen count=%0d last=%0d err=%02h%s",
                       packet.describe(), packet.exp_beats.size() - count_left(exp.packet) - 1,
                       exp.count, exp.last, exp.err, beat.count, beat.last, beat.err,
                       data_ok ? "" : ", data differs"));
    end

    if (beat.last) begin
      count_seen[beat.count]++;
      if (beat.err.runt) runt_seen++;
      if (beat.err.tkeep) keep_seen++;
      if (beat.err.in_err) in_err_seen++;
      if (packet.hdr_len < packet.offset % BEAT_BYTES) direct_seen++;
      else carry_seen++;
      packets_done++;
      if (packets_done % 1000 == 0) $display("  %0d packets checked", packets_done);
    end
  endfunction

  function automatic int count_left(int id);
    int n;
    n = 0;
    foreach (exp_q[i]) if (exp_q[i].packet == id) n++;
    return n;
  endfunction

  // Packet makers

  function automatic err_t random_ctrl_err();
    err_t err;
    err = '0;
    if ($urandom_range(7) == 0) begin
      err.hdr_over = 1'($urandom);
      err.udp_zero = 1'($urandom);
      err.len_wrap = 1'($urandom);
      err.no_prog = 1'($urandom);
    end
    return err;
  endfunction

  function automatic merger_packet make(int unsigned hdr_len, int unsigned offset, int unsigned in_len,
                                        keep_fault_e fault = KEEP_CLEAN, bit user_last = 0,
                                        bit user_middle = 0);
    merger_packet packet;
    if (in_len == 0) in_len = 1;
    if (fault == KEEP_BAD_MIDDLE && in_len <= BEAT_BYTES) in_len = BEAT_BYTES + 1 + $urandom_range(63);
    packet = new(next_id, hdr_len, offset, in_len, fault, user_last, user_middle, random_ctrl_err());
    next_id++;
    return packet;
  endfunction

  function automatic int unsigned pick(int unsigned list[]);
    return list[$urandom_range(list.size() - 1)];
  endfunction

  // Input length with a bias toward short packets and beat edges
  function automatic int unsigned random_len(int unsigned low, int unsigned high);
    case ($urandom_range(9))
      0: return high;
      1: return low;
      2, 3: return low + $urandom_range((high - low < 600) ? high - low : 600);
      4: begin
        int unsigned len;
        len = BEAT_BYTES * (1 + $urandom_range(high / BEAT_BYTES - 1)) + $urandom_range(2) - 1;
        return (len < low) ? low : (len > high) ? high : len;
      end
      default: return low + $urandom_range((high - low < 300) ? high - low : 300);
    endcase
  endfunction

  // Phase runner

  task automatic run_phase(string name, merger_packet list[$], int gap, int drain, bit serial_mode = 0,
                           bit check_idle = 0, bit check_latency = 0);
    longint limit;
    longint start;
    int total_beats;
    bit ok;

    $display("phase %s: %0d packets, gap %0d%%, drain stall %0d%%", name, list.size(), gap, drain);

    // Load the phase under reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    packets = list;
    phv_next = 0;
    xbar_q.delete();
    xbar_avail.delete();
    stream_q.delete();
    exp_q.delete();
    total_beats = 0;
    foreach (packets[p]) begin
      packets[p].id = p;
      foreach (packets[p].in_beats[b]) stream_q.push_back(packets[p].in_beats[b]);
      foreach (packets[p].exp_beats[b]) begin
        exp_beat_t exp;
        exp = packets[p].exp_beats[b];
        exp.packet = p;
        exp_q.push_back(exp);
        total_beats++;
      end
    end
    phv_gap = gap;
    hdr_gap = gap;
    stream_gap = gap;
    drain_gap = drain;
    serial = serial_mode;
    errors = 0;
    reports = 0;
    fires = 0;
    packets_done = 0;
    rst_n = 1'b1;

    // Run until every beat is back
    start = cycle;
    total_beats += list.size();
    limit = 64 * longint'(total_beats) + 2000;
    while (exp_q.size() > 0 && cycle - start < limit) @(negedge clk);
    if (exp_q.size() > 0) begin
      report($sformatf("timeout with %0d beats outstanding, next from %s", exp_q.size(),
                       packets[exp_q[0].packet].describe()));
    end

    // Let the unit settle and check that it is empty
    repeat (4) @(negedge clk);
    if (!idle) report("unit not idle after the phase");
    if (stream_q.size() > 0 || s_tvalid) report("payload beats left unread");

    if (check_idle) begin
      longint idle_cycles;
      idle_cycles = last_fire - first_fire + 1 - longint'(fires);
      $display("  %0d beats in %0d cycles, %0d idle", fires, last_fire - first_fire + 1, idle_cycles);
      if (idle_cycles != 0) report($sformatf("%0d idle output cycles", idle_cycles));
    end

    if (check_latency) begin
      foreach (packets[p]) begin
        if (packets[p].hdr_first_cycle != packets[p].push_cycle + longint'(XBAR_DELAY)
            || packets[p].out_first_cycle != packets[p].hdr_first_cycle) begin
          report($sformatf("%s: offset push %0d, header beat %0d, first output beat %0d",
                           packets[p].describe(), packets[p].push_cycle, packets[p].hdr_first_cycle,
                           packets[p].out_first_cycle));
        end
      end
    end

    ok = (errors == 0);
    if (ok) passed++;
    else failed++;
    $display("phase %s: %s (%0d beats, %0d errors)", name, ok ? "PASS" : "FAIL", fires, errors);
  endtask

  // Phases

  int unsigned p_list[] = '{0, 1, 63, 64, 65, 127, 128, 191, 192, 255};
  int unsigned h_list[] = '{0, 1, 63, 64, 65, 128, 192};

  task automatic phase_latency();
    merger_packet list[$];
    foreach (p_list[i]) begin
      foreach (h_list[j]) begin
        list.push_back(make(h_list[j], p_list[i], p_list[i] + 1 + $urandom_range(200)));
      end
      list.push_back(make(0, p_list[i], p_list[i]));
      if (p_list[i] > 0) list.push_back(make(64, p_list[i], p_list[i] - 1));
    end
    run_phase("latency", list, 0, 0, 1, 0, 1);
  endtask

  task automatic phase_corner_grid();
    merger_packet list[$];
    foreach (p_list[i]) begin
      foreach (h_list[j]) begin
        int unsigned p;
        int unsigned h;
        p = p_list[i];
        h = h_list[j];
        if (p > 0) list.push_back(make(h, p, p - 1));
        list.push_back(make(h, p, p));
        list.push_back(make(h, p, p + 1));
        list.push_back(make(h, p, p + 63));
        list.push_back(make(h, p, p + 64));
        list.push_back(make(h, p, p + 65));
        list.push_back(make(h, p, p + 2 + $urandom_range(400)));
      end
    end
    list.shuffle();
    run_phase("corner_grid", list, 30, 30);
  endtask

  task automatic phase_last_counts();
    merger_packet list[$];
    for (int count = 1; count <= BEAT_BYTES; count++) begin
      repeat (6) begin
        int unsigned h;
        int unsigned p;
        int unsigned rest;
        h = $urandom_range(MAX_HDR_BYTES);
        p = $urandom_range(255);
        rest = (count - h % BEAT_BYTES + BEAT_BYTES) % BEAT_BYTES + BEAT_BYTES * $urandom_range(3);
        if (h + rest == 0) rest = BEAT_BYTES;
        list.push_back(make(h, p, p + rest));
      end
    end
    list.shuffle();
    run_phase("last_counts", list, 20, 20);
  endtask

  task automatic phase_runts();
    merger_packet list[$];
    repeat (40) begin
      int unsigned p;
      int unsigned h;
      h = pick(h_list);
      p = 65 + $urandom_range(190);
      // End inside a dropped beat, on a beat edge, just short, and exactly at P
      list.push_back(make(h, p, 1 + $urandom_range(p / BEAT_BYTES * BEAT_BYTES - 1)));
      list.push_back(make(h, p, p / BEAT_BYTES * BEAT_BYTES));
      list.push_back(make(h, p, p - 1));
      list.push_back(make(h, p, p));
      list.push_back(make(h, p / BEAT_BYTES * BEAT_BYTES, p / BEAT_BYTES * BEAT_BYTES));
      list.push_back(make(h, $urandom_range(1, 63), 1 + $urandom_range(62)));
    end
    list.shuffle();
    run_phase("runts", list, 25, 25);
  endtask

  task automatic phase_keep_faults();
    merger_packet list[$];
    repeat (60) begin
      int unsigned p;
      int unsigned h;
      h = $urandom_range(MAX_HDR_BYTES);
      p = $urandom_range(255);
      list.push_back(make(h, p, random_len(1, 700), KEEP_BAD_MIDDLE));
      list.push_back(make(h, p, random_len(1, 700), KEEP_GAP_LAST));
      list.push_back(make(h, p, random_len(1, 700), KEEP_ZERO_LAST));
      list.push_back(make(h, p, p + random_len(1, 200), KEEP_ZERO_LAST));
    end
    list.shuffle();
    run_phase("keep_faults", list, 25, 25);
  endtask

  task automatic phase_tuser();
    merger_packet list[$];
    repeat (60) begin
      int unsigned p;
      int unsigned h;
      h = $urandom_range(MAX_HDR_BYTES);
      p = $urandom_range(255);
      list.push_back(make(h, p, random_len(1, 700), KEEP_CLEAN, 1, 0));
      list.push_back(make(h, p, random_len(65, 700), KEEP_CLEAN, 0, 1));
      list.push_back(make(h, p, random_len(1, 700), KEEP_CLEAN, 1, 1));
    end
    list.shuffle();
    run_phase("tuser", list, 25, 25);
  endtask

  task automatic phase_zero_length();
    merger_packet list[$];
    repeat (60) begin
      int unsigned p;
      p = $urandom_range(255);
      list.push_back(make(0, p, p));
      if (p > 0) list.push_back(make(0, p, 1 + $urandom_range(p - 1)));
      list.push_back(make($urandom_range(MAX_HDR_BYTES), $urandom_range(255), random_len(1, 400)));
    end
    list.shuffle();
    run_phase("zero_length", list, 10, 10);
    list.delete();
    repeat (100) begin
      int unsigned p;
      p = $urandom_range(255);
      list.push_back(make(0, p, p));
    end
    run_phase("zero_length_back_to_back", list, 0, 0);
  endtask

  task automatic phase_boundary_headers();
    merger_packet list[$];
    repeat (80) begin
      int unsigned h;
      int unsigned p;
      h = BEAT_BYTES * $urandom_range(1, 3);
      p = ($urandom_range(1) == 0) ? BEAT_BYTES * $urandom_range(3) : $urandom_range(255);
      list.push_back(make(h, p, p));
      list.push_back(make(h, p, p + 1 + $urandom_range(130)));
      if (p > 0) list.push_back(make(h, p, 1 + $urandom_range(p - 1)));
    end
    list.shuffle();
    run_phase("boundary_headers", list, 20, 20);
    run_phase("boundary_headers_no_gaps", list, 0, 0);
  endtask

  task automatic phase_random(string name, int count, int gap, int drain);
    merger_packet list[$];
    repeat (count) begin
      int unsigned h;
      int unsigned p;
      int unsigned len;
      keep_fault_e fault;
      h = ($urandom_range(3) == 0) ? pick(h_list) : $urandom_range(MAX_HDR_BYTES);
      p = ($urandom_range(3) == 0) ? pick(p_list) : $urandom_range(255);
      case ($urandom_range(19))
        0: len = 1 + $urandom_range(p);
        1: len = p;
        2: len = random_len(64, 9216);
        default: len = p + random_len(1, 700);
      endcase
      fault = ($urandom_range(19) == 0) ? keep_fault_e'($urandom_range(1, 3)) : KEEP_CLEAN;
      list.push_back(make(h, p, len, fault, $urandom_range(19) == 0, $urandom_range(19) == 0));
    end
    run_phase(name, list, gap, drain);
  endtask

  // Back-to-back packets with H >= P and at most 128 bytes of growth
  task automatic phase_throughput(string name, int count, int unsigned low, int unsigned high,
                                  bit drop_only = 0);
    merger_packet list[$];
    repeat (count) begin
      int unsigned len;
      int unsigned p;
      int unsigned h;
      int unsigned h_max;
      len = (low == high) ? low : random_len(low, high);
      if (drop_only) p = BEAT_BYTES * $urandom_range(1, 3) - $urandom_range(1) * $urandom_range(63);
      else p = $urandom_range((len < MAX_HDR_BYTES) ? len : MAX_HDR_BYTES);
      if (p > len) p = len;
      h_max = (p + 128 < MAX_HDR_BYTES) ? p + 128 : MAX_HDR_BYTES;
      case ($urandom_range(3))
        0: h = p;
        1: h = h_max;
        default: h = $urandom_range(p, h_max);
      endcase
      list.push_back(make(h, p, len));
    end
    run_phase(name, list, 0, 0, 0, 1);
  endtask

  task automatic phase_coverage();
    int missing;
    missing = 0;
    $display("phase coverage: last-beat counts, modes and stream causes");
    for (int count = 0; count <= BEAT_BYTES; count++) begin
      if (count_seen[count] == 0) begin
        $display("  error: no last beat with count %0d", count);
        missing++;
      end
    end
    if (direct_seen == 0 || carry_seen == 0) begin
      $display("  error: H < P mod 64 seen %0d times, H >= P mod 64 seen %0d times", direct_seen,
               carry_seen);
      missing++;
    end
    if (runt_seen == 0 || keep_seen == 0 || in_err_seen == 0) begin
      $display("  error: runt %0d, tkeep %0d, in_err %0d", runt_seen, keep_seen, in_err_seen);
      missing++;
    end
    $display("  H < P mod 64: %0d packets, H >= P mod 64: %0d packets", direct_seen, carry_seen);
    $display("  runt %0d, tkeep %0d, in_err %0d", runt_seen, keep_seen, in_err_seen);
    if (missing == 0) passed++;
    else failed++;
    $display("phase coverage: %s", (missing == 0) ? "PASS" : "FAIL");
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    next_id = 0;
    phv_valid = 1'b0;
    offset = '0;
    hdr = '0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = 1'b0;
    s_tuser = 1'b0;
    void'($urandom(1));
    repeat (2) @(negedge clk);

    phase_latency();
    phase_corner_grid();
    phase_last_counts();
    phase_runts();
    phase_keep_faults();
    phase_tuser();
    phase_zero_length();
    phase_boundary_headers();
    phase_random("random_light", 2000, 10, 10);
    phase_random("random_heavy", 2000, 50, 50);
    phase_random("random_no_gaps", 1000, 0, 0);
    phase_throughput("throughput_64_byte", 500, 64, 64);
    phase_throughput("throughput_mixed", 400, 64, 9216);
    phase_throughput("throughput_dropped_beats", 400, 64, 1500, 1);
    phase_coverage();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_merger failed");
    $finish;
  end

endmodule
