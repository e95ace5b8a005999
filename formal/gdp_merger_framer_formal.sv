// Payload merger and output framer proof harness

module gdp_merger_framer_formal
  import gdp_pkg::*;
#(
    parameter int unsigned QUEUE = 2,
    parameter int unsigned MAX_BEATS = 3,
    parameter int unsigned LEN_W = 10,
    parameter int unsigned READY_GAP = 3,
    parameter int unsigned OUT_BOUND = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Offset push with the packet's header length and PHV causes
    input logic                 i_offset_push,
    input logic [          7:0] i_offset,
    input logic [HDR_LEN_W-1:0] i_hdr_len,
    input err_t                 i_hdr_err,

    // Header beat valid
    input logic i_hdr_valid,

    // Payload stream
    input logic                  i_s_tvalid,
    input logic [BEAT_BYTES-1:0] i_s_tkeep,
    input logic [    LANE_W-1:0] i_s_last_lanes,
    input logic                  i_s_tlast,
    input logic                  i_s_tuser,

    // Sink
    input logic i_m_tready,

    // Watched packet
    input logic i_pick
);

  localparam int unsigned QUEUE_W = $clog2(QUEUE + 1);
  localparam int unsigned BEAT_INDEX_W = $clog2(MAX_BEATS);
  localparam err_t PHV_CAUSES = '{
      hdr_over: 1'b1,
      udp_zero: 1'b1,
      len_wrap: 1'b1,
      no_prog: 1'b1,
      default: 1'b0
  };

  // Packet that the offset push announces
  typedef struct packed {
    logic [7:0]           offset;
    logic [HDR_LEN_W-1:0] hdr_len;
    err_t                 err;
  } packet_t;

  logic                          started_r = 1'b0;
  logic         [ MAX_LEN_W-1:0] max_len_r;
  logic         [   QUEUE_W-1:0] level_r;
  packet_t                       queue_r          [QUEUE];
  logic         [HDR_BEAT_W-1:0] hdr_index_r;
  logic         [HDR_BEAT_W-1:0] hdr_beats;
  logic                          hdr_wait_r;
  logic                          s_wait_r;
  logic         [BEAT_BYTES-1:0] s_tkeep_r;
  logic                          s_tlast_r;
  logic                          s_tuser_r;
  logic         [BEAT_INDEX_W:0] s_index_r;
  hdr_beat_t                     hdr;
  logic         [    BEAT_W-1:0] s_tdata;
  logic         [BEAT_BYTES-1:0] s_tkeep;
  logic         [    BEAT_W-1:0] hdr_data;

  // Unit outputs
  logic                          offset_full;
  logic                          s_tready;
  logic                          hdr_ready;
  logic                          beat_valid;
  out_beat_t                     beat;
  logic                          beat_ready;
  logic                          merger_idle;
  logic                          m_tvalid;
  logic         [    BEAT_W-1:0] m_tdata;
  logic         [BEAT_BYTES-1:0] m_tkeep;
  logic                          m_tlast;
  logic                          m_tuser;
  frame_event_t                  frame_event;
  logic                          framer_idle;

  // Observer outputs
  logic         [           4:0] quiet;
  logic                          mid_open;
  logic                          out_open;
  logic                          watching;
  logic         [           7:0] offset;
  logic                          header_seen;
  logic                          header_start;
  logic         [ HDR_LEN_W-1:0] hdr_len;
  logic                          in_done;
  logic                          mid_done;
  logic                          out_done;
  logic         [     LEN_W-1:0] in_bytes;
  logic         [     LEN_W-1:0] mid_bytes;
  logic         [     LEN_W-1:0] out_bytes;
  logic         [     LEN_W-1:0] mid_expect;
  logic         [     LEN_W-1:0] out_expect;
  logic                          out_active;
  logic                          hdr_mine;
  logic         [HDR_BEAT_W-1:0] hdr_index;
  logic                          in_mine;
  logic         [     LEN_W-1:0] mark_payload_r;
  logic         [ HDR_LEN_W-1:0] mark_header_r;
  logic                          payload_check;
  logic                          payload_taken;
  logic         [           7:0] payload_seen;
  logic         [           7:0] payload_byte;
  logic                          header_check;
  logic                          header_taken;
  logic         [           7:0] header_seen_byte;
  logic         [           7:0] header_byte;

  gdp_payload_merger u_merger (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_enable(1'b0),
      .i_offset_push(i_offset_push),
      .i_offset     (i_offset),
      .o_offset_full(offset_full),
      .i_s_tvalid   (i_s_tvalid),
      .o_s_tready   (s_tready),
      .i_s_tdata    (s_tdata),
      .i_s_tkeep    (s_tkeep),
      .i_s_tlast    (i_s_tlast),
      .i_s_tuser    (i_s_tuser),
      .i_hdr_valid  (i_hdr_valid),
      .i_hdr        (hdr),
      .o_hdr_ready  (hdr_ready),
      .o_beat_valid (beat_valid),
      .o_beat       (beat),
      .i_beat_ready (beat_ready),
      .o_idle       (merger_idle)
  );

  gdp_out_framer u_framer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_enable(1'b0),
      .i_max_len    (max_len_r),
      .i_beat_valid (beat_valid),
      .i_beat       (beat),
      .o_beat_ready (beat_ready),
      .o_m_tvalid   (m_tvalid),
      .i_m_tready   (i_m_tready),
      .o_m_tdata    (m_tdata),
      .o_m_tkeep    (m_tkeep),
      .o_m_tlast    (m_tlast),
      .o_m_tuser    (m_tuser),
      .o_event      (frame_event),
      .o_idle       (framer_idle)
  );

  gdp_merger_framer_track #(
      .LEN_W(LEN_W),
      .OPEN_W(4),
      .READY_GAP(READY_GAP)
  ) u_track (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_max_len         (max_len_r),
      .i_offset_push     (i_offset_push),
      .i_offset          (i_offset),
      .i_pick            (i_pick),
      .i_payload_skip    ('0),
      .i_header_pos      ('0),
      .i_hdr_valid       (i_hdr_valid),
      .i_hdr             (hdr),
      .i_hdr_ready       (hdr_ready),
      .i_s_tvalid        (i_s_tvalid),
      .i_s_tready        (s_tready),
      .i_s_tdata         (s_tdata),
      .i_s_tkeep         (s_tkeep),
      .i_s_tlast         (i_s_tlast),
      .i_beat_valid      (beat_valid),
      .i_beat            (beat),
      .i_beat_ready      (beat_ready),
      .i_m_tvalid        (m_tvalid),
      .i_m_tready        (i_m_tready),
      .i_m_tdata         (m_tdata),
      .i_m_tkeep         (m_tkeep),
      .i_m_tlast         (m_tlast),
      .i_drop            (frame_event.drop),
      .o_quiet           (quiet),
      .o_mid_open        (mid_open),
      .o_out_open        (out_open),
      .o_watching        (watching),
      .o_offset          (offset),
      .o_header_seen     (header_seen),
      .o_header_start    (header_start),
      .o_hdr_len         (hdr_len),
      .o_in_done         (in_done),
      .o_mid_done        (mid_done),
      .o_out_done        (out_done),
      .o_in_bytes        (in_bytes),
      .o_mid_bytes       (mid_bytes),
      .o_out_bytes       (out_bytes),
      .o_mid_expect      (mid_expect),
      .o_out_expect      (out_expect),
      .o_out_active      (out_active),
      .o_hdr_mine        (hdr_mine),
      .o_hdr_index       (hdr_index),
      .o_in_mine         (in_mine),
      .o_payload_check   (payload_check),
      .o_payload_taken   (payload_taken),
      .o_payload_seen    (payload_seen),
      .o_payload_byte    (payload_byte),
      .o_header_check    (header_check),
      .o_header_taken    (header_taken),
      .o_header_seen_byte(header_seen_byte),
      .o_header_byte     (header_byte)
  );

  // Hold one frame limit for the whole run
  always_ff @(posedge i_clk) begin
    max_len_r <= max_len_r;
  end

  // Keep the announced packets until their last header beat is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
    end else begin
      level_r <= level_r + QUEUE_W'(i_offset_push) - QUEUE_W'(i_hdr_valid && hdr_ready && hdr.last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hdr_valid && hdr_ready && hdr.last) begin
      for (int unsigned entry = 0; entry + 1 < QUEUE; entry++) begin
        queue_r[entry] <= queue_r[entry+1];
      end
    end
    if (i_offset_push) begin
      queue_r[QUEUE_W'(level_r)-QUEUE_W'(i_hdr_valid&&hdr_ready&&hdr.last)] <= '{
          offset: i_offset,
          hdr_len: i_hdr_len,
          err: i_hdr_err & PHV_CAUSES
      };
    end
  end

  // Mark one payload byte and one header byte of the watched packet in bit 0 and clear every
  // other bit. The placement check then needs one bit per lane in the solver.
  always_ff @(posedge i_clk) begin
    mark_payload_r <= mark_payload_r;
    mark_header_r  <= mark_header_r;
  end

  for (genvar lane = 0; lane < BEAT_BYTES; lane++) begin : g_mark
    assign s_tdata[8*lane+:8] = {
      7'd0, in_mine && {in_bytes[LEN_W-1:LANE_W], LANE_W'(lane)} == mark_payload_r
    };
    assign hdr_data[8*lane+:8] = {7'd0, hdr_mine && {hdr_index, LANE_W'(lane)} == mark_header_r};
  end

  // Give a last beat lanes 0 to n - 1. Other beats may carry any byte enables.
  assign s_tkeep = i_s_tlast ? ~({BEAT_BYTES{1'b1}} << (7'(i_s_last_lanes) + 7'd1)) : i_s_tkeep;

  // Present the header beats of the oldest packet
  assign hdr_beats = (queue_r[0].hdr_len == '0) ? HDR_BEAT_W'(1)
      : HDR_BEAT_W'(({1'b0, queue_r[0].hdr_len} + 9'd63) >> LANE_W);

  always_comb begin
    hdr.ctrl.err = queue_r[0].err;
    hdr.ctrl.offset = queue_r[0].offset;
    hdr.ctrl.hdr_len = queue_r[0].hdr_len;
    hdr.first = (hdr_index_r == '0);
    hdr.last = (hdr_index_r == hdr_beats - 1'b1);
    hdr.data = hdr_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_index_r <= '0;
    end else if (i_hdr_valid && hdr_ready) begin
      hdr_index_r <= hdr.last ? '0 : hdr_index_r + 1'b1;
    end
  end

  // Remember what waits on each port
  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    hdr_wait_r <= i_rst_n & i_hdr_valid & ~hdr_ready;
    s_wait_r   <= i_rst_n & i_s_tvalid & ~s_tready;
    s_tkeep_r  <= s_tkeep;
    s_tlast_r  <= i_s_tlast;
    s_tuser_r  <= i_s_tuser;
  end

  // Count the beats of the input packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_index_r <= '0;
    end else if (i_s_tvalid && s_tready) begin
      s_index_r <= i_s_tlast ? '0 : s_index_r + 1'b1;
    end
  end

  // Neighbour rules, and the reductions that keep the proof small
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    m_max_len_floor : assume (max_len_r >= MAX_LEN_W'(MAX_LEN_MIN));
    if (!i_rst_n) begin
      m_no_push_in_reset : assume (!i_offset_push);
    end
    if (i_rst_n) begin
      m_push_room : assume (!i_offset_push || level_r < QUEUE_W'(QUEUE));
      m_hdr_len : assume (i_hdr_len <= HDR_LEN_W'(MAX_HDR_BYTES));
      m_hdr_after_push : assume (!i_hdr_valid || level_r != '0);
      m_short_packets :
      assume (!i_s_tvalid || i_s_tlast || s_index_r < (BEAT_INDEX_W + 1)'(MAX_BEATS - 1));
    end
    if (started_r && i_rst_n && hdr_wait_r) begin
      m_hdr_held : assume (i_hdr_valid);
    end
    if (started_r && i_rst_n && s_wait_r) begin
      m_stream_held :
      assume (i_s_tvalid && s_tkeep == s_tkeep_r && i_s_tlast == s_tlast_r
          && i_s_tuser == s_tuser_r);
    end
  end

`ifdef GDP_FORMAL_PROGRESS
  // A beat leaves the merger or the block, or an empty packet is dropped, within OUT_BOUND
  // cycles in which both sources offer and the sink was ready lately
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_out_progress : assert (quiet < 5'(OUT_BOUND));
    end
  end
`elsif GDP_FORMAL_DATA
  logic [BEAT_BYTES-1:0] payload_lane_ok;
  logic [BEAT_BYTES-1:0] header_lane_ok;

  // Keep lane offsets and last-beat byte counts on multiples of 16 so the solver reaches depth
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      m_coarse_lanes :
      assume (i_offset[3:0] == '0 && i_hdr_len[3:0] == '0 && i_s_last_lanes[3:0] == 4'hf);
    end
  end

  // Find the marked bytes among the lanes of a watched output beat
  for (genvar lane = 0; lane < BEAT_BYTES; lane++) begin : g_lane_check
    logic [LEN_W-1:0] position;
    logic [LEN_W-1:0] source;

    assign position = out_bytes + LEN_W'(lane);
    assign source = LEN_W'(offset) + position - LEN_W'(hdr_len);
    assign header_lane_ok[lane] = !m_tkeep[lane] || position >= LEN_W'(hdr_len)
        || m_tdata[8*lane] == (position == LEN_W'(mark_header_r));
    assign payload_lane_ok[lane] = !m_tkeep[lane] || position < LEN_W'(hdr_len)
        || m_tdata[8*lane] == (source == mark_payload_r);
  end

  // Every byte of the watched packet comes from its own place in the header or payload
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_payload_byte : assert (!out_active || &payload_lane_ok);
      a_header_byte : assert (!out_active || &header_lane_ok);
    end
  end
`else
  // Lengths and beat shapes
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_offset_pairs : assert (!header_start || hdr.ctrl.offset == offset);
      a_merger_bytes : assert (!(watching && in_done && mid_done) || mid_bytes == mid_expect);
      a_frame_bytes :
      assert (!(watching && in_done && mid_done && out_done) || out_bytes == out_expect);
      a_full_beats : assert (!(m_tvalid && !m_tlast) || &m_tkeep);
      a_empty_alone : assert (!(beat_valid && beat.last && beat.count == '0) || !mid_open);
      a_drop_alone : assert (!frame_event.drop || !out_open);
      a_last_keep :
      assert (!(m_tvalid && m_tlast) || (m_tkeep[0] && (m_tkeep & (m_tkeep + 64'd1)) == 64'd0));
    end
  end

  // Reach a checked packet, a packet cut at MAX_LEN and a dropped one
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      c_packet_checked : cover (watching && in_done && mid_done && out_done && out_bytes > 10'd64);
      c_packet_cut : cover (watching && in_done && mid_done && out_done && out_bytes < mid_bytes);
      c_packet_dropped : cover (watching && frame_event.drop);
    end
  end
`endif

endmodule
