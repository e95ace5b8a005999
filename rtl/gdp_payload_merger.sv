// Header and payload join

module gdp_payload_merger
  import gdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // Payload offsets
    input  logic                i_offset_push,
    // Only the beat part of P is queued, the lane part returns with the header beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [OFFSET_W-1:0] i_offset,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                o_offset_full,

    // Payload stream
    input  logic                  i_s_tvalid,
    output logic                  o_s_tready,
    input  logic [    BEAT_W-1:0] i_s_tdata,
    input  logic [BEAT_BYTES-1:0] i_s_tkeep,
    input  logic                  i_s_tlast,
    input  logic                  i_s_tuser,

    // Header beats
    input  logic      i_hdr_valid,
    input  hdr_beat_t i_hdr,
    output logic      o_hdr_ready,

    // Output beats
    output logic      o_beat_valid,
    output out_beat_t o_beat,
    input  logic      i_beat_ready,

    output logic o_idle
);

  localparam int unsigned OFFSET_LEVEL_W = $clog2(OFFSET_QUEUE_DEPTH + 1);
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_LEVEL_W = 2;
  localparam int unsigned DROP_W = OFFSET_W - LANE_W;
  localparam int unsigned LEAD_W = HDR_LEN_W - LANE_W;
  localparam int unsigned DIFF_W = HDR_LEN_W + 1;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(BEAT_BYTES);
  localparam logic [HDR_LEN_W-1:0] BEAT_LEN = HDR_LEN_W'(BEAT_BYTES);

  // Stream causes that travel with a beat
  typedef struct packed {
    logic runt;
    logic tkeep;
    logic in_err;
  } stream_err_t;

  // Surviving input beat
  typedef struct packed {
    logic               first;
    logic               last;
    stream_err_t        err;
    logic [COUNT_W-1:0] count;
    logic [BEAT_W-1:0]  data;
  } token_t;

  // Offset queue
  logic                             offset_pop;
  logic        [        DROP_W-1:0] offset_head;
  logic                             offset_empty;
  logic        [OFFSET_LEVEL_W-1:0] offset_level;
  logic        [OFFSET_LEVEL_W-1:0] offset_level_nxt;

  // Input stage
  logic                             s_tready_r;
  logic                             s_tready_nxt;
  logic                             s_fire;
  logic                             in_active_r;
  logic                             in_active_nxt;
  logic        [        DROP_W-1:0] drop_r;
  logic        [        DROP_W-1:0] drop_nxt;
  logic        [        DROP_W-1:0] drop_now;
  logic                             started_r;
  logic                             started_nxt;
  logic                             keep_err_r;
  logic                             keep_err_nxt;
  logic                             keep_err_now;
  logic                             keep_full;
  logic                             keep_contig;
  logic        [       COUNT_W-1:0] keep_count;
  logic                             dropping;
  logic                             payload_pending;
  token_t                           token_in;

  // Skid buffer
  token_t                           skid_head_r;
  token_t                           skid_second_r;
  token_t                           skid_head_nxt;
  logic                             skid_shift;
  logic                             skid_head_load;
  logic                             skid_second_load;
  logic                             skid_head_clk;
  logic                             skid_second_clk;
  logic        [  SKID_LEVEL_W-1:0] skid_level_r;
  logic        [  SKID_LEVEL_W-1:0] skid_level_nxt;
  logic        [  SKID_LEVEL_W-1:0] skid_keep;
  logic                             skid_push;
  logic        [  SKID_LEVEL_W-1:0] skid_pop;
  token_t                           head;
  token_t                           second;
  logic                             head_valid;
  logic                             second_valid;

  // Output packet state
  logic                             active_r;
  logic                             active_nxt;
  logic                             hdr_phase_r;
  logic                             hdr_phase_nxt;
  logic        [    HDR_BEAT_W-1:0] hdr_index_r;
  logic        [    HDR_BEAT_W-1:0] hdr_index_nxt;
  logic        [        LEAD_W-1:0] lead_r;
  logic        [        LEAD_W-1:0] lead_nxt;
  logic                             ended_r;
  logic                             ended_nxt;
  pkt_ctrl_t                        ctrl_r;
  logic                             carry_load;
  logic                             carry_clk;
  logic        [        BEAT_W-1:0] carry_data_r;
  logic        [       COUNT_W-1:0] carry_count_r;
  stream_err_t                      carry_err_r;

  // Beat assembly
  logic                             hdr_phase;
  pkt_ctrl_t                        ctrl;
  logic        [        LANE_W-1:0] lane_offset;
  logic        [        DIFF_W-1:0] diff;
  logic                             direct;
  logic        [        LANE_W-1:0] shift;
  logic        [        LEAD_W-1:0] lead;
  logic        [    HDR_BEAT_W-1:0] hdr_index;
  logic        [     HDR_LEN_W-1:0] hdr_left;
  logic                             boundary;
  logic                             beat_avail;
  logic                             beat_fire;
  logic                             beat_last;
  logic                             pop_head;
  logic                             pop_second;
  logic                             take_carry;
  logic                             tail_valid;
  logic                             tail_wrap;
  logic        [       COUNT_W-1:0] tail_count;
  stream_err_t                      tail_err;
  logic        [     HDR_LEN_W-1:0] tail_sum;
  logic        [     HDR_LEN_W-1:0] tail_end;
  logic        [     HDR_LEN_W-1:0] beat_end;
  logic                             tail_fits;
  logic        [    BEAT_BYTES-1:0] older_lanes;
  logic        [    BEAT_BYTES-1:0] hdr_lanes;
  logic        [        BEAT_W-1:0] older_data;
  logic        [        BEAT_W-1:0] newer_data;
  logic        [        BEAT_W-1:0] merged;
  logic        [        BEAT_W-1:0] rotated          [LANE_W+1];
  logic        [        BEAT_W-1:0] beat_data;

  // Count the set lanes with an adder tree
  function automatic logic [COUNT_W-1:0] lane_count(input logic [BEAT_BYTES-1:0] keep);
    logic [COUNT_W-1:0] sum[BEAT_BYTES];
    for (int unsigned j = 0; j < BEAT_BYTES; j++) begin
      sum[j] = COUNT_W'(keep[j]);
    end
    for (int unsigned width = BEAT_BYTES >> 1; width > 0; width = width >> 1) begin
      for (int unsigned j = 0; j < width; j++) begin
        sum[j] = sum[2*j] + sum[2*j+1];
      end
    end
    return sum[0];
  endfunction

  // Add the short first beat to a token's causes
  function automatic stream_err_t token_err;
    input stream_err_t err;
    input logic first;
    input logic [COUNT_W-1:0] count;
    input logic [LANE_W-1:0] offset;
    stream_err_t result;
    result = err;
    result.runt = err.runt | (first & (count < {1'b0, offset}));
    return result;
  endfunction

  // Offset queue
  gdp_fifo #(
      .WIDTH(DROP_W),
      .DEPTH(OFFSET_QUEUE_DEPTH)
  ) u_offset_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_offset_push),
      .i_data (i_offset[OFFSET_W-1:LANE_W]),
      .i_pop  (offset_pop),
      .o_data (offset_head),
      .o_empty(offset_empty),
      .o_full (o_offset_full),
      .o_level(offset_level)
  );

  // Check the byte enables
  assign keep_full = &i_s_tkeep;
  assign keep_contig = i_s_tkeep[0] & ~|(i_s_tkeep[BEAT_BYTES-1:1] & ~i_s_tkeep[BEAT_BYTES-2:0]);
  assign keep_count = lane_count(i_s_tkeep);

  // Drop the beats ahead of byte P
  assign s_fire = i_s_tvalid & s_tready_r;
  assign drop_now = in_active_r ? drop_r : offset_head;
  assign dropping = (drop_now != '0);
  assign keep_err_now = (in_active_r & keep_err_r) | (i_s_tlast ? ~keep_contig : ~keep_full);
  assign skid_push = s_fire & (~dropping | i_s_tlast);
  assign offset_pop = s_fire & ~in_active_r;

  // Build the token. A packet that ends in the dropped beats is short of P unless it fills
  // the last of them, and the merger adds the P mod 64 part from the zero count.
  always_comb begin
    token_in.first = ~started_r;
    token_in.last = i_s_tlast;
    token_in.err.runt = dropping & ~((drop_now == DROP_W'(1)) & keep_full);
    token_in.err.tkeep = keep_err_now;
    token_in.err.in_err = i_s_tuser;
    token_in.data = i_s_tdata;
    if (dropping) begin
      token_in.count = '0;
    end else if (!i_s_tlast) begin
      token_in.count = FULL_COUNT;
    end else if (keep_count == '0) begin
      token_in.count = COUNT_W'(1);
    end else begin
      token_in.count = keep_count;
    end
  end

  // Track the input packet
  always_comb begin
    in_active_nxt = in_active_r;
    drop_nxt = drop_r;
    started_nxt = started_r;
    keep_err_nxt = keep_err_r;
    if (s_fire) begin
      in_active_nxt = ~i_s_tlast;
      drop_nxt = dropping ? drop_now - 1'b1 : '0;
      started_nxt = ~i_s_tlast & (started_r | skid_push);
      keep_err_nxt = ~i_s_tlast & keep_err_now;
    end
  end

  // The next input beat survives the drop
  assign payload_pending = in_active_r & (drop_r == '0);

  // Register the stream ready from the next skid and offset levels
  always_comb begin
    skid_keep = skid_level_r - skid_pop;
    skid_level_nxt = skid_keep + SKID_LEVEL_W'(skid_push);
    offset_level_nxt = offset_level + OFFSET_LEVEL_W'(i_offset_push) - OFFSET_LEVEL_W'(offset_pop);
    s_tready_nxt = (skid_level_nxt < SKID_LEVEL_W'(SKID_DEPTH))
                   & (in_active_nxt | (offset_level_nxt != '0));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_tready_r <= 1'b0;
      in_active_r <= 1'b0;
      drop_r <= '0;
      started_r <= 1'b0;
      keep_err_r <= 1'b0;
      skid_level_r <= '0;
    end else begin
      s_tready_r <= s_tready_nxt;
      in_active_r <= in_active_nxt;
      drop_r <= drop_nxt;
      started_r <= started_nxt;
      keep_err_r <= keep_err_nxt;
      skid_level_r <= skid_level_nxt;
    end
  end

  // Shift the skid entries toward the head
  assign skid_shift = (skid_pop != '0) && (skid_keep == SKID_LEVEL_W'(1));
  assign skid_head_nxt = skid_shift ? skid_second_r : token_in;

  // Load the head on every pop and on a push into an empty skid, and the second entry on
  // every push, which keeps the tail arithmetic out of the clock enables. An entry that
  // stays empty after such a load is read only in lanes past the end of the packet.
  assign skid_head_load = (beat_fire & pop_head) | (skid_push & ~head_valid);
  assign skid_second_load = skid_push;

  // Gate the entry clocks with their loads
  gdp_clock_gate u_skid_head_gate (
      .i_clk        (i_clk),
      .i_enable     (skid_head_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (skid_head_clk)
  );

  gdp_clock_gate u_skid_second_gate (
      .i_clk        (i_clk),
      .i_enable     (skid_second_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (skid_second_clk)
  );

  always_ff @(posedge skid_head_clk) begin
    skid_head_r <= skid_head_nxt;
  end

  always_ff @(posedge skid_second_clk) begin
    skid_second_r <= token_in;
  end

  assign head = skid_head_r;
  assign second = skid_second_r;
  assign head_valid = (skid_level_r != '0);
  assign second_valid = (skid_level_r == SKID_LEVEL_W'(SKID_DEPTH));
  assign o_s_tready = s_tready_r & i_rst_n;

  // Take the packet control from the header beat while header beats remain
  assign hdr_phase = ~active_r | hdr_phase_r;
  assign ctrl = hdr_phase ? i_hdr.ctrl : ctrl_r;
  assign lane_offset = ctrl.offset[LANE_W-1:0];

  // Place the payload with d = H - (P mod 64)
  assign diff = {1'b0, ctrl.hdr_len} - DIFF_W'(lane_offset);
  assign direct = diff[DIFF_W-1];
  assign shift = diff[LANE_W-1:0];
  assign lead = active_r ? lead_r : (direct ? '0 : diff[HDR_LEN_W-1:LANE_W]);
  assign hdr_index = active_r ? hdr_index_r : '0;
  assign hdr_left = hdr_phase ? ctrl.hdr_len - {hdr_index, LANE_W'(0)} : '0;
  assign boundary = (lead == LEAD_W'(1)) && (hdr_left == BEAT_LEN);

  // Decide what the beat needs and whether it ends the packet
  always_comb begin
    beat_avail = 1'b0;
    beat_last  = 1'b0;
    pop_head   = 1'b0;
    pop_second = 1'b0;
    take_carry = 1'b0;
    tail_valid = 1'b0;
    tail_wrap  = 1'b0;
    tail_count = head.count;
    tail_err   = token_err(head.err, head.first, head.count, lane_offset);

    if (lead > LEAD_W'(1) || (lead == LEAD_W'(1) && !boundary)) begin
      beat_avail = 1'b1;
    end else if (boundary) begin
      // An empty payload shows as a zero-byte head token. A payload beat still
      // on its way counts as non-empty, which keeps the output running.
      beat_avail = head_valid | payload_pending;
      beat_last  = head_valid & head.last & (head.count == '0);
      pop_head   = beat_last;
    end else if (!direct) begin
      if (ended_r) begin
        beat_avail = 1'b1;
        tail_valid = 1'b1;
        tail_wrap  = 1'b1;
        tail_count = carry_count_r;
        tail_err   = carry_err_r;
      end else begin
        beat_avail = head_valid;
        pop_head   = 1'b1;
        take_carry = 1'b1;
        tail_valid = head.last;
      end
    end else begin
      beat_avail = head_valid & (head.last | second_valid);
      pop_head   = 1'b1;
      if (head.last) begin
        tail_valid = 1'b1;
        tail_wrap  = 1'b1;
      end else begin
        tail_valid = second.last;
        tail_count = second.count;
        tail_err   = token_err(second.err, second.first, second.count, lane_offset);
      end
    end

    if (tail_valid) begin
      beat_last  = tail_fits;
      pop_second = direct & ~head.last & tail_fits;
    end
  end

  // Find where the packet ends relative to this beat
  always_comb begin
    tail_sum = HDR_LEN_W'(tail_count) + HDR_LEN_W'(shift);
    if (!tail_wrap) begin
      tail_end = tail_sum;
    end else if (tail_sum > BEAT_LEN) begin
      tail_end = tail_sum - BEAT_LEN;
    end else begin
      tail_end = '0;
    end
    beat_end  = (tail_end > hdr_left) ? tail_end : hdr_left;
    tail_fits = (beat_end <= BEAT_LEN);
  end

  // Select the older and newer beats lane by lane, then rotate by the shift. With H below
  // P mod 64 a beat spans two skid entries, so both are read in place of the carry.
  assign older_lanes = ~({BEAT_BYTES{1'b1}} >> shift);
  assign older_data  = direct ? head.data : carry_data_r;
  assign newer_data  = direct ? second.data : head.data;

  for (genvar lane = 0; lane < BEAT_BYTES; lane++) begin : g_merge
    assign merged[8*lane+:8] = older_lanes[lane] ? older_data[8*lane+:8] : newer_data[8*lane+:8];
  end

  assign rotated[0] = merged;

  for (genvar stage = 0; stage < LANE_W; stage++) begin : g_rotate
    localparam int unsigned STEP = 8 * (1 << stage);
    assign rotated[stage+1] = shift[stage]
        ? {rotated[stage][BEAT_W-STEP-1:0], rotated[stage][BEAT_W-1-:STEP]}
        : rotated[stage];
  end

  // Lay the header over the leading lanes
  assign hdr_lanes = (hdr_left >= BEAT_LEN) ? '1 : ~({BEAT_BYTES{1'b1}} << hdr_left[LANE_W-1:0]);

  for (genvar lane = 0; lane < BEAT_BYTES; lane++) begin : g_lane
    assign beat_data[8*lane+:8] = hdr_lanes[lane] ? i_hdr.data[8*lane+:8] : rotated[LANE_W][8*lane+:8];
  end

  // Drive the beat
  always_comb begin
    o_beat.data  = beat_data;
    o_beat.last  = beat_last;
    o_beat.count = beat_last ? beat_end[COUNT_W-1:0] : FULL_COUNT;
    o_beat.err   = ctrl.err;
    if (beat_last) begin
      o_beat.err.runt   = ctrl.err.runt | tail_err.runt;
      o_beat.err.tkeep  = ctrl.err.tkeep | tail_err.tkeep;
      o_beat.err.in_err = ctrl.err.in_err | tail_err.in_err;
    end
  end

  assign o_beat_valid = (~hdr_phase | i_hdr_valid) & beat_avail;
  assign beat_fire = o_beat_valid & i_beat_ready;
  assign o_hdr_ready = beat_fire & hdr_phase;
  assign skid_pop = beat_fire ? SKID_LEVEL_W'(pop_head) + SKID_LEVEL_W'(pop_second) : '0;

  // Step the output packet state
  always_comb begin
    active_nxt = active_r;
    hdr_phase_nxt = hdr_phase_r;
    hdr_index_nxt = hdr_index_r;
    lead_nxt = lead_r;
    ended_nxt = ended_r;
    if (beat_fire) begin
      if (beat_last) begin
        active_nxt = 1'b0;
        hdr_phase_nxt = 1'b1;
        hdr_index_nxt = '0;
        lead_nxt = '0;
        ended_nxt = 1'b0;
      end else begin
        active_nxt = 1'b1;
        hdr_phase_nxt = hdr_phase & ~i_hdr.last;
        hdr_index_nxt = hdr_index + HDR_BEAT_W'(hdr_phase);
        lead_nxt = (lead != '0) ? lead - 1'b1 : '0;
        ended_nxt = ended_r | (take_carry & head.last);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      hdr_phase_r <= 1'b1;
      hdr_index_r <= '0;
      lead_r <= '0;
      ended_r <= 1'b0;
    end else begin
      active_r <= active_nxt;
      hdr_phase_r <= hdr_phase_nxt;
      hdr_index_r <= hdr_index_nxt;
      lead_r <= lead_nxt;
      ended_r <= ended_nxt;
    end
  end

  // Keep the packet control
  always_ff @(posedge i_clk) begin
    if (beat_fire && hdr_phase) begin
      ctrl_r <= i_hdr.ctrl;
    end
  end

  // Keep the last payload beat taken
  assign carry_load = beat_fire & take_carry;

  gdp_clock_gate u_carry_gate (
      .i_clk        (i_clk),
      .i_enable     (carry_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (carry_clk)
  );

  always_ff @(posedge carry_clk) begin
    carry_data_r  <= head.data;
    carry_count_r <= head.count;
    carry_err_r   <= token_err(head.err, head.first, head.count, lane_offset);
  end

  assign o_idle = offset_empty & ~in_active_r & (skid_level_r == '0) & ~active_r;

  // Assertions
`ifndef SYNTHESIS
  // Lanes past the count carry no data and may change while the beat waits
  logic [BEAT_W-1:0] beat_bytes;

  for (genvar lane = 0; lane < BEAT_BYTES; lane++) begin : g_beat_bytes
    assign beat_bytes[8*lane+:8] = (COUNT_W'(lane) < o_beat.count) ? o_beat.data[8*lane+:8] : '0;
  end

  property p_beat_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
        beat_bytes
    ) && $stable(
        o_beat.count
    ) && $stable(
        o_beat.last
    ) && $stable(
        o_beat.err
    );
  endproperty

  property p_hdr_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_hdr_valid && !o_hdr_ready |=> i_hdr_valid && $stable(
        i_hdr
    );
  endproperty

  property p_stream_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_s_tvalid && !o_s_tready |=> i_s_tvalid && $stable(
        i_s_tdata
    ) && $stable(
        i_s_tkeep
    ) && $stable(
        i_s_tlast
    ) && $stable(
        i_s_tuser
    );
  endproperty

  property p_full_beats;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !o_beat.last |-> o_beat.count == FULL_COUNT;
  endproperty

  property p_empty_packet_alone;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && o_beat.count == '0 |-> o_beat.last && !active_r;
  endproperty

  property p_hdr_within_packet;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_hdr_ready |-> hdr_index == '0 || {hdr_index, LANE_W'(0)} < ctrl.hdr_len;
  endproperty

  property p_hdr_last_matches;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_hdr_ready |-> i_hdr.last == (hdr_left <= BEAT_LEN) && i_hdr.first == !active_r;
  endproperty

  property p_hdr_done_at_end;
    @(posedge i_clk) disable iff (!i_rst_n) beat_fire && beat_last && hdr_phase |-> i_hdr.last;
  endproperty

  property p_wrapped_tail_fits;
    @(posedge i_clk) disable iff (!i_rst_n) o_beat_valid && tail_wrap |-> tail_fits;
  endproperty

  property p_skid_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) skid_push |-> skid_keep < SKID_LEVEL_W'(SKID_DEPTH);
  endproperty

  property p_skid_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) skid_pop <= skid_level_r;
  endproperty

  property p_ready_has_space;
    @(posedge i_clk) disable iff (!i_rst_n) o_s_tready |-> skid_level_r < SKID_LEVEL_W'(SKID_DEPTH);
  endproperty

  property p_first_beat_has_offset;
    @(posedge i_clk) disable iff (!i_rst_n) o_s_tready && !in_active_r |-> !offset_empty;
  endproperty

  property p_offset_push_not_full;
    @(posedge i_clk) disable iff (!i_rst_n) i_offset_push |-> !o_offset_full;
  endproperty

  a_beat_stable :
  assert property (p_beat_stable);
  a_hdr_stable :
  assert property (p_hdr_stable);
  a_stream_stable :
  assert property (p_stream_stable);
  a_full_beats :
  assert property (p_full_beats);
  a_empty_packet_alone :
  assert property (p_empty_packet_alone);
  a_hdr_within_packet :
  assert property (p_hdr_within_packet);
  a_hdr_last_matches :
  assert property (p_hdr_last_matches);
  a_hdr_done_at_end :
  assert property (p_hdr_done_at_end);
  a_wrapped_tail_fits :
  assert property (p_wrapped_tail_fits);
  a_skid_no_overflow :
  assert property (p_skid_no_overflow);
  a_skid_no_underflow :
  assert property (p_skid_no_underflow);
  a_ready_has_space :
  assert property (p_ready_has_space);
  a_first_beat_has_offset :
  assert property (p_first_beat_has_offset);
  a_offset_push_not_full :
  assert property (p_offset_push_not_full);
`endif

endmodule
