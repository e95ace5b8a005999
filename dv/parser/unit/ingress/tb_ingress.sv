// Parser ingress unit testbench

module tb_ingress;
  import gdp_pkg::*;
  import gdp_prs_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int BUSY_LEN = 24;
  localparam int MAX_REPORTS = 30;
  localparam int CASE_LIMIT = 200000;
  localparam int RANDOM_PACKETS = 400;
  localparam int WIRE_FRAMES = 300;
  localparam real WIRE_BYTES_PER_CYCLE = 100.0e9 / 8.0 / 320.0e6;
  localparam int WIRE_OVERHEAD = 20;
  localparam int SWEEP_FIRST = 64;
  localparam int SWEEP_LAST = 300;
  localparam int JUMBO_LEN = 9216;
  localparam int TRACE_FRAMES = 8;
  localparam int BURST_PACKETS = 40;
  localparam int BURST_FILL = 6;

  // One beat on the input, offered no earlier than its cycle and its gap after the beat before
  typedef struct {
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
    logic                  user;
    int                    gap;
    longint                at;
  } tb_beat_t;

  // Window, length and flags the specification gives for one packet
  typedef struct {
    int               id;
    logic [WIN_W-1:0] win;
    int               pkt_len;
    bit               longer;
    bit               upstream;
    longint           w_cycle;
  } tb_window_t;

  logic                        clk = 1'b0;
  logic                        rst_n;
  logic                        s_tvalid;
  logic                        s_tready;
  logic       [    BEAT_W-1:0] s_tdata;
  logic       [BEAT_BYTES-1:0] s_tkeep;
  logic                        s_tlast;
  logic                        s_tuser;
  logic                        m_tvalid;
  logic                        m_tready;
  logic       [    BEAT_W-1:0] m_tdata;
  logic       [BEAT_BYTES-1:0] m_tkeep;
  logic                        m_tlast;
  logic                        m_tuser;
  logic                        enable;
  start_t                      start;
  logic       [PROG_IDX_W-1:0] default_prog;
  logic       [PROG_IDX_W-1:0] error_prog;
  logic                        advance;
  logic       [NUM_STAGES-1:0] stage_busy;
  logic                        extract_busy;
  logic                        csum_busy;
  logic       [   PHASE_W-1:0] phase;
  logic       [     WIN_W-1:0] win;
  logic                        win_valid;
  parse_t                      init;
  logic                        idle;
  logic                        old_gen;
  logic                        pkt_in;

  // Stimulus and expected values
  tb_beat_t                    send_q        [$];
  tb_beat_t                    out_q         [$];
  tb_beat_t                    pkt_beats     [$];
  tb_window_t                  win_q         [$];
  bit                          offering;
  longint                      last_accept;
  longint                      cycle;
  int                          next_id;

  // Pipeline model
  longint                      busy_until;
  longint                      prev_turn;
  bit                          prev_turn_x;
  bit                          have_prev;
  bit                          x_pending;
  parse_t                      x_init;
  int                          init_takes;
  int                          handoffs;

  // Case controls
  bit                          trace_on;
  longint                      trace_base;
  int                          ready_percent;
  int                          stall_percent;
  bit                          check_turns;
  bit                          random_start;

  // Results
  int                          errors;
  int                          reports;
  int                          stalls;
  int                          num_passed;
  int                          num_failed;
  longint                      handoff_cycles[$];
  longint                      accept_cycles [$];
  longint                      first_offer;

  gdp_prs_ingress dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_test_enable (1'b0),
      .i_s_tvalid    (s_tvalid),
      .o_s_tready    (s_tready),
      .i_s_tdata     (s_tdata),
      .i_s_tkeep     (s_tkeep),
      .i_s_tlast     (s_tlast),
      .i_s_tuser     (s_tuser),
      .o_m_tvalid    (m_tvalid),
      .i_m_tready    (m_tready),
      .o_m_tdata     (m_tdata),
      .o_m_tkeep     (m_tkeep),
      .o_m_tlast     (m_tlast),
      .o_m_tuser     (m_tuser),
      .i_enable      (enable),
      .i_start       (start),
      .i_default_prog(default_prog),
      .i_error_prog  (error_prog),
      .i_advance     (advance),
      .i_stage_busy  (stage_busy),
      .i_extract_busy(extract_busy),
      .i_csum_busy   (csum_busy),
      .o_phase       (phase),
      .o_win         (win),
      .o_win_valid   (win_valid),
      .o_init        (init),
      .o_idle        (idle),
      .o_old_gen     (old_gen),
      .o_pkt_in      (pkt_in)
  );

  always #HALF_PERIOD clk = ~clk;

  // Report one mismatch
  function automatic void fail(string text);
    errors++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("  FAIL cycle %0d: %s", cycle, text);
    end
  endfunction

  // Count the kept lanes of a last beat, one when none is set
  function automatic int last_bytes(logic [BEAT_BYTES-1:0] keep);
    int count = $countones(keep);
    return (count == 0) ? 1 : count;
  endfunction

  // Build the window, length, longer flag and UPSTREAM from the window beats
  function automatic tb_window_t make_window(tb_beat_t beats[$]);
    tb_window_t result;
    result.win = '0;
    result.pkt_len = 0;
    result.longer = 1'b0;
    result.upstream = 1'b0;
    foreach (beats[i]) begin
      int count = beats[i].last ? last_bytes(beats[i].keep) : BEAT_BYTES;
      for (int lane = 0; lane < count; lane++) begin
        result.win[8*(BEAT_BYTES*i+lane)+:8] = beats[i].data[8*lane+:8];
      end
      result.pkt_len += count;
      if (beats[i].last) begin
        bit contiguous = 1'b0;
        for (int n = 1; n <= BEAT_BYTES; n++) begin
          if (beats[i].keep == (BEAT_BYTES'(1) << n) - 1'b1) contiguous = 1'b1;
        end
        if (beats[i].keep == '1) contiguous = 1'b1;
        if (beats[i].user || !contiguous) result.upstream = 1'b1;
      end else if (beats[i].keep != '1) begin
        result.upstream = 1'b1;
      end
    end
    result.longer = !beats[beats.size()-1].last;
    return result;
  endfunction

  // Give the initial state the specification asks for
  function automatic parse_t make_init(tb_window_t packet);
    parse_t state = '0;
    state.valid = 1'b1;
    state.gen = start.gen;
    state.state = start.state;
    state.off = start.off;
    state.pkt_len = PKT_LEN_W'(packet.pkt_len);
    state.longer = packet.longer;
    state.cause.upstream = packet.upstream;
    state.prog = default_prog;
    state.err_prog = error_prog;
    return state;
  endfunction

  // Find the spec's turn, the first free one at or after W + 2 with the pipeline model's grid
  function automatic longint spec_turn(longint w_cycle, output bit x_turn);
    longint candidate = w_cycle + 2;
    if (have_prev && candidate <= prev_turn) candidate = prev_turn + 1;
    forever begin
      bit running = have_prev && (candidate <= prev_turn + BUSY_LEN);
      if (!running) begin
        x_turn = 1'b1;
        return candidate;
      end
      if ((candidate - prev_turn) % 2 == 0) begin
        x_turn = prev_turn_x ^ ((candidate - prev_turn) % 4 == 2);
        return candidate;
      end
      candidate++;
    end
  endfunction

  // Check every output at the clock edge, then move the model
  tb_beat_t   out_expected;
  tb_beat_t   in_beat;
  tb_window_t in_packet;
  tb_window_t handoff_packet;
  parse_t     expected_init;
  bit         x_turn;
  bit         spec_x;
  longint     expected_turn;

  always @(posedge clk) begin
    if (s_tvalid && s_tready && accept_cycles.size() == 0) trace_base = cycle;
    if (trace_on && accept_cycles.size() + (s_tvalid && s_tready) > 0) begin
      $display(
          "    cycle %0d: in %0d/%0d%s skid %0d out %0d full %b fill %0d send %0d phase %0d win_valid %0d init %0d",
          cycle - trace_base, s_tvalid, s_tready, (s_tvalid && s_tlast) ? " last" : "     ",
          dut.level_r, m_tvalid, dut.full_r, dut.fill_sel_r, dut.send_sel_r, phase, win_valid,
          init.valid);
    end
    if (rst_n) begin
      // Forwarded beats
      if (m_tvalid && m_tready) begin
        if (out_q.size() == 0) begin
          fail("output beat with none expected");
        end else begin
          out_expected = out_q.pop_front();
          if (m_tdata !== out_expected.data || m_tkeep !== out_expected.keep ||
              m_tlast !== out_expected.last || m_tuser !== out_expected.user) begin
            fail("output beat differs from the input beat");
          end
        end
      end

      // Old generation of the held X state
      if (old_gen !== (x_pending && (x_init.gen != start.gen))) begin
        fail("o_old_gen differs from the held X state's generation");
      end

      // Initial state
      if (init.valid) begin
        if (phase == PH_X_STATE) begin
          if (!x_pending) fail("X initial state without an X hand-off");
          else if (init !== x_init) fail("X initial state differs");
          if (advance) begin
            x_pending = 1'b0;
            init_takes++;
          end
        end else if (!(phase == PH_Y_HANDOFF && win_valid)) begin
          fail($sformatf("initial state valid in phase %0d without a Y hand-off", phase));
        end
      end else if (x_pending && phase == PH_X_STATE) begin
        fail("X initial state missing in phase 3");
      end

      // Window hand-off
      if (win_valid && advance) begin
        if (win_q.size() == 0) begin
          fail("hand-off with no complete window expected");
        end else begin
          handoff_packet = win_q.pop_front();
          expected_init = make_init(handoff_packet);
          x_turn = (phase == PH_X_WINDOW);
          handoffs++;
          handoff_cycles.push_back(cycle);
          if (win !== handoff_packet.win) begin
            fail($sformatf("packet %0d window differs", handoff_packet.id));
          end
          if (check_turns) begin
            expected_turn = spec_turn(handoff_packet.w_cycle, spec_x);
            if (cycle != expected_turn || x_turn != spec_x) begin
              fail($sformatf(
                   "packet %0d W %0d: turn at %0d (%s), expected %0d (%s)",
                   handoff_packet.id,
                   handoff_packet.w_cycle,
                   cycle,
                   x_turn ? "X" : "Y",
                   expected_turn,
                   spec_x ? "X" : "Y"
                   ));
            end
          end
          if (x_turn) begin
            if (x_pending) fail("X hand-off while the last X state is still held");
            x_pending = 1'b1;
            x_init = expected_init;
          end else begin
            if (init !== expected_init) begin
              fail($sformatf("packet %0d Y initial state differs", handoff_packet.id));
            end
            init_takes++;
          end
          have_prev   = 1'b1;
          prev_turn   = cycle;
          prev_turn_x = x_turn;
          busy_until  = cycle + BUSY_LEN;
        end
      end
      if (win_valid && !(phase == PH_X_WINDOW || phase == PH_Y_HANDOFF)) begin
        fail("window offered outside phases 2 and 0");
      end

      // Stalls hold the model's pipeline too
      if (!advance) busy_until++;

      // Input handshake
      if (s_tvalid && first_offer < 0) first_offer = cycle;
      if (s_tvalid && !s_tready) stalls++;
      if (pkt_in !== (s_tvalid && s_tready && pkt_beats.size() == 0)) fail("o_pkt_in wrong");
      if (s_tvalid && s_tready) begin
        in_beat = send_q.pop_front();
        accept_cycles.push_back(cycle);
        offering = 1'b0;
        last_accept = cycle;
        out_q.push_back(in_beat);
        pkt_beats.push_back(in_beat);
        if (pkt_beats.size() <= WIN_BEATS && (in_beat.last || pkt_beats.size() == WIN_BEATS)) begin
          in_packet = make_window(pkt_beats);
          in_packet.id = next_id;
          in_packet.w_cycle = cycle;
          win_q.push_back(in_packet);
        end
        if (in_beat.last) begin
          pkt_beats.delete();
          next_id++;
        end
      end
    end else begin
      if (s_tready !== 1'b0 || m_tvalid !== 1'b0) fail("handshake output high in reset");
    end
    cycle++;
  end

  // Drive the inputs for the next edge
  always @(negedge clk) begin
    stage_busy <= '0;
    stage_busy[0] <= (cycle <= busy_until);
    extract_busy <= 1'b0;
    csum_busy <= 1'b0;
    advance <= !((cycle <= busy_until) && ($urandom_range(99) < stall_percent));
    m_tready <= ($urandom_range(99) < ready_percent);
    if (random_start) begin
      start <= start_t'($urandom());
      default_prog <= PROG_IDX_W'($urandom());
      error_prog <= PROG_IDX_W'($urandom());
    end
    if (!offering && send_q.size() > 0 && rst_n) begin
      if (cycle >= send_q[0].at && cycle >= last_accept + 1 + send_q[0].gap) begin
        offering = 1'b1;
        s_tdata <= send_q[0].data;
        s_tkeep <= send_q[0].keep;
        s_tlast <= send_q[0].last;
        s_tuser <= send_q[0].user;
      end
    end
    s_tvalid <= offering;
  end

  // Queue one packet of beats with a chosen last-beat tkeep
  function automatic void queue_packet(int num_beats, logic [BEAT_BYTES-1:0] last_keep, bit user,
                                       int gap, longint at = 0);
    for (int i = 0; i < num_beats; i++) begin
      tb_beat_t beat;
      for (int word = 0; word < BEAT_W / 32; word++) beat.data[32*word+:32] = $urandom();
      beat.last = (i == num_beats - 1);
      beat.keep = beat.last ? last_keep : '1;
      beat.user = beat.last ? user : 1'($urandom());
      beat.gap  = (i == 0) ? gap : 0;
      beat.at   = at;
      send_q.push_back(beat);
    end
  endfunction

  // Pick a last-beat tkeep, mostly contiguous
  function automatic logic [BEAT_BYTES-1:0] random_keep();
    int pick = $urandom_range(99);
    if (pick < 70) return (BEAT_BYTES'(1) << $urandom_range(BEAT_BYTES - 1, 1)) - 1'b1;
    if (pick < 80) return '1;
    if (pick < 88) return '0;
    return {$urandom(), $urandom()};
  endfunction

  // Queue a random packet, sometimes with a broken non-last beat
  function automatic void queue_random(int max_gap);
    int num_beats = $urandom_range(99) < 50 ? $urandom_range(2, 1) : $urandom_range(9, 1);
    int first = send_q.size();
    queue_packet(num_beats, random_keep(), $urandom_range(99) < 15, $urandom_range(max_gap));
    if (num_beats > 1 && $urandom_range(99) < 10) begin
      send_q[first+$urandom_range(num_beats-2)].keep[$urandom_range(BEAT_BYTES-1)] = 1'b0;
    end
  endfunction

  // Reset the block and the model
  task automatic reset_block();
    rst_n = 1'b0;
    send_q.delete();
    out_q.delete();
    pkt_beats.delete();
    win_q.delete();
    offering   = 1'b0;
    have_prev  = 1'b0;
    x_pending  = 1'b0;
    busy_until = -1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    last_accept = cycle;
  endtask

  // Wait for the traffic to drain and close the case
  task automatic finish_case(string name, bit no_stall = 1'b0);
    longint limit = cycle + CASE_LIMIT;
    while ((send_q.size() > 0 || out_q.size() > 0 || win_q.size() > 0 || x_pending ||
            !idle) && cycle < limit) begin
      @(posedge clk);
    end
    if (cycle >= limit) fail("time-out with traffic left");
    if (no_stall && stalls != 0) fail($sformatf("%0d input stall cycles at wire pacing", stalls));
    if (errors == 0) begin
      num_passed++;
      $display("PASS %s", name);
    end else begin
      num_failed++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
  endtask

  // Start a case with fresh counters
  task automatic begin_case(string name, int ready, int stall, bit turns);
    $display("case %s", name);
    errors = 0;
    reports = 0;
    stalls = 0;
    handoffs = 0;
    init_takes = 0;
    ready_percent = ready;
    stall_percent = stall;
    check_turns = turns;
    handoff_cycles.delete();
    accept_cycles.delete();
    first_offer = -1;
    @(negedge clk);
  endtask

  // Print the accept and hand-off cycles from the first accept on
  task automatic print_trace(int count);
    string  text = "    accepted:";
    longint base = accept_cycles[0];
    for (int i = 0; i < count && i < accept_cycles.size(); i++) begin
      text = {text, $sformatf(" %0d", accept_cycles[i] - base)};
    end
    $display("%s", text);
    text = "    hand-off:";
    for (int i = 0; i < count && i < handoff_cycles.size(); i++) begin
      text = {text, $sformatf(" %0d", handoff_cycles[i] - base)};
    end
    $display("%s", text);
  endtask

  // Queue frames at 100GbE wire pacing, the first one starting offset bytes into the wire
  function automatic void queue_wire(int lengths[$], int offset = 0);
    longint base = cycle + 4;
    longint wire_bytes = offset;
    foreach (lengths[k]) begin
      int length = lengths[k];
      int num_beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
      int tail = length - BEAT_BYTES * (num_beats - 1);
      for (int i = 0; i < num_beats; i++) begin
        tb_beat_t beat;
        longint   end_byte = wire_bytes + ((i == num_beats - 1) ? length : BEAT_BYTES * (i + 1));
        for (int word = 0; word < BEAT_W / 32; word++) beat.data[32*word+:32] = $urandom();
        beat.last = (i == num_beats - 1);
        beat.keep = beat.last ? (BEAT_BYTES'(1) << tail) - 1'b1 : '1;
        if (tail == BEAT_BYTES && beat.last) beat.keep = '1;
        beat.user = 1'b0;
        beat.gap  = 0;
        beat.at   = base + longint'($ceil(real'(end_byte) / WIRE_BYTES_PER_CYCLE));
        send_q.push_back(beat);
      end
      wire_bytes += length + WIRE_OVERHEAD;
    end
  endfunction

  // Run frames of one length at wire pacing and expect no input stall
  task automatic run_wire(string name, int length, int frames, int offset);
    int lengths[$];
    begin_case(name, 100, 0, 1'b1);
    $display("    %0d frames, wire offset %0d bytes", frames, offset);
    for (int k = 0; k < frames; k++) lengths.push_back(length);
    queue_wire(lengths, offset);
    finish_case(name, 1'b1);
    repeat (40) @(negedge clk);
  endtask

  initial begin
    int lengths[$];
    string name;
    int unsigned seed;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ingress: seed %0d", seed);

    rst_n = 1'b0;
    trace_on = 1'b0;
    trace_base = 0;
    enable = 1'b1;
    start = '0;
    default_prog = 4'd3;
    error_prog = 4'd9;
    random_start = 1'b1;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = 1'b0;
    s_tuser = 1'b0;
    cycle = 0;
    next_id = 0;
    num_passed = 0;
    num_failed = 0;
    ready_percent = 100;
    stall_percent = 0;
    reset_block();

    // Idle block, one packet at a time
    for (int beats = 1; beats <= 6; beats++) begin
      name = $sformatf("idle_%0d_beats", beats);
      begin_case(name, 100, 0, 1'b1);
      trace_on = (beats == 1);
      queue_packet(beats, random_keep(), 1'b0, 1);
      queue_packet(beats, '1, 1'b1, 40);
      repeat (8) @(negedge clk);
      trace_on = 1'b0;
      finish_case(name);
      print_trace(2 * beats);
      repeat (40) @(negedge clk);
    end

    // Single-beat packets back to back
    begin_case("burst_single_beat", 100, 0, 1'b1);
    trace_on = 1'b1;
    for (int i = 0; i < BURST_PACKETS; i++) queue_packet(1, random_keep(), 1'b0, 0);
    repeat (14) @(negedge clk);
    trace_on = 1'b0;
    finish_case("burst_single_beat");
    print_trace(12);
    if (handoff_cycles.size() != BURST_PACKETS ||
        handoff_cycles[BURST_PACKETS-1] - handoff_cycles[0] != 2 * (BURST_PACKETS - 1)) begin
      num_failed++;
      $display("FAIL burst_single_beat_rate: %0d hand-offs in %0d cycles, expected %0d in %0d",
               handoff_cycles.size(),
               handoff_cycles.size() > 0 ? handoff_cycles[$] - handoff_cycles[0] : 0,
               BURST_PACKETS, 2 * (BURST_PACKETS - 1));
    end else begin
      num_passed++;
      $display("PASS burst_single_beat_rate");
    end

    // Check each first beat against one per cycle for six packets, then one every two cycles
    errors  = 0;
    reports = 0;
    if (accept_cycles.size() != BURST_PACKETS) begin
      fail($sformatf("%0d first beats accepted, expected %0d", accept_cycles.size(), BURST_PACKETS
           ));
    end
    if (accept_cycles.size() > 0 && accept_cycles[0] != first_offer) begin
      fail($sformatf(
           "first packet accepted %0d cycles after it was offered", accept_cycles[0] - first_offer
           ));
    end
    foreach (accept_cycles[i]) begin
      longint expected;
      expected = (i < BURST_FILL) ? i : (BURST_FILL - 1) + 2 * (i - BURST_FILL + 1);
      if (accept_cycles[i] - accept_cycles[0] != expected) begin
        fail($sformatf(
             "packet %0d of the burst accepted at +%0d, expected +%0d",
             i,
             accept_cycles[i] - accept_cycles[0],
             expected
             ));
      end
    end
    if (errors == 0) begin
      num_passed++;
      $display("PASS burst_single_beat_accept");
    end else begin
      num_failed++;
      $display("FAIL burst_single_beat_accept (%0d mismatches)", errors);
    end
    repeat (40) @(negedge clk);

    // Random traffic with the turn rule checked
    for (int run = 0; run < 3; run++) begin
      name = $sformatf("random_turns_%0d", run);
      begin_case(name, 100, 0, 1'b1);
      for (int i = 0; i < RANDOM_PACKETS; i++) queue_random(run == 0 ? 0 : 3);
      finish_case(name);
      repeat (40) @(negedge clk);
    end

    // Random traffic with output back-pressure and pipeline stalls
    for (int run = 0; run < 3; run++) begin
      name = $sformatf("random_stalls_%0d", run);
      begin_case(name, 60, 20, 1'b0);
      for (int i = 0; i < RANDOM_PACKETS; i++) queue_random(run);
      finish_case(name);
      repeat (40) @(negedge clk);
    end

    // CTRL.ENABLE holds first beats and lets a started packet finish
    begin_case("enable", 100, 0, 1'b0);
    enable = 1'b0;
    @(negedge clk);
    queue_packet(8, '1, 1'b0, 0);
    repeat (20) @(negedge clk);
    if (out_q.size() != 0 || send_q.size() != 8) fail("first beat accepted while disabled");
    enable = 1'b1;
    repeat (3) @(negedge clk);
    enable = 1'b0;
    if (send_q.size() == 8) fail("first beat not accepted while enabled");
    repeat (30) @(negedge clk);
    if (send_q.size() != 0) fail("started packet held by a cleared enable");
    queue_packet(2, '1, 1'b0, 0);
    repeat (20) @(negedge clk);
    if (send_q.size() != 2) fail("second packet accepted while disabled");
    enable = 1'b1;
    finish_case("enable");

    // Reset in the middle of traffic
    begin_case("reset_mid_traffic", 100, 0, 1'b0);
    for (int i = 0; i < 20; i++) queue_random(0);
    repeat (15) @(negedge clk);
    reset_block();
    for (int i = 0; i < 20; i++) queue_random(1);
    finish_case("reset_mid_traffic");
    repeat (10) @(negedge clk);

    // Wire pacing, no input stall expected with both outputs ready
    begin
      int wire_lengths[] = '{
          64,
          65,
          70,
          77,
          78,
          100,
          128,
          129,
          132,
          136,
          137,
          192,
          193,
          256,
          257,
          1500,
          9216
      };
      foreach (wire_lengths[i]) begin
        int frames = (wire_lengths[i] > 1000) ? 40 : WIRE_FRAMES;
        name = $sformatf("wire_%0d_bytes", wire_lengths[i]);
        begin_case(name, 100, 0, 1'b1);
        lengths.delete();
        for (int k = 0; k < frames; k++) lengths.push_back(wire_lengths[i]);
        queue_wire(lengths);
        finish_case(name, 1'b1);
        repeat (40) @(negedge clk);
      end
      begin_case("wire_mixed", 100, 0, 1'b1);
      lengths.delete();
      for (int k = 0; k < WIRE_FRAMES; k++) begin
        lengths.push_back($urandom_range(99) < 70 ? $urandom_range(300, 64) : $urandom_range(
                          9216, 64));
      end
      queue_wire(lengths);
      finish_case("wire_mixed", 1'b1);
      repeat (40) @(negedge clk);
    end

    // Every length from 64 to 300 bytes and jumbo frames, the wire shifted by a random offset
    for (int length = SWEEP_FIRST; length <= SWEEP_LAST; length++) begin
      run_wire($sformatf("wire_sweep_%0d_bytes", length), length, WIRE_FRAMES, $urandom_range(
               BEAT_BYTES - 1));
    end
    run_wire($sformatf("wire_sweep_%0d_bytes", JUMBO_LEN), JUMBO_LEN, 40, $urandom_range(
             BEAT_BYTES - 1));

    // Trace back-to-back 3-beat frames through the two buffers
    begin_case("wire_trace_132_bytes", 100, 0, 1'b1);
    trace_on = 1'b1;
    lengths.delete();
    for (int k = 0; k < TRACE_FRAMES; k++) lengths.push_back(132);
    queue_wire(lengths);
    finish_case("wire_trace_132_bytes", 1'b1);
    trace_on = 1'b0;
    print_trace(3 * TRACE_FRAMES);

    $display("tb_ingress: %0d cycles", cycle);
    $display("%0d passed, %0d failed", num_passed, num_failed);
    if (num_failed != 0) $fatal(1, "tb_ingress failed");
    $finish;
  end

endmodule
