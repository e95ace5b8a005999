// Packet path observer

module gdp_prs_ingress_track
  import gdp_pkg::*;
#(
    parameter  int unsigned WAIT_W = 4,
    localparam int unsigned WORD_W = BEAT_W + BEAT_BYTES + 2
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_s_tvalid,
    input logic [    BEAT_W-1:0] i_s_tdata,
    input logic [BEAT_BYTES-1:0] i_s_tkeep,
    input logic                  i_s_tlast,
    input logic                  i_s_tuser,
    input logic                  i_m_tready,
    input logic                  i_advance,
    input logic                  i_pick,

    // Handshake outputs of the ingress
    input logic i_in_ready,
    input logic i_out_valid,

    output logic [       2:0] o_count,
    output logic              o_watching,
    output logic [       1:0] o_ahead,
    output logic [WORD_W-1:0] o_watch_word,
    output logic [WAIT_W-1:0] o_waits
);

  logic              accept;
  logic              take;
  logic [       2:0] count_r;
  logic [       2:0] count_after_take;
  logic              watching_r;
  logic [       1:0] ahead_r;
  logic [WAIT_W-1:0] waits_r;
  logic [WORD_W-1:0] watch_word_r;

  // Count the beats inside from the handshakes alone
  assign accept = i_s_tvalid & i_in_ready;
  assign take = i_out_valid & i_m_tready;
  assign count_after_take = count_r - 3'(take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_after_take + 3'(accept);
    end
  end

  // Follow one picked beat and the beats ahead of it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watching_r <= 1'b0;
      ahead_r    <= '0;
      waits_r    <= '0;
    end else if (watching_r) begin
      if (take) begin
        watching_r <= (ahead_r != '0);
        ahead_r    <= ahead_r - 1'b1;
      end
      if (i_m_tready && i_advance && !(take && ahead_r == '0) && waits_r != '1) begin
        waits_r <= waits_r + 1'b1;
      end
    end else if (accept && i_pick) begin
      watching_r <= 1'b1;
      ahead_r    <= count_after_take[1:0];
      waits_r    <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!watching_r && accept && i_pick) begin
      watch_word_r <= {i_s_tuser, i_s_tlast, i_s_tkeep, i_s_tdata};
    end
  end

  assign o_count      = count_r;
  assign o_watching   = watching_r;
  assign o_ahead      = ahead_r;
  assign o_watch_word = watch_word_r;
  assign o_waits      = waits_r;

endmodule
