// Parser top-level testbench

module tb_parser;
  import prs_model_pkg::*;
  import prs_tb_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  prs_if bus (.clk(clk));

  `include "prs_dut.svh"

  // Handshake rules
  input_held :
  assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1)
      bus.s_tvalid && bus.s_tready !== 1'b1 |=> bus.s_tvalid &&
      $stable(
      {bus.s_tdata, bus.s_tkeep, bus.s_tlast, bus.s_tuser}
  ))
  else tally(1'b0, "input beat withdrawn or changed before it was taken");

  output_held :
  assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1)
      bus.m_tvalid && !bus.m_tready |=> bus.m_tvalid &&
      $stable(
      {bus.m_tdata, bus.m_tkeep, bus.m_tlast, bus.m_tuser}
  ))
  else tally(1'b0, "o_m_tvalid dropped or packet output changed before the beat was taken");

  phv_held :
  assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1)
      bus.phv_valid && !bus.phv_ready |=> bus.phv_valid && $stable(
      {bus.phv_data,
      bus.phv_bitmap, bus.phv_prog, bus.phv_offset, bus.phv_l4_csum, bus.phv_l4_sum,
      bus.phv_error, bus.phv_cause}
  ))
  else tally(1'b0, "o_phv_valid dropped or PHV changed before it was taken");

  outputs_known :
  assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1) !$isunknown(
      {bus.s_tready, bus.m_tvalid, bus.phv_valid, bus.pready}
  ))
  else tally(1'b0, "handshake output unknown");

  prs_bench bench;
  bit       traffic_stop;

  // Smoke graph: Ethernet, IPv4 with UDP or TCP
  localparam bit [31:0] UDP_ACTION1 = 32'h0100_0800;

  function automatic void smoke_graph(bit gen_specific = 0);
    prs_graph_gen gen = bench.gen;
    gen.clear();
    gen.add_entry(0, key(0, 1, 8'h08, 8'h00), key(0, 8'hFF, 8'hFF, 8'hFF), 1, action0(2, 0, 9, 0),
                  action1(0, 14, 0, 0, 0), action2(1, 0, 1, 0), 0);
    gen.add_entry(1, key(0, 2, 8'h45, 8'd17), key(0, 8'hFF, 8'hFF, 8'hFF), 1, action0(3, 0, 0, 0),
                  action1(0, 0, 0, 1, 0), action2(1, 1, 1, 14), action3(1, 0, 0, 0, 0, 0));
    gen.add_entry(2, key(0, 2, 8'h45, 8'd6), key(0, 8'hFF, 8'hFF, 8'hFF), 1, action0(4, 0, 0, 0),
                  action1(0, 0, 0, 1, 0), action2(1, 1, 1, 14), action3(1, 0, 0, 0, 0, 0));
    gen.add_entry(3, key(0, 3), key(gen_specific, 8'hFF), 1, action0(0, 0, 0, 0), UDP_ACTION1,
                  action2(1, 2, 1, 34, 1, 2), action3(0, 0, 1, 1, 6, 17));
    gen.add_entry(4, key(0, 4), key(0, 8'hFF), 1, action0(0, 0, 0, 0), action1(0, 20, 0, 0, 1),
                  action2(1, 3, 1, 34, 1, 3), action3(0, 0, 1, 0, 16, 6));
    gen.set_start(0, 1, offsets_word(12, 13, 0, 0));
    gen.set_progs(1, 15);
  endfunction

  // Hop graph: a header's first byte picks its kind, its second byte its length
  function automatic void hop_graph();
    prs_graph_gen gen = bench.gen;
    bit [40:0] mask = key(0, 8'hFF, 8'hFF);
    bit [7:0] bases[4] = '{200, 220, 223, 250};
    gen.clear();
    gen.add_entry(0, key(0, 1, 8'h80), mask, 1, action0(1, 0, 1, 2), action1(3, 0, 1, 3, 0),
                  action2(1, 0, 0, 0), 0);
    for (int c = 0; c < 4; c++) begin
      gen.add_entry(1 + c, key(0, 1, 8'hC0 + 8'(c)), mask, 1, action0(1, 0, 1, 2), action1(
                    3, 8'(c), 1, 1, 0), action2(1, 5'(1 + c), 1, 8'(10 * c)), 0);
      gen.add_entry(5 + c, key(0, 1, 8'hD0 + 8'(c)), mask, 1, action0(1, 0, 1, 2), action1(
                    3, 8'(c), 1, 1, 1), action2(1, 5'(5 + c), 1, 8'(5 + 10 * c), 1, 4'(2 + c)), 0);
      gen.add_entry(9 + c, key(0, 1, 8'hE0 + 8'(c)), mask, 1, action0(1, 0, 1, 2), action1(
                    3, 8'(c), 1, 1, 0), action2(1, 5'(9 + c), 1, 100), action3(0, 0, 1, 0, 2, 6));
      gen.add_entry(13 + c, key(0, 1, 8'hF0 + 8'(c)), mask, 1, action0(1, 0, 1, 2), action1(
                    3, 8'(c), 1, 1, 1), action2(1, 5'(13 + c), 1, 120, 1, 6), action3(
                    0, 0, 1, 1, 6, 17));
      gen.add_entry(19 + c, key(0, 1, 8'hB0 + 8'(c)), mask, 1, action0(1, 0, 1, 2), action1(
                    3, 0, 1, 1, 1), action2(1, 5'(19 + c), 1, bases[c]), 0);
    end
    gen.add_entry(17, key(0, 1, 8'hA0), mask, 1, action0(2, 4, 5, 6), action1(7, 0, 0, 0, 0),
                  action2(1, 17, 0, 0), 0);
    gen.add_entry(18, key(0, 1, 8'hA1), mask, 1, action0(1, 0, 1, 2), action1(3, 0, 0, 0, 1),
                  action2(1, 18, 0, 0), 0);
    gen.add_entry(23, key(0, 1, 8'h94), mask, 1, action0(1, 0, 1, 2), action1(3, 0, 1, 1, 0),
                  action2(1, 27, 1, 140), action3(1, 0, 0, 0, 0, 0));
    gen.add_entry(24, key(0, 2, 8'h5A), mask, 1, action0(1, 0, 1, 2), action1(3, 8, 0, 0, 1),
                  action2(1, 24, 1, 60), 0);
    gen.add_entry(25, key(0, 2, 8'h5B), mask, 1, action0(1, 0, 1, 2), action1(3, 0, 0, 0, 0),
                  action2(1, 25, 0, 0), 0);
    gen.add_entry(26, key(0, 2, 8'h5C), mask, 1, action0(1, 0, 1, 2), action1(3, 12, 0, 0, 0),
                  action2(1, 26, 1, 70), 0);
    gen.add_entry(27, key(0, 1, 8'h96), mask, 1, action0(1, 0, 1, 2), action1(3, 40, 0, 0, 0),
                  action2(1, 28, 1, 160), action3(1, 1, 0, 0, 0, 0));
    gen.set_start(0, 1, offsets_word(0, 1, 2, 3));
    gen.set_progs(1, 14);
  endfunction

  // Append one hop header of the given kind and length
  function automatic void hop(ref bytes_t data, input bit [7:0] kind, input int unsigned length);
    bit [7:0] first = kind;
    bit [7:0] second;
    if (kind == 8'h80) begin
      second = 8'(length / 8);
    end else if (kind[7:4] == 4'hB || kind == 8'h94) begin
      second = {4'($urandom), 4'(length / 4)};
    end else begin
      first  = kind + 8'(length % 4);
      second = {4'($urandom), 4'(length / 4)};
    end
    data.push_back(first);
    if (length == 0) return;
    data.push_back(second);
    for (int unsigned i = 2; i < length; i++) data.push_back(8'($urandom));
  endfunction

  function automatic void pad(ref bytes_t data, input int unsigned length);
    while (data.size() < length) data.push_back(8'($urandom));
    while (data.size() > length) void'(data.pop_back());
  endfunction

  // Send a packet whose causes and P the test states, and check the model agrees
  task automatic intend(bytes_t data, bit [5:0] causes, int offset, string name, bit tuser = 0,
                        bit [63:0] keep[$] = {});
    prs_packet   pkt = make_packet(data, tuser, name);
    prs_result_t want;
    foreach (keep[i]) pkt.tkeep.push_back(keep[i]);
    want = model.predict(pkt);
    tally(want.cause == causes && (offset < 0 || want.offset == offset), $sformatf(
          "model and test disagree on %s: model causes %s P %0d, test causes %s P %0d",
          name,
          cause_names(
              want.cause
          ),
          want.offset,
          cause_names(
              causes
          ),
          offset
          ));
    void'(bench.source.send(pkt));
    while (bench.source.queue.size() > 4) bench.step(1);
  endtask

  task automatic wait_window(prs_item item);
    while (item.window_cycle < 0) bench.step(1);
  endtask

  task automatic wait_idle(int unsigned cycles = 8);
    bench.drain();
    bench.step(cycles);
  endtask

  // Expected turn of a packet behind another, from the turn rules
  function automatic int turn_after(int first_turn, int window);
    int turn = first_turn + 2;
    if (window + 2 > first_turn + 24) return window + 2;
    while (turn < window + 2) turn += 2;
    return turn;
  endfunction

  // Tests

  task automatic test_smoke();
    int lengths[] = '{42, 60, 64, 65, 100, 128, 200, 256, 300, 700};
    smoke_graph();
    bench.load();
    verbose = 1'b1;
    foreach (lengths[i]) intend(udp_frame(lengths[i]), 0, 42, $sformatf("udp%0d", lengths[i]));
    intend(udp_frame(80, 6), 0, 54, "tcp80");
    intend(udp_frame(60, 17, 16'h0806), 6'h01, 0, "arp");
    intend(udp_frame(60, 17, 16'h0800, 8'h46), 6'h01, 14, "ihl6");
    intend(udp_frame(41), 6'h08, 34, "runt41");
    intend(udp_frame(42), 0, 42, "exact42");
    bench.drain();
    $display("smoke [cycle %0d] again with gaps and backpressure", now_cycle);
    bench.set_rates(30, 60, 60);
    for (int i = 0; i < 20; i++)
      intend(udp_frame(urange(42, 400)), 0, 42, $sformatf("udp_bp%0d", i));
    bench.drain();
    bench.check_idle();
    bench.check_counters();
  endtask

  task automatic random_traffic(int unsigned count, int unsigned max_len);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned limit = max_len;
      prs_item     item;
      if (chance(70) && limit > 300) limit = 300;
      item = new(bench.gen.packet(limit));
      item.junk_user = chance(20);
      void'(bench.source.push(item));
      while (bench.source.queue.size() > 6) bench.step(1);
    end
  endtask

  task automatic test_random();
    int unsigned count = 300;
    void'($value$plusargs("PACKETS=%d", count));
    for (int round = 0; round < 2; round++) begin
      int unsigned entries = urange(1, 64);
      bench.gen.make_random(entries);
      bench.load();
      bench.set_rates(urange(0, 50), urange(30, 100), urange(30, 100));
      $display(
          "random [cycle %0d] round %0d, %0d entries, gaps %0d%%, packet ready %0d%%, PHV ready %0d%%",
          now_cycle, round, entries, bench.source.gap_percent, bench.packets.ready.percent,
          bench.phv.ready.percent);
      random_traffic(count / 2, 2000);
      bench.drain();
    end
    bench.check_idle();
    bench.check_counters();
  endtask

  // Known-answer cases from scapy
  function automatic bit [3:0] hex_value(byte c);
    if (c >= "0" && c <= "9") return 4'(c - "0");
    if (c >= "a" && c <= "f") return 4'(c - "a" + 10);
    if (c >= "A" && c <= "F") return 4'(c - "A" + 10);
    return 4'h0;
  endfunction

  function automatic int read_lines(string path, ref string lines[$]);
    int    fd = $fopen(path, "r");
    string line;
    if (fd == 0) return 0;
    while (!$feof(
        fd
    )) begin
      int cut;
      line = "";
      void'($fgets(line, fd));
      cut = -1;
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == "#") begin
          cut = i;
          break;
        end
      end
      if (cut >= 0) line = line.substr(0, cut - 1);
      while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == 8'd13 ||
                                line[line.len()-1] == " "))
      line = line.substr(0, line.len() - 2);
      if (line.len() > 0) lines.push_back(line);
    end
    $fclose(fd);
    return 1;
  endfunction

  task automatic test_kat();
    string dir;
    string regs[$];
    string packets[$];
    string expects[$];
    int unsigned model_differs = 0;
    prs_item items[$];
    if (!$value$plusargs("CASES=%s", dir)) begin
      tally(1'b0, "kat needs +CASES=<dir>");
      return;
    end
    if (!read_lines(
            {dir, "/regs.txt"}, regs
        ) || !read_lines(
            {dir, "/packets.txt"}, packets
        ) || !read_lines(
            {dir, "/expected.txt"}, expects
        )) begin
      tally(1'b0, $sformatf("kat: case files missing in %s", dir));
      return;
    end
    tally(packets.size() == expects.size() && packets.size() != 0, $sformatf(
          "kat: %0d packets and %0d expectations", packets.size(), expects.size()));

    // Load the registers
    foreach (regs[i]) begin
      string    tag;
      bit [31:0] addr;
      bit [31:0] data;
      if ($sscanf(regs[i], "%s %h %h", tag, addr, data) != 3 || tag != "W") begin
        tally(1'b0, $sformatf("kat: bad line in regs.txt: %s", regs[i]));
        continue;
      end
      bench.apb.write(12'(addr), data);
    end
    $display("kat [cycle %0d] %0d register writes, %0d packets", now_cycle, regs.size(),
             packets.size());
    bench.set_rates(30, 60, 60);

    // Send every packet with its expected PHV
    foreach (packets[i]) begin
      string tag, name, hex, ename, phv_hex;
      int          tuser;
      prs_packet   pkt;
      prs_item     item;
      prs_result_t want = '0;
      prs_result_t predicted;
      bit [31:0] bitmap, prog, offset, csum, sum, error, cause;
      if ($sscanf(packets[i], "%s %s %d %s", tag, name, tuser, hex) != 4 || tag != "P") begin
        tally(1'b0, $sformatf("kat: bad line in packets.txt: %s", packets[i].substr(0, 59)));
        continue;
      end
      pkt = new();
      pkt.name = name;
      pkt.tuser = 1'(tuser);
      for (int c = 0; c + 1 < hex.len(); c += 2)
      pkt.data.push_back({hex_value(hex[c]), hex_value(hex[c+1])});
      item = new(pkt);
      item.fixed = 1'b1;
      if (i < expects.size()) begin
        if ($sscanf(
                expects[i],
                "%s %s %h %h %h %h %h %d %h %s",
                tag,
                ename,
                bitmap,
                prog,
                offset,
                csum,
                sum,
                error,
                cause,
                phv_hex
            ) != 10 || tag != "E" || ename != name || phv_hex.len() != 448) begin
          tally(1'b0, $sformatf("kat: bad or misplaced line in expected.txt for %s", name));
        end else begin
          want.bitmap = bitmap;
          want.prog = 4'(prog);
          want.offset = 8'(offset);
          want.l4_csum = 16'(csum);
          want.l4_sum = 16'(sum);
          want.error = error[0];
          want.cause = 6'(cause);
          for (int b = 0; b < 224; b++) begin
            want.phv[8*b+:8] = {hex_value(phv_hex[2*b]), hex_value(phv_hex[2*b+1])};
          end
          item.expect_result(want, 0);
          predicted = model.predict(pkt);
          if (prs_result_diff(want, predicted) != "") begin
            model_differs++;
            $display("note  model differs from expected.txt on %s: %s", name, prs_result_diff(
                     want, predicted));
          end
        end
      end
      items.push_back(bench.source.push(item));
      while (bench.source.queue.size() > 6) bench.step(1);
    end
    bench.drain();
    $display("kat [cycle %0d] done, model differs from scapy on %0d of %0d", now_cycle,
             model_differs, packets.size());
    bench.check_idle();
    bench.check_counters();
  endtask

  // One packet of hop headers, built from its recipe, with the causes and P it intends
  typedef struct {
    string    test;
    string    name;
    string    recipe;
    bit [5:0] causes;
    int       offset;
    bit       tuser;
  } hop_case_t;

  // Recipe words: "C0:4" a hop header of kind C0 and length 4, "C0:4*9" nine of them, "A0" the
  // byte A0 alone, "#64" random bytes up to length 64 or a cut there, "last" the packet before
  function automatic void build(ref bytes_t data, input string recipe);
    string word = "";
    if (recipe.substr(0, 3) != "last") data = {};
    for (int i = 0; i <= recipe.len(); i++) begin
      if (i < recipe.len() && recipe[i] != " ") begin
        word = {word, recipe.substr(i, i)};
      end else if (word != "") begin
        follow(data, word);
        word = "";
      end
    end
  endfunction

  function automatic void follow(ref bytes_t data, input string word);
    int colon = -1;
    int star = word.len();
    int length;
    int count = 1;
    foreach (word[i]) begin
      if (word[i] == ":") colon = i;
      if (word[i] == "*") star = i;
    end
    if (word == "last") return;
    if (word[0] == "#") begin
      pad(data, word.substr(1, word.len() - 1).atoi());
      return;
    end
    if (colon < 0) begin
      data.push_back(8'(word.atohex()));
      return;
    end
    length = word.substr(colon + 1, star - 1).atoi();
    if (star < word.len()) count = word.substr(star + 1, word.len() - 1).atoi();
    repeat (count) hop(data, 8'(word.substr(0, colon - 1).atohex()), length);
  endfunction

  // Each cause alone and in pairs at its boundary (errors), and steps of length zero (lookahead)
  hop_case_t hop_cases[] = '{
      '{"errors", "p254", "80:248 D0:6 #300", 6'h00, 254, 0},
      '{"errors", "p255", "80:248 D0:7 #300", 6'h00, 255, 0},
      '{"errors", "p256_window", "80:248 D0:8 #300", 6'h04, 248, 0},
      '{"errors", "p255_len256", "80:248 D0:7 #256", 6'h00, 255, 0},
      '{"errors", "p256_len256_window", "80:248 D0:8 #256", 6'h04, 248, 0},
      '{"errors", "end_exact", "80:64 D0:36", 6'h00, 100, 0},
      '{"errors", "end_short", "last #99", 6'h08, 64, 0},
      '{"errors", "end_exact_one_beat", "D0:63", 6'h00, 63, 0},
      '{"errors", "end_short_one_beat", "last #62", 6'h08, 0, 0},
      '{"errors", "window_and_short", "80:248 D0:8 #250", 6'h0C, 248, 0},
      '{"errors", "lookups9", "C0:4*8 D0:4 #80", 6'h00, 36, 0},
      '{"errors", "lookups10", "C0:4*9 D0:4 #80", 6'h00, 40, 0},
      '{"errors", "lookups11", "C0:4*10 D0:4 #80", 6'h02, 40, 0},
      '{"errors", "no_match_first", "00 #64", 6'h01, 0, 0},
      '{"errors", "no_match_tenth", "C0:4*9 00 #80", 6'h01, 36, 0},
      '{"errors", "odd", "F0:5 #64", 6'h10, 5, 0},
      '{"errors", "even", "F0:6 #64", 6'h00, 6, 0},
      '{"errors", "upstream", "D0:12 #100", 6'h20, 12, 1},
      '{"errors", "depth_odd", "C0:4*9 E0:5 #80", 6'h12, 41, 0},
      '{"errors", "short_odd", "E0:5 D0:16 #10", 6'h18, 5, 0},
      '{"errors", "window_odd", "E0:5 80:248 D0:4 #300", 6'h14, 253, 0},
      '{"errors", "no_match_odd", "E0:5 00 #64", 6'h11, 5, 0},
      '{"errors", "no_match_upstream", "00 #64", 6'h21, 0, 1},
      '{"errors", "depth_upstream", "C0:4*11 #64", 6'h22, 40, 1},
      '{"errors", "short_upstream", "80:64 D0:36 #99", 6'h28, 64, 1},
      '{"errors", "window_upstream", "80:248 D0:8 #256", 6'h24, 248, 1},
      '{"errors", "odd_upstream", "F0:5 #64", 6'h30, 5, 1},
      '{"lookahead", "peek_then_header", "A0 00 00 00 5A #64", 6'h00, 8, 0},
      '{"lookahead", "peek_done", "A1 #64", 6'h00, 0, 0},
      '{"lookahead", "peek_mid", "C0:4 A0 11 22 33 5C #16 D0:8 #64", 6'h00, 24, 0},
      '{"lookahead", "peek_loop_depth", "A0 00 00 00 5B #64", 6'h02, 0, 0},
      '{"lookahead", "zero_length_depth", "C0 00 #64", 6'h02, 0, 0},
      '{"lookahead", "peek_no_match", "A0 00 00 00 00 #64", 6'h01, 0, 0},
      '{"lookahead", "peek_past_window", "80:248 C0:4 A0 #300", 6'h01, 252, 0},
      '{"lookahead", "peek_done_at_255", "80:248 C0:7 A1 #300", 6'h00, 255, 0},
      '{"lookahead", "peek_done_at_packet_end", "80:248 C0:7 A1", 6'h00, 255, 0}
  };

  task automatic run_hop_cases(string test);
    bytes_t data;
    hop_graph();
    bench.load();
    verbose = 1'b1;
    bench.set_rates(20, 70, 70);
    foreach (hop_cases[i]) begin
      if (hop_cases[i].test != test) continue;
      build(data, hop_cases[i].recipe);
      intend(data, hop_cases[i].causes, hop_cases[i].offset, hop_cases[i].name, hop_cases[i].tuser);
    end
    bench.drain();
    bench.check_idle();
    bench.check_counters();
  endtask

  task automatic test_errors();
    run_hop_cases("errors");
  endtask

  task automatic test_lookahead();
    run_hop_cases("lookahead");
  endtask

  // Extractions that overlap and that run past PHV byte 223
  task automatic test_overlap();
    bytes_t data;
    bit [7:0] kinds[4] = '{8'hC0, 8'hE0, 8'h94, 8'h80};
    hop_graph();
    bench.load();
    bench.set_rates(20, 70, 70);
    verbose = 1'b1;
    data = {};
    hop(data, 8'hC0, 43);
    hop(data, 8'hC0, 48);
    hop(data, 8'hC0, 22);
    hop(data, 8'hC0, 29);
    hop(data, 8'hD0, 12);
    pad(data, 200);
    intend(data, 0, 154, "overlap_fixed");
    verbose = 1'b0;
    for (int i = 0; i < 60; i++) begin
      int unsigned headers = urange(1, 8);
      data = {};
      for (int h = 0; h < headers; h++) begin
        bit [7:0] kind = kinds[urange(0, 2)];
        hop(data, kind, (kind == 8'h94) ? 4 * urange(1, 15) : urange(2, 31));
      end
      hop(data, chance(50) ? 8'hD0 : 8'hF0, urange(2, 40));
      pad(data, data.size() + urange(0, 100));
      void'(bench.source.send(make_packet(data, 0, $sformatf("overlap%0d", i))));
      while (bench.source.queue.size() > 4) bench.step(1);
    end
    bench.drain();
    bench.check_counters();
  endtask

  task automatic test_phv223();
    bytes_t data;
    int lengths[] = '{4, 20, 24, 28, 60};
    hop_graph();
    bench.load();
    bench.set_rates(20, 70, 70);
    verbose = 1'b1;
    for (int kind = 0; kind < 4; kind++) begin
      foreach (lengths[l]) begin
        data = {};
        hop(data, 8'hC0, 8);
        hop(data, 8'hB0 + 8'(kind), lengths[l]);
        pad(data, 128);
        intend(data, 0, 8 + lengths[l], $sformatf("b%0d_len%0d", kind, lengths[l]));
      end
    end
    data = {};
    hop(data, 8'hC0, 8);
    hop(data, 8'hB1, 60);
    hop(data, 8'hB0, 60);
    pad(data, 200);
    intend(data, 0, 68, "past223_then_done");
    bench.drain();
    bench.check_counters();
  endtask

  // Bound graph: a header's first byte picks its kind and extraction, its second byte its length
  typedef struct packed {
    bit [7:0] kind;
    bit [7:0] len_const;
    bit [1:0] len_mode;
    bit [7:0] base;
    bit [4:0] bit_index;
  } bound_kind_t;

  localparam bound_kind_t BOUND_KINDS[14] = '{
      '{8'h40, 63, 0, 16, 1},
      '{8'h41, 64, 0, 16, 2},
      '{8'h42, 65, 0, 16, 3},
      '{8'h43, 8, 3, 32, 4},
      '{8'h44, 8, 3, 180, 5},
      '{8'h45, 0, 1, 100, 6},
      '{8'h46, 8, 3, 40, 7},
      '{8'h48, 65, 0, 200, 11},
      '{8'h49, 64, 0, 160, 12},
      '{8'h4A, 65, 0, 159, 13},
      '{8'h4B, 96, 0, 120, 14},
      '{8'h4C, 60, 2, 64, 15},
      '{8'h4D, 8, 3, 0, 16},
      '{8'h4E, 40, 1, 8, 17}
  };

  function automatic void bound_graph();
    prs_graph_gen gen = bench.gen;
    bit [40:0] mask = key(0, 8'hFF, 8'hFF);
    gen.clear();
    for (int i = 0; i < $size(BOUND_KINDS); i++) begin
      bound_kind_t k = BOUND_KINDS[i];
      gen.add_entry(i, key(0, 1, k.kind), mask, 1, action0(1, 0, 1, 2), action1(
                    3, k.len_const, 1, k.len_mode, 0), action2(1, k.bit_index, 1, k.base), 0);
    end
    gen.add_entry(20, key(0, 1, 8'hD0), mask, 1, action0(0), action1(0, 8, 0, 0, 1), action2(
                  1, 8, 1, 0, 1, 3), 0);
    gen.add_entry(21, key(0, 1, 8'hD1), mask, 1, action0(0), action1(0, 0, 0, 0, 1), action2(
                  1, 9, 0, 0, 1, 4), 0);
    gen.add_entry(22, key(0, 1, 8'h47), mask, 1, action0(0), action1(0, 8, 1, 3, 1), action2(
                  1, 10, 1, 150, 1, 5), action3(0, 0, 1, 1, 6, 17));
    gen.set_start(0, 1, offsets_word(0, 1, 2, 3));
    gen.set_progs(1, 14);
  endfunction

  function automatic int unsigned bound_constant(bit [7:0] kind);
    for (int i = 0; i < $size(BOUND_KINDS); i++) begin
      bound_kind_t k = BOUND_KINDS[i];
      if (k.kind == kind && k.len_mode == 0) return k.len_const;
    end
    return 0;
  endfunction

  // Append one header of the bound graph, with its length field set for the given length
  function automatic void bound_header(ref bytes_t data, input bit [7:0] kind,
                                       input int unsigned length);
    bit [7:0] field = 8'($urandom);
    case (kind)
      8'h43, 8'h44, 8'h46, 8'h47, 8'h4D: field = 8'((length - 8) / 8);
      8'h45: field = {4'($urandom), 4'(length / 4)};
      8'h4C: field = {4'((length - 60) / 4), 4'($urandom)};
      8'h4E: field = {4'($urandom), 4'((length - 40) / 4)};
      default: ;
    endcase
    data.push_back(kind);
    if (length == 0) return;
    data.push_back(field);
    for (int unsigned i = 2; i < length; i++) data.push_back(8'($urandom));
  endfunction

  function automatic prs_result_t hand_result(bit [31:0] bitmap, bit [3:0] prog, int offset,
                                              bit [5:0] causes = 0);
    prs_result_t want = '0;
    want.bitmap = bitmap;
    want.offset = 8'(offset);
    want.cause  = causes;
    want.error  = (causes != 0);
    want.prog   = (causes != 0) ? 4'd14 : prog;
    return want;
  endfunction

  // Place count packet bytes from byte from on at PHV byte base
  function automatic void hand_copy(ref prs_result_t want, input bytes_t data, input int from,
                                    input int base, input int count);
    for (int i = 0; i < count; i++) want.phv[8*(base+i)+:8] = data[from+i];
  endfunction

  // Send a packet against hand values, and check that the model gives the same
  task automatic send_hand(bytes_t data, prs_result_t want, string name);
    prs_item     item = new(make_packet(data, 0, name));
    prs_result_t predicted = model.predict(item.pkt);
    string       diff = prs_result_diff(want, predicted);
    tally(diff == "", $sformatf("ext_bound: model differs from the hand values on %s, %s", name,
                                diff));
    item.fixed = 1'b1;
    item.expect_result(want, 0);
    void'(bench.source.push(item));
    while (bench.source.queue.size() > 4) bench.step(1);
  endtask

  // Headers of 63 to 248 bytes whose extraction stops at 64 bytes
  task automatic test_ext_bound();
    bytes_t      data;
    prs_result_t want;
    bit    [7:0] kinds      [] = '{8'h40, 8'h41, 8'h42, 8'h43, 8'h44, 8'h45, 8'h46, 8'h48, 8'h49,
                                   8'h4A, 8'h4B, 8'h4C, 8'h4D, 8'h4E};
    bound_graph();
    bench.load();
    bench.set_rates(20, 70, 70);
    verbose = 1'b1;

    // Lengths 63, 64 and 65 at a base where they fit
    data = {};
    bound_header(data, 8'h40, 63);
    bound_header(data, 8'hD0, 8);
    pad(data, 128);
    want = hand_result(32'h0000_0102, 3, 71);
    hand_copy(want, data, 0, 16, 63);
    hand_copy(want, data, 63, 0, 8);
    send_hand(data, want, "len63");

    data = {};
    bound_header(data, 8'h41, 64);
    bound_header(data, 8'hD0, 8);
    pad(data, 128);
    want = hand_result(32'h0000_0104, 3, 72);
    hand_copy(want, data, 0, 16, 64);
    hand_copy(want, data, 64, 0, 8);
    send_hand(data, want, "len64");

    data = {};
    bound_header(data, 8'h42, 65);
    bound_header(data, 8'hD0, 8);
    pad(data, 128);
    want = hand_result(32'h0000_0108, 3, 73);
    hand_copy(want, data, 0, 16, 64);
    hand_copy(want, data, 65, 0, 8);
    send_hand(data, want, "len65");

    // Lengths 64 and 65 against PHV byte 223
    data = {};
    bound_header(data, 8'h49, 64);
    bound_header(data, 8'hD0, 8);
    pad(data, 128);
    want = hand_result(32'h0000_1100, 3, 72);
    hand_copy(want, data, 0, 160, 64);
    hand_copy(want, data, 64, 0, 8);
    send_hand(data, want, "len64_ends_at_223");

    data = {};
    bound_header(data, 8'h4A, 65);
    bound_header(data, 8'hD0, 8);
    pad(data, 128);
    want = hand_result(32'h0000_2100, 3, 73);
    hand_copy(want, data, 0, 159, 64);
    hand_copy(want, data, 65, 0, 8);
    send_hand(data, want, "len65_ends_at_222");

    data = {};
    bound_header(data, 8'h48, 65);
    bound_header(data, 8'hD0, 8);
    pad(data, 128);
    want = hand_result(32'h0000_0900, 3, 73);
    hand_copy(want, data, 0, 200, 24);
    hand_copy(want, data, 65, 0, 8);
    send_hand(data, want, "len65_past_223");

    // Lengths from a header field
    data = {};
    bound_header(data, 8'h43, 120);
    bound_header(data, 8'hD0, 8);
    pad(data, 200);
    want = hand_result(32'h0000_0110, 3, 128);
    hand_copy(want, data, 0, 32, 64);
    hand_copy(want, data, 120, 0, 8);
    send_hand(data, want, "len120");

    data = {};
    bound_header(data, 8'h4C, 120);
    bound_header(data, 8'hD0, 8);
    pad(data, 200);
    want = hand_result(32'h0000_8100, 3, 128);
    hand_copy(want, data, 0, 64, 64);
    hand_copy(want, data, 120, 0, 8);
    send_hand(data, want, "len120_nibble");

    data = {};
    bound_header(data, 8'h4E, 100);
    bound_header(data, 8'hD0, 8);
    pad(data, 160);
    want = hand_result(32'h0002_0100, 3, 108);
    hand_copy(want, data, 0, 8, 64);
    hand_copy(want, data, 100, 0, 8);
    send_hand(data, want, "len100_low_nibble");

    data = {};
    bound_header(data, 8'h4B, 96);
    bound_header(data, 8'hD0, 8);
    pad(data, 160);
    want = hand_result(32'h0000_4100, 3, 104);
    hand_copy(want, data, 0, 120, 64);
    hand_copy(want, data, 96, 0, 8);
    send_hand(data, want, "len96_constant");

    data = {};
    bound_header(data, 8'h44, 104);
    bound_header(data, 8'hD0, 8);
    pad(data, 180);
    want = hand_result(32'h0000_0120, 3, 112);
    hand_copy(want, data, 0, 180, 44);
    hand_copy(want, data, 104, 0, 8);
    send_hand(data, want, "len104_past_223");

    data = {};
    bound_header(data, 8'h43, 248);
    bound_header(data, 8'hD1, 0);
    pad(data, 256);
    want = hand_result(32'h0000_0210, 4, 248);
    hand_copy(want, data, 0, 32, 64);
    send_hand(data, want, "len248");

    // Bytes from EXT_BASE + 64 on keep the earlier header's
    data = {};
    bound_header(data, 8'h45, 40);
    bound_header(data, 8'h46, 120);
    bound_header(data, 8'hD0, 8);
    pad(data, 220);
    want = hand_result(32'h0000_01C0, 3, 168);
    hand_copy(want, data, 4, 104, 36);
    hand_copy(want, data, 40, 40, 64);
    hand_copy(want, data, 160, 0, 8);
    send_hand(data, want, "keeps_earlier");

    data = {};
    bound_header(data, 8'h43, 72);
    bound_header(data, 8'h44, 104);
    bound_header(data, 8'hD0, 8);
    pad(data, 240);
    want = hand_result(32'h0000_0130, 3, 184);
    hand_copy(want, data, 0, 32, 64);
    hand_copy(want, data, 72, 180, 44);
    hand_copy(want, data, 176, 0, 8);
    send_hand(data, want, "two_long");

    // SHORT and WINDOW count the whole length
    data = {};
    bound_header(data, 8'h43, 120);
    bound_header(data, 8'hD0, 8);
    want = hand_result(32'h0000_0110, 3, 128);
    hand_copy(want, data, 0, 32, 64);
    hand_copy(want, data, 120, 0, 8);
    send_hand(data, want, "len120_ends_at_packet_end");
    while (data.size() > 100) void'(data.pop_back());
    send_hand(data, hand_result(0, 0, 0, 6'h08), "len120_short");

    data = {};
    bound_header(data, 8'h45, 60);
    bound_header(data, 8'h43, 200);
    pad(data, 300);
    want = hand_result(32'h0000_0040, 0, 60, 6'h04);
    hand_copy(want, data, 0, 100, 60);
    send_hand(data, want, "len200_window");
    bench.drain();

    // An L4 header longer than 64 bytes, its sum over the whole header
    for (int length = 72; length <= 248; length += 88) begin
      data = {};
      bound_header(data, 8'h47, length);
      pad(data, 256);
      intend(data, 0, length, $sformatf("l4_len%0d", length));
    end
    data = {};
    bound_header(data, 8'h45, 8);
    bound_header(data, 8'h47, 136);
    pad(data, 200);
    intend(data, 0, 144, "l4_len136_after_short");

    // Random stacks of short and long headers
    verbose = 1'b0;
    for (int i = 0; i < 80; i++) begin
      int unsigned headers = urange(1, 4);
      data = {};
      for (int h = 0; h < headers && data.size() < 160; h++) begin
        bit [7:0] kind = kinds[urange(0, kinds.size() - 1)];
        int unsigned length;
        case (kind)
          8'h43, 8'h44, 8'h46, 8'h4D: length = 8 * urange(1, chance(70) ? 16 : 30);
          8'h45: length = 4 * urange(1, 15);
          8'h4C: length = 60 + 4 * urange(0, 15);
          8'h4E: length = 40 + 4 * urange(0, 15);
          default: length = bound_constant(kind);
        endcase
        bound_header(data, kind, length);
      end
      case (urange(0, 2))
        0: bound_header(data, 8'hD0, 8);
        1: bound_header(data, 8'hD1, 0);
        default: bound_header(data, 8'h47, 8 * urange(1, 12));
      endcase
      pad(data, chance(15) ? urange(1, data.size()) : data.size() + urange(0, 120));
      void'(bench.source.send(make_packet(data, 0, $sformatf("stack%0d", i))));
      while (bench.source.queue.size() > 4) bench.step(1);
    end
    bench.drain();
    bench.check_idle();
    bench.check_counters();
  endtask

  // Upstream errors inside and after the window
  task automatic test_upstream();
    bytes_t    data;
    bit [63:0] keep[$];
    smoke_graph();
    bench.load();
    verbose = 1'b1;
    bench.set_rates(20, 70, 70);

    intend(udp_frame(200), 6'h20, 42, "tuser_in_window", 1);
    intend(udp_frame(256), 6'h20, 42, "tuser_fourth_beat", 1);
    intend(udp_frame(257), 6'h00, 42, "tuser_fifth_beat", 1);
    intend(udp_frame(600), 6'h00, 42, "tuser_after_window", 1);

    // Short beat before the last
    keep = '{'1, 64'hFFFF_FFFF_FFFF_FFFE, '1};
    intend(udp_frame(192), 6'h20, 42, "keep_hole_beat1", 0, keep);
    keep = '{'1, '1, '1, 64'h7FFF_FFFF_FFFF_FFFF, '1, '1};
    intend(udp_frame(384), 6'h20, 42, "keep_short_beat3", 0, keep);
    keep = '{'1, '1, '1, '1, 64'h0000_FFFF_0000_FFFF, '1};
    intend(udp_frame(384), 6'h00, 42, "keep_hole_beat4", 0, keep);

    // Last beat not lanes 0 to n - 1
    keep = '{'1, 64'h0000_0000_0000_000B};
    intend(udp_frame(67), 6'h20, 42, "keep_gap_last", 0, keep);
    keep = '{64'h0000_0000_0000_0000};
    data = {8'h00};
    intend(data, 6'h21, 0, "keep_empty_one_beat", 0, keep);
    keep = '{64'h0000_0000_0000_0000};
    intend(udp_frame(1), 6'h21, 0, "keep_empty_udp_byte", 0, keep);
    keep = '{'1, '1, '1, 64'h8000_0000_0000_0001};
    intend(udp_frame(194), 6'h20, 42, "keep_ends_last_fourth", 0, keep);
    keep = '{'1, '1, '1, '1, 64'h0000_0000_0000_0005};
    intend(udp_frame(258), 6'h00, 42, "keep_gap_last_fifth", 0, keep);
    keep = '{'1, 64'h0000_0000_0000_0005};
    intend(udp_frame(66), 6'h20, 42, "keep_gap_and_tuser", 1, keep);

    // Junk tuser on beats before the last
    for (int i = 0; i < 6; i++) begin
      prs_item item = new(
          make_packet(udp_frame(urange(65, 300)), 0, $sformatf("junk_tuser%0d", i))
      );
      item.junk_user = 1'b1;
      void'(bench.source.push(item));
    end
    bench.drain();
    bench.check_idle();
    bench.check_counters();
  endtask

  // Single-beat packets back to back
  task automatic test_burst();
    localparam int BURST_FILL = 6;
    int intervals  [$];
    int count = 40;
    int offset;
    int first_done;
    smoke_graph();
    bench.load();
    bench.set_rates(0, 100, 100);
    wait_idle();
    offset = bench.source.first_cycles.size();
    first_done = bench.phv.done.size();
    for (int i = 0; i < count; i++)
      void'(bench.source.send(make_packet(udp_frame(urange(42, 64)))));
    bench.drain();
    for (int i = offset + 1; i < bench.source.first_cycles.size(); i++) begin
      intervals.push_back(bench.source.first_cycles[i] - bench.source.first_cycles[i-1]);
    end
    $display("burst [cycle %0d] intervals %p", now_cycle, intervals);

    // Take the first six in consecutive cycles while the skid and window buffers fill, then one
    // every two cycles
    for (int i = 0; i < intervals.size(); i++) begin
      int expected = (i < BURST_FILL - 1) ? 1 : 2;
      tally(intervals[i] == expected, $sformatf(
            "burst: packet %0d of the burst taken %0d cycles after the one before, expected %0d",
            i + 2,
            intervals[i],
            expected
            ));
    end
    check_turns(first_done);
    bench.check_counters();
  endtask

  // Check every PHV from the given one on against the turn rules, with both outputs ready
  task automatic check_turns(int first);
    int turn = -1000;
    int late = 0;
    for (int i = first; i < bench.phv.done.size(); i++) begin
      prs_item item = bench.phv.done[i];
      int      window = item.window_cycle;
      int      grid = turn + 2;
      int      expected;
      while (grid < window + 2) grid += 2;

      // Turns stop once the packet before has left checksum at the end of its T + 24
      expected = (window + 2 > turn + 24) ? window + 2 : grid;
      if (item.offer_cycle != expected + 25) begin
        late++;
        tally(0, $sformatf(
              "%s: window in %0d, o_phv_valid in %0d, expected %0d (turn %0d)",
              item.label(),
              window,
              item.offer_cycle,
              expected + 25,
              expected
              ));
      end
      turn = expected;
    end
    tally(late == 0, "");
    $display("turns [cycle %0d] %0d PHVs checked against the turn rules, %0d off", now_cycle,
             bench.phv.done.size() - first, late);
  endtask

  // 100GbE wire pacing from 64 to 9,216 bytes
  task automatic test_wire_pace();
    int first_done;
    int lengths[] = '{
        64,
        65,
        100,
        127,
        128,
        129,
        191,
        192,
        193,
        255,
        256,
        257,
        320,
        1500,
        1518,
        4000,
        9000,
        9216
    };
    smoke_graph();
    bench.load();
    bench.set_rates(0, 100, 100);
    bench.source.wire_mode = 1'b1;
    wait_idle();
    first_done = bench.phv.done.size();
    bench.source.stalls = 0;
    foreach (lengths[i]) intend(udp_frame(lengths[i]), 0, 42, $sformatf("wire%0d", lengths[i]));
    for (int i = 0; i < 100; i++) intend(udp_frame(64), 0, 42, "wire64");
    for (int i = 0; i < 60; i++) intend(udp_frame(65), 0, 42, "wire65");
    for (int i = 0; i < 60; i++) begin
      int length = chance(70) ? urange(64, 320) : urange(321, 9216);
      intend(udp_frame(length), 0, 42, $sformatf("wire%0d", length));
    end
    bench.drain();
    tally(bench.source.stalls == 0, $sformatf(
          "wire_pace: %0d input stall cycles, expected none", bench.source.stalls));
    $display("wire_pace [cycle %0d] %0d input stall cycles", now_cycle, bench.source.stalls);
    bench.source.wire_mode = 1'b0;
    check_turns(first_done);
    bench.check_counters();
  endtask

  // Long stalls on each output and on both
  task automatic test_stalls();
    bench.gen.make_random(urange(8, 64));
    bench.load();
    bench.set_rates(10, 100, 100);
    for (int phase = 0; phase < 3; phase++) begin
      string names[3] = '{"PHV port", "packet output", "both outputs"};
      $display("stalls [cycle %0d] %s stalled for long spans", now_cycle, names[phase]);
      bench.packets.ready.set_always();
      bench.phv.ready.set_always();
      if (phase != 1) bench.phv.ready.set_spans(50, 300, 300, 2000);
      if (phase != 0) bench.packets.ready.set_spans(50, 300, 300, 2000);
      random_traffic(120, 1000);
      bench.drain();
    end
    $display("stalls [cycle %0d] %0d input stall cycles", now_cycle, bench.source.stalls);
    bench.check_idle();
    bench.check_counters();
  endtask

  // COMMIT under traffic at the cycle of a lookup's compare
  task automatic stage_entry(bit [31:0] action1_word, bit [31:0] action2_word);
    bench.apb.write(REG_STAGE_VALUE0, 32'h0000_00D0);
    bench.apb.write(REG_STAGE_VALUE1, 32'h0000_0001);
    bench.apb.write(REG_STAGE_MASK0, 32'h0000_00FF);
    bench.apb.write(REG_STAGE_MASK1, 32'h0000_00FF);
    bench.apb.write(REG_STAGE_VALID, 32'h1);
    bench.apb.write(REG_STAGE_ACTION0, action0(1, 0, 1, 2));
    bench.apb.write(REG_STAGE_ACTION1, action1_word);
    bench.apb.write(REG_STAGE_ACTION2, action2_word);
    bench.apb.write(REG_STAGE_ACTION3, 32'h0);
  endtask

  // Entry 5 (kind 0xD0) as loaded and as changed
  localparam bit [31:0] OLD_ACTION1 = action1(3, 0, 1, 1, 1);
  localparam bit [31:0] OLD_ACTION2 = action2(1, 5, 1, 5, 1, 2);
  localparam bit [31:0] NEW_ACTION1 = action1(3, 4, 1, 1, 1);
  localparam bit [31:0] NEW_ACTION2 = action2(1, 30, 1, 40, 1, 9);

  task automatic commit_trial(bit y_turn, bit see_new);
    bytes_t      data;
    prs_item     lead_item;
    prs_item     item;
    prs_result_t old_result;
    prs_result_t new_result;
    int          turn;
    int          compare;
    string       what;

    stage_entry(OLD_ACTION1, OLD_ACTION2);
    bench.apb.write(REG_COMMIT, 5);
    stage_entry(NEW_ACTION1, NEW_ACTION2);
    wait_idle();

    data = {};
    for (int i = 0; i < 3; i++) hop(data, 8'hC0, 4);
    hop(data, 8'hD0, 4);
    pad(data, 64);
    item = new(make_packet(data, 0, "commit_target"));
    item.fixed = 1'b1;
    old_result = model.predict(item.pkt);

    // Place the target behind a lead packet for a Y turn
    if (y_turn) begin
      data = {};
      hop(data, 8'hD0, 5);
      pad(data, 60);
      lead_item = bench.source.send(make_packet(data, 0, "commit_lead"));
      wait_window(lead_item);
      void'(bench.source.push(item));
      wait_window(item);
      turn = turn_after(lead_item.window_cycle + 2, item.window_cycle);
      if (((turn - lead_item.window_cycle - 2) / 2) % 2 == 1) compare = turn + 1 + 6;
      else compare = turn + 2 + 6;
    end else begin
      void'(bench.source.push(item));
      wait_window(item);
      turn = item.window_cycle + 2;
      compare = turn + 2 + 6;
    end

    // Lookup 3 compares in cycle compare; the first access cycle is one after the setup
    bench.wait_cycle(see_new ? compare - 2 : compare - 1);
    tally(now_cycle == (see_new ? compare - 2 : compare - 1), $sformatf(
          "commit_live: COMMIT set up late, cycle %0d for a compare in %0d", now_cycle, compare));
    bench.apb.write(REG_COMMIT, 5);
    new_result = model.predict(item.pkt);
    item.expect_result(see_new ? new_result : old_result, 0);
    what = $sformatf(
        "%s turn, window %0d, turn %0d, compare %0d, COMMIT access from %0d",
        y_turn ? "Y" : "X",
        item.window_cycle,
        turn,
        compare,
        bench.apb.last_setup + 1
    );
    tally(prs_result_diff(old_result, new_result) != "",
          "commit_live: old and new entry give the same PHV");
    bench.drain();
    $display("commit_live [cycle %0d] %s: expected the %s entry, saw P %0d bitmap %08x", now_cycle,
             what, see_new ? "new" : "old", item.seen.offset, item.seen.bitmap);
  endtask

  // PROGS write whose access cycle is the turn, or the cycle before it
  task automatic sample_trial(bit see_new);
    bytes_t             data = '{8'hA1};
    prs_item            item;
    prs_result_t        old_result;
    prs_result_t        new_result;
    int                 planned;
    bit          [31:0] progs = model.reg_read(REG_PROGS);

    wait_idle();
    pad(data, 64);
    item = new(make_packet(data, 0, "sample_target"));
    item.fixed = 1'b1;
    planned = now_cycle + 6;
    item.not_before = planned;
    void'(bench.source.push(item));
    old_result = model.predict(item.pkt);

    // The turn of a packet that finds the block idle is W + 2
    bench.wait_cycle(see_new ? planned : planned + 1);
    bench.apb.write(REG_PROGS, {progs[31:4], progs[3:0] + 4'd1});
    new_result = model.predict(item.pkt);
    item.expect_result(see_new ? new_result : old_result, 0);
    tally(item.window_cycle == planned, $sformatf(
          "commit_live: sampling packet taken in %0d, planned for %0d", item.window_cycle, planned
          ));
    tally(prs_result_diff(old_result, new_result) != "",
          "commit_live: old and new PROGS give the same PHV");
    bench.drain();
    $display(
        "commit_live [cycle %0d] PROGS access cycle %0d, turn %0d: expected the %s program, saw %0d",
        now_cycle, bench.apb.last_setup + 1, item.window_cycle + 2, see_new ? "new" : "old",
        item.seen.prog);
  endtask

  task automatic test_commit_live();
    hop_graph();
    bench.load();
    bench.set_rates(0, 100, 100);
    commit_trial(0, 0);
    commit_trial(0, 1);
    commit_trial(1, 0);
    commit_trial(1, 1);
    sample_trial(0);
    sample_trial(1);

    // Entry 5 changes back and forth under random traffic
    $display("commit_live [cycle %0d] commits under random traffic", now_cycle);
    bench.set_rates(10, 80, 80);
    fork
      begin
        for (int i = 0; i < 150; i++) begin
          bytes_t data = {};

          // Keep entry 5 at lookup 2 so that its lookups come in packet order
          for (int h = 0; h < 2; h++) hop(data, 8'hC0, 4 * urange(1, 6));
          hop(data, 8'hD0, 4 * urange(1, 6));
          pad(data, data.size() + urange(0, 80));
          void'(bench.source.send(make_packet(data, 0, "live")));
          while (bench.source.queue.size() > 3) bench.step(1);
        end
      end
      begin
        for (int i = 0; i < 12; i++) begin
          bench.step(urange(10, 60));
          bench.apb.write(REG_STAGE_ACTION1, (i % 2) ? NEW_ACTION1 : OLD_ACTION1);
          bench.apb.write(REG_STAGE_ACTION2, (i % 2) ? NEW_ACTION2 : OLD_ACTION2);
          bench.apb.write(REG_COMMIT, 5);
        end
      end
    join
    bench.drain();
    bench.check_counters();
  endtask

  // Graph change by the generation bit with the PHV port stalled
  task automatic test_gen_change();
    int        reads_setup         [$];
    bit        reads_drain         [$];
    int        start_version;
    int        old_count = 0;
    int        new_count = 0;
    int        last_old_offer = -1;
    int        first_item;
    bit [31:0] status;
    bit        saw_set = 0;
    bit        saw_clear = 0;
    int        release_cycle = 0;

    smoke_graph(1);
    bench.load();
    bench.set_rates(10, 100, 100);
    random_smoke(10);
    bench.drain();

    // Fill the block while the PHV port is stalled, a NO_MATCH PHV at the head
    first_item = bench.phv.done.size();
    bench.phv.ready.hold = 1'b1;
    void'(bench.source.send(make_packet(udp_frame(60, 17, 16'h0806), 0, "arp")));
    random_smoke(24);
    bench.step(400);
    $display("gen_change [cycle %0d] PHV port stalled, %0d PHVs held, %0d packets queued",
             now_cycle, bench.phv.pending.size(), bench.source.queue.size());
    bench.check_held_counters("gen_change, NO_MATCH PHV offered and held");

    // New UDP entry for generation 1, then START
    bench.apb.write(REG_STAGE_VALUE0, 32'h0);
    bench.apb.write(REG_STAGE_VALUE1, 32'h0000_0103);
    bench.apb.write(REG_STAGE_MASK0, 32'h0);
    bench.apb.write(REG_STAGE_MASK1, 32'h0000_01FF);
    bench.apb.write(REG_STAGE_VALID, 32'h1);
    bench.apb.write(REG_STAGE_ACTION0, 32'h0);
    bench.apb.write(REG_STAGE_ACTION1, UDP_ACTION1);
    bench.apb.write(REG_STAGE_ACTION2, action2(1, 7, 1, 40, 1, 5));
    bench.apb.write(REG_STAGE_ACTION3, action3(0, 0, 1, 1, 6, 17));
    bench.apb.write(REG_COMMIT, 10);
    bench.apb.write(REG_START, 32'h0000_0101);
    start_version = model_version;

    // DRAIN while old packets are held
    for (int i = 0; i < 4; i++) begin
      bench.apb.read(REG_STATUS, status);
      reads_setup.push_back(bench.apb.last_setup);
      reads_drain.push_back(status[1]);
      tally(!status[0], $sformatf("gen_change: STATUS %08x shows IDLE with packets held", status));
      bench.step(20);
    end

    // A second COMMIT ends while the pipeline is still held
    bench.apb.write(REG_STAGE_VALID, 32'h0);
    fork
      begin
        bench.step(60);
        release_cycle = now_cycle;
        bench.phv.ready.hold = 1'b0;
        bench.phv.ready.set_random(70);
      end
    join_none
    bench.apb.write(REG_COMMIT, 11);
    tally(bench.apb.last_cycles == 2 && release_cycle == 0, $sformatf(
          "gen_change: second COMMIT under a held pipeline took %0d access cycles, done in cycle %0d, PHV port released in %0d",
          bench.apb.last_cycles,
          bench.apb.last_done,
          release_cycle
          ));
    $display("gen_change [cycle %0d] second COMMIT took %0d access cycles with the PHV port held",
             now_cycle, bench.apb.last_cycles);

    // Poll until DRAIN clears
    while (bench.phv.ready.hold) bench.step(1);
    for (int i = 0; i < 400; i++) begin
      bench.apb.read(REG_STATUS, status);
      reads_setup.push_back(bench.apb.last_setup);
      reads_drain.push_back(status[1]);
      if (!status[1]) break;
    end
    tally(!status[1], "gen_change: STATUS.DRAIN never cleared");

    // Remove the old UDP entry, more traffic
    bench.apb.write(REG_STAGE_VALUE1, 32'h0000_0003);
    bench.apb.write(REG_STAGE_VALID, 32'h0);
    bench.apb.write(REG_COMMIT, 3);
    random_smoke(16);
    bench.drain();

    // Sort the held packets into old and new
    for (int i = first_item; i < bench.phv.done.size(); i++) begin
      prs_item item = bench.phv.done[i];
      if (item.matched_version >= 0 && item.matched_version < start_version) begin
        old_count++;
        tally(new_count == 0, $sformatf(
              "gen_change: %s shows the old graph after a new one", item.label()));
        if (item.offer_cycle > last_old_offer) last_old_offer = item.offer_cycle;
      end else begin
        new_count++;
      end
    end
    $display(
        "gen_change [cycle %0d] %0d packets on the old graph, %0d on the new, last old PHV offered in %0d",
        now_cycle, old_count, new_count, last_old_offer);
    tally(old_count >= 6 && new_count >= 1, $sformatf(
          "gen_change: %0d old and %0d new packets, expected at least 6 and 1", old_count, new_count
          ));

    // DRAIN set while old packets wait for lookups, clear once the last has had them
    foreach (reads_setup[r]) begin
      int ahead = 0;
      for (int i = first_item; i < first_item + old_count; i++) begin
        if (bench.phv.done[i].offer_cycle > reads_setup[r]) ahead++;
      end
      if (reads_drain[r]) saw_set = 1;
      else saw_clear = 1;
      if (!reads_drain[r] && ahead > 5) begin
        tally(0, $sformatf(
              "gen_change: DRAIN read 0 in cycle %0d with %0d old PHVs still to come",
              reads_setup[r],
              ahead
              ));
      end
      if (reads_drain[r] && reads_setup[r] >= last_old_offer) begin
        tally(0, $sformatf(
              "gen_change: DRAIN read 1 in cycle %0d, after the last old PHV in %0d",
              reads_setup[r],
              last_old_offer
              ));
      end
    end
    tally(saw_set && saw_clear, $sformatf(
          "gen_change: DRAIN seen set %0b and clear %0b", saw_set, saw_clear));
    bench.check_idle();
    bench.check_counters();
  endtask

  task automatic random_smoke(int count);
    for (int i = 0; i < count && !traffic_stop; i++) begin
      void'(bench.source.send(make_packet(udp_frame(urange(42, 260)), 0, "udp")));
      while (bench.source.queue.size() > 30 && !traffic_stop) bench.step(1);
    end
  endtask

  // CTRL.ENABLE cleared mid-packet
  task automatic test_enable();
    prs_item        long_item;
    int             cleared;
    int             set_again;
    bit      [31:0] ctrl;
    smoke_graph();
    bench.load();
    bench.set_rates(40, 100, 100);
    long_item = bench.source.send(make_packet(udp_frame(1500), 0, "long"));
    random_smoke(6);
    while (long_item.first_cycle < 0) bench.step(1);
    bench.step(6);
    bench.apb.write(REG_CTRL, 32'h0);
    cleared = bench.apb.last_done;
    bench.apb.read_check(REG_CTRL, 32'h0);
    bench.step(400);
    tally(long_item.last_cycle >= 0, "enable: the packet in progress did not finish");
    foreach (bench.source.first_cycles[i]) begin
      tally(bench.source.first_cycles[i] <= cleared + 1, $sformatf(
            "enable: first beat taken in cycle %0d, ENABLE cleared in access cycle %0d",
            bench.source.first_cycles[i],
            cleared
            ));
    end
    bench.check_counters();
    bench.apb.write(REG_CTRL, 32'h1);
    set_again = bench.apb.last_done;
    bench.drain();
    foreach (bench.source.first_cycles[i]) begin
      int cycle = bench.source.first_cycles[i];
      tally(
          cycle <= cleared + 1 || cycle >= set_again + 2, $sformatf(
          "enable: first beat taken in cycle %0d, ENABLE set in access cycle %0d", cycle, set_again
          ));
    end

    // Clear it against a stream of single-beat packets
    bench.set_rates(0, 100, 100);
    for (int round = 0; round < 4; round++) begin
      int count = bench.source.first_cycles.size();
      random_smoke(30);
      bench.step(urange(5, 40));
      bench.apb.write(REG_CTRL, 32'h0);
      cleared = bench.apb.last_done;
      bench.step(200);
      for (int i = count; i < bench.source.first_cycles.size(); i++) begin
        tally(bench.source.first_cycles[i] <= cleared + 1, $sformatf(
              "enable: round %0d, first beat taken in cycle %0d after clear in %0d",
              round,
              bench.source.first_cycles[i],
              cleared
              ));
      end
      bench.apb.write(REG_CTRL, 32'h1);
      set_again = bench.apb.last_done;
      bench.drain();
      for (int i = count; i < bench.source.first_cycles.size(); i++) begin
        int cycle = bench.source.first_cycles[i];
        if (cycle > cleared + 1) begin
          tally(cycle >= set_again + 2, $sformatf(
                "enable: round %0d, first beat taken in cycle %0d, set in %0d",
                round,
                cycle,
                set_again
                ));
        end
      end
    end

    // First beats offered in the access cycle of a clear and one and two cycles after it
    for (int offset = 0; offset < 3; offset++) begin
      prs_item item;
      prs_item waiting;
      int      setup;
      wait_idle(10);
      setup = now_cycle + 4;
      item = new(make_packet(udp_frame(60), 0, "clear_edge"));
      item.not_before = setup + 1 + offset;
      void'(bench.source.push(item));
      bench.wait_cycle(setup);
      bench.apb.write(REG_CTRL, 32'h0);
      cleared = bench.apb.last_done;
      bench.step(20);
      tally(cleared == setup + 1, $sformatf(
            "enable: CTRL write set up in %0d, access cycle %0d", setup, cleared));
      tally(item.first_cycle == ((offset < 2) ? cleared + offset : -1), $sformatf(
            "enable: first beat offered in cycle %0d, ENABLE cleared in access cycle %0d, taken in %0d, expected %s",
            cleared + offset,
            cleared,
            item.first_cycle,
            (offset < 2) ? "at once" : "not taken"
            ));

      // Set it again with a first beat waiting
      waiting = item;
      if (offset < 2) begin
        waiting = bench.source.send(make_packet(udp_frame(60), 0, "set_edge"));
        bench.step(10);
      end
      bench.apb.write(REG_CTRL, 32'h1);
      set_again = bench.apb.last_done;
      bench.drain();
      tally(waiting.first_cycle == set_again + 2, $sformatf(
            "enable: waiting first beat taken in cycle %0d, ENABLE set in access cycle %0d, expected %0d",
            waiting.first_cycle,
            set_again,
            set_again + 2
            ));
      $display(
          "enable [cycle %0d] clear in %0d, beat offered %0d after it taken in %0d, set in %0d, waiting beat taken in %0d",
          now_cycle, cleared, offset, item.first_cycle, set_again, waiting.first_cycle);
    end
    bench.check_idle();
    bench.check_counters();
  endtask

  // Reset in mid-traffic
  task automatic test_reset_mid();
    for (int round = 0; round < 3; round++) begin
      prs_item item;
      smoke_graph();
      bench.load();
      bench.set_rates(20, 70, 70);
      if (round == 2) bench.phv.ready.hold = 1'b1;
      traffic_stop = 1'b0;
      fork
        random_smoke(80);
      join_none
      bench.step(urange(30, 300));
      $display("reset_mid [cycle %0d] round %0d, reset with %0d beats and %0d PHVs outstanding",
               now_cycle, round, bench.packets.expected.size(), bench.phv.pending.size());
      traffic_stop = 1'b1;
      bench.phv.ready.hold = 1'b0;
      bench.source.gap_percent = 0;
      bench.reset(urange(1, 5));
      traffic_stop = 1'b0;

      // Packet beat and APB setup in the first cycle after reset
      item = bench.source.send(make_packet(udp_frame(100), 0, "after_reset"));
      fork
        begin
          @(negedge clk);
          tally(bus.s_tvalid === 1'b1 && bus.psel === 1'b1 && bus.rst_n === 1'b1,
                "reset_mid: beat and APB setup not both offered in the first cycle after reset");
        end
      join_none
      bench.apb.read_check(REG_ID, ID_VALUE);
      bench.apb.read_check(REG_CTRL, 32'h0);
      bench.apb.read_check(REG_START, 32'h0);
      bench.apb.read_check(REG_PROGS, 32'h0);
      bench.apb.read_check(REG_PKT_IN, 32'h0);
      bench.apb.read_check(REG_ERR_STATUS, 32'h0);
      bench.step(20);
      tally(item.first_cycle < 0, "reset_mid: packet taken while ENABLE was clear");

      // Entries keep their contents but not their valid bits
      bench.apb.write(REG_READBACK, 3);
      for (bit [11:0] a = REG_STAGE_VALUE0; a <= REG_STAGE_VALID; a += 4) bench.apb.read_model(a);
      for (bit [11:0] a = REG_STAGE_ACTION0; a <= REG_STAGE_ACTION3; a += 4)
      bench.apb.read_model(a);
      bench.apb.read_check(REG_STAGE_VALID, 32'h0, '1, "after reset");
      bench.apb.write(REG_CTRL, 32'h1);
      bench.drain();
      tally(item.seen.cause == 6'h01, $sformatf(
            "reset_mid: packet after reset shows causes %s, expected NO_MATCH",
            cause_names(
                item.seen.cause
            )
            ));
      bench.check_counters();
    end
    reset_in_commit();
    smoke_graph();
    bench.load();
    random_smoke(40);
    bench.drain();
    bench.check_idle();
    bench.check_counters();
  endtask

  // Reset in the second access cycle of a COMMIT
  task automatic reset_in_commit();
    int                 entry = urange(40, 63);
    int                 setup;
    int unsigned        low_cycles = 0;
    int unsigned        ready_cycles = 0;
    bit                 first_pready;
    bit                 second_pready;
    bit          [31:0] stage                  [4];
    wait_idle(10);
    $display("reset_mid [cycle %0d] reset in the second access cycle of a COMMIT to entry %0d",
             now_cycle, entry);

    // Stage an entry, then drive the COMMIT by hand
    for (int r = 0; r < 4; r++) begin
      stage[r] = $urandom;
      bench.apb.write(REG_STAGE_VALUE0 + 12'(4 * r), stage[r]);
    end
    bench.apb.write(REG_STAGE_VALID, 32'h1);
    for (int r = 0; r < 4; r++) bench.apb.write(REG_STAGE_ACTION0 + 12'(4 * r), $urandom);
    setup = now_cycle;
    bus.psel = 1'b1;
    bus.penable = 1'b0;
    bus.pwrite = 1'b1;
    bus.paddr = REG_COMMIT;
    bus.pwdata = 32'(entry);
    bus.pstrb = 4'hF;
    bench.step(1);
    bus.penable = 1'b1;
    @(negedge clk);
    first_pready = bus.pready;
    bench.step(1);

    // Value, mask and valid are written by the first access cycle, the action is not
    model.core.entries[entry].value = {stage[1][8:0], stage[0]};
    model.core.entries[entry].mask  = {stage[3][8:0], stage[2]};
    fork
      bench.reset(3);
      begin
        @(negedge clk);
        second_pready = bus.pready;
        @(posedge clk);
        #1;
        bench.apb.idle();
      end
      repeat (3) begin
        @(negedge clk);
        if (bus.rst_n !== 1'b1) low_cycles++;
        if (bus.pready !== 1'b0) ready_cycles++;
      end
    join
    tally(!first_pready && !second_pready && low_cycles == 3 && ready_cycles == 0, $sformatf(
          "reset_mid: COMMIT set up in %0d, o_pready %b in the first access cycle and %b in the second (reset), high in %0d of %0d reset cycles",
          setup,
          first_pready,
          second_pready,
          ready_cycles,
          low_cycles
          ));

    // The next accesses complete as specified and the entry holds the first cycle's writes
    bench.apb.read_check(REG_ID, ID_VALUE, '1, "first access after reset in a COMMIT");
    bench.apb.write(REG_READBACK, entry);
    for (bit [11:0] a = REG_STAGE_VALUE0; a <= REG_STAGE_VALID; a += 4) bench.apb.read_model(a);
    for (bit [11:0] a = REG_STAGE_ACTION0; a <= REG_STAGE_ACTION3; a += 4) bench.apb.read_model(a);
    bench.apb.write(REG_COMMIT, entry);
    tally(bench.apb.last_cycles == 2, $sformatf(
          "reset_mid: COMMIT after the reset took %0d access cycles", bench.apb.last_cycles));
  endtask

  // PHV latency of an idle block and of a packet behind another
  task automatic test_latency();
    int lengths[] = '{42, 60, 64, 65, 128, 192, 256, 257, 1000};
    bit y_turn_seen = 0;
    bit late_seen;
    smoke_graph();
    bench.load();
    bench.set_rates(0, 100, 100);
    foreach (lengths[i]) begin
      for (int gaps = 0; gaps < 2; gaps++) begin
        prs_item item;
        wait_idle(10);
        bench.source.gap_percent = gaps ? 50 : 0;
        item = bench.source.send(
            make_packet(udp_frame(lengths[i]), 0, $sformatf("idle%0d", lengths[i])));
        bench.drain();
        tally(item.offer_cycle == item.window_cycle + LATENCY, $sformatf(
              "latency: %s, window in %0d, o_phv_valid in %0d, expected %0d",
              item.label(),
              item.window_cycle,
              item.offer_cycle,
              item.window_cycle + LATENCY
              ));
      end
    end
    bench.source.gap_percent = 0;
    foreach (lengths[i]) begin
      prs_item item;
      bytes_t  data = udp_frame(lengths[i] > 100 ? 60 : lengths[i]);
      data[12] = 8'h99;
      wait_idle(10);
      item = bench.source.send(make_packet(data, 0, "idle_no_match"));
      bench.drain();
      tally(item.offer_cycle == item.window_cycle + LATENCY, $sformatf(
            "latency: %s, window in %0d, o_phv_valid in %0d",
            item.label(),
            item.window_cycle,
            item.offer_cycle
            ));
    end

    // A second packet offered 1 to 5 cycles after the first's window
    for (int delay = 1; delay <= 5; delay++) begin
      for (int repeat_count = 0; repeat_count < 2; repeat_count++) begin
        prs_item first;
        prs_item second;
        int      turn;
        wait_idle(10);
        first = bench.source.send(make_packet(udp_frame(60), 0, "pair_first"));
        wait_window(first);
        second = new(make_packet(udp_frame(60), 0, "pair_second"));
        second.not_before = first.window_cycle + delay;
        void'(bench.source.push(second));
        bench.drain();
        turn = turn_after(first.window_cycle + 2, second.window_cycle);
        tally(first.offer_cycle == first.window_cycle + LATENCY, $sformatf(
              "latency: pair first, window %0d, o_phv_valid %0d",
              first.window_cycle,
              first.offer_cycle
              ));
        tally(second.offer_cycle == turn + 25, $sformatf(
              "latency: pair second, windows %0d and %0d, o_phv_valid %0d, expected %0d (turn %0d)",
              first.window_cycle,
              second.window_cycle,
              second.offer_cycle,
              turn + 25,
              turn
              ));
        if (second.window_cycle == first.window_cycle + 2) begin
          y_turn_seen = 1;
          tally(second.offer_cycle == second.window_cycle + LATENCY, $sformatf(
                "latency: Y turn packet, window %0d, o_phv_valid %0d",
                second.window_cycle,
                second.offer_cycle
                ));
        end
        $display("latency [cycle %0d] offered %0d after: windows %0d and %0d, PHVs in %0d and %0d",
                 now_cycle, delay, first.window_cycle, second.window_cycle, first.offer_cycle,
                 second.offer_cycle);
      end
    end
    tally(y_turn_seen, "latency: no second packet had its window two cycles after the first's");

    // A second packet whose W + 2 is 23, 24 or 25 cycles after the first's turn, where turns stop
    for (int delay = 23; delay <= 25; delay++) begin
      prs_item first;
      prs_item second;
      int      turn;
      wait_idle(10);
      first = bench.source.send(make_packet(udp_frame(60), 0, "stop_first"));
      wait_window(first);
      second = new(make_packet(udp_frame(60), 0, "stop_second"));
      second.not_before = first.window_cycle + delay;
      void'(bench.source.push(second));
      bench.drain();
      turn = first.window_cycle + 2 + ((delay > 24) ? 25 : 24);
      tally(second.window_cycle == first.window_cycle + delay, $sformatf(
            "latency: stop case, second window in %0d, planned for %0d",
            second.window_cycle,
            first.window_cycle + delay
            ));
      tally(second.offer_cycle == turn + 25, $sformatf(
            "latency: second window %0d cycles after the first's, turns %0d apart, o_phv_valid in %0d, expected %0d (turn %0d)",
            delay,
            turn - first.window_cycle - 2,
            second.offer_cycle,
            turn + 25,
            turn
            ));
      $display("latency [cycle %0d] window %0d after the first's: PHVs in %0d and %0d", now_cycle,
               delay, first.offer_cycle, second.offer_cycle);
    end

    // Packet output held, the turn at V instead of W + 2
    late_seen = 0;
    for (int trial = 0; trial < 6; trial++) begin
      prs_item item;
      int      offered = -1;
      wait_idle(10);
      if (trial < 2) bench.packets.ready.hold = 1'b1;
      else bench.packets.ready.set_random(30);
      item = bench.source.send(
          make_packet(udp_frame((trial == 0) ? 60 : 256), 0, $sformatf("held_out%0d", trial)));
      for (int wait_count = 0; wait_count < 300 && offered < 0; wait_count++) begin
        bench.step(1);
        if (bus.m_tvalid === 1'b1 && bench.packets.expected.size() != 0 &&
            bench.packets.expected[0].index == item.index &&
            bench.packets.expected[0].beat == item.window_beats - 1)
          offered = now_cycle;
        if (trial < 2 && now_cycle == item.first_cycle + 8) bench.packets.ready.hold = 1'b0;
      end
      bench.packets.ready.hold = 1'b0;
      bench.packets.ready.set_always();
      bench.drain();
      tally(offered >= 0 && item.offer_cycle == offered + 25, $sformatf(
            "latency: %s, window in %0d, last window beat offered in %0d, o_phv_valid in %0d, expected %0d",
            item.label(),
            item.window_cycle,
            offered,
            item.offer_cycle,
            offered + 25
            ));
      if (offered > item.window_cycle + 2) late_seen = 1;
      $display("latency [cycle %0d] output held: window %0d, V %0d, PHV %0d", now_cycle,
               item.window_cycle, offered, item.offer_cycle);
    end
    tally(late_seen, "latency: no held packet had V later than W + 2");
  endtask

  // Register map
  function automatic bit [31:0] reg_mask(bit [11:0] addr);
    case (addr)
      REG_CTRL: return 32'h0000_0001;
      REG_START: return 32'h0000_01FF;
      REG_START_OFFSETS: return 32'h3F3F_3F3F;
      REG_PROGS: return 32'h0000_0F0F;
      REG_STAGE_VALUE0, REG_STAGE_MASK0: return 32'hFFFF_FFFF;
      REG_STAGE_VALUE1, REG_STAGE_MASK1: return 32'h0000_01FF;
      REG_STAGE_VALID: return 32'h0000_0001;
      REG_STAGE_ACTION0: return 32'h3F3F_3FFF;
      REG_STAGE_ACTION1: return 32'h010F_FF3F;
      REG_STAGE_ACTION2: return 32'h01F1_FF9F;
      REG_STAGE_ACTION3: return 32'hFF3F_0303;
      default: return 32'h0;
    endcase
  endfunction

  // Read STATUS and expect IDLE clear while the packet path holds something
  task automatic expect_busy(string what);
    bit [31:0] status;
    bench.apb.read(REG_STATUS, status);
    tally(!status[0], $sformatf("regs: STATUS %08x shows IDLE with %s", status, what));
  endtask

  // STATUS.IDLE while a beat or a partly received packet is in the block
  task automatic status_inside();
    prs_item item;
    $display("regs [cycle %0d] STATUS with a beat or a packet inside", now_cycle);
    bench.set_rates(0, 100, 100);
    wait_idle(10);

    // Hold a single-beat packet in the packet output register
    bench.packets.ready.hold = 1'b1;
    item = bench.source.send(make_packet(udp_frame(60), 0, "held_beat"));
    bench.step(60);
    tally(bus.m_tvalid === 1'b1 && bench.packets.expected.size() == 1,
          "regs: packet output not holding the beat");
    expect_busy("a beat held on the packet output");
    tally(bus.m_tvalid === 1'b1, "regs: o_m_tvalid fell while the beat was held");
    bench.packets.ready.hold = 1'b0;
    bench.drain();
    bench.check_idle();

    // Stop a long frame after its window, and a frame inside its window
    for (int stop = 0; stop < 2; stop++) begin
      int unsigned beats = stop ? 2 : 6;
      item = bench.source.send(make_packet(udp_frame(stop ? 250 : 1500), 0, "partial"));
      while (!(bench.source.current == item && bench.source.beat >= beats)) bench.step(1);
      bench.source.paused = 1'b1;
      bench.step(60);
      tally(bench.packets.expected.size() == 0 && (stop || item.taken_cycle >= 0), $sformatf(
            "regs: %0d beats still on the packet output, PHV taken in %0d",
            bench.packets.expected.size(),
            item.taken_cycle
            ));
      expect_busy($sformatf("%0d beats of a %0d-byte frame received", beats, item.pkt.data.size()));
      bench.source.paused = 1'b0;
      bench.drain();
      bench.check_idle();
    end
  endtask

  task automatic test_regs();
    bit [11:0] rw[] = '{
        REG_CTRL,
        REG_START,
        REG_START_OFFSETS,
        REG_PROGS,
        REG_STAGE_VALUE0,
        REG_STAGE_VALUE1,
        REG_STAGE_MASK0,
        REG_STAGE_MASK1,
        REG_STAGE_VALID,
        REG_STAGE_ACTION0,
        REG_STAGE_ACTION1,
        REG_STAGE_ACTION2,
        REG_STAGE_ACTION3
    };
    bit [11:0] ro[] = '{REG_ID, REG_STATUS, REG_PKT_IN, REG_PHV_OUT, REG_ERRORS};
    bit [11:0] unmapped[] = '{
        12'h01C,
        12'h030,
        12'h03C,
        12'h048,
        12'h07C,
        12'h094,
        12'h098,
        12'h09C,
        12'h0B0,
        12'h100,
        12'h800,
        12'hFFC
    };
    bit [31:0] shadow[bit [11:0]];
    bit [31:0] staged[bit [11:0]];
    bit [31:0] value;

    // Reset values
    $display("regs [cycle %0d] reset values", now_cycle);
    bench.apb.read_check(REG_ID, ID_VALUE, '1, "ID");
    bench.apb.read_check(REG_ID | 12'h003, ID_VALUE, '1, "ID, address bits 1:0 set");
    bench.apb.read_check(REG_STATUS, 32'h1, '1, "STATUS");
    foreach (rw[i]) bench.apb.read_check(rw[i], 32'h0, '1, "reset value");
    foreach (ro[i]) if (ro[i] != REG_ID && ro[i] != REG_STATUS) bench.apb.read_check(ro[i], 32'h0);
    bench.apb.read_check(REG_ERR_STATUS, 32'h0, '1, "ERR_STATUS");
    foreach (rw[i]) shadow[rw[i]] = 32'h0;

    // Round trips with strobes
    $display("regs [cycle %0d] read and write", now_cycle);
    for (int pass = 0; pass < 6; pass++) begin
      foreach (rw[i]) begin
        bit [31:0] data = $urandom;
        bit [ 3:0] strobe = (pass == 0) ? 4'hF : 4'($urandom);
        bench.apb.write(rw[i] | 12'(pass == 3 ? 2 : 0), data, strobe);
        shadow[rw[i]] = merge_strobe(shadow[rw[i]], data, strobe) & reg_mask(rw[i]);
        bench.apb.read_check(rw[i], shadow[rw[i]], '1, $sformatf(
                             "after write %08x strobe %h", data, strobe));
        tally(model.reg_read(rw[i]) == shadow[rw[i]], $sformatf(
              "model reads %08x at %03x, expected %08x", model.reg_read(rw[i]), rw[i], shadow[rw[i]]
              ));
      end
    end

    // RO, unmapped and WO
    $display("regs [cycle %0d] error responses", now_cycle);
    foreach (ro[i]) begin
      bench.apb.read(ro[i], value);
      bench.apb.write(ro[i], ~value);
      bench.apb.read_check(ro[i], value, '1, "after write to an RO register");
    end
    foreach (unmapped[i]) begin
      bench.apb.read_check(unmapped[i], 32'h0, '1, "unmapped");
      bench.apb.write(unmapped[i], $urandom);
    end
    bench.apb.read_check(REG_CNT_CLEAR, 32'h0, '1, "WO");
    bench.apb.read_check(REG_COMMIT, 32'h0, '1, "WO");
    bench.apb.read_check(REG_READBACK, 32'h0, '1, "WO");
    foreach (rw[i]) bench.apb.read_check(rw[i], shadow[rw[i]], '1, "after the error accesses");

    // Counters, ERR_STATUS and CNT_CLEAR
    $display("regs [cycle %0d] counters", now_cycle);
    smoke_graph();
    bench.load();
    bench.set_rates(10, 80, 80);
    for (int i = 0; i < 5; i++) intend(udp_frame(urange(42, 300)), 0, 42, "clean");
    for (int i = 0; i < 3; i++) intend(udp_frame(60, 17, 16'h0806), 6'h01, 0, "arp");
    for (int i = 0; i < 2; i++) intend(udp_frame(100), 6'h20, 42, "tuser", 1);
    intend(udp_frame(40), 6'h08, 34, "runt");
    bench.drain();
    bench.apb.read_check(REG_PKT_IN, 11, '1, "PKT_IN");
    bench.apb.read_check(REG_PHV_OUT, 11, '1, "PHV_OUT");
    bench.apb.read_check(REG_ERRORS, 6, '1, "ERRORS");
    bench.apb.read_check(REG_ERR_STATUS, 32'h29, '1, "ERR_STATUS");
    bench.check_counters();
    bench.apb.write(REG_ERR_STATUS, 32'h01, 4'hE);
    bench.apb.read_check(REG_ERR_STATUS, 32'h29, '1, "after W1C without strobe 0");
    bench.apb.write(REG_ERR_STATUS, 32'h01);
    bench.apb.read_check(REG_ERR_STATUS, 32'h28, '1, "after W1C of NO_MATCH");
    bench.apb.write(REG_ERR_STATUS, 32'hFFFF_FFFF);
    bench.apb.read_check(REG_ERR_STATUS, 32'h00, '1, "after W1C of all");
    bench.apb.write(REG_CNT_CLEAR, 32'h7, 4'hE);
    bench.apb.read_check(REG_PKT_IN, 11, '1, "after CNT_CLEAR without strobe 0");
    bench.apb.write(REG_CNT_CLEAR, 32'h1);
    bench.apb.read_check(REG_PKT_IN, 0, '1, "PKT_IN after clear");
    bench.apb.read_check(REG_PHV_OUT, 11, '1, "PHV_OUT after clear of PKT_IN");
    bench.apb.write(REG_CNT_CLEAR, 32'h2);
    bench.apb.read_check(REG_PHV_OUT, 0, '1, "PHV_OUT after clear");
    bench.apb.read_check(REG_ERRORS, 6, '1, "ERRORS after clear of PHV_OUT");
    bench.apb.write(REG_CNT_CLEAR, 32'h4);
    bench.apb.read_check(REG_ERRORS, 0, '1, "ERRORS after clear");
    intend(udp_frame(60, 17, 16'h0806), 6'h01, 0, "arp_after_clear");
    bench.drain();
    bench.check_counters();
    status_inside();

    // READBACK of a committed entry
    $display("regs [cycle %0d] commit and readback", now_cycle);
    for (int trial = 0; trial < 3; trial++) begin
      int entry = urange(40, 63);
      for (int i = 4; i < rw.size(); i++) begin
        bit [31:0] data = $urandom;
        if (rw[i] == REG_STAGE_VALID) data = 32'h0;
        bench.apb.write(rw[i], data);
        staged[rw[i]] = data & reg_mask(rw[i]);
      end
      bench.apb.write(REG_COMMIT, entry);
      bench.apb.write(REG_COMMIT, (entry + 1) % 64, 4'hE);
      for (int i = 4; i < rw.size(); i++) bench.apb.write(rw[i], $urandom);
      bench.apb.write(REG_READBACK, (entry + 1) % 64, 4'hE);
      bench.apb.write(REG_READBACK, entry);
      for (int i = 4; i < rw.size(); i++) begin
        bench.apb.read_check(rw[i], staged[rw[i]], '1, $sformatf(
                             "after READBACK of entry %0d", entry));
        tally(model.reg_read(rw[i]) == staged[rw[i]], $sformatf(
              "model reads %08x at %03x after READBACK, expected %08x",
              model.reg_read(
                  rw[i]
              ),
              rw[i],
              staged[rw[i]]
              ));
      end
    end
    bench.check_idle();
  endtask

  // READBACK right after a COMMIT while the PHV port holds the pipeline
  task automatic test_readback_wait();
    bit [11:0] staging[] = '{
        REG_STAGE_VALUE0,
        REG_STAGE_VALUE1,
        REG_STAGE_MASK0,
        REG_STAGE_MASK1,
        REG_STAGE_VALID,
        REG_STAGE_ACTION0,
        REG_STAGE_ACTION1,
        REG_STAGE_ACTION2,
        REG_STAGE_ACTION3
    };
    bit [31:0] committed[bit [11:0]];

    smoke_graph();
    bench.load();
    bench.set_rates(10, 100, 100);
    for (int round = 0; round < 2; round++) begin
      int entry = urange(40, 63);
      int other = (entry == 63) ? 40 : entry + 1;
      int release_cycle = 0;

      // Fill the block while the PHV port is held
      bench.phv.ready.hold = 1'b1;
      random_smoke(24);
      bench.step(400);
      $display("readback_wait [cycle %0d] round %0d, %0d PHVs held, entry %0d", now_cycle, round,
               bench.phv.pending.size(), entry);

      // Commit two entries that match nothing, with the staging registers scrambled between
      foreach (staging[i]) begin
        bit [31:0] data = (staging[i] == REG_STAGE_VALID) ? 32'h0 : $urandom;
        bench.apb.write(staging[i], data);
        committed[staging[i]] = model.reg_read(staging[i]);
      end
      bench.apb.write(REG_COMMIT, entry);
      foreach (staging[i]) if (staging[i] != REG_STAGE_VALID) bench.apb.write(staging[i], $urandom);
      bench.apb.write(REG_COMMIT, other);

      // READBACK right after the second COMMIT ends in one access cycle with the pipeline held
      fork
        begin
          bench.step(60);
          release_cycle = now_cycle;
          bench.phv.ready.hold = 1'b0;
          bench.phv.ready.set_random(70);
        end
      join_none
      bench.apb.write(REG_READBACK, entry);
      tally(bench.apb.last_cycles == 1 && release_cycle == 0, $sformatf(
            "readback_wait: READBACK took %0d access cycles, done in cycle %0d, PHV port released in %0d",
            bench.apb.last_cycles,
            bench.apb.last_done,
            release_cycle
            ));
      $display("readback_wait [cycle %0d] READBACK took %0d access cycles with the PHV port held",
               now_cycle, bench.apb.last_cycles);

      // Staging holds the committed entry again
      foreach (staging[i]) begin
        bench.apb.read_check(staging[i], committed[staging[i]], '1, $sformatf(
                             "after a READBACK of entry %0d", entry));
      end
      while (bench.phv.ready.hold) bench.step(1);
      bench.drain();
    end
    bench.check_idle();
    bench.check_counters();
  endtask

  // COMMIT and READBACK while a held PHV port stalls a full pipeline
  localparam int unsigned CMD_HOLD = 2000;
  localparam int unsigned CMD_LATER = 6;
  localparam int CMD_UDP = 0;
  localparam int CMD_TCP = 1;
  localparam int CMD_EXT = 2;

  typedef struct packed {
    bit [5:0] entry;
    bit [1:0] kind;
    bit [1:0] version;
    bit       readback;
    bit       restage;
    bit [5:0] next_entry;
    bit [1:0] next_kind;
    bit [1:0] next_version;
    bit [4:0] frames;
    bit       late;
  } cmd_pair_t;

  // The first pair is the COMMIT, COMMIT sequence with eight frames and the original staging
  localparam cmd_pair_t CMD_PAIRS[6] = '{
      '{60, CMD_UDP, 1, 0, 0, 61, 0, 0, 8, 0},
      '{61, CMD_TCP, 1, 1, 0, 61, 0, 0, 14, 0},
      '{7, CMD_EXT, 1, 1, 0, 60, 0, 0, 14, 0},
      '{60, CMD_UDP, 2, 0, 1, 60, CMD_UDP, 0, 14, 1},
      '{7, CMD_EXT, 0, 0, 1, 61, CMD_TCP, 2, 14, 1},
      '{61, CMD_TCP, 0, 1, 0, 7, 0, 0, 14, 1}
  };

  prs_table    cmd_images   [$];
  int          cmd_in_force [$];
  int          cmd_first    [int unsigned];
  int          cmd_release;
  int unsigned cmd_held_new;
  int unsigned cmd_tears    [2];

  // Build the versions of the UDP port, TCP port and last destination options entries
  // Old and new keys match different packets, so a torn entry shows in either direction.
  function automatic prs_entry_t cmd_entry(int kind, int version);
    bit [15:0] udp_ports[3] = '{16'd1000, 16'd2000, 16'd3000};
    bit [15:0] tcp_ports[3] = '{16'd80, 16'd443, 16'd8080};
    prs_entry_t entry;
    entry.valid = 1'b1;
    entry.mask  = key(0, 8'hFF, 8'hFF, 8'hFF);
    case (kind)
      CMD_UDP: begin
        entry.value = key(0, 4, udp_ports[version][15:8], udp_ports[version][7:0]);
        entry.action = {
          action3(0, 0, 1, 1, 6, 17),
          action2(1, 5'(10 + version), 1, 8'(100 + 4 * version), 1, 4'(2 + version)),
          action1(0, 8, 0, 0, 1),
          action0(0)
        };
      end
      CMD_TCP: begin
        entry.value = key(0, 5, tcp_ports[version][15:8], tcp_ports[version][7:0]);
        entry.action = {
          action3(0, 0, 1, 0, 16, 6),
          action2(1, 5'(16 + version), 1, 8'(140 + 4 * version), 1, 4'(6 + version)),
          action1(0, 20, 0, 0, 1),
          action0(0)
        };
      end
      default: begin
        entry.value = key(0, 6, 8'd17, 8'(version));
        entry.action = {
          32'h0, action2(1, 5'(3 + version), 0, 0), action1(0, 8, 1, 3, 0), action0(4, 2, 3, 0)
        };
      end
    endcase
    return prs_clean_entry(entry);
  endfunction

  // Load a graph of Ethernet, IPv4 or IPv6 with destination options, and UDP or TCP by port
  function automatic void cmd_graph();
    prs_graph_gen gen = bench.gen;
    bit [40:0] two = key(0, 8'hFF, 8'hFF);
    bit [40:0] three = key(0, 8'hFF, 8'hFF, 8'hFF);
    bit [31:0] ipv4_length = action1(0, 20, 0, 0, 0);
    bit [31:0] ipv6_length = action1(0, 40, 0, 0, 0);
    bit [31:0] option_length = action1(0, 8, 1, 3, 0);
    gen.clear();

    // Ethernet
    gen.add_entry(0, key(0, 1, 8'h08, 8'h00), three, 1, action0(2, 0, 9, 0), action1(0, 14, 0, 0, 0
                  ), action2(1, 0, 1, 0), 0);
    gen.add_entry(1, key(0, 1, 8'h86, 8'hDD), three, 1, action0(3, 6, 0, 0), action1(0, 14, 0, 0, 0
                  ), action2(1, 0, 1, 0), 0);

    // IPv4 and IPv6
    gen.add_entry(2, key(0, 2, 8'h45, 8'd17), three, 1, action0(4, 2, 3, 0), ipv4_length, action2(
                  1, 1, 1, 14), action3(1, 0, 0, 0, 0, 0));
    gen.add_entry(3, key(0, 2, 8'h45, 8'd6), three, 1, action0(5, 2, 3, 0), ipv4_length, action2(
                  1, 1, 1, 14), action3(1, 0, 0, 0, 0, 0));
    gen.add_entry(4, key(0, 3, 8'd17), two, 1, action0(4, 2, 3, 0), ipv6_length, action2(1, 2, 1, 14
                  ), action3(1, 1, 0, 0, 0, 0));
    gen.add_entry(5, key(0, 3, 8'd6), two, 1, action0(5, 2, 3, 0), ipv6_length, action2(1, 2, 1, 14
                  ), action3(1, 1, 0, 0, 0, 0));
    gen.add_entry(6, key(0, 3, 8'd60), two, 1, action0(6, 0, 1, 0), ipv6_length, action2(1, 2, 1, 14
                  ), action3(1, 1, 0, 0, 0, 0));

    // Destination options
    gen.core.entries[7] = cmd_entry(CMD_EXT, 0);
    gen.add_entry(8, key(0, 6, 8'd6), two, 1, action0(5, 2, 3, 0), option_length, action2(1, 6, 0, 0
                  ), 0);
    gen.add_entry(9, key(0, 6, 8'd60), two, 1, action0(6, 0, 1, 0), option_length, action2(
                  1, 7, 0, 0), 0);
    gen.add_entry(10, key(0, 6, 8'd17), two, 1, action0(4, 2, 3, 0), option_length, action2(
                  1, 5, 0, 0), 0);

    // UDP and TCP by port, then any
    gen.core.entries[60] = cmd_entry(CMD_UDP, 0);
    gen.core.entries[61] = cmd_entry(CMD_TCP, 0);
    gen.add_entry(62, key(0, 5), key(0, 8'hFF), 1, action0(0), action1(0, 20, 0, 0, 1), action2(
                  1, 19, 1, 160, 1, 9), action3(0, 0, 1, 0, 16, 6));
    gen.add_entry(63, key(0, 4), key(0, 8'hFF), 1, action0(0), action1(0, 8, 0, 0, 1), action2(
                  1, 13, 1, 120, 1, 5), action3(0, 0, 1, 1, 6, 17));
    gen.set_start(0, 1, offsets_word(12, 13, 0, 0));
    gen.set_progs(1, 15);
  endfunction

  function automatic bytes_t flow_frame(bit ipv6, bit tcp, bit [15:0] port, int unsigned options,
                                        bit [7:0] last_length_field);
    bytes_t data;
    bit [7:0] proto = tcp ? 8'd6 : 8'd17;
    int unsigned l4_start;

    // Append Ethernet
    repeat (12) data.push_back(8'($urandom));
    data.push_back(ipv6 ? 8'h86 : 8'h08);
    data.push_back(ipv6 ? 8'hDD : 8'h00);

    // Append IP and destination options
    if (ipv6) begin
      data.push_back(8'h60);
      repeat (5) data.push_back(8'($urandom));
      data.push_back((options != 0) ? 8'd60 : proto);
      data.push_back(8'd64);
      repeat (32) data.push_back(8'($urandom));
      for (int unsigned x = 0; x < options; x++) begin
        bit last = (x + 1 == options);
        bit [7:0] length_field = last ? last_length_field : 8'(urange(0, 1));
        data.push_back(last ? proto : 8'd60);
        data.push_back(length_field);
        repeat (6 + 8 * length_field) data.push_back(8'($urandom));
      end
    end else begin
      repeat (20) data.push_back(8'($urandom));
      data[14] = 8'h45;
      data[23] = proto;
    end

    // Append L4 and payload, then fill in the lengths
    l4_start = data.size();
    repeat (tcp ? 20 : 8) data.push_back(8'($urandom));
    put16(data, l4_start + 2, port);
    if (tcp) data[l4_start+12] = 8'h50;
    repeat (urange(4, 40)) data.push_back(8'($urandom));
    while (data.size() < 60) data.push_back(8'($urandom));
    if (ipv6) put16(data, 18, 16'(data.size() - 54));
    else put16(data, 16, 16'(data.size() - 14));
    if (!tcp) put16(data, l4_start + 4, 16'(data.size() - l4_start));
    return data;
  endfunction

  // Send a frame to one of the changed ports or to another one
  task automatic cmd_send(string tag);
    bit [15:0] udp_ports[4] = '{16'd1000, 16'd2000, 16'd3000, 16'd5000};
    bit [15:0] tcp_ports[4] = '{16'd80, 16'd443, 16'd8080, 16'd22};
    bit ipv6 = chance(70);
    bit tcp = chance(40);
    bit [15:0] port = tcp ? tcp_ports[urange(0, 3)] : udp_ports[urange(0, 3)];
    int unsigned options = ipv6 ? urange(0, 7) : 0;
    prs_item item = new(
        make_packet(
            flow_frame(
                ipv6, tcp, port, options, 8'(urange(0, 2))
            ),
            0,
            $sformatf(
                "%s_%s_%s%0d_opt%0d", tag, ipv6 ? "v6" : "v4", tcp ? "tcp" : "udp", port, options)
        )
    );
    item.fixed = 1'b1;
    void'(bench.source.push(item));
  endtask

  // Find the first image a packet can read
  // A COMMIT that ended before the packet's window is in force for it.
  function automatic int cmd_image_at(int cycle);
    int image = 0;
    foreach (cmd_in_force[k]) if (cmd_in_force[k] <= cycle) image = k;
    return image;
  endfunction

  // Expect every PHV the packet can show from its first image to the last one planned
  function automatic void cmd_expect(prs_item item);
    prs_table    images                        [$];
    prs_result_t results                       [$];
    int unsigned newest                        [$];
    int          first = cmd_first[item.index];
    for (int k = first; k < cmd_images.size(); k++) images.push_back(cmd_images[k]);
    model.predict_across(item.pkt, images, results, newest);
    item.cands.delete();
    foreach (results[i]) item.expect_result(results[i], first + newest[i]);
  endfunction

  task automatic cmd_predict();
    forever begin
      foreach (bench.phv.pending[i]) begin
        prs_item item = bench.phv.pending[i];
        if (item.window_done && !cmd_first.exists(item.index)) begin
          cmd_first[item.index] = cmd_image_at(item.window_cycle);
          cmd_expect(item);
        end
      end
      bench.step(1);
    end
  endtask

  // Add the image after a COMMIT before the COMMIT starts, for every packet still parsing
  function automatic void cmd_plan(int entry, prs_entry_t staged);
    prs_table image = cmd_images[cmd_images.size()-1].copy();
    image.entries[entry] = staged;
    cmd_images.push_back(image);
    cmd_in_force.push_back(32'h7FFF_FFFF);
    foreach (bench.phv.pending[i]) begin
      prs_item item = bench.phv.pending[i];
      if (cmd_first.exists(item.index) && item.offer_cycle < 0) cmd_expect(item);
    end
  endfunction

  function automatic void cmd_done(int entry, prs_entry_t staged);
    cmd_in_force[cmd_in_force.size()-1] = bench.apb.last_done;
    tally(model.core.entries[entry] == staged, $sformatf(
          "cmd_stall: model entry %0d differs from the one committed", entry));
  endfunction

  task automatic cmd_stage(prs_entry_t entry);
    bench.apb.write(REG_STAGE_VALUE0, entry.value[31:0]);
    bench.apb.write(REG_STAGE_VALUE1, {23'd0, entry.value[40:32]});
    bench.apb.write(REG_STAGE_MASK0, entry.mask[31:0]);
    bench.apb.write(REG_STAGE_MASK1, {23'd0, entry.mask[40:32]});
    bench.apb.write(REG_STAGE_VALID, {31'd0, entry.valid});
    for (int w = 0; w < 4; w++)
      bench.apb.write(REG_STAGE_ACTION0 + 12'(4 * w), entry.action[32*w+:32]);
  endtask

  task automatic cmd_check_staging(int entry);
    prs_entry_t want = cmd_images[cmd_images.size()-1].entries[entry];
    string      what = $sformatf("after READBACK of entry %0d", entry);
    bench.apb.read_check(REG_STAGE_VALUE0, want.value[31:0], '1, what);
    bench.apb.read_check(REG_STAGE_VALUE1, {23'd0, want.value[40:32]}, '1, what);
    bench.apb.read_check(REG_STAGE_MASK0, want.mask[31:0], '1, what);
    bench.apb.read_check(REG_STAGE_MASK1, {23'd0, want.mask[40:32]}, '1, what);
    bench.apb.read_check(REG_STAGE_VALID, {31'd0, want.valid}, '1, what);
    for (int w = 0; w < 4; w++)
      bench.apb.read_check(REG_STAGE_ACTION0 + 12'(4 * w), want.action[32*w+:32], '1, what);
  endtask

  function automatic void cmd_release_port();
    if (!bench.phv.ready.hold) return;
    bench.phv.ready.hold = 1'b0;
    bench.phv.ready.set_always();
    cmd_release = now_cycle;
  endfunction

  // Run one command with a bounded wait. A command still waiting after CMD_HOLD access cycles
  // has failed, and the PHV port is then released so that it ends and the test goes on.
  task automatic cmd_access(bit [11:0] addr, int unsigned entry, int unsigned cycles, string what);
    bit    done = 1'b0;
    bit    stuck = 1'b0;
    string port = bench.phv.ready.hold ? "with i_phv_ready low" : "with the PHV port free";
    fork
      begin
        bench.apb.write(addr, entry);
        done = 1'b1;
      end
      begin
        bench.step(1);
        while (!done && now_cycle - bench.apb.last_setup <= CMD_HOLD) bench.step(1);
        if (!done) begin
          stuck = 1'b1;
          tally(1'b0, $sformatf(
                "cmd_stall: %s, o_pready still low after %0d access cycles %s, expected %0d",
                what,
                CMD_HOLD,
                port,
                cycles
                ));
          cmd_release_port();
        end
      end
    join
    if (stuck) begin
      $display(
          "cmd_stall [cycle %0d] %s ended after %0d access cycles, %0d cycles after the release",
          now_cycle, what, bench.apb.last_cycles, bench.apb.last_done - cmd_release);
    end else begin
      tally(bench.apb.last_cycles == cycles, $sformatf(
            "cmd_stall: %s took %0d access cycles %s, expected %0d",
            what,
            bench.apb.last_cycles,
            port,
            cycles
            ));
      $display("cmd_stall [cycle %0d] %s took %0d access cycles %s", now_cycle, what,
               bench.apb.last_cycles, port);
    end
  endtask

  function automatic prs_result_t cmd_under(prs_packet pkt, int image);
    prs_table    images [$];
    prs_result_t results[$];
    int unsigned newest [$];
    images.push_back(cmd_images[image]);
    model.predict_across(pkt, images, results, newest);
    return results[0];
  endfunction

  // Tell whether a torn entry would show. With the new key and the old action, or the reverse,
  // the packet's PHV would be none of those it may show.
  function automatic bit cmd_torn_shows(prs_item item, int entry, int image, bit new_key);
    prs_entry_t  old_entry = cmd_images[image-1].entries[entry];
    prs_entry_t  new_entry = cmd_images[image].entries[entry];
    prs_entry_t  torn = new_key ? new_entry : old_entry;
    prs_table    images [$];
    prs_result_t results[$];
    int unsigned newest [$];
    torn.action = new_key ? old_entry.action : new_entry.action;
    images.push_back(cmd_images[image-1].copy());
    images[0].entries[entry] = torn;
    model.predict_across(item.pkt, images, results, newest);
    foreach (item.cands[i]) if (item.cands[i].result == results[0]) return 1'b0;
    return 1'b1;
  endfunction

  // Sort the pair's packets whose PHV the COMMITs change by the entries they showed
  function automatic void cmd_report(int number, int unsigned start_item, int base, int commands,
                                     int entries[$]);
    int unsigned checked = 0;
    int unsigned counts[2][3];
    int unsigned tears[2] = '{0, 0};
    foreach (counts[i, j]) counts[i][j] = 0;
    foreach (bench.phv.done[i]) begin
      prs_item     item = bench.phv.done[i];
      prs_result_t old_result;
      prs_result_t new_result;
      bit          held;
      int          shown;
      if (item.index < start_item) continue;
      checked++;
      foreach (entries[c]) begin
        for (int new_key = 0; new_key < 2; new_key++)
        if (cmd_torn_shows(item, entries[c], base + 1 + c, new_key)) tears[new_key]++;
      end
      old_result = cmd_under(item.pkt, base);
      new_result = cmd_under(item.pkt, cmd_images.size() - 1);
      if (old_result == new_result) continue;
      held  = item.window_cycle < commands;
      shown = (item.seen == old_result) ? 0 : ((item.seen == new_result) ? 1 : 2);
      counts[held][shown]++;
      if (held && shown != 0) cmd_held_new++;
    end
    $display(
        "cmd_stall [cycle %0d] pair %0d: %0d PHVs checked; changed by the COMMITs: held packets %0d old, %0d new, %0d between; later packets %0d old, %0d new",
        now_cycle, number, checked, counts[1][0], counts[1][1], counts[1][2], counts[0][0],
        counts[0][1]);
    $display(
        "cmd_stall [cycle %0d] pair %0d: a torn entry would show in %0d PHVs as old key with new action, in %0d as new key with old action",
        now_cycle, number, tears[0], tears[1]);
    foreach (tears[k]) cmd_tears[k] += tears[k];
  endfunction

  task automatic cmd_pair(int number);
    cmd_pair_t   pair = CMD_PAIRS[number];
    prs_entry_t  staged = cmd_entry(pair.kind, pair.version);
    int unsigned start_item;
    int          held_from;
    int          commands;
    int          base;
    string       first;
    string       second;
    string       between = "";
    int          committed                                   [$];

    // Send frames back to back into the held port
    wait_idle(10);
    start_item = bench.source.sent;
    bench.phv.ready.hold = 1'b1;
    held_from = now_cycle;
    for (int i = 0; i < pair.frames; i++) cmd_send($sformatf("held%0d", number));
    bench.step(200);

    // Queue frames behind the stall
    for (int i = 0; i < CMD_LATER; i++) cmd_send($sformatf("later%0d", number));
    bench.step(pair.late ? CMD_HOLD : 20);
    tally(
        bench.phv.pending.size() > 2 && bench.phv.pending[0].offer_cycle >= 0 &&
              bench.source.busy(),
        $sformatf(
        "cmd_stall: pair %0d, block not full at the commands, %0d packets in it, input idle %0b",
        number,
        bench.phv.pending.size(),
        !bench.source.busy()
        ));
    $display(
        "cmd_stall [cycle %0d] pair %0d: PHV port held since %0d, first PHV offered in %0d, %0d packets in the block, %0d frames queued",
        now_cycle, number, held_from, bench.phv.pending[0].offer_cycle, bench.phv.pending.size(),
        bench.source.queue.size());

    // Stage and commit, then the second command
    commands = now_cycle;
    base = cmd_images.size() - 1;
    cmd_stage(staged);
    cmd_plan(pair.entry, staged);
    first = $sformatf("pair %0d, COMMIT to entry %0d", number, pair.entry);
    cmd_access(REG_COMMIT, pair.entry, 2, first);
    cmd_done(pair.entry, staged);
    committed.push_back(pair.entry);
    if (pair.readback) begin
      second = $sformatf(
          "pair %0d, READBACK of entry %0d after the COMMIT to entry %0d",
          number,
          pair.next_entry,
          pair.entry
      );
      cmd_access(REG_READBACK, pair.next_entry, 1, second);
      cmd_check_staging(pair.next_entry);
    end else begin
      if (pair.restage) begin
        staged = cmd_entry(pair.next_kind, pair.next_version);
        cmd_stage(staged);
        between = " and the staging writes";
      end
      cmd_plan(pair.next_entry, staged);
      second = $sformatf(
          "pair %0d, COMMIT to entry %0d after the COMMIT to entry %0d%s",
          number,
          pair.next_entry,
          pair.entry,
          between
      );
      cmd_access(REG_COMMIT, pair.next_entry, 2, second);
      cmd_done(pair.next_entry, staged);
      committed.push_back(pair.next_entry);
    end

    if (bench.phv.ready.hold) bench.check_held_counters($sformatf("cmd_stall, pair %0d", number));

    // Hold the port well past the bound, then let the PHVs out
    while (bench.phv.ready.hold && now_cycle < commands + CMD_HOLD) bench.step(1);
    cmd_release_port();
    bench.drain();
    cmd_report(number, start_item, base, commands, committed);
  endtask

  task automatic test_cmd_stall();
    cmd_graph();
    bench.load();
    bench.set_rates(0, 100, 100);
    cmd_images.push_back(model.snapshot());
    cmd_in_force.push_back(0);
    fork
      cmd_predict();
    join_none

    // Check the graph with the port free
    $display("cmd_stall [cycle %0d] 30 frames with the PHV port free", now_cycle);
    for (int i = 0; i < 30; i++) begin
      cmd_send("free");
      while (bench.source.queue.size() > 4) bench.step(1);
    end
    bench.drain();

    foreach (CMD_PAIRS[number]) cmd_pair(number);
    tally(cmd_held_new > 0,
          "cmd_stall: no packet held in the stages showed a changed entry after the stall");
    tally(cmd_tears[0] > 0 && cmd_tears[1] > 0, $sformatf(
          "cmd_stall: a torn entry would show in %0d PHVs with the old key, %0d with the new key",
          cmd_tears[0],
          cmd_tears[1]
          ));
    bench.check_idle();
    bench.check_counters();
  endtask

  initial begin
    string       name;
    int unsigned seed;
    name = "smoke";
    seed = 1;
    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    bench = new(bus, seed);
    bench.test_name = name;
    void'($value$plusargs("MAX_CYCLES=%d", bench.max_cycles));
    $display("test %s, seed %0d", name, seed);
    bench.start();
    case (name)
      "smoke": test_smoke();
      "random": test_random();
      "kat": test_kat();
      "errors": test_errors();
      "lookahead": test_lookahead();
      "overlap": test_overlap();
      "phv223": test_phv223();
      "ext_bound": test_ext_bound();
      "upstream": test_upstream();
      "burst": test_burst();
      "wire_pace": test_wire_pace();
      "stalls": test_stalls();
      "commit_live": test_commit_live();
      "gen_change": test_gen_change();
      "enable": test_enable();
      "reset_mid": test_reset_mid();
      "latency": test_latency();
      "regs": test_regs();
      "readback_wait": test_readback_wait();
      "cmd_stall": test_cmd_stall();
      default: tally(1'b0, $sformatf("unknown test %s", name));
    endcase
    bench.finish();
  end
endmodule
