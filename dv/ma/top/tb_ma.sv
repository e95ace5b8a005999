// Match-action stage top-level testbench

module tb_ma;
  import gdp_ma_pkg::*;
  import ma_model_pkg::*;
  import ma_tb_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  ma_if bus (.clk(clk));

  `include "ma_dut.svh"

  // Handshake rules
  input_held :
  assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1)
      bus.in_valid && bus.in_ready !== 1'b1 |=> bus.in_valid && $stable(
      {bus.in_data, bus.in_bitmap, bus.in_prog, bus.in_offset, bus.in_l4_csum, bus.in_l4_sum,
      bus.in_error}
  ))
  else tally(1'b0, "bench withdrew or changed an input PHV before it was taken");

  output_held :
  assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1)
      bus.out_valid && !bus.out_ready |=> bus.out_valid && $stable(
      {bus.out_data, bus.out_bitmap, bus.out_prog, bus.out_offset, bus.out_l4_csum,
      bus.out_l4_sum, bus.out_error}
  ))
  else tally(1'b0, "o_phv_valid dropped or output PHV changed before it was taken");

  apb_held :
  assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1)
      bus.psel && bus.penable && !bus.pready |=> bus.psel && bus.penable && $stable(
      {bus.pwrite, bus.paddr, bus.pwdata, bus.pstrb}
  ))
  else tally(1'b0, "bench changed an APB access before o_pready");

  outputs_known :
  assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1) !$isunknown(
      {bus.in_ready, bus.out_valid, bus.pready}
  ))
  else tally(1'b0, "handshake output unknown");

  output_known :
  assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1) bus.out_valid |-> !$isunknown(
      {bus.out_data, bus.out_bitmap, bus.out_prog, bus.out_offset, bus.out_l4_csum,
      bus.out_l4_sum, bus.out_error}
  ))
  else tally(1'b0, "output PHV unknown while o_phv_valid is high");

  apb_known :
  assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1)
      bus.pready |-> !$isunknown({bus.prdata, bus.pslverr}))
  else tally(1'b0, "o_prdata or o_pslverr unknown with o_pready");

  ma_bench bench;

  // Containers the tests use for keys and results
  localparam bit [6:0] KEY0 = 7'd64;
  localparam bit [6:0] OUT0 = 7'd68;
  localparam bit [6:0] OUT1 = 7'd69;
  localparam bit [6:0] NONE = 7'd127;

  // Key and PHV arithmetic of the tests
  function automatic bit [127:0] key_of(ma_phv_t phv, bit [31:0] key_sel);
    bit [127:0] key;
    for (int w = 0; w < 4; w++) key[127-32*w-:32] = cont_get(phv.data, key_sel[8*w+:7]);
    return key;
  endfunction

  function automatic bit [127:0] mask_of(bit [31:0] mask[4]);
    return {mask[0], mask[1], mask[2], mask[3]};
  endfunction

  function automatic ma_phv_t with_key(ma_phv_t phv, bit [127:0] key);
    for (int w = 0; w < 4; w++) cont_put(phv.data, KEY0 + w, key[127-32*w-:32]);
    return phv;
  endfunction

  function automatic ma_phv_t with_cont(ma_phv_t phv, int number, bit [31:0] value);
    cont_put(phv.data, number, value);
    return phv;
  endfunction

  function automatic bit [127:0] random_key();
    return {rand32(), rand32(), rand32(), rand32()};
  endfunction

  function automatic ma_phv_t plain_phv();
    ma_phv_t phv = random_phv();
    phv.error = 1'b0;
    return phv;
  endfunction

  // Write the shadow bank and its actions, then make it active
  task automatic load_bank(bank_regs_t b, act_regs_t acts[16], bit valid[16]);
    bench.write_bank(b);
    for (int a = 0; a < 16; a++) if (valid[a]) bench.write_action(a, acts[a]);
  endtask

  task automatic bring_up(bank_regs_t b, act_regs_t acts[16], bit valid[16], bit both = 1);
    bench.wait_sweep();
    load_bank(b, acts, valid);
    bench.swap();
    if (both) load_bank(b, acts, valid);
    bench.set_enable(1'b1);
  endtask

  // One action in a table of its own
  task automatic bring_up_one(bank_regs_t b, act_regs_t act, int number = 1);
    act_regs_t acts[16];
    bit valid[16];
    foreach (valid[a]) valid[a] = 1'b0;
    acts[number] = act;
    valid[number] = 1'b1;
    bring_up(b, acts, valid, 0);
  endtask

  task automatic send_want(ma_phv_t phv, ma_phv_t want, string name = "");
    ma_item item = bench.source.send(phv, name);
    item.expect_phv(want);
    while (bench.source.queue.size() > 4) bench.step(1);
  endtask

  task automatic wait_idle();
    bench.drain();
    bench.wait_status_idle();
  endtask

  // Check one array word against the test's value
  task automatic expect_word(bit array, bit [8:0] index, bit [63:0] want, string what);
    bit [63:0] word;
    bench.ra_read(array, index, word);
    tally(word == want, $sformatf("%s: array %0d word %03x is %016x, expected %016x", what, array,
                                  index, word, want));
  endtask

  // Hash vectors of the spec and of ma_hash_vectors.txt
  task automatic check_vectors();
    int fd;
    string line;
    int count = 0;
    int bad = 0;
    bit [127:0] spec_keys[6] = '{128'h0, 128'h1, 128'h000102030405060708090a0b0c0d0e0f, '1,
        128'h0a0000010a00000204d2162e11000000, 128'hc0a80a2a000000000000000000000000};
    bit [34:0] spec_values[6] = '{
        {8'h00, 8'h00, 9'h000, 9'h000}, {8'h07, 8'h1D, 9'h011, 9'h111},
        {8'h41, 8'h42, 9'h00D, 9'h022}, {8'hFA, 8'hC5, 9'h08F, 9'h1D3},
        {8'hE8, 8'h4A, 9'h1C0, 9'h09C}, {8'h6A, 8'hE5, 9'h003, 9'h081}};
    foreach (spec_keys[i]) begin
      bit [127:0] key = spec_keys[i];
      tally({row_a_of(key), row_b_of(key), index_of(0, key), index_of(1, key)} == spec_values[i],
            $sformatf("bench CRC of %032h differs from the spec table", key));
    end
    fd = $fopen("dv/tests/cases/ma_hash_vectors.txt", "r");
    if (fd == 0) begin
      $display("note  dv/tests/cases/ma_hash_vectors.txt not found, spec vectors only");
      return;
    end
    while ($fgets(line, fd)) begin
      bit [127:0] key;
      bit [31:0] a, b, i0, i1;
      if (line.len() < 32 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h %h %h %h", key, a, b, i0, i1) != 5) continue;
      count++;
      if ({row_a_of(key), row_b_of(key), index_of(0, key), index_of(1, key)} !=
          {a[7:0], b[7:0], i0[8:0], i1[8:0]}) begin
        bad++;
        if (bad < 5) $display("FAIL  bench CRC of %032h differs from ma_hash_vectors.txt", key);
      end
    end
    $fclose(fd);
    tally(count > 100 && bad == 0, $sformatf("%0d of %0d hash vectors differ", bad, count));
    $display("hash  %0d vectors of ma_hash_vectors.txt agree with the bench CRC", count - bad);
  endtask

  // Pin the package's codes and offsets to the values of the spec, so that a fault in the
  // package cannot pass by feeding the model and the design alike
  function automatic int unsigned pin(string name, int unsigned seen, int unsigned want);
    if (seen == want) return 0;
    tally(1'b0, $sformatf("gdp_ma_pkg::%s is %0h, the spec gives %0h", name, seen, want));
    return 1;
  endfunction

  function automatic void check_codes();
    int unsigned bad = 0;

    // Register offsets
    bad += pin("MA_ID", MA_ID, 'h000);
    bad += pin("MA_CTRL", MA_CTRL, 'h004);
    bad += pin("MA_STATUS", MA_STATUS, 'h008);
    bad += pin("MA_ERR_STATUS", MA_ERR_STATUS, 'h00C);
    bad += pin("MA_CNT_IN", MA_CNT_IN, 'h010);
    bad += pin("MA_CNT_HIT", MA_CNT_HIT, 'h014);
    bad += pin("MA_CNT_MISS", MA_CNT_MISS, 'h018);
    bad += pin("MA_CNT_BYPASS", MA_CNT_BYPASS, 'h01C);
    bad += pin("MA_KEY_SEL", MA_KEY_SEL, 'h040);
    bad += pin("MA_GW_MASK", MA_GW_MASK, 'h044);
    bad += pin("MA_GW_VALUE", MA_GW_VALUE, 'h048);
    bad += pin("MA_DEFAULT_ACTION", MA_DEFAULT_ACTION, 'h04C);
    bad += pin("MA_DEFAULT_DATA", MA_DEFAULT_DATA, 'h050);
    bad += pin("MA_MATCH_MASK0", MA_MATCH_MASK0, 'h060);
    bad += pin("MA_REG_MASK0", MA_REG_MASK0, 'h070);
    bad += pin("MA_ACT_OP0", MA_ACT_OP0, 'h100);
    bad += pin("MA_ACT_CONST0", MA_ACT_CONST0, 'h104);
    bad += pin("ACT_OP_STRIDE", ACT_OP_STRIDE, 8);
    bad += pin("MA_ACT_META", MA_ACT_META, 'h120);
    bad += pin("MA_ACT_SET", MA_ACT_SET, 'h124);
    bad += pin("MA_ACT_CLEAR", MA_ACT_CLEAR, 'h128);
    bad += pin("MA_ACT_SALU0_CTRL", MA_ACT_SALU0_CTRL, 'h140);
    bad += pin("MA_ACT_SALU0_UPDATE", MA_ACT_SALU0_UPDATE, 'h144);
    bad += pin("MA_ACT_SALU0_CONST", MA_ACT_SALU0_CONST, 'h148);
    bad += pin("ACT_SALU_STRIDE", ACT_SALU_STRIDE, 16);
    bad += pin("MA_ACT_CMD", MA_ACT_CMD, 'h160);
    bad += pin("MA_ROW_KEY0", MA_ROW_KEY0, 'h200);
    bad += pin("MA_ROW_ACTION", MA_ROW_ACTION, 'h210);
    bad += pin("MA_ROW_DATA", MA_ROW_DATA, 'h214);
    bad += pin("MA_ROW_CMD", MA_ROW_CMD, 'h218);
    bad += pin("MA_RA_ADDR", MA_RA_ADDR, 'h300);
    bad += pin("MA_RA_WDATA_LO", MA_RA_WDATA_LO, 'h304);
    bad += pin("MA_RA_WDATA_HI", MA_RA_WDATA_HI, 'h308);
    bad += pin("MA_RA_RDATA_LO", MA_RA_RDATA_LO, 'h30C);
    bad += pin("MA_RA_RDATA_HI", MA_RA_RDATA_HI, 'h310);
    bad += pin("MA_RA_CMD", MA_RA_CMD, 'h314);
    bad += pin("MA_ID_VALUE", MA_ID_VALUE, 'h474D_0001);

    // Hash generators without the top term
    bad += pin("ROW_POLY_A", ROW_POLY_A, 'h07);
    bad += pin("ROW_POLY_B", ROW_POLY_B, 'h1D);
    bad += pin("REG_POLY_0", REG_POLY_0, 'h011);
    bad += pin("REG_POLY_1", REG_POLY_1, 'h111);

    // Stateful instruction fields
    bad += pin("INDEX_HASH", INDEX_HASH, 0);
    bad += pin("INDEX_DATA", INDEX_DATA, 1);
    bad += pin("OPND_CONT", OPND_CONT, 0);
    bad += pin("OPND_DATA", OPND_DATA, 1);
    bad += pin("OPND_CONST", OPND_CONST, 2);
    bad += pin("COND_ALWAYS", COND_ALWAYS, 0);
    bad += pin("COND_EQ", COND_EQ, 1);
    bad += pin("COND_NE", COND_NE, 2);
    bad += pin("COND_LT", COND_LT, 3);
    bad += pin("COND_GE", COND_GE, 4);
    bad += pin("UPD_KEEP", UPD_KEEP, 0);
    bad += pin("UPD_SET", UPD_SET, 1);
    bad += pin("UPD_ADD", UPD_ADD, 2);
    bad += pin("UPD_SUB", UPD_SUB, 3);
    bad += pin("UPD_INC", UPD_INC, 4);
    bad += pin("UPD_MAX", UPD_MAX, 5);
    bad += pin("UPD_MIN", UPD_MIN, 6);
    bad += pin("UPD_OR", UPD_OR, 7);
    bad += pin("UPD_CLEAR", UPD_CLEAR, 8);
    bad += pin("UPD_CARRY", UPD_CARRY, 9);
    bad += pin("OUT_OLD_LO", OUT_OLD_LO, 0);
    bad += pin("OUT_OLD_HI", OUT_OLD_HI, 1);
    bad += pin("OUT_NEW_LO", OUT_NEW_LO, 2);
    bad += pin("OUT_NEW_HI", OUT_NEW_HI, 3);
    bad += pin("OUT_COND", OUT_COND, 4);

    // ALU operations and source B
    bad += pin("OP_SET", OP_SET, 0);
    bad += pin("OP_ADD", OP_ADD, 1);
    bad += pin("OP_SUB", OP_SUB, 2);
    bad += pin("OP_AND", OP_AND, 3);
    bad += pin("OP_OR", OP_OR, 4);
    bad += pin("OP_XOR", OP_XOR, 5);
    bad += pin("SRC_B_CONST", SRC_B_CONST, 0);
    bad += pin("SRC_B_DATA", SRC_B_DATA, 1);
    bad += pin("SRC_B_SALU0", SRC_B_SALU0, 2);
    bad += pin("SRC_B_SALU1", SRC_B_SALU1, 3);

    // Container map
    bad += pin("NUM_CONTAINERS", NUM_CONTAINERS, 96);
    bad += pin("CONT_BASE_16", CONT_BASE_16, 32);
    bad += pin("CONT_BASE_32", CONT_BASE_32, 64);
    bad += pin("BYTE_BASE_16", BYTE_BASE_16, 32);
    bad += pin("BYTE_BASE_32", BYTE_BASE_32, 96);
    tally(bad == 0, $sformatf("%0d of 81 package codes and offsets differ from the spec",
                              bad));
  endfunction

  // Known answers

  // 256 keys differing in one byte, at each of the 16 positions, half in each way (MR-1)
  task automatic test_hash();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, KEY0 + 1, KEY0 + 2, KEY0 + 3));
    act_regs_t act = act_nop();
    act_regs_t miss = act_nop();
    act_regs_t acts[16];
    bit valid[16];
    bit [127:0] base = random_key();
    check_vectors();

    // Hit writes the data, each array word takes it at its hash
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_DATA);
    for (int i = 0; i < 2; i++) begin
      act.salu_ctrl[i] = salu_ctrl_word(1, INDEX_HASH, COND_ALWAYS, OPND_DATA, 0, OUT_NEW_LO);
      act.salu_update[i] = salu_update_word(UPD_SET, UPD_SET, UPD_KEEP, UPD_KEEP);
    end
    miss.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_CONST);
    miss.op_const[0] = 32'hDEAD_BEEF;
    foreach (valid[a]) valid[a] = 1'b0;
    acts[1] = act;
    acts[2] = miss;
    valid[1] = 1'b1;
    valid[2] = 1'b1;
    b.default_action = 2;
    bring_up(b, acts, valid, 0);
    bench.set_rates(20, 80);

    for (int p = 0; p < 16; p++) begin
      int unsigned keys = 0;
      int unsigned rows_a[256];
      int unsigned rows_b[256];
      int unsigned seen_a = 0;
      int unsigned seen_b = 0;
      bit [255:0] used_a = 0;
      bit [255:0] used_b = 0;
      bit [511:0] used0 = 0;
      bit [511:0] used1 = 0;
      bit bank = model.active_bank();

      // Install: the changing key word, the data and the command per key
      for (int w = 0; w < 4; w++) bench.write(MA_ROW_KEY0 + 12'(4 * w), base[127-32*w-:32]);
      bench.write(MA_ROW_ACTION, {22'd0, bank, !bank, 8'd1});
      for (int v = 0; v < 256; v++) begin
        bit [127:0] key = base;
        bit way = v[0];
        if (p > 0 && v == base[127-8*p-:8]) continue;
        key[127-8*p-:8] = 8'(v);
        used_a[row_a_of(key)] = 1'b1;
        used_b[row_b_of(key)] = 1'b1;
        used0[index_of(0, key)] = 1'b1;
        used1[index_of(1, key)] = 1'b1;
        bench.write(MA_ROW_KEY0 + 12'(4 * (p / 4)), key[127-32*(p/4)-:32]);
        bench.write(MA_ROW_DATA, {8'h5A, 8'(p), 8'(v), 8'h00});
        bench.commit_only(way, way ? row_b_of(key) : row_a_of(key));
        keys++;
      end
      for (int r = 0; r < 256; r++) begin
        seen_a += used_a[r];
        seen_b += used_b[r];
      end
      tally(seen_a == keys && seen_b == keys && $countones(used0) == keys &&
            $countones(used1) == keys, $sformatf(
            "position %0d: %0d keys on %0d/%0d rows and %0d/%0d words", p, keys, seen_a, seen_b,
            $countones(used0), $countones(used1)));

      // Look every key up
      for (int v = 0; v < 256; v++) begin
        bit [127:0] key = base;
        ma_phv_t phv;
        if (p > 0 && v == base[127-8*p-:8]) continue;
        key[127-8*p-:8] = 8'(v);
        phv = with_key(plain_phv(), key);
        send_want(phv, with_cont(phv, OUT0, {8'h5A, 8'(p), 8'(v), 8'h00}), $sformatf(
                  "p%0d v%02x", p, v));
      end
      wait_idle();

      // Each key's data sits at its hash in both arrays
      for (int v = 0; v < 256; v++) begin
        bit [127:0] key = base;
        if (p > 0 && v == base[127-8*p-:8]) continue;
        key[127-8*p-:8] = 8'(v);
        if (p % 5 != 0 && v % 4 != 1) continue;
        for (int i = 0; i < 2; i++)
        expect_word(i[0], index_of(i, key), {32'd0, 8'h5A, 8'(p), 8'(v), 8'h00}, $sformatf(
                    "position %0d value %02x", p, v));
      end
      $display("hash  [cycle %0d] position %0d: %0d keys installed and found", now_cycle, p, keys);
    end
    bench.check_counters();
  endtask

  // Packet and byte counter per flow: lo counts packets, hi adds the length
  task automatic test_flow_counter();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, KEY0 + 1, KEY0 + 2, KEY0 + 3));
    act_regs_t act = act_nop();
    bit [127:0] flows[8];
    bit [63:0] words[512];
    foreach (words[i]) words[i] = 0;
    act.salu_ctrl[0] = salu_ctrl_word(1, INDEX_HASH, COND_ALWAYS, OPND_CONT, 7'd33, OUT_NEW_LO);
    act.salu_update[0] = salu_update_word(UPD_INC, UPD_KEEP, UPD_ADD, UPD_KEEP);
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_SALU0);
    act.op[1] = op_word(OP_SET, 4'hF, OUT1, NONE, SRC_B_DATA);
    b.default_action = 1;
    b.default_data = 32'h0000_0BAD;
    bring_up_one(b, act);
    foreach (flows[f]) begin
      flows[f] = random_key();
      if (f < 4) bench.install(flows[f], 1, 32'h100 + f, f % 2);
    end
    bench.set_rates(30, 70);
    for (int n = 0; n < 300; n++) begin
      int f = urange(0, 7);
      bit [15:0] length = 16'(urange(60, 9216));
      bit [8:0] index = index_of(0, flows[f]);
      ma_phv_t phv = with_cont(with_key(plain_phv(), flows[f]), 33, {16'd0, length});
      words[index] = {words[index][63:32] + 32'(length), words[index][31:0] + 1};
      send_want(phv, with_cont(with_cont(phv, OUT0, words[index][31:0]), OUT1,
                               f < 4 ? 32'h100 + f : 32'h0000_0BAD), $sformatf("flow %0d", f));
    end
    wait_idle();
    foreach (flows[f])
    expect_word(0, index_of(0, flows[f]), words[index_of(0, flows[f])], $sformatf("flow %0d", f));
    bench.check_counters();
  endtask

  // 64-bit byte counter from action data, crossing 2^32
  task automatic test_counter64();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, NONE, NONE, NONE));
    act_regs_t act = act_nop();
    bit [63:0] total = {32'd7, 32'hFFFF_F000};
    act.salu_ctrl[1] = salu_ctrl_word(1, INDEX_DATA, COND_ALWAYS, OPND_CONT, 7'd80, OUT_NEW_HI);
    act.salu_update[1] = salu_update_word(UPD_ADD, UPD_KEEP, UPD_CARRY, UPD_KEEP);
    act.op[0] = op_word(OP_SET, 4'hF, 7'd81, NONE, SRC_B_SALU1);
    act.salu_ctrl[0] = salu_ctrl_word(1, INDEX_DATA, COND_ALWAYS, OPND_CONST, 0, OUT_NEW_HI);
    act.salu_update[0] = salu_update_word(UPD_INC, UPD_KEEP, UPD_CARRY, UPD_KEEP);
    act.op[1] = op_word(OP_SET, 4'hF, 7'd82, NONE, SRC_B_SALU0);
    b.default_action = 1;
    b.default_data = 32'hFFFF_FFA5;
    bring_up_one(b, act);
    bench.ra_write(1, 9'h1A5, total);
    bench.ra_write(0, 9'h1A5, {32'd2, 32'hFFFF_FFF0});
    bench.set_rates(40, 60);
    for (int n = 0; n < 60; n++) begin
      bit [31:0] length = (n == 30) ? 32'hFFFF_FFFF : 32'(urange(64, 9216)) * 32'(urange(1, 3));
      ma_phv_t phv = with_cont(plain_phv(), 80, length);
      bit [63:0] packets = {32'd2, 32'hFFFF_FFF0} + 64'(n + 1);
      total += 64'(length);
      send_want(phv, with_cont(with_cont(phv, 81, total[63:32]), 82, packets[63:32]), $sformatf(
                "add %08x", length));
    end
    wait_idle();
    expect_word(1, 9'h1A5, total, "byte counter");
    expect_word(0, 9'h1A5, {32'd2, 32'hFFFF_FFF0} + 64'd60, "packet counter");
    $display("count [cycle %0d] 64-bit total %016x", now_cycle, total);
    bench.check_counters();
  endtask

  // Count-min sketch of two rows with a threshold flag, word 3 of the key masked off
  task automatic test_count_min();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, KEY0 + 1, KEY0 + 2, KEY0 + 3));
    act_regs_t act = act_nop();
    bit [127:0] flows[6];
    int unsigned counts[2][512];
    bit [31:0] threshold = 5;
    foreach (counts[i, w]) counts[i][w] = 0;
    b.reg_mask[3] = 0;
    for (int i = 0; i < 2; i++) begin
      act.salu_ctrl[i] = salu_ctrl_word(1, INDEX_HASH, COND_GE, OPND_CONST, 0, OUT_COND);
      act.salu_update[i] = salu_update_word(UPD_INC, UPD_INC, UPD_KEEP, UPD_KEEP);
      act.salu_const[i] = threshold;
    end
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_SALU0);
    act.op[1] = op_word(OP_SET, 4'hF, OUT1, NONE, SRC_B_SALU1);
    act.op[2] = op_word(OP_OR, 4'hF, 7'd70, 7'd70, SRC_B_SALU1);
    b.default_action = 1;
    bring_up_one(b, act);
    foreach (flows[f]) flows[f] = random_key();
    bench.set_rates(10, 90);
    for (int n = 0; n < 80; n++) begin
      int f = urange(0, 5);
      bit [127:0] key = flows[f];
      bit [127:0] reg_key = {key[127:32], 32'd0};
      ma_phv_t phv, want;
      bit [1:0] flag;
      key[31:0] = rand32();
      phv = with_key(plain_phv(), key);
      want = phv;
      for (int i = 0; i < 2; i++) begin
        int index = index_of(i, reg_key);
        flag[i] = counts[i][index] >= threshold;
        counts[i][index]++;
      end
      want = with_cont(want, OUT0, {31'd0, flag[0]});
      want = with_cont(want, OUT1, {31'd0, flag[1]});
      want = with_cont(want, 70, cont_get(phv.data, 70) | {31'd0, flag[1]});
      send_want(phv, want, $sformatf("flow %0d", f));
    end
    wait_idle();
    foreach (flows[f]) begin
      bit [127:0] reg_key = {flows[f][127:32], 32'd0};
      for (int i = 0; i < 2; i++)
      expect_word(i[0], index_of(i, reg_key), {32'd0, counts[i][index_of(i, reg_key)]}, $sformatf(
                  "sketch row %0d flow %0d", i, f));
    end
    bench.check_counters();
  endtask

  // Bloom filter of two hashes: OR in 1, report the old bit
  task automatic test_bloom();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, KEY0 + 1, KEY0 + 2, KEY0 + 3));
    act_regs_t act = act_nop();
    bit [127:0] keys[40];
    bit [511:0] member[2];
    member[0] = 0;
    member[1] = 0;
    for (int i = 0; i < 2; i++) begin
      act.salu_ctrl[i] = salu_ctrl_word(1, INDEX_HASH, COND_ALWAYS, OPND_CONST, 0, OUT_OLD_LO);
      act.salu_update[i] = salu_update_word(UPD_OR, UPD_KEEP, UPD_KEEP, UPD_KEEP);
      act.salu_const[i] = 1;
    end
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_SALU0);
    act.op[1] = op_word(OP_SET, 4'hF, OUT1, NONE, SRC_B_SALU1);
    b.default_action = 1;
    bring_up_one(b, act);
    foreach (keys[k]) keys[k] = random_key();
    bench.set_rates(25, 75);
    for (int n = 0; n < 120; n++) begin
      bit [127:0] key = keys[(n < 8) ? n : urange(0, 39)];
      ma_phv_t phv = with_key(plain_phv(), key);
      ma_phv_t want = phv;
      for (int i = 0; i < 2; i++) begin
        want = with_cont(want, OUT0 + i, {31'd0, member[i][index_of(i, key)]});
        member[i][index_of(i, key)] = 1'b1;
      end
      send_want(phv, want);
    end
    wait_idle();
    for (int n = 0; n < 8; n++) begin
      bit [127:0] key = keys[n];
      expect_word(0, index_of(0, key), 64'd1, "bloom bit");
    end
    bench.check_counters();
  endtask

  // Maximum and minimum trackers at one word each
  task automatic test_max();
    bank_regs_t b = bank_plain(key_sel_word(NONE, NONE, NONE, NONE));
    act_regs_t act = act_nop();
    bit [31:0] high = 0;
    bit [31:0] low = '1;
    act.salu_ctrl[0] = salu_ctrl_word(1, INDEX_DATA, COND_ALWAYS, OPND_CONT, 7'd40, OUT_NEW_LO);
    act.salu_update[0] = salu_update_word(UPD_MAX, UPD_KEEP, UPD_KEEP, UPD_KEEP);
    act.salu_ctrl[1] = salu_ctrl_word(1, INDEX_DATA, COND_ALWAYS, OPND_CONT, 7'd40, OUT_NEW_LO);
    act.salu_update[1] = salu_update_word(UPD_MIN, UPD_KEEP, UPD_KEEP, UPD_KEEP);
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_SALU0);
    act.op[1] = op_word(OP_SET, 4'hF, OUT1, NONE, SRC_B_SALU1);
    b.default_action = 1;
    b.default_data = 3;
    bring_up_one(b, act);
    bench.ra_write(1, 3, {32'd0, 32'hFFFF_FFFF});
    bench.set_rates(30, 60);
    for (int n = 0; n < 80; n++) begin
      bit [15:0] value = 16'($urandom);
      ma_phv_t phv = with_cont(plain_phv(), 40, {16'd0, value});
      if (value > high) high = value;
      if (value < low) low = value;
      send_want(phv, with_cont(with_cont(phv, OUT0, high), OUT1, low));
    end
    wait_idle();
    expect_word(0, 3, {32'd0, high}, "maximum");
    expect_word(1, 3, {32'd0, low}, "minimum");
    bench.check_counters();
  endtask

  // Routing on the IPv4 destination: TTL decrement and Ethernet address rewrite
  task automatic test_routing();
    bank_regs_t b = bank_plain(key_sel_word(7'd35, 7'd36, NONE, NONE));
    act_regs_t acts[16];
    bit valid[16];
    bit [31:0] routes[4] = '{32'h0A00_0001, 32'h0A00_0002, 32'hC0A8_0A2A, 32'hAC10_FFFE};
    foreach (valid[a]) valid[a] = 1'b0;
    acts[1] = act_nop();
    acts[1].op[0] = op_word(OP_SUB, 4'b0001, 7'd30, 7'd30, SRC_B_CONST);
    acts[1].op_const[0] = 1;
    acts[1].op[1] = op_word(OP_SET, 4'b0001, 7'd5, NONE, SRC_B_DATA);
    acts[1].op[2] = op_word(OP_SET, 4'b0001, 7'd4, NONE, SRC_B_CONST);
    acts[1].op_const[2] = 32'h0000_0022;
    acts[1].op[3] = op_word(OP_SET, 4'b0001, 7'd3, NONE, SRC_B_CONST);
    acts[1].op_const[3] = 32'hFFFF_FF11;
    acts[1].meta = meta_word(1, 4'd5, 1);
    acts[1].bitmap_set = 32'h0010_0000;
    acts[1].bitmap_clear = 32'h0000_0008;
    acts[2] = act_nop();
    acts[2].op[0] = op_word(OP_SUB, 4'b1000, 7'd70, 7'd70, SRC_B_CONST);
    acts[2].op_const[0] = 32'h0100_0000;
    acts[2].op[1] = op_word(OP_SET, 4'b0001, 7'd5, NONE, SRC_B_DATA);
    acts[3] = act_nop();
    acts[3].meta = meta_word(1, 4'd15, 1);
    valid[1] = 1'b1;
    valid[2] = 1'b1;
    valid[3] = 1'b1;
    b.default_action = 3;
    bring_up(b, acts, valid, 0);
    foreach (routes[r])
    bench.install({16'd0, routes[r][31:16], 16'd0, routes[r][15:0], 64'd0}, r < 2 ? 1 : 2,
                  32'h0000_0100 + r, r % 2);
    bench.set_rates(20, 80);
    for (int n = 0; n < 60; n++) begin
      int r = urange(0, 4);
      bit [31:0] dst = (r < 4) ? routes[r] : rand32();
      ma_phv_t phv = plain_phv();
      ma_phv_t want;
      phv.data[8*38+:8] = dst[31:24];
      phv.data[8*39+:8] = dst[23:16];
      phv.data[8*40+:8] = dst[15:8];
      phv.data[8*41+:8] = dst[7:0];
      if (n < 4) phv.data[8*30+:8] = 8'(n);
      if (n < 4) phv.data[8*120+:8] = 8'(n);
      want = phv;
      if (r < 2) begin
        want.data[8*30+:8] = phv.data[8*30+:8] - 8'd1;
        want.data[8*5+:8] = 8'(r);
        want.data[8*4+:8] = 8'h22;
        want.data[8*3+:8] = 8'h11;
        want.prog = 4'd5;
        want.bitmap = (phv.bitmap & ~32'h8) | 32'h0010_0000;
      end else if (r < 4) begin
        want.data[8*120+:8] = phv.data[8*120+:8] - 8'd1;
        want.data[8*5+:8] = 8'(r);
      end else begin
        want.prog = 4'd15;
      end
      send_want(phv, want, $sformatf("route %0d", r));
    end
    wait_idle();
    bench.check_counters();
  endtask

  // Random configurations and traffic against the model

  function automatic bit [6:0] random_cont();
    if (chance(8)) return 7'(urange(96, 127));
    return 7'(urange(0, 95));
  endfunction

  function automatic bit [31:0] random_mask();
    case (urange(0, 4))
      0: return rand32();
      1: return 32'hFFFF_0000;
      2: return 0;
      default: return '1;
    endcase
  endfunction

  function automatic bank_regs_t random_bank();
    bank_regs_t b = bank_plain(key_sel_word(random_cont(), random_cont(), random_cont(),
                                            random_cont()));
    for (int w = 0; w < 4; w++) begin
      b.match_mask[w] = random_mask();
      b.reg_mask[w] = random_mask();
    end
    case (urange(0, 9))
      0, 1: begin
        int k = urange(0, 31);
        b.gw_mask = 32'h1 << k;
        b.gw_value = 32'h1 << k;
      end
      2: begin
        b.gw_mask = rand32() & rand32();
        b.gw_value = rand32() & b.gw_mask;
      end
      default: ;
    endcase
    b.default_action = urange(0, 15);
    b.default_data = chance(50) ? 32'(urange(0, 1023)) : rand32();
    return b;
  endfunction

  function automatic act_regs_t random_action();
    act_regs_t a = act_nop();
    for (int j = 0; j < 4; j++) begin
      a.op[j] = op_word(3'(urange(0, 7)), 4'($urandom), random_cont(), random_cont(),
                        2'($urandom));
      a.op_const[j] = chance(50) ? 32'(urange(0, 255)) : rand32();
    end
    a.meta = meta_word(1'($urandom), 4'($urandom), !chance(10));
    a.bitmap_set = rand32() & rand32() & rand32();
    a.bitmap_clear = rand32() & rand32() & rand32();
    for (int i = 0; i < 2; i++) begin
      a.salu_ctrl[i] = salu_ctrl_word(!chance(30), 1'($urandom), 3'($urandom), 2'($urandom),
                                      random_cont(), 3'($urandom));
      a.salu_update[i] = rand32();
      a.salu_const[i] = chance(50) ? 32'(urange(0, 15)) : rand32();
    end
    return a;
  endfunction

  // Rows for the templates in the shadow bank, way A or B or both
  task automatic random_rows(ma_phv_t templates[$], bank_regs_t b, bit bank);
    foreach (templates[t]) begin
      bit [127:0] key = key_of(templates[t], b.key_sel) & mask_of(b.match_mask);
      int choice = urange(0, 9);
      if (choice < 6) begin
        bench.commit_row(choice % 2, choice % 2 ? row_b_of(key) : row_a_of(key), key,
                         4'($urandom), rand32(), !bank, bank);
      end else if (choice < 7) begin
        bench.commit_row(0, row_a_of(key), key, 4'($urandom), rand32(), !bank, bank);
        bench.commit_row(1, row_b_of(key), key, 4'($urandom), rand32(), !bank, bank);
      end
    end
  endtask

  task automatic random_config(ma_phv_t templates[$]);
    bank_regs_t b = random_bank();
    act_regs_t acts[16];
    bit valid[16];
    bit shadow = !model.active_bank();
    foreach (acts[a]) begin
      acts[a] = random_action();
      valid[a] = 1'b1;
    end
    load_bank(b, acts, valid);
    random_rows(templates, b, shadow);
  endtask

  function automatic ma_phv_t random_variant(ma_phv_t templates[$]);
    ma_phv_t phv = templates[urange(0, templates.size() - 1)];
    if (chance(20)) phv = plain_phv();
    for (int n = urange(0, 3); n > 0; n--) phv.data[8*urange(0, 223)+:8] = 8'($urandom);
    if (chance(30)) phv.bitmap = rand32();
    phv.error = chance(4);
    return phv;
  endfunction

  // READBACK of a committed row and of a loaded action word, every staging register read
  task automatic readback_committed();
    bit way = 1'($urandom);
    bit shadow = !model.active_bank();
    int row = urange(0, 255);
    int number = urange(0, 15);
    bit [31:0] value;
    addr_list_t row_regs = row_staging_regs();
    addr_list_t act_regs = act_staging_regs();
    for (int n = 0; n < 256 && !bench.row_written[way][row]; n++) row = (row + 1) % 256;
    for (int n = 0; n < 16 && !bench.act_written[shadow][number]; n++) number = (number + 1) % 16;
    if (bench.row_written[way][row]) begin
      bench.write(MA_ROW_CMD, {15'd0, 1'b1, 7'd0, way, 8'(row)});
      foreach (row_regs[r]) bench.read(row_regs[r], value);
    end
    if (bench.act_written[shadow][number] && shadow == !model.active_bank()) begin
      bench.write(MA_ACT_CMD, {15'd0, 1'b1, 12'd0, 4'(number)});
      foreach (act_regs[r]) bench.read(act_regs[r], value);
    end
  endtask

  // Register traffic alongside PHVs: array accesses, reads, staging and row work
  task automatic register_noise(ref bit stop, input ma_phv_t templates[$]);
    while (!stop) begin
      bit [63:0] word;
      bit [31:0] value;
      case (urange(0, 10))
        0, 1: bench.ra_write(1'($urandom), 9'($urandom), {rand32(), rand32()});
        2, 3: bench.ra_read(1'($urandom), 9'($urandom), word);
        4: bench.read(12'(4 * urange(0, 7)), value);
        5: bench.write(MA_ROW_DATA, rand32());
        6: begin
          bench.write(MA_ROW_CMD, {15'd0, 1'b1, 7'd0, 1'($urandom), 8'($urandom)});
          bench.read(MA_ROW_ACTION, value);
        end
        7: bench.write(MA_ACT_CMD, {15'd0, 1'b1, 12'd0, 4'($urandom)});
        8: bench.read(MA_KEY_SEL + 12'(4 * urange(0, 4)), value);
        9: readback_committed();
        default: bench.step(urange(1, 40));
      endcase
    end
  endtask

  task automatic test_random();
    ma_phv_t templates[$];
    int unsigned count = 400;
    void'($value$plusargs("PHVS=%d", count));
    for (int t = 0; t < 24; t++) templates.push_back(plain_phv());
    bench.wait_sweep();
    random_config(templates);
    bench.swap();
    random_config(templates);
    bench.set_enable(1'b1);
    for (int round = 0; round < 3; round++) begin
      bit stop = 1'b0;
      bench.set_rates(urange(0, 60), urange(30, 100));
      $display("random [cycle %0d] round %0d, bank %0d, gaps %0d%%, output ready %0d%%",
               now_cycle, round, model.active_bank(), bench.source.gap_percent,
               bench.ready.percent);
      fork
        begin
          for (int n = 0; n < int'(count); n++) begin
            void'(bench.source.send(random_variant(templates)));
            while (bench.source.queue.size() > 3) bench.step(1);
            if (n == count / 2) begin
              bench.swap();
              $display("random [cycle %0d] SWAP under traffic to bank %0d", now_cycle,
                       model.active_bank());
            end
          end
          bench.drain();
          stop = 1'b1;
        end
        register_noise(stop, templates);
      join
      bench.wait_drain();
      random_config(templates);
    end
    wait_idle();
    bench.check_counters();
    bench.check_arrays();
  endtask

  // PHVs the parser model makes from the standard graph's packets
  function automatic int read_lines(string path, ref string lines[$]);
    int fd = $fopen(path, "r");
    string line;
    if (fd == 0) return 0;
    while ($fgets(line, fd)) begin
      while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == 8'd13))
      line = line.substr(0, line.len() - 2);
      if (line.len() > 0 && line[0] != "#") lines.push_back(line);
    end
    $fclose(fd);
    return 1;
  endfunction

  function automatic bit [3:0] hex_value(byte c);
    if (c >= "0" && c <= "9") return 4'(c - "0");
    if (c >= "a" && c <= "f") return 4'(c - "a" + 10);
    if (c >= "A" && c <= "F") return 4'(c - "A" + 10);
    return 4'h0;
  endfunction

  task automatic test_parser_std();
    string dir;
    string regs[$];
    string packets[$];
    ma_phv_t phvs[$];
    prs_model_pkg::prs_model parser;
    bank_regs_t b = bank_plain(key_sel_word(7'd33, 7'd34, 7'd35, 7'd36));
    act_regs_t acts[16];
    bit valid[16];
    int installed = 0;
    if (!$value$plusargs("CASES=%s", dir)) begin
      tally(1'b0, "parser_std needs +CASES=<dir> from 'prs_scapy.py gen --suite std'");
      return;
    end
    if (!read_lines({dir, "/regs.txt"}, regs) || !read_lines({dir, "/packets.txt"}, packets)) begin
      tally(1'b0, $sformatf("parser_std: regs.txt or packets.txt missing in %s", dir));
      return;
    end

    // Run the parser model on every packet
    parser = new();
    foreach (regs[i]) begin
      string tag;
      bit [31:0] addr, data;
      if ($sscanf(regs[i], "%s %h %h", tag, addr, data) == 3 && tag == "W")
        parser.apb_write(12'(addr), data, 4'hF);
    end
    foreach (packets[i]) begin
      string tag, name, hex;
      int tuser;
      prs_model_pkg::prs_packet pkt = new();
      prs_model_pkg::prs_result_t result;
      ma_phv_t phv;
      if ($sscanf(packets[i], "%s %s %d %s", tag, name, tuser, hex) != 4) continue;
      pkt.name = name;
      pkt.tuser = 1'(tuser);
      for (int c = 0; c + 1 < hex.len(); c += 2)
      pkt.data.push_back({hex_value(hex[c]), hex_value(hex[c+1])});
      result = parser.predict(pkt);
      phv.data = result.phv;
      phv.bitmap = result.bitmap;
      phv.prog = result.prog;
      phv.offset = result.offset;
      phv.l4_csum = result.l4_csum;
      phv.l4_sum = result.l4_sum;
      phv.error = result.error;
      phvs.push_back(phv);
    end
    $display("std   %0d register writes, %0d PHVs from the parser model", regs.size(),
             phvs.size());

    // IPv4 addresses as the key, TTL decrement, flow counter and a Bloom bit on a miss
    foreach (valid[a]) valid[a] = 1'b0;
    b.gw_mask = 32'h0000_0008;
    b.gw_value = 32'h0000_0008;
    b.default_action = 2;
    acts[1] = act_nop();
    acts[1].op[0] = op_word(OP_SUB, 4'b0001, 7'd30, 7'd30, SRC_B_CONST);
    acts[1].op_const[0] = 1;
    acts[1].op[1] = op_word(OP_SET, 4'b0001, 7'd5, NONE, SRC_B_DATA);
    acts[1].salu_ctrl[0] = salu_ctrl_word(1, INDEX_HASH, COND_ALWAYS, OPND_CONT, 7'd44,
                                          OUT_NEW_LO);
    acts[1].salu_update[0] = salu_update_word(UPD_INC, UPD_KEEP, UPD_ADD, UPD_KEEP);
    acts[1].op[2] = op_word(OP_ADD, 4'b0011, 7'd45, 7'd45, SRC_B_SALU0);
    acts[1].meta = meta_word(1, 4'd3, 1);
    acts[2] = act_nop();
    acts[2].salu_ctrl[1] = salu_ctrl_word(1, INDEX_HASH, COND_ALWAYS, OPND_CONST, 0, OUT_OLD_LO);
    acts[2].salu_update[1] = salu_update_word(UPD_OR, UPD_KEEP, UPD_KEEP, UPD_KEEP);
    acts[2].salu_const[1] = 1;
    acts[2].op[0] = op_word(OP_OR, 4'b0001, 7'd31, 7'd31, SRC_B_SALU1);
    valid[1] = 1'b1;
    valid[2] = 1'b1;
    bring_up(b, acts, valid, 0);
    foreach (phvs[i]) begin
      if (phvs[i].bitmap[3] && !phvs[i].error && installed < 12 && i % 2 == 0) begin
        bench.install(key_of(phvs[i], b.key_sel), 1, 32'(i), installed % 2);
        installed++;
      end
    end
    bench.set_rates(30, 70);
    for (int pass = 0; pass < 3; pass++) begin
      foreach (phvs[i]) begin
        void'(bench.source.send(phvs[i], $sformatf("std %0d", i)));
        while (bench.source.queue.size() > 4) bench.step(1);
      end
    end
    wait_idle();
    bench.check_counters();
    bench.check_arrays(128);
  endtask

  // Directed

  // Consecutive slots on one word: full rate, output stalls, input gaps
  task automatic test_same_word();
    bank_regs_t b = bank_plain(key_sel_word(NONE, NONE, NONE, NONE));
    act_regs_t act = act_nop();
    int total = 0;
    act.salu_ctrl[0] = salu_ctrl_word(1, INDEX_DATA, COND_ALWAYS, OPND_CONT, OUT1, OUT_NEW_LO);
    act.salu_update[0] = salu_update_word(UPD_INC, UPD_KEEP, UPD_ADD, UPD_KEEP);
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_SALU0);
    b.default_action = 1;
    b.default_data = 7;
    bring_up_one(b, act);
    for (int phase = 0; phase < 3; phase++) begin
      bit [63:0] word;
      int unsigned sum = 0;
      case (phase)
        0: bench.set_rates(0, 100);
        1: bench.set_rates(0, 35);
        default: bench.set_rates(50, 60);
      endcase
      for (int n = 0; n < 40; n++) begin
        ma_phv_t phv = plain_phv();
        total++;
        send_want(phv, with_cont(phv, OUT0, total));
      end
      wait_idle();
      $display("same  [cycle %0d] phase %0d, %0d stall cycles so far", now_cycle, phase,
               bench.stall_cycles);
    end
    expect_word(0, 7, model.array_word(0, 7), "word after three phases");
    tally(model.array_word(0, 7) % 64'h1_0000_0000 == 64'(total), $sformatf(
          "model count %016x of the shared word, %0d PHVs", model.array_word(0, 7), total));
    tally(bench.stall_cycles > 20, $sformatf("only %0d stall cycles in the stalled phase",
                                             bench.stall_cycles));
    bench.check_counters();
  endtask

  // A register write and a PHV on one word in adjacent slots, in both orders
  task automatic test_ra_adjacent();
    bank_regs_t b = bank_plain(key_sel_word(NONE, NONE, NONE, NONE));
    act_regs_t act = act_nop();
    act.salu_ctrl[0] = salu_ctrl_word(1, INDEX_DATA, COND_ALWAYS, OPND_CONST, 0, OUT_NEW_LO);
    act.salu_update[0] = salu_update_word(UPD_INC, UPD_KEEP, UPD_KEEP, UPD_KEEP);
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_SALU0);
    b.default_action = 1;
    b.default_data = 9;
    bring_up_one(b, act);
    bench.set_rates(0, 100);

    // STATUS.RA_BUSY of an access in an idle stage, polled at every cycle offset
    for (int delay = 0; delay < 12; delay++) begin
      bit [31:0] value;
      bench.ra_start(0, 0, 9);
      bench.step(delay);
      bench.status(value);
      bench.ra_wait();
    end
    for (int offset = -2; offset <= 4; offset++) begin
      for (int write = 0; write < 2; write++) begin
        bit [63:0] old_word = model.array_word(0, 9);
        bit [63:0] value = {rand32(), 32'(urange(1000, 5000))};
        bit phv_first;
        ma_phv_t phv = plain_phv();
        ma_item item;
        bit [63:0] word;
        int unsigned access;
        bench.write(MA_RA_ADDR, {16'd0, 7'd0, 9'd9});
        bench.write(MA_RA_WDATA_LO, value[31:0]);
        bench.write(MA_RA_WDATA_HI, value[63:32]);

        // The RA_CMD access cycle is the one after its setup cycle
        access = now_cycle + 1;
        item = bench.source.send(phv, $sformatf("offset %0d", offset));
        item.offer_at = access + offset;
        bench.write(MA_RA_CMD, {31'd0, write[0]});
        bench.drain();
        bench.ra_wait();

        // Spec: a PHV handshaken in the cycle the pending access could take counts as waiting
        phv_first = offset <= 1;
        if (write) begin
          tally(cont_get(item.seen.data, OUT0) == (phv_first ? old_word[31:0] + 1 : value[31:0] + 1),
                $sformatf(
                "write then PHV %0d cycles after the access cycle: PHV saw %08x, expected %s",
                offset, cont_get(item.seen.data, OUT0), phv_first ? "the old word" :
                "the written word"));
          expect_word(0, 9, phv_first ? value : {value[63:32], value[31:0] + 32'd1}, $sformatf(
                      "write with a PHV at offset %0d", offset));
        end else begin
          bench.read(MA_RA_RDATA_LO, word[31:0]);
          tally(word[31:0] == (phv_first ? old_word[31:0] + 1 : old_word[31:0]), $sformatf(
                "read with a PHV %0d cycles after the access cycle returned %08x, old %08x",
                offset, word[31:0], old_word[31:0]));
        end
        $display("adj   [cycle %0d] %s, PHV offset %0d: handshake %0d admit %0d, RA admitted %0d",
                 now_cycle, write ? "write" : "read", offset, item.hs_cycle, item.admit_cycle,
                 bench.ra_admit_cycle);
      end
    end
    bench.check_counters();
  endtask

  // Both ways hit, way B alone, and DUP_HIT
  task automatic test_both_ways();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, KEY0 + 1, KEY0 + 2, KEY0 + 3));
    act_regs_t acts[16];
    bit valid[16];
    bit [127:0] both = random_key();
    bit [127:0] only_b = random_key();
    bit [31:0] value;
    ma_phv_t phv;
    foreach (valid[a]) valid[a] = 1'b0;
    for (int a = 1; a <= 3; a++) begin
      acts[a] = act_nop();
      acts[a].op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_DATA);
      acts[a].op[1] = op_word(OP_SET, 4'hF, OUT1, NONE, SRC_B_CONST);
      acts[a].op_const[1] = 32'(a);
      valid[a] = 1'b1;
    end
    b.default_action = 3;
    b.default_data = 32'hAAAA_0003;
    bring_up(b, acts, valid, 0);
    bench.install(both, 1, 32'hAAAA_0001, 0);
    bench.install(both, 2, 32'hAAAA_0002, 1);
    bench.install(only_b, 2, 32'hBBBB_0002, 1);
    bench.set_rates(0, 100);
    phv = with_key(plain_phv(), only_b);
    send_want(phv, with_cont(with_cont(phv, OUT0, 32'hBBBB_0002), OUT1, 2), "way B only");
    wait_idle();
    bench.read(MA_ERR_STATUS, value);
    tally(value == 0, $sformatf("ERR_STATUS %08x after a way B hit", value));
    phv = with_key(plain_phv(), both);
    send_want(phv, with_cont(with_cont(phv, OUT0, 32'hAAAA_0001), OUT1, 1), "both ways");
    phv = with_key(plain_phv(), random_key());
    send_want(phv, with_cont(with_cont(phv, OUT0, 32'hAAAA_0003), OUT1, 3), "miss");
    wait_idle();
    bench.read(MA_ERR_STATUS, value);
    tally(value == 1, $sformatf("ERR_STATUS %08x after both ways hit, expected DUP_HIT", value));
    bench.read(MA_CNT_HIT, value);
    tally(value == 2, $sformatf("CNT_HIT %0d, expected 2", value));
    bench.read(MA_CNT_MISS, value);
    tally(value == 1, $sformatf("CNT_MISS %0d, expected 1", value));
    bench.write(MA_ERR_STATUS, 1);
    bench.read(MA_ERR_STATUS, value);
    tally(value == 0, $sformatf("ERR_STATUS %08x after W1C", value));

    // Way A's row dropped from the active bank: way B takes over
    bench.commit_row(0, row_a_of(both), both, 1, 32'hAAAA_0001, 0, 0);
    phv = with_key(plain_phv(), both);
    send_want(phv, with_cont(with_cont(phv, OUT0, 32'hAAAA_0002), OUT1, 2), "way A dropped");
    wait_idle();
    bench.check_counters();
  endtask

  // COMMIT of the row a PHV reads: old or new by the write cycle against the lookup cycle
  task automatic test_commit_live();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, KEY0 + 1, KEY0 + 2, KEY0 + 3));
    act_regs_t act = act_nop();
    bit [127:0] key = random_key();
    int seen_old = 0;
    int seen_new = 0;
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_DATA);
    b.default_action = 1;
    b.default_data = 32'hFFFF_FFFF;
    bring_up_one(b, act);
    bench.set_rates(0, 100);
    for (int round = 0; round < 3; round++) begin
      for (int offset = -8; offset <= 2; offset++) begin
        bit [31:0] old_data = {16'h0D00, 8'(round), 8'(offset + 8)};
        bit [31:0] new_data = {16'h0E00, 8'(round), 8'(offset + 8)};
        ma_item item;
        int write_cycle;
        int lookup;
        bit want_new;
        bit stalls = round == 2;
        bench.install(key, 1, old_data);
        for (int w = 0; w < 4; w++) bench.write(MA_ROW_KEY0 + 12'(4 * w), key[127-32*w-:32]);
        bench.write(MA_ROW_ACTION, {22'd0, model.active_bank(), !model.active_bank(),
                                    8'd1});
        bench.write(MA_ROW_DATA, new_data);
        if (stalls) bench.ready.percent = 40;

        // Offer the PHV first, then start the COMMIT up to 8 cycles later
        item = bench.source.send(with_key(plain_phv(), key), $sformatf("offset %0d", offset));
        item.offer_at = now_cycle + 1;
        bench.step(offset + 8);
        bench.commit_only(0, row_a_of(key));
        write_cycle = bench.apb.last_done - 1;
        bench.drain();
        bench.ready.percent = 100;

        // Without stalls the lookup is in cycle 3 of the slot, 4 cycles after the handshake
        lookup = item.lookup_cycle;
        if (!stalls)
          tally(lookup == item.hs_cycle + 4, $sformatf(
                "bench timing put the lookup of an isolated PHV at %0d, handshake %0d", lookup,
                item.hs_cycle));
        want_new = lookup > write_cycle;
        tally(cont_get(item.seen.data, OUT0) == (want_new ? new_data : old_data), $sformatf(
              "COMMIT with write cycle %0d, lookup %0d (handshake %0d): PHV saw %08x, expected %s row %08x",
              write_cycle, lookup, item.hs_cycle, cont_get(item.seen.data, OUT0),
              want_new ? "new" : "old", want_new ? new_data : old_data));
        if (want_new) seen_new++;
        else seen_old++;
      end
    end
    tally(seen_old > 3 && seen_new > 3, $sformatf("COMMIT trials: %0d old, %0d new", seen_old,
                                                  seen_new));
    $display("commit [cycle %0d] %0d trials saw the old row, %0d the new", now_cycle, seen_old,
             seen_new);
    bench.check_counters();
  endtask

  // SWAP under traffic: actions renumbered and MATCH_MASK changed in the new bank (MR-2)
  task automatic test_swap();
    bit [127:0] keys[8];
    act_regs_t acts[16];
    bit valid[16];
    bank_regs_t banks[2];
    int swaps = 0;
    int first_swap = 0;
    foreach (keys[k]) keys[k] = random_key();
    foreach (valid[a]) valid[a] = 1'b1;
    banks[0] = bank_plain(key_sel_word(KEY0, KEY0 + 1, KEY0 + 2, KEY0 + 3));
    banks[1] = bank_plain(key_sel_word(KEY0, KEY0 + 1, KEY0 + 2, KEY0 + 3));
    banks[1].match_mask[3] = 32'hFFFF_0000;
    banks[1].default_action = 15;
    bench.wait_sweep();
    for (int round = 0; round < 6; round++) begin
      int layout = round % 2;
      bit shadow = !model.active_bank();
      bit stop = 1'b0;

      // Action a of this layout marks the PHV with the layout and its own number
      for (int a = 0; a < 16; a++) begin
        int number = layout ? 15 - a : a;
        acts[number] = act_nop();
        acts[number].op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_CONST);
        acts[number].op_const[0] = {8'hB0 + 8'(layout), 16'd0, 8'(a)};
        acts[number].op[1] = op_word(OP_SET, 4'hF, OUT1, NONE, SRC_B_DATA);
      end
      load_bank(banks[layout], acts, valid);
      foreach (keys[k]) begin
        bit [127:0] key = keys[k] & mask_of(banks[layout].match_mask);
        bit way = (k + layout) % 2;
        bench.commit_row(way, way ? row_b_of(key) : row_a_of(key), key,
                         4'(layout ? 15 - k : k), {8'hD0 + 8'(layout), 16'd0, 8'(k)}, !shadow ?
                         1'b0 : 1'b1, shadow);
      end

      // Traffic on every key, SWAP in the middle of it
      bench.set_rates(0, 100);
      if (round == 0) bench.set_enable(1'b1);
      fork
        begin
          for (int n = 0; n < 120; n++) begin
            ma_phv_t phv = with_key(plain_phv(), keys[n%8]);
            if (n % 8 == 7) phv = with_cont(phv, KEY0 + 3, rand32());
            void'(bench.source.send(phv, $sformatf("key %0d", n % 8)));
            while (bench.source.queue.size() > 2) bench.step(1);
          end
          bench.drain();
          stop = 1'b1;
        end
        begin
          bench.step(urange(20, 80));
          bench.swap();
          if (swaps == 0) first_swap = bench.apb.last_done;
          swaps++;
          bench.wait_drain();
        end
      join

      // Old rows dropped from the now-shadow bank
      foreach (keys[k]) begin
        bit [127:0] key = keys[k] & mask_of(banks[1-layout].match_mask);
        bit way = (k + 1 - layout) % 2;
        bench.commit_row(way, way ? row_b_of(key) : row_a_of(key), key, 0, 0, 0, 0);
      end
    end

    // Bank b holds layout 1 - b, and every PHV carries the mark of the bank it sampled
    foreach (bench.done[i]) begin
      ma_item item = bench.done[i];
      bit [31:0] mark = cont_get(item.seen.data, OUT0);
      if (item.hs_cycle <= first_swap) continue;
      tally(mark[31:24] == 8'hB1 - 8'(item.bank), $sformatf(
            "%s handshake %0d bank %0d left with mark %08x", item.label(), item.hs_cycle,
            item.bank, mark));
    end
    $display("swap  [cycle %0d] %0d SWAPs under traffic", now_cycle, swaps);
    bench.check_counters();
  endtask

  // SWAP during an output stall with PHVs in the skid; DRAIN refuses shadow writes (MR-5)
  task automatic test_swap_stall();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, NONE, NONE, NONE));
    act_regs_t act = act_nop();
    bit [31:0] value;
    bit error;
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_CONST);
    act.op_const[0] = 32'hC0DE_0001;
    b.default_action = 1;
    bring_up_one(b, act);
    bench.write_action(1, act);
    bench.write_bank(b);
    for (int round = 0; round < 3; round++) begin
      bench.ready.blocked = 1'b1;
      bench.set_rates(0, 100);
      for (int n = 0; n < 8; n++) void'(bench.source.send(plain_phv(), $sformatf("stalled %0d", n)));
      bench.step(40);
      bench.status(value);
      tally(value[ST_DRAIN] == 0 && value[ST_IDLE] == 0, $sformatf(
            "STATUS %08x while stalled old_word the SWAP", value));
      bench.swap();
      bench.status(value);
      tally(value[ST_DRAIN] == 1, $sformatf("STATUS %08x after a SWAP with PHVs stalled", value));

      // Bank register and action COMMIT refused, staging and READBACK taken
      bench.write_err(MA_GW_MASK, 32'h1, error);
      tally(error == 1, "GW_MASK write taken during DRAIN");
      bench.write_err(MA_ACT_CMD, 32'd1, error);
      tally(error == 1, "action COMMIT taken during DRAIN");
      bench.write_err(MA_ACT_CONST0, 32'h1234_5678, error);
      tally(error == 0, "staging write refused during DRAIN");
      bench.write(MA_ACT_CMD, 32'h0001_0001);
      bench.read(MA_ACT_CONST0, value);
      tally(value == 32'hC0DE_0001, $sformatf("action READBACK during DRAIN gave CONST0 %08x",
                                             value));
      bench.step(urange(0, 30));
      bench.ready.blocked = 1'b0;
      bench.wait_drain();
      bench.write_err(MA_GW_MASK, 32'h0, error);
      tally(error == 0, "GW_MASK write refused after DRAIN cleared");
      bench.write_err(MA_ACT_CMD, 32'd1, error);
      tally(error == 0, "action COMMIT refused after DRAIN cleared");
      wait_idle();
    end
    bench.check_counters();
  endtask

  // SWAPs taken while DRAIN is set, and RA_CMD written while an access is busy
  task automatic test_swap_drain();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, NONE, NONE, NONE));
    act_regs_t act = act_nop();
    bit [31:0] value;
    bit error;
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_CONST);
    act.op_const[0] = 32'hC0DE_0002;
    b.default_action = 1;
    bring_up_one(b, act);
    bench.write_action(1, act);
    bench.write_bank(b);
    for (int round = 0; round < 3; round++) begin
      bench.ready.blocked = 1'b1;
      bench.set_rates(0, 100);
      for (int n = 0; n < 6; n++) void'(bench.source.send(plain_phv(), $sformatf("held %0d", n)));
      bench.step(40);

      // Swap away from the held PHVs, back to them, and away again
      bench.swap();
      bench.status(value);
      tally(value[ST_DRAIN] == 1, $sformatf("STATUS %08x after the first SWAP", value));
      bench.swap();
      bench.status(value);
      tally(value[ST_DRAIN] == 0, $sformatf("STATUS %08x after swapping back", value));
      if (round != 1) begin
        bench.swap();
        bench.status(value);
        tally(value[ST_DRAIN] == 1, $sformatf("STATUS %08x after the third SWAP", value));
      end
      $display("drain [cycle %0d] round %0d, bank %0d with PHVs held", now_cycle, round,
               model.active_bank());
      bench.step(urange(0, 20));
      bench.ready.blocked = 1'b0;
      bench.wait_drain();
      wait_idle();
    end

    // RA_CMD refused while the access before it is busy
    for (int write = 0; write < 2; write++) begin
      bench.ra_start(write[0], 0, 9'(20 + write), {rand32(), rand32()});
      bench.write_err(MA_RA_CMD, {31'd0, !write[0]}, error);
      tally(error == 1, "RA_CMD taken while RA_BUSY was set");
      bench.ra_wait();
    end
    bench.check_counters();
  endtask

  // Send one PHV and wait past its handshake
  task automatic send_held(string label, output ma_item item);
    int start = now_cycle;
    item = bench.source.send(plain_phv(), label);
    while (item.hs_cycle < 0 && now_cycle - start < 20) bench.step(1);
    bench.step(2);
  endtask

  // Expect a GW_MASK write refused and the register unchanged
  task automatic gw_mask_refused(bit [31:0] want, string when);
    bit [31:0] value;
    bit error;
    bench.write_err(MA_GW_MASK, 32'h1, error);
    tally(error == 1, {"GW_MASK write taken ", when});
    bench.read(MA_GW_MASK, value);
    tally(value == want, $sformatf("GW_MASK %08x after a refused write %s", value, when));
  endtask

  // SWAP with the output buffer full, no PHV in a slot and the rest waiting in the skid
  task automatic test_swap_skid();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, NONE, NONE, NONE));
    act_regs_t act = act_nop();
    ma_item items[4];
    bit [31:0] marks[2];
    bit [31:0] value;
    bit first_bank;
    bit error;
    int start;

    // Mark each bank's default action with its own constant
    marks[0] = 32'hC0DE_5B00;
    marks[1] = 32'hC0DE_5B01;
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_CONST);
    act.op_const[0] = marks[!model.active_bank()];
    b.default_action = 1;
    bring_up_one(b, act);
    act.op_const[0] = marks[!model.active_bank()];
    bench.write_action(1, act);
    bench.write_bank(b);
    first_bank = model.active_bank();
    $display("skid  [cycle %0d] bank %0d active, marks %08x and %08x", now_cycle, first_bank,
             marks[0], marks[1]);

    // Fill the output buffer with the output blocked
    bench.ready.blocked = 1'b1;
    bench.set_rates(0, 100);
    items[0] = bench.source.send(plain_phv(), "buffered 0");
    items[1] = bench.source.send(plain_phv(), "buffered 1");
    start = now_cycle;
    while ((items[1].push_cycle < 0 || bench.obuf != 2) && now_cycle - start < 100) bench.step(1);
    bench.step(2);

    // Check the first output's latency, then confirm the bench timing reached the stall
    tally(items[0].valid_cycle == items[0].hs_cycle + int'(IDLE_LATENCY), $sformatf(
          "%s handshake %0d valid at %0d", items[0].label(), items[0].hs_cycle,
          items[0].valid_cycle));
    tally(bench.obuf == 2 && bench.slots.size() == 0 && bench.waiting.size() == 0, $sformatf(
          "bench timing has %0d in the output buffer, %0d slots, %0d waiting", bench.obuf,
          bench.slots.size(), bench.waiting.size()));
    $display("skid  [cycle %0d] output buffer full, handshakes %0d and %0d, pushed %0d and %0d",
             now_cycle, items[0].hs_cycle, items[1].hs_cycle, items[0].push_cycle,
             items[1].push_cycle);

    // Send a third PHV, which waits in the skid behind the stall
    send_held("skid 2", items[2]);
    tally(items[2].hs_cycle >= 0 && bench.waiting.size() == 1 && bench.slots.size() == 0 &&
          bench.obuf == 2, $sformatf("%s handshake %0d: %0d waiting, %0d slots, %0d buffered",
          items[2].label(), items[2].hs_cycle, bench.waiting.size(), bench.slots.size(),
          bench.obuf));
    bench.status(value);
    tally(value[ST_DRAIN] == 0 && value[ST_BANK] == first_bank, $sformatf(
          "STATUS %08x with an active-bank PHV in the skid", value));
    $display("skid  [cycle %0d] %s in the skid from handshake %0d, STATUS %08x", now_cycle,
             items[2].label(), items[2].hs_cycle, value);

    // Swap away from the skid PHV and expect bank writes refused
    bench.swap();
    bench.status(value);
    tally(value[ST_DRAIN] == 1 && value[ST_BANK] != first_bank, $sformatf(
          "STATUS %08x after a SWAP with one PHV in the skid", value));
    gw_mask_refused(b.gw_mask, "with a shadow-bank PHV in the skid");
    bench.write_err(MA_ACT_CMD, 32'd1, error);
    tally(error == 1, "action COMMIT taken with a shadow-bank PHV in the skid");
    tally(bench.waiting.size() == 1 && bench.slots.size() == 0, $sformatf(
          "bench timing has %0d waiting and %0d slots during the refused writes",
          bench.waiting.size(), bench.slots.size()));
    $display("skid  [cycle %0d] SWAP to bank %0d, STATUS %08x, bank writes refused", now_cycle,
             model.active_bank(), value);

    // Send a fourth PHV on the new bank, so the skid holds both banks
    send_held("skid 3", items[3]);
    tally(items[3].hs_cycle >= 0 && bench.waiting.size() == 2 && bench.slots.size() == 0 &&
          items[2].bank == first_bank && items[3].bank != first_bank, $sformatf(
          "%s handshake %0d bank %0d: %0d waiting, %0d slots", items[3].label(),
          items[3].hs_cycle, items[3].bank, bench.waiting.size(), bench.slots.size()));
    bench.status(value);
    tally(value[ST_DRAIN] == 1, $sformatf("STATUS %08x with both banks in the skid", value));
    $display("skid  [cycle %0d] %s in the skid from handshake %0d, STATUS %08x", now_cycle,
             items[3].label(), items[3].hs_cycle, value);

    // Swap back, so the younger skid PHV belongs to the shadow bank
    bench.swap();
    bench.status(value);
    tally(value[ST_DRAIN] == 1 && value[ST_BANK] == first_bank, $sformatf(
          "STATUS %08x after swapping back with the younger skid PHV shadow", value));
    gw_mask_refused(b.gw_mask, "with the younger skid PHV shadow");
    $display("skid  [cycle %0d] SWAP back to bank %0d, STATUS %08x, GW_MASK refused", now_cycle,
             model.active_bank(), value);

    // Swap once more, so the older skid PHV belongs to the shadow bank
    bench.swap();
    bench.status(value);
    tally(value[ST_DRAIN] == 1 && value[ST_BANK] != first_bank, $sformatf(
          "STATUS %08x after the third SWAP with the older skid PHV shadow", value));
    bench.write_err(MA_ACT_CMD, 32'd1, error);
    tally(error == 1, "action COMMIT taken with the older skid PHV shadow");
    $display("skid  [cycle %0d] SWAP to bank %0d, STATUS %08x, COMMIT refused", now_cycle,
             model.active_bank(), value);

    // Release the output and expect bank writes taken once DRAIN clears
    bench.ready.blocked = 1'b0;
    bench.wait_drain();
    $display("skid  [cycle %0d] DRAIN clear", now_cycle);
    bench.write_err(MA_GW_MASK, 32'h0, error);
    tally(error == 0, "GW_MASK write refused after DRAIN cleared");
    bench.write_err(MA_ACT_CMD, 32'd1, error);
    tally(error == 0, "action COMMIT refused after DRAIN cleared");
    wait_idle();

    // Check each PHV carries the mark of its handshake bank
    foreach (items[n]) begin
      bit [31:0] mark = cont_get(items[n].seen.data, OUT0);
      tally(items[n].out_cycle >= 0 && mark == marks[items[n].bank], $sformatf(
            "%s handshake %0d bank %0d left at %0d with mark %08x", items[n].label(),
            items[n].hs_cycle, items[n].bank, items[n].out_cycle, mark));
      $display("skid  [cycle %0d] %s bank %0d left at %0d with mark %08x", now_cycle,
               items[n].label(), items[n].bank, items[n].out_cycle, mark);
    end
    bench.check_counters();
  endtask

  // Latency of isolated PHVs and of PHVs one and two cycles behind another (MR-5)
  task automatic test_latency();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, NONE, NONE, NONE));
    act_regs_t act = act_nop();
    int figures[3][$];
    string names[3] = '{"isolated", "one cycle behind", "two cycles behind"};
    int want[3] = '{IDLE_LATENCY, IDLE_LATENCY + 1, IDLE_LATENCY};
    act.op[0] = op_word(OP_ADD, 4'hF, OUT0, OUT0, SRC_B_CONST);
    act.op_const[0] = 1;
    b.default_action = 1;
    bring_up_one(b, act);
    bench.set_rates(0, 100);
    for (int trial = 0; trial < 30; trial++) begin
      int gap = trial % 3;
      ma_item first, second;
      bench.step(20);
      first = bench.source.send(plain_phv());
      first.offer_at = now_cycle + 2;
      if (gap > 0) begin
        second = bench.source.send(plain_phv());
        second.offer_at = now_cycle + 2 + gap;
      end
      bench.drain();
      figures[0].push_back(first.valid_cycle - first.hs_cycle);
      if (gap > 0) begin
        tally(second.hs_cycle == first.hs_cycle + gap, $sformatf(
              "second PHV taken %0d cycles after the first, offered %0d after",
              second.hs_cycle - first.hs_cycle, gap));
        figures[gap].push_back(second.valid_cycle - second.hs_cycle);
      end
    end
    for (int k = 0; k < 3; k++) begin
      int low = 1000;
      int high = 0;
      foreach (figures[k][i]) begin
        if (figures[k][i] < low) low = figures[k][i];
        if (figures[k][i] > high) high = figures[k][i];
      end
      $display("measure latency %s: %0d to %0d cycles over %0d PHVs (spec %0d, target at most %0d)",
               names[k], low, high, figures[k].size(), want[k], LATENCY_TARGET);
      tally(low == want[k] && high == want[k], $sformatf(
            "latency %s %0d to %0d cycles, spec %0d", names[k], low, high, want[k]));
      if (k == 0) tally(high <= LATENCY_TARGET, "latency target of 12 cycles missed");
    end
    bench.check_counters();
  endtask

  // One PHV every two cycles with the output always ready
  task automatic test_throughput();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, KEY0 + 1, NONE, NONE));
    act_regs_t act = act_nop();
    int first_hs = -1;
    int last_hs = 0;
    int first_out = -1;
    int last_out = 0;
    int count = 400;
    real rate_in, rate_out;
    act.salu_ctrl[0] = salu_ctrl_word(1, INDEX_HASH, COND_ALWAYS, OPND_CONT, 7'd33, OUT_NEW_LO);
    act.salu_update[0] = salu_update_word(UPD_INC, UPD_KEEP, UPD_ADD, UPD_KEEP);
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_SALU0);
    b.default_action = 1;
    bring_up_one(b, act);
    bench.set_rates(0, 100);
    bench.source.stall_cycles = 0;
    for (int n = 0; n < count; n++) begin
      ma_phv_t phv = plain_phv();
      phv.data[8*96+:8] = 8'(urange(0, 3));
      void'(bench.source.send(phv));
    end
    bench.drain();
    foreach (bench.done[i]) begin
      if (first_hs < 0) first_hs = bench.done[i].hs_cycle;
      if (first_out < 0) first_out = bench.done[i].out_cycle;
      last_hs = bench.done[i].hs_cycle;
      last_out = bench.done[i].out_cycle;
    end
    rate_in = real'(last_hs - first_hs) / real'(count - 1);
    rate_out = real'(last_out - first_out) / real'(count - 1);
    $display("measure throughput: %0d PHVs, %.3f cycles a PHV in, %.3f out (target 2.000)",
             count, rate_in, rate_out);
    tally(rate_in <= 2.0 && rate_out <= 2.0, $sformatf(
          "throughput %.3f/%.3f cycles a PHV, target 2", rate_in, rate_out));
    wait_idle();
    bench.check_counters();
  endtask

  // 100GbE wire pacing, 64 to 9,216 byte frames, register accesses running
  task automatic test_wire_pace();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, KEY0 + 1, KEY0 + 2, NONE));
    act_regs_t act = act_nop();
    ma_phv_t templates[$];
    int phases[3] = '{64, 0, 9216};
    act.salu_ctrl[0] = salu_ctrl_word(1, INDEX_HASH, COND_ALWAYS, OPND_CONT, 7'd33, OUT_NEW_LO);
    act.salu_update[0] = salu_update_word(UPD_INC, UPD_KEEP, UPD_ADD, UPD_KEEP);
    act.salu_ctrl[1] = salu_ctrl_word(1, INDEX_HASH, COND_GE, OPND_CONST, 0, OUT_COND);
    act.salu_update[1] = salu_update_word(UPD_INC, UPD_INC, UPD_KEEP, UPD_KEEP);
    act.salu_const[1] = 3;
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_SALU0);
    act.op[1] = op_word(OP_SET, 4'hF, OUT1, NONE, SRC_B_SALU1);
    b.default_action = 1;
    bring_up_one(b, act);
    for (int t = 0; t < 16; t++) templates.push_back(plain_phv());
    for (int phase = 0; phase < 3; phase++) begin
      bit stop = 1'b0;
      int unsigned frames = (phases[phase] == 9216) ? 60 : 600;
      int unsigned ra_before = bench.ra_completed;
      int unsigned start_cycle;
      bench.set_rates(0, 100);
      bench.source.paced_stalls = 0;
      bench.source.start_pacing();
      start_cycle = now_cycle;
      fork
        begin
          for (int n = 0; n < int'(frames); n++) begin
            int unsigned length = phases[phase] != 0 ? phases[phase] :
                (chance(50) ? urange(64, 128) : urange(64, 9216));
            void'(bench.source.send(random_variant(templates), "", length));
            while (bench.source.queue.size() > 2) bench.step(1);
          end
          bench.drain();
          stop = 1'b1;
        end
        register_noise(stop, templates);
      join
      bench.source.paced = 1'b0;
      $display("measure wire pace %s: %0d frames in %0d cycles, %0d input stall cycles, %0d array accesses",
               phases[phase] == 0 ? "64 to 9216 bytes" : $sformatf("%0d bytes", phases[phase]),
               frames, now_cycle - start_cycle, bench.source.paced_stalls,
               bench.ra_completed - ra_before);
      tally(bench.source.paced_stalls == 0, $sformatf(
            "%0d input stall cycles at wire pace", bench.source.paced_stalls));
      tally(bench.ra_completed > ra_before, "no array access completed under wire-paced traffic");
    end
    wait_idle();
    bench.check_counters();
    bench.check_arrays(64);
  endtask

  // Forwarding pairs with a register access, held by an output stall. A PHV already waits in
  // the output buffer, so the next PHV pushed starts the stall: a leading PHV four or five
  // slot positions ahead of the later slot of the pair, or the PHV of the pair itself.
  task automatic test_forward_stall();
    bank_regs_t b = bank_plain(key_sel_word(NONE, NONE, NONE, NONE));
    act_regs_t act = act_nop();
    bit [31:0] value;
    act.salu_ctrl[0] = salu_ctrl_word(1, INDEX_DATA, COND_ALWAYS, OPND_CONST, 0, OUT_NEW_LO);
    act.salu_update[0] = salu_update_word(UPD_INC, UPD_KEEP, UPD_ADD, UPD_KEEP);
    act.salu_const[0] = 3;
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_SALU0);
    b.default_action = 1;
    b.default_data = 9;
    bring_up_one(b, act);
    bench.set_rates(0, 100);
    for (int trial = 0; trial < 12; trial++) begin
      bit write = trial % 2 == 0;
      int lead = (trial / 2) % 3;
      int access;
      string order;
      ma_item filler, leader, item;

      // Park one PHV in the output buffer
      wait_idle();
      bench.ready.blocked = 1'b1;
      filler = bench.source.send(plain_phv(), "filler");
      bench.step(16);
      bench.write(MA_RA_ADDR, {16'd0, 7'd0, 9'd9});
      bench.write(MA_RA_WDATA_LO, rand32());
      bench.write(MA_RA_WDATA_HI, rand32());

      // A write goes ahead of a PHV two cycles behind its access cycle, a read behind a PHV
      // one cycle behind it
      access = now_cycle + 12;
      if (lead > 0) begin
        leader = bench.source.send(plain_phv(), $sformatf("leader %0d", lead));
        leader.offer_at = access - lead;
      end
      item = bench.source.send(plain_phv(), write ? "after write" : "before read");
      item.offer_at = access + (write ? 2 : 1);
      bench.wait_cycle(access - 1);
      bench.write(MA_RA_CMD, {31'd0, write});
      bench.step(urange(20, 40));
      bench.ready.blocked = 1'b0;
      bench.drain();
      bench.ra_wait();
      if (!write) bench.read(MA_RA_RDATA_LO, value);
      if (write) order = "write then PHV";
      else order = "PHV then read";
      $display("fwd   [cycle %0d] %s, leader %0d: PHV handshake %0d admit %0d, access admitted %0d, %0d stall cycles",
               now_cycle, order, lead, item.hs_cycle, item.admit_cycle, bench.ra_admit_cycle,
               bench.stall_cycles);
      tally(item.admit_cycle - bench.ra_admit_cycle == (write ? 2 : -2), $sformatf(
            "PHV admitted at %0d and access at %0d, not in adjacent slots", item.admit_cycle,
            bench.ra_admit_cycle));
    end
    expect_word(0, 9, model.array_word(0, 9), "forwarded word");
    bench.check_counters();
  endtask

  // Register accesses under full-rate input and during an output stall (MR-7)
  task automatic test_ra_traffic();
    bank_regs_t b = bank_plain(key_sel_word(NONE, NONE, NONE, NONE));
    act_regs_t act = act_nop();
    bit [63:0] word;
    bit [31:0] value;
    act.salu_ctrl[0] = salu_ctrl_word(1, INDEX_DATA, COND_ALWAYS, OPND_CONST, 0, OUT_NEW_LO);
    act.salu_update[0] = salu_update_word(UPD_INC, UPD_KEEP, UPD_KEEP, UPD_KEEP);
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_SALU0);
    b.default_action = 1;
    b.default_data = 5;
    bring_up_one(b, act);

    // Full rate: a pending access waits for 32 admissions, then goes first
    bench.set_rates(0, 100);
    for (int trial = 0; trial < 4; trial++) begin
      int unsigned pending;
      for (int n = 0; n < 200; n++) void'(bench.source.send(plain_phv()));
      bench.step(30);
      bench.ra_start(trial % 2, 0, 5, {32'd0, 32'(trial * 1000)});
      pending = now_cycle;
      bench.ra_wait();
      $display("ratr  [cycle %0d] access pending from %0d admitted at %0d, done at %0d",
               now_cycle, pending, bench.ra_admit_cycle, bench.ra_done_cycle);
      tally(bench.ra_done_cycle - int'(pending) < 2 * RA_SKIP_LIMIT + 20, $sformatf(
            "access under full-rate input took %0d cycles", bench.ra_done_cycle - int'(pending)));
      if (trial % 2 == 0) begin
        bench.read(MA_RA_RDATA_LO, value);
      end
      bench.drain();
    end

    // Output stall: a read waits until the stall ends
    for (int trial = 0; trial < 3; trial++) begin
      bench.ready.blocked = 1'b1;
      for (int n = 0; n < 8; n++) void'(bench.source.send(plain_phv()));
      bench.step(40);
      bench.ra_start(0, trial[0], 9'(5 + trial));
      bench.step(60);
      bench.status(value);
      tally(value[ST_RA_BUSY] == 1, $sformatf("STATUS %08x: access finished during the stall",
                                              value));
      bench.write_err(MA_RA_ADDR, 32'h1, value[0]);
      tally(value[0] == 1, "RA_ADDR write taken while RA_BUSY");
      bench.ready.blocked = 1'b0;
      bench.ra_wait();
      bench.read(MA_RA_RDATA_LO, value);
      bench.read(MA_RA_RDATA_HI, value);
      bench.drain();
    end
    wait_idle();
    bench.read(MA_RA_ADDR, value);
    bench.ra_read(0, 5, word);
    bench.check_counters();
  endtask

  // Register access in the first cycle after reset, CLEAR with an access busy (MR-6)
  task automatic test_reset_first();
    bit [31:0] value;
    bit error;
    bit [63:0] word;
    ma_item item;
    for (int round = 0; round < 3; round++) begin
      bench.reset(urange(1, 5));
      case (round)
        0: begin
          bench.read(MA_STATUS, value);
          tally(value == 32'hC, $sformatf("STATUS %08x in the first cycle after reset", value));
        end
        1: begin
          bench.write(MA_KEY_SEL, 32'h0102_0304);
          bench.read(MA_KEY_SEL, value);
        end
        default: begin
          item = bench.source.send(plain_phv(), "first cycle");
          bench.read(MA_CTRL, value);
        end
      endcase
      bench.wait_sweep();
      bench.read(MA_STATUS, value);
      tally(value == 32'h8, $sformatf("STATUS %08x after the sweep", value));
      if (round == 2) begin
        tally(item.hs_cycle < 0, "PHV taken old_word CTRL.ENABLE was set");
        bench.set_enable(1'b1);
        bench.set_rates(0, 100);
        bench.drain();
        bench.set_enable(1'b0);
      end
    end

    // CLEAR refused while an access is busy, taken once it is done
    bench.ra_write(0, 17, {32'h1234, 32'h5678});
    bench.ra_start(0, 0, 17);
    bench.write_err(MA_CTRL, 32'h4, error);
    tally(error == 1 || !bench.ra_busy, "CLEAR taken with RA_BUSY set");
    bench.ra_wait();
    bench.read(MA_RA_RDATA_LO, value);
    tally(value == 32'h5678, $sformatf("RA read %08x after the refused CLEAR", value));
    bench.write_err(MA_CTRL, 32'h4, error);
    tally(error == 0, "CLEAR refused with nothing busy");
    bench.ra_start(0, 0, 17);
    bench.ra_wait();
    bench.read(MA_RA_RDATA_LO, value);
    tally(value == 0, $sformatf("word %08x after CLEAR", value));
    bench.ra_read(1, 17, word);
  endtask

  // CLEAR and its refusals
  task automatic test_clear();
    bank_regs_t b = bank_plain(key_sel_word(NONE, NONE, NONE, NONE));
    act_regs_t act = act_nop();
    bit [31:0] value;
    bit error;
    bit [63:0] word;
    act.salu_ctrl[0] = salu_ctrl_word(1, INDEX_DATA, COND_ALWAYS, OPND_CONST, 0, OUT_NEW_LO);
    act.salu_update[0] = salu_update_word(UPD_INC, UPD_KEEP, UPD_INC, UPD_KEEP);
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_SALU0);
    b.default_action = 1;
    b.default_data = 11;
    bring_up_one(b, act);
    bench.set_rates(0, 100);
    for (int n = 0; n < 10; n++) void'(bench.source.send(plain_phv()));
    bench.drain();
    for (int n = 0; n < 20; n++) bench.ra_write(n % 2, 9'(urange(0, 511)), {rand32(), rand32()});

    // Refusals: enable set, enable in the same write, strobes, not idle, sweep running
    bench.write_err(MA_CTRL, 32'h4, error);
    tally(error == 1, "CLEAR taken with CTRL.ENABLE set");
    bench.set_enable(1'b0);
    bench.write_err(MA_CTRL, 32'h5, error);
    tally(error == 1, "CLEAR taken with ENABLE set in the same write");
    bench.write_err(MA_CTRL, 32'h4, error, 4'h1);
    tally(error == 1, "CTRL write taken with a partial strobe");
    bench.read(MA_CTRL, value);
    tally(value == 0, $sformatf("CTRL %08x after the refused writes", value));
    bench.set_enable(1'b1);
    bench.ready.blocked = 1'b1;
    for (int n = 0; n < 4; n++) void'(bench.source.send(plain_phv()));
    bench.step(30);
    bench.set_enable(1'b0);
    bench.write_err(MA_CTRL, 32'h4, error);
    tally(error == 1, "CLEAR taken with PHVs in the stage");
    bench.ready.blocked = 1'b0;
    wait_idle();
    bench.write_err(MA_CTRL, 32'h4, error);
    tally(error == 0, "CLEAR refused when idle with ENABLE clear");
    bench.status(value);
    tally(value[ST_CLEARING] == 1, $sformatf("STATUS %08x after CLEAR", value));
    bench.write_err(MA_CTRL, 32'h4, error);
    tally(error == 1, "CLEAR taken during the sweep");

    // An access written during the sweep waits for it
    bench.ra_start(0, 0, 11);
    bench.status(value);
    tally(value[ST_RA_BUSY] == 1 && value[ST_CLEARING] == 1, $sformatf(
          "STATUS %08x with an access written during the sweep", value));
    bench.ra_wait();
    bench.read(MA_RA_RDATA_LO, value);
    tally(value == 0, $sformatf("word %08x read after the sweep", value));
    bench.status(value);
    tally(value == 32'h8 | 32'(model.active_bank()), $sformatf(
          "STATUS %08x after the sweep", value));
    bench.check_arrays(1024);
    bench.set_enable(1'b1);
    for (int n = 0; n < 6; n++) void'(bench.source.send(plain_phv()));
    bench.drain();
    expect_word(0, 11, {32'd6, 32'd6}, "counter after CLEAR");
    bench.check_counters();
  endtask

  // Error flag, gateway, invalid action, containers of 96 and above, counters
  task automatic test_errors();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, 7'd100, 7'd127, KEY0 + 3));
    act_regs_t acts[16];
    bit valid[16];
    bit [127:0] key = random_key();
    bit [31:0] value;
    int hits = 0;
    int misses = 0;
    int bypasses = 0;
    int salu_hits = 0;
    ma_phv_t phv, want;
    foreach (valid[a]) valid[a] = 1'b0;
    acts[1] = act_nop();
    acts[1].op[0] = op_word(OP_SET, 4'hF, OUT0, 7'd99, SRC_B_DATA);
    acts[1].op[1] = op_word(OP_ADD, 4'hF, OUT1, 7'd99, SRC_B_CONST);
    acts[1].op_const[1] = 32'h0000_0077;
    acts[1].op[2] = op_word(OP_SET, 4'hF, 7'd110, NONE, SRC_B_CONST);
    acts[1].op_const[2] = 32'hFFFF_FFFF;
    acts[1].salu_ctrl[0] = salu_ctrl_word(1, INDEX_DATA, COND_ALWAYS, OPND_CONT, 7'd120,
                                          OUT_NEW_HI);
    acts[1].salu_update[0] = salu_update_word(UPD_INC, UPD_KEEP, UPD_SET, UPD_KEEP);
    acts[1].op[3] = op_word(OP_OR, 4'hF, 7'd70, 7'd70, SRC_B_SALU0);
    valid[1] = 1'b1;
    acts[2] = act_nop();
    acts[2].op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_CONST);
    acts[2].op_const[0] = 32'h0BAD_0BAD;
    acts[2].salu_ctrl[0] = salu_ctrl_word(1, INDEX_DATA, COND_ALWAYS, OPND_CONST, 0, OUT_NEW_LO);
    acts[2].salu_update[0] = salu_update_word(UPD_INC, UPD_KEEP, UPD_KEEP, UPD_KEEP);
    acts[2].meta = meta_word(0, 0, 0);
    acts[4] = acts[2];

    // Load the invalid words too, so that their INC is in the action RAM
    valid[2] = 1'b1;
    valid[4] = 1'b1;
    b.default_action = 4;
    b.gw_mask = 32'h0000_00F0;
    b.gw_value = 32'h0000_0050;
    bring_up(b, acts, valid, 0);

    // Key words 1 and 2 read zero
    key[95:32] = 0;
    bench.install(key, 1, 32'h0000_0021);
    bench.install(key ^ 128'h1, 2, 32'h0000_0022, 1);
    bench.set_rates(10, 80);
    for (int n = 0; n < 60; n++) begin
      int kind = urange(0, 5);
      bit [127:0] phv_key = (kind == 3) ? key ^ 128'h1 : key;
      phv = with_key(plain_phv(), {phv_key[127:96], rand32(), rand32(), phv_key[31:0]});
      phv.bitmap = {rand32()} & ~32'hF0 | 32'h50;
      want = phv;
      case (kind)
        0: begin
          phv.error = 1'b1;
          want = phv;
          bypasses++;
        end
        1: begin
          phv.bitmap ^= 32'h10 << urange(0, 3);
          want = phv;
          bypasses++;
        end
        2: begin
          want = with_cont(want, OUT0, 32'h21);
          want = with_cont(want, OUT1, 32'h77);
          hits++;
          salu_hits++;
        end
        3: begin
          hits++;
        end
        default: begin
          phv = with_cont(phv, KEY0, rand32());
          want = phv;
          misses++;
        end
      endcase
      if (kind == 2) begin
        send_want(phv, want, "hit");
      end else begin
        send_want(phv, want, kind == 3 ? "invalid action" : kind == 0 ? "error flag" :
                  kind == 1 ? "gateway" : "invalid default");
      end
    end
    wait_idle();
    bench.read(MA_CNT_HIT, value);
    tally(value == hits, $sformatf("CNT_HIT %0d, expected %0d", value, hits));
    bench.read(MA_CNT_MISS, value);
    tally(value == misses, $sformatf("CNT_MISS %0d, expected %0d", value, misses));
    bench.read(MA_CNT_BYPASS, value);
    tally(value == bypasses, $sformatf("CNT_BYPASS %0d, expected %0d", value, bypasses));
    bench.read(MA_ERR_STATUS, value);
    tally(value == 32'h6, $sformatf("ERR_STATUS %08x, expected NO_ACTION and INPUT_ERROR", value));
    bench.write(MA_ERR_STATUS, 32'h4);
    bench.read(MA_ERR_STATUS, value);
    tally(value == 32'h2, $sformatf("ERR_STATUS %08x after clearing INPUT_ERROR", value));
    expect_word(0, 9'h021, {32'd0, 32'(salu_hits)}, "word of the hits");
    expect_word(0, 9'h022, 64'd0, "word of the invalid action on a hit");
    expect_word(0, 9'h000, 64'd0, "word of the invalid default action");

    // GW_VALUE outside GW_MASK: everything bypasses
    b.gw_value = 32'h0000_0150;
    bench.write_bank(b);
    bench.swap();
    for (int n = 0; n < 10; n++) begin
      phv = with_key(plain_phv(), key);
      phv.bitmap = 32'hFFFF_FFFF;
      send_want(phv, phv, "gateway never");
    end
    wait_idle();
    bench.check_counters();
  endtask

  // ENABLE cleared, then CLEAR in the very next transfer, with one PHV offered so that its
  // handshake falls offset cycles from the CLEAR's setup cycle
  task automatic disable_then_clear(ma_phv_t phv, bit [31:0] want_out0, int offset,
                                    output ma_item item, output bit error, output int setup);
    int planned;
    bench.set_enable(1'b1);
    wait_idle();

    // Setup of the first write is this cycle, so the CLEAR's is two later
    planned = now_cycle + 2;
    item = bench.source.send(phv, $sformatf("offset %0d", offset));
    item.expect_phv(with_cont(phv, OUT0, want_out0));
    item.offer_at = planned + offset;
    bench.write(MA_CTRL, 32'h0);
    bench.write_err(MA_CTRL, 32'h4, error);
    setup = bench.apb.last_setup;
    tally(setup == planned && item.hs_cycle == setup + offset, $sformatf(
          "offset %0d: CLEAR setup cycle %0d (planned %0d), PHV handshake %0d, wanted %0d",
          offset, setup, planned, item.hs_cycle, setup + offset));
    $display("clrs  [cycle %0d] offset %0d: PHV handshake %0d, CLEAR setup %0d, pslverr %b",
             now_cycle, offset, item.hs_cycle, setup, error);
  endtask

  // A PHV taken in the setup cycle of a CLEAR, or a cycle earlier, makes the stage busy and
  // the CLEAR is refused
  task automatic test_clear_setup();
    bank_regs_t b = bank_plain(key_sel_word(NONE, NONE, NONE, NONE));
    act_regs_t act = act_nop();
    bit [31:0] count = 0;
    bit [31:0] value;
    bit [8:0] spots[6];
    int unsigned sent = 0;
    ma_item item;
    bit error;
    int setup;
    act.salu_ctrl[0] = salu_ctrl_word(1, INDEX_DATA, COND_ALWAYS, OPND_CONST, 0, OUT_NEW_LO);
    act.salu_update[0] = salu_update_word(UPD_INC, UPD_KEEP, UPD_INC, UPD_KEEP);
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_SALU0);
    b.default_action = 1;
    b.default_data = 11;
    bring_up_one(b, act);
    bench.set_rates(0, 100);

    // Count some PHVs and fill words for a sweep to clear
    for (int n = urange(2, 6); n > 0; n--) begin
      ma_phv_t phv = plain_phv();
      count++;
      sent++;
      send_want(phv, with_cont(phv, OUT0, count));
    end
    wait_idle();
    foreach (spots[i]) begin
      spots[i] = 9'(urange(12, 511));
      bench.ra_write(i % 2, spots[i], {rand32(), rand32()});
    end

    // Handshake in the access cycle of the ENABLE-clearing write: the stage is busy
    count++;
    sent++;
    disable_then_clear(plain_phv(), count, -1, item, error, setup);
    tally(error == 1, "CLEAR taken with a PHV in cycle 0 of its slot in the setup cycle");
    wait_idle();
    tally(item.valid_cycle == item.hs_cycle + int'(IDLE_LATENCY), $sformatf(
          "PHV beside a refused CLEAR: o_phv_valid %0d cycles after its handshake",
          item.valid_cycle - item.hs_cycle));
    expect_word(0, 11, {count, count}, "counter after a refused CLEAR");
    foreach (spots[i])
    expect_word(i % 2, spots[i], model.array_word(i % 2, spots[i]), "word after a refused CLEAR");

    // Handshake in the CLEAR's setup cycle: the PHV counts against IDLE, so the CLEAR is refused
    count++;
    sent++;
    disable_then_clear(plain_phv(), count, 0, item, error, setup);
    tally(error == 1, "CLEAR taken with a PHV accepted in its setup cycle");
    wait_idle();
    tally(item.valid_cycle == item.hs_cycle + int'(IDLE_LATENCY), $sformatf(
          "PHV beside a refused CLEAR: o_phv_valid %0d cycles after its handshake",
          item.valid_cycle - item.hs_cycle));
    expect_word(0, 11, {count, count}, "counter after the second refused CLEAR");

    // With the stage idle, the CLEAR is taken and zeroes the counter
    bench.write_err(MA_CTRL, 32'h4, error);
    tally(error == 0, "CLEAR refused with the stage idle and ENABLE clear");
    wait_idle();
    bench.status(value);
    tally(value == 32'h8 | 32'(model.active_bank()), $sformatf("STATUS %08x after the sweep",
                                                              value));
    bench.read(MA_CTRL, value);
    tally(value == 0, $sformatf("CTRL %08x after the CLEAR", value));
    tally(bench.phv_in == sent && bench.phv_out == sent, $sformatf(
          "%0d PHVs sent, %0d taken, %0d left", sent, bench.phv_in, bench.phv_out));
    expect_word(0, 11, 64'd0, "counter after the sweep");
    bench.check_arrays(1024);
    bench.check_counters();
  endtask

  // Writes whose setup and access cycles see different STATUS: the setup cycle decides
  task automatic test_setup_edge();
    bank_regs_t b = bank_plain(key_sel_word(NONE, NONE, NONE, NONE));
    act_regs_t act = act_nop();
    bit [11:0] ra_regs[4] = '{MA_RA_ADDR, MA_RA_WDATA_LO, MA_RA_WDATA_HI, MA_RA_CMD};
    bit [31:0] value;
    bit [63:0] word = {rand32(), rand32()};
    bit error;
    ma_item item;
    act.op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_CONST);
    act.op_const[0] = 32'hC0DE_0003;
    b.default_action = 1;
    bring_up_one(b, act);
    bench.set_rates(0, 100);
    bench.ra_write(1, 9'h0A5, word);

    // Register access registers written in the last cycle with RA_BUSY set
    foreach (ra_regs[r]) begin
      bit [31:0] earlier;
      int setup;
      bench.ra_start(1'b0, 1'b1, 9'h0A5);
      bench.read(ra_regs[r] == MA_RA_CMD ? MA_RA_ADDR : ra_regs[r], earlier);
      while (!bench.ra_in_eight) bench.step(1);
      bench.write_err(ra_regs[r], ra_regs[r] == MA_RA_CMD ? 32'h0 : 32'h0001_005A, error);
      setup = bench.apb.last_setup;
      tally(bench.ra_done_cycle == setup, $sformatf(
            "%03x write: setup cycle %0d, access done in cycle %0d", ra_regs[r], setup,
            bench.ra_done_cycle));
      tally(error == 1, $sformatf("%03x write taken with RA_BUSY set in its setup cycle",
                                  ra_regs[r]));
      bench.status(value);
      tally(value[ST_RA_BUSY] == 0, $sformatf("STATUS %08x after a refused %03x write", value,
                                              ra_regs[r]));
      bench.read(ra_regs[r] == MA_RA_CMD ? MA_RA_ADDR : ra_regs[r], value);
      tally(value == earlier, $sformatf("%03x reads %08x after a refused write, was %08x",
                                       ra_regs[r], value, earlier));
      $display("edge  [cycle %0d] %03x written in the last RA_BUSY cycle, pslverr %b", now_cycle,
               ra_regs[r], error);
    end
    bench.read(MA_RA_RDATA_LO, value);
    tally(value == word[31:0], $sformatf("RA_RDATA_LO %08x, expected %08x", value, word[31:0]));

    // CLEAR whose setup cycle sees the last PHV leave the output buffer
    bench.ready.blocked = 1'b1;
    item = bench.source.send(plain_phv(), "last out");
    while (bench.obuf == 0 || bench.accepted.size() == 0) bench.step(1);
    bench.set_enable(1'b0);
    bench.step(2);
    #1;
    bench.ready.blocked = 1'b0;
    bus.out_ready = 1'b1;
    bench.write_err(MA_CTRL, 32'h4, error);
    tally(item.out_cycle == int'(bench.apb.last_setup), $sformatf(
          "CLEAR setup cycle %0d, last PHV left in cycle %0d", bench.apb.last_setup,
          item.out_cycle));
    tally(error == 1, "CLEAR taken with a PHV in the output buffer in its setup cycle");
    bench.status(value);
    tally(value[ST_CLEARING] == 0 && value[ST_IDLE] == 1, $sformatf(
          "STATUS %08x after the refused CLEAR", value));
    expect_word(1, 9'h0A5, word, "word after a refused CLEAR");
    bench.check_counters();
  endtask

  // One PHV raising ERR_STATUS bit kind, and one access to ERR_STATUS: a read with its setup
  // cycle, or a write of one with its access cycle, offset cycles after the handshake. The
  // bit comes back as that read saw it, or as read once the stage is idle again.
  task automatic w1c_trial(int kind, bit [127:0] dup_key, bit is_write, int offset,
                           output bit seen);
    ma_phv_t phv = with_key(plain_phv(), kind == MA_ERR_DUP_HIT ? dup_key : random_key());
    bit [31:0] value;
    int access;
    int handshake = now_cycle + 3;
    ma_item item;
    phv.error = kind == MA_ERR_INPUT_ERROR;
    item = bench.source.send(phv, $sformatf("kind %0d offset %0d", kind, offset));
    item.offer_at = handshake;
    if (is_write) begin
      bench.wait_cycle(handshake + offset - 1);
      bench.write(MA_ERR_STATUS, 32'(1) << kind);
      access = bench.apb.last_done;
    end else begin
      bench.wait_cycle(handshake + offset);
      bench.read(MA_ERR_STATUS, value);
      access = bench.apb.last_setup;
      seen = value[kind];
    end
    wait_idle();
    tally(item.hs_cycle == handshake && access == handshake + offset &&
          item.valid_cycle == handshake + int'(IDLE_LATENCY), $sformatf(
          "%s offset %0d: handshake %0d (planned %0d), access %0d, o_phv_valid %0d",
          is_write ? "write" : "read", offset, item.hs_cycle, handshake,
          access - item.hs_cycle, item.valid_cycle - item.hs_cycle));

    // The model records events at its lookup, so the test judges the bit itself
    bench.stage_unknown[MA_ERR_STATUS] = 1'b1;
    bench.read(MA_ERR_STATUS, value);
    if (is_write) seen = value[kind];
    else tally(value[kind] == 1, $sformatf("bit %0d clear at the end of a read trial", kind));
    tally((value & ~(32'(1) << kind)) == 0, $sformatf(
          "ERR_STATUS %08x after a PHV raising bit %0d only", value, kind));
    bench.write(MA_ERR_STATUS, 32'h7);
  endtask

  // ERR_STATUS write of one in, before and after the cycle a new event is recorded
  task automatic test_err_w1c();
    bank_regs_t b = bank_plain(key_sel_word(KEY0, KEY0 + 1, KEY0 + 2, KEY0 + 3));
    act_regs_t acts[16];
    bit valid[16];
    bit [127:0] dup_key = random_key();
    string names[3] = '{"DUP_HIT", "NO_ACTION", "INPUT_ERROR"};
    foreach (valid[a]) valid[a] = 1'b0;
    acts[1] = act_nop();
    acts[1].op[0] = op_word(OP_SET, 4'hF, OUT0, NONE, SRC_B_DATA);
    valid[1] = 1'b1;
    b.default_action = 4;
    bring_up(b, acts, valid, 0);
    bench.install(dup_key, 1, 32'hD0D0_000A, 0);
    bench.install(dup_key, 1, 32'hD0D0_000B, 1);
    bench.set_rates(0, 100);
    bench.write(MA_ERR_STATUS, 32'h7);

    for (int kind = 0; kind < 3; kind++) begin
      // A lookup reads the rows in cycle 3 of its slot, 4 cycles after an idle handshake, and
      // a COMMIT up to the cycle before can still change them. Only the error flag is known
      // at the handshake.
      int earliest = kind == MA_ERR_INPUT_ERROR ? 0 : 4;
      int first = -1;
      int event_offset;
      string reads = "";
      string writes = "";

      // Find the first read that shows the bit
      for (int offset = 0; offset <= int'(IDLE_LATENCY); offset++) begin
        bit seen;
        w1c_trial(kind, dup_key, 1'b0, offset, seen);
        reads = {reads, seen ? "1" : "0"};
        if (seen && first < 0) first = offset;
        if (offset <= earliest)
          tally(!seen, $sformatf("%s read at offset %0d, before its event", names[kind],
                                 offset));
        if (first >= 0)
          tally(seen, $sformatf("%s read set at offset %0d, clear again at %0d", names[kind],
                                first, offset));
      end
      tally(first >= 0 && first <= int'(IDLE_LATENCY), $sformatf(
            "%s not set in the cycle o_phv_valid rises", names[kind]));

      // Events are recorded as the PHV leaves cycle 0, 4 or 6 of its slot, and an idle PHV is
      // in cycle 0 one cycle after its handshake. A read with setup cycle r shows an event
      // recorded at the end of r - 1 or earlier.
      event_offset = kind == MA_ERR_INPUT_ERROR ? 1 : kind == MA_ERR_DUP_HIT ? 5 : 7;
      tally(first == event_offset + 1, $sformatf(
            "%s first read set at offset %0d, expected %0d", names[kind], first,
            event_offset + 1));
      $display("w1c   [cycle %0d] %s: reads from offset 0 on %s, event at offset %0d", now_cycle,
               names[kind], reads, event_offset);

      // Sweep the write from the cycle before the handshake to the one after o_phv_valid rises
      for (int offset = -1; offset <= int'(IDLE_LATENCY) + 1; offset++) begin
        bit seen;
        w1c_trial(kind, dup_key, 1'b1, offset, seen);
        writes = {writes, seen ? "1" : "0"};
        if (offset <= earliest)
          tally(seen, $sformatf("%s cleared by a write at offset %0d, before its event",
                                names[kind], offset));
        else if (offset >= int'(IDLE_LATENCY))
          tally(!seen, $sformatf("%s still set after a write %0d cycles after the handshake",
                                 names[kind], offset));
        else if (first >= 0)
          tally(seen == (offset <= event_offset), $sformatf(
                "%s write at offset %0d, event at offset %0d: bit ends %0d", names[kind],
                offset, event_offset, seen));
      end
      $display("w1c   [cycle %0d] %s: bit after writes from offset -1 on %s", now_cycle,
               names[kind], writes);
    end
    dup_hit_stall(dup_key);
    bench.check_counters();
  endtask

  // Hold a PHV that hits both ways in cycle 4 behind a full output buffer, and write one to
  // DUP_HIT during the stall. The event is recorded only as the PHV leaves cycle 4, so the bit
  // and CNT_HIT rise after the release and the write clears only the earlier hits.
  task automatic dup_hit_stall(bit [127:0] dup_key);
    ma_item items[3];
    ma_slot held;
    bit [31:0] value;
    bit [31:0] hits;
    wait_idle();
    bench.read(MA_CNT_HIT, hits);
    bench.write(MA_ERR_STATUS, 32'h7);
    bench.ready.blocked = 1'b1;
    for (int n = 0; n < 2; n++)
      items[n] = bench.source.send(with_key(plain_phv(), dup_key), $sformatf("ahead %0d", n));
    while (items[1].admit_cycle < 0) bench.step(1);
    items[2] = bench.source.send(with_key(plain_phv(), dup_key), "held in cycle 4");
    items[2].offer_at = items[1].admit_cycle + 5;

    // Wait for the stall, then check where the third PHV is held
    while (bench.obuf < 2) bench.step(1);
    foreach (bench.slots[i])
      if (!bench.slots[i].is_ra && bench.slots[i].item == items[2]) held = bench.slots[i];
    tally(held != null && held.pos == 4, $sformatf("third PHV held in cycle %0d, wanted 4",
                                                   held == null ? -1 : held.pos));
    bench.read(MA_ERR_STATUS, value);
    tally(value == 32'h1, $sformatf("ERR_STATUS %08x with two double hits out of cycle 4",
                                    value));
    bench.write(MA_ERR_STATUS, 32'h1);
    bench.read(MA_ERR_STATUS, value);
    tally(value == 32'h0, $sformatf("ERR_STATUS %08x after a write of one during the stall",
                                    value));
    bench.read(MA_CNT_HIT, value);
    tally(value == hits + 2, $sformatf("CNT_HIT %0d during the stall, expected %0d", value,
                                       hits + 2));
    bench.step(8);
    tally(bench.obuf == 2 && held.pos == 4, "stall ended before the release");
    $display("w1c   [cycle %0d] double hit held in cycle 4, DUP_HIT cleared during the stall",
             now_cycle);

    // Release: the held PHV records its hit and DUP_HIT again
    bench.ready.blocked = 1'b0;
    wait_idle();
    bench.read(MA_ERR_STATUS, value);
    tally(value == 32'h1, $sformatf("ERR_STATUS %08x after the held double hit left cycle 4",
                                    value));
    bench.read(MA_CNT_HIT, value);
    tally(value == hits + 3, $sformatf("CNT_HIT %0d after the release, expected %0d", value,
                                       hits + 3));
    bench.write(MA_ERR_STATUS, 32'h7);
  endtask

  // READBACK every action word of both banks, swapping twice, and compare with the model
  task automatic check_action_words(string when);
    addr_list_t regs = act_staging_regs();
    int unsigned known = 0;
    int unsigned differ = 0;
    for (int side = 0; side < 2; side++) begin
      bit shadow = !model.active_bank();
      for (int n = 0; n < 16; n++) begin
        if (bench.act_written[shadow][n]) known++;
        bench.write(MA_ACT_CMD, {15'd0, 1'b1, 12'd0, 4'(n)});
        foreach (regs[r]) begin
          bit [31:0] value;
          bit error;
          bench.read(regs[r], value);
          if (value != model.read(regs[r], error)) differ++;
        end
      end
      bench.swap();
    end
    tally(known == 32 && differ == 0, $sformatf(
          "%s: %0d of 32 action words known, %0d staging reads differ from the model", when,
          known, differ));
    $display("act   [cycle %0d] %s: action words of both banks read back", now_cycle, when);
  endtask

  // Reset in mid-traffic, then a PHV and an APB access in the first cycle after it
  task automatic test_reset_mid();
    ma_phv_t templates[$];
    for (int t = 0; t < 12; t++) templates.push_back(plain_phv());
    for (int round = 0; round < 4; round++) begin
      ma_item item;
      bit [31:0] value;
      bench.wait_sweep();
      random_config(templates);
      bench.swap();
      random_config(templates);
      bench.set_enable(1'b1);
      bench.set_rates(urange(0, 40), urange(40, 100));
      for (int n = 0; n < 80; n++) begin
        void'(bench.source.send(random_variant(templates)));
        while (bench.source.queue.size() > 3) bench.step(1);
        if (n == 40 + round * 5) begin
          $display("reset [cycle %0d] reset with %0d PHVs in flight", now_cycle,
                   bench.accepted.size());
          bench.reset(urange(1, 6));
          item = bench.source.send(random_variant(templates), "first cycle");
          bench.read(MA_STATUS, value);
          tally(value == 32'hC, $sformatf("STATUS %08x in the first cycle after reset", value));
          check_action_words("after reset");
          bench.wait_sweep();
          random_config(templates);
          bench.swap();
          bench.set_enable(1'b1);
        end
      end
      bench.drain();
      tally(item.hs_cycle > 0, "PHV offered in the first cycle after reset never taken");
      wait_idle();
      bench.check_counters();
      bench.check_arrays(64);
      bench.reset(3);
    end
  endtask

  // Register map: reset values, refusals, strobes, commands and readbacks
  task automatic test_regs();
    bit [31:0] value;
    bit error;
    bit [11:0] rw[$] = '{MA_KEY_SEL, MA_GW_MASK, MA_GW_VALUE, MA_DEFAULT_ACTION,
        MA_DEFAULT_DATA, 12'h060, 12'h064, 12'h068, 12'h06C, 12'h070, 12'h074, 12'h078, 12'h07C,
        12'h100, 12'h104, 12'h108, 12'h10C, 12'h110, 12'h114, 12'h118, 12'h11C, MA_ACT_META,
        MA_ACT_SET, MA_ACT_CLEAR, 12'h140, 12'h144, 12'h148, 12'h150, 12'h154, 12'h158,
        12'h200, 12'h204, 12'h208, 12'h20C, MA_ROW_ACTION, MA_ROW_DATA, MA_RA_ADDR,
        MA_RA_WDATA_LO, MA_RA_WDATA_HI};
    bench.read(MA_ID, value);
    tally(value == 32'h474D_0001, $sformatf("ID %08x", value));
    bench.read(MA_STATUS, value);
    bench.wait_sweep();

    // Every readable register from reset, and a sweep of the whole map
    for (int a = 0; a < 12'h400; a += 4) bench.read(12'(a), value);
    for (int a = 0; a < 12'h400; a += 4) begin
      bench.write_err(12'(a), rand32(), error, 4'($urandom));
      bench.read(12'(a), value);
    end
    bench.wait_status_idle();

    // Partial strobes keep the other bytes
    foreach (rw[i]) begin
      bench.write(rw[i], rand32());
      bench.write(rw[i], rand32(), 4'($urandom));
      bench.read(rw[i], value);
    end

    // Read-only, write-only and strobe refusals
    bench.write_err(MA_ID, 32'h0, error);
    tally(error == 1, "write to ID taken");
    bench.write_err(MA_CNT_IN, 32'h0, error);
    tally(error == 1, "write to CNT_IN taken");
    bench.write_err(MA_RA_RDATA_LO, 32'h0, error);
    tally(error == 1, "write to RA_RDATA_LO taken");
    bench.write_err(MA_ERR_STATUS, 32'h7, error, 4'h3);
    tally(error == 1, "ERR_STATUS write with a partial strobe taken");
    bench.write_err(MA_ROW_CMD, 32'h0, error, 4'h7);
    tally(error == 1, "ROW_CMD write with a partial strobe taken");
    bench.write_err(MA_ACT_CMD, 32'h0, error, 4'hE);
    tally(error == 1, "ACT_CMD write with a partial strobe taken");
    bench.write_err(MA_RA_CMD, 32'h0, error, 4'h1);
    tally(error == 1, "RA_CMD write with a partial strobe taken");
    bench.write_err(12'h3FC, 32'h0, error);
    tally(error == 1, "write to an unmapped address taken");
    foreach (rw[i]) begin
      bench.read(MA_ACT_CMD, value);
      tally(value == 0, $sformatf("ACT_CMD reads %08x", value));
    end

    // Row and action readback
    for (int n = 0; n < 8; n++) begin
      bit [7:0] row = 8'($urandom);
      bit way = 1'($urandom);
      bench.commit_row(way, row, random_key(), 4'($urandom), rand32(), 1'($urandom),
                       1'($urandom));
      bench.write(MA_ROW_KEY0, 0);
      bench.write(MA_ROW_CMD, {15'd0, 1'b1, 7'd0, way, row});
      for (int a = 0; a < 6; a++) bench.read(MA_ROW_KEY0 + 12'(4 * a), value);
      bench.write_action(n, random_action());
      bench.write(MA_ACT_OP0, 0);
      bench.write(MA_ACT_CMD, {15'd0, 1'b1, 12'd0, 4'(n)});
      for (int a = 0; a < 4; a++) bench.read(MA_ACT_OP0 + 12'(8 * a), value);
      bench.read(MA_ACT_META, value);
      bench.read(MA_ACT_SALU0_CTRL + 12'h10, value);
    end

    // Bank registers read the shadow bank
    bench.write(MA_GW_VALUE, 32'h1111_1111);
    bench.swap();
    bench.read(MA_GW_VALUE, value);
    bench.write(MA_GW_VALUE, 32'h2222_2222);
    bench.swap();
    bench.read(MA_GW_VALUE, value);
    tally(value == 32'h1111_1111, $sformatf("GW_VALUE of the shadow bank reads %08x", value));
  endtask

  initial begin
    string       name;
    int unsigned seed;
    name = "hash";
    seed = 1;
    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    bench = new(bus, seed);
    bench.test_name = name;
    void'($value$plusargs("MAX_CYCLES=%d", bench.max_cycles));
    if ($test$plusargs("NO_TIMING")) bench.check_timing = 1'b0;
    if ($test$plusargs("VERBOSE")) verbose = 1'b1;
    if ($test$plusargs("RA_BUSY_SLACK")) bench.ra_busy_slack = 1'b1;
    $display("test %s, seed %0d", name, seed);
    check_codes();
    bench.start();
    case (name)
      "hash": test_hash();
      "flow_counter": test_flow_counter();
      "counter64": test_counter64();
      "count_min": test_count_min();
      "bloom": test_bloom();
      "max": test_max();
      "routing": test_routing();
      "random": test_random();
      "parser_std": test_parser_std();
      "same_word": test_same_word();
      "ra_adjacent": test_ra_adjacent();
      "both_ways": test_both_ways();
      "commit_live": test_commit_live();
      "swap": test_swap();
      "swap_stall": test_swap_stall();
      "swap_drain": test_swap_drain();
      "swap_skid": test_swap_skid();
      "forward_stall": test_forward_stall();
      "latency": test_latency();
      "throughput": test_throughput();
      "wire_pace": test_wire_pace();
      "ra_traffic": test_ra_traffic();
      "reset_first": test_reset_first();
      "clear": test_clear();
      "errors": test_errors();
      "clear_setup": test_clear_setup();
      "setup_edge": test_setup_edge();
      "err_w1c": test_err_w1c();
      "reset_mid": test_reset_mid();
      "regs": test_regs();
      default: tally(1'b0, $sformatf("unknown test %s", name));
    endcase
    bench.finish();
  end
endmodule
