// Stateful ALU unit testbench

module tb_salu;
  import gdp_pkg::*;
  import gdp_ma_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTS = 20;
  localparam int DRAIN_BASE = 2000;
  localparam int DRAIN_PER_SLOT = 40;
  localparam int STALL_MAX = 3;
  localparam int NUM_EDGES = 7;
  localparam int RANDOM_SLOTS = 4000;
  localparam int POOL_SIZE = 4;

  // Hold a request for two cycles after its done pulse. An APB write can change it from the
  // third cycle on.
  localparam int RA_HOLD = 2;

  // Stall plans of the same-word pairs cover the later slot's cycles 4 to 8
  localparam int PLAN_FIRST = CYC_COMPARE;
  localparam int PLAN_LEN = LAST_CYC - CYC_COMPARE + 1;

  localparam logic [HALF_W-1:0] EDGES[NUM_EDGES] = '{
      32'h0000_0000,
      32'h0000_0001,
      32'h7FFF_FFFF,
      32'h8000_0000,
      32'hFFFF_FFFE,
      32'hFFFF_FFFF,
      32'h0000_0005
  };

  typedef logic [NUM_ARRAYS-1:0][HALF_W-1:0] outs_t;

  // One slot with its stimulus and expected results
  class slot_c;
    int                                     id;
    slot_kind_e                             kind;
    logic                                   bank;
    logic                                   apply;
    logic                                   instr_apply;
    salu_instr_t [NUM_ARRAYS-1:0]           instr;
    logic        [NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] hash;
    logic        [DATA_W-1:0]               data;
    logic        [PHV_W-1:0]                phv;
    ra_req_t                                ra;
    int                                     gap;
    int                                     stall_at        [LAST_CYC+1];
    outs_t                                  out;
    logic        [WORD_W-1:0]               rdata;

    function new(int number);
      id = number;
      kind = SLOT_PHV;
      bank = 1'($urandom());
      apply = 1'b1;
      instr_apply = 1'b1;
      gap = SLOT_GAP;
      ra = '0;
      foreach (stall_at[p]) stall_at[p] = 0;
    endfunction
  endclass

  logic                                            clk = 1'b0;
  logic                                            rst_n = 1'b0;
  logic                                            advance;
  gdp_ma_pkg::slot_t [LAST_CYC:0]                        slot;
  logic        [NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0]   reg_hash;
  logic        [DATA_W-1:0]                        action_data;
  salu_instr_t [NUM_ARRAYS-1:0]                    instr;
  logic                                            instr_apply;
  logic        [PHV_W-1:0]                         sel_phv;
  ra_req_t                                         ra_req;
  logic                                            ra_done;
  logic        [WORD_W-1:0]                        ra_rdata;
  logic                                            clear = 1'b0;
  logic                                            clearing;
  outs_t                                           salu_out;

  // Pipeline and stimulus
  slot_c                                           pipe           [LAST_CYC+1];
  slot_c                                           wait_q         [$];
  slot_c                                           ra_cur;
  longint                                          ra_release;
  longint                                          cycle = 0;
  longint                                          clear_start = 0;
  longint                                          clear_pulse = -1;
  int                                              moves = 100;
  int                                              next_id = 0;
  int                                              stall_percent = 0;
  bit                                              clear_next = 1'b0;

  // Array model
  logic        [WORD_W-1:0]                        model          [NUM_ARRAYS][ARRAY_DEPTH];
  bit                                              touched        [NUM_ARRAYS][ARRAY_DEPTH];
  logic        [ARRAY_IDX_W-1:0]                   pool           [NUM_ARRAYS][POOL_SIZE];

  // Results
  int                                              errors;
  int                                              reports;
  int                                              num_passed = 0;
  int                                              num_failed = 0;
  int                                              early_dones = 0;
  string                                           first_early = "";
  slot_c                                           late_slot;

  gdp_ma_salu dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_enable(1'b0),
      .i_advance    (advance),
      .i_slot       (slot),
      .i_reg_hash   (reg_hash),
      .i_action_data(action_data),
      .i_instr      (instr),
      .i_instr_apply(instr_apply),
      .i_sel_phv    (sel_phv),
      .i_ra_req     (ra_req),
      .o_ra_done    (ra_done),
      .o_ra_rdata   (ra_rdata),
      .i_clear      (clear),
      .o_clearing   (clearing),
      .o_salu_out   (salu_out)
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

  function automatic logic [PHV_W-1:0] junk_phv();
    logic [PHV_W-1:0] value;
    for (int word = 0; word < PHV_W / 32; word++) value[32*word+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [HALF_W-1:0] edge_value();
    if ($urandom_range(99) < 50) return EDGES[$urandom_range(NUM_EDGES-1)];
    return $urandom();
  endfunction

  // Read container n of a PHV, zero-extended
  function automatic logic [31:0] container(logic [PHV_W-1:0] phv, int number);
    int first;
    int size;
    logic [31:0] value = '0;
    if (number < CONT_BASE_16) begin
      first = number;
      size  = 1;
    end else if (number < CONT_BASE_32) begin
      first = BYTE_BASE_16 + 2 * (number - CONT_BASE_16);
      size  = 2;
    end else if (number < NUM_CONTAINERS) begin
      first = BYTE_BASE_32 + 4 * (number - CONT_BASE_32);
      size  = 4;
    end else begin
      return '0;
    end
    for (int b = 0; b < size; b++) value = {value[23:0], phv[8*(first+b)+:8]};
    return value;
  endfunction

  // Write container n of a PHV, cut to its width
  function automatic logic [PHV_W-1:0] set_container(logic [PHV_W-1:0] phv, int number,
                                                     logic [31:0] value);
    int first;
    int size;
    if (number < CONT_BASE_16) begin
      first = number;
      size  = 1;
    end else if (number < CONT_BASE_32) begin
      first = BYTE_BASE_16 + 2 * (number - CONT_BASE_16);
      size  = 2;
    end else if (number < NUM_CONTAINERS) begin
      first = BYTE_BASE_32 + 4 * (number - CONT_BASE_32);
      size  = 4;
    end else begin
      return phv;
    end
    for (int b = 0; b < size; b++) phv[8*(first+b)+:8] = value[8*(size-1-b)+:8];
    return phv;
  endfunction

  // Pin the package's container map to the numbering of the spec
  function automatic void check_container_map();
    int unsigned seen[5] = '{
        NUM_CONTAINERS, CONT_BASE_16, CONT_BASE_32, BYTE_BASE_16, BYTE_BASE_32
    };
    int unsigned want[5] = '{96, 32, 64, 32, 96};
    string names[5] = '{"NUM_CONTAINERS", "CONT_BASE_16", "CONT_BASE_32", "BYTE_BASE_16",
                        "BYTE_BASE_32"};
    int bad = 0;
    $display("case container_map");
    foreach (seen[n]) begin
      if (seen[n] != want[n]) begin
        bad++;
        $display("  FAIL gdp_ma_pkg::%s is %0d, the spec gives %0d", names[n], seen[n], want[n]);
      end
    end
    if (bad == 0) begin
      num_passed++;
      $display("PASS container_map");
    end else begin
      num_failed++;
      $display("FAIL container_map (%0d constants differ)", bad);
    end
  endfunction

  // Model of one half's update
  function automatic logic [HALF_W-1:0] update(logic [3:0] kind, logic [HALF_W-1:0] half,
                                               logic [HALF_W-1:0] operand, logic carry);
    case (kind)
      UPD_SET:   return operand;
      UPD_ADD:   return half + operand;
      UPD_SUB:   return half - operand;
      UPD_INC:   return half + 1;
      UPD_MAX:   return (half > operand) ? half : operand;
      UPD_MIN:   return (half < operand) ? half : operand;
      UPD_OR:    return half | operand;
      UPD_CLEAR: return '0;
      UPD_CARRY: return half + HALF_W'(carry);
      default:   return half;
    endcase
  endfunction

  // Model of instruction i of a slot on its array
  function automatic void run_instr(slot_c s, int i);
    salu_instr_t            op = s.instr[i];
    logic [ARRAY_IDX_W-1:0] index;
    logic [HALF_W-1:0]      operand;
    logic [HALF_W-1:0]      lo;
    logic [HALF_W-1:0]      hi;
    logic [HALF_W-1:0]      new_lo;
    logic [HALF_W-1:0]      new_hi;
    logic [3:0]             lo_kind;
    logic [3:0]             hi_kind;
    logic [HALF_W:0]        sum;
    logic                   holds;
    logic                   carry;

    if (!op.enable) begin
      s.out[i] = '0;
      return;
    end
    index = (op.index_src == INDEX_DATA) ? s.data[ARRAY_IDX_W-1:0] : s.hash[i];
    case (op.opnd_src)
      OPND_CONT: operand = container(s.phv, int'(op.opnd_cont));
      OPND_DATA: operand = s.data;
      default:   operand = op.constant;
    endcase
    {hi, lo} = model[i][index];

    case (op.cond)
      COND_ALWAYS: holds = 1'b1;
      COND_EQ:     holds = (lo == operand);
      COND_NE:     holds = (lo != operand);
      COND_LT:     holds = (lo < operand);
      COND_GE:     holds = (lo >= operand);
      default:     holds = 1'b0;
    endcase
    lo_kind = holds ? op.lo_true : op.lo_false;
    hi_kind = holds ? op.hi_true : op.hi_false;
    sum = {1'b0, lo} + {1'b0, operand};
    carry = (lo_kind == UPD_ADD && sum[HALF_W]) || (lo_kind == UPD_INC && lo == '1);
    new_lo = update(lo_kind, lo, operand, 1'b0);
    new_hi = update(hi_kind, hi, operand, carry);
    model[i][index] = {new_hi, new_lo};
    touched[i][index] = 1'b1;

    case (op.out_sel)
      OUT_OLD_LO: s.out[i] = lo;
      OUT_OLD_HI: s.out[i] = hi;
      OUT_NEW_LO: s.out[i] = new_lo;
      OUT_NEW_HI: s.out[i] = new_hi;
      OUT_COND:   s.out[i] = HALF_W'(holds);
      default:    s.out[i] = '0;
    endcase
  endfunction

  // Apply a slot to the model in admission order
  function automatic void model_slot(slot_c s);
    case (s.kind)
      SLOT_REG_WRITE: begin
        model[s.ra.array][s.ra.index] = s.ra.wdata;
        touched[s.ra.array][s.ra.index] = 1'b1;
      end
      SLOT_REG_READ: s.rdata = model[s.ra.array][s.ra.index];
      default: begin
        if (s.apply && s.instr_apply) begin
          for (int i = 0; i < NUM_ARRAYS; i++) run_instr(s, i);
        end
      end
    endcase
  endfunction

  function automatic string describe(slot_c s);
    if (s.kind == SLOT_PHV) return $sformatf("slot %0d (PHV)", s.id);
    if (s.kind == SLOT_REG_WRITE) begin
      return $sformatf("slot %0d (write array %0d word %0d)", s.id, s.ra.array, s.ra.index);
    end
    return $sformatf("slot %0d (read array %0d word %0d)", s.id, s.ra.array, s.ra.index);
  endfunction

  function automatic bit pipe_busy();
    foreach (pipe[p]) if (pipe[p] != null) return 1'b1;
    return 1'b0;
  endfunction

  // Check a register access as it completes
  function automatic void take_done(slot_c s);
    ra_release = cycle + RA_HOLD;
    if (s.kind == SLOT_REG_READ && ra_rdata !== s.rdata) begin
      fail($sformatf("%s: o_ra_rdata %h, expected %h", describe(s), ra_rdata, s.rdata));
    end
  endfunction

  // Check the outputs at the edge
  function automatic void check_cycle();
    // The sweep shows from the CLEAR pulse on, to hold off the input in that cycle
    bit    sweep = ((cycle >= clear_start) && (cycle < clear_start + ARRAY_DEPTH)) ||
        (cycle == clear_pulse);
    slot_c late = pipe[CYC_UPDATE];
    slot_c last = pipe[CYC_WRITE_BACK];
    bit    done_expected = advance && (late != null) && (late.kind != SLOT_PHV);

    if (clearing !== sweep) begin
      fail($sformatf("o_clearing %b, expected %b (sweep started in cycle %0d)", clearing, sweep,
                     clear_start));
    end

    // Expect the done pulse in the access's first cycle 8
    if (late_slot != null) begin
      if (ra_done === 1'b1) begin
        take_done(late_slot);
      end else begin
        fail($sformatf("%s: no o_ra_done in its first cycle 8", describe(late_slot)));
      end
      late_slot = null;
      if (done_expected) begin
        fail("an access leaves cycle 7 right after another");
      end
    end else if (done_expected) begin
      if (ra_done === 1'b1) begin
        early_dones++;
        if (early_dones == 1) begin
          first_early = $sformatf("%s pulsed in cycle %0d, as it left cycle 7", describe(late),
                                  cycle);
        end
      end
      late_slot = late;
    end else if (ra_done !== 1'b0) begin
      fail($sformatf("o_ra_done %b with no access in its first cycle 8", ra_done));
    end

    if (last != null && last.kind == SLOT_PHV && last.apply && last.instr_apply) begin
      for (int i = 0; i < NUM_ARRAYS; i++) begin
        if (salu_out[i] !== last.out[i]) begin
          fail($sformatf("%s: o_salu_out[%0d] %h, expected %h", describe(last), i, salu_out[i],
                         last.out[i]));
        end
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
    if (free && !clearing && !clear && wait_q.size() > 0 && moves >= wait_q[0].gap &&
        (wait_q[0].kind == SLOT_PHV || ra_cur == wait_q[0])) begin
      pipe[CYC_ADMIT] = wait_q.pop_front();
      model_slot(pipe[CYC_ADMIT]);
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

  // Drive the inputs for the next edge
  always @(negedge clk) begin
    slot_c at_hash;
    slot_c at_data;
    slot_c at_instr;
    slot_c at_sel;
    bit    go;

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

    // Drive each unit input only in its cycles
    at_hash  = (pipe[3] != null) ? pipe[3] : pipe[4];
    at_data  = (pipe[5] != null) ? pipe[5] : pipe[6];
    at_instr = pipe[6];
    at_sel   = (pipe[6] != null) ? pipe[6] : pipe[7];
    reg_hash = {18'($urandom())};
    action_data = $urandom();
    instr = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    instr_apply = 1'($urandom());
    sel_phv = junk_phv();
    if (at_hash != null && at_hash.kind == SLOT_PHV) reg_hash = at_hash.hash;
    if (at_data != null && at_data.kind == SLOT_PHV) action_data = at_data.data;
    if (at_instr != null && at_instr.kind == SLOT_PHV) begin
      instr = at_instr.instr;
      instr_apply = at_instr.instr_apply;
    end
    if (at_sel != null && at_sel.kind == SLOT_PHV) sel_phv = at_sel.phv;

    // Hold the register access request while it is busy
    if (ra_cur != null && ra_release >= 0 && cycle > ra_release) begin
      ra_cur = null;
      ra_release = -1;
    end
    if (ra_cur == null && wait_q.size() > 0 && wait_q[0].kind != SLOT_PHV) ra_cur = wait_q[0];
    ra_req = (ra_cur != null) ? ra_cur.ra : ra_req_t'(75'({$urandom(), $urandom(), $urandom()}));

    clear = clear_next;
    clear_next = 1'b0;
    if (clear) begin
      clear_pulse = cycle;
      clear_start = cycle + 1;
    end
  end

  // Queue a PHV slot
  function automatic slot_c queue_phv(salu_instr_t first, salu_instr_t second,
                                      logic [ARRAY_IDX_W-1:0] hash0, logic [ARRAY_IDX_W-1:0] hash1,
                                      logic [DATA_W-1:0] data, int gap = SLOT_GAP);
    slot_c s = new(next_id++);
    s.instr[0] = first;
    s.instr[1] = second;
    s.hash[0] = hash0;
    s.hash[1] = hash1;
    s.data = data;
    s.phv = junk_phv();
    s.gap = gap;
    wait_q.push_back(s);
    return s;
  endfunction

  // Queue a register access
  function automatic slot_c queue_ra(bit write, int array, int index, logic [WORD_W-1:0] word,
                                     int gap = SLOT_GAP);
    slot_c s = new(next_id++);
    s.kind = write ? SLOT_REG_WRITE : SLOT_REG_READ;
    s.ra.write = write;
    s.ra.array = 1'(array);
    s.ra.index = ARRAY_IDX_W'(index);
    s.ra.wdata = write ? word : {$urandom(), $urandom()};
    s.gap = gap;
    s.hash = {18'($urandom())};
    s.data = $urandom();
    s.phv = junk_phv();
    s.instr_apply = 1'($urandom());
    wait_q.push_back(s);
    return s;
  endfunction

  function automatic salu_instr_t make_instr(int cond, int lo_true, int lo_false, int hi_true,
                                             int hi_false, int out_sel, int opnd_src = OPND_CONST,
                                             logic [31:0] constant = '0,
                                             int index_src = INDEX_HASH, int opnd_cont = 0);
    salu_instr_t op;
    op.enable = 1'b1;
    op.index_src = index_src_e'(index_src);
    op.cond = cond_e'(cond);
    op.opnd_src = opnd_src_e'(opnd_src);
    op.opnd_cont = CONT_W'(opnd_cont);
    op.out_sel = out_sel_e'(out_sel);
    op.lo_true = update_e'(lo_true);
    op.lo_false = update_e'(lo_false);
    op.hi_true = update_e'(hi_true);
    op.hi_false = update_e'(hi_false);
    op.constant = constant;
    return op;
  endfunction

  function automatic int random_kind();
    return ($urandom_range(99) < 90) ? $urandom_range(UPD_CARRY) : $urandom_range(15, 10);
  endfunction

  function automatic salu_instr_t random_instr();
    salu_instr_t op = make_instr(
        $urandom_range(7), random_kind(), random_kind(), random_kind(), random_kind(),
        $urandom_range(7), $urandom_range(3), edge_value(), $urandom_range(1),
        ($urandom_range(99) < 85) ? $urandom_range(NUM_CONTAINERS - 1) : $urandom_range(127, 96));
    op.enable = ($urandom_range(9) != 0);
    return op;
  endfunction

  // Give the chosen and a few random containers edge values
  function automatic void edge_containers(slot_c s, int count);
    for (int k = 0; k < count; k++) s.phv = set_container(s.phv, $urandom_range(95), edge_value());
    for (int i = 0; i < NUM_ARRAYS; i++) begin
      if (s.instr[i].opnd_src == OPND_CONT && $urandom_range(1)) begin
        s.phv = set_container(s.phv, int'(s.instr[i].opnd_cont), edge_value());
      end
    end
  endfunction

  function automatic logic [WORD_W-1:0] edge_word();
    return {edge_value(), edge_value()};
  endfunction

  // Run the queued slots to the end
  task automatic drain();
    longint limit = cycle + DRAIN_BASE + DRAIN_PER_SLOT * wait_q.size();
    while ((wait_q.size() > 0 || pipe_busy()) && cycle < limit) @(posedge clk);
    if (cycle >= limit) fail($sformatf("time-out with %0d slots waiting", wait_q.size()));
    repeat (RA_HOLD + 2) @(posedge clk);
    wait_q.delete();
    foreach (pipe[p]) pipe[p] = null;
  endtask

  // Read back every touched word, or all of them
  task automatic read_back(bit all);
    int count = 0;
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      for (int i = 0; i < ARRAY_DEPTH; i++) begin
        if (all || touched[a][i]) begin
          void'(queue_ra(1'b0, a, i, '0));
          count++;
        end
      end
    end
    $display("    reading back %0d words", count);
    drain();
  endtask

  task automatic begin_case(string name);
    $display("case %s", name);
    errors = 0;
    reports = 0;
    stall_percent = 0;
    foreach (touched[a, i]) touched[a][i] = 1'b0;
    @(negedge clk);
  endtask

  task automatic end_case(string name, bit all = 1'b0);
    drain();
    stall_percent = 0;
    read_back(all);
    if (errors == 0) begin
      num_passed++;
      $display("PASS %s", name);
    end else begin
      num_failed++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
  endtask

  // Reset the unit and the model, then wait for the sweep
  task automatic reset_unit();
    rst_n = 1'b0;
    wait_q.delete();
    foreach (pipe[p]) pipe[p] = null;
    ra_cur = null;
    late_slot = null;
    ra_release = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    clear_start = cycle;
    foreach (model[a, i]) model[a][i] = '0;
    repeat (ARRAY_DEPTH + 4) @(negedge clk);
  endtask

  // Pulse i_clear with the stage idle
  task automatic clear_arrays();
    clear_next = 1'b1;
    @(negedge clk);
    foreach (model[a, i]) model[a][i] = '0;
    repeat (ARRAY_DEPTH + 4) @(negedge clk);
  endtask

  // Conditions at and around the operand
  task automatic test_conditions();
    logic [HALF_W-1:0] pairs[9][2] = '{
        '{32'd5, 32'd5},
        '{32'd4, 32'd5},
        '{32'd6, 32'd5},
        '{32'd0, 32'd0},
        '{32'd0, 32'hFFFF_FFFF},
        '{32'hFFFF_FFFF, 32'd0},
        '{32'hFFFF_FFFF, 32'hFFFF_FFFF},
        '{32'h7FFF_FFFF, 32'h8000_0000},
        '{32'h8000_0000, 32'h7FFF_FFFF}
    };
    int index = 0;
    begin_case("conditions");
    for (int cond = 0; cond < 8; cond++) begin
      foreach (pairs[k]) begin
        logic [HALF_W-1:0] lo = pairs[k][0];
        logic [HALF_W-1:0] operand = pairs[k][1];
        void'(queue_ra(1'b1, 0, index, {$urandom(), lo}));
        void'(queue_ra(1'b1, 1, index + 100, {$urandom(), lo}));
        void'(queue_phv(make_instr(cond, UPD_SET, UPD_KEEP, UPD_INC, UPD_CLEAR, OUT_COND,
                                   OPND_CONST, operand),
                        make_instr(cond, UPD_CLEAR, UPD_INC, UPD_KEEP, UPD_SET, OUT_COND,
                                   OPND_DATA), 9'(index), 9'(index + 100), operand));
        index++;
      end
    end
    end_case("conditions");
  endtask

  // Every update kind on both halves and both branches, with edge values
  task automatic test_updates();
    begin_case("update_kinds");
    for (int kind = 0; kind < 16; kind++) begin
      for (int branch = 0; branch < 2; branch++) begin
        int index = 0;
        int cond = branch ? $urandom_range(7, 5) : COND_ALWAYS;
        foreach (EDGES[h]) begin
          foreach (EDGES[k]) begin
            logic [HALF_W-1:0] operand = EDGES[k];
            logic [HALF_W-1:0] other = EDGES[(h + k) % NUM_EDGES];
            salu_instr_t first = branch ?
                make_instr(cond, random_kind(), kind, random_kind(), kind, $urandom_range(3),
                           OPND_CONST, operand) :
                make_instr(cond, kind, random_kind(), kind, random_kind(), $urandom_range(3),
                           OPND_CONST, operand);
            salu_instr_t second = first;
            second.out_sel = out_sel_e'($urandom_range(3));
            second.opnd_src = OPND_DATA;
            void'(queue_ra(1'b1, 0, index, {other, EDGES[h]}));
            void'(queue_ra(1'b1, 1, index, {EDGES[h], other}));
            void'(queue_phv(first, second, 9'(index), 9'(index), operand));
            index++;
          end
        end
      end
      $display("    update kind %0d done", kind);
    end
    end_case("update_kinds");
  endtask

  // Carry out of lo into a CARRY hi
  task automatic test_carry();
    // lo, operand, lo kind, hi, hi kind
    logic [HALF_W-1:0] cases[16][5] = '{
        '{32'hFFFF_FFFF, 32'd1, UPD_ADD, 32'd5, UPD_CARRY},
        '{32'hFFFF_FFFF, 32'd0, UPD_ADD, 32'd5, UPD_CARRY},
        '{32'h8000_0000, 32'h8000_0000, UPD_ADD, 32'd7, UPD_CARRY},
        '{32'h7FFF_FFFF, 32'h8000_0000, UPD_ADD, 32'd7, UPD_CARRY},
        '{32'hFFFF_FFFF, 32'hFFFF_FFFF, UPD_ADD, 32'hFFFF_FFFF, UPD_CARRY},
        '{32'hFFFF_FFFF, 32'd9, UPD_INC, 32'd1, UPD_CARRY},
        '{32'hFFFF_FFFE, 32'd9, UPD_INC, 32'd1, UPD_CARRY},
        '{32'hFFFF_FFFF, 32'd9, UPD_INC, 32'hFFFF_FFFF, UPD_CARRY},
        '{32'd0, 32'd1, UPD_SUB, 32'd3, UPD_CARRY},
        '{32'hFFFF_FFFF, 32'd1, UPD_OR, 32'd3, UPD_CARRY},
        '{32'hFFFF_FFFF, 32'hFFFF_FFFF, UPD_MAX, 32'd3, UPD_CARRY},
        '{32'hFFFF_FFFF, 32'd1, UPD_SET, 32'd3, UPD_CARRY},
        '{32'h1234_5678, 32'd1, UPD_CARRY, 32'd3, UPD_CARRY},
        '{32'hFFFF_FFFF, 32'd1, UPD_CARRY, 32'd3, UPD_ADD},
        '{32'hFFFF_FFFF, 32'd1, UPD_ADD, 32'd3, UPD_ADD},
        '{32'hFFFF_FFFF, 32'd2, UPD_ADD, 32'd3, UPD_INC}
    };
    begin_case("carry");
    foreach (cases[k]) begin
      for (int branch = 0; branch < 2; branch++) begin
        int index = 2 * k + branch;
        salu_instr_t op = branch ?
            make_instr(6, UPD_KEEP, cases[k][2], UPD_KEEP, cases[k][4], OUT_NEW_HI,
                       OPND_CONST, cases[k][1]) :
            make_instr(COND_ALWAYS, cases[k][2], UPD_KEEP, cases[k][4], UPD_KEEP, OUT_NEW_HI,
                       OPND_CONST, cases[k][1]);
        salu_instr_t low = op;
        low.out_sel = OUT_NEW_LO;
        void'(queue_ra(1'b1, 0, index, {cases[k][3], cases[k][0]}));
        void'(queue_ra(1'b1, 1, index, {cases[k][3], cases[k][0]}));
        void'(queue_phv(op, low, 9'(index), 9'(index), $urandom()));
      end
    end
    end_case("carry");
  endtask

  // Every output select
  task automatic test_outputs();
    begin_case("output_select");
    for (int sel = 0; sel < 8; sel++) begin
      for (int k = 0; k < 6; k++) begin
        int index = 8 * sel + k;
        salu_instr_t first = random_instr();
        salu_instr_t second = random_instr();
        first.enable = 1'b1;
        second.enable = 1'b1;
        first.index_src = INDEX_HASH;
        second.index_src = INDEX_HASH;
        first.out_sel = out_sel_e'(sel);
        second.out_sel = out_sel_e'(sel);
        if (k == 0) begin
          first.cond = COND_ALWAYS;
          second.cond = cond_e'(5);
        end
        void'(queue_ra(1'b1, 0, index, edge_word()));
        void'(queue_ra(1'b1, 1, index, edge_word()));
        edge_containers(queue_phv(first, second, 9'(index), 9'(index), edge_value()), 4);
      end
    end
    end_case("output_select");
  endtask

  // Index by hash and by action data
  task automatic test_index();
    logic [ARRAY_IDX_W-1:0] picks[6] = '{9'd0, 9'd1, 9'd255, 9'd256, 9'd510, 9'd511};
    begin_case("index_source");
    foreach (picks[k]) begin
      for (int source = 0; source < 2; source++) begin
        logic [ARRAY_IDX_W-1:0] other = picks[(k + 3) % 6];
        logic [DATA_W-1:0] data = {23'($urandom() | 1), source ? picks[k] : other};
        logic [ARRAY_IDX_W-1:0] hash = source ? other : picks[k];
        salu_instr_t op = make_instr(COND_ALWAYS, UPD_INC, UPD_KEEP, UPD_SET, UPD_KEEP,
                                     OUT_OLD_HI, OPND_CONST, 32'(100 * k + source), source);
        void'(queue_phv(op, op, hash, hash ^ 9'h0FF, data));
      end
    end
    end_case("index_source");
  endtask

  // Operand from containers of each width, from data and from CONST
  task automatic test_operands();
    int numbers[14] = '{0, 17, 31, 32, 45, 63, 64, 80, 95, 96, 100, 127, -1, -2};
    begin_case("operand_source");
    foreach (numbers[k]) begin
      for (int source = 0; source < 4; source++) begin
        int index = 4 * k + source;
        int number = (numbers[k] < 0) ? $urandom_range(95) : numbers[k];
        salu_instr_t op = make_instr(COND_ALWAYS, UPD_SET, UPD_KEEP, UPD_ADD, UPD_KEEP,
                                     OUT_NEW_LO, source, edge_value(), INDEX_HASH, number);
        salu_instr_t other = op;
        slot_c s;
        other.out_sel = OUT_NEW_HI;
        other.opnd_cont = CONT_W'(numbers[(k + 5) % 12]);
        void'(queue_ra(1'b1, 1, index, edge_word()));
        s = queue_phv(op, other, 9'(index), 9'(index), edge_value());
        s.phv = set_container(s.phv, number, 32'hF1E2_D3C4);
      end
    end
    end_case("operand_source");
  endtask

  // ENABLE clear, bypassed PHVs and invalid action words leave the arrays alone
  task automatic test_disabled();
    begin_case("disabled");
    for (int k = 0; k < 24; k++) begin
      salu_instr_t first = random_instr();
      salu_instr_t second = random_instr();
      slot_c s;
      first.index_src = INDEX_HASH;
      second.index_src = INDEX_HASH;
      first.lo_true = UPD_SET;
      first.lo_false = UPD_SET;
      second.lo_true = UPD_CLEAR;
      second.lo_false = UPD_CLEAR;
      first.enable = 1'b1;
      second.enable = 1'b1;
      void'(queue_ra(1'b1, 0, k, edge_word()));
      void'(queue_ra(1'b1, 1, k, edge_word()));
      s = queue_phv(first, second, 9'(k), 9'(k), $urandom());

      // Disable one instruction, then drop the action word, the gateway or both
      case (k % 4)
        0: s.instr[k%8/4].enable = 1'b0;
        1: s.instr_apply = 1'b0;
        2: begin
          s.apply = 1'b0;
          s.instr_apply = 1'b0;
        end
        default: begin
          s.instr[0].enable = 1'b0;
          s.instr[1].enable = 1'b0;
        end
      endcase
    end
    end_case("disabled");
  endtask

  // Two slots on one word, the later one with a stall plan over its cycles 4 to 8
  function automatic void queue_pair(int first_kind, int second_kind, int distance, int plan[],
                                     int plan_first);
    logic [ARRAY_IDX_W-1:0] index0 = pool[0][$urandom_range(POOL_SIZE-1)];
    logic [ARRAY_IDX_W-1:0] index1 = pool[1][$urandom_range(POOL_SIZE-1)];
    int array = $urandom_range(1);
    slot_c later;
    for (int n = 0; n < 2; n++) begin
      int kind = n ? second_kind : first_kind;
      slot_c s;
      if (kind == SLOT_PHV) begin
        salu_instr_t first = random_instr();
        salu_instr_t second = random_instr();
        first.enable = 1'b1;
        second.enable = 1'b1;
        first.index_src = INDEX_HASH;
        second.index_src = INDEX_DATA;
        s = queue_phv(first, second, index0, 9'($urandom()),
                      {23'($urandom()), index1}, n ? distance : 8);
        edge_containers(s, 2);
      end else begin
        s = queue_ra(kind == SLOT_REG_WRITE, array, array ? index1 : index0, edge_word(),
                     n ? distance : 8);
      end
      later = s;
    end
    foreach (plan[p]) later.stall_at[plan_first+p] = plan[p];
  endfunction

  function automatic void fill_pool();
    for (int a = 0; a < NUM_ARRAYS; a++) begin
      for (int k = 0; k < POOL_SIZE; k++) pool[a][k] = ARRAY_IDX_W'($urandom());
    end
  endfunction

  // Every stall pattern of 0 to limit cycles at the later slot's cycles 4 to 8
  task automatic test_pair_stalls(string name, int first_kind, int second_kind, int limit);
    int total = 1;
    int plan[] = new[PLAN_LEN];
    begin_case(name);
    fill_pool();
    for (int p = 0; p < PLAN_LEN; p++) total *= (limit + 1);
    for (int code = 0; code < total; code++) begin
      int rest = code;
      for (int p = 0; p < PLAN_LEN; p++) begin
        plan[p] = rest % (limit + 1);
        rest /= (limit + 1);
      end
      queue_pair(first_kind, second_kind, SLOT_GAP, plan, PLAN_FIRST);
      drain();
    end
    $display("    %0d stall patterns", total);
    end_case(name);
  endtask

  // Slots two to four apart, one stall of 0 to 3 cycles at each position of the later one
  task automatic test_far_pairs();
    int plan[] = new[1];
    begin_case("far_pairs");
    fill_pool();
    for (int distance = SLOT_GAP; distance <= SLOT_GAP + 2; distance++) begin
      for (int position = 0; position <= LAST_CYC; position++) begin
        for (int length = 0; length <= STALL_MAX; length++) begin
          plan[0] = length;
          queue_pair(SLOT_PHV, SLOT_PHV, distance, plan, position);
          queue_pair($urandom_range(1) ? SLOT_REG_WRITE : SLOT_REG_READ, SLOT_PHV, distance,
                     plan, position);
          queue_pair(SLOT_PHV, $urandom_range(1) ? SLOT_REG_WRITE : SLOT_REG_READ, distance,
                     plan, position);
          drain();
        end
      end
    end
    end_case("far_pairs");
  endtask

  // Back-to-back chains on a few words under random stalls
  task automatic test_chains();
    begin_case("chains");
    fill_pool();
    stall_percent = 30;
    for (int k = 0; k < 600; k++) begin
      salu_instr_t first = random_instr();
      salu_instr_t second = random_instr();
      first.enable = 1'b1;
      second.enable = 1'b1;
      first.index_src = INDEX_HASH;
      second.index_src = INDEX_DATA;
      edge_containers(queue_phv(first, second, pool[0][k%2], 9'($urandom()),
                                {23'($urandom()), pool[1][k%2]}), 2);
    end
    drain();
    end_case("chains");
  endtask

  // Clear with words written, then its timing and the zeroed arrays
  task automatic test_clear();
    begin_case("clear");
    for (int k = 0; k < 16; k++) void'(queue_ra(1'b1, k % 2, $urandom_range(511), edge_word()));
    for (int k = 0; k < 16; k++) void'(queue_phv(random_instr(), random_instr(), 9'($urandom()),
                                                 9'($urandom()), $urandom()));
    drain();
    clear_arrays();
    for (int k = 0; k < 8; k++) void'(queue_phv(random_instr(), random_instr(), 9'($urandom()),
                                                9'($urandom()), $urandom()));
    end_case("clear", 1'b1);
  endtask

  // Random streams of PHVs and register accesses
  task automatic test_random(string name, int count, int stalls);
    begin_case(name);
    fill_pool();
    stall_percent = stalls;
    for (int k = 0; k < count; k++) begin
      int pick = $urandom_range(99);
      int gap = ($urandom_range(99) < 70) ? SLOT_GAP : $urandom_range(SLOT_GAP + 4, SLOT_GAP + 1);
      bit near = ($urandom_range(99) < 80);
      int array = $urandom_range(1);
      logic [ARRAY_IDX_W-1:0] index0 = near ? pool[0][$urandom_range(POOL_SIZE-1)] : 9'($urandom());
      logic [ARRAY_IDX_W-1:0] index1 = near ? pool[1][$urandom_range(POOL_SIZE-1)] : 9'($urandom());
      if (pick < 8) begin
        void'(queue_ra(pick < 4, array, array ? index1 : index0, edge_word(), gap));
      end else begin
        slot_c s = queue_phv(random_instr(), random_instr(), index0, index1,
                             {23'($urandom()), $urandom_range(1) ? index0 : index1}, gap);
        s.apply = ($urandom_range(99) < 90);
        s.instr_apply = s.apply && ($urandom_range(99) < 90);
        edge_containers(s, 3);
      end
    end
    end_case(name, 1'b1);
  endtask

  initial begin
    int unsigned seed;
    string group;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("GROUP=%s", group)) group = "all";
    void'($urandom(seed));
    $display("tb_salu: seed %0d, group %s", seed, group);
    check_container_map();

    ra_release = -1;
    begin_case("reset_sweep");
    reset_unit();
    end_case("reset_sweep", 1'b1);

    if (group == "directed" || group == "all") begin
      test_conditions();
      test_updates();
      test_carry();
      test_outputs();
      test_index();
      test_operands();
      test_disabled();
      test_clear();
    end

    if (group == "stalls" || group == "all") begin
      test_pair_stalls("phv_phv_stalls", SLOT_PHV, SLOT_PHV, STALL_MAX);
      test_pair_stalls("write_phv_stalls", SLOT_REG_WRITE, SLOT_PHV, STALL_MAX);
      test_pair_stalls("phv_write_stalls", SLOT_PHV, SLOT_REG_WRITE, STALL_MAX);
      test_pair_stalls("read_phv_stalls", SLOT_REG_READ, SLOT_PHV, 2);
      test_pair_stalls("phv_read_stalls", SLOT_PHV, SLOT_REG_READ, 2);
      test_far_pairs();
      test_chains();
    end

    if (group == "random" || group == "all") begin
      test_random("random_no_stall", RANDOM_SLOTS, 0);
      test_random("random_stall_20", RANDOM_SLOTS, 20);
      test_random("random_stall_60", RANDOM_SLOTS, 60);
    end

    // Done timing over the whole run
    if (early_dones == 0) begin
      num_passed++;
      $display("PASS ra_done_timing");
    end else begin
      num_failed++;
      $display("FAIL ra_done_timing: %0d accesses pulsed o_ra_done as they left cycle 7,",
               early_dones);
      $display("    first %s", first_early);
    end

    $display("tb_salu: %0d cycles", cycle);
    $display("%0d passed, %0d failed", num_passed, num_failed);
    if (num_failed != 0) $fatal(1, "tb_salu failed");
    $finish;
  end

endmodule
