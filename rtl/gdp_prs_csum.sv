// Parser checksum metadata

module gdp_prs_csum
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_advance,
    input  logic               i_start,
    input  logic   [WIN_W-1:0] i_win,
    // Only the position and the marks of the parse state are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  parse_t             i_state,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               o_valid,
    output csum_t              o_csum,
    output logic               o_busy
);

  localparam int unsigned WORD_W = 16;
  localparam int unsigned WIN_WORDS = WIN_BYTES / 2;
  localparam int unsigned FAR_W = POS_W + 1;
  localparam int unsigned NUM_PARTS = 2;
  localparam int unsigned PART_RANGE = 0;
  localparam int unsigned PART_ADDR = 1;
  localparam int unsigned PART_ROWS = 8;
  localparam int unsigned FINAL_IN = NUM_PARTS * PART_ROWS + 2;
  localparam int unsigned FINAL_ROWS = 2;

  // Field offsets from the header start
  localparam logic [FAR_W-1:0] IP4_ADDR_FIRST = 9'd12;
  localparam logic [FAR_W-1:0] IP4_ADDR_END = 9'd20;
  localparam logic [FAR_W-1:0] IP6_ADDR_FIRST = 9'd8;
  localparam logic [FAR_W-1:0] IP6_ADDR_END = 9'd40;
  localparam logic [FAR_W-1:0] IP4_LEN_OFF = 9'd2;
  localparam logic [FAR_W-1:0] IP6_LEN_OFF = 9'd4;
  localparam logic [FAR_W-1:0] UDP_LEN_OFF = 9'd4;
  localparam logic [WORD_W-1:0] IP6_FIXED_LEN = 16'd40;
  localparam logic [7:0] UDP_PROTOCOL = 8'd17;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [WIN_WORDS-1:0] word_sel_t;
  typedef logic [WIN_BYTES-1:0] byte_mask_t;

  // Partial results after the start cycle
  typedef struct packed {
    word_t [NUM_PARTS-1:0][PART_ROWS-1:0] rows;
    logic [NUM_PARTS-1:0]                 swap;
    word_t                                csum_word;
    word_t                                len_word;
    word_t                                len_adjust;
    logic [7:0]                           proto;
    logic                                 l4_valid;
    logic                                 odd;
  } stage1_t;

  typedef struct packed {
    word_t [FINAL_ROWS-1:0] rows;
    word_t                  l4_csum;
    logic                   odd;
  } stage2_t;

  // Count the rows left after some 3:2 levels
  function automatic int unsigned rows_after(
      input int unsigned rows_in, input int unsigned rows_out, input int unsigned levels);
    int unsigned rows;
    rows = rows_in;
    for (int unsigned level = 0; level < levels; level++) begin
      if (rows > rows_out) begin
        rows = 2 * (rows / 3) + rows % 3;
      end
    end
    return rows;
  endfunction

  // Count the 3:2 levels down to some rows
  function automatic int unsigned levels_to(input int unsigned rows_in,
                                            input int unsigned rows_out);
    int unsigned rows;
    int unsigned levels;
    rows   = rows_in;
    levels = 0;
    while (rows > rows_out) begin
      rows   = 2 * (rows / 3) + rows % 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned PART_LEVELS = levels_to(WIN_WORDS, PART_ROWS);
  localparam int unsigned FINAL_LEVELS = levels_to(FINAL_IN, FINAL_ROWS);

  // Add three rows into a sum row and a carry row
  // The carry out of bit 15 wraps into bit 0, which is the end-around carry of a
  // ones-complement sum. A nonzero input always leaves a nonzero output, so a sum is
  // 0x0000 only when every word is zero.
  function automatic word_t [1:0] csa(input word_t a, input word_t b, input word_t c);
    word_t carry;
    carry = (a & b) | (a & c) | (b & c);
    return {{carry[WORD_W-2:0], carry[WORD_W-1]}, a ^ b ^ c};
  endfunction

  function automatic word_t swap_bytes(input word_t word);
    return {word[7:0], word[15:8]};
  endfunction

  // Mark every window byte at or above a position
  function automatic byte_mask_t bytes_from(input logic [FAR_W-1:0] first);
    byte_mask_t mask;
    for (int unsigned b = 0; b < WIN_BYTES; b++) begin
      mask[b] = (FAR_W'(b) >= first);
    end
    return mask;
  endfunction

  // Decode a window word index, giving no bit past the window
  function automatic word_sel_t word_onehot(input logic [POS_W-1:0] word);
    return word_sel_t'(1) << word;
  endfunction

  // Select the two bytes of a big-endian word at a byte position
  // The even byte of the pair is the high half of window word (pos + 1) / 2 and the
  // odd byte the low half of word pos / 2, so each half is one 128-way select.
  function automatic word_t read_word(input word_t [WIN_WORDS-1:0] words, input word_sel_t even_sel,
                                      input word_sel_t odd_sel, input logic pos_odd);
    logic [7:0] even_byte;
    logic [7:0] odd_byte;
    even_byte = '0;
    odd_byte  = '0;
    for (int unsigned w = 0; w < WIN_WORDS; w++) begin
      even_byte = even_byte | (words[w][15:8] & {8{even_sel[w]}});
      odd_byte  = odd_byte | (words[w][7:0] & {8{odd_sel[w]}});
    end
    return pos_odd ? {odd_byte, even_byte} : {even_byte, odd_byte};
  endfunction

  // Control
  logic                                       stage1_valid_r;
  logic                                       stage2_valid_r;

  // Start cycle
  marks_t                                     marks;
  logic       [     POS_W-1:0]                end_pos;
  word_t      [ WIN_WORDS-1:0]                word_p0;
  logic       [     FAR_W-1:0]                csum_pos_p0;
  logic       [     POS_W-1:0]                csum_even_word_p0;
  word_sel_t                                  csum_even_p0;
  word_sel_t                                  csum_odd_p0;
  byte_mask_t                                 csum_bytes_p0;
  byte_mask_t                                 range_mask_p0;
  logic       [     FAR_W-1:0]                addr_first_p0;
  logic       [     FAR_W-1:0]                addr_end_p0;
  byte_mask_t                                 addr_mask_p0;
  logic                                       len_read_p0;
  logic       [     FAR_W-1:0]                len_pos_p0;
  logic       [     POS_W-1:0]                len_even_word_p0;
  word_sel_t                                  len_even_p0;
  word_sel_t                                  len_odd_p0;
  word_t                                      len_adjust_p0;
  word_t      [ NUM_PARTS-1:0][WIN_WORDS-1:0] part_word_p0;
  word_t      [ NUM_PARTS-1:0][PART_ROWS-1:0] part_rows_p0;
  stage1_t                                    stage1_nxt;
  stage1_t                                    stage1_r;

  // Second cycle
  word_t      [  FINAL_IN-1:0]                final_word_p1;
  word_t      [FINAL_ROWS-1:0]                final_rows_p1;
  word_t                                      l4_len_p1;
  word_t                                      l4_csum_p1;
  stage2_t                                    stage2_nxt;
  stage2_t                                    stage2_r;

  assign marks   = i_state.marks;
  assign end_pos = i_state.pos;

  // Read the window as big-endian words, byte 2w in the high half of word w
  always_comb begin
    for (int unsigned w = 0; w < WIN_WORDS; w++) begin
      word_p0[w] = {i_win[16*w+:8], i_win[16*w+8+:8]};
    end
  end

  // Locate the checksum field
  always_comb begin
    csum_pos_p0       = FAR_W'(marks.l4_start) + FAR_W'(marks.l4_csum_off);
    csum_even_word_p0 = POS_W'((csum_pos_p0 + FAR_W'(1)) >> 1);
    csum_even_p0      = word_onehot(csum_even_word_p0);
    csum_odd_p0       = word_onehot(csum_pos_p0[FAR_W-1:1]);
    for (int unsigned w = 0; w < WIN_WORDS; w++) begin
      csum_bytes_p0[2*w]   = csum_even_p0[w];
      csum_bytes_p0[2*w+1] = csum_odd_p0[w];
    end
  end

  // Mask the L4 bytes from l to P - 1 without the checksum field
  always_comb begin
    range_mask_p0 = bytes_from(FAR_W'(marks.l4_start)) & ~bytes_from(FAR_W'(end_pos));
    range_mask_p0 = range_mask_p0 & ~csum_bytes_p0;
  end

  // Mask the pseudo-header addresses
  always_comb begin
    if (marks.ip_v6) begin
      addr_first_p0 = FAR_W'(marks.ip_start) + IP6_ADDR_FIRST;
      addr_end_p0   = FAR_W'(marks.ip_start) + IP6_ADDR_END;
    end else begin
      addr_first_p0 = FAR_W'(marks.ip_start) + IP4_ADDR_FIRST;
      addr_end_p0   = FAR_W'(marks.ip_start) + IP4_ADDR_END;
    end
    addr_mask_p0 = bytes_from(addr_first_p0) & ~bytes_from(addr_end_p0) &
        {WIN_BYTES{marks.ip_valid}};
  end

  // Pick the length field and what to add to it
  always_comb begin
    len_read_p0   = 1'b1;
    len_pos_p0    = FAR_W'(marks.l4_start) + UDP_LEN_OFF;
    len_adjust_p0 = '0;
    if (!marks.l4_udp_len) begin
      if (!marks.ip_valid) begin
        len_read_p0 = 1'b0;
      end else if (marks.ip_v6) begin
        len_pos_p0    = FAR_W'(marks.ip_start) + IP6_LEN_OFF;
        len_adjust_p0 = IP6_FIXED_LEN - WORD_W'(marks.l4_start) + WORD_W'(marks.ip_start);
      end else begin
        len_pos_p0    = FAR_W'(marks.ip_start) + IP4_LEN_OFF;
        len_adjust_p0 = WORD_W'(marks.ip_start) - WORD_W'(marks.l4_start);
      end
    end
    len_even_word_p0 = POS_W'((len_pos_p0 + FAR_W'(1)) >> 1);
    len_even_p0 = word_onehot(len_even_word_p0) & {WIN_WORDS{len_read_p0}};
    len_odd_p0 = word_onehot(len_pos_p0[FAR_W-1:1]) & {WIN_WORDS{len_read_p0}};
  end

  // Mask both byte ranges in the window's own word alignment
  always_comb begin
    for (int unsigned w = 0; w < WIN_WORDS; w++) begin
      part_word_p0[PART_RANGE][w] = word_p0[w] & {{8{range_mask_p0[2*w]}}, {8{range_mask_p0[2*w+1]}}};
      part_word_p0[PART_ADDR][w] = word_p0[w] & {{8{addr_mask_p0[2*w]}}, {8{addr_mask_p0[2*w+1]}}};
    end
  end

  // Compress each range to a few rows
  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_part
    for (genvar level = 0; level <= PART_LEVELS; level++) begin : g_level
      localparam int unsigned ROWS = rows_after(WIN_WORDS, PART_ROWS, level);
      word_t [ROWS-1:0] row;

      if (level == 0) begin : g_in
        assign row = part_word_p0[part];
      end else begin : g_csa
        localparam int unsigned PREV = rows_after(WIN_WORDS, PART_ROWS, level - 1);
        localparam int unsigned GROUPS = PREV / 3;

        for (genvar group = 0; group < GROUPS; group++) begin : g_group
          assign row[2*group+:2] = csa(
              g_level[level-1].row[3*group],
              g_level[level-1].row[3*group+1],
              g_level[level-1].row[3*group+2]
          );
        end

        for (genvar r = 0; r < PREV % 3; r++) begin : g_pass
          assign row[2*GROUPS+r] = g_level[level-1].row[3*GROUPS+r];
        end
      end
    end

    assign part_rows_p0[part] = g_level[PART_LEVELS].row;
  end

  // Load the partial results
  always_comb begin
    stage1_nxt.rows = part_rows_p0;
    stage1_nxt.swap[PART_RANGE] = marks.l4_start[0];
    stage1_nxt.swap[PART_ADDR] = marks.ip_start[0];
    stage1_nxt.csum_word = read_word(word_p0, csum_even_p0, csum_odd_p0, csum_pos_p0[0]);
    stage1_nxt.len_word = read_word(word_p0, len_even_p0, len_odd_p0, len_pos_p0[0]);
    stage1_nxt.len_adjust = len_adjust_p0;
    stage1_nxt.proto = marks.l4_proto;
    stage1_nxt.l4_valid = marks.l4_valid;
    stage1_nxt.odd = marks.l4_valid & (end_pos[0] ^ marks.l4_start[0]);
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && i_start) begin
      stage1_r <= stage1_nxt;
    end
  end

  // Add the IP length adjustment
  assign l4_len_p1 = stage1_r.len_word + stage1_r.len_adjust;

  // Gather the terms of the sum
  // A range that starts on an odd byte sums to the byte swap of its sum in window
  // alignment, and the swap can be taken row by row.
  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      for (int unsigned r = 0; r < PART_ROWS; r++) begin
        if (stage1_r.swap[part]) begin
          final_word_p1[part*PART_ROWS+r] = swap_bytes(stage1_r.rows[part][r]);
        end else begin
          final_word_p1[part*PART_ROWS+r] = stage1_r.rows[part][r];
        end
      end
    end
    final_word_p1[FINAL_IN-2] = {8'h00, stage1_r.proto};
    final_word_p1[FINAL_IN-1] = l4_len_p1;
  end

  // Compress the terms to two rows
  for (genvar level = 0; level <= FINAL_LEVELS; level++) begin : g_final
    localparam int unsigned ROWS = rows_after(FINAL_IN, FINAL_ROWS, level);
    word_t [ROWS-1:0] row;

    if (level == 0) begin : g_in
      assign row = final_word_p1;
    end else begin : g_csa
      localparam int unsigned PREV = rows_after(FINAL_IN, FINAL_ROWS, level - 1);
      localparam int unsigned GROUPS = PREV / 3;

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        assign row[2*group+:2] = csa(
            g_final[level-1].row[3*group],
            g_final[level-1].row[3*group+1],
            g_final[level-1].row[3*group+2]
        );
      end

      for (genvar r = 0; r < PREV % 3; r++) begin : g_pass
        assign row[2*GROUPS+r] = g_final[level-1].row[3*GROUPS+r];
      end
    end
  end

  assign final_rows_p1 = g_final[FINAL_LEVELS].row;

  // Send a zero checksum as 0xFFFF unless the protocol is UDP
  always_comb begin
    l4_csum_p1 = stage1_r.csum_word;
    if (stage1_r.csum_word == '0 && stage1_r.proto != UDP_PROTOCOL) begin
      l4_csum_p1 = '1;
    end
  end

  // Load the two rows, all zero without an L4 header
  always_comb begin
    stage2_nxt.rows = stage1_r.l4_valid ? final_rows_p1 : '0;
    stage2_nxt.l4_csum = stage1_r.l4_valid ? l4_csum_p1 : '0;
    stage2_nxt.odd = stage1_r.odd;
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && stage1_valid_r) begin
      stage2_r <= stage2_nxt;
    end
  end

  // Track the results in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else if (i_advance) begin
      stage1_valid_r <= i_start;
      stage2_valid_r <= stage1_valid_r;
    end
  end

  // Finish the sum with an end-around carry add
  assign o_csum.l4_sum = ones_add(stage2_r.rows[0], stage2_r.rows[1]);
  assign o_csum.l4_csum = stage2_r.l4_csum;
  assign o_csum.odd = stage2_r.odd;
  assign o_valid = stage2_valid_r & i_advance;
  assign o_busy = stage1_valid_r | stage2_valid_r;

  // Assertions
`ifndef SYNTHESIS
  property p_control_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {i_advance, i_start}
    );
  endproperty

  property p_marks_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_start && i_advance |-> !$isunknown(
        {i_state.pos, i_state.marks}
    );
  endproperty

  // The L4 header starts at or before P
  property p_l4_before_end;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_advance && marks.l4_valid |-> end_pos >= marks.l4_start;
  endproperty

  // The IP header starts at or before the L4 header
  property p_ip_before_l4;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_advance && marks.l4_valid && marks.ip_valid |-> marks.ip_start <= marks.l4_start;
  endproperty

  property p_hold;
    @(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(
        {stage1_valid_r, stage2_valid_r}
    );
  endproperty

  property p_valid_follows_start;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> stage2_valid_r && i_advance;
  endproperty

  property p_zero_csum_udp;
    @(posedge i_clk) disable iff (!i_rst_n)
      stage1_valid_r && stage1_r.l4_valid && stage2_nxt.l4_csum == '0
      |-> stage1_r.proto == UDP_PROTOCOL;
  endproperty

  property p_no_l4_zero;
    @(posedge i_clk) disable iff (!i_rst_n)
      stage1_valid_r && !stage1_r.l4_valid |-> stage2_nxt == '0;
  endproperty

  a_control_known :
  assert property (p_control_known);
  a_marks_known :
  assert property (p_marks_known);
  a_l4_before_end :
  assert property (p_l4_before_end);
  a_ip_before_l4 :
  assert property (p_ip_before_l4);
  a_hold :
  assert property (p_hold);
  a_valid_follows_start :
  assert property (p_valid_follows_start);
  a_zero_csum_udp :
  assert property (p_zero_csum_udp);
  a_no_l4_zero :
  assert property (p_no_l4_zero);
`endif

endmodule
