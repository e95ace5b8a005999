// Match unit testbench

module tb_match;
  import gdp_pkg::*;
  import gdp_ma_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTS = 20;
  localparam int DRAIN_BASE = 2000;
  localparam int DRAIN_PER_ITEM = 40;
  localparam int STALL_MAX = 3;
  localparam int RANDOM_SLOTS = 4000;
  localparam int KEY_POOL = 24;

  // Stall plans of the lookup pairs cover the later slot's cycles 3 to 6
  localparam int PLAN_FIRST = CYC_ROW_READ;
  localparam int PLAN_LEN = 4;

  // One slot with its stimulus and expected lookup result
  class slot_c;
    int                                 id;
    slot_kind_e                         kind;
    logic                               bank;
    logic                               apply;
    logic [KEY_W-1:0]                   key;
    logic [NUM_WAYS-1:0][ROW_IDX_W-1:0] hash;
    int                                 gap;
    int                                 stall_at     [LAST_CYC+1];
    bit                                 looked;
    logic [ACTION_IDX_W-1:0]            action;
    logic [DATA_W-1:0]                  data;
    bit                                 hit;
    bit                                 dup;
    int                                 hits_seen;
    int                                 misses_seen;
    int                                 dups_seen;

    function new(int number);
      id = number;
      kind = SLOT_PHV;
      bank = 1'b0;
      apply = 1'b1;
      gap = SLOT_GAP;
      looked = 1'b0;
      hits_seen = 0;
      misses_seen = 0;
      dups_seen = 0;
      foreach (stall_at[p]) stall_at[p] = 0;
    endfunction

    function bit lookup();
      return (kind == SLOT_PHV) && apply;
    endfunction
  endclass

  // One row COMMIT or READBACK, raised at a cycle or when a slot reaches a cycle
  class request_c;
    bit                     readback;
    bit                     way;
    logic [ROW_IDX_W-1:0]   index;
    row_t                   entry;
    logic [NUM_BANKS-1:0]   valid;
    slot_c                  trigger;
    int                     trigger_pos;
    longint                 done_cycle;
  endclass

  logic                                          clk = 1'b0;
  logic                                          rst_n = 1'b0;
  logic                                          advance;
  gdp_ma_pkg::slot_t [LAST_CYC:0]                slot;
  ma_cfg_t           [NUM_BANKS-1:0]             cfg;
  logic              [KEY_W-1:0]                 match_key;
  logic              [NUM_WAYS-1:0][ROW_IDX_W-1:0] row_hash;
  logic                                          row_req;
  logic                                          row_readback;
  logic                                          row_way;
  logic              [ROW_IDX_W-1:0]             row_index;
  row_t                                          row_entry;
  logic              [NUM_BANKS-1:0]             row_valid;
  logic                                          row_done;
  row_t                                          row_rd_entry;
  logic              [NUM_BANKS-1:0]             row_rd_valid;
  logic              [ACTION_IDX_W-1:0]          action;
  logic              [DATA_W-1:0]                action_data;
  logic                                          ev_hit;
  logic                                          ev_miss;
  logic                                          ev_dup_hit;

  // Pipeline and stimulus
  slot_c                                         pipe         [LAST_CYC+1];
  slot_c                                         wait_q       [$];
  request_c                                      req_q        [$];
  request_c                                      req_cur;
  bit                                            req_on = 1'b0;
  longint                                        req_free = 0;
  longint                                        cycle = 0;
  int                                            moves = 100;
  int                                            next_id = 0;
  int                                            stall_percent = 0;
  int                                            cfg_per_mille = 0;
  ma_cfg_t                                       cfg_r        [NUM_BANKS];

  // Table model
  row_t                                          rows         [NUM_WAYS][NUM_ROWS];
  logic              [NUM_BANKS-1:0]             valid        [NUM_WAYS][NUM_ROWS];
  bit                                            known        [NUM_WAYS][NUM_ROWS];
  logic              [KEY_W-1:0]                 keys         [KEY_POOL];

  // Readback due in the next cycle
  bit                                            rd_due = 1'b0;
  row_t                                          rd_entry;
  logic              [NUM_BANKS-1:0]             rd_valid;
  bit                                            rd_known;
  request_c                                      rd_req;

  // Results
  int                                            errors;
  int                                            reports;
  int                                            num_passed = 0;
  int                                            num_failed = 0;
  int                                            deferred = 0;
  int                                            lookups = 0;
  int                                            hits = 0;
  int                                            dups = 0;

  gdp_ma_match dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_test_enable (1'b0),
      .i_advance     (advance),
      .i_slot        (slot),
      .i_cfg         (cfg),
      .i_match_key   (match_key),
      .i_row_hash    (row_hash),
      .i_row_req     (row_req),
      .i_row_readback(row_readback),
      .i_row_way     (row_way),
      .i_row_index   (row_index),
      .i_row_entry   (row_entry),
      .i_row_valid   (row_valid),
      .o_row_done    (row_done),
      .o_row_rd_entry(row_rd_entry),
      .o_row_rd_valid(row_rd_valid),
      .o_action      (action),
      .o_action_data (action_data),
      .o_ev_hit      (ev_hit),
      .o_ev_miss     (ev_miss),
      .o_ev_dup_hit  (ev_dup_hit)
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

  function automatic logic [KEY_W-1:0] random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Row hash, a CRC-8 over the key bytes, most significant bit first
  function automatic logic [ROW_IDX_W-1:0] row_crc(logic [KEY_W-1:0] key, logic [7:0] poly);
    logic [7:0] crc = '0;
    for (int b = KEY_W - 1; b >= 0; b--) begin
      logic feedback = crc[7] ^ key[b];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc ^= poly;
    end
    return crc;
  endfunction

  function automatic logic [ROW_IDX_W-1:0] hash_of(logic [KEY_W-1:0] key, int way);
    return row_crc(key, way ? ROW_POLY_B : ROW_POLY_A);
  endfunction

  function automatic string describe(slot_c s);
    if (s.kind != SLOT_PHV) return $sformatf("slot %0d (register access)", s.id);
    return $sformatf("slot %0d (bank %0d, key %h, rows %02h/%02h)", s.id, s.bank, s.key,
                     s.hash[0], s.hash[1]);
  endfunction

  function automatic string outcome(slot_c s);
    if (s.dup) return "hit in both ways";
    if (s.hit) return "hit";
    return "miss";
  endfunction

  function automatic bit pipe_busy();
    foreach (pipe[p]) if (pipe[p] != null) return 1'b1;
    return 1'b0;
  endfunction

  // Model of one lookup as the ways stand at its read
  function automatic void model_lookup(slot_c s);
    bit hit_a = valid[0][s.hash[0]][s.bank] && rows[0][s.hash[0]].key == s.key;
    bit hit_b = valid[1][s.hash[1]][s.bank] && rows[1][s.hash[1]].key == s.key;
    s.looked = 1'b1;
    s.hit = hit_a || hit_b;
    s.dup = hit_a && hit_b;
    if (hit_a) begin
      s.action = rows[0][s.hash[0]].action;
      s.data   = rows[0][s.hash[0]].data;
    end else if (hit_b) begin
      s.action = rows[1][s.hash[1]].action;
      s.data   = rows[1][s.hash[1]].data;
    end else begin
      s.action = cfg_r[s.bank].default_action;
      s.data   = cfg_r[s.bank].default_data;
    end
    lookups++;
    if (s.hit) hits++;
    if (s.dup) dups++;
  endfunction

  // Take a request at its done pulse
  function automatic void take_request(request_c r);
    r.done_cycle = cycle;
    if (r.readback) begin
      rd_due   = 1'b1;
      rd_entry = rows[r.way][r.index];
      rd_valid = valid[r.way][r.index];
      rd_known = known[r.way][r.index];
      rd_req   = r;
    end else begin
      rows[r.way][r.index]  = r.entry;
      valid[r.way][r.index] = r.valid;
      known[r.way][r.index] = 1'b1;
    end
  endfunction

  // Check the outputs at the edge
  function automatic void check_cycle();
    slot_c reader = pipe[CYC_ROW_READ];
    slot_c result = (pipe[CYC_ACTION_READ] != null) ? pipe[CYC_ACTION_READ] : pipe[CYC_ARRAY_READ];
    slot_c counted = (pipe[CYC_COMPARE] != null) ? pipe[CYC_COMPARE] : pipe[CYC_ACTION_READ];
    slot_c leaving = pipe[CYC_ACTION_READ];
    bit    lookup_read = advance && reader != null && reader.lookup();
    bit    slot_read = advance && reader != null;

    if (lookup_read) model_lookup(reader);

    // Check the READBACK data one cycle after the done pulse
    if (rd_due) begin
      if (row_rd_valid !== rd_valid) begin
        fail($sformatf("READBACK way %0d row %02h: o_row_rd_valid %b, expected %b", rd_req.way,
                       rd_req.index, row_rd_valid, rd_valid));
      end
      if (rd_known && row_rd_entry !== rd_entry) begin
        fail($sformatf("READBACK way %0d row %02h: o_row_rd_entry %h, expected %h", rd_req.way,
                       rd_req.index, row_rd_entry, rd_entry));
      end
      rd_due = 1'b0;
    end

    // Expect the done pulse in the first cycle in which no lookup reads
    if (req_on) begin
      if (row_done === 1'b1) begin
        if (lookup_read) fail($sformatf("o_row_done while %s reads", describe(reader)));
        take_request(req_cur);
        req_free = cycle + 2;
        req_cur = null;
      end else if (!slot_read) begin
        fail($sformatf("o_row_done %b in a cycle with no read (READBACK %b way %0d row %02h)",
                       row_done, req_cur.readback, req_cur.way, req_cur.index));
      end else if (!lookup_read) begin
        // Allow a unit that also reads for bypassed PHVs and register accesses, and count it
        deferred++;
      end
    end else if (row_done !== 1'b0) begin
      fail($sformatf("o_row_done %b with no request", row_done));
    end

    // Check the action number and data in cycles 5 and 6
    if (result != null && result.lookup()) begin
      if (action !== result.action || action_data !== result.data) begin
        fail($sformatf("%s: o_action %h data %h, expected %h data %h (%s)", describe(result),
                       action, action_data, result.action, result.data, outcome(result)));
      end
    end

    // Count the events while the lookup is in cycle 4 or 5
    if (ev_hit !== 1'b0 || ev_miss !== 1'b0 || ev_dup_hit !== 1'b0) begin
      if (counted == null || !counted.lookup()) begin
        fail($sformatf("event pulse hit %b miss %b dup %b with no lookup in cycle 4 or 5", ev_hit,
                       ev_miss, ev_dup_hit));
      end else begin
        counted.hits_seen += (ev_hit === 1'b1);
        counted.misses_seen += (ev_miss === 1'b1);
        counted.dups_seen += (ev_dup_hit === 1'b1);
      end
    end
    if (advance && leaving != null && leaving.lookup()) begin
      if (leaving.hits_seen != int'(leaving.hit) || leaving.misses_seen != int'(!leaving.hit) ||
          leaving.dups_seen != int'(leaving.dup)) begin
        fail($sformatf("%s: events hit %0d miss %0d dup %0d, expected %0d %0d %0d",
                       describe(leaving), leaving.hits_seen, leaving.misses_seen,
                       leaving.dups_seen, leaving.hit, !leaving.hit, leaving.dup));
      end
    end
  endfunction

  // Move the slots and admit the next one
  function automatic void move_pipe();
    bit free;
    if (!advance) return;
    free = (pipe[CYC_ADMIT] == null);
    for (int p = LAST_CYC; p > 0; p--) pipe[p] = pipe[p-1];
    pipe[CYC_ADMIT] = null;
    moves++;
    if (free && wait_q.size() > 0 && moves >= wait_q[0].gap) begin
      pipe[CYC_ADMIT] = wait_q.pop_front();
      moves = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      check_cycle();
      move_pipe();
    end
    cycle++;
  end

  function automatic bit bank_in_flight(int bank);
    foreach (pipe[p]) if (pipe[p] != null && pipe[p].bank == bank) return 1'b1;
    return 1'b0;
  endfunction

  function automatic ma_cfg_t random_cfg();
    ma_cfg_t value;
    value = ma_cfg_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                       $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    return value;
  endfunction

  // Drive the inputs for the next edge
  always @(negedge clk) begin
    slot_c    keyed;
    request_c next;
    bit       go;
    bit       start;

    // Pick the stall
    go = 1'b1;
    for (int p = 0; p <= LAST_CYC; p++) begin
      if (go && pipe[p] != null && pipe[p].stall_at[p] > 0) begin
        pipe[p].stall_at[p]--;
        go = 1'b0;
      end
    end
    if (go && stall_percent > 0 && $urandom_range(99) < stall_percent) go = 1'b0;
    advance = go;

    // Build the slot vector
    for (int p = 0; p <= LAST_CYC; p++) begin
      slot[p] = gdp_ma_pkg::slot_t'(5'($urandom()));
      slot[p].valid = 1'b0;
      if (pipe[p] != null) begin
        slot[p].valid = 1'b1;
        slot[p].kind  = pipe[p].kind;
        slot[p].bank  = pipe[p].bank;
        slot[p].apply = pipe[p].apply;
      end
    end

    // Drive the key in cycles 3 and 4 and the row hashes in cycle 3
    keyed = (pipe[3] != null) ? pipe[3] : pipe[4];
    match_key = random_key();
    row_hash = 16'($urandom());
    if (keyed != null && keyed.kind == SLOT_PHV) match_key = keyed.key;
    if (pipe[3] != null && pipe[3].kind == SLOT_PHV) row_hash = pipe[3].hash;

    // Change a bank with no slot of its own in flight
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (cfg_per_mille > 0 && $urandom_range(999) < cfg_per_mille && !bank_in_flight(b)) begin
        cfg_r[b] = random_cfg();
      end
      cfg[b] = cfg_r[b];
    end

    // Raise the next row request, hold it until the done pulse, then drop it
    if (req_cur == null && req_q.size() > 0 && cycle >= req_free && rst_n) begin
      next  = req_q[0];
      start = (next.trigger == null);
      if (next.trigger != null && next.trigger_pos >= 0) begin
        start = (pipe[next.trigger_pos] == next.trigger);
      end
      if (start) req_cur = req_q.pop_front();
    end
    req_on = (req_cur != null);
    row_req = req_on;
    row_readback = 1'($urandom());
    row_way = 1'($urandom());
    row_index = 8'($urandom());
    row_entry = row_t'({random_key(), $urandom(), 4'($urandom())});
    row_valid = 2'($urandom());
    if (req_on) begin
      row_readback = req_cur.readback;
      row_way = req_cur.way;
      row_index = req_cur.index;
      row_entry = req_cur.entry;
      row_valid = req_cur.valid;
    end
  end

  // Queue a lookup at the key's own rows
  function automatic slot_c queue_lookup(logic [KEY_W-1:0] key, bit bank, int gap = SLOT_GAP);
    slot_c s = new(next_id++);
    s.key = key;
    s.bank = bank;
    s.hash[0] = hash_of(key, 0);
    s.hash[1] = hash_of(key, 1);
    s.gap = gap;
    wait_q.push_back(s);
    return s;
  endfunction

  function automatic slot_c queue_other(int kind, int gap = SLOT_GAP);
    slot_c s = new(next_id++);
    s.kind = slot_kind_e'(kind);
    s.bank = 1'($urandom());
    s.apply = (kind == SLOT_PHV) ? 1'b0 : 1'($urandom());
    s.key = random_key();
    s.hash = 16'($urandom());
    s.gap = gap;
    wait_q.push_back(s);
    return s;
  endfunction

  function automatic request_c queue_commit(bit way, logic [ROW_IDX_W-1:0] index,
                                            logic [KEY_W-1:0] key, logic [NUM_BANKS-1:0] banks,
                                            slot_c trigger = null, int trigger_pos = -1);
    request_c r = new();
    r.readback = 1'b0;
    r.way = way;
    r.index = index;
    r.entry.key = key;
    r.entry.action = 4'($urandom());
    r.entry.data = $urandom();
    r.valid = banks;
    r.trigger = trigger;
    r.trigger_pos = trigger_pos;
    req_q.push_back(r);
    return r;
  endfunction

  function automatic request_c queue_readback(bit way, logic [ROW_IDX_W-1:0] index,
                                              slot_c trigger = null, int trigger_pos = -1);
    request_c r = new();
    r.readback = 1'b1;
    r.way = way;
    r.index = index;
    r.entry = row_t'({random_key(), $urandom(), 4'($urandom())});
    r.valid = 2'($urandom());
    r.trigger = trigger;
    r.trigger_pos = trigger_pos;
    req_q.push_back(r);
    return r;
  endfunction

  // Put a key in its own row of a way
  function automatic request_c place(logic [KEY_W-1:0] key, bit way, logic [NUM_BANKS-1:0] banks);
    return queue_commit(way, hash_of(key, way), key, banks);
  endfunction

  // Run the requests first, then the slots, or both together
  task automatic drain();
    longint limit = cycle + DRAIN_BASE + DRAIN_PER_ITEM * (wait_q.size() + req_q.size());
    while ((wait_q.size() > 0 || pipe_busy() || req_q.size() > 0 || req_cur != null || rd_due) &&
           cycle < limit) begin
      @(posedge clk);
    end
    if (cycle >= limit) begin
      fail($sformatf("time-out with %0d slots and %0d requests waiting", wait_q.size(),
                     req_q.size()));
    end
    repeat (3) @(posedge clk);
    wait_q.delete();
    req_q.delete();
    req_cur = null;
    foreach (pipe[p]) pipe[p] = null;
  endtask

  task automatic begin_case(string name);
    $display("case %s", name);
    errors = 0;
    reports = 0;
    stall_percent = 0;
    cfg_per_mille = 0;
    @(negedge clk);
  endtask

  task automatic end_case(string name);
    drain();
    stall_percent = 0;
    cfg_per_mille = 0;
    if (errors == 0) begin
      num_passed++;
      $display("PASS %s", name);
    end else begin
      num_failed++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
  endtask

  // Reset the unit, which clears the valid bits and keeps the rows
  task automatic reset_unit();
    rst_n = 1'b0;
    wait_q.delete();
    req_q.delete();
    req_cur = null;
    rd_due = 1'b0;
    foreach (pipe[p]) pipe[p] = null;
    repeat (3) @(negedge clk);
    foreach (valid[w, r]) valid[w][r] = '0;
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  function automatic void new_keys();
    foreach (keys[k]) keys[k] = random_key();
  endfunction

  // Read back every row of both ways
  function automatic void readback_all();
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int r = 0; r < NUM_ROWS; r++) void'(queue_readback(w, r));
    end
  endfunction

  // Nothing hits after reset, whatever the rows hold
  task automatic test_reset();
    begin_case("reset_misses");
    for (int k = 0; k < 40; k++) void'(queue_lookup(random_key(), k % 2));
    void'(queue_lookup('0, 0));
    void'(queue_lookup('1, 1));
    drain();
    readback_all();
    end_case("reset_misses");
  endtask

  // Rows found in each way, in both banks
  task automatic test_ways();
    for (int way = 0; way < NUM_WAYS; way++) begin
      string name = way ? "commit_find_way_b" : "commit_find_way_a";
      begin_case(name);
      new_keys();
      foreach (keys[k]) void'(place(keys[k], way, 2'b11));
      drain();
      foreach (keys[k]) begin
        void'(queue_lookup(keys[k], 0));
        void'(queue_lookup(keys[k], 1));
        void'(queue_lookup(keys[k] ^ (128'd1 << $urandom_range(127)), $urandom_range(1)));
      end
      drain();
      foreach (keys[k]) void'(queue_readback(way, hash_of(keys[k], way)));
      end_case(name);
    end
  endtask

  // Both ways hitting, and each bank's valid bits
  task automatic test_banks();
    logic [NUM_BANKS-1:0] pairs[8][2] = '{
        '{2'b11, 2'b11},
        '{2'b01, 2'b11},
        '{2'b10, 2'b11},
        '{2'b01, 2'b10},
        '{2'b10, 2'b01},
        '{2'b00, 2'b11},
        '{2'b11, 2'b00},
        '{2'b00, 2'b00}
    };
    begin_case("both_ways_and_banks");
    foreach (pairs[k]) begin
      logic [KEY_W-1:0] key = random_key();
      void'(place(key, 0, pairs[k][0]));
      void'(place(key, 1, pairs[k][1]));
      drain();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        slot_c s = queue_lookup(key, bank);
        drain();
        $display("    A valid %b, B valid %b, bank %0d: %s", pairs[k][0], pairs[k][1], bank,
                 outcome(s));
      end
    end
    end_case("both_ways_and_banks");
  endtask

  // Misses take each bank's default
  task automatic test_defaults();
    begin_case("miss_defaults");
    for (int round = 0; round < 4; round++) begin
      logic [KEY_W-1:0] key = random_key();
      cfg_r[0] = random_cfg();
      cfg_r[1] = random_cfg();
      cfg_r[1].default_action = ~cfg_r[0].default_action;
      void'(place(key, round % 2, 2'b01));
      drain();
      void'(queue_lookup(key, 1));
      void'(queue_lookup(key ^ 128'd1, 0));
      void'(queue_lookup(key ^ (128'd1 << 127), 0));
      void'(queue_lookup(random_key(), 0));
      void'(queue_lookup(random_key(), 1));
      void'(queue_lookup(key, 0));
      drain();
    end
    end_case("miss_defaults");
  endtask

  // A COMMIT to the row a lookup reads, in the cycle before or after the read or in a stall
  task automatic test_commit_near();
    string names[4] = '{"before the read", "after the read", "in a stall at cycle 3",
                        "in the cycle after a stall"};
    begin_case("commit_next_to_lookup");
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int timing = 0; timing < 4; timing++) begin
        for (int change = 0; change < 4; change++) begin
          logic [KEY_W-1:0] key = random_key();
          logic [KEY_W-1:0] stored = (change == 3) ? random_key() : key;
          logic [NUM_BANKS-1:0] banks = (change == 1) ? 2'b00 : 2'b11;
          bit bank = $urandom_range(1);
          slot_c s;
          request_c r;
          void'(place(key, way, (change == 2) ? 2'b00 : 2'b11));
          if (way) void'(place(key, 0, 2'b00));
          drain();
          s = queue_lookup(key, bank, 8);
          case (timing)
            0: r = queue_commit(way, hash_of(key, way), stored, banks, s, CYC_HASH);
            1: r = queue_commit(way, hash_of(key, way), stored, banks, s, CYC_ROW_READ);
            2: begin
              s.stall_at[CYC_ROW_READ] = $urandom_range(STALL_MAX, 1);
              r = queue_commit(way, hash_of(key, way), stored, banks, s, CYC_ROW_READ);
            end
            default: begin
              s.stall_at[CYC_HASH] = $urandom_range(STALL_MAX, 1);
              r = queue_commit(way, hash_of(key, way), stored, banks, s, CYC_HASH);
            end
          endcase
          if (change == 0) r.entry.key = key;
          drain();
          if (s.looked) begin
            $display("    way %0d, %s, change %0d: COMMIT in cycle %0d, lookup %s", way,
                     names[timing], change, r.done_cycle, outcome(s));
          end
        end
      end
    end
    end_case("commit_next_to_lookup");
  endtask

  // READBACK of committed rows, during traffic and after a reset
  task automatic test_readback();
    begin_case("readback");
    new_keys();
    foreach (keys[k]) void'(place(keys[k], k % 2, 2'($urandom())));
    drain();
    foreach (keys[k]) void'(queue_readback(k % 2, hash_of(keys[k], k % 2)));
    drain();
    stall_percent = 20;
    for (int k = 0; k < 200; k++) begin
      void'(queue_lookup(keys[$urandom_range(KEY_POOL-1)], $urandom_range(1)));
      if (k % 4 == 0) void'(queue_readback($urandom_range(1), 8'($urandom())));
    end
    drain();
    stall_percent = 0;
    reset_unit();
    foreach (keys[k]) void'(queue_readback(k % 2, hash_of(keys[k], k % 2)));
    foreach (keys[k]) void'(queue_lookup(keys[k], $urandom_range(1)));
    end_case("readback");
  endtask

  // Two lookups two cycles apart, every stall pattern at the later one's cycles 3 to 6
  task automatic test_stalls();
    int total = 1;
    begin_case("lookup_stalls");
    new_keys();
    for (int k = 0; k < KEY_POOL; k++) void'(place(keys[k], k % 2, 2'b11));
    drain();
    for (int p = 0; p < PLAN_LEN; p++) total *= (STALL_MAX + 1);
    for (int code = 0; code < total; code++) begin
      int rest = code;
      slot_c later;
      logic [KEY_W-1:0] key = keys[$urandom_range(KEY_POOL-1)];
      void'(queue_lookup(keys[$urandom_range(KEY_POOL-1)], $urandom_range(1), 8));
      if ($urandom_range(2) == 0) key = random_key();
      later = queue_lookup(key, $urandom_range(1));
      for (int p = 0; p < PLAN_LEN; p++) begin
        later.stall_at[PLAN_FIRST+p] = rest % (STALL_MAX + 1);
        rest /= (STALL_MAX + 1);
      end
      drain();
    end
    $display("    %0d stall patterns", total);
    end_case("lookup_stalls");
  endtask

  // Flips of one 16-bit key field whose CRC in a way is zero, at most four bits each
  function automatic void same_row_flips(int way, int field, output logic [15:0] flips[$]);
    logic [ROW_IDX_W-1:0] column[16];
    flips.delete();
    for (int b = 0; b < 16; b++) column[b] = hash_of(KEY_W'(1) << (16 * field + b), way);
    for (int value = 1; value < 65536; value++) begin
      logic [ROW_IDX_W-1:0] crc = '0;
      if ($countones(16'(value)) > 4) continue;
      for (int b = 0; b < 16; b++) if (value[b]) crc ^= column[b];
      if (crc == '0) flips.push_back(16'(value));
    end
  endfunction

  // Keys that read a stored key's row but differ from it in one bit or a few bits of a field
  task automatic test_near_keys();
    int one_bit = 0;
    int few_bits = 0;
    int weights[5] = '{default: 0};
    slot_c probe;
    slot_c other;
    slot_c found;
    begin_case("near_keys");
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int field = 0; field < KEY_W / 16; field++) begin
        logic [15:0] flips[$];

        // Store the key with one bit flipped in the row of the key itself
        for (int b = 0; b < 16; b++) begin
          logic [KEY_W-1:0] key = random_key();
          logic [KEY_W-1:0] stored = key ^ (KEY_W'(1) << (16 * field + b));
          void'(queue_commit(way, hash_of(key, way), stored, 2'b11));
          drain();
          probe = queue_lookup(key, $urandom_range(1));
          drain();
          if (!probe.looked || probe.hit) begin
            fail($sformatf("%s: not a one-bit miss", describe(probe)));
          end
          one_bit++;
        end

        // Look up keys of the stored key's own row, a few bits away
        same_row_flips(way, field, flips);
        if (flips.size() == 0) fail($sformatf("way %0d field %0d: no same-row flip", way, field));
        for (int pick = 0; pick < 3 && flips.size() > 0; pick++) begin
          logic [KEY_W-1:0] key = random_key();
          logic [15:0] flip = (pick == 0) ? flips[0] : flips[$urandom_range(flips.size()-1)];
          logic [KEY_W-1:0] near = key ^ (KEY_W'(flip) << (16 * field));
          if (hash_of(near, way) != hash_of(key, way)) begin
            fail($sformatf("way %0d field %0d: flip %h moves the row", way, field, flip));
          end
          void'(place(key, way, 2'b11));
          drain();
          probe = queue_lookup(near, 0);
          other = queue_lookup(near, 1);
          found = queue_lookup(key, $urandom_range(1));
          drain();
          if (!probe.looked || probe.hit || other.hit || !found.hit) begin
            fail($sformatf("%s: not a same-row miss next to a hit", describe(probe)));
          end
          few_bits++;
          weights[$countones(flip)]++;
        end
      end
    end
    $display("    %0d one-bit and %0d same-row keys (%0d of 2 bits, %0d of 3, %0d of 4)", one_bit,
             few_bits, weights[2], weights[3], weights[4]);
    end_case("near_keys");
  endtask

  // Random lookups, other slots, COMMITs, READBACKs, bank changes and stalls
  task automatic test_random(string name, int count, int stalls);
    begin_case(name);
    new_keys();
    stall_percent = stalls;
    cfg_per_mille = 20;
    for (int k = 0; k < count; k++) begin
      int pick = $urandom_range(99);
      int gap = ($urandom_range(99) < 70) ? SLOT_GAP : $urandom_range(SLOT_GAP + 4, SLOT_GAP + 1);
      if (pick < 10) begin
        void'(queue_other($urandom_range(2), gap));
      end else begin
        logic [KEY_W-1:0] key = ($urandom_range(99) < 85) ? keys[$urandom_range(KEY_POOL-1)] :
            random_key();
        void'(queue_lookup(key, $urandom_range(1), gap));
      end
      if ($urandom_range(99) < 15) begin
        int way = $urandom_range(1);
        logic [KEY_W-1:0] key = keys[$urandom_range(KEY_POOL-1)];
        if ($urandom_range(99) < 70) begin
          request_c r = place(key, way, 2'($urandom()));
          if ($urandom_range(99) < 20) r.entry.key = random_key();
          if ($urandom_range(99) < 10) r.index = 8'($urandom());
        end else begin
          void'(queue_readback(way, hash_of(key, way)));
        end
      end
    end
    end_case(name);
  endtask

  initial begin
    int unsigned seed;
    string group;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("GROUP=%s", group)) group = "all";
    void'($urandom(seed));
    $display("tb_match: seed %0d, group %s", seed, group);

    cfg_r[0] = random_cfg();
    cfg_r[1] = random_cfg();
    foreach (known[w, r]) known[w][r] = 1'b0;
    reset_unit();
    test_reset();

    if (group == "directed" || group == "all") begin
      test_ways();
      test_banks();
      test_defaults();
      test_commit_near();
      test_readback();
      test_stalls();
      test_near_keys();
    end

    if (group == "random" || group == "all") begin
      test_random("random_no_stall", RANDOM_SLOTS, 0);
      test_random("random_stall_20", RANDOM_SLOTS, 20);
      test_random("random_stall_60", RANDOM_SLOTS, 60);
    end

    $display("tb_match: %0d cycles, %0d lookups, %0d hits, %0d on both ways", cycle, lookups,
             hits, dups);
    $display("tb_match: %0d request cycles waited for a slot that does not look up", deferred);
    $display("%0d passed, %0d failed", num_passed, num_failed);
    if (num_failed != 0) $fatal(1, "tb_match failed");
    $finish;
  end

endmodule
