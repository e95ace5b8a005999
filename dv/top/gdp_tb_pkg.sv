// Top-level testbench classes

interface gdp_if (input logic clk);
  logic          rst_n;

  logic          phv_valid;
  logic          phv_ready;
  logic [1791:0] phv_data;
  logic [31:0]   phv_bitmap;
  logic [3:0]    phv_prog;
  logic [7:0]    phv_offset;
  logic [15:0]   phv_l4_csum;
  logic [15:0]   phv_l4_sum;

  logic          s_tvalid;
  logic          s_tready;
  logic [511:0]  s_tdata;
  logic [63:0]   s_tkeep;
  logic          s_tlast;
  logic          s_tuser;

  logic          m_tvalid;
  logic          m_tready;
  logic [511:0]  m_tdata;
  logic [63:0]   m_tkeep;
  logic          m_tlast;
  logic          m_tuser;

  logic          psel;
  logic          penable;
  logic          pwrite;
  logic [11:0]   paddr;
  logic [31:0]   pwdata;
  logic [3:0]    pstrb;
  logic [2:0]    pprot;
  logic [31:0]   prdata;
  logic          pready;
  logic          pslverr;
endinterface

package gdp_tb_pkg;
  import gdp_tb_types_pkg::*;
  import gdp_tb_ma_pkg::*;

  typedef byte unsigned bytes_t[$];

  // Register offsets
  localparam bit [11:0] REG_ID           = 12'h000;
  localparam bit [11:0] REG_CTRL         = 12'h004;
  localparam bit [11:0] REG_STATUS       = 12'h008;
  localparam bit [11:0] REG_SWAP         = 12'h00C;
  localparam bit [11:0] REG_MAX_LEN      = 12'h010;
  localparam bit [11:0] REG_ERR_STATUS   = 12'h014;
  localparam bit [11:0] REG_PROG_VALID   = 12'h018;
  localparam bit [11:0] REG_PKT_IN       = 12'h020;
  localparam bit [11:0] REG_PKT_OUT      = 12'h024;
  localparam bit [11:0] REG_ERRORS       = 12'h028;
  localparam bit [11:0] REG_TRUNCS       = 12'h02C;
  localparam bit [11:0] REG_DROPS        = 12'h030;
  localparam bit [11:0] REG_CNT_CLEAR    = 12'h034;
  localparam bit [11:0] REG_COMMIT       = 12'h040;
  localparam bit [11:0] REG_READBACK     = 12'h044;
  localparam bit [11:0] REG_STAGE_SLOT   = 12'h100;
  localparam bit [11:0] REG_STAGE_POLICY = 12'h180;

  // Error cause bits
  localparam int CAUSE_HDR_OVER = 0;
  localparam int CAUSE_RUNT     = 1;
  localparam int CAUSE_UDP_ZERO = 2;
  localparam int CAUSE_LEN_WRAP = 3;
  localparam int CAUSE_IN_ERR   = 4;
  localparam int CAUSE_TKEEP    = 5;
  localparam int CAUSE_TRUNC    = 6;
  localparam int CAUSE_NO_PROG  = 7;

  // Block constants
  localparam int PHV_BYTES     = 224;
  localparam int HDR_MAX       = 192;
  localparam int BEAT_BYTES    = 64;
  localparam int MAX_LEN_RESET = 9344;
  localparam int ID_VALUE      = 32'h4744_0100;
  localparam int LATENCY       = 10;
  localparam int WATCHDOG      = 20000;

  localparam bit [31:0] SLOT_MASK   = 32'h031F_7FFF;
  localparam bit [31:0] POLICY_MASK = 32'h7F7F_7F7F;

  // Result tally
  int unsigned n_pass;
  int unsigned n_fail;
  int unsigned now_cycle;

  function automatic void tally(bit ok, string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("FAIL  [cycle %0d] %s", now_cycle, what);

      // Stop at the first failure when asked, for the planted-fault runs
      if ($test$plusargs("STOP_AT_FAIL")) begin
        $display("%0d passed, %0d failed", n_pass, n_fail);
        $finish;
      end
    end
  endfunction

  function automatic int unsigned urange(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic string cause_names(bit [7:0] causes);
    string names[8] = '{"HDR_OVER", "RUNT", "UDP_ZERO", "LEN_WRAP", "IN_ERR", "TKEEP", "TRUNC",
                        "NO_PROG"};
    string text = "";
    for (int c = 0; c < 8; c++) begin
      if (causes[c]) text = {text, (text == "") ? "" : "+", names[c]};
    end
    return (text == "") ? "none" : text;
  endfunction

  // Ones-complement sum with end-around carry
  function automatic bit [15:0] ones_add(bit [15:0] a, bit [15:0] b);
    bit [16:0] sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

  function automatic bit [15:0] ones_sum_bytes(bytes_t data, int first, int count);
    bit [15:0] sum = 16'h0000;
    for (int a = first; a < first + count; a += 2) begin
      bit [15:0] word = {data[a], (a + 1 < first + count) ? data[a + 1] : 8'h00};
      sum = ones_add(sum, word);
    end
    return sum;
  endfunction

  function automatic bit [31:0] merge_strobe(bit [31:0] old_value, bit [31:0] new_value,
                                             bit [3:0] strobe);
    bit [31:0] result = old_value;
    for (int lane = 0; lane < 4; lane++) begin
      if (strobe[lane]) result[8*lane +: 8] = new_value[8*lane +: 8];
    end
    return result;
  endfunction

  // Packet wrapper for pcap files
  class gdp_packet;
    bytes_t data;
  endclass

  // One packet on its way in, with the payload beats it is offered as
  class tb_item;
    gdp_txn       txn;
    int unsigned  index;
    int           keep_fault;     // 0 none, 1 short non-last beat, 2 gap in last beat, 3 empty last beat
    bit           junk_tuser;     // drive i_s_tuser on non-last beats
    bit [511:0]   beat_data[$];
    bit [63:0]    beat_keep[$];
    bit           beat_user[$];
    bytes_t       seen;           // input bytes as the block takes them
    bit           keep_error;

    function new(gdp_txn txn);
      this.txn = txn;
    endfunction

    // Build the payload beats and the bytes the block will see
    function void build();
      int length = txn.pkt.size();
      int beats;
      int fault = keep_fault;

      beat_data.delete();
      beat_keep.delete();
      beat_user.delete();
      seen.delete();
      keep_error = 1'b0;
      if (length == 0) fault = 3;
      beats = (length == 0) ? 1 : (length + 63) / 64;
      if (fault == 1 && beats < 2) fault = 0;

      for (int k = 0; k < beats; k++) begin
        bit [511:0] data;
        bit [63:0]  keep = '1;
        for (int j = 0; j < 64; j++) begin
          int position = 64 * k + j;
          data[8*j +: 8] = (position < length) ? txn.pkt[position] : 8'($urandom);
        end
        if (k == beats - 1 && length - 64 * k < 64) keep = (64'd1 << (length - 64 * k)) - 64'd1;
        beat_data.push_back(data);
        beat_keep.push_back(keep);
        beat_user.push_back((k == beats - 1) ? txn.in_tuser : (junk_tuser ? 1'($urandom) : 1'b0));
      end

      for (int position = 0; position < length; position++) seen.push_back(txn.pkt[position]);

      // Inject the keep fault
      if (fault == 1) begin
        int k = urange(0, beats - 2);
        bit [63:0] keep;
        do keep = {$urandom, $urandom}; while (keep == '1);
        beat_keep[k] = keep;
        keep_error = 1'b1;
      end else if (fault == 2 || fault == 3) begin
        bit [63:0] keep = 64'd0;
        int lanes;
        if (fault == 2) begin
          do keep = {$urandom, $urandom} & {$urandom, $urandom};
          while (keep == 64'd0 || (keep & (keep + 64'd1)) == 64'd0);
        end
        lanes = (keep == 64'd0) ? 1 : $countones(keep);
        beat_keep[beats - 1] = keep;
        while (seen.size() > 64 * (beats - 1)) void'(seen.pop_back());
        for (int j = 0; j < lanes; j++) seen.push_back(beat_data[beats - 1][8*j +: 8]);
        keep_error = 1'b1;
      end
    endfunction

    function void release_beats();
      beat_data.delete();
      beat_keep.delete();
      beat_user.delete();
    endfunction
  endclass

  // Expected result of one packet
  class gdp_expect;
    tb_item      item;
    gdp_program  prog;
    int unsigned index;
    int unsigned phv_cycle;
    int          bank;
    bytes_t      data;
    bit [7:0]    causes;
    bit          drop;
    int          hdr_len;
    int          hdr_shown;
    int          in_len;
    int          max_len;
    int          ip_offset[2];
    int          ip_len[2];
    bit          ip_named[2];
    int          udp_offset;
    bit          udp_named;
    bit          zero_allowed;
    bit          ip_csum_done[2];
    bit          ip_old_valid[2];
    bit [15:0]   ip_csum_old[2];
    bit [15:0]   ip_csum_new[2];
    bit          udp_csum_done;
    bit [15:0]   udp_csum_new;
    bit          ph_ipv6;
    bit          tunnel;
  endclass

  // Transaction-level reference model
  class gdp_ref_model;
    gdp_program  programs[2][16];
    bit          valid[2][16];
    bit          base_bank;
    int unsigned flips[$];
    bit          enable_base;
    int unsigned enable_cycle[$];
    bit          enable_value[$];
    bit [31:0]   stage_slot[32];
    bit [31:0]   stage_policy;
    bit [31:0]   ctrl;
    int unsigned max_len;
    bit [7:0]    err_status;
    int unsigned set_cycle[8];
    bit [31:0]   pkt_in;
    bit [31:0]   pkt_out;
    bit [31:0]   errors;
    bit [31:0]   truncs;
    bit [31:0]   drops;
    int unsigned cause_count[8];
    int unsigned udp_rewrites;

    // Scratch state of one prediction
    byte unsigned phv[224];
    bit          emitted[32];
    bit          pushed[32];
    bit          popped[32];
    int          offset[32];

    function new();
      for (int b = 0; b < 2; b++) begin
        for (int p = 0; p < 16; p++) programs[b][p] = new();
      end
      reset();
    endfunction

    function void reset();
      for (int b = 0; b < 2; b++) begin
        for (int p = 0; p < 16; p++) valid[b][p] = 1'b0;
      end
      base_bank = 1'b0;
      flips.delete();
      enable_base = 1'b0;
      enable_cycle.delete();
      enable_value.delete();
      foreach (stage_slot[s]) stage_slot[s] = 32'd0;
      stage_policy = 32'd0;
      ctrl = 32'd0;
      max_len = MAX_LEN_RESET;
      err_status = 8'd0;
      foreach (set_cycle[c]) set_cycle[c] = 0;
      pkt_in = 0;
      pkt_out = 0;
      errors = 0;
      truncs = 0;
      drops = 0;
    endfunction

    // Bank used by a PHV accepted in the given cycle
    function int bank_for(int unsigned cycle);
      bit bank = base_bank;
      foreach (flips[f]) begin
        if (flips[f] < cycle) bank = ~bank;
      end
      return bank;
    endfunction

    function bit enable_at(int unsigned cycle);
      bit value = enable_base;
      foreach (enable_cycle[e]) begin
        if (enable_cycle[e] < cycle) value = enable_value[e];
      end
      return value;
    endfunction

    // Fold history that no later query can see
    function void settle(int unsigned cycle);
      while (flips.size() > 0 && flips[0] + 1 < cycle) begin
        base_bank = ~base_bank;
        void'(flips.pop_front());
      end
      while (enable_cycle.size() > 0 && enable_cycle[0] + 1 < cycle) begin
        enable_base = enable_value.pop_front();
        void'(enable_cycle.pop_front());
      end
    endfunction

    // Set sticky cause bits in the cycle of the event
    function void set_causes(bit [7:0] causes, int unsigned cycle);
      for (int c = 0; c < 8; c++) begin
        if (causes[c]) set_cycle[c] = cycle;
      end
      err_status |= causes;
    endfunction

    function bit [31:0] prog_valid_reg();
      bit [31:0] value;
      for (int p = 0; p < 16; p++) begin
        value[p] = valid[0][p];
        value[16 + p] = valid[1][p];
      end
      return value;
    endfunction

    static function gdp_program decode(bit [31:0] slot_words[32], bit [31:0] policy_word);
      gdp_program prog = new();
      for (int s = 0; s < 32; s++) begin
        prog.slots[s].base  = slot_words[s][7:0];
        prog.slots[s].len   = slot_words[s][14:8];
        prog.slots[s].index = slot_words[s][20:16];
        prog.slots[s].push  = slot_words[s][24];
        prog.slots[s].pop   = slot_words[s][25];
      end
      prog.policy.ip4a_slot = policy_word[4:0];
      prog.policy.ip4a_csum = policy_word[5];
      prog.policy.ip4a_len  = policy_word[6];
      prog.policy.ip4b_slot = policy_word[12:8];
      prog.policy.ip4b_csum = policy_word[13];
      prog.policy.ip4b_len  = policy_word[14];
      prog.policy.udp_slot  = policy_word[20:16];
      prog.policy.udp_csum  = policy_word[21];
      prog.policy.udp_len   = policy_word[22];
      prog.policy.ph_slot   = policy_word[28:24];
      prog.policy.ph_ipv6   = policy_word[29];
      prog.policy.tunnel    = policy_word[30];
      return prog;
    endfunction

    static function bit used(gdp_program prog, int s);
      return !(prog.slots[s].push && prog.slots[s].pop);
    endfunction

    // First commit rule the program breaks, 0 when it obeys all
    static function int broken_rule(gdp_program prog);
      tb_policy_t pol = prog.policy;
      bit a_named = pol.ip4a_csum || pol.ip4a_len;
      bit b_named = pol.ip4b_csum || pol.ip4b_len;
      bit u_named = pol.udp_csum || pol.udp_len;

      for (int s = 0; s < 32; s++) begin
        if (used(prog, s) && (prog.slots[s].len < 1 || prog.slots[s].len > 64 ||
                              int'(prog.slots[s].base) + int'(prog.slots[s].len) > 224)) return 1;
      end

      for (int which = 0; which < 2; which++) begin
        int s = which ? pol.ip4b_slot : pol.ip4a_slot;
        if (!(which ? b_named : a_named)) continue;
        if (!used(prog, s) || prog.slots[s].base[0] || prog.slots[s].len < 20 ||
            prog.slots[s].len > 60 || prog.slots[s].len % 4 != 0) return 2;
      end

      if (u_named) begin
        if (!used(prog, pol.udp_slot) || prog.slots[pol.udp_slot].len < 8) return 3;
        for (int s = pol.udp_slot; s < 32; s++) begin
          if (used(prog, s) && (prog.slots[s].base[0] || prog.slots[s].len[0])) return 3;
        end
      end

      if (pol.udp_csum) begin
        if (!used(prog, pol.ph_slot) || prog.slots[pol.ph_slot].base[0] ||
            prog.slots[pol.ph_slot].len < (pol.ph_ipv6 ? 40 : 20)) return 4;
      end

      if (a_named && b_named && pol.ip4a_slot == pol.ip4b_slot) return 5;
      if (u_named && ((a_named && pol.ip4a_slot == pol.udp_slot) ||
                      (b_named && pol.ip4b_slot == pol.udp_slot))) return 5;
      return 0;
    endfunction

    // Register side, called once per APB access when it completes
    function bit expected_error(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strobe,
                                int unsigned cycle);
      bit [11:0] a = {addr[11:2], 2'b00};
      if (!write) begin
        return !(a inside {REG_ID, REG_CTRL, REG_STATUS, REG_SWAP, REG_MAX_LEN, REG_ERR_STATUS,
                           REG_PROG_VALID, REG_PKT_IN, REG_PKT_OUT, REG_ERRORS, REG_TRUNCS,
                           REG_DROPS, REG_CNT_CLEAR, REG_COMMIT, REG_READBACK,
                           REG_STAGE_POLICY} || (a >= REG_STAGE_SLOT && a < REG_STAGE_POLICY));
      end
      if (a >= REG_STAGE_SLOT && a <= REG_STAGE_POLICY) return 1'b0;
      case (a)
        REG_CTRL, REG_SWAP, REG_ERR_STATUS, REG_CNT_CLEAR: return 1'b0;
        REG_MAX_LEN:  return merge_strobe(max_len, wdata, strobe) % 16384 < 64;
        REG_COMMIT:   return strobe[0] && broken_rule(decode(stage_slot, stage_policy)) != 0;
        REG_READBACK: return strobe[0] && !valid[1 - bank_for(cycle + 1)][wdata[3:0]];
        default:      return 1'b1;
      endcase
    endfunction

    function void apply_write(bit [11:0] addr, bit [31:0] wdata, bit [3:0] strobe, bit error,
                              int unsigned cycle);
      bit [11:0] a = {addr[11:2], 2'b00};
      int shadow = 1 - bank_for(cycle + 1);
      if (error) return;
      if (a >= REG_STAGE_SLOT && a < REG_STAGE_POLICY) begin
        stage_slot[(a - REG_STAGE_SLOT) / 4] =
            merge_strobe(stage_slot[(a - REG_STAGE_SLOT) / 4], wdata, strobe) & SLOT_MASK;
        return;
      end
      case (a)
        REG_STAGE_POLICY: stage_policy = merge_strobe(stage_policy, wdata, strobe) & POLICY_MASK;
        REG_CTRL: begin
          ctrl = merge_strobe(ctrl, wdata, strobe) & 32'h1;
          enable_cycle.push_back(cycle);
          enable_value.push_back(ctrl[0]);
        end
        REG_SWAP: if (strobe[0] && wdata[0]) flips.push_back(cycle);
        REG_MAX_LEN: max_len = merge_strobe(max_len, wdata, strobe) % 16384;
        REG_ERR_STATUS: begin
          // Keep a bit set in the access cycle itself, whichever side was called first
          for (int c = 0; c < 8; c++) begin
            if (strobe[0] && wdata[c] && !(err_status[c] && set_cycle[c] == cycle)) begin
              err_status[c] = 1'b0;
            end
          end
        end
        REG_CNT_CLEAR: begin
          if (strobe[0] && wdata[0]) pkt_in = 0;
          if (strobe[0] && wdata[1]) pkt_out = 0;
          if (strobe[0] && wdata[2]) errors = 0;
          if (strobe[0] && wdata[3]) truncs = 0;
          if (strobe[0] && wdata[4]) drops = 0;
        end
        REG_COMMIT: begin
          if (strobe[0]) begin
            gdp_program prog = decode(stage_slot, stage_policy);

            // Fold LEN to ((LEN - 1) mod 64) + 1 as READBACK shows it, which only an unused slot
            // notices
            for (int s = 0; s < 32; s++) begin
              prog.slots[s].len = 7'(6'(prog.slots[s].len - 7'd1)) + 7'd1;
            end
            programs[shadow][wdata[3:0]] = prog;
            valid[shadow][wdata[3:0]] = 1'b1;
          end
        end
        REG_READBACK: begin
          if (strobe[0]) begin
            gdp_program prog = programs[shadow][wdata[3:0]];
            for (int s = 0; s < 32; s++) stage_slot[s] = prog.slot_reg(s) & SLOT_MASK;
            stage_policy = prog.policy_reg() & POLICY_MASK;
          end
        end
        default: ;
      endcase
    endfunction

    // Read value where the model knows it exactly, with known = 0 for live state
    function bit [31:0] read_value(bit [11:0] addr, output bit known);
      bit [11:0] a = {addr[11:2], 2'b00};
      known = 1'b1;
      if (a >= REG_STAGE_SLOT && a < REG_STAGE_POLICY) return stage_slot[(a - REG_STAGE_SLOT) / 4];
      case (a)
        REG_ID:           return ID_VALUE;
        REG_CTRL:         return ctrl;
        REG_MAX_LEN:      return max_len;
        REG_PROG_VALID:   return prog_valid_reg();
        REG_STAGE_POLICY: return stage_policy;
        REG_STATUS, REG_ERR_STATUS, REG_PKT_IN, REG_PKT_OUT, REG_ERRORS, REG_TRUNCS,
        REG_DROPS: begin
          known = 1'b0;
          return 32'd0;
        end
        default:          return 32'd0;
      endcase
    endfunction

    // Packet side
    function bit [15:0] get16(int address);
      return {phv[address], phv[address + 1]};
    endfunction

    function void put16(int address, bit [15:0] value);
      phv[address] = value[15:8];
      phv[address + 1] = value[7:0];
    endfunction

    function int growth(gdp_program prog, int s);
      int total = 0;
      for (int t = s + 1; t < 32; t++) begin
        if (pushed[t]) total += prog.slots[t].len;
        if (popped[t]) total -= prog.slots[t].len;
      end
      return total;
    endfunction

    function void update_fields(gdp_program prog, gdp_txn txn, gdp_expect exp);
      tb_policy_t pol = prog.policy;

      // Rewrite IPv4 length and checksum
      for (int which = 0; which < 2; which++) begin
        int  s        = which ? pol.ip4b_slot : pol.ip4a_slot;
        bit  do_csum  = which ? pol.ip4b_csum : pol.ip4a_csum;
        bit  do_len   = which ? pol.ip4b_len : pol.ip4a_len;
        int  base     = prog.slots[s].base;
        if (!(do_csum || do_len) || !emitted[s]) continue;
        if (do_len) begin
          int exact = int'(get16(base + 2)) + growth(prog, s);
          if (exact < 0 || exact > 65535) exp.causes[CAUSE_LEN_WRAP] = 1'b1;
          put16(base + 2, exact[15:0]);
        end
        if (do_csum) begin
          bit [15:0] sum = 16'h0000;
          bit [15:0] old_sum = 16'h0000;

          // Note whether the received header was valid, for the wrap cover point
          for (int w = 0; w < prog.slots[s].len / 2; w++) begin
            old_sum = ones_add(old_sum, {txn.phv[base + 2 * w], txn.phv[base + 2 * w + 1]});
          end
          exp.ip_csum_done[which] = 1'b1;
          exp.ip_old_valid[which] = old_sum == 16'hFFFF;
          exp.ip_csum_old[which] = {txn.phv[base + 10], txn.phv[base + 11]};

          put16(base + 10, 16'h0000);
          for (int w = 0; w < prog.slots[s].len / 2; w++) sum = ones_add(sum, get16(base + 2 * w));
          put16(base + 10, ~sum);
          exp.ip_csum_new[which] = ~sum;
        end
      end

      // Rewrite UDP length and checksum
      if ((pol.udp_csum || pol.udp_len) && emitted[pol.udp_slot]) begin
        int ubase = prog.slots[pol.udp_slot].base;
        if (pol.udp_len) begin
          int exact = int'(get16(ubase + 4)) + growth(prog, pol.udp_slot);
          if (exact < 0 || exact > 65535) exp.causes[CAUSE_LEN_WRAP] = 1'b1;
          put16(ubase + 4, exact[15:0]);
        end
        if (pol.udp_csum && emitted[pol.ph_slot]) begin
          int        pbase   = prog.slots[pol.ph_slot].base;
          bit [15:0] covered = 16'h0000;
          bit [15:0] value;
          int        first   = pol.ph_ipv6 ? pbase + 8 : pbase + 12;
          int        last    = pol.ph_ipv6 ? pbase + 40 : pbase + 20;
          for (int a = first; a < last; a += 2) covered = ones_add(covered, get16(a));
          covered = ones_add(covered, 16'd17);
          covered = ones_add(covered, get16(ubase + 4));
          for (int t = pol.udp_slot; t < 32; t++) begin
            if (!emitted[t]) continue;
            for (int w = 0; w < prog.slots[t].len / 2; w++) begin
              int a = prog.slots[t].base + 2 * w;
              if (t == pol.udp_slot && a == ubase + 6) continue;
              covered = ones_add(covered, get16(a));
            end
          end
          value = ~ones_add(ones_add(~txn.l4_csum, ~txn.l4_sum), covered);
          if (txn.l4_csum == 16'h0000) begin
            if (!pol.ph_ipv6 || pol.tunnel) begin
              value = 16'h0000;
            end else begin
              value = 16'hFFFF;
              exp.causes[CAUSE_UDP_ZERO] = 1'b1;
            end
          end else if (value == 16'h0000) begin
            value = 16'hFFFF;
          end
          put16(ubase + 6, value);
          exp.udp_csum_done = 1'b1;
          exp.udp_csum_new = value;
          exp.ph_ipv6 = pol.ph_ipv6;
          exp.tunnel = pol.tunnel;
          udp_rewrites++;
          exp.udp_named = 1'b1;
          exp.udp_offset = offset[pol.udp_slot];
          exp.zero_allowed = txn.l4_csum == 16'h0000 && (!pol.ph_ipv6 || pol.tunnel);
        end
      end
    endfunction

    function gdp_expect predict(tb_item item, int unsigned cycle);
      gdp_txn     txn = item.txn;
      gdp_expect  exp = new();
      gdp_program prog;
      int         total = 0;
      int         length;

      exp.item = item;
      exp.index = item.index;
      exp.phv_cycle = cycle;
      exp.bank = bank_for(cycle);
      exp.max_len = max_len;
      prog = programs[exp.bank][txn.prog];
      exp.prog = prog;
      for (int b = 0; b < PHV_BYTES; b++) phv[b] = txn.phv[b];

      if (!valid[exp.bank][txn.prog]) begin
        exp.causes[CAUSE_NO_PROG] = 1'b1;
      end else begin
        // Classify slots
        for (int s = 0; s < 32; s++) begin
          bit present = txn.bitmap[prog.slots[s].index];
          bit push    = prog.slots[s].push;
          bit pop     = prog.slots[s].pop;
          emitted[s] = (present | push) & ~pop;
          pushed[s]  = push & ~pop & ~present;
          popped[s]  = pop & ~push & present;
          offset[s]  = total;
          if (emitted[s]) total += prog.slots[s].len;
        end

        update_fields(prog, txn, exp);

        // Gather the header
        for (int s = 0; s < 32; s++) begin
          if (!emitted[s]) continue;
          for (int i = 0; i < prog.slots[s].len; i++) begin
            if (exp.data.size() < HDR_MAX) exp.data.push_back(phv[prog.slots[s].base + i]);
          end
        end
        if (total > HDR_MAX) exp.causes[CAUSE_HDR_OVER] = 1'b1;

        // Note IPv4 headers for the invariant
        for (int which = 0; which < 2; which++) begin
          int s = which ? prog.policy.ip4b_slot : prog.policy.ip4a_slot;
          bit named = which ? prog.policy.ip4b_csum : prog.policy.ip4a_csum;
          exp.ip_named[which] = named && emitted[s];
          exp.ip_offset[which] = offset[s];
          exp.ip_len[which] = prog.slots[s].len;
        end
      end
      exp.hdr_len = total;
      exp.hdr_shown = exp.data.size();

      // Append the payload
      length = item.seen.size();
      exp.in_len = length;
      if (length < txn.offset) begin
        exp.causes[CAUSE_RUNT] = 1'b1;
      end else begin
        for (int position = txn.offset; position < length; position++) begin
          exp.data.push_back(item.seen[position]);
        end
      end
      if (txn.in_tuser) exp.causes[CAUSE_IN_ERR] = 1'b1;
      if (item.keep_error) exp.causes[CAUSE_TKEEP] = 1'b1;

      // Cut at MAX_LEN
      if (exp.data.size() > max_len) begin
        while (exp.data.size() > max_len) void'(exp.data.pop_back());
        exp.causes[CAUSE_TRUNC] = 1'b1;
        exp.causes[CAUSE_RUNT] = 1'b0;
        exp.causes[CAUSE_IN_ERR] = 1'b0;
        exp.causes[CAUSE_TKEEP] = 1'b0;
      end
      exp.drop = exp.data.size() == 0;

      // Count as the block does
      pkt_in++;
      if (exp.drop) drops++;
      else pkt_out++;
      if (exp.causes != 0) errors++;
      if (exp.causes[CAUSE_TRUNC]) truncs++;

      // Set the sticky bits of a dropped packet now, the others at their tlast handshake
      if (exp.drop) set_causes(exp.causes, cycle);
      for (int c = 0; c < 8; c++) cause_count[c] += exp.causes[c];
      return exp;
    endfunction
  endclass

  // Program and bitmap in one line for failure reports
  function automatic string describe(gdp_program prog, bit [31:0] bitmap);
    string text = $sformatf("bitmap %08x policy %08x slots", bitmap, prog.policy_reg());
    for (int s = 0; s < 32; s++) begin
      if (prog.slots[s].push && prog.slots[s].pop) continue;
      text = {text, $sformatf(" %0d:i%0d/b%0d/l%0d", s, prog.slots[s].index, prog.slots[s].base,
                              prog.slots[s].len)};
      if (prog.slots[s].push) text = {text, "/push"};
      if (prog.slots[s].pop) text = {text, "/pop"};
    end
    return text;
  endfunction

  // Output checker
  class gdp_scoreboard;
    gdp_ref_model model;
    gdp_expect   pending[$];
    int unsigned received;
    int unsigned dropped;
    int unsigned latencies[$];
    bit          keep_outputs;
    int unsigned out_length[int unsigned];
    bit          out_tuser[int unsigned];
    bytes_t      out_data[int unsigned];
    int unsigned highest_index;
    bit          any_index;

    function void note_index(int unsigned index);
      if (!any_index || index > highest_index) highest_index = index;
      any_index = 1'b1;
    endfunction

    function void add(gdp_expect exp);
      note_index(exp.index);
      if (exp.drop) begin
        dropped++;
        out_length[exp.index] = 0;
        out_tuser[exp.index] = 1'b0;
      end else begin
        pending.push_back(exp);
      end
    endfunction

    function void flush();
      pending.delete();
    endfunction

    function void receive(bytes_t data, bit tuser, int unsigned first_cycle);
      gdp_expect exp;
      bit        ok = 1'b1;
      string     detail = "";
      int        visible;
      int        payload;
      int        frame;

      if (pending.size() == 0) begin
        tally(1'b0, $sformatf("unexpected output packet of %0d bytes, tuser %0d", data.size(),
                              tuser));
        return;
      end
      exp = pending.pop_front();
      received++;
      if (model != null) model.set_causes(exp.causes, now_cycle);
      latencies.push_back(first_cycle - exp.phv_cycle);
      out_length[exp.index] = data.size();
      out_tuser[exp.index] = tuser;
      if (keep_outputs) out_data[exp.index] = data;

      // Compare bytes and tuser
      if (data.size() != exp.data.size()) begin
        ok = 0;
        detail = $sformatf("%s length %0d expected %0d;", detail, data.size(), exp.data.size());
      end
      for (int i = 0; i < data.size() && i < exp.data.size(); i++) begin
        if (data[i] != exp.data[i]) begin
          ok = 0;
          detail = $sformatf("%s first wrong byte %0d is %02x expected %02x;", detail, i, data[i],
                             exp.data[i]);
          break;
        end
      end
      if (tuser != (exp.causes != 0)) begin
        ok = 0;
        detail = $sformatf("%s tuser %0d expected %0d;", detail, tuser, exp.causes != 0);
      end

      // Check the invariants on the bytes as seen
      visible = (exp.hdr_shown < data.size()) ? exp.hdr_shown : data.size();
      for (int which = 0; which < 2; which++) begin
        if (exp.ip_named[which] && exp.ip_offset[which] + exp.ip_len[which] <= visible) begin
          bit [15:0] sum = ones_sum_bytes(data, exp.ip_offset[which], exp.ip_len[which]);
          if (sum != 16'hFFFF) begin
            ok = 0;
            detail = $sformatf("%s IPv4 header at %0d sums to %04x;", detail,
                               exp.ip_offset[which], sum);
          end
        end
      end
      if (exp.udp_named && exp.udp_offset + 8 <= visible) begin
        if ({data[exp.udp_offset + 6], data[exp.udp_offset + 7]} == 16'h0000 && !exp.zero_allowed) begin
          ok = 0;
          detail = {detail, " UDP checksum sent as 0000;"};
        end
      end
      payload = exp.in_len - int'(exp.item.txn.offset);
      if (payload < 0) payload = 0;
      frame = exp.hdr_shown + payload;
      if (frame > exp.max_len) frame = exp.max_len;
      if (data.size() != frame) begin
        ok = 0;
        detail = {detail, " length is not header plus payload;"};
      end

      tally(ok, $sformatf("packet %0d (prog %0d bank %0d H %0d P %0d L %0d causes %s action '%s'):%s",
                          exp.index, exp.item.txn.prog, exp.bank, exp.hdr_len,
                          exp.item.txn.offset, exp.in_len, cause_names(exp.causes),
                          exp.item.txn.action, detail));
      if (!ok && exp.prog != null) begin
        $display("      %s C %04x m %04x", describe(exp.prog, exp.item.txn.bitmap),
                 exp.item.txn.l4_csum, exp.item.txn.l4_sum);
      end
      exp.item.txn.pkt.delete();
    endfunction
  endclass

  // Side of the 0x0000/0xFFFF wrap that the short way from old to new passes
  function automatic int wrap_crossing(bit [15:0] old_value, bit [15:0] new_value);
    if (new_value < old_value && old_value - new_value > 16'h8000) return 1;
    if (new_value > old_value && new_value - old_value > 16'h8000) return 2;
    return 0;
  endfunction

  // Cover points of the test plan
  class gdp_coverage;
    // Value that falls in no bin
    localparam int NO_BIN = -100000;

    virtual gdp_if vif;
    gdp_scoreboard board;
    int unsigned   access_cycles;

    // One sample per PHV handshake, from the model's prediction
    covergroup cg_packet with function sample(
        int lane, int beats, int hdr_len, bit hdr_on_beat, int payload, int growth, int cause,
        bit all_invalid, int cut, bit both_banks
    );
      cp_lane: coverpoint lane {bins lane[] = {[0 : 63]};}
      cp_beats: coverpoint beats {
        bins none = {0};
        bins one = {1};
        bins two = {2};
        bins three = {3};
      }
      x_lane_beats: cross cp_lane, cp_beats;
      cp_hdr_len: coverpoint hdr_len {
        bins h0 = {0};
        bins h64 = {64};
        bins h128 = {128};
        bins h192 = {192};
      }
      cp_hdr_on_beat: coverpoint hdr_on_beat {bins on_beat = {1};}
      cp_payload: coverpoint payload {
        bins empty = {0};
        bins one_byte = {1};
        bins whole_beats = {2};
      }
      cp_growth: coverpoint growth {
        bins negative = {[-255 : -1]};
        bins zero = {0};
        bins positive = {[1 : 127]};
        bins most = {128};
      }
      cp_cause: coverpoint cause {
        bins hdr_over = {0};
        bins runt = {1};
        bins udp_zero = {2};
        bins len_wrap = {3};
        bins in_err = {4};
        bins tkeep = {5};
        bins trunc = {6};
        bins no_prog = {7};
        bins two = {8};
      }
      cp_all_invalid: coverpoint all_invalid {bins all_invalid = {1};}
      cp_max_len_cut: coverpoint cut {
        bins on_beat = {1};
        bins inside_beat = {2};
      }
      cp_bank_mix: coverpoint both_banks {bins both_banks = {1};}
    endgroup

    // One sample per checksum the model rewrites
    covergroup cg_checksum with function sample(int field, int crossing);
      cp_field: coverpoint field {
        bins ipv4 = {0};
        bins udp = {1};
      }
      cp_crossing: coverpoint crossing {
        bins up = {1};
        bins down = {2};
      }
      x_field_crossing: cross cp_field, cp_crossing;
    endgroup

    // One sample per received zero over an IPv6 pseudo-header
    covergroup cg_ipv6_zero with function sample(bit tunnel);
      cp_tunnel: coverpoint tunnel {
        bins clear = {0};
        bins set = {1};
      }
    endgroup

    // One sample per cycle with an event on the ports
    covergroup cg_port with function sample(
        bit tlast_held, bit readback_phv, bit readback_out, bit commit_phv
    );
      cp_tlast_held: coverpoint tlast_held {bins held = {1};}
      cp_readback_phv: coverpoint readback_phv {bins phv_waits = {1};}
      cp_readback_out: coverpoint readback_out {bins beat_waits = {1};}
      cp_commit_phv: coverpoint commit_phv {bins same_cycle = {1};}
    endgroup

    function new(virtual gdp_if vif, gdp_scoreboard board);
      this.vif = vif;
      this.board = board;
      cg_packet = new();
      cg_checksum = new();
      cg_ipv6_zero = new();
      cg_port = new();
    endfunction

    // Sample a packet at its PHV handshake, before the scoreboard takes it
    function void sample_packet(gdp_expect exp);
      gdp_txn txn = exp.item.txn;
      int     shown = (exp.hdr_len > HDR_MAX) ? HDR_MAX : exp.hdr_len;
      int     beats = exp.drop ? NO_BIN : (shown + BEAT_BYTES - 1) / BEAT_BYTES;
      int     payload = exp.in_len - int'(txn.offset);
      int     growth = exp.causes[CAUSE_NO_PROG] ? NO_BIN : exp.hdr_len - int'(txn.offset);
      int     payload_kind = NO_BIN;
      int     cause = NO_BIN;
      int     cut = NO_BIN;
      bit     mixed = 1'b0;

      if (payload == 0) payload_kind = 0;
      else if (payload == 1) payload_kind = 1;
      else if (payload > 0 && payload % BEAT_BYTES == 0) payload_kind = 2;
      if ($countones(exp.causes) == 1) begin
        for (int c = 0; c < 8; c++) if (exp.causes[c]) cause = c;
      end else if ($countones(exp.causes) == 2) begin
        cause = 8;
      end
      if (exp.causes[CAUSE_TRUNC]) cut = (exp.max_len % BEAT_BYTES == 0) ? 1 : 2;
      foreach (board.pending[i]) mixed |= board.pending[i].bank != exp.bank;

      cg_packet.sample(txn.offset % BEAT_BYTES, beats, exp.hdr_len,
                       !exp.drop && exp.hdr_len inside {64, 128, 192} && payload > 0,
                       payload_kind, growth, cause,
                       txn.bitmap == 0 && !exp.causes[CAUSE_NO_PROG], cut, mixed);

      // Checksums, the IPv4 ones only when the received header was valid
      for (int which = 0; which < 2; which++) begin
        if (exp.ip_csum_done[which] && exp.ip_old_valid[which]) begin
          cg_checksum.sample(0, wrap_crossing(exp.ip_csum_old[which], exp.ip_csum_new[which]));
        end
      end
      if (exp.udp_csum_done && txn.l4_csum != 16'h0000) begin
        cg_checksum.sample(1, wrap_crossing(txn.l4_csum, exp.udp_csum_new));
      end
      if (exp.udp_csum_done && txn.l4_csum == 16'h0000 && exp.ph_ipv6) begin
        cg_ipv6_zero.sample(exp.tunnel);
      end
    endfunction

    // Watch the ports for the cycle events
    task run();
      forever begin
        bit        access;
        bit [11:0] address;
        bit        tlast_held;
        bit        readback_second;
        bit        commit_write;

        @(negedge vif.clk);
        access = vif.rst_n === 1'b1 && vif.psel === 1'b1 && vif.penable === 1'b1;
        address = {vif.paddr[11:2], 2'b00};
        access_cycles = access ? access_cycles + 1 : 0;
        readback_second = access && access_cycles == 2 && vif.pwrite && vif.pstrb[0] &&
                          address == REG_READBACK;
        commit_write = access && vif.pready === 1'b1 && vif.pwrite && vif.pstrb[0] &&
                       address == REG_COMMIT;
        tlast_held = vif.rst_n === 1'b1 && vif.m_tvalid === 1'b1 && vif.m_tlast === 1'b1 &&
                     vif.m_tready !== 1'b1;
        if (tlast_held || readback_second || commit_write) begin
          cg_port.sample(tlast_held, readback_second && vif.phv_valid === 1'b1,
                         readback_second && vif.m_tvalid === 1'b1 && vif.m_tready !== 1'b1,
                         commit_write && vif.phv_valid === 1'b1 && vif.phv_ready === 1'b1);
        end
        if (access && vif.pready === 1'b1) access_cycles = 0;
      end
    endtask
  endclass

  // APB4 requester
  class gdp_apb;
    virtual gdp_if vif;
    gdp_ref_model  model;
    gdp_scoreboard board;
    bit            check_reads = 1'b1;
    int unsigned   accesses;
    int unsigned   last_done_cycle;
    int unsigned   idle_checks;

    function new(virtual gdp_if vif, gdp_ref_model model);
      this.vif = vif;
      this.model = model;
    endfunction

    // Packet that the block holds through the given setup cycle, or -1 when none is sure. A
    // PHV taken in the cycle before the setup cycle is left out, because IDLE may reach the
    // register one cycle after the handshake. A packet whose tlast beat is taken in the setup
    // cycle is still inside during it.
    function int held_packet(int unsigned setup_cycle);
      if (board == null) return -1;
      foreach (board.pending[i]) begin
        if (board.pending[i].phv_cycle + 2 <= setup_cycle) return board.pending[i].index;
      end
      return -1;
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

    // One transfer, started and ended just after a rising edge
    task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strobe,
                  output bit [31:0] rdata, output bit error);
      int unsigned cycles = 0;
      int unsigned done_cycle;
      bit          expect_error;
      bit          known;
      bit [31:0]   expect_data;
      int          expect_cycles;
      int          held = -1;
      bit [11:0]   a = {addr[11:2], 2'b00};

      // Note a packet inside for a STATUS read
      if (!write && a == REG_STATUS) held = held_packet(now_cycle);

      // Drive the setup phase
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      vif.pstrb = write ? strobe : 4'h0;
      vif.pprot = 3'($urandom);
      @(posedge vif.clk);
      #1;

      // Wait in the access phase
      vif.penable = 1'b1;
      forever begin
        @(negedge vif.clk);
        cycles++;
        if (write && a == REG_READBACK && strobe[0] && cycles == 2) begin
          tally(!vif.phv_ready, "o_phv_ready high in the second READBACK access cycle");
        end
        if (vif.pready === 1'b1) begin
          rdata = vif.prdata;
          error = vif.pslverr;
          done_cycle = now_cycle;
          break;
        end
        if (cycles > 64) begin
          tally(1'b0, $sformatf("APB access to %03x never completed", addr));
          rdata = 32'd0;
          error = 1'b1;
          done_cycle = now_cycle;
          break;
        end
        @(posedge vif.clk);
        #1;
      end
      accesses++;
      last_done_cycle = done_cycle;

      // Check response and timing
      expect_error = model.expected_error(write, addr, wdata, strobe, done_cycle);
      expect_cycles = 1;
      if (write && strobe[0] && a == REG_COMMIT) expect_cycles = 2;
      if (write && strobe[0] && a == REG_READBACK) expect_cycles = 3;
      if ((a == REG_COMMIT || a == REG_READBACK) && !(write && strobe[0])) expect_cycles = cycles;
      if (error !== expect_error || cycles != expect_cycles) begin
        tally(1'b0, $sformatf("APB %s %03x data %08x strobe %h: pslverr %0d in %0d cycles, expected %0d in %0d",
                              write ? "write" : "read", addr, wdata, strobe, error, cycles,
                              expect_error, expect_cycles));
      end
      if (!write && check_reads) begin
        expect_data = model.read_value(addr, known);
        if (known && rdata !== expect_data) begin
          tally(1'b0, $sformatf("APB read %03x returned %08x, expected %08x", addr, rdata,
                                expect_data));
        end
        if (held >= 0) begin
          idle_checks++;
          tally(rdata[1] === 1'b0, $sformatf("STATUS.IDLE set while packet %0d was inside", held));
        end
      end
      if (write) model.apply_write(addr, wdata, strobe, expect_error, done_cycle);

      @(posedge vif.clk);
      #1;
      idle();
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe = 4'hF);
      bit [31:0] rdata;
      bit        error;
      transfer(1'b1, addr, data, strobe, rdata, error);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit error;
      transfer(1'b0, addr, 32'd0, 4'h0, data, error);
    endtask

    // Write a register and read it straight back
    task write_read(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe = 4'hF);
      bit [31:0] value;
      write(addr, data, strobe);
      read(addr, value);
    endtask

    task write_error(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe, output bit error);
      bit [31:0] rdata;
      transfer(1'b1, addr, data, strobe, rdata, error);
    endtask

    // Stage one program and commit it to the shadow bank
    task commit(int number, gdp_program prog);
      for (int s = 0; s < 32; s++) write(REG_STAGE_SLOT + 12'(4 * s), prog.slot_reg(s));
      write(REG_STAGE_POLICY, prog.policy_reg());
      write(REG_COMMIT, number);
    endtask

    // Load a program set, in both banks when asked
    task load(gdp_program progs[16], bit both_banks, bit [15:0] which = 16'hFFFF);
      for (int p = 0; p < 16; p++) begin
        if (which[p] && progs[p] != null) commit(p, progs[p]);
      end
      write(REG_SWAP, 32'h1);
      if (both_banks) begin
        for (int p = 0; p < 16; p++) begin
          if (which[p] && progs[p] != null) commit(p, progs[p]);
        end
      end
    endtask
  endclass

  // PHV source
  class gdp_phv_driver;
    virtual gdp_if vif;
    gdp_ref_model  model;
    gdp_scoreboard board;
    gdp_coverage   coverage;
    tb_item        queue[$];
    tb_item        current;
    int unsigned   gap_percent;
    int unsigned   gap_max = 4;
    int unsigned   gap;
    int unsigned   accepted;
    int unsigned   accept_cycles[$];

    function new(virtual gdp_if vif, gdp_ref_model model, gdp_scoreboard board);
      this.vif = vif;
      this.model = model;
      this.board = board;
    endfunction

    function void drive_idle();
      vif.phv_valid = 1'b0;
    endfunction

    function bit busy();
      return current != null || queue.size() > 0;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          queue.delete();
          current = null;
        end else begin
          model.settle(now_cycle);
          if (vif.phv_ready === 1'b1 && !model.enable_at(now_cycle)) begin
            tally(1'b0, "o_phv_ready high while CTRL.ENABLE is clear");
          end
          if (vif.phv_valid && vif.phv_ready === 1'b1) begin
            gdp_expect exp;
            accepted++;
            accept_cycles.push_back(now_cycle);
            if (accept_cycles.size() > 64) void'(accept_cycles.pop_front());
            exp = model.predict(current, now_cycle);
            if (coverage != null) coverage.sample_packet(exp);
            board.add(exp);
            current = null;
            if (gap_percent != 0 && chance(gap_percent)) gap = urange(1, gap_max);
          end
        end

        @(posedge vif.clk);
        #2;
        if (vif.rst_n !== 1'b1) begin
          drive_idle();
        end else if (current == null) begin
          if (gap > 0) begin
            gap--;
            drive_idle();
          end else if (queue.size() > 0) begin
            logic [1791:0] data;
            current = queue.pop_front();
            for (int b = 0; b < PHV_BYTES; b++) data[8*b +: 8] = current.txn.phv[b];
            vif.phv_data = data;
            vif.phv_bitmap = current.txn.bitmap;
            vif.phv_prog = current.txn.prog;
            vif.phv_offset = current.txn.offset;
            vif.phv_l4_csum = current.txn.l4_csum;
            vif.phv_l4_sum = current.txn.l4_sum;
            vif.phv_valid = 1'b1;
          end else begin
            drive_idle();
          end
        end
      end
    endtask
  endclass

  // AXI4-Stream source of packets over any interface with the s_t* signals
  virtual class gdp_stream_source #(
      type VIF  = virtual gdp_if,
      type ITEM = tb_item
  );
    VIF          vif;
    ITEM         queue         [$];
    int unsigned stall_percent;
    int unsigned beat;
    bit          offering;

    function new(VIF vif);
      this.vif = vif;
    endfunction

    // Beats of the head packet, and beat k of it
    pure virtual function int unsigned head_beats();
    pure virtual function void head_beat(int unsigned k, output bit [511:0] data,
                                         output bit [63:0] keep, output bit last, output bit user);

    // Drop the head packet once its last beat has moved
    virtual function void retire();
      void'(queue.pop_front());
    endfunction

    virtual function void flush();
    endfunction

    // Count a beat held back by the block
    virtual function void held();
    endfunction

    // Let a packet start now
    virtual function bit may_offer();
      return 1'b1;
    endfunction

    function bit busy();
      return queue.size() > 0;
    endfunction

    function void drive_idle();
      vif.s_tvalid = 1'b0;
      vif.s_tlast = 1'b0;
      vif.s_tuser = 1'b0;
      offering = 1'b0;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          flush();
          beat = 0;
          offering = 1'b0;
        end else if (vif.s_tvalid && vif.s_tready === 1'b1) begin
          beat++;
          offering = 1'b0;
          if (beat == head_beats()) begin
            retire();
            beat = 0;
          end
        end else if (vif.s_tvalid) begin
          held();
        end

        @(posedge vif.clk);
        #2;
        // Keep an offered beat until it moves, stall only between beats
        if (vif.rst_n !== 1'b1 || queue.size() == 0) begin
          drive_idle();
        end else if (!offering && stall_percent != 0 && chance(stall_percent)) begin
          drive_idle();
        end else if (!may_offer()) begin
          drive_idle();
        end else begin
          bit [511:0] data;
          bit [ 63:0] keep;
          bit         last;
          bit         user;
          head_beat(beat, data, keep, last, user);
          vif.s_tdata = data;
          vif.s_tkeep = keep;
          vif.s_tlast = last;
          vif.s_tuser = user;
          vif.s_tvalid = 1'b1;
          offering = 1'b1;
        end
      end
    endtask
  endclass

  // Packet buffer feeding the payload stream
  class gdp_pkt_buffer extends gdp_stream_source #(virtual gdp_if, tb_item);
    function new(virtual gdp_if vif);
      super.new(vif);
    endfunction

    virtual function int unsigned head_beats();
      return queue[0].beat_data.size();
    endfunction

    virtual function void head_beat(int unsigned k, output bit [511:0] data, output bit [63:0] keep,
                                    output bit last, output bit user);
      data = queue[0].beat_data[k];
      keep = queue[0].beat_keep[k];
      last = k == queue[0].beat_data.size() - 1;
      user = queue[0].beat_user[k];
    endfunction

    virtual function void retire();
      tb_item done = queue.pop_front();
      done.release_beats();
    endfunction

    virtual function void flush();
      queue.delete();
    endfunction
  endclass

  // Output sink with backpressure and AXI4-Stream checks
  class gdp_sink;
    virtual gdp_if vif;
    gdp_scoreboard board;
    int unsigned   ready_percent = 100;
    bit            stall_last;
    bit            stalled_last;
    int unsigned   hold_until;
    bytes_t        collected;
    int unsigned   first_cycle;
    bit            waiting;
    bit [511:0]    held_data;
    bit [63:0]     held_keep;
    bit            held_last;
    bit            held_user;
    int unsigned   beats;
    int unsigned   first_beat_cycle;
    int unsigned   last_beat_cycle;
    bit            any_beat;
    int unsigned   protocol_errors;
    string         idle_notes[$];

    function new(virtual gdp_if vif, gdp_scoreboard board);
      this.vif = vif;
      this.board = board;
    endfunction

    function void restart_count();
      beats = 0;
      any_beat = 0;
      idle_notes.delete();
    endfunction

    function int unsigned idle_cycles();
      if (!any_beat) return 0;
      return (last_beat_cycle - first_beat_cycle + 1) - beats;
    endfunction

    function void protocol(bit ok, string what);
      if (!ok) begin
        protocol_errors++;
        if (protocol_errors <= 20) tally(1'b0, what);
      end
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          collected.delete();
          waiting = 1'b0;
        end else begin
          // Check that a waiting beat stays put
          if (waiting) begin
            protocol(vif.m_tvalid === 1'b1 && vif.m_tdata === held_data &&
                     vif.m_tkeep === held_keep && vif.m_tlast === held_last &&
                     (!held_last || vif.m_tuser === held_user),
                     "output beat changed or withdrawn before it was taken");
          end
          waiting = 1'b0;
          if (any_beat && vif.m_tvalid !== 1'b1 && board.pending.size() > 0 && idle_notes.size() < 10) begin
            idle_notes.push_back($sformatf("cycle %0d: packet %0d waiting, PHV valid %b ready %b, payload valid %b ready %b",
                                           now_cycle, board.pending[0].index, vif.phv_valid,
                                           vif.phv_ready, vif.s_tvalid, vif.s_tready));
          end
          if (vif.m_tvalid === 1'b1) begin
            bit [63:0] keep = vif.m_tkeep;
            if (!vif.m_tlast) begin
              protocol(keep == '1, $sformatf("non-last output beat with tkeep %016x", keep));
            end else begin
              protocol(keep != 0 && (keep & (keep + 64'd1)) == 0,
                       $sformatf("last output beat with tkeep %016x", keep));
            end
            if (vif.m_tready) begin
              if (collected.size() == 0) first_cycle = now_cycle;
              for (int j = 0; j < 64; j++) begin
                if (keep[j]) collected.push_back(vif.m_tdata[8*j +: 8]);
              end
              if (!any_beat) first_beat_cycle = now_cycle;
              any_beat = 1'b1;
              last_beat_cycle = now_cycle;
              beats++;
              stalled_last = 1'b0;
              if (vif.m_tlast) begin
                board.receive(collected, vif.m_tuser, first_cycle);
                collected.delete();
              end
            end else begin
              waiting = 1'b1;
              held_data = vif.m_tdata;
              held_keep = vif.m_tkeep;
              held_last = vif.m_tlast;
              held_user = vif.m_tuser;
            end
          end
        end

        @(posedge vif.clk);
        #2;
        if (vif.rst_n !== 1'b1) begin
          vif.m_tready = 1'b0;
        end else if (now_cycle < hold_until) begin
          vif.m_tready = 1'b0;
        end else if (stall_last && vif.m_tvalid === 1'b1 && vif.m_tlast === 1'b1 && !stalled_last) begin
          vif.m_tready = 1'b0;
          stalled_last = 1'b1;
        end else begin
          vif.m_tready = (ready_percent >= 100) ? 1'b1 : chance(ready_percent);
        end
      end
    endtask
  endclass

  // Classic pcap files
  class gdp_pcap;
    static function bit read_file(string path, ref gdp_packet packets[$]);
      int fd = $fopen(path, "rb");
      byte unsigned head[24];
      if (fd == 0) return 1'b0;
      for (int i = 0; i < 24; i++) head[i] = 8'($fgetc(fd));
      if ({head[3], head[2], head[1], head[0]} != 32'ha1b2c3d4) begin
        $fclose(fd);
        return 1'b0;
      end
      forever begin
        byte unsigned record[16];
        int           code;
        int unsigned  length;
        gdp_packet    packet;
        code = $fgetc(fd);
        if (code < 0) break;
        record[0] = 8'(code);
        for (int i = 1; i < 16; i++) record[i] = 8'($fgetc(fd));
        length = {record[11], record[10], record[9], record[8]};
        packet = new();
        for (int i = 0; i < length; i++) packet.data.push_back(8'($fgetc(fd)));
        packets.push_back(packet);
      end
      $fclose(fd);
      return 1'b1;
    endfunction

    static function void put32(int fd, bit [31:0] value);
      $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
    endfunction

    static function int open_write(string path);
      int fd = $fopen(path, "wb");
      if (fd == 0) return 0;
      put32(fd, 32'ha1b2c3d4);
      $fwrite(fd, "%c%c%c%c", 8'd2, 8'd0, 8'd4, 8'd0);
      put32(fd, 0);
      put32(fd, 0);
      put32(fd, 65535);
      put32(fd, 1);
      return fd;
    endfunction

    static function void write_record(int fd, bytes_t data, int unsigned number);
      put32(fd, number);
      put32(fd, 0);
      put32(fd, data.size());
      put32(fd, data.size());
      foreach (data[i]) $fwrite(fd, "%c", data[i]);
    endfunction
  endclass

  // Testbench with every test
  class gdp_bench;
    virtual gdp_if vif;
    gdp_ref_model  model;
    gdp_scoreboard board;
    gdp_apb        apb;
    gdp_phv_driver phv;
    gdp_pkt_buffer packets;
    gdp_sink       sink;
    gdp_coverage   coverage;
    int unsigned   sent;
    int unsigned   last_activity;
    bit            offer_after_reset;
    int unsigned   seed;
    string         cases;
    string         test_name;

    function new(virtual gdp_if vif);
      this.vif = vif;
      model = new();
      board = new();
      board.model = model;
      apb = new(vif, model);
      apb.board = board;
      phv = new(vif, model, board);
      packets = new(vif);
      sink = new(vif, board);
      coverage = new(vif, board);
      phv.coverage = coverage;
    endfunction

    // Advance to just after the next rising edge
    task step(int unsigned count = 1);
      repeat (count) begin
        @(posedge vif.clk);
        #1;
      end
    endtask

    task count_cycles();
      forever begin
        @(posedge vif.clk);
        now_cycle++;
      end
    endtask

    // Check outputs in reset and watch for a stuck pipeline
    task monitor();
      bit           payload_waiting;
      bit           phv_waiting;
      bit [511:0]   payload_data;
      bit [63:0]    payload_keep;
      bit           payload_last;
      int unsigned  trace_first = 0;
      int unsigned  trace_last = 0;
      bit           in_reset = 1'b1;
      void'($value$plusargs("TRACE_FROM=%d", trace_first));
      void'($value$plusargs("TRACE_TO=%d", trace_last));
      forever begin
        @(negedge vif.clk);
        if (now_cycle >= trace_first && now_cycle <= trace_last) begin
          $display("trace %0d: phv %b%b s %b%b last %b keep %016x m %b%b last %b keep %016x apb %b%b%b",
                   now_cycle, vif.phv_valid, vif.phv_ready, vif.s_tvalid, vif.s_tready, vif.s_tlast,
                   vif.s_tkeep, vif.m_tvalid, vif.m_tready, vif.m_tlast, vif.m_tkeep, vif.psel,
                   vif.penable, vif.pready);
        end

        // Check the testbench sources themselves
        if (vif.rst_n === 1'b1 && payload_waiting) begin
          if (!(vif.s_tvalid && vif.s_tdata == payload_data && vif.s_tkeep == payload_keep &&
                vif.s_tlast == payload_last)) tally(1'b0, "testbench payload beat changed before it was taken");
        end
        if (vif.rst_n === 1'b1 && phv_waiting) begin
          if (vif.phv_valid !== 1'b1) tally(1'b0, "testbench PHV withdrawn before it was taken");
        end
        if (in_reset && vif.rst_n === 1'b1 && offer_after_reset) begin
          tally(vif.phv_valid === 1'b1 && vif.psel === 1'b1,
                "PHV and APB setup not both offered in the first cycle after reset");
          offer_after_reset = 1'b0;
        end
        in_reset = vif.rst_n !== 1'b1;
        payload_waiting = vif.rst_n === 1'b1 && vif.s_tvalid && vif.s_tready !== 1'b1;
        payload_data = vif.s_tdata;
        payload_keep = vif.s_tkeep;
        payload_last = vif.s_tlast;
        phv_waiting = vif.rst_n === 1'b1 && vif.phv_valid && vif.phv_ready !== 1'b1;

        if (vif.rst_n !== 1'b1) begin
          if (vif.phv_ready !== 1'b0 || vif.s_tready !== 1'b0 || vif.pready !== 1'b0 ||
              vif.m_tvalid !== 1'b0) begin
            tally(1'b0, $sformatf("handshake outputs not low in reset (phv_ready %b s_tready %b pready %b m_tvalid %b)",
                                  vif.phv_ready, vif.s_tready, vif.pready, vif.m_tvalid));
          end
          last_activity = now_cycle;
        end else if (vif.m_tvalid === 1'b1 && vif.m_tready === 1'b1) begin
          last_activity = now_cycle;
        end else if (!(board.pending.size() > 0 || phv.busy() || packets.busy())) begin
          last_activity = now_cycle;
        end else if (now_cycle - last_activity > WATCHDOG) begin
          tally(1'b0, $sformatf("watchdog: no output for %0d cycles with %0d packets pending",
                                WATCHDOG, board.pending.size()));
          finish();
        end
      end
    endtask

    task start();
      vif.rst_n = 1'b0;
      apb.idle();
      phv.drive_idle();
      packets.drive_idle();
      vif.m_tready = 1'b0;
      vif.phv_data = '0;
      vif.phv_bitmap = '0;
      vif.phv_prog = '0;
      vif.phv_offset = '0;
      vif.phv_l4_csum = '0;
      vif.phv_l4_sum = '0;
      vif.s_tdata = '0;
      vif.s_tkeep = '0;
      fork
        count_cycles();
        monitor();
        phv.run();
        packets.run();
        sink.run();
        coverage.run();
      join_none
      step(1);
    endtask

    // Hold reset for a few cycles, the neighbours drop what they hold
    task reset(int unsigned cycles = 4);
      vif.rst_n = 1'b0;
      step(cycles);
      model.reset();
      board.flush();
      vif.rst_n = 1'b1;
    endtask

    function void send(tb_item item, bit to_phv = 1, bit to_buffer = 1);
      item.index = sent++;
      item.build();
      if (to_phv) phv.queue.push_back(item);
      if (to_buffer) packets.queue.push_back(item);
    endfunction

    task set_rates(int unsigned gap_percent, int unsigned stall_percent, int unsigned ready_percent);
      phv.gap_percent = gap_percent;
      packets.stall_percent = stall_percent;
      sink.ready_percent = ready_percent;
    endtask

    // Wait until every packet has left and the block reports idle
    task drain(int unsigned limit = 2000000);
      bit [31:0]   status;
      int unsigned start_cycle = now_cycle;
      while (phv.busy() || packets.busy() || board.pending.size() > 0) begin
        step(1);
        if (now_cycle - start_cycle > limit) begin
          tally(1'b0, "drain did not finish");
          return;
        end
      end
      for (int poll = 0; poll < 200; poll++) begin
        apb.read(REG_STATUS, status);
        if (status[1]) break;
      end
      tally(status[1] === 1'b1, "STATUS.IDLE still clear after the last packet left");
      tally(status[0] === model.bank_for(now_cycle + 1),
            $sformatf("STATUS.ACTIVE_BANK %0d, expected %0d", status[0], model.bank_for(now_cycle + 1)));
    endtask

    // Compare counters and ERR_STATUS with the model
    task check_counters();
      bit [31:0] value;
      apb.read(REG_PKT_IN, value);
      tally(value == model.pkt_in, $sformatf("PKT_IN %0d, expected %0d", value, model.pkt_in));
      apb.read(REG_PKT_OUT, value);
      tally(value == model.pkt_out, $sformatf("PKT_OUT %0d, expected %0d", value, model.pkt_out));
      apb.read(REG_ERRORS, value);
      tally(value == model.errors, $sformatf("ERRORS %0d, expected %0d", value, model.errors));
      apb.read(REG_TRUNCS, value);
      tally(value == model.truncs, $sformatf("TRUNCS %0d, expected %0d", value, model.truncs));
      apb.read(REG_DROPS, value);
      tally(value == model.drops, $sformatf("DROPS %0d, expected %0d", value, model.drops));
      apb.read(REG_ERR_STATUS, value);
      tally(value == model.err_status, $sformatf("ERR_STATUS %02x (%s), expected %02x (%s)", value,
                                                 cause_names(value[7:0]), model.err_status,
                                                 cause_names(model.err_status)));
      $display("counters: in %0d out %0d errors %0d truncs %0d drops %0d",
               model.pkt_in, model.pkt_out, model.errors, model.truncs, model.drops);
      $display("causes so far: HDR_OVER %0d RUNT %0d UDP_ZERO %0d LEN_WRAP %0d IN_ERR %0d TKEEP %0d TRUNC %0d NO_PROG %0d, UDP checksums rewritten %0d",
               model.cause_count[0], model.cause_count[1], model.cause_count[2], model.cause_count[3],
               model.cause_count[4], model.cause_count[5], model.cause_count[6], model.cause_count[7],
               model.udp_rewrites);
    endtask

    task finish();
      $display("%0d passed, %0d failed", n_pass, n_fail);
      if (n_fail != 0 || n_pass == 0) $fatal(1, "test %s failed", test_name);
      $finish;
    endtask

    // Program builders
    static function gdp_program binary_program();
      int lengths[10] = '{1, 2, 4, 8, 16, 32, 64, 64, 1, 1};
      int base = 0;
      gdp_program prog = new();
      for (int s = 0; s < 10; s++) begin
        prog.slots[s] = '{index: 5'(s), push: 1'b0, pop: 1'b0, base: 8'(base), len: 7'(lengths[s])};
        base += lengths[s];
        if (base + 1 > 224) base = 0;
      end
      return prog;
    endfunction

    // Bitmap that makes binary_program emit exactly the given header length
    static function bit [31:0] binary_bitmap(int length);
      bit [31:0] map = 0;
      int rest = length;
      if (rest >= 193) begin
        map[9] = 1'b1;
        rest--;
      end
      if (rest >= 192) begin
        map[8] = 1'b1;
        rest--;
      end
      if (rest >= 128) begin
        map[7] = 1'b1;
        rest -= 64;
      end
      if (rest >= 64) begin
        map[6] = 1'b1;
        rest -= 64;
      end
      map[5:0] = rest[5:0];
      return map;
    endfunction

    // Ethernet, VLAN push, IPv4, popped tag, UDP, pushed shim, unused slot
    static function gdp_program stack_program(bit ipv6 = 0);
      gdp_program prog = new();
      prog.slots[0] = '{index: 5'd0, push: 1'b0, pop: 1'b0, base: 8'd96, len: 7'd14};
      prog.slots[1] = '{index: 5'd1, push: 1'b1, pop: 1'b0, base: 8'd110, len: 7'd4};
      prog.slots[2] = '{index: 5'd2, push: 1'b0, pop: 1'b0, base: 8'd114, len: 7'(ipv6 ? 40 : 20)};
      prog.slots[3] = '{index: 5'd3, push: 1'b0, pop: 1'b1, base: 8'd160, len: 7'd4};
      prog.slots[4] = '{index: 5'd4, push: 1'b0, pop: 1'b0, base: 8'd164, len: 7'd8};
      prog.slots[5] = '{index: 5'd5, push: 1'b1, pop: 1'b0, base: 8'd172, len: 7'd8};
      prog.slots[6] = '{index: 5'd6, push: 1'b1, pop: 1'b1, base: 8'd180, len: 7'd4};
      if (!ipv6) begin
        prog.policy.ip4a_slot = 5'd2;
        prog.policy.ip4a_csum = 1'b1;
        prog.policy.ip4a_len = 1'b1;
      end
      prog.policy.udp_slot = 5'd4;
      prog.policy.udp_csum = 1'b1;
      prog.policy.udp_len = 1'b1;
      prog.policy.ph_slot = 5'd2;
      prog.policy.ph_ipv6 = ipv6;
      return prog;
    endfunction

    // Random program that obeys every commit rule
    static function gdp_program random_program();
      gdp_program prog = new();
      int         slots = chance(20) ? urange(0, 32) : urange(1, 10);
      int         cursor;
      int         udp = -1;
      int         ip_a = -1;
      int         ip_b = -1;
      int         ph = -1;

      for (int s = 0; s < slots; s++) begin
        int length = chance(70) ? urange(1, 24) : urange(1, 64);
        prog.slots[s].index = 5'(chance(70) ? s : urange(0, 31));
        prog.slots[s].push = chance(15);
        prog.slots[s].pop = chance(15);
        prog.slots[s].len = 7'(length);
        prog.slots[s].base = 8'(urange(0, 224 - length));
      end
      if (slots == 0) return prog;

      // Pick the policy slots and keep the ones it writes in separate PHV regions, because the
      // order of overlapping field writes is not defined
      if (slots >= 2 && chance(70)) begin
        udp = urange(1, slots - 1);
        ip_a = urange(0, udp - 1);

        // Now and then place IP4A above the UDP slot, where its new fields enter m'
        if (udp < slots - 1 && chance(30)) ip_a = urange(udp + 1, slots - 1);
      end else if (chance(50)) begin
        ip_a = urange(0, slots - 1);
      end
      if (slots >= 3 && ip_a >= 0 && chance(30)) begin
        do ip_b = urange(0, slots - 1); while (ip_b == ip_a || ip_b == udp);
      end
      if (ip_a >= 0) begin
        int length = 20 + 4 * urange(0, 10);
        prog.slots[ip_a].len = 7'(length);
        prog.slots[ip_a].base = 8'(2 * urange(0, (64 - length) / 2));
        if (prog.slots[ip_a].push && prog.slots[ip_a].pop) prog.slots[ip_a].pop = 1'b0;
        prog.policy.ip4a_slot = 5'(ip_a);
        prog.policy.ip4a_csum = chance(85);
        prog.policy.ip4a_len = chance(85);
        if (!prog.policy.ip4a_csum && !prog.policy.ip4a_len) prog.policy.ip4a_csum = 1'b1;
      end
      if (ip_b >= 0) begin
        int length = 20 + 4 * urange(0, 10);
        prog.slots[ip_b].len = 7'(length);
        prog.slots[ip_b].base = 8'(64 + 2 * urange(0, (64 - length) / 2));
        if (prog.slots[ip_b].push && prog.slots[ip_b].pop) prog.slots[ip_b].pop = 1'b0;
        prog.policy.ip4b_slot = 5'(ip_b);
        prog.policy.ip4b_csum = chance(80);
        prog.policy.ip4b_len = !prog.policy.ip4b_csum || chance(60);
      end
      if (udp >= 0) begin
        // Lay out the UDP slot and everything above it without overlap
        cursor = 128 + 2 * urange(0, 8);
        for (int s = udp; s < 32; s++) begin
          int length;
          if (!gdp_ref_model::used(prog, s) && s != udp) continue;
          if (s == ip_a || s == ip_b) begin
            length = prog.slots[s].len;
          end else begin
            length = (s == udp) ? 8 + 2 * urange(0, chance(80) ? 0 : 8) : 2 * urange(1, 12);
          end
          if (cursor + length > 224) begin
            prog.slots[s].push = 1'b1;
            prog.slots[s].pop = 1'b1;
            continue;
          end
          prog.slots[s].len = 7'(length);
          prog.slots[s].base = 8'(cursor);
          cursor += length;
        end
        if (prog.slots[udp].push && prog.slots[udp].pop) prog.slots[udp].pop = 1'b0;
        prog.policy.udp_slot = 5'(udp);
        prog.policy.udp_len = chance(80);
        prog.policy.udp_csum = chance(80);
        if (!prog.policy.udp_len && !prog.policy.udp_csum) prog.policy.udp_len = 1'b1;
        if (prog.policy.udp_csum) begin
          prog.policy.ph_ipv6 = chance(30);
          prog.policy.tunnel = chance(50);
          ph = (ip_b >= 0 && chance(50)) ? ip_b : ip_a;
          if (prog.policy.ph_ipv6) begin
            // An IPv6 pseudo-header needs 40 bytes below the UDP slot
            ph = (ip_a == 0 && udp > 1) ? 1 : 0;
            if (ph == ip_a || ph == udp || (ip_b >= 0 && ip_b < udp)) begin
              prog.policy.ph_ipv6 = 1'b0;
              ph = ip_a;
            end else begin
              prog.slots[ph].len = 7'd40;
              prog.slots[ph].base = 8'(64 + 2 * urange(0, 12));
              if (prog.slots[ph].push && prog.slots[ph].pop) prog.slots[ph].pop = 1'b0;
            end
          end
          prog.policy.ph_slot = 5'(ph);
        end
      end
      return prog;
    endfunction

    static function gdp_program random_program_checked();
      gdp_program prog;
      do prog = random_program(); while (gdp_ref_model::broken_rule(prog) != 0);
      return prog;
    endfunction

    static function gdp_txn random_txn(int prog, int payload_max);
      gdp_txn txn = new();
      int     length;
      bit     extreme = chance(25);

      // Push some PHVs toward 0x00 and 0xFF so that length fields wrap
      for (int b = 0; b < PHV_BYTES; b++) begin
        txn.phv[b] = 8'($urandom);
        if (extreme && chance(70)) txn.phv[b] = chance(50) ? 8'h00 : 8'hFF;
      end
      txn.bitmap = chance(10) ? 32'd0 : (chance(10) ? '1 : $urandom);
      txn.prog = 4'(prog);
      txn.offset = chance(20) ? 8'(urange(0, 255)) : 8'(urange(0, 80));
      txn.l4_csum = chance(15) ? 16'h0000 : 16'($urandom);
      txn.l4_sum = 16'($urandom);
      if (chance(5)) length = urange(1, txn.offset);
      else if (chance(10)) length = txn.offset + urange(payload_max / 2, payload_max);
      else length = txn.offset + urange(0, payload_max < 300 ? payload_max : 300);
      if (length == 0) length = 1;
      for (int i = 0; i < length; i++) txn.pkt.push_back(8'($urandom));
      txn.in_tuser = chance(3);
      txn.action = "random";
      return txn;
    endfunction

    function tb_item random_item(int prog, int payload_max);
      tb_item item = new(random_txn(prog, payload_max));
      return item;
    endfunction

    function tb_item binary_item(int header, int offset, int length, int prog = 0);
      gdp_txn txn = new();
      tb_item item;
      for (int b = 0; b < PHV_BYTES; b++) txn.phv[b] = 8'($urandom);
      txn.bitmap = binary_bitmap(header);
      txn.prog = 4'(prog);
      txn.offset = 8'(offset);
      txn.l4_csum = 16'($urandom);
      txn.l4_sum = 16'($urandom);
      for (int i = 0; i < length; i++) txn.pkt.push_back(8'($urandom));
      txn.action = $sformatf("H %0d P %0d L %0d", header, offset, length);
      item = new(txn);
      return item;
    endfunction

    // Packet on any program, with the given bitmap and offset and payload bytes behind it
    function tb_item program_item(int prog, bit [31:0] bitmap, int offset, int payload);
      tb_item item = binary_item(0, offset, offset + payload, prog);
      item.txn.bitmap = bitmap;
      item.txn.action = $sformatf("prog %0d bitmap %08x P %0d L %0d", prog, bitmap, offset,
                                  offset + payload);
      return item;
    endfunction

    // Total header length H of a program for a bitmap
    static function int header_length(gdp_program prog, bit [31:0] bitmap);
      int total = 0;
      for (int s = 0; s < 32; s++) begin
        if ((bitmap[prog.slots[s].index] | prog.slots[s].push) & ~prog.slots[s].pop) begin
          total += prog.slots[s].len;
        end
      end
      return total;
    endfunction

    // Random program that rewrites an IPv4 header and the UDP checksum and pushes or pops
    static function gdp_program rewrite_program();
      gdp_program prog;
      bit         moves;
      do begin
        prog = random_program_checked();
        moves = 1'b0;
        for (int s = 0; s < 32; s++) moves |= prog.slots[s].push ^ prog.slots[s].pop;
      end while (!prog.policy.udp_csum || !(prog.policy.ip4a_csum || prog.policy.ip4a_len) ||
                 !moves);
      return prog;
    endfunction

    // Bring-up shared by most tests
    task bring_up(gdp_program progs[16], bit both_banks = 1);
      reset(4);
      apb.load(progs, both_banks);
      apb.write(REG_CTRL, 32'h1);
    endtask

    // Bring up both banks with random legal programs in the first count numbers
    task bring_up_random(output gdp_program progs[16], input int count = 16);
      int above = 0;
      int ph_b = 0;
      for (int p = 0; p < count; p++) begin
        // Make program 0 place IP4A above the UDP slot and program 1 use IP4B as the PH slot
        do progs[p] = random_program_checked();
        while ((p == 0 && !ip4a_above_udp(progs[p])) || (p == 1 && !ip4b_as_ph(progs[p])));
        above += ip4a_above_udp(progs[p]);
        ph_b += ip4b_as_ph(progs[p]);
      end
      $display("programs: %0d with IP4A above the UDP slot, %0d with IP4B as the PH slot", above,
               ph_b);
      bring_up(progs, 1);
    endtask

    static function bit ip4a_above_udp(gdp_program prog);
      tb_policy_t pol = prog.policy;
      return (pol.ip4a_csum || pol.ip4a_len) && (pol.udp_csum || pol.udp_len) &&
             pol.ip4a_slot > pol.udp_slot;
    endfunction

    static function bit ip4b_as_ph(gdp_program prog);
      tb_policy_t pol = prog.policy;
      return (pol.ip4b_csum || pol.ip4b_len) && pol.udp_csum && !pol.ph_ipv6 &&
             pol.ph_slot == pol.ip4b_slot;
    endfunction

    // Bring up the IPv4, IPv6 and IPv6 tunnel stack programs as 1, 2 and 3 and keep the outputs
    task bring_up_stacks(gdp_program progs[16]);
      progs[1] = stack_program(0);
      progs[2] = stack_program(1);
      progs[3] = stack_program(1);
      progs[3].policy.tunnel = 1'b1;
      board.keep_outputs = 1'b1;
      bring_up(progs, 1);
      set_rates(0, 0, 100);
    endtask

    // Keep a few packets queued while a producer runs
    task throttle(int unsigned depth = 8);
      while (phv.queue.size() >= depth || packets.queue.size() >= depth) step(1);
    endtask

    // Keep the PHV source busy so that neither source ever pauses
    task throttle_phv(int unsigned depth);
      while (phv.queue.size() >= depth) step(1);
    endtask

    task finish_traffic();
      drain();
      check_counters();
    endtask

    // Tests

    task test_smoke();
      gdp_program progs[16];
      progs[0] = binary_program();
      progs[1] = stack_program();
      bring_up(progs, 0);
      set_rates(0, 0, 100);
      $display("smoke: sending 8 packets");
      for (int i = 0; i < 4; i++) send(binary_item(urange(0, 100), urange(0, 60), urange(60, 300)));
      for (int i = 0; i < 4; i++) begin
        gdp_txn txn = random_txn(1, 200);
        tb_item item;
        txn.in_tuser = 0;
        item = new(txn);
        send(item);
      end
      finish_traffic();
    endtask

    task test_multibeat();
      gdp_program progs[16];
      progs[0] = binary_program();
      bring_up(progs, 0);
      set_rates(10, 10, 80);
      for (int length = 1; length <= 640; length++) begin
        int header = urange(0, length < 192 ? length : 192);
        int offset = urange(0, 255);
        throttle();
        send(binary_item(header, offset, offset + length - header));
        if (length % 64 == 0) $display("multibeat: queued output lengths up to %0d", length);
      end
      finish_traffic();
    endtask

    task test_random();
      gdp_program progs[16];
      int         count = 1500;
      int         payload_max = 9300;
      bring_up_random(progs, 15);
      if (chance(50)) apb.write(REG_MAX_LEN, urange(64, 9600));
      set_rates(urange(0, 30), urange(0, 30), urange(50, 100));
      $display("random: seed %0d gap %0d%% stall %0d%% ready %0d%% MAX_LEN %0d", seed,
               phv.gap_percent, packets.stall_percent, sink.ready_percent, model.max_len);
      for (int i = 0; i < count; i++) begin
        tb_item item = new(random_txn(urange(0, 15), chance(5) ? payload_max : 600));
        if (chance(4)) item.keep_fault = urange(1, 3);
        item.junk_tuser = chance(20);
        throttle();
        send(item);
        if (i % 50 == 49) $display("random: %0d packets queued, %0d checked", i + 1, board.received);
      end
      finish_traffic();
    endtask

    task test_latency();
      gdp_program  progs[16];
      int          offsets[5] = '{0, 63, 64, 132, 255};
      int          headers[4] = '{0, 42, 64, 192};
      bit [31:0]   bitmaps[4] = '{32'h15, 32'h3D, 32'h7F, 32'h0};
      int unsigned figures[$];
      progs[0] = binary_program();
      progs[1] = stack_program(0);
      progs[2] = stack_program(1);
      progs[3] = rewrite_program();
      bring_up(progs, 0);
      set_rates(0, 0, 100);
      foreach (offsets[o]) begin
        foreach (headers[h]) begin
          int unsigned figure;
          latency_of(binary_item(headers[h], offsets[o], offsets[o] + 300), figure);
          figures.push_back(figure);
        end
      end

      // Repeat with the rewrite programs, whose packets push, pop and update checksums
      for (int prog = 1; prog <= 3; prog++) begin
        foreach (bitmaps[b]) begin
          int unsigned figure;
          latency_of(program_item(prog, (prog == 3 && b == 3) ? $urandom : bitmaps[b],
                                  offsets[(prog + b) % 5], 300), figure);
          figures.push_back(figure);
        end
      end
      foreach (figures[i]) begin
        tally(figures[i] == figures[0], $sformatf("latency %0d differs from %0d", figures[i], figures[0]));
      end
      tally(figures[0] <= 12, $sformatf("latency %0d above 12", figures[0]));
      tally(figures[0] == LATENCY, $sformatf("latency %0d, the specification gives %0d", figures[0], LATENCY));
      finish_traffic();
    endtask

    // Offer the payload first, then the PHV to an idle block, and return the latency
    task latency_of(tb_item item, output int unsigned figure);
      int earlier = board.latencies.size();
      drain();
      step(4);
      send(item, 0, 1);
      step(8);
      phv.queue.push_back(item);
      while (board.latencies.size() == earlier) step(1);
      figure = board.latencies[earlier];
      $display("latency: prog %0d bitmap %08x P %3d H %3d -> %0d cycles", item.txn.prog,
               item.txn.bitmap, item.txn.offset,
               header_length(model.programs[model.bank_for(now_cycle)][item.txn.prog],
                             item.txn.bitmap), figure);
    endtask

    function tb_item idle_item(int length, int pushed);
      int high = 192 - pushed;
      int offset;
      if (high > length) high = length;
      if (high > 255) high = 255;
      offset = urange(0, high);
      return binary_item(offset + pushed, offset, length);
    endfunction

    // Packet with H at most 192, H at least P and growth H - P of at most 128
    function tb_item rewrite_idle_item(int number, gdp_program prog);
      bit [31:0] bitmap;
      int        header;
      int        offset;
      int        length;
      int        tries = 0;
      do begin
        bitmap = chance(20) ? 32'h15 : $urandom;
        header = header_length(prog, bitmap);
        tries++;
      end while (header > HDR_MAX && tries < 50);
      if (header > HDR_MAX) begin
        bitmap = 32'd0;
        header = header_length(prog, bitmap);
      end
      offset = urange(header > 128 ? header - 128 : 0, header > 255 ? 255 : header);
      length = urange(offset > 64 ? offset : 64, 1514);
      return program_item(number, bitmap, offset, length - offset);
    endfunction

    task test_zero_idle();
      gdp_program  progs[16];
      int          special[6] = '{64, 65, 127, 128, 1514, 9216};
      int          pushed = 0;
      progs[0] = binary_program();
      progs[1] = stack_program(0);
      progs[2] = stack_program(1);
      progs[3] = rewrite_program();
      bring_up(progs, 0);
      set_rates(0, 0, 100);
      sink.restart_count();
      for (int length = 64; length <= 9216; length++) begin
        throttle_phv(4);
        send(idle_item(length, pushed));
        pushed = (pushed + 1) % 129;
        if (length % 1024 == 0) $display("zero_idle: input length %0d, idle cycles so far %0d",
                                        length, sink.idle_cycles());
      end
      foreach (special[l]) begin
        for (int count = 0; count <= 128; count++) begin
          throttle_phv(4);
          send(idle_item(special[l], count));
        end
        $display("zero_idle: pushed counts 0 to 128 at length %0d queued", special[l]);
      end

      // Keep the stream full with the rewrite programs
      for (int count = 0; count < 300; count++) begin
        int prog = 1 + count % 3;
        throttle_phv(4);
        send(rewrite_idle_item(prog, progs[prog]));
      end
      $display("zero_idle: 300 packets on the rewrite programs queued");
      drain();
      $display("zero_idle: %0d beats, %0d idle output cycles", sink.beats, sink.idle_cycles());
      tally(sink.idle_cycles() == 0, $sformatf("%0d idle output cycles", sink.idle_cycles()));
      foreach (sink.idle_notes[i]) $display("zero_idle: idle %s", sink.idle_notes[i]);
      tally(model.truncs == 0, "a packet was cut at the reset MAX_LEN");
      check_counters();
    endtask

    task test_reset_mid();
      gdp_program progs[16];
      bring_up_random(progs);
      set_rates(10, 10, 70);
      for (int round = 0; round < 3; round++) begin
        tb_item      item;
        int unsigned accepted;
        $display("reset_mid: round %0d traffic", round);
        for (int i = 0; i < 40; i++) begin
          throttle();
          send(random_item(urange(0, 15), 900));
        end
        step(urange(20, 200));
        $display("reset_mid: reset with %0d packets pending", board.pending.size());
        vif.rst_n = 1'b0;
        step(urange(1, 5));
        model.reset();
        board.flush();

        // Offer a PHV and start APB in the first cycle after reset
        item = new(random_txn(0, 300));
        item.txn.in_tuser = 1'b0;
        offer_after_reset = 1'b1;
        vif.rst_n = 1'b1;
        accepted = phv.accepted;
        send(item);
        apb.load(progs, 1, 16'h0001);
        tally(phv.accepted == accepted, "PHV taken while CTRL.ENABLE was clear");
        apb.load(progs, 1, 16'hFFFE);
        apb.write(REG_CTRL, 32'h1);
      end
      for (int i = 0; i < 60; i++) begin
        throttle();
        send(random_item(urange(0, 15), 900));
      end
      finish_traffic();
    endtask

    task test_bank_swap();
      gdp_program set_a[16];
      gdp_program set_b[16];
      bit [31:0]  value;
      int         meetings = 0;
      int         commit_meetings = 0;
      int         rounds = 24;
      for (int p = 0; p < 16; p++) begin
        set_a[p] = random_program_checked();
        set_b[p] = random_program_checked();
      end
      reset(4);
      apb.load(set_a, 0);
      for (int p = 0; p < 16; p++) apb.commit(p, set_b[p]);
      apb.write(REG_CTRL, 32'h1);
      set_rates(0, 0, 60);
      for (int round = 0; round < rounds; round++) begin
        bit    met = 1'b0;
        bit    commit_met;
        string note = "";
        sink.ready_percent = (round % 2) ? 100 : 60;
        while (phv.queue.size() > 0) step(1);
        for (int i = 0; i < 30; i++) send(random_item(urange(0, 15), 400));
        step(urange(5, 60));
        apb.write(REG_SWAP, 32'h1);
        step(1);
        foreach (phv.accept_cycles[c]) met |= phv.accept_cycles[c] == apb.last_done_cycle;
        meetings += met;
        if (met) note = ", PHV accepted in the same cycle";
        $display("bank_swap: round %0d swap in cycle %0d with %0d packets pending%s", round,
                 apb.last_done_cycle, board.pending.size(), note);

        // Send packets on the program that the last round replaced, now in the active bank
        if (round > 0) begin
          for (int i = 0; i < 4; i++) send(random_item((round - 1) % 16, 400));
        end

        // Replace one program of the shadow bank and read it back
        commit_in_traffic(round % 16, commit_met);
        commit_meetings += commit_met;
        read_back(round % 16);
        apb.read(REG_PROG_VALID, value);
      end
      apb.write(REG_SWAP, 32'h1);
      for (int i = 0; i < 4; i++) send(random_item((rounds - 1) % 16, 400));
      $display("bank_swap: %0d of %0d swaps met a PHV handshake", meetings, rounds);
      tally(meetings > 0, "no PHV handshake met a SWAP access cycle");
      $display("bank_swap: %0d of %0d new programs were committed in a PHV handshake cycle",
               commit_meetings, rounds);
      tally(commit_meetings > 0, "no COMMIT of a new program met a PHV handshake");
      finish_traffic();
    endtask

    // Replace a shadow entry while traffic runs, until a COMMIT meets a PHV handshake. The
    // first attempt stages a new random program, and each later one loads the staging buffer
    // from another entry by READBACK. Every attempt changes what the entry holds, so that a
    // write lost to a packet read shows in the READBACK that follows.
    task commit_in_traffic(int number, output bit met);
      int         shadow = 1 - model.bank_for(now_cycle + 1);
      gdp_program new_prog;

      met = 1'b0;
      do new_prog = random_program_checked();
      while (same_program(new_prog, model.programs[shadow][number]));
      for (int attempt = 0; attempt < 48 && !met; attempt++) begin
        int other = (number + attempt) % 16;
        while (phv.queue.size() < 4) send(random_item(urange(0, 15), 400));
        if (attempt == 0) begin
          apb.commit(number, new_prog);
        end else begin
          if (other == number || !model.valid[shadow][other] ||
              same_program(model.programs[shadow][other], model.programs[shadow][number])) continue;
          apb.write(REG_READBACK, other);
          apb.write(REG_COMMIT, number);
        end
        foreach (phv.accept_cycles[c]) met |= phv.accept_cycles[c] == apb.last_done_cycle;
        if (met) begin
          $display("bank_swap: COMMIT to program %0d met a PHV handshake in cycle %0d, attempt %0d",
                   number, apb.last_done_cycle, attempt);
        end
      end
    endtask

    // Load a shadow entry into the staging buffer and read every field of it
    task read_back(int number);
      bit [31:0] value;
      apb.write(REG_READBACK, number);
      for (int s = 0; s < 32; s++) apb.read(REG_STAGE_SLOT + 12'(4 * s), value);
      apb.read(REG_STAGE_POLICY, value);
    endtask

    static function bit same_program(gdp_program one, gdp_program other);
      if (one.policy_reg() != other.policy_reg()) return 1'b0;
      for (int s = 0; s < 32; s++) if (one.slot_reg(s) != other.slot_reg(s)) return 1'b0;
      return 1'b1;
    endfunction

    task test_readback_stall();
      gdp_program  progs[16];
      bit [31:0]   value;
      int unsigned checks = apb.idle_checks;
      bring_up_random(progs);
      set_rates(0, 0, 100);
      for (int round = 0; round < 4; round++) begin
        for (int i = 0; i < 12; i++) send(random_item(urange(0, 15), 700));
        step(30);
        sink.hold_until = now_cycle + 60 + urange(0, 40);
        $display("readback_stall: round %0d sink stalled until cycle %0d", round, sink.hold_until);
        step(5);
        apb.read(REG_STATUS, value);
        for (int p = round; p < 16; p += 4) begin
          apb.write(REG_READBACK, p);
          apb.read(REG_STATUS, value);
          for (int s = 0; s < 32; s++) apb.read(REG_STAGE_SLOT + 12'(4 * s), value);
          apb.read(REG_STAGE_POLICY, value);
        end
        while (now_cycle < sink.hold_until) step(1);
        drain();
      end
      $display("readback_stall: %0d STATUS reads with a packet inside", apb.idle_checks - checks);
      tally(apb.idle_checks > checks, "no STATUS read met a packet inside");
      check_counters();
    endtask

    task test_enable_toggle();
      gdp_program progs[16];
      bring_up_random(progs);
      set_rates(5, 5, 80);
      for (int round = 0; round < 4; round++) begin
        int unsigned accepted;
        for (int i = 0; i < 60; i++) send(random_item(urange(0, 15), 500));
        step(urange(30, 300));
        apb.write(REG_CTRL, 32'h0);
        accepted = phv.accepted;
        $display("enable_toggle: round %0d disabled after %0d PHVs", round, accepted);
        while (board.pending.size() > 0) step(1);
        step(200);
        tally(phv.accepted == accepted, "PHV accepted with CTRL.ENABLE clear");
        apb.write(REG_CTRL, 32'h1);
      end
      finish_traffic();
    endtask

    task test_regs();
      bit [31:0]  value;
      bit         error;
      gdp_program prog;
      bit [11:0]  unmapped[8] = '{12'h01C, 12'h038, 12'h03C, 12'h048, 12'h0FC, 12'h184, 12'h200, 12'hFFC};
      bit [11:0]  read_only[9] = '{REG_ID, REG_STATUS, REG_PROG_VALID, REG_PKT_IN, REG_PKT_OUT,
                                   REG_ERRORS, REG_TRUNCS, REG_DROPS, REG_ID + 12'h2};

      reset(4);
      $display("regs: reset values");
      foreach (read_only[r]) apb.read(read_only[r], value);
      apb.read(REG_ID, value);
      tally(value == ID_VALUE, $sformatf("ID %08x", value));
      apb.read(REG_STATUS, value);
      tally(value == 32'h2, $sformatf("STATUS %08x after reset", value));
      for (int a = 12'h000; a <= 12'h044; a += 4) apb.read(12'(a), value);
      for (int s = 0; s < 32; s++) apb.read(REG_STAGE_SLOT + 12'(4 * s), value);
      apb.read(REG_STAGE_POLICY, value);
      apb.read(REG_MAX_LEN, value);
      tally(value == MAX_LEN_RESET, $sformatf("MAX_LEN %0d after reset", value));
      check_counters();

      $display("regs: unmapped and read-only accesses");
      foreach (unmapped[u]) begin
        apb.read(unmapped[u], value);
        tally(value == 0, $sformatf("unmapped read %03x returned %08x", unmapped[u], value));
        apb.write(unmapped[u], '1);
      end
      foreach (read_only[r]) apb.write(read_only[r], '1);
      foreach (read_only[r]) apb.read(read_only[r], value);
      check_counters();

      $display("regs: write-only registers read as zero");
      apb.read(REG_SWAP, value);
      apb.read(REG_CNT_CLEAR, value);
      apb.read(REG_COMMIT, value);
      apb.read(REG_READBACK, value);

      $display("regs: read-write fields and strobes");
      apb.write_read(REG_CTRL, '1);
      apb.write_read(REG_CTRL, 32'h0, 4'hE);
      apb.write_read(REG_CTRL, 32'h0, 4'h1);
      for (int s = 0; s < 32; s++) begin
        apb.write_read(REG_STAGE_SLOT + 12'(4 * s), $urandom, 4'($urandom));
      end
      apb.write_read(REG_STAGE_POLICY, '1);
      apb.write_read(REG_STAGE_POLICY, 32'h0, 4'h5);
      apb.write(REG_STAGE_POLICY + 12'h3, 32'h0);
      apb.read(REG_STAGE_POLICY, value);

      $display("regs: MAX_LEN limits");
      apb.write_read(REG_MAX_LEN, 32'd63);
      apb.write_read(REG_MAX_LEN, 32'd64);
      apb.write_read(REG_MAX_LEN, '1);
      apb.write_read(REG_MAX_LEN, 32'h0000_0010, 4'h2);
      apb.write_read(REG_MAX_LEN, 32'h0000_4000);
      apb.write_read(REG_MAX_LEN, 32'h0000_0020, 4'h1);
      apb.write(REG_MAX_LEN, MAX_LEN_RESET);

      $display("regs: commit rules");
      prog = stack_program();
      apb.commit(3, prog);
      apb.read(REG_PROG_VALID, value);
      apb.write(REG_COMMIT, 32'd4, 4'hE);
      apb.read(REG_PROG_VALID, value);
      for (int rule = 1; rule <= 5; rule++) begin
        for (int variant = 0; variant < 2; variant++) begin
          prog = stack_program();
          case ({rule[3:0], variant[0]})
            {4'd1, 1'b0}: prog.slots[0].len = 7'd0;
            {4'd1, 1'b1}: prog.slots[5].base = 8'd218;
            {4'd2, 1'b0}: prog.slots[2].len = 7'd22;
            {4'd2, 1'b1}: prog.slots[2].base = 8'd115;
            {4'd3, 1'b0}: prog.slots[4].len = 7'd6;
            {4'd3, 1'b1}: prog.slots[5].len = 7'd7;
            {4'd4, 1'b0}: prog.policy.ph_ipv6 = 1'b1;
            {4'd4, 1'b1}: begin
              prog.slots[2].push = 1'b1;
              prog.slots[2].pop = 1'b1;
              prog.policy.ip4a_csum = 1'b0;
              prog.policy.ip4a_len = 1'b0;
            end
            {4'd5, 1'b0}: begin
              prog.policy.ip4b_slot = 5'd2;
              prog.policy.ip4b_len = 1'b1;
            end
            default: prog.policy.udp_slot = 5'd2;
          endcase
          tally(gdp_ref_model::broken_rule(prog) == rule,
                $sformatf("model calls case R%0d/%0d rule %0d", rule, variant, gdp_ref_model::broken_rule(prog)));
          $display("regs: commit breaking R%0d (case %0d)", rule, variant);
          apb.commit(5, prog);
        end
      end
      prog = stack_program();
      prog.slots[9] = '{index: 5'd9, push: 1'b1, pop: 1'b1, base: 8'd223, len: 7'd100};
      prog.slots[10] = '{index: 5'd10, push: 1'b1, pop: 1'b1, base: 8'd0, len: 7'd0};
      prog.slots[11] = '{index: 5'd11, push: 1'b1, pop: 1'b1, base: 8'd200, len: 7'd65};
      prog.slots[12] = '{index: 5'd12, push: 1'b1, pop: 1'b1, base: 8'd255, len: 7'd127};
      prog.slots[3].base = 8'd161;
      apb.commit(5, prog);
      apb.read(REG_PROG_VALID, value);

      // Unused slots read back with LEN folded to 1 to 64
      $display("regs: readback of unused slots with LEN 100, 0, 65 and 127");
      read_back(5);
      for (int s = 9; s <= 12; s++) begin
        apb.read(REG_STAGE_SLOT + 12'(4 * s), value);
        tally(value[14:8] == 7'((int'(prog.slots[s].len) + 63) % 64 + 1),
              $sformatf("slot %0d committed with LEN %0d reads back LEN %0d", s, prog.slots[s].len,
                        value[14:8]));
      end

      $display("regs: readback");
      apb.write(REG_STAGE_POLICY, 32'h0);
      apb.write(REG_READBACK, 32'd3, 4'hE);
      apb.read(REG_STAGE_POLICY, value);
      apb.write(REG_READBACK, 32'd7);
      apb.write(REG_READBACK, 32'd3);
      for (int s = 0; s < 32; s++) apb.read(REG_STAGE_SLOT + 12'(4 * s), value);
      apb.read(REG_STAGE_POLICY, value);
      apb.write(REG_SWAP, 32'h1, 4'hE);
      apb.read(REG_STATUS, value);
      tally(value[0] == 0, "SWAP with PSTRB[0] clear flipped the bank");
      apb.write(REG_SWAP, 32'h1);
      apb.read(REG_STATUS, value);
      tally(value[0] == 1, "SWAP did not flip the bank");
      apb.write(REG_READBACK, 32'd3);
      apb.read(REG_PROG_VALID, value);

      // Raise each error cause once
      regs_causes();
    endtask

    // One packet per cause, each followed by sticky and counter checks
    task regs_causes();
      gdp_program progs[16];
      bit [31:0]  value;
      tb_item     item;
      progs[0] = binary_program();
      progs[1] = stack_program(1);
      progs[2] = stack_program(0);
      reset(4);
      apb.load(progs, 1, 16'h0007);
      apb.write(REG_CTRL, 32'h1);
      set_rates(0, 0, 100);
      for (int cause = 0; cause < 9; cause++) begin
        $display("regs: error case %0d", cause);
        case (cause)
          0: item = binary_item(193, 10, 100);
          1: item = binary_item(20, 100, 50);
          2: begin
            item = new(random_txn(1, 200));
            item.txn.bitmap = 32'h15;
            item.txn.l4_csum = 16'h0000;
            item.txn.in_tuser = 0;
          end
          3: begin
            item = new(random_txn(2, 200));
            item.txn.bitmap = 32'h15;
            item.txn.phv[116] = 8'hFF;
            item.txn.phv[117] = 8'hFE;
            item.txn.in_tuser = 0;
          end
          4: begin
            item = binary_item(30, 20, 120);
            item.txn.in_tuser = 1'b1;
          end
          5: begin
            item = binary_item(30, 20, 200);
            item.keep_fault = 2;
          end
          6: begin
            apb.write(REG_MAX_LEN, 32'd100);
            item = binary_item(30, 20, 300);
          end
          7: item = binary_item(30, 20, 300, 9);
          default: item = binary_item(0, 40, 40);
        endcase
        send(item);
        drain();
        check_counters();
        apb.write(REG_ERR_STATUS, 32'hFF, 4'hE);
        apb.read(REG_ERR_STATUS, value);
        tally(value == model.err_status, $sformatf("ERR_STATUS %02x after W1C with PSTRB[0] clear", value));
        apb.write(REG_ERR_STATUS, 32'hFF);
        apb.read(REG_ERR_STATUS, value);
        tally(value == 0, $sformatf("ERR_STATUS %02x after W1C", value));
        apb.write(REG_CNT_CLEAR, 32'h1F);
        check_counters();
        if (cause == 6) apb.write(REG_MAX_LEN, MAX_LEN_RESET);
      end
      apb.write(REG_CNT_CLEAR, 32'h1F, 4'hE);
      check_counters();
      regs_meetings();
    endtask

    // Wait for the tlast handshake of a one-beat packet and meet it with one APB write
    task write_at_tlast(tb_item item, bit [11:0] addr, bit [31:0] data);
      int unsigned earlier = phv.accepted;
      int unsigned handshake;
      int unsigned write_cycle;
      send(item);
      while (phv.accepted == earlier) step(1);
      handshake = phv.accept_cycles[phv.accept_cycles.size() - 1];
      while (now_cycle < handshake + LATENCY - 1) step(1);
      apb.write(addr, data);
      write_cycle = apb.last_done_cycle;
      drain();
      tally(sink.last_beat_cycle == write_cycle,
            $sformatf("tlast in cycle %0d did not meet the APB write in cycle %0d", sink.last_beat_cycle,
                      write_cycle));
    endtask

    // Counter and sticky events in the same cycle as their clear
    task regs_meetings();
      bit [31:0]   value;
      tb_item      item;
      int unsigned clear_cycle;

      $display("regs: PHV handshake meets CNT_CLEAR of PKT_IN");
      apb.write(REG_CNT_CLEAR, 32'h1F);
      drain();
      item = binary_item(30, 20, 50);
      fork
        apb.write(REG_CNT_CLEAR, 32'h1);
        begin
          step(1);
          send(item);
        end
      join
      clear_cycle = apb.last_done_cycle;
      drain();
      tally(phv.accept_cycles[phv.accept_cycles.size() - 1] == clear_cycle,
            "PHV handshake did not meet the CNT_CLEAR access cycle");
      apb.read(REG_PKT_IN, value);
      tally(value == 1, $sformatf("PKT_IN %0d after an event met its clear, expected 1", value));
      model.pkt_in = 1;

      $display("regs: tlast meets W1C of its cause");
      apb.write(REG_ERR_STATUS, 32'hFF);
      item = binary_item(30, 20, 50);
      item.txn.in_tuser = 1'b1;
      write_at_tlast(item, REG_ERR_STATUS, 32'h10);
      apb.read(REG_ERR_STATUS, value);
      tally(value[CAUSE_IN_ERR] == 1'b1, $sformatf("ERR_STATUS %02x after a set met its W1C", value));
      tally(value == model.err_status,
            $sformatf("ERR_STATUS %02x after a set met its W1C, expected %02x", value,
                      model.err_status));

      $display("regs: tlast meets CNT_CLEAR of PKT_OUT and ERRORS");
      apb.write(REG_CNT_CLEAR, 32'h1F);
      item = binary_item(30, 20, 50);
      item.txn.in_tuser = 1'b1;
      write_at_tlast(item, REG_CNT_CLEAR, 32'h6);
      model.pkt_out = 1;
      model.errors = 1;
      check_counters();
    endtask

    task test_kat();
      gdp_program progs[16];
      tb_item     item;
      bit [15:0]  sum;
      bytes_t     header;

      // Check the checksum arithmetic on published examples
      sum = ~ones_add(ones_add(~16'hDD2F, ~16'h5555), 16'h3285);
      tally(sum == 16'h0000, $sformatf("RFC 1624 example gives %04x", sum));
      header = '{8'h45, 8'h00, 8'h00, 8'h73, 8'h00, 8'h00, 8'h40, 8'h00, 8'h40, 8'h11,
                 8'h00, 8'h00, 8'hc0, 8'ha8, 8'h00, 8'h01, 8'hc0, 8'ha8, 8'h00, 8'hc7};
      sum = ~ones_sum_bytes(header, 0, 20);
      tally(sum == 16'hB861, $sformatf("IPv4 header checksum example gives %04x", sum));

      progs[0] = binary_program();
      bring_up_stacks(progs);

      $display("kat: header lengths");
      send(binary_item(0, 20, 200));
      send(binary_item(42, 20, 200));
      send(binary_item(64, 20, 200));
      send(binary_item(128, 0, 200));
      send(binary_item(192, 20, 200));
      send(binary_item(193, 20, 200));
      kat_wait();

      $display("kat: offsets, beat boundary, empty payload, runts");
      send(binary_item(50, 0, 300));
      send(binary_item(50, 255, 400));
      send(binary_item(64, 64, 192));
      send(binary_item(128, 10, 10));
      send(binary_item(30, 100, 80));
      send(binary_item(30, 200, 100));
      send(binary_item(0, 200, 100));
      send(binary_item(0, 30, 30));
      kat_wait();

      $display("kat: all-invalid bitmap, push, pop and unused slots");
      item = binary_item(0, 10, 100);
      item.txn.bitmap = 32'd0;
      send(item);
      kat_udp(1, 32'h15, 16'h1234, 0, 0);
      kat_udp(1, 32'h5D, 16'h1234, 0, 0);
      kat_udp(1, 32'h7F, 16'h1234, 0, 0);

      $display("kat: UDP checksum zero rules");
      kat_udp(1, 32'h15, 16'h0000, 0, 0);
      kat_udp(2, 32'h15, 16'h0000, 0, 0);
      kat_udp(3, 32'h15, 16'h0000, 0, 0);
      kat_udp(1, 32'h15, 16'h1234, 1, 0);
      kat_udp(1, 32'h15, 16'h1234, 0, 1);
      kat_wait();

      $display("kat: MAX_LEN cuts");
      apb.write(REG_MAX_LEN, 32'd200);
      send(binary_item(40, 20, 280));
      send(binary_item(40, 20, 230));
      send(binary_item(40, 20, 180));
      send(binary_item(40, 20, 181));
      item = binary_item(40, 20, 300);
      item.txn.in_tuser = 1'b1;
      item.keep_fault = 1;
      send(item);
      kat_wait();
      apb.write(REG_MAX_LEN, 32'd192);
      send(binary_item(40, 20, 400));
      kat_wait();
      apb.write(REG_MAX_LEN, MAX_LEN_RESET);

      $display("kat: malformed tkeep and tuser");
      for (int fault = 1; fault <= 3; fault++) begin
        item = binary_item(30, 20, 150);
        item.keep_fault = fault;
        send(item);
      end
      item = binary_item(30, 20, 150);
      item.txn.in_tuser = 1'b1;
      send(item);
      item = binary_item(30, 20, 250);
      item.junk_tuser = 1'b1;
      send(item);
      kat_wait();

      $display("kat: uncommitted program");
      send(binary_item(30, 20, 150, 12));
      send(binary_item(30, 20, 20, 12));

      $display("kat: backpressure on the tlast beat");
      sink.stall_last = 1'b1;
      for (int i = 0; i < 6; i++) send(binary_item(urange(0, 192), urange(0, 100), urange(100, 400)));
      kat_wait();
      sink.stall_last = 1'b0;
      finish_traffic();
    endtask

    task kat_wait();
      drain();
      check_counters();
    endtask

    // Real IPv4 or IPv6 over UDP through the stack program, checked by a full checksum. A
    // target of -1 leaves that checksum as the random bytes make it.
    task kat_udp(int prog, bit [31:0] bitmap, bit [15:0] csum_seed, bit force_zero, bit wrap,
                 int ip_target = -1, int udp_target = -1, int shim_word = -1);
      gdp_txn    txn = new();
      tb_item    item;
      bit        ipv6 = prog >= 2;
      int        ip_len = ipv6 ? 40 : 20;
      int        payload = 100;
      int        udp_len = 8 + payload;
      int        total = wrap ? 65530 : 20 + udp_len;
      bytes_t    pkt;
      bytes_t    pseudo;
      bytes_t    covered_bytes;
      bit [15:0] covered;
      bit [15:0] csum;

      // Build Ethernet and the IP header
      for (int i = 0; i < 12; i++) pkt.push_back(8'($urandom));
      pkt.push_back(ipv6 ? 8'h86 : 8'h08);
      pkt.push_back(ipv6 ? 8'hDD : 8'h00);
      if (ipv6) begin
        pkt = {pkt, 8'h60, 8'h00, 8'h00, 8'h00, 8'(udp_len >> 8), 8'(udp_len), 8'd17, 8'd64};
      end else begin
        pkt = {pkt, 8'h45, 8'h00, 8'(total >> 8), 8'(total), 8'h12, 8'h34, 8'h40, 8'h00, 8'h40,
               8'd17, 8'h00, 8'h00};
      end
      repeat (ipv6 ? 32 : 8) pkt.push_back(8'($urandom));
      if (!ipv6 && ip_target >= 0) begin
        // Pick the identification so that the header checksum is the target
        bit [15:0] id;
        pkt[18] = 8'h00;
        pkt[19] = 8'h00;
        id = ones_add(~16'(ip_target), ~ones_sum_bytes(pkt, 14, 20));
        pkt[18] = id[15:8];
        pkt[19] = id[7:0];
      end
      if (!ipv6) begin
        csum = ~ones_sum_bytes(pkt, 14, 20);
        pkt[24] = csum[15:8];
        pkt[25] = csum[7:0];
      end

      // Add UDP and the payload
      pkt = {pkt, 8'h30, 8'h39, 8'h12, 8'hB5, 8'(udp_len >> 8), 8'(udp_len), 8'h00, 8'h00};
      repeat (payload) pkt.push_back(8'($urandom));

      // Compute m over the pseudo-header and the UDP header, then C over everything
      for (int i = 14 + (ipv6 ? 8 : 12); i < 14 + ip_len; i++) pseudo.push_back(pkt[i]);
      pseudo = {pseudo, 8'h00, 8'd17, 8'(udp_len >> 8), 8'(udp_len)};
      covered = ones_add(ones_sum_bytes(pseudo, 0, pseudo.size()), ones_sum_bytes(pkt, 14 + ip_len, 8));
      if (udp_target >= 0) begin
        // Pick the first payload word so that the UDP checksum is the target
        bit [15:0] word = ones_add(~16'(udp_target),
                                   ~ones_add(covered, ones_sum_bytes(pkt, 24 + ip_len, payload - 2)));
        pkt[22 + ip_len] = word[15:8];
        pkt[23 + ip_len] = word[7:0];
      end
      csum = ~ones_add(covered, ones_sum_bytes(pkt, 22 + ip_len, payload));
      if (csum == 16'h0000) csum = 16'hFFFF;
      if (csum_seed == 16'h0000) csum = 16'h0000;
      pkt[20 + ip_len] = csum[15:8];
      pkt[21 + ip_len] = csum[7:0];

      // Fill the PHV the way a parser would
      for (int b = 0; b < PHV_BYTES; b++) txn.phv[b] = 8'($urandom);
      for (int i = 0; i < 14; i++) txn.phv[96 + i] = pkt[i];
      for (int i = 0; i < ip_len; i++) txn.phv[114 + i] = pkt[14 + i];
      for (int i = 0; i < 8; i++) txn.phv[164 + i] = pkt[14 + ip_len + i];
      if (shim_word >= 0) begin
        for (int i = 172; i < 180; i++) txn.phv[i] = 8'h00;
        txn.phv[172] = 8'(shim_word >> 8);
        txn.phv[173] = 8'(shim_word);
      end
      txn.bitmap = bitmap;
      txn.prog = 4'(prog);
      txn.offset = 8'(22 + ip_len);
      txn.l4_csum = csum;
      txn.l4_sum = covered;
      if (force_zero) begin
        // Hand m' as m and 0xFFFF as C so that the computed checksum is zero
        int new_len = udp_len + 8;
        for (int i = 0; i < pseudo.size() - 2; i++) covered_bytes.push_back(pseudo[i]);
        covered_bytes = {covered_bytes, 8'(new_len >> 8), 8'(new_len)};
        for (int i = 164; i < 168; i++) covered_bytes.push_back(txn.phv[i]);
        covered_bytes = {covered_bytes, 8'(new_len >> 8), 8'(new_len), 8'h00, 8'h00};
        for (int i = 172; i < 180; i++) covered_bytes.push_back(txn.phv[i]);
        txn.l4_csum = 16'hFFFF;
        txn.l4_sum = ones_sum_bytes(covered_bytes, 0, covered_bytes.size());
      end
      txn.pkt = pkt;
      txn.action = $sformatf("udp prog %0d bitmap %08x C %04x", prog, bitmap, txn.l4_csum);
      item = new(txn);
      send(item);
      kat_wait();
      kat_verify_udp(item, ipv6, force_zero, total, udp_len);
    endtask

    // Check the rewritten headers of a UDP known-answer packet
    function void kat_verify_udp(tb_item item, bit ipv6, bit force_zero, int total, int udp_len);
      bytes_t    out;
      bytes_t    pseudo;
      bit [31:0] bitmap = item.txn.bitmap;
      int        ip_at = 18;
      int        udp_at = ip_at + (ipv6 ? 40 : 20);
      bit [15:0] sum;
      bit [15:0] field;
      bit [15:0] length;
      bit [15:0] expect_udp = 16'(udp_len + (bitmap[5] ? 0 : 8));
      bit [15:0] expect_ip = 16'(total + (bitmap[5] ? 0 : 8) - (bitmap[3] ? 4 : 0));

      if (!board.out_data.exists(item.index)) begin
        tally(1'b0, $sformatf("packet %0d has no output to verify", item.index));
        return;
      end
      out = board.out_data[item.index];
      if (out.size() < udp_at + 8) begin
        tally(1'b0, $sformatf("packet %0d output of %0d bytes too short", item.index, out.size()));
        return;
      end

      // Lengths and the IPv4 header checksum
      length = {out[udp_at + 4], out[udp_at + 5]};
      field = {out[udp_at + 6], out[udp_at + 7]};
      tally(length == expect_udp, $sformatf("packet %0d UDP length %0d, expected %0d", item.index,
                                            length, expect_udp));
      if (!ipv6) begin
        sum = ones_sum_bytes(out, ip_at, 20);
        tally(sum == 16'hFFFF, $sformatf("packet %0d IPv4 header sums to %04x", item.index, sum));
        length = {out[ip_at + 2], out[ip_at + 3]};
        tally(length == expect_ip, $sformatf("packet %0d IPv4 total length %0d, expected %0d",
                                             item.index, length, expect_ip));
      end

      // UDP checksum
      if (force_zero) begin
        tally(field == 16'hFFFF, $sformatf("packet %0d computed zero sent as %04x", item.index, field));
      end else if (item.txn.l4_csum == 16'h0000) begin
        bit [15:0] expect_field = (ipv6 && !item.txn.prog[0]) ? 16'hFFFF : 16'h0000;
        tally(field == expect_field, $sformatf("packet %0d received zero sent as %04x, expected %04x",
                                               item.index, field, expect_field));
      end else if (!bitmap[5] && out.size() == udp_at + expect_udp) begin
        for (int i = ip_at + (ipv6 ? 8 : 12); i < ip_at + (ipv6 ? 40 : 20); i++) pseudo.push_back(out[i]);
        pseudo = {pseudo, 8'h00, 8'd17, expect_udp[15:8], expect_udp[7:0]};
        sum = ones_add(ones_sum_bytes(pseudo, 0, pseudo.size()), ones_sum_bytes(out, udp_at, expect_udp));
        tally(sum == 16'hFFFF, $sformatf("packet %0d UDP datagram sums to %04x", item.index, sum));
      end
    endfunction

    // Checksums that pass between 0x0000 and 0xFFFF, real packets through the stack program
    task test_csum_wrap();
      gdp_program progs[16];
      bring_up_stacks(progs);

      // Push the shim so that the lengths grow by 8 and both checksums step down
      $display("csum_wrap: IPv4 and UDP checksums down through zero");
      for (int k = 0; k <= 8; k++) kat_udp(1, 32'h15, 16'h1234, 0, 0, k, k + 8, 16'h0000);
      for (int k = 8; k <= 16; k += 4) kat_udp(2, 32'h15, 16'h1234, 0, 0, -1, k, 16'h0000);

      // Pop the tag behind IPv4 and keep the shim, so that the IPv4 length shrinks by 4 and
      // its checksum steps up
      $display("csum_wrap: IPv4 checksum up through zero");
      for (int k = 0; k <= 3; k++) begin
        kat_udp(1, 32'h3D, 16'h1234, 0, 0, 16'hFFFE - k, 16'h8000, 16'h0000);
      end

      // A shim word of 0xFFDF outweighs the growth, so the UDP checksum steps up by 0x10
      $display("csum_wrap: UDP checksum up through zero");
      for (int k = 0; k <= 8; k++) begin
        kat_udp(1, 32'h15, 16'h1234, 0, 0, 16'h8000, 16'hFFFF - k, 16'hFFDF);
      end
      for (int k = 0; k <= 8; k += 4) kat_udp(2, 32'h15, 16'h1234, 0, 0, -1, 16'hFFFF - k, 16'hFFDF);

      $display("csum_wrap: received zero over IPv6 with TUNNEL clear and set");
      kat_udp(2, 32'h15, 16'h0000, 0, 0);
      kat_udp(3, 32'h15, 16'h0000, 0, 0);
      finish_traffic();
    endtask

    // pcap flows
    function bit read_cases(ref gdp_packet inputs[$], ref string actions[$]);
      int    fd;
      string line;
      if (!gdp_pcap::read_file({cases, "/input.pcap"}, inputs)) begin
        tally(1'b0, $sformatf("cannot read %s/input.pcap", cases));
        return 0;
      end
      fd = $fopen({cases, "/actions.txt"}, "r");
      if (fd == 0) begin
        tally(1'b0, $sformatf("cannot read %s/actions.txt", cases));
        return 0;
      end
      while ($fgets(line, fd) > 0) begin
        while (line.len() > 0 && (line[line.len() - 1] == 8'h0A || line[line.len() - 1] == 8'h0D)) begin
          line = line.substr(0, line.len() - 2);
        end
        actions.push_back(line);
      end
      $fclose(fd);
      $display("pcap: %0d packets and %0d actions from %s", inputs.size(), actions.size(), cases);
      return 1;
    endfunction

    task write_outputs(int unsigned count);
      int fd_pcap = gdp_pcap::open_write({cases, "/output.pcap"});
      int fd_text = $fopen({cases, "/output.txt"}, "w");
      if (fd_pcap == 0 || fd_text == 0) begin
        tally(1'b0, $sformatf("cannot write outputs into %s", cases));
        return;
      end
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned length = board.out_length.exists(i) ? board.out_length[i] : 0;
        bit          tuser = board.out_tuser.exists(i) ? board.out_tuser[i] : 1'b0;
        $fwrite(fd_text, "%0d %0d %0d\n", i, length, tuser);
        if (length > 0 && board.out_data.exists(i)) gdp_pcap::write_record(fd_pcap, board.out_data[i], i);
      end
      $fclose(fd_pcap);
      $fclose(fd_text);
      $display("pcap: wrote %0d results into %s", count, cases);
    endtask

    task load_ma_programs(gdp_ma_model ma);
      gdp_program progs[16];
      for (int p = 0; p < 16; p++) progs[p] = ma.progs[p];
      bring_up(progs, 1);
    endtask

    task test_pcap();
      gdp_ma_model ma = new();
      gdp_packet   inputs[$];
      string       actions[$];
      board.keep_outputs = 1'b1;
      if (!read_cases(inputs, actions)) return;
      tally(inputs.size() == actions.size(), "input.pcap and actions.txt differ in length");
      load_ma_programs(ma);
      set_rates(10, 10, 70);
      for (int i = 0; i < inputs.size() && i < actions.size(); i++) begin
        tb_item item = new(ma.build(inputs[i].data, actions[i]));
        throttle();
        send(item);
        if (i % 100 == 99) $display("pcap: %0d packets queued", i + 1);
      end
      drain();
      check_counters();
      write_outputs(sent);
    endtask

    task test_monte_carlo();
      gdp_ma_model ma = new();
      gdp_packet   inputs[$];
      string       actions[$];
      bytes_t      current;
      board.keep_outputs = 1'b1;
      if (!read_cases(inputs, actions)) return;
      if (inputs.size() < 1) begin
        tally(1'b0, "monte_carlo needs one input packet");
        return;
      end
      load_ma_programs(ma);
      set_rates(0, 20, 70);
      current = inputs[0].data;
      foreach (actions[i]) begin
        tb_item item = new(ma.build(current, actions[i]));
        send(item);
        while (phv.busy() || packets.busy() || board.pending.size() > 0) step(1);
        if (board.out_data.exists(item.index)) current = board.out_data[item.index];
        else begin
          tally(1'b0, $sformatf("chain step %0d produced no packet, chain stopped", i));
          break;
        end
        if (i % 100 == 99) $display("monte_carlo: %0d steps done", i + 1);
      end
      drain();
      check_counters();
      write_outputs(sent);
    endtask

    task run();
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      if (!$value$plusargs("CASES=%s", cases)) cases = "";
      void'($urandom(seed));
      $display("test %s seed %0d", test_name, seed);
      start();
      case (test_name)
        "smoke":          test_smoke();
        "kat":            test_kat();
        "csum_wrap":      test_csum_wrap();
        "multibeat":      test_multibeat();
        "random":         test_random();
        "latency":        test_latency();
        "zero_idle":      test_zero_idle();
        "reset_mid":      test_reset_mid();
        "bank_swap":      test_bank_swap();
        "readback_stall": test_readback_stall();
        "enable_toggle":  test_enable_toggle();
        "regs":           test_regs();
        "pcap":           test_pcap();
        "monte_carlo":    test_monte_carlo();
        default:          tally(1'b0, $sformatf("unknown test %s", test_name));
      endcase
      if ((test_name == "pcap" || test_name == "monte_carlo") && cases == "") begin
        tally(1'b0, "+CASES=<dir> is required");
      end
      finish();
    endtask
  endclass

endpackage
