// Header crossbar proof harness

module gdp_hdr_xbar_formal
  import gdp_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_test_enable,
    input logic                  i_head_valid,
    input logic      [PHV_W-1:0] i_head_phv,
    input hdr_map_t              i_head_map,
    input pkt_ctrl_t             i_head_ctrl,
    input logic                  i_beat_ready,
    input logic                  i_pick
);

  logic                       started_r = 1'b0;
  logic                       head_wait_r;
  logic      [ HDR_LEN_W-1:0] head_len_r;
  pkt_ctrl_t                  head_ctrl_r;
  logic                       head_take;
  logic                       beat_valid;
  hdr_beat_t                  beat;
  logic                       idle;
  logic      [           1:0] open;
  logic                       watching;
  logic      [           1:0] ahead;
  logic      [HDR_BEAT_W-1:0] index;
  logic      [HDR_BEAT_W-1:0] beats;
  pkt_ctrl_t                  watch_ctrl;
  logic                       beat_wait;
  hdr_beat_t                  wait_beat;
  logic                       watched_beat;

  gdp_hdr_xbar u_dut (
      .i_clk        (i_clk),
      .i_test_enable(i_test_enable),
      .i_rst_n      (i_rst_n),
      .i_head_valid (i_head_valid),
      .i_head_phv   (i_head_phv),
      .i_head_map   (i_head_map),
      .i_head_ctrl  (i_head_ctrl),
      .o_head_take  (head_take),
      .o_beat_valid (beat_valid),
      .o_beat       (beat),
      .i_beat_ready (i_beat_ready),
      .o_idle       (idle)
  );

  gdp_hdr_xbar_track u_track (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_head_valid(i_head_valid),
      .i_head_len  (i_head_map.hdr_len),
      .i_head_ctrl (i_head_ctrl),
      .i_head_take (head_take),
      .i_beat_valid(beat_valid),
      .i_beat      (beat),
      .i_beat_ready(i_beat_ready),
      .i_pick      (i_pick),
      .o_open      (open),
      .o_watching  (watching),
      .o_ahead     (ahead),
      .o_index     (index),
      .o_beats     (beats),
      .o_watch_ctrl(watch_ctrl),
      .o_beat_wait (beat_wait),
      .o_wait_beat (wait_beat)
  );

  always_ff @(posedge i_clk) begin
    started_r   <= 1'b1;
    head_wait_r <= i_rst_n & i_head_valid & ~head_take;
    head_len_r  <= i_head_map.hdr_len;
    head_ctrl_r <= i_head_ctrl;
  end

  // Start in reset, scan off, and hold a head until it is taken
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    m_scan_off : assume (!i_test_enable);
    if (i_rst_n) begin
      m_head_len : assume (i_head_map.hdr_len <= HDR_LEN_W'(MAX_HDR_BYTES));
    end
    if (started_r && i_rst_n && head_wait_r) begin
      m_head_held : assume (i_head_valid);
      m_head_len_held : assume (i_head_map.hdr_len == head_len_r);
      m_head_ctrl_held : assume (i_head_ctrl == head_ctrl_r);
    end
  end

  assign watched_beat = beat_valid && watching && ahead == '0;

  // Check the properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_take_with_head : assert (!head_take || i_head_valid);
      a_open_range : assert (open <= 2'd2);
      a_last_after_take : assert (!(beat_valid && i_beat_ready && beat.last) || open != '0);
      a_first_beat : assert (!watched_beat || beat.first == (index == '0));
      a_last_beat : assert (!watched_beat || beat.last == (index == beats - 1'b1));
      a_beat_ctrl : assert (!watched_beat || beat.ctrl == watch_ctrl);
      a_beat_held :
      assert (!beat_wait || (beat_valid && beat.first == wait_beat.first
          && beat.last == wait_beat.last && beat.ctrl == wait_beat.ctrl));
    end
  end

  // Reach a full three-beat header, a held beat and two heads in flight
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      c_three_beats : cover (watched_beat && i_beat_ready && beat.last && index == 2'd2);
      c_held_last : cover (watched_beat && beat_wait && beat.last);
      c_two_open : cover (open == 2'd2 && head_take);
    end
  end

endmodule
