// Match-action stage cover points

// The points are taken from the bench's notes, which the reference model and the bench's
// spec timing fill, and from the ports. Nothing inside the stage is read.
module ma_coverage;
  import gdp_ma_pkg::*;
  import ma_model_pkg::*;
  import ma_tb_pkg::*;

  // Path of a PHV through the gateway and both ways
  localparam int PATH_ERROR = 0;
  localparam int PATH_GATEWAY = 1;
  localparam int PATH_WAY_A = 2;
  localparam int PATH_WAY_B = 3;
  localparam int PATH_BOTH = 4;
  localparam int PATH_MISS = 5;

  // Reasons for PSLVERR
  localparam int ERR_UNMAPPED_READ = 0;
  localparam int ERR_UNMAPPED_WRITE = 1;
  localparam int ERR_READ_ONLY = 2;
  localparam int ERR_CTRL_STROBE = 3;
  localparam int ERR_W1C_STROBE = 4;
  localparam int ERR_COMMAND_STROBE = 5;
  localparam int ERR_BANK_DRAIN = 6;
  localparam int ERR_COMMIT_DRAIN = 7;
  localparam int ERR_RA_REGISTER_BUSY = 8;
  localparam int ERR_RA_COMMAND_BUSY = 9;
  localparam int ERR_CLEAR = 10;

  // Outcomes of a CLEAR
  localparam int CLEAR_TAKEN = 0;
  localparam int CLEAR_ENABLE_SET = 1;
  localparam int CLEAR_ENABLE_WRITTEN = 2;
  localparam int CLEAR_NOT_IDLE = 3;
  localparam int CLEAR_SETUP_HANDSHAKE = 4;
  localparam int CLEAR_RA_BUSY = 5;
  localparam int CLEAR_SWEEP = 6;

  // Lookup of a PHV
  covergroup cg_lookup with function sample (int path, int action, int bank);
    cp_path: coverpoint path {
      bins error_flag = {PATH_ERROR};
      bins gateway = {PATH_GATEWAY};
      bins way_a_only = {PATH_WAY_A};
      bins way_b_only = {PATH_WAY_B};
      bins both_ways = {PATH_BOTH};
      bins miss = {PATH_MISS};
    }
    cp_action: coverpoint action {
      bins hit_valid = {0}; bins hit_invalid = {1}; bins default_valid = {2};
      bins default_invalid = {3};
    }
    cp_bank: coverpoint bank {bins bank0 = {0}; bins bank1 = {1};}
  endgroup

  // One KEY_SEL word of a looked-up PHV
  covergroup cg_key with function sample (int select);
    cp_select: coverpoint select {
      bins bits8 = {[0 : 31]}; bins bits16 = {[32 : 63]}; bins bits32 = {[64 : 95]};
      bins none = {[96 : 127]};
    }
  endgroup

  // One enabled stateful instruction of a valid action
  covergroup cg_salu with function sample (
      int array, int index_src, int operand, int condition, int lo_kind, int hi_kind, int out_sel
  );
    cp_array: coverpoint array {bins array0 = {0}; bins array1 = {1};}
    cp_index: coverpoint index_src {bins hash = {0}; bins data = {1};}
    cp_operand: coverpoint operand {
      bins container = {0}; bins container_none = {1}; bins data = {2}; bins constant = {3};
    }
    cp_condition: coverpoint condition {
      bins always_true = {1};
      bins eq_false = {2};
      bins eq_true = {3};
      bins ne_false = {4};
      bins ne_true = {5};
      bins lt_false = {6};
      bins lt_true = {7};
      bins ge_false = {8};
      bins ge_true = {9};
      bins never_false = {10, 12, 14};
    }
    cp_lo_kind: coverpoint lo_kind {
      bins keep = {UPD_KEEP};
      bins set = {UPD_SET};
      bins add = {UPD_ADD};
      bins sub = {UPD_SUB};
      bins inc = {UPD_INC};
      bins max = {UPD_MAX};
      bins min = {UPD_MIN};
      bins bit_or = {UPD_OR};
      bins clear = {UPD_CLEAR};
      bins carry = {UPD_CARRY};
      bins unused = {[10 : 15]};
    }
    cp_hi_kind: coverpoint hi_kind {
      bins keep = {UPD_KEEP};
      bins set = {UPD_SET};
      bins add = {UPD_ADD};
      bins sub = {UPD_SUB};
      bins inc = {UPD_INC};
      bins max = {UPD_MAX};
      bins min = {UPD_MIN};
      bins bit_or = {UPD_OR};
      bins clear = {UPD_CLEAR};
      bins carry = {UPD_CARRY};
      bins unused = {[10 : 15]};
    }
    cp_out_sel: coverpoint out_sel {
      bins old_lo = {OUT_OLD_LO};
      bins old_hi = {OUT_OLD_HI};
      bins new_lo = {OUT_NEW_LO};
      bins new_hi = {OUT_NEW_HI};
      bins cond = {OUT_COND};
      bins zero = {[5 : 7]};
    }
  endgroup

  // One ALU operation of a valid action
  covergroup cg_alu with function sample (int op, int src_b, int dest, int src_a, int lanes);
    cp_op: coverpoint op {
      bins set = {OP_SET};
      bins add = {OP_ADD};
      bins sub = {OP_SUB};
      bins bit_and = {OP_AND};
      bins bit_or = {OP_OR};
      bins bit_xor = {OP_XOR};
      bins none = {6, 7};
    }
    cp_src_b: coverpoint src_b {
      bins constant = {SRC_B_CONST}; bins data = {SRC_B_DATA}; bins salu0 = {SRC_B_SALU0};
      bins salu1 = {SRC_B_SALU1};
    }
    x_op_src_b: cross cp_op, cp_src_b;
    cp_dest: coverpoint dest {
      bins bits8 = {[0 : 31]}; bins bits16 = {[32 : 63]}; bins bits32 = {[64 : 95]};
      bins none = {[96 : 127]};
    }
    cp_src_a: coverpoint src_a {
      bins bits8 = {[0 : 31]}; bins bits16 = {[32 : 63]}; bins bits32 = {[64 : 95]};
      bins none = {[96 : 127]};
    }
    cp_lanes: coverpoint lanes {bins all = {0}; bins some = {1}; bins none = {2};}
  endgroup

  // Whole action of a PHV
  covergroup cg_action with function sample (bit overlap, bit prog_en);
    cp_overlap: coverpoint overlap {bins same_byte = {1};}
    cp_prog: coverpoint prog_en {bins kept = {0}; bins replaced = {1};}
  endgroup

  // A slot reading the array word that the slot just ahead writes back
  covergroup cg_forward with function sample (int pair, bit stalled);
    cp_pair: coverpoint pair {bins phv_phv = {0}; bins write_phv = {1}; bins phv_read = {2};}
    cp_stall: coverpoint stalled {bins none = {0}; bins stalled = {1};}
    x_pair_stall: cross cp_pair, cp_stall;
  endgroup

  // Cycle of the later slot of a forwarding pair in a stalled cycle
  // A stall starts only as a PHV leaves cycle 8 and holds every slot where it is. The later
  // slot of a pair is then in cycle 7, 5, 4 or lower, because cycle 6 would need that PHV one
  // position ahead of the earlier slot, so cycle 6 has no bin.
  covergroup cg_forward_stall with function sample (int position);
    cp_position: coverpoint position {
      bins cycle4 = {4}; bins cycle5 = {5}; bins cycle7 = {7};
    }
  endgroup

  // Admission of a register access
  covergroup cg_ra with function sample (bit write, bit forced);
    cp_kind: coverpoint write {bins read = {0}; bins write = {1};}
    cp_slot: coverpoint forced {bins free_slot = {0}; bins after_32 = {1};}
    x_kind_slot: cross cp_kind, cp_slot;
  endgroup

  // Slots held by a stall, by cycle position
  // The slot that starts a stall has just left cycle 8 and slots are two positions apart, so
  // no slot is held in cycle 8.
  covergroup cg_stall with function sample (int phv_position, int ra_position);
    cp_phv: coverpoint phv_position {
      bins cycle0 = {0};
      bins cycle1 = {1};
      bins cycle2 = {2};
      bins cycle3 = {3};
      bins cycle4 = {4};
      bins cycle5 = {5};
      bins cycle6 = {6};
      bins cycle7 = {7};
    }
    cp_ra: coverpoint ra_position {bins before_read = {[0 : 5]}; bins read = {6}; bins update = {7};}
  endgroup

  // APB accesses that end with PSLVERR
  covergroup cg_apb_error with function sample (int reason);
    cp_reason: coverpoint reason {
      bins unmapped_read = {ERR_UNMAPPED_READ};
      bins unmapped_write = {ERR_UNMAPPED_WRITE};
      bins read_only = {ERR_READ_ONLY};
      bins ctrl_strobe = {ERR_CTRL_STROBE};
      bins err_status_strobe = {ERR_W1C_STROBE};
      bins command_strobe = {ERR_COMMAND_STROBE};
      bins bank_drain = {ERR_BANK_DRAIN};
      bins commit_drain = {ERR_COMMIT_DRAIN};
      bins ra_register_busy = {ERR_RA_REGISTER_BUSY};
      bins ra_command_busy = {ERR_RA_COMMAND_BUSY};
      bins clear_refused = {ERR_CLEAR};
    }
  endgroup

  // CTRL writes with CLEAR set
  covergroup cg_clear with function sample (int result);
    cp_result: coverpoint result {
      bins taken = {CLEAR_TAKEN};
      bins enable_set = {CLEAR_ENABLE_SET};
      bins enable_written = {CLEAR_ENABLE_WRITTEN};
      bins not_idle = {CLEAR_NOT_IDLE};
      bins setup_handshake = {CLEAR_SETUP_HANDSHAKE};
      bins ra_busy = {CLEAR_RA_BUSY};
      bins sweep = {CLEAR_SWEEP};
    }
  endgroup

  // SWAPs taken
  covergroup cg_swap with function sample (bit drain, bit enable);
    cp_drain: coverpoint drain {bins drain_clear = {0}; bins drain_set = {1};}
    cp_enable: coverpoint enable {bins cleared = {0}; bins kept = {1};}
  endgroup

  // Row COMMIT beside a lookup of the same row
  covergroup cg_commit with function sample (int neighbour);
    cp_neighbour: coverpoint neighbour {
      bins lookup_before = {0}; bins deferred = {1}; bins lookup_after = {2};
    }
  endgroup

  // Port events, one sample per cycle
  covergroup cg_port with function sample (bit input_held, bit output_held);
    cp_input_held: coverpoint input_held {bins held = {1};}
    cp_output_held: coverpoint output_held {bins held = {1};}
  endgroup

  cg_lookup        lookup_cg = new();
  cg_key           key_cg = new();
  cg_salu          salu_cg = new();
  cg_alu           alu_cg = new();
  cg_action        action_cg = new();
  cg_forward       forward_cg = new();
  cg_forward_stall forward_stall_cg = new();
  cg_ra            ra_cg = new();
  cg_stall         stall_cg = new();
  cg_apb_error     apb_error_cg = new();
  cg_clear         clear_cg = new();
  cg_swap          swap_cg = new();
  cg_commit        commit_cg = new();
  cg_port          port_cg = new();

  initial cover_notes = 1'b1;

  // Width class of a container, 3 for none
  function automatic int width_class(int number);
    if (number < 32) return 0;
    if (number < 64) return 1;
    if (number < 96) return 2;
    return 3;
  endfunction

  function automatic bit [3:0] width_lanes(int number);
    case (width_class(number))
      0: return 4'b0001;
      1: return 4'b0011;
      2: return 4'b1111;
      default: return 4'b0000;
    endcase
  endfunction

  // Sample the gateway, match and action of one lookup
  function automatic void sample_lookup(ma_lookup_note_t note);
    int path;
    bit hit = note.hit_a || note.hit_b;
    bit overlap = 0;
    bit [3:0] written[4];
    if (note.error) path = PATH_ERROR;
    else if (note.bypass) path = PATH_GATEWAY;
    else if (note.hit_a && note.hit_b) path = PATH_BOTH;
    else if (note.hit_a) path = PATH_WAY_A;
    else if (note.hit_b) path = PATH_WAY_B;
    else path = PATH_MISS;
    lookup_cg.sample(path, note.bypass ? -1 : (hit ? 0 : 2) + (note.action_valid ? 0 : 1),
                     note.bank);
    if (note.bypass) return;
    for (int w = 0; w < 4; w++) key_cg.sample(note.key_sel[8*w+:7]);
    if (!note.action_valid) return;

    // Stateful instructions
    for (int i = 0; i < 2; i++) begin
      bit [31:0] ctrl = note.word.salu_ctrl[i];
      bit [31:0] kinds = note.word.salu_update[i];
      bit holds = note.cond[i];
      int operand;
      if (!ctrl[0]) continue;
      case (ctrl[9:8])
        OPND_CONT: operand = ctrl[22:16] >= 96 ? 1 : 0;
        OPND_DATA: operand = 2;
        default: operand = 3;
      endcase
      salu_cg.sample(i, int'(ctrl[1]), operand, 2 * int'(ctrl[6:4]) + int'(holds),
                     int'(holds ? kinds[3:0] : kinds[7:4]),
                     int'(holds ? kinds[11:8] : kinds[15:12]), int'(ctrl[26:24]));
    end

    // ALU operations and the bytes each one writes
    for (int j = 0; j < 4; j++) begin
      bit [31:0] op = note.word.op[j];
      bit [3:0] lanes = width_lanes(op[14:8]);
      bit [3:0] enabled = op[7:4] & lanes;
      int lane_class = enabled == lanes ? 0 : enabled == 0 ? 2 : 1;
      alu_cg.sample(int'(op[2:0]), int'(op[25:24]), int'(op[14:8]), int'(op[22:16]),
                    lanes == 0 ? -1 : lane_class);
      written[j] = op[2:0] <= OP_XOR ? enabled : 4'b0000;
      for (int k = 0; k < j; k++)
        if (note.word.op[k][14:8] == op[14:8] && (written[k] & written[j]) != 0) overlap = 1;
    end
    action_cg.sample(overlap, note.word.meta[0]);
  endfunction

  // Classify an access that ended with PSLVERR
  function automatic int error_reason(ma_apb_note_t note);
    bit full = note.strb == 4'hF;
    if (!ma_model::is_mapped(note.addr)) return note.write ? ERR_UNMAPPED_WRITE : ERR_UNMAPPED_READ;
    if (!note.write) return -1;
    if (ma_model::is_read_only(note.addr)) return ERR_READ_ONLY;
    if (note.addr == MA_CTRL) return full ? ERR_CLEAR : ERR_CTRL_STROBE;
    if (note.addr == MA_ERR_STATUS) return full ? -1 : ERR_W1C_STROBE;
    if (note.addr inside {MA_ACT_CMD, MA_ROW_CMD, MA_RA_CMD} && !full) return ERR_COMMAND_STROBE;
    if (ma_model::is_bank_reg(note.addr) && note.drain) return ERR_BANK_DRAIN;
    if (note.addr == MA_ACT_CMD && !note.data[16] && note.drain) return ERR_COMMIT_DRAIN;
    if (note.addr inside {MA_RA_ADDR, MA_RA_WDATA_LO, MA_RA_WDATA_HI} && note.busy)
      return ERR_RA_REGISTER_BUSY;
    if (note.addr == MA_RA_CMD && note.busy) return ERR_RA_COMMAND_BUSY;
    return -1;
  endfunction

  function automatic int clear_result(ma_apb_note_t note);
    if (!note.error) return CLEAR_TAKEN;
    if (note.clearing) return CLEAR_SWEEP;
    if (note.busy) return CLEAR_RA_BUSY;
    if (note.enable) return CLEAR_ENABLE_SET;
    if (note.data[0]) return CLEAR_ENABLE_WRITTEN;
    if (note.setup_hs) return CLEAR_SETUP_HANDSHAKE;
    if (!note.idle) return CLEAR_NOT_IDLE;
    return -1;
  endfunction

  // Find a lookup of the committed row next to the write cycle
  function automatic void sample_commit(ma_apb_note_t note);
    int write_cycle = note.cycle - 1;
    bit way = note.data[8];
    foreach (read_notes[n]) begin
      if (read_notes[n].bypass || read_notes[n].row[way] != note.data[7:0]) continue;
      if (read_notes[n].cycle == write_cycle - 1) commit_cg.sample(note.cycles >= 3 ? 1 : 0);
      if (read_notes[n].cycle == write_cycle + 1) commit_cg.sample(2);
    end
  endfunction

  function automatic void sample_apb(ma_apb_note_t note);
    bit full = note.strb == 4'hF;
    if (note.error) apb_error_cg.sample(error_reason(note));
    if (!note.write) return;
    if (note.addr == MA_CTRL && full && note.data[2]) clear_cg.sample(clear_result(note));
    if (note.addr == MA_CTRL && full && note.data[1] && !note.error)
      swap_cg.sample(note.drain, note.data[0]);
    if (note.addr == MA_ROW_CMD && full && !note.data[16] && !note.error) sample_commit(note);
  endfunction

  // Take the notes of the last cycle once the bench monitor has written them
  always @(posedge tb_ma.clk) begin
    ma_forward_note_t forward;
    ma_ra_note_t      access;
    ma_stall_note_t   held;
    while (lookup_notes.size() != 0) sample_lookup(lookup_notes.pop_front());
    while (apb_notes.size() != 0) sample_apb(apb_notes.pop_front());
    while (forward_notes.size() != 0) begin
      forward = forward_notes.pop_front();
      forward_cg.sample(forward.kind, forward.stalls != 0);
      for (int p = 0; p < 4; p++) if (forward.stalls[p]) forward_stall_cg.sample(p + 4);
    end
    while (ra_notes.size() != 0) begin
      access = ra_notes.pop_front();
      ra_cg.sample(access.write, access.forced);
    end
    while (stall_notes.size() != 0) begin
      held = stall_notes.pop_front();
      stall_cg.sample(held.is_ra ? -1 : held.pos, held.is_ra ? held.pos : -1);
    end
  end

  always @(negedge tb_ma.clk) begin
    if (tb_ma.bus.rst_n === 1'b1)
      port_cg.sample(tb_ma.bus.in_valid === 1'b1 && tb_ma.bus.in_ready !== 1'b1,
                     tb_ma.bus.out_valid === 1'b1 && tb_ma.bus.out_ready !== 1'b1);
  end

endmodule

bind tb_ma ma_coverage coverage ();
