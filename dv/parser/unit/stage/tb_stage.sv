// Parse stage testbench

module tb_stage;
  import gdp_pkg::*;
  import gdp_prs_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned DRAIN_LIMIT = 5000;
  localparam int unsigned RANDOM_PACKETS = 6000;
  localparam int unsigned EPOCH_PACKETS = 400;
  localparam int unsigned NUM_GRAPH_STATES = 8;
  localparam int unsigned PRINT_LIMIT = 20;

  // A packet's turn ends its stay in extraction and checksum this many cycles later
  localparam int unsigned TAIL_CYCLES = 24;

  // Lookup k compares at the turn plus this base plus 2k, and the packet leaves stage 5 later
  localparam int unsigned X_COMPARE_BASE = 2;
  localparam int unsigned Y_COMPARE_BASE = 1;
  localparam int unsigned X_LEAVE = 21;
  localparam int unsigned Y_LEAVE = 20;

  localparam int unsigned CHANGED_ENTRY = 60;

  typedef logic [NUM_KEY_BYTES-1:0][KEY_OFF_W-1:0] offsets_t;

  // One cycle of a stall script: advance or stall, with or without a commit
  typedef struct {
    bit          advance;
    bit          commit;
    int unsigned index;
    entry_t      entry;
  } script_step_t;

  // One packet as the ingress hands it off, with its expected parse
  class packet_c;
    int unsigned                      id;
    string                            name;
    byte unsigned                     bytes         [WIN_BYTES];
    logic            [     WIN_W-1:0] bits;
    int unsigned                      pkt_len;
    bit                               longer;
    bit                               upstream;
    bit                               gen;
    logic            [   STATE_W-1:0] start_state;
    offsets_t                         start_off;
    logic            [PROG_IDX_W-1:0] prog;
    logic            [PROG_IDX_W-1:0] err_prog;
    int unsigned                      ready_cycle;

    // Turn and model state
    bit                               turn_y;
    longint unsigned                  turn;
    parse_t                           expect_state;
    bit                               left;

    // Intended outcome of a directed case, checked against the model
    int                               want_pos;
    int                               want_cause;
    int                               want_count;

    // Commit placed around one lookup
    bit                               sched_valid;
    int unsigned                      sched_lookup;
    int                               sched_shift;
    int unsigned                      sched_idx;
    entry_t                           sched_entry;

    // Stall script started around one lookup
    script_step_t                     script        [        $];
    int unsigned                      script_lookup;
    int                               script_shift;

    function new(string packet_name);
      name = packet_name;
      pkt_len = WIN_BYTES;
      longer = 1'b1;
      upstream = 1'b0;
      gen = 1'b0;
      start_state = '0;
      start_off = '0;
      prog = PROG_IDX_W'($urandom());
      err_prog = PROG_IDX_W'($urandom());
      ready_cycle = 0;
      want_pos = -1;
      want_cause = -1;
      want_count = -1;
      sched_valid = 1'b0;
      left = 1'b0;
      foreach (bytes[b]) bytes[b] = 8'($urandom_range(1, 127));
    endfunction

    // Zero the bytes past the packet and pack the window
    function void finish();
      for (int unsigned b = 0; b < WIN_BYTES; b++) begin
        if (!longer && b >= pkt_len) bytes[b] = 8'd0;
        bits[8*b+:8] = bytes[b];
      end
    endfunction

    function packet_c copy(string packet_name);
      packet_c other = new(packet_name);
      other.bytes = bytes;
      other.pkt_len = pkt_len;
      other.longer = longer;
      other.upstream = upstream;
      other.start_state = start_state;
      other.start_off = start_off;
      other.prog = prog;
      other.err_prog = err_prog;
      other.want_pos = want_pos;
      other.want_cause = want_cause;
      other.want_count = want_count;
      other.finish();
      return other;
    endfunction
  endclass

  typedef struct {
    int unsigned idx;
    entry_t      entry;
  } commit_req_t;

  typedef struct {
    longint unsigned at;
    int unsigned     idx;
    entry_t          entry;
  } sched_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic test_enable = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  // Pipeline control played by the testbench
  logic                                 advance = 1'b1;
  logic    [    PHASE_W-1:0]            phase = PH_X_WINDOW;
  logic    [    PHASE_W-1:0]            phase_next = PH_X_WINDOW;
  logic                                 start_gen = 1'b0;

  // Stage chain
  logic    [   NUM_STAGES:0][WIN_W-1:0] win_x;
  logic    [   NUM_STAGES:0][WIN_W-1:0] win_y;
  logic    [   NUM_STAGES:0]            win_x_valid;
  logic    [   NUM_STAGES:0]            win_y_valid;
  parse_t  [   NUM_STAGES:0]            chain;
  parse_t  [ NUM_STAGES-1:0]            state_x;
  logic    [      WIN_W-1:0]            ingress_win;
  logic                                 ingress_win_valid;
  parse_t                               ingress_init;
  logic    [ NUM_STAGES-1:0]            stage_busy;
  logic    [ NUM_STAGES-1:0]            stage_old_gen;

  // TCAM ports
  key_t    [ NUM_STAGES-1:0]            key;
  logic    [ NUM_STAGES-1:0]            hit;
  action_t [ NUM_STAGES-1:0]            action;
  logic                                 commit = 1'b0;
  logic    [ENTRY_IDX_W-1:0]            commit_idx = '0;
  entry_t                               commit_entry = '0;
  logic    [ENTRY_IDX_W-1:0]            read_idx = '0;
  entry_t                               read_entry;

  assign win_x[0]       = ingress_win;
  assign win_y[0]       = ingress_win;
  assign win_x_valid[0] = ingress_win_valid;
  assign win_y_valid[0] = ingress_win_valid;
  assign chain[0]       = ingress_init;

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage
    gdp_prs_stage u_stage (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_test_enable(test_enable),
        .i_advance    (advance),
        .i_phase      (phase),
        .i_start_gen  (start_gen),
        .i_win_x      (win_x[stage]),
        .i_win_y      (win_y[stage]),
        .i_win_x_valid(win_x_valid[stage]),
        .i_win_y_valid(win_y_valid[stage]),
        .i_in         (chain[stage]),
        .o_win_x      (win_x[stage+1]),
        .o_win_y      (win_y[stage+1]),
        .o_win_x_valid(win_x_valid[stage+1]),
        .o_win_y_valid(win_y_valid[stage+1]),
        .o_out        (chain[stage+1]),
        .o_state_x    (state_x[stage]),
        .o_key        (key[stage]),
        .i_hit        (hit[stage]),
        .i_action     (action[stage]),
        .o_busy       (stage_busy[stage]),
        .o_old_gen    (stage_old_gen[stage])
    );
  end

  gdp_prs_tcam u_tcam (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_test_enable (test_enable),
      .i_advance     (advance),
      .i_key         (key),
      .o_hit         (hit),
      .o_action      (action),
      .i_commit      (commit),
      .i_commit_idx  (commit_idx),
      .i_commit_entry(commit_entry),
      .i_read_idx    (read_idx),
      .o_read_entry  (read_entry)
  );

  // Testbench state
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned printed = 0;
  int unsigned occupancy_errors = 0;
  longint unsigned cycle_count = 0;
  longint unsigned advance_count = 0;
  int unsigned packet_count = 0;
  int unsigned stall_percent = 0;
  int unsigned churn_per_mille = 0;
  int unsigned gen_flip_per_mille = 0;
  bit driver_on = 1'b0;
  entry_t shadow[NUM_ENTRIES];
  packet_c send_q[$];
  packet_c flight[$];
  packet_c x_pending;
  commit_req_t commit_q[$];
  sched_t sched_q[$];
  script_step_t script_q[$];
  longint unsigned script_at = 0;
  bit script_armed = 1'b0;
  bit script_on = 1'b0;
  bit last_commit = 1'b0;
  int unsigned frozen_cycles = 0;
  logic [WIN_W-1:0] garbage_win;
  parse_t garbage_state;
  logic [STATE_W-1:0] graph_states[NUM_GRAPH_STATES];
  bit short_lengths = 1'b0;

  // Key bytes of the length mode cases
  byte unsigned directed_nibbles[] = '{8'h45, 8'h4F, 8'h40, 8'h50, 8'hF0, 8'h5F, 8'h00, 8'hFF};
  byte unsigned directed_units[] = '{8'd0, 8'd2, 8'd30, 8'd31, 8'd255};

  // Outcome counts
  int unsigned cause_seen[CAUSE_BITS];
  int unsigned clean_seen = 0;
  int unsigned x_seen = 0;
  int unsigned y_seen = 0;
  int unsigned lookups_seen[MAX_LOOKUPS+1];
  int unsigned commits_done = 0;

  function automatic void fail(string message);
    failed++;
    if (printed < PRINT_LIMIT) begin
      $display("  FAIL cycle %0d: %s", cycle_count, message);
      printed++;
    end
  endfunction

  // Model: key bytes at position plus offset, zero at or past byte 256
  function automatic logic [7:0] model_byte(packet_c p, int unsigned addr);
    return (addr < WIN_BYTES) ? p.bytes[addr] : 8'd0;
  endfunction

  // Model: the initial state as the ingress builds it
  function automatic parse_t initial_state(packet_c p);
    parse_t s = '0;
    s.valid = 1'b1;
    s.gen = p.gen;
    s.state = p.start_state;
    s.off = p.start_off;
    s.pkt_len = PKT_LEN_W'(p.pkt_len);
    s.longer = p.longer;
    s.cause.upstream = p.upstream;
    s.prog = p.prog;
    s.err_prog = p.err_prog;
    return s;
  endfunction

  // Model: one lookup of the parse against the entries as they stand
  function automatic void model_lookup(packet_c p);
    logic        [NUM_KEY_BYTES-1:0][7:0] key_bytes;
    logic        [        KEY_W-1:0]      lookup_key;
    int                                   found;
    action_t                              act;
    int unsigned                          sel_byte;
    int unsigned                          len;
    int unsigned                          header_end;
    bit                                   over_window;
    bit                                   over_packet;
    parse_t                               s;

    s = p.expect_state;
    for (int unsigned k = 0; k < NUM_KEY_BYTES; k++) begin
      key_bytes[k] = model_byte(p, int'(s.pos) + int'(s.off[k]));
    end
    lookup_key = {s.gen, s.state, key_bytes};

    found = -1;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (shadow[e].valid && ((lookup_key ^ shadow[e].value) & shadow[e].mask) == '0) begin
        found = e;
        break;
      end
    end

    if (found < 0) begin
      s.cause.no_match = 1'b1;
      s.done = 1'b1;
      p.expect_state = s;
      return;
    end

    act = shadow[found].action;
    sel_byte = key_bytes[act.len_sel];
    case (act.len_mode)
      LEN_LO_NIBBLE: len = act.len_const + 4 * (sel_byte % 16);
      LEN_HI_NIBBLE: len = act.len_const + 4 * (sel_byte / 16);
      LEN_BYTE_X8:   len = act.len_const + 8 * sel_byte;
      default:       len = act.len_const;
    endcase

    header_end  = s.pos + len;
    over_window = header_end > 255;
    over_packet = !s.longer && header_end > s.pkt_len;
    if (over_window || over_packet) begin
      s.cause.window = over_window;
      s.cause.short_pkt = over_packet;
      s.done = 1'b1;
      p.expect_state = s;
      return;
    end

    // Apply the taken header
    s.hdrs[s.count].en = act.ext_en;
    s.hdrs[s.count].start = s.pos;
    s.hdrs[s.count].len = 8'(len);
    s.hdrs[s.count].base = act.ext_base;
    if (act.inst_en) s.bitmap[act.inst] = 1'b1;
    if (act.prog_en) s.prog = act.prog;
    if (act.l4_mark && !s.marks.l4_valid) begin
      s.marks.l4_valid = 1'b1;
      s.marks.l4_start = s.pos;
      s.marks.l4_csum_off = act.l4_csum_off;
      s.marks.l4_proto = act.l4_proto;
      s.marks.l4_udp_len = act.l4_udp_len;
    end
    if (act.ip_mark && !act.l4_mark && !s.marks.l4_valid) begin
      s.marks.ip_valid = 1'b1;
      s.marks.ip_v6 = act.ip_v6;
      s.marks.ip_start = s.pos;
    end
    s.state = act.next_state;
    s.off   = act.next_off;
    s.pos   = POS_W'(header_end);
    s.count = s.count + 1'b1;
    if (act.done) begin
      s.done = 1'b1;
    end else if (s.count == MAX_LOOKUPS) begin
      s.cause.depth = 1'b1;
      s.done = 1'b1;
    end
    p.expect_state = s;
  endfunction

  // Compare a header list entry that extraction uses
  function automatic string hdr_diff(int unsigned i, hdr_t want, hdr_t got);
    if (want.en != got.en) return $sformatf(" hdrs[%0d].en %0b/%0b", i, want.en, got.en);
    if (want.en && (want.start != got.start || want.len != got.len || want.base != got.base)) begin
      return $sformatf(
          " hdrs[%0d] start %0d/%0d len %0d/%0d base %0d/%0d",
          i,
          want.start,
          got.start,
          want.len,
          got.len,
          want.base,
          got.base
      );
    end
    return "";
  endfunction

  // List the fields where the stage's result differs from the model
  function automatic string state_diff(parse_t want, parse_t got);
    string d = "";
    if (got.valid !== 1'b1) d = {d, " valid"};
    if (want.gen !== got.gen) d = {d, " gen"};
    if (want.done !== got.done) d = {d, $sformatf(" done %0b/%0b", want.done, got.done)};
    if (want.count !== got.count) d = {d, $sformatf(" count %0d/%0d", want.count, got.count)};
    if (want.pos !== got.pos) d = {d, $sformatf(" pos %0d/%0d", want.pos, got.pos)};
    if (want.state !== got.state) d = {d, $sformatf(" state %0h/%0h", want.state, got.state)};
    if (want.off !== got.off) d = {d, $sformatf(" off %0h/%0h", want.off, got.off)};
    if (want.pkt_len !== got.pkt_len || want.longer !== got.longer) d = {d, " length"};
    if (want.cause !== got.cause) d = {d, $sformatf(" cause %06b/%06b", want.cause, got.cause)};
    if (want.bitmap !== got.bitmap) d = {d, $sformatf(" bitmap %h/%h", want.bitmap, got.bitmap)};
    if (want.prog !== got.prog) d = {d, $sformatf(" prog %0d/%0d", want.prog, got.prog)};
    if (want.err_prog !== got.err_prog) d = {d, " err_prog"};
    if (want.marks.l4_valid !== got.marks.l4_valid) begin
      d = {d, $sformatf(" l4_valid %0b/%0b", want.marks.l4_valid, got.marks.l4_valid)};
    end else if (want.marks.l4_valid && (want.marks.l4_start !== got.marks.l4_start
        || want.marks.l4_csum_off !== got.marks.l4_csum_off
        || want.marks.l4_proto !== got.marks.l4_proto
        || want.marks.l4_udp_len !== got.marks.l4_udp_len)) begin
      d = {d, " l4 fields"};
    end
    if (want.marks.ip_valid !== got.marks.ip_valid) begin
      d = {d, $sformatf(" ip_valid %0b/%0b", want.marks.ip_valid, got.marks.ip_valid)};
    end else if (want.marks.ip_valid && (want.marks.ip_start !== got.marks.ip_start
        || want.marks.ip_v6 !== got.marks.ip_v6)) begin
      d = {d, " ip fields"};
    end
    for (int unsigned i = 0; i < MAX_LOOKUPS; i++) d = {d, hdr_diff(i, want.hdrs[i], got.hdrs[i])};
    return d;
  endfunction

  // Check the intended outcome of a directed case against the model
  function automatic void check_intent(packet_c p);
    parse_t s = p.expect_state;
    logic [CAUSE_BITS-1:0] causes = s.cause;
    causes[CAUSE_BITS-1] = 1'b0;
    if (p.want_pos >= 0 && int'(s.pos) != p.want_pos) begin
      fail($sformatf("%s: model ends at %0d, case intends %0d", p.name, s.pos, p.want_pos));
    end
    if (p.want_cause >= 0 && int'(causes) != p.want_cause) begin
      fail($sformatf("%s: model causes %06b, case intends %06b", p.name, causes, p.want_cause));
    end
    if (p.want_count >= 0 && int'(s.count) != p.want_count) begin
      fail($sformatf("%s: model count %0d, case intends %0d", p.name, s.count, p.want_count));
    end
  endfunction

  // Count what the parse did
  function automatic void record(packet_c p);
    parse_t s = p.expect_state;
    bit     clean = 1'b1;
    for (int unsigned c = 0; c < CAUSE_BITS - 1; c++) begin
      if (s.cause[c]) begin
        cause_seen[c]++;
        clean = 1'b0;
      end
    end
    if (clean) clean_seen++;
    lookups_seen[s.count]++;
    if (p.turn_y) y_seen++;
    else x_seen++;
  endfunction

  // Check the packet that leaves stage 5 in this cycle
  task automatic check_output();
    packet_c due;
    parse_t  got;
    string   d;

    due = null;
    foreach (flight[i]) begin
      if (!flight[i].left
          && advance_count == flight[i].turn + (flight[i].turn_y ? Y_LEAVE : X_LEAVE)) begin
        due = flight[i];
        break;
      end
    end
    got = chain[NUM_STAGES];

    if (due == null) begin
      if (got.valid !== 1'b0) fail($sformatf("unexpected output in phase %0d", phase));
      return;
    end

    due.left = 1'b1;
    if (got.valid !== 1'b1) begin
      fail($sformatf("%s (%s turn): no output in phase %0d", due.name, due.turn_y ? "Y" : "X", phase
           ));
      return;
    end
    d = state_diff(due.expect_state, got);
    if (!due.turn_y) begin
      for (int unsigned i = 0; i < MAX_LOOKUPS / 2; i++) begin
        d = {d, hdr_diff(i, due.expect_state.hdrs[i], state_x[NUM_STAGES-1].hdrs[i])};
      end
    end
    check_intent(due);
    record(due);
    if (d == "") begin
      passed++;
    end else begin
      fail($sformatf("%s (%s turn): want/got%s", due.name, due.turn_y ? "Y" : "X", d));
    end
  endtask

  // Check busy and old generation against the packets' places
  task automatic check_occupancy();
    logic [NUM_STAGES-1:0] want_busy;
    logic [NUM_STAGES-1:0] want_old;
    longint unsigned first;
    want_busy = '0;
    want_old  = '0;
    foreach (flight[i]) begin
      for (int unsigned s = 0; s < NUM_STAGES; s++) begin
        first = flight[i].turn + (flight[i].turn_y ? 1 : 2) + 4 * s;
        if (advance_count >= first && advance_count <= first + 3) begin
          want_busy[s] = 1'b1;
          if (flight[i].gen != start_gen) want_old[s] = 1'b1;
        end
      end
    end
    if (stage_busy !== want_busy || stage_old_gen !== want_old) begin
      occupancy_errors++;
      fail($sformatf(
           "busy %b/%b old_gen %b/%b (want/got)", want_busy, stage_busy, want_old, stage_old_gen));
    end
  endtask

  function automatic logic [WIN_W-1:0] random_window();
    logic [WIN_W-1:0] w;
    for (int unsigned i = 0; i < WIN_W / 32; i++) w[32*i+:32] = $urandom();
    return w;
  endfunction

  function automatic parse_t random_state();
    parse_t s;
    for (int unsigned i = 0; i < $bits(parse_t); i++) s[i] = 1'($urandom());
    return s;
  endfunction

  function automatic bit packet_ready();
    return send_q.size() != 0 && cycle_count >= send_q[0].ready_cycle;
  endfunction

  function automatic bit sched_near(longint unsigned at);
    foreach (sched_q[i]) begin
      if (sched_q[i].at == at || sched_q[i].at == at + 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit script_near(longint unsigned at);
    return script_armed && (script_at == at || script_at == at + 1);
  endfunction

  // Random entry of the current graph
  function automatic entry_t random_entry();
    entry_t e;
    key_t value;
    key_t mask;
    action_t a;
    logic [127:0] bits;

    e.valid = ($urandom_range(9) != 0);
    bits = {$urandom(), $urandom(), $urandom(), $urandom()};
    value = bits[KEY_W-1:0];
    mask = '0;
    if ($urandom_range(1) == 0) mask.gen = 1'b1;
    value.state = graph_states[$urandom_range(NUM_GRAPH_STATES-1)];
    mask.state  = ($urandom_range(9) == 0) ? 8'($urandom()) : 8'hFF;
    for (int unsigned k = 0; k < NUM_KEY_BYTES; k++) begin
      if ($urandom_range(9) < 4) mask.bytes[k] = 8'($urandom() & $urandom() & $urandom());
    end
    e.value = value;
    e.mask = mask;

    bits = {$urandom(), $urandom(), $urandom(), $urandom()};
    a = bits[ACTION_W-1:0];
    a.next_state = ($urandom_range(19) == 0) ? 8'($urandom()) :
        graph_states[$urandom_range(NUM_GRAPH_STATES-1)];
    for (int unsigned k = 0; k < NUM_KEY_BYTES; k++) begin
      a.next_off[k] = ($urandom_range(1) == 0) ? 6'($urandom_range(7)) : 6'($urandom());
    end
    a.len_mode = len_mode_e'($urandom_range(3));
    case (a.len_mode)
      LEN_CONST: a.len_const = ($urandom_range(9) == 0) ? 8'($urandom()) : 8'($urandom_range(48));
      LEN_BYTE_X8: a.len_const = 8'($urandom_range(16));
      default: a.len_const = 8'($urandom_range(12));
    endcase
    if (short_lengths) begin
      a.len_mode  = LEN_CONST;
      a.len_const = 8'($urandom_range(24));
    end
    a.done = ($urandom_range(99) < (short_lengths ? 4 : 12));
    a.ip_mark = ($urandom_range(3) == 0);
    a.l4_mark = ($urandom_range(4) == 0);
    e.action = a;
    return e;
  endfunction

  // Random packet for the current graph
  function automatic packet_c random_packet();
    packet_c p;
    bit small_bytes;
    p = new($sformatf("random %0d", packet_count));
    small_bytes = ($urandom_range(1) == 0);
    foreach (p.bytes[b]) p.bytes[b] = small_bytes ? 8'($urandom_range(15)) : 8'($urandom());
    p.start_state = ($urandom_range(19) == 0) ? 8'($urandom()) :
        graph_states[$urandom_range(NUM_GRAPH_STATES-1)];
    for (int unsigned k = 0; k < NUM_KEY_BYTES; k++) begin
      p.start_off[k] = ($urandom_range(1) == 0) ? 6'($urandom_range(7)) : 6'($urandom());
    end
    p.upstream = ($urandom_range(9) == 0);
    p.longer   = ($urandom_range(4) == 0);
    case ($urandom_range(
        4
    ))
      0: p.pkt_len = $urandom_range(1, 64);
      1: p.pkt_len = $urandom_range(65, 200);
      2: p.pkt_len = $urandom_range(201, 256);
      3: p.pkt_len = 64 * $urandom_range(1, 4);
      default: p.pkt_len = $urandom_range(1, 256);
    endcase
    if (p.longer && $urandom_range(1) == 0) p.pkt_len = $urandom_range(256);
    p.finish();
    return p;
  endfunction

  // Drive one cycle: control, hand-off and commit, then check and step the model
  task automatic drive_cycle();
    bit           adv;
    bit           due_sched;
    int           sched_index;
    packet_c      handoff;
    bit           handoff_y;
    bit           active;
    commit_req_t  req;
    bit           scripted;
    script_step_t scripted_step;

    cycle_count++;
    phase = phase_next;
    due_sched = 1'b0;
    sched_index = -1;
    foreach (sched_q[i]) begin
      if (sched_q[i].at == advance_count) begin
        due_sched   = 1'b1;
        sched_index = i;
      end
    end

    // Take the next step of a running stall script
    scripted = 1'b0;
    if (script_armed && advance_count == script_at) begin
      script_armed = 1'b0;
      script_on = 1'b1;
    end
    if (script_on) begin
      scripted_step = script_q.pop_front();
      scripted = 1'b1;
      if (script_q.size() == 0) script_on = 1'b0;
    end

    // Decide the stall, forcing an advance where a commit is placed on a lookup
    adv = scripted ? scripted_step.advance : due_sched || ($urandom_range(99) >= stall_percent);
    if (gen_flip_per_mille != 0 && $urandom_range(999) < gen_flip_per_mille) start_gen = ~start_gen;

    // Play the ingress
    handoff = null;
    handoff_y = 1'b0;
    ingress_win = garbage_win;
    ingress_win_valid = 1'b0;
    ingress_init = garbage_state;
    ingress_init.valid = 1'($urandom());
    if (phase == PH_X_STATE || phase == PH_Y_HANDOFF) ingress_init.valid = 1'b0;
    if (phase == PH_X_STATE && x_pending != null) begin
      ingress_init = initial_state(x_pending);
    end else if (phase == PH_X_WINDOW && x_pending == null && packet_ready()) begin
      handoff = send_q[0];
      ingress_win = handoff.bits;
      ingress_win_valid = 1'b1;
    end else if (phase == PH_Y_HANDOFF && packet_ready()) begin
      handoff = send_q[0];
      handoff_y = 1'b1;
      handoff.gen = start_gen;
      ingress_win = handoff.bits;
      ingress_win_valid = 1'b1;
      ingress_init = initial_state(handoff);
    end

    // Play the register file
    commit  = 1'b0;
    req.idx = 0;
    if (scripted) begin
      if (scripted_step.commit) begin
        if (last_commit) fail("scripted commit meets a busy TCAM");
        req.idx   = scripted_step.index;
        req.entry = scripted_step.entry;
        commit    = 1'b1;
      end
    end else if (due_sched) begin
      if (last_commit) fail("placed commit meets a busy TCAM");
      req.idx   = sched_q[sched_index].idx;
      req.entry = sched_q[sched_index].entry;
      sched_q.delete(sched_index);
      commit = 1'b1;
    end else if (!last_commit && !sched_near(advance_count) && !script_near(advance_count)) begin
      if (commit_q.size() != 0) begin
        req = commit_q.pop_front();
        commit = 1'b1;
      end else if (churn_per_mille != 0 && $urandom_range(999) < churn_per_mille) begin
        req.idx = $urandom_range(NUM_ENTRIES - 1);
        req.entry = random_entry();
        commit = 1'b1;
      end
    end
    commit_idx   = ENTRY_IDX_W'(req.idx);
    commit_entry = commit ? req.entry : entry_t'(garbage_win[$bits(entry_t)-1:0]);
    advance      = adv;

    #1;
    if (adv) check_output();
    check_occupancy();
    if (u_tcam.freeze_r) frozen_cycles++;

    // Step the model: lookups compare against the entries before this cycle's commit
    if (adv) begin
      foreach (flight[i]) begin
        longint unsigned base;
        longint signed   distance;
        base = flight[i].turn + (flight[i].turn_y ? Y_COMPARE_BASE : X_COMPARE_BASE);
        distance = longint'(advance_count) - longint'(base);
        if (distance >= 0 && distance <= 2 * (MAX_LOOKUPS - 1) && distance % 2 == 0
            && !flight[i].expect_state.done) begin
          model_lookup(flight[i]);
        end
      end

      if (phase == PH_X_STATE && x_pending != null) x_pending = null;

      if (handoff != null) begin
        void'(send_q.pop_front());
        if (!handoff_y) handoff.gen = start_gen;
        handoff.turn = advance_count;
        handoff.turn_y = handoff_y;
        handoff.expect_state = initial_state(handoff);
        flight.push_back(handoff);
        if (!handoff_y) x_pending = handoff;

        // Place a commit around one of its lookups
        if (handoff.sched_valid) begin
          sched_t s;
          s.at = longint'(advance_count) + longint'(handoff_y ? Y_COMPARE_BASE : X_COMPARE_BASE)
              + longint'(2 * handoff.sched_lookup) + longint'(handoff.sched_shift);
          s.idx = handoff.sched_idx;
          s.entry = handoff.sched_entry;
          sched_q.push_back(s);
        end

        // Arm a stall script around one of its lookups
        if (handoff.script.size() != 0) begin
          script_at = longint'(advance_count) + longint'(handoff_y ? Y_COMPARE_BASE : X_COMPARE_BASE)
              + longint'(2 * handoff.script_lookup) + longint'(handoff.script_shift);
          script_q = handoff.script;
          script_armed = 1'b1;
        end
      end
    end

    if (commit) begin
      shadow[req.idx] = req.entry;
      commits_done++;
    end
    last_commit = commit;

    // Count the phase while any packet is in the pipeline, else rest at the X window phase
    if (adv) begin
      active = 1'b0;
      foreach (flight[i]) begin
        if (advance_count <= flight[i].turn + TAIL_CYCLES) active = 1'b1;
      end
      phase_next = active ? phase + 1'b1 : PH_X_WINDOW;
      advance_count++;
    end else begin
      phase_next = phase;
    end

    // Retire packets past the pipeline
    while (flight.size() != 0 && flight[0].left && advance_count > flight[0].turn + TAIL_CYCLES) begin
      void'(flight.pop_front());
    end
  endtask

  // Clock the driver
  initial begin
    forever begin
      @(negedge clk);
      if (driver_on) drive_cycle();
    end
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("  FAIL watchdog after %0d cycles", WATCHDOG_CYCLES);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "tb_stage: watchdog");
  end

  task automatic wait_commits();
    int unsigned waited = 0;
    while (commit_q.size() != 0 || sched_q.size() != 0 || script_armed || script_on || last_commit)
        begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) begin
        fail("commits do not drain");
        return;
      end
    end
  endtask

  task automatic drain();
    int unsigned waited = 0;
    while (send_q.size() != 0 || flight.size() != 0 || x_pending != null
        || phase != PH_X_WINDOW || phase_next != PH_X_WINDOW) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) begin
        fail($sformatf(
             "pipeline does not drain, %0d waiting, %0d in flight", send_q.size(), flight.size()));
        send_q.delete();
        flight.delete();
        x_pending = null;
        return;
      end
    end
    wait_commits();
  endtask

  task automatic send(packet_c p);
    p.id = packet_count++;
    p.ready_cycle = 0;
    p.finish();
    send_q.push_back(p);
  endtask

  // Send a directed packet twice so that the copies take both turns
  task automatic send_both(packet_c p);
    send(p);
    send(p.copy({p.name, " again"}));
  endtask

  function automatic void load(int unsigned idx, entry_t e);
    commit_req_t req;
    req.idx   = idx;
    req.entry = e;
    commit_q.push_back(req);
  endfunction

  // Entry that matches one state in either generation
  function automatic entry_t state_entry(logic [STATE_W-1:0] state, action_t a);
    entry_t e = '0;
    key_t   value = '0;
    key_t   mask = '0;
    value.state = state;
    mask.state = 8'hFF;
    e.valid = 1'b1;
    e.value = value;
    e.mask = mask;
    e.action = a;
    return e;
  endfunction

  // Same, with the state and key bytes matched under masks
  function automatic entry_t key_entry(logic [STATE_W-1:0] state, logic [STATE_W-1:0] state_mask,
                                       logic [31:0] key_bytes, logic [31:0] key_mask, action_t a);
    entry_t e = state_entry(state, a);
    key_t   value = e.value;
    key_t   mask = e.mask;
    mask.state = state_mask;
    value.bytes = key_bytes;
    mask.bytes = key_mask;
    e.value = value;
    e.mask = mask;
    return e;
  endfunction

  // Same, with key byte k alone
  function automatic entry_t byte_entry(logic [STATE_W-1:0] state, logic [STATE_W-1:0] state_mask,
                                        int unsigned k, logic [7:0] byte_value,
                                        logic [7:0] byte_mask, action_t a);
    logic [31:0] key_bytes = '0;
    logic [31:0] key_mask = '0;
    key_bytes[8*k+:8] = byte_value;
    key_mask[8*k+:8]  = byte_mask;
    return key_entry(state, state_mask, key_bytes, key_mask, a);
  endfunction

  function automatic action_t step(logic [STATE_W-1:0] next_state, int unsigned len_const,
                                   bit done);
    action_t a = '0;
    a.next_state = next_state;
    a.len_const = 8'(len_const);
    a.len_mode = LEN_CONST;
    a.done = done;
    a.ext_en = 1'b1;
    a.ext_base = 8'($urandom_range(PHV_BYTES - 1));
    return a;
  endfunction

  function automatic action_t offset_step(logic [STATE_W-1:0] next_state, int unsigned len_const,
                                          offsets_t next_off);
    action_t a = step(next_state, len_const, 1'b0);
    a.next_off = next_off;
    return a;
  endfunction

  function automatic action_t sized(len_mode_e mode, int unsigned sel, int unsigned len_const);
    action_t a = step(8'h00, len_const, 1'b1);
    a.len_mode = mode;
    a.len_sel  = 2'(sel);
    return a;
  endfunction

  function automatic packet_c directed(string name, logic [STATE_W-1:0] start_state, int want_pos,
                                       int want_cause, int want_count = -1);
    packet_c p = new(name);
    p.start_state = start_state;
    p.want_pos = want_pos;
    p.want_cause = want_cause;
    p.want_count = want_count;
    return p;
  endfunction

  function automatic packet_c ends(packet_c p, int unsigned pkt_len);
    p.longer  = 1'b0;
    p.pkt_len = pkt_len;
    return p;
  endfunction

  // Entries with marks, bitmap slot or program, -1 for none
  typedef struct {
    logic [STATE_W-1:0] state;
    logic [STATE_W-1:0] next_state;
    int unsigned        len;
    bit                 done;
    bit                 ip_mark;
    bit                 ip_v6;
    bit                 l4_mark;
    int unsigned        l4_csum_off;
    int unsigned        l4_proto;
    bit                 l4_udp_len;
    int                 inst;
    int                 prog;
  } marked_entry_t;

  // state, next state, length, done, IP mark, IPv6, L4 mark, checksum offset, protocol, UDP length,
  // bitmap slot, program
  marked_entry_t marked_entries[] = '{
      '{8'h78, 8'h79, 20, 0, 1, 0, 0, 0, 0, 0, -1, -1},
      '{8'h79, 8'h7A, 40, 0, 1, 1, 0, 0, 0, 0, -1, -1},
      '{8'h7A, 8'h7B, 8, 0, 1, 0, 1, 6, 17, 1, -1, -1},
      '{8'h7B, 8'h7C, 4, 0, 1, 0, 0, 0, 0, 0, -1, -1},
      '{8'h7C, 8'h00, 4, 1, 0, 0, 1, 16, 6, 0, -1, -1},
      '{8'h7D, 8'h00, 8, 1, 1, 0, 1, 0, 17, 0, -1, -1},
      '{8'h80, 8'h81, 10, 0, 0, 0, 0, 0, 0, 0, 31, 5},
      '{8'h81, 8'h82, 0, 0, 0, 0, 0, 0, 0, 0, 0, 9},
      '{8'h82, 8'h00, 2, 1, 0, 0, 0, 0, 0, 0, -1, -1},
      '{8'h83, 8'h00, 10, 1, 1, 0, 1, 0, 0, 0, 7, 3},
      '{8'h84, 8'h83, 250, 0, 0, 0, 0, 0, 0, 0, -1, -1},
      '{8'h85, 8'h83, 20, 0, 0, 0, 0, 0, 0, 0, -1, -1}
  };

  localparam int NO_CAUSE = 0;
  localparam int NO_MATCH = 1;
  localparam int DEPTH = 2;
  localparam int WINDOW = 4;
  localparam int SHORT = 8;

  // Load the graph of the directed cases
  task automatic load_directed_graph();
    int unsigned idx = 0;
    action_t     a;

    // Clear every entry
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) load(e, entry_t'(0));

    // Window edge: 200 bytes, then 54, 55 or 56 chosen by the byte at 200
    load(idx++, state_entry(8'h10, step(8'h11, 200, 1'b0)));
    load(idx++, byte_entry(8'h11, 8'hFF, 0, 8'd1, 8'hFF, step(8'h00, 54, 1'b1)));
    load(idx++, byte_entry(8'h11, 8'hFF, 0, 8'd2, 8'hFF, step(8'h00, 55, 1'b1)));
    load(idx++, byte_entry(8'h11, 8'hFF, 0, 8'd3, 8'hFF, step(8'h00, 56, 1'b1)));
    load(idx++, state_entry(8'h16, step(8'h00, 255, 1'b1)));
    load(idx++, state_entry(8'h17, sized(LEN_BYTE_X8, 0, 0)));

    // Packet end: 20 then 14 bytes
    load(idx++, state_entry(8'h18, step(8'h19, 20, 1'b0)));
    load(idx++, state_entry(8'h19, step(8'h00, 14, 1'b1)));

    // Depth chain: byte 0xD0 ends it, 0xE0 matches nothing
    load(idx++, byte_entry(8'h20, 8'hF0, 0, 8'hD0, 8'hFF, step(8'h00, 4, 1'b1)));
    for (int unsigned i = 0; i <= MAX_LOOKUPS; i++) begin
      load(idx++, byte_entry(8'(8'h20 + i), 8'hFF, 0, 8'h00, 8'h80, step(8'(8'h21 + i), 4, 1'b0)));
    end

    // Lookahead steps of length 0
    load(idx++, state_entry(8'h68, offset_step(8'h69, 0, {6'd4, 6'd3, 6'd2, 6'd1})));
    load(idx++, key_entry(8'h69, 8'hFF, 32'h4433_2211, 32'hFFFF_FFFF, step(8'h6A, 0, 1'b0)));
    load(idx++, state_entry(8'h6A, step(8'h00, 6, 1'b1)));
    load(idx++, state_entry(8'h6B, offset_step(8'h6C, 255, {6'd0, 6'd63, 6'd1, 6'd0})));
    load(idx++, key_entry(8'h6C, 8'hFF, 32'h0000_005A, 32'h00FF_FFFF, step(8'h00, 0, 1'b1)));

    // Length modes
    load(idx++, state_entry(8'h70, sized(LEN_LO_NIBBLE, 0, 0)));
    load(idx++, state_entry(8'h71, sized(LEN_HI_NIBBLE, 3, 0)));
    load(idx++, state_entry(8'h72, sized(LEN_BYTE_X8, 1, 8)));
    load(idx++, state_entry(8'h73, sized(LEN_LO_NIBBLE, 2, 3)));
    load(idx++, state_entry(8'h74, sized(LEN_HI_NIBBLE, 1, 7)));
    load(idx++, state_entry(8'h75, sized(LEN_BYTE_X8, 3, 1)));

    // Checksum marks, bitmap and program, and headers that are not taken
    foreach (marked_entries[i]) begin
      marked_entry_t row = marked_entries[i];
      a = step(row.next_state, row.len, row.done);
      a.ip_mark = row.ip_mark;
      a.ip_v6 = row.ip_v6;
      a.l4_mark = row.l4_mark;
      a.l4_csum_off = KEY_OFF_W'(row.l4_csum_off);
      a.l4_proto = 8'(row.l4_proto);
      a.l4_udp_len = row.l4_udp_len;
      if (row.inst >= 0) begin
        a.inst_en = 1'b1;
        a.inst = SLOT_W'(row.inst);
      end
      if (row.prog >= 0) begin
        a.prog_en = 1'b1;
        a.prog = PROG_IDX_W'(row.prog);
      end
      load(idx++, state_entry(row.state, a));
    end

    // Chain whose fourth entry is replaced under a lookup
    load(idx++, state_entry(8'hC0, step(8'hC1, 4, 1'b0)));
    load(idx++, state_entry(8'hC1, step(8'hC2, 4, 1'b0)));
    load(idx++, state_entry(8'hC2, step(8'hC3, 4, 1'b0)));
    load(idx++, state_entry(8'hC4, step(8'h00, 2, 1'b1)));
    load(CHANGED_ENTRY, old_changed_entry());

    if (idx > CHANGED_ENTRY) $fatal(1, "tb_stage: directed graph overlaps the changed entry");
    wait_commits();
  endtask

  function automatic entry_t old_changed_entry();
    action_t a = step(8'h00, 4, 1'b1);
    a.inst_en = 1'b1;
    a.inst = 5'd1;
    a.ext_base = 8'd100;
    return state_entry(8'hC3, a);
  endfunction

  function automatic entry_t new_changed_entry(bit keep);
    action_t a = step(8'hC4, 8, 1'b0);
    entry_t  e;
    a.inst_en = 1'b1;
    a.inst = 5'd2;
    a.ext_base = 8'd120;
    e = state_entry(8'hC3, a);
    e.valid = keep;
    return e;
  endfunction

  localparam int NONE = -1;

  // One directed packet: its length, one byte and one start offset it sets, and the parse it intends
  typedef struct {
    string              name;
    logic [STATE_W-1:0] start_state;
    int                 want_pos;
    int                 want_cause;
    int                 want_count;
    int                 pkt_len;
    int                 at;
    int                 value;
    int                 key;
    int                 offset;
  } directed_case_t;

  // name, start state, P, causes, lookups, packet length, byte, value, key byte, start offset
  directed_case_t window_cases[] = '{
      '{"P 254", 8'h10, 254, NO_CAUSE, 2, NONE, 200, 1, NONE, 0},
      '{"P 255", 8'h10, 255, NO_CAUSE, 2, NONE, 200, 2, NONE, 0},
      '{"P past 255", 8'h10, 200, WINDOW, 1, NONE, 200, 3, NONE, 0},
      '{"P past 255, length 256", 8'h10, 200, WINDOW, 1, 256, 200, 3, NONE, 0},
      '{"P past 255, length 255", 8'h10, 200, WINDOW | SHORT, 1, 255, 200, 3, NONE, 0},
      '{"P 255, length 255", 8'h10, 255, NO_CAUSE, 2, 255, 200, 2, NONE, 0},
      '{"P 255, length 254", 8'h10, 200, SHORT, 1, 254, 200, 2, NONE, 0},
      '{"P 254, length 254", 8'h10, 254, NO_CAUSE, 2, 254, 200, 1, NONE, 0},
      '{"one header of 255", 8'h16, 255, NO_CAUSE, 1, NONE, NONE, 0, NONE, 0},
      '{"mode 3 length 256", 8'h17, 0, WINDOW, 0, NONE, 0, 32, NONE, 0},
      '{"mode 3 length 248", 8'h17, 248, NO_CAUSE, 1, NONE, 0, 31, NONE, 0}
  };

  directed_case_t end_cases[] = '{
      '{"end at header end", 8'h18, 34, NO_CAUSE, 2, 34, NONE, 0, NONE, 0},
      '{"end a byte early", 8'h18, 20, SHORT, 1, 33, NONE, 0, NONE, 0},
      '{"end after first header", 8'h18, 20, SHORT, 1, 20, NONE, 0, NONE, 0},
      '{"end in first header", 8'h18, 0, SHORT, 0, 19, NONE, 0, NONE, 0}
  };

  directed_case_t count_cases[] = '{
      '{"9 lookups", 8'h20, 36, NO_CAUSE, 9, NONE, 32, 8'hD0, NONE, 0},
      '{"10 lookups", 8'h20, 40, NO_CAUSE, 10, NONE, 36, 8'hD0, NONE, 0},
      '{"11 lookups", 8'h20, 40, DEPTH, 10, NONE, NONE, 0, NONE, 0},
      '{"no match at 10th", 8'h20, 36, NO_MATCH, 9, NONE, 36, 8'hE0, NONE, 0},
      '{"no match at 1st by key", 8'h20, 0, NO_MATCH, 0, NONE, 0, 8'hE0, NONE, 0},
      '{"no match at 1st by state", 8'h50, 0, NO_MATCH, 0, NONE, NONE, 0, NONE, 0},
      '{"depth at packet end", 8'h20, 40, DEPTH, 10, 40, NONE, 0, NONE, 0}
  };

  directed_case_t mode_cases[] = '{
      '{"mode 1 on byte 2", 8'h73, 43, NO_CAUSE, 1, NONE, 5, 8'h0A, 2, 5},
      '{"mode 1 high nibble ignored", 8'h73, 63, NO_CAUSE, 1, NONE, 5, 8'hAF, 2, 5},
      '{"mode 2 on byte 1", 8'h74, 19, NO_CAUSE, 1, NONE, 9, 8'h3C, 1, 9},
      '{"mode 3 on byte 3", 8'h75, 249, NO_CAUSE, 1, NONE, 63, 8'h1F, 3, 63},
      '{"mode 3 on byte 3 past 255", 8'h75, 0, WINDOW, 0, NONE, 63, 8'h20, 3, 63},
      '{"mode 1 short", 8'h70, 0, SHORT, 0, 59, 0, 8'h4F, NONE, 0}
  };

  directed_case_t mark_cases[] = '{
      '{"marks", 8'h78, 76, NO_CAUSE, 5, NONE, NONE, 0, NONE, 0},
      '{"both marks", 8'h7D, 8, NO_CAUSE, 1, NONE, NONE, 0, NONE, 0},
      '{"bitmap and program", 8'h80, 12, NO_CAUSE, 3, NONE, NONE, 0, NONE, 0},
      '{"not taken at window", 8'h84, 250, WINDOW, 1, NONE, NONE, 0, NONE, 0},
      '{"not taken at window and end", 8'h84, 250, WINDOW | SHORT, 1, 255, NONE, 0, NONE, 0},
      '{"not taken at end", 8'h85, 20, SHORT, 1, 25, NONE, 0, NONE, 0}
  };

  task automatic send_case(directed_case_t c);
    packet_c p = directed(c.name, c.start_state, c.want_pos, c.want_cause, c.want_count);
    if (c.pkt_len != NONE) p = ends(p, c.pkt_len);
    if (c.key != NONE) p.start_off[c.key] = KEY_OFF_W'(c.offset);
    if (c.at != NONE) p.bytes[c.at] = 8'(c.value);
    send_both(p);
  endtask

  // Directed cases at each boundary
  task automatic run_directed();
    packet_c p;

    $display("tb_stage: directed cases, window edge");
    foreach (window_cases[i]) send_case(window_cases[i]);
    drain();

    $display("tb_stage: directed cases, packet end");
    foreach (end_cases[i]) send_case(end_cases[i]);
    p = directed("longer ignores length", 8'h18, 34, NO_CAUSE, 2);
    p.pkt_len = 5;
    send_both(p);
    p = ends(directed("upstream passes", 8'h18, 34, NO_CAUSE, 2), 40);
    p.upstream = 1'b1;
    send_both(p);
    drain();

    $display("tb_stage: directed cases, lookup count");
    foreach (count_cases[i]) send_case(count_cases[i]);
    drain();

    $display("tb_stage: directed cases, lookahead");
    p = directed("two lookaheads", 8'h68, 6, NO_CAUSE, 3);
    {p.bytes[4], p.bytes[3], p.bytes[2], p.bytes[1]} = 32'h4433_2211;
    send_both(p);
    p = directed("lookahead key differs", 8'h68, 0, NO_MATCH, 1);
    {p.bytes[4], p.bytes[3], p.bytes[2], p.bytes[1]} = 32'h4434_2211;
    send_both(p);
    p = directed("lookahead at 255", 8'h6B, 255, NO_CAUSE, 2);
    for (int unsigned b = 0; b < 64; b++) p.bytes[b] = 8'($urandom_range(1, 255));
    p.bytes[255] = 8'h5A;
    send_both(p);
    p = ends(directed("lookahead past the end", 8'h6B, 255, NO_MATCH, 1), 255);
    for (int unsigned b = 0; b < 64; b++) p.bytes[b] = 8'($urandom_range(1, 255));
    p.bytes[255] = 8'h5A;
    send_both(p);
    drain();

    $display("tb_stage: directed cases, length modes");
    foreach (directed_nibbles[i]) begin
      byte unsigned value = directed_nibbles[i];
      send_case('{$sformatf("mode 1 byte %02h", value), 8'h70, 4 * (value % 16), NO_CAUSE, 1, NONE,
                0, value, NONE, 0});
      send_case('{$sformatf("mode 2 byte %02h", value), 8'h71, 4 * (value / 16), NO_CAUSE, 1, NONE,
                12, value, 3, 12});
    end
    foreach (directed_units[i]) begin
      byte unsigned value = directed_units[i];
      int len = 8 + 8 * value;
      send_case('{$sformatf("mode 3 byte %0d", value), 8'h72, len > 255 ? 0 : len,
                len > 255 ? WINDOW : NO_CAUSE, len > 255 ? 0 : 1, NONE, 1, value, 1, 1});
    end
    foreach (mode_cases[i]) send_case(mode_cases[i]);
    drain();

    $display("tb_stage: directed cases, marks, bitmap and program");
    foreach (mark_cases[i]) send_case(mark_cases[i]);
    drain();
  endtask

  // Send a packet that looks up the changed entry, behind a lead packet on the Y turn
  task automatic send_changed_case(packet_c p, int turn);
    packet_c lead;
    if (turn == 1) begin
      lead = directed("lead packet", 8'h50, 0, NO_MATCH, 0);
      lead.finish();
      send(lead);
    end
    send(p);
    drain();
    if ((p.turn_y != turn[0]) && p.left) begin
      fail($sformatf("%s took the other turn", p.name));
    end
  endtask

  // Commits that meet a lookup of the changed entry
  task automatic run_commit_cases();
    string   when_name[3] = '{"the cycle before its compare", "its compare", "its resolve"};
    int      shift    [3] = '{-1, 0, 1};
    packet_c p;

    $display("tb_stage: commits against the fourth lookup");
    for (int turn = 0; turn < 2; turn++) begin
      for (int keep = 1; keep >= 0; keep--) begin
        for (int w = 0; w < 3; w++) begin
          bit sees_new = (w == 0);
          p = directed(
              $sformatf(
                  "commit %s in %s, %s turn",
                  keep ? "replacing" : "removing",
                  when_name[w],
                  turn ? "Y" : "X"
              ),
              8'hC0,
              sees_new ? (keep ? 22 : 12) : 16,
              (sees_new && !keep) ? NO_MATCH : NO_CAUSE,
              sees_new ? (keep ? 5 : 3) : 4
          );
          p.sched_valid = 1'b1;
          p.sched_lookup = 3;
          p.sched_shift = shift[w];
          p.sched_idx = CHANGED_ENTRY;
          p.sched_entry = new_changed_entry(keep[0]);
          p.finish();
          send_changed_case(p, turn);
          load(CHANGED_ENTRY, old_changed_entry());
          wait_commits();
        end
      end
    end
  endtask

  function automatic script_step_t script_step(bit advancing, bit commit = 1'b0,
                                               entry_t entry = '0);
    script_step_t result;
    result.advance = advancing;
    result.commit = commit;
    result.index = CHANGED_ENTRY;
    result.entry = entry;
    return result;
  endfunction

  // Commits around the fourth lookup while the pipeline stalls
  task automatic run_stall_commit_cases();
    string case_name[6] = '{
        "commit in its compare, action in a stall",
        "commit in a stall after its compare",
        "commit in the last stall cycle before its resolve",
        "two commits in one stall after its compare",
        "commit in a stall before its compare",
        "commit as a stall ends before its resolve"
    };
    int shift[6] = '{0, 0, 0, 0, -1, 0};
    script_step_t steps[$];
    entry_t changed;
    entry_t other;
    packet_c p;
    int unsigned frozen_before;

    $display("tb_stage: commits against the fourth lookup in a stall");
    for (int turn = 0; turn < 2; turn++) begin
      for (int keep = 1; keep >= 0; keep--) begin
        for (int c = 0; c < 6; c++) begin
          bit sees_new = (c == 4);
          changed = new_changed_entry(keep[0]);
          other   = new_changed_entry(!keep[0]);
          steps.delete();
          case (c)
            0: begin
              steps.push_back(script_step(1'b1, 1'b1, changed));
              repeat (5) steps.push_back(script_step(1'b0));
            end
            1, 4: begin
              steps.push_back(script_step(1'b1));
              steps.push_back(script_step(1'b0, 1'b1, changed));
              repeat (4) steps.push_back(script_step(1'b0));
            end
            2: begin
              steps.push_back(script_step(1'b1));
              repeat (3) steps.push_back(script_step(1'b0));
              steps.push_back(script_step(1'b0, 1'b1, changed));
              steps.push_back(script_step(1'b1));
            end
            3: begin
              steps.push_back(script_step(1'b1));
              steps.push_back(script_step(1'b0, 1'b1, changed));
              steps.push_back(script_step(1'b0));
              steps.push_back(script_step(1'b0, 1'b1, other));
              repeat (3) steps.push_back(script_step(1'b0));
            end
            default: begin
              steps.push_back(script_step(1'b1));
              repeat (4) steps.push_back(script_step(1'b0));
              steps.push_back(script_step(1'b1, 1'b1, changed));
              repeat (3) steps.push_back(script_step(1'b0));
            end
          endcase
          p = directed(
              $sformatf(
                  "%s, %s, %s turn", case_name[c], keep ? "replacing" : "removing", turn ? "Y" : "X"
              ),
              8'hC0,
              sees_new ? (keep ? 22 : 12) : 16,
              (sees_new && !keep) ? NO_MATCH : NO_CAUSE,
              sees_new ? (keep ? 5 : 3) : 4
          );
          p.script = steps;
          p.script_lookup = 3;
          p.script_shift = shift[c];
          p.finish();
          frozen_before = frozen_cycles;
          send_changed_case(p, turn);
          if (c != 2 && frozen_cycles == frozen_before) begin
            fail($sformatf("%s never froze the TCAM", p.name));
          end
          load(CHANGED_ENTRY, old_changed_entry());
          wait_commits();
        end
      end
    end
    $display("tb_stage: %0d cycles with the TCAM outputs frozen so far", frozen_cycles);
  endtask

  // Load a fresh random graph and run packets over it while entries keep changing
  task automatic run_random(int unsigned packets);
    int unsigned sent = 0;
    int unsigned epoch = 0;

    while (sent < packets) begin
      short_lengths = (epoch % 3 == 2);
      foreach (graph_states[i]) graph_states[i] = 8'($urandom());
      stall_percent = (epoch % 4 == 0) ? 0 : $urandom_range(5, 40);
      churn_per_mille = (epoch % 2 == 0) ? 0 : $urandom_range(5, 60);
      gen_flip_per_mille = (epoch % 4 == 3) ? 20 : 0;
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) load(e, random_entry());
      if (epoch % 2 == 0) wait_commits();

      for (int unsigned i = 0; i < EPOCH_PACKETS && sent < packets; i++) begin
        packet_c p = random_packet();
        int unsigned gap = ($urandom_range(3) == 0) ? $urandom_range(8) : 0;
        p.id = packet_count++;
        p.ready_cycle = cycle_count + gap;
        send_q.push_back(p);
        sent++;
        while (send_q.size() > 4) @(posedge clk);
      end
      drain();
      $display(
          "  random epoch %0d: %0d packets, %0d%% stalls, churn %0d per mille, %s, %0d passed, %0d failed",
          epoch, sent, stall_percent, churn_per_mille,
          short_lengths ? "short headers" : "mixed headers", passed, failed);
      epoch++;
    end
    stall_percent = 0;
    churn_per_mille = 0;
    gen_flip_per_mille = 0;
  endtask

  initial begin
    int unsigned seed;
    int unsigned packets;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("PACKETS=%d", packets)) packets = RANDOM_PACKETS;
    void'($urandom(seed));
    $display("tb_stage: seed %0d", seed);

    foreach (shadow[e]) shadow[e] = '0;
    foreach (cause_seen[c]) cause_seen[c] = 0;
    foreach (lookups_seen[c]) lookups_seen[c] = 0;
    garbage_win = random_window();
    garbage_state = random_state();
    ingress_win = garbage_win;
    ingress_win_valid = 1'b0;
    ingress_init = '0;

    // Reset with the pipeline running
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    driver_on = 1'b1;

    load_directed_graph();
    run_directed();
    stall_percent = 30;
    $display("tb_stage: directed cases again with 30%% stalls");
    run_directed();
    stall_percent = 0;
    run_commit_cases();
    run_stall_commit_cases();
    stall_percent = 25;
    $display("tb_stage: commit cases again with 25%% stalls");
    run_commit_cases();
    run_stall_commit_cases();
    stall_percent = 0;

    $display("tb_stage: random graphs, %0d packets", packets);
    run_random(packets);

    $display("tb_stage: %0d cycles, %0d commits, %0d X and %0d Y turns", cycle_count, commits_done,
             x_seen, y_seen);
    $display("tb_stage: clean %0d, no match %0d, depth %0d, window %0d, short %0d", clean_seen,
             cause_seen[0], cause_seen[1], cause_seen[2], cause_seen[3]);
    $display("tb_stage: headers taken 0..10: %p", lookups_seen);
    if (occupancy_errors != 0)
      $display("tb_stage: %0d busy or old_gen mismatches", occupancy_errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_stage: failures");
    $finish;
  end

endmodule
