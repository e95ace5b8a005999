// Parser header extraction

module gdp_prs_extract
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // Pipeline rhythm
    input logic               i_advance,
    input logic [PHASE_W-1:0] i_phase,

    // Last parse stage
    input logic   [      WIN_W-1:0] i_win_x,
    input logic   [      WIN_W-1:0] i_win_y,
    input logic                     i_win_x_valid,
    input logic                     i_win_y_valid,
    input parse_t                   i_in,
    // Only the first five headers of the X state are final when the first step reads them.
    /* verilator lint_off UNUSEDSIGNAL */
    input hdr_t   [MAX_LOOKUPS-1:0] i_x_hdrs,
    /* verilator lint_on UNUSEDSIGNAL */

    // Window and state for the checksum
    output logic   [WIN_W-1:0] o_win,
    output parse_t             o_state,
    output logic               o_csum_start,

    // Finished PHV
    output logic                  o_phv_valid,
    output logic      [PHV_W-1:0] o_phv,
    output phv_info_t             o_info,

    output logic o_busy
);

  localparam int unsigned NUM_LANES = MAX_LOOKUPS / 2;
  localparam int unsigned EXT_BYTES = 64;
  localparam int unsigned EXT_LEN_W = $clog2(EXT_BYTES) + 1;
  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned NIBBLES = 1 << NIBBLE_W;

  // Step phases
  localparam logic [PHASE_W-1:0] PH_X_FIRST = PH_X_STATE;
  localparam logic [PHASE_W-1:0] PH_X_SECOND = PH_Y_HANDOFF;
  localparam logic [PHASE_W-1:0] PH_Y_SECOND = PH_X_WINDOW;
  localparam logic [PHASE_W-1:0] PH_X_PHV = PH_Y_COMPARE_A;
  localparam logic [PHASE_W-1:0] PH_Y_PHV = PH_Y_COMPARE_B;

  typedef logic [7:0] byte_t;

  // Size the funnel levels, largest shift first
  function automatic int unsigned funnel_bytes(input int unsigned level);
    return EXT_BYTES + (1 << (POS_W - 1 - level)) - 1;
  endfunction

  // Size the placement levels, smallest shift first
  function automatic int unsigned place_bytes(input int unsigned level);
    int unsigned needed;
    needed = EXT_BYTES + (1 << (level + 1)) - 1;
    return (needed < PHV_BYTES) ? needed : PHV_BYTES;
  endfunction

  // Pick the source of a shifted funnel byte
  // A funnel byte whose source lies past the window end keeps its own byte. It feeds only
  // PHV bytes that the mask drops, because a header never runs past the window end.
  function automatic int unsigned funnel_source(input int unsigned index, input int unsigned step,
                                                input int unsigned in_bytes);
    return (index + step < in_bytes) ? index + step : index;
  endfunction

  // Registers
  logic      [    WIN_W-1:0]                win_r;
  logic                                     win_valid_r;
  logic                                     win_valid_nxt;
  parse_t                                   state_r;
  logic                                     state_valid_r;
  logic                                     state_valid_nxt;
  logic      [    PHV_W-1:0]                phv_r;
  logic      [    PHV_W-1:0]                phv_nxt;
  phv_info_t                                info_r;
  phv_info_t                                info_nxt;
  logic                                     phv_valid_r;
  logic                                     phv_valid_nxt;

  // Load conditions
  logic                                     win_x_slot;
  logic                                     win_y_slot;
  logic                                     win_load;
  logic                                     state_slot;
  logic                                     state_load;
  logic                                     second_step;
  logic                                     step_live;
  logic                                     phv_load;
  logic                                     info_load;

  // Gated clocks
  logic                                     win_clk;
  logic                                     state_clk;
  logic                                     phv_clk;
  logic                                     info_clk;

  // Lanes
  hdr_t      [NUM_LANES-1:0]                hdr;
  logic      [NUM_LANES-1:0][PHV_BYTES-1:0] write;
  logic      [NUM_LANES-1:0][PHV_BYTES-1:0] wins;
  byte_t     [NUM_LANES-1:0][PHV_BYTES-1:0] lane_out;
  logic      [PHV_BYTES-1:0]                keep;

  // Decode the phase
  assign win_x_slot = (i_phase == PH_X_WINDOW);
  assign win_y_slot = (i_phase == PH_Y_HANDOFF);
  assign state_slot = (i_phase == PH_X_STATE) | (i_phase == PH_Y_HANDOFF);
  assign second_step = (i_phase == PH_X_SECOND) | (i_phase == PH_Y_SECOND);

  // Load E and S from the last stage
  assign win_load = i_advance & ((win_x_slot & i_win_x_valid) | (win_y_slot & i_win_y_valid));
  assign state_load = i_advance & state_slot & i_in.valid;

  always_comb begin
    win_valid_nxt = win_valid_r;
    if (i_advance && win_x_slot) begin
      win_valid_nxt = i_win_x_valid;
    end else if (i_advance && win_y_slot) begin
      win_valid_nxt = i_win_y_valid;
    end
  end

  always_comb begin
    state_valid_nxt = state_valid_r;
    if (i_advance && state_slot) begin
      state_valid_nxt = i_in.valid;
    end
  end

  // Run a step for the X packet in E or for the packet in S
  // The X packet's first step runs before its state reaches S, so E's valid bit stands in.
  assign step_live = (i_phase == PH_X_FIRST) ? win_valid_r : state_valid_r;
  assign phv_load  = i_advance & step_live;
  assign info_load = phv_load & second_step;

  always_comb begin
    phv_valid_nxt = phv_valid_r;
    if (i_advance) begin
      phv_valid_nxt = second_step & state_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_valid_r   <= 1'b0;
      state_valid_r <= 1'b0;
      phv_valid_r   <= 1'b0;
    end else begin
      win_valid_r   <= win_valid_nxt;
      state_valid_r <= state_valid_nxt;
      phv_valid_r   <= phv_valid_nxt;
    end
  end

  // Gate the wide registers with their loads
  gdp_clock_gate u_win_gate (
      .i_clk        (i_clk),
      .i_enable     (win_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (win_clk)
  );

  gdp_clock_gate u_state_gate (
      .i_clk        (i_clk),
      .i_enable     (state_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (state_clk)
  );

  gdp_clock_gate u_phv_gate (
      .i_clk        (i_clk),
      .i_enable     (phv_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (phv_clk)
  );

  gdp_clock_gate u_info_gate (
      .i_clk        (i_clk),
      .i_enable     (info_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (info_clk)
  );

  always_ff @(posedge win_clk) begin
    win_r <= win_x_slot ? i_win_x : i_win_y;
  end

  always_ff @(posedge state_clk) begin
    state_r <= i_in;
  end

  // Pick the header of each lane
  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if (second_step) begin
        hdr[lane] = state_r.hdrs[lane+NUM_LANES];
      end else if (i_phase == PH_X_FIRST) begin
        hdr[lane] = i_x_hdrs[lane];
      end else begin
        hdr[lane] = state_r.hdrs[lane];
      end
    end
  end

  // Funnel, place and mask one header per lane
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic  [EXT_LEN_W-1:0] ext_len;
    logic  [ PHV_ADDR_W:0] end_byte;
    logic  [  NIBBLES-1:0] hi_above_base;
    logic  [  NIBBLES-1:0] hi_at_base;
    logic  [  NIBBLES-1:0] lo_from_base;
    logic  [  NIBBLES-1:0] hi_below_end;
    logic  [  NIBBLES-1:0] hi_at_end;
    logic  [  NIBBLES-1:0] lo_below_end;
    logic  [PHV_BYTES-1:0] from_base;
    logic  [PHV_BYTES-1:0] below_end;
    logic  [PHV_BYTES-1:0] covered;
    byte_t [EXT_BYTES-1:0] funnel;
    byte_t [PHV_BYTES-1:0] placed;
    byte_t [PHV_BYTES-1:0] result;

    // Clip the header to its first EXT_BYTES bytes
    assign ext_len = (hdr[lane].len > 8'(EXT_BYTES)) ? EXT_LEN_W'(EXT_BYTES) :
        EXT_LEN_W'(hdr[lane].len);
    assign end_byte = {1'b0, hdr[lane].base} + (PHV_ADDR_W + 1)'(ext_len);

    // Decode base and end as nibble thermometers
    always_comb begin
      for (int unsigned nibble = 0; nibble < NIBBLES; nibble++) begin
        hi_above_base[nibble] = (4'(nibble) > hdr[lane].base[7:4]);
        hi_at_base[nibble]    = (4'(nibble) == hdr[lane].base[7:4]);
        lo_from_base[nibble]  = (4'(nibble) >= hdr[lane].base[3:0]);
        hi_below_end[nibble]  = (4'(nibble) < end_byte[7:4]);
        hi_at_end[nibble]     = (4'(nibble) == end_byte[7:4]);
        lo_below_end[nibble]  = (4'(nibble) < end_byte[3:0]);
      end
    end

    // Mark the PHV bytes the header covers
    always_comb begin
      for (int unsigned index = 0; index < PHV_BYTES; index++) begin
        from_base[index] = hi_above_base[index>>NIBBLE_W]
            | (hi_at_base[index>>NIBBLE_W] & lo_from_base[index&(NIBBLES-1)]);
        below_end[index] = end_byte[PHV_ADDR_W] | hi_below_end[index>>NIBBLE_W]
            | (hi_at_end[index>>NIBBLE_W] & lo_below_end[index&(NIBBLES-1)]);
        covered[index] = hdr[lane].en & from_base[index] & below_end[index];
      end
    end

    assign write[lane] = covered;

    // Funnel the header out of the window, largest shift first
    for (genvar level = 0; level < POS_W; level++) begin : g_funnel
      localparam int unsigned BIT = POS_W - 1 - level;
      localparam int unsigned STEP = 1 << BIT;
      localparam int unsigned IN_BYTES = (level == 0) ? WIN_BYTES : funnel_bytes(level - 1);
      localparam int unsigned OUT_BYTES = funnel_bytes(level);

      byte_t [ IN_BYTES-1:0] source;
      byte_t [OUT_BYTES-1:0] data;

      if (level == 0) begin : g_window
        assign source = win_r;
      end else begin : g_chain
        assign source = g_funnel[level-1].data;
      end

      always_comb begin
        for (int unsigned index = 0; index < OUT_BYTES; index++) begin
          data[index] = hdr[lane].start[BIT] ? source[funnel_source(index, STEP, IN_BYTES)] :
              source[index];
        end
      end
    end

    assign funnel = g_funnel[POS_W-1].data;

    // Place the funnel at the base, smallest shift first
    // A byte with no source below keeps its own, and one past the input end takes the
    // shifted byte. Neither reaches a covered PHV byte.
    for (genvar level = 0; level < PHV_ADDR_W; level++) begin : g_place
      localparam int unsigned STEP = 1 << level;
      localparam int unsigned IN_BYTES = (level == 0) ? EXT_BYTES : place_bytes(level - 1);
      localparam int unsigned OUT_BYTES = place_bytes(level);

      byte_t [ IN_BYTES-1:0] source;
      byte_t [OUT_BYTES-1:0] data;

      if (level == 0) begin : g_funnel_out
        assign source = funnel;
      end else begin : g_chain
        assign source = g_place[level-1].data;
      end

      always_comb begin
        for (int unsigned index = 0; index < OUT_BYTES; index++) begin
          if (index < STEP) begin
            data[index] = source[index];
          end else if (index >= IN_BYTES) begin
            data[index] = source[index-STEP];
          end else begin
            data[index] = hdr[lane].base[level] ? source[index-STEP] : source[index];
          end
        end
      end
    end

    assign placed = g_place[PHV_ADDR_W-1].data;

    // Keep the bytes this lane wins
    always_comb begin
      for (int unsigned index = 0; index < PHV_BYTES; index++) begin
        result[index] = {$bits(byte_t) {wins[lane][index]}} & placed[index];
      end
    end

    assign lane_out[lane] = result;
  end

  // Let the highest writing lane win each byte
  // The second step keeps the first step's bytes that no lane writes, and the first step
  // starts from a zero PHV.
  always_comb begin
    for (int unsigned index = 0; index < PHV_BYTES; index++) begin
      logic later;
      later = 1'b0;
      for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
        wins[lane][index] = write[lane][index] & ~later;
        later = later | write[lane][index];
      end
      keep[index] = second_step & ~later;
    end
  end

  // Merge the lanes
  always_comb begin
    for (int unsigned index = 0; index < PHV_BYTES; index++) begin
      byte_t merged;
      merged = {8{keep[index]}} & phv_r[8*index+:8];
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        merged = merged | lane_out[lane][index];
      end
      phv_nxt[8*index+:8] = merged;
    end
  end

  always_ff @(posedge phv_clk) begin
    phv_r <= phv_nxt;
  end

  // Keep the finished packet's metadata with its PHV
  always_comb begin
    info_nxt.cause    = state_r.cause;
    info_nxt.err_prog = state_r.err_prog;
    info_nxt.prog     = state_r.prog;
    info_nxt.offset   = state_r.pos;
    info_nxt.bitmap   = state_r.bitmap;
  end

  always_ff @(posedge info_clk) begin
    info_r <= info_nxt;
  end

  // Drive the outputs
  always_comb begin
    o_state       = state_r;
    o_state.valid = state_valid_r;
  end

  assign o_win        = win_r;
  assign o_csum_start = second_step & state_valid_r;
  assign o_phv_valid  = phv_valid_r;
  assign o_phv        = phv_r;
  assign o_info       = info_r;
  assign o_busy       = win_valid_r | state_valid_r | phv_valid_r;

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_LANES-1:0] hdr_in_window;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      hdr_in_window[lane] = !hdr[lane].en
          || ((POS_W + 1)'(hdr[lane].start) + (POS_W + 1)'(hdr[lane].len) < (POS_W + 1)'(WIN_BYTES));
    end
  end

  property p_control_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {i_advance, i_phase, i_win_x_valid, i_win_y_valid, i_in.valid}
    );
  endproperty

  property p_phase_held;
    @(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(
        i_phase
    );
  endproperty

  property p_state_in_slot;
    @(posedge i_clk) disable iff (!i_rst_n) i_in.valid |-> state_slot;
  endproperty

  property p_x_state_after_window;
    @(posedge i_clk) disable iff (!i_rst_n) i_phase == PH_X_STATE |-> i_in.valid == win_valid_r;
  endproperty

  property p_y_state_with_window;
    @(posedge i_clk) disable iff (!i_rst_n) i_phase == PH_Y_HANDOFF |-> i_in.valid == i_win_y_valid;
  endproperty

  property p_headers_in_window;
    @(posedge i_clk) disable iff (!i_rst_n) step_live |-> &hdr_in_window;
  endproperty

  property p_phv_phase;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_phv_valid |-> i_phase == PH_X_PHV || i_phase == PH_Y_PHV;
  endproperty

  property p_start_phase;
    @(posedge i_clk) disable iff (!i_rst_n) o_csum_start |-> second_step;
  endproperty

  property p_phv_after_start;
    @(posedge i_clk) disable iff (!i_rst_n) i_advance |=> o_phv_valid == $past(
        o_csum_start
    );
  endproperty

  property p_window_with_state;
    @(posedge i_clk) disable iff (!i_rst_n) i_phase != PH_X_FIRST |-> win_valid_r == state_valid_r;
  endproperty

  property p_outputs_held;
    @(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(
        o_phv_valid
    ) && $stable(
        o_phv
    ) && $stable(
        o_info
    ) && $stable(
        o_win
    ) && $stable(
        o_state
    ) && $stable(
        o_busy
    );
  endproperty

  property p_busy_with_phv;
    @(posedge i_clk) disable iff (!i_rst_n) o_phv_valid || o_csum_start |-> o_busy;
  endproperty

  property p_outputs_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {o_phv_valid, o_csum_start, o_busy}
    );
  endproperty

  m_control_known :
  assume property (p_control_known);
  m_phase_held :
  assume property (p_phase_held);
  m_state_in_slot :
  assume property (p_state_in_slot);
  m_x_state_after_window :
  assume property (p_x_state_after_window);
  m_y_state_with_window :
  assume property (p_y_state_with_window);
  m_headers_in_window :
  assume property (p_headers_in_window);
  a_phv_phase :
  assert property (p_phv_phase);
  a_start_phase :
  assert property (p_start_phase);
  a_phv_after_start :
  assert property (p_phv_after_start);
  a_window_with_state :
  assert property (p_window_with_state);
  a_outputs_held :
  assert property (p_outputs_held);
  a_busy_with_phv :
  assert property (p_busy_with_phv);
  a_outputs_known :
  assert property (p_outputs_known);
`endif

endmodule
