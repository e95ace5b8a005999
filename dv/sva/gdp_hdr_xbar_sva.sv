// Header crossbar concurrent assertions

module gdp_hdr_xbar_sva
  import gdp_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_head_valid,
    input hdr_map_t  i_head_map,
    input pkt_ctrl_t i_head_ctrl,
    input logic      i_head_take,
    input logic      i_beat_valid,
    input hdr_beat_t i_beat,
    input logic      i_beat_ready
);

  logic      [           1:0] o_open;
  logic                       o_watching;
  logic      [           1:0] o_ahead;
  logic      [HDR_BEAT_W-1:0] o_index;
  logic      [HDR_BEAT_W-1:0] o_beats;
  pkt_ctrl_t                  o_watch_ctrl;
  logic                       o_beat_wait;
  hdr_beat_t                  o_wait_beat;
  logic                       watched_beat;

  // Watch every head that shows while none is watched
  gdp_hdr_xbar_track u_track (
      .*,
      .i_head_len(i_head_map.hdr_len),
      .i_pick    (1'b1)
  );

  assign watched_beat = i_beat_valid && o_watching && o_ahead == '0;

  // Check the properties
  a_take_with_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_take |-> i_head_valid);
  a_open_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open <= 2'd2);
  a_last_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && i_beat_ready && i_beat.last |-> o_open != '0);
  a_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watched_beat |-> i_beat.first == (o_index == '0));
  a_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watched_beat |-> i_beat.last == (o_index == o_beats - 1'b1));
  a_beat_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watched_beat |-> i_beat.ctrl == o_watch_ctrl);
  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_wait |-> i_beat_valid && i_beat.first == o_wait_beat.first
          && i_beat.last == o_wait_beat.last && i_beat.ctrl == o_wait_beat.ctrl
          && i_beat.data == o_wait_beat.data);

endmodule

bind gdp_hdr_xbar gdp_hdr_xbar_sva u_hdr_xbar_sva (
    .*,
    .i_head_take (o_head_take),
    .i_beat_valid(o_beat_valid),
    .i_beat      (o_beat)
);
