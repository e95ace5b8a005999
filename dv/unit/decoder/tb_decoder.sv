// Slot decoder testbench

module tb_decoder;
  import gdp_pkg::*;
  import gdp_tb_types_pkg::*;

  localparam int HEAD_STAGE = 7;
  localparam int SEED = 1;
  localparam int NUM_RANDOM = 6000;
  localparam int ADVANCE_PERCENT = 70;
  localparam int FIRE_PERCENT = 85;
  localparam int MAX_REPORTS = 20;
  localparam int TIMEOUT_CYCLES = 200000;
  localparam int NOISE_WORDS = ($bits(prog_t) + 31) / 32;

  localparam int GROWTH_IP4A = 0;
  localparam int GROWTH_IP4B = 1;
  localparam int GROWTH_UDP = 2;

  // One packet with its program and the results the model predicts
  class decoder_case;
    string             name;
    int                id;
    gdp_program        emit_program;
    bit         [31:0] bitmap;
    bit                prog_ok;

    bit         [31:0] emitted;
    int                growth       [ 3];
    bit         [31:0] map_emitted;
    int                offset       [32];
    int                delta        [32];
    int                hdr_len;
    bit                hdr_over;
    int                total;

    bit                failed;

    function new(string name, gdp_program emit_program, bit [31:0] bitmap, bit prog_ok);
      this.name = name;
      this.emit_program = emit_program;
      this.bitmap = bitmap;
      this.prog_ok = prog_ok;
    endfunction
  endclass

  logic               clk = 1'b0;
  logic               advance;
  prog_t              prog;
  logic        [31:0] bitmap;
  logic               prog_ok;
  logic        [31:0] emitted_p2;
  logic signed [11:0] growth_ip4a;
  logic signed [11:0] growth_ip4b;
  logic signed [11:0] growth_udp;
  hdr_map_t           map;
  logic               hdr_over;

  decoder_case        pending     [           $];
  decoder_case        stage       [HEAD_STAGE:1];
  int                 num_cases;
  int                 num_passed;
  int                 num_failed;
  int                 num_reports;
  int                 cycle;
  int                 tally       [string];

  gdp_valid_decoder dut (
      .i_clk        (clk),
      .i_test_enable (1'b0),
      .i_advance    (advance),
      .i_prog       (prog),
      .i_bitmap     (bitmap),
      .i_prog_ok    (prog_ok),
      .o_emitted_p2 (emitted_p2),
      .o_growth_ip4a(growth_ip4a),
      .o_growth_ip4b(growth_ip4b),
      .o_growth_udp (growth_udp),
      .o_map        (map),
      .o_hdr_over   (hdr_over)
  );

  always #5 clk = ~clk;

  // Predict every output from the slot rules
  function automatic void predict(decoder_case c);
    bit pushed[32];
    bit popped[32];
    int start[32];
    int slot_number[3];

    c.total   = 0;
    c.emitted = '0;
    for (int s = 0; s < 32; s++) begin
      tb_slot_t slot = c.emit_program.slots[s];
      bit valid = c.bitmap[slot.index];
      c.emitted[s] = c.prog_ok && (valid || slot.push) && !slot.pop;
      pushed[s] = slot.push && !slot.pop && !valid;
      popped[s] = slot.pop && !slot.push && valid;
      start[s] = c.total;
      if (c.emitted[s]) c.total += int'(slot.len);
    end

    slot_number[GROWTH_IP4A] = int'(c.emit_program.policy.ip4a_slot);
    slot_number[GROWTH_IP4B] = int'(c.emit_program.policy.ip4b_slot);
    slot_number[GROWTH_UDP]  = int'(c.emit_program.policy.udp_slot);
    foreach (slot_number[g]) begin
      c.growth[g] = 0;
      for (int t = slot_number[g] + 1; t < 32; t++) begin
        if (pushed[t]) c.growth[g] += int'(c.emit_program.slots[t].len);
        if (popped[t]) c.growth[g] -= int'(c.emit_program.slots[t].len);
      end
    end

    c.map_emitted = '0;
    for (int s = 0; s < 32; s++) begin
      c.map_emitted[s] = c.emitted[s] && start[s] < 192;
      c.offset[s] = start[s];
      c.delta[s] = (int'(c.emit_program.slots[s].base) - start[s]) & 255;
    end
    c.hdr_over = c.total > 192;
    c.hdr_len  = c.hdr_over ? 192 : c.total;
  endfunction

  // Pack a emit_program into the table word
  function automatic prog_t pack(gdp_program emit_program);
    prog_t word;
    for (int s = 0; s < 32; s++) begin
      word.slots[s].index = emit_program.slots[s].index;
      word.slots[s].push = emit_program.slots[s].push;
      word.slots[s].pop = emit_program.slots[s].pop;
      word.slots[s].base = emit_program.slots[s].base;
      word.slots[s].len_m1 = 6'(emit_program.slots[s].len - 1);
    end
    word.policy = '0;
    word.policy.ip4a_slot = emit_program.policy.ip4a_slot;
    word.policy.ip4a_csum = emit_program.policy.ip4a_csum;
    word.policy.ip4a_len = emit_program.policy.ip4a_len;
    word.policy.ip4b_slot = emit_program.policy.ip4b_slot;
    word.policy.ip4b_csum = emit_program.policy.ip4b_csum;
    word.policy.ip4b_len = emit_program.policy.ip4b_len;
    word.policy.udp_slot = emit_program.policy.udp_slot;
    word.policy.udp_csum = emit_program.policy.udp_csum;
    word.policy.udp_len = emit_program.policy.udp_len;
    word.policy.ph_slot = emit_program.policy.ph_slot;
    word.policy.ph_ipv6 = emit_program.policy.ph_ipv6;
    word.policy.tunnel = emit_program.policy.tunnel;
    return word;
  endfunction

  function automatic bit [31:0] random_word();
    return $urandom();
  endfunction

  // Set one slot
  function automatic void set_slot(gdp_program emit_program, int s, int index, bit push, bit pop,
                                   int base, int len);
    emit_program.slots[s].index = 5'(index);
    emit_program.slots[s].push  = push;
    emit_program.slots[s].pop   = pop;
    emit_program.slots[s].base  = 8'(base);
    emit_program.slots[s].len   = 7'(len);
  endfunction

  function automatic int random_len();
    int pick = $urandom_range(0, 99);
    if (pick < 25) return 64;
    if (pick < 50) return $urandom_range(1, 8);
    return $urandom_range(1, 64);
  endfunction

  function automatic void random_policy(gdp_program emit_program);
    emit_program.policy.ip4a_slot = 5'($urandom_range(0, 31));
    emit_program.policy.ip4b_slot = 5'($urandom_range(0, 31));
    emit_program.policy.udp_slot = 5'($urandom_range(0, 31));
    emit_program.policy.ph_slot = 5'($urandom_range(0, 31));
    emit_program.policy.ip4a_csum = 1'($urandom_range(0, 1));
    emit_program.policy.ip4a_len = 1'($urandom_range(0, 1));
    emit_program.policy.ip4b_csum = 1'($urandom_range(0, 1));
    emit_program.policy.ip4b_len = 1'($urandom_range(0, 1));
    emit_program.policy.udp_csum = 1'($urandom_range(0, 1));
    emit_program.policy.udp_len = 1'($urandom_range(0, 1));
    emit_program.policy.ph_ipv6 = 1'($urandom_range(0, 1));
    emit_program.policy.tunnel = 1'($urandom_range(0, 1));
  endfunction

  // Draw a emit_program of one of three shapes
  function automatic gdp_program random_program();
    gdp_program emit_program = new();
    int shape = $urandom_range(0, 2);
    for (int s = 0; s < 32; s++) begin
      int kind = $urandom_range(0, 99);
      int len = random_len();
      int unused_percent = (shape == 0) ? 10 : (shape == 1) ? 70 : 20;
      if (shape == 2) len = $urandom_range(1, 12);
      if (kind < unused_percent) begin
        set_slot(emit_program, s, $urandom_range(0, 31), 1'b1, 1'b1, $urandom_range(0, 255), len);
      end else if (kind < unused_percent + 15) begin
        set_slot(emit_program, s, $urandom_range(0, 31), 1'b1, 1'b0, $urandom_range(0, 255), len);
      end else if (kind < unused_percent + 25) begin
        set_slot(emit_program, s, $urandom_range(0, 31), 1'b0, 1'b1, $urandom_range(0, 255), len);
      end else begin
        set_slot(emit_program, s, $urandom_range(0, 31), 1'b0, 1'b0, $urandom_range(0, 255), len);
      end
    end
    random_policy(emit_program);
    return emit_program;
  endfunction

  function automatic bit [31:0] random_bitmap();
    case ($urandom_range(
        0, 5
    ))
      0: return '0;
      1: return '1;
      2: return random_word() & random_word();
      3: return random_word() | random_word();
      default: return random_word();
    endcase
  endfunction

  function automatic void add_case(string name, gdp_program emit_program, bit [31:0] valid,
                                   bit program_ok);
    decoder_case c = new(name, emit_program, valid, program_ok);
    c.id = num_cases;
    num_cases++;
    predict(c);
    pending.push_back(c);

    // Count the corners this case reaches
    if (c.hdr_over) tally["hdr_over"]++;
    if (c.total == 192) tally["hdr_192"]++;
    if (c.total == 193) tally["hdr_193"]++;
    if (!c.prog_ok) tally["prog_off"]++;
    if (c.emitted != c.map_emitted) tally["slot_past_cut"]++;
    foreach (c.growth[g]) begin
      if (c.growth[g] < 0) tally["growth_negative"]++;
      if (c.growth[g] > 0) tally["growth_positive"]++;
    end
  endfunction

  // Program of plain slots with the given lengths, indices 0 upwards, rest unused
  function automatic gdp_program plain_program(int lens[$]);
    gdp_program emit_program = new();
    foreach (lens[s]) set_slot(emit_program, s, s, 1'b0, 1'b0, 7 * s, lens[s]);
    return emit_program;
  endfunction

  // Push or pop all 32 slots at 64 bytes, with IP4A on slot 0
  function automatic void add_growth_case(string name, bit push, int ip4b_slot, int udp_slot);
    gdp_program emit_program = new();
    for (int s = 0; s < 32; s++) set_slot(emit_program, s, s, push, !push, s, 64);
    emit_program.policy.ip4a_slot = 5'd0;
    emit_program.policy.ip4b_slot = 5'(ip4b_slot);
    emit_program.policy.udp_slot  = 5'(udp_slot);
    add_case(name, emit_program, {32{!push}}, 1'b1);
  endfunction

  // Queue the directed cases
  task automatic add_directed();
    gdp_program emit_program;

    for (int n = 0; n < 20; n++) begin
      add_case("all_invalid", random_program(), '0, 1'b1);
    end

    emit_program = new();
    for (int s = 0; s < 32; s++) set_slot(emit_program, s, s, 1'b0, 1'b0, 160 + s, 64);
    random_policy(emit_program);
    add_case("all_emitted_64", emit_program, '1, 1'b1);

    add_case("hdr_192", plain_program('{64, 64, 64}), '1, 1'b1);
    add_case("hdr_192_last_byte", plain_program('{64, 64, 63, 1}), '1, 1'b1);
    add_case("hdr_192_small", plain_program('{20, 20, 40, 40, 8, 64}), '1, 1'b1);
    add_case("hdr_193", plain_program('{64, 64, 64, 1}), '1, 1'b1);
    add_case("hdr_193_straddle", plain_program('{64, 64, 63, 2}), '1, 1'b1);
    add_case("hdr_191", plain_program('{64, 64, 63}), '1, 1'b1);

    // Reach 192 and 193 with every slot emitted
    emit_program = new();
    for (int s = 0; s < 32; s++) set_slot(emit_program, s, s, 1'b0, 1'b0, s, 6);
    add_case("hdr_192_all_slots", emit_program, '1, 1'b1);
    emit_program = new();
    for (int s = 0; s < 31; s++) set_slot(emit_program, s, s, 1'b0, 1'b0, s, 6);
    set_slot(emit_program, 31, 31, 1'b0, 1'b0, 31, 7);
    add_case("hdr_193_all_slots", emit_program, '1, 1'b1);

    for (int n = 0; n < 20; n++) begin
      add_case("prog_off", random_program(), random_bitmap(), 1'b0);
    end

    // Unused slots that point at valid headers
    for (int n = 0; n < 20; n++) begin
      bit [31:0] valid = random_word() | 32'h0000_00ff;
      emit_program = random_program();
      for (int s = 0; s < 32; s += 2) begin
        set_slot(emit_program, s, $urandom_range(0, 7), 1'b1, 1'b1, $urandom_range(0, 255), 64);
      end
      add_case("unused_on_valid", emit_program, valid, 1'b1);
    end

    // Pushes and pops next to each growth slot
    for (int n = 0; n < 60; n++) begin
      int named[3];
      emit_program = new();
      for (int s = 0; s < 32; s++)
      set_slot(emit_program, s, s, 1'b0, 1'b0, s, $urandom_range(1, 12));
      random_policy(emit_program);
      named[0] = (n < 32) ? n : $urandom_range(0, 31);
      named[1] = $urandom_range(0, 31);
      named[2] = $urandom_range(0, 31);
      emit_program.policy.ip4a_slot = 5'(named[0]);
      emit_program.policy.ip4b_slot = 5'(named[1]);
      emit_program.policy.udp_slot = 5'(named[2]);
      foreach (named[g]) begin
        for (int s = named[g] - 1; s <= named[g] + 1; s++) begin
          if (s >= 0 && s < 32) begin
            bit push = 1'($urandom_range(0, 1));
            set_slot(emit_program, s, s, push, !push, s, random_len());
          end
        end
      end
      add_case("around_policy", emit_program, random_word(), 1'b1);
    end

    // Largest growth each way
    add_growth_case("growth_max", 1'b1, 30, 31);
    add_growth_case("growth_min", 1'b0, 1, 16);

    // Base below offset, so delta wraps
    emit_program = plain_program('{64, 50, 40, 30});
    emit_program.slots[1].base = 8'd0;
    emit_program.slots[2].base = 8'd10;
    emit_program.slots[3].base = 8'd224;
    add_case("delta_wrap", emit_program, '1, 1'b1);
  endtask

  // Compare the outputs of every occupied stage
  function automatic void report(decoder_case c, string field, string expected, string seen);
    c.failed = 1'b1;
    if (num_reports < MAX_REPORTS) begin
      $display("MISMATCH case %0d (%s) cycle %0d: %s expected %s seen %s", c.id, c.name, cycle,
               field, expected, seen);
    end
    num_reports++;
  endfunction

  function automatic void check_outputs();
    decoder_case c;
    int seen_growth[3];

    c = stage[2];
    if (c != null && emitted_p2 !== c.emitted) begin
      report(c, "emitted_p2", $sformatf("%08h", c.emitted), $sformatf("%08h", emitted_p2));
    end

    c = stage[4];
    if (c != null) begin
      seen_growth[GROWTH_IP4A] = int'(growth_ip4a);
      seen_growth[GROWTH_IP4B] = int'(growth_ip4b);
      seen_growth[GROWTH_UDP]  = int'(growth_udp);
      foreach (seen_growth[g]) begin
        if ($isunknown(
                {growth_ip4a, growth_ip4b, growth_udp}
            ) || seen_growth[g] != c.growth[g]) begin
          report(c, $sformatf("growth[%0d]", g), $sformatf("%0d", c.growth[g]), $sformatf(
                 "%0d", seen_growth[g]));
        end
      end
    end

    c = stage[HEAD_STAGE];
    if (c != null) begin
      if (map.emitted !== c.map_emitted) begin
        report(c, "map.emitted", $sformatf("%08h", c.map_emitted), $sformatf("%08h", map.emitted));
      end
      for (int s = 0; s < 32; s++) begin
        if (c.map_emitted[s] && map.offset[s] !== 8'(c.offset[s])) begin
          report(c, $sformatf("map.offset[%0d]", s), $sformatf("%0d", c.offset[s]), $sformatf(
                 "%0d", map.offset[s]));
        end
        if (c.map_emitted[s] && map.delta[s] !== 8'(c.delta[s])) begin
          report(c, $sformatf("map.delta[%0d]", s), $sformatf("%0d", c.delta[s]), $sformatf(
                 "%0d", map.delta[s]));
        end
      end
      if (map.hdr_len !== 8'(c.hdr_len)) begin
        report(c, "map.hdr_len", $sformatf("%0d", c.hdr_len), $sformatf("%0d", map.hdr_len));
      end
      if (hdr_over !== c.hdr_over) begin
        report(c, "hdr_over", $sformatf("%0d", c.hdr_over), $sformatf("%0d", hdr_over));
      end
    end
  endfunction

  // Drive stage 1 from its packet, or with noise when it is empty
  function automatic void drive_stage1();
    decoder_case c = stage[1];
    if (c != null) begin
      prog = pack(c.emit_program);
      bitmap = c.bitmap;
      prog_ok = c.prog_ok;
    end else begin
      logic [NOISE_WORDS*32-1:0] noise;
      for (int w = 0; w < NOISE_WORDS; w++) noise[w*32+:32] = random_word();
      prog = prog_t'(noise[$bits(prog_t)-1:0]);
      bitmap = random_word();
      prog_ok = 1'($urandom_range(0, 1));
    end
  endfunction

  function automatic void retire(decoder_case c);
    if (c.failed) num_failed++;
    else num_passed++;
    if ((num_passed + num_failed) % 1000 == 0) begin
      $display("  %0d of %0d packets checked, %0d failed", num_passed + num_failed, num_cases,
               num_failed);
    end
  endfunction

  function automatic bit pipeline_empty();
    for (int k = 1; k <= HEAD_STAGE; k++) begin
      if (stage[k] != null) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Make sure every corner was reached
  function automatic int count_holes();
    string corners[$] = '{
        "hdr_over",
        "hdr_192",
        "hdr_193",
        "prog_off",
        "slot_past_cut",
        "growth_negative",
        "growth_positive",
        "held_in_stall"
    };
    int holes = 0;
    foreach (corners[n]) begin
      int hits = tally.exists(corners[n]) ? tally[corners[n]] : 0;
      $display("  corner %-16s %0d", corners[n], hits);
      if (hits == 0) begin
        $display("ERROR: corner %s never reached", corners[n]);
        holes++;
      end
    end
    return holes;
  endfunction

  initial begin
    int stall_left;

    void'($urandom(SEED));
    advance = 1'b0;
    prog = '0;
    bitmap = '0;
    prog_ok = 1'b0;
    for (int k = 1; k <= HEAD_STAGE; k++) stage[k] = null;

    $display("tb_decoder: seed %0d", SEED);
    add_directed();
    $display("tb_decoder: %0d directed cases queued", num_cases);
    for (int n = 0; n < NUM_RANDOM; n++) begin
      add_case("random", random_program(), random_bitmap(), $urandom_range(0, 15) != 0);
    end
    $display("tb_decoder: %0d random cases queued", NUM_RANDOM);

    // Run until every case has left the head
    stall_left = 0;
    while ((pending.size() != 0 || !pipeline_empty()) && cycle < TIMEOUT_CYCLES) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      drive_stage1();

      if (stall_left > 0) begin
        stall_left--;
        advance = 1'b0;
      end else if ($urandom_range(0, 199) == 0) begin
        stall_left = $urandom_range(5, 40);
        advance = 1'b0;
      end else begin
        advance = $urandom_range(0, 99) < ADVANCE_PERCENT;
      end

      if (!advance && !pipeline_empty()) tally["held_in_stall"]++;

      @(posedge clk);
      if (advance) begin
        if (stage[HEAD_STAGE] != null) retire(stage[HEAD_STAGE]);
        for (int k = HEAD_STAGE; k > 1; k--) stage[k] = stage[k-1];
        stage[1] = null;
        if (pending.size() != 0 && $urandom_range(0, 99) < FIRE_PERCENT) begin
          stage[1] = pending.pop_front();
        end
      end
    end

    // Count cases that never reached the head as failures
    if (num_passed + num_failed != num_cases) begin
      $display("ERROR: timeout after %0d cycles, %0d cases not checked", cycle,
               num_cases - num_passed - num_failed);
      num_failed += num_cases - num_passed - num_failed;
    end

    $display("tb_decoder: %0d cycles, %0d mismatches", cycle, num_reports);
    num_failed += count_holes();
    $display("%0d passed, %0d failed", num_passed, num_failed);
    if (num_failed != 0) $fatal(1, "tb_decoder failed");
    $finish;
  end

endmodule
