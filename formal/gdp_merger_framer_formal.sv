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
  localparam int unsigned QUEUE_INDEX_W = $clog2(QUEUE);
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

  // Name the unit state that the induction lemmas tie together
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(BEAT_BYTES);

  logic [      1:0] skid_level;
  logic             head_valid;
  logic             second_valid;
  logic             newest_last;
  logic             active;
  logic             hdr_phase_r;
  logic             ended;
  logic             direct;
  logic [      5:0] shift;
  logic [      1:0] lead_full;
  logic [      1:0] fill;
  logic             rd_ptr;
  logic             older_valid  [2];
  logic [      3:0] skid_lasts;
  logic [QUEUE-1:0] queue_len_ok;

  assign skid_level = u_merger.skid_level_r;
  assign head_valid = (skid_level != 2'd0);
  assign second_valid = (skid_level == 2'd2);
  assign newest_last = second_valid ? u_merger.skid_second_r.last : u_merger.skid_head_r.last;
  assign active = u_merger.active_r;
  assign hdr_phase_r = u_merger.hdr_phase_r;
  assign ended = u_merger.ended_r;
  assign direct = u_merger.direct;
  assign shift = u_merger.shift;
  assign lead_full = direct ? 2'd0 : u_merger.diff[7:6];
  assign skid_lasts = 4'(head_valid && u_merger.skid_head_r.last)
      + 4'(second_valid && u_merger.skid_second_r.last);
  assign fill = u_framer.fill_r;
  assign rd_ptr = u_framer.rd_ptr_r;

  for (genvar entry = 0; entry < QUEUE; entry++) begin : g_queue_len
    assign queue_len_ok[entry] = (QUEUE_W'(entry) >= level_r)
        || (queue_r[entry].hdr_len <= HDR_LEN_W'(MAX_HDR_BYTES));
  end

  for (genvar index = 0; index < 2; index++) begin : g_entry_valid
    assign older_valid[index] = (fill == 2'd2) || (fill == 2'd1 && rd_ptr == 1'(index));
  end

  // Follow the watched packet through the merger in beats and skid tokens
  logic [HDR_LEN_W-1:0] watch_hdr_len;
  logic [          8:0] watch_diff;
  logic                 watch_direct;
  logic [          1:0] watch_lead;
  logic [          1:0] watch_drop;
  logic                 header_done;
  logic                 header_busy;
  logic                 on_mid;
  logic [          4:0] in_beats;
  logic [          4:0] tokens_in;
  logic [          4:0] mid_beats;
  logic [          4:0] tokens_out;
  logic [          4:0] tokens_held;
  logic [          1:0] tokens_ahead;
  logic [  COUNT_W-1:0] last_count;
  logic [          1:0] drop_left;
  logic [          3:0] fifo_index;
  logic                 watch_first;
  logic                 watch_last;
  logic [  COUNT_W-1:0] watch_count;
  logic                 next_first;
  logic                 next_last;
  logic [  COUNT_W-1:0] next_count;
  logic [          3:0] framer_lasts;
  logic                 head_watched;
  logic                 second_watched;
  logic [         10:0] framer_bytes;
  logic [         10:0] frame_limit;
  logic [          3:0] lasts_ahead;
  logic                 discard_ahead;

  assign watch_hdr_len = u_track.header_seen_r ? u_track.hdr_len_r
      : queue_r[u_track.hdr_ahead_r[QUEUE_INDEX_W-1:0]].hdr_len;
  assign watch_diff = {1'b0, watch_hdr_len} - 9'(offset[5:0]);
  assign watch_direct = watch_diff[8];
  assign watch_lead = watch_direct ? 2'd0 : watch_diff[7:6];
  assign watch_drop = offset[7:6];
  assign header_done = u_track.header_seen_r && u_track.hdr_index_r == '0;
  assign header_busy = u_track.header_seen_r && u_track.hdr_index_r != '0;
  assign on_mid = watching && !mid_done && u_track.mid_ahead_r == '0 && active;

  assign in_beats = 5'((11'(in_bytes) + 11'd63) >> 6);
  assign tokens_in = (in_beats > 5'(watch_drop)) ? in_beats - 5'(watch_drop) : 5'(in_done);
  assign mid_beats = 5'(mid_bytes >> 6);
  assign tokens_out = (on_mid && mid_beats > 5'(watch_lead)) ? mid_beats - 5'(watch_lead) : '0;
  assign tokens_held = tokens_in - tokens_out;
  assign tokens_ahead = (u_track.mid_ahead_r == '0) ? 2'd0 : 2'(u_track.mid_ahead_r - 4'(ended));
  assign last_count = (in_beats > 5'(watch_drop))
      ? COUNT_W'(in_bytes - {in_beats - 5'd1, 6'd0}) : '0;
  assign drop_left = (in_beats < 5'(watch_drop)) ? watch_drop - 2'(in_beats) : '0;
  assign fifo_index = 4'(u_track.in_ahead_r) - 4'(u_merger.in_active_r);

  // Pick the first skid token of the watched packet and the one behind it
  assign watch_first = (tokens_ahead == '0) ? u_merger.skid_head_r.first
      : u_merger.skid_second_r.first;
  assign watch_last = (tokens_ahead == '0) ? u_merger.skid_head_r.last
      : u_merger.skid_second_r.last;
  assign watch_count = (tokens_ahead == '0) ? u_merger.skid_head_r.count
      : u_merger.skid_second_r.count;
  assign next_first = u_merger.skid_second_r.first;
  assign next_last = u_merger.skid_second_r.last;
  assign next_count = u_merger.skid_second_r.count;

  // Count the framer entries that end a packet and those of the watched packet
  assign framer_lasts = 4'(older_valid[0] && u_framer.entries[0].last)
      + 4'(older_valid[1] && u_framer.entries[1].last);
  assign head_watched = watching && !out_done && fill != '0 && u_track.out_ahead_r == '0;
  assign second_watched = watching && !out_done && fill == 2'd2
      && u_track.out_ahead_r == (u_framer.head.last ? 4'd1 : 4'd0);
  assign lasts_ahead = 4'(fill != '0 && u_framer.head.last && !head_watched)
      + 4'(fill == 2'd2 && u_framer.entries[!rd_ptr].last && !head_watched && !second_watched);
  assign discard_ahead = u_framer.discard_r && !u_track.mid_seen_r;
  assign framer_bytes = 11'(out_bytes) + (head_watched ? 11'(u_framer.head.count) : '0)
      + (second_watched ? 11'(u_framer.entries[!rd_ptr].count) : '0);
  assign frame_limit = (15'(mid_bytes) > 15'(max_len_r)) ? 11'(max_len_r) : 11'(mid_bytes);

  // Check the induction lemmas
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // Header source and tracker
      a_level_range : assert (level_r <= QUEUE_W'(QUEUE));
      a_hdr_open : assert (u_track.hdr_open_r == 4'(level_r));
      a_queue_len : assert (&queue_len_ok);
      a_hdr_index_range : assert (level_r == '0 ? hdr_index_r == '0 : hdr_index_r < hdr_beats);
      a_watch_queue :
      assert (!watching || u_track.header_seen_r
          || (4'(u_track.hdr_ahead_r) < 4'(level_r)
          && queue_r[u_track.hdr_ahead_r[QUEUE_INDEX_W-1:0]].offset == offset));

      // Open packets on each side
      a_in_open :
      assert (5'(u_track.in_open_r) == u_merger.offset_level + 5'(u_merger.in_active_r));
      a_mid_open_count : assert (u_track.mid_open_r == 4'(level_r) + 4'(active && !hdr_phase_r));
      a_mid_in_open : assert (u_track.mid_open_r == u_track.in_open_r + skid_lasts + 4'(ended));

      // Merger phase against the header source
      a_idle_state :
      assert (active || (hdr_phase_r && u_merger.lead_r == '0 && u_merger.hdr_index_r == '0
          && !ended && hdr_index_r == '0));
      a_hdr_phase :
      assert (!(active && hdr_phase_r) || (level_r != '0 && u_merger.ctrl_r == hdr.ctrl
          && u_merger.hdr_index_r == hdr_index_r && hdr_index_r != '0));
      a_hdr_done :
      assert (!(active && !hdr_phase_r) || (hdr_index_r == '0 && u_merger.lead_r == '0));
      a_lead :
      assert (!(active && hdr_phase_r) || (u_merger.lead_r == '0
          ? hdr_index_r >= lead_full : 3'(u_merger.lead_r) + 3'(hdr_index_r) == 3'(lead_full)));
      a_ended :
      assert (!ended || (active && !direct && u_merger.lead_r == '0 && u_merger.carry_count_r <= FULL_COUNT
          && (hdr_phase_r || 8'(u_merger.carry_count_r) + 8'(shift) > 8'd64)));
      a_direct :
      assert (!(active && direct) || (head_valid && !u_merger.skid_head_r.first
          && (!u_merger.skid_head_r.last
          || 8'(u_merger.skid_head_r.count) + 8'(shift) > 8'd64)));
      a_payload_head :
      assert (!(active && !direct && !ended && u_merger.lead_r == '0 && !hdr_phase_r)
          || (head_valid ? u_merger.skid_head_r.count != '0
          : u_merger.in_active_r && u_merger.drop_r == '0));

      // Watched packet on the header side
      a_watch_header :
      assert (!watching || !u_track.header_seen_r || (u_track.hdr_ahead_r == '0
          && u_track.hdr_len_r <= 8'd192 && (!header_busy || (level_r != '0
          && queue_r[0].hdr_len == u_track.hdr_len_r && queue_r[0].offset == offset
          && hdr_index_r == u_track.hdr_index_r))));
      a_watch_unseen : assert (!watching || u_track.header_seen_r || u_track.hdr_index_r == '0);

      // Watched packet against the open packets of each side
      a_watch_mid_seq : assert (!watching || mid_done || u_track.mid_ahead_r < u_track.mid_open_r);
      a_watch_in_seq :
      assert (!watching || in_done || (u_track.in_ahead_r < u_track.in_open_r
          && (mid_done || u_track.mid_ahead_r == u_track.in_ahead_r + skid_lasts + 4'(ended))));
      a_watch_in_done :
      assert (!watching || !in_done || mid_done || (u_track.in_ahead_r == '0
          && u_track.mid_ahead_r < skid_lasts + 4'(ended)));
      a_watch_hdr_seq :
      assert (!watching || mid_done || ((header_done == (u_track.mid_ahead_r == '0 && active
          && !hdr_phase_r)) && (header_busy == (u_track.mid_ahead_r == '0 && active
          && hdr_phase_r)) && (u_track.header_seen_r
          || u_track.hdr_ahead_r == u_track.mid_ahead_r - 4'(active && !hdr_phase_r))));
      a_watch_done :
      assert (!watching || ((!mid_done || (in_done && header_done && u_track.mid_seen_r
          && u_track.mid_ahead_r == '0)) && (!in_done || u_track.in_ahead_r == '0)
          && (!out_done || u_track.out_ahead_r == '0)));

      // Watched packet on the input side
      a_watch_in :
      assert (!watching || (in_bytes <= LEN_W'(64 * MAX_BEATS) && (in_done || (in_bytes[5:0] == '0 && (u_track.in_ahead_r == '0
          ? (u_merger.in_active_r == (in_bytes != '0)
          && in_bytes == {s_index_r[BEAT_INDEX_W-1:0], 6'd0}
          && (u_merger.in_active_r ? u_merger.drop_r == drop_left
          && u_merger.started_r == (in_beats > 5'(watch_drop))
          : !u_merger.offset_empty
          && u_merger.u_offset_queue.mem_r[u_merger.u_offset_queue.rd_addr_r] == watch_drop))
          : (in_bytes == '0 && 5'(fifo_index) < u_merger.offset_level
          && u_merger.u_offset_queue.mem_r[u_merger.u_offset_queue.rd_addr_r + fifo_index]
          == watch_drop))))));

      // Watched packet on the merger output
      a_watch_mid :
      assert (!watching || mid_done || (on_mid ? (u_track.mid_seen_r && mid_bytes[5:0] == '0
          && mid_beats != '0 && (hdr_phase_r ? mid_beats == 5'(u_merger.hdr_index_r)
          : 11'(mid_bytes) >= 11'(u_track.hdr_len_r))
          && (u_merger.lead_r != '0 || mid_beats >= 5'(watch_lead))
          && (hdr_phase_r || (u_merger.ctrl_r.hdr_len == u_track.hdr_len_r
          && u_merger.ctrl_r.offset == offset)) && tokens_out <= tokens_in)
          : (mid_bytes == '0 && !u_track.mid_seen_r)));
      a_watch_carry :
      assert (!on_mid || (ended == (tokens_out != '0 && tokens_out == tokens_in && in_done)
          && (watch_direct || tokens_out == '0
          || u_merger.carry_count_r == (ended ? last_count : FULL_COUNT))));
      a_watch_skid :
      assert (!watching || mid_done || in_done || u_track.mid_ahead_r != '0
          || 5'(skid_level) == tokens_held);
      a_watch_tokens :
      assert (!watching || mid_done || tokens_held == '0 || (on_mid && ended)
          || (5'(tokens_ahead) + tokens_held <= 5'(skid_level)
          && (in_done || 5'(skid_level) == 5'(tokens_ahead) + tokens_held)
          && watch_first == (tokens_out == '0)
          && watch_last == (tokens_held == 5'd1 && in_done)
          && watch_count == ((tokens_held == 5'd1 && in_done) ? last_count : FULL_COUNT)
          && (tokens_held != 5'd2 || (!next_first && next_last == in_done
          && next_count == (in_done ? last_count : FULL_COUNT)))));

      // Watched packet on the framer and the output
      a_out_open_count :
      assert (u_track.out_open_r + 4'(u_framer.discard_r) == u_track.mid_open_r + framer_lasts);
      a_watch_limit : assert (!watching || !u_track.mid_seen_r || u_track.max_len_r == max_len_r);
      a_watch_intake :
      assert (!watching || !u_track.mid_seen_r || mid_done || (!u_framer.first_r
          && u_framer.discard_r == (15'(mid_bytes) >= 15'(max_len_r))
          && (u_framer.discard_r || 15'(u_framer.room_r) == 15'(max_len_r) - 15'(mid_bytes))));
      a_watch_out_seq :
      assert (!watching || out_done || (u_track.out_ahead_r + 4'(discard_ahead)
          == u_track.mid_ahead_r + lasts_ahead && out_bytes[5:0] == '0
          && (u_track.out_ahead_r == '0 || out_bytes == '0)));
      a_watch_entries :
      assert (!watching || u_track.mid_seen_r || (!head_watched && !second_watched));
      a_watch_last_entry :
      assert (!watching || out_done || ((mid_done || (u_track.mid_seen_r && u_framer.discard_r))
          == ((head_watched && u_framer.head.last)
          || (second_watched && u_framer.entries[!rd_ptr].last))));
      a_watch_frame :
      assert (!watching || (out_done ? u_track.mid_seen_r
          && (mid_done || 15'(mid_bytes) >= 15'(max_len_r))
          && out_bytes == frame_limit[LEN_W-1:0] && framer_bytes == 11'(out_bytes)
          : framer_bytes == frame_limit));

      // Skid tokens
      a_skid_level : assert (skid_level <= 2'd2);
      a_skid_head :
      assert (!head_valid || (u_merger.skid_head_r.count <= FULL_COUNT
          && (u_merger.skid_head_r.last || u_merger.skid_head_r.count == FULL_COUNT)
          && (u_merger.skid_head_r.count != '0 || u_merger.skid_head_r.first)));
      a_skid_second :
      assert (!second_valid || (u_merger.skid_second_r.count <= FULL_COUNT
          && (u_merger.skid_second_r.last || u_merger.skid_second_r.count == FULL_COUNT)
          && (u_merger.skid_second_r.count != '0 || u_merger.skid_second_r.first)
          && u_merger.skid_second_r.first == u_merger.skid_head_r.last));
      a_skid_newest :
      assert (!head_valid || (newest_last ? !u_merger.started_r
          : u_merger.started_r && u_merger.in_active_r && u_merger.drop_r == '0));
      a_input_started :
      assert (u_merger.in_active_r ? u_merger.drop_r == '0 || !u_merger.started_r
          : !u_merger.started_r);
      a_input_beats :
      assert (s_index_r < (BEAT_INDEX_W + 1)'(MAX_BEATS)
          && (s_index_r != '0) == u_merger.in_active_r);
      a_stream_ready :
      assert (u_merger.s_tready_r == (skid_level < 2'd2
          && (u_merger.in_active_r || !u_merger.offset_empty)));
      a_offset_queue :
      assert (u_merger.offset_level <= 5'(level_r)
          && u_merger.u_offset_queue.empty_r == (u_merger.offset_level == '0)
          && u_merger.u_offset_queue.full_r == (u_merger.offset_level == 5'd16)
          && u_merger.u_offset_queue.wr_addr_r
          == u_merger.u_offset_queue.rd_addr_r + 4'(u_merger.offset_level));

      // Framer against the merger
      a_first_active : assert (u_framer.first_r == !active);
      a_mid_open : assert (u_track.mid_open_beat_r == active);
      a_fill :
      assert (fill <= 2'd2 && u_framer.wr_ptr_r == (rd_ptr ^ (fill == 2'd1))
          && u_framer.tvalid_r == (fill != '0 && !u_framer.head.drop));
      a_room :
      assert ((u_framer.first_r || u_framer.discard_r || u_framer.room_r != '0)
          && !(u_framer.first_r && u_framer.discard_r));
      a_entry_0 :
      assert (!older_valid[0] || (u_framer.entries[0].count <= FULL_COUNT
          && (u_framer.entries[0].last || (u_framer.entries[0].count == FULL_COUNT
          && !u_framer.entries[0].drop))
          && (u_framer.entries[0].drop == (u_framer.entries[0].count == '0))
          && (!u_framer.entries[0].drop || u_framer.entries[0].last)));
      a_entry_1 :
      assert (!older_valid[1] || (u_framer.entries[1].count <= FULL_COUNT
          && (u_framer.entries[1].last || (u_framer.entries[1].count == FULL_COUNT
          && !u_framer.entries[1].drop))
          && (u_framer.entries[1].drop == (u_framer.entries[1].count == '0))
          && (!u_framer.entries[1].drop || u_framer.entries[1].last)));
      a_entry_order :
      assert (fill != 2'd2 || u_framer.entries[rd_ptr].last || !u_framer.entries[!rd_ptr].drop);
      a_entry_newest :
      assert (fill == '0 || (u_framer.entries[!u_framer.wr_ptr_r].last
          ? u_framer.first_r || u_framer.discard_r : !u_framer.first_r && !u_framer.discard_r));
      a_entry_cut :
      assert (!u_framer.discard_r || fill == '0 || u_framer.entries[!u_framer.wr_ptr_r].err.trunc);
      a_out_open :
      assert (!u_track.out_open_beat_r || (fill == '0 ? !u_framer.first_r && !u_framer.discard_r
          : !u_framer.head.drop));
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
