// Parse stage

module gdp_prs_stage
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_test_enable,
    input logic               i_advance,
    input logic [PHASE_W-1:0] i_phase,
    input logic               i_start_gen,

    // Windows and states from the stage before
    input logic   [WIN_W-1:0] i_win_x,
    input logic   [WIN_W-1:0] i_win_y,
    input logic               i_win_x_valid,
    input logic               i_win_y_valid,
    input parse_t             i_in,

    // Windows and states to the next stage
    output logic   [WIN_W-1:0] o_win_x,
    output logic   [WIN_W-1:0] o_win_y,
    output logic               o_win_x_valid,
    output logic               o_win_y_valid,
    output parse_t             o_out,
    output parse_t             o_state_x,

    // TCAM port
    output key_t    o_key,
    input  logic    i_hit,
    input  action_t i_action,

    output logic o_busy,
    output logic o_old_gen
);

  localparam int unsigned ADDR_W = POS_W + 1;
  localparam int unsigned SLACK_W = HDR_LEN_FULL_W + 1;
  localparam int unsigned NUM_LEN_CASES = 16;
  localparam logic [PHASE_W-1:0] PH_X_RESOLVE_A = 2'd1;
  localparam logic [PHASE_W-1:0] PH_Y_RESOLVE_A = 2'd2;

  typedef logic [HDR_LEN_FULL_W-1:0] len_t;

  // Phase decode
  logic                                      compare_y;
  logic                                      resolve_x;
  logic                                      out_phase;
  logic                                      load_win_x;
  logic                                      load_win_y;
  logic                                      write_x;
  logic                                      write_y;

  // Windows
  logic                                      win_x_clk;
  logic                                      win_y_clk;
  logic   [        WIN_W-1:0]                win_x_r;
  logic   [        WIN_W-1:0]                win_y_r;

  // States
  logic                                      state_x_clk;
  logic                                      state_y_clk;
  parse_t                                    state_x_r;
  parse_t                                    state_y_r;
  parse_t                                    state_x_nxt;
  parse_t                                    state_y_nxt;
  logic                                      valid_x_r;
  logic                                      valid_y_r;
  logic                                      valid_x_nxt;
  logic                                      valid_y_nxt;
  parse_t                                    state_x;
  parse_t                                    state_y;

  // Compare
  logic                                      probe_gen;
  logic   [      STATE_W-1:0]                probe_state;
  logic   [        POS_W-1:0]                probe_pos;
  logic   [NUM_KEY_BYTES-1:0][KEY_OFF_W-1:0] probe_off;
  logic   [        WIN_W-1:0]                probe_win;
  logic   [NUM_KEY_BYTES-1:0][          7:0] key_bytes;
  logic   [NUM_KEY_BYTES-1:0][          7:0] key_bytes_r;

  // Resolve
  parse_t                                    current;
  parse_t                                    result;
  logic                                      active;
  logic                                      taken;
  len_t   [NUM_LEN_CASES-1:0]                var_len;
  len_t   [NUM_LEN_CASES-1:0]                reach;
  logic   [NUM_LEN_CASES-1:0][  SLACK_W-1:0] slack;
  logic   [              7:0]                sel_var_len;
  len_t                                      sel_reach;
  logic   [      SLACK_W-1:0]                sel_slack;
  logic   [          POS_W:0]                end_low;
  logic   [              7:0]                hdr_len;
  logic                                      over_window;
  logic                                      over_packet;
  logic                                      fail_window;
  logic                                      fail_short;
  logic                                      fail_match;
  logic                                      fail_depth;

  // Pick a byte of the window
  // The tree selects on the low index bit first, because the low sum bits of position plus offset
  // settle first and the carry ripples up beside the mux levels.
  function automatic logic [7:0] select_byte(input logic [WIN_W-1:0] window,
                                             input logic [POS_W-1:0] index);
    logic [WIN_BYTES-1:0][7:0] level;
    level = window;
    for (int unsigned bit_index = 0; bit_index < POS_W; bit_index++) begin
      for (int unsigned node = 0; node < (WIN_BYTES >> (bit_index + 1)); node++) begin
        level[node] = index[bit_index] ? level[2*node+1] : level[2*node];
      end
    end
    return level[0];
  endfunction

  // Decode the phase
  assign compare_y  = i_phase[0];
  assign resolve_x  = i_phase[0];
  assign out_phase  = (i_phase == PH_X_STATE) | (i_phase == PH_Y_HANDOFF);
  assign load_win_x = i_advance & i_win_x_valid & (i_phase == PH_X_WINDOW);
  assign load_win_y = i_advance & i_win_y_valid & (i_phase == PH_Y_HANDOFF);
  assign write_x    = i_advance & resolve_x;
  assign write_y    = i_advance & ~resolve_x;

  // Load the windows
  gdp_clock_gate u_win_x_gate (
      .i_clk        (i_clk),
      .i_enable     (load_win_x),
      .i_test_enable(i_test_enable),
      .o_gclk       (win_x_clk)
  );

  gdp_clock_gate u_win_y_gate (
      .i_clk        (i_clk),
      .i_enable     (load_win_y),
      .i_test_enable(i_test_enable),
      .o_gclk       (win_y_clk)
  );

  always_ff @(posedge win_x_clk) begin
    win_x_r <= i_win_x;
  end

  always_ff @(posedge win_y_clk) begin
    win_y_r <= i_win_y;
  end

  // Join the valid bits to the states
  always_comb begin
    state_x       = state_x_r;
    state_x.valid = valid_x_r;
    state_y       = state_y_r;
    state_y.valid = valid_y_r;
  end

  // Form the key from the packet in its compare cycle
  assign probe_gen   = compare_y ? state_y_r.gen : state_x_r.gen;
  assign probe_state = compare_y ? state_y_r.state : state_x_r.state;
  assign probe_pos   = compare_y ? state_y_r.pos : state_x_r.pos;
  assign probe_off   = compare_y ? state_y_r.off : state_x_r.off;
  assign probe_win   = compare_y ? win_y_r : win_x_r;

  always_comb begin
    logic [ADDR_W-1:0] addr;
    for (int unsigned k = 0; k < NUM_KEY_BYTES; k++) begin
      addr = ADDR_W'(probe_pos) + ADDR_W'(probe_off[k]);
      key_bytes[k] = addr[POS_W] ? 8'd0 : select_byte(probe_win, addr[POS_W-1:0]);
    end
  end

  assign o_key.gen   = probe_gen;
  assign o_key.state = probe_state;
  assign o_key.bytes = key_bytes;

  // Keep the key bytes for the resolve
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      key_bytes_r <= key_bytes;
    end
  end

  // Pick the packet in its resolve cycle
  assign current = resolve_x ? state_x : state_y;
  assign active  = current.valid & ~current.done;

  // Reach and slack for every length mode and key byte
  // These come from registers only, so they settle while the TCAM picks its action.
  always_comb begin
    for (int unsigned len_mode = 0; len_mode < 4; len_mode++) begin
      for (int unsigned len_sel = 0; len_sel < NUM_KEY_BYTES; len_sel++) begin
        case (len_mode_e'(len_mode))
          LEN_LO_NIBBLE: var_len[4*len_mode+len_sel] = len_t'({key_bytes_r[len_sel][3:0], 2'b00});
          LEN_HI_NIBBLE: var_len[4*len_mode+len_sel] = len_t'({key_bytes_r[len_sel][7:4], 2'b00});
          LEN_BYTE_X8:   var_len[4*len_mode+len_sel] = len_t'({key_bytes_r[len_sel], 3'b000});
          default:       var_len[4*len_mode+len_sel] = '0;
        endcase
        reach[4*len_mode+len_sel] = len_t'(current.pos) + var_len[4*len_mode+len_sel];
        slack[4*len_mode+len_sel] = SLACK_W'(current.pkt_len) - SLACK_W'(reach[4*len_mode+len_sel]);
      end
    end
  end

  // Select the length case of the action
  assign sel_var_len = var_len[{i_action.len_mode, i_action.len_sel}][7:0];
  assign sel_reach = reach[{i_action.len_mode, i_action.len_sel}];
  assign sel_slack = slack[{i_action.len_mode, i_action.len_sel}];

  // Check the header end against the window and the packet
  assign end_low = (POS_W + 1)'(sel_reach[POS_W-1:0]) + (POS_W + 1)'(i_action.len_const);
  assign hdr_len = sel_var_len + i_action.len_const;
  assign over_window = (sel_reach[HDR_LEN_FULL_W-1:POS_W] != '0) | end_low[POS_W];
  assign over_packet = ~current.longer & (sel_slack[SLACK_W-1]
      | (sel_slack[SLACK_W-2:8] == '0 & i_action.len_const > sel_slack[7:0]));

  // Classify the lookup
  assign fail_match = active & ~i_hit;
  assign fail_window = active & i_hit & over_window;
  assign fail_short = active & i_hit & over_packet;
  assign taken = active & i_hit & ~over_window & ~over_packet;
  assign fail_depth = taken & ~i_action.done & (current.count == LOOKUP_CNT_W'(MAX_LOOKUPS - 1));

  // Apply a taken header
  always_comb begin
    result = current;

    if (taken) begin
      result.state = i_action.next_state;
      result.off   = i_action.next_off;
      result.pos   = end_low[POS_W-1:0];
      result.count = current.count + LOOKUP_CNT_W'(1);

      // Add the header to the list
      for (int unsigned hdr = 0; hdr < MAX_LOOKUPS; hdr++) begin
        if (current.count == LOOKUP_CNT_W'(hdr)) begin
          result.hdrs[hdr].en    = i_action.ext_en;
          result.hdrs[hdr].start = current.pos;
          result.hdrs[hdr].len   = hdr_len;
          result.hdrs[hdr].base  = i_action.ext_base;
        end
      end

      // Set the instance bit and the program
      if (i_action.inst_en) begin
        result.bitmap[i_action.inst] = 1'b1;
      end
      if (i_action.prog_en) begin
        result.prog = i_action.prog;
      end

      // Mark the first L4 header and the last IP header before it
      if (i_action.l4_mark && !current.marks.l4_valid) begin
        result.marks.l4_valid    = 1'b1;
        result.marks.l4_start    = current.pos;
        result.marks.l4_csum_off = i_action.l4_csum_off;
        result.marks.l4_proto    = i_action.l4_proto;
        result.marks.l4_udp_len  = i_action.l4_udp_len;
      end
      if (i_action.ip_mark && !i_action.l4_mark && !current.marks.l4_valid) begin
        result.marks.ip_valid = 1'b1;
        result.marks.ip_v6    = i_action.ip_v6;
        result.marks.ip_start = current.pos;
      end
    end

    // Record the causes and end the parse
    result.cause.no_match = current.cause.no_match | fail_match;
    result.cause.window = current.cause.window | fail_window;
    result.cause.short_pkt = current.cause.short_pkt | fail_short;
    result.cause.depth = current.cause.depth | fail_depth;
    result.done = current.done | fail_match | fail_window | fail_short | fail_depth
        | (taken & i_action.done);
  end

  // Send the resolved state on in its hand-off phase
  always_comb begin
    o_out       = result;
    o_out.valid = result.valid & out_phase;
  end

  // Update state X in phase 1 and load it in phase 3
  assign state_x_nxt = (i_phase == PH_X_STATE) ? i_in : result;
  assign valid_x_nxt = state_x_nxt.valid;

  // Update state Y in phase 2 and load it in phase 0
  assign state_y_nxt = (i_phase == PH_Y_HANDOFF) ? i_in : result;
  assign valid_y_nxt = state_y_nxt.valid;

  gdp_clock_gate u_state_x_gate (
      .i_clk        (i_clk),
      .i_enable     (write_x),
      .i_test_enable(i_test_enable),
      .o_gclk       (state_x_clk)
  );

  gdp_clock_gate u_state_y_gate (
      .i_clk        (i_clk),
      .i_enable     (write_y),
      .i_test_enable(i_test_enable),
      .o_gclk       (state_y_clk)
  );

  always_ff @(posedge state_x_clk) begin
    state_x_r <= state_x_nxt;
  end

  always_ff @(posedge state_y_clk) begin
    state_y_r <= state_y_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_x_r <= 1'b0;
      valid_y_r <= 1'b0;
    end else begin
      if (write_x) begin
        valid_x_r <= valid_x_nxt;
      end
      if (write_y) begin
        valid_y_r <= valid_y_nxt;
      end
    end
  end

  // Drive the outputs
  assign o_win_x = win_x_r;
  assign o_win_y = win_y_r;
  assign o_win_x_valid = valid_x_r;
  assign o_win_y_valid = valid_y_r;
  assign o_state_x = state_x;
  assign o_busy = valid_x_r | valid_y_r;
  assign o_old_gen     = (valid_x_r & (state_x_r.gen != i_start_gen))
      | (valid_y_r & (state_y_r.gen != i_start_gen));

  // Assertions
`ifndef SYNTHESIS
  logic win_x_full_r;
  logic [POS_W:0] last_end_x;
  logic [POS_W:0] last_end_y;

  // Track whether window X was loaded for the state that follows it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_x_full_r <= 1'b0;
    end else if (i_advance && i_phase == PH_X_WINDOW) begin
      win_x_full_r <= i_win_x_valid;
    end
  end

  // End of the newest header of each packet
  always_comb begin
    last_end_x = '0;
    last_end_y = '0;
    for (int unsigned hdr = 0; hdr < MAX_LOOKUPS; hdr++) begin
      if (state_x.count == LOOKUP_CNT_W'(hdr + 1)) begin
        last_end_x = (POS_W + 1)'(state_x.hdrs[hdr].start) + (POS_W + 1)'(state_x.hdrs[hdr].len);
      end
      if (state_y.count == LOOKUP_CNT_W'(hdr + 1)) begin
        last_end_y = (POS_W + 1)'(state_y.hdrs[hdr].start) + (POS_W + 1)'(state_y.hdrs[hdr].len);
      end
    end
  end

  property p_control_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {i_advance, i_phase, i_win_x_valid, i_win_y_valid, i_in.valid}
    );
  endproperty

  property p_hit_known;
    @(posedge i_clk) disable iff (!i_rst_n) active |-> !$isunknown(
        i_hit
    );
  endproperty

  property p_out_quiet;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_phase == PH_X_RESOLVE_A || i_phase == PH_Y_RESOLVE_A |-> !o_out.valid;
  endproperty

  property p_state_x_with_window;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_advance && i_phase == PH_X_STATE |-> i_in.valid == win_x_full_r;
  endproperty

  property p_state_y_with_window;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_advance && i_phase == PH_Y_HANDOFF |-> i_in.valid == i_win_y_valid;
  endproperty

  property p_count_x;
    @(posedge i_clk) disable iff (!i_rst_n)
      valid_x_r |-> state_x.count <= LOOKUP_CNT_W'(MAX_LOOKUPS);
  endproperty

  property p_count_y;
    @(posedge i_clk) disable iff (!i_rst_n)
      valid_y_r |-> state_y.count <= LOOKUP_CNT_W'(MAX_LOOKUPS);
  endproperty

  property p_pos_x;
    @(posedge i_clk) disable iff (!i_rst_n)
      valid_x_r && state_x.count != '0 |-> last_end_x == (POS_W + 1)'(state_x.pos)
          && last_end_x < (POS_W + 1)'(WIN_BYTES);
  endproperty

  property p_pos_y;
    @(posedge i_clk) disable iff (!i_rst_n)
      valid_y_r && state_y.count != '0 |-> last_end_y == (POS_W + 1)'(state_y.pos)
          && last_end_y < (POS_W + 1)'(WIN_BYTES);
  endproperty

  property p_pos_in_packet;
    @(posedge i_clk) disable iff (!i_rst_n)
      current.valid && !current.longer |-> PKT_LEN_W'(current.pos) <= current.pkt_len;
  endproperty

  property p_done_holds;
    @(posedge i_clk) disable iff (!i_rst_n) current.valid && current.done |-> result == current;
  endproperty

  property p_depth_ends;
    @(posedge i_clk) disable iff (!i_rst_n)
      current.valid && current.count == LOOKUP_CNT_W'(MAX_LOOKUPS) |-> current.done;
  endproperty

  a_control_known :
  assert property (p_control_known);
  a_hit_known :
  assert property (p_hit_known);
  a_out_quiet :
  assert property (p_out_quiet);
  a_state_x_with_window :
  assert property (p_state_x_with_window);
  a_state_y_with_window :
  assert property (p_state_y_with_window);
  a_count_x :
  assert property (p_count_x);
  a_count_y :
  assert property (p_count_y);
  a_pos_x :
  assert property (p_pos_x);
  a_pos_y :
  assert property (p_pos_y);
  a_pos_in_packet :
  assert property (p_pos_in_packet);
  a_done_holds :
  assert property (p_done_holds);
  a_depth_ends :
  assert property (p_depth_ends);
`endif

endmodule
