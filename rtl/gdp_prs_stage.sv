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

  localparam int unsigned REGION_BYTES = 2 << KEY_OFF_W;
  localparam int unsigned REGION_IDX_W = KEY_OFF_W + 1;
  localparam int unsigned RADIX_W = 2;
  localparam int unsigned RADIX = 1 << RADIX_W;
  localparam int unsigned NUM_REGIONS = 1 << (POS_W - KEY_OFF_W);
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
  parse_t                                    state_nxt;
  logic                                      valid_x_r;
  logic                                      valid_y_r;
  parse_t                                    state_x;
  parse_t                                    state_y;

  // Compare
  logic                                      probe_gen;
  logic   [      STATE_W-1:0]                probe_state;
  logic   [        POS_W-1:0]                probe_pos;
  logic   [NUM_KEY_BYTES-1:0][KEY_OFF_W-1:0] probe_off;
  logic   [        WIN_W-1:0]                probe_win;
  logic   [ REGION_BYTES-1:0][          7:0] region;
  logic   [NUM_KEY_BYTES-1:0][          7:0] key_bytes;
  logic   [NUM_KEY_BYTES-1:0][          7:0] key_bytes_r;

  // Resolve
  parse_t                                    current;
  parse_t                                    result;
  logic                                      active;
  logic                                      taken;
  logic   [NUM_KEY_BYTES-1:0]                len_byte_pick;
  logic   [              7:0]                len_byte;
  len_t                                      var_len;
  len_t                                      end_sum;
  len_t                                      end_carry;
  len_t                                      hdr_end;
  logic   [              7:0]                hdr_len;
  logic                                      over_window;
  logic                                      over_packet;
  logic                                      fail_window;
  logic                                      fail_short;
  logic                                      fail_match;
  logic                                      fail_depth;

  // OR together the bytes whose select bit is set
  function automatic logic [7:0] pick_byte(input logic [RADIX-1:0][7:0] bytes,
                                           input logic [RADIX-1:0] onehot);
    logic [7:0] picked;
    picked = '0;
    for (int unsigned choice = 0; choice < RADIX; choice++) begin
      picked = picked | (bytes[choice] & {8{onehot[choice]}});
    end
    return picked;
  endfunction

  // Pick a byte of the region
  // Each level decodes two index bits and picks one of four bytes with AND-OR gates, which maps to
  // far smaller cells than a tree of two-input muxes. The low index bits go first, because the low
  // sum bits of position plus offset settle first.
  function automatic logic [7:0] select_byte(input logic [REGION_BYTES-1:0][7:0] bytes,
                                             input logic [REGION_IDX_W-1:0] index);
    logic [REGION_BYTES-1:0][7:0] level;
    logic [       RADIX-1:0]      onehot;
    level = bytes;
    for (int unsigned step = 0; step < REGION_IDX_W / RADIX_W; step++) begin
      onehot = RADIX'(1) << index[RADIX_W*step+:RADIX_W];
      for (int unsigned node = 0; node < (REGION_BYTES >> (RADIX_W * (step + 1))); node++) begin
        level[node] = pick_byte(level[RADIX*node+:RADIX], onehot);
      end
    end
    if (REGION_IDX_W % RADIX_W != 0) begin
      level[0] = index[REGION_IDX_W-1] ? level[1] : level[0];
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

  // Cut the region of 128 bytes that every key byte can reach
  // The upper position bits pick the region once for all four key bytes. Window bytes past 255
  // read as zero, which gives the zero key byte at 256 and up.
  always_comb begin
    logic [NUM_REGIONS-1:0] onehot;
    onehot = NUM_REGIONS'(1) << probe_pos[POS_W-1:KEY_OFF_W];
    for (int unsigned byte_index = 0; byte_index < REGION_BYTES; byte_index++) begin
      region[byte_index] = '0;
      for (int unsigned choice = 0; choice < NUM_REGIONS; choice++) begin
        if (byte_index + (choice << KEY_OFF_W) < WIN_BYTES) begin
          region[byte_index] = region[byte_index]
              | (probe_win[8*(byte_index+(choice<<KEY_OFF_W))+:8] & {8{onehot[choice]}});
        end
      end
    end
  end

  // Pick the key bytes from the region
  always_comb begin
    logic [REGION_IDX_W-1:0] index;
    for (int unsigned k = 0; k < NUM_KEY_BYTES; k++) begin
      index = REGION_IDX_W'(probe_pos[KEY_OFF_W-1:0]) + REGION_IDX_W'(probe_off[k]);
      key_bytes[k] = select_byte(region, index);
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
  assign active = current.valid & ~current.done;

  // Form the variable length of the action
  assign len_byte_pick = NUM_KEY_BYTES'(1) << i_action.len_sel;

  always_comb begin
    len_byte = '0;
    for (int unsigned len_sel = 0; len_sel < NUM_KEY_BYTES; len_sel++) begin
      len_byte = len_byte | (key_bytes_r[len_sel] & {8{len_byte_pick[len_sel]}});
    end
    case (i_action.len_mode)
      LEN_LO_NIBBLE: var_len = len_t'({len_byte[3:0], 2'b00});
      LEN_HI_NIBBLE: var_len = len_t'({len_byte[7:4], 2'b00});
      LEN_BYTE_X8:   var_len = len_t'({len_byte, 3'b000});
      default:       var_len = '0;
    endcase
  end

  // Add position, variable length and constant with one carry-save step
  always_comb begin
    len_t pos_full;
    len_t const_full;
    pos_full = len_t'(current.pos);
    const_full = len_t'(i_action.len_const);
    end_sum = pos_full ^ var_len ^ const_full;
    end_carry = {
      (pos_full[HDR_LEN_FULL_W-2:0] & var_len[HDR_LEN_FULL_W-2:0])
        | (pos_full[HDR_LEN_FULL_W-2:0] & const_full[HDR_LEN_FULL_W-2:0])
        | (var_len[HDR_LEN_FULL_W-2:0] & const_full[HDR_LEN_FULL_W-2:0]),
      1'b0
    };
  end

  // Check the header end against the window and the packet
  assign hdr_end = end_sum + end_carry;
  assign hdr_len = var_len[7:0] + i_action.len_const;
  assign over_window = hdr_end[HDR_LEN_FULL_W-1:POS_W] != '0;
  assign over_packet = ~current.longer & (hdr_end > len_t'(current.pkt_len));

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
      result.pos   = hdr_end[POS_W-1:0];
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

  // Load a state from the stage before in its hand-off phase, otherwise update it in place
  // States X and Y are written in alternate cycles, so they share one next value.
  assign state_nxt = out_phase ? i_in : result;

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
    state_x_r <= state_nxt;
  end

  always_ff @(posedge state_y_clk) begin
    state_y_r <= state_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_x_r <= 1'b0;
      valid_y_r <= 1'b0;
    end else begin
      if (write_x) begin
        valid_x_r <= state_nxt.valid;
      end
      if (write_y) begin
        valid_y_r <= state_nxt.valid;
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
