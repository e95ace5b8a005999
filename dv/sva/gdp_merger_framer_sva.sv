// Merger and framer assertions

module gdp_merger_framer_sva
  import gdp_pkg::*;
#(
    parameter int unsigned LEN_W     = 16,
    parameter int unsigned READY_GAP = 3,
    parameter int unsigned OUT_BOUND = 8
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic      [ MAX_LEN_W-1:0] i_max_len,
    input logic                       i_offset_push,
    input logic      [           7:0] i_offset,
    input logic                       i_hdr_valid,
    input hdr_beat_t                  i_hdr,
    input logic                       i_hdr_ready,
    input logic                       i_s_tvalid,
    input logic                       i_s_tready,
    input logic      [    BEAT_W-1:0] i_s_tdata,
    input logic      [BEAT_BYTES-1:0] i_s_tkeep,
    input logic                       i_s_tlast,
    input logic                       i_beat_valid,
    input out_beat_t                  i_beat,
    input logic                       i_beat_ready,
    input logic                       i_m_tvalid,
    input logic                       i_m_tready,
    input logic      [    BEAT_W-1:0] i_m_tdata,
    input logic      [BEAT_BYTES-1:0] i_m_tkeep,
    input logic                       i_m_tlast,
    input logic                       i_drop,

    // Unit state named by the induction lemmas
    input logic      [           1:0] i_skid_level,
    input logic                       i_head_first,
    input logic                       i_head_last,
    input logic      [   COUNT_W-1:0] i_head_count,
    input logic                       i_second_first,
    input logic                       i_second_last,
    input logic      [   COUNT_W-1:0] i_second_count,
    input logic                       i_in_active,
    input logic      [           1:0] i_drop_count,
    input logic                       i_started,
    input logic                       i_s_ready_reg,
    input logic      [           4:0] i_offset_level,
    input logic                       i_offset_empty,
    input logic                       i_offset_full,
    input logic      [           3:0] i_offset_rd_addr,
    input logic      [           3:0] i_offset_wr_addr,
    input logic      [           1:0] i_offset_mem    [OFFSET_QUEUE_DEPTH],
    input logic                       i_active,
    input logic                       i_hdr_phase_reg,
    input logic                       i_hdr_phase,
    input logic      [HDR_BEAT_W-1:0] i_hdr_index,
    input logic      [           1:0] i_lead,
    input logic                       i_ended,
    input pkt_ctrl_t                  i_ctrl,
    input logic      [   COUNT_W-1:0] i_carry_count,
    input logic      [           1:0] i_diff_beats,
    input logic                       i_direct,
    input logic      [           5:0] i_shift,
    input logic                       i_first,
    input logic                       i_discard,
    input logic      [ MAX_LEN_W-1:0] i_room,
    input logic      [           1:0] i_fill,
    input logic                       i_wr_ptr,
    input logic                       i_rd_ptr,
    input logic                       i_tvalid,
    input logic      [           1:0] i_entry_last,
    input logic      [           1:0] i_entry_drop,
    input logic      [           1:0] i_entry_trunc,
    input logic      [   COUNT_W-1:0] i_entry_count   [                 2]
);

  localparam int unsigned OPEN_W = 6;
  localparam int unsigned BEATS_W = LEN_W - LANE_W + 1;
  localparam int unsigned WIDE_W = ((LEN_W > MAX_LEN_W) ? LEN_W : MAX_LEN_W) + 1;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(BEAT_BYTES);

  logic [         15:0] cycle_r;
  logic [          4:0] quiet;
  logic                 mid_open;
  logic                 out_open;
  logic                 watching;
  logic [          7:0] offset;
  logic                 header_start;
  logic                 header_seen;
  logic [HDR_LEN_W-1:0] hdr_len;
  logic                 in_done;
  logic                 mid_done;
  logic                 out_done;
  logic [    LEN_W-1:0] in_bytes;
  logic [    LEN_W-1:0] mid_bytes;
  logic [    LEN_W-1:0] out_bytes;
  logic [    LEN_W-1:0] mid_expect;
  logic [    LEN_W-1:0] out_expect;
  logic                 payload_check;
  logic                 payload_taken;
  logic [          7:0] payload_seen;
  logic [          7:0] payload_byte;
  logic                 header_check;
  logic                 header_taken;
  logic [          7:0] header_seen_byte;
  logic [          7:0] header_byte;

  // Vary the watched byte positions from packet to packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  gdp_merger_framer_track #(
      .LEN_W    (LEN_W),
      .OPEN_W   (OPEN_W),
      .READY_GAP(READY_GAP)
  ) u_track (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_max_len         (i_max_len),
      .i_offset_push     (i_offset_push),
      .i_offset          (i_offset),
      .i_pick            (1'b1),
      .i_payload_skip    (cycle_r[8:0]),
      .i_header_pos      (cycle_r[15:8]),
      .i_hdr_valid       (i_hdr_valid),
      .i_hdr             (i_hdr),
      .i_hdr_ready       (i_hdr_ready),
      .i_s_tvalid        (i_s_tvalid),
      .i_s_tready        (i_s_tready),
      .i_s_tdata         (i_s_tdata),
      .i_s_tkeep         (i_s_tkeep),
      .i_s_tlast         (i_s_tlast),
      .i_beat_valid      (i_beat_valid),
      .i_beat            (i_beat),
      .i_beat_ready      (i_beat_ready),
      .i_m_tvalid        (i_m_tvalid),
      .i_m_tready        (i_m_tready),
      .i_m_tdata         (i_m_tdata),
      .i_m_tkeep         (i_m_tkeep),
      .i_m_tlast         (i_m_tlast),
      .i_drop            (i_drop),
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
      .o_out_active      (),
      .o_hdr_mine        (),
      .o_hdr_index       (),
      .o_in_mine         (),
      .o_payload_check   (payload_check),
      .o_payload_taken   (payload_taken),
      .o_payload_seen    (payload_seen),
      .o_payload_byte    (payload_byte),
      .o_header_check    (header_check),
      .o_header_taken    (header_taken),
      .o_header_seen_byte(header_seen_byte),
      .o_header_byte     (header_byte)
  );

  // Lengths and beat shapes
  a_offset_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_start |-> i_hdr.ctrl.offset == offset);
  a_merger_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && in_done && mid_done |-> mid_bytes == mid_expect);
  a_frame_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && in_done && mid_done && out_done |-> out_bytes == out_expect);
  a_full_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_tvalid && !i_m_tlast |-> &i_m_tkeep);
  a_empty_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && i_beat.last && i_beat.count == '0 |-> !mid_open);
  a_drop_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop |-> !out_open);
  a_last_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_tvalid && i_m_tlast |-> i_m_tkeep[0] && (i_m_tkeep & (i_m_tkeep + 64'd1)) == 64'd0);

  // Byte placement
  a_payload_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      payload_check |-> payload_taken && payload_seen == payload_byte);
  a_header_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      header_check |-> header_taken && header_seen_byte == header_byte);

  // Progress
  a_out_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet < 5'(OUT_BOUND));

  // Name the unit state that the induction lemmas tie together
  logic               head_valid;
  logic               second_valid;
  logic               newest_last;
  logic [        1:0] lead_full;
  logic [ OPEN_W-1:0] skid_lasts;
  logic               older_valid  [2];
  logic               head_last;
  logic               head_drop;
  logic [COUNT_W-1:0] head_count;
  logic               newer_last;
  logic [COUNT_W-1:0] newer_count;
  logic [ OPEN_W-1:0] framer_lasts;

  assign head_valid = (i_skid_level != 2'd0);
  assign second_valid = (i_skid_level == 2'd2);
  assign newest_last = second_valid ? i_second_last : i_head_last;
  assign lead_full = i_direct ? 2'd0 : i_diff_beats;
  assign skid_lasts = OPEN_W'(head_valid && i_head_last) + OPEN_W'(second_valid && i_second_last);
  assign head_last = i_entry_last[i_rd_ptr];
  assign head_drop = i_entry_drop[i_rd_ptr];
  assign head_count = i_entry_count[i_rd_ptr];
  assign newer_last = i_entry_last[!i_rd_ptr];
  assign newer_count = i_entry_count[!i_rd_ptr];

  for (genvar index = 0; index < 2; index++) begin : g_entry_valid
    assign older_valid[index] = (i_fill == 2'd2) || (i_fill == 2'd1 && i_rd_ptr == 1'(index));
  end

  assign framer_lasts = OPEN_W'(older_valid[0] && i_entry_last[0])
      + OPEN_W'(older_valid[1] && i_entry_last[1]);

  // Follow the watched packet through the merger in beats and skid tokens
  logic [          8:0] watch_diff;
  logic                 watch_direct;
  logic [          1:0] watch_lead;
  logic [          1:0] watch_drop;
  logic                 header_done;
  logic                 header_busy;
  logic                 on_mid;
  logic [  BEATS_W-1:0] in_beats;
  logic [  BEATS_W-1:0] tokens_in;
  logic [  BEATS_W-1:0] mid_beats;
  logic [  BEATS_W-1:0] tokens_out;
  logic [  BEATS_W-1:0] tokens_held;
  logic [          1:0] tokens_ahead;
  logic [  COUNT_W-1:0] last_count;
  logic [          1:0] drop_left;
  logic [          3:0] fifo_index;
  logic                 watch_first;
  logic                 watch_last;
  logic [  COUNT_W-1:0] watch_count;
  logic                 head_watched;
  logic                 second_watched;
  logic [   OPEN_W-1:0] lasts_ahead;
  logic                 discard_ahead;
  logic [   WIDE_W-1:0] framer_bytes;
  logic [   WIDE_W-1:0] frame_limit;
  logic [MAX_LEN_W-1:0] max_len;

  assign watch_diff = {1'b0, hdr_len} - 9'(offset[5:0]);
  assign watch_direct = watch_diff[8];
  assign watch_lead = watch_direct ? 2'd0 : watch_diff[7:6];
  assign watch_drop = offset[7:6];
  assign header_done = header_seen && u_track.hdr_index_r == '0;
  assign header_busy = header_seen && u_track.hdr_index_r != '0;
  assign on_mid = watching && !mid_done && u_track.mid_ahead_r == '0 && i_active;

  assign in_beats = BEATS_W'(({1'b0, in_bytes} + (LEN_W + 1)'(63)) >> LANE_W);
  assign tokens_in = (in_beats > BEATS_W'(watch_drop)) ? in_beats - BEATS_W'(watch_drop)
      : BEATS_W'(in_done);
  assign mid_beats = BEATS_W'(mid_bytes >> LANE_W);
  assign tokens_out = (on_mid && mid_beats > BEATS_W'(watch_lead))
      ? mid_beats - BEATS_W'(watch_lead) : '0;
  assign tokens_held = tokens_in - tokens_out;
  assign tokens_ahead = (u_track.mid_ahead_r == '0) ? 2'd0
      : 2'(u_track.mid_ahead_r - OPEN_W'(i_ended));
  assign last_count = (in_beats > BEATS_W'(watch_drop))
      ? COUNT_W'(in_bytes - LEN_W'({in_beats - 1'b1, 6'd0})) : '0;
  assign drop_left = (in_beats < BEATS_W'(watch_drop)) ? watch_drop - 2'(in_beats) : '0;
  assign fifo_index = 4'(u_track.in_ahead_r) - 4'(i_in_active);

  // Pick the first skid token of the watched packet
  assign watch_first = (tokens_ahead == '0) ? i_head_first : i_second_first;
  assign watch_last = (tokens_ahead == '0) ? i_head_last : i_second_last;
  assign watch_count = (tokens_ahead == '0) ? i_head_count : i_second_count;

  // Find the framer entries of the watched packet and the bytes it has reached
  assign max_len = u_track.max_len_r;
  assign head_watched = watching && !out_done && i_fill != '0 && u_track.out_ahead_r == '0;
  assign second_watched = watching && !out_done && i_fill == 2'd2
      && u_track.out_ahead_r == (head_last ? OPEN_W'(1) : OPEN_W'(0));
  assign lasts_ahead = OPEN_W'(i_fill != '0 && head_last && !head_watched)
      + OPEN_W'(i_fill == 2'd2 && newer_last && !head_watched && !second_watched);
  assign discard_ahead = i_discard && !u_track.mid_seen_r;
  assign framer_bytes = WIDE_W'(out_bytes) + (head_watched ? WIDE_W'(head_count) : '0)
      + (second_watched ? WIDE_W'(newer_count) : '0);
  assign frame_limit = (WIDE_W'(mid_bytes) > WIDE_W'(max_len)) ? WIDE_W'(max_len)
      : WIDE_W'(mid_bytes);

  // Open packets on each side
  a_in_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_track.in_open_r == OPEN_W'(i_offset_level) + OPEN_W'(i_in_active));
  a_mid_open_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_track.mid_open_r == u_track.hdr_open_r + OPEN_W'(i_active && !i_hdr_phase_reg));
  a_mid_in_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_track.mid_open_r == u_track.in_open_r + skid_lasts + OPEN_W'(i_ended));

  // Merger phase against the header beats
  a_idle_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_active |-> i_hdr_phase_reg && i_lead == '0 && i_hdr_index == '0 && !i_ended
      && (!i_hdr_valid || i_hdr.first));
  a_hdr_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active && i_hdr_phase_reg |-> u_track.hdr_open_r != '0 && i_hdr_index != '0
      && (!i_hdr_valid || (i_ctrl == i_hdr.ctrl && !i_hdr.first)));
  a_hdr_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active && !i_hdr_phase_reg |-> i_lead == '0 && (!i_hdr_valid || i_hdr.first));
  a_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active && i_hdr_phase_reg && i_hdr_valid |-> (i_lead == '0)
      ? i_hdr_index >= lead_full : 3'(i_lead) + 3'(i_hdr_index) == 3'(lead_full));
  a_ended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ended && (!i_hdr_phase || i_hdr_valid) |-> i_active && !i_direct && i_lead == '0
      && i_carry_count <= FULL_COUNT
      && (i_hdr_phase_reg || 8'(i_carry_count) + 8'(i_shift) > 8'd64));
  a_direct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active && i_direct && (!i_hdr_phase || i_hdr_valid) |-> head_valid && !i_head_first
      && (!i_head_last || 8'(i_head_count) + 8'(i_shift) > 8'd64));
  a_payload_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active && !i_direct && !i_ended && i_lead == '0 && !i_hdr_phase_reg
      |-> (head_valid ? i_head_count != '0 : i_in_active && i_drop_count == '0));

  // Watched packet on the header side
  a_watch_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && header_seen |-> u_track.hdr_ahead_r == '0 && hdr_len <= 8'd192
      && (!header_busy || (u_track.hdr_open_r != '0 && (!i_hdr_valid
      || (i_hdr.ctrl.hdr_len == hdr_len && i_hdr.ctrl.offset == offset && !i_hdr.first)))));
  a_watch_unseen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && !header_seen |-> u_track.hdr_index_r == '0);

  // Watched packet against the open packets of each side
  a_watch_mid_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && !mid_done |-> u_track.mid_ahead_r < u_track.mid_open_r);
  a_watch_in_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && !in_done |-> u_track.in_ahead_r < u_track.in_open_r
      && (mid_done || u_track.mid_ahead_r == u_track.in_ahead_r + skid_lasts + OPEN_W'(i_ended)));
  a_watch_in_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && in_done && !mid_done |-> u_track.in_ahead_r == '0
      && u_track.mid_ahead_r < skid_lasts + OPEN_W'(i_ended));
  a_watch_hdr_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && !mid_done |-> header_done == (u_track.mid_ahead_r == '0 && i_active
      && !i_hdr_phase_reg) && header_busy == (u_track.mid_ahead_r == '0 && i_active
      && i_hdr_phase_reg) && (header_seen
      || u_track.hdr_ahead_r == u_track.mid_ahead_r - OPEN_W'(i_active && !i_hdr_phase_reg)));
  a_watch_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching |-> (!mid_done || (in_done && header_done && u_track.mid_seen_r
      && u_track.mid_ahead_r == '0)) && (!in_done || u_track.in_ahead_r == '0)
      && (!out_done || u_track.out_ahead_r == '0));

  // Watched packet on the input side
  a_watch_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && !in_done |-> in_bytes[5:0] == '0 && ((u_track.in_ahead_r == '0)
      ? (i_in_active == (in_bytes != '0) && (i_in_active
      ? i_drop_count == drop_left && i_started == (in_beats > BEATS_W'(watch_drop))
      : !i_offset_empty && i_offset_mem[i_offset_rd_addr] == watch_drop))
      : (in_bytes == '0 && 5'(fifo_index) < i_offset_level
      && i_offset_mem[i_offset_rd_addr + fifo_index] == watch_drop)));

  // Watched packet on the merger output
  a_watch_mid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && !mid_done |-> on_mid ? (u_track.mid_seen_r && mid_bytes[5:0] == '0
      && mid_beats != '0 && (i_hdr_phase_reg ? mid_beats == BEATS_W'(i_hdr_index)
      : mid_bytes >= LEN_W'(hdr_len)) && (i_lead != '0 || mid_beats >= BEATS_W'(watch_lead))
      && (i_hdr_phase_reg || (i_ctrl.hdr_len == hdr_len && i_ctrl.offset == offset))
      && tokens_out <= tokens_in) : (mid_bytes == '0 && !u_track.mid_seen_r));
  a_watch_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      on_mid |-> i_ended == (tokens_out != '0 && tokens_out == tokens_in && in_done)
      && (watch_direct || tokens_out == '0
      || i_carry_count == (i_ended ? last_count : FULL_COUNT)));
  a_watch_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && !mid_done && !in_done && u_track.mid_ahead_r == '0
      |-> BEATS_W'(i_skid_level) == tokens_held);
  a_watch_tokens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && !mid_done && tokens_held != '0 && !(on_mid && i_ended)
      |-> BEATS_W'(tokens_ahead) + tokens_held <= BEATS_W'(i_skid_level)
      && (in_done || BEATS_W'(i_skid_level) == BEATS_W'(tokens_ahead) + tokens_held)
      && watch_first == (tokens_out == '0)
      && watch_last == (tokens_held == BEATS_W'(1) && in_done)
      && watch_count == ((tokens_held == BEATS_W'(1) && in_done) ? last_count : FULL_COUNT)
      && (tokens_held != BEATS_W'(2) || (!i_second_first && i_second_last == in_done
      && i_second_count == (in_done ? last_count : FULL_COUNT))));

  // Watched packet on the framer and the output
  a_out_open_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_track.out_open_r + OPEN_W'(i_discard) == u_track.mid_open_r + framer_lasts);
  a_watch_intake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && u_track.mid_seen_r && !mid_done |-> !i_first
      && i_discard == (WIDE_W'(mid_bytes) >= WIDE_W'(max_len))
      && (i_discard || WIDE_W'(i_room) == WIDE_W'(max_len) - WIDE_W'(mid_bytes)));
  a_watch_out_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && !out_done |-> u_track.out_ahead_r + OPEN_W'(discard_ahead)
      == u_track.mid_ahead_r + lasts_ahead && out_bytes[5:0] == '0
      && (u_track.out_ahead_r == '0 || out_bytes == '0));
  a_watch_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && !u_track.mid_seen_r |-> !head_watched && !second_watched);
  a_watch_last_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching && !out_done |-> (mid_done || (u_track.mid_seen_r && i_discard))
      == ((head_watched && head_last) || (second_watched && newer_last)));
  a_watch_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watching |-> out_done ? (u_track.mid_seen_r
      && (mid_done || WIDE_W'(mid_bytes) >= WIDE_W'(max_len))
      && WIDE_W'(out_bytes) == frame_limit && framer_bytes == WIDE_W'(out_bytes))
      : framer_bytes == frame_limit);

  // Skid tokens and the input stage
  a_skid_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_skid_level <= 2'd2);
  a_skid_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid |-> i_head_count <= FULL_COUNT && (i_head_last || i_head_count == FULL_COUNT)
      && (i_head_count != '0 || i_head_first));
  a_skid_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      second_valid |-> i_second_count <= FULL_COUNT
      && (i_second_last || i_second_count == FULL_COUNT)
      && (i_second_count != '0 || i_second_first) && i_second_first == i_head_last);
  a_skid_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid |-> newest_last ? !i_started : i_started && i_in_active && i_drop_count == '0);
  a_input_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_active ? i_drop_count == '0 || !i_started : !i_started);
  a_stream_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s_ready_reg == (i_skid_level < 2'd2 && (i_in_active || !i_offset_empty)));
  a_offset_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      OPEN_W'(i_offset_level) <= u_track.hdr_open_r
      && i_offset_empty == (i_offset_level == '0)
      && i_offset_full == (i_offset_level == 5'(OFFSET_QUEUE_DEPTH))
      && i_offset_wr_addr == i_offset_rd_addr + 4'(i_offset_level));

  // Framer against the merger
  a_first_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first == !i_active);
  a_mid_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mid_open == i_active);
  a_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill <= 2'd2 && i_wr_ptr == (i_rd_ptr ^ (i_fill == 2'd1))
      && i_tvalid == (i_fill != '0 && !head_drop));
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_first || i_discard || i_room != '0) && !(i_first && i_discard));
  a_entry_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      older_valid[0] |-> i_entry_count[0] <= FULL_COUNT
      && (i_entry_last[0] || (i_entry_count[0] == FULL_COUNT && !i_entry_drop[0]))
      && i_entry_drop[0] == (i_entry_count[0] == '0) && (!i_entry_drop[0] || i_entry_last[0]));
  a_entry_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      older_valid[1] |-> i_entry_count[1] <= FULL_COUNT
      && (i_entry_last[1] || (i_entry_count[1] == FULL_COUNT && !i_entry_drop[1]))
      && i_entry_drop[1] == (i_entry_count[1] == '0) && (!i_entry_drop[1] || i_entry_last[1]));
  a_entry_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill == 2'd2 |-> head_last || !i_entry_drop[!i_rd_ptr]);
  a_entry_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill != '0 |-> i_entry_last[!i_wr_ptr] ? i_first || i_discard : !i_first && !i_discard);
  a_entry_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_discard && i_fill != '0 |-> i_entry_trunc[!i_wr_ptr]);
  a_out_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_open |-> (i_fill == '0) ? !i_first && !i_discard : !head_drop);

endmodule

bind gdp_top gdp_merger_framer_sva u_merger_framer_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_max_len    (max_len),
    .i_offset_push(phv_fire),
    .i_offset     (i_phv_offset),
    .i_hdr_valid  (hdr_valid),
    .i_hdr        (hdr_beat),
    .i_hdr_ready  (hdr_ready),
    .i_s_tvalid   (i_s_tvalid),
    .i_s_tready   (o_s_tready),
    .i_s_tdata    (i_s_tdata),
    .i_s_tkeep    (i_s_tkeep),
    .i_s_tlast    (i_s_tlast),
    .i_beat_valid (out_valid),
    .i_beat       (out_beat),
    .i_beat_ready (out_ready),
    .i_m_tvalid   (o_m_tvalid),
    .i_m_tready   (i_m_tready),
    .i_m_tdata    (o_m_tdata),
    .i_m_tkeep    (o_m_tkeep),
    .i_m_tlast    (o_m_tlast),
    .i_drop       (frame_event.drop),

    .i_skid_level    (u_payload_merger.skid_level_r),
    .i_head_first    (u_payload_merger.skid_head_r.first),
    .i_head_last     (u_payload_merger.skid_head_r.last),
    .i_head_count    (u_payload_merger.skid_head_r.count),
    .i_second_first  (u_payload_merger.skid_second_r.first),
    .i_second_last   (u_payload_merger.skid_second_r.last),
    .i_second_count  (u_payload_merger.skid_second_r.count),
    .i_in_active     (u_payload_merger.in_active_r),
    .i_drop_count    (u_payload_merger.drop_r),
    .i_started       (u_payload_merger.started_r),
    .i_s_ready_reg   (u_payload_merger.s_tready_r),
    .i_offset_level  (u_payload_merger.offset_level),
    .i_offset_empty  (u_payload_merger.u_offset_queue.empty_r),
    .i_offset_full   (u_payload_merger.u_offset_queue.full_r),
    .i_offset_rd_addr(u_payload_merger.u_offset_queue.rd_addr_r),
    .i_offset_wr_addr(u_payload_merger.u_offset_queue.wr_addr_r),
    .i_offset_mem    (u_payload_merger.u_offset_queue.mem_r),
    .i_active        (u_payload_merger.active_r),
    .i_hdr_phase_reg (u_payload_merger.hdr_phase_r),
    .i_hdr_phase     (u_payload_merger.hdr_phase),
    .i_hdr_index     (u_payload_merger.hdr_index_r),
    .i_lead          (u_payload_merger.lead_r),
    .i_ended         (u_payload_merger.ended_r),
    .i_ctrl          (u_payload_merger.ctrl_r),
    .i_carry_count   (u_payload_merger.carry_count_r),
    .i_diff_beats    (u_payload_merger.diff[7:6]),
    .i_direct        (u_payload_merger.direct),
    .i_shift         (u_payload_merger.shift),
    .i_first         (u_out_framer.first_r),
    .i_discard       (u_out_framer.discard_r),
    .i_room          (u_out_framer.room_r),
    .i_fill          (u_out_framer.fill_r),
    .i_wr_ptr        (u_out_framer.wr_ptr_r),
    .i_rd_ptr        (u_out_framer.rd_ptr_r),
    .i_tvalid        (u_out_framer.tvalid_r),
    .i_entry_last    ({u_out_framer.entries[1].last, u_out_framer.entries[0].last}),
    .i_entry_drop    ({u_out_framer.entries[1].drop, u_out_framer.entries[0].drop}),
    .i_entry_trunc   ({u_out_framer.entries[1].err.trunc, u_out_framer.entries[0].err.trunc}),
    .i_entry_count   ('{u_out_framer.entries[0].count, u_out_framer.entries[1].count})
);
