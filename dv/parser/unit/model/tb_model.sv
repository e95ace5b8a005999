// Parser reference model self-test

module tb_model;

  import prs_model_pkg::*;

  int passed = 0;
  int failed = 0;

  task automatic check(string name, bit ok, string detail = "");
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s %s", name, detail);
    end
  endtask

  task automatic check_result(string name, prs_result_t expected, prs_result_t seen);
    string diff = prs_result_diff(expected, seen);
    check(name, diff == "", diff);
  endtask

  // Expected result, with the error flag set by any cause
  function automatic prs_result_t result_of(bit [1791:0] phv, bit [31:0] bitmap, bit [3:0] prog,
                                            bit [7:0] offset, bit [5:0] cause = 0,
                                            bit [15:0] l4_csum = 0, bit [15:0] l4_sum = 0);
    prs_result_t result = '0;
    result.phv = phv;
    result.bitmap = bitmap;
    result.prog = prog;
    result.offset = offset;
    result.l4_csum = l4_csum;
    result.l4_sum = l4_sum;
    result.error = cause != 0;
    result.cause = cause;
    return result;
  endfunction

  // Action words in register terms
  function automatic bit [31:0] act0(bit [7:0] next_state, bit [5:0] off0 = 0, bit [5:0] off1 = 0,
                                     bit [5:0] off2 = 0);
    return {2'b0, off2, 2'b0, off1, 2'b0, off0, next_state};
  endfunction

  function automatic bit [31:0] act1(bit [7:0] len_const, bit [1:0] len_sel = 0,
                                     bit [1:0] len_mode = 0, bit done = 0, bit [5:0] off3 = 0);
    return {7'd0, done, 4'd0, len_mode, len_sel, len_const, 2'b0, off3};
  endfunction

  function automatic bit [31:0] act2(bit inst_en, bit [4:0] inst, bit ext_en, bit [7:0] base,
                                     bit prog_en = 0, bit [3:0] prog = 0);
    return {7'd0, prog_en, prog, 3'd0, ext_en, base, inst_en, 2'b0, inst};
  endfunction

  function automatic bit [31:0] act3(bit ip_mark, bit ip_v6, bit l4_mark, bit udp_len,
                                     bit [5:0] csum_off = 0, bit [7:0] proto = 0);
    return {proto, 2'b0, csum_off, 6'd0, udp_len, l4_mark, 6'd0, ip_v6, ip_mark};
  endfunction

  function automatic bit [40:0] key(bit gen, bit [7:0] state, bit [7:0] b0 = 0, bit [7:0] b1 = 0,
                                    bit [7:0] b2 = 0, bit [7:0] b3 = 0);
    return {gen, state, b3, b2, b1, b0};
  endfunction

  function automatic bit [31:0] offs(bit [5:0] o0, bit [5:0] o1 = 0, bit [5:0] o2 = 0,
                                     bit [5:0] o3 = 0);
    return {2'b0, o3, 2'b0, o2, 2'b0, o1, 2'b0, o0};
  endfunction

  // Load the generator's graph into a model through APB writes
  function automatic prs_model load(prs_graph_gen graph);
    prs_model model = new();
    bit [11:0] addr[$];
    bit [31:0] data[$];
    graph.writes(addr, data);
    foreach (addr[i]) model.apb_write(addr[i], data[i], 4'hF);
    return model;
  endfunction

  function automatic prs_packet make_packet(string name, byte unsigned bytes[$]);
    prs_packet pkt = new();
    pkt.name  = name;
    pkt.data  = bytes;
    pkt.tuser = 0;
    return pkt;
  endfunction

  // Plain ones-complement fold, kept apart from the model on purpose
  function automatic bit [15:0] fold(int unsigned total);
    while (total > 16'hFFFF) total = (total & 16'hFFFF) + (total >> 16);
    return total[15:0];
  endfunction

  function automatic bit [1791:0] phv_of(byte unsigned bytes[$], int unsigned from, int unsigned to,
                                         bit [1791:0] phv = '0, int unsigned base = 0);
    for (int unsigned p = from; p < to; p++)
    if (base + p - from < 224) phv[8*(base+p-from)+:8] = bytes[p];
    return phv;
  endfunction

  typedef byte unsigned bytes_t[$];

  // Bytes from hex digits, spaces ignored
  function automatic bytes_t hex_bytes(string text);
    bytes_t bytes;
    string  digits = "";
    foreach (text[i]) if (text[i] != " ") digits = {digits, text.substr(i, i)};
    for (int i = 0; i + 1 < digits.len(); i += 2) begin
      bytes.push_back(8'(digits.substr(i, i + 1).atohex()));
    end
    return bytes;
  endfunction

  // Ethernet header from 66:77:88:99:AA:BB to 00:11:22:33:44:55
  function automatic bytes_t ethernet(bit [15:0] ethertype);
    return {hex_bytes("0011 2233 4455 6677 8899 AABB"), ethertype[15:8], ethertype[7:0]};
  endfunction

  // Ethernet, IPv4, UDP and four bytes of payload
  function automatic void eth_ipv4_udp(ref byte unsigned bytes[$], input bit [7:0] proto,
                                       input bit [15:0] csum);
    bytes = {
      ethernet(16'h0800),
      hex_bytes("4500 0020 0001 0000 40"),
      proto,
      hex_bytes("1234 0A00 0001 0A00 0002 1234 5678 000C"),
      csum[15:8],
      csum[7:0],
      hex_bytes("DEAD BEEF")
    };
  endfunction

  // Ethernet, IPv4 and UDP, with a catch-all entry behind the IPv4 one
  function automatic void eth_ipv4_graph(prs_graph_gen graph, bit udp_len, bit [7:0] proto);
    graph.clear();
    graph.add_entry(0, key(0, 8'h00, 8'h08, 8'h00), {1'b1, 8'hFF, 16'h0000, 16'hFFFF}, 1, act0(
                    8'h01, 0, 9), act1(14), act2(1, 0, 1, 0, 1, 3), act3(0, 0, 0, 0));
    graph.add_entry(1, key(0, 8'h01, 8'h45, proto), {1'b1, 8'hFF, 16'h0000, 16'hFFFF}, 1, act0(8'h02
                    ), act1(0, 0, 1), act2(1, 1, 1, 14), act3(1, 0, 0, 0));
    graph.add_entry(2, key(0, 8'h02), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h00), act1(8, 0, 0, 1), act2(
                    1, 2, 1, 34), act3(0, 0, 1, udp_len, 6, proto));
    graph.add_entry(3, key(0, 8'h01), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h00), act1(20, 0, 0, 1), act2(
                    1, 5, 1, 100), act3(0, 0, 0, 0));
    graph.add_entry(4, key(0, 8'h02), {1'b1, 8'hFF, 32'h0}, 0, act0(8'h00), act1(4, 0, 0, 1), act2(
                    1, 7, 0, 0), act3(0, 0, 0, 0));
    graph.set_start(0, 8'h00, offs(12, 13));
    graph.set_progs(4'h2, 4'hE);
  endfunction

  // Load the IPv4 graph into a model and build the packet for it
  function automatic prs_model ipv4_case(prs_graph_gen graph, bit udp_len, bit [7:0] proto,
                                         bit [15:0] csum, ref byte unsigned bytes[$]);
    eth_ipv4_graph(graph, udp_len, proto);
    eth_ipv4_udp(bytes, proto, csum);
    return load(graph);
  endfunction

  task automatic test_ipv4_udp();
    prs_graph_gen graph = new(1);
    prs_model model;
    byte unsigned bytes[$];
    prs_result_t expected;
    int unsigned total;
    $display("-- Ethernet, IPv4, UDP");

    model = ipv4_case(graph, 1, 8'd17, 16'hABCD, bytes);

    // Sum the words by hand: addresses, protocol, UDP length, UDP header with its checksum zero
    total = 16'h0A00 + 16'h0001 + 16'h0A00 + 16'h0002 + 16'h0011 + 16'h000C;
    total += 16'h1234 + 16'h5678 + 16'h000C + 16'h0000;
    check("ipv4_udp hand sum", fold(total) == 16'h7CD8, $sformatf("%04h", fold(total)));

    expected = result_of(phv_of(bytes, 0, 42), 32'h7, 4'h3, 42, 0, 16'hABCD, 16'h7CD8);
    check_result("ipv4_udp", expected, model.predict(make_packet("ipv4_udp", bytes)));
    check_result("ipv4_udp generator", expected, graph.predict(make_packet("ipv4_udp", bytes)));

    // Take the L4 length from the IPv4 total length, 32 - 20
    model = ipv4_case(graph, 0, 8'd17, 16'hABCD, bytes);
    check_result("ipv4_udp ip length", expected, model.predict(make_packet("ip_len", bytes)));

    // Keep a zero UDP checksum as it is
    model = ipv4_case(graph, 1, 8'd17, 16'h0000, bytes);
    expected.phv = phv_of(bytes, 0, 42);
    expected.l4_csum = 16'h0000;
    check_result("udp csum zero", expected, model.predict(make_packet("udp_zero", bytes)));

    // Send a zero checksum of another protocol as 0xFFFF, with protocol word 0x0006
    model = ipv4_case(graph, 1, 8'd6, 16'h0000, bytes);
    expected.phv = phv_of(bytes, 0, 42);
    expected.l4_csum = 16'hFFFF;
    expected.l4_sum = fold(16'h7CD8 - 16'h0011 + 16'h0006);
    check_result("proto 6 csum zero", expected, model.predict(make_packet("tcp_zero", bytes)));

    // Fall through to the catch-all entry 3 on an IPv4 header with options
    model = ipv4_case(graph, 1, 8'd17, 16'hABCD, bytes);
    bytes[14] = 8'h46;
    expected = result_of(phv_of(bytes, 14, 34, phv_of(bytes, 0, 14), 100), 32'h21, 4'h3, 34);
    check_result("priority catch-all", expected, model.predict(make_packet("ihl6", bytes)));

    // End with NO_MATCH on another ethertype
    bytes[12] = 8'h86;
    expected  = result_of('0, 0, 4'hE, 0, 6'h01);
    check_result("no match", expected, model.predict(make_packet("nomatch", bytes)));
  endtask

  task automatic test_ipv6_tcp();
    prs_graph_gen graph = new(2);
    prs_model model;
    byte unsigned bytes[$];
    prs_result_t expected;
    int unsigned total;
    $display("-- Ethernet, IPv6, TCP");

    graph.clear();
    graph.add_entry(10, key(1, 8'h00, 8'h86, 8'hDD), {1'b0, 8'hFF, 16'h0000, 16'hFFFF}, 1, act0(
                    8'h20, 6), act1(14), act2(1, 0, 1, 0), act3(0, 0, 0, 0));
    graph.add_entry(11, key(1, 8'h20, 8'h06), {1'b1, 8'hFF, 24'h0, 8'hFF}, 1, act0(8'h30, 12), act1(
                    40), act2(1, 3, 1, 14), act3(1, 1, 0, 0));
    graph.add_entry(12, key(1, 8'h30), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h00), act1(0, 0, 2, 1), act2(
                    1, 4, 1, 54, 1, 9), act3(0, 0, 1, 0, 16, 8'd6));
    graph.set_start(1, 8'h00, offs(12, 13));
    graph.set_progs(4'h1, 4'hF);
    model = load(graph);

    bytes = {
      ethernet(16'h86DD),
      hex_bytes("6000 0000 0014 0640"),
      hex_bytes("2001 0DB8 0000 0000 0000 0000 0000 0001"),
      hex_bytes("2001 0DB8 0000 0000 0000 0000 0000 0002"),
      hex_bytes("0050 1F90 0000 0001 0000 0000 5010 FFFF 1234 0000")
    };

    // Addresses, protocol 6, length 20 + 40 - 40, TCP header with its checksum zero
    total = 2 * 16'h2001 + 2 * 16'h0DB8 + 16'h0001 + 16'h0002 + 16'h0006 + 16'h0014;
    total += 16'h0050 + 16'h1F90 + 16'h0001 + 16'h5010 + 16'hFFFF;
    check("ipv6_tcp hand sum", fold(total) == 16'hCB80, $sformatf("%04h", fold(total)));

    expected = result_of(phv_of(bytes, 0, 74), 32'h19, 4'h9, 74, 0, 16'h1234, 16'hCB80);
    check_result("ipv6_tcp", expected, model.predict(make_packet("ipv6_tcp", bytes)));

    // Match entry 10, which masks GEN, and miss entry 11 of generation 1
    model.apb_write(PRS_START, 32'h0000_0000, 4'hF);
    expected = result_of(phv_of(bytes, 0, 14), 32'h1, 4'hF, 14, 6'h01);
    check_result("other generation", expected, model.predict(make_packet("gen0", bytes)));

    // Write START with strobe 0 only
    model.apb_write(PRS_START, 32'h0000_0100, 4'hF);
    model.apb_write(PRS_START, 32'h0000_0000, 4'h1);
    check("start strobes", model.reg_read(PRS_START) == 32'h0000_0100);
  endtask

  task automatic test_depth();
    prs_graph_gen graph = new(3);
    prs_model model;
    byte unsigned bytes[$];
    prs_result_t expected;
    $display("-- DEPTH");

    graph.clear();
    graph.add_entry(63, key(0, 8'h07), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h07), act1(4), act2(
                    1, 31, 1, 0, 1, 5), act3(0, 0, 0, 0));
    graph.set_start(0, 8'h07, 0);
    graph.set_progs(4'h5, 4'hC);
    model = load(graph);
    for (int p = 0; p < 64; p++) bytes.push_back(p);

    // Ten headers of four bytes, each written over PHV bytes 0 to 3
    expected = result_of(phv_of(bytes, 36, 40), 32'h8000_0000, 4'hC, 40, 6'h02);
    check_result("depth", expected, model.predict(make_packet("depth", bytes)));

    // Run ten lookahead steps
    graph.add_entry(63, key(0, 8'h07), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h07), act1(0), act2(
                    1, 31, 1, 0), act3(0, 0, 0, 0));
    model = load(graph);
    expected.phv = '0;
    expected.offset = 0;
    check_result("depth lookahead", expected, model.predict(make_packet("depth0", bytes)));

    // Take the tenth header with DONE
    graph.add_entry(63, key(0, 8'h07), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h07), act1(4), act2(
                    1, 31, 1, 0, 1, 5), act3(0, 0, 0, 0));
    graph.add_entry(0, key(0, 8'h07, 8'd36), {1'b1, 8'hFF, 32'hFF}, 1, act0(8'h07), act1(4, 0, 0, 1
                    ), act2(1, 30, 0, 0), act3(0, 0, 0, 0));
    model = load(graph);
    expected = result_of(phv_of(bytes, 32, 36), 32'hC000_0000, 4'h5, 40);
    check_result("done on tenth", expected, model.predict(make_packet("done10", bytes)));
  endtask

  task automatic test_window_short();
    prs_graph_gen graph = new(4);
    prs_model model;
    byte unsigned bytes[$];
    prs_result_t expected;
    prs_packet pkt;
    $display("-- WINDOW and SHORT");

    // 16 + 8 x byte 0, after a first header of 20
    graph.clear();
    graph.add_entry(0, key(0, 8'h00), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h01), act1(20), act2(
                    1, 0, 1, 0), act3(0, 0, 0, 0));
    graph.add_entry(1, key(0, 8'h01), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h00), act1(16, 0, 3, 1), act2(
                    1, 1, 1, 20), act3(0, 0, 0, 0));
    graph.set_start(0, 8'h00, 0);
    graph.set_progs(4'h0, 4'h8);
    model = load(graph);
    for (int p = 0; p < 100; p++) bytes.push_back(p);
    bytes[20] = 40;

    // 20 + 16 + 320 is past byte 255 and past the 100 bytes
    expected  = result_of(phv_of(bytes, 0, 20), 32'h1, 4'h8, 20, 6'h0C);
    check_result("window+short", expected, model.predict(make_packet("ws", bytes)));

    // Same header in a packet of five beats
    while (bytes.size() < 300) bytes.push_back(bytes.size());
    expected.cause = 6'h04;
    check_result("window long packet", expected, model.predict(make_packet("w", bytes)));

    // 20 + 16 + 216 = 252 fits the window but not 100 bytes
    bytes = bytes[0:99];
    bytes[20] = 27;
    expected.cause = 6'h08;
    check_result("short", expected, model.predict(make_packet("s", bytes)));

    // End at 255 in a packet of 255 bytes, extracting the 235-byte header's first 64 bytes
    while (bytes.size() < 255) bytes.push_back(bytes.size());
    bytes[20] = 27;
    graph.add_entry(1, key(0, 8'h01), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h00), act1(19, 0, 3, 1), act2(
                    1, 1, 1, 20), act3(0, 0, 0, 0));
    model = load(graph);
    expected = result_of(phv_of(bytes, 20, 84, phv_of(bytes, 0, 20), 20), 32'h3, 4'h0, 255);
    check_result("end at 255", expected, model.predict(make_packet("e255", bytes)));

    // End at 256 in four full beats, WINDOW without SHORT
    bytes.push_back(255);
    graph.add_entry(1, key(0, 8'h01), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h00), act1(20, 0, 3, 1), act2(
                    1, 1, 1, 20), act3(0, 0, 0, 0));
    model = load(graph);
    expected = result_of(phv_of(bytes, 0, 20), 32'h1, 4'h8, 20, 6'h04);
    check_result("end at 256", expected, model.predict(make_packet("e256", bytes)));

    // Drop the bytes past PHV byte 223 and let the later header win the overlap
    graph.clear();
    graph.add_entry(0, key(0, 8'h00), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h01), act1(10), act2(
                    0, 0, 1, 220), act3(0, 0, 0, 0));
    graph.add_entry(1, key(0, 8'h01), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h00), act1(6, 0, 0, 1), act2(
                    0, 0, 1, 218), act3(0, 0, 0, 0));
    model = load(graph);
    pkt = make_packet("edge", bytes);
    expected = '0;
    expected.phv[8*220+:32] = {bytes[3], bytes[2], bytes[1], bytes[0]};
    expected.phv[8*218+:48] = {bytes[15], bytes[14], bytes[13], bytes[12], bytes[11], bytes[10]};
    expected.offset = 16;
    check_result("phv edge", expected, model.predict(pkt));
  endtask

  task automatic test_upstream();
    prs_graph_gen graph = new(5);
    prs_model model;
    byte unsigned bytes[$];
    prs_result_t expected, clean;
    prs_packet pkt;
    $display("-- UPSTREAM and ODD");

    // One header of nine bytes marked L4, protocol 17, no IP header
    graph.clear();
    graph.add_entry(5, key(0, 8'h00), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h00), act1(9, 0, 0, 1), act2(
                    1, 9, 1, 0), act3(0, 0, 1, 1, 6, 8'd17));
    graph.set_progs(4'h3, 4'hD);
    model = load(graph);
    for (int p = 0; p < 100; p++) bytes.push_back(8'h11 * (p % 15));

    // Protocol 0x0011, UDP length 0x4455, then 0011 2233 4455 0000 8800 with the pad
    expected = result_of(
        phv_of(
            bytes, 0, 9
        ),
        32'h200,
        4'hD,
        9,
        6'h10,
        16'h6677,
        fold(
            16'h0011 + 16'h4455 + 16'h0011 + 16'h2233 + 16'h4455 + 16'h8800)
    );
    clean = expected;
    check_result("odd", expected, model.predict(make_packet("odd", bytes)));

    // Hole in the first beat's tkeep
    pkt = make_packet("hole", bytes);
    pkt.tkeep = '{64'hFFFF_FFFF_FFFF_FFFE, prs_keep_of(36)};
    expected.cause = 6'h30;
    check_result("tkeep hole", expected, model.predict(pkt));

    // Last beat 0b101 counts two bytes, so the packet is 66 bytes long
    pkt.tkeep = '{64'hFFFF_FFFF_FFFF_FFFF, 64'h5};
    check_result("tkeep gap", expected, model.predict(pkt));
    pkt.tkeep = '{64'hFFFF_FFFF_FFFF_FFFF, 64'h0};
    check_result("tkeep zero", expected, model.predict(pkt));

    // Truncate to 8 bytes with tkeep, so the header is SHORT
    pkt.tkeep = '{prs_keep_of(8)};
    expected  = result_of('0, 0, 4'hD, 0, 6'h08);
    check_result("tkeep length", expected, model.predict(pkt));

    // tuser on the last of four beats counts, on the fifth it does not
    pkt.tkeep.delete();
    while (bytes.size() < 256) bytes.push_back(0);
    pkt.data = bytes;
    pkt.tuser = 1;
    expected = clean;
    expected.cause = 6'h30;
    check_result("tuser beat 4", expected, model.predict(pkt));
    pkt.data.push_back(0);
    expected.cause = 6'h10;
    check_result("tuser beat 5", expected, model.predict(pkt));

    // A hole in beat 5 does not count either
    pkt.tuser = 0;
    pkt.tkeep = '{'1, '1, '1, '1, 64'h2};
    check_result("tkeep beat 5", expected, model.predict(pkt));
    check("beat api", pkt.beats() == 5 && pkt.beat_keep(4) == 64'h2 && pkt.beat_keep(5) == 0);
  endtask

  task automatic test_registers();
    prs_model model = new();
    prs_result_t result;
    prs_packet pkt;
    byte unsigned bytes[$];
    $display("-- Registers");

    check("id", model.reg_read(PRS_ID) == 32'h4750_0001);
    model.apb_write(PRS_START_OFFSETS, 32'hFFFF_FFFF, 4'hF);
    check("offsets bits", model.reg_read(PRS_START_OFFSETS) == 32'h3F3F_3F3F);
    model.apb_write(PRS_PROGS, 32'hFFFF_FFFF, 4'h2);
    check("progs strobe", model.reg_read(PRS_PROGS) == 32'h0000_0F00);
    model.apb_write(PRS_CTRL, 32'h3, 4'hF);
    check("ctrl", model.reg_read(PRS_CTRL) == 32'h1);
    model.apb_write(PRS_ID, 32'h0, 4'hF);
    check("id read-only", model.reg_read(PRS_ID) == 32'h4750_0001);

    // Commit entry 9 and read it back
    model.apb_write(PRS_STAGE_VALUE0, 32'h0000_0042, 4'hF);
    model.apb_write(PRS_STAGE_VALUE1, 32'hFFFF_FF00, 4'hF);
    model.apb_write(PRS_STAGE_MASK0, 32'h0000_00FF, 4'hF);
    model.apb_write(PRS_STAGE_MASK1, 32'hFFFF_FFFF, 4'hF);
    model.apb_write(PRS_STAGE_VALID, 32'hFFFF_FFFF, 4'hF);
    model.apb_write(PRS_STAGE_ACTION0, 32'hFFFF_FFFF, 4'hF);
    model.apb_write(PRS_STAGE_ACTION1, 32'h0100_0500, 4'hF);
    model.apb_write(PRS_STAGE_ACTION2, 32'hFFFF_FFFF, 4'hF);
    model.apb_write(PRS_STAGE_ACTION3, 32'h0000_0000, 4'hF);
    check("stage bits", model.reg_read(PRS_STAGE_VALUE1) == 32'h100 && model.reg_read(
          PRS_STAGE_MASK1) == 32'h1FF && model.reg_read(PRS_STAGE_ACTION0
          ) == 32'h3F3F_3FFF && model.reg_read(PRS_STAGE_ACTION2) == 32'h01F1_FF9F);
    model.apb_write(PRS_COMMIT, 32'h9, 4'hE);
    model.apb_write(PRS_START, 32'h100, 4'hF);
    check("start offsets active", model.core.offsets[3] == 6'h3F);

    // No entry without strobe 0, then entry 9
    for (int p = 0; p < 64; p++) bytes.push_back(8'h42);
    pkt = make_packet("reg", bytes);
    check("commit strobe", model.causes(pkt) == 6'h01);
    model.apb_write(PRS_START_OFFSETS, 32'h0, 4'hF);
    model.apb_write(PRS_START, 32'h100, 4'h0);
    model.apb_write(PRS_COMMIT, 32'h9, 4'h1);
    result = model.predict(pkt);
    check("commit",
          result.cause == 0 && result.offset == 5 && result.bitmap == 32'h8000_0000 &&
                    result.prog == 4'hF,
          $sformatf("%p", result.cause));

    // Read back into cleared staging registers
    model.apb_write(PRS_STAGE_VALUE0, 32'h0, 4'hF);
    model.apb_write(PRS_STAGE_ACTION1, 32'h0, 4'hF);
    model.apb_write(PRS_READBACK, 32'h9, 4'hF);
    check("readback", model.reg_read(PRS_STAGE_VALUE0) == 32'h42 && model.reg_read(PRS_STAGE_ACTION1
          ) == 32'h0100_0500 && model.reg_read(PRS_STAGE_VALID) == 1);

    // Reset clears the valid bit and keeps the contents
    model.reset();
    check("reset regs", model.reg_read(PRS_START) == 0 && model.reg_read(PRS_STAGE_VALUE0
          ) == 0 && model.reg_read(PRS_PROGS) == 0 && model.reg_read(PRS_CTRL) == 0);
    model.apb_write(PRS_START, 32'h100, 4'hF);
    check("reset valid", model.causes(pkt) == 6'h01);
    model.apb_write(PRS_READBACK, 32'h9, 4'hF);
    check("reset keeps", model.reg_read(PRS_STAGE_VALUE0) == 32'h42 && model.reg_read(
          PRS_STAGE_VALID) == 0);
  endtask

  // The APB path and the generator's own copy must agree, and every cause must come up
  task automatic test_random();
    int unsigned seen[6];
    int unsigned clean = 0, total = 0, mismatches = 0, long_packets = 0;
    int unsigned covered[15];
    $display("-- Random graphs");
    foreach (seen[c]) seen[c] = 0;
    foreach (covered[c]) covered[c] = 0;
    for (int seed = 1; seed <= 40; seed++) begin
      prs_graph_gen graph = new(seed);
      prs_model model;
      graph.make_random(1 + (seed * 7) % 64);
      model = load(graph);
      for (int n = 0; n < 100; n++) begin
        prs_packet pkt = graph.packet(seed % 2 ? 600 : 200);
        prs_result_t result = model.predict(pkt);
        string diff = prs_result_diff(graph.predict(pkt), result);
        total++;
        if (diff != "") begin
          mismatches++;
          if (mismatches < 5) $display("  %s: %s", pkt.name, diff);
        end
        if (pkt.data.size() < 1 || pkt.data.size() > (seed % 2 ? 600 : 200)) mismatches++;
        if (pkt.beats() > 4) long_packets++;
        if (result.cause == 0) clean++;
        if (result.l4_sum != 0) covered[0]++;
        if (result.phv != 0) covered[1]++;
        for (int h = 0; h < model.core.taken; h++) begin
          prs_action_t a = prs_decode(model.core.entries[model.core.hit_entry[h]].action);
          covered[2+a.len_mode]++;
          if (a.ip_mark && a.ip_v6) covered[6]++;
          if (a.ip_mark && !a.ip_v6) covered[7]++;
          if (a.l4_mark && a.l4_udp_len) covered[8]++;
          if (a.l4_mark && !a.l4_udp_len) covered[9]++;
          if (a.ext_en && a.ext_base + model.core.hit_len[h] > 224) covered[10]++;
          if (model.core.hit_entry[h] >= 32) covered[11]++;
          if (a.prog_en) covered[12]++;
          if (a.inst_en) covered[13]++;
          if (a.ext_en) covered[14]++;
        end
        for (int c = 0; c < 6; c++) if (result.cause[c]) seen[c]++;
      end
    end
    $display("  %0d packets: %0d clean, %0d longer than the window", total, clean, long_packets);
    $display("  causes: no_match %0d depth %0d window %0d short %0d odd %0d upstream %0d", seen[0],
             seen[1], seen[2], seen[3], seen[4], seen[5]);
    $display(
        "  sum %0d phv %0d modes %0d %0d %0d %0d ipv6 %0d ipv4 %0d udp %0d l4 %0d past 223 %0d high %0d prog %0d inst %0d ext %0d",
        covered[0], covered[1], covered[2], covered[3], covered[4], covered[5], covered[6],
        covered[7], covered[8], covered[9], covered[10], covered[11], covered[12], covered[13],
        covered[14]);
    check("random model agrees", mismatches == 0, $sformatf("%0d packets differ", mismatches));
    for (int c = 0; c < 15; c++) check($sformatf("random cover %0d", c), covered[c] >= 10);
    check("random clean share", clean * 5 >= total, $sformatf("%0d of %0d", clean, total));
    for (int c = 0; c < 6; c++) check($sformatf("random cause %0d", c), seen[c] >= 10);
  endtask

  // Two lookups across a COMMIT that changes both entries
  task automatic test_across();
    prs_graph_gen graph = new(1);
    prs_model model;
    prs_table images[$];
    prs_result_t results[$];
    int unsigned newest[$];
    prs_packet pkt;
    byte unsigned bytes[$];
    bit [31:0] bitmaps[$];
    $display("-- Lookups across COMMITs");

    graph.clear();
    graph.add_entry(0, key(0, 8'h00), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h01), act1(4), act2(1, 0, 0, 0
                    ), act3(0, 0, 0, 0));
    graph.add_entry(1, key(0, 8'h01), {1'b1, 8'hFF, 32'h0}, 1, act0(8'h00), act1(4, 0, 0, 1), act2(
                    1, 1, 0, 0), act3(0, 0, 0, 0));
    graph.set_start(0, 8'h00, offs(0));
    model = load(graph);
    images.push_back(model.snapshot());
    images.push_back(images[0].copy());
    images[1].entries[0].action[95:64] = act2(1, 2, 0, 0);
    images[1].entries[1].action[95:64] = act2(1, 3, 0, 0);
    for (int p = 0; p < 16; p++) bytes.push_back(8'(p));
    pkt = make_packet("across", bytes);

    // Old then old, old then new, new then new, never new then old
    model.predict_across(pkt, images, results, newest);
    foreach (results[i]) bitmaps.push_back(results[i].bitmap);
    check("across count", results.size() == 3, $sformatf("%0d results", results.size()));
    check("across results",
          results.size() == 3 && bitmaps[0] == 32'h3 && bitmaps[1] == 32'h9 && bitmaps[2] == 32'hC,
          $sformatf("%p", bitmaps));
    check("across newest", newest.size() == 3 && newest[0] == 0 && newest[1] == 1 && newest[2] == 1,
          $sformatf("%p", newest));
    check("across leaves the entries", model.predict(pkt).bitmap == 32'h3);

    // One image gives the plain prediction
    images.delete();
    images.push_back(model.snapshot());
    model.predict_across(pkt, images, results, newest);
    check("across one image", results.size() == 1 && prs_result_diff(model.predict(pkt), results[0]
          ) == "");
  endtask

  task automatic test_diff();
    prs_result_t first = '0, second = '0;
    $display("-- Result compare");
    check("diff equal", prs_result_diff(first, second) == "");
    second.phv[8*223+:8] = 8'h5A;
    second.l4_sum = 16'h0001;
    check("diff names", prs_result_diff(first, second
          ) == "expected/seen: l4_sum 0000/0001 phv [223] 00/5a", prs_result_diff(first, second));
  endtask

  initial begin
    test_diff();
    test_ipv4_udp();
    test_ipv6_tcp();
    test_depth();
    test_window_short();
    test_upstream();
    test_registers();
    test_random();
    test_across();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end

endmodule
