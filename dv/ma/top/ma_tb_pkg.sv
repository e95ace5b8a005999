// Match-action testbench agents

interface ma_if (
    input logic clk
);
  logic          rst_n;

  logic          in_valid;
  logic          in_ready;
  logic [1791:0] in_data;
  logic [  31:0] in_bitmap;
  logic [   3:0] in_prog;
  logic [   7:0] in_offset;
  logic [  15:0] in_l4_csum;
  logic [  15:0] in_l4_sum;
  logic          in_error;

  logic          out_valid;
  logic          out_ready;
  logic [1791:0] out_data;
  logic [  31:0] out_bitmap;
  logic [   3:0] out_prog;
  logic [   7:0] out_offset;
  logic [  15:0] out_l4_csum;
  logic [  15:0] out_l4_sum;
  logic          out_error;

  logic          psel;
  logic          penable;
  logic          pwrite;
  logic [  11:0] paddr;
  logic [  31:0] pwdata;
  logic [   3:0] pstrb;
  logic [   2:0] pprot;
  logic [  31:0] prdata;
  logic          pready;
  logic          pslverr;
endinterface

package ma_tb_pkg;
  import gdp_ma_pkg::*;
  import ma_model_pkg::*;

  // Bench limits and spec figures
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned SWEEP_CYCLES = 512;
  localparam int unsigned IDLE_LATENCY = 10;
  localparam int unsigned LATENCY_TARGET = 12;
  localparam int unsigned RA_SKIP_LIMIT = 32;

  // STATUS bits
  localparam int ST_BANK = 0;
  localparam int ST_DRAIN = 1;
  localparam int ST_CLEARING = 2;
  localparam int ST_IDLE = 3;
  localparam int ST_RA_BUSY = 4;

  // Coverage notes, kept only while ma_coverage collects them
  typedef struct {
    bit        bank;
    bit        error;
    bit        bypass;
    bit        hit_a;
    bit        hit_b;
    bit        action_valid;
    bit [31:0] key_sel;
    ma_action_t word;
    bit        cond[2];
  } ma_lookup_note_t;

  typedef struct {
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    bit        write;
    bit        error;
    bit        drain;
    bit        idle;
    bit        busy;
    bit        clearing;
    bit        enable;
    bit        setup_hs;
    int        cycles;
    int        cycle;
  } ma_apb_note_t;

  typedef struct {
    int       cycle;
    bit       bypass;
    bit [7:0] row[2];
  } ma_read_note_t;

  typedef struct {
    int       kind;
    bit [3:0] stalls;
  } ma_forward_note_t;

  typedef struct {
    bit write;
    bit forced;
  } ma_ra_note_t;

  typedef struct {
    bit is_ra;
    int pos;
  } ma_stall_note_t;

  bit               cover_notes;
  ma_lookup_note_t  lookup_notes[$];
  ma_apb_note_t     apb_notes[$];
  ma_read_note_t    read_notes[$];
  ma_forward_note_t forward_notes[$];
  ma_ra_note_t      ra_notes[$];
  ma_stall_note_t   stall_notes[$];

  // Result tally and shared state
  int unsigned n_pass;
  int unsigned n_fail;
  int unsigned now_cycle;
  int unsigned model_notes;
  bit verbose;
  ma_model model;

  function automatic void tally(bit ok, string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("FAIL  [cycle %0d] %s", now_cycle, what);
    end
  endfunction

  function automatic int unsigned urange(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit [31:0] rand32();
    return $urandom;
  endfunction

  // Register words
  function automatic bit [31:0] op_word(bit [2:0] op, bit [3:0] byte_en, bit [6:0] dest,
                                        bit [6:0] src_a, bit [1:0] src_b);
    return {6'd0, src_b, 1'b0, src_a, 1'b0, dest, byte_en, 1'b0, op};
  endfunction

  function automatic bit [31:0] salu_ctrl_word(bit enable, bit index_src, bit [2:0] cond,
                                               bit [1:0] opnd_src, bit [6:0] opnd_cont,
                                               bit [2:0] out_sel);
    return {5'd0, out_sel, 1'b0, opnd_cont, 6'd0, opnd_src, 1'b0, cond, 2'd0, index_src, enable};
  endfunction

  function automatic bit [31:0] salu_update_word(bit [3:0] lo_true, bit [3:0] lo_false,
                                                 bit [3:0] hi_true, bit [3:0] hi_false);
    return {16'd0, hi_false, hi_true, lo_false, lo_true};
  endfunction

  function automatic bit [31:0] meta_word(bit prog_en, bit [3:0] prog, bit valid);
    return {valid, 23'd0, prog, 3'd0, prog_en};
  endfunction

  function automatic bit [31:0] key_sel_word(bit [6:0] word0, bit [6:0] word1, bit [6:0] word2,
                                             bit [6:0] word3);
    return {1'b0, word3, 1'b0, word2, 1'b0, word1, 1'b0, word0};
  endfunction

  // CRC over the key from key byte 0, most significant bit first
  function automatic bit [8:0] crc_key(bit [127:0] key, int width, bit [8:0] poly);
    bit [8:0] value = 0;
    for (int i = 127; i >= 0; i--) begin
      bit feedback = value[width-1] ^ key[i];
      value = (value << 1) & 9'((1 << width) - 1);
      if (feedback) value ^= poly;
    end
    return value;
  endfunction

  function automatic bit [7:0] row_a_of(bit [127:0] key);
    return 8'(crc_key(key, 8, 9'h007));
  endfunction

  function automatic bit [7:0] row_b_of(bit [127:0] key);
    return 8'(crc_key(key, 8, 9'h01D));
  endfunction

  function automatic bit [8:0] index_of(int array, bit [127:0] key);
    return crc_key(key, 9, array == 0 ? 9'h011 : 9'h111);
  endfunction

  // Containers
  function automatic int cont_bytes(int number);
    if (number < 32) return 1;
    if (number < 64) return 2;
    if (number < 96) return 4;
    return 0;
  endfunction

  function automatic int cont_first(int number);
    if (number < 32) return number;
    if (number < 64) return 32 + 2 * (number - 32);
    return 96 + 4 * (number - 64);
  endfunction

  function automatic bit [31:0] cont_get(bit [1791:0] data, int number);
    bit [31:0] value = 0;
    for (int b = 0; b < cont_bytes(number); b++)
    value = {value[23:0], data[8*(cont_first(number)+b)+:8]};
    return value;
  endfunction

  function automatic void cont_put(ref bit [1791:0] data, input int number,
                                   input bit [31:0] value);
    int width = cont_bytes(number);
    for (int k = 0; k < width; k++) data[8*(cont_first(number)+width-1-k)+:8] = value[8*k+:8];
  endfunction

  function automatic ma_phv_t random_phv();
    ma_phv_t phv;
    for (int w = 0; w < 56; w++) phv.data[32*w+:32] = $urandom;
    phv.bitmap = $urandom;
    phv.prog = 4'($urandom);
    phv.offset = 8'($urandom);
    phv.l4_csum = 16'($urandom);
    phv.l4_sum = 16'($urandom);
    phv.error = 1'b0;
    return phv;
  endfunction

  function automatic bit phv_equal(ma_phv_t a, ma_phv_t b);
    return a.data == b.data && a.bitmap == b.bitmap && a.prog == b.prog && a.offset == b.offset &&
        a.l4_csum == b.l4_csum && a.l4_sum == b.l4_sum && a.error == b.error;
  endfunction

  typedef bit [11:0] addr_list_t[$];

  // Staging registers that a row READBACK loads
  function automatic addr_list_t row_staging_regs();
    addr_list_t regs;
    for (int r = 0; r < 6; r++) regs.push_back(MA_ROW_KEY0 + 12'(4 * r));
    return regs;
  endfunction

  // Staging registers that an action READBACK loads
  function automatic addr_list_t act_staging_regs();
    addr_list_t regs;
    for (int r = 0; r < 8; r++) regs.push_back(MA_ACT_OP0 + 12'(4 * r));
    for (int r = 0; r < 3; r++) begin
      regs.push_back(MA_ACT_META + 12'(4 * r));
      regs.push_back(MA_ACT_SALU0_CTRL + 12'(4 * r));
      regs.push_back(MA_ACT_SALU0_CTRL + 12'(16 + 4 * r));
    end
    return regs;
  endfunction

  // Action word in register form
  typedef struct {
    bit [31:0] op[4];
    bit [31:0] op_const[4];
    bit [31:0] meta;
    bit [31:0] bitmap_set;
    bit [31:0] bitmap_clear;
    bit [31:0] salu_ctrl[2];
    bit [31:0] salu_update[2];
    bit [31:0] salu_const[2];
  } act_regs_t;

  // No operation writes, no stateful instruction, valid
  function automatic act_regs_t act_nop(bit valid = 1);
    act_regs_t a;
    foreach (a.op[j]) begin
      a.op[j] = op_word(3'd6, 4'h0, 7'd127, 7'd127, 2'd0);
      a.op_const[j] = 0;
    end
    a.meta = meta_word(0, 0, valid);
    a.bitmap_set = 0;
    a.bitmap_clear = 0;
    foreach (a.salu_ctrl[i]) begin
      a.salu_ctrl[i] = 0;
      a.salu_update[i] = 0;
      a.salu_const[i] = 0;
    end
    return a;
  endfunction

  // Bank registers
  typedef struct {
    bit [31:0] key_sel;
    bit [31:0] match_mask[4];
    bit [31:0] reg_mask[4];
    bit [31:0] gw_mask;
    bit [31:0] gw_value;
    bit [31:0] default_action;
    bit [31:0] default_data;
  } bank_regs_t;

  function automatic bank_regs_t bank_plain(bit [31:0] key_sel);
    bank_regs_t b;
    b.key_sel = key_sel;
    foreach (b.match_mask[w]) begin
      b.match_mask[w] = '1;
      b.reg_mask[w] = '1;
    end
    b.gw_mask = 0;
    b.gw_value = 0;
    b.default_action = 0;
    b.default_data = 0;
    return b;
  endfunction

  // One PHV through the stage
  class ma_item;
    ma_phv_t     phv;
    ma_phv_t     want;
    ma_phv_t     predicted;
    ma_phv_t     seen;
    bit          has_want;
    bit          predicted_set;
    bit          bank;
    int          id;
    int          hs_cycle = -1;
    int          admit_cycle = -1;
    int          lookup_cycle = -1;
    int          push_cycle = -1;
    int          valid_cycle = -1;
    int          out_cycle = -1;
    int unsigned offer_at;
    int unsigned frame_len;
    string       name;

    function new(ma_phv_t phv, string name = "");
      this.phv  = phv;
      this.name = name;
    endfunction

    function void expect_phv(ma_phv_t want);
      this.want = want;
      has_want  = 1'b1;
    endfunction

    function string label();
      return (name == "") ? $sformatf("PHV %0d", id) : $sformatf("PHV %0d (%s)", id, name);
    endfunction
  endclass

  // A slot in the stage, holding a PHV or a register access
  class ma_slot;
    ma_item    item;
    bit        is_ra;
    bit [31:0] ra_cmd;
    int        pos;
    int        admit_cycle;

    // Array words the slot reads and writes, known from its lookup
    bit        reads[2];
    bit        writes[2];
    bit [8:0]  index[2];
    int        forward_kind = -1;
    bit [3:0]  forward_stalls;

    // Events the PHV records as it leaves cycles 0, 4 and 6
    bit        bypass;
    bit        hit;
    bit        dup_hit;
    bit        no_action;
  endclass

  // Ready pattern of the PHV sink
  class ma_ready;
    int unsigned percent = 100;
    bit          blocked;

    function bit next();
      if (blocked) return 1'b0;
      if (percent >= 100) return 1'b1;
      return chance(percent);
    endfunction
  endclass

  // PHV source: random gaps, wire pacing or full rate
  class ma_source;
    virtual ma_if vif;
    ma_item       queue[$];
    ma_item       current;
    bit           taken;
    bit           hold;
    int unsigned  gap_percent;
    bit           paced;
    real          due;
    int unsigned  offered;
    int unsigned  stall_cycles;
    int unsigned  paced_stalls;
    int unsigned  next_id;

    function new(virtual ma_if vif);
      this.vif = vif;
    endfunction

    function ma_item send(ma_phv_t phv, string name = "", int unsigned frame_len = 64);
      ma_item item = new(phv, name);
      item.id = next_id++;
      item.frame_len = frame_len;
      queue.push_back(item);
      return item;
    endfunction

    function ma_item push(ma_item item);
      item.id = next_id++;
      queue.push_back(item);
      return item;
    endfunction

    function bit busy();
      return current != null || queue.size() != 0;
    endfunction

    function void flush();
      queue = {};
      current = null;
      taken = 1'b0;
      vif.in_valid = 1'b0;
    endfunction

    function void start_pacing();
      paced = 1'b1;
      due = real'(now_cycle);
    endfunction

    function void drive(ma_item item);
      vif.in_data = item.phv.data;
      vif.in_bitmap = item.phv.bitmap;
      vif.in_prog = item.phv.prog;
      vif.in_offset = item.phv.offset;
      vif.in_l4_csum = item.phv.l4_csum;
      vif.in_l4_sum = item.phv.l4_sum;
      vif.in_error = item.phv.error;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        #1;
        if (current != null && taken) begin
          current = null;
          taken   = 1'b0;
        end
        if (current == null && queue.size() != 0 && !hold && queue[0].offer_at <= now_cycle) begin
          bit go = paced ? (real'(now_cycle) >= due) : !chance(gap_percent);
          if (go) begin
            current = queue.pop_front();
            drive(current);
            offered++;
            // Frame of L bytes takes (L + 20) * 8 / 100 ns at 3.125 ns a cycle
            if (paced) due += real'(current.frame_len + 20) * 0.0256;
          end
        end
        vif.in_valid = current != null;
      end
    endtask
  endclass

  // APB4 requester
  class ma_apb;
    virtual ma_if vif;
    int unsigned  max_wait = 64;
    int unsigned  last_cycles;
    int unsigned  last_setup;
    int unsigned  last_done;
    int unsigned  accesses;
    bit           in_use;

    function new(virtual ma_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // Drive the setup phase now, just after an edge, and return after the edge that ends it
    task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strobe,
                  output bit [31:0] rdata, output bit error);
      int unsigned cycles = 0;

      // Wait for a transfer of another thread to end
      while (in_use) begin
        @(posedge vif.clk);
        #1;
      end
      in_use = 1'b1;
      last_setup = now_cycle;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.pwdata = wdata;
      vif.pstrb = write ? strobe : 4'h0;
      vif.pprot = 3'($urandom);

      // Reuse the random protection bits for address bits 1:0, which the stage ignores as
      // well, so that the tests draw the same random numbers as before
      vif.paddr = {addr[11:2], addr[1:0] | vif.pprot[1:0]};
      @(posedge vif.clk);
      #1;
      vif.penable = 1'b1;
      forever begin
        @(negedge vif.clk);
        cycles++;
        if (vif.pready === 1'b1) begin
          rdata = vif.prdata;
          error = vif.pslverr;
          break;
        end
        if (cycles >= max_wait) begin
          tally(1'b0, $sformatf(
                "APB %s of %03x: no o_pready in %0d access cycles",
                write ? "write" : "read",
                addr,
                cycles
                ));
          rdata = 32'hDEAD_BEEF;
          error = 1'b1;
          break;
        end
      end
      last_done = now_cycle;
      last_cycles = cycles;
      accesses++;
      @(posedge vif.clk);
      #1;
      idle();
      in_use = 1'b0;
    endtask

  endclass

  // Bench: neighbours, timing of the spec, scoreboard and register helpers
  class ma_bench;
    virtual ma_if vif;
    ma_source     source;
    ma_apb        apb;
    ma_ready      ready;
    string        test_name;
    int unsigned  seed;
    int unsigned  max_cycles = 3000000;
    bit           check_timing = 1;
    bit           ra_busy_slack;
    int unsigned  timing_fails;

    // Timing state at the start of the current cycle
    ma_item       waiting[$];
    ma_slot       slots[$];
    int           obuf;
    int           sweep_left;
    bit           enable;
    bit           ra_busy;
    bit           ra_pending;
    int           ra_count;
    bit [31:0]    ra_cmd;
    bit           ready_pred;
    bit           in_reset;

    // Scoreboard
    ma_item       accepted[$];
    ma_item       done[$];
    int unsigned  phv_in;
    int unsigned  phv_out;
    int unsigned  lookups;
    int           last_lookup = -10;
    int           last_activity;
    int unsigned  ra_completed;
    int           ra_done_cycle = -1;
    bit           ra_in_eight;
    int           ra_admit_cycle = -1;
    int unsigned  stall_cycles;

    // Counters and ERR_STATUS as a read shows them, recorded at the advance the spec gives
    bit [31:0]    shown_count[4];
    bit [2:0]     shown_err;

    // Match rows and action words keep their contents through reset, so a READBACK of one never
    // written since power-up loads staging registers the model cannot know
    bit           row_written[2][256];
    bit           act_written[2][16];
    bit           stage_unknown[bit [11:0]];

    // APB access being watched
    bit           setup_seen;
    bit [4:0]     status_setup;
    bit [31:0]    read_want;
    bit           read_want_err;
    bit           read_check;
    bit [31:0]    read_mask;
    bit           last_err;
    bit           last_want_err;
    bit           setup_hs;
    int           access_cycles;
    int           last_write_cycle = -1;

    function new(virtual ma_if vif, int unsigned seed);
      this.vif = vif;
      this.seed = seed;
      model = new();
      source = new(vif);
      apb = new(vif);
      ready = new();
    endfunction

    task step(int unsigned count = 1);
      repeat (count) begin
        @(posedge vif.clk);
        #1;
      end
    endtask

    task wait_cycle(int unsigned cycle);
      while (now_cycle < cycle) step(1);
    endtask

    task count_cycles();
      forever begin
        @(posedge vif.clk);
        now_cycle++;
      end
    endtask

    task sink_run();
      forever begin
        @(posedge vif.clk);
        #1;
        vif.out_ready = ready.next();
      end
    endtask

    // STATUS timing bits and bank as the spec has them at the start of this cycle
    function bit [4:0] status_now();
      bit drain = 1'b0;
      bit bank = model.active_bank();
      foreach (waiting[i]) if (waiting[i].bank != bank) drain = 1'b1;
      foreach (slots[i]) if (!slots[i].is_ra && slots[i].item.bank != bank) drain = 1'b1;
      return {ra_busy, waiting.size() == 0 && slots.size() == 0 && obuf == 0, sweep_left > 0, drain,
              bank};
    endfunction

    function void reset_timing();
      waiting = {};
      slots = {};
      obuf = 0;
      sweep_left = SWEEP_CYCLES;
      enable = 1'b0;
      ra_busy = 1'b0;
      ra_in_eight = 1'b0;
      ra_pending = 1'b0;
      ra_count = 0;
      ready_pred = 1'b0;
      phv_in = 0;
      phv_out = 0;
      stage_unknown.delete();
      foreach (shown_count[i]) shown_count[i] = 0;
      shown_err = 0;
      foreach (accepted[i]) accepted[i].out_cycle = -2;
      accepted = {};
    endfunction

    // Model step of a slot in the last cycle it spends in cycle 3
    function void lookup(ma_slot slot);
      if (slot.is_ra) begin
        bit err;
        for (int i = 0; i < 2; i++) begin
          slot.index[i] = model.ra_addr[8:0];
          slot.reads[i] = model.ra_addr[16] == i[0] && !slot.ra_cmd[0];
          slot.writes[i] = model.ra_addr[16] == i[0] && slot.ra_cmd[0];
        end
        err = model.write(MA_RA_CMD, slot.ra_cmd, 4'hF, 0, 1, 0, 0);
        tally(!err, "model refused an RA_CMD the bench had taken");
      end else begin
        slot.item.predicted = model.process(slot.item.phv, slot.item.bank);
        slot.item.predicted_set = 1'b1;
        tally(model.last_bypass == slot.bypass, $sformatf(
              "bench gateway of %s at cycle 0 differs from the model", slot.item.label()));
        slot.hit = model.last_hit;
        slot.dup_hit = model.last_hit_a && model.last_hit_b;
        slot.no_action = !model.last_bypass && !model.last_action_valid;
        slot.item.lookup_cycle = now_cycle;
        if (verbose) $display("look  [cycle %0d] %s hs %0d admit %0d bank %0d: %s", now_cycle, slot.item.label(), slot.item.hs_cycle, slot.item.admit_cycle,
                              slot.item.bank, model.last_text());
        for (int i = 0; i < 2; i++) begin
          slot.index[i] = model.last_index[i];
          slot.reads[i] = model.last_salu_enable[i];
          slot.writes[i] = model.last_salu_enable[i];
        end
        if (cover_notes) note_lookup(slot.item);
      end
      if (cover_notes) note_forward(slot);
      last_lookup = now_cycle;
      lookups++;
    endfunction

    // Record the model's view of one lookup
    function void note_lookup(ma_item item);
      ma_lookup_note_t note;
      ma_read_note_t read;
      note.bank = item.bank;
      note.error = item.phv.error;
      note.bypass = model.last_bypass;
      note.hit_a = model.last_hit_a;
      note.hit_b = model.last_hit_b;
      note.action_valid = model.last_action_valid;
      note.key_sel = model.banks[item.bank].key_sel;
      note.word = model.actions[item.bank][model.last_action];
      note.cond = model.last_cond;
      lookup_notes.push_back(note);
      read.cycle = now_cycle;
      read.bypass = model.last_bypass;
      read.row[0] = model.last_row_a;
      read.row[1] = model.last_row_b;
      read_notes.push_back(read);
      if (read_notes.size() > 16) void'(read_notes.pop_front());
    endfunction

    // Mark a slot that reads a word the slot just ahead of it writes back
    function void note_forward(ma_slot slot);
      ma_slot ahead;
      foreach (slots[k]) if (slots[k] == slot && k > 0) ahead = slots[k-1];
      if (ahead == null || ahead.pos != slot.pos + 2) return;
      for (int i = 0; i < 2; i++) begin
        if (!ahead.writes[i] || !slot.reads[i] || ahead.index[i] != slot.index[i]) continue;
        slot.forward_kind = ahead.is_ra ? 1 : slot.is_ra ? 2 : 0;
      end
    endfunction

    // Compare a PHV that left with its expectation
    function void compare(ma_item item, ma_phv_t seen);
      ma_phv_t want;
      if (!item.predicted_set) begin
        item.predicted = model.process(item.phv, item.bank);
        item.predicted_set = 1'b1;
        tally(1'b0, $sformatf("%s left before the bench timing let it reach its lookup",
                              item.label()));
      end
      want = item.has_want ? item.want : item.predicted;
      if (item.has_want && !phv_equal(item.want, item.predicted)) begin
        model_notes++;
        $display("note  [cycle %0d] model differs from the test's answer on %s: %s", now_cycle,
                 item.label(), ma_phv_diff(item.want, item.predicted));
      end
      tally(phv_equal(want, seen), $sformatf(
            "%s bank %0d, handshake cycle %0d: %s", item.label(), item.bank, item.hs_cycle,
            ma_phv_diff(want, seen)));
      if (verbose) $display("out   [cycle %0d] %s latency %0d", now_cycle, item.label(),
                            item.valid_cycle - item.hs_cycle);
    endfunction

    function ma_phv_t out_sample();
      ma_phv_t seen;
      seen.data = vif.out_data;
      seen.bitmap = vif.out_bitmap;
      seen.prog = vif.out_prog;
      seen.offset = vif.out_offset;
      seen.l4_csum = vif.out_l4_csum;
      seen.l4_sum = vif.out_l4_sum;
      seen.error = vif.out_error;
      return seen;
    endfunction

    function void timing_check(bit ok, string what);
      if (!check_timing) return;
      if (!ok) begin
        timing_fails++;
        if (timing_fails <= 12) tally(1'b0, what);
        else n_fail++;
      end
    endfunction

    // Expected read data of a register the model or the bench timing knows
    function void read_setup(bit [4:0] status);
      bit [11:0] a = {vif.paddr[11:2], 2'b00};
      read_want = model.read(a, read_want_err);
      read_mask = '1;
      read_check = 1'b1;
      if (a == MA_STATUS) read_want = {27'd0, status};
      if (a == MA_STATUS && ra_busy_slack && ra_done_cycle == int'(now_cycle) - 1)
        read_mask = ~32'h18;
      if ((a == MA_RA_RDATA_LO || a == MA_RA_RDATA_HI) && status[ST_RA_BUSY]) read_check = 1'b0;
      if (a == MA_ERR_STATUS) read_want = {29'd0, shown_err};
      if (a >= MA_CNT_IN && a <= MA_CNT_BYPASS) read_want = shown_count[(a-MA_CNT_IN)/4];
      if ((a >= MA_ERR_STATUS && a <= MA_CNT_BYPASS) && !check_timing && !status[ST_IDLE])
        read_check = 1'b0;
      if (stage_unknown.exists(a)) begin
        read_mask = (a == MA_ROW_ACTION) ? 32'h0000_0300 : (a == MA_ACT_META) ? 32'h8000_0000 : 0;
      end
    endfunction

    // Staging registers a READBACK or a write leaves known or not
    function void staging_effects(bit [11:0] a, bit [31:0] data, bit [3:0] strb);
      bit shadow = !model.active_bank();
      addr_list_t row_regs = row_staging_regs();
      addr_list_t act_regs = act_staging_regs();
      if (strb == 4'hF && stage_unknown.exists(a)) stage_unknown.delete(a);

      // A COMMIT of staging the bench does not know leaves a row or word it does not know
      if (a == MA_ROW_CMD) begin
        bit known = 1'b1;
        foreach (row_regs[r]) if (stage_unknown.exists(row_regs[r])) known = 1'b0;
        if (!data[16]) row_written[data[8]][data[7:0]] = known;
        else if (row_written[data[8]][data[7:0]])
          foreach (row_regs[r]) stage_unknown.delete(row_regs[r]);
        else foreach (row_regs[r]) stage_unknown[row_regs[r]] = 1'b1;
      end
      if (a == MA_ACT_CMD) begin
        bit known = 1'b1;
        foreach (act_regs[r]) if (stage_unknown.exists(act_regs[r])) known = 1'b0;
        if (!data[16]) act_written[shadow][data[3:0]] = known;
        else if (act_written[shadow][data[3:0]])
          foreach (act_regs[r]) stage_unknown.delete(act_regs[r]);
        else foreach (act_regs[r]) stage_unknown[act_regs[r]] = 1'b1;
      end
    endfunction

    // A write ends in this cycle: decide its response and pass it to the model
    function void write_done(bit [4:0] setup, bit [4:0] access);
      bit [11:0] a = {vif.paddr[11:2], 2'b00};
      bit [31:0] data = vif.pwdata;
      bit [3:0] strb = vif.pstrb;
      bit dut_err = vif.pslverr;
      bit drain, idle, busy, clearing, want_err;
      bit enable_before = model.enable;

      // Decide from the setup cycle, where the stage decodes the access
      drain = setup[ST_DRAIN];
      idle = setup[ST_IDLE];
      busy = setup[ST_RA_BUSY];
      clearing = setup[ST_CLEARING];

      if (a == MA_RA_CMD && strb == 4'hF && !busy) begin
        want_err = 1'b0;
        ra_cmd = data;
      end else begin
        want_err = model.write(vif.paddr, data, strb, drain, idle, busy, clearing);
      end
      last_want_err = want_err;
      if (cover_notes)
        apb_notes.push_back('{a, data, strb, 1'b1, dut_err, drain, idle, busy, clearing,
                              enable_before, setup_hs, access_cycles, now_cycle});
      last_write_cycle = now_cycle;
      tally(dut_err === want_err, $sformatf(
            "APB write %03x data %08x strobe %h: pslverr %b, expected %b (status %05b/%05b)",
            vif.paddr, data, strb, dut_err, want_err, setup, access));
      if (want_err) return;
      if (a == MA_ERR_STATUS) shown_err &= ~data[2:0];
      staging_effects(a, data, strb);

      // Row COMMIT lands in the cycle before o_pready, never a lookup cycle
      if (a == MA_ROW_CMD && !data[16] && last_lookup == int'(now_cycle) - 1)
        timing_check(1'b0, $sformatf(
                     "row COMMIT write cycle %0d is a lookup cycle of the bench timing",
                     now_cycle - 1));
    endfunction

    // Timing effects of a write taken in this cycle, seen from the next cycle
    function void write_effects();
      bit [11:0] a = {vif.paddr[11:2], 2'b00};
      if (last_want_err) return;
      if (a == MA_CTRL) begin
        enable = vif.pwdata[0];
        if (vif.pwdata[2]) sweep_left = SWEEP_CYCLES;
      end
      if (a == MA_RA_CMD) begin
        ra_busy = 1'b1;
        ra_pending = 1'b1;
        ra_count = 0;
      end
    endfunction

    // Record the events of a PHV slot that advances out of its cycle 0, 4 or 6
    function void record_events(ma_slot slot);
      ma_phv_t phv = slot.item.phv;
      ma_bank_t cfg = model.banks[slot.item.bank];
      case (slot.pos)
        0: begin
          slot.bypass = phv.error || (phv.bitmap & cfg.gw_mask) != cfg.gw_value;
          shown_count[0]++;
          if (slot.bypass) shown_count[3]++;
          if (phv.error) shown_err[MA_ERR_INPUT_ERROR] = 1'b1;
        end
        4: begin
          if (!slot.bypass) shown_count[slot.hit ? 1 : 2]++;
          if (slot.dup_hit) shown_err[MA_ERR_DUP_HIT] = 1'b1;
        end
        6: if (slot.no_action) shown_err[MA_ERR_NO_ACTION] = 1'b1;
        default: ;
      endcase
    endfunction

    // Slots, admission and the output buffer for one cycle
    function void advance(bit out_hs);
      bit stall = obuf == 2;
      bit push = 1'b0;
      // An access completes in its first cycle 8, whatever the stall, and RA_BUSY reads clear
      // from the next cycle
      bit ra_leaves = ra_in_eight;
      ra_in_eight = 1'b0;
      if (!stall) begin
        bit cycle0 = slots.size() != 0 && slots[slots.size()-1].pos == 0;
        foreach (slots[i]) if (slots[i].pos == 3) lookup(slots[i]);
        foreach (slots[i]) if (!slots[i].is_ra) record_events(slots[i]);
        if (cover_notes) begin
          foreach (slots[i]) begin
            if (slots[i].pos == 7 && slots[i].forward_kind >= 0)
              forward_notes.push_back('{slots[i].forward_kind, slots[i].forward_stalls});
          end
        end
        foreach (slots[i]) slots[i].pos++;
        foreach (slots[i]) if (slots[i].is_ra && slots[i].pos == 8) ra_in_eight = 1'b1;
        while (slots.size() != 0 && slots[0].pos > 8) begin
          ma_slot gone = slots.pop_front();
          if (!gone.is_ra) begin
            push = 1'b1;
            gone.item.push_cycle = now_cycle;
          end
        end
        if (sweep_left == 0 && !cycle0) begin
          bit phv_waits = waiting.size() != 0;
          if (ra_pending && (!phv_waits || ra_count >= RA_SKIP_LIMIT)) begin
            ma_slot slot = new();
            if (cover_notes) ra_notes.push_back('{ra_cmd[0], phv_waits});
            slot.is_ra = 1'b1;
            slot.ra_cmd = ra_cmd;
            slot.admit_cycle = now_cycle;
            slots.push_back(slot);
            ra_pending = 1'b0;
            ra_admit_cycle = now_cycle;
          end else if (phv_waits) begin
            ma_slot slot = new();
            slot.item = waiting.pop_front();
            slot.item.admit_cycle = now_cycle;
            slot.admit_cycle = now_cycle;
            slots.push_back(slot);
            if (ra_pending) ra_count++;
          end
        end
      end else begin
        stall_cycles++;
        if (cover_notes) begin
          foreach (slots[i]) begin
            stall_notes.push_back('{slots[i].is_ra, slots[i].pos});
            if (slots[i].forward_kind >= 0 && slots[i].pos inside {[4 : 7]})
              slots[i].forward_stalls[slots[i].pos-4] = 1'b1;
          end
        end
      end
      if (sweep_left > 0) sweep_left--;
      if (ra_leaves) begin
        ra_busy = 1'b0;
        ra_completed++;
        ra_done_cycle = now_cycle;
      end
      obuf = obuf - int'(out_hs) + int'(push);
    endfunction

    function int skid_count();
      int count = waiting.size();
      foreach (slots[i]) if (!slots[i].is_ra && slots[i].pos <= 1) count++;
      return count;
    endfunction

    // One cycle, sampled at the falling edge: input, register access, stage, output
    task monitor();
      bit [4:0] status_setup_cycle;
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          if (vif.in_ready !== 1'b0 || vif.out_valid !== 1'b0 || vif.pready !== 1'b0)
            tally(1'b0, $sformatf(
                  "outputs not low in reset (o_phv_ready %b o_phv_valid %b o_pready %b)",
                  vif.in_ready, vif.out_valid, vif.pready));
          if (in_reset && (vif.pslverr !== 1'b0 || vif.prdata !== '0))
            tally(1'b0, $sformatf("o_pslverr %b o_prdata %08x in reset", vif.pslverr,
                                  vif.prdata));
          in_reset = 1'b1;
          reset_timing();
          last_activity = now_cycle;
          continue;
        end
        in_reset = 1'b0;

        begin
          bit [4:0] status = status_now();
          bit in_hs = vif.in_valid === 1'b1 && vif.in_ready === 1'b1;
          bit enable_now = enable;
          bit clearing_now = sweep_left > 0;
          bit out_hs = vif.out_valid === 1'b1 && vif.out_ready === 1'b1;
          bit idle_before = status[ST_IDLE];

          // A PHV counts against IDLE from its handshake
          if (in_hs) status[ST_IDLE] = 1'b0;

          // Outputs the spec fixes in this cycle
          timing_check(vif.out_valid === (obuf > 0), $sformatf(
                       "o_phv_valid %b, spec timing has %0d PHVs in the output buffer",
                       vif.out_valid, obuf));
          timing_check(vif.in_ready === ready_pred, $sformatf(
                       "o_phv_ready %b, spec timing expects %b (skid %0d)", vif.in_ready,
                       ready_pred, skid_count()));
          if (vif.in_valid === 1'b1 && vif.in_ready !== 1'b1) begin
            source.stall_cycles++;
            if (source.paced) source.paced_stalls++;
          end

          // Input handshake, with the bank of this cycle
          if (in_hs && source.current != null && !source.taken) begin
            ma_item item = source.current;
            item.bank = model.active_bank();
            item.hs_cycle = now_cycle;
            source.taken = 1'b1;
            waiting.push_back(item);
            accepted.push_back(item);
            phv_in++;
            last_activity = now_cycle;
          end

          // Register access
          if (vif.psel === 1'b1 && vif.penable !== 1'b1) begin
            status_setup_cycle = status;
            setup_hs = in_hs && idle_before;
            access_cycles = 0;
            if (!vif.pwrite) read_setup(status);
          end
          if (vif.psel === 1'b1 && vif.penable === 1'b1) access_cycles++;
          if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1) begin
            last_activity = now_cycle;
            if (verbose)
              $display("apb   [cycle %0d] %s %03x data %08x strobe %h pslverr %b, status %05b",
                       now_cycle, vif.pwrite ? "write" : "read", vif.paddr,
                       vif.pwrite ? vif.pwdata : vif.prdata, vif.pstrb, vif.pslverr, status);

            // A refused access ends in its first access cycle
            if (vif.pslverr === 1'b1)
              tally(access_cycles == 1, $sformatf(
                    "refused APB %s %03x took %0d access cycles", vif.pwrite ? "write" : "read",
                    vif.paddr, access_cycles));
            if (vif.pwrite) begin
              write_done(status_setup_cycle, status);
            end else begin
              last_err = vif.pslverr;
              if (cover_notes)
                apb_notes.push_back('{{vif.paddr[11:2], 2'b00}, 32'd0, 4'h0, 1'b0, vif.pslverr,
                                      status_setup_cycle[ST_DRAIN], status_setup_cycle[ST_IDLE],
                                      status_setup_cycle[ST_RA_BUSY],
                                      status_setup_cycle[ST_CLEARING], enable, setup_hs,
                                      access_cycles, now_cycle});
              tally(vif.pslverr === read_want_err && (!read_check ||
                    (vif.prdata & read_mask) === (read_want & read_mask)), $sformatf(
                    "APB read %03x: data %08x pslverr %b, expected %08x pslverr %b%s", vif.paddr,
                    vif.prdata, vif.pslverr, read_want, read_want_err,
                    vif.paddr == MA_STATUS ? $sformatf(
                    " (setup cycle %0d, last access admitted %0d, done %0d)", now_cycle - 1,
                    ra_admit_cycle, ra_done_cycle) : ""));
            end
          end

          // Output handshake, in acceptance order
          if (vif.out_valid === 1'b1 && accepted.size() != 0 && accepted[0].valid_cycle < 0)
            accepted[0].valid_cycle = now_cycle;
          if (out_hs) begin
            last_activity = now_cycle;
            if (accepted.size() == 0) begin
              tally(1'b0, "PHV left that was never accepted");
            end else begin
              ma_item item = accepted.pop_front();
              item.out_cycle = now_cycle;
              item.seen = out_sample();
              compare(item, item.seen);
              done.push_back(item);
              phv_out++;
            end
          end

          // Stage, then the effects of a write taken in this cycle
          advance(out_hs && obuf > 0);
          if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1 && vif.pwrite)
            write_effects();
          ready_pred = enable_now && !clearing_now && skid_count() <= 1;
        end

        // Watchdog
        if (accepted.size() == 0 && !source.busy()) last_activity = now_cycle;
        if (now_cycle - last_activity > WATCHDOG && !ready.blocked) begin
          tally(1'b0, $sformatf("watchdog: nothing moved for %0d cycles, %0d PHVs outstanding",
                                WATCHDOG, accepted.size()));
          finish();
        end
        if (now_cycle > max_cycles) begin
          tally(1'b0, $sformatf("watchdog: test still running after %0d cycles", max_cycles));
          finish();
        end
      end
    endtask

    task start();
      vif.rst_n = 1'b0;
      apb.idle();
      vif.in_valid = 1'b0;
      vif.in_data = '0;
      vif.in_bitmap = '0;
      vif.in_prog = '0;
      vif.in_offset = '0;
      vif.in_l4_csum = '0;
      vif.in_l4_sum = '0;
      vif.in_error = 1'b0;
      vif.out_ready = 1'b0;
      fork
        count_cycles();
        monitor();
        source.run();
        sink_run();
      join_none
      reset(4);
    endtask

    // Hold reset for some cycles and release it just after an edge
    task reset(int unsigned cycles = 4, bit keep_source = 0);
      vif.rst_n = 1'b0;
      if (!keep_source) source.flush();
      step(cycles);
      model.reset();
      vif.rst_n = 1'b1;
    endtask

    // Register helpers
    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe = 4'hF);
      bit [31:0] rdata;
      bit        error;
      bit        row_cmd = addr[11:2] == MA_ROW_CMD[11:2] && strobe == 4'hF;
      bit        readback = data[16] && strobe == 4'hF &&
          (row_cmd || addr[11:2] == MA_ACT_CMD[11:2]);
      int unsigned low = 1;
      int unsigned high = 1;
      apb.transfer(1'b1, addr, data, strobe, rdata, error);
      if (row_cmd && !error) {low, high} = {32'd2, 32'd3};
      if (readback && !error) {low, high} = {32'd3, 32'd4};
      if ((apb.last_cycles < low || apb.last_cycles > high) && apb.last_cycles < apb.max_wait)
        tally(1'b0, $sformatf("APB write %03x data %08x took %0d access cycles, expected %0d to %0d",
                              addr, data, apb.last_cycles, low, high));
    endtask

    task write_err(bit [11:0] addr, bit [31:0] data, output bit error, input bit [3:0] strobe = 4'hF);
      bit [31:0] rdata;
      apb.transfer(1'b1, addr, data, strobe, rdata, error);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit error;
      apb.transfer(1'b0, addr, 32'd0, 4'h0, data, error);
      if (apb.last_cycles != 1 && apb.last_cycles < apb.max_wait)
        tally(1'b0, $sformatf("APB read %03x took %0d access cycles", addr, apb.last_cycles));
    endtask

    task status(output bit [31:0] value);
      read(MA_STATUS, value);
    endtask

    task set_enable(bit on);
      write(MA_CTRL, {31'd0, on});
    endtask

    task swap();
      write(MA_CTRL, {30'd0, 1'b1, enable});
    endtask

    task wait_status_clear(int bit_index, int unsigned limit = 5000);
      bit [31:0] value;
      int unsigned start_cycle = now_cycle;
      do begin
        status(value);
        if (now_cycle - start_cycle > limit) begin
          tally(1'b0, $sformatf("STATUS bit %0d still set after %0d cycles", bit_index, limit));
          return;
        end
      end while (value[bit_index]);
    endtask

    task wait_sweep();
      wait_status_clear(ST_CLEARING);
    endtask

    task wait_drain();
      wait_status_clear(ST_DRAIN);
    endtask

    task write_bank(bank_regs_t b);
      write(MA_KEY_SEL, b.key_sel);
      write(MA_GW_MASK, b.gw_mask);
      write(MA_GW_VALUE, b.gw_value);
      write(MA_DEFAULT_ACTION, b.default_action);
      write(MA_DEFAULT_DATA, b.default_data);
      for (int w = 0; w < 4; w++) begin
        write(MA_MATCH_MASK0 + 12'(4 * w), b.match_mask[w]);
        write(MA_REG_MASK0 + 12'(4 * w), b.reg_mask[w]);
      end
    endtask

    task write_action(int number, act_regs_t a);
      for (int j = 0; j < 4; j++) begin
        write(MA_ACT_OP0 + 12'(8 * j), a.op[j]);
        write(MA_ACT_CONST0 + 12'(8 * j), a.op_const[j]);
      end
      write(MA_ACT_META, a.meta);
      write(MA_ACT_SET, a.bitmap_set);
      write(MA_ACT_CLEAR, a.bitmap_clear);
      for (int i = 0; i < 2; i++) begin
        write(MA_ACT_SALU0_CTRL + 12'(16 * i), a.salu_ctrl[i]);
        write(MA_ACT_SALU0_UPDATE + 12'(16 * i), a.salu_update[i]);
        write(MA_ACT_SALU0_CONST + 12'(16 * i), a.salu_const[i]);
      end
      write(MA_ACT_CMD, {28'd0, 4'(number)});
    endtask

    task commit_row(bit way, bit [7:0] row, bit [127:0] key, bit [3:0] action, bit [31:0] data,
                    bit valid0, bit valid1);
      for (int w = 0; w < 4; w++) write(MA_ROW_KEY0 + 12'(4 * w), key[127-32*w-:32]);
      write(MA_ROW_ACTION, {22'd0, valid1, valid0, 4'd0, action});
      write(MA_ROW_DATA, data);
      commit_only(way, row);
    endtask

    task commit_only(bit way, bit [7:0] row);
      write(MA_ROW_CMD, {23'd0, way, row});
    endtask

    // Row valid in the active bank only, at its way A row
    task install(bit [127:0] key, bit [3:0] action, bit [31:0] data, bit way = 0);
      bit bank = model.active_bank();
      commit_row(way, way ? row_b_of(key) : row_a_of(key), key, action, data, !bank, bank);
    endtask

    task ra_start(bit is_write, bit array, bit [8:0] index, bit [63:0] word = 0);
      write(MA_RA_ADDR, {15'd0, array, 7'd0, index});
      if (is_write) begin
        write(MA_RA_WDATA_LO, word[31:0]);
        write(MA_RA_WDATA_HI, word[63:32]);
      end
      write(MA_RA_CMD, {31'd0, is_write});
    endtask

    task ra_wait();
      wait_status_clear(ST_RA_BUSY, 20000);
    endtask

    task ra_write(bit array, bit [8:0] index, bit [63:0] word);
      ra_start(1'b1, array, index, word);
      ra_wait();
    endtask

    task ra_read(bit array, bit [8:0] index, output bit [63:0] word);
      ra_start(1'b0, array, index);
      ra_wait();
      read(MA_RA_RDATA_LO, word[31:0]);
      read(MA_RA_RDATA_HI, word[63:32]);
    endtask

    // Read array words back and compare with the model; the reads themselves are checked
    task check_arrays(int unsigned count = 1024);
      bit [63:0] word;
      int unsigned differ = 0;
      for (int n = 0; n < int'(count); n++) begin
        int array = (count >= 1024) ? n / 512 : urange(0, 1);
        int index = (count >= 1024) ? n % 512 : urange(0, 511);
        ra_read(array[0], 9'(index), word);
        if (word != model.array_word(array, index)) differ++;
      end
      tally(differ == 0, $sformatf("%0d of %0d array words differ from the model", differ, count));
      $display("array [cycle %0d] %0d words read back", now_cycle, count);
    endtask

    // Read the counters and ERR_STATUS once idle; the monitor compares them with the model
    task check_counters();
      bit [31:0] value;
      wait_status_idle();
      read(MA_CNT_IN, value);
      tally(value == phv_in, $sformatf("CNT_IN %0d, %0d PHVs accepted", value, phv_in));
      read(MA_CNT_HIT, value);
      read(MA_CNT_MISS, value);
      read(MA_CNT_BYPASS, value);
      read(MA_ERR_STATUS, value);
      tally(shown_count[0] == model.cnt_in && shown_count[1] == model.cnt_hit &&
            shown_count[2] == model.cnt_miss && shown_count[3] == model.cnt_bypass, $sformatf(
            "bench counters %0d/%0d/%0d/%0d, model %0d/%0d/%0d/%0d", shown_count[0],
            shown_count[1], shown_count[2], shown_count[3], model.cnt_in, model.cnt_hit,
            model.cnt_miss, model.cnt_bypass));
      $display("count [cycle %0d] in %0d out %0d hit %0d miss %0d bypass %0d err %03b", now_cycle,
               phv_in, phv_out, model.cnt_hit, model.cnt_miss, model.cnt_bypass,
               model.err_status);
    endtask

    task wait_status_idle(int unsigned limit = 50000);
      bit [31:0] value;
      int unsigned start_cycle = now_cycle;
      do begin
        status(value);
        if (now_cycle - start_cycle > limit) begin
          tally(1'b0, $sformatf("STATUS %08x, not idle after %0d cycles", value, limit));
          return;
        end
      end while (!value[ST_IDLE] || value[ST_RA_BUSY]);
    endtask

    // Wait until every PHV has left
    task drain(int unsigned limit = 400000);
      int unsigned start_cycle = now_cycle;
      while (source.busy() || accepted.size() != 0) begin
        step(1);
        if (now_cycle - start_cycle > limit) begin
          tally(1'b0, $sformatf("drain: %0d PHVs outstanding after %0d cycles",
                                accepted.size() + source.queue.size(), limit));
          return;
        end
      end
    endtask

    task set_rates(int unsigned gap_percent, int unsigned ready_percent);
      source.gap_percent = gap_percent;
      source.paced = 1'b0;
      ready.percent = ready_percent;
    endtask

    task finish();
      if (model_notes != 0)
        $display("note  model differs from the tests' own answers on %0d PHVs", model_notes);
      if (timing_fails > 12) $display("note  %0d timing mismatches, the first 12 shown", timing_fails);
      $display("%0d passed, %0d failed", n_pass, n_fail);
      if (n_fail != 0 || n_pass == 0) $fatal(1, "test %s failed", test_name);
      $finish;
    endtask
  endclass

endpackage
