// Parser checksum unit testbench

module tb_csum;
  import gdp_pkg::*;
  import gdp_prs_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int RANDOM_CASES = 20000;
  localparam int STALL_PERCENT = 25;
  localparam int PROGRESS_EVERY = 2000;
  localparam int MAX_REPORTS = 20;
  localparam int CYCLE_LIMIT = 12 * (RANDOM_CASES + 200);
  localparam int STATE_BITS = $bits(parse_t);
  localparam int UDP = 17;
  localparam int TCP = 6;

  // One start with its window, parse state and expected result
  class csum_case;
    string        name;
    int           id;
    byte unsigned win      [WIN_BYTES];
    parse_t       state;
    csum_t        expected;
    bit           failed;
    bit           checked;

    // Start from a random window and a random parse state
    function new(string name, int id);
      logic [STATE_BITS-1:0] bits;
      this.name = name;
      this.id   = id;
      foreach (win[b]) win[b] = 8'($urandom());
      for (int b = 0; b < STATE_BITS; b += 32) bits[b+:32] = $urandom();
      state = parse_t'(bits);
    endfunction

    // Set the L4 mark
    function void set_l4(int start, int pos, int csum_off, int proto, bit udp_len);
      state.marks.l4_valid = 1'b1;
      state.marks.l4_start = 8'(start);
      state.marks.l4_csum_off = 6'(csum_off);
      state.marks.l4_proto = 8'(proto);
      state.marks.l4_udp_len = udp_len;
      state.pos = 8'(pos);
    endfunction

    // Set the IP mark
    function void set_ip(int start, bit v6);
      state.marks.ip_valid = 1'b1;
      state.marks.ip_start = 8'(start);
      state.marks.ip_v6 = v6;
    endfunction

    // Clear a byte range of the window
    function void clear(int first, int count);
      for (int b = first; b < first + count; b++) begin
        if (b < WIN_BYTES) win[b] = 8'h00;
      end
    endfunction
  endclass

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 advance;
  logic                 start;
  logic     [WIN_W-1:0] win;
  parse_t               state;
  logic                 valid;
  csum_t                csum;
  logic                 busy;

  csum_case             todo             [$];
  csum_case             pending;
  csum_case             stage1;
  csum_case             stage2;
  int                   next_case = 0;
  int                   checked = 0;
  int                   other_failed = 0;
  int                   reports = 0;
  int                   since_start = 1;
  int                   gap_left = 0;
  int                   hits             [string];

  always #HALF_PERIOD clk = ~clk;

  gdp_prs_csum u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_advance(advance),
      .i_start  (start),
      .i_win    (win),
      .i_state  (state),
      .o_valid  (valid),
      .o_csum   (csum),
      .o_busy   (busy)
  );

  // Add with end-around carry
  function automatic logic [15:0] add_ones(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

  // Read the window, zero past byte 255
  function automatic logic [7:0] win_byte(csum_case c, int pos);
    return (pos < WIN_BYTES) ? c.win[pos] : 8'h00;
  endfunction

  function automatic logic [15:0] win_word(csum_case c, int pos);
    return {win_byte(c, pos), win_byte(c, pos + 1)};
  endfunction

  // Compute C, m and ODD word by word as the specification defines them
  function automatic csum_t model(csum_case c);
    marks_t        marks;
    csum_t         result;
    int            l;
    int            i;
    int            p;
    int            field;
    logic   [15:0] sum;
    logic   [15:0] l4_len;
    logic   [ 7:0] high;
    logic   [ 7:0] low;

    marks  = c.state.marks;
    result = '0;
    if (!marks.l4_valid) return result;

    l = int'(marks.l4_start);
    i = int'(marks.ip_start);
    p = int'(c.state.pos);
    field = l + int'(marks.l4_csum_off);

    // C
    result.l4_csum = win_word(c, field);
    if (result.l4_csum == 16'h0000 && marks.l4_proto != 8'(UDP)) result.l4_csum = 16'hFFFF;

    // Pseudo-header addresses
    sum = 16'h0000;
    if (marks.ip_valid) begin
      if (marks.ip_v6) begin
        for (int k = 8; k < 40; k += 2) sum = add_ones(sum, win_word(c, i + k));
      end else begin
        for (int k = 12; k < 20; k += 2) sum = add_ones(sum, win_word(c, i + k));
      end
    end

    // Protocol and L4 length
    sum = add_ones(sum, {8'h00, marks.l4_proto});
    if (marks.l4_udp_len) begin
      l4_len = win_word(c, l + 4);
    end else if (marks.ip_valid) begin
      if (marks.ip_v6) l4_len = win_word(c, i + 4) + 16'd40 - 16'(l - i);
      else l4_len = win_word(c, i + 2) - 16'(l - i);
    end else begin
      l4_len = 16'h0000;
    end
    sum = add_ones(sum, l4_len);

    // L4 bytes from l to P - 1, the checksum field as zero
    for (int b = l; b < p; b += 2) begin
      high = (b == field || b == field + 1) ? 8'h00 : win_byte(c, b);
      low  = (b + 1 >= p || b + 1 == field || b + 1 == field + 1) ? 8'h00 : win_byte(c, b + 1);
      sum  = add_ones(sum, {high, low});
    end

    result.l4_sum = sum;
    result.odd = ((p - l) % 2) != 0;
    return result;
  endfunction

  // Count the scenarios a case exercises
  function automatic void classify(csum_case c);
    marks_t marks;
    int     l;
    int     i;
    int     p;
    int     field;
    marks = c.state.marks;
    if (!marks.l4_valid) begin
      hits["no L4 mark"]++;
      return;
    end
    l = int'(marks.l4_start);
    i = int'(marks.ip_start);
    p = int'(c.state.pos);
    field = l + int'(marks.l4_csum_off);
    if (!marks.ip_valid) hits["no IP mark"]++;
    else if (marks.ip_v6) hits["IPv6 pseudo-header"]++;
    else hits["IPv4 pseudo-header"]++;
    if (marks.l4_udp_len) hits["UDP length"]++;
    else if (marks.ip_valid && marks.ip_v6) hits["IPv6 payload length"]++;
    else if (marks.ip_valid) hits["IPv4 total length"]++;
    else hits["no length"]++;
    hits[(l%2)?"l odd" : "l even"]++;
    hits[(p%2)?"P odd" : "P even"]++;
    if (marks.ip_valid) hits[(i%2)?"i odd" : "i even"]++;
    if (marks.ip_valid && i == l) hits["IP and L4 at one start"]++;
    if (p == l) hits["P equal to l"]++;
    if (c.expected.odd) hits["ODD"]++;
    if (field + 1 < p) hits["field inside L4 bytes"]++;
    if (field + 2 == p) hits["field ends at P - 1"]++;
    if (field == p - 1) hits["field across P"]++;
    if (field == p) hits["field at P"]++;
    if (field > p) hits["field past P"]++;
    if (field == 255) hits["field across byte 255"]++;
    if (field > 255) hits["field past byte 255"]++;
    if (field >= 248 && field <= 254) hits["field near byte 255"]++;
    if (marks.l4_udp_len && l + 5 >= 255) hits["UDP length at byte 255 or past"]++;
    if (marks.ip_valid && i + (marks.ip_v6 ? 40 : 20) > 256) hits["addresses past byte 255"]++;
    if (win_word(c, field) == 16'h0000) begin
      if (marks.l4_proto == 8'(UDP)) hits["C zero, protocol 17"]++;
      else hits["C zero, other protocol"]++;
    end
    if (c.expected.l4_sum == 16'h0000) hits["m 0x0000"]++;
    if (c.expected.l4_sum == 16'hFFFF) hits["m 0xFFFF"]++;
  endfunction

  // Pick a random case across the scenarios
  function automatic csum_case random_case(int id);
    csum_case c;
    int       pick;
    int       l;
    int       p;
    int       off;
    int       ip;
    int       back;
    int       proto;

    c = new($sformatf("random %0d", id), id);

    // Window contents
    pick = $urandom_range(99);
    if (pick < 5) begin
      c.clear(0, WIN_BYTES);
    end else if (pick < 10) begin
      foreach (c.win[b]) c.win[b] = 8'hFF;
    end else if (pick < 25) begin
      foreach (c.win[b]) if ($urandom_range(9) != 0) c.win[b] = 8'h00;
    end

    // Leave the marks random without an L4 mark
    if ($urandom_range(99) < 8) begin
      c.state.marks.l4_valid = 1'b0;
      return c;
    end

    // L4 start
    pick = $urandom_range(99);
    if (pick < 35) l = $urandom_range(255);
    else if (pick < 60) l = $urandom_range(255, 200);
    else if (pick < 80) l = $urandom_range(80);
    else l = $urandom_range(255, 245);

    // Payload offset
    pick = $urandom_range(99);
    if (pick < 8) p = l;
    else if (pick < 18) p = 255;
    else if (pick < 28) p = (l + 1 > 255) ? 255 : l + 1;
    else p = $urandom_range(255, l);

    // Checksum field
    pick = $urandom_range(99);
    if (pick < 25) off = $urandom_range(63);
    else if (pick < 40) off = 6;
    else if (pick < 55) off = 16;
    else if (pick < 65) off = p - 1 - l;
    else if (pick < 73) off = p - l;
    else if (pick < 80) off = p - 2 - l;
    else off = $urandom_range(256, 248) - l;
    if (off < 0 || off > 63) off = $urandom_range(63);

    // Protocol
    pick = $urandom_range(99);
    if (pick < 35) proto = UDP;
    else if (pick < 65) proto = TCP;
    else if (pick < 75) proto = 58;
    else if (pick < 80) proto = 0;
    else proto = $urandom_range(255);

    c.set_l4(l, p, off, proto, $urandom_range(1));

    // IP header at or before the L4 header
    pick = $urandom_range(99);
    if (pick < 20) begin
      c.state.marks.ip_valid = 1'b0;
    end else begin
      pick = $urandom_range(99);
      if (pick < 10) back = 0;
      else if (pick < 35) back = 20;
      else if (pick < 60) back = 40;
      else back = $urandom_range(l);
      ip = (l >= back) ? l - back : $urandom_range(l);
      c.set_ip(ip, $urandom_range(1));
    end

    // Zero checksum field
    if ($urandom_range(99) < 15) c.clear(l + off, 2);
    return c;
  endfunction

  // Build the directed cases
  task automatic add_directed();
    csum_case c;

    c = new("IPv4 UDP", todo.size());
    c.set_ip(14, 1'b0);
    c.set_l4(34, 62, 6, UDP, 1'b1);
    todo.push_back(c);

    c = new("IPv6 UDP at odd starts", todo.size());
    c.set_ip(15, 1'b1);
    c.set_l4(55, 101, 6, UDP, 1'b1);
    todo.push_back(c);

    c = new("IPv4 TCP with IP length, odd l", todo.size());
    c.set_ip(23, 1'b0);
    c.set_l4(43, 63, 16, TCP, 1'b0);
    todo.push_back(c);

    c = new("IPv6 TCP with IP length", todo.size());
    c.set_ip(14, 1'b1);
    c.set_l4(54, 74, 16, TCP, 1'b0);
    todo.push_back(c);

    c = new("no IP mark, IP length", todo.size());
    c.state.marks.ip_valid = 1'b0;
    c.set_l4(20, 40, 16, TCP, 1'b0);
    todo.push_back(c);

    c = new("no IP mark, UDP length", todo.size());
    c.state.marks.ip_valid = 1'b0;
    c.set_l4(21, 50, 6, UDP, 1'b1);
    todo.push_back(c);

    c = new("no L4 mark", todo.size());
    c.state.marks.l4_valid = 1'b0;
    todo.push_back(c);

    c = new("field across P", todo.size());
    c.set_ip(0, 1'b0);
    c.set_l4(10, 17, 6, UDP, 1'b1);
    todo.push_back(c);

    c = new("field at P", todo.size());
    c.set_ip(0, 1'b0);
    c.set_l4(10, 16, 6, UDP, 1'b1);
    todo.push_back(c);

    c = new("field past byte 255", todo.size());
    c.set_ip(230, 1'b0);
    c.set_l4(250, 255, 6, TCP, 1'b0);
    todo.push_back(c);

    c = new("C zero with UDP", todo.size());
    c.set_ip(14, 1'b0);
    c.set_l4(34, 70, 6, UDP, 1'b1);
    c.clear(40, 2);
    todo.push_back(c);

    c = new("C zero with TCP", todo.size());
    c.set_ip(14, 1'b0);
    c.set_l4(34, 54, 16, TCP, 1'b0);
    c.clear(50, 2);
    todo.push_back(c);

    c = new("every word zero", todo.size());
    c.clear(0, WIN_BYTES);
    c.state.marks.ip_valid = 1'b0;
    c.set_l4(20, 60, 6, 0, 1'b0);
    todo.push_back(c);

    c = new("every byte 0xFF", todo.size());
    foreach (c.win[b]) c.win[b] = 8'hFF;
    c.set_ip(3, 1'b1);
    c.set_l4(45, 200, 6, 255, 1'b1);
    todo.push_back(c);

    c = new("IP and L4 at one start", todo.size());
    c.set_ip(40, 1'b1);
    c.set_l4(40, 120, 6, UDP, 1'b0);
    todo.push_back(c);

    c = new("P equal to l", todo.size());
    c.set_ip(60, 1'b0);
    c.set_l4(100, 100, 16, TCP, 1'b0);
    todo.push_back(c);

    c = new("addresses past byte 255", todo.size());
    c.set_ip(231, 1'b1);
    c.set_l4(251, 255, 6, UDP, 1'b0);
    todo.push_back(c);

    c = new("UDP length past byte 255", todo.size());
    c.state.marks.ip_valid = 1'b0;
    c.set_l4(252, 255, 2, UDP, 1'b1);
    todo.push_back(c);

    c = new("UDP length at byte 255", todo.size());
    c.set_ip(200, 1'b1);
    c.set_l4(251, 255, 0, UDP, 1'b1);
    todo.push_back(c);

    c = new("l at byte 255", todo.size());
    c.set_ip(255, 1'b0);
    c.set_l4(255, 255, 0, TCP, 1'b0);
    todo.push_back(c);
  endtask

  // Drive a random window and state outside the start cycle
  task automatic drive_noise();
    logic [STATE_BITS-1:0] bits;
    for (int b = 0; b < WIN_W; b += 32) win[b+:32] = $urandom();
    for (int b = 0; b < STATE_BITS; b += 32) bits[b+:32] = $urandom();
    state = parse_t'(bits);
  endtask

  task automatic drive_case(csum_case c);
    foreach (c.win[b]) win[8*b+:8] = c.win[b];
    state = c.state;
  endtask

  // Report a mismatch, up to a limit
  function automatic void report(csum_case c, string what);
    if (c != null) c.failed = 1'b1;
    else other_failed++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("  FAIL %s: %s", (c != null) ? c.name : "no case", what);
      if (c != null) begin
        $display("    l4 %0b l %0d P %0d off %0d proto %0d udp_len %0b, ip %0b v6 %0b i %0d",
                 c.state.marks.l4_valid, c.state.marks.l4_start, c.state.pos,
                 c.state.marks.l4_csum_off, c.state.marks.l4_proto, c.state.marks.l4_udp_len,
                 c.state.marks.ip_valid, c.state.marks.ip_v6, c.state.marks.ip_start);
      end
    end
  endfunction

  // Compare the outputs in the middle of a cycle
  task automatic check_cycle();
    bit    expect_valid;
    bit    expect_busy;
    string what;
    expect_valid = (stage2 != null) && advance;
    expect_busy  = (stage1 != null) || (stage2 != null);
    if (valid !== expect_valid) begin
      what = $sformatf("o_valid %b, expected %b", valid, expect_valid);
      report(stage2, what);
    end
    if (busy !== expect_busy) begin
      what = $sformatf("o_busy %b, expected %b", busy, expect_busy);
      report((stage2 != null) ? stage2 : stage1, what);
    end
    if (expect_valid) begin
      if (csum !== stage2.expected) begin
        what = $sformatf(
            "C %04h m %04h ODD %b, expected C %04h m %04h ODD %b",
            csum.l4_csum,
            csum.l4_sum,
            csum.odd,
            stage2.expected.l4_csum,
            stage2.expected.l4_sum,
            stage2.expected.odd
        );
        report(stage2, what);
      end
      stage2.checked = 1'b1;
      checked++;
      if (checked % PROGRESS_EVERY == 0) begin
        $display("[csum] %0d of %0d cases checked", checked, todo.size());
      end
    end
  endtask

  // Count the results
  function automatic void summarize(output int passed, output int failed);
    passed = 0;
    failed = other_failed;
    foreach (todo[k]) begin
      if (todo[k].checked && !todo[k].failed) passed++;
      else failed++;
    end
  endfunction

  // Stop a hung run
  initial begin
    int passed;
    int failed;
    repeat (CYCLE_LIMIT) @(posedge clk);
    $display("  FAIL watchdog: %0d cycles without finishing", CYCLE_LIMIT);
    summarize(passed, failed);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

  initial begin
    int passed;
    int failed;
    string scenarios[$];

    scenarios = '{
        "no L4 mark",
        "no IP mark",
        "IPv4 pseudo-header",
        "IPv6 pseudo-header",
        "UDP length",
        "IPv4 total length",
        "IPv6 payload length",
        "no length",
        "l odd",
        "l even",
        "P odd",
        "P even",
        "i odd",
        "i even",
        "IP and L4 at one start",
        "P equal to l",
        "ODD",
        "field inside L4 bytes",
        "field ends at P - 1",
        "field across P",
        "field at P",
        "field past P",
        "field across byte 255",
        "field past byte 255",
        "field near byte 255",
        "UDP length at byte 255 or past",
        "addresses past byte 255",
        "C zero, protocol 17",
        "C zero, other protocol",
        "m 0x0000",
        "m 0xFFFF",
        "start two cycles after the last",
        "start held by a stall",
        "stall with results in flight"
    };

    // Build the cases and their expected results
    add_directed();
    $display("[csum] %0d directed cases, then %0d random cases", todo.size(), RANDOM_CASES);
    for (int k = 0; k < RANDOM_CASES; k++) todo.push_back(random_case(todo.size()));
    foreach (todo[k]) begin
      todo[k].expected = model(todo[k]);
      classify(todo[k]);
    end

    // Reset
    rst_n   = 1'b0;
    advance = 1'b1;
    start   = 1'b0;
    drive_noise();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (valid !== 1'b0 || busy !== 1'b0) report(null, "outputs not idle after reset");

    // Run every case through with random stalls and spacing
    while (next_case < todo.size() || pending != null || stage1 != null || stage2 != null) begin
      @(negedge clk);
      advance = ($urandom_range(99) >= STALL_PERCENT);
      if (pending == null && next_case < todo.size() && since_start >= 1 && gap_left == 0) begin
        pending = todo[next_case];
        next_case++;
        if (since_start == 1 && next_case > 1) hits["start two cycles after the last"]++;
      end
      if (pending != null) begin
        start = 1'b1;
        drive_case(pending);
        if (!advance) hits["start held by a stall"]++;
      end else begin
        start = 1'b0;
        drive_noise();
      end
      if (!advance && (stage1 != null || stage2 != null)) hits["stall with results in flight"]++;
      #1;
      check_cycle();

      @(posedge clk);
      if (advance) begin
        stage2 = stage1;
        stage1 = pending;
        if (pending != null) begin
          pending = null;
          since_start = 0;
          gap_left = ($urandom_range(99) < 60) ? 0 : $urandom_range(4, 1);
        end else begin
          since_start++;
          if (gap_left > 0) gap_left--;
        end
      end
    end

    // Drain and look for stray results
    start = 1'b0;
    repeat (4) begin
      @(negedge clk);
      advance = 1'b1;
      drive_noise();
      #1;
      check_cycle();
    end

    foreach (scenarios[k]) begin
      int count;
      count = hits.exists(scenarios[k]) ? hits[scenarios[k]] : 0;
      $display("[csum] covered %-34s %0d", scenarios[k], count);
      if (count == 0) begin
        $display("  FAIL scenario never exercised: %s", scenarios[k]);
        other_failed++;
      end
    end

    foreach (todo[k]) begin
      if (!todo[k].checked && reports < MAX_REPORTS) begin
        reports++;
        $display("  FAIL %s: no result", todo[k].name);
      end
    end

    summarize(passed, failed);
    $display("[csum] %0d cases checked, %0d failed", checked, failed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
