// Payload merger and output framer observer

module gdp_merger_framer_track
  import gdp_pkg::*;
#(
    parameter int unsigned LEN_W     = 16,
    parameter int unsigned OPEN_W    = 6,
    parameter int unsigned READY_GAP = 3
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [MAX_LEN_W-1:0] i_max_len,

    // Offset push, where a packet is picked
    input logic       i_offset_push,
    input logic [7:0] i_offset,
    input logic       i_pick,
    input logic [8:0] i_payload_skip,
    input logic [7:0] i_header_pos,

    // Header beats into the merger
    input logic      i_hdr_valid,
    input hdr_beat_t i_hdr,
    input logic      i_hdr_ready,

    // Payload stream into the merger
    input logic                  i_s_tvalid,
    input logic                  i_s_tready,
    input logic [    BEAT_W-1:0] i_s_tdata,
    input logic [BEAT_BYTES-1:0] i_s_tkeep,
    input logic                  i_s_tlast,

    // Beats from the merger to the framer
    input logic      i_beat_valid,
    input out_beat_t i_beat,
    input logic      i_beat_ready,

    // Output stream and drop event
    input logic                  i_m_tvalid,
    input logic                  i_m_tready,
    input logic [    BEAT_W-1:0] i_m_tdata,
    input logic [BEAT_BYTES-1:0] i_m_tkeep,
    input logic                  i_m_tlast,
    input logic                  i_drop,

    output logic [           4:0] o_quiet,
    output logic                  o_mid_open,
    output logic                  o_out_open,
    output logic                  o_watching,
    output logic [           7:0] o_offset,
    output logic                  o_header_seen,
    output logic                  o_header_start,
    output logic [ HDR_LEN_W-1:0] o_hdr_len,
    output logic                  o_in_done,
    output logic                  o_mid_done,
    output logic                  o_out_done,
    output logic [     LEN_W-1:0] o_in_bytes,
    output logic [     LEN_W-1:0] o_mid_bytes,
    output logic [     LEN_W-1:0] o_out_bytes,
    output logic [     LEN_W-1:0] o_mid_expect,
    output logic [     LEN_W-1:0] o_out_expect,
    output logic                  o_out_active,
    output logic                  o_hdr_mine,
    output logic [HDR_BEAT_W-1:0] o_hdr_index,
    output logic                  o_in_mine,
    output logic                  o_payload_check,
    output logic                  o_payload_taken,
    output logic [           7:0] o_payload_seen,
    output logic [           7:0] o_payload_byte,
    output logic                  o_header_check,
    output logic                  o_header_taken,
    output logic [           7:0] o_header_seen_byte,
    output logic [           7:0] o_header_byte
);

  localparam int unsigned WIDE_W = ((LEN_W > MAX_LEN_W) ? LEN_W : MAX_LEN_W) + 1;

  // Completions on each side
  logic                  hdr_fire;
  logic                  hdr_end;
  logic                  in_fire;
  logic                  in_end;
  logic                  mid_fire;
  logic                  mid_end;
  logic                  out_fire;
  logic                  out_end;
  logic                  start;

  // Packets pushed and not yet complete on each side
  logic [    OPEN_W-1:0] hdr_open_r;
  logic [    OPEN_W-1:0] in_open_r;
  logic [    OPEN_W-1:0] mid_open_r;
  logic [    OPEN_W-1:0] out_open_r;
  logic [    OPEN_W-1:0] hdr_ahead_r;
  logic [    OPEN_W-1:0] in_ahead_r;
  logic [    OPEN_W-1:0] mid_ahead_r;
  logic [    OPEN_W-1:0] out_ahead_r;

  // Watched packet
  logic                  watching_r;
  logic [           7:0] offset_r;
  logic                  header_seen_r;
  logic [ HDR_LEN_W-1:0] hdr_len_r;
  logic                  in_done_r;
  logic                  mid_done_r;
  logic                  out_done_r;
  logic                  mid_seen_r;
  logic [ MAX_LEN_W-1:0] max_len_r;
  logic [     LEN_W-1:0] in_bytes_r;
  logic [     LEN_W-1:0] mid_bytes_r;
  logic [     LEN_W-1:0] out_bytes_r;
  logic [HDR_BEAT_W-1:0] hdr_index_r;
  logic [     LEN_W-1:0] payload_pos_r;
  logic [           7:0] header_pos_r;
  logic [           7:0] payload_byte_r;
  logic [           7:0] header_byte_r;
  logic                  payload_taken_r;
  logic                  header_taken_r;

  // Byte counts and placement
  logic                  in_mine;
  logic                  mid_mine;
  logic                  out_mine;
  logic [     LEN_W-1:0] in_beat_bytes;
  logic [     LEN_W-1:0] out_beat_bytes;
  logic [     LEN_W-1:0] payload_bytes;
  logic [     LEN_W-1:0] mid_expect;
  logic [     LEN_W-1:0] out_expect;
  logic [     LEN_W-1:0] payload_out_pos;
  logic [     LEN_W-1:0] header_out_pos;
  logic                  out_beat_here;

  // Count the set byte enables
  function automatic logic [COUNT_W-1:0] keep_count(input logic [BEAT_BYTES-1:0] keep);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      count = count + COUNT_W'(keep[lane]);
    end
    return count;
  endfunction

  // Pick out one byte lane
  function automatic logic [7:0] lane_byte(input logic [BEAT_W-1:0] data,
                                           input logic [LANE_W-1:0] lane);
    return data[8*lane+:8];
  endfunction

  assign hdr_fire = i_hdr_valid & i_hdr_ready;
  assign hdr_end = hdr_fire & i_hdr.last;
  assign in_fire = i_s_tvalid & i_s_tready;
  assign in_end = in_fire & i_s_tlast;
  assign mid_fire = i_beat_valid & i_beat_ready;
  assign mid_end = mid_fire & i_beat.last;
  assign out_fire = i_m_tvalid & i_m_tready;
  assign out_end = (out_fire & i_m_tlast) | i_drop;
  assign start = i_offset_push & i_pick & ~watching_r;

  // Count the cycles in which both sources offer, the sink has been ready lately and no beat
  // moves out of the merger or the block
  logic [3:0] unready_r;
  logic [4:0] quiet_r;
  logic       offered;

  assign offered = i_hdr_valid & i_s_tvalid & (unready_r < 4'(READY_GAP));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unready_r <= '0;
      quiet_r   <= '0;
    end else begin
      unready_r <= i_m_tready ? '0 : ((unready_r == 4'hf) ? unready_r : unready_r + 1'b1);
      quiet_r   <= (mid_fire || out_fire || i_drop || !offered) ? '0 : quiet_r + 1'b1;
    end
  end

  // Note a packet whose beats have started to move and not yet ended
  logic mid_open_beat_r;
  logic out_open_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_open_beat_r <= 1'b0;
      out_open_beat_r <= 1'b0;
    end else begin
      if (mid_fire) begin
        mid_open_beat_r <= ~i_beat.last;
      end
      if (out_fire) begin
        out_open_beat_r <= ~i_m_tlast;
      end
    end
  end

  // Count the open packets on every side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_open_r <= '0;
      in_open_r  <= '0;
      mid_open_r <= '0;
      out_open_r <= '0;
    end else begin
      hdr_open_r <= hdr_open_r + OPEN_W'(i_offset_push) - OPEN_W'(hdr_end);
      in_open_r  <= in_open_r + OPEN_W'(i_offset_push) - OPEN_W'(in_end);
      mid_open_r <= mid_open_r + OPEN_W'(i_offset_push) - OPEN_W'(mid_end);
      out_open_r <= out_open_r + OPEN_W'(i_offset_push) - OPEN_W'(out_end);
    end
  end

  // The watched packet owns a side once every packet ahead of it has finished there
  assign in_mine  = watching_r & (in_ahead_r == '0) & ~in_done_r;
  assign mid_mine = watching_r & (mid_ahead_r == '0) & ~mid_done_r;
  assign out_mine = watching_r & (out_ahead_r == '0) & ~out_done_r;

  // Input bytes as the specification takes them
  always_comb begin
    in_beat_bytes = LEN_W'(BEAT_BYTES);
    if (i_s_tlast) begin
      in_beat_bytes = (i_s_tkeep == '0) ? LEN_W'(1) : LEN_W'(keep_count(i_s_tkeep));
    end
    out_beat_bytes = i_m_tlast ? LEN_W'(keep_count(i_m_tkeep)) : LEN_W'(BEAT_BYTES);
  end

  // Follow the picked packet from its offset push to its last byte on every side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watching_r <= 1'b0;
    end else if (start) begin
      watching_r <= 1'b1;
    end else if (in_done_r && mid_done_r && out_done_r) begin
      watching_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      offset_r        <= i_offset;
      hdr_ahead_r     <= hdr_open_r - OPEN_W'(hdr_end);
      in_ahead_r      <= in_open_r - OPEN_W'(in_end);
      mid_ahead_r     <= mid_open_r - OPEN_W'(mid_end);
      out_ahead_r     <= out_open_r - OPEN_W'(out_end);
      header_seen_r   <= 1'b0;
      hdr_index_r     <= '0;
      in_done_r       <= 1'b0;
      mid_done_r      <= 1'b0;
      out_done_r      <= 1'b0;
      mid_seen_r      <= 1'b0;
      in_bytes_r      <= '0;
      mid_bytes_r     <= '0;
      out_bytes_r     <= '0;
      payload_pos_r   <= LEN_W'(i_offset) + LEN_W'(i_payload_skip);
      header_pos_r    <= i_header_pos;
      payload_taken_r <= 1'b0;
      header_taken_r  <= 1'b0;
    end else if (watching_r) begin
      // Step past the packets ahead
      if (hdr_end && hdr_ahead_r != '0) begin
        hdr_ahead_r <= hdr_ahead_r - 1'b1;
      end
      if (in_end && in_ahead_r != '0) begin
        in_ahead_r <= in_ahead_r - 1'b1;
      end
      if (mid_end && mid_ahead_r != '0) begin
        mid_ahead_r <= mid_ahead_r - 1'b1;
      end
      if (out_end && out_ahead_r != '0) begin
        out_ahead_r <= out_ahead_r - 1'b1;
      end

      // Take the header length and the header byte
      if (hdr_fire && hdr_ahead_r == '0 && (hdr_index_r != '0 || !header_seen_r)) begin
        if (!header_seen_r) begin
          hdr_len_r <= i_hdr.ctrl.hdr_len;
        end
        header_seen_r <= 1'b1;
        hdr_index_r   <= i_hdr.last ? '0 : hdr_index_r + 1'b1;
        if (header_pos_r[7:LANE_W] == hdr_index_r) begin
          header_byte_r  <= lane_byte(i_hdr.data, header_pos_r[LANE_W-1:0]);
          header_taken_r <= 1'b1;
        end
      end

      // Count the input bytes and take the payload byte
      if (in_fire && in_mine) begin
        in_bytes_r <= in_bytes_r + in_beat_bytes;
        in_done_r  <= i_s_tlast;
        if (payload_pos_r[LEN_W-1:LANE_W] == in_bytes_r[LEN_W-1:LANE_W]) begin
          payload_byte_r  <= lane_byte(i_s_tdata, payload_pos_r[LANE_W-1:0]);
          payload_taken_r <= 1'b1;
        end
      end

      // Count the merged bytes and sample the frame limit with the first of them
      if (mid_fire && mid_mine) begin
        mid_bytes_r <= mid_bytes_r + LEN_W'(i_beat.count);
        mid_done_r  <= i_beat.last;
        mid_seen_r  <= 1'b1;
        if (!mid_seen_r) begin
          max_len_r <= i_max_len;
        end
      end

      // Count the bytes sent
      if (out_mine && (out_fire || i_drop)) begin
        out_bytes_r <= out_bytes_r + (out_fire ? out_beat_bytes : '0);
        out_done_r  <= out_end;
      end
    end
  end

  // Expected lengths from H, P and L
  assign payload_bytes = (in_bytes_r > LEN_W'(offset_r)) ? in_bytes_r - LEN_W'(offset_r) : '0;
  assign mid_expect = LEN_W'(hdr_len_r) + payload_bytes;
  assign out_expect = (WIDE_W'(mid_expect) > WIDE_W'(max_len_r)) ? LEN_W'(max_len_r) : mid_expect;

  // Output positions of the two watched bytes
  assign payload_out_pos = LEN_W'(hdr_len_r) + payload_pos_r - LEN_W'(offset_r);
  assign header_out_pos = LEN_W'(header_pos_r);

  assign o_quiet = quiet_r;
  assign o_mid_open = mid_open_beat_r;
  assign o_out_open = out_open_beat_r;
  assign o_watching = watching_r;
  assign o_offset = offset_r;
  assign o_header_seen = header_seen_r;
  assign o_header_start = watching_r & hdr_fire & (hdr_ahead_r == '0) & ~header_seen_r;
  assign o_hdr_len = hdr_len_r;
  assign o_in_done = in_done_r;
  assign o_mid_done = mid_done_r;
  assign o_out_done = out_done_r;
  assign o_in_bytes = in_bytes_r;
  assign o_mid_bytes = mid_bytes_r;
  assign o_out_bytes = out_bytes_r;
  assign o_mid_expect = mid_expect;
  assign o_out_expect = out_expect;
  assign o_out_active = out_mine & out_fire;
  assign o_hdr_mine = watching_r & (hdr_ahead_r == '0) & (~header_seen_r | (hdr_index_r != '0));
  assign o_hdr_index = hdr_index_r;
  assign o_in_mine = in_mine;

  // Compare a watched byte when the output beat that holds it leaves
  assign out_beat_here = out_mine & out_fire & header_seen_r;
  assign o_payload_check = out_beat_here & (WIDE_W'(payload_out_pos) < WIDE_W'(max_len_r))
      & (payload_out_pos[LEN_W-1:LANE_W] == out_bytes_r[LEN_W-1:LANE_W])
      & (LEN_W'(payload_out_pos[LANE_W-1:0]) < out_beat_bytes);
  assign o_payload_taken = payload_taken_r & (payload_pos_r < in_bytes_r);
  assign o_payload_seen = lane_byte(i_m_tdata, payload_out_pos[LANE_W-1:0]);
  assign o_payload_byte = payload_byte_r;
  assign o_header_check = out_beat_here & (header_pos_r < hdr_len_r)
      & (WIDE_W'(header_out_pos) < WIDE_W'(max_len_r))
      & (header_out_pos[LEN_W-1:LANE_W] == out_bytes_r[LEN_W-1:LANE_W]);
  assign o_header_taken = header_taken_r;
  assign o_header_seen_byte = lane_byte(i_m_tdata, header_out_pos[LANE_W-1:0]);
  assign o_header_byte = header_byte_r;

endmodule
