// Match-action reference model self-test

module tb_model;

  import gdp_ma_pkg::*;
  import ma_model_pkg::*;

  int passed = 0;
  int failed = 0;

  // Flow key words, with the indices from the spec's table
  localparam bit [31:0] FLOW_SRC = 32'h0A00_0001;
  localparam bit [31:0] FLOW_DST = 32'h0A00_0002;
  localparam bit [31:0] FLOW_PORTS = 32'h04D2_162E;
  localparam bit [31:0] FLOW_PROTO = 32'h1100_0000;
  localparam bit [7:0] FLOW_ROW_A = 8'hE8;
  localparam bit [7:0] FLOW_ROW_B = 8'h4A;
  localparam bit [8:0] FLOW_INDEX0 = 9'h1C0;
  localparam bit [8:0] FLOW_INDEX1 = 9'h09C;

  // Key c0a80a2a with the other three words masked off
  localparam bit [31:0] HOST = 32'hC0A8_0A2A;
  localparam bit [7:0] HOST_ROW_A = 8'h6A;
  localparam bit [7:0] HOST_ROW_B = 8'hE5;
  localparam bit [8:0] HOST_INDEX0 = 9'h003;
  localparam bit [8:0] HOST_INDEX1 = 9'h081;

  // Containers of the test PHVs
  localparam int C_TTL = 70;
  localparam int C_LEN = 40;
  localparam int C_BYTES = 72;
  localparam int C_OUT = 73;

  task automatic check(string name, bit ok, string detail = "");
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s %s", name, detail);
    end
  endtask

  task automatic check_phv(string name, ma_phv_t expected, ma_phv_t seen);
    string diff = ma_phv_diff(expected, seen);
    check(name, diff == "", diff);
  endtask

  task automatic check_word(string name, bit [63:0] expected, bit [63:0] seen);
    check(name, expected == seen, $sformatf("expected %016h, seen %016h", expected, seen));
  endtask

  task automatic check_reg(string name, ma_model model, bit [11:0] addr, bit [31:0] expected);
    bit slverr;
    bit [31:0] seen = model.read(addr, slverr);
    check(name, seen == expected && !slverr,
          $sformatf("%03h expected %08h, seen %08h slverr %0b", addr, expected, seen, slverr));
  endtask

  // Write that must be taken
  task automatic put(ma_model model, bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    if (model.write(addr, data, strb)) check($sformatf("write %03h taken", addr), 0);
  endtask

  function automatic ma_action_t empty_action();
    ma_action_t word = '{default: 0};
    word.valid = 1;
    return word;
  endfunction

  task automatic commit_action(ma_model model, bit [3:0] number, ma_action_t word);
    for (int j = 0; j < 4; j++) begin
      put(model, MA_ACT_OP0 + 12'(ACT_OP_STRIDE * j), word.op[j]);
      put(model, MA_ACT_CONST0 + 12'(ACT_OP_STRIDE * j), word.op_const[j]);
    end
    put(model, MA_ACT_META, word.meta | {word.valid, 31'd0});
    put(model, MA_ACT_SET, word.bitmap_set);
    put(model, MA_ACT_CLEAR, word.bitmap_clear);
    for (int i = 0; i < 2; i++) begin
      put(model, MA_ACT_SALU0_CTRL + 12'(ACT_SALU_STRIDE * i), word.salu_ctrl[i]);
      put(model, MA_ACT_SALU0_UPDATE + 12'(ACT_SALU_STRIDE * i), word.salu_update[i]);
      put(model, MA_ACT_SALU0_CONST + 12'(ACT_SALU_STRIDE * i), word.salu_const[i]);
    end
    put(model, MA_ACT_CMD, ma_act_cmd(number));
  endtask

  task automatic commit_row(ma_model model, bit way, bit [7:0] row, bit [127:0] key,
                            bit [3:0] action, bit [31:0] data, bit valid0, bit valid1);
    for (int w = 0; w < 4; w++) put(model, MA_ROW_KEY0 + 12'(4 * w), key[32*(3-w)+:32]);
    put(model, MA_ROW_ACTION, ma_row_action(action, valid0, valid1));
    put(model, MA_ROW_DATA, data);
    put(model, MA_ROW_CMD, ma_row_cmd(row, way));
  endtask

  // Array word through RA_ADDR, RA_CMD and RA_RDATA
  function automatic bit [63:0] ra_read(ma_model model, bit array, bit [8:0] index);
    bit slverr;
    bit [63:0] word;
    void'(model.write(MA_RA_ADDR, ma_ra_addr(array, index)));
    void'(model.write(MA_RA_CMD, 32'h0));
    word[31:0] = model.read(MA_RA_RDATA_LO, slverr);
    word[63:32] = model.read(MA_RA_RDATA_HI, slverr);
    return word;
  endfunction

  task automatic ra_write(ma_model model, bit array, bit [8:0] index, bit [63:0] word);
    put(model, MA_RA_ADDR, ma_ra_addr(array, index));
    put(model, MA_RA_WDATA_LO, word[31:0]);
    put(model, MA_RA_WDATA_HI, word[63:32]);
    put(model, MA_RA_CMD, 32'h1);
  endtask

  function automatic ma_phv_t flow_phv(bit [15:0] length = 64);
    ma_phv_t p = '{default: 0};
    p.bitmap = 32'h0000_0007;
    p.prog = 4'h2;
    p.offset = 8'd42;
    p.l4_csum = 16'hBEEF;
    p.l4_sum = 16'h1234;
    ma_phv_set_cont(p, 64, FLOW_SRC);
    ma_phv_set_cont(p, 65, FLOW_DST);
    ma_phv_set_cont(p, 66, FLOW_PORTS);
    ma_phv_set_cont(p, 67, FLOW_PROTO);
    ma_phv_set_cont(p, C_LEN, length);
    return p;
  endfunction

  // Bank 1 keyed on the flow words, taking bitmap bit 0, then made active
  task automatic flow_bank(ma_model model, bit [3:0] default_action = 0,
                           bit [31:0] default_data = 0);
    put(model, MA_KEY_SEL, ma_key_sel(64, 65, 66, 67));
    for (int w = 0; w < 4; w++) begin
      put(model, MA_MATCH_MASK0 + 12'(4 * w), 32'hFFFF_FFFF);
      put(model, MA_REG_MASK0 + 12'(4 * w), 32'hFFFF_FFFF);
    end
    put(model, MA_GW_MASK, 32'h1);
    put(model, MA_GW_VALUE, 32'h1);
    put(model, MA_DEFAULT_ACTION, default_action);
    put(model, MA_DEFAULT_DATA, default_data);
  endtask

  task automatic swap(ma_model model);
    put(model, MA_CTRL, 32'h2);
  endtask

  function automatic bit [127:0] flow_key();
    return {FLOW_SRC, FLOW_DST, FLOW_PORTS, FLOW_PROTO};
  endfunction

  typedef struct {
    bit [127:0] key;
    bit [7:0]   way_a;
    bit [7:0]   way_b;
    bit [8:0]   array0;
    bit [8:0]   array1;
  } vector_t;

  task automatic test_hash_vectors();
    string path = "dv/tests/cases/ma_hash_vectors.txt";
    vector_t vectors[$];
    int file, bad = 0;
    string line;
    $display("-- Hash vectors");

    // Read the crcmod vectors
    void'($value$plusargs("VECTORS=%s", path));
    file = $fopen(path, "r");
    check("vectors open", file != 0, path);
    if (file == 0) return;
    while ($fgets(line, file) > 0) begin
      vector_t vector;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h %h %h %h", vector.key, vector.way_a, vector.way_b, vector.array0,
                  vector.array1) != 5)
        continue;
      vectors.push_back(vector);
    end
    $fclose(file);
    check("vectors count", vectors.size() >= 200, $sformatf("%0d", vectors.size()));
    check("vectors spec key", vectors.size() > 4 && vectors[4].key == flow_key() &&
          vectors[4].way_a == FLOW_ROW_A && vectors[4].array1 == FLOW_INDEX1);

    // Compare the model's four hashes
    foreach (vectors[n]) begin
      vector_t vector = vectors[n];
      vector_t seen;
      seen.key = vector.key;
      seen.way_a = ma_model::hash_row_a(vector.key);
      seen.way_b = ma_model::hash_row_b(vector.key);
      seen.array0 = ma_model::hash_reg(0, vector.key);
      seen.array1 = ma_model::hash_reg(1, vector.key);
      if (seen != vector) begin
        if (bad < 5)
          $display("  key %032h expected %02h %02h %03h %03h, seen %02h %02h %03h %03h",
                   vector.key, vector.way_a, vector.way_b, vector.array0, vector.array1,
                   seen.way_a, seen.way_b, seen.array0, seen.array1);
        bad++;
      end
    end
    check("vectors agree", bad == 0, $sformatf("%0d of %0d differ", bad, vectors.size()));

    // Check that one byte maps to 256 rows and words at every position
    bad = 0;
    for (int position = 0; position < 16; position++) begin
      bit seen[4][512];
      for (int value = 0; value < 256; value++) begin
        bit [127:0] key = vectors[vectors.size()-1].key;
        key[8*(15-position)+:8] = 8'(value);
        if (seen[0][ma_model::hash_row_a(key)]) bad++;
        if (seen[1][ma_model::hash_row_b(key)]) bad++;
        if (seen[2][ma_model::hash_reg(0, key)]) bad++;
        if (seen[3][ma_model::hash_reg(1, key)]) bad++;
        seen[0][ma_model::hash_row_a(key)] = 1;
        seen[1][ma_model::hash_row_b(key)] = 1;
        seen[2][ma_model::hash_reg(0, key)] = 1;
        seen[3][ma_model::hash_reg(1, key)] = 1;
      end
    end
    check("one byte one to one", bad == 0, $sformatf("%0d collisions", bad));
  endtask

  task automatic test_flow_counter();
    ma_model model = new();
    ma_action_t word = empty_action();
    ma_phv_t in, out, expected;
    int unsigned lengths[3] = '{100, 200, 1500};
    int unsigned bytes = 0;
    $display("-- Per-flow packet and byte counter");

    // Count packets in lo and bytes in hi, and copy the byte count out
    word.salu_ctrl[0] = ma_salu_ctrl(1, INDEX_HASH, COND_ALWAYS, OPND_CONT, C_LEN, OUT_NEW_HI);
    word.salu_update[0] = ma_salu_update(UPD_INC, UPD_KEEP, UPD_ADD, UPD_KEEP);
    word.op[0] = ma_act_op(OP_SET, 4'hF, C_OUT, 0, SRC_B_SALU0);
    flow_bank(model);
    commit_action(model, 3, word);
    commit_row(model, 0, FLOW_ROW_A, flow_key(), 3, 32'h0, 0, 1);
    swap(model);
    check("flow active bank", model.active_bank() == 1);

    foreach (lengths[n]) begin
      in = flow_phv(lengths[n]);
      bytes += lengths[n];
      out = model.process(in, 1);
      expected = in;
      ma_phv_set_cont(expected, C_OUT, bytes);
      check_phv($sformatf("flow packet %0d", n), expected, out);
    end
    check("flow row", model.last_hit && model.last_way == 0 && model.last_row_a == FLOW_ROW_A &&
          model.last_row_b == FLOW_ROW_B && model.last_action == 3, model.last_text());
    check("flow index", model.last_index[0] == FLOW_INDEX0, model.last_text());
    check_word("flow word", {32'd1800, 32'd3}, model.array_word(0, FLOW_INDEX0));
    check_word("flow word by RA", {32'd1800, 32'd3}, ra_read(model, 0, FLOW_INDEX0));
    check_word("flow array 1 untouched", 0, model.array_word(1, FLOW_INDEX1));
    check_reg("flow CNT_IN", model, MA_CNT_IN, 3);
    check_reg("flow CNT_HIT", model, MA_CNT_HIT, 3);
    check_reg("flow CNT_MISS", model, MA_CNT_MISS, 0);
  endtask

  task automatic test_byte_counter();
    ma_model model = new();
    ma_action_t word = empty_action();
    ma_phv_t in, out, expected;
    $display("-- 64-bit byte counter on a miss");

    // Miss to default action 4 with data 0x405, so index 5 of array 1
    word.salu_ctrl[1] = ma_salu_ctrl(1, INDEX_DATA, COND_ALWAYS, OPND_CONT, C_BYTES, OUT_NEW_HI);
    word.salu_update[1] = ma_salu_update(UPD_ADD, UPD_KEEP, UPD_CARRY, UPD_KEEP);
    word.op[1] = ma_act_op(OP_SET, 4'hF, C_OUT, 0, SRC_B_SALU1);
    word.op[2] = ma_act_op(OP_SET, 4'hF, 74, 0, SRC_B_DATA);
    flow_bank(model, 4, 32'h0000_0405);
    commit_action(model, 4, word);
    swap(model);
    ra_write(model, 1, 5, {32'h0000_0007, 32'hFFFF_F000});

    // Cross 2^32 in lo, carry into hi
    in = flow_phv();
    ma_phv_set_cont(in, C_BYTES, 32'h2000);
    out = model.process(in, 1);
    expected = in;
    ma_phv_set_cont(expected, C_OUT, 32'd8);
    ma_phv_set_cont(expected, 74, 32'h0000_0405);
    check_phv("byte counter carry", expected, out);
    check("byte counter miss",
          !model.last_hit && model.last_action == 4 && model.last_index[1] == 5, model.last_text());
    check_word("byte counter word", {32'd8, 32'h0000_1000}, model.array_word(1, 5));

    // Add without a carry
    ma_phv_set_cont(in, C_BYTES, 32'h10);
    out = model.process(in, 1);
    check_word("byte counter no carry", {32'd8, 32'h0000_1010}, model.array_word(1, 5));

    // Carry out of INC at 0xFFFFFFFF
    word.salu_update[1] = ma_salu_update(UPD_INC, UPD_KEEP, UPD_CARRY, UPD_KEEP);
    commit_action(model, 4, word);
    swap(model);
    commit_action(model, 4, word);
    swap(model);
    ra_write(model, 1, 5, {32'h0000_0001, 32'hFFFF_FFFF});
    out = model.process(in, 1);
    check_word("inc carry", {32'd2, 32'd0}, model.array_word(1, 5));
    out = model.process(in, 1);
    check_word("inc no carry", {32'd2, 32'd1}, model.array_word(1, 5));
    check_reg("miss CNT_MISS", model, MA_CNT_MISS, 4);
    check_reg("miss CNT_HIT", model, MA_CNT_HIT, 0);
  endtask

  // Bank keyed on container 64 alone
  task automatic host_bank(ma_model model);
    put(model, MA_KEY_SEL, ma_key_sel(64, 65, 66, 67));
    put(model, MA_MATCH_MASK0, 32'hFFFF_FFFF);
    put(model, MA_REG_MASK0, 32'hFFFF_FFFF);
  endtask

  task automatic test_sketch_bloom();
    ma_model model = new();
    ma_action_t word = empty_action();
    ma_phv_t in, out;
    bit [7:0] flags[5] = '{0, 0, 0, 1, 1};
    bit [7:0] bloom[5] = '{8'h50, 8'h51, 8'h51, 8'h51, 8'h51};
    $display("-- Count-min row and Bloom filter");

    // Count-min in array 0 with threshold 3, Bloom bit in array 1
    word.salu_ctrl[0] = ma_salu_ctrl(1, INDEX_HASH, COND_GE, OPND_CONST, 0, OUT_COND);
    word.salu_update[0] = ma_salu_update(UPD_INC, UPD_INC);
    word.salu_const[0] = 3;
    word.salu_ctrl[1] = ma_salu_ctrl(1, INDEX_HASH, COND_ALWAYS, OPND_CONST, 0, OUT_OLD_LO);
    word.salu_update[1] = ma_salu_update(UPD_OR);
    word.salu_const[1] = 1;
    word.op[0] = ma_act_op(OP_SET, 4'h1, 5, 0, SRC_B_SALU0);
    word.op[1] = ma_act_op(OP_SET, 4'h1, 6, 0, SRC_B_SALU1);
    host_bank(model);
    commit_action(model, 7, word);
    commit_row(model, 1, HOST_ROW_B, {HOST, 96'd0}, 7, 0, 0, 1);
    swap(model);

    // Start the Bloom word with other bits set and bit 0 clear, so OR keeps them
    model.set_array_word(1, HOST_INDEX1, 64'h0000_0A50);

    // The other key words change, the masked key does not
    for (int n = 0; n < 5; n++) begin
      in = flow_phv();
      ma_phv_set_cont(in, 64, HOST);
      ma_phv_set_cont(in, 65, 32'(n * 7919));
      out = model.process(in, 1);
      check($sformatf("sketch flag %0d", n),
            ma_phv_cont(out, 5) == flags[n] && ma_phv_cont(out, 6) == bloom[n],
            $sformatf("flag %0d bloom %0d, %s", ma_phv_cont(out, 5), ma_phv_cont(out, 6),
                      model.last_text()));
    end
    check("sketch way B", model.last_hit_b && !model.last_hit_a && model.last_way == 1 &&
          model.last_row_a == HOST_ROW_A, model.last_text());
    check_word("sketch count", 64'd5, model.array_word(0, HOST_INDEX0));
    check_word("bloom bit", 64'h0000_0A51, model.array_word(1, HOST_INDEX1));
  endtask

  task automatic test_max();
    ma_model model = new();
    ma_action_t word = empty_action();
    ma_phv_t in, out;
    int unsigned values[4] = '{5, 9, 3, 32'hFFFF_0000};
    int unsigned maxima[4] = '{5, 9, 9, 9};
    $display("-- Maximum tracker");

    // Index 0x1FF from the data's low bits, operand container 41. The last value is cut to the
    // 16 bits of the container, so it reads as zero.
    word.salu_ctrl[0] = ma_salu_ctrl(1, INDEX_DATA, COND_ALWAYS, OPND_CONT, 41, OUT_NEW_LO);
    word.salu_update[0] = ma_salu_update(UPD_MAX);
    word.op[3] = ma_act_op(OP_SET, 4'hF, C_OUT, 0, SRC_B_SALU0);
    flow_bank(model);
    commit_action(model, 2, word);
    commit_row(model, 0, FLOW_ROW_A, flow_key(), 2, 32'hFFFF_FFFF, 0, 1);
    swap(model);
    foreach (values[n]) begin
      in = flow_phv();
      ma_phv_set_cont(in, 41, values[n]);
      out = model.process(in, 1);
      check($sformatf("max %0d", n), ma_phv_cont(out, C_OUT) == maxima[n],
            $sformatf("%08h", ma_phv_cont(out, C_OUT)));
    end
    check_word("max word", 64'h0000_0000_0000_0009, model.array_word(0, 9'h1FF));
  endtask

  task automatic test_routing();
    ma_model model = new();
    ma_action_t word = empty_action();
    ma_phv_t in, out, expected;
    $display("-- Routing with TTL and Ethernet rewrite");

    // TTL under one byte enable, destination MAC from constants, source from data
    word.op[0] = ma_act_op(OP_SUB, 4'b1000, C_TTL, C_TTL, SRC_B_CONST);
    word.op_const[0] = 32'h0100_0000;
    word.op[1] = ma_act_op(OP_SET, 4'hF, 71, 0, SRC_B_CONST);
    word.op_const[1] = 32'h0011_2233;
    word.op[2] = ma_act_op(OP_SET, 4'h3, 36, 0, SRC_B_CONST);
    word.op_const[2] = 32'hFFFF_4455;
    word.op[3] = ma_act_op(OP_SET, 4'hF, 75, 0, SRC_B_DATA);
    word.meta = ma_act_meta(1, 4'h5, 0);
    word.bitmap_set = 32'h0000_0100;
    word.bitmap_clear = 32'h0000_0006;
    flow_bank(model);
    commit_action(model, 1, word);
    commit_row(model, 0, FLOW_ROW_A, flow_key(), 1, 32'h6677_8899, 0, 1);
    swap(model);

    in = flow_phv();
    ma_phv_set_cont(in, C_TTL, 32'h4006_ABCD);
    ma_phv_set_cont(in, 71, 32'hDEAD_BEEF);
    ma_phv_set_cont(in, 36, 32'h0000_1111);
    out = model.process(in, 1);
    expected = in;
    expected.data[8*120+:8] = 8'h3F;
    expected.data[8*124+:32] = {8'h33, 8'h22, 8'h11, 8'h00};
    expected.data[8*40+:16] = {8'h55, 8'h44};
    expected.data[8*140+:32] = {8'h99, 8'h88, 8'h77, 8'h66};
    expected.bitmap = 32'h0000_0101;
    expected.prog = 4'h5;
    check_phv("routing", expected, out);

    // TTL zero wraps within its byte
    ma_phv_set_cont(in, C_TTL, 32'h0006_ABCD);
    out = model.process(in, 1);
    check("ttl wrap", ma_phv_cont(out, C_TTL) == 32'hFF06_ABCD,
          $sformatf("%08h", ma_phv_cont(out, C_TTL)));
  endtask

  task automatic test_ways();
    ma_model model = new();
    ma_action_t word = empty_action();
    ma_phv_t in, out, expected;
    $display("-- Both ways, invalid action, default");

    // Action 1 writes 0xA1 to container 8, action 2 writes 0xB2, action 9 is not valid
    flow_bank(model, 12, 32'h0000_00D0);
    word.op[0] = ma_act_op(OP_SET, 4'h1, 8, 0, SRC_B_DATA);
    commit_action(model, 1, word);
    commit_action(model, 2, word);
    word.salu_ctrl[0] = ma_salu_ctrl(1, INDEX_HASH, COND_ALWAYS, OPND_CONST, 0, OUT_NEW_LO);
    word.salu_update[0] = ma_salu_update(UPD_INC);
    word.valid = 0;
    commit_action(model, 9, word);
    word.valid = 1;
    commit_action(model, 12, word);
    commit_row(model, 0, FLOW_ROW_A, flow_key(), 1, 32'hA1, 1, 1);
    commit_row(model, 1, FLOW_ROW_B, flow_key(), 2, 32'hB2, 1, 1);
    swap(model);
    in = flow_phv();

    // Both hit, way A wins
    out = model.process(in, 1);
    expected = in;
    ma_phv_set_cont(expected, 8, 8'hA1);
    check_phv("dup hit data", expected, out);
    check_reg("dup hit flag", model, MA_ERR_STATUS, 32'h1);
    check("dup hit way", model.last_hit_a && model.last_hit_b && model.last_way == 0,
          model.last_text());

    // Way A valid only in bank 0 now, way B alone hits
    commit_row(model, 0, FLOW_ROW_A, flow_key(), 1, 32'hA1, 1, 0);
    put(model, MA_ERR_STATUS, 32'h7);
    out = model.process(in, 1);
    ma_phv_set_cont(expected, 8, 8'hB2);
    check_phv("way B data", expected, out);
    check_reg("way B no flag", model, MA_ERR_STATUS, 32'h0);

    // A key that differs from the stored one misses, default action 12 and data 0xD0
    commit_row(model, 1, FLOW_ROW_B, flow_key() ^ 128'h1, 2, 32'hB2, 1, 1);
    out = model.process(in, 1);
    ma_phv_set_cont(expected, 8, 8'hD0);
    check_phv("default data", expected, out);
    check("default action", !model.last_hit && model.last_action == 12, model.last_text());
    check_word("default array", 64'd1, model.array_word(0, FLOW_INDEX0));

    // Invalid action 9 leaves the PHV and arrays alone
    commit_row(model, 0, FLOW_ROW_A, flow_key(), 9, 32'hA1, 0, 1);
    out = model.process(in, 1);
    check_phv("no action phv", in, out);
    check_reg("no action flag", model, MA_ERR_STATUS, 32'h2);
    check_word("no action array", 64'd1, model.array_word(0, FLOW_INDEX0));
    check_reg("no action counted hit", model, MA_CNT_HIT, 3);
    check_reg("no action misses", model, MA_CNT_MISS, 1);

    // A row stored unmasked no longer hits after masking word 3
    put(model, MA_MATCH_MASK0 + 12, 32'h0);
    put(model, MA_KEY_SEL, ma_key_sel(64, 65, 66, 67));
    for (int w = 0; w < 3; w++) put(model, MA_MATCH_MASK0 + 12'(4 * w), 32'hFFFF_FFFF);
    commit_action(model, 1, empty_action());
    commit_row(model, 0, FLOW_ROW_A, flow_key(), 1, 32'hA1, 1, 1);
    swap(model);
    out = model.process(in, 0);
    check("masked key misses", !model.last_hit && model.last_match_key == {flow_key() >> 32, 32'd0},
          model.last_text());
  endtask

  task automatic test_gateway();
    ma_model model = new();
    ma_action_t word = empty_action();
    ma_phv_t in, out;
    $display("-- Gateway and error flag");

    word.salu_ctrl[0] = ma_salu_ctrl(1, INDEX_HASH, COND_ALWAYS, OPND_CONST, 0, OUT_NEW_LO);
    word.salu_update[0] = ma_salu_update(UPD_INC);
    word.op[0] = ma_act_op(OP_SET, 4'h1, 8, 0, SRC_B_CONST);
    word.op_const[0] = 32'h55;
    flow_bank(model);
    put(model, MA_GW_MASK, 32'h0000_0003);
    put(model, MA_GW_VALUE, 32'h0000_0001);
    commit_action(model, 1, word);
    commit_row(model, 0, FLOW_ROW_A, flow_key(), 1, 0, 0, 1);
    swap(model);

    // Gateway true
    in = flow_phv();
    in.bitmap = 32'h0000_0005;
    out = model.process(in, 1);
    check("gateway true", ma_phv_cont(out, 8) == 8'h55 && !model.last_bypass, model.last_text());

    // Gateway false
    in.bitmap = 32'h0000_0007;
    out = model.process(in, 1);
    check_phv("gateway false", in, out);
    check("gateway false bypass", model.last_bypass);

    // Error flag with the gateway true
    in.bitmap = 32'h0000_0005;
    in.error = 1;
    out = model.process(in, 1);
    check_phv("error flag", in, out);
    check_reg("error flag status", model, MA_ERR_STATUS, 32'h4);
    check_word("bypass array", 64'd1, model.array_word(0, FLOW_INDEX0));

    // GW_VALUE outside GW_MASK bypasses everything
    put(model, MA_GW_MASK, 32'h0000_0003);
    put(model, MA_GW_VALUE, 32'h0000_0005);
    swap(model);
    in.error = 0;
    out = model.process(in, 0);
    check("value outside mask", model.last_bypass && out == in);
    check_reg("gateway CNT_IN", model, MA_CNT_IN, 4);
    check_reg("gateway CNT_BYPASS", model, MA_CNT_BYPASS, 3);
    check_reg("gateway CNT_HIT", model, MA_CNT_HIT, 1);
  endtask

  task automatic test_containers();
    ma_model model = new();
    ma_action_t word = empty_action();
    ma_phv_t in, out, expected;
    $display("-- Containers 96 and up, overlaps");

    // Package container map against the numbering of the spec
    check("map NUM_CONTAINERS", NUM_CONTAINERS == 96, $sformatf("%0d", NUM_CONTAINERS));
    check("map CONT_BASE_16", CONT_BASE_16 == 32, $sformatf("%0d", CONT_BASE_16));
    check("map CONT_BASE_32", CONT_BASE_32 == 64, $sformatf("%0d", CONT_BASE_32));
    check("map BYTE_BASE_16", BYTE_BASE_16 == 32, $sformatf("%0d", BYTE_BASE_16));
    check("map BYTE_BASE_32", BYTE_BASE_32 == 96, $sformatf("%0d", BYTE_BASE_32));

    // Key word 3 from container 100
    put(model, MA_KEY_SEL, ma_key_sel(64, 65, 66, 100));
    for (int w = 0; w < 4; w++) put(model, MA_MATCH_MASK0 + 12'(4 * w), 32'hFFFF_FFFF);
    put(model, MA_DEFAULT_ACTION, 6);

    // Operand from container 97, source A from 120, destination 99
    word.salu_ctrl[1] = ma_salu_ctrl(1, INDEX_DATA, COND_ALWAYS, OPND_CONT, 97, OUT_OLD_LO);
    word.salu_update[1] = ma_salu_update(UPD_SET, UPD_KEEP, UPD_SET);
    word.op[0] = ma_act_op(OP_ADD, 4'h1, 10, 120, SRC_B_CONST);
    word.op_const[0] = 32'h0000_0105;
    word.op[1] = ma_act_op(OP_SET, 4'hF, 99, 0, SRC_B_SALU1);
    put(model, MA_DEFAULT_DATA, 32'h0000_0010);
    commit_action(model, 6, word);
    swap(model);
    ra_write(model, 1, 16, 64'h1234_5678_9ABC_DEF0);

    in = flow_phv();
    ma_phv_set_cont(in, 10, 8'h77);
    out = model.process(in, 1);
    expected = in;
    ma_phv_set_cont(expected, 10, 8'h05);
    check_phv("containers 96 up", expected, out);
    check("key word 96 up", model.last_key == {FLOW_SRC, FLOW_DST, FLOW_PORTS, 32'd0},
          model.last_text());
    check("salu out old", model.last_salu_out[1] == 32'h9ABC_DEF0, model.last_text());
    check_word("operand 96 up", 64'd0, model.array_word(1, 16));

    // Higher operation wins per byte, every operation reads the PHV as it entered
    word = empty_action();
    word.op[0] = ma_act_op(OP_SET, 4'hF, 80, 0, SRC_B_CONST);
    word.op_const[0] = 32'h1122_3344;
    word.op[1] = ma_act_op(OP_ADD, 4'hF, 81, 80, SRC_B_CONST);
    word.op_const[1] = 32'h1;
    word.op[2] = ma_act_op(OP_SET, 4'b0101, 80, 0, SRC_B_CONST);
    word.op_const[2] = 32'hAABB_CCDD;
    word.op[3] = ma_act_op(OP_XOR, 4'b1110, 33, 33, SRC_B_CONST);
    word.op_const[3] = 32'h1234_FFFF;
    commit_action(model, 6, word);
    put(model, MA_DEFAULT_ACTION, 6);
    swap(model);
    ma_phv_set_cont(in, 80, 32'hFFFF_FFFF);
    ma_phv_set_cont(in, 33, 16'h0F0F);
    out = model.process(in, 0);
    expected = in;
    ma_phv_set_cont(expected, 80, 32'h11BB_33DD);
    ma_phv_set_cont(expected, 81, 32'h0000_0000);
    ma_phv_set_cont(expected, 33, 16'hF00F);
    check_phv("overlap and entry value", expected, out);

    // Operations 6 and 7 and SUB, AND, OR below zero
    word = empty_action();
    word.op[0] = ma_act_op(3'd6, 4'hF, 82, 0, SRC_B_CONST);
    word.op[1] = ma_act_op(OP_SUB, 4'hF, 83, 83, SRC_B_CONST);
    word.op_const[1] = 32'h2;
    word.op[2] = ma_act_op(OP_AND, 4'hF, 84, 84, SRC_B_DATA);
    word.op[3] = ma_act_op(OP_OR, 4'h1, 11, 11, SRC_B_CONST);
    word.op_const[3] = 32'hF0;
    word.op_const[0] = 32'h1;
    put(model, MA_DEFAULT_DATA, 32'h00FF_00FF);
    commit_action(model, 6, word);
    swap(model);
    ma_phv_set_cont(in, 82, 32'h0000_0001);
    ma_phv_set_cont(in, 83, 32'h0000_0001);
    ma_phv_set_cont(in, 84, 32'h1234_5678);
    ma_phv_set_cont(in, 11, 8'h0F);
    out = model.process(in, 1);
    expected = in;
    ma_phv_set_cont(expected, 83, 32'hFFFF_FFFF);
    ma_phv_set_cont(expected, 84, 32'h0034_0078);
    ma_phv_set_cont(expected, 11, 8'hFF);
    check_phv("op codes", expected, out);
  endtask

  // Stateful conditions and update kinds against hand values
  task automatic test_salu_kinds();
    ma_model model = new();
    ma_phv_t in = flow_phv();
    bit [31:0] hi = 32'h8000_0001;
    bit [63:0] expected;

    // Two pairs that tell every kind apart, the second with the operand above 2^31
    bit [31:0] kind_lo[2] = '{32'h0000_005A, 32'h0000_003C};
    bit [31:0] kind_operand[2] = '{32'h0000_003C, 32'h8000_005A};
    bit [31:0] results[2][16] = '{
        '{32'h5A, 32'h3C, 32'h96, 32'h1E, 32'h5B, 32'h5A, 32'h3C, 32'h7E, 32'h0, 32'h5A, 32'h5A,
          32'h5A, 32'h5A, 32'h5A, 32'h5A, 32'h5A},
        '{32'h3C, 32'h8000_005A, 32'h8000_0096, 32'h7FFF_FFE2, 32'h3D, 32'h8000_005A, 32'h3C,
          32'h8000_007E, 32'h0, 32'h3C, 32'h3C, 32'h3C, 32'h3C, 32'h3C, 32'h3C, 32'h3C}
    };

    // lo one below the operand, equal to it, and one above it across bit 31
    bit [31:0] cond_lo[3] = '{32'h0000_002F, 32'h0000_0030, 32'h8000_0000};
    bit [31:0] cond_operand[3] = '{32'h0000_0030, 32'h0000_0030, 32'h7FFF_FFFF};
    bit holds[3][8] = '{
        '{1, 0, 1, 1, 0, 0, 0, 0},
        '{1, 1, 0, 0, 1, 0, 0, 0},
        '{1, 0, 1, 0, 1, 0, 0, 0}
    };
    $display("-- Stateful conditions and kinds");

    // Each kind on lo, condition ALWAYS, OUT_SEL NEW_LO
    for (int pair = 0; pair < 2; pair++) begin
      bit [31:0] lo = kind_lo[pair];
      put(model, MA_DEFAULT_DATA, kind_operand[pair]);
      swap(model);
      put(model, MA_DEFAULT_DATA, kind_operand[pair]);
      swap(model);
      for (int kind = 0; kind < 16; kind++) begin
        ma_action_t word = empty_action();
        ma_phv_t out;
        word.salu_ctrl[0] = ma_salu_ctrl(1, INDEX_DATA, COND_ALWAYS, OPND_DATA, 0, OUT_NEW_LO);
        word.salu_update[0] = ma_salu_update(4'(kind), 4'(kind), UPD_KEEP, UPD_KEEP);
        word.op[0] = ma_act_op(OP_SET, 4'hF, C_OUT, 0, SRC_B_SALU0);
        commit_action(model, 0, word);
        swap(model);
        commit_action(model, 0, word);
        swap(model);
        model.set_array_word(0, kind_operand[pair][8:0], {hi, lo});
        out = model.process(in, model.active_bank());
        check($sformatf("kind %0d, lo %h operand %h", kind, lo, kind_operand[pair]),
              ma_phv_cont(out, C_OUT) == results[pair][kind] &&
              model.array_word(0, kind_operand[pair][8:0]) == {hi, results[pair][kind]},
              $sformatf("%016h", model.array_word(0, kind_operand[pair][8:0])));
      end
    end

    // Each condition picks LO_TRUE SET or LO_FALSE CLEAR, OUT_SEL COND and ZERO
    for (int pair = 0; pair < 3; pair++) begin
      bit [31:0] lo = cond_lo[pair];
      bit [31:0] operand = cond_operand[pair];
      bit [8:0] index = operand[8:0];
      put(model, MA_DEFAULT_DATA, operand);
      swap(model);
      put(model, MA_DEFAULT_DATA, operand);
      swap(model);
      for (int cond = 0; cond < 8; cond++) begin
        ma_action_t word = empty_action();
        ma_phv_t out;
        word.salu_ctrl[0] = ma_salu_ctrl(1, INDEX_DATA, 3'(cond), OPND_DATA, 0, OUT_COND);
        word.salu_update[0] = ma_salu_update(UPD_SET, UPD_CLEAR, UPD_INC, UPD_SUB);
        word.salu_ctrl[1] = ma_salu_ctrl(1, INDEX_DATA, 3'(cond), OPND_DATA, 0, 3'(5 + cond % 3));
        word.op[0] = ma_act_op(OP_SET, 4'hF, C_OUT, 0, SRC_B_SALU0);
        word.op[1] = ma_act_op(OP_SET, 4'hF, 74, 0, SRC_B_SALU1);
        commit_action(model, 0, word);
        swap(model);
        commit_action(model, 0, word);
        swap(model);
        model.set_array_word(0, index, {hi, lo});
        model.set_array_word(1, index, 64'h1);
        out = model.process(in, model.active_bank());
        expected = holds[pair][cond] ? {hi + 32'd1, operand} : {hi - operand, 32'd0};
        check($sformatf("cond %0d, lo %h operand %h", cond, lo, operand),
              ma_phv_cont(out, C_OUT) == 32'(holds[pair][cond]) && ma_phv_cont(out, 74) == 0 &&
              model.array_word(0, index) == expected,
              $sformatf("%016h", model.array_word(0, index)));
      end
    end

    // GE with lo equal, hi MIN on the true side
    put(model, MA_DEFAULT_DATA, 32'h0000_0030);
    swap(model);
    put(model, MA_DEFAULT_DATA, 32'h0000_0030);
    swap(model);
    model.set_array_word(0, 48, {hi, 32'h0000_0030});
    begin
      ma_action_t word = empty_action();
      ma_phv_t out;
      word.salu_ctrl[0] = ma_salu_ctrl(1, INDEX_DATA, COND_GE, OPND_DATA, 0, OUT_OLD_HI);
      word.salu_update[0] = ma_salu_update(UPD_KEEP, UPD_KEEP, UPD_MIN, UPD_MAX);
      word.op[0] = ma_act_op(OP_SET, 4'hF, C_OUT, 0, SRC_B_SALU0);
      commit_action(model, 0, word);
      swap(model);
      commit_action(model, 0, word);
      swap(model);
      out = model.process(in, model.active_bank());
      check("ge equal, hi min", model.array_word(0, 48) == {32'h0000_0030, 32'h0000_0030} &&
            ma_phv_cont(out, C_OUT) == hi, $sformatf("%016h", model.array_word(0, 48)));
    end
  endtask

  task automatic test_reset_values();
    ma_model model = new();
    bit [11:0] mapped[$] = '{12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018,
                             12'h01C, 12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h060,
                             12'h064, 12'h068, 12'h06C, 12'h070, 12'h074, 12'h078, 12'h07C};
    bit [11:0] unmapped[$] = '{12'h020, 12'h03C, 12'h054, 12'h05C, 12'h080, 12'h0FC, 12'h12C,
                               12'h13C, 12'h14C, 12'h15C, 12'h164, 12'h1FC, 12'h21C, 12'h2FC,
                               12'h318, 12'hFFC};
    bit slverr;
    bit [31:0] value;
    int bad = 0;
    $display("-- Reset values and decode");

    // Every mapped register
    for (int n = 0; n < 8; n++) mapped.push_back(12'h100 + 12'(4 * n));
    mapped.push_back(12'h120);
    mapped.push_back(12'h124);
    mapped.push_back(12'h128);
    for (int n = 0; n < 3; n++) begin
      mapped.push_back(12'h140 + 12'(4 * n));
      mapped.push_back(12'h150 + 12'(4 * n));
    end
    mapped.push_back(12'h160);
    for (int n = 0; n < 7; n++) mapped.push_back(12'h200 + 12'(4 * n));
    for (int n = 0; n < 6; n++) mapped.push_back(12'h300 + 12'(4 * n));
    foreach (mapped[n]) begin
      value = model.read(mapped[n], slverr);
      if (slverr || value != (mapped[n] == 0 ? 32'h474D_0001 : 32'h0)) begin
        $display("  %03h reads %08h slverr %0b", mapped[n], value, slverr);
        bad++;
      end
    end
    check("reset values", bad == 0 && mapped.size() == 52, $sformatf("%0d bad", bad));
    check_reg("ID byte address", model, 12'h003, 32'h474D_0001);

    // Unmapped reads and writes
    bad = 0;
    foreach (unmapped[n]) begin
      void'(model.read(unmapped[n], slverr));
      if (!slverr) bad++;
      if (!model.write(unmapped[n], 32'hFFFF_FFFF)) bad++;
    end
    check("unmapped slverr", bad == 0, $sformatf("%0d bad", bad));
  endtask

  task automatic test_register_rules();
    ma_model model = new();
    ma_action_t word = empty_action();
    bit slverr;
    bit [11:0] read_only[8] = '{MA_ID, MA_STATUS, MA_CNT_IN, MA_CNT_HIT, MA_CNT_MISS,
                                MA_CNT_BYPASS, MA_RA_RDATA_LO, MA_RA_RDATA_HI};
    bit [11:0] strict[5] = '{MA_CTRL, MA_ERR_STATUS, MA_ACT_CMD, MA_ROW_CMD, MA_RA_CMD};
    int bad = 0;
    $display("-- Register rules");

    // Read-only writes
    foreach (read_only[n]) if (!model.write(read_only[n], 32'h1)) bad++;
    check("read-only slverr", bad == 0);
    check_reg("ID kept", model, MA_ID, 32'h474D_0001);

    // Partial strobes on CTRL, ERR_STATUS and commands
    bad = 0;
    foreach (strict[n]) begin
      if (!model.write(strict[n], 32'h1, 4'h7)) bad++;
      if (!model.write(strict[n], 32'h1, 4'h0)) bad++;
    end
    check("partial strobe slverr", bad == 0);
    check_reg("partial CTRL no effect", model, MA_CTRL, 0);
    void'(model.write(MA_CTRL, 32'h2, 4'h1));
    check("partial SWAP no effect", model.active_bank() == 0);

    // Strobes keep the other bytes, undefined bits read zero
    put(model, MA_MATCH_MASK0, 32'hFFFF_FFFF);
    put(model, MA_MATCH_MASK0 + 2, 32'h1234_5678, 4'h5);
    check_reg("strobes", model, MA_MATCH_MASK0, 32'hFF34_FF78);
    put(model, MA_KEY_SEL, 32'hFFFF_FFFF);
    check_reg("KEY_SEL bits", model, MA_KEY_SEL, 32'h7F7F_7F7F);
    put(model, MA_DEFAULT_ACTION, 32'hFFFF_FFFF);
    check_reg("DEFAULT_ACTION bits", model, MA_DEFAULT_ACTION, 32'h0000_000F);
    put(model, MA_ACT_OP0 + 8, 32'hFFFF_FFFF);
    check_reg("ACT_OP bits", model, MA_ACT_OP0 + 8, 32'h037F_7FF7);
    put(model, MA_ACT_META, 32'hFFFF_FFFF);
    check_reg("ACT_META bits", model, MA_ACT_META, 32'h8000_00F1);
    put(model, MA_ACT_SALU0_CTRL + 16, 32'hFFFF_FFFF);
    check_reg("SALU_CTRL bits", model, MA_ACT_SALU0_CTRL + 16, 32'h077F_0373);
    put(model, MA_ACT_SALU0_UPDATE, 32'hFFFF_FFFF);
    check_reg("SALU_UPDATE bits", model, MA_ACT_SALU0_UPDATE, 32'h0000_FFFF);
    put(model, MA_ROW_ACTION, 32'hFFFF_FFFF);
    check_reg("ROW_ACTION bits", model, MA_ROW_ACTION, 32'h0000_030F);
    put(model, MA_RA_ADDR, 32'hFFFF_FFFF);
    check_reg("RA_ADDR bits", model, MA_RA_ADDR, 32'h0001_01FF);
    put(model, MA_CTRL, 32'hFFFF_FFF9);
    check_reg("CTRL bits", model, MA_CTRL, 32'h1);
    put(model, MA_ACT_CMD, ma_act_cmd(3));
    put(model, MA_ROW_CMD, ma_row_cmd(3, 1));
    check_reg("ACT_CMD reads zero", model, MA_ACT_CMD, 0);
    check_reg("ROW_CMD reads zero", model, MA_ROW_CMD, 0);
    check_reg("RA_CMD reads zero", model, MA_RA_CMD, 0);

    // SWAP, shadow reads and ENABLE kept
    model = new();
    put(model, MA_KEY_SEL, 32'h0102_0304);
    check_reg("shadow write read", model, MA_KEY_SEL, 32'h0102_0304);
    check("bank 1 written", model.banks[1].key_sel == 32'h0102_0304 && model.banks[0].key_sel == 0);
    put(model, MA_CTRL, 32'h3);
    check_reg("SWAP bank", model, MA_STATUS, 32'h1);
    check_reg("SWAP enable", model, MA_CTRL, 32'h1);
    check_reg("shadow after swap", model, MA_KEY_SEL, 0);
    put(model, MA_KEY_SEL, 32'h0506_0708);
    put(model, MA_CTRL, 32'h2);
    check_reg("SWAP back", model, MA_KEY_SEL, 32'h0102_0304);
    check_reg("SWAP back bank", model, MA_STATUS, 32'h0);
    check_reg("SWAP clears enable", model, MA_CTRL, 32'h0);

    // W1C
    model = new();
    model.err_status = 3'b111;
    put(model, MA_ERR_STATUS, 32'h2);
    check_reg("W1C one bit", model, MA_ERR_STATUS, 32'h5);
    check("W1C partial refused", model.write(MA_ERR_STATUS, 32'h7, 4'h1) == 1);
    check_reg("W1C partial kept", model, MA_ERR_STATUS, 32'h5);
    put(model, MA_ERR_STATUS, 32'hFFFF_FFFF);
    check_reg("W1C all", model, MA_ERR_STATUS, 32'h0);

    // CLEAR refused for ENABLE, idle, RA busy and a running sweep, with no effect
    model = new();
    model.set_array_word(0, 3, 64'h5);
    model.set_array_word(1, 511, 64'h6);
    put(model, MA_CTRL, 32'h1);
    check("clear enable set", model.write(MA_CTRL, 32'h4) == 1 && model.array_word(0, 3) == 5);
    check_reg("clear enable kept", model, MA_CTRL, 32'h1);
    put(model, MA_CTRL, 32'h0);
    check("clear enable in data",
          model.write(MA_CTRL, 32'h5) == 1 && model.array_word(0, 3) == 5);
    check("clear not idle",
          model.write(MA_CTRL, 32'h6, 4'hF, 0, 0) == 1 && model.active_bank() == 0);
    check("clear ra busy", model.write(MA_CTRL, 32'h4, 4'hF, 0, 1, 1) == 1);
    check("clear during sweep", model.write(MA_CTRL, 32'h4, 4'hF, 0, 1, 0, 1) == 1);
    check("clear refusals keep arrays",
          model.array_word(0, 3) == 5 && model.array_word(1, 511) == 6);
    check("clear taken", model.write(MA_CTRL, 32'h4, 4'hF, 1, 1) == 0 &&
          model.array_word(0, 3) == 0 && model.array_word(1, 511) == 0);

    // RA registers refused while busy
    check("RA_ADDR busy", model.write(MA_RA_ADDR, 32'h5, 4'hF, 0, 1, 1) == 1);
    check("RA_WDATA busy", model.write(MA_RA_WDATA_HI, 32'h5, 4'hF, 0, 1, 1) == 1);
    check("RA_CMD busy", model.write(MA_RA_CMD, 32'h1, 4'hF, 0, 1, 1) == 1);
    check_reg("RA_ADDR busy kept", model, MA_RA_ADDR, 0);
    ra_write(model, 1, 300, 64'h0123_4567_89AB_CDEF);
    check_word("RA write read", 64'h0123_4567_89AB_CDEF, ra_read(model, 1, 300));
    check_reg("RA read lo", model, MA_RA_RDATA_LO, 32'h89AB_CDEF);

    // DRAIN refuses bank registers and action COMMIT, takes the rest
    model = new();
    put(model, MA_GW_MASK, 32'h11);
    word.op_const[0] = 32'hCAFE;
    commit_action(model, 5, word);
    check("drain bank write", model.write(MA_GW_MASK, 32'h22, 4'hF, 1) == 1);
    check("drain bank partial", model.write(MA_MATCH_MASK0 + 12, 32'h22, 4'h1, 1) == 1);
    check_reg("drain bank kept", model, MA_GW_MASK, 32'h11);
    check("drain staging", model.write(MA_ACT_CONST0, 32'hBEEF, 4'hF, 1) == 0);
    check("drain commit", model.write(MA_ACT_CMD, ma_act_cmd(5), 4'hF, 1) == 1);
    check("drain commit kept", model.actions[1][5].op_const[0] == 32'hCAFE);
    check("drain readback", model.write(MA_ACT_CMD, ma_act_cmd(5, 1), 4'hF, 1) == 0);
    check_reg("drain readback const", model, MA_ACT_CONST0, 32'hCAFE);
    check_reg("drain readback valid", model, MA_ACT_META, 32'h8000_0000);
    check("drain row commit", model.write(MA_ROW_CMD, ma_row_cmd(1, 0), 4'hF, 1) == 0);
    check("drain swap", model.write(MA_CTRL, 32'h2, 4'hF, 1) == 0 && model.active_bank() == 1);

    // Action READBACK from the shadow bank only
    check("readback other bank", model.write(MA_ACT_CMD, ma_act_cmd(5, 1)) == 0);
    check_reg("readback shadow const", model, MA_ACT_CONST0, 32'h0);
    check_reg("readback shadow valid", model, MA_ACT_META, 32'h0);

    // Row COMMIT and READBACK
    commit_row(model, 1, 8'h17, 128'h0011_2233_4455_6677_8899_AABB_CCDD_EEFF, 4'hA, 32'hD00D, 0, 1);
    for (int w = 0; w < 4; w++) put(model, MA_ROW_KEY0 + 12'(4 * w), 0);
    put(model, MA_ROW_ACTION, 0);
    put(model, MA_ROW_DATA, 0);
    put(model, MA_ROW_CMD, ma_row_cmd(8'h17, 1, 1));
    check_reg("row readback key0", model, MA_ROW_KEY0, 32'h0011_2233);
    check_reg("row readback key3", model, MA_ROW_KEY0 + 12, 32'hCCDD_EEFF);
    check_reg("row readback action", model, MA_ROW_ACTION, 32'h0000_020A);
    check_reg("row readback data", model, MA_ROW_DATA, 32'hD00D);
    put(model, MA_ROW_CMD, ma_row_cmd(8'h17, 0, 1));
    check_reg("row readback other way", model, MA_ROW_ACTION, 0);

    // Reset keeps contents, drops valid bits and registers
    model.set_array_word(0, 7, 64'h7);
    model.cnt_in = 9;
    model.reset();
    put(model, MA_ROW_CMD, ma_row_cmd(8'h17, 1, 1));
    check_reg("reset row key", model, MA_ROW_KEY0, 32'h0011_2233);
    check_reg("reset row valid", model, MA_ROW_ACTION, 32'h0000_000A);
    put(model, MA_ACT_CMD, ma_act_cmd(5, 1));
    check_reg("reset action kept", model, MA_ACT_CONST0, 32'hCAFE);
    check_reg("reset action valid", model, MA_ACT_META, 32'h0);
    check_reg("reset GW_MASK", model, MA_GW_MASK, 0);
    check_reg("reset counter", model, MA_CNT_IN, 0);
    check_word("reset array", 0, model.array_word(0, 7));
  endtask

  initial begin
    test_hash_vectors();
    test_flow_counter();
    test_byte_counter();
    test_sketch_bloom();
    test_max();
    test_routing();
    test_ways();
    test_gateway();
    test_containers();
    test_salu_kinds();
    test_reset_values();
    test_register_rules();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end

endmodule
