// Header crossbar

module gdp_hdr_xbar
  import gdp_pkg::*;
#(
    // Layout runs gather only the top lanes, the rest of the beat reads zero.
    parameter int unsigned GATHER_LANES = BEAT_BYTES
) (
    input logic i_clk,
    input logic i_test_enable,
    input logic i_rst_n,

    // Head of the packet pipeline
    input  logic                  i_head_valid,
    input  logic      [PHV_W-1:0] i_head_phv,
    input  hdr_map_t              i_head_map,
    input  pkt_ctrl_t             i_head_ctrl,
    output logic                  o_head_take,

    // Header beats to the merger
    output logic      o_beat_valid,
    output hdr_beat_t o_beat,
    input  logic      i_beat_ready,

    output logic o_idle
);

  localparam int unsigned SCAN_LEVELS = $clog2(BEAT_BYTES);
  localparam int unsigned LAST_BEAT = MAX_HDR_BEATS - 1;

  typedef logic [PHV_ADDR_W-1:0] addr_t;

  // Beat sequencing
  logic x1_valid_r;
  logic x1_valid_nxt;
  logic x1_ready;
  logic x1_move;
  logic x2_valid_r;
  logic x2_valid_nxt;
  logic x2_ready;
  logic issue;
  logic first_beat;
  logic last_beat;
  logic [HDR_LEN_W-1:0] beat_end;
  logic [HDR_BEAT_W-1:0] beat_index_r;
  logic [HDR_BEAT_W-1:0] beat_index_nxt;

  // Resolution
  addr_t [NUM_SLOTS-1:0] slot_base;
  logic [NUM_SLOTS-1:0][BEAT_BYTES-1:0] slot_start;
  logic [BEAT_BYTES-1:0] scan_mark[SCAN_LEVELS+1]  /* verilator split_var */;
  addr_t [BEAT_BYTES-1:0] scan_base[SCAN_LEVELS+1]  /* verilator split_var */;
  logic [BEAT_BYTES-1:0] start_mark;
  addr_t [BEAT_BYTES-1:0] start_base;
  logic [BEAT_BYTES-1:0] end_mark;
  addr_t [BEAT_BYTES-1:0] end_base;
  addr_t [BEAT_BYTES-1:0] lane_base;
  addr_t carry_r;

  // Gated clocks
  logic x1_clk;
  logic x2_clk;

  // Resolution register X1
  addr_t [BEAT_BYTES-1:0] x1_base_r;
  logic [PHV_W-1:0] x1_phv_r;
  logic x1_first_r;
  logic x1_last_r;
  pkt_ctrl_t x1_ctrl_r;

  // Gather register X2
  logic [BEAT_W-1:0] gather_data;
  hdr_beat_t x2_beat_r;

  // Handshake between the head, X1, X2 and the merger
  assign x2_ready = ~x2_valid_r | i_beat_ready;
  assign x1_move = x1_valid_r & x2_ready;
  assign x1_ready = ~x1_valid_r | x2_ready;
  assign issue = i_head_valid & x1_ready;

  // Find the last beat of the packet
  assign beat_end = {beat_index_r + HDR_BEAT_W'(1), LANE_W'(0)};
  assign first_beat = (beat_index_r == '0);
  assign last_beat = (i_head_map.hdr_len <= beat_end) | (beat_index_r == HDR_BEAT_W'(LAST_BEAT));

  assign o_head_take = issue & last_beat;

  always_comb begin
    beat_index_nxt = beat_index_r;
    if (issue) begin
      beat_index_nxt = last_beat ? '0 : beat_index_r + HDR_BEAT_W'(1);
    end
  end

  assign x1_valid_nxt = issue | (x1_valid_r & ~x2_ready);
  assign x2_valid_nxt = x1_move | (x2_valid_r & ~i_beat_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x1_valid_r   <= 1'b0;
      x2_valid_r   <= 1'b0;
      beat_index_r <= '0;
    end else begin
      x1_valid_r   <= x1_valid_nxt;
      x2_valid_r   <= x2_valid_nxt;
      beat_index_r <= beat_index_nxt;
    end
  end

  // Rebase each slot to lane 0 of this beat
  // Adding 64k per slot runs beside the offset compare and keeps the add off the scan path.
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_base[slot] = i_head_map.delta[slot] + {beat_index_r, LANE_W'(0)};
    end
  end

  // Mark the lane where each emitted slot starts
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
        slot_start[slot][lane] = i_head_map.emitted[slot]
            && (i_head_map.offset[slot] == {beat_index_r, LANE_W'(lane)});
      end
    end
  end

  // Merge the marks per lane
  // At most one emitted slot starts in a lane, so a plain AND-OR picks its base.
  always_comb begin
    start_mark = '0;
    start_base = '0;
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        start_mark[lane] = start_mark[lane] | slot_start[slot][lane];
        start_base[lane] = start_base[lane]
            | ({PHV_ADDR_W{slot_start[slot][lane]}} & slot_base[slot]);
      end
    end
  end

  assign scan_mark[0] = start_mark;
  assign scan_base[0] = start_base;

  // Carry the last mark up the lanes
  for (genvar level = 1; level <= SCAN_LEVELS; level++) begin : g_scan
    localparam int unsigned SPAN = 1 << (level - 1);

    for (genvar lane = 0; lane < BEAT_BYTES; lane++) begin : g_lane
      if (lane < SPAN) begin : g_pass
        assign scan_mark[level][lane] = scan_mark[level-1][lane];
        assign scan_base[level][lane] = scan_base[level-1][lane];
      end else begin : g_merge
        assign scan_mark[level][lane] = scan_mark[level-1][lane] | scan_mark[level-1][lane-SPAN];
        assign scan_base[level][lane] = scan_mark[level-1][lane]
            ? scan_base[level-1][lane] : scan_base[level-1][lane-SPAN];
      end
    end
  end

  // Fill unmarked lanes from the previous beat
  assign end_mark = scan_mark[SCAN_LEVELS];
  assign end_base = scan_base[SCAN_LEVELS];

  always_comb begin
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      lane_base[lane] = end_mark[lane] ? end_base[lane] : carry_r;
    end
  end

  // Gate the X1 and X2 clocks with their load enables
  gdp_clock_gate u_x1_gate (
      .i_clk        (i_clk),
      .i_enable     (issue),
      .i_test_enable(i_test_enable),
      .o_gclk       (x1_clk)
  );

  gdp_clock_gate u_x2_gate (
      .i_clk        (i_clk),
      .i_enable     (x1_move),
      .i_test_enable(i_test_enable),
      .o_gclk       (x2_clk)
  );

  // Carry the base of lane 63 into the next beat
  // Add 64 to the carried base because the next beat starts 64 header bytes later.
  always_ff @(posedge x1_clk) begin
    carry_r <= lane_base[BEAT_BYTES-1] + addr_t'(BEAT_BYTES);
  end

  // Load X1
  // X1 holds each lane's PHV address less its lane number, and the gather adds the lane
  // number back through its decode constants.
  always_ff @(posedge x1_clk) begin
    x1_base_r  <= lane_base;
    x1_phv_r   <= i_head_phv;
    x1_first_r <= first_beat;
    x1_last_r  <= last_beat;
    x1_ctrl_r  <= i_head_ctrl;
  end

  // Gather one PHV byte per lane
  // Each lane is its own generate block to stay under the elaborator loop unroll limit.
  for (genvar lane = BEAT_BYTES - GATHER_LANES; lane < BEAT_BYTES; lane++) begin : g_gather
    logic [PHV_BYTES-1:0] select;
    logic [7:0] data;

    // Decode the lane address one-hot
    always_comb begin
      for (int unsigned byte_index = 0; byte_index < PHV_BYTES; byte_index++) begin
        select[byte_index] = (x1_base_r[lane] == addr_t'(byte_index - lane));
      end
    end

    // AND-OR the selected byte
    always_comb begin
      data = '0;
      for (int unsigned byte_index = 0; byte_index < PHV_BYTES; byte_index++) begin
        data = data | ({8{select[byte_index]}} & x1_phv_r[8*byte_index+:8]);
      end
    end

    assign gather_data[8*lane+:8] = data;
  end

  if (GATHER_LANES < BEAT_BYTES) begin : g_no_gather
    assign gather_data[8*(BEAT_BYTES-GATHER_LANES)-1:0] = '0;
  end

  // Load X2
  always_ff @(posedge x2_clk) begin
    x2_beat_r.data  <= gather_data;
    x2_beat_r.first <= x1_first_r;
    x2_beat_r.last  <= x1_last_r;
    x2_beat_r.ctrl  <= x1_ctrl_r;
  end

  assign o_beat_valid = x2_valid_r;
  assign o_beat = x2_beat_r;

  // A packet in progress always holds its latest beat in X1
  assign o_idle = ~x1_valid_r & ~x2_valid_r;

  // Assertions
`ifndef SYNTHESIS
  logic                  check_first_r;
  logic [HDR_BEAT_W-1:0] check_index_r;
  logic [   HDR_LEN_W:0] check_end;

  // Track the taken beats of the current packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_first_r <= 1'b1;
      check_index_r <= '0;
    end else if (o_beat_valid && i_beat_ready) begin
      check_first_r <= o_beat.last;
      check_index_r <= o_beat.last ? '0 : check_index_r + HDR_BEAT_W'(1);
    end
  end

  assign check_end = (HDR_LEN_W + 1)'(check_index_r + 1) * (HDR_LEN_W + 1)'(BEAT_BYTES);

  property p_beat_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
        o_beat
    );
  endproperty

  property p_beat_first;
    @(posedge i_clk) disable iff (!i_rst_n) o_beat_valid |-> o_beat.first == check_first_r;
  endproperty

  property p_beat_last;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid |-> o_beat.last == ((HDR_LEN_W + 1)'(o_beat.ctrl.hdr_len) <= check_end
          || check_index_r == HDR_BEAT_W'(LAST_BEAT));
  endproperty

  property p_take_needs_head;
    @(posedge i_clk) disable iff (!i_rst_n) o_head_take |-> i_head_valid;
  endproperty

  property p_head_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_head_valid && !o_head_take |=> i_head_valid && $stable(
        i_head_phv
    ) && $stable(
        i_head_map
    ) && $stable(
        i_head_ctrl
    );
  endproperty

  property p_head_len;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_head_valid |-> i_head_map.hdr_len <= HDR_LEN_W'(MAX_HDR_BYTES);
  endproperty

  property p_x1_hold;
    @(posedge i_clk) disable iff (!i_rst_n) x1_valid_r && !x2_ready |=> x1_valid_r && $stable(
        x1_base_r
    ) && $stable(
        x1_last_r
    );
  endproperty

  property p_progress_in_x1;
    @(posedge i_clk) disable iff (!i_rst_n) beat_index_r != '0 |-> x1_valid_r;
  endproperty

  a_beat_stable :
  assert property (p_beat_stable);
  a_beat_first :
  assert property (p_beat_first);
  a_beat_last :
  assert property (p_beat_last);
  a_take_needs_head :
  assert property (p_take_needs_head);
  a_x1_hold :
  assert property (p_x1_hold);
  a_progress_in_x1 :
  assert property (p_progress_in_x1);
  m_head_stable :
  assume property (p_head_stable);
  m_head_len :
  assume property (p_head_len);
`endif

endmodule
