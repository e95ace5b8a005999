// Joined testbench classes

package joined_pkg;
  import gdp_tb_types_pkg::*;
  import gdp_tb_pkg::*;
  import prs_model_pkg::PRS_STATUS;
  import prs_model_pkg::PRS_ERR_STATUS;
  import prs_model_pkg::PRS_PKT_IN;
  import prs_model_pkg::PRS_PHV_OUT;
  import prs_model_pkg::PRS_ERRORS;
  import prs_model_pkg::prs_result_t;
  import prs_model_pkg::prs_result_diff;
  import prs_tb_pkg::phv_sample;
  import ma_model_pkg::ma_model;
  import ma_model_pkg::ma_phv_t;
  import ma_model_pkg::ma_phv_diff;
  import ma_model_pkg::ma_ra_addr;
  import ma_model_pkg::MA_STATUS_CLEARING;
  import ma_model_pkg::MA_STATUS_IDLE;
  import ma_model_pkg::MA_STATUS_RA_BUSY;
  import ma_model_pkg::MA_ERR_INPUT_ERROR;

  localparam int BUFFER_MIN = 32;
  localparam int HANG_LIMIT = 20000;
  localparam int KEEP_PROGRAM = 16;

  // Stage outcome of a packet, as the R lines give it
  localparam int STAGE_BYPASS = 0;
  localparam int STAGE_HIT = 1;
  localparam int STAGE_MISS = 2;

  // Array 1 words start just under the carry to make hi count
  localparam bit [31:0] PRELOAD_LO = 32'hFFFF_E000;

  typedef enum {
    TO_PARSER,
    TO_DEPARSER,
    TO_STAGE
  } target_e;

  // One packet: its frame, the parse it should get and the match-action work on it
  class joined_case;
    int unsigned         index;
    bytes_t              frame;
    bit                  tuser;
    bit                  has_parse;
    bit           [31:0] bitmap;
    bit           [ 3:0] prog;
    bit           [ 7:0] offset;
    bit           [15:0] l4_csum;
    bit           [15:0] l4_sum;
    bit                  error;
    bit           [ 5:0] cause;
    byte unsigned        phv         [224];
    bit           [31:0] set_bits;
    bit           [31:0] clear_bits;
    int                  new_prog           = KEEP_PROGRAM;
    bit           [ 7:0] edit_address[  $];
    bit           [ 7:0] edit_value  [  $];
    string               action             = "fwd";
    int                  stage_kind         = STAGE_BYPASS;
    bit           [127:0] flow_key;
    int unsigned         ip_length;
  endclass

  // APB requester, for the parser and for the stage
  class joined_apb #(
      type IF = virtual prs_if
  );
    IF     vif;
    string name;

    function new(IF vif, string name);
      this.vif = vif;
      this.name = name;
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

    task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                  output bit error);
      int unsigned cycles = 0;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      vif.pstrb = write ? 4'hF : 4'h0;
      vif.pprot = 3'd0;
      @(posedge vif.clk);
      #1;
      vif.penable = 1'b1;
      forever begin
        @(negedge vif.clk);
        if (vif.pready === 1'b1) begin
          rdata = vif.prdata;
          error = vif.pslverr;
          break;
        end
        if (++cycles > 1000) begin
          tally(1'b0, $sformatf("%s APB access to %03x never completed", name, addr));
          rdata = 0;
          error = 1'b1;
          break;
        end
        @(posedge vif.clk);
        #1;
      end
      @(posedge vif.clk);
      #1;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit error;
      transfer(1'b0, addr, 32'd0, data, error);
      tally(!error, $sformatf("%s APB read %03x ended with pslverr", name, addr));
    endtask

    task write(bit [11:0] addr, bit [31:0] data);
      bit [31:0] rdata;
      bit        error;
      transfer(1'b1, addr, data, rdata, error);
      tally(!error, $sformatf("%s APB write %03x %08x ended with pslverr", name, addr, data));
    endtask
  endclass

  // Beat k of a frame as the MAC sends it, zero in the lanes past its end
  function automatic void frame_beat(const ref bytes_t frame, input int k, output bit [511:0] data,
                                     output bit [63:0] keep, output bit last);
    int length = frame.size();
    int beats = (length + 63) / 64;
    data = '0;
    keep = '0;
    for (int j = 0; j < 64; j++) begin
      if (64 * k + j < length) begin
        data[8*j+:8] = frame[64*k+j];
        keep[j] = 1'b1;
      end
    end
    last = k == beats - 1;
  endfunction

  function automatic int frame_beats(const ref bytes_t frame);
    return (frame.size() + 63) / 64;
  endfunction

  // MAC feeding the parser input
  class joined_mac extends gdp_stream_source #(virtual prs_if, joined_case);
    bit          wire_pacing;
    real         next_start;
    int unsigned stalls;
    int unsigned stalled     [$];

    function new(virtual prs_if jif);
      super.new(jif);
    endfunction

    virtual function int unsigned head_beats();
      return frame_beats(queue[0].frame);
    endfunction

    virtual function void head_beat(int unsigned k, output bit [511:0] data, output bit [63:0] keep,
                                    output bit last, output bit user);
      frame_beat(queue[0].frame, k, data, keep, last);
      user = last && queue[0].tuser;
    endfunction

    virtual function void held();
      stalls++;
      if (stalled.size() == 0 || stalled[$] != queue[0].index) stalled.push_back(queue[0].index);
    endfunction

    // Start frames no faster than 100GbE at 320 MHz, 39.0625 bytes a cycle with preamble and gap
    virtual function bit may_offer();
      int length = queue[0].frame.size();
      if (!wire_pacing || beat != 0 || offering) return 1'b1;
      if (real'(now_cycle) < next_start) return 1'b0;
      if (next_start < real'(now_cycle) - 1.0) next_start = real'(now_cycle);
      next_start += real'(((length < 64) ? 64 : length) + 20) / 39.0625;
      return 1'b1;
    endfunction
  endclass

  // Packet buffer between the parser's packet output and the deparser's payload port
  class joined_buffer;
    virtual prs_if         jif;
    virtual gdp_if         vif;
    int unsigned           depth               = 64;
    int unsigned           stall_percent;
    int unsigned           refuse_percent;
    bit            [511:0] data_q         [$];
    bit            [ 63:0] keep_q         [$];
    bit                    last_q         [$];
    bit                    user_q         [$];
    joined_case            sent           [$];
    int unsigned           in_beat;
    bit                    in_ok               = 1'b1;
    string                 in_detail;
    bit                    offering;
    int unsigned           most;
    int unsigned           full_waits;

    function new(virtual prs_if jif, virtual gdp_if vif);
      this.jif = jif;
      this.vif = vif;
    endfunction

    function bit busy();
      return data_q.size() > 0 || sent.size() > 0;
    endfunction

    function void drive_idle();
      vif.s_tvalid = 1'b0;
      vif.s_tlast = 1'b0;
      vif.s_tuser = 1'b0;
      offering = 1'b0;
    endfunction

    // Compare a parser output beat with the beat the MAC sent
    function void take();
      joined_case         c;
      bit         [511:0] data;
      bit         [ 63:0] keep;
      bit                 last;
      if (sent.size() == 0) begin
        tally(1'b0, "parser packet output: beat with no packet sent");
        return;
      end
      c = sent[0];
      frame_beat(c.frame, in_beat, data, keep, last);
      if (in_ok && (jif.m_tdata !== data || jif.m_tkeep !== keep || jif.m_tlast !== last ||
                    jif.m_tuser !== (last && c.tuser))) begin
        in_ok = 1'b0;
        in_detail = $sformatf(
            "beat %0d: tkeep %016x tlast %b tuser %b, expected %016x %b %b%s",
            in_beat,
            jif.m_tkeep,
            jif.m_tlast,
            jif.m_tuser,
            keep,
            last,
            last && c.tuser,
            (jif.m_tdata !== data) ? ", tdata differs" : ""
        );
      end
      data_q.push_back(jif.m_tdata);
      keep_q.push_back(jif.m_tkeep);
      last_q.push_back(jif.m_tlast);
      user_q.push_back(jif.m_tuser);
      in_beat++;
      if (jif.m_tlast || last) begin
        tally(
            in_ok, $sformatf(
            "parser packet output, packet %0d of %0d bytes: %s", c.index, c.frame.size(), in_detail
            ));
        void'(sent.pop_front());
        in_beat = 0;
        in_ok = 1'b1;
        in_detail = "";
      end
    endfunction

    task run();
      forever begin
        @(negedge jif.clk);
        if (jif.rst_n !== 1'b1) begin
          data_q.delete();
          keep_q.delete();
          last_q.delete();
          user_q.delete();
          in_beat  = 0;
          offering = 1'b0;
        end else begin
          if (vif.s_tvalid && vif.s_tready === 1'b1) begin
            void'(data_q.pop_front());
            void'(keep_q.pop_front());
            void'(last_q.pop_front());
            void'(user_q.pop_front());
            offering = 1'b0;
          end
          if (jif.m_tvalid === 1'b1 && jif.m_tready) take();
          else if (jif.m_tvalid === 1'b1) full_waits++;
          if (data_q.size() > most) most = data_q.size();
        end

        // Take beats whenever there is room, never waiting for a PHV
        @(posedge jif.clk);
        #2;
        jif.m_tready = jif.rst_n === 1'b1 && data_q.size() < depth &&
                       !(refuse_percent != 0 && chance(refuse_percent));
        if (jif.rst_n !== 1'b1 || data_q.size() == 0) begin
          drive_idle();
        end else if (!offering && stall_percent != 0 && chance(stall_percent)) begin
          drive_idle();
        end else begin
          vif.s_tdata = data_q[0];
          vif.s_tkeep = keep_q[0];
          vif.s_tlast = last_q[0];
          vif.s_tuser = user_q[0];
          vif.s_tvalid = 1'b1;
          offering = 1'b1;
        end
      end
    endtask
  endclass

  // Match-action stage between the parser's PHV port and the deparser's PHV driver
  class joined_ma;
    virtual prs_if       jif;
    gdp_phv_driver       phv;
    joined_case          sent          [$];
    int unsigned         depth              = 4;
    int unsigned         stall_percent;
    int unsigned         stall_min          = 1;
    int unsigned         stall_max          = 40;
    int unsigned         hold;
    int unsigned         spans;
    int unsigned         held_cycles;
    int unsigned         parse_errors;
    bit            [5:0] causes;

    function new(virtual prs_if jif, gdp_phv_driver phv);
      this.jif = jif;
      this.phv = phv;
    endfunction

    virtual function bit busy();
      return sent.size() > 0;
    endfunction

    // Check the parse against the expected one
    function void check(joined_case c);
      prs_result_t expected;
      string       detail;
      for (int b = 0; b < 224; b++) expected.phv[8*b+:8] = c.phv[b];
      expected.bitmap = c.bitmap;
      expected.prog = c.prog;
      expected.offset = c.offset;
      expected.l4_csum = c.l4_csum;
      expected.l4_sum = c.l4_sum;
      expected.error = c.error;
      expected.cause = c.cause;
      detail = prs_result_diff(expected, phv_sample(jif));
      tally(detail == "", $sformatf(
            "parser PHV of packet %0d (%0d bytes): %s", c.index, c.frame.size(), detail));
    endfunction

    // Rewrite the PHV and pass it on
    function void take();
      joined_case c;
      gdp_txn     txn = new();
      tb_item     item;
      if (sent.size() == 0) begin
        tally(1'b0, "parser PHV with no packet sent");
        return;
      end
      c = sent.pop_front();
      if (c.has_parse) check(c);
      if (jif.phv_error === 1'b1) parse_errors++;
      causes |= jif.phv_cause;

      for (int b = 0; b < 224; b++) txn.phv[b] = jif.phv_data[8*b+:8];
      txn.bitmap = (jif.phv_bitmap | c.set_bits) & ~c.clear_bits;
      txn.prog = (c.new_prog == KEEP_PROGRAM) ? jif.phv_prog : 4'(c.new_prog);
      txn.offset = jif.phv_offset;
      txn.l4_csum = jif.phv_l4_csum;
      txn.l4_sum = jif.phv_l4_sum;
      foreach (c.edit_address[e]) txn.phv[c.edit_address[e]] = c.edit_value[e];
      txn.pkt = c.frame;
      txn.in_tuser = c.tuser;
      txn.action = c.action;

      item = new(txn);
      item.index = c.index;
      item.build();
      item.release_beats();
      phv.queue.push_back(item);
    endfunction

    virtual task run();
      forever begin
        @(negedge jif.clk);
        if (jif.rst_n !== 1'b1) begin
          hold = 0;
        end else if (jif.phv_valid === 1'b1 && jif.phv_ready) begin
          take();
          if (stall_percent != 0 && chance(stall_percent)) begin
            hold = urange(stall_min, stall_max);
            spans++;
          end
        end

        @(posedge jif.clk);
        #2;
        if (hold > 0) begin
          hold--;
          held_cycles++;
        end
        jif.phv_ready = jif.rst_n === 1'b1 && hold == 0 &&
                        phv.queue.size() + (phv.current != null) < depth;
      end
    endtask
  endclass


  // Stage between the parser's and the deparser's PHV ports
  class joined_stage extends joined_ma;
    virtual joined_if       link;
    gdp_bench               dp;
    joined_case             in_stage    [$];
    int unsigned            gap_percent;
    int unsigned            gap_max          = 4;
    int unsigned            gap;
    int unsigned            gap_cycles;
    int unsigned            taken;

    function new(virtual prs_if jif, virtual joined_if link, gdp_bench dp);
      super.new(jif, dp.phv);
      this.link = link;
      this.dp = dp;
    endfunction

    virtual function bit busy();
      return sent.size() > 0 || in_stage.size() > 0;
    endfunction

    // Parse plus the edits, bits and program that the packet's line expects of the stage
    static function ma_phv_t expected_out(joined_case c);
      ma_phv_t phv;
      for (int b = 0; b < 224; b++) phv.data[8*b+:8] = c.phv[b];
      foreach (c.edit_address[e]) phv.data[8*c.edit_address[e]+:8] = c.edit_value[e];
      phv.bitmap = (c.bitmap | c.set_bits) & ~c.clear_bits;
      phv.prog = (c.new_prog == KEEP_PROGRAM) ? c.prog : 4'(c.new_prog);
      phv.offset = c.offset;
      phv.l4_csum = c.l4_csum;
      phv.l4_sum = c.l4_sum;
      phv.error = c.error;
      return phv;
    endfunction

    function void take_in();
      joined_case c;
      if (sent.size() == 0) begin
        tally(1'b0, "parser PHV with no packet sent");
        return;
      end
      c = sent.pop_front();
      if (c.has_parse) check(c);
      if (jif.phv_error === 1'b1) parse_errors++;
      causes |= jif.phv_cause;
      in_stage.push_back(c);
    endfunction

    // Check the stage's PHV and hand it, as it left, to the deparser's model
    function void take_out();
      joined_case c;
      ma_phv_t    seen;
      gdp_txn     txn = new();
      tb_item     item;
      gdp_expect  exp;
      string      detail;
      if (in_stage.size() == 0) begin
        tally(1'b0, "stage PHV with no packet inside");
        return;
      end
      c = in_stage.pop_front();
      seen.data = link.out_data;
      seen.bitmap = link.out_bitmap;
      seen.prog = link.out_prog;
      seen.offset = link.out_offset;
      seen.l4_csum = link.out_l4_csum;
      seen.l4_sum = link.out_l4_sum;
      seen.error = link.out_error;
      detail = ma_phv_diff(expected_out(c), seen);
      tally(detail == "", $sformatf("stage PHV of packet %0d ('%s'): %s", c.index, c.action, detail));
      taken++;

      for (int b = 0; b < 224; b++) txn.phv[b] = link.out_data[8*b+:8];
      txn.bitmap = link.out_bitmap;
      txn.prog = link.out_prog;
      txn.offset = link.out_offset;
      txn.l4_csum = link.out_l4_csum;
      txn.l4_sum = link.out_l4_sum;
      txn.pkt = c.frame;
      txn.in_tuser = c.tuser;
      txn.action = c.action;
      item = new(txn);
      item.index = c.index;
      item.build();
      item.release_beats();
      dp.model.settle(now_cycle);
      exp = dp.model.predict(item, now_cycle);
      dp.board.add(exp);
    endfunction

    // Raise input gaps and output backpressure only after a transfer, to avoid withdrawing
    // a PHV that is already offered
    virtual task run();
      forever begin
        @(negedge jif.clk);
        if (jif.rst_n !== 1'b1) begin
          hold = 0;
          gap  = 0;
        end else begin
          if (link.in_valid === 1'b1 && link.in_ready === 1'b1) begin
            take_in();
            if (stall_percent != 0 && chance(stall_percent)) begin
              hold = urange(stall_min, stall_max);
              spans++;
            end
          end
          if (link.out_valid === 1'b1 && link.out_ready === 1'b1) begin
            take_out();
            if (gap_percent != 0 && chance(gap_percent)) gap = urange(1, gap_max);
          end
        end

        @(posedge jif.clk);
        #2;
        if (hold > 0) begin
          hold--;
          held_cycles++;
        end
        link.in_hold = hold > 0;
        link.out_hold = gap > 0;
        if (gap > 0) begin
          gap--;
          gap_cycles++;
        end
      end
    endtask
  endclass

  // Parser, stage and deparser, with the deparser's own bench on the deparser side
  class joined_bench;
    virtual prs_if                 jif;
    virtual joined_if              link;
    gdp_bench                      dp;
    joined_mac                     mac;
    joined_buffer                  buffer;
    joined_ma                      ma;
    joined_stage                   stage;
    joined_apb #(virtual prs_if)   prs_apb;
    joined_apb #(virtual joined_if) ma_apb;
    joined_case                    cases         [$];
    gdp_packet                     inputs        [$];
    string                         test_name;
    string                         cases_dir;
    string                         path;
    bit                            stage_path;
    int unsigned                   seed;
    int unsigned                   last_progress;
    int unsigned                   max_cycles         = 3000000;
    bit                    [ 63:0] preload       [int];

    function new(virtual prs_if jif, virtual gdp_if vif, virtual joined_if link);
      this.jif = jif;
      this.link = link;
      dp = new(vif);
      mac = new(jif);
      buffer = new(jif, vif);
      prs_apb = new(jif, "parser");
      ma_apb = new(link, "stage");
      dp.board.keep_outputs = 1'b1;
    endfunction

    // Pick the PHV path before anything runs
    function void choose_path();
      if (!$value$plusargs("PATH=%s", path)) path = "stage";
      stage_path = path != "model";
      if (stage_path) begin
        stage = new(jif, link, dp);
        ma = stage;
      end else begin
        ma = new(jif, dp.phv);
      end
      link.stage_path = stage_path;
    endfunction

    function bit busy();
      return mac.busy() || buffer.busy() || ma.busy() || dp.phv.busy() || dp.board.pending.size() > 0;
    endfunction

    task prs_read(bit [11:0] addr, output bit [31:0] data);
      prs_apb.read(addr, data);
    endtask

    // Replay a file of register writes on one block
    task load_writes(string name, target_e target);
      int           fd = $fopen({cases_dir, "/", name}, "r");
      string        line;
      bit    [11:0] addr;
      bit    [31:0] data;
      bit    [31:0] rdata;
      bit           error;
      int           count = 0;
      if (fd == 0) begin
        tally(1'b0, $sformatf("cannot read %s/%s", cases_dir, name));
        return;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        if ($sscanf(line, "W %h %h", addr, data) != 2) continue;
        case (target)
          TO_PARSER: prs_apb.transfer(1'b1, addr, data, rdata, error);
          TO_STAGE: ma_apb.transfer(1'b1, addr, data, rdata, error);
          default: dp.apb.write_error(addr, data, 4'hF, error);
        endcase
        if (error)
          tally(1'b0, $sformatf("%s: write %03x %08x ended with pslverr", name, addr, data));
        count++;
      end
      $fclose(fd);
      $display("load: %0d writes from %s", count, name);
    endtask

    // Expected parses, match-action work and stage outcomes
    function bit read_packets();
      int    fd = $fopen({cases_dir, "/packets.txt"}, "r");
      string line;
      string text;
      if (fd == 0) begin
        tally(1'b0, $sformatf("cannot read %s/packets.txt", cases_dir));
        return 0;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        int unsigned index;
        int          count;
        joined_case  c;
        if (line.len() < 2) continue;
        if ($sscanf(line.substr(2, line.len() - 1), "%d", index) != 1) continue;
        while (cases.size() <= index) begin
          c = new();
          c.index = cases.size();
          cases.push_back(c);
        end
        c = cases[index];
        if (line[0] == "E") begin
          void'($sscanf(
              line,
              "E %d %h %h %h %h %h %d %h %s",
              index,
              c.bitmap,
              c.prog,
              c.offset,
              c.l4_csum,
              c.l4_sum,
              c.error,
              c.cause,
              text
          ));
          for (int b = 0; b < 224; b++) c.phv[b] = 8'(text.substr(2 * b, 2 * b + 1).atohex());
          c.has_parse = 1'b1;
        end else if (line[0] == "M") begin
          void'($sscanf(
              line,
              "M %d %d %h %h %d %d %s",
              index,
              c.tuser,
              c.set_bits,
              c.clear_bits,
              c.new_prog,
              count,
              text
          ));
          for (int e = 0; e < count; e++) begin
            c.edit_address.push_back(8'(text.substr(4 * e, 4 * e + 1).atohex()));
            c.edit_value.push_back(8'(text.substr(4 * e + 2, 4 * e + 3).atohex()));
          end
        end else if (line[0] == "R") begin
          void'($sscanf(line, "R %d %d %h %d", index, c.stage_kind, c.flow_key, c.ip_length));
        end
      end
      $fclose(fd);
      read_actions();
      $display("load: %0d packets from packets.txt", cases.size());
      return cases.size() > 0;
    endfunction

    // Action names, for the reports only
    function void read_actions();
      int    fd = $fopen({cases_dir, "/actions.txt"}, "r");
      string line;
      int    index = 0;
      if (fd == 0) return;
      while ($fgets(line, fd) > 0 && index < cases.size()) begin
        while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == "\r"))
          line = line.substr(0, line.len() - 2);
        cases[index++].action = line;
      end
      $fclose(fd);
    endfunction

    // Print when each packet passes each port, with +TIMING
    task timing();
      int unsigned beat [4];
      int unsigned count[6];
      forever begin
        @(negedge jif.clk);
        if (jif.rst_n !== 1'b1) continue;
        if (jif.s_tvalid && jif.s_tready === 1'b1) begin
          if (beat[0] == 0 || beat[0] == 3) begin
            $display("timing %0d: packet %0d beat %0d in", now_cycle, count[0], beat[0]);
          end
          beat[0] = jif.s_tlast ? 0 : beat[0] + 1;
          if (jif.s_tlast) count[0]++;
        end
        if (jif.m_tvalid === 1'b1 && jif.m_tready) begin
          if (beat[1] == 0)
            $display("timing %0d: packet %0d first beat out of the parser", now_cycle, count[1]);
          beat[1] = jif.m_tlast ? 0 : beat[1] + 1;
          if (jif.m_tlast) count[1]++;
        end
        if (jif.phv_valid === 1'b1 && link.prs_ready === 1'b1) begin
          $display("timing %0d: packet %0d parser PHV taken", now_cycle, count[2]++);
        end
        if (link.dp_valid === 1'b1 && link.dp_ready === 1'b1) begin
          $display("timing %0d: packet %0d deparser PHV taken", now_cycle, count[3]++);
        end
        if (dp.vif.s_tvalid && dp.vif.s_tready === 1'b1) begin
          if (beat[2] == 0)
            $display(
                "timing %0d: packet %0d first payload beat taken, buffer %0d",
                now_cycle,
                count[4],
                buffer.data_q.size()
            );
          beat[2] = dp.vif.s_tlast ? 0 : beat[2] + 1;
          if (dp.vif.s_tlast) count[4]++;
        end
      end
    endtask

    // Watch the blocks for progress and for outputs in reset
    task monitor();
      bit          phv_waiting;
      bit [1867:0] phv_word;
      forever begin
        @(negedge jif.clk);

        // Check the PHV offered to the deparser on either path until it is taken
        if (jif.rst_n === 1'b1 && phv_waiting &&
            (link.dp_valid !== 1'b1 || link.dp_word !== phv_word))
          tally(1'b0, $sformatf(
                "deparser PHV %s before it was taken (%s path)",
                (link.dp_valid !== 1'b1) ? "withdrawn" : "changed",
                path
                ));
        phv_waiting = jif.rst_n === 1'b1 && link.dp_valid === 1'b1 && link.dp_ready !== 1'b1;
        phv_word = link.dp_word;

        if (jif.rst_n !== 1'b1) begin
          if (jif.s_tready !== 1'b0 || jif.m_tvalid !== 1'b0 || jif.phv_valid !== 1'b0 ||
              jif.pready !== 1'b0) begin
            tally(1'b0, "parser handshake outputs not low in reset");
          end
          if (link.in_ready !== 1'b0 || link.out_valid !== 1'b0 || link.pready !== 1'b0 ||
              link.pslverr !== 1'b0 || link.prdata !== '0) begin
            tally(1'b0, "stage outputs not low in reset");
          end
          last_progress = now_cycle;
          continue;
        end
        if (!busy() || ma.hold > 0 || (jif.s_tvalid && jif.s_tready === 1'b1) ||
            (jif.m_tvalid === 1'b1 && jif.m_tready) ||
            (jif.phv_valid === 1'b1 && link.prs_ready === 1'b1) ||
            (link.dp_valid === 1'b1 && link.dp_ready === 1'b1) ||
            (dp.vif.s_tvalid && dp.vif.s_tready === 1'b1) ||
            (dp.vif.m_tvalid === 1'b1 && dp.vif.m_tready)) begin
          last_progress = now_cycle;
        end
        if (now_cycle - last_progress > HANG_LIMIT || now_cycle > max_cycles) begin
          tally(1'b0, $sformatf(
                "watchdog: nothing moved for %0d cycles (cycle %0d)",
                now_cycle - last_progress,
                now_cycle
                ));
          $display(
              "      parser s %b%b m %b%b phv %b%b, buffer %0d beats, MAC queue %0d, MA queue %0d",
              jif.s_tvalid, jif.s_tready, jif.m_tvalid, jif.m_tready, jif.phv_valid,
              link.prs_ready, buffer.data_q.size(), mac.queue.size(), ma.sent.size());
          if (stage_path)
            $display("      stage in %b%b out %b%b, %0d PHVs inside", link.in_valid, link.in_ready,
                     link.out_valid, link.out_ready, stage.in_stage.size());
          $display("      deparser phv %b%b s %b%b m %b%b, %0d PHVs queued, %0d packets pending",
                   link.dp_valid, link.dp_ready, dp.vif.s_tvalid, dp.vif.s_tready,
                   dp.vif.m_tvalid, dp.vif.m_tready, dp.phv.queue.size(), dp.board.pending.size());
          dp.finish();
        end
      end
    endtask

    task start();
      jif.psel = 1'b0;
      jif.penable = 1'b0;
      jif.s_tdata = '0;
      jif.s_tkeep = '0;
      jif.m_tready = 1'b0;
      jif.phv_ready = 1'b0;
      link.in_hold = 1'b0;
      link.out_hold = 1'b0;
      ma_apb.idle();
      mac.drive_idle();
      dp.vif.rst_n = 1'b0;
      dp.apb.idle();
      dp.phv.drive_idle();
      buffer.drive_idle();
      dp.vif.m_tready = 1'b0;
      dp.vif.s_tdata  = '0;
      dp.vif.s_tkeep  = '0;
      fork
        dp.count_cycles();
        dp.monitor();
        dp.phv.run();
        dp.sink.run();
        mac.run();
        buffer.run();
        ma.run();
        monitor();
      join_none
      if ($test$plusargs("TIMING")) begin
        fork
          timing();
        join_none
      end
      dp.step(1);
    endtask

    // Read the stage ID and wait for the clear sweep
    task stage_bring_up();
      bit [31:0]   value;
      int unsigned polls = 0;
      ma_apb.read(gdp_ma_pkg::MA_ID, value);
      tally(value == gdp_ma_pkg::MA_ID_VALUE, $sformatf("stage ID %08x", value));
      ma_apb.read(gdp_ma_pkg::MA_STATUS, value);
      tally(value[MA_STATUS_CLEARING], $sformatf(
            "stage STATUS %02x just after reset, CLEARING expected", value));
      while (value[MA_STATUS_CLEARING] && polls++ < 1000) ma_apb.read(gdp_ma_pkg::MA_STATUS, value);
      tally(!value[MA_STATUS_CLEARING], "stage STATUS.CLEARING never cleared");
      $display("stage: clear sweep over after %0d STATUS reads, cycle %0d", polls, now_cycle);
    endtask

    // Read or write one array word
    task array_access(bit write, bit array, bit [8:0] index, bit [63:0] wdata,
                      output bit [63:0] rdata);
      bit [31:0]   value;
      int unsigned polls = 0;
      ma_apb.write(gdp_ma_pkg::MA_RA_ADDR, ma_ra_addr(array, index));
      if (write) begin
        ma_apb.write(gdp_ma_pkg::MA_RA_WDATA_LO, wdata[31:0]);
        ma_apb.write(gdp_ma_pkg::MA_RA_WDATA_HI, wdata[63:32]);
      end
      ma_apb.write(gdp_ma_pkg::MA_RA_CMD, {31'd0, write});
      do ma_apb.read(gdp_ma_pkg::MA_STATUS, value); while (value[MA_STATUS_RA_BUSY] && polls++ < 1000);
      tally(!value[MA_STATUS_RA_BUSY], $sformatf("array %0d word %0d access never completed", array,
                                                  index));
      rdata = '0;
      if (!write) begin
        ma_apb.read(gdp_ma_pkg::MA_RA_RDATA_LO, value);
        rdata[31:0] = value;
        ma_apb.read(gdp_ma_pkg::MA_RA_RDATA_HI, value);
        rdata[63:32] = value;
      end
    endtask

    // Start every array 1 word that a flow uses near the carry
    task preload_arrays();
      bit [63:0] unused;
      foreach (cases[i]) begin
        bit [8:0] index = ma_model::hash_reg(1, cases[i].flow_key);
        if (cases[i].stage_kind == STAGE_BYPASS || preload.exists(index)) continue;
        preload[index] = {23'd0, index, PRELOAD_LO + 32'(index) * 7};
        array_access(1'b1, 1'b1, index, preload[index], unused);
      end
      $display("stage: %0d array 1 words preloaded", preload.size());
    endtask

    // Read back array words and compare them, with one word that no flow touched
    task check_words(bit array, bit [63:0] words[int]);
      bit [63:0]   word;
      int unsigned untouched = 0;
      while (words.exists(untouched) || (array && preload.exists(untouched))) untouched++;
      words[untouched] = '0;
      foreach (words[index]) begin
        array_access(1'b0, array, 9'(index), '0, word);
        tally(word == words[index], $sformatf("array %0d word %0d is %016x, expected %016x", array,
                                              index, word, words[index]));
      end
      $display("stage: %0d words of array %0d read back", words.size(), array);
    endtask

    // Compare counters, ERR_STATUS and array words with the test's own sums
    task check_stage();
      bit [31:0]   value;
      bit [63:0]   packet_words[int];
      bit [63:0]   byte_words  [int];
      int unsigned count       [3];
      bit          any_error;

      foreach (cases[i]) begin
        joined_case c = cases[i];
        bit [8:0]   packets_index = ma_model::hash_reg(0, c.flow_key);
        bit [8:0]   bytes_index = ma_model::hash_reg(1, c.flow_key);
        bit [63:0]  word;
        bit [32:0]  sum;
        count[c.stage_kind]++;
        any_error |= c.error;
        if (c.stage_kind == STAGE_BYPASS) continue;

        // Count packets in array 0 and bytes in array 1, with the carry into hi
        word = packet_words.exists(packets_index) ? packet_words[packets_index] : '0;
        word[31:0] += 1;
        packet_words[packets_index] = word;
        word = byte_words.exists(bytes_index) ? byte_words[bytes_index] : preload[bytes_index];
        sum = {1'b0, word[31:0]} + {1'b0, c.ip_length[31:0]};
        word[31:0] = sum[31:0];
        word[63:32] += 32'(sum[32]);
        byte_words[bytes_index] = word;
      end

      ma_apb.read(gdp_ma_pkg::MA_STATUS, value);
      tally(value[MA_STATUS_IDLE] && !value[MA_STATUS_RA_BUSY], $sformatf(
            "stage STATUS %02x after the last packet, IDLE expected", value));
      ma_apb.read(gdp_ma_pkg::MA_CNT_IN, value);
      tally(value == cases.size(), $sformatf("stage CNT_IN %0d, expected %0d", value, cases.size()));
      ma_apb.read(gdp_ma_pkg::MA_CNT_HIT, value);
      tally(value == count[STAGE_HIT], $sformatf("stage CNT_HIT %0d, expected %0d", value,
                                                 count[STAGE_HIT]));
      ma_apb.read(gdp_ma_pkg::MA_CNT_MISS, value);
      tally(value == count[STAGE_MISS], $sformatf("stage CNT_MISS %0d, expected %0d", value,
                                                  count[STAGE_MISS]));
      ma_apb.read(gdp_ma_pkg::MA_CNT_BYPASS, value);
      tally(value == count[STAGE_BYPASS], $sformatf("stage CNT_BYPASS %0d, expected %0d", value,
                                                    count[STAGE_BYPASS]));
      ma_apb.read(gdp_ma_pkg::MA_ERR_STATUS, value);
      tally(value == (32'(any_error) << MA_ERR_INPUT_ERROR), $sformatf(
            "stage ERR_STATUS %x, expected %x", value, 32'(any_error) << MA_ERR_INPUT_ERROR));
      $display("stage: %0d hits, %0d misses, %0d bypasses", count[STAGE_HIT], count[STAGE_MISS],
               count[STAGE_BYPASS]);
      check_words(1'b0, packet_words);
      check_words(1'b1, byte_words);
    endtask

    // Send every case, a few packets ahead of the parser
    task send(joined_case c);
      mac.queue.push_back(c);
      buffer.sent.push_back(c);
      ma.sent.push_back(c);
    endtask

    // Hold the deparser's output for long spans while traffic runs
    task hold_sink(int unsigned percent, int unsigned longest);
      forever begin
        dp.step(100);
        if (chance(percent)) dp.sink.hold_until = now_cycle + urange(longest / 10, longest);
      end
    endtask

    task wait_all();
      while (busy()) dp.step(1);
    endtask

    task set_rates(int unsigned depth, int unsigned mac_gap, int unsigned buffer_stall,
                   int unsigned refuse, int unsigned ma_stall, int unsigned ma_max,
                   int unsigned phv_gap, int unsigned ready);
      buffer.depth = depth;
      mac.stall_percent = mac_gap;
      buffer.stall_percent = buffer_stall;
      buffer.refuse_percent = refuse;
      ma.stall_percent = ma_stall;
      ma.stall_min = ma_max / 10 + 1;
      ma.stall_max = ma_max;
      dp.phv.gap_percent = phv_gap;
      if (stage_path) stage.gap_percent = phv_gap;
      dp.sink.ready_percent = ready;
    endtask

    task run_cases();
      tally(inputs.size() == cases.size(), $sformatf(
            "input.pcap has %0d packets for %0d cases", inputs.size(), cases.size()));
      foreach (cases[i]) begin
        if (i >= inputs.size()) break;
        cases[i].frame = inputs[i].data;
        while (mac.queue.size() >= 4) dp.step(1);
        send(cases[i]);
        if (i % 100 == 99) $display("run: %0d packets sent", i + 1);
      end
      wait_all();
    endtask

    // Feed each output back in as the next input
    task run_chain();
      bytes_t current = inputs[0].data;
      foreach (cases[i]) begin
        cases[i].frame = current;
        send(cases[i]);
        while (busy() && !dp.board.out_length.exists(i)) dp.step(1);
        wait_all();
        if (!dp.board.out_data.exists(i)) begin
          tally(1'b0, $sformatf("chain step %0d produced no packet, chain stopped", i));
          break;
        end
        current = dp.board.out_data[i];
        if (i % 100 == 99) $display("run: %0d chain steps done", i + 1);
      end
    endtask

    // Compare the parser's counters with what was sent
    task check_parser();
      bit [31:0] value;
      prs_read(PRS_PKT_IN, value);
      tally(value == cases.size(), $sformatf("parser PKT_IN %0d, expected %0d", value, cases.size()
            ));
      prs_read(PRS_PHV_OUT, value);
      tally(value == cases.size(), $sformatf("parser PHV_OUT %0d, expected %0d", value, cases.size()
            ));
      prs_read(PRS_ERRORS, value);
      tally(value == ma.parse_errors, $sformatf(
            "parser ERRORS %0d, %0d PHVs seen with o_phv_error", value, ma.parse_errors));
      prs_read(PRS_ERR_STATUS, value);
      tally(value[5:0] == ma.causes, $sformatf(
            "parser ERR_STATUS %02x, causes seen %02x", value, ma.causes));
      prs_read(PRS_STATUS, value);
      tally(value[0], "parser STATUS.IDLE clear after the last packet");
      $display("buffer: at most %0d of %0d beats held, parser output waited %0d cycles",
               buffer.most, buffer.depth, buffer.full_waits);
      $display("MAC: parser input stalled %0d cycles", mac.stalls);
      $display("match-action: %0d stall spans, %0d cycles with the parser's PHV port held",
               ma.spans, ma.held_cycles);
      if (stage_path)
        $display("stage: %0d PHVs out, %0d cycles of backpressure on its output", stage.taken,
                 stage.gap_cycles);
    endtask

    task run();
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "identity";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "";
      void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
      void'($urandom(seed));
      choose_path();
      dp.test_name = test_name;
      dp.cases = cases_dir;
      $display("test %s seed %0d cases %s path %s", test_name, seed, cases_dir, path);
      if (cases_dir == "") begin
        tally(1'b0, "+CASES=<dir> is required");
        dp.finish();
      end

      // Bring up the blocks
      start();
      dp.reset(4);
      stage_bring_up();
      load_writes("prs_regs.txt", TO_PARSER);
      load_writes("dp_regs.txt", TO_DEPARSER);
      load_writes("ma_regs.txt", TO_STAGE);
      if (!read_packets() || !gdp_pcap::read_file(
              {cases_dir, "/input.pcap"}, inputs
          ) || inputs.size() == 0) begin
        tally(1'b0, $sformatf("cannot read the cases in %s", cases_dir));
        dp.finish();
      end
      if (stage_path) preload_arrays();

      // Traffic
      case (test_name)
        "identity", "errors", "multibeat", "rewrite", "vxlan", "route_errors": begin
          set_rates(64, 10, 10, 5, 5, 40, 10, 80);
          run_cases();
        end
        "route": begin
          set_rates(64, 10, 10, 5, 20, 40, 25, 60);
          fork
            hold_sink(5, 600);
          join_none
          run_cases();
        end
        "deadlock": begin
          set_rates(BUFFER_MIN, 0, 20, 0, 30, 3000, 20, 50);
          dp.sink.stall_last = 1'b1;
          fork
            hold_sink(5, 2000);
          join_none
          run_cases();
        end
        "full_rate", "full_rate_stage": begin
          int unsigned peak;
          set_rates(BUFFER_MIN, 0, 0, 0, 0, 40, 0, 100);
          mac.wire_pacing = 1'b1;
          void'($value$plusargs("BUFFER=%d", buffer.depth));
          run_cases();
          tally(mac.stalls == 0, $sformatf(
                "parser input stalled in %0d cycles at wire pacing, in packets %p",
                mac.stalls,
                mac.stalled
                ));
          tally(buffer.full_waits == 0, $sformatf(
                "parser packet output waited on a full %0d-beat buffer in %0d cycles",
                buffer.depth,
                buffer.full_waits
                ));

          // Compare the peak with the buffer size that should suffice, given a deeper buffer
          if ($value$plusargs("PEAK=%d", peak)) begin
            tally(buffer.most <= peak, $sformatf(
                  "buffer held up to %0d beats at wire pacing, more than %0d", buffer.most, peak));
          end
        end
        "monte_carlo": begin
          set_rates(BUFFER_MIN, 0, 20, 0, 5, 40, 0, 70);
          run_chain();
        end
        default: tally(1'b0, $sformatf("unknown test %s", test_name));
      endcase

      // Results
      dp.drain();
      dp.check_counters();
      check_parser();
      if (stage_path) check_stage();
      dp.write_outputs(cases.size());
      dp.finish();
    endtask
  endclass

endpackage
