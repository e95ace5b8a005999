// Header crossbar observer

module gdp_hdr_xbar_track
  import gdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Head side
    input logic                      i_head_valid,
    input logic      [HDR_LEN_W-1:0] i_head_len,
    input pkt_ctrl_t                 i_head_ctrl,
    input logic                      i_head_take,

    // Beat side
    input logic      i_beat_valid,
    input hdr_beat_t i_beat,
    input logic      i_beat_ready,
    input logic      i_pick,

    output logic      [           1:0] o_open,
    output logic                       o_watching,
    output logic      [           1:0] o_ahead,
    output logic      [HDR_BEAT_W-1:0] o_index,
    output logic      [HDR_BEAT_W-1:0] o_beats,
    output pkt_ctrl_t                  o_watch_ctrl,
    output logic                       o_beat_wait,
    output hdr_beat_t                  o_wait_beat
);

  logic                       fresh_r;
  logic      [           1:0] open_r;
  logic                       beat_fire;
  logic                       last_fire;
  logic                       start;
  logic      [           1:0] open_after;
  logic                       watching_r;
  logic      [           1:0] ahead_r;
  logic      [HDR_BEAT_W-1:0] index_r;
  logic      [HDR_BEAT_W-1:0] beats_r;
  pkt_ctrl_t                  watch_ctrl_r;
  logic                       beat_wait_r;
  hdr_beat_t                  wait_beat_r;

  // Beats a header needs, one for an empty header
  function automatic logic [HDR_BEAT_W-1:0] beat_count(input logic [HDR_LEN_W-1:0] len);
    logic [HDR_LEN_W:0] rounded;
    rounded = {1'b0, len} + (HDR_LEN_W + 1)'(BEAT_BYTES - 1);
    return (len == '0) ? HDR_BEAT_W'(1) : HDR_BEAT_W'(rounded >> LANE_W);
  endfunction

  assign beat_fire  = i_beat_valid & i_beat_ready;
  assign last_fire  = beat_fire & i_beat.last;
  assign start      = i_head_valid & fresh_r & i_pick & ~watching_r;
  assign open_after = open_r - 2'(last_fire);

  // Count heads taken whose last beat has not left
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= 1'b1;
      open_r  <= '0;
    end else begin
      fresh_r <= ~i_head_valid | i_head_take;
      open_r  <= open_after + 2'(i_head_take);
    end
  end

  // Follow the beats of one head picked when it first shows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watching_r <= 1'b0;
      ahead_r    <= '0;
      index_r    <= '0;
    end else if (start) begin
      watching_r <= 1'b1;
      ahead_r    <= open_after;
      index_r    <= '0;
    end else if (watching_r && last_fire && ahead_r != '0) begin
      ahead_r <= ahead_r - 1'b1;
    end else if (watching_r && beat_fire && ahead_r == '0) begin
      watching_r <= ~i_beat.last;
      index_r    <= index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      beats_r      <= beat_count(i_head_len);
      watch_ctrl_r <= i_head_ctrl;
    end
  end

  // Keep a waiting beat for the stability check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_wait_r <= 1'b0;
    end else begin
      beat_wait_r <= i_beat_valid & ~i_beat_ready;
    end
    wait_beat_r <= i_beat;
  end

  assign o_open       = open_r;
  assign o_watching   = watching_r;
  assign o_ahead      = ahead_r;
  assign o_index      = index_r;
  assign o_beats      = beats_r;
  assign o_watch_ctrl = watch_ctrl_r;
  assign o_beat_wait  = beat_wait_r;
  assign o_wait_beat  = wait_beat_r;

endmodule
