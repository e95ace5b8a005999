// Ingress packet path concurrent assertions

module gdp_prs_ingress_sva
  import gdp_pkg::*;
#(
    parameter int unsigned WAIT_BOUND = 5
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_s_tvalid,
    input logic                  i_in_ready,
    input logic [    BEAT_W-1:0] i_s_tdata,
    input logic [BEAT_BYTES-1:0] i_s_tkeep,
    input logic                  i_s_tlast,
    input logic                  i_s_tuser,
    input logic                  i_out_valid,
    input logic                  i_m_tready,
    input logic [    BEAT_W-1:0] i_out_data,
    input logic [BEAT_BYTES-1:0] i_out_keep,
    input logic                  i_out_last,
    input logic                  i_out_user,
    input logic                  i_advance,
    input logic                  i_extract_busy
);

  localparam int unsigned WORD_W = BEAT_W + BEAT_BYTES + 2;
  localparam int unsigned WAIT_W = 4;

  logic [       2:0] o_count;
  logic              o_watching;
  logic [       1:0] o_ahead;
  logic [WORD_W-1:0] o_watch_word;
  logic [WAIT_W-1:0] o_waits;
  logic [WORD_W-1:0] out_word;
  logic              take;
  logic              unfair_r;

  // Watch the next beat accepted whenever none is watched
  gdp_prs_ingress_track #(
      .WAIT_W(WAIT_W)
  ) u_track (
      .*,
      .i_pick(1'b1)
  );

  assign out_word = {i_out_user, i_out_last, i_out_keep, i_out_data};
  assign take = i_out_valid & i_m_tready;

  // Track whether the pipeline held without a PHV in extraction since the watch began. The
  // progress bound is promised only while it did not, and unit testbenches stall at random.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_watching) begin
      unfair_r <= 1'b0;
    end else if (!i_advance && !i_extract_busy) begin
      unfair_r <= 1'b1;
    end
  end

  // Check the properties
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_in_ready && !i_out_valid);
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && o_watching && o_ahead == '0 |-> out_word == o_watch_word);
  a_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid |-> o_count != '0);
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid && !i_m_tready |=> i_out_valid);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid && !i_m_tready |=> $stable(
      out_word
  ));
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_watching && !unfair_r && (i_advance || i_extract_busy) |-> o_waits < WAIT_W'(WAIT_BOUND));

endmodule

bind gdp_prs_ingress gdp_prs_ingress_sva u_ingress_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_s_tvalid    (i_s_tvalid),
    .i_in_ready    (o_s_tready),
    .i_s_tdata     (i_s_tdata),
    .i_s_tkeep     (i_s_tkeep),
    .i_s_tlast     (i_s_tlast),
    .i_s_tuser     (i_s_tuser),
    .i_out_valid   (o_m_tvalid),
    .i_m_tready    (i_m_tready),
    .i_out_data    (o_m_tdata),
    .i_out_keep    (o_m_tkeep),
    .i_out_last    (o_m_tlast),
    .i_out_user    (o_m_tuser),
    .i_advance     (i_advance),
    .i_extract_busy(i_extract_busy)
);
