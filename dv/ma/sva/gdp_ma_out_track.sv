// Output buffer observer

module gdp_ma_out_track
  import gdp_pkg::*;
  import gdp_ma_pkg::*;
#(
    localparam int unsigned OUT_W = PHV_W + $bits(ma_meta_t)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [OUT_W-1:0] i_word,
    input logic             i_advance,
    input logic             i_out_valid,
    input logic             i_phv_ready,
    input logic             i_pick,

    output logic [      1:0] o_count,
    output logic             o_watching,
    output logic             o_ahead,
    output logic [OUT_W-1:0] o_watch_word
);

  logic             push;
  logic             take;
  logic [      1:0] count_r;
  logic [      1:0] count_after_take;
  logic             watching_r;
  logic             ahead_r;
  logic [OUT_W-1:0] watch_word_r;

  // Count the entries from the handshakes alone
  assign push = i_valid & i_advance;
  assign take = i_out_valid & i_phv_ready;
  assign count_after_take = count_r - 2'(take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_after_take + 2'(push);
    end
  end

  // Follow one picked PHV and the entry ahead of it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watching_r <= 1'b0;
      ahead_r    <= 1'b0;
    end else if (watching_r) begin
      if (take) begin
        watching_r <= ahead_r;
        ahead_r    <= 1'b0;
      end
    end else if (push && i_pick) begin
      watching_r <= 1'b1;
      ahead_r    <= count_after_take[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!watching_r && push && i_pick) begin
      watch_word_r <= i_word;
    end
  end

  assign o_count = count_r;
  assign o_watching = watching_r;
  assign o_ahead = ahead_r;
  assign o_watch_word = watch_word_r;

endmodule
