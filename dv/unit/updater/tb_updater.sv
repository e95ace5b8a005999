// Field updater testbench

module tb_updater;
  import gdp_pkg::*;
  import updater_model_pkg::*;

  localparam int PIPE_DEPTH = 6;
  localparam int RANDOM_CASES = 4000;
  localparam int CYCLE_LIMIT = 20 * (RANDOM_CASES + 100);

  logic                          clk = 1'b0;
  logic                          advance;
  logic        [      PHV_W-1:0] phv;
  logic        [      PHV_W-1:0] phv_p2;
  meta_t                         meta;
  prog_t                         prog;
  logic        [  NUM_SLOTS-1:0] emitted_p2;
  logic signed [           11:0] growth_ip4a;
  logic signed [           11:0] growth_ip4b;
  logic signed [           11:0] growth_udp;
  patch_t      [NUM_PATCHES-1:0] patch;
  logic                          udp_zero;
  logic                          len_wrap;

  updater_case                   pending     [           $];
  updater_case                   stage_case  [1:PIPE_DEPTH];
  bit                            case_failed [updater_case];
  int                            passed = 0;
  int                            failed = 0;
  int                            sent = 0;
  int                            retired = 0;
  int                            hits        [string];

  always #5 clk = ~clk;

  gdp_field_updater u_dut (
      .i_clk        (clk),
      .i_test_enable (1'b0),
      .i_advance    (advance),
      .i_phv        (phv),
      .i_phv_p2     (phv_p2),
      .i_meta       (meta),
      .i_prog       (prog),
      .i_emitted_p2 (emitted_p2),
      .i_growth_ip4a(growth_ip4a),
      .i_growth_ip4b(growth_ip4b),
      .i_growth_udp (growth_udp),
      .o_patch      (patch),
      .o_udp_zero   (udp_zero),
      .o_len_wrap   (len_wrap)
  );

  // Pack a case into the program word
  function automatic prog_t pack_prog(updater_case c);
    prog_t word;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      word.slots[s].base = 8'(c.base[s]);
      word.slots[s].len_m1 = 6'(c.len[s] - 1);
      word.slots[s].index = 5'(c.index[s]);
      word.slots[s].push = c.push[s];
      word.slots[s].pop = c.pop[s];
    end
    word.policy.ip4a_slot = 5'(c.ip4_slot[IP4A]);
    word.policy.ip4a_csum = c.ip4_csum[IP4A];
    word.policy.ip4a_len = c.ip4_len[IP4A];
    word.policy.ip4b_slot = 5'(c.ip4_slot[IP4B]);
    word.policy.ip4b_csum = c.ip4_csum[IP4B];
    word.policy.ip4b_len = c.ip4_len[IP4B];
    word.policy.udp_slot = 5'(c.udp_slot);
    word.policy.udp_csum = c.udp_csum;
    word.policy.udp_len = c.udp_len;
    word.policy.ph_slot = 5'(c.ph_slot);
    word.policy.ph_ipv6 = c.ph_ipv6;
    word.policy.tunnel = c.tunnel;
    return word;
  endfunction

  function automatic logic [PHV_W-1:0] random_phv();
    logic [PHV_W-1:0] bits;
    for (int w = 0; w < PHV_W / 32; w++) bits[32*w+:32] = $urandom;
    return bits;
  endfunction

  // Drive every input from the case in its stage, or noise for a bubble
  task automatic drive_inputs();
    updater_case c;

    c = stage_case[1];
    if (c != null) begin
      for (int b = 0; b < PHV_BYTES; b++) phv[8*b+:8] = c.phv[b];
      meta.bitmap = c.bitmap;
      meta.prog = 4'($urandom);
      meta.offset = 8'($urandom);
      meta.l4_csum = c.l4_csum;
      meta.l4_sum = c.l4_sum;
      prog = pack_prog(c);
    end else begin
      phv = random_phv();
      meta.bitmap = $urandom;
      meta.prog = 4'($urandom);
      meta.offset = 8'($urandom);
      meta.l4_csum = 16'($urandom);
      meta.l4_sum = 16'($urandom);
      for (int i = 0; i < $bits(prog_t); i++) prog[i] = 1'($urandom);
    end

    c = stage_case[2];
    emitted_p2 = (c != null) ? c.emitted : $urandom;
    if (c != null) begin
      for (int b = 0; b < PHV_BYTES; b++) phv_p2[8*b+:8] = c.phv[b];
    end else begin
      phv_p2 = random_phv();
    end

    c = stage_case[4];
    if (c != null) begin
      growth_ip4a = 12'(c.growth_ip4[IP4A]);
      growth_ip4b = 12'(c.growth_ip4[IP4B]);
      growth_udp  = 12'(c.growth_udp);
    end else begin
      growth_ip4a = 12'($urandom);
      growth_ip4b = 12'($urandom);
      growth_udp  = 12'($urandom);
    end
  endtask

  // Compare the head stage against the model and the invariants
  function automatic bit check_head(updater_case c);
    byte unsigned seen[PHV_BYTES];
    bit expected_en[NUM_PATCHES];
    bit ok = 1'b1;
    bit [15:0] header_sum;
    int first;

    if (c.model_error != "") begin
      $display("  FAIL %s: model cannot run (%s)", c.name, c.model_error);
      return 1'b0;
    end

    // Apply the patches the way the top does, in index order
    seen = c.phv;
    for (int p = 0; p < NUM_PATCHES; p++) begin
      if (patch[p].en) begin
        seen[2*patch[p].word]   = patch[p].value[15:8];
        seen[2*patch[p].word+1] = patch[p].value[7:0];
      end
    end

    expected_en[PATCH_IP4A_LEN]  = c.update_ip4_len[IP4A];
    expected_en[PATCH_IP4A_CSUM] = c.update_ip4_csum[IP4A];
    expected_en[PATCH_IP4B_LEN]  = c.update_ip4_len[IP4B];
    expected_en[PATCH_IP4B_CSUM] = c.update_ip4_csum[IP4B];
    expected_en[PATCH_UDP_LEN]   = c.update_udp_len;
    expected_en[PATCH_UDP_CSUM]  = c.update_udp_csum;
    for (int p = 0; p < NUM_PATCHES; p++) begin
      if (patch[p].en !== expected_en[p]) begin
        $display("  FAIL %s: patch %0d enable expected %0b seen %0b", c.name, p, expected_en[p],
                 patch[p].en);
        ok = 1'b0;
      end
    end

    for (int b = 0; b < PHV_BYTES; b += 2) begin
      if ({seen[b], seen[b+1]} !== {c.phv_out[b], c.phv_out[b+1]}) begin
        $display("  FAIL %s: PHV word at byte %0d expected %04h seen %04h (was %04h)", c.name, b, {
                 c.phv_out[b], c.phv_out[b+1]}, {seen[b], seen[b+1]}, {c.phv[b], c.phv[b+1]});
        ok = 1'b0;
      end
    end

    if (udp_zero !== c.udp_zero) begin
      $display("  FAIL %s: UDP_ZERO expected %0b seen %0b", c.name, c.udp_zero, udp_zero);
      ok = 1'b0;
    end
    if (len_wrap !== c.len_wrap) begin
      $display("  FAIL %s: LEN_WRAP expected %0b seen %0b", c.name, c.len_wrap, len_wrap);
      ok = 1'b0;
    end

    // Check that every rewritten IPv4 header sums to 0xFFFF
    for (int k = 0; k < 2; k++) begin
      if (c.update_ip4_csum[k]) begin
        longint unsigned total = 0;
        first = c.base[c.ip4_slot[k]];
        for (int b = first; b < first + c.len[c.ip4_slot[k]]; b += 2)
        total += 64'({seen[b], seen[b+1]});
        header_sum = fold(total);
        if (header_sum != 16'hFFFF) begin
          $display("  FAIL %s: IPv4 header %0d sums to %04h", c.name, k, header_sum);
          ok = 1'b0;
        end
      end
    end

    // Check that no UDP checksum leaves as zero unless a received zero is allowed
    if (c.update_udp_csum) begin
      first = c.base[c.udp_slot] + 6;
      if ({seen[first], seen[first+1]} == 16'h0000
          && !(c.l4_csum == 16'h0000 && (!c.ph_ipv6 || c.tunnel))) begin
        $display("  FAIL %s: UDP checksum sent as 0x0000", c.name);
        ok = 1'b0;
      end
    end
    if (!ok) describe(c);
    return ok;
  endfunction

  // Print the program of a failing case
  function automatic void describe(updater_case c);
    $display(
        "    policy: ip4a %0d csum %0b len %0b, ip4b %0d csum %0b len %0b, udp %0d csum %0b len %0b,",
        c.ip4_slot[IP4A], c.ip4_csum[IP4A], c.ip4_len[IP4A], c.ip4_slot[IP4B], c.ip4_csum[IP4B],
        c.ip4_len[IP4B], c.udp_slot, c.udp_csum, c.udp_len);
    $display("    ph %0d ipv6 %0b tunnel %0b, C %04h m %04h m' %04h, program valid %0b", c.ph_slot,
             c.ph_ipv6, c.tunnel, c.l4_csum, c.l4_sum, c.covered_sum, c.prog_ok);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (!(c.push[s] && c.pop[s])) begin
        $display("    slot %0d: base %0d len %0d index %0d push %0b pop %0b emitted %0b", s,
                 c.base[s], c.len[s], c.index[s], c.push[s], c.pop[s], c.emitted[s]);
      end
    end
  endfunction

  // Count the scenarios a case exercised
  function automatic void cover_case(updater_case c);
    bit pushed_after_udp = 1'b0;
    bit pushed_before_ip4 = 1'b0;
    bit named_not_emitted;

    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (c.is_pushed(s) && s > c.udp_slot) pushed_after_udp = 1'b1;
      if (c.is_pushed(s) && s < c.ip4_slot[IP4A]) pushed_before_ip4 = 1'b1;
    end
    named_not_emitted = c.prog_ok && (c.udp_csum || c.udp_len)
        && !(c.emitted[c.udp_slot] && c.emitted[c.ph_slot]);

    hits["udp checksum rewritten"] += c.update_udp_csum;
    hits["computed zero sent as 0xffff"] += c.computed_zero;
    hits["received zero over ipv4"] += c.update_udp_csum && c.l4_csum == 0 && !c.ph_ipv6;
    hits["received zero, ipv6 tunnel"] += c.update_udp_csum && c.l4_csum == 0 && c.ph_ipv6
        && c.tunnel;
    hits["received zero, ipv6 no tunnel"] += c.udp_zero;
    hits["received 0xffff"] += c.update_udp_csum && c.l4_csum == 16'hFFFF;
    hits["ipv6 pseudo-header"] += c.update_udp_csum && c.ph_ipv6;
    hits["ipv4 pseudo-header"] += c.update_udp_csum && !c.ph_ipv6;
    hits["length overflow"] += c.wrap_over;
    hits["length underflow"] += c.wrap_under;
    hits["ipv4 above udp rewritten"] += c.update_udp_csum
        && ((c.update_ip4_csum[IP4A] && c.ip4_slot[IP4A] > c.udp_slot)
        || (c.update_ip4_csum[IP4B] && c.ip4_slot[IP4B] > c.udp_slot));
    hits["shim pushed after udp"] += c.update_udp_len && pushed_after_udp;
    hits["push before ipv4"] += c.update_ip4_len[IP4A] && pushed_before_ip4;
    hits["udp or pseudo-header not emitted"] += named_not_emitted;
    hits["program not valid"] += !c.prog_ok;
  endfunction

  // Fail any scenario that no case reached
  function automatic void report_coverage();
    foreach (hits[name]) begin
      $display("[updater] covered %-34s %0d", name, hits[name]);
      if (hits[name] == 0) begin
        $display("  FAIL scenario never exercised: %s", name);
        failed++;
      end
    end
  endfunction

  // Score a case as it leaves the head stage
  function automatic void retire(updater_case c);
    retired++;
    cover_case(c);
    if (case_failed[c]) begin
      failed++;
    end else begin
      passed++;
    end
    if (c.name.substr(0, 5) != "random") begin
      $display("[updater] %-36s %s", c.name, case_failed[c] ? "FAIL" : "pass");
    end else if (retired % 1000 == 0) begin
      $display("[updater] %0d cases through, %0d failed", retired, failed);
    end
    case_failed.delete(c);
  endfunction

  // Run every queued case through the pipeline with random stalls and bubbles
  task automatic run_pipeline();
    int cycles = 0;
    bit busy;

    forever begin
      @(negedge clk);
      drive_inputs();
      advance = ($urandom_range(0, 3) != 0);
      #1;
      if (stage_case[PIPE_DEPTH] != null && !check_head(stage_case[PIPE_DEPTH])) begin
        case_failed[stage_case[PIPE_DEPTH]] = 1'b1;
      end

      @(posedge clk);
      if (advance) begin
        if (stage_case[PIPE_DEPTH] != null) retire(stage_case[PIPE_DEPTH]);
        for (int k = PIPE_DEPTH; k > 1; k--) stage_case[k] = stage_case[k-1];
        stage_case[1] = null;
        if (pending.size() != 0 && $urandom_range(0, 4) != 0) begin
          stage_case[1] = pending.pop_front();
          case_failed[stage_case[1]] = 1'b0;
          sent++;
        end
      end

      busy = (pending.size() != 0);
      for (int k = 1; k <= PIPE_DEPTH; k++) busy |= (stage_case[k] != null);
      if (!busy) break;
      cycles++;
      if (cycles > CYCLE_LIMIT) begin
        $display("  FAIL pipeline did not drain");
        failed++;
        break;
      end
    end
  endtask

  // Name both fields of IPv4 in slot 1 and of UDP in slot 2, with slot 1 as pseudo-header
  function automatic void name_ipv4_udp(updater_case c);
    c.ip4_slot[IP4A] = 1;
    c.ip4_csum[IP4A] = 1'b1;
    c.ip4_len[IP4A] = 1'b1;
    c.udp_slot = 2;
    c.udp_csum = 1'b1;
    c.udp_len = 1'b1;
    c.ph_slot = 1;
  endfunction

  // Build Ethernet, IPv4 and UDP with the IPv4 header as pseudo-header
  function automatic updater_case ipv4_udp(string name);
    updater_case c = new(name);
    c.set_slot(0, 0, 14);
    c.set_slot(1, 96, 20);
    c.set_slot(2, 32, 8);
    c.set_word(c.phv, 96 + 2, 16'd100);
    c.set_word(c.phv, 32 + 4, 16'd80);
    name_ipv4_udp(c);
    c.ip4_slot[IP4B] = 9;
    if (c.l4_csum == 16'h0000) c.l4_csum = 16'h1234;
    return c;
  endfunction

  // Add an IPv6 header as the pseudo-header slot in place of IPv4
  function automatic updater_case ipv6_udp(string name);
    updater_case c = ipv4_udp(name);
    c.set_slot(1, 120, 40);
    c.ip4_csum[IP4A] = 1'b0;
    c.ip4_len[IP4A] = 1'b0;
    c.ph_ipv6 = 1'b1;
    return c;
  endfunction

  // Push outer Ethernet, IPv4, UDP and VXLAN ahead of an inner stack
  function automatic updater_case encapsulated(string name);
    updater_case c = new(name);
    c.push_slot(0, 0, 14, 20);
    c.push_slot(1, 96, 20, 21);
    c.push_slot(2, 32, 8, 22);
    c.push_slot(3, 40, 8, 23);
    c.set_slot(4, 48, 14);
    c.set_slot(5, 140, 20);
    c.set_slot(6, 64, 8);
    c.set_word(c.phv, 96 + 2, 16'd0);
    c.set_word(c.phv, 32 + 4, 16'd0);
    c.set_word(c.phv, 140 + 2, 16'd1000);
    name_ipv4_udp(c);
    c.ip4_slot[IP4B] = 5;
    c.ip4_csum[IP4B] = 1'b1;
    c.ip4_len[IP4B] = 1'b1;
    if (c.l4_csum == 16'h0000) c.l4_csum = 16'h0101;
    return c;
  endfunction

  // Queue a case after predicting it
  function automatic void add(updater_case c);
    c.predict();
    pending.push_back(c);
  endfunction

  // Received checksum and the step from m to m'
  typedef struct {
    string     name;
    bit [15:0] received;
    int        delta;
  } checksum_aim_t;

  // Choose C and m so that the new checksum comes out as a given value before the zero rules
  function automatic void aim_checksum(updater_case c, bit [15:0] received, int delta);
    c.l4_csum = received;
    c.predict();
    c.l4_sum = 16'(int'(c.covered_sum) - delta);
  endfunction

  task automatic queue_directed();
    updater_case c;
    bit [15:0] inverse_sum;
    checksum_aim_t aims[5] = '{
      '{"C 0x0001 and m' = m + 1", 16'h0001, 1},
      '{"C 0xffff and m' = m - 1", 16'hFFFF, -1},
      '{"C 0xffff and m' = m", 16'hFFFF, 0},
      '{"C 0xfffe and m' = m + 1", 16'hFFFE, 1},
      '{"C 0x0001 and m' = m - 1", 16'h0001, -1}};

    c = ipv4_udp("ipv4 udp no growth");
    add(c);

    c = ipv4_udp("push before ipv4");
    c.push_slot(1, 20, 4, 11);
    c.set_slot(3, 96, 20, 1);
    c.push[2] = 1'b1;
    c.pop[2]  = 1'b1;
    c.set_slot(4, 32, 8, 2);
    c.ip4_slot[IP4A] = 3;
    c.udp_slot = 4;
    c.ph_slot = 3;
    add(c);

    c = ipv4_udp("shim pushed after udp");
    c.push_slot(5, 200, 8, 30);
    add(c);

    c = ipv4_udp("header popped after udp");
    c.pop_slot(4, 200, 12, 29);
    add(c);

    c = ipv6_udp("ipv6 pseudo-header");
    add(c);

    c = ipv4_udp("received zero over ipv4");
    c.l4_csum = 16'h0000;
    add(c);

    c = ipv6_udp("received zero over ipv6 tunnel");
    c.l4_csum = 16'h0000;
    c.tunnel = 1'b1;
    add(c);

    c = ipv6_udp("received zero over ipv6 no tunnel");
    c.l4_csum = 16'h0000;
    c.tunnel = 1'b0;
    add(c);

    c = ipv4_udp("received 0xffff");
    c.l4_csum = 16'hFFFF;
    add(c);

    c = ipv4_udp("tunnel bit with nonzero checksum");
    c.tunnel = 1'b1;
    add(c);

    c = ipv4_udp("computed zero sent as 0xffff");
    c.predict();
    inverse_sum = ~c.l4_sum;
    c.l4_csum   = fold(64'(inverse_sum) + 64'(c.covered_sum));
    add(c);

    foreach (aims[i]) begin
      c = ipv4_udp(aims[i].name);
      aim_checksum(c, aims[i].received, aims[i].delta);
      add(c);
    end

    c = ipv4_udp("length overflow");
    c.push_slot(5, 200, 16, 30);
    c.set_word(c.phv, 96 + 2, 16'hFFF8);
    add(c);

    c = ipv4_udp("length underflow");
    c.pop_slot(4, 200, 24, 29);
    c.set_word(c.phv, 32 + 4, 16'd12);
    add(c);

    c = ipv4_udp("exact 0xffff without wrap");
    c.push_slot(5, 200, 8, 30);
    c.set_word(c.phv, 96 + 2, 16'hFFF7);
    add(c);

    c = encapsulated("ipv4 above udp, both fields");
    add(c);

    c = encapsulated("ipv4 above udp, length only");
    c.ip4_csum[IP4B] = 1'b0;
    c.push_slot(7, 200, 8, 31);
    add(c);

    c = encapsulated("ipv4 above udp, checksum only");
    c.ip4_len[IP4B] = 1'b0;
    add(c);

    c = encapsulated("ipv4 above udp with pushed shim");
    c.push_slot(7, 200, 8, 31);
    add(c);

    c = ipv4_udp("ipv4 slot popped");
    c.pop[1] = 1'b1;
    add(c);

    c = ipv4_udp("udp slot not valid");
    c.bitmap[2] = 1'b0;
    add(c);

    c = ipv4_udp("pseudo-header slot not emitted");
    c.ip4_csum[IP4A] = 1'b0;
    c.ip4_len[IP4A] = 1'b0;
    c.set_slot(3, 120, 20, 12);
    c.bitmap[12] = 1'b0;
    c.ph_slot = 3;
    add(c);

    c = ipv4_udp("program not valid");
    c.prog_ok = 1'b0;
    add(c);

    c = ipv4_udp("ipv4 with 60-byte header");
    c.set_slot(1, 100, 60);
    c.set_word(c.phv, 100 + 2, 16'd300);
    add(c);

    c = ipv4_udp("pseudo-header in the udp slot");
    c.set_slot(2, 160, 48);
    c.ph_slot = 2;
    c.ph_ipv6 = 1'b1;
    add(c);

    c = ipv4_udp("length bits only");
    c.udp_csum = 1'b0;
    c.ip4_csum[IP4A] = 1'b0;
    c.push_slot(5, 200, 10, 30);
    add(c);
  endtask

  initial begin
    updater_case c;

    $display("[updater] directed cases, then %0d random programs", RANDOM_CASES);
    advance = 1'b0;
    for (int k = 1; k <= PIPE_DEPTH; k++) stage_case[k] = null;

    queue_directed();
    for (int n = 0; n < RANDOM_CASES; n++) begin
      c = new($sformatf("random %0d", n));
      c.randomize_case();
      add(c);
    end

    run_pipeline();

    report_coverage();
    if (sent != retired) begin
      $display("  FAIL %0d cases sent but %0d checked", sent, retired);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
