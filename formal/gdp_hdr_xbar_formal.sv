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
  logic                       o_head_take;
  logic                       o_beat_valid;
  hdr_beat_t                  o_beat;
  logic                       o_idle;
  logic      [           1:0] o_open;
  logic                       o_watching;
  logic      [           1:0] o_ahead;
  logic      [HDR_BEAT_W-1:0] o_index;
  logic      [HDR_BEAT_W-1:0] o_beats;
  pkt_ctrl_t                  o_watch_ctrl;
  logic                       o_beat_wait;
  hdr_beat_t                  o_wait_beat;
  logic                       watched_beat;

  gdp_hdr_xbar u_dut (.*);

  gdp_hdr_xbar_track u_track (
      .*,
      .i_head_len  (i_head_map.hdr_len),
      .i_head_take (o_head_take),
      .i_beat_valid(o_beat_valid),
      .i_beat      (o_beat)
  );

  always_ff @(posedge i_clk) begin
    started_r   <= 1'b1;
    head_wait_r <= i_rst_n & i_head_valid & ~o_head_take;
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

  assign watched_beat = o_beat_valid && o_watching && o_ahead == '0;

  // Check the properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_take_with_head : assert (!o_head_take || i_head_valid);
      a_open_range : assert (o_open <= 2'd2);
      a_last_after_take : assert (!(o_beat_valid && i_beat_ready && o_beat.last) || o_open != '0);
      a_first_beat : assert (!watched_beat || o_beat.first == (o_index == '0));
      a_last_beat : assert (!watched_beat || o_beat.last == (o_index == o_beats - 1'b1));
      a_beat_ctrl : assert (!watched_beat || o_beat.ctrl == o_watch_ctrl);
      a_beat_held :
      assert (!o_beat_wait || (o_beat_valid && o_beat.first == o_wait_beat.first
          && o_beat.last == o_wait_beat.last && o_beat.ctrl == o_wait_beat.ctrl
          && o_beat.data == o_wait_beat.data));
    end
  end

  // Reach a full three-beat header, a held beat and two heads in flight
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      c_three_beats : cover (watched_beat && i_beat_ready && o_beat.last && o_index == 2'd2);
      c_held_last : cover (watched_beat && o_beat_wait && o_beat.last);
      c_two_open : cover (o_open == 2'd2 && o_head_take);
    end
  end

endmodule
