// Parser cover points

// The points watch the parser inside tb_parser by hierarchical name, so the module is bound
// from this file, which a netlist build of the testbench leaves out.
module prs_coverage;
  import gdp_pkg::*;
  import gdp_prs_pkg::*;

  localparam int MAX_BEATS = WIN_BEATS + 1;
  localparam int PHV_END = 224;

  // Port events, one sample per cycle
  covergroup cg_port with function sample (
      bit stall, bit held, bit both_entries, bit enable_held, bit old_gen, bit reset_busy
  );
    cp_input_stall: coverpoint stall {bins stall = {1};}
    cp_output_held: coverpoint held {bins held = {1};}
    cp_two_buffered: coverpoint both_entries {bins both_entries = {1};}
    cp_enable_hold: coverpoint enable_held {bins held = {1};}
    cp_drain: coverpoint old_gen {bins drain = {1};}
    cp_reset_busy: coverpoint reset_busy {bins reset_busy = {1};}
  endgroup

  // One sample per packet, at its tlast beat on the input
  covergroup cg_input with function sample (int beats, int last_keep);
    cp_beats: coverpoint beats {
      bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4}; bins longer = {MAX_BEATS};
    }
    cp_last_keep: coverpoint last_keep {
      bins full = {0}; bins partial = {1}; bins empty = {2}; bins gap = {3};
    }
  endgroup

  // One sample per window hand-off to stage 1
  covergroup cg_turn with function sample (int turn, int gen);
    cp_turn: coverpoint turn {bins x = {0}; bins y = {1};}
    cp_gen: coverpoint gen {bins gen0 = {0}; bins gen1 = {1};}
    x_turn_gen: cross cp_turn, cp_gen;
  endgroup

  // One sample per stalled cycle
  // A stall begins only when a PHV leaves extraction, in phase 1 for X or phase 3 for Y, and
  // the phase holds through it, so phases 0 and 2 have no bin.
  covergroup cg_stall with function sample (int phase, bit commit_held);
    cp_phase: coverpoint phase {bins x_phv = {1}; bins y_phv = {3};}
    cp_commit_held: coverpoint commit_held {bins held = {1};}
  endgroup

  // One sample per lookup that meets a COMMIT to its entry
  covergroup cg_commit with function sample (int cycle, int turn);
    cp_cycle: coverpoint cycle {bins compare = {0}; bins resolve = {1};}
    cp_turn: coverpoint turn {bins x = {0}; bins y = {1};}
    x_cycle_turn: cross cp_cycle, cp_turn;
  endgroup

  // One sample per COMMIT or READBACK access cycle while the TCAM holds its resolved actions
  covergroup cg_frozen with function sample (int command);
    cp_command: coverpoint command {bins commit = {0}; bins readback = {1};}
  endgroup

  // One sample per parse as it leaves the last stage
  covergroup cg_parse with function sample (
      int lookups, bit overlap, bit past_phv, bit lookahead, int marks
  );
    cp_lookups: coverpoint lookups {
      bins none = {0}; bins one = {1}; bins some = {[2 : 9]}; bins ten = {10};
    }
    cp_overlap: coverpoint overlap {bins overlap = {1};}
    cp_past_phv: coverpoint past_phv {bins past_223 = {1};}
    cp_lookahead: coverpoint lookahead {bins zero_length = {1};}
    cp_marks: coverpoint marks {
      bins no_l4 = {0}; bins l4_alone = {1}; bins l4_ipv4 = {2}; bins l4_ipv6 = {3};
    }
  endgroup

  // One sample per PHV handshake
  covergroup cg_phv with function sample (int cause, int offset);
    cp_cause: coverpoint cause {
      bins none = {6'h00};
      bins no_match = {6'h01};
      bins depth = {6'h02};
      bins window = {6'h04};
      bins short_pkt = {6'h08};
      bins odd = {6'h10};
      bins upstream = {6'h20};
      bins window_short = {6'h0C};
      bins odd_no_match = {6'h11};
      bins odd_depth = {6'h12};
      bins odd_window = {6'h14};
      bins odd_short = {6'h18};
      bins upstream_no_match = {6'h21};
      bins upstream_depth = {6'h22};
      bins upstream_window = {6'h24};
      bins upstream_short = {6'h28};
      bins upstream_odd = {6'h30};
    }
    cp_offset: coverpoint offset {bins zero = {0}; bins middle = {[1 : 254]}; bins last = {255};}
  endgroup

  cg_port                    port_cg = new();
  cg_input                   input_cg = new();
  cg_turn                    turn_cg = new();
  cg_stall                   stall_cg = new();
  cg_commit                  commit_cg = new();
  cg_frozen                  frozen_cg = new();
  cg_parse                   parse_cg = new();
  cg_phv                     phv_cg = new();

  // Lookups that meet a COMMIT, per stage
  logic     [NUM_STAGES-1:0] compare_meets;
  logic     [NUM_STAGES-1:0] compare_y;
  logic     [NUM_STAGES-1:0] resolve_meets;
  logic     [NUM_STAGES-1:0] resolve_x;
  parse_t                    last_parse;
  int                        beats = 0;
  bit                        was_busy = 0;

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage
    parse_t probe;
    logic   new_match;

    assign compare_y[stage] = tb_parser.dut.g_stage[stage].u_stage.compare_y;
    assign resolve_x[stage] = tb_parser.dut.g_stage[stage].u_stage.resolve_x;
    assign probe = compare_y[stage] ? tb_parser.dut.g_stage[stage].u_stage.state_y :
        tb_parser.dut.g_stage[stage].u_stage.state_x;
    assign new_match = tb_parser.dut.commit_entry.valid && ((tb_parser.dut.key[stage] ^
        tb_parser.dut.commit_entry.value) & tb_parser.dut.commit_entry.mask) == '0;

    // Compare in the first access cycle of a COMMIT that matches the old or the new entry
    assign compare_meets[stage] = tb_parser.dut.commit && probe.valid && !probe.done &&
        (tb_parser.dut.u_tcam.match[stage][tb_parser.dut.commit_idx] || new_match);

    // Resolve on the entry in the cycle its new action is written
    assign resolve_meets[stage] = tb_parser.dut.u_tcam.pending_write &&
        tb_parser.dut.g_stage[stage].u_stage.active &&
        tb_parser.dut.u_tcam.first[stage][tb_parser.dut.u_tcam.pending_idx_r];
  end

  assign last_parse = tb_parser.dut.chain[NUM_STAGES];

  // Classify the last tkeep of a packet
  function automatic int keep_kind(logic [BEAT_BYTES-1:0] keep);
    if (keep == '1) return 0;
    if (keep == '0) return 2;
    if ((keep & (keep + 1'b1)) == '0) return 1;
    return 3;
  endfunction

  // Sample the parse state that leaves the last stage
  function automatic void sample_parse(parse_t parse);
    bit overlap = 0;
    bit past_phv = 0;
    bit lookahead = 0;
    int marks = 0;
    for (int i = 0; i < int'(parse.count); i++) begin
      if (parse.hdrs[i].len == 0) lookahead = 1;
      if (!parse.hdrs[i].en || parse.hdrs[i].len == 0) continue;
      if (int'(parse.hdrs[i].base) + int'(parse.hdrs[i].len) > PHV_END) past_phv = 1;
      for (int j = 0; j < i; j++) begin
        if (parse.hdrs[j].en && parse.hdrs[j].len != 0 &&
            int'(parse.hdrs[j].base) < int'(parse.hdrs[i].base) + int'(parse.hdrs[i].len) &&
            int'(parse.hdrs[i].base) < int'(parse.hdrs[j].base) + int'(parse.hdrs[j].len))
          overlap = 1;
      end
    end
    if (parse.marks.l4_valid) marks = !parse.marks.ip_valid ? 1 : parse.marks.ip_v6 ? 3 : 2;
    parse_cg.sample(int'(parse.count), overlap, past_phv, lookahead, marks);
  endfunction

  // Port events of this cycle
  logic running;
  logic busy;
  logic input_stall;
  logic output_held;
  logic two_buffered;
  logic enable_hold;
  logic drain;

  assign running = tb_parser.bus.rst_n === 1'b1;
  assign busy = !tb_parser.dut.ingress_idle || |tb_parser.dut.stage_busy ||
      tb_parser.dut.extract_busy || tb_parser.dut.csum_busy || tb_parser.dut.out_busy;
  assign input_stall = running && tb_parser.bus.s_tvalid && !tb_parser.bus.s_tready;
  assign output_held = running && tb_parser.bus.m_tvalid && !tb_parser.bus.m_tready;
  assign two_buffered = running && tb_parser.dut.u_out.alloc_r == '1 &&
      tb_parser.bus.phv_valid && !tb_parser.bus.phv_ready;
  assign enable_hold = input_stall && !tb_parser.dut.enable;
  assign drain = running && (tb_parser.dut.ingress_old_gen || |tb_parser.dut.stage_old_gen);

  always @(negedge tb_parser.clk) begin
    port_cg.sample(input_stall, output_held, two_buffered, enable_hold, drain,
                   !running && was_busy);
    was_busy = running && busy;

    if (running) begin
      // Count the window beats of each packet
      if (tb_parser.bus.s_tvalid && tb_parser.bus.s_tready) begin
        if (beats < MAX_BEATS) beats++;
        if (tb_parser.bus.s_tlast) begin
          input_cg.sample(beats, keep_kind(tb_parser.bus.s_tkeep));
          beats = 0;
        end
      end

      // Record the turn of each hand-off
      if (tb_parser.dut.ingress_win_valid && tb_parser.dut.advance &&
          (tb_parser.dut.phase == PH_X_WINDOW || tb_parser.dut.phase == PH_Y_HANDOFF)) begin
        turn_cg.sample(tb_parser.dut.phase == PH_X_WINDOW ? 0 : 1, int'(tb_parser.dut.start.gen));
      end

      if (!tb_parser.dut.advance) begin
        stall_cg.sample(int'(tb_parser.dut.phase), tb_parser.dut.u_tcam.freeze_r);
      end

      // Lookups that meet a COMMIT
      for (int stage = 0; stage < NUM_STAGES; stage++) begin
        if (compare_meets[stage]) commit_cg.sample(0, compare_y[stage] ? 1 : 0);
        if (resolve_meets[stage]) commit_cg.sample(1, resolve_x[stage] ? 0 : 1);
      end
      if (tb_parser.bus.psel && tb_parser.bus.penable && tb_parser.bus.pwrite &&
          tb_parser.bus.pstrb[0] && tb_parser.dut.u_tcam.freeze_r) begin
        if (tb_parser.bus.paddr[11:2] == 10'h010) frozen_cg.sample(0);
        if (tb_parser.bus.paddr[11:2] == 10'h011) frozen_cg.sample(1);
      end

      if (last_parse.valid && tb_parser.dut.advance) sample_parse(last_parse);
      if (tb_parser.bus.phv_valid && tb_parser.bus.phv_ready) begin
        phv_cg.sample(int'(tb_parser.bus.phv_cause), int'(tb_parser.bus.phv_offset));
      end
    end else begin
      beats = 0;
    end
  end

endmodule

bind tb_parser prs_coverage coverage ();
