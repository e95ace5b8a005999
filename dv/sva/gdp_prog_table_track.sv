// Program table observer

module gdp_prog_table_track
  import gdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Packet read and the word it returns
    input logic  i_fire,
    input prog_t i_entry,
    input logic  i_pick,

    output logic  o_serving,
    output prog_t o_expect
);

  logic  serving_r;
  prog_t expect_r;

  // Hold the picked packet's entry until the next packet read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      serving_r <= 1'b0;
    end else if (i_fire) begin
      serving_r <= i_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fire && i_pick) begin
      expect_r <= i_entry;
    end
  end

  assign o_serving = serving_r;
  assign o_expect  = expect_r;

endmodule
