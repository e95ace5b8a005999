// Parser reference model

package prs_model_pkg;

  import gdp_pkg::*;
  import gdp_prs_pkg::*;

  // Bytes of one header that extraction copies into the PHV
  localparam int unsigned PRS_EXT_BYTES = 64;

  // Register offsets
  localparam bit [11:0] PRS_ID = 12'h000;
  localparam bit [11:0] PRS_CTRL = 12'h004;
  localparam bit [11:0] PRS_STATUS = 12'h008;
  localparam bit [11:0] PRS_START = 12'h00C;
  localparam bit [11:0] PRS_START_OFFSETS = 12'h010;
  localparam bit [11:0] PRS_PROGS = 12'h014;
  localparam bit [11:0] PRS_ERR_STATUS = 12'h018;
  localparam bit [11:0] PRS_PKT_IN = 12'h020;
  localparam bit [11:0] PRS_PHV_OUT = 12'h024;
  localparam bit [11:0] PRS_ERRORS = 12'h028;
  localparam bit [11:0] PRS_CNT_CLEAR = 12'h02C;
  localparam bit [11:0] PRS_COMMIT = 12'h040;
  localparam bit [11:0] PRS_READBACK = 12'h044;
  localparam bit [11:0] PRS_STAGE_VALUE0 = 12'h080;
  localparam bit [11:0] PRS_STAGE_VALUE1 = 12'h084;
  localparam bit [11:0] PRS_STAGE_MASK0 = 12'h088;
  localparam bit [11:0] PRS_STAGE_MASK1 = 12'h08C;
  localparam bit [11:0] PRS_STAGE_VALID = 12'h090;
  localparam bit [11:0] PRS_STAGE_ACTION0 = 12'h0A0;
  localparam bit [11:0] PRS_STAGE_ACTION1 = 12'h0A4;
  localparam bit [11:0] PRS_STAGE_ACTION2 = 12'h0A8;
  localparam bit [11:0] PRS_STAGE_ACTION3 = 12'h0AC;

  // Defined bits of the RW registers
  localparam bit [31:0] PRS_CTRL_BITS = 32'h0000_0001;
  localparam bit [31:0] PRS_START_BITS = 32'h0000_01FF;
  localparam bit [31:0] PRS_OFFSETS_BITS = 32'h3F3F_3F3F;
  localparam bit [31:0] PRS_PROGS_BITS = 32'h0000_0F0F;
  localparam bit [31:0] PRS_KEY_HI_BITS = 32'h0000_01FF;
  localparam bit [31:0] PRS_VALID_BITS = 32'h0000_0001;
  localparam bit [31:0] PRS_ACTION0_BITS = 32'h3F3F_3FFF;
  localparam bit [31:0] PRS_ACTION1_BITS = 32'h010F_FF3F;
  localparam bit [31:0] PRS_ACTION2_BITS = 32'h01F1_FF9F;
  localparam bit [31:0] PRS_ACTION3_BITS = 32'hFF3F_0303;

  // Cause bits
  localparam int PRS_NO_MATCH = 0;
  localparam int PRS_DEPTH = 1;
  localparam int PRS_WINDOW = 2;
  localparam int PRS_SHORT = 3;
  localparam int PRS_ODD = 4;
  localparam int PRS_UPSTREAM = 5;

  // One TCAM entry in register terms, action word w at [32*w +: 32]
  typedef struct packed {
    bit [127:0] action;
    bit         valid;
    bit [40:0]  mask;
    bit [40:0]  value;
  } prs_entry_t;

  // Action fields, decoded from the register words
  typedef struct {
    int unsigned next_state;
    int unsigned next_off[4];
    int unsigned len_const;
    int unsigned len_sel;
    int unsigned len_mode;
    bit          done;
    bit          inst_en;
    int unsigned inst;
    bit          ext_en;
    int unsigned ext_base;
    bit          prog_en;
    bit [3:0]    prog;
    bit          ip_mark;
    bit          ip_v6;
    bit          l4_mark;
    bit          l4_udp_len;
    int unsigned l4_csum_off;
    bit [7:0]    l4_proto;
  } prs_action_t;

  function automatic prs_action_t prs_decode(bit [127:0] words);
    prs_action_t a;
    bit [31:0] w0, w1, w2, w3;
    w0 = words[31:0];
    w1 = words[63:32];
    w2 = words[95:64];
    w3 = words[127:96];
    a.next_state = w0[7:0];
    a.next_off[0] = w0[13:8];
    a.next_off[1] = w0[21:16];
    a.next_off[2] = w0[29:24];
    a.next_off[3] = w1[5:0];
    a.len_const = w1[15:8];
    a.len_sel = w1[17:16];
    a.len_mode = w1[19:18];
    a.done = w1[24];
    a.inst = w2[4:0];
    a.inst_en = w2[7];
    a.ext_base = w2[15:8];
    a.ext_en = w2[16];
    a.prog = w2[23:20];
    a.prog_en = w2[24];
    a.ip_mark = w3[0];
    a.ip_v6 = w3[1];
    a.l4_mark = w3[8];
    a.l4_udp_len = w3[9];
    a.l4_csum_off = w3[21:16];
    a.l4_proto = w3[31:24];
    return a;
  endfunction

  // Entry with the undefined register bits cleared
  function automatic prs_entry_t prs_clean_entry(prs_entry_t e);
    e.action[31:0] &= PRS_ACTION0_BITS;
    e.action[63:32] &= PRS_ACTION1_BITS;
    e.action[95:64] &= PRS_ACTION2_BITS;
    e.action[127:96] &= PRS_ACTION3_BITS;
    return e;
  endfunction

  function automatic int unsigned prs_header_len(prs_action_t a, bit [7:0] b);
    case (a.len_mode)
      0: return a.len_const;
      1: return a.len_const + 4 * b[3:0];
      2: return a.len_const + 4 * b[7:4];
      default: return a.len_const + 8 * b;
    endcase
  endfunction

  function automatic int unsigned popcount64(bit [63:0] v);
    int unsigned n = 0;
    for (int j = 0; j < 64; j++) n += v[j];
    return n;
  endfunction

  // Lanes 0 to n - 1
  function automatic bit [63:0] prs_keep_of(int unsigned n);
    bit [63:0] keep = '0;
    for (int j = 0; j < 64; j++) keep[j] = (j < n);
    return keep;
  endfunction

  class prs_packet;
    byte unsigned data[$];
    bit [63:0] tkeep[$];
    bit [63:0] ldata[$];
    bit tuser;
    string name;

    function int unsigned beats();
      if (tkeep.size() != 0) return tkeep.size();
      if (data.size() == 0) return 1;
      return (data.size() + 63) / 64;
    endfunction

    function bit [63:0] beat_keep(int unsigned beat);
      int unsigned count = beats();
      if (beat >= count) return '0;
      if (tkeep.size() != 0) return tkeep[beat];
      if (beat + 1 < count) return '1;
      return prs_keep_of(data.size() - 64 * beat);
    endfunction

    function bit [511:0] beat_data(int unsigned beat);
      bit [511:0] word = '0;
      for (int unsigned j = 0; j < 64; j++)
      if (64 * beat + j < data.size()) word[8*j+:8] = data[64*beat+j];
      return word;
    endfunction
  endclass

  typedef struct packed {
    bit [1791:0] phv;
    bit [31:0]   bitmap;
    bit [3:0]    prog;
    bit [7:0]    offset;
    bit [15:0]   l4_csum;
    bit [15:0]   l4_sum;
    bit          error;
    bit [5:0]    cause;
  } prs_result_t;

  function automatic string prs_result_diff(prs_result_t expected, prs_result_t seen);
    string text = "";
    int shown = 0;
    if (expected.bitmap != seen.bitmap)
      text = {text, $sformatf(" bitmap %08h/%08h", expected.bitmap, seen.bitmap)};
    if (expected.prog != seen.prog)
      text = {text, $sformatf(" prog %0h/%0h", expected.prog, seen.prog)};
    if (expected.offset != seen.offset)
      text = {text, $sformatf(" offset %0d/%0d", expected.offset, seen.offset)};
    if (expected.l4_csum != seen.l4_csum)
      text = {text, $sformatf(" l4_csum %04h/%04h", expected.l4_csum, seen.l4_csum)};
    if (expected.l4_sum != seen.l4_sum)
      text = {text, $sformatf(" l4_sum %04h/%04h", expected.l4_sum, seen.l4_sum)};
    if (expected.error != seen.error)
      text = {text, $sformatf(" error %0b/%0b", expected.error, seen.error)};
    if (expected.cause != seen.cause)
      text = {text, $sformatf(" cause %02h/%02h", expected.cause, seen.cause)};
    if (expected.phv != seen.phv) begin
      text = {text, " phv"};
      for (int b = 0; b < 224; b++) begin
        if (expected.phv[8*b+:8] != seen.phv[8*b+:8]) begin
          if (shown < 4)
            text = {text, $sformatf(" [%0d] %02h/%02h", b, expected.phv[8*b+:8], seen.phv[8*b+:8])};
          shown++;
        end
      end
      if (shown > 4) text = {text, $sformatf(" and %0d more", shown - 4)};
    end
    if (text.len() != 0) text = {"expected/seen:", text};
    return text;
  endfunction

  // TCAM image at one point between COMMITs
  class prs_table;
    prs_entry_t entries[64];

    function prs_table copy();
      prs_table other = new();
      other.entries = entries;
      return other;
    endfunction
  endclass

  // Parse-graph interpreter over one TCAM image
  class prs_core;
    prs_entry_t         entries      [ 64];
    bit                 gen;
    bit           [7:0] state;
    bit           [5:0] offsets      [  4];
    bit           [3:0] default_prog;
    bit           [3:0] error_prog;

    // Window of the last packet
    byte unsigned       window       [256];
    int unsigned        pkt_len;
    bit                 longer;
    bit                 upstream;

    // Trace of the last parse
    int                 hit_entry    [  $];
    int unsigned        hit_start    [  $];
    int unsigned        hit_len      [  $];
    int                 lookups;
    int                 taken;

    // Images for a parse across COMMITs, and the image each lookup reads
    prs_table           tables       [  $];
    int unsigned        pick         [ 10];

    function new();
      foreach (entries[e]) entries[e] = '0;
      gen   = 0;
      state = 0;
      foreach (offsets[k]) offsets[k] = 0;
      default_prog = 0;
      error_prog   = 0;
    endfunction

    function void set_offsets(bit [31:0] word);
      for (int k = 0; k < 4; k++) offsets[k] = word[8*k+:6];
    endfunction

    // Fill the window from the first four beats
    function void capture(prs_packet pkt);
      int unsigned count = pkt.beats();
      int unsigned window_beats = (count < 4) ? count : 4;
      pkt_len  = 0;
      longer   = (count > 4);
      upstream = 0;
      foreach (window[p]) window[p] = 0;
      for (int unsigned beat = 0; beat < window_beats; beat++) begin
        bit [63:0] keep = pkt.beat_keep(beat);
        bit [511:0] word = pkt.beat_data(beat);
        int unsigned lanes = 64;
        if (beat + 1 == count) begin
          lanes = popcount64(keep);
          if (lanes == 0) lanes = 1;
          if (keep != prs_keep_of(popcount64(keep)) || keep == 0) upstream = 1;
          if (pkt.tuser) upstream = 1;
        end else if (keep != '1) begin
          upstream = 1;
        end
        for (int unsigned j = 0; j < lanes; j++) window[64*beat+j] = word[8*j+:8];
        pkt_len += lanes;
      end
    endfunction

    function byte unsigned at(int unsigned p);
      if (p >= 256) return 0;
      if (!longer && p >= pkt_len) return 0;
      return window[p];
    endfunction

    function bit [15:0] word_at(int unsigned p);
      return {at(p), at(p + 1)};
    endfunction

    function bit [40:0] key_at(bit [7:0] key_state, int unsigned pos, int unsigned key_off[4]);
      bit [40:0] key;
      key[40] = gen;
      key[39:32] = key_state;
      for (int k = 0; k < 4; k++) key[8*k+:8] = at(pos + key_off[k]);
      return key;
    endfunction

    function prs_entry_t entry_of(int n, int e);
      if (tables.size() == 0) return entries[e];
      return tables[pick[n]].entries[e];
    endfunction

    function int lookup(bit [40:0] key, int n = 0);
      for (int e = 0; e < 64; e++) begin
        prs_entry_t entry = entry_of(n, e);
        if (entry.valid && ((key ^ entry.value) & entry.mask) == 0) return e;
      end
      return -1;
    endfunction

    function prs_result_t run(prs_packet pkt);
      prs_result_t result;
      int unsigned pos = 0;
      int unsigned key_off[4];
      bit [7:0] key_state = state;
      bit [5:0] cause = 0;
      bit [3:0] prog = default_prog;
      bit l4_found = 0, ip_found = 0, ip_v6 = 0, udp_len = 0;
      int unsigned l4_start = 0, ip_start = 0, csum_off = 0;
      bit [7:0] proto = 0;
      bit [15:0] sum, l4_length;
      int unsigned end_pos;

      capture(pkt);
      result = '0;
      hit_entry.delete();
      hit_start.delete();
      hit_len.delete();
      lookups = 0;
      taken   = 0;
      for (int k = 0; k < 4; k++) key_off[k] = offsets[k];
      if (upstream) cause[PRS_UPSTREAM] = 1;

      // Walk the graph
      end_pos = 0;
      for (int n = 0; n < 10; n++) begin
        bit [40:0] key = key_at(key_state, pos, key_off);
        int hit = lookup(key, n);
        prs_action_t a;
        int unsigned len;
        lookups++;
        if (hit < 0) begin
          cause[PRS_NO_MATCH] = 1;
          break;
        end
        a   = prs_decode(entry_of(n, hit).action);
        len = prs_header_len(a, key[8*a.len_sel+:8]);
        hit_entry.push_back(hit);
        hit_start.push_back(pos);
        hit_len.push_back(len);
        if (pos + len > 255) cause[PRS_WINDOW] = 1;
        if (!longer && pos + len > pkt_len) cause[PRS_SHORT] = 1;
        if (cause[PRS_WINDOW] || cause[PRS_SHORT]) break;

        // Apply the action
        if (a.inst_en) result.bitmap[a.inst] = 1;
        if (a.ext_en)
          for (int unsigned j = 0; j < len && j < PRS_EXT_BYTES; j++)
          if (a.ext_base + j < 224) result.phv[8*(a.ext_base+j)+:8] = at(pos + j);
        if (a.prog_en) prog = a.prog;
        if (a.l4_mark && !l4_found) begin
          l4_found = 1;
          l4_start = pos;
          csum_off = a.l4_csum_off;
          proto = a.l4_proto;
          udp_len = a.l4_udp_len;
        end else if (a.ip_mark && !l4_found) begin
          ip_found = 1;
          ip_start = pos;
          ip_v6 = a.ip_v6;
        end
        taken++;
        pos += len;
        key_state = a.next_state;
        for (int k = 0; k < 4; k++) key_off[k] = a.next_off[k];
        if (a.done) break;
        if (n == 9) cause[PRS_DEPTH] = 1;
      end
      end_pos = pos;

      // Checksum metadata
      if (l4_found) begin
        result.l4_csum = word_at(l4_start + csum_off);
        if (result.l4_csum == 16'h0000 && proto != 8'd17) result.l4_csum = 16'hFFFF;
        sum = 0;
        if (ip_found) begin
          if (ip_v6)
            for (int w = 0; w < 16; w++) sum = ones_add(sum, word_at(ip_start + 8 + 2 * w));
          else for (int w = 0; w < 4; w++) sum = ones_add(sum, word_at(ip_start + 12 + 2 * w));
        end
        sum = ones_add(sum, {8'h00, proto});
        if (udp_len) l4_length = word_at(l4_start + 4);
        else if (ip_found && ip_v6)
          l4_length = word_at(ip_start + 4) + 16'd40 - 16'(l4_start - ip_start);
        else if (ip_found) l4_length = word_at(ip_start + 2) - 16'(l4_start - ip_start);
        else l4_length = 0;
        sum = ones_add(sum, l4_length);
        for (int unsigned p = l4_start; p < end_pos; p += 2) begin
          bit [7:0] high, low;
          high = (p == l4_start + csum_off || p == l4_start + csum_off + 1) ? 8'h00 : at(p);
          low  = 8'h00;
          if (p + 1 < end_pos && p + 1 != l4_start + csum_off && p + 1 != l4_start + csum_off + 1)
            low = at(p + 1);
          sum = ones_add(sum, {high, low});
        end
        result.l4_sum = sum;
        if ((end_pos - l4_start) % 2 == 1) cause[PRS_ODD] = 1;
      end

      result.offset = end_pos;
      result.cause  = cause;
      result.error  = (cause != 0);
      result.prog   = (cause != 0) ? error_prog : prog;
      return result;
    endfunction
  endclass

  class prs_model;
    prs_core core;
    bit [31:0] ctrl;
    bit [31:0] start;
    bit [31:0] start_offsets;
    bit [31:0] progs;
    bit [31:0] stage[10];

    function new();
      core = new();
      reset();
    endfunction

    function void reset();
      ctrl = 0;
      start = 0;
      start_offsets = 0;
      progs = 0;
      foreach (stage[r]) stage[r] = 0;
      foreach (core.entries[e]) core.entries[e].valid = 0;
      core.set_offsets(0);
      sync();
    endfunction

    // Copy, for predicting under two register states
    function prs_model copy();
      prs_model other = new();
      other.ctrl = ctrl;
      other.start = start;
      other.start_offsets = start_offsets;
      other.progs = progs;
      other.stage = stage;
      other.core.entries = core.entries;
      other.core.set_offsets(
          {
          2'b0, core.offsets[3], 2'b0, core.offsets[2], 2'b0, core.offsets[1], 2'b0, core.offsets[0]
          });
      other.sync();
      return other;
    endfunction

    // Push START and PROGS into the interpreter
    function void sync();
      core.gen = start[8];
      core.state = start[7:0];
      core.default_prog = progs[3:0];
      core.error_prog = progs[11:8];
    endfunction

    // Staging register index of an offset, or -1
    static function int stage_index(bit [11:0] addr);
      case (addr)
        PRS_STAGE_VALUE0: return 0;
        PRS_STAGE_VALUE1: return 1;
        PRS_STAGE_MASK0: return 2;
        PRS_STAGE_MASK1: return 3;
        PRS_STAGE_VALID: return 4;
        PRS_STAGE_ACTION0: return 6;
        PRS_STAGE_ACTION1: return 7;
        PRS_STAGE_ACTION2: return 8;
        PRS_STAGE_ACTION3: return 9;
        default: return -1;
      endcase
    endfunction

    static function bit [31:0] stage_bits(int r);
      case (r)
        0, 2: return 32'hFFFF_FFFF;
        1, 3: return PRS_KEY_HI_BITS;
        4: return PRS_VALID_BITS;
        6: return PRS_ACTION0_BITS;
        7: return PRS_ACTION1_BITS;
        8: return PRS_ACTION2_BITS;
        9: return PRS_ACTION3_BITS;
        default: return 0;
      endcase
    endfunction

    static function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb,
                                     bit [31:0] bits);
      bit [31:0] lanes;
      for (int b = 0; b < 4; b++) lanes[8*b+:8] = {8{strb[b]}};
      return ((old & ~lanes) | (data & lanes)) & bits;
    endfunction

    function void apb_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [11:0] reg_addr = {addr[11:2], 2'b00};
      int r = stage_index(reg_addr);
      int e = data[5:0];
      if (r >= 0) begin
        stage[r] = merge(stage[r], data, strb, stage_bits(r));
        return;
      end
      case (reg_addr)
        PRS_CTRL: ctrl = merge(ctrl, data, strb, PRS_CTRL_BITS);
        PRS_START: begin
          start = merge(start, data, strb, PRS_START_BITS);
          core.set_offsets(start_offsets);
        end
        PRS_START_OFFSETS: start_offsets = merge(start_offsets, data, strb, PRS_OFFSETS_BITS);
        PRS_PROGS: progs = merge(progs, data, strb, PRS_PROGS_BITS);
        PRS_COMMIT:
        if (strb[0]) begin
          core.entries[e].value  = {stage[1][8:0], stage[0]};
          core.entries[e].mask   = {stage[3][8:0], stage[2]};
          core.entries[e].valid  = stage[4][0];
          core.entries[e].action = {stage[9], stage[8], stage[7], stage[6]};
        end
        PRS_READBACK:
        if (strb[0]) begin
          stage[0] = core.entries[e].value[31:0];
          stage[1] = {23'd0, core.entries[e].value[40:32]};
          stage[2] = core.entries[e].mask[31:0];
          stage[3] = {23'd0, core.entries[e].mask[40:32]};
          stage[4] = {31'd0, core.entries[e].valid};
          stage[6] = core.entries[e].action[31:0];
          stage[7] = core.entries[e].action[63:32];
          stage[8] = core.entries[e].action[95:64];
          stage[9] = core.entries[e].action[127:96];
        end
        default: ;
      endcase
      sync();
    endfunction

    // Counters, STATUS and ERR_STATUS are not modelled and read as zero here
    function bit [31:0] reg_read(bit [11:0] addr);
      bit [11:0] reg_addr = {addr[11:2], 2'b00};
      int r = stage_index(reg_addr);
      if (r >= 0) return stage[r];
      case (reg_addr)
        PRS_ID: return PRS_ID_VALUE;
        PRS_CTRL: return ctrl;
        PRS_START: return start;
        PRS_START_OFFSETS: return start_offsets;
        PRS_PROGS: return progs;
        default: return 0;
      endcase
    endfunction

    function prs_result_t predict(prs_packet pkt);
      return core.run(pkt);
    endfunction

    function bit [5:0] causes(prs_packet pkt);
      prs_result_t result = predict(pkt);
      return result.cause;
    endfunction

    // Every result a packet can show while COMMITs change the TCAM through the given images.
    // Each lookup reads one image whole, and never an older one than the lookup before it.
    // For each result, newest gives the lowest image its last lookup can have read.
    function void predict_across(prs_packet pkt, prs_table images[$], ref prs_result_t results[$],
                                 ref int unsigned newest[$]);
      int unsigned count = images.size();
      results.delete();
      newest.delete();
      if (count == 0) return;
      core.tables = images;
      foreach (core.pick[n]) core.pick[n] = 0;
      forever begin
        prs_result_t result = core.run(pkt);
        int          used = core.lookups;
        int          found = -1;
        int          p;
        foreach (results[i]) if (results[i] == result) found = i;
        if (found < 0) begin
          results.push_back(result);
          newest.push_back(core.pick[used-1]);
        end else if (core.pick[used-1] < newest[found]) begin
          newest[found] = core.pick[used-1];
        end

        // Step to the next order, changing only lookups that this parse made
        p = used - 1;
        while (p >= 0 && core.pick[p] == count - 1) p--;
        if (p < 0) break;
        core.pick[p]++;
        for (int q = p + 1; q < 10; q++) core.pick[q] = core.pick[p];
      end
      core.tables.delete();
    endfunction

    // Image of the TCAM as it stands
    function prs_table snapshot();
      prs_table image = new();
      image.entries = core.entries;
      return image;
    endfunction
  endclass

  function automatic string prs_aim_name(int aim);
    case (aim)
      0: return "clean";
      1: return "nomatch";
      2: return "depth";
      3: return "window";
      4: return "short";
      5: return "odd";
      default: return "upstream";
    endcase
  endfunction

  class prs_graph_gen;
    prs_core            core;
    bit          [31:0] offsets_word;
    int unsigned        rng;
    int unsigned        count;
    bit          [ 7:0] states       [$];

    // Packets per aim (clean, no match, depth, window, short, odd, upstream)
    int unsigned        made         [7];

    function new(int unsigned seed);
      rng = seed ^ 32'h9E37_79B9;
      if (rng == 0) rng = 32'h1234_5678;
      for (int i = 0; i < 4; i++) void'(next());
      core  = new();
      count = 0;
      foreach (made[i]) made[i] = 0;
      clear();
    endfunction

    // Generator's own xorshift stream, independent of the simulator's seeds
    function int unsigned next();
      rng ^= rng << 13;
      rng ^= rng >> 17;
      rng ^= rng << 5;
      return rng;
    endfunction

    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return next() % n;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function void clear();
      foreach (core.entries[e]) core.entries[e] = '0;
      core.gen = 0;
      core.state = 0;
      offsets_word = 0;
      core.set_offsets(0);
      core.default_prog = 0;
      core.error_prog   = 0;
      states.delete();
    endfunction

    function void add_entry(int unsigned idx, bit [40:0] value, bit [40:0] mask, bit valid,
                            bit [31:0] action0, bit [31:0] action1, bit [31:0] action2,
                            bit [31:0] action3);
      prs_entry_t e;
      e.value = value;
      e.mask = mask;
      e.valid = valid;
      e.action = {action3, action2, action1, action0};
      core.entries[idx%64] = prs_clean_entry(e);
    endfunction

    function void set_start(bit gen, bit [7:0] state, bit [31:0] offsets_word);
      core.gen = gen;
      core.state = state;
      this.offsets_word = offsets_word & PRS_OFFSETS_BITS;
      core.set_offsets(offsets_word);
    endfunction

    function void set_progs(bit [3:0] default_prog, bit [3:0] error_prog);
      core.default_prog = default_prog;
      core.error_prog   = error_prog;
    endfunction

    // Load every one of the 64 entries, so that nothing of an earlier graph stays valid
    function void writes(ref bit [11:0] addr[$], ref bit [31:0] data[$]);
      addr.delete();
      data.delete();
      for (int e = 0; e < 64; e++) begin
        prs_entry_t entry = core.entries[e];
        bit [31:0] words[9];
        words = '{
            entry.value[31:0],
            {23'd0, entry.value[40:32]},
            entry.mask[31:0],
            {23'd0, entry.mask[40:32]},
            {31'd0, entry.valid},
            entry.action[31:0],
            entry.action[63:32],
            entry.action[95:64],
            entry.action[127:96]
        };
        for (int r = 0; r < 9; r++) begin
          addr.push_back(
              r < 5 ? PRS_STAGE_VALUE0 + 12'(4 * r) : PRS_STAGE_ACTION0 + 12'(4 * (r - 5)));
          data.push_back(words[r]);
        end
        addr.push_back(PRS_COMMIT);
        data.push_back(e);
      end
      addr.push_back(PRS_START_OFFSETS);
      data.push_back(offsets_word);
      addr.push_back(PRS_START);
      data.push_back({23'd0, core.gen, core.state});
      addr.push_back(PRS_PROGS);
      data.push_back({20'd0, core.error_prog, 4'd0, core.default_prog});
    endfunction

    // Expected result under the generator's own graph
    function prs_result_t predict(prs_packet pkt);
      return core.run(pkt);
    endfunction

    function int unsigned pick_offset();
      int unsigned r = below(100);
      if (r < 60) return below(16);
      if (r < 90) return below(64);
      return 56 + below(8);
    endfunction

    function bit [7:0] pick_state();
      int unsigned r = below(100);
      if (r < 85) return states[below(states.size())];
      return 8'(next());
    endfunction

    function bit [7:0] pick_key_mask();
      int unsigned r = below(100);
      if (r < 40) return 8'h00;
      if (r < 75) return 8'hFF;
      return 8'(next());
    endfunction

    function bit [31:0] random_action0();
      return {
        2'b0, 6'(pick_offset()), 2'b0, 6'(pick_offset()), 2'b0, 6'(pick_offset()), pick_state()
      };
    endfunction

    function bit [31:0] random_action1();
      int unsigned mode = below(4);
      int unsigned len_const;
      int unsigned r = below(100);
      if (mode == 0) begin
        if (r < 20) len_const = 0;
        else if (r < 60) len_const = 1 + below(40);
        else if (r < 75) len_const = 2 * below(20) + 1;
        else if (r < 90) len_const = below(256);
        else len_const = (below(2) == 0) ? 14 : 20;
      end else if (mode == 3) begin
        len_const = (r < 50) ? 8 : below(16);
      end else begin
        len_const = below(24);
      end
      return {
        7'd0, chance(30), 4'd0, 2'(mode), 2'(below(4)), 8'(len_const), 2'b0, 6'(pick_offset())
      };
    endfunction

    function bit [31:0] random_action2(bit [7:0] previous_base);
      int unsigned r = below(100);
      bit [7:0] base;
      if (r < 50) base = below(200);
      else if (r < 70) base = 200 + below(24);
      else if (r < 90) base = 224 + below(32);
      else base = previous_base + below(8);
      return {
        7'd0, chance(40), 4'(below(16)), 3'd0, chance(75), base, chance(75), 2'b0, 5'(below(32))
      };
    endfunction

    function bit [31:0] random_action3();
      int unsigned r = below(100);
      bit [7:0] proto;
      bit [5:0] csum_off;
      if (r < 30) proto = 17;
      else if (r < 60) proto = 6;
      else proto = 8'(next());
      r = below(100);
      if (r < 30) csum_off = 6;
      else if (r < 60) csum_off = 16;
      else csum_off = below(64);
      return {proto, 2'b0, csum_off, 6'd0, chance(50), chance(25), 6'd0, chance(50), chance(25)};
    endfunction

    function void make_random(int unsigned num_entries);
      int unsigned total = (num_entries < 1) ? 1 : (num_entries > 64 ? 64 : num_entries);
      int unsigned order[64];
      int unsigned slots;
      bit [7:0] previous_base = 0;
      bit gen;

      clear();
      gen   = below(2);

      // States of the graph
      slots = 2 + below(6);
      while (states.size() < slots) begin
        bit [7:0] s = 8'(next());
        bit seen = 0;
        foreach (states[i]) if (states[i] == s) seen = 1;
        if (!seen) states.push_back(s);
      end

      // Entry numbers, either packed low or spread over the TCAM
      foreach (order[i]) order[i] = i;
      if (chance(60))
        for (int i = 63; i > 0; i--) begin
          int j = below(i + 1);
          int unsigned swap = order[i];
          order[i] = order[j];
          order[j] = swap;
        end

      for (int t = 0; t < total; t++) begin
        bit [40:0] value, mask;
        bit [7:0] entry_state = (t < states.size()) ? states[t] : states[below(states.size())];
        bit [31:0] a0, a1, a2, a3;
        int unsigned r = below(100);

        // Key value and mask
        value[39:32] = entry_state;
        mask[39:32]  = chance(85) ? 8'hFF : 8'(next());
        for (int k = 0; k < 4; k++) begin
          mask[8*k+:8]  = pick_key_mask();
          value[8*k+:8] = 8'(next());
        end
        if (r < 70) begin
          value[40] = gen;
          mask[40]  = 1;
        end else if (r < 90) begin
          value[40] = below(2);
          mask[40]  = 0;
        end else begin
          value[40] = !gen;
          mask[40]  = 1;
        end

        // Overlap an earlier entry with a wider or narrower mask
        if (t > 0 && chance(20)) begin
          int unsigned other = order[below(t)];
          value = core.entries[other].value;
          mask  = core.entries[other].mask & {9'h1FF, 32'(next())};
          if (chance(30)) mask = core.entries[other].mask | {9'h000, 32'(next())};
        end

        a0 = random_action0();
        if (chance(10)) a0[7:0] = entry_state;
        a1 = random_action1();
        a2 = random_action2(previous_base);
        previous_base = a2[15:8];
        a3 = random_action3();

        // Some catch-all ends and some short loops for DEPTH
        r = below(100);
        if (r < 15) begin
          mask[31:0] = 0;
          a1[24] = 1;
        end else if (r < 25) begin
          a0[7:0] = entry_state;
          a1[24] = 0;
          a1[19:18] = 0;
          a1[15:8] = below(9);
        end
        add_entry(order[t], value, mask, chance(90), a0, a1, a2, a3);
      end

      set_start(gen, states[0], {
                2'b0,
                6'(pick_offset()),
                2'b0,
                6'(pick_offset()),
                2'b0,
                6'(pick_offset()),
                2'b0,
                6'(pick_offset())
                });
      set_progs(below(16), below(16));
    endfunction

    // Packet building
    byte unsigned buffer[320];
    bit           fixed [320];

    function byte unsigned byte_at(int unsigned p);
      return (p < 256) ? buffer[p] : 8'h00;
    endfunction

    function bit [40:0] key_of(bit gen, bit [7:0] state, int unsigned pos, int unsigned key_off[4]);
      bit [40:0] key;
      key[40] = gen;
      key[39:32] = state;
      for (int k = 0; k < 4; k++) key[8*k+:8] = byte_at(pos + key_off[k]);
      return key;
    endfunction

    // Entry can be matched at this step given the bytes already fixed
    function bit can_match(int e, bit [7:0] state, int unsigned pos, int unsigned key_off[4]);
      prs_entry_t entry = core.entries[e];
      if (!entry.valid) return 0;
      if (((({core.gen, state} ^ entry.value[40:32]) & entry.mask[40:32])) != 0) return 0;
      for (int k = 0; k < 4; k++) begin
        int unsigned p = pos + key_off[k];
        bit [7:0] m = entry.mask[8*k+:8];
        bit [7:0] v = entry.value[8*k+:8];
        if ((p >= 256 || fixed[p]) && ((byte_at(p) ^ v) & m) != 0) return 0;
      end
      return 1;
    endfunction

    // Some valid entry of the current generation serves this state
    function bit state_used(bit [7:0] state);
      for (int e = 0; e < 64; e++)
      if (core.entries[e].valid &&
          (({core.gen, state} ^ core.entries[e].value[40:32]) & core.entries[e].mask[40:32]) == 0)
        return 1;
      return 0;
    endfunction

    function int first_hit(bit [40:0] key);
      for (int e = 0; e < 64; e++)
      if (core.entries[e].valid && ((key ^ core.entries[e].value) & core.entries[e].mask) == 0)
        return e;
      return -1;
    endfunction

    // Write the free key bits of entry e, trying for a length that suits the aim
    function void fill_key(int e, int unsigned pos, int unsigned key_off[4], bit want_long);
      prs_entry_t  entry = core.entries[e];
      prs_action_t a = prs_decode(entry.action);
      for (int attempt = 0; attempt < 8; attempt++) begin
        bit [7:0] len_byte;
        int unsigned len;
        for (int k = 0; k < 4; k++) begin
          int unsigned p = pos + key_off[k];
          bit [7:0] m = entry.mask[8*k+:8];
          bit [7:0] v = entry.value[8*k+:8];
          bit [7:0] free = 8'(next());
          bit repeated = 0;
          if (k == a.len_sel && a.len_mode == 3 && !want_long) free = 8'(below(1 + attempt * 2));
          for (int j = 0; j < k; j++) if (key_off[j] == key_off[k]) repeated = 1;
          if (repeated) free = buffer[p];
          if (p < 256 && !fixed[p]) buffer[p] = (free & ~m) | (v & m);
        end
        len_byte = byte_at(pos + key_off[a.len_sel]);
        len = prs_header_len(a, len_byte);
        if (want_long ? (pos + len > 255) : (pos + len <= 255)) break;
      end
      for (int k = 0; k < 4; k++) begin
        int unsigned p = pos + key_off[k];
        if (p < 256) fixed[p] = 1;
      end
    endfunction

    // Try to leave every entry unmatched at this step
    function bit fill_no_match(bit [7:0] state, int unsigned pos, int unsigned key_off[4]);
      for (int attempt = 0; attempt < 16; attempt++) begin
        for (int k = 0; k < 4; k++) begin
          int unsigned p = pos + key_off[k];
          if (p < 256 && !fixed[p]) buffer[p] = 8'(next());
        end
        if (first_hit(key_of(core.gen, state, pos, key_off)) < 0) begin
          for (int k = 0; k < 4; k++) if (pos + key_off[k] < 256) fixed[pos+key_off[k]] = 1;
          return 1;
        end
      end
      return 0;
    endfunction

    function int choose(bit [7:0] state, int unsigned pos, int unsigned key_off[4], int step,
                        int aim, bit l4_seen);
      int candidates[$];
      int unsigned weights[$];
      int unsigned total = 0, r;
      for (int e = 0; e < 64; e++) begin
        if (can_match(e, state, pos, key_off)) begin
          prs_action_t a = prs_decode(core.entries[e].action);
          int unsigned w = 10;
          case (aim)
            0: if (a.done) w += 8 * step;
            2: begin
              if (a.done) w = 1;
              if (a.len_mode == 0 && a.len_const < 24) w += 20;
            end
            3: begin
              if (a.done) w = 2;
              if (a.len_mode == 3 || a.len_const > 64) w += 30;
            end
            5: begin
              if (a.l4_mark && !l4_seen) w += 40;
              if (l4_seen && a.len_mode == 0 && a.len_const % 2 == 1) w += 40;
              if (l4_seen && a.done) w += 10;
            end
            default: ;
          endcase
          if (a.l4_mark || a.ip_mark) w += 5;
          if (aim != 1 && !a.done && !state_used(a.next_state)) w = (w + 3) / 4;
          candidates.push_back(e);
          weights.push_back(w);
          total += w;
        end
      end
      if (candidates.size() == 0) return -1;
      r = below(total);
      foreach (candidates[i]) begin
        if (r < weights[i]) return candidates[i];
        r -= weights[i];
      end
      return candidates[0];
    endfunction

    // Aims: 0 clean, 1 no match, 2 depth, 3 window, 4 short, 5 odd, 6 upstream
    function prs_packet packet(int unsigned max_len);
      prs_packet pkt = new();
      int aim;
      int unsigned r = below(100);
      int unsigned pos = 0, last_start = 0, last_end = 0, need = 0, len;
      int unsigned key_off[4];
      bit [7:0] state = core.state;
      bit l4_seen = 0;
      int no_match_step = below(4);

      if (max_len < 1) max_len = 1;
      if (r < 45) aim = 0;
      else aim = 1 + below(6);
      made[aim]++;
      for (int p = 0; p < 320; p++) begin
        buffer[p] = 8'(next());
        fixed[p]  = 0;
      end
      for (int k = 0; k < 4; k++) key_off[k] = core.offsets[k];

      // Walk the graph
      for (int step = 0; step < 10; step++) begin
        int e, hit;
        prs_action_t a;
        int unsigned hdr_len;
        bit [40:0] key;
        if (aim == 1 && step == no_match_step && fill_no_match(state, pos, key_off)) break;
        e = choose(state, pos, key_off, step, aim, l4_seen);
        if (e < 0) begin
          for (int k = 0; k < 4; k++) if (pos + key_off[k] < 256) fixed[pos+key_off[k]] = 1;
          break;
        end
        fill_key(e, pos, key_off, aim == 3);
        key = key_of(core.gen, state, pos, key_off);
        hit = first_hit(key);
        if (hit < 0) break;
        a = prs_decode(core.entries[hit].action);
        hdr_len = prs_header_len(a, key[8*a.len_sel+:8]);
        if (pos + hdr_len > 255) break;
        if (a.l4_mark) l4_seen = 1;
        last_start = pos;
        last_end   = pos + hdr_len;
        pos += hdr_len;
        state = a.next_state;
        for (int k = 0; k < 4; k++) key_off[k] = a.next_off[k];
        if (a.done) break;
      end

      // Length that keeps every fixed key byte inside the packet
      need = pos;
      for (int p = 0; p < 256; p++) if (fixed[p] && p + 1 > need) need = p + 1;
      if (need == 0) need = 1;
      r = below(100);
      if (aim == 4 && last_end > last_start) len = last_start + below(last_end - last_start);
      else if (aim == 4) len = 1 + below(need);
      else if (aim == 3 && chance(50)) len = 257 + below(200);
      else if (r < 40) len = need;
      else if (r < 75) len = need + below(64);
      else len = need + below(max_len);
      if (len < 1) len = 1;
      if (len > max_len) len = max_len;

      for (int p = 0; p < len; p++) pkt.data.push_back(p < 256 ? buffer[p] : 8'(next()));
      pkt.tuser = 0;

      // Upstream faults, and harmless ones past the window
      if (aim == 6) begin
        int unsigned beats = pkt.beats();
        int unsigned kind = (beats > 4) ? 1 : below(4);
        if (kind == 0) begin
          pkt.tuser = 1;
        end else begin
          for (int b = 0; b < beats; b++) pkt.tkeep.push_back(pkt.beat_keep(b));
          if (kind == 1 && beats > 1) begin
            int unsigned b = below((beats - 1 < 4) ? beats - 1 : 4);
            int unsigned lane = below(64);
            pkt.tkeep[b][lane] = 0;
          end else if (kind == 2) begin
            pkt.tkeep[beats-1] = 0;
          end else begin
            int unsigned lane = below(64);
            pkt.tkeep[beats-1][lane] = !pkt.tkeep[beats-1][lane];
            if (pkt.tkeep[beats-1] == prs_keep_of(popcount64(pkt.tkeep[beats-1])))
              pkt.tkeep[beats-1] = 64'h8000_0000_0000_0001;
          end
        end
      end else if (pkt.beats() > 4 && chance(20)) begin
        int unsigned beats = pkt.beats();
        if (chance(50)) begin
          pkt.tuser = 1;
        end else begin
          int unsigned late_beat = 4 + below(beats - 4);
          int unsigned lane = below(64);
          for (int b = 0; b < beats; b++) pkt.tkeep.push_back(pkt.beat_keep(b));
          pkt.tkeep[late_beat][lane] = !pkt.tkeep[late_beat][lane];
        end
      end

      count++;
      pkt.name = $sformatf("rnd%0d_%s", count, prs_aim_name(aim));
      return pkt;
    endfunction
  endclass

endpackage
