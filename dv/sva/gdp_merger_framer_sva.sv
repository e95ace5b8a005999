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
    input logic                       i_drop
);

  logic [     15:0] cycle_r;
  logic [      4:0] quiet;
  logic             mid_open;
  logic             out_open;
  logic             watching;
  logic [      7:0] offset;
  logic             header_start;
  logic             in_done;
  logic             mid_done;
  logic             out_done;
  logic [LEN_W-1:0] mid_bytes;
  logic [LEN_W-1:0] out_bytes;
  logic [LEN_W-1:0] mid_expect;
  logic [LEN_W-1:0] out_expect;
  logic             payload_check;
  logic             payload_taken;
  logic [      7:0] payload_seen;
  logic [      7:0] payload_byte;
  logic             header_check;
  logic             header_taken;
  logic [      7:0] header_seen_byte;
  logic [      7:0] header_byte;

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
      .OPEN_W   (6),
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
      .o_header_seen     (),
      .o_header_start    (header_start),
      .o_hdr_len         (),
      .o_in_done         (in_done),
      .o_mid_done        (mid_done),
      .o_out_done        (out_done),
      .o_in_bytes        (),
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
    .i_drop       (frame_event.drop)
);
