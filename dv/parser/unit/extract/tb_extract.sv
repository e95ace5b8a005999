// Extraction unit testbench

module tb_extract;
  import gdp_pkg::*;
  import gdp_prs_pkg::*;

  localparam int NUM_RANDOM = 4000;
  localparam int MAX_REPORTS = 20;
  localparam int TIMEOUT_CYCLES = 200000;
  localparam int PROGRESS_EVERY = 500;
  localparam int NUM_LANES = MAX_LOOKUPS / 2;
  localparam int EXT_BYTES = 64;

  // Ticks after the turn at which the last stage and extraction see a packet
  localparam int X_SLOT_FIRST = 18;
  localparam int X_WINDOW = 20;
  localparam int X_STATE = 21;
  localparam int Y_SLOT_FIRST = 17;
  localparam int Y_HANDOFF = 20;
  localparam int FIRST_STEP = 21;
  localparam int CSUM_START = 22;
  localparam int PHV_OUT = 23;
  localparam int CSUM_LAST = 24;

  // One packet with its window, final state and the PHV the model predicts
  class extract_case;
    string                 name;
    int                    id;
    bit                    turn_y;
    longint                turn;
    logic      [WIN_W-1:0] window;
    parse_t                state;
    logic      [PHV_W-1:0] phv;
    phv_info_t             info;
    bit                    checked_start;
    bit                    failed;

    function new(string name, logic [WIN_W-1:0] window, parse_t state);
      this.name   = name;
      this.window = window;
      this.state  = state;
    endfunction
  endclass

  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          advance;
  logic        [    PHASE_W-1:0] phase;
  logic        [      WIN_W-1:0] win_x;
  logic        [      WIN_W-1:0] win_y;
  logic                          win_x_valid;
  logic                          win_y_valid;
  parse_t                        in_state;
  hdr_t        [MAX_LOOKUPS-1:0] x_hdrs;
  logic        [      WIN_W-1:0] out_win;
  parse_t                        out_state;
  logic                          csum_start;
  logic                          phv_valid;
  logic        [      PHV_W-1:0] phv;
  phv_info_t                     info;
  logic                          busy;

  // Stage registers seen when no packet is in them
  logic        [      WIN_W-1:0] junk_win_x;
  logic        [      WIN_W-1:0] junk_win_y;
  parse_t                        junk_state;
  hdr_t        [MAX_LOOKUPS-1:0] junk_hdrs;

  extract_case                   pending     [$];
  extract_case                   flight      [$];
  int                            num_cases;
  int                            num_passed;
  int                            num_failed;
  int                            num_errors;
  int                            num_reports;
  int                            cycle;
  longint                        tick;
  longint                        last_x_turn;
  longint                        last_y_turn;
  int                            tally       [string];

  gdp_prs_extract dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_enable(1'b0),
      .i_advance    (advance),
      .i_phase      (phase),
      .i_win_x      (win_x),
      .i_win_y      (win_y),
      .i_win_x_valid(win_x_valid),
      .i_win_y_valid(win_y_valid),
      .i_in         (in_state),
      .i_x_hdrs     (x_hdrs),
      .o_win        (out_win),
      .o_state      (out_state),
      .o_csum_start (csum_start),
      .o_phv_valid  (phv_valid),
      .o_phv        (phv),
      .o_info       (info),
      .o_busy       (busy)
  );

  always #5 clk = ~clk;

  // Random vectors
  function automatic logic [WIN_W-1:0] random_window();
    logic [WIN_W-1:0] bits;
    for (int word = 0; word < WIN_W / 32; word++) bits[32*word+:32] = $urandom();
    return bits;
  endfunction

  function automatic parse_t random_state();
    logic [WIN_W-1:0] bits = random_window();
    return parse_t'(bits[$bits(parse_t)-1:0]);
  endfunction

  function automatic hdr_t make_hdr(bit en, int start, int len, int base);
    hdr_t hdr;
    hdr.en    = en;
    hdr.start = POS_W'(start);
    hdr.len   = 8'(len);
    hdr.base  = PHV_ADDR_W'(base);
    return hdr;
  endfunction

  // Bytes of a header that reach the PHV
  function automatic int ext_len(hdr_t hdr);
    return (int'(hdr.len) > EXT_BYTES) ? EXT_BYTES : int'(hdr.len);
  endfunction

  // Apply headers 0 to 9 in order onto a zero PHV
  function automatic logic [PHV_W-1:0] model_phv(logic [WIN_W-1:0] window,
                                                 hdr_t [MAX_LOOKUPS-1:0] hdrs);
    logic [PHV_W-1:0] result = '0;
    for (int index = 0; index < MAX_LOOKUPS; index++) begin
      if (hdrs[index].en) begin
        for (int k = 0; k < ext_len(hdrs[index]); k++) begin
          int target = int'(hdrs[index].base) + k;
          int source = int'(hdrs[index].start) + k;
          if (target < PHV_BYTES) begin
            result[8*target+:8] = (source < WIN_BYTES) ? window[8*source+:8] : 8'h00;
          end
        end
      end
    end
    return result;
  endfunction

  function automatic phv_info_t model_info(parse_t state);
    phv_info_t expected;
    expected.cause    = state.cause;
    expected.err_prog = state.err_prog;
    expected.prog     = state.prog;
    expected.offset   = state.pos;
    expected.bitmap   = state.bitmap;
    return expected;
  endfunction

  // PHV bytes a header writes, as a bit per byte
  function automatic logic [PHV_BYTES-1:0] footprint(hdr_t hdr);
    logic [PHV_BYTES-1:0] bytes = '0;
    if (hdr.en) begin
      for (int k = 0; k < ext_len(hdr); k++) begin
        if (int'(hdr.base) + k < PHV_BYTES) bytes[int'(hdr.base)+k] = 1'b1;
      end
    end
    return bytes;
  endfunction

  // Count the corners a header list reaches
  function automatic void count_corners(hdr_t [MAX_LOOKUPS-1:0] hdrs);
    for (int index = 0; index < MAX_LOOKUPS; index++) begin
      hdr_t hdr = hdrs[index];
      int   stop = int'(hdr.base) + ext_len(hdr);
      if (!hdr.en && hdr.len != 0 && hdr.base < PHV_BYTES) tally["en_clear"]++;
      if (hdr.en && hdr.len == 0) tally["zero_len"]++;
      if (hdr.en && hdr.len != 0 && hdr.base >= PHV_BYTES) tally["base_224_up"]++;
      if (hdr.en && hdr.base < PHV_BYTES && stop > PHV_BYTES) tally["past_223"]++;
      if (hdr.en && stop == PHV_BYTES) tally["ends_at_223"]++;
      if (hdr.en && hdr.len != 0 && hdr.start < hdr.base) tally["start_below_base"]++;
      if (hdr.en && int'(hdr.len) > EXT_BYTES && stop < PHV_BYTES) tally["longer_than_64"]++;
      for (int later = index + 1; later < MAX_LOOKUPS; later++) begin
        if ((footprint(hdr) & footprint(hdrs[later])) != '0) begin
          if ((index < NUM_LANES) == (later < NUM_LANES)) tally["overlap_in_step"]++;
          else tally["overlap_across_steps"]++;
        end
      end
    end
  endfunction

  // Draw one header that ends inside the window
  function automatic hdr_t random_hdr(int anchor);
    int pick = $urandom_range(0, 99);
    int len;
    int base;
    bit en = $urandom_range(0, 99) < 85;

    if (pick < 10) len = 0;
    else if (pick < 50) len = $urandom_range(1, 20);
    else if (pick < 80) len = $urandom_range(20, 80);
    else len = $urandom_range(0, 255);

    pick = $urandom_range(0, 99);
    if (pick < 45) base = $urandom_range(0, 255);
    else if (pick < 65) base = $urandom_range(190, 255);
    else base = (anchor + $urandom_range(0, 40)) & 255;

    return make_hdr(en, $urandom_range(0, 255 - len), len, base);
  endfunction

  function automatic void add_case(string name, logic [WIN_W-1:0] window,
                                   hdr_t [MAX_LOOKUPS-1:0] hdrs);
    parse_t state = random_state();
    extract_case c;
    state.valid = 1'b1;
    state.hdrs = hdrs;
    c = new(name, window, state);
    c.id = num_cases;
    c.phv = model_phv(window, hdrs);
    c.info = model_info(c.state);
    num_cases++;
    count_corners(hdrs);
    pending.push_back(c);
  endfunction

  function automatic void add_random();
    hdr_t [MAX_LOOKUPS-1:0] hdrs;
    int anchor = $urandom_range(0, 230);
    for (int index = 0; index < MAX_LOOKUPS; index++) hdrs[index] = random_hdr(anchor);
    add_case("random", random_window(), hdrs);
  endfunction

  // Queue the directed cases
  function automatic void add_directed();
    hdr_t [MAX_LOOKUPS-1:0] hdrs;
    logic [WIN_W-1:0] counting;

    for (int index = 0; index < WIN_BYTES; index++) counting[8*index+:8] = 8'(index);

    // Every header covers the whole PHV, so header 9 is all that shows
    for (int index = 0; index < MAX_LOOKUPS; index++) hdrs[index] = make_hdr(1, index, 224, 0);
    add_case("full_cover", counting, hdrs);

    // Header 0 alone at the largest length
    hdrs = '0;
    hdrs[0] = make_hdr(1, 0, 255, 0);
    add_case("one_long", random_window(), hdrs);

    // The last PHV byte from every header
    for (int index = 0; index < MAX_LOOKUPS; index++) hdrs[index] = make_hdr(1, 10 * index, 1, 223);
    add_case("byte_223", counting, hdrs);

    // Headers that reach past byte 223 or start above it
    hdrs = '0;
    hdrs[0] = make_hdr(1, 0, 32, 223);
    hdrs[1] = make_hdr(1, 40, 31, 224);
    hdrs[2] = make_hdr(1, 80, 10, 255);
    hdrs[6] = make_hdr(1, 100, 100, 150);
    hdrs[7] = make_hdr(1, 0, 0, 0);
    add_case("past_223", counting, hdrs);

    // Headers moved up and down the PHV
    hdrs = '0;
    hdrs[0] = make_hdr(1, 200, 55, 0);
    hdrs[1] = make_hdr(1, 0, 50, 200);
    hdrs[5] = make_hdr(1, 1, 100, 0);
    hdrs[9] = make_hdr(1, 0, 100, 101);
    add_case("shift", counting, hdrs);

    // Disabled headers over enabled ones write nothing
    hdrs = '0;
    hdrs[0] = make_hdr(1, 0, 224, 0);
    for (int index = 1; index < MAX_LOOKUPS; index++) hdrs[index] = make_hdr(0, 5, 200, 10);
    add_case("en_clear", random_window(), hdrs);

    // Zero lengths everywhere
    for (int index = 0; index < MAX_LOOKUPS; index++) hdrs[index] = make_hdr(1, 7 * index, 0, 9);
    add_case("zero_len", random_window(), hdrs);

    // Header 4 against header 5, and header 0 under header 4
    hdrs = '0;
    hdrs[0] = make_hdr(1, 0, 60, 20);
    hdrs[4] = make_hdr(1, 100, 40, 30);
    hdrs[5] = make_hdr(1, 150, 20, 50);
    add_case("step_boundary", counting, hdrs);

    // Lower step-two header over a higher step-one header
    hdrs = '0;
    hdrs[3] = make_hdr(1, 0, 50, 0);
    hdrs[4] = make_hdr(1, 60, 50, 25);
    hdrs[5] = make_hdr(1, 120, 20, 10);
    hdrs[9] = make_hdr(0, 150, 60, 0);
    add_case("step_two_wins", counting, hdrs);

    // Headers longer than 64 bytes over a full PHV keep the PHV past their 64th byte
    hdrs = '0;
    for (int index = 0; index < 4; index++) hdrs[index] = make_hdr(1, 56 * index, 56, 56 * index);
    hdrs[5] = make_hdr(1, 100, 65, 20);
    hdrs[6] = make_hdr(1, 1, 254, 90);
    hdrs[9] = make_hdr(1, 120, 100, 150);
    add_case("longer_than_64", counting, hdrs);

    // Every length around the limit in lane 4 of the second step
    for (int len = EXT_BYTES - 2; len <= EXT_BYTES + 2; len++) begin
      hdrs = '0;
      for (int index = 0; index < 4; index++) hdrs[index] = make_hdr(1, 56 * index, 56, 56 * index);
      hdrs[MAX_LOOKUPS-1] = make_hdr(1, 30, len, 70);
      add_case("length_limit", counting, hdrs);
    end

    // Nothing to extract
    add_case("no_headers", random_window(), '0);

    // Every distance from start to base in every lane and step, one header per lane
    for (int sweep = 0; sweep < WIN_BYTES; sweep++) begin
      for (int index = 0; index < MAX_LOOKUPS; index++) begin
        int base = 22 * index;
        int start = (base + sweep + 29 * index) % WIN_BYTES;
        int len = (WIN_BYTES - 1 - start < 20) ? WIN_BYTES - 1 - start : 20;
        hdrs[index] = make_hdr(1, start, len, base);
      end
      add_case("shift_sweep", counting, hdrs);
    end
  endfunction

  // Find the packet that sits at an offset from its turn
  function automatic extract_case find(longint offset, int turn_y);
    foreach (flight[n]) begin
      if (tick - flight[n].turn == offset && (turn_y < 0 || flight[n].turn_y == 1'(turn_y))) begin
        return flight[n];
      end
    end
    return null;
  endfunction

  function automatic extract_case find_slot(int turn_y);
    int first = turn_y ? Y_SLOT_FIRST : X_SLOT_FIRST;
    int last = turn_y ? Y_HANDOFF : X_STATE;
    foreach (flight[n]) begin
      if (flight[n].turn_y == 1'(turn_y) && tick - flight[n].turn >= first &&
          tick - flight[n].turn <= last) begin
        return flight[n];
      end
    end
    return null;
  endfunction

  function automatic bit any_between(int first, int last);
    foreach (flight[n]) begin
      if (tick - flight[n].turn >= first && tick - flight[n].turn <= last) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Drive the last stage's outputs for this tick
  function automatic void drive_stage();
    extract_case x_slot = find_slot(0);
    extract_case y_slot = find_slot(1);

    win_x_valid = (x_slot != null);
    win_x = (x_slot != null && phase == PH_X_WINDOW) ? x_slot.window : junk_win_x;
    x_hdrs = junk_hdrs;
    if (x_slot != null) begin
      x_hdrs = x_slot.state.hdrs;
      x_hdrs[MAX_LOOKUPS-1] = '0;
      if (phase == PH_Y_HANDOFF || phase == PH_Y_COMPARE_A) x_hdrs[MAX_LOOKUPS-2] = '0;
    end

    win_y_valid = (y_slot != null);
    win_y = (y_slot != null && phase == PH_Y_HANDOFF) ? y_slot.window : junk_win_y;

    in_state = junk_state;
    in_state.valid = 1'b0;
    if (x_slot != null && tick - x_slot.turn == X_STATE) in_state = x_slot.state;
    if (y_slot != null && tick - y_slot.turn == Y_HANDOFF) in_state = y_slot.state;
  endfunction

  function automatic void refresh_junk();
    junk_win_x = random_window();
    junk_win_y = random_window();
    junk_state = random_state();
    for (int index = 0; index < MAX_LOOKUPS; index++) begin
      logic [$bits(hdr_t)-1:0] bits = $bits(hdr_t)'($urandom());
      junk_hdrs[index] = hdr_t'(bits);
    end
  endfunction

  function automatic void report(extract_case c, string what);
    if (c != null) c.failed = 1'b1;
    else num_errors++;
    if (num_reports < MAX_REPORTS) begin
      if (c != null) begin
        $display("MISMATCH case %0d (%s, %s turn) cycle %0d tick %0d: %s", c.id, c.name,
                 c.turn_y ? "Y" : "X", cycle, tick, what);
      end else begin
        $display("ERROR cycle %0d tick %0d phase %0d: %s", cycle, tick, phase, what);
      end
    end
    num_reports++;
  endfunction

  function automatic string first_phv_diff(logic [PHV_W-1:0] expected, logic [PHV_W-1:0] seen);
    for (int index = 0; index < PHV_BYTES; index++) begin
      if (seen[8*index+:8] !== expected[8*index+:8]) begin
        return $sformatf("PHV byte %0d expected %02h seen %02h", index, expected[8*index+:8],
                         seen[8*index+:8]);
      end
    end
    return "PHV matches";
  endfunction

  // Compare the outputs of this cycle with the packets due in it
  function automatic void check_outputs();
    extract_case due_start = find(CSUM_START, -1);
    extract_case due_phv = find(PHV_OUT, -1);

    if (csum_start !== (due_start != null)) begin
      report(due_start, $sformatf("o_csum_start %b", csum_start));
    end else if (due_start != null) begin
      if (out_win !== due_start.window) report(due_start, "o_win differs from the window");
      if (out_state !== due_start.state) report(due_start, "o_state differs from the final state");
      due_start.checked_start = 1'b1;
    end

    if (phv_valid !== (due_phv != null)) begin
      report(due_phv, $sformatf("o_phv_valid %b", phv_valid));
    end else if (due_phv != null) begin
      if (phv !== due_phv.phv) report(due_phv, first_phv_diff(due_phv.phv, phv));
      if (info !== due_phv.info) begin
        report(due_phv, $sformatf("o_info expected %h seen %h", due_phv.info, info));
      end
      if (!due_phv.checked_start) report(due_phv, "PHV without a checksum start");
    end

    // Busy must cover E, S and the PHV register
    if (any_between(FIRST_STEP, PHV_OUT) && busy !== 1'b1) report(null, "o_busy low with a packet");
    if (!any_between(FIRST_STEP - 2, PHV_OUT + 2) && busy !== 1'b0) begin
      report(null, "o_busy high with no packet");
    end
  endfunction

  function automatic void retire(extract_case c);
    if (c.failed) num_failed++;
    else num_passed++;
    if ((num_passed + num_failed) % PROGRESS_EVERY == 0) begin
      $display("  %0d of %0d packets checked, %0d failed", num_passed + num_failed, num_cases,
               num_failed);
    end
  endfunction

  // Make sure every corner was reached
  function automatic int count_holes();
    string corners[$] = '{
        "en_clear",
        "zero_len",
        "base_224_up",
        "past_223",
        "ends_at_223",
        "start_below_base",
        "longer_than_64",
        "overlap_in_step",
        "overlap_across_steps",
        "x_after_y",
        "y_after_x",
        "idle_restart",
        "stall_on_phv",
        "stall_in_step"
    };
    int holes = 0;
    foreach (corners[n]) begin
      int hits = tally.exists(corners[n]) ? tally[corners[n]] : 0;
      $display("  corner %-20s %0d", corners[n], hits);
      if (hits == 0) begin
        $display("ERROR: corner %s never reached", corners[n]);
        holes++;
      end
    end
    return holes;
  endfunction

  initial begin
    int seed;
    int stall_left;
    int mode;
    int mode_left;
    int drain_left;
    int settle;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_extract: seed %0d", seed);

    add_directed();
    $display("tb_extract: %0d directed cases queued", num_cases);
    for (int n = 0; n < NUM_RANDOM; n++) add_random();
    $display("tb_extract: %0d random cases queued", NUM_RANDOM);

    rst_n = 1'b0;
    advance = 1'b1;
    phase = PH_X_WINDOW;
    tick = 0;
    last_x_turn = -100;
    last_y_turn = -100;
    refresh_junk();
    drive_stage();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    stall_left = 0;
    mode = 0;
    mode_left = 0;
    drain_left = 0;
    settle = 0;
    while (cycle < TIMEOUT_CYCLES && settle < 12) begin
      bit pipeline_busy;

      @(negedge clk);
      cycle++;
      check_outputs();
      if (pending.size() == 0 && flight.size() == 0) settle++;

      // Pick the stalls
      if (stall_left > 0) begin
        stall_left--;
        advance = 1'b0;
      end else if ($urandom_range(0, 149) == 0) begin
        stall_left = $urandom_range(3, 20);
        advance = 1'b0;
      end else begin
        advance = $urandom_range(0, 99) >= 12;
      end
      if (!advance && phv_valid) tally["stall_on_phv"]++;
      if (!advance && any_between(FIRST_STEP, CSUM_START)) tally["stall_in_step"]++;

      // Pick the traffic pattern: back to back, sparse or drained
      if (mode_left == 0) begin
        mode = $urandom_range(0, 9);
        mode_left = $urandom_range(20, 120);
      end
      mode_left--;

      // Hand off a packet at its turn
      pipeline_busy = any_between(0, X_STATE) || busy === 1'b1 ||
          any_between(CSUM_START, CSUM_LAST);
      if (advance && pending.size() != 0 && (phase == PH_X_WINDOW || phase == PH_Y_HANDOFF)) begin
        int percent;
        percent = (mode < 6) ? 92 : (mode < 9) ? 35 : 0;
        if (mode == 9 && !pipeline_busy) mode_left = 0;
        if ($urandom_range(0, 99) < percent) begin
          extract_case c;
          c = pending.pop_front();
          c.turn = tick;
          c.turn_y = (phase == PH_Y_HANDOFF);
          if (!pipeline_busy) tally["idle_restart"]++;
          if (c.turn_y && tick - last_x_turn == 2) tally["y_after_x"]++;
          if (!c.turn_y && tick - last_y_turn == 2) tally["x_after_y"]++;
          if (c.turn_y) last_y_turn = tick;
          else last_x_turn = tick;
          flight.push_back(c);
          pipeline_busy = 1'b1;
        end
      end

      drive_stage();

      @(posedge clk);
      if (advance) begin
        extract_case done_case;
        done_case = find(PHV_OUT, -1);
        if (done_case != null) begin
          retire(done_case);
          foreach (flight[n]) begin
            if (flight[n] == done_case) begin
              flight.delete(n);
              break;
            end
          end
        end
        // Count the phase while any packet is in the stages, extraction or checksum
        phase <= pipeline_busy ? phase + 2'd1 : PH_X_WINDOW;
        tick++;
        refresh_junk();
      end
    end

    // Count packets that never came out as failures
    if (num_passed + num_failed != num_cases) begin
      $display("ERROR: watchdog after %0d cycles, %0d packets not checked", cycle,
               num_cases - num_passed - num_failed);
      num_failed += num_cases - num_passed - num_failed;
    end

    $display("tb_extract: %0d cycles, %0d mismatches, %0d errors", cycle, num_reports, num_errors);
    num_failed += num_errors + count_holes();
    $display("%0d passed, %0d failed", num_passed, num_failed);
    if (num_failed != 0) $fatal(1, "tb_extract failed");
    $finish;
  end

endmodule
