// Parser testbench agents

interface prs_if (
    input logic clk
);
  logic          rst_n;

  logic          s_tvalid;
  logic          s_tready;
  logic [ 511:0] s_tdata;
  logic [  63:0] s_tkeep;
  logic          s_tlast;
  logic          s_tuser;

  logic          m_tvalid;
  logic          m_tready;
  logic [ 511:0] m_tdata;
  logic [  63:0] m_tkeep;
  logic          m_tlast;
  logic          m_tuser;

  logic          phv_valid;
  logic          phv_ready;
  logic [1791:0] phv_data;
  logic [  31:0] phv_bitmap;
  logic [   3:0] phv_prog;
  logic [   7:0] phv_offset;
  logic [  15:0] phv_l4_csum;
  logic [  15:0] phv_l4_sum;
  logic          phv_error;
  logic [   5:0] phv_cause;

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

package prs_tb_pkg;
  import prs_model_pkg::*;

  typedef byte unsigned bytes_t[$];

  // Register offsets
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CTRL = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_START = 12'h00C;
  localparam bit [11:0] REG_START_OFFSETS = 12'h010;
  localparam bit [11:0] REG_PROGS = 12'h014;
  localparam bit [11:0] REG_ERR_STATUS = 12'h018;
  localparam bit [11:0] REG_PKT_IN = 12'h020;
  localparam bit [11:0] REG_PHV_OUT = 12'h024;
  localparam bit [11:0] REG_ERRORS = 12'h028;
  localparam bit [11:0] REG_CNT_CLEAR = 12'h02C;
  localparam bit [11:0] REG_COMMIT = 12'h040;
  localparam bit [11:0] REG_READBACK = 12'h044;
  localparam bit [11:0] REG_STAGE_VALUE0 = 12'h080;
  localparam bit [11:0] REG_STAGE_VALUE1 = 12'h084;
  localparam bit [11:0] REG_STAGE_MASK0 = 12'h088;
  localparam bit [11:0] REG_STAGE_MASK1 = 12'h08C;
  localparam bit [11:0] REG_STAGE_VALID = 12'h090;
  localparam bit [11:0] REG_STAGE_ACTION0 = 12'h0A0;
  localparam bit [11:0] REG_STAGE_ACTION1 = 12'h0A4;
  localparam bit [11:0] REG_STAGE_ACTION2 = 12'h0A8;
  localparam bit [11:0] REG_STAGE_ACTION3 = 12'h0AC;

  localparam bit [31:0] ID_VALUE = 32'h4750_0001;

  // Error cause bits
  localparam int NO_MATCH = 0;
  localparam int DEPTH = 1;
  localparam int WINDOW = 2;
  localparam int SHORT = 3;
  localparam int ODD = 4;
  localparam int UPSTREAM = 5;

  // Bench limits
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned LATENCY = 27;

  // Result tally and shared state
  int unsigned n_pass;
  int unsigned n_fail;
  int unsigned now_cycle;
  bit verbose;
  prs_model model;
  int unsigned model_version;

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

  function automatic string cause_names(bit [5:0] causes);
    string names[6] = '{"NO_MATCH", "DEPTH", "WINDOW", "SHORT", "ODD", "UPSTREAM"};
    string text = "";
    for (int c = 0; c < 6; c++) begin
      if (causes[c]) text = {text, (text == "") ? "" : "+", names[c]};
    end
    return (text == "") ? "none" : text;
  endfunction

  function automatic bit [31:0] merge_strobe(bit [31:0] old_value, bit [31:0] new_value,
                                             bit [3:0] strobe);
    bit [31:0] result = old_value;
    for (int lane = 0; lane < 4; lane++) begin
      if (strobe[lane]) result[8*lane+:8] = new_value[8*lane+:8];
    end
    return result;
  endfunction

  // Register words of an entry and of the start
  function automatic bit [31:0] action0(bit [7:0] next_state, bit [5:0] off0 = 0,
                                        bit [5:0] off1 = 1, bit [5:0] off2 = 2);
    return {2'b0, off2, 2'b0, off1, 2'b0, off0, next_state};
  endfunction

  function automatic bit [31:0] action1(bit [5:0] off3, bit [7:0] len_const, bit [1:0] len_sel,
                                        bit [1:0] len_mode, bit done);
    return {7'b0, done, 4'b0, len_mode, len_sel, len_const, 2'b0, off3};
  endfunction

  function automatic bit [31:0] action2(bit inst_en, bit [4:0] inst, bit ext_en, bit [7:0] ext_base,
                                        bit prog_en = 0, bit [3:0] prog = 0);
    return {7'b0, prog_en, prog, 3'b0, ext_en, ext_base, inst_en, 2'b0, inst};
  endfunction

  function automatic bit [31:0] action3(bit ip_mark, bit ip_v6, bit l4_mark, bit l4_udp_len,
                                        bit [5:0] l4_csum_off, bit [7:0] l4_proto);
    return {l4_proto, 2'b0, l4_csum_off, 6'b0, l4_udp_len, l4_mark, 6'b0, ip_v6, ip_mark};
  endfunction

  function automatic bit [31:0] offsets_word(bit [5:0] off0, bit [5:0] off1, bit [5:0] off2,
                                             bit [5:0] off3);
    return {2'b0, off3, 2'b0, off2, 2'b0, off1, 2'b0, off0};
  endfunction

  function automatic bit [40:0] key(bit gen, bit [7:0] state, bit [7:0] byte0 = 0,
                                    bit [7:0] byte1 = 0, bit [7:0] byte2 = 0, bit [7:0] byte3 = 0);
    return {gen, state, byte3, byte2, byte1, byte0};
  endfunction

  // Packet from bytes
  function automatic prs_packet make_packet(bytes_t data, bit tuser = 0, string name = "");
    prs_packet pkt = new();
    foreach (data[i]) pkt.data.push_back(data[i]);
    pkt.tuser = tuser;
    pkt.name  = name;
    return pkt;
  endfunction

  function automatic void put16(ref bytes_t data, input int position, input bit [15:0] value);
    data[position]   = value[15:8];
    data[position+1] = value[7:0];
  endfunction

  // Ethernet, IPv4 and UDP or TCP, total length as asked
  function automatic bytes_t udp_frame(int unsigned length, bit [7:0] proto = 17,
                                       bit [15:0] ethertype = 16'h0800, bit [7:0] ihl = 8'h45);
    bytes_t data;
    int unsigned ip_length = (length > 14) ? length - 14 : 0;
    for (int i = 0; i < length; i++) data.push_back(8'($urandom));
    if (length >= 14) put16(data, 12, ethertype);
    if (length >= 15) data[14] = ihl;
    if (length >= 18) put16(data, 16, 16'(ip_length));
    if (length >= 24) data[23] = proto;
    if (length >= 40 && proto == 17) put16(data, 38, 16'(ip_length - 20));
    return data;
  endfunction

  // Sample the PHV port
  function automatic prs_result_t phv_sample(virtual prs_if vif);
    prs_result_t seen;
    seen.phv = vif.phv_data;
    seen.bitmap = vif.phv_bitmap;
    seen.prog = vif.phv_prog;
    seen.offset = vif.phv_offset;
    seen.l4_csum = vif.phv_l4_csum;
    seen.l4_sum = vif.phv_l4_sum;
    seen.error = vif.phv_error;
    seen.cause = vif.phv_cause;
    return seen;
  endfunction

  // Expected PHV of one packet, with the model version it was predicted under
  typedef struct {
    prs_result_t result;
    int unsigned version;
  } candidate_t;

  // Beat on the packet path
  typedef struct {
    bit [511:0]  data;
    bit [63:0]   keep;
    bit          last;
    bit          user;
    int unsigned index;
    int unsigned beat;
  } beat_t;

  // One packet with its beats and its expectations
  class prs_item;
    prs_packet           pkt;
    int unsigned         index;
    int unsigned         window_beats;
    bit          [511:0] beat_data      [$];
    bit          [ 63:0] beat_keep      [$];
    bit                  beat_user      [$];
    bit                  junk_lanes          = 1'b1;
    bit                  junk_user;
    int                  not_before          = 0;
    int                  ready_cycle    [$];
    candidate_t          cands          [$];
    bit                  fixed;
    bit                  window_done;
    int                  first_cycle         = -1;
    int                  window_cycle        = -1;
    int                  last_cycle          = -1;
    int                  offer_cycle         = -1;
    int                  taken_cycle         = -1;
    int                  matched_version     = -1;
    prs_result_t         seen;

    function new(prs_packet pkt);
      this.pkt = pkt;
    endfunction

    function void build();
      int unsigned beats = pkt.beats();
      beat_data.delete();
      beat_keep.delete();
      beat_user.delete();
      for (int unsigned b = 0; b < beats; b++) begin
        bit [511:0] data = pkt.beat_data(b);
        bit [ 63:0] keep = pkt.beat_keep(b);
        bit         last = (b == beats - 1);
        if (last && junk_lanes) begin
          int used = int'(pkt.data.size()) - 64 * int'(b);
          int count = $countones(keep);
          int first = (used > count) ? used : count;
          if (first < 0) first = 0;
          for (int j = first; j < 64; j++) data[8*j+:8] = 8'($urandom);
        end
        beat_data.push_back(data);
        beat_keep.push_back(keep);
        beat_user.push_back(last ? pkt.tuser : (junk_user ? 1'($urandom) : 1'b0));
      end
      window_beats = (beats < 4) ? beats : 4;
    endfunction

    function void expect_result(prs_result_t result, int unsigned version);
      candidate_t cand;
      cand.result  = result;
      cand.version = version;
      cands.push_back(cand);
    endfunction

    function string label();
      return $sformatf(
          "packet %0d%s (%0d bytes)",
          index,
          (pkt.name == "") ? "" : {" ", pkt.name},
          pkt.data.size()
      );
    endfunction
  endclass

  // Ready pattern of a sink
  class prs_ready;
    int unsigned mode;  // 0 always, 1 random, 2 spans
    int unsigned percent                               = 100;
    int unsigned on_min;
    int unsigned on_max;
    int unsigned off_min;
    int unsigned off_max;
    bit          hold;
    int unsigned span_left;
    bit          span_on;

    function void set_always();
      mode = 0;
    endfunction

    function void set_random(int unsigned percent);
      mode = 1;
      this.percent = percent;
    endfunction

    function void set_spans(int unsigned on_min, int unsigned on_max, int unsigned off_min,
                            int unsigned off_max);
      mode = 2;
      this.on_min = on_min;
      this.on_max = on_max;
      this.off_min = off_min;
      this.off_max = off_max;
      span_left = 0;
    endfunction

    function bit next();
      if (hold) return 1'b0;
      case (mode)
        1: return chance(percent);
        2: begin
          if (span_left == 0) begin
            span_on   = !span_on;
            span_left = span_on ? urange(on_min, on_max) : urange(off_min, off_max);
          end
          span_left--;
          return span_on;
        end
        default: return 1'b1;
      endcase
    endfunction
  endclass

  // Packet buffer on the packet output
  class prs_pkt_sink;
    virtual prs_if vif;
    prs_ready      ready                        = new();
    beat_t         expected                [$];
    int unsigned   beats_out;
    int unsigned   packets_out;
    int unsigned   forwarded[int unsigned];
    int unsigned   last_handshake;
    bit            packet_ok                    = 1'b1;
    string         packet_problem;

    function new(virtual prs_if vif);
      this.vif = vif;
    endfunction

    function void flush();
      expected.delete();
      forwarded.delete();
      packet_ok = 1'b1;
    endfunction

    function void take();
      beat_t want;
      string problem = "";
      last_handshake = now_cycle;
      beats_out++;
      if (expected.size() == 0) begin
        tally(1'b0, "packet output beat with no beat outstanding");
        return;
      end
      want = expected.pop_front();
      if (vif.m_tdata !== want.data) problem = {problem, " tdata"};
      if (vif.m_tkeep !== want.keep) problem = {problem, " tkeep"};
      if (vif.m_tlast !== want.last) problem = {problem, " tlast"};
      if (vif.m_tuser !== want.user) problem = {problem, " tuser"};
      if (forwarded.exists(want.index)) forwarded[want.index]++;
      else forwarded[want.index] = 1;
      if (problem != "" && packet_ok) begin
        packet_ok = 1'b0;
        packet_problem = $sformatf(
            "beat %0d differs in%s (keep %016x last %0b user %0b, expected keep %016x last %0b user %0b)",
            want.beat,
            problem,
            vif.m_tkeep,
            vif.m_tlast,
            vif.m_tuser,
            want.keep,
            want.last,
            want.user
        );
      end
      if (want.last) begin
        packets_out++;
        tally(packet_ok, $sformatf("packet output, packet %0d: %s", want.index, packet_problem));
        packet_ok = 1'b1;
        packet_problem = "";
      end
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.m_tvalid === 1'b1 && vif.m_tready === 1'b1) take();
        @(posedge vif.clk);
        #1;
        vif.m_tready = ready.next();
      end
    endtask
  endclass

  // PHV sink, compares every PHV in order
  class prs_phv_sink;
    virtual prs_if       vif;
    prs_ready            ready               = new();
    prs_pkt_sink         packets;
    prs_item             pending        [$];
    prs_item             done           [$];
    int unsigned         phv_out;
    int unsigned         errors;
    bit            [5:0] err_status;
    int unsigned         cause_count    [6];
    int unsigned         last_version;
    int unsigned         last_handshake;
    int unsigned         mismatches;

    function new(virtual prs_if vif, prs_pkt_sink packets);
      this.vif = vif;
      this.packets = packets;
    endfunction

    function void flush();
      pending.delete();
      last_version = model_version;
    endfunction

    // Note the first cycle a PHV is offered
    function void offered(prs_item item);
      int unsigned forwarded = 0;
      item.offer_cycle = now_cycle;
      if (packets.forwarded.exists(item.index)) forwarded = packets.forwarded[item.index];
      if (forwarded + 1 < item.window_beats) begin
        tally(1'b0, $sformatf(
              "%s: PHV offered with %0d of its %0d window beats forwarded",
              item.label(),
              forwarded,
              item.window_beats
              ));
      end
    endfunction

    function void check(prs_item item, prs_result_t seen);
      int found = -1;
      string text;
      item.seen = seen;
      foreach (item.cands[i]) begin
        if ((item.fixed || item.cands[i].version >= last_version) && prs_result_diff(
                item.cands[i].result, seen
            ) == "") begin
          found = i;
          break;
        end
      end
      if (found >= 0) begin
        item.matched_version = item.cands[found].version;
        if (!item.fixed) last_version = item.cands[found].version;
        tally(1'b1, "");
        if (verbose) begin
          $display("phv   [cycle %0d] %s: causes %s, P %0d, bitmap %08x, prog %0d", now_cycle,
                   item.label(), cause_names(seen.cause), seen.offset, seen.bitmap, seen.prog);
        end
        return;
      end
      mismatches++;
      if (item.cands.size() == 0) begin
        tally(1'b0, $sformatf("%s: PHV with no expectation", item.label()));
        return;
      end
      text = prs_result_diff(item.cands[item.cands.size()-1].result, seen);
      tally(1'b0, $sformatf(
            "%s: PHV differs from the %0d expectation(s) from version %0d on: %s (seen causes %s P %0d, expected causes %s P %0d)",
            item.label(),
            item.cands.size(),
            last_version,
            text,
            cause_names(
                seen.cause
            ),
            seen.offset,
            cause_names(
                item.cands[item.cands.size()-1].result.cause
            ),
            item.cands[item.cands.size()-1].result.offset
            ));
    endfunction

    function void take();
      prs_result_t seen = phv_sample(vif);
      prs_item     item;
      last_handshake = now_cycle;
      phv_out++;
      if (seen.error) errors++;
      err_status |= seen.cause;
      for (int c = 0; c < 6; c++) if (seen.cause[c]) cause_count[c]++;
      if (pending.size() == 0) begin
        tally(1'b0, $sformatf("PHV with no packet outstanding (causes %s)", cause_names(seen.cause)
              ));
        return;
      end
      item = pending.pop_front();
      item.taken_cycle = now_cycle;
      check(item, seen);
      done.push_back(item);
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.phv_valid === 1'b1) begin
          if (pending.size() != 0 && pending[0].offer_cycle < 0) offered(pending[0]);
          if (vif.phv_ready === 1'b1) take();
        end
        @(posedge vif.clk);
        #1;
        vif.phv_ready = ready.next();
      end
    endtask
  endclass

  // MAC source with random gaps or wire pacing
  class prs_source;
    virtual prs_if vif;
    prs_pkt_sink   packets;
    prs_phv_sink   phv;
    prs_item       queue          [$];
    prs_item       current;
    int unsigned   beat;
    int unsigned   gap_percent;
    bit            wire_mode;
    longint        wire_units;
    int            offer_from;
    bit            paused;
    int unsigned   stalls;
    int unsigned   first_beats;
    int unsigned   beats_in;
    int unsigned   last_handshake;
    int unsigned   sent;
    int            first_cycles   [$];

    function new(virtual prs_if vif, prs_pkt_sink packets, prs_phv_sink phv);
      this.vif = vif;
      this.packets = packets;
      this.phv = phv;
    endfunction

    function bit busy();
      return current != null || queue.size() != 0;
    endfunction

    function void flush();
      queue.delete();
      current = null;
      vif.s_tvalid = 1'b0;
    endfunction

    // Queue a packet, restarting the wire clock if the wire was idle
    function prs_item push(prs_item item);
      item.index = sent++;
      item.build();
      if (wire_mode && !busy()) begin
        longint now_units = longint'(now_cycle) * 625;
        if (wire_units < now_units) wire_units = now_units;
      end
      queue.push_back(item);
      return item;
    endfunction

    function prs_item send(prs_packet pkt);
      prs_item item = new(pkt);
      return push(item);
    endfunction

    // Beat b is offered once its last byte has arrived at 39.0625 bytes a cycle
    function void pace(prs_item item);
      int unsigned length = item.pkt.data.size();
      int unsigned frame = (length > 64) ? length : 64;
      longint      start = wire_units;
      item.ready_cycle.delete();
      for (int unsigned b = 0; b < item.beat_data.size(); b++) begin
        longint arrived = start + 16 * longint'((64 * (b + 1) < length) ? 64 * (b + 1) : length);
        item.ready_cycle.push_back(int'((arrived + 624) / 625));
      end
      wire_units = start + 16 * longint'(frame + 20);
    endfunction

    function void accept();
      prs_item item = current;
      beat_t   record;
      record.data  = vif.s_tdata;
      record.keep  = vif.s_tkeep;
      record.last  = vif.s_tlast;
      record.user  = vif.s_tuser;
      record.index = item.index;
      record.beat  = beat;
      packets.expected.push_back(record);
      last_handshake = now_cycle;
      beats_in++;
      if (beat == 0) begin
        first_beats++;
        item.first_cycle = now_cycle;
        first_cycles.push_back(now_cycle);
        phv.pending.push_back(item);
      end
      if (beat == item.window_beats - 1) begin
        item.window_cycle = now_cycle;
        item.window_done  = 1'b1;
        if (!item.fixed) item.expect_result(model.predict(item.pkt), model_version);
      end
      if (beat == item.beat_data.size() - 1) begin
        item.last_cycle = now_cycle;
        current = null;
      end else begin
        beat++;
      end
    endfunction

    function void drive();
      bit offer;
      if (current == null && queue.size() != 0 && !paused && int'(now_cycle) >= offer_from) begin
        current = queue.pop_front();
        beat = 0;
        if (wire_mode) pace(current);
      end
      offer = current != null && !paused && int'(now_cycle) >= offer_from;
      if (offer && beat == 0 && int'(now_cycle) < current.not_before) offer = 1'b0;
      if (offer && wire_mode && int'(now_cycle) < current.ready_cycle[beat]) offer = 1'b0;
      if (offer && !wire_mode && chance(gap_percent)) offer = 1'b0;
      if (offer) begin
        vif.s_tvalid = 1'b1;
        vif.s_tdata  = current.beat_data[beat];
        vif.s_tkeep  = current.beat_keep[beat];
        vif.s_tlast  = (beat == current.beat_data.size() - 1);
        vif.s_tuser  = current.beat_user[beat];
      end else begin
        vif.s_tvalid = 1'b0;
        vif.s_tdata  = {16{$urandom}};
        vif.s_tkeep  = {$urandom, $urandom};
        vif.s_tlast  = 1'($urandom);
        vif.s_tuser  = 1'($urandom);
      end
    endfunction

    task run();
      forever begin
        bit taken = 1'b0;
        @(negedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.s_tvalid === 1'b1) begin
          if (vif.s_tready === 1'b1) begin
            accept();
            taken = 1'b1;
          end else begin
            stalls++;
          end
        end
        // Drive after the test thread so that a packet queued just after an edge goes out at once
        @(posedge vif.clk);
        #2;
        if (vif.s_tvalid !== 1'b1 || taken || current == null) drive();
      end
    endtask
  endclass

  // APB master
  class prs_apb;
    virtual prs_if vif;
    prs_source     source;
    prs_phv_sink   phv;
    int unsigned   max_wait      = 5000;
    int unsigned   last_cycles;
    int            last_setup;
    int            last_done;
    bit            enable;
    int            enable_cycle;

    function new(virtual prs_if vif, prs_source source, prs_phv_sink phv);
      this.vif = vif;
      this.source = source;
      this.phv = phv;
    endfunction

    function void idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = 12'($urandom);
      vif.pwdata = $urandom;
      vif.pstrb = 4'($urandom);
      vif.pprot = 3'($urandom);
    endfunction

    static function bit mapped(bit [11:0] addr);
      bit [11:0] a = {addr[11:2], 2'b00};
      case (a)
        REG_ID, REG_CTRL, REG_STATUS, REG_START, REG_START_OFFSETS, REG_PROGS, REG_ERR_STATUS,
        REG_PKT_IN, REG_PHV_OUT, REG_ERRORS, REG_CNT_CLEAR, REG_COMMIT, REG_READBACK,
        REG_STAGE_VALUE0, REG_STAGE_VALUE1, REG_STAGE_MASK0, REG_STAGE_MASK1, REG_STAGE_VALID,
        REG_STAGE_ACTION0, REG_STAGE_ACTION1, REG_STAGE_ACTION2, REG_STAGE_ACTION3:
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    static function bit read_only(bit [11:0] addr);
      bit [11:0] a = {addr[11:2], 2'b00};
      return a == REG_ID || a == REG_STATUS || a == REG_PKT_IN || a == REG_PHV_OUT ||
          a == REG_ERRORS;
    endfunction

    static function bit write_only(bit [11:0] addr);
      bit [11:0] a = {addr[11:2], 2'b00};
      return a == REG_CNT_CLEAR || a == REG_COMMIT || a == REG_READBACK;
    endfunction

    static function bit expected_error(bit write, bit [11:0] addr);
      if (!mapped(addr)) return 1'b1;
      return write && read_only(addr);
    endfunction

    // Registers whose value the model knows
    static function bit model_reads(bit [11:0] addr);
      bit [11:0] a = {addr[11:2], 2'b00};
      return a == REG_ID || a == REG_CTRL || a == REG_START || a == REG_START_OFFSETS ||
          a == REG_PROGS || (a >= REG_STAGE_VALUE0 && a <= REG_STAGE_VALID) ||
          (a >= REG_STAGE_ACTION0 && a <= REG_STAGE_ACTION3);
    endfunction

    // Apply a completed write to the model and the bench counters
    function void applied(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe);
      bit [11:0] a = {addr[11:2], 2'b00};
      bit        graph;
      model.apb_write(a, data, strobe);
      model_version++;
      if (a == REG_CTRL && strobe[0]) begin
        enable = data[0];
        enable_cycle = last_done;
      end
      if (a == REG_CNT_CLEAR && strobe[0]) begin
        if (data[0]) source.first_beats = 0;
        if (data[1]) phv.phv_out = 0;
        if (data[2]) phv.errors = 0;
      end
      if (a == REG_ERR_STATUS && strobe[0]) phv.err_status &= ~data[5:0];

      // Predict again every waiting packet under the new graph
      graph = a == REG_START || (a == REG_PROGS && strobe[1:0] != 0) || (a == REG_COMMIT && strobe[0]);
      if (graph) begin
        foreach (phv.pending[i]) begin
          prs_item item = phv.pending[i];
          if (item.window_done && !item.fixed && item.offer_cycle < 0) begin
            item.expect_result(model.predict(item.pkt), model_version);
          end
        end
      end
    endfunction

    // One transfer, from just after a rising edge to just after the edge that ends it
    task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strobe,
                  output bit [31:0] rdata, output bit error);
      int unsigned cycles = 0;
      last_setup = now_cycle;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      vif.pstrb = write ? strobe : 4'h0;
      vif.pprot = 3'($urandom);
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
        @(posedge vif.clk);
        #1;
      end
      last_done   = now_cycle;
      last_cycles = cycles;
      @(posedge vif.clk);
      #1;
      idle();
    endtask

    // Write and check the response
    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe = 4'hF);
      bit [31:0] rdata;
      bit        error;
      bit        expect_error = expected_error(1'b1, addr);
      bit [11:0] a = {addr[11:2], 2'b00};
      transfer(1'b1, addr, data, strobe, rdata, error);
      if (error !== expect_error) begin
        tally(1'b0, $sformatf(
              "APB write %03x data %08x strobe %h: pslverr %b, expected %b",
              addr,
              data,
              strobe,
              error,
              expect_error
              ));
      end
      if (a == REG_COMMIT && strobe[0]) begin
        if (last_cycles != 2 && last_cycles < max_wait) begin
          tally(1'b0, $sformatf(
                "COMMIT to entry %0d completed in %0d access cycles", data[5:0], last_cycles));
        end
      end else if (last_cycles != 1 && last_cycles < max_wait) begin
        tally(1'b0, $sformatf("APB write %03x took %0d access cycles", addr, last_cycles));
      end
      if (!error && !expect_error) applied(addr, data, strobe);
    endtask

    // Read, returning the data and the error
    task read_raw(bit [11:0] addr, output bit [31:0] data, output bit error);
      transfer(1'b0, addr, 32'd0, 4'h0, data, error);
      if (last_cycles != 1 && last_cycles < max_wait) begin
        tally(1'b0, $sformatf("APB read %03x took %0d access cycles", addr, last_cycles));
      end
    endtask

    // Read and compare with an expected value under a mask
    task read_check(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = '1, string what = "");
      bit [31:0] data;
      bit        error;
      bit        expect_error = expected_error(1'b0, addr);
      read_raw(addr, data, error);
      tally(error === expect_error && (data & mask) === (expected & mask), $sformatf(
            "APB read %03x%s: data %08x pslverr %b, expected %08x (mask %08x) pslverr %b",
            addr,
            (what == "") ? "" : {" ", what},
            data,
            error,
            expected,
            mask,
            expect_error
            ));
    endtask

    // Read a register the model knows
    task read_model(bit [11:0] addr);
      bit [31:0] expected = 32'd0;
      if (model_reads(addr)) expected = model.reg_read({addr[11:2], 2'b00});
      read_check(addr, expected);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit error;
      read_raw(addr, data, error);
    endtask
  endclass

  // Bench: neighbours, reset, drain and checks shared by the tests
  class prs_bench;
    virtual prs_if vif;
    prs_pkt_sink   packets;
    prs_phv_sink   phv;
    prs_source     source;
    prs_apb        apb;
    prs_graph_gen  gen;
    string         test_name;
    int unsigned   seed;
    int unsigned   max_cycles = 2000000;
    bit            in_reset;

    function new(virtual prs_if vif, int unsigned seed);
      this.vif = vif;
      this.seed = seed;
      model = new();
      packets = new(vif);
      phv = new(vif, packets);
      source = new(vif, packets, phv);
      apb = new(vif, source, phv);
      gen = new(seed);
    endfunction

    task step(int unsigned count = 1);
      repeat (count) begin
        @(posedge vif.clk);
        #1;
      end
    endtask

    // Move to just after the edge that starts the given cycle
    task wait_cycle(int unsigned cycle);
      while (now_cycle < cycle) step(1);
    endtask

    task count_cycles();
      forever begin
        @(posedge vif.clk);
        now_cycle++;
      end
    endtask

    // Check outputs in reset and watch for a stuck block
    task monitor();
      int unsigned last_activity = 0;
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          if (vif.s_tready !== 1'b0 || vif.m_tvalid !== 1'b0 || vif.phv_valid !== 1'b0 ||
              vif.pready !== 1'b0) begin
            tally(1'b0, $sformatf(
                  "handshake outputs not low in reset (s_tready %b m_tvalid %b phv_valid %b pready %b)",
                  vif.s_tready,
                  vif.m_tvalid,
                  vif.phv_valid,
                  vif.pready
                  ));
          end
          last_activity = now_cycle;
        end else if (!(source.busy() || packets.expected.size() != 0 || phv.pending.size() != 0)) begin
          last_activity = now_cycle;
        end else begin
          if (source.last_handshake > last_activity) last_activity = source.last_handshake;
          if (packets.last_handshake > last_activity) last_activity = packets.last_handshake;
          if (phv.last_handshake > last_activity) last_activity = phv.last_handshake;
          if (now_cycle - last_activity > WATCHDOG) begin
            tally(1'b0, $sformatf(
                  "watchdog: no handshake for %0d cycles, %0d beats and %0d PHVs outstanding",
                  WATCHDOG,
                  packets.expected.size(),
                  phv.pending.size()
                  ));
            finish();
          end
        end
        if (now_cycle > max_cycles) begin
          tally(1'b0, $sformatf("watchdog: test still running after %0d cycles", max_cycles));
          finish();
        end
      end
    endtask

    task start();
      vif.rst_n = 1'b0;
      in_reset  = 1'b1;
      apb.idle();
      vif.s_tvalid  = 1'b0;
      vif.s_tdata   = '0;
      vif.s_tkeep   = '0;
      vif.s_tlast   = 1'b0;
      vif.s_tuser   = 1'b0;
      vif.m_tready  = 1'b0;
      vif.phv_ready = 1'b0;
      fork
        count_cycles();
        monitor();
        source.run();
        packets.run();
        phv.run();
      join_none
      reset(4);
    endtask

    // Hold reset, the neighbours drop what they hold, release just after an edge
    task reset(int unsigned cycles = 4);
      vif.rst_n = 1'b0;
      in_reset = 1'b1;
      source.offer_from = 32'h7FFF_FFFF;
      source.flush();
      step(cycles);
      source.flush();
      packets.flush();
      phv.flush();
      model.reset();
      model_version++;
      phv.last_version = model_version;
      source.first_beats = 0;
      phv.phv_out = 0;
      phv.errors = 0;
      phv.err_status = 0;
      apb.enable = 1'b0;
      source.offer_from = now_cycle;
      vif.rst_n = 1'b1;
      in_reset = 1'b0;
    endtask

    // Load the generator's graph and enable the block
    task load(bit enable = 1);
      bit [11:0] addrs[$];
      bit [31:0] words[$];
      gen.writes(addrs, words);
      foreach (addrs[i]) apb.write(addrs[i], words[i]);
      if (enable) apb.write(REG_CTRL, 32'h1);
      $display("graph [cycle %0d] %0d writes loaded", now_cycle, addrs.size());
    endtask

    task set_rates(int unsigned gap_percent, int unsigned packet_ready, int unsigned phv_ready);
      source.gap_percent = gap_percent;
      if (packet_ready >= 100) packets.ready.set_always();
      else packets.ready.set_random(packet_ready);
      if (phv_ready >= 100) phv.ready.set_always();
      else phv.ready.set_random(phv_ready);
    endtask

    // Wait until every packet has left
    task drain(int unsigned limit = 200000);
      int unsigned start_cycle = now_cycle;
      while (source.busy() || packets.expected.size() != 0 || phv.pending.size() != 0) begin
        step(1);
        if (now_cycle - start_cycle > limit) begin
          tally(1'b0, $sformatf(
                "drain: %0d beats and %0d PHVs still outstanding after %0d cycles",
                packets.expected.size(),
                phv.pending.size(),
                limit
                ));
          return;
        end
      end
    endtask

    // Wait for the block to report idle, then compare the counters
    task check_idle();
      bit [31:0] status;
      for (int poll = 0; poll < 50; poll++) begin
        apb.read(REG_STATUS, status);
        if (status[0]) break;
      end
      tally(status[1:0] === 2'b01, $sformatf(
            "STATUS %08x after the last packet left, expected IDLE only", status));
    endtask

    // Compare the PHV counters with the handshakes so far while the PHV port is held
    task check_held_counters(string what);
      tally(vif.phv_valid === 1'b1 && phv.ready.hold, $sformatf(
            "%s: no PHV offered on the held port at the counter reads", what));
      apb.read_check(REG_PHV_OUT, phv.phv_out, '1, {"PHV_OUT, ", what});
      apb.read_check(REG_ERRORS, phv.errors, '1, {"ERRORS, ", what});
      apb.read_check(REG_ERR_STATUS, {26'd0, phv.err_status}, '1, {"ERR_STATUS, ", what});
    endtask

    task check_counters();
      apb.read_check(REG_PKT_IN, source.first_beats, '1, "PKT_IN");
      apb.read_check(REG_PHV_OUT, phv.phv_out, '1, "PHV_OUT");
      apb.read_check(REG_ERRORS, phv.errors, '1, "ERRORS");
      apb.read_check(REG_ERR_STATUS, {26'd0, phv.err_status}, '1, "ERR_STATUS");
      $display(
          "count [cycle %0d] in %0d, PHVs %0d, errors %0d, input stalls %0d; causes NO_MATCH %0d DEPTH %0d WINDOW %0d SHORT %0d ODD %0d UPSTREAM %0d",
          now_cycle, source.first_beats, phv.phv_out, phv.errors, source.stalls,
          phv.cause_count[0], phv.cause_count[1], phv.cause_count[2], phv.cause_count[3],
          phv.cause_count[4], phv.cause_count[5]);
    endtask

    task finish();
      $display("%0d passed, %0d failed", n_pass, n_fail);
      if (n_fail != 0 || n_pass == 0) $fatal(1, "test %s failed", test_name);
      $finish;
    endtask
  endclass

endpackage
